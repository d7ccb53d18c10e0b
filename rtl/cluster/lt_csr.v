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
    bk_err_valid,
    bk_err_class,
    bk_err_dropped,
    bk_prot_err,
    fab_prot_err,
    fab_prot_fill_id,
    fab_prot_comp_id,
    ig_prot_err_valid,
    ig_prot_err_id,
    csr_core_part,
    csr_eff_mask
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
  input wire [NUM_BANKS-1:0] bk_err_valid;
  input wire [NUM_BANKS*ERR_CLASS_W-1:0] bk_err_class;
  input wire [NUM_BANKS-1:0] bk_err_dropped;
  input wire [NUM_BANKS*PROT_ERR_W-1:0] bk_prot_err;
  input wire [PROT_ERR_W-1:0] fab_prot_err;
  input wire [FTXN_W-1:0] fab_prot_fill_id;
  input wire [FTXN_W-1:0] fab_prot_comp_id;
  input wire [NUM_CORES-1:0] ig_prot_err_valid;
  input wire [NUM_CORES*PRB_ID_W-1:0] ig_prot_err_id;
  output wire [NUM_CORES*PART_W-1:0] csr_core_part;
  output wire [EFF_MASK_W-1:0] csr_eff_mask;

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
  reg [NUM_BANKS*NUM_WAYS-1:0] csr_way_enable_q;
  reg [MAINT_OP_W-1:0] csr_maint_op_q;
  reg [MAINT_PART_W-1:0] csr_maint_part_q;
  reg [APB_DATA_W-1:0] csr_maint_addr_lo_q;
  reg [MAINT_ADDR_HI_W-1:0] csr_maint_addr_hi_q;
  reg [MAINT_SET_W-1:0] csr_maint_set_q;
  reg [MAINT_WAY_W-1:0] csr_maint_way_q;
  reg [MAINT_BANK_W-1:0] csr_maint_bank_q;
  reg csr_counter_freeze_q;
  reg [EFF_MASK_W-1:0] csr_eff_mask_q;
  reg [NUM_CORES-1:0] csr_fallback_q;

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
  wire csr_sel_errlog = (csr_addr == REG_ERRLOG_STATUS) || (csr_addr == REG_ERRLOG_DATA0)
      || (csr_addr == REG_ERRLOG_DATA1) || (csr_addr == REG_ERRLOG_POP);
  wire csr_sel_maint_cmd = (csr_addr == REG_MAINT_CMD);
  wire csr_sel_maint_lo = (csr_addr == REG_MAINT_ADDR_LO);
  wire csr_sel_maint_hi = (csr_addr == REG_MAINT_ADDR_HI);
  wire csr_sel_maint_setway = (csr_addr == REG_MAINT_SETWAY);
  wire csr_sel_maint_status = (csr_addr == REG_MAINT_STATUS);
  wire csr_sel_counter_ctrl = (csr_addr == REG_COUNTER_CTRL);

  // Decode indexed registers
  wire [INDEX_REG_W-1:0] csr_index = csr_addr[INDEX_REG_W+1:2];
  wire [BANK_REG_W-1:0] csr_mask_bank = csr_addr[6:5];
  wire [BANK_REG_W-1:0] csr_enable_bank = csr_addr[3:2];
  wire csr_sel_core_part = (csr_addr[APB_ADDR_W-1:5] == REG_CORE_PART_BASE[APB_ADDR_W-1:5]);
  wire csr_sel_override = (csr_addr[APB_ADDR_W-1:5] == REG_PART_OVERRIDE_BASE[APB_ADDR_W-1:5]);
  wire csr_sel_floor = (csr_addr[APB_ADDR_W-1:5] == REG_PART_FLOOR_BASE[APB_ADDR_W-1:5]);
  wire csr_sel_eff_mask = (csr_addr[APB_ADDR_W-1:7] == REG_EFF_MASK_BASE[APB_ADDR_W-1:7]);
  wire csr_sel_way_enable = (csr_addr[APB_ADDR_W-1:4] == REG_WAY_ENABLE_BASE[APB_ADDR_W-1:4]);
  wire csr_sel_counter = (csr_addr[APB_ADDR_W-1:7] == REG_PART_COUNTER_BASE[APB_ADDR_W-1:7]);
  wire csr_sel_ce_count = (csr_addr[APB_ADDR_W-1:6] == REG_CE_COUNT_BASE[APB_ADDR_W-1:6]);

  // Registers of units outside this design read their reset value of zero
  wire csr_sel_zero = csr_sel_umon_drops || csr_sel_errlog || csr_sel_maint_status || csr_sel_counter
      || csr_sel_ce_count;
  wire csr_mapped = csr_sel_id || csr_sel_version || csr_sel_config || csr_sel_ctrl || csr_sel_status
      || csr_sel_irq_status || csr_sel_irq_enable || csr_sel_prot_status || csr_sel_prot_info
      || csr_sel_epoch || csr_sel_part_status || csr_sel_scrub || csr_sel_threshold
      || csr_sel_maint_cmd || csr_sel_maint_lo || csr_sel_maint_hi || csr_sel_maint_setway
      || csr_sel_counter_ctrl || csr_sel_core_part || csr_sel_override || csr_sel_floor
      || csr_sel_eff_mask || csr_sel_way_enable || csr_sel_zero;

  // Effective masks and fallback flags from the current registers
  reg [EFF_MASK_W-1:0] csr_eff_mask_next;
  reg [NUM_CORES-1:0] csr_fallback_next;
  reg [NUM_WAYS-1:0] csr_enabled_ways;
  reg [NUM_WAYS-1:0] csr_override_ways;
  reg csr_use_override;
  integer part;
  integer bank;
  always @(*) begin
    csr_eff_mask_next = {EFF_MASK_W{1'b0}};
    csr_fallback_next = {NUM_CORES{1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      csr_enabled_ways = csr_way_enable_q[bank*NUM_WAYS+:NUM_WAYS];
      for (part = 0; part < NUM_CORES; part = part + 1) begin
        csr_override_ways = csr_override_mask_q[part*NUM_WAYS+:NUM_WAYS] & csr_enabled_ways;
        csr_use_override  = csr_part_en_q && csr_override_en_q[part];
        if (csr_use_override && (csr_override_ways == {NUM_WAYS{1'b0}}))
          csr_fallback_next[part] = 1'b1;
        if (csr_use_override && (csr_override_ways != {NUM_WAYS{1'b0}}))
          csr_eff_mask_next[(bank*NUM_CORES+part)*NUM_WAYS+:NUM_WAYS] = csr_override_ways;
        else csr_eff_mask_next[(bank*NUM_CORES+part)*NUM_WAYS+:NUM_WAYS] = csr_enabled_ways;
      end
    end
  end

  // Read data and slave error for the addressed register
  reg [APB_DATA_W-1:0] csr_rdata_next;
  wire csr_slverr_next = !csr_aligned || !csr_mapped;
  always @(*) begin
    csr_rdata_next = {APB_DATA_W{1'b0}};
    if (csr_sel_id) csr_rdata_next = LT_ID_VALUE;
    if (csr_sel_version) csr_rdata_next = LT_VERSION_VALUE;
    if (csr_sel_config) begin
      csr_rdata_next[CONFIG_CORES_LSB+:CONFIG_CORES_W] = NUM_CORES[CONFIG_CORES_W-1:0];
      csr_rdata_next[CONFIG_WAYS_LSB+:CONFIG_WAYS_W] = NUM_WAYS[CONFIG_WAYS_W-1:0];
      csr_rdata_next[CONFIG_BANKS_LSB+:CONFIG_BANKS_W] = NUM_BANKS[CONFIG_BANKS_W-1:0];
      csr_rdata_next[CONFIG_SETS_LOG2_LSB+:CONFIG_SETS_LOG2_W] = SET_W[CONFIG_SETS_LOG2_W-1:0];
      csr_rdata_next[CONFIG_MSHRS_LSB+:CONFIG_MSHRS_W] = MSHRS_PER_BANK[CONFIG_MSHRS_W-1:0];
      csr_rdata_next[CONFIG_PA_WIDTH_LSB+:CONFIG_PA_WIDTH_W] = PA_WIDTH[CONFIG_PA_WIDTH_W-1:0];
    end
    if (csr_sel_ctrl) begin
      csr_rdata_next[CTRL_PART_EN] = csr_part_en_q;
      csr_rdata_next[CTRL_UMON_EN] = csr_umon_en_q;
    end
    if (csr_sel_status) begin
      csr_rdata_next[STATUS_INIT_DONE] = bk_init_done;
      csr_rdata_next[STATUS_FCOH_REQ]  = fab_coh_req;
      csr_rdata_next[STATUS_FCOH_ACK]  = fab_coh_ack;
    end
    if (csr_sel_irq_status) csr_rdata_next[IRQ_W-1:0] = csr_irq_status_q;
    if (csr_sel_irq_enable) csr_rdata_next[IRQ_W-1:0] = csr_irq_enable_q;
    if (csr_sel_prot_status) csr_rdata_next[PROT_ERR_W-1:0] = csr_prot_status_q;
    if (csr_sel_prot_info) begin
      csr_rdata_next[PROT_INFO_ID_LSB+:PROT_INFO_ID_W] = csr_prot_id_q;
      csr_rdata_next[PROT_INFO_CORE_LSB+:PROT_INFO_CORE_W] = csr_prot_core_q;
      csr_rdata_next[PROT_INFO_CAUSE_LSB+:PROT_INFO_CAUSE_W] = csr_prot_cause_q;
      csr_rdata_next[PROT_INFO_VALID_BIT] = csr_prot_valid_q;
    end
    if (csr_sel_epoch) csr_rdata_next = csr_epoch_q;
    if (csr_sel_part_status) csr_rdata_next[PART_STATUS_FALLBACK_LSB+:NUM_CORES] = csr_fallback_q;
    if (csr_sel_scrub) begin
      csr_rdata_next[SCRUB_EN_BIT] = csr_scrub_en_q;
      csr_rdata_next[SCRUB_INTERVAL_LSB+:SCRUB_INTERVAL_W] = csr_scrub_interval_q;
    end
    if (csr_sel_threshold) csr_rdata_next[CE_THRESHOLD_LSB+:CE_THRESHOLD_W] = csr_ce_threshold_q;
    if (csr_sel_maint_cmd) begin
      csr_rdata_next[MAINT_OP_LSB+:MAINT_OP_W] = csr_maint_op_q;
      csr_rdata_next[MAINT_PART_LSB+:MAINT_PART_W] = csr_maint_part_q;
    end
    if (csr_sel_maint_lo) csr_rdata_next = csr_maint_addr_lo_q;
    if (csr_sel_maint_hi) csr_rdata_next[MAINT_ADDR_HI_W-1:0] = csr_maint_addr_hi_q;
    if (csr_sel_maint_setway) begin
      csr_rdata_next[MAINT_SET_LSB+:MAINT_SET_W]   = csr_maint_set_q;
      csr_rdata_next[MAINT_WAY_LSB+:MAINT_WAY_W]   = csr_maint_way_q;
      csr_rdata_next[MAINT_BANK_LSB+:MAINT_BANK_W] = csr_maint_bank_q;
    end
    if (csr_sel_counter_ctrl) csr_rdata_next[COUNTER_FREEZE_BIT] = csr_counter_freeze_q;
    for (part = 0; part < NUM_CORES; part = part + 1) begin
      if (csr_index == part[INDEX_REG_W-1:0]) begin
        if (csr_sel_core_part)
          csr_rdata_next[CORE_PART_LSB+:PART_W] = csr_core_part_q[part*PART_W+:PART_W];
        if (csr_sel_override) begin
          csr_rdata_next[OVERRIDE_MASK_LSB+:NUM_WAYS] = csr_override_mask_q[part*NUM_WAYS+:NUM_WAYS];
          csr_rdata_next[OVERRIDE_EN_BIT] = csr_override_en_q[part];
        end
        if (csr_sel_floor) csr_rdata_next[FLOOR_LSB+:FLOOR_W] = csr_floor_q[part*FLOOR_W+:FLOOR_W];
        for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
          if (csr_sel_eff_mask && (csr_mask_bank == bank[BANK_REG_W-1:0]))
            csr_rdata_next[WAY_MASK_LSB+:NUM_WAYS] =
                csr_eff_mask_q[(bank*NUM_CORES+part)*NUM_WAYS+:NUM_WAYS];
        end
      end
    end
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      if (csr_sel_way_enable && (csr_enable_bank == bank[BANK_REG_W-1:0]))
        csr_rdata_next[WAY_MASK_LSB+:NUM_WAYS] = csr_way_enable_q[bank*NUM_WAYS+:NUM_WAYS];
    end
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

  // Keep the lowest enabled way when a write would disable every way of a bank
  reg [NUM_BANKS*NUM_WAYS-1:0] csr_way_enable_next;
  reg [NUM_WAYS-1:0] csr_enable_old;
  reg [NUM_WAYS-1:0] csr_enable_keep;
  integer way;
  always @(*) begin
    csr_way_enable_next = csr_way_enable_q;
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      csr_enable_old  = csr_way_enable_q[bank*NUM_WAYS+:NUM_WAYS];
      csr_enable_keep = {NUM_WAYS{1'b0}};
      for (way = NUM_WAYS - 1; way >= 0; way = way - 1) begin
        if (csr_enable_old[way]) begin
          csr_enable_keep = {NUM_WAYS{1'b0}};
          csr_enable_keep[way] = 1'b1;
        end
      end
      if (csr_write && csr_sel_way_enable && (csr_enable_bank == bank[BANK_REG_W-1:0])) begin
        if (csr_wdata[WAY_MASK_LSB+:NUM_WAYS] == {NUM_WAYS{1'b0}})
          csr_way_enable_next[bank*NUM_WAYS+:NUM_WAYS] = csr_enable_keep;
        else csr_way_enable_next[bank*NUM_WAYS+:NUM_WAYS] = csr_wdata[WAY_MASK_LSB+:NUM_WAYS];
      end
    end
  end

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
      csr_way_enable_q <= {NUM_BANKS * NUM_WAYS{1'b1}};
      csr_maint_op_q <= {MAINT_OP_W{1'b0}};
      csr_maint_part_q <= {MAINT_PART_W{1'b0}};
      csr_maint_addr_lo_q <= {APB_DATA_W{1'b0}};
      csr_maint_addr_hi_q <= {MAINT_ADDR_HI_W{1'b0}};
      csr_maint_set_q <= {MAINT_SET_W{1'b0}};
      csr_maint_way_q <= {MAINT_WAY_W{1'b0}};
      csr_maint_bank_q <= {MAINT_BANK_W{1'b0}};
      csr_counter_freeze_q <= 1'b0;
    end else begin
      csr_way_enable_q <= csr_way_enable_next;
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
        for (core = 0; core < NUM_CORES; core = core + 1) begin
          if (csr_index == core[INDEX_REG_W-1:0]) begin
            if (csr_sel_core_part && ({1'b0, csr_wdata[CORE_PART_LSB+:CORE_PART_W]} < CORE_LIMIT))
              csr_core_part_q[core*PART_W+:PART_W] <= csr_wdata[CORE_PART_LSB+:PART_W];
            if (csr_sel_override) begin
              csr_override_mask_q[core*NUM_WAYS+:NUM_WAYS] <= csr_wdata[OVERRIDE_MASK_LSB+:NUM_WAYS];
              csr_override_en_q[core] <= csr_wdata[OVERRIDE_EN_BIT];
            end
            if (csr_sel_floor) csr_floor_q[core*FLOOR_W+:FLOOR_W] <= csr_wdata[FLOOR_LSB+:FLOOR_W];
          end
        end
      end
    end
  end

  // Register the masks sent to the banks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_eff_mask_q <= {EFF_MASK_W{1'b1}};
      csr_fallback_q <= {NUM_CORES{1'b0}};
    end else begin
      csr_eff_mask_q <= csr_eff_mask_next;
      csr_fallback_q <= csr_fallback_next;
    end
  end

  assign csr_core_part = csr_core_part_q;
  assign csr_eff_mask  = csr_eff_mask_q;

  // Collect error events of every bank
  reg [IRQ_W-1:0] csr_irq_set;
  reg [PROT_ERR_W-1:0] csr_prot_set;
  reg [PROT_ERR_W-1:0] csr_bank_prot;
  integer source;
  always @(*) begin
    csr_irq_set   = {IRQ_W{1'b0}};
    csr_bank_prot = {PROT_ERR_W{1'b0}};
    for (source = 0; source < NUM_BANKS; source = source + 1) begin
      if (bk_err_valid[source]) begin
        case (bk_err_class[source*ERR_CLASS_W+:ERR_CLASS_W])
          ERR_CORRECTABLE: csr_irq_set[IRQ_CORRECTABLE] = 1'b1;
          ERR_UE_RECOVERED: csr_irq_set[IRQ_UE_RECOVERED] = 1'b1;
          ERR_UE_POISONED: csr_irq_set[IRQ_UE_POISONED] = 1'b1;
          ERR_UE_UNCONTAINED: csr_irq_set[IRQ_UE_UNCONTAINED] = 1'b1;
          default: csr_irq_set[IRQ_WAY_DISABLED] = 1'b1;
        endcase
      end
      if (bk_err_dropped[source]) csr_irq_set[IRQ_LOG_OVERFLOW] = 1'b1;
      csr_bank_prot = csr_bank_prot | bk_prot_err[source*PROT_ERR_W+:PROT_ERR_W];
    end
    csr_prot_set = fab_prot_err | csr_bank_prot;
    if (ig_prot_err_valid != {NUM_CORES{1'b0}}) csr_prot_set[PROT_PACK_NO_ENTRY] = 1'b1;
    if (csr_prot_set != {PROT_ERR_W{1'b0}}) csr_irq_set[IRQ_PROTOCOL] = 1'b1;
  end

  // Pick the error that PROT_ERR_INFO records: a fill beat, a COMP, a PACK of the lowest core, then a bank
  reg [PROT_INFO_ID_W-1:0] csr_info_id;
  reg [PROT_INFO_CORE_W-1:0] csr_info_core;
  reg [PROT_INFO_CAUSE_W-1:0] csr_info_cause;
  always @(*) begin
    csr_info_id = {PROT_INFO_ID_W{1'b0}};
    csr_info_core = {PROT_INFO_CORE_W{1'b0}};
    csr_info_cause = {PROT_INFO_CAUSE_W{1'b0}};
    for (source = PROT_ERR_W - 1; source >= 0; source = source - 1) begin
      if (csr_bank_prot[source]) csr_info_cause = source[PROT_INFO_CAUSE_W-1:0];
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
