// Utility monitors

module lt_umon (
    clk,
    rst_n,
    csr_umon_en,
    csr_counter_clear,
    bk_evt_valid,
    bk_evt_core,
    bk_evt_addr,
    part_halve,
    umon_hit_count,
    umon_drops
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the monitors use.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Sampled sets: every set when the cache has at most UMON_SETS, else every STRIDE-th set
  localparam TOTAL_SETS = NUM_BANKS * SETS_PER_BANK;
  localparam ROWS_PER_CORE = (TOTAL_SETS > UMON_SETS) ? UMON_SETS : TOTAL_SETS;
  localparam STRIDE = TOTAL_SETS / ROWS_PER_CORE;
  localparam STRIDE_BITS = $clog2(STRIDE);
  localparam SAMPLES_PER_BANK = ROWS_PER_CORE / NUM_BANKS;
  localparam SAMPLE_W = $clog2(SAMPLES_PER_BANK);
  localparam ROW_IDX_W = $clog2(ROWS_PER_CORE);
  localparam ROWS = NUM_CORES * ROWS_PER_CORE;
  localparam ROW_W = CORE_W + ROW_IDX_W;

  // Shadow entries: a valid bit and the low bits of the tag field
  localparam PTAG_W = (TAG_W < UMON_TAG_W) ? TAG_W : UMON_TAG_W;
  localparam ENTRY_W = 1 + PTAG_W;
  localparam LINE_ROW_W = NUM_WAYS * ENTRY_W;
  localparam POS_W = WAY_W;
  localparam EVENT_W = CORE_W + ROW_IDX_W + PTAG_W;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam COUNT_BLOCK_W = NUM_CORES * NUM_WAYS * UMON_CNT_W;
  localparam DROP_STEP_W = $clog2(NUM_BANKS + 1);

  input wire clk;
  input wire rst_n;
  input wire csr_umon_en;
  input wire csr_counter_clear;
  input wire [NUM_BANKS-1:0] bk_evt_valid;
  input wire [NUM_BANKS*CORE_W-1:0] bk_evt_core;
  input wire [NUM_BANKS*LA_W-1:0] bk_evt_addr;
  input wire part_halve;
  output wire [COUNT_BLOCK_W-1:0] umon_hit_count;
  output wire [PART_CNT_W-1:0] umon_drops;

  // Return the shadow row after an access at a stack position, the new entry going on top
  function automatic [LINE_ROW_W-1:0] stack_update;
    input [LINE_ROW_W-1:0] old_row;
    input [POS_W-1:0] position;
    input [PTAG_W-1:0] ptag;
    integer slot;
    reg [LINE_ROW_W-1:0] new_row;
    begin
      new_row = old_row;
      new_row[0+:ENTRY_W] = {1'b1, ptag};
      for (slot = 1; slot < NUM_WAYS; slot = slot + 1) begin
        if (slot <= position) new_row[slot*ENTRY_W+:ENTRY_W] = old_row[(slot-1)*ENTRY_W+:ENTRY_W];
      end
      stack_update = new_row;
    end
  endfunction

  // Return one bit per valid entry that holds the tag
  function automatic [NUM_WAYS-1:0] stack_match;
    input [LINE_ROW_W-1:0] row;
    input [PTAG_W-1:0] ptag;
    integer slot;
    begin
      for (slot = 0; slot < NUM_WAYS; slot = slot + 1) begin
        stack_match[slot] = row[slot*ENTRY_W+PTAG_W] && (row[slot*ENTRY_W+:PTAG_W] == ptag);
      end
    end
  endfunction

  // Return the position of a one-hot match, or the last position when none
  function automatic [POS_W-1:0] match_position;
    input [NUM_WAYS-1:0] match;
    integer slot;
    reg [POS_W-1:0] found;
    begin
      found = (match == {NUM_WAYS{1'b0}}) ? NUM_WAYS[POS_W-1:0] - 1'b1 : {POS_W{1'b0}};
      for (slot = 0; slot < NUM_WAYS; slot = slot + 1) begin
        if (match[slot]) found = found | slot[POS_W-1:0];
      end
      match_position = found;
    end
  endfunction

  // Queue sampled events per bank, and count those that find the queue full
  wire [NUM_BANKS-1:0] umon_push;
  wire [NUM_BANKS-1:0] umon_queue_ready;
  wire [NUM_BANKS-1:0] umon_queue_valid;
  wire [NUM_BANKS*EVENT_W-1:0] umon_queue_data;
  wire [NUM_BANKS-1:0] umon_grant;
  wire [NUM_BANKS-1:0] umon_drop;

  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_queue
      /* verilator lint_off UNUSEDSIGNAL */
      // An event names its line, and the monitors keep the set and the low tag bits only.
      wire [LA_W-1:0] evt_addr = bk_evt_addr[bank*LA_W+:LA_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [SET_W-1:0] evt_set = evt_addr[BANK_BITS+:SET_W];
      wire [ROW_IDX_W-1:0] evt_row;
      wire evt_sampled;

      // Place each bank's sampled sets in a block of rows of their own
      if (ROW_IDX_W > SAMPLE_W) begin : g_bank_rows
        localparam [ROW_IDX_W-SAMPLE_W-1:0] BANK_ROW = bank;
        assign evt_row = {BANK_ROW, evt_set[STRIDE_BITS+:SAMPLE_W]};
      end else begin : g_one_bank
        assign evt_row = evt_set[STRIDE_BITS+:SAMPLE_W];
      end

      if (STRIDE_BITS > 0) begin : g_stride
        assign evt_sampled = (evt_set[STRIDE_BITS-1:0] == {STRIDE_BITS{1'b0}});
      end else begin : g_every_set
        assign evt_sampled = 1'b1;
      end

      wire [EVENT_W-1:0] evt_data = {
        bk_evt_core[bank*CORE_W+:CORE_W], evt_row, evt_addr[BANK_BITS+SET_W+:PTAG_W]
      };
      /* verilator lint_off UNUSEDSIGNAL */
      // The fill level of a queue is not needed.
      wire [QUEUE_COUNT_W-1:0] queue_count;
      /* verilator lint_on UNUSEDSIGNAL */

      // Register the sampled event, so the bank's decision logic does not reach the queue
      reg evt_push_q;
      reg [EVENT_W-1:0] evt_data_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) evt_push_q <= 1'b0;
        else evt_push_q <= csr_umon_en && bk_evt_valid[bank] && evt_sampled;
      end

      always @(posedge clk) evt_data_q <= evt_data;

      assign umon_push[bank] = evt_push_q;
      assign umon_drop[bank] = umon_push[bank] && !umon_queue_ready[bank];

      lt_fifo #(
          .NUM_CORES(NUM_CORES),
          .NUM_WAYS(NUM_WAYS),
          .NUM_BANKS(NUM_BANKS),
          .SETS_PER_BANK(SETS_PER_BANK),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .PA_WIDTH(PA_WIDTH),
          .WIDTH(EVENT_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(umon_push[bank]),
          .in_ready(umon_queue_ready[bank]),
          .in_data(evt_data_q),
          .out_valid(umon_queue_valid[bank]),
          .out_ready(umon_grant[bank]),
          .out_data(umon_queue_data[bank*EVENT_W+:EVENT_W]),
          .count(queue_count)
      );
    end
  endgenerate

  // Take one event per cycle over the banks
  lt_rr_arb #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .NUM_REQ(NUM_BANKS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(umon_queue_valid),
      .accept(1'b1),
      .grant(umon_grant)
  );

  // Select the granted event and read its shadow row (stage 0)
  reg [EVENT_W-1:0] umon_event_s0;
  integer source;
  always @(*) begin
    umon_event_s0 = {EVENT_W{1'b0}};
    for (source = 0; source < NUM_BANKS; source = source + 1) begin
      if (umon_grant[source])
        umon_event_s0 = umon_event_s0 | umon_queue_data[source*EVENT_W+:EVENT_W];
    end
  end

  wire umon_valid_s0 = (umon_queue_valid != {NUM_BANKS{1'b0}});
  wire [CORE_W-1:0] umon_core_s0 = umon_event_s0[ROW_IDX_W+PTAG_W+:CORE_W];
  wire [ROW_W-1:0] umon_row_s0 = {umon_core_s0, umon_event_s0[PTAG_W+:ROW_IDX_W]};

  reg umon_valid_s1;
  reg [ROW_W-1:0] umon_row_s1;
  reg [CORE_W-1:0] umon_core_s1;
  reg [PTAG_W-1:0] umon_ptag_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) umon_valid_s1 <= 1'b0;
    else umon_valid_s1 <= umon_valid_s0;
  end

  always @(posedge clk) begin
    umon_row_s1  <= umon_row_s0;
    umon_core_s1 <= umon_core_s0;
    umon_ptag_s1 <= umon_event_s0[0+:PTAG_W];
  end

  // Shadow tag rows, one per core and sampled set
  wire umon_wr_en_s2;
  reg [ROW_W-1:0] umon_row_s2;
  wire [LINE_ROW_W-1:0] umon_new_row_s2;
  wire [LINE_ROW_W-1:0] umon_ram_row_s1;

  lt_ram_1r1w #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .DEPTH(ROWS),
      .WIDTH(LINE_ROW_W)
  ) u_shadow (
      .clk(clk),
      .rd_en(umon_valid_s0),
      .rd_addr(umon_row_s0),
      .rd_data(umon_ram_row_s1),
      .wr_en(umon_wr_en_s2),
      .wr_addr(umon_row_s2),
      .wr_data(umon_new_row_s2)
  );

  // Rows never written since reset read as empty, because the RAM holds no reset value
  reg [ROWS-1:0] umon_row_live_q;

  // Take the row from the write in stage 2, from the write of the last edge, or from the RAM
  // The RAM returns the old content when a read and a write meet on one edge, and the write in
  // stage 2 lands only at the next edge, so back-to-back events to one row use the bypasses.
  reg umon_last_valid_q;
  reg [ROW_W-1:0] umon_last_row_q;
  reg [LINE_ROW_W-1:0] umon_last_data_q;
  reg umon_valid_s2;
  reg [LINE_ROW_W-1:0] umon_row_s1_data;
  always @(*) begin
    if (umon_valid_s2 && (umon_row_s2 == umon_row_s1)) umon_row_s1_data = umon_new_row_s2;
    else if (umon_last_valid_q && (umon_last_row_q == umon_row_s1))
      umon_row_s1_data = umon_last_data_q;
    else if (umon_row_live_q[umon_row_s1]) umon_row_s1_data = umon_ram_row_s1;
    else umon_row_s1_data = {LINE_ROW_W{1'b0}};
  end

  // Compare the tag with the row (stage 1)
  wire [NUM_WAYS-1:0] umon_match_s1 = stack_match(umon_row_s1_data, umon_ptag_s1);

  reg [CORE_W-1:0] umon_core_s2;
  reg [PTAG_W-1:0] umon_ptag_s2;
  reg [LINE_ROW_W-1:0] umon_old_row_s2;
  reg umon_hit_s2;
  reg [POS_W-1:0] umon_pos_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) umon_valid_s2 <= 1'b0;
    else umon_valid_s2 <= umon_valid_s1;
  end

  always @(posedge clk) begin
    umon_row_s2 <= umon_row_s1;
    umon_core_s2 <= umon_core_s1;
    umon_ptag_s2 <= umon_ptag_s1;
    umon_old_row_s2 <= umon_row_s1_data;
    umon_hit_s2 <= (umon_match_s1 != {NUM_WAYS{1'b0}});
    umon_pos_s2 <= match_position(umon_match_s1);
  end

  // Move the entry to the top and write the row back (stage 2)
  assign umon_new_row_s2 = stack_update(umon_old_row_s2, umon_pos_s2, umon_ptag_s2);
  assign umon_wr_en_s2   = umon_valid_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      umon_row_live_q   <= {ROWS{1'b0}};
      umon_last_valid_q <= 1'b0;
    end else begin
      umon_last_valid_q <= umon_valid_s2;
      if (umon_valid_s2) umon_row_live_q[umon_row_s2] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    umon_last_row_q  <= umon_row_s2;
    umon_last_data_q <= umon_new_row_s2;
  end

  // Hit counters per core and stack position, halved at each epoch end and stopping at the top
  reg [COUNT_BLOCK_W-1:0] umon_count_q;
  reg [COUNT_BLOCK_W-1:0] umon_count_next;
  reg [UMON_CNT_W-1:0] umon_count_one;
  integer core;
  integer pos;
  always @(*) begin
    umon_count_next = umon_count_q;
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      for (pos = 0; pos < NUM_WAYS; pos = pos + 1) begin
        umon_count_one = umon_count_q[(core*NUM_WAYS+pos)*UMON_CNT_W+:UMON_CNT_W];
        if (part_halve) umon_count_one = umon_count_one >> 1;
        if (umon_valid_s2 && umon_hit_s2 && (umon_core_s2 == core[CORE_W-1:0]) &&
            (umon_pos_s2 == pos[POS_W-1:0]) && (umon_count_one != {UMON_CNT_W{1'b1}}))
          umon_count_one = umon_count_one + 1'b1;
        umon_count_next[(core*NUM_WAYS+pos)*UMON_CNT_W+:UMON_CNT_W] = umon_count_one;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) umon_count_q <= {COUNT_BLOCK_W{1'b0}};
    else umon_count_q <= umon_count_next;
  end

  assign umon_hit_count = umon_count_q;

  // Count dropped events, stopping at the top
  reg [DROP_STEP_W-1:0] umon_drop_step;
  always @(*) begin
    umon_drop_step = {DROP_STEP_W{1'b0}};
    for (source = 0; source < NUM_BANKS; source = source + 1) begin
      if (umon_drop[source]) umon_drop_step = umon_drop_step + 1'b1;
    end
  end

  reg [PART_CNT_W-1:0] umon_drops_q;
  wire [PART_CNT_W:0] umon_drops_sum = {1'b0, umon_drops_q} +
      {{(PART_CNT_W + 1 - DROP_STEP_W) {1'b0}}, umon_drop_step};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) umon_drops_q <= {PART_CNT_W{1'b0}};
    else if (csr_counter_clear) umon_drops_q <= {PART_CNT_W{1'b0}};
    else if (umon_drops_sum[PART_CNT_W]) umon_drops_q <= {PART_CNT_W{1'b1}};
    else umon_drops_q <= umon_drops_sum[PART_CNT_W-1:0];
  end

  assign umon_drops = umon_drops_q;

endmodule
