// SECDED encoder

module lt_secded_enc (
    data_in,
    ecc_out
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;
  parameter DATA_W = 64;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than a common module uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ECC_W = lt_ecc_bits(DATA_W);
  localparam HAM_W = ECC_W - 1;

  input wire [DATA_W-1:0] data_in;
  output wire [ECC_W-1:0] ecc_out;

  `include "lt_secded.vh"

  wire [HAM_W-1:0] hamming;

  // Compute the Hamming check bits
  genvar check;
  generate
    for (check = 0; check < HAM_W; check = check + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = secded_mask(check);
      assign hamming[check] = ^(data_in & MASK);
    end
  endgenerate

  // Add overall parity over data and check bits
  assign ecc_out = {(^data_in) ^ (^hamming), hamming};

endmodule
