// Round-robin arbiter checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_rr_arb_chk #(
    parameter int NUM_REQ = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_REQ-1:0] req,
    input logic accept,
    input logic [NUM_REQ-1:0] grant
);

  // Grant exactly one requester whenever any asks
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("lt_rr_arb_chk: more than one grant in %m");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("lt_rr_arb_chk: grant without request in %m");

  a_grant_some :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (grant != '0))
  else $error("lt_rr_arb_chk: requests without a grant in %m");

  // Pass over an accepted requester while others wait
  a_fair :
  assert property (@(posedge clk) disable iff (!rst_n) accept && (grant != '0) |=> (($past(
      req
  ) & ~$past(
      grant
  ) & req) == '0) || (grant != $past(
      grant
  )))
  else $error("lt_rr_arb_chk: the same requester won twice while others waited in %m");

endmodule

bind lt_rr_arb lt_rr_arb_chk #(
    .NUM_REQ(NUM_REQ)
) u_lt_rr_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .accept(accept),
    .grant(grant)
);

/* verilator lint_on SYNCASYNCNET */
