// Bank hash fold

// Fold LA[LA_W-1:BANK_BITS] into BANK_BITS bits by XOR of its chunks
function automatic [BANK_W-1:0] lt_bank_fold;
  input [LA_W-1:0] lt_fold_addr;
  integer lt_fold_bit;
  reg [BANK_W-1:0] lt_fold_acc;
  localparam LT_FOLD_MOD = (BANK_BITS > 0) ? BANK_BITS : 1;
  begin
    lt_fold_acc = {BANK_W{1'b0}};
    if (BANK_BITS > 0) begin
      for (lt_fold_bit = BANK_BITS; lt_fold_bit < LA_W; lt_fold_bit = lt_fold_bit + 1) begin
        lt_fold_acc[(lt_fold_bit - BANK_BITS) % LT_FOLD_MOD] = lt_fold_acc[(lt_fold_bit - BANK_BITS) % LT_FOLD_MOD] ^ lt_fold_addr[lt_fold_bit];
      end
    end
    lt_bank_fold = lt_fold_acc;
  end
endfunction

// Return the bank of a line address
function automatic [BANK_W-1:0] lt_bank_of;
  input [LA_W-1:0] lt_bank_addr;
  begin
    if (BANK_BITS > 0) lt_bank_of = lt_bank_addr[BANK_W-1:0] ^ lt_bank_fold(lt_bank_addr);
    else lt_bank_of = {BANK_W{1'b0}};
  end
endfunction
