// Bank hash fold

// Fold LA[LA_W-1:BANK_BITS] into BANK_BITS bits by XOR of its chunks
function [BANK_W-1:0] lt_bank_fold;
  input [LA_W-1:0] line_addr;
  integer bit_index;
  reg [BANK_W-1:0] fold;
  localparam FOLD_MOD = (BANK_BITS > 0) ? BANK_BITS : 1;
  begin
    fold = {BANK_W{1'b0}};
    if (BANK_BITS > 0) begin
      for (bit_index = BANK_BITS; bit_index < LA_W; bit_index = bit_index + 1) begin
        fold[(bit_index - BANK_BITS) % FOLD_MOD] = fold[(bit_index - BANK_BITS) % FOLD_MOD] ^ line_addr[bit_index];
      end
    end
    lt_bank_fold = fold;
  end
endfunction

// Return the bank of a line address
function [BANK_W-1:0] lt_bank_of;
  input [LA_W-1:0] line_addr;
  begin
    if (BANK_BITS > 0) lt_bank_of = line_addr[BANK_W-1:0] ^ lt_bank_fold(line_addr);
    else lt_bank_of = {BANK_W{1'b0}};
  end
endfunction
