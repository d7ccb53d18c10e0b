// One-read one-write RAM wrapper

module lt_ram_1r1w (
    clk,
    rd_en,
    rd_addr,
    rd_data,
    wr_en,
    wr_addr,
    wr_data
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;
  parameter DEPTH = 64;
  parameter WIDTH = 32;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than a common module uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ADDR_W = lt_index_bits(DEPTH);

  input wire clk;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;

  // A read and a write of one address in the same cycle return the old content.
`ifdef LT_ASAP7_MACROS
  generate
    if (DEPTH * WIDTH > 4096) begin : g_macro
      lt_ram_1r1w_macro #(
          .NUM_CORES(NUM_CORES),
          .NUM_WAYS(NUM_WAYS),
          .NUM_BANKS(NUM_BANKS),
          .SETS_PER_BANK(SETS_PER_BANK),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .PA_WIDTH(PA_WIDTH),
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_macro (
          .clk(clk),
          .rd_en(rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data),
          .wr_en(wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      // Write and read on one edge
      always @(posedge clk) begin
        if (wr_en) mem[wr_addr] <= wr_data;
        if (rd_en) rd_data_q <= mem[rd_addr];
      end

      assign rd_data = rd_data_q;
    end
  endgenerate
`else
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_q;

  // Write and read on one edge
  always @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
    if (rd_en) rd_data_q <= mem[rd_addr];
  end

  assign rd_data = rd_data_q;
`endif

endmodule
