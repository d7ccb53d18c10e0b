// Tag entry helpers of the T4 decision rows
// Every module that includes this file also includes lt_hash.vh before it.

/* verilator lint_off UNUSEDSIGNAL */
// The functions read only the tag field of an entry and the tag and set bits of an address.

// Build a tag entry for a line address, whose set and bank bits are implied by the row
function automatic [TAG_ENTRY_W-1:0] lt_bank_tag_entry;
  input [LA_W-1:0] lt_entry_addr;
  input [STATE_W-1:0] lt_entry_state;
  input [PART_W-1:0] lt_entry_part;
  begin
    lt_bank_tag_entry = {lt_entry_addr[LA_W-1:BANK_BITS+SET_W], lt_entry_state, lt_entry_part};
  end
endfunction

// Rebuild the line address of a way from its tag entry, a line address of its set and the bank
function automatic [LA_W-1:0] lt_bank_line_of_way;
  input [TAG_ENTRY_W-1:0] lt_entry_tag;
  input [LA_W-1:0] lt_entry_set_addr;
  input [BANK_W-1:0] lt_entry_bank;
  reg [LA_W-1:0] lt_entry_upper;
  begin
    lt_entry_upper = {LA_W{1'b0}};
    lt_entry_upper[LA_W-1:BANK_BITS+SET_W] = lt_entry_tag[TAG_TAG_LSB+:TAG_W];
    lt_entry_upper[BANK_BITS+:SET_W] = lt_entry_set_addr[BANK_BITS+:SET_W];
    lt_bank_line_of_way = lt_entry_upper;
    if (BANK_BITS > 0) begin
      lt_bank_line_of_way[BANK_W-1:0] = lt_entry_bank ^ lt_bank_fold(lt_entry_upper);
    end
  end
endfunction
/* verilator lint_on UNUSEDSIGNAL */
