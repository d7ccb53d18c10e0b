// Per-partition counters

module lt_csr_counters (
    clk,
    rst_n,
    bk_evt_valid,
    bk_evt_hit,
    bk_evt_miss,
    bk_evt_part,
    bk_evt_evict_valid,
    bk_evt_evict_owner,
    bk_evt_evict_part,
    bk_ifill_evt_valid,
    bk_ifill_evt_outcome,
    bk_ifill_evt_part,
    bk_ifill_qdrop,
    fab_stash_drop_valid,
    fab_stash_drop_part,
    csr_counter_clear,
    csr_counter_freeze,
    cnt_value,
    cnt_stash_value
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the counters use.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_BLOCK_W = NUM_CORES * PART_CNT_KINDS * PART_CNT_W;
  localparam STEP_W = $clog2(NUM_BANKS + 1);
  localparam KIND_HITS = 0;
  localparam KIND_MISSES = 1;
  localparam KIND_EVICTED_BY_OTHERS = 2;
  localparam KIND_EVICTED_OTHERS = 3;
  localparam STASH_BLOCK_W = NUM_CORES * STASH_CNT_KINDS * PART_CNT_W;
  localparam STASH_STEP_W = $clog2(2 * NUM_BANKS + 2);

  input wire clk;
  input wire rst_n;
  input wire [NUM_BANKS-1:0] bk_evt_valid;
  input wire [NUM_BANKS-1:0] bk_evt_hit;
  input wire [NUM_BANKS-1:0] bk_evt_miss;
  input wire [NUM_BANKS*PART_W-1:0] bk_evt_part;
  input wire [NUM_BANKS-1:0] bk_evt_evict_valid;
  input wire [NUM_BANKS*PART_W-1:0] bk_evt_evict_owner;
  input wire [NUM_BANKS*PART_W-1:0] bk_evt_evict_part;
  input wire [NUM_BANKS-1:0] bk_ifill_evt_valid;
  input wire [NUM_BANKS*FILL_OUT_W-1:0] bk_ifill_evt_outcome;
  input wire [NUM_BANKS*PART_W-1:0] bk_ifill_evt_part;
  input wire [NUM_BANKS*NUM_CORES-1:0] bk_ifill_qdrop;
  input wire fab_stash_drop_valid;
  input wire [PART_W-1:0] fab_stash_drop_part;
  input wire csr_counter_clear;
  input wire csr_counter_freeze;
  output wire [CNT_BLOCK_W-1:0] cnt_value;
  output wire [STASH_BLOCK_W-1:0] cnt_stash_value;

  // Add a step to a counter, stopping at its maximum
  function automatic [PART_CNT_W-1:0] saturating_add;
    input [PART_CNT_W-1:0] value;
    input [STEP_W-1:0] step;
    reg [PART_CNT_W:0] sum;
    begin
      sum = {1'b0, value} + {{(PART_CNT_W + 1 - STEP_W) {1'b0}}, step};
      saturating_add = sum[PART_CNT_W] ? {PART_CNT_W{1'b1}} : sum[PART_CNT_W-1:0];
    end
  endfunction

  // Register the bank events, so the adders start from flops
  reg [NUM_BANKS-1:0] cnt_hit_q;
  reg [NUM_BANKS-1:0] cnt_miss_q;
  reg [NUM_BANKS*PART_W-1:0] cnt_part_q;
  reg [NUM_BANKS-1:0] cnt_evict_q;
  reg [NUM_BANKS*PART_W-1:0] cnt_owner_q;
  reg [NUM_BANKS*PART_W-1:0] cnt_alloc_part_q;
  reg cnt_clear_q;
  reg cnt_freeze_q;

  integer bank;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_hit_q <= {NUM_BANKS{1'b0}};
      cnt_miss_q <= {NUM_BANKS{1'b0}};
      cnt_part_q <= {NUM_BANKS * PART_W{1'b0}};
      cnt_evict_q <= {NUM_BANKS{1'b0}};
      cnt_owner_q <= {NUM_BANKS * PART_W{1'b0}};
      cnt_alloc_part_q <= {NUM_BANKS * PART_W{1'b0}};
      cnt_clear_q <= 1'b0;
      cnt_freeze_q <= 1'b0;
    end else begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        cnt_hit_q[bank] <= bk_evt_valid[bank] && bk_evt_hit[bank];
        cnt_miss_q[bank] <= bk_evt_valid[bank] && bk_evt_miss[bank];
        cnt_evict_q[bank] <= bk_evt_evict_valid[bank] &&
            (bk_evt_evict_owner[bank*PART_W+:PART_W] != bk_evt_evict_part[bank*PART_W+:PART_W]);
      end
      cnt_part_q <= bk_evt_part;
      cnt_owner_q <= bk_evt_evict_owner;
      cnt_alloc_part_q <= bk_evt_evict_part;
      cnt_clear_q <= csr_counter_clear;
      cnt_freeze_q <= csr_counter_freeze;
    end
  end

  // Count the events of each kind that name each partition
  reg [NUM_CORES*PART_CNT_KINDS*STEP_W-1:0] cnt_step;
  integer part;
  always @(*) begin
    cnt_step = {NUM_CORES * PART_CNT_KINDS * STEP_W{1'b0}};
    for (part = 0; part < NUM_CORES; part = part + 1) begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        if (cnt_hit_q[bank] && (cnt_part_q[bank*PART_W+:PART_W] == part[PART_W-1:0]))
          cnt_step[(part*PART_CNT_KINDS+KIND_HITS)*STEP_W+:STEP_W] =
              cnt_step[(part*PART_CNT_KINDS+KIND_HITS)*STEP_W+:STEP_W] + 1'b1;
        if (cnt_miss_q[bank] && (cnt_part_q[bank*PART_W+:PART_W] == part[PART_W-1:0]))
          cnt_step[(part*PART_CNT_KINDS+KIND_MISSES)*STEP_W+:STEP_W] =
              cnt_step[(part*PART_CNT_KINDS+KIND_MISSES)*STEP_W+:STEP_W] + 1'b1;
        if (cnt_evict_q[bank] && (cnt_owner_q[bank*PART_W+:PART_W] == part[PART_W-1:0]))
          cnt_step[(part*PART_CNT_KINDS+KIND_EVICTED_BY_OTHERS)*STEP_W+:STEP_W] =
              cnt_step[(part*PART_CNT_KINDS+KIND_EVICTED_BY_OTHERS)*STEP_W+:STEP_W] + 1'b1;
        if (cnt_evict_q[bank] && (cnt_alloc_part_q[bank*PART_W+:PART_W] == part[PART_W-1:0]))
          cnt_step[(part*PART_CNT_KINDS+KIND_EVICTED_OTHERS)*STEP_W+:STEP_W] =
              cnt_step[(part*PART_CNT_KINDS+KIND_EVICTED_OTHERS)*STEP_W+:STEP_W] + 1'b1;
      end
    end
  end

  // Update the counters, with a clear over a freeze over counting
  // The clear and freeze are delayed like the events, so each acts on the events of its own cycle.
  reg [CNT_BLOCK_W-1:0] cnt_value_q;
  integer counter;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_value_q <= {CNT_BLOCK_W{1'b0}};
    end else if (cnt_clear_q) begin
      cnt_value_q <= {CNT_BLOCK_W{1'b0}};
    end else if (!cnt_freeze_q) begin
      for (counter = 0; counter < NUM_CORES * PART_CNT_KINDS; counter = counter + 1) begin
        cnt_value_q[counter*PART_CNT_W+:PART_CNT_W] <= saturating_add(
            cnt_value_q[counter*PART_CNT_W+:PART_CNT_W], cnt_step[counter*STEP_W+:STEP_W]);
      end
    end
  end

  assign cnt_value = cnt_value_q;

  // Add a stash step, stopping at the maximum
  function automatic [PART_CNT_W-1:0] stash_add;
    input [PART_CNT_W-1:0] value;
    input [STASH_STEP_W-1:0] step;
    reg [PART_CNT_W:0] sum;
    begin
      sum = {1'b0, value} + {{(PART_CNT_W + 1 - STASH_STEP_W) {1'b0}}, step};
      stash_add = sum[PART_CNT_W] ? {PART_CNT_W{1'b1}} : sum[PART_CNT_W-1:0];
    end
  endfunction

  // Count one partition's outcomes of one kind among the registered reports
  function automatic [STASH_STEP_W-1:0] stash_count;
    input [NUM_BANKS-1:0] evt_valid;
    input [NUM_BANKS*FILL_OUT_W-1:0] evt_outcome;
    input [NUM_BANKS*PART_W-1:0] evt_part;
    input [NUM_BANKS-1:0] qdrop;
    input drop_valid;
    input [PART_W-1:0] drop_part;
    input [FILL_OUT_W-1:0] outcome;
    input [PART_W-1:0] part_id;
    integer source;
    begin
      stash_count = {STASH_STEP_W{1'b0}};
      for (source = 0; source < NUM_BANKS; source = source + 1) begin
        if (evt_valid[source] && (evt_outcome[source*FILL_OUT_W+:FILL_OUT_W] == outcome)
            && (evt_part[source*PART_W+:PART_W] == part_id))
          stash_count = stash_count + 1'b1;
        if (qdrop[source] && (outcome == FILL_DROPPED)) stash_count = stash_count + 1'b1;
      end
      if (drop_valid && (drop_part == part_id) && (outcome == FILL_DROPPED))
        stash_count = stash_count + 1'b1;
    end
  endfunction

  // Gather one partition's queue drops of every bank
  function automatic [NUM_BANKS-1:0] qdrop_of;
    input [NUM_BANKS*NUM_CORES-1:0] qdrop;
    input [PART_W-1:0] part_id;
    integer source;
    integer part_index;
    begin
      qdrop_of = {NUM_BANKS{1'b0}};
      for (source = 0; source < NUM_BANKS; source = source + 1) begin
        for (part_index = 0; part_index < NUM_CORES; part_index = part_index + 1) begin
          if (part_id == part_index[PART_W-1:0])
            qdrop_of[source] = qdrop[source*NUM_CORES+part_index];
        end
      end
    end
  endfunction

  // Register the stash reports
  reg [NUM_BANKS-1:0] cnt_fill_valid_q;
  reg [NUM_BANKS*FILL_OUT_W-1:0] cnt_fill_outcome_q;
  reg [NUM_BANKS*PART_W-1:0] cnt_fill_part_q;
  reg [NUM_BANKS*NUM_CORES-1:0] cnt_qdrop_q;
  reg cnt_stash_drop_q;
  reg [PART_W-1:0] cnt_stash_drop_part_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_fill_valid_q <= {NUM_BANKS{1'b0}};
      cnt_fill_outcome_q <= {NUM_BANKS * FILL_OUT_W{1'b0}};
      cnt_fill_part_q <= {NUM_BANKS * PART_W{1'b0}};
      cnt_qdrop_q <= {NUM_BANKS * NUM_CORES{1'b0}};
      cnt_stash_drop_q <= 1'b0;
      cnt_stash_drop_part_q <= {PART_W{1'b0}};
    end else begin
      cnt_fill_valid_q <= bk_ifill_evt_valid;
      cnt_fill_outcome_q <= bk_ifill_evt_outcome;
      cnt_fill_part_q <= bk_ifill_evt_part;
      cnt_qdrop_q <= bk_ifill_qdrop;
      cnt_stash_drop_q <= fab_stash_drop_valid;
      cnt_stash_drop_part_q <= fab_stash_drop_part;
    end
  end

  // Register each counter's step, so the adder starts from flops
  // Counter kind k of a partition counts outcome code k, since FILL_FILLED, FILL_PRESENT and
  // FILL_DROPPED follow the register order. A clear or freeze zeroes the step of the reports of its
  // own cycle, and a clear also zeroes the counters at once, so a stash counter reads zero as soon
  // as a partition counter does after a clear.
  reg [NUM_CORES*STASH_CNT_KINDS*STASH_STEP_W-1:0] cnt_stash_step_q;
  integer stash_part;
  integer stash_kind;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_stash_step_q <= {NUM_CORES * STASH_CNT_KINDS * STASH_STEP_W{1'b0}};
    end else if (cnt_clear_q || cnt_freeze_q) begin
      cnt_stash_step_q <= {NUM_CORES * STASH_CNT_KINDS * STASH_STEP_W{1'b0}};
    end else begin
      for (stash_part = 0; stash_part < NUM_CORES; stash_part = stash_part + 1) begin
        for (stash_kind = 0; stash_kind < STASH_CNT_KINDS; stash_kind = stash_kind + 1) begin
          cnt_stash_step_q[(stash_part*STASH_CNT_KINDS+stash_kind)*STASH_STEP_W+:STASH_STEP_W] <=
              stash_count(
              cnt_fill_valid_q,
              cnt_fill_outcome_q,
              cnt_fill_part_q,
              qdrop_of(
                  cnt_qdrop_q, stash_part[PART_W-1:0]
              ),
              cnt_stash_drop_q,
              cnt_stash_drop_part_q,
              stash_kind[FILL_OUT_W-1:0],
              stash_part[PART_W-1:0]
          );
        end
      end
    end
  end

  // Update the stash counters, with a clear over counting
  reg [STASH_BLOCK_W-1:0] cnt_stash_value_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_stash_value_q <= {STASH_BLOCK_W{1'b0}};
    end else if (cnt_clear_q) begin
      cnt_stash_value_q <= {STASH_BLOCK_W{1'b0}};
    end else begin
      for (counter = 0; counter < NUM_CORES * STASH_CNT_KINDS; counter = counter + 1) begin
        cnt_stash_value_q[counter*PART_CNT_W+:PART_CNT_W] <= stash_add(
            cnt_stash_value_q[counter*PART_CNT_W+:PART_CNT_W],
            cnt_stash_step_q[counter*STASH_STEP_W+:STASH_STEP_W]
        );
      end
    end
  end

  assign cnt_stash_value = cnt_stash_value_q;

endmodule
