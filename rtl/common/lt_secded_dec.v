// SECDED decoder

module lt_secded_dec (
    data_in,
    ecc_in,
    data_out,
    sbe,
    dbe,
    syndrome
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
  localparam CODE_POSITIONS = DATA_W + HAM_W;

  input wire [DATA_W-1:0] data_in;
  input wire [ECC_W-1:0] ecc_in;
  output wire [DATA_W-1:0] data_out;
  output wire sbe;
  output wire dbe;
  output wire [ECC_W-1:0] syndrome;

  `include "lt_secded.vh"

  wire [HAM_W-1:0] hamming_syndrome;
  wire parity_error;
  wire syndrome_zero;
  wire position_valid;

  // Recompute the check bits against the stored ones
  genvar check;
  generate
    for (check = 0; check < HAM_W; check = check + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = secded_mask(check);
      assign hamming_syndrome[check] = ecc_in[check] ^ (^(data_in & MASK));
    end
  endgenerate

  assign parity_error = (^data_in) ^ (^ecc_in);
  assign syndrome_zero = (hamming_syndrome == {HAM_W{1'b0}});
  assign position_valid = ({{(32 - HAM_W) {1'b0}}, hamming_syndrome} <= CODE_POSITIONS);
  assign syndrome = {parity_error, hamming_syndrome};

  // Classify the error
  // A single flip that points past the last codeword position can only come from three or
  // more flips, so it is reported as uncorrectable.
  assign sbe = parity_error && position_valid;
  assign dbe = (!syndrome_zero && !parity_error) || (parity_error && !position_valid);

  // Flip the data bit the syndrome points at
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin : g_correct
      localparam integer POSITION = secded_position(bit_index);
      assign data_out[bit_index] = data_in[bit_index] ^
          (parity_error && (hamming_syndrome == POSITION[HAM_W-1:0]));
    end
  endgenerate

endmodule
