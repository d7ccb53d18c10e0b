// Data line encoder

module lt_data_enc (
    line_data,
    line_poison,
    line_code
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the encoder uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [LINE_W-1:0] line_data;
  input wire [LINE_WORDS-1:0] line_poison;
  output wire [DATA_ENTRY_W-1:0] line_code;

  // Encode each word with its poison bit
  genvar word;
  generate
    for (word = 0; word < LINE_WORDS; word = word + 1) begin : g_word
      wire [DATA_WORD_ECC_W-1:0] ecc;

      lt_secded_enc #(
          .NUM_CORES(NUM_CORES),
          .NUM_WAYS(NUM_WAYS),
          .NUM_BANKS(NUM_BANKS),
          .SETS_PER_BANK(SETS_PER_BANK),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .PA_WIDTH(PA_WIDTH),
          .DATA_W(WORD_W + 1)
      ) u_enc (
          .data_in({line_poison[word], line_data[word*WORD_W+:WORD_W]}),
          .ecc_out(ecc)
      );

      assign line_code[word*DATA_WORD_CODE_W+:DATA_WORD_CODE_W] = {
        ecc, line_poison[word], line_data[word*WORD_W+:WORD_W]
      };
    end
  endgenerate

endmodule
