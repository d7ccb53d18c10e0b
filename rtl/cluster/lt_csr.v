// Register block

module lt_csr (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq_err,
    bk_init_done,
    fab_coh_req,
    fab_coh_ack,
    bk_prot_err,
    fab_prot_err,
    fab_prot_fill_id,
    fab_prot_comp_id,
    fab_prot_snp_id,
    ig_prot_err_valid,
    ig_prot_err_id,
    csr_core_part,
    csr_part_en,
    csr_umon_en,
    csr_override_en,
    csr_override_mask,
    csr_floor,
    csr_epoch_len,
    csr_epoch_restart,
    part_fallback,
    part_epochs,
    part_busy,
    part_eff_mask,
    umon_drops,
    csr_counter_clear,
    csr_counter_freeze,
    cnt_value,
    cnt_stash_value,
    cnt_pref_value,
    csr_stash_enable,
    csr_pref_enable,
    csr_pref_max,
    part_pref_step,
    pf_distance,
    csr_scrub_en,
    csr_scrub_interval,
    csr_ce_threshold,
    csr_errlog_pop,
    csr_errlog_ovf_clear,
    csr_ce_clear,
    csr_ce_clear_bank,
    csr_ce_clear_group,
    ras_errlog_count,
    ras_errlog_overflow,
    ras_errlog_data0,
    ras_errlog_data1,
    ras_ce_count,
    ras_irq_set,
    csr_way_enable_wr,
    csr_way_enable_bank,
    csr_way_enable_data,
    csr_maint_start,
    csr_maint_op,
    csr_maint_part,
    csr_maint_addr,
    csr_maint_set,
    csr_maint_way,
    csr_maint_bank,
    csr_maint_done_clear,
    csr_maint_rej_clear,
    mnt_busy,
    mnt_done,
    mnt_rejected,
    mnt_writebacks,
    mnt_done_set,
    mnt_way_enable
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than this block uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam EFF_MASK_W = NUM_BANKS * NUM_CORES * NUM_WAYS;
  localparam CNT_VALUE_W = NUM_CORES * PART_CNT_KINDS * PART_CNT_W;
  localparam STASH_VALUE_W = NUM_CORES * STASH_CNT_KINDS * PART_CNT_W;
  localparam PREF_VALUE_W = NUM_CORES * PREF_CNT_KINDS * PART_CNT_W;
  localparam CE_VALUE_W = NUM_BANKS * NUM_WAYS * CE_COUNT_W;
  localparam CE_GROUP_W = 2;
  localparam INDEX_REG_W = 3;
  localparam BANK_REG_W = 2;
  localparam [CORE_PART_W:0] CORE_LIMIT = NUM_CORES[CORE_PART_W:0];
  localparam [APB_DATA_W-1:0] MAINT_LO_MASK = (LA_W >= 32) ? {APB_DATA_W{1'b1}} : ((32'd1 << LA_W) - 32'd1);
  localparam [MAINT_ADDR_HI_W-1:0] MAINT_HI_MASK =
      (LA_W > 32) ? ((16'd1 << (LA_W - 32)) - 16'd1) : {MAINT_ADDR_HI_W{1'b0}};

  input wire clk;
  input wire rst_n;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [APB_ADDR_W-1:0] apb_paddr;
  input wire [APB_DATA_W-1:0] apb_pwdata;
  output wire [APB_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq_err;
  input wire bk_init_done;
  input wire fab_coh_req;
  input wire fab_coh_ack;
  input wire [NUM_BANKS*PROT_ERR_W-1:0] bk_prot_err;
  input wire [PROT_ERR_W-1:0] fab_prot_err;
  input wire [FTXN_W-1:0] fab_prot_fill_id;
  input wire [FTXN_W-1:0] fab_prot_comp_id;
  input wire [SNP_ID_W-1:0] fab_prot_snp_id;
  input wire [NUM_CORES-1:0] ig_prot_err_valid;
  input wire [NUM_CORES*PRB_ID_W-1:0] ig_prot_err_id;
  output wire [NUM_CORES*PART_W-1:0] csr_core_part;
  output wire csr_part_en;
  output wire csr_umon_en;
  output wire [NUM_CORES-1:0] csr_override_en;
  output wire [NUM_CORES*NUM_WAYS-1:0] csr_override_mask;
  output wire [NUM_CORES*FLOOR_W-1:0] csr_floor;
  output wire [APB_DATA_W-1:0] csr_epoch_len;
  output wire csr_epoch_restart;
  input wire [NUM_CORES-1:0] part_fallback;
  input wire [PART_STATUS_EPOCHS_W-1:0] part_epochs;
  input wire part_busy;
  input wire [EFF_MASK_W-1:0] part_eff_mask;
  input wire [APB_DATA_W-1:0] umon_drops;
  output wire csr_counter_clear;
  output wire csr_counter_freeze;
  input wire [CNT_VALUE_W-1:0] cnt_value;
  input wire [STASH_VALUE_W-1:0] cnt_stash_value;
  input wire [PREF_VALUE_W-1:0] cnt_pref_value;
  output wire [NUM_CORES-1:0] csr_stash_enable;
  output wire [NUM_CORES-1:0] csr_pref_enable;
  output wire [NUM_CORES*PREF_DIST_W-1:0] csr_pref_max;
  input wire [NUM_CORES*PREF_STEP_W-1:0] part_pref_step;
  input wire [NUM_CORES*PREF_DIST_W-1:0] pf_distance;
  output wire csr_scrub_en;
  output wire [SCRUB_INTERVAL_W-1:0] csr_scrub_interval;
  output wire [CE_THRESHOLD_W-1:0] csr_ce_threshold;
  output wire csr_errlog_pop;
  output wire csr_errlog_ovf_clear;
  output wire csr_ce_clear;
  output wire [BANK_W-1:0] csr_ce_clear_bank;
  output wire [CE_GROUP_W-1:0] csr_ce_clear_group;
  input wire [ERRLOG_COUNT_W-1:0] ras_errlog_count;
  input wire ras_errlog_overflow;
  input wire [APB_DATA_W-1:0] ras_errlog_data0;
  input wire [APB_DATA_W-1:0] ras_errlog_data1;
  input wire [CE_VALUE_W-1:0] ras_ce_count;
  input wire [IRQ_W-1:0] ras_irq_set;
  output wire csr_way_enable_wr;
  output wire [BANK_W-1:0] csr_way_enable_bank;
  output wire [NUM_WAYS-1:0] csr_way_enable_data;
  output wire csr_maint_start;
  output wire [MAINT_OP_W-1:0] csr_maint_op;
  output wire [MAINT_PART_W-1:0] csr_maint_part;
  output wire [LA_W-1:0] csr_maint_addr;
  output wire [MAINT_SET_W-1:0] csr_maint_set;
  output wire [MAINT_WAY_W-1:0] csr_maint_way;
  output wire [MAINT_BANK_W-1:0] csr_maint_bank;
  output wire csr_maint_done_clear;
  output wire csr_maint_rej_clear;
  input wire mnt_busy;
  input wire mnt_done;
  input wire mnt_rejected;
  input wire [MAINT_STATUS_WRITEBACKS_W-1:0] mnt_writebacks;
  input wire mnt_done_set;
  input wire [NUM_BANKS*NUM_WAYS-1:0] mnt_way_enable;

  // Register state
  reg [APB_DATA_W-1:0] csr_rdata_q;
  reg csr_slverr_q;
  reg csr_part_en_q;
  reg csr_umon_en_q;
  reg [IRQ_W-1:0] csr_irq_status_q;
  reg [IRQ_W-1:0] csr_irq_enable_q;
  reg [PROT_ERR_W-1:0] csr_prot_status_q;
  reg csr_prot_valid_q;
  reg [PROT_INFO_ID_W-1:0] csr_prot_id_q;
  reg [PROT_INFO_CORE_W-1:0] csr_prot_core_q;
  reg [PROT_INFO_CAUSE_W-1:0] csr_prot_cause_q;
  reg [NUM_CORES*PART_W-1:0] csr_core_part_q;
  reg [NUM_CORES*NUM_WAYS-1:0] csr_override_mask_q;
  reg [NUM_CORES-1:0] csr_override_en_q;
  reg [NUM_CORES*FLOOR_W-1:0] csr_floor_q;
  reg [APB_DATA_W-1:0] csr_epoch_q;
  reg csr_scrub_en_q;
  reg [SCRUB_INTERVAL_W-1:0] csr_scrub_interval_q;
  reg [CE_THRESHOLD_W-1:0] csr_ce_threshold_q;
  reg [MAINT_OP_W-1:0] csr_maint_op_q;
  reg [MAINT_PART_W-1:0] csr_maint_part_q;
  reg [APB_DATA_W-1:0] csr_maint_addr_lo_q;
  reg [MAINT_ADDR_HI_W-1:0] csr_maint_addr_hi_q;
  reg [MAINT_SET_W-1:0] csr_maint_set_q;
  reg [MAINT_WAY_W-1:0] csr_maint_way_q;
  reg [MAINT_BANK_W-1:0] csr_maint_bank_q;
  reg csr_counter_freeze_q;
  reg [NUM_CORES-1:0] csr_stash_enable_q;
  reg [NUM_CORES-1:0] csr_pref_enable_q;
  reg [NUM_CORES*PREF_DIST_W-1:0] csr_pref_max_q;

  // APB phases
  wire csr_access = apb_psel && apb_penable;
  reg csr_live_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) csr_live_q <= 1'b0;
    else csr_live_q <= 1'b1;
  end

  // Gate the banks' flag with a local flop, so the port stays closed before the first reset edge
  wire csr_ready = csr_live_q && bk_init_done;
  wire csr_done = csr_access && csr_ready;
  wire csr_write = csr_done && apb_pwrite && !csr_slverr_q;
  wire [APB_DATA_W-1:0] csr_wdata = apb_pwdata;

  // Decode single registers
  wire [APB_ADDR_W-1:0] csr_addr = apb_paddr;
  wire csr_aligned = (csr_addr[1:0] == 2'b00);
  wire csr_sel_id = (csr_addr == REG_ID);
  wire csr_sel_version = (csr_addr == REG_VERSION);
  wire csr_sel_config = (csr_addr == REG_CONFIG);
  wire csr_sel_ctrl = (csr_addr == REG_CTRL);
  wire csr_sel_status = (csr_addr == REG_STATUS);
  wire csr_sel_irq_status = (csr_addr == REG_IRQ_STATUS);
  wire csr_sel_irq_enable = (csr_addr == REG_IRQ_ENABLE);
  wire csr_sel_prot_status = (csr_addr == REG_PROT_ERR_STATUS);
  wire csr_sel_prot_info = (csr_addr == REG_PROT_ERR_INFO);
  wire csr_sel_epoch = (csr_addr == REG_PART_EPOCH);
  wire csr_sel_part_status = (csr_addr == REG_PART_STATUS);
  wire csr_sel_umon_drops = (csr_addr == REG_UMON_DROPS);
  wire csr_sel_scrub = (csr_addr == REG_SCRUB_CTRL);
  wire csr_sel_threshold = (csr_addr == REG_CE_THRESHOLD);
  wire csr_sel_errlog_status = (csr_addr == REG_ERRLOG_STATUS);
  wire csr_sel_errlog_data0 = (csr_addr == REG_ERRLOG_DATA0);
  wire csr_sel_errlog_data1 = (csr_addr == REG_ERRLOG_DATA1);
  wire csr_sel_errlog_pop = (csr_addr == REG_ERRLOG_POP);
  wire csr_sel_maint_cmd = (csr_addr == REG_MAINT_CMD);
  wire csr_sel_maint_lo = (csr_addr == REG_MAINT_ADDR_LO);
  wire csr_sel_maint_hi = (csr_addr == REG_MAINT_ADDR_HI);
  wire csr_sel_maint_setway = (csr_addr == REG_MAINT_SETWAY);
  wire csr_sel_maint_status = (csr_addr == REG_MAINT_STATUS);
  wire csr_sel_counter_ctrl = (csr_addr == REG_COUNTER_CTRL);
  wire csr_sel_stash_ctrl = (csr_addr == REG_STASH_CTRL);

  // Decode indexed registers
  wire [INDEX_REG_W-1:0] csr_index = csr_addr[INDEX_REG_W+1:2];
  wire [BANK_REG_W-1:0] csr_enable_bank = csr_addr[3:2];
  wire [BANK_REG_W-1:0] csr_ce_bank = csr_addr[5:4];
  wire [CE_GROUP_W-1:0] csr_ce_group = csr_addr[3:2];
  wire csr_sel_core_part = (csr_addr[APB_ADDR_W-1:5] == REG_CORE_PART_BASE[APB_ADDR_W-1:5]);
  wire csr_sel_override = (csr_addr[APB_ADDR_W-1:5] == REG_PART_OVERRIDE_BASE[APB_ADDR_W-1:5]);
  wire csr_sel_floor = (csr_addr[APB_ADDR_W-1:5] == REG_PART_FLOOR_BASE[APB_ADDR_W-1:5]);
  wire csr_sel_eff_mask = (csr_addr[APB_ADDR_W-1:7] == REG_EFF_MASK_BASE[APB_ADDR_W-1:7]);
  wire csr_sel_way_enable = (csr_addr[APB_ADDR_W-1:4] == REG_WAY_ENABLE_BASE[APB_ADDR_W-1:4]);
  wire csr_sel_counter = (csr_addr[APB_ADDR_W-1:7] == REG_PART_COUNTER_BASE[APB_ADDR_W-1:7]);
  wire csr_sel_ce_count = (csr_addr[APB_ADDR_W-1:6] == REG_CE_COUNT_BASE[APB_ADDR_W-1:6]);
  wire csr_sel_stash_counter = (csr_addr[APB_ADDR_W-1:7] == REG_STASH_COUNTER_BASE[APB_ADDR_W-1:7]);
  wire csr_sel_pref_ctrl = (csr_addr[APB_ADDR_W-1:5] == REG_PREF_CTRL_BASE[APB_ADDR_W-1:5]);
  wire csr_sel_pref_distance = (csr_addr[APB_ADDR_W-1:5] == REG_PREF_DISTANCE_BASE[APB_ADDR_W-1:5]);
  wire csr_sel_pref_counter = (csr_addr[APB_ADDR_W-1:8] == REG_PREF_COUNTER_BASE[APB_ADDR_W-1:8]);

  wire csr_mapped = csr_sel_id || csr_sel_version || csr_sel_config || csr_sel_ctrl || csr_sel_status
      || csr_sel_irq_status || csr_sel_irq_enable || csr_sel_prot_status || csr_sel_prot_info
      || csr_sel_epoch || csr_sel_part_status || csr_sel_umon_drops || csr_sel_scrub
      || csr_sel_threshold || csr_sel_errlog_status || csr_sel_errlog_data0 || csr_sel_errlog_data1
      || csr_sel_errlog_pop || csr_sel_maint_cmd || csr_sel_maint_lo || csr_sel_maint_hi
      || csr_sel_maint_setway || csr_sel_maint_status || csr_sel_counter_ctrl || csr_sel_core_part
      || csr_sel_override || csr_sel_floor || csr_sel_eff_mask || csr_sel_way_enable
      || csr_sel_counter || csr_sel_ce_count || csr_sel_stash_ctrl || csr_sel_stash_counter
      || csr_sel_pref_ctrl || csr_sel_pref_distance || csr_sel_pref_counter;

  // Bank indices that the configuration has
  wire csr_way_bank_ok = ({1'b0, csr_enable_bank} < NUM_BANKS[BANK_REG_W:0]);
  wire csr_ce_bank_ok = ({1'b0, csr_ce_bank} < NUM_BANKS[BANK_REG_W:0]);

  // Read data and slave error for the addressed register
  // The selects are exclusive, so the read ORs every word under its select. An override chain of
  // ifs would keep their order as a priority chain, too deep for the address path in one cycle.
  localparam INDEX_WORDS = 1 << INDEX_REG_W;
  localparam TABLE_WORDS = 32;
  localparam BANK_WORDS = 1 << BANK_REG_W;
  localparam CE_WORDS = BANK_WORDS * (1 << CE_GROUP_W);
  localparam PREF_KIND_W = 3;
  localparam PREF_KIND_WORDS = 1 << PREF_KIND_W;
  localparam PREF_WORDS = INDEX_WORDS * PREF_KIND_WORDS;
  localparam PREF_INDEX_W = INDEX_REG_W + PREF_KIND_W;

  // Return a word under its select
  function automatic [APB_DATA_W-1:0] csr_pick;
    input select;
    input [APB_DATA_W-1:0] word;
    begin
      csr_pick = {APB_DATA_W{select}} & word;
    end
  endfunction

  // Build the words of the single registers
  reg [APB_DATA_W-1:0] csr_config_word;
  reg [APB_DATA_W-1:0] csr_ctrl_word;
  reg [APB_DATA_W-1:0] csr_status_word;
  reg [APB_DATA_W-1:0] csr_irq_status_word;
  reg [APB_DATA_W-1:0] csr_irq_enable_word;
  reg [APB_DATA_W-1:0] csr_prot_status_word;
  reg [APB_DATA_W-1:0] csr_prot_info_word;
  reg [APB_DATA_W-1:0] csr_part_status_word;
  reg [APB_DATA_W-1:0] csr_scrub_word;
  reg [APB_DATA_W-1:0] csr_threshold_word;
  reg [APB_DATA_W-1:0] csr_errlog_status_word;
  reg [APB_DATA_W-1:0] csr_maint_cmd_word;
  reg [APB_DATA_W-1:0] csr_maint_hi_word;
  reg [APB_DATA_W-1:0] csr_maint_setway_word;
  reg [APB_DATA_W-1:0] csr_maint_status_word;
  reg [APB_DATA_W-1:0] csr_counter_ctrl_word;
  reg [APB_DATA_W-1:0] csr_stash_ctrl_word;
  always @(*) begin
    csr_config_word = {APB_DATA_W{1'b0}};
    csr_config_word[CONFIG_CORES_LSB+:CONFIG_CORES_W] = NUM_CORES[CONFIG_CORES_W-1:0];
    csr_config_word[CONFIG_WAYS_LSB+:CONFIG_WAYS_W] = NUM_WAYS[CONFIG_WAYS_W-1:0];
    csr_config_word[CONFIG_BANKS_LSB+:CONFIG_BANKS_W] = NUM_BANKS[CONFIG_BANKS_W-1:0];
    csr_config_word[CONFIG_SETS_LOG2_LSB+:CONFIG_SETS_LOG2_W] = SET_W[CONFIG_SETS_LOG2_W-1:0];
    csr_config_word[CONFIG_MSHRS_LSB+:CONFIG_MSHRS_W] = MSHRS_PER_BANK[CONFIG_MSHRS_W-1:0];
    csr_config_word[CONFIG_PA_WIDTH_LSB+:CONFIG_PA_WIDTH_W] = PA_WIDTH[CONFIG_PA_WIDTH_W-1:0];

    csr_ctrl_word = {APB_DATA_W{1'b0}};
    csr_ctrl_word[CTRL_PART_EN] = csr_part_en_q;
    csr_ctrl_word[CTRL_UMON_EN] = csr_umon_en_q;

    // A read completes only after the init sweep, so INIT_DONE reads 1 even for a read that waited
    // through the sweep and was captured in its last cycle.
    csr_status_word = {APB_DATA_W{1'b0}};
    csr_status_word[STATUS_INIT_DONE] = 1'b1;
    csr_status_word[STATUS_FCOH_REQ] = fab_coh_req;
    csr_status_word[STATUS_FCOH_ACK] = fab_coh_ack;
    csr_status_word[STATUS_MAINT_BUSY] = mnt_busy;
    csr_status_word[STATUS_PART_BUSY] = part_busy;

    csr_irq_status_word = {APB_DATA_W{1'b0}};
    csr_irq_status_word[IRQ_W-1:0] = csr_irq_status_q;
    csr_irq_enable_word = {APB_DATA_W{1'b0}};
    csr_irq_enable_word[IRQ_W-1:0] = csr_irq_enable_q;
    csr_prot_status_word = {APB_DATA_W{1'b0}};
    csr_prot_status_word[PROT_ERR_W-1:0] = csr_prot_status_q;

    csr_prot_info_word = {APB_DATA_W{1'b0}};
    csr_prot_info_word[PROT_INFO_ID_LSB+:PROT_INFO_ID_W] = csr_prot_id_q;
    csr_prot_info_word[PROT_INFO_CORE_LSB+:PROT_INFO_CORE_W] = csr_prot_core_q;
    csr_prot_info_word[PROT_INFO_CAUSE_LSB+:PROT_INFO_CAUSE_W] = csr_prot_cause_q;
    csr_prot_info_word[PROT_INFO_VALID_BIT] = csr_prot_valid_q;

    csr_part_status_word = {APB_DATA_W{1'b0}};
    csr_part_status_word[PART_STATUS_FALLBACK_LSB+:NUM_CORES] = part_fallback;
    csr_part_status_word[PART_STATUS_EPOCHS_LSB+:PART_STATUS_EPOCHS_W] = part_epochs;

    csr_scrub_word = {APB_DATA_W{1'b0}};
    csr_scrub_word[SCRUB_EN_BIT] = csr_scrub_en_q;
    csr_scrub_word[SCRUB_INTERVAL_LSB+:SCRUB_INTERVAL_W] = csr_scrub_interval_q;
    csr_threshold_word = {APB_DATA_W{1'b0}};
    csr_threshold_word[CE_THRESHOLD_LSB+:CE_THRESHOLD_W] = csr_ce_threshold_q;

    csr_errlog_status_word = {APB_DATA_W{1'b0}};
    csr_errlog_status_word[ERRLOG_COUNT_LSB+:ERRLOG_COUNT_W] = ras_errlog_count;
    csr_errlog_status_word[ERRLOG_OVERFLOW_BIT] = ras_errlog_overflow;

    csr_maint_cmd_word = {APB_DATA_W{1'b0}};
    csr_maint_cmd_word[MAINT_OP_LSB+:MAINT_OP_W] = csr_maint_op_q;
    csr_maint_cmd_word[MAINT_PART_LSB+:MAINT_PART_W] = csr_maint_part_q;
    csr_maint_hi_word = {APB_DATA_W{1'b0}};
    csr_maint_hi_word[MAINT_ADDR_HI_W-1:0] = csr_maint_addr_hi_q;
    csr_maint_setway_word = {APB_DATA_W{1'b0}};
    csr_maint_setway_word[MAINT_SET_LSB+:MAINT_SET_W] = csr_maint_set_q;
    csr_maint_setway_word[MAINT_WAY_LSB+:MAINT_WAY_W] = csr_maint_way_q;
    csr_maint_setway_word[MAINT_BANK_LSB+:MAINT_BANK_W] = csr_maint_bank_q;
    csr_maint_status_word = {APB_DATA_W{1'b0}};
    csr_maint_status_word[MAINT_STATUS_BUSY_BIT] = mnt_busy;
    csr_maint_status_word[MAINT_STATUS_DONE_BIT] = mnt_done;
    csr_maint_status_word[MAINT_STATUS_REJECTED_BIT] = mnt_rejected;
    csr_maint_status_word[MAINT_STATUS_WRITEBACKS_LSB+:MAINT_STATUS_WRITEBACKS_W] = mnt_writebacks;

    csr_counter_ctrl_word = {APB_DATA_W{1'b0}};
    csr_counter_ctrl_word[COUNTER_FREEZE_BIT] = csr_counter_freeze_q;
    csr_stash_ctrl_word = {APB_DATA_W{1'b0}};
    csr_stash_ctrl_word[STASH_ENABLE_LSB+:NUM_CORES] = csr_stash_enable_q;
  end

  // Lay out the indexed registers by their address bits, with zero words for missing indices
  reg [INDEX_WORDS*APB_DATA_W-1:0] csr_core_part_words;
  reg [INDEX_WORDS*APB_DATA_W-1:0] csr_override_words;
  reg [INDEX_WORDS*APB_DATA_W-1:0] csr_floor_words;
  reg [TABLE_WORDS*APB_DATA_W-1:0] csr_eff_mask_words;
  reg [TABLE_WORDS*APB_DATA_W-1:0] csr_counter_words;
  reg [TABLE_WORDS*APB_DATA_W-1:0] csr_stash_counter_words;
  reg [BANK_WORDS*APB_DATA_W-1:0] csr_way_enable_words;
  reg [CE_WORDS*APB_DATA_W-1:0] csr_ce_words;
  reg [INDEX_WORDS*APB_DATA_W-1:0] csr_pref_ctrl_words;
  reg [INDEX_WORDS*APB_DATA_W-1:0] csr_pref_distance_words;
  reg [PREF_WORDS*APB_DATA_W-1:0] csr_pref_counter_words;
  integer part;
  integer bank;
  integer kind;
  integer way;
  always @(*) begin
    csr_core_part_words = {INDEX_WORDS * APB_DATA_W{1'b0}};
    csr_override_words = {INDEX_WORDS * APB_DATA_W{1'b0}};
    csr_floor_words = {INDEX_WORDS * APB_DATA_W{1'b0}};
    csr_eff_mask_words = {TABLE_WORDS * APB_DATA_W{1'b0}};
    csr_counter_words = {TABLE_WORDS * APB_DATA_W{1'b0}};
    csr_stash_counter_words = {TABLE_WORDS * APB_DATA_W{1'b0}};
    csr_way_enable_words = {BANK_WORDS * APB_DATA_W{1'b0}};
    csr_ce_words = {CE_WORDS * APB_DATA_W{1'b0}};
    csr_pref_ctrl_words = {INDEX_WORDS * APB_DATA_W{1'b0}};
    csr_pref_distance_words = {INDEX_WORDS * APB_DATA_W{1'b0}};
    csr_pref_counter_words = {PREF_WORDS * APB_DATA_W{1'b0}};
    for (part = 0; part < NUM_CORES; part = part + 1) begin
      csr_core_part_words[part*APB_DATA_W+CORE_PART_LSB+:PART_W] = csr_core_part_q[part*PART_W+:PART_W];
      csr_override_words[part*APB_DATA_W+OVERRIDE_MASK_LSB+:NUM_WAYS] =
          csr_override_mask_q[part*NUM_WAYS+:NUM_WAYS];
      csr_override_words[part*APB_DATA_W+OVERRIDE_EN_BIT] = csr_override_en_q[part];
      csr_floor_words[part*APB_DATA_W+FLOOR_LSB+:FLOOR_W] = csr_floor_q[part*FLOOR_W+:FLOOR_W];
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        csr_eff_mask_words[(bank*INDEX_WORDS+part)*APB_DATA_W+WAY_MASK_LSB+:NUM_WAYS] =
            part_eff_mask[(bank*NUM_CORES+part)*NUM_WAYS+:NUM_WAYS];
      end
      for (kind = 0; kind < PART_CNT_KINDS; kind = kind + 1) begin
        csr_counter_words[(part*4+kind)*APB_DATA_W+:APB_DATA_W] =
            cnt_value[(part*PART_CNT_KINDS+kind)*PART_CNT_W+:PART_CNT_W];
      end
      for (kind = 0; kind < STASH_CNT_KINDS; kind = kind + 1) begin
        csr_stash_counter_words[(part*4+kind)*APB_DATA_W+:APB_DATA_W] =
            cnt_stash_value[(part*STASH_CNT_KINDS+kind)*PART_CNT_W+:PART_CNT_W];
      end
      csr_pref_ctrl_words[part*APB_DATA_W+PREF_EN_BIT] = csr_pref_enable_q[part];
      csr_pref_ctrl_words[part*APB_DATA_W+PREF_MAX_LSB+:PREF_MAX_W] =
          csr_pref_max_q[part*PREF_DIST_W+:PREF_DIST_W];
      csr_pref_distance_words[part*APB_DATA_W+PREF_DISTANCE_LSB+:PREF_DISTANCE_W] =
          pf_distance[part*PREF_DIST_W+:PREF_DIST_W];
      csr_pref_distance_words[part*APB_DATA_W+PREF_STEP_LSB+:PREF_STEP_W] =
          part_pref_step[part*PREF_STEP_W+:PREF_STEP_W];
      for (kind = 0; kind < PREF_CNT_KINDS; kind = kind + 1) begin
        csr_pref_counter_words[(part*PREF_KIND_WORDS+kind)*APB_DATA_W+:APB_DATA_W] =
            cnt_pref_value[(part*PREF_CNT_KINDS+kind)*PART_CNT_W+:PART_CNT_W];
      end
    end
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      csr_way_enable_words[bank*APB_DATA_W+WAY_MASK_LSB+:NUM_WAYS] =
          mnt_way_enable[bank*NUM_WAYS+:NUM_WAYS];
      for (way = 0; way < NUM_WAYS; way = way + 1) begin
        csr_ce_words[(bank*(1<<CE_GROUP_W)+way/CE_COUNTS_PER_REG)*APB_DATA_W
            +(way%CE_COUNTS_PER_REG)*CE_COUNT_W+:CE_COUNT_W] =
            ras_ce_count[(bank*NUM_WAYS+way)*CE_COUNT_W+:CE_COUNT_W];
      end
    end
  end

  // Index the tables by address bits
  wire [4:0] csr_table_index = csr_addr[6:2];
  wire [CE_GROUP_W+BANK_REG_W-1:0] csr_ce_index = {csr_ce_bank, csr_ce_group};
  wire [APB_DATA_W-1:0] csr_core_part_word = csr_core_part_words[csr_index*APB_DATA_W+:APB_DATA_W];
  wire [APB_DATA_W-1:0] csr_override_word = csr_override_words[csr_index*APB_DATA_W+:APB_DATA_W];
  wire [APB_DATA_W-1:0] csr_floor_word = csr_floor_words[csr_index*APB_DATA_W+:APB_DATA_W];
  wire [APB_DATA_W-1:0] csr_eff_mask_word = csr_eff_mask_words[csr_table_index*APB_DATA_W+:APB_DATA_W];
  wire [APB_DATA_W-1:0] csr_counter_word = csr_counter_words[csr_table_index*APB_DATA_W+:APB_DATA_W];
  wire [APB_DATA_W-1:0] csr_stash_counter_word =
      csr_stash_counter_words[csr_table_index*APB_DATA_W+:APB_DATA_W];
  wire [APB_DATA_W-1:0] csr_way_enable_word =
      csr_way_enable_words[csr_enable_bank*APB_DATA_W+:APB_DATA_W];
  wire [APB_DATA_W-1:0] csr_ce_word = csr_ce_words[csr_ce_index*APB_DATA_W+:APB_DATA_W];
  wire [PREF_INDEX_W-1:0] csr_pref_index = csr_addr[PREF_INDEX_W+1:2];
  wire [APB_DATA_W-1:0] csr_pref_ctrl_word = csr_pref_ctrl_words[csr_index*APB_DATA_W+:APB_DATA_W];
  wire [APB_DATA_W-1:0] csr_pref_distance_word =
      csr_pref_distance_words[csr_index*APB_DATA_W+:APB_DATA_W];
  wire [APB_DATA_W-1:0] csr_pref_counter_word =
      csr_pref_counter_words[csr_pref_index*APB_DATA_W+:APB_DATA_W];

  // OR the selected words
  reg [APB_DATA_W-1:0] csr_rdata_next;
  wire csr_slverr_next = !csr_aligned || !csr_mapped;
  always @(*) begin
    csr_rdata_next = {APB_DATA_W{1'b0}};
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_id, LT_ID_VALUE);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_version, LT_VERSION_VALUE);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_config, csr_config_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_ctrl, csr_ctrl_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_status, csr_status_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_irq_status, csr_irq_status_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_irq_enable, csr_irq_enable_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_prot_status, csr_prot_status_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_prot_info, csr_prot_info_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_epoch, csr_epoch_q);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_part_status, csr_part_status_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_umon_drops, umon_drops);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_scrub, csr_scrub_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_threshold, csr_threshold_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_errlog_status, csr_errlog_status_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_errlog_data0, ras_errlog_data0);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_errlog_data1, ras_errlog_data1);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_maint_cmd, csr_maint_cmd_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_maint_lo, csr_maint_addr_lo_q);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_maint_hi, csr_maint_hi_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_maint_setway, csr_maint_setway_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_maint_status, csr_maint_status_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_counter_ctrl, csr_counter_ctrl_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_stash_ctrl, csr_stash_ctrl_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_core_part, csr_core_part_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_override, csr_override_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_floor, csr_floor_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_eff_mask, csr_eff_mask_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_counter, csr_counter_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_stash_counter, csr_stash_counter_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_way_enable, csr_way_enable_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_ce_count, csr_ce_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_pref_ctrl, csr_pref_ctrl_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_pref_distance, csr_pref_distance_word);
    csr_rdata_next = csr_rdata_next | csr_pick(csr_sel_pref_counter, csr_pref_counter_word);
  end

  // Capture the read while the slave is selected
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rdata_q  <= {APB_DATA_W{1'b0}};
      csr_slverr_q <= 1'b0;
    end else begin
      if (apb_psel) begin
        csr_rdata_q  <= csr_slverr_next ? {APB_DATA_W{1'b0}} : csr_rdata_next;
        csr_slverr_q <= csr_slverr_next;
      end
    end
  end

  assign apb_pready  = csr_access && csr_ready;
  assign apb_prdata  = csr_rdata_q;
  assign apb_pslverr = csr_done && csr_slverr_q;

  // Control and configuration registers
  integer core;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_part_en_q <= 1'b0;
      csr_umon_en_q <= 1'b0;
      csr_irq_enable_q <= {IRQ_W{1'b0}};
      for (core = 0; core < NUM_CORES; core = core + 1) begin
        csr_core_part_q[core*PART_W+:PART_W] <= core[PART_W-1:0];
        csr_floor_q[core*FLOOR_W+:FLOOR_W]   <= FLOOR_RESET;
      end
      csr_override_mask_q <= {NUM_CORES * NUM_WAYS{1'b0}};
      csr_override_en_q <= {NUM_CORES{1'b0}};
      csr_epoch_q <= EPOCH_RESET;
      csr_scrub_en_q <= 1'b0;
      csr_scrub_interval_q <= SCRUB_INTERVAL_RESET;
      csr_ce_threshold_q <= {CE_THRESHOLD_W{1'b0}};
      csr_maint_op_q <= {MAINT_OP_W{1'b0}};
      csr_maint_part_q <= {MAINT_PART_W{1'b0}};
      csr_maint_addr_lo_q <= {APB_DATA_W{1'b0}};
      csr_maint_addr_hi_q <= {MAINT_ADDR_HI_W{1'b0}};
      csr_maint_set_q <= {MAINT_SET_W{1'b0}};
      csr_maint_way_q <= {MAINT_WAY_W{1'b0}};
      csr_maint_bank_q <= {MAINT_BANK_W{1'b0}};
      csr_counter_freeze_q <= 1'b0;
      csr_stash_enable_q <= {NUM_CORES{1'b0}};
      csr_pref_enable_q <= {NUM_CORES{1'b0}};
      csr_pref_max_q <= {NUM_CORES * PREF_DIST_W{1'b0}};
    end else begin
      if (csr_write) begin
        if (csr_sel_ctrl) begin
          csr_part_en_q <= csr_wdata[CTRL_PART_EN];
          csr_umon_en_q <= csr_wdata[CTRL_UMON_EN];
        end
        if (csr_sel_irq_enable) csr_irq_enable_q <= csr_wdata[IRQ_W-1:0];
        if (csr_sel_epoch) csr_epoch_q <= csr_wdata;
        if (csr_sel_scrub) begin
          csr_scrub_en_q <= csr_wdata[SCRUB_EN_BIT];
          csr_scrub_interval_q <= csr_wdata[SCRUB_INTERVAL_LSB+:SCRUB_INTERVAL_W];
        end
        if (csr_sel_threshold) csr_ce_threshold_q <= csr_wdata[CE_THRESHOLD_LSB+:CE_THRESHOLD_W];
        if (csr_sel_maint_cmd) begin
          csr_maint_op_q   <= csr_wdata[MAINT_OP_LSB+:MAINT_OP_W];
          csr_maint_part_q <= csr_wdata[MAINT_PART_LSB+:MAINT_PART_W];
        end
        if (csr_sel_maint_lo) csr_maint_addr_lo_q <= csr_wdata & MAINT_LO_MASK;
        if (csr_sel_maint_hi) csr_maint_addr_hi_q <= csr_wdata[MAINT_ADDR_HI_W-1:0] & MAINT_HI_MASK;
        if (csr_sel_maint_setway) begin
          csr_maint_set_q  <= csr_wdata[MAINT_SET_LSB+:MAINT_SET_W];
          csr_maint_way_q  <= csr_wdata[MAINT_WAY_LSB+:MAINT_WAY_W];
          csr_maint_bank_q <= csr_wdata[MAINT_BANK_LSB+:MAINT_BANK_W];
        end
        if (csr_sel_counter_ctrl) csr_counter_freeze_q <= csr_wdata[COUNTER_FREEZE_BIT];
        if (csr_sel_stash_ctrl) csr_stash_enable_q <= csr_wdata[STASH_ENABLE_LSB+:NUM_CORES];
        for (core = 0; core < NUM_CORES; core = core + 1) begin
          if (csr_index == core[INDEX_REG_W-1:0]) begin
            if (csr_sel_core_part && ({1'b0, csr_wdata[CORE_PART_LSB+:CORE_PART_W]} < CORE_LIMIT))
              csr_core_part_q[core*PART_W+:PART_W] <= csr_wdata[CORE_PART_LSB+:PART_W];
            if (csr_sel_override) begin
              csr_override_mask_q[core*NUM_WAYS+:NUM_WAYS] <= csr_wdata[OVERRIDE_MASK_LSB+:NUM_WAYS];
              csr_override_en_q[core] <= csr_wdata[OVERRIDE_EN_BIT];
            end
            if (csr_sel_floor) csr_floor_q[core*FLOOR_W+:FLOOR_W] <= csr_wdata[FLOOR_LSB+:FLOOR_W];
            if (csr_sel_pref_ctrl) begin
              csr_pref_enable_q[core] <= csr_wdata[PREF_EN_BIT];
              csr_pref_max_q[core*PREF_DIST_W+:PREF_DIST_W] <= csr_wdata[PREF_MAX_LSB+:PREF_MAX_W];
            end
          end
        end
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The address registers mask their bits at and above LA_W, so the top of this vector is always zero.
  wire [APB_DATA_W+MAINT_ADDR_HI_W-1:0] csr_maint_addr_full = {
    csr_maint_addr_hi_q, csr_maint_addr_lo_q
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Register levels to the units
  assign csr_core_part = csr_core_part_q;
  assign csr_part_en = csr_part_en_q;
  assign csr_umon_en = csr_umon_en_q;
  assign csr_override_en = csr_override_en_q;
  assign csr_override_mask = csr_override_mask_q;
  assign csr_floor = csr_floor_q;
  assign csr_epoch_len = csr_epoch_q;
  assign csr_counter_freeze = csr_counter_freeze_q;
  assign csr_stash_enable = csr_stash_enable_q;
  assign csr_pref_enable = csr_pref_enable_q;
  assign csr_pref_max = csr_pref_max_q;
  assign csr_scrub_en = csr_scrub_en_q;
  assign csr_scrub_interval = csr_scrub_interval_q;
  assign csr_ce_threshold = csr_ce_threshold_q;
  assign csr_maint_addr = csr_maint_addr_full[LA_W-1:0];
  assign csr_maint_set = csr_maint_set_q;
  assign csr_maint_way = csr_maint_way_q;
  assign csr_maint_bank = csr_maint_bank_q;

  // Pulses in the cycle the write completes, so a read that follows sees the unit's new state
  assign csr_epoch_restart = csr_write && csr_sel_epoch;
  assign csr_counter_clear = csr_write && csr_sel_counter_ctrl && csr_wdata[COUNTER_CLEAR_BIT];
  assign csr_errlog_pop = csr_write && csr_sel_errlog_pop;
  assign csr_errlog_ovf_clear = csr_write && csr_sel_errlog_status && csr_wdata[ERRLOG_OVERFLOW_BIT];
  assign csr_ce_clear = csr_write && csr_sel_ce_count && csr_ce_bank_ok;
  assign csr_ce_clear_bank = csr_ce_bank[BANK_W-1:0];
  assign csr_ce_clear_group = csr_ce_group;
  assign csr_way_enable_wr = csr_write && csr_sel_way_enable && csr_way_bank_ok;
  assign csr_way_enable_bank = csr_enable_bank[BANK_W-1:0];
  assign csr_way_enable_data = csr_wdata[WAY_MASK_LSB+:NUM_WAYS];
  assign csr_maint_done_clear = csr_write && csr_sel_maint_status && csr_wdata[MAINT_STATUS_DONE_BIT];
  assign csr_maint_rej_clear = csr_write && csr_sel_maint_status
      && csr_wdata[MAINT_STATUS_REJECTED_BIT];

  // Start a command with the operation and partition of the same write
  wire csr_cmd_write = csr_write && csr_sel_maint_cmd;
  assign csr_maint_start = csr_cmd_write && csr_wdata[MAINT_START_BIT];
  assign csr_maint_op = csr_cmd_write ? csr_wdata[MAINT_OP_LSB+:MAINT_OP_W] : csr_maint_op_q;
  assign csr_maint_part = csr_cmd_write ? csr_wdata[MAINT_PART_LSB+:MAINT_PART_W] : csr_maint_part_q;

  // Collect protocol errors of every source
  reg [IRQ_W-1:0] csr_irq_set;
  reg [PROT_ERR_W-1:0] csr_prot_set;
  reg [PROT_ERR_W-1:0] csr_bank_prot;
  integer source;
  always @(*) begin
    csr_bank_prot = {PROT_ERR_W{1'b0}};
    for (source = 0; source < NUM_BANKS; source = source + 1) begin
      csr_bank_prot = csr_bank_prot | bk_prot_err[source*PROT_ERR_W+:PROT_ERR_W];
    end
    csr_prot_set = fab_prot_err | csr_bank_prot;
    if (ig_prot_err_valid != {NUM_CORES{1'b0}}) csr_prot_set[PROT_PACK_NO_ENTRY] = 1'b1;
    csr_irq_set = ras_irq_set;
    csr_irq_set[IRQ_PROTOCOL] = (csr_prot_set != {PROT_ERR_W{1'b0}});
    csr_irq_set[IRQ_MAINT_DONE] = mnt_done_set;
  end

  // Pick the error that PROT_ERR_INFO records: a fill beat, a COMP, a PACK of the lowest core, a bank,
  // then a stash
  reg [PROT_INFO_ID_W-1:0] csr_info_id;
  reg [PROT_INFO_CORE_W-1:0] csr_info_core;
  reg [PROT_INFO_CAUSE_W-1:0] csr_info_cause;
  always @(*) begin
    csr_info_id = {PROT_INFO_ID_W{1'b0}};
    csr_info_core = {PROT_INFO_CORE_W{1'b0}};
    csr_info_cause = {PROT_INFO_CAUSE_W{1'b0}};
    if (fab_prot_err[PROT_STASH_BAD_PART]) begin
      csr_info_id = fab_prot_snp_id;
      csr_info_cause = PROT_STASH_BAD_PART[PROT_INFO_CAUSE_W-1:0];
    end
    for (source = PROT_ERR_W - 1; source >= 0; source = source - 1) begin
      if (csr_bank_prot[source]) begin
        csr_info_id = {PROT_INFO_ID_W{1'b0}};
        csr_info_cause = source[PROT_INFO_CAUSE_W-1:0];
      end
    end
    for (source = NUM_CORES - 1; source >= 0; source = source - 1) begin
      if (ig_prot_err_valid[source]) begin
        csr_info_id = {
          {(PROT_INFO_ID_W - PRB_ID_W) {1'b0}}, ig_prot_err_id[source*PRB_ID_W+:PRB_ID_W]
        };
        csr_info_core = source[PROT_INFO_CORE_W-1:0];
        csr_info_cause = PROT_PACK_NO_ENTRY[PROT_INFO_CAUSE_W-1:0];
      end
    end
    if (fab_prot_err[PROT_COMP_NO_ENTRY]) begin
      csr_info_id = {{(PROT_INFO_ID_W - FTXN_W) {1'b0}}, fab_prot_comp_id};
      csr_info_core = {PROT_INFO_CORE_W{1'b0}};
      csr_info_cause = PROT_COMP_NO_ENTRY[PROT_INFO_CAUSE_W-1:0];
    end
    if (fab_prot_err[PROT_FUP_NO_ENTRY] || fab_prot_err[PROT_FUP_BAD_BEAT]) begin
      csr_info_id = {{(PROT_INFO_ID_W - FTXN_W) {1'b0}}, fab_prot_fill_id};
      csr_info_core = {PROT_INFO_CORE_W{1'b0}};
      csr_info_cause = fab_prot_err[PROT_FUP_NO_ENTRY] ? PROT_FUP_NO_ENTRY[PROT_INFO_CAUSE_W-1:0]
                                                       : PROT_FUP_BAD_BEAT[PROT_INFO_CAUSE_W-1:0];
    end
  end

  // Clear W1C bits, and let a new event win over the clear
  wire [IRQ_W-1:0] csr_irq_clear =
      (csr_write && csr_sel_irq_status) ? apb_pwdata[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire [PROT_ERR_W-1:0] csr_prot_clear =
      (csr_write && csr_sel_prot_status) ? apb_pwdata[PROT_ERR_W-1:0] : {PROT_ERR_W{1'b0}};
  wire [PROT_ERR_W-1:0] csr_prot_status_next = (csr_prot_status_q & ~csr_prot_clear) | csr_prot_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_irq_status_q <= {IRQ_W{1'b0}};
      csr_prot_status_q <= {PROT_ERR_W{1'b0}};
      csr_prot_valid_q <= 1'b0;
      csr_prot_id_q <= {PROT_INFO_ID_W{1'b0}};
      csr_prot_core_q <= {PROT_INFO_CORE_W{1'b0}};
      csr_prot_cause_q <= {PROT_INFO_CAUSE_W{1'b0}};
    end else begin
      csr_irq_status_q  <= (csr_irq_status_q & ~csr_irq_clear) | csr_irq_set;
      csr_prot_status_q <= csr_prot_status_next;
      if (csr_prot_status_next == {PROT_ERR_W{1'b0}}) begin
        csr_prot_valid_q <= 1'b0;
        csr_prot_id_q <= {PROT_INFO_ID_W{1'b0}};
        csr_prot_core_q <= {PROT_INFO_CORE_W{1'b0}};
        csr_prot_cause_q <= {PROT_INFO_CAUSE_W{1'b0}};
      end else if (!csr_prot_valid_q) begin
        csr_prot_valid_q <= 1'b1;
        csr_prot_id_q <= csr_info_id;
        csr_prot_core_q <= csr_info_core;
        csr_prot_cause_q <= csr_info_cause;
      end
    end
  end

  assign irq_err = ((csr_irq_status_q & csr_irq_enable_q) != {IRQ_W{1'b0}});

endmodule
