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
    bk_ifill_evt_src,
    bk_ifill_evt_outcome,
    bk_ifill_evt_part,
    bk_ifill_qdrop,
    bk_pfill_qdrop,
    bk_pref_hit_valid,
    bk_pref_hit_part,
    bk_pref_rdrop_valid,
    bk_pref_rdrop_part,
    fab_stash_drop_valid,
    fab_stash_drop_part,
    csr_counter_clear,
    csr_counter_freeze,
    cnt_value,
    cnt_stash_value,
    cnt_pref_value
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
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_BLOCK_W = NUM_CORES * PART_CNT_KINDS * PART_CNT_W;
  localparam STEP_W = $clog2(NUM_BANKS + 1);
  localparam KIND_HITS = 0;
  localparam KIND_MISSES = 1;
  localparam KIND_EVICTED_BY_OTHERS = 2;
  localparam KIND_EVICTED_OTHERS = 3;
  localparam STASH_BLOCK_W = NUM_CORES * STASH_CNT_KINDS * PART_CNT_W;
  localparam PREF_BLOCK_W = NUM_CORES * PREF_CNT_KINDS * PART_CNT_W;
  localparam ADD_STEP_W = $clog2(2 * NUM_BANKS + 2);
  localparam KIND_FIRST_HIT = 3;
  localparam KIND_REPORTS_DROPPED = 4;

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
  input wire [NUM_BANKS-1:0] bk_ifill_evt_src;
  input wire [NUM_BANKS*FILL_OUT_W-1:0] bk_ifill_evt_outcome;
  input wire [NUM_BANKS*PART_W-1:0] bk_ifill_evt_part;
  input wire [NUM_BANKS*NUM_CORES-1:0] bk_ifill_qdrop;
  input wire [NUM_BANKS*NUM_CORES-1:0] bk_pfill_qdrop;
  input wire [NUM_BANKS-1:0] bk_pref_hit_valid;
  input wire [NUM_BANKS*PART_W-1:0] bk_pref_hit_part;
  input wire [NUM_BANKS-1:0] bk_pref_rdrop_valid;
  input wire [NUM_BANKS*PART_W-1:0] bk_pref_rdrop_part;
  input wire fab_stash_drop_valid;
  input wire [PART_W-1:0] fab_stash_drop_part;
  input wire csr_counter_clear;
  input wire csr_counter_freeze;
  output wire [CNT_BLOCK_W-1:0] cnt_value;
  output wire [STASH_BLOCK_W-1:0] cnt_stash_value;
  output wire [PREF_BLOCK_W-1:0] cnt_pref_value;

  // Add a step to a counter, stopping at its maximum
  function automatic [PART_CNT_W-1:0] saturating_add;
    input [PART_CNT_W-1:0] value;
    input [ADD_STEP_W-1:0] step;
    reg [PART_CNT_W:0] sum;
    begin
      sum = {1'b0, value} + {{(PART_CNT_W + 1 - ADD_STEP_W) {1'b0}}, step};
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
            cnt_value_q[counter*PART_CNT_W+:PART_CNT_W],
            {
              {(ADD_STEP_W - STEP_W) {1'b0}}, cnt_step[counter*STEP_W+:STEP_W]
            }
        );
      end
    end
  end

  assign cnt_value = cnt_value_q;

  // Count one partition's fill outcomes of one source and kind among the registered reports
  function automatic [ADD_STEP_W-1:0] fill_count;
    input [NUM_BANKS-1:0] evt_valid;
    input [NUM_BANKS-1:0] evt_src;
    input [NUM_BANKS*FILL_OUT_W-1:0] evt_outcome;
    input [NUM_BANKS*PART_W-1:0] evt_part;
    input [NUM_BANKS-1:0] qdrop;
    input drop_valid;
    input [PART_W-1:0] drop_part;
    input source;
    input [FILL_OUT_W-1:0] outcome;
    input [PART_W-1:0] part_id;
    integer bank_index;
    begin
      fill_count = {ADD_STEP_W{1'b0}};
      for (bank_index = 0; bank_index < NUM_BANKS; bank_index = bank_index + 1) begin
        if (evt_valid[bank_index] && (evt_src[bank_index] == source)
            && (evt_outcome[bank_index*FILL_OUT_W+:FILL_OUT_W] == outcome)
            && (evt_part[bank_index*PART_W+:PART_W] == part_id))
          fill_count = fill_count + 1'b1;
        if (qdrop[bank_index] && (outcome == FILL_DROPPED)) fill_count = fill_count + 1'b1;
      end
      if (drop_valid && (drop_part == part_id) && (outcome == FILL_DROPPED))
        fill_count = fill_count + 1'b1;
    end
  endfunction

  // Count the bank events that name one partition
  function automatic [ADD_STEP_W-1:0] event_count;
    input [NUM_BANKS-1:0] evt_valid;
    input [NUM_BANKS*PART_W-1:0] evt_part;
    input [PART_W-1:0] part_id;
    integer bank_index;
    begin
      event_count = {ADD_STEP_W{1'b0}};
      for (bank_index = 0; bank_index < NUM_BANKS; bank_index = bank_index + 1) begin
        if (evt_valid[bank_index] && (evt_part[bank_index*PART_W+:PART_W] == part_id))
          event_count = event_count + 1'b1;
      end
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

  // Register the fill and prefetch reports
  reg [NUM_BANKS-1:0] cnt_fill_valid_q;
  reg [NUM_BANKS-1:0] cnt_fill_src_q;
  reg [NUM_BANKS*FILL_OUT_W-1:0] cnt_fill_outcome_q;
  reg [NUM_BANKS*PART_W-1:0] cnt_fill_part_q;
  reg [NUM_BANKS*NUM_CORES-1:0] cnt_qdrop_q;
  reg [NUM_BANKS*NUM_CORES-1:0] cnt_pqdrop_q;
  reg [NUM_BANKS-1:0] cnt_phit_valid_q;
  reg [NUM_BANKS*PART_W-1:0] cnt_phit_part_q;
  reg [NUM_BANKS-1:0] cnt_rdrop_valid_q;
  reg [NUM_BANKS*PART_W-1:0] cnt_rdrop_part_q;
  reg cnt_stash_drop_q;
  reg [PART_W-1:0] cnt_stash_drop_part_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_fill_valid_q <= {NUM_BANKS{1'b0}};
      cnt_fill_src_q <= {NUM_BANKS{1'b0}};
      cnt_fill_outcome_q <= {NUM_BANKS * FILL_OUT_W{1'b0}};
      cnt_fill_part_q <= {NUM_BANKS * PART_W{1'b0}};
      cnt_qdrop_q <= {NUM_BANKS * NUM_CORES{1'b0}};
      cnt_pqdrop_q <= {NUM_BANKS * NUM_CORES{1'b0}};
      cnt_phit_valid_q <= {NUM_BANKS{1'b0}};
      cnt_phit_part_q <= {NUM_BANKS * PART_W{1'b0}};
      cnt_rdrop_valid_q <= {NUM_BANKS{1'b0}};
      cnt_rdrop_part_q <= {NUM_BANKS * PART_W{1'b0}};
      cnt_stash_drop_q <= 1'b0;
      cnt_stash_drop_part_q <= {PART_W{1'b0}};
    end else begin
      cnt_fill_valid_q <= bk_ifill_evt_valid;
      cnt_fill_src_q <= bk_ifill_evt_src;
      cnt_fill_outcome_q <= bk_ifill_evt_outcome;
      cnt_fill_part_q <= bk_ifill_evt_part;
      cnt_qdrop_q <= bk_ifill_qdrop;
      cnt_pqdrop_q <= bk_pfill_qdrop;
      cnt_phit_valid_q <= bk_pref_hit_valid;
      cnt_phit_part_q <= bk_pref_hit_part;
      cnt_rdrop_valid_q <= bk_pref_rdrop_valid;
      cnt_rdrop_part_q <= bk_pref_rdrop_part;
      cnt_stash_drop_q <= fab_stash_drop_valid;
      cnt_stash_drop_part_q <= fab_stash_drop_part;
    end
  end

  // Register each counter's step, so the adder starts from flops
  // Counter kind k of a partition counts outcome code k, since FILL_FILLED, FILL_PRESENT and
  // FILL_DROPPED follow the register order. A clear or freeze zeroes the step of the reports of its
  // own cycle, and a clear also zeroes the counters at once, so a stash or prefetch counter reads
  // zero as soon as a partition counter does after a clear.
  reg [NUM_CORES*STASH_CNT_KINDS*ADD_STEP_W-1:0] cnt_stash_step_q;
  reg [NUM_CORES*PREF_CNT_KINDS*ADD_STEP_W-1:0] cnt_pref_step_q;
  integer fill_part;
  integer fill_kind;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_stash_step_q <= {NUM_CORES * STASH_CNT_KINDS * ADD_STEP_W{1'b0}};
      cnt_pref_step_q  <= {NUM_CORES * PREF_CNT_KINDS * ADD_STEP_W{1'b0}};
    end else if (cnt_clear_q || cnt_freeze_q) begin
      cnt_stash_step_q <= {NUM_CORES * STASH_CNT_KINDS * ADD_STEP_W{1'b0}};
      cnt_pref_step_q  <= {NUM_CORES * PREF_CNT_KINDS * ADD_STEP_W{1'b0}};
    end else begin
      for (fill_part = 0; fill_part < NUM_CORES; fill_part = fill_part + 1) begin
        for (fill_kind = 0; fill_kind < STASH_CNT_KINDS; fill_kind = fill_kind + 1) begin
          cnt_stash_step_q[(fill_part*STASH_CNT_KINDS+fill_kind)*ADD_STEP_W+:ADD_STEP_W] <=
              fill_count(
              cnt_fill_valid_q,
              cnt_fill_src_q,
              cnt_fill_outcome_q,
              cnt_fill_part_q,
              qdrop_of(
                  cnt_qdrop_q, fill_part[PART_W-1:0]
              ),
              cnt_stash_drop_q,
              cnt_stash_drop_part_q,
              FILL_SRC_STASH[0],
              fill_kind[FILL_OUT_W-1:0],
              fill_part[PART_W-1:0]
          );
          cnt_pref_step_q[(fill_part*PREF_CNT_KINDS+fill_kind)*ADD_STEP_W+:ADD_STEP_W] <=
              fill_count(
              cnt_fill_valid_q,
              cnt_fill_src_q,
              cnt_fill_outcome_q,
              cnt_fill_part_q,
              qdrop_of(
                  cnt_pqdrop_q, fill_part[PART_W-1:0]
              ),
              1'b0,
              {PART_W{1'b0}},
              FILL_SRC_PREF[0],
              fill_kind[FILL_OUT_W-1:0],
              fill_part[PART_W-1:0]
          );
        end
        cnt_pref_step_q[(fill_part*PREF_CNT_KINDS+KIND_FIRST_HIT)*ADD_STEP_W+:ADD_STEP_W] <=
            event_count(
            cnt_phit_valid_q, cnt_phit_part_q, fill_part[PART_W-1:0]
        );
        cnt_pref_step_q[(fill_part*PREF_CNT_KINDS+KIND_REPORTS_DROPPED)*ADD_STEP_W+:ADD_STEP_W] <=
            event_count(
            cnt_rdrop_valid_q, cnt_rdrop_part_q, fill_part[PART_W-1:0]
        );
      end
    end
  end

  // Update the stash and prefetch counters, with a clear over counting
  reg [STASH_BLOCK_W-1:0] cnt_stash_value_q;
  reg [ PREF_BLOCK_W-1:0] cnt_pref_value_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_stash_value_q <= {STASH_BLOCK_W{1'b0}};
      cnt_pref_value_q  <= {PREF_BLOCK_W{1'b0}};
    end else if (cnt_clear_q) begin
      cnt_stash_value_q <= {STASH_BLOCK_W{1'b0}};
      cnt_pref_value_q  <= {PREF_BLOCK_W{1'b0}};
    end else begin
      for (counter = 0; counter < NUM_CORES * STASH_CNT_KINDS; counter = counter + 1) begin
        cnt_stash_value_q[counter*PART_CNT_W+:PART_CNT_W] <= saturating_add(
            cnt_stash_value_q[counter*PART_CNT_W+:PART_CNT_W],
            cnt_stash_step_q[counter*ADD_STEP_W+:ADD_STEP_W]
        );
      end
      for (counter = 0; counter < NUM_CORES * PREF_CNT_KINDS; counter = counter + 1) begin
        cnt_pref_value_q[counter*PART_CNT_W+:PART_CNT_W] <= saturating_add(
            cnt_pref_value_q[counter*PART_CNT_W+:PART_CNT_W],
            cnt_pref_step_q[counter*ADD_STEP_W+:ADD_STEP_W]
        );
      end
    end
  end

  assign cnt_stash_value = cnt_stash_value_q;
  assign cnt_pref_value  = cnt_pref_value_q;

endmodule
