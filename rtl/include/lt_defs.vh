// Latur-L2 fixed definitions

// Line and beat geometry
localparam LINE_BYTES = 64;
localparam LINE_W = 512;
localparam BEAT_W = 256;
localparam BEAT_BYTES = 32;
localparam BEAT_WORDS = 4;
localparam LINE_WORDS = 8;
localparam WORD_W = 64;
localparam OFFSET_W = 6;

// Data array entry: each word carries its poison bit under one SECDED code
localparam DATA_WORD_ECC_W = 8;
localparam DATA_WORD_CODE_W = WORD_W + 1 + DATA_WORD_ECC_W;
localparam DATA_ENTRY_W = LINE_WORDS * DATA_WORD_CODE_W;

// Core transaction and probe identifiers
localparam TXN_W = 5;
localparam NUM_TXN = 32;
localparam PART_W = 3;
localparam MAX_CORES = 8;
localparam MAX_WAYS = 16;
localparam MAX_BANKS = 4;

// Probe ID is {bank, issuer}; issuers 0-15 are MSHRs, 16-23 WBB entries, 24-31 snoop entries
localparam PRB_BANK_W = 2;
localparam PRB_ISSUER_W = 5;
localparam PRB_ID_W = PRB_BANK_W + PRB_ISSUER_W;
localparam ISSUER_MSHR_BASE = 0;
localparam ISSUER_WBB_BASE = 16;
localparam ISSUER_SNP_BASE = 24;

// Core request opcodes
localparam REQ_OP_W = 3;
localparam [REQ_OP_W-1:0] OP_RD_SHARED = 3'd0;
localparam [REQ_OP_W-1:0] OP_RD_UNIQUE = 3'd1;
localparam [REQ_OP_W-1:0] OP_UPGRADE = 3'd2;
localparam [REQ_OP_W-1:0] OP_WRITE_BACK = 3'd3;
localparam [REQ_OP_W-1:0] OP_EVICT = 3'd4;
localparam [REQ_OP_W-1:0] OP_WRITE_PARTIAL = 3'd5;

// Core response grant
localparam [0:0] GRANT_S = 1'b0;
localparam [0:0] GRANT_E = 1'b1;

// Probe types
localparam [0:0] PRB_DOWNGRADE = 1'b0;
localparam [0:0] PRB_INVALIDATE = 1'b1;

// L1 and L2 line states
localparam STATE_W = 2;
localparam [STATE_W-1:0] ST_I = 2'd0;
localparam [STATE_W-1:0] ST_S = 2'd1;
localparam [STATE_W-1:0] ST_E = 2'd2;
localparam [STATE_W-1:0] ST_M = 2'd3;

// Fabric request opcodes
localparam FREQ_OP_W = 2;
localparam [FREQ_OP_W-1:0] FOP_READ_SHARED = 2'd0;
localparam [FREQ_OP_W-1:0] FOP_READ_UNIQUE = 2'd1;
localparam [FREQ_OP_W-1:0] FOP_WRITE_BACK = 2'd2;
localparam [FREQ_OP_W-1:0] FOP_WRITE_CLEAN = 2'd3;

// Fabric transaction ID is {bank, kind, index}; kind 0 is an MSHR, 1 a WBB entry
localparam FTXN_BANK_W = 2;
localparam FTXN_INDEX_W = 4;
localparam FTXN_W = FTXN_BANK_W + 1 + FTXN_INDEX_W;
localparam [0:0] FTXN_KIND_MSHR = 1'b0;
localparam [0:0] FTXN_KIND_WBB = 1'b1;

// Fabric snoops
localparam SNP_ID_W = 8;
localparam [0:0] SNP_SHARED = 1'b0;
localparam [0:0] SNP_INV = 1'b1;
localparam SNP_ENTRIES = 8;

// Fabric snoop types on the port; banks see SNP_SHARED or SNP_INV only
localparam FSNP_TYPE_W = 2;
localparam [FSNP_TYPE_W-1:0] FSNP_SHARED = 2'd0;
localparam [FSNP_TYPE_W-1:0] FSNP_INV = 2'd1;
localparam [FSNP_TYPE_W-1:0] FSNP_STASH = 2'd2;

// Fabric snoop-response channel
localparam FSRSP_ID_W = 8;
localparam [0:0] FSRSP_SNP_RESP = 1'b0;
localparam [0:0] FSRSP_COMP_ACK = 1'b1;
localparam [0:0] FSRSP_STATE_I = 1'b0;
localparam [0:0] FSRSP_STATE_S = 1'b1;

// Fabric downstream data kinds
localparam [0:0] FDN_WRITE_DATA = 1'b0;
localparam [0:0] FDN_SNOOP_DATA = 1'b1;

// Fabric upstream data responses
localparam [0:0] FUP_DATA_S = 1'b0;
localparam [0:0] FUP_DATA_E = 1'b1;

// Buffer sizes
localparam RB_SLOTS = 4;
localparam RSP_LINES = 2;
localparam ACK_PLACES = 32;
localparam WBB_ENTRIES = 8;
localparam WBB_IDX_W = 3;
localparam DQ_DEPTH = 8;
localparam UMON_SETS = 32;
localparam UMON_TAG_W = 12;
localparam UMON_CNT_W = 16;
localparam PART_CNT_W = 32;
localparam PART_CNT_KINDS = 4;

// APB
localparam APB_ADDR_W = 12;
localparam APB_DATA_W = 32;

// Error classes and arrays for the error log
localparam ERR_CLASS_W = 3;
localparam [ERR_CLASS_W-1:0] ERR_CORRECTABLE = 3'd0;
localparam [ERR_CLASS_W-1:0] ERR_UE_RECOVERED = 3'd1;
localparam [ERR_CLASS_W-1:0] ERR_UE_POISONED = 3'd2;
localparam [ERR_CLASS_W-1:0] ERR_UE_UNCONTAINED = 3'd3;
localparam [ERR_CLASS_W-1:0] ERR_WAY_DISABLED = 3'd4;
localparam ERR_ARRAY_W = 3;
localparam [ERR_ARRAY_W-1:0] ARR_TAG = 3'd0;
localparam [ERR_ARRAY_W-1:0] ARR_DIR = 3'd1;
localparam [ERR_ARRAY_W-1:0] ARR_PLRU = 3'd2;
localparam [ERR_ARRAY_W-1:0] ARR_DATA = 3'd3;
localparam [ERR_ARRAY_W-1:0] ARR_TAG_AND_DIR = 3'd4;
localparam [ERR_ARRAY_W-1:0] ARR_PAYLOAD = 3'd5;
localparam [ERR_ARRAY_W-1:0] ARR_SHADOW = 3'd6;

// Protocol error causes
localparam PROT_ERR_W = 5;
localparam PROT_FUP_NO_ENTRY = 0;
localparam PROT_COMP_NO_ENTRY = 1;
localparam PROT_PACK_NO_ENTRY = 2;
localparam PROT_FUP_BAD_BEAT = 3;
localparam PROT_STASH_BAD_PART = 4;

// Internal fills: outcomes, queue age limit, stash counters
localparam FILL_OUT_W = 2;
localparam [FILL_OUT_W-1:0] FILL_FILLED = 2'd0;
localparam [FILL_OUT_W-1:0] FILL_PRESENT = 2'd1;
localparam [FILL_OUT_W-1:0] FILL_DROPPED = 2'd2;
localparam FILL_AGE_MAX = 256;
localparam FILL_AGE_W = 9;
localparam STASH_CNT_KINDS = 3;

// Stride prefetcher: streams, training, distance and counters
localparam PREF_STREAMS = 4;
localparam PREF_STREAM_W = 2;
localparam PREF_OFFSET_W = 6;
localparam PREF_STRIDE_W = 5;
localparam PREF_STRIDE_MAX = 8;
localparam PREF_CONF_W = 2;
localparam PREF_CONF_MAX = 3;
localparam PREF_CONF_SURE = 2;
localparam PREF_LAG_MAX = 8;
localparam PREF_DIST_W = 5;
localparam PREF_DIST_MAX = 31;
localparam PREF_RPT_DEPTH = 2;
localparam PREF_STEP_W = 2;
localparam [PREF_STEP_W-1:0] PREF_STEP_FULL = 2'd0;
localparam [PREF_STEP_W-1:0] PREF_STEP_HALF = 2'd1;
localparam [PREF_STEP_W-1:0] PREF_STEP_QUARTER = 2'd2;
localparam [PREF_STEP_W-1:0] PREF_STEP_ZERO = 2'd3;
localparam PREF_CNT_KINDS = 5;

// Maintenance passes into a bank
localparam MNT_OP_W = 1;
localparam [MNT_OP_W-1:0] MNT_CLEAN = 1'b0;
localparam [MNT_OP_W-1:0] MNT_CLEAN_INV = 1'b1;
localparam MNT_RES_W = 2;
localparam [MNT_RES_W-1:0] MNT_RES_DONE = 2'd0;
localparam [MNT_RES_W-1:0] MNT_RES_STARTED = 2'd1;
localparam [MNT_RES_W-1:0] MNT_RES_RETRY = 2'd2;
