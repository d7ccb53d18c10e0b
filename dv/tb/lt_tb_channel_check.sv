// Valid/ready rule checker

module lt_tb_channel_check #(
  parameter int W = 1
) (
  input logic clk,
  input logic rst_n,
  input logic valid,
  input logic ready,
  input logic [W-1:0] payload
);

  // Hold valid and payload until the transfer
  property p_hold;
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  a_hold: assert property (p_hold)
  else lt_tb_pkg::fail($sformatf("%m: valid or payload changed before the transfer"));

  // Keep valid known out of reset
  always @(posedge clk)
    if (rst_n && $isunknown(valid)) lt_tb_pkg::fail($sformatf("%m: valid is unknown"));

endmodule
