// Data line check, correction and store merge

module lt_data_fix (
    line_code,
    merge,
    store_data,
    store_mask,
    store_poison,
    line_data,
    line_poison,
    word_sbe,
    word_dbe,
    word_syndrome
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the check uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_BYTES = WORD_W / 8;

  input wire [DATA_ENTRY_W-1:0] line_code;
  input wire merge;
  input wire [LINE_W-1:0] store_data;
  input wire [LINE_BYTES-1:0] store_mask;
  input wire [LINE_WORDS-1:0] store_poison;
  output wire [LINE_W-1:0] line_data;
  output wire [LINE_WORDS-1:0] line_poison;
  output wire [LINE_WORDS-1:0] word_sbe;
  output wire [LINE_WORDS-1:0] word_dbe;
  output wire [LINE_WORDS*DATA_WORD_ECC_W-1:0] word_syndrome;

  genvar word;
  genvar byte_index;
  generate
    for (word = 0; word < LINE_WORDS; word = word + 1) begin : g_word
      wire [DATA_WORD_CODE_W-1:0] code = line_code[word*DATA_WORD_CODE_W+:DATA_WORD_CODE_W];
      wire [WORD_W:0] fixed;
      wire [WORD_BYTES-1:0] mask = store_mask[word*WORD_BYTES+:WORD_BYTES];
      wire old_poison;
      wire full;
      wire touched;

      // Decode the word with its poison bit
      lt_secded_dec #(
          .NUM_CORES(NUM_CORES),
          .NUM_WAYS(NUM_WAYS),
          .NUM_BANKS(NUM_BANKS),
          .SETS_PER_BANK(SETS_PER_BANK),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .PA_WIDTH(PA_WIDTH),
          .DATA_W(WORD_W + 1)
      ) u_dec (
          .data_in(code[WORD_W:0]),
          .ecc_in(code[DATA_WORD_CODE_W-1:WORD_W+1]),
          .data_out(fixed),
          .sbe(word_sbe[word]),
          .dbe(word_dbe[word]),
          .syndrome(word_syndrome[word*DATA_WORD_ECC_W+:DATA_WORD_ECC_W])
      );

      // Poison a word that could not be corrected
      assign old_poison = fixed[WORD_W] || word_dbe[word];

      // Merge the store bytes
      for (byte_index = 0; byte_index < WORD_BYTES; byte_index = byte_index + 1) begin : g_byte
        localparam integer LSB = word * WORD_W + byte_index * 8;
        assign line_data[LSB+:8] = (merge && mask[byte_index]) ?
            store_data[LSB+:8] : fixed[byte_index*8+:8];
      end

      // Take the store's poison where it covers the word
      // A partly covered word keeps its old poison as well, since its other bytes are old.
      assign full = merge && (&mask);
      assign touched = merge && (|mask);
      assign line_poison[word] = full ? store_poison[word] :
          touched ? (old_poison || store_poison[word]) : old_poison;
    end
  endgenerate

endmodule
