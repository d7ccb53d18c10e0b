// Bank-internal encodings

// Pipeline operation kinds
// An empty stage carries OPK_IDLE, so no valid pass shares its code.
localparam OPK_W = 3;
localparam [OPK_W-1:0] OPK_IDLE = 3'd0;
localparam [OPK_W-1:0] OPK_REQ = 3'd1;
localparam [OPK_W-1:0] OPK_MSHR_CPL = 3'd2;
localparam [OPK_W-1:0] OPK_SNP_LOOKUP = 3'd3;
localparam [OPK_W-1:0] OPK_SNP_CPL = 3'd4;
localparam [OPK_W-1:0] OPK_RECOVER = 3'd5;
localparam [OPK_W-1:0] OPK_FILL = 3'd6;
localparam [OPK_W-1:0] OPK_MAINT = 3'd7;

// Internal pass kinds at MNT_SUB_RECOVER
localparam IPASS_KIND_W = 2;
localparam [IPASS_KIND_W-1:0] IPASS_RECOVER = 2'd0;
localparam [IPASS_KIND_W-1:0] IPASS_MERGE = 2'd1;
localparam [IPASS_KIND_W-1:0] IPASS_FINISH = 2'd2;
localparam [IPASS_KIND_W-1:0] IPASS_DIR = 2'd3;

// Opcodes of MSHRs with no requester: a directory recovery and an internal fill
localparam [REQ_OP_W-1:0] OP_DIR_RECOVER = 3'd6;
localparam [REQ_OP_W-1:0] OP_FILL = 3'd7;

// Fill queue sources, each with one entry per partition
localparam FILL_SOURCES = 2;
localparam FILL_SRC_STASH = 0;
localparam FILL_SRC_PREF = 1;

// Maintenance pass kinds carried to T4 with OPK_MAINT
localparam MNT_SUB_W = 2;
localparam [MNT_SUB_W-1:0] MNT_SUB_SCRUB = 2'd0;
localparam [MNT_SUB_W-1:0] MNT_SUB_ADDR = 2'd1;
localparam [MNT_SUB_W-1:0] MNT_SUB_SET_WAY = 2'd2;
localparam [MNT_SUB_W-1:0] MNT_SUB_RECOVER = 2'd3;

// MSHR kinds
localparam MSHR_KIND_W = 2;
localparam [MSHR_KIND_W-1:0] MSHR_MISS = 2'd0;
localparam [MSHR_KIND_W-1:0] MSHR_UPGRADE = 2'd1;
localparam [MSHR_KIND_W-1:0] MSHR_HIT_PROBE = 2'd2;

// MSHR states
localparam MSHR_ST_W = 3;
localparam [MSHR_ST_W-1:0] MSHR_IDLE = 3'd0;
localparam [MSHR_ST_W-1:0] MSHR_WAIT_PROBE = 3'd1;
localparam [MSHR_ST_W-1:0] MSHR_WAIT_FABRIC = 3'd2;
localparam [MSHR_ST_W-1:0] MSHR_UPGRADE_WAIT = 3'd3;
localparam [MSHR_ST_W-1:0] MSHR_HAS_DATA = 3'd4;
localparam [MSHR_ST_W-1:0] MSHR_COMPLETING = 3'd5;

// Stores merged into one MSHR at most
localparam MERGE_MAX = 4;

// Replay wake conditions
localparam WAKE_W = 3;
localparam [WAKE_W-1:0] WAKE_NOW = 3'd0;
localparam [WAKE_W-1:0] WAKE_MSHR = 3'd1;
localparam [WAKE_W-1:0] WAKE_WBB = 3'd2;
localparam [WAKE_W-1:0] WAKE_ANY_MSHR = 3'd3;
localparam [WAKE_W-1:0] WAKE_WAY = 3'd4;
localparam [WAKE_W-1:0] WAKE_LINE = 3'd5;

// Data-pipe operations
localparam DOP_W = 3;
localparam [DOP_W-1:0] DOP_RD_HIT = 3'd0;
localparam [DOP_W-1:0] DOP_RMW = 3'd1;
localparam [DOP_W-1:0] DOP_WR_LINE = 3'd2;
localparam [DOP_W-1:0] DOP_RD_VICTIM = 3'd3;
localparam [DOP_W-1:0] DOP_RD_MSHR = 3'd4;
localparam [DOP_W-1:0] DOP_RD_SNOOP = 3'd5;
localparam [DOP_W-1:0] DOP_ACK = 3'd6;
localparam [DOP_W-1:0] DOP_UPG_GRANT = 3'd7;

// WBB entry kinds
localparam WBB_KIND_W = 2;
localparam [WBB_KIND_W-1:0] WBB_VICTIM = 2'd0;
localparam [WBB_KIND_W-1:0] WBB_RECOVER = 2'd1;
localparam [WBB_KIND_W-1:0] WBB_CLEAN = 2'd2;

// Snoop lookup results
localparam SNP_RES_W = 2;
localparam [SNP_RES_W-1:0] SNP_RES_DONE = 2'd0;
localparam [SNP_RES_W-1:0] SNP_RES_PROBING = 2'd1;
localparam [SNP_RES_W-1:0] SNP_RES_RETRY = 2'd2;
localparam SNP_ENTRY_W = 3;
localparam [0:0] SNP_KIND_LOOKUP = 1'b0;
localparam [0:0] SNP_KIND_COMPLETE = 1'b1;

// Probe issuers per bank
localparam ISSUERS = 32;

// Request buffer slot states
localparam RB_ST_W = 3;
localparam [RB_ST_W-1:0] RB_FREE = 3'd0;
localparam [RB_ST_W-1:0] RB_NEW = 3'd1;
localparam [RB_ST_W-1:0] RB_PIPE = 3'd2;
localparam [RB_ST_W-1:0] RB_PARKED = 3'd3;
localparam [RB_ST_W-1:0] RB_DATA = 3'd4;
localparam [RB_ST_W-1:0] RB_RECOVER = 3'd5;

// Tag entry fields, {tag, state, partition ID}
localparam TAG_PART_LSB = 0;
localparam TAG_STATE_LSB = PART_W;
localparam TAG_TAG_LSB = PART_W + STATE_W;

// Directory entry fields, {presence, exclusive, tag entry copy}
localparam DIR_COPY_LSB = 0;
localparam DIR_EXCL_BIT = TAG_ENTRY_W;
localparam DIR_PRES_LSB = TAG_ENTRY_W + 1;

// Probe issuer index width inside one group
localparam MSHR_ISSUERS = 16;
localparam WBB_ISSUERS = 8;
localparam SNP_ISSUERS = 8;
