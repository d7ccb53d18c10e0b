// One-port RAM wrapper

module lt_ram_1p (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;
  parameter DEPTH = 64;
  parameter WIDTH = 32;
  parameter WE_COPIES = 1;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than a common module uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ADDR_W = lt_index_bits(DEPTH);

  input wire clk;
  input wire en;
  /* verilator lint_off UNUSEDSIGNAL */
  // Every copy of the write enable carries the same value, and the flop model reads the first.
  input wire [WE_COPIES-1:0] we;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

`ifdef LT_ASAP7_MACROS
  generate
    if (DEPTH * WIDTH > 4096) begin : g_macro
      lt_ram_1p_macro #(
          .NUM_CORES(NUM_CORES),
          .NUM_WAYS(NUM_WAYS),
          .NUM_BANKS(NUM_BANKS),
          .SETS_PER_BANK(SETS_PER_BANK),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .PA_WIDTH(PA_WIDTH),
          .DEPTH(DEPTH),
          .WIDTH(WIDTH),
          .WE_COPIES(WE_COPIES)
      ) u_macro (
          .clk(clk),
          .en(en),
          .we(we),
          .addr(addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      // Write, or read into the output register
      always @(posedge clk) begin
        if (en && we[0]) mem[addr] <= wdata;
        if (en && !we[0]) rdata_q <= mem[addr];
      end

      assign rdata = rdata_q;
    end
  endgenerate
`else
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  // Write, or read into the output register
  always @(posedge clk) begin
    if (en && we[0]) mem[addr] <= wdata;
    if (en && !we[0]) rdata_q <= mem[addr];
  end

  assign rdata = rdata_q;
`endif

endmodule
