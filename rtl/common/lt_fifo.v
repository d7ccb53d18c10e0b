// Flop FIFO

module lt_fifo (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    count
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;
  parameter WIDTH = 8;
  parameter DEPTH = 4;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than a common module uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PTR_W = lt_index_bits(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  output wire [COUNT_W-1:0] count;

  reg [WIDTH-1:0] entries[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;
  reg [COUNT_W-1:0] count_q;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  assign in_ready = (count_q != DEPTH[COUNT_W-1:0]);
  assign out_valid = (count_q != {COUNT_W{1'b0}});
  assign out_data = entries[rd_ptr];
  assign count = count_q;

  // Store the pushed entry
  always @(posedge clk) begin
    if (push) entries[wr_ptr] <= in_data;
  end

  // Advance the pointers and the count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr  <= {PTR_W{1'b0}};
      rd_ptr  <= {PTR_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        if (wr_ptr == DEPTH[PTR_W-1:0] - 1'b1) wr_ptr <= {PTR_W{1'b0}};
        else wr_ptr <= wr_ptr + 1'b1;
      end
      if (pop) begin
        if (rd_ptr == DEPTH[PTR_W-1:0] - 1'b1) rd_ptr <= {PTR_W{1'b0}};
        else rd_ptr <= rd_ptr + 1'b1;
      end
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

endmodule
