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
localparam [31:0] LT_VERSION_VALUE = 32'h0001_0000;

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
