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
    csr_counter_clear,
    csr_counter_freeze,
    cnt_value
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

  input wire clk;
  input wire rst_n;
  input wire [NUM_BANKS-1:0] bk_evt_valid;
  input wire [NUM_BANKS-1:0] bk_evt_hit;
  input wire [NUM_BANKS-1:0] bk_evt_miss;
  input wire [NUM_BANKS*PART_W-1:0] bk_evt_part;
  input wire [NUM_BANKS-1:0] bk_evt_evict_valid;
  input wire [NUM_BANKS*PART_W-1:0] bk_evt_evict_owner;
  input wire [NUM_BANKS*PART_W-1:0] bk_evt_evict_part;
  input wire csr_counter_clear;
  input wire csr_counter_freeze;
  output wire [CNT_BLOCK_W-1:0] cnt_value;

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

endmodule
