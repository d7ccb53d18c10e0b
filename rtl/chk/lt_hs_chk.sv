// Valid/ready output checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_hs_chk #(
    parameter int WIDTH = 1
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic ready,
    input logic [WIDTH-1:0] payload
);

  // Hold valid and payload until the transfer
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("lt_hs_chk: valid dropped before ready in %m");

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload))
  else $error("lt_hs_chk: payload changed while waiting for ready in %m");

  // Never drive valid with an unknown payload
  a_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(payload))
  else $error("lt_hs_chk: unknown payload with valid in %m");

endmodule

/* verilator lint_on SYNCASYNCNET */
