// Way partitioning

module lt_part (
    clk,
    rst_n,
    csr_part_en,
    csr_umon_en,
    csr_override_en,
    csr_override_mask,
    csr_floor,
    csr_epoch_len,
    csr_epoch_restart,
    csr_core_part,
    mnt_alloc_ways,
    umon_hit_count,
    part_halve,
    part_eff_mask,
    part_fallback,
    part_epochs,
    part_busy,
    part_pref_step
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the partitioning uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam GAIN_W = UMON_CNT_W + CORE_W;
  localparam TABLE_W = NUM_CORES * NUM_WAYS * GAIN_W;
  localparam COUNT_BLOCK_W = NUM_CORES * NUM_WAYS * UMON_CNT_W;
  localparam MASK_W = NUM_CORES * NUM_WAYS;
  localparam EFF_MASK_W = NUM_BANKS * MASK_W;
  localparam EPOCH_W = APB_DATA_W;
  localparam EPOCHS_W = PART_STATUS_EPOCHS_W;
  localparam POS_W = WAY_W + 1;
  localparam HIT_SUM_W = GAIN_W + POS_W;
  localparam PRODUCT_W = GAIN_W + POS_W;
  localparam SCALED_W = PRODUCT_W + 3;
  localparam STEP_BLOCK_W = NUM_CORES * PREF_STEP_W;

  input wire clk;
  input wire rst_n;
  input wire csr_part_en;
  input wire csr_umon_en;
  input wire [NUM_CORES-1:0] csr_override_en;
  input wire [NUM_CORES*NUM_WAYS-1:0] csr_override_mask;
  input wire [NUM_CORES*FLOOR_W-1:0] csr_floor;
  input wire [EPOCH_W-1:0] csr_epoch_len;
  input wire csr_epoch_restart;
  input wire [NUM_CORES*PART_W-1:0] csr_core_part;
  input wire [NUM_BANKS*NUM_WAYS-1:0] mnt_alloc_ways;
  input wire [COUNT_BLOCK_W-1:0] umon_hit_count;
  output wire part_halve;
  output wire [EFF_MASK_W-1:0] part_eff_mask;
  output wire [NUM_CORES-1:0] part_fallback;
  output wire [EPOCHS_W-1:0] part_epochs;
  output wire part_busy;
  output wire [STEP_BLOCK_W-1:0] part_pref_step;

  // Epoch timer, restarted one cycle after a write so that it loads the new length
  reg [EPOCH_W-1:0] part_timer_q;
  reg part_restart_q;
  wire [EPOCH_W-1:0] part_epoch_len = (csr_epoch_len < EPOCH_MIN) ? EPOCH_MIN : csr_epoch_len;
  wire part_timer_end = (part_timer_q == {EPOCH_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_restart_q <= 1'b0;
      part_timer_q   <= EPOCH_RESET - 1'b1;
    end else begin
      part_restart_q <= csr_epoch_restart;
      if (part_restart_q || part_timer_end) part_timer_q <= part_epoch_len - 1'b1;
      else part_timer_q <= part_timer_q - 1'b1;
    end
  end

  // The throttle runs at every timer end while the monitors are on, and the allocation only with
  // partitioning on as well. Both share the sum of the counters.
  wire part_timer_done = part_timer_end && !part_restart_q;
  wire part_epoch_end = part_timer_done && csr_part_en && csr_umon_en;
  wire part_thr_start = part_timer_done && csr_umon_en;

  // Enabled ways per bank as the last cycle saw them
  reg [NUM_BANKS*NUM_WAYS-1:0] part_ways_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) part_ways_q <= {NUM_BANKS * NUM_WAYS{1'b1}};
    else part_ways_q <= mnt_alloc_ways;
  end

  // Sequence: sum the counters per partition, halve them after an epoch, run the banks
  reg part_sum_busy_q;
  reg part_run_q;
  reg part_run_epoch_q;
  reg part_any_epoch_q;
  reg [POS_W-1:0] part_sum_pos_q;
  reg [NUM_BANKS-1:0] part_run_banks_q;
  reg [NUM_BANKS-1:0] part_rerun;
  reg [NUM_BANKS-1:0] part_bank_start;
  wire [NUM_BANKS-1:0] part_bank_busy;
  wire [NUM_BANKS-1:0] part_bank_mask_valid;
  wire [NUM_BANKS*MASK_W-1:0] part_bank_mask;
  reg part_sum_done;
  reg [EPOCHS_W-1:0] part_epochs_q;

  integer bank;
  always @(*) begin
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      part_rerun[bank] = (mnt_alloc_ways[bank*NUM_WAYS+:NUM_WAYS] !=
          part_ways_q[bank*NUM_WAYS+:NUM_WAYS]) && csr_part_en && csr_umon_en &&
          (part_any_epoch_q || part_run_q);
    end
    if (part_epoch_end) part_bank_start = {NUM_BANKS{1'b1}};
    else part_bank_start = part_rerun;
  end

  // The two-stage sum pipe has written the last position two cycles after issuing it
  localparam integer SUM_LAST_COUNT = NUM_WAYS + 1;
  localparam [POS_W-1:0] SUM_LAST = SUM_LAST_COUNT[POS_W-1:0];
  wire part_any_rerun = (part_rerun != {NUM_BANKS{1'b0}});
  wire part_sum_restart = part_thr_start || (part_any_rerun && !part_run_q);
  wire part_sum_last = part_sum_busy_q && (part_sum_pos_q == SUM_LAST);
  wire part_run_done = part_run_q && !part_sum_busy_q && !part_epoch_end && !part_any_rerun &&
      ((part_bank_busy & part_run_banks_q) == {NUM_BANKS{1'b0}});

  always @(*) part_sum_done = part_run_q && !part_sum_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_run_q <= 1'b0;
      part_run_epoch_q <= 1'b0;
      part_sum_busy_q <= 1'b0;
      part_sum_pos_q <= {POS_W{1'b0}};
      part_run_banks_q <= {NUM_BANKS{1'b0}};
      part_any_epoch_q <= 1'b0;
      part_epochs_q <= {EPOCHS_W{1'b0}};
    end else begin
      // Start or restart the sum
      if (part_sum_restart) begin
        part_sum_busy_q <= 1'b1;
        part_sum_pos_q  <= {POS_W{1'b0}};
      end else if (part_sum_busy_q) begin
        part_sum_pos_q <= part_sum_pos_q + 1'b1;
        if (part_sum_last) part_sum_busy_q <= 1'b0;
      end

      // Track the run and the banks it covers
      if (part_epoch_end) begin
        part_run_q <= 1'b1;
        part_run_epoch_q <= 1'b1;
        part_run_banks_q <= {NUM_BANKS{1'b1}};
      end else if (part_any_rerun) begin
        part_run_q <= 1'b1;
        if (!part_run_q) part_run_epoch_q <= 1'b0;
        part_run_banks_q <= (part_run_q ? part_run_banks_q : {NUM_BANKS{1'b0}}) | part_rerun;
      end else if (part_run_done) begin
        part_run_q <= 1'b0;
        part_run_banks_q <= {NUM_BANKS{1'b0}};
        if (part_run_epoch_q) begin
          part_any_epoch_q <= 1'b1;
          part_epochs_q <= part_epochs_q + 1'b1;
        end
      end
    end
  end

  // Halve only at the end of an epoch run, never after a sum for the throttle alone
  assign part_halve = part_sum_last && part_run_q && part_run_epoch_q;

  // Sum the hit counters of each partition's cores, one stack position per cycle
  // Stage one picks every core's counter at the position, stage two adds them per partition.
  reg [NUM_CORES*UMON_CNT_W-1:0] part_pick_q;
  reg [POS_W-1:0] part_pick_pos_q;
  reg part_pick_valid_q;
  reg [NUM_CORES*UMON_CNT_W-1:0] part_pick_next;
  integer core;
  integer pos;
  always @(*) begin
    part_pick_next = {NUM_CORES * UMON_CNT_W{1'b0}};
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      for (pos = 0; pos < NUM_WAYS; pos = pos + 1) begin
        if (part_sum_pos_q == pos[POS_W-1:0])
          part_pick_next[core*UMON_CNT_W+:UMON_CNT_W] =
              umon_hit_count[(core*NUM_WAYS+pos)*UMON_CNT_W+:UMON_CNT_W];
      end
    end
  end

  reg [NUM_CORES*GAIN_W-1:0] part_sum_next;
  integer part;
  always @(*) begin
    part_sum_next = {NUM_CORES * GAIN_W{1'b0}};
    for (part = 0; part < NUM_CORES; part = part + 1) begin
      for (core = 0; core < NUM_CORES; core = core + 1) begin
        if (csr_core_part[core*PART_W+:PART_W] == part[PART_W-1:0])
          part_sum_next[part*GAIN_W+:GAIN_W] = part_sum_next[part*GAIN_W+:GAIN_W] +
              {{CORE_W{1'b0}}, part_pick_q[core*UMON_CNT_W+:UMON_CNT_W]};
      end
    end
  end

  reg [TABLE_W-1:0] part_gain_table_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_pick_valid_q <= 1'b0;
    end else begin
      part_pick_valid_q <= part_sum_busy_q && (part_sum_pos_q < NUM_WAYS[POS_W-1:0]);
    end
  end

  always @(posedge clk) begin
    part_pick_q <= part_pick_next;
    part_pick_pos_q <= part_sum_pos_q;
    if (part_pick_valid_q) begin
      for (part = 0; part < NUM_CORES; part = part + 1) begin
        for (pos = 0; pos < NUM_WAYS; pos = pos + 1) begin
          if (part_pick_pos_q == pos[POS_W-1:0])
            part_gain_table_q[(part*NUM_WAYS+pos)*GAIN_W+:GAIN_W] <= part_sum_next[part*GAIN_W+:GAIN_W];
        end
      end
    end
  end

  // One allocation engine per bank
  genvar engine;
  generate
    for (engine = 0; engine < NUM_BANKS; engine = engine + 1) begin : g_alloc
      lt_part_alloc #(
          .NUM_CORES(NUM_CORES),
          .NUM_WAYS(NUM_WAYS),
          .NUM_BANKS(NUM_BANKS),
          .SETS_PER_BANK(SETS_PER_BANK),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .PA_WIDTH(PA_WIDTH)
      ) u_alloc (
          .clk(clk),
          .rst_n(rst_n),
          .pa_start(part_bank_start[engine]),
          .pa_ways(mnt_alloc_ways[engine*NUM_WAYS+:NUM_WAYS]),
          .csr_floor(csr_floor),
          .pa_gain_ready(part_sum_done),
          .pa_gain_table(part_gain_table_q),
          .pa_busy(part_bank_busy[engine]),
          .pa_mask_valid(part_bank_mask_valid[engine]),
          .pa_mask(part_bank_mask[engine*MASK_W+:MASK_W])
      );
    end
  endgenerate

  // Keep each bank's computed masks once its first allocation has ended
  reg [NUM_BANKS*MASK_W-1:0] part_comp_mask_q;
  reg [NUM_BANKS-1:0] part_comp_valid_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_comp_mask_q  <= {NUM_BANKS * MASK_W{1'b1}};
      part_comp_valid_q <= {NUM_BANKS{1'b0}};
    end else begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        if (part_bank_mask_valid[bank]) begin
          part_comp_mask_q[bank*MASK_W+:MASK_W] <= part_bank_mask[bank*MASK_W+:MASK_W];
          part_comp_valid_q[bank] <= 1'b1;
        end
      end
    end
  end

  // Effective masks: override, computed mask or every way, always inside the ways allocation may use
  // A computed mask can lose all its ways to a disable before its bank's rerun ends, or for good
  // while the monitors are off, and the partition then takes every way allocation may use.
  reg [EFF_MASK_W-1:0] part_eff_next;
  reg [ NUM_CORES-1:0] part_fallback_next;
  reg [  NUM_WAYS-1:0] part_alloc;
  reg [  NUM_WAYS-1:0] part_comp;
  reg [  NUM_WAYS-1:0] part_override;
  always @(*) begin
    part_eff_next = {EFF_MASK_W{1'b0}};
    part_fallback_next = {NUM_CORES{1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      part_alloc = mnt_alloc_ways[bank*NUM_WAYS+:NUM_WAYS];
      if (part_alloc == {NUM_WAYS{1'b0}}) part_alloc = {NUM_WAYS{1'b1}};
      for (part = 0; part < NUM_CORES; part = part + 1) begin
        part_comp = part_alloc;
        if (part_comp_valid_q[bank])
          part_comp = part_comp_mask_q[(bank*NUM_CORES+part)*NUM_WAYS+:NUM_WAYS] & part_alloc;
        if (part_comp == {NUM_WAYS{1'b0}}) part_comp = part_alloc;
        part_override = csr_override_mask[part*NUM_WAYS+:NUM_WAYS] & part_alloc;
        if (!csr_part_en) begin
          part_eff_next[(bank*NUM_CORES+part)*NUM_WAYS+:NUM_WAYS] = part_alloc;
        end else if (csr_override_en[part] && (part_override != {NUM_WAYS{1'b0}})) begin
          part_eff_next[(bank*NUM_CORES+part)*NUM_WAYS+:NUM_WAYS] = part_override;
        end else begin
          part_eff_next[(bank*NUM_CORES+part)*NUM_WAYS+:NUM_WAYS] = part_comp;
          if (csr_override_en[part]) part_fallback_next[part] = 1'b1;
        end
      end
    end
  end

  reg [EFF_MASK_W-1:0] part_eff_mask_q;
  reg [ NUM_CORES-1:0] part_fallback_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_eff_mask_q <= {EFF_MASK_W{1'b1}};
      part_fallback_q <= {NUM_CORES{1'b0}};
    end else begin
      part_eff_mask_q <= part_eff_next;
      part_fallback_q <= part_fallback_next;
    end
  end

  assign part_eff_mask = part_eff_mask_q;
  assign part_fallback = part_fallback_q;
  assign part_epochs   = part_epochs_q;

  // Prefetch throttle
  // At each timer end A is taken from the effective masks as they stand, and the sum pipe above
  // delivers the partition sums of one stack position per cycle. H_all and H_tail gather from
  // those, a shift-and-add forms A x H_tail one multiplier bit per cycle, and the last cycle compares.
  localparam THR_STATE_W = 2;
  localparam [THR_STATE_W-1:0] THR_IDLE = 2'd0;
  localparam [THR_STATE_W-1:0] THR_GATHER = 2'd1;
  localparam [THR_STATE_W-1:0] THR_MULTIPLY = 2'd2;
  localparam [THR_STATE_W-1:0] THR_DECIDE = 2'd3;
  localparam integer THR_LAST_POS_COUNT = NUM_WAYS - 1;
  localparam integer THR_MUL_LAST_COUNT = POS_W - 1;
  localparam [POS_W-1:0] THR_LAST_POS = THR_LAST_POS_COUNT[POS_W-1:0];
  localparam [POS_W-1:0] THR_MUL_LAST = THR_MUL_LAST_COUNT[POS_W-1:0];

  // Return the number of set bits
  function automatic [POS_W-1:0] count_ways;
    input [NUM_WAYS-1:0] ways;
    integer bit_index;
    begin
      count_ways = {POS_W{1'b0}};
      for (bit_index = 0; bit_index < NUM_WAYS; bit_index = bit_index + 1)
      count_ways = count_ways + ways[bit_index];
    end
  endfunction

  // Return the step for A x H_tail against H_all
  function automatic [PREF_STEP_W-1:0] throttle_step;
    input [PRODUCT_W-1:0] product;
    input [HIT_SUM_W-1:0] hits_all;
    reg [SCALED_W-1:0] all_wide;
    begin
      all_wide = {{(SCALED_W - HIT_SUM_W) {1'b0}}, hits_all};
      if ({product, 3'b000} <= all_wide) throttle_step = PREF_STEP_FULL;
      else if ({1'b0, product, 2'b00} <= all_wide) throttle_step = PREF_STEP_HALF;
      else if ({2'b00, product, 1'b0} <= all_wide) throttle_step = PREF_STEP_QUARTER;
      else throttle_step = PREF_STEP_ZERO;
    end
  endfunction

  reg [THR_STATE_W-1:0] part_thr_state_q;
  reg [NUM_BANKS*NUM_CORES*POS_W-1:0] part_thr_count_q;
  reg [NUM_CORES*POS_W-1:0] part_thr_ways_q;
  reg [NUM_CORES*GAIN_W-1:0] part_thr_sum_q;
  reg [POS_W-1:0] part_thr_pos_q;
  reg part_thr_sum_valid_q;
  reg part_thr_seen_q;
  reg [NUM_CORES*HIT_SUM_W-1:0] part_thr_all_q;
  reg [NUM_CORES*GAIN_W-1:0] part_thr_tail_q;
  reg [NUM_CORES*PRODUCT_W-1:0] part_thr_mcand_q;
  reg [NUM_CORES*POS_W-1:0] part_thr_mplier_q;
  reg [NUM_CORES*PRODUCT_W-1:0] part_thr_product_q;
  reg [POS_W-1:0] part_thr_mul_q;
  reg [STEP_BLOCK_W-1:0] part_pref_step_q;

  // Count the ways of every effective mask at the timer end
  reg [NUM_BANKS*NUM_CORES*POS_W-1:0] part_thr_count_next;
  integer mask_index;
  always @(*) begin
    for (mask_index = 0; mask_index < NUM_BANKS * NUM_CORES; mask_index = mask_index + 1) begin
      part_thr_count_next[mask_index*POS_W+:POS_W] =
          count_ways(part_eff_mask_q[mask_index*NUM_WAYS+:NUM_WAYS]);
    end
  end

  // Take the smallest count over the banks
  reg [NUM_CORES*POS_W-1:0] part_thr_ways_next;
  reg [POS_W-1:0] part_thr_least;
  always @(*) begin
    for (part = 0; part < NUM_CORES; part = part + 1) begin
      part_thr_least = part_thr_count_q[part*POS_W+:POS_W];
      for (bank = 1; bank < NUM_BANKS; bank = bank + 1) begin
        if (part_thr_count_q[(bank*NUM_CORES+part)*POS_W+:POS_W] < part_thr_least)
          part_thr_least = part_thr_count_q[(bank*NUM_CORES+part)*POS_W+:POS_W];
      end
      part_thr_ways_next[part*POS_W+:POS_W] = part_thr_least;
    end
  end

  // Gather H_all over positions below A and H_tail at position A - 1
  // Position 0 restarts both, so a sum restarted by a rerun is gathered again from its start.
  reg [NUM_CORES*HIT_SUM_W-1:0] part_thr_all_next;
  reg [NUM_CORES*GAIN_W-1:0] part_thr_tail_next;
  reg [HIT_SUM_W-1:0] part_thr_base;
  reg [GAIN_W-1:0] part_thr_gain;
  always @(*) begin
    for (part = 0; part < NUM_CORES; part = part + 1) begin
      part_thr_gain = part_thr_sum_q[part*GAIN_W+:GAIN_W];
      part_thr_base = part_thr_all_q[part*HIT_SUM_W+:HIT_SUM_W];
      if (part_thr_pos_q == {POS_W{1'b0}}) part_thr_base = {HIT_SUM_W{1'b0}};
      if (part_thr_pos_q >= part_thr_ways_q[part*POS_W+:POS_W]) part_thr_gain = {GAIN_W{1'b0}};
      part_thr_all_next[part*HIT_SUM_W+:HIT_SUM_W] =
          part_thr_base + {{(HIT_SUM_W - GAIN_W) {1'b0}}, part_thr_gain};

      part_thr_tail_next[part*GAIN_W+:GAIN_W] = part_thr_tail_q[part*GAIN_W+:GAIN_W];
      if (part_thr_pos_q == {POS_W{1'b0}}) part_thr_tail_next[part*GAIN_W+:GAIN_W] = {GAIN_W{1'b0}};
      if ((part_thr_pos_q + 1'b1) == part_thr_ways_q[part*POS_W+:POS_W])
        part_thr_tail_next[part*GAIN_W+:GAIN_W] = part_thr_sum_q[part*GAIN_W+:GAIN_W];
    end
  end

  // Add one partial product per cycle
  reg [NUM_CORES*PRODUCT_W-1:0] part_thr_product_next;
  reg [STEP_BLOCK_W-1:0] part_thr_step_next;
  always @(*) begin
    for (part = 0; part < NUM_CORES; part = part + 1) begin
      part_thr_product_next[part*PRODUCT_W+:PRODUCT_W] = part_thr_product_q[part*PRODUCT_W+:PRODUCT_W];
      if (part_thr_mplier_q[part*POS_W])
        part_thr_product_next[part*PRODUCT_W+:PRODUCT_W] =
            part_thr_product_q[part*PRODUCT_W+:PRODUCT_W] +
            part_thr_mcand_q[part*PRODUCT_W+:PRODUCT_W];
      part_thr_step_next[part*PREF_STEP_W+:PREF_STEP_W] = throttle_step(
          part_thr_product_q[part*PRODUCT_W+:PRODUCT_W], part_thr_all_q[part*HIT_SUM_W+:HIT_SUM_W]);
    end
  end

  wire part_thr_take = part_thr_sum_valid_q && (part_thr_state_q == THR_GATHER);
  wire part_thr_gathered = part_thr_take && part_thr_seen_q && (part_thr_pos_q == THR_LAST_POS);
  wire part_thr_decide = (part_thr_state_q == THR_DECIDE) && csr_umon_en;

  // Copy the partition sums of the sum pipe, so the gather starts from flops
  // The mask counts are taken in the cycle of the timer end and A one cycle later, both ahead of
  // the first position, which leaves the sum pipe three cycles after the start.
  reg  part_thr_load_q;
  always @(posedge clk) begin
    part_thr_sum_q <= part_sum_next;
    part_thr_pos_q <= part_pick_pos_q;
    if (part_thr_start) part_thr_count_q <= part_thr_count_next;
    if (part_thr_load_q) part_thr_ways_q <= part_thr_ways_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) part_thr_load_q <= 1'b0;
    else part_thr_load_q <= part_thr_start;
  end

  // Step through gather, multiply and decide
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_thr_state_q <= THR_IDLE;
      part_thr_sum_valid_q <= 1'b0;
      part_thr_seen_q <= 1'b0;
      part_thr_all_q <= {NUM_CORES * HIT_SUM_W{1'b0}};
      part_thr_tail_q <= {NUM_CORES * GAIN_W{1'b0}};
      part_thr_mcand_q <= {NUM_CORES * PRODUCT_W{1'b0}};
      part_thr_mplier_q <= {NUM_CORES * POS_W{1'b0}};
      part_thr_product_q <= {NUM_CORES * PRODUCT_W{1'b0}};
      part_thr_mul_q <= {POS_W{1'b0}};
      part_pref_step_q <= {NUM_CORES{PREF_STEP_FULL}};
    end else begin
      part_thr_sum_valid_q <= part_pick_valid_q;

      if (!csr_umon_en) begin
        part_thr_state_q <= THR_IDLE;
      end else if (part_thr_start) begin
        part_thr_state_q <= THR_GATHER;
        part_thr_seen_q  <= 1'b0;
      end else begin
        case (part_thr_state_q)
          THR_GATHER: begin
            if (part_thr_take) begin
              part_thr_all_q  <= part_thr_all_next;
              part_thr_tail_q <= part_thr_tail_next;
              if (part_thr_pos_q == {POS_W{1'b0}}) part_thr_seen_q <= 1'b1;
            end
            if (part_thr_gathered) begin
              for (part = 0; part < NUM_CORES; part = part + 1) begin
                part_thr_mcand_q[part*PRODUCT_W+:PRODUCT_W] <= {
                  {(PRODUCT_W - GAIN_W) {1'b0}}, part_thr_tail_next[part*GAIN_W+:GAIN_W]
                };
              end
              part_thr_mplier_q <= part_thr_ways_q;
              part_thr_product_q <= {NUM_CORES * PRODUCT_W{1'b0}};
              part_thr_mul_q <= {POS_W{1'b0}};
              part_thr_state_q <= THR_MULTIPLY;
            end
          end
          THR_MULTIPLY: begin
            part_thr_product_q <= part_thr_product_next;
            for (part = 0; part < NUM_CORES; part = part + 1) begin
              part_thr_mcand_q[part*PRODUCT_W+:PRODUCT_W] <= {
                part_thr_mcand_q[part*PRODUCT_W+:PRODUCT_W-1], 1'b0
              };
              part_thr_mplier_q[part*POS_W+:POS_W] <= {
                1'b0, part_thr_mplier_q[part*POS_W+1+:POS_W-1]
              };
            end
            part_thr_mul_q <= part_thr_mul_q + 1'b1;
            if (part_thr_mul_q == THR_MUL_LAST) part_thr_state_q <= THR_DECIDE;
          end
          THR_DECIDE: part_thr_state_q <= THR_IDLE;
          default: part_thr_state_q <= THR_IDLE;
        endcase
      end

      // Hold every step full while the monitors are off
      if (!csr_umon_en) part_pref_step_q <= {NUM_CORES{PREF_STEP_FULL}};
      else if (part_thr_decide) part_pref_step_q <= part_thr_step_next;
    end
  end

  assign part_pref_step = part_pref_step_q;

  // Stay busy until the last masks of a run have passed the two registers after the engines
  reg [1:0] part_busy_tail_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) part_busy_tail_q <= 2'b00;
    else part_busy_tail_q <= {part_busy_tail_q[0], part_run_q};
  end

  assign part_busy = part_run_q || (part_busy_tail_q != 2'b00);

endmodule
