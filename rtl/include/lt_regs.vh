// Latur-L2 register map

// Identification and configuration
localparam [APB_ADDR_W-1:0] REG_ID = 12'h000;
localparam [APB_ADDR_W-1:0] REG_VERSION = 12'h004;
localparam [APB_ADDR_W-1:0] REG_CONFIG = 12'h008;
localparam [APB_ADDR_W-1:0] REG_CTRL = 12'h00C;
localparam [APB_ADDR_W-1:0] REG_STATUS = 12'h010;

// Interrupts and protocol errors
localparam [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h014;
localparam [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h018;
localparam [APB_ADDR_W-1:0] REG_PROT_ERR_STATUS = 12'h01C;
localparam [APB_ADDR_W-1:0] REG_PROT_ERR_INFO = 12'h020;

// Partitioning: CORE_PART at 0x040 + 4*core, PART_OVERRIDE at 0x060 + 4*part, PART_FLOOR at 0x080 + 4*part
localparam [APB_ADDR_W-1:0] REG_CORE_PART_BASE = 12'h040;
localparam [APB_ADDR_W-1:0] REG_PART_OVERRIDE_BASE = 12'h060;
localparam [APB_ADDR_W-1:0] REG_PART_FLOOR_BASE = 12'h080;
localparam [APB_ADDR_W-1:0] REG_PART_EPOCH = 12'h0A0;
localparam [APB_ADDR_W-1:0] REG_PART_STATUS = 12'h0A4;
localparam [APB_ADDR_W-1:0] REG_UMON_DROPS = 12'h0A8;

// Stashing: STASH_CTRL, and counters at 0x400 + 16*part + {filled, present, dropped}
localparam [APB_ADDR_W-1:0] REG_STASH_CTRL = 12'h0AC;
localparam [APB_ADDR_W-1:0] REG_STASH_COUNTER_BASE = 12'h400;

// Stride prefetcher: PREF_CTRL at 0x0C0 + 4*part, PREF_DISTANCE at 0x0E0 + 4*part,
// counters at 0x500 + 32*part + {filled, present, dropped, first hit, reports dropped}
localparam [APB_ADDR_W-1:0] REG_PREF_CTRL_BASE = 12'h0C0;
localparam [APB_ADDR_W-1:0] REG_PREF_DISTANCE_BASE = 12'h0E0;
localparam [APB_ADDR_W-1:0] REG_PREF_COUNTER_BASE = 12'h500;

// Effective way masks, read only: 0x100 + 4*(bank*8 + part)
localparam [APB_ADDR_W-1:0] REG_EFF_MASK_BASE = 12'h100;

// Reliability
localparam [APB_ADDR_W-1:0] REG_SCRUB_CTRL = 12'h180;
localparam [APB_ADDR_W-1:0] REG_CE_THRESHOLD = 12'h184;
localparam [APB_ADDR_W-1:0] REG_WAY_ENABLE_BASE = 12'h190;
localparam [APB_ADDR_W-1:0] REG_ERRLOG_STATUS = 12'h1A0;
localparam [APB_ADDR_W-1:0] REG_ERRLOG_DATA0 = 12'h1A4;
localparam [APB_ADDR_W-1:0] REG_ERRLOG_DATA1 = 12'h1A8;
localparam [APB_ADDR_W-1:0] REG_ERRLOG_POP = 12'h1AC;

// Maintenance
localparam [APB_ADDR_W-1:0] REG_MAINT_CMD = 12'h1C0;
localparam [APB_ADDR_W-1:0] REG_MAINT_ADDR_LO = 12'h1C4;
localparam [APB_ADDR_W-1:0] REG_MAINT_ADDR_HI = 12'h1C8;
localparam [APB_ADDR_W-1:0] REG_MAINT_SETWAY = 12'h1CC;
localparam [APB_ADDR_W-1:0] REG_MAINT_STATUS = 12'h1D0;

// Per-partition counters: 0x200 + 16*part + {hits, misses, evicted by others, evicted others}
localparam [APB_ADDR_W-1:0] REG_PART_COUNTER_BASE = 12'h200;
localparam [APB_ADDR_W-1:0] REG_COUNTER_CTRL = 12'h280;

// Correctable-error counts, a byte per way: 0x300 + 16*bank + way/4*4
localparam [APB_ADDR_W-1:0] REG_CE_COUNT_BASE = 12'h300;

// Register values
localparam [31:0] LT_ID_VALUE = 32'h4C54_4C32;
localparam [31:0] LT_VERSION_VALUE = 32'h0001_0002;

// CTRL bits
localparam CTRL_PART_EN = 0;
localparam CTRL_UMON_EN = 1;

// STATUS bits
localparam STATUS_INIT_DONE = 0;
localparam STATUS_FCOH_REQ = 1;
localparam STATUS_FCOH_ACK = 2;
localparam STATUS_MAINT_BUSY = 3;
localparam STATUS_PART_BUSY = 4;

// IRQ_STATUS and IRQ_ENABLE bits
localparam IRQ_CORRECTABLE = 0;
localparam IRQ_UE_RECOVERED = 1;
localparam IRQ_UE_POISONED = 2;
localparam IRQ_UE_UNCONTAINED = 3;
localparam IRQ_PROTOCOL = 4;
localparam IRQ_WAY_DISABLED = 5;
localparam IRQ_LOG_OVERFLOW = 6;
localparam IRQ_MAINT_DONE = 7;
localparam IRQ_W = 8;

// PART_OVERRIDE fields
localparam OVERRIDE_EN_BIT = 31;

// MAINT_CMD fields: op in [2:0], partition in [6:4], start in [31]
localparam MAINT_OP_W = 3;
localparam [MAINT_OP_W-1:0] MAINT_CLEAN_ADDR = 3'd0;
localparam [MAINT_OP_W-1:0] MAINT_CLEAN_INV_ADDR = 3'd1;
localparam [MAINT_OP_W-1:0] MAINT_CLEAN_SETWAY = 3'd2;
localparam [MAINT_OP_W-1:0] MAINT_CLEAN_INV_SETWAY = 3'd3;
localparam [MAINT_OP_W-1:0] MAINT_FLUSH_PART = 3'd4;
localparam MAINT_START_BIT = 31;

// Register strides
localparam CORE_PART_STRIDE = 4;
localparam PART_OVERRIDE_STRIDE = 4;
localparam PART_FLOOR_STRIDE = 4;
localparam EFF_MASK_STRIDE = 4;
localparam EFF_MASK_BANK_STRIDE = 32;
localparam WAY_ENABLE_STRIDE = 4;
localparam PART_COUNTER_STRIDE = 16;
localparam CE_COUNT_BANK_STRIDE = 16;

// Counter kinds within a partition's block of four
localparam [APB_ADDR_W-1:0] CNT_HITS = 12'h000;
localparam [APB_ADDR_W-1:0] CNT_MISSES = 12'h004;
localparam [APB_ADDR_W-1:0] CNT_EVICTED_BY_OTHERS = 12'h008;
localparam [APB_ADDR_W-1:0] CNT_EVICTED_OTHERS = 12'h00C;
localparam STASH_COUNTER_STRIDE = 16;
localparam [APB_ADDR_W-1:0] CNT_STASH_FILLED = 12'h000;
localparam [APB_ADDR_W-1:0] CNT_STASH_PRESENT = 12'h004;
localparam [APB_ADDR_W-1:0] CNT_STASH_DROPPED = 12'h008;
localparam PREF_CTRL_STRIDE = 4;
localparam PREF_DISTANCE_STRIDE = 4;
localparam PREF_COUNTER_STRIDE = 32;
localparam [APB_ADDR_W-1:0] CNT_PREF_FILLED = 12'h000;
localparam [APB_ADDR_W-1:0] CNT_PREF_PRESENT = 12'h004;
localparam [APB_ADDR_W-1:0] CNT_PREF_DROPPED = 12'h008;
localparam [APB_ADDR_W-1:0] CNT_PREF_FIRST_HIT = 12'h00C;
localparam [APB_ADDR_W-1:0] CNT_PREF_REPORTS_DROPPED = 12'h010;

// CONFIG fields
localparam CONFIG_CORES_LSB = 0;
localparam CONFIG_CORES_W = 4;
localparam CONFIG_WAYS_LSB = 4;
localparam CONFIG_WAYS_W = 5;
localparam CONFIG_BANKS_LSB = 12;
localparam CONFIG_BANKS_W = 3;
localparam CONFIG_SETS_LOG2_LSB = 16;
localparam CONFIG_SETS_LOG2_W = 4;
localparam CONFIG_MSHRS_LSB = 20;
localparam CONFIG_MSHRS_W = 5;
localparam CONFIG_PA_WIDTH_LSB = 26;
localparam CONFIG_PA_WIDTH_W = 6;

// PROT_ERR_STATUS bits follow the PROT_* causes; PROT_ERR_INFO fields
localparam PROT_INFO_ID_LSB = 0;
localparam PROT_INFO_ID_W = 8;
localparam PROT_INFO_CORE_LSB = 8;
localparam PROT_INFO_CORE_W = 3;
localparam PROT_INFO_CAUSE_LSB = 12;
localparam PROT_INFO_CAUSE_W = 3;
localparam PROT_INFO_VALID_BIT = 31;

// CORE_PART, PART_OVERRIDE, PART_FLOOR fields
localparam CORE_PART_LSB = 0;
localparam CORE_PART_W = 3;
localparam OVERRIDE_MASK_LSB = 0;
localparam OVERRIDE_MASK_W = 16;
localparam FLOOR_LSB = 0;
localparam FLOOR_W = 5;
localparam [4:0] FLOOR_RESET = 5'd1;

// PART_EPOCH: length in cycles, with a floor
localparam [31:0] EPOCH_RESET = 32'h0010_0000;
localparam [31:0] EPOCH_MIN = 32'd1024;

// PART_STATUS fields
localparam PART_STATUS_FALLBACK_LSB = 0;
localparam PART_STATUS_FALLBACK_W = 8;
localparam PART_STATUS_EPOCHS_LSB = 16;
localparam PART_STATUS_EPOCHS_W = 16;

// EFF_MASK and WAY_ENABLE fields
localparam WAY_MASK_LSB = 0;
localparam WAY_MASK_W = 16;

// SCRUB_CTRL fields
localparam SCRUB_EN_BIT = 0;
localparam SCRUB_INTERVAL_LSB = 16;
localparam SCRUB_INTERVAL_W = 16;
localparam [15:0] SCRUB_INTERVAL_RESET = 16'h0100;

// Starvation bound at T0 for maintenance and scrub, in cycles
localparam T0_STARVE_BOUND = 16;

// Wait at T0 after which the turn request holds snoop lookups and other requests
// It is twice the maintenance bound because a hit returns its core's response slot about one hit
// latency after selection, and a turn request that waits only for that slot must not hold the
// other cores.
localparam T0_REQ_URGENT = 2 * T0_STARVE_BOUND;

// CE_THRESHOLD and CE_COUNT fields
localparam CE_THRESHOLD_LSB = 0;
localparam CE_THRESHOLD_W = 8;
localparam CE_COUNT_W = 8;
localparam CE_COUNTS_PER_REG = 4;

// Error log depth and fields
localparam ERRLOG_DEPTH = 8;
localparam ERRLOG_COUNT_LSB = 0;
localparam ERRLOG_COUNT_W = 4;
localparam ERRLOG_OVERFLOW_BIT = 8;
localparam ERRLOG_CLASS_LSB = 0;
localparam ERRLOG_ARRAY_LSB = 4;
localparam ERRLOG_BANK_LSB = 8;
localparam ERRLOG_BANK_W = 2;
localparam ERRLOG_WAY_LSB = 12;
localparam ERRLOG_WAY_W = 4;
localparam ERRLOG_WORD_LSB = 16;
localparam ERRLOG_WORD_W = 3;
localparam ERRLOG_VALID_BIT = 31;
localparam ERRLOG_SET_LSB = 0;
localparam ERRLOG_SET_W = 9;
localparam ERRLOG_SYNDROME_LSB = 16;
localparam ERRLOG_SYNDROME_W = 8;

// MAINT_CMD, MAINT_ADDR_HI and MAINT_SETWAY fields
localparam MAINT_OP_LSB = 0;
localparam MAINT_PART_LSB = 4;
localparam MAINT_PART_W = 3;
localparam MAINT_ADDR_HI_W = 16;
localparam MAINT_SET_LSB = 0;
localparam MAINT_SET_W = 9;
localparam MAINT_WAY_LSB = 16;
localparam MAINT_WAY_W = 4;
localparam MAINT_BANK_LSB = 24;
localparam MAINT_BANK_W = 2;

// MAINT_STATUS fields
localparam MAINT_STATUS_BUSY_BIT = 0;
localparam MAINT_STATUS_DONE_BIT = 1;
localparam MAINT_STATUS_REJECTED_BIT = 2;
localparam MAINT_STATUS_WRITEBACKS_LSB = 16;
localparam MAINT_STATUS_WRITEBACKS_W = 16;

// STASH_CTRL fields: an enable bit per partition
localparam STASH_ENABLE_LSB = 0;
localparam STASH_ENABLE_W = 8;

// PREF_CTRL fields: enable and maximum distance
localparam PREF_EN_BIT = 0;
localparam PREF_MAX_LSB = 8;
localparam PREF_MAX_W = 5;

// PREF_DISTANCE fields: distance in force and the throttle's step
localparam PREF_DISTANCE_LSB = 0;
localparam PREF_DISTANCE_W = 5;
localparam PREF_STEP_LSB = 8;

// COUNTER_CTRL bits
localparam COUNTER_CLEAR_BIT = 0;
localparam COUNTER_FREEZE_BIT = 1;
