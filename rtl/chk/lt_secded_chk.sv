// SECDED decoder checker

module lt_secded_chk #(
    parameter int DATA_W = 64
) (
    input logic [DATA_W-1:0] data_in,
    input logic [DATA_W-1:0] data_out,
    input logic sbe,
    input logic dbe
);

  // Never flag one word as both kinds of error
  always_comb begin
    a_exclusive :
    assert (!(sbe && dbe) || $isunknown({sbe, dbe}))
    else $error("lt_secded_chk: single and double error at once in %m");
  end

  // Change no data without a single-bit error
  always_comb begin
    a_no_silent_change :
    assert (sbe || (data_out == data_in) || $isunknown(data_in))
    else $error("lt_secded_chk: data changed without a correction in %m");
  end

endmodule

bind lt_secded_dec lt_secded_chk #(
    .DATA_W(DATA_W)
) u_lt_secded_chk (
    .data_in(data_in),
    .data_out(data_out),
    .sbe(sbe),
    .dbe(dbe)
);
