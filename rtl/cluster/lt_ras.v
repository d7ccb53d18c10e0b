// Error log, correctable counts, way disable and scrubber

module lt_ras (
    clk,
    rst_n,
    bk_err_valid,
    bk_err_ready,
    bk_err_class,
    bk_err_array,
    bk_err_set,
    bk_err_way,
    bk_err_word,
    bk_err_syndrome,
    umon_err_valid,
    umon_err_ready,
    umon_err_class,
    umon_err_bank,
    umon_err_set,
    umon_err_way,
    umon_err_word,
    umon_err_syndrome,
    bk_scrub_valid,
    bk_scrub_ready,
    bk_scrub_set,
    bk_scrub_way,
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
    ras_disable_valid,
    mnt_disable_ready,
    ras_disable_bank,
    ras_disable_way,
    mnt_disable_started,
    mnt_ce_clear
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

  localparam WORD_IDX_W = 3;
  localparam SYNDROME_W = 8;
  localparam CE_GROUP_W = 2;
  localparam COUNTS = NUM_BANKS * NUM_WAYS;
  localparam SOURCES = NUM_BANKS + 1;
  localparam LOG_PTR_W = 3;
  localparam EVT_W = ERR_CLASS_W + ERR_ARRAY_W + BANK_W + SET_W + WAY_W + WORD_IDX_W + SYNDROME_W;
  localparam ENTRY_W = ERR_CLASS_W + ERR_ARRAY_W + ERRLOG_BANK_W + ERRLOG_WAY_W + ERRLOG_WORD_W
      + ERRLOG_SET_W + ERRLOG_SYNDROME_W;
  localparam [ERRLOG_COUNT_W-1:0] LOG_FULL = ERRLOG_DEPTH;
  localparam [CE_COUNT_W-1:0] COUNT_MAX = {CE_COUNT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [NUM_BANKS-1:0] bk_err_valid;
  output wire [NUM_BANKS-1:0] bk_err_ready;
  input wire [NUM_BANKS*ERR_CLASS_W-1:0] bk_err_class;
  input wire [NUM_BANKS*ERR_ARRAY_W-1:0] bk_err_array;
  input wire [NUM_BANKS*SET_W-1:0] bk_err_set;
  input wire [NUM_BANKS*WAY_W-1:0] bk_err_way;
  input wire [NUM_BANKS*WORD_IDX_W-1:0] bk_err_word;
  input wire [NUM_BANKS*SYNDROME_W-1:0] bk_err_syndrome;
  input wire umon_err_valid;
  output wire umon_err_ready;
  input wire [ERR_CLASS_W-1:0] umon_err_class;
  input wire [BANK_W-1:0] umon_err_bank;
  input wire [SET_W-1:0] umon_err_set;
  input wire [WAY_W-1:0] umon_err_way;
  input wire [WORD_IDX_W-1:0] umon_err_word;
  input wire [SYNDROME_W-1:0] umon_err_syndrome;
  output wire [NUM_BANKS-1:0] bk_scrub_valid;
  input wire [NUM_BANKS-1:0] bk_scrub_ready;
  output wire [NUM_BANKS*SET_W-1:0] bk_scrub_set;
  output wire [NUM_BANKS*WAY_W-1:0] bk_scrub_way;
  input wire csr_scrub_en;
  input wire [SCRUB_INTERVAL_W-1:0] csr_scrub_interval;
  input wire [CE_THRESHOLD_W-1:0] csr_ce_threshold;
  input wire csr_errlog_pop;
  input wire csr_errlog_ovf_clear;
  input wire csr_ce_clear;
  input wire [BANK_W-1:0] csr_ce_clear_bank;
  input wire [CE_GROUP_W-1:0] csr_ce_clear_group;
  output wire [ERRLOG_COUNT_W-1:0] ras_errlog_count;
  output wire ras_errlog_overflow;
  output wire [APB_DATA_W-1:0] ras_errlog_data0;
  output wire [APB_DATA_W-1:0] ras_errlog_data1;
  output wire [COUNTS*CE_COUNT_W-1:0] ras_ce_count;
  output wire [IRQ_W-1:0] ras_irq_set;
  output wire ras_disable_valid;
  input wire mnt_disable_ready;
  output wire [BANK_W-1:0] ras_disable_bank;
  output wire [WAY_W-1:0] ras_disable_way;
  input wire mnt_disable_started;
  input wire [COUNTS-1:0] mnt_ce_clear;

  // Take one event per cycle from the banks and the monitors, round-robin
  wire [SOURCES-1:0] ras_request = {umon_err_valid, bk_err_valid};
  wire [SOURCES-1:0] ras_grant;
  wire ras_take = (ras_request != {SOURCES{1'b0}});

  lt_rr_arb #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .NUM_REQ(SOURCES)
  ) u_err_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(ras_request),
      .accept(ras_take),
      .grant(ras_grant)
  );

  // A source is ready unless another source's event is taken
  assign bk_err_ready   = ras_take ? ras_grant[NUM_BANKS-1:0] : {NUM_BANKS{1'b1}};
  assign umon_err_ready = ras_take ? ras_grant[NUM_BANKS] : 1'b1;

  // Select the granted event, the monitors' with the shadow-tag array
  reg [EVT_W-1:0] ras_evt_in;
  integer bank;
  always @(*) begin
    ras_evt_in = {EVT_W{1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      if (ras_grant[bank])
        ras_evt_in = {
          bk_err_class[bank*ERR_CLASS_W+:ERR_CLASS_W],
          bk_err_array[bank*ERR_ARRAY_W+:ERR_ARRAY_W],
          bank[BANK_W-1:0],
          bk_err_set[bank*SET_W+:SET_W],
          bk_err_way[bank*WAY_W+:WAY_W],
          bk_err_word[bank*WORD_IDX_W+:WORD_IDX_W],
          bk_err_syndrome[bank*SYNDROME_W+:SYNDROME_W]
        };
    end
    if (ras_grant[NUM_BANKS])
      ras_evt_in = {
        umon_err_class,
        ARR_SHADOW,
        umon_err_bank,
        umon_err_set,
        umon_err_way,
        umon_err_word,
        umon_err_syndrome
      };
  end

  // Register the taken event
  reg ras_evt_valid_q;
  reg [EVT_W-1:0] ras_evt_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ras_evt_valid_q <= 1'b0;
    else ras_evt_valid_q <= ras_take;
  end

  always @(posedge clk) begin
    if (ras_take) ras_evt_q <= ras_evt_in;
  end

  wire [ERR_CLASS_W-1:0] ras_evt_class;
  wire [ERR_ARRAY_W-1:0] ras_evt_array;
  wire [BANK_W-1:0] ras_evt_bank;
  wire [SET_W-1:0] ras_evt_set;
  wire [WAY_W-1:0] ras_evt_way;
  wire [WORD_IDX_W-1:0] ras_evt_word;
  wire [SYNDROME_W-1:0] ras_evt_syndrome;
  assign {ras_evt_class, ras_evt_array, ras_evt_bank, ras_evt_set, ras_evt_way, ras_evt_word,
          ras_evt_syndrome} = ras_evt_q;

  // Offer one pending disable at a time, lowest bank and way first
  reg [COUNTS-1:0] ras_pending_q;
  reg ras_offer_valid_q;
  reg [BANK_W-1:0] ras_offer_bank_q;
  reg [WAY_W-1:0] ras_offer_way_q;
  reg ras_pick_found;
  reg [BANK_W-1:0] ras_pick_bank;
  reg [WAY_W-1:0] ras_pick_way;
  integer way;
  always @(*) begin
    ras_pick_found = 1'b0;
    ras_pick_bank  = {BANK_W{1'b0}};
    ras_pick_way   = {WAY_W{1'b0}};
    for (bank = NUM_BANKS - 1; bank >= 0; bank = bank - 1) begin
      for (way = NUM_WAYS - 1; way >= 0; way = way - 1) begin
        if (ras_pending_q[bank*NUM_WAYS+way]) begin
          ras_pick_found = 1'b1;
          ras_pick_bank  = bank[BANK_W-1:0];
          ras_pick_way   = way[WAY_W-1:0];
        end
      end
    end
  end

  wire ras_offer_taken = ras_offer_valid_q && mnt_disable_ready;
  wire ras_disable_logged = ras_offer_taken && mnt_disable_started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_offer_valid_q <= 1'b0;
      ras_offer_bank_q  <= {BANK_W{1'b0}};
      ras_offer_way_q   <= {WAY_W{1'b0}};
    end else if (!ras_offer_valid_q) begin
      ras_offer_valid_q <= ras_pick_found;
      ras_offer_bank_q  <= ras_pick_bank;
      ras_offer_way_q   <= ras_pick_way;
    end else if (ras_offer_taken) begin
      ras_offer_valid_q <= 1'b0;
    end
  end

  assign ras_disable_valid = ras_offer_valid_q;
  assign ras_disable_bank  = ras_offer_bank_q;
  assign ras_disable_way   = ras_offer_way_q;

  // Register the way-disabled entry
  reg ras_dis_valid_q;
  reg [BANK_W-1:0] ras_dis_bank_q;
  reg [WAY_W-1:0] ras_dis_way_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_dis_valid_q <= 1'b0;
      ras_dis_bank_q  <= {BANK_W{1'b0}};
      ras_dis_way_q   <= {WAY_W{1'b0}};
    end else begin
      ras_dis_valid_q <= ras_disable_logged;
      if (ras_disable_logged) begin
        ras_dis_bank_q <= ras_offer_bank_q;
        ras_dis_way_q  <= ras_offer_way_q;
      end
    end
  end

  // Count correctable tag, directory and data events, also when the log is full
  wire ras_evt_counted = ras_evt_valid_q && (ras_evt_class == ERR_CORRECTABLE)
      && ((ras_evt_array == ARR_TAG) || (ras_evt_array == ARR_DIR) || (ras_evt_array == ARR_DATA))
      && ({{(32 - WAY_W) {1'b0}}, ras_evt_way} < NUM_WAYS);

  reg [CE_COUNT_W-1:0] ras_count_q[0:COUNTS-1];
  reg [CE_COUNT_W-1:0] ras_count_old;
  reg [COUNTS-1:0] ras_evt_at;
  reg [COUNTS-1:0] ras_offer_at;
  integer index;
  always @(*) begin
    ras_count_old = {CE_COUNT_W{1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      for (way = 0; way < NUM_WAYS; way = way + 1) begin
        ras_evt_at[bank*NUM_WAYS+way] = (ras_evt_bank == bank[BANK_W-1:0])
            && (ras_evt_way == way[WAY_W-1:0]);
        ras_offer_at[bank*NUM_WAYS+way] = (ras_offer_bank_q == bank[BANK_W-1:0])
            && (ras_offer_way_q == way[WAY_W-1:0]);
        if (ras_evt_at[bank*NUM_WAYS+way]) ras_count_old = ras_count_q[bank*NUM_WAYS+way];
      end
    end
  end

  wire [CE_COUNT_W-1:0] ras_count_new =
      (ras_count_old == COUNT_MAX) ? COUNT_MAX : ras_count_old + 1'b1;
  wire ras_count_hit = ras_evt_counted && (csr_ce_threshold != {CE_THRESHOLD_W{1'b0}})
      && (ras_count_new >= csr_ce_threshold);

  // Clear a register's four counts on a write, and a way's count when it is enabled again, else add the event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < COUNTS; index = index + 1) ras_count_q[index] <= {CE_COUNT_W{1'b0}};
    end else begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        for (way = 0; way < NUM_WAYS; way = way + 1) begin
          if (mnt_ce_clear[bank*NUM_WAYS+way] || (csr_ce_clear
              && (csr_ce_clear_bank == bank[BANK_W-1:0])
              && (csr_ce_clear_group == way[CE_GROUP_W+1:2])))
            ras_count_q[bank*NUM_WAYS+way] <= {CE_COUNT_W{1'b0}};
          else if (ras_evt_counted && ras_evt_at[bank*NUM_WAYS+way])
            ras_count_q[bank*NUM_WAYS+way] <= ras_count_new;
        end
      end
    end
  end

  // Keep one disable request per bank and way until lt_maint takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_pending_q <= {COUNTS{1'b0}};
    end else begin
      for (index = 0; index < COUNTS; index = index + 1) begin
        if (ras_count_hit && ras_evt_at[index]) ras_pending_q[index] <= 1'b1;
        else if (mnt_ce_clear[index]) ras_pending_q[index] <= 1'b0;
        else if (ras_offer_taken && ras_offer_at[index]) ras_pending_q[index] <= 1'b0;
      end
    end
  end

  genvar count;
  generate
    for (count = 0; count < COUNTS; count = count + 1) begin : g_count
      assign ras_ce_count[count*CE_COUNT_W+:CE_COUNT_W] = ras_count_q[count];
    end
  endgenerate

  // Log entries of this cycle: the bank event, then a way-disabled entry
  wire [ENTRY_W-1:0] ras_evt_entry = {
    ras_evt_class,
    ras_evt_array,
    {{(ERRLOG_BANK_W - BANK_W) {1'b0}}, ras_evt_bank},
    {{(ERRLOG_WAY_W - WAY_W) {1'b0}}, ras_evt_way},
    ras_evt_word,
    {{(ERRLOG_SET_W - SET_W) {1'b0}}, ras_evt_set},
    ras_evt_syndrome
  };
  wire [ENTRY_W-1:0] ras_dis_entry = {
    ERR_WAY_DISABLED,
    ARR_TAG,
    {{(ERRLOG_BANK_W - BANK_W) {1'b0}}, ras_dis_bank_q},
    {{(ERRLOG_WAY_W - WAY_W) {1'b0}}, ras_dis_way_q},
    {ERRLOG_WORD_W{1'b0}},
    {ERRLOG_SET_W{1'b0}},
    {ERRLOG_SYNDROME_W{1'b0}}
  };

  // Place for the entries after this cycle's pop
  reg [ENTRY_W-1:0] ras_log_q[0:ERRLOG_DEPTH-1];
  reg [LOG_PTR_W-1:0] ras_log_head_q;
  reg [ERRLOG_COUNT_W-1:0] ras_log_count_q;
  reg ras_log_overflow_q;
  wire ras_log_pop = csr_errlog_pop && (ras_log_count_q != {ERRLOG_COUNT_W{1'b0}});
  wire [ERRLOG_COUNT_W-1:0] ras_log_kept = ras_log_count_q - {{(ERRLOG_COUNT_W - 1) {1'b0}}, ras_log_pop};
  wire [ERRLOG_COUNT_W-1:0] ras_log_space = LOG_FULL - ras_log_kept;

  wire ras_push_evt = ras_evt_valid_q && (ras_log_space != {ERRLOG_COUNT_W{1'b0}});
  wire ras_drop_evt = ras_evt_valid_q && !ras_push_evt;
  wire [ERRLOG_COUNT_W-1:0] ras_space_after_evt =
      ras_log_space - {{(ERRLOG_COUNT_W - 1) {1'b0}}, ras_push_evt};
  wire ras_push_dis = ras_dis_valid_q && (ras_space_after_evt != {ERRLOG_COUNT_W{1'b0}});
  wire ras_drop_dis = ras_dis_valid_q && !ras_push_dis;
  wire [ERRLOG_COUNT_W-1:0] ras_log_count_next = ras_log_kept
      + {{(ERRLOG_COUNT_W - 1) {1'b0}}, ras_push_evt} + {{(ERRLOG_COUNT_W - 1) {1'b0}}, ras_push_dis};

  // Write at the tail, the way-disabled entry behind the bank event
  // The tail is taken from the registered head and count, which equals the head after a pop plus
  // the entries kept, so that an APB pop does not reach the write address.
  wire [LOG_PTR_W-1:0] ras_log_head_next = ras_log_head_q + {{(LOG_PTR_W - 1) {1'b0}}, ras_log_pop};
  wire [LOG_PTR_W-1:0] ras_tail_evt = ras_log_head_q + ras_log_count_q[LOG_PTR_W-1:0];
  wire [LOG_PTR_W-1:0] ras_tail_dis = ras_tail_evt + {{(LOG_PTR_W - 1) {1'b0}}, ras_push_evt};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_log_head_q <= {LOG_PTR_W{1'b0}};
      ras_log_count_q <= {ERRLOG_COUNT_W{1'b0}};
      ras_log_overflow_q <= 1'b0;
    end else begin
      ras_log_head_q  <= ras_log_head_next;
      ras_log_count_q <= ras_log_count_next;
      if (ras_drop_evt || ras_drop_dis) ras_log_overflow_q <= 1'b1;
      else if (csr_errlog_ovf_clear) ras_log_overflow_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ras_push_evt) ras_log_q[ras_tail_evt] <= ras_evt_entry;
    if (ras_push_dis) ras_log_q[ras_tail_dis] <= ras_dis_entry;
  end

  // Read back the oldest entry
  wire ras_log_valid = (ras_log_count_q != {ERRLOG_COUNT_W{1'b0}});
  wire [ENTRY_W-1:0] ras_head_entry = ras_log_valid ? ras_log_q[ras_log_head_q] : {ENTRY_W{1'b0}};
  wire [ERR_CLASS_W-1:0] ras_head_class;
  wire [ERR_ARRAY_W-1:0] ras_head_array;
  wire [ERRLOG_BANK_W-1:0] ras_head_bank;
  wire [ERRLOG_WAY_W-1:0] ras_head_way;
  wire [ERRLOG_WORD_W-1:0] ras_head_word;
  wire [ERRLOG_SET_W-1:0] ras_head_set;
  wire [ERRLOG_SYNDROME_W-1:0] ras_head_syndrome;
  assign {ras_head_class, ras_head_array, ras_head_bank, ras_head_way, ras_head_word, ras_head_set,
          ras_head_syndrome} = ras_head_entry;

  reg [APB_DATA_W-1:0] ras_data0;
  reg [APB_DATA_W-1:0] ras_data1;
  always @(*) begin
    ras_data0 = {APB_DATA_W{1'b0}};
    ras_data0[ERRLOG_CLASS_LSB+:ERR_CLASS_W] = ras_head_class;
    ras_data0[ERRLOG_ARRAY_LSB+:ERR_ARRAY_W] = ras_head_array;
    ras_data0[ERRLOG_BANK_LSB+:ERRLOG_BANK_W] = ras_head_bank;
    ras_data0[ERRLOG_WAY_LSB+:ERRLOG_WAY_W] = ras_head_way;
    ras_data0[ERRLOG_WORD_LSB+:ERRLOG_WORD_W] = ras_head_word;
    ras_data0[ERRLOG_VALID_BIT] = ras_log_valid;
    ras_data1 = {APB_DATA_W{1'b0}};
    ras_data1[ERRLOG_SET_LSB+:ERRLOG_SET_W] = ras_head_set;
    ras_data1[ERRLOG_SYNDROME_LSB+:ERRLOG_SYNDROME_W] = ras_head_syndrome;
  end

  assign ras_errlog_count = ras_log_count_q;
  assign ras_errlog_overflow = ras_log_overflow_q;
  assign ras_errlog_data0 = ras_data0;
  assign ras_errlog_data1 = ras_data1;

  // Raise the bit of every logged class, of a started disable and of a dropped entry
  reg [IRQ_W-1:0] ras_irq;
  always @(*) begin
    ras_irq = {IRQ_W{1'b0}};
    if (ras_push_evt) begin
      case (ras_evt_class)
        ERR_CORRECTABLE: ras_irq[IRQ_CORRECTABLE] = 1'b1;
        ERR_UE_RECOVERED: ras_irq[IRQ_UE_RECOVERED] = 1'b1;
        ERR_UE_POISONED: ras_irq[IRQ_UE_POISONED] = 1'b1;
        ERR_UE_UNCONTAINED: ras_irq[IRQ_UE_UNCONTAINED] = 1'b1;
        default: ;
      endcase
    end
    if (ras_dis_valid_q) ras_irq[IRQ_WAY_DISABLED] = 1'b1;
    if (ras_drop_evt || ras_drop_dis) ras_irq[IRQ_LOG_OVERFLOW] = 1'b1;
  end

  assign ras_irq_set = ras_irq;

  // Patrol scrubber
  lt_ras_scrub #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .csr_scrub_en(csr_scrub_en),
      .csr_scrub_interval(csr_scrub_interval),
      .bk_scrub_valid(bk_scrub_valid),
      .bk_scrub_ready(bk_scrub_ready),
      .bk_scrub_set(bk_scrub_set),
      .bk_scrub_way(bk_scrub_way)
  );

endmodule
