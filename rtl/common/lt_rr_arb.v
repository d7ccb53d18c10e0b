// Round-robin arbiter

module lt_rr_arb (
    clk,
    rst_n,
    req,
    accept,
    grant
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;
  parameter NUM_REQ = 4;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than a common module uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [NUM_REQ-1:0] req;
  input wire accept;
  output wire [NUM_REQ-1:0] grant;

  // Requesters at or above the pointer go first
  reg  [NUM_REQ-1:0] priority_mask;

  wire [NUM_REQ-1:0] masked_req = req & priority_mask;
  wire [NUM_REQ-1:0] masked_grant = masked_req & (~masked_req + 1'b1);
  wire [NUM_REQ-1:0] plain_grant = req & (~req + 1'b1);

  assign grant = (masked_req != {NUM_REQ{1'b0}}) ? masked_grant : plain_grant;

  // Move the pointer past the accepted requester
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask <= {NUM_REQ{1'b1}};
    end else if (accept && (grant != {NUM_REQ{1'b0}})) begin
      priority_mask <= ~(grant | (grant - 1'b1));
    end
  end

endmodule
