// Latur-L2 derived sizes
// Every module that includes this file declares the six block parameters
// NUM_CORES, NUM_WAYS, NUM_BANKS, SETS_PER_BANK, MSHRS_PER_BANK and PA_WIDTH.

// Return SECDED check bits (Hamming plus overall parity) for a data width
function automatic integer lt_ecc_bits;
  input integer lt_ecc_data_bits;
  integer lt_ecc_r;
  begin
    lt_ecc_r = 1;
    while ((1 << lt_ecc_r) < (lt_ecc_data_bits + lt_ecc_r + 1)) lt_ecc_r = lt_ecc_r + 1;
    lt_ecc_bits = lt_ecc_r + 1;
  end
endfunction

// Return a width of at least one bit for an index range
function automatic integer lt_index_bits;
  input integer lt_index_count;
  begin
    lt_index_bits = (lt_index_count > 1) ? $clog2(lt_index_count) : 1;
  end
endfunction

// Address split
localparam LA_W = PA_WIDTH - OFFSET_W;
localparam BANK_BITS = $clog2(NUM_BANKS);
localparam BANK_W = lt_index_bits(NUM_BANKS);
localparam SET_W = $clog2(SETS_PER_BANK);
localparam TAG_W = LA_W - BANK_BITS - SET_W;

// Index widths
localparam CORE_W = lt_index_bits(NUM_CORES);
localparam WAY_W = lt_index_bits(NUM_WAYS);
localparam MSHR_W = lt_index_bits(MSHRS_PER_BANK);
localparam SLOT_W = lt_index_bits(NUM_CORES * RB_SLOTS);
localparam NUM_SLOTS = NUM_CORES * RB_SLOTS;

// PLRU tree over the next power of two of the ways
localparam PLRU_WAYS = 1 << WAY_W;
localparam PLRU_W = PLRU_WAYS - 1;
localparam PLRU_ECC_W = lt_ecc_bits(PLRU_W);
localparam PLRU_CODE_W = PLRU_W + PLRU_ECC_W;

// Tag entry per way: tag, state, partition ID
localparam TAG_ENTRY_W = TAG_W + STATE_W + PART_W;

// Tag array word: the prefetched bit above the tag entry
localparam TAG_WORD_W = TAG_ENTRY_W + 1;
localparam TAG_PF_BIT = TAG_ENTRY_W;
localparam TAG_ECC_W = lt_ecc_bits(TAG_WORD_W);
localparam TAG_CODE_W = TAG_WORD_W + TAG_ECC_W;

// Directory entry per way: presence, exclusive flag, copy of the tag entry
localparam DIR_ENTRY_W = NUM_CORES + 1 + TAG_ENTRY_W;
localparam DIR_ECC_W = lt_ecc_bits(DIR_ENTRY_W);
localparam DIR_CODE_W = DIR_ENTRY_W + DIR_ECC_W;

// Request payload word: data, byte mask and poison under one code
localparam PAYLOAD_WORD_W = WORD_W + WORD_W / 8 + 1;
localparam PAYLOAD_WORD_ECC_W = lt_ecc_bits(PAYLOAD_WORD_W);
localparam PAYLOAD_WORD_CODE_W = PAYLOAD_WORD_W + PAYLOAD_WORD_ECC_W;
localparam PAYLOAD_CODE_W = LINE_WORDS * PAYLOAD_WORD_CODE_W;

// Shadow-tag entry of the utility monitors: valid bit and partial tag
localparam SHADOW_TAG_W = (TAG_W < UMON_TAG_W) ? TAG_W : UMON_TAG_W;
localparam SHADOW_ENTRY_W = 1 + SHADOW_TAG_W;
localparam SHADOW_ECC_W = lt_ecc_bits(SHADOW_ENTRY_W);
localparam SHADOW_CODE_W = SHADOW_ENTRY_W + SHADOW_ECC_W;

// Data array addressing
localparam DATA_ADDR_W = SET_W + WAY_W;

// Internal fills: MSHRs kept free of fills, and each partition's share of the rest
localparam FILL_RESERVE = (MSHRS_PER_BANK / 4 > 0) ? MSHRS_PER_BANK / 4 : 1;
localparam FILL_SHARE = ((MSHRS_PER_BANK - FILL_RESERVE) / NUM_CORES > 0) ?
    (MSHRS_PER_BANK - FILL_RESERVE) / NUM_CORES : 1;
