// FIFO checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Never push a full FIFO or pop an empty one
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> int'(count) < DEPTH)
  else $error("lt_fifo_chk: push while full in %m");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != 0)
  else $error("lt_fifo_chk: pop while empty in %m");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("lt_fifo_chk: count out of range in %m");

  // Track the count from pushes and pops
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("lt_fifo_chk: count does not follow pushes and pops in %m");

  // Hold the head until it is taken
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("lt_fifo_chk: head changed before it was taken in %m");

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(count) == DEPTH);

  c_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop);

endmodule

bind lt_fifo lt_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_lt_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count)
);

/* verilator lint_on SYNCASYNCNET */
