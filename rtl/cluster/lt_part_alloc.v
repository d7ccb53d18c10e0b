// Way allocation of one bank

module lt_part_alloc (
    clk,
    rst_n,
    pa_start,
    pa_ways,
    csr_floor,
    pa_gain_ready,
    pa_gain_table,
    pa_busy,
    pa_mask_valid,
    pa_mask
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the allocation uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam GAIN_W = UMON_CNT_W + CORE_W;
  localparam TABLE_W = NUM_CORES * NUM_WAYS * GAIN_W;
  localparam COUNT_W = WAY_W + 1;
  localparam MASK_W = NUM_CORES * NUM_WAYS;
  localparam LEVEL_W = FLOOR_W + 1;
  localparam TREE_N = MAX_CORES;

  localparam STEP_W = 3;
  localparam [STEP_W-1:0] STEP_IDLE = 3'd0;
  localparam [STEP_W-1:0] STEP_FLOOR = 3'd1;
  localparam [STEP_W-1:0] STEP_GAIN = 3'd2;
  localparam [STEP_W-1:0] STEP_MASK = 3'd3;
  localparam [STEP_W-1:0] STEP_SINGLE = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire pa_start;
  input wire [NUM_WAYS-1:0] pa_ways;
  input wire [NUM_CORES*FLOOR_W-1:0] csr_floor;
  input wire pa_gain_ready;
  input wire [TABLE_W-1:0] pa_gain_table;
  output wire pa_busy;
  output wire pa_mask_valid;
  output wire [MASK_W-1:0] pa_mask;

  // Return the number of set bits
  function automatic [COUNT_W-1:0] count_ways;
    input [NUM_WAYS-1:0] ways;
    integer bit_index;
    begin
      count_ways = {COUNT_W{1'b0}};
      for (bit_index = 0; bit_index < NUM_WAYS; bit_index = bit_index + 1)
      count_ways = count_ways + ways[bit_index];
    end
  endfunction

  // Return the partition with the largest gain, the lowest one among equals
  function automatic [PART_W-1:0] best_partition;
    input [NUM_CORES*GAIN_W-1:0] gains;
    integer node;
    integer level;
    integer width;
    reg [TREE_N*GAIN_W-1:0] tree_gain;
    reg [TREE_N*PART_W-1:0] tree_part;
    reg [TREE_N-1:0] tree_valid;
    reg take_right;
    begin
      tree_gain  = {TREE_N * GAIN_W{1'b0}};
      tree_part  = {TREE_N * PART_W{1'b0}};
      tree_valid = {TREE_N{1'b0}};
      for (node = 0; node < NUM_CORES; node = node + 1) begin
        tree_gain[node*GAIN_W+:GAIN_W] = gains[node*GAIN_W+:GAIN_W];
        tree_part[node*PART_W+:PART_W] = node[PART_W-1:0];
        tree_valid[node] = 1'b1;
      end
      width = TREE_N;
      for (level = 0; level < PART_W; level = level + 1) begin
        width = width / 2;
        for (node = 0; node < TREE_N / 2; node = node + 1) begin
          if (node < width) begin
            take_right = tree_valid[2*node+1] && (!tree_valid[2*node] ||
                (tree_gain[(2*node+1)*GAIN_W+:GAIN_W] > tree_gain[(2*node)*GAIN_W+:GAIN_W]));
            tree_gain[node*GAIN_W+:GAIN_W] = take_right ? tree_gain[(2*node+1)*GAIN_W+:GAIN_W] :
                tree_gain[(2*node)*GAIN_W+:GAIN_W];
            tree_part[node*PART_W+:PART_W] = take_right ? tree_part[(2*node+1)*PART_W+:PART_W] :
                tree_part[(2*node)*PART_W+:PART_W];
            tree_valid[node] = tree_valid[2*node] || tree_valid[2*node+1];
          end
        end
      end
      best_partition = tree_part[0+:PART_W];
    end
  endfunction

  // Return p mod E by subtraction, for a partition number below MAX_CORES
  function automatic [COUNT_W-1:0] rank_of_single;
    input [PART_W-1:0] part_id;
    input [COUNT_W-1:0] enabled;
    integer step;
    reg [COUNT_W-1:0] rank;
    begin
      rank = {COUNT_W{1'b0}};
      rank[PART_W-1:0] = part_id;
      for (step = 0; step < MAX_CORES; step = step + 1) begin
        if (rank >= enabled) rank = rank - enabled;
      end
      rank_of_single = rank;
    end
  endfunction

  reg [STEP_W-1:0] pa_step_q;
  reg [NUM_WAYS-1:0] pa_ways_q;
  reg [COUNT_W-1:0] pa_enabled_q;
  reg [COUNT_W-1:0] pa_left_q;
  reg [LEVEL_W-1:0] pa_level_q;
  reg [NUM_CORES*COUNT_W-1:0] pa_count_q;
  reg [MASK_W-1:0] pa_mask_q;
  reg pa_mask_valid_q;

  // Floors, where 0 acts as 1
  reg [NUM_CORES*FLOOR_W-1:0] pa_floor;
  integer part;
  always @(*) begin
    for (part = 0; part < NUM_CORES; part = part + 1) begin
      pa_floor[part*FLOOR_W+:FLOOR_W] = csr_floor[part*FLOOR_W+:FLOOR_W];
      if (csr_floor[part*FLOOR_W+:FLOOR_W] == {FLOOR_W{1'b0}})
        pa_floor[part*FLOOR_W+:FLOOR_W] = {{(FLOOR_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Raise every floor that reaches this level by one way, lowest partitions first when short
  // Lowering the largest floor one way at a time until the floors fit ends with exactly these
  // counts, so one level per cycle replaces up to 31 lowering steps per partition.
  reg [NUM_CORES-1:0] pa_floor_want;
  reg [NUM_CORES-1:0] pa_floor_give;
  reg [  COUNT_W-1:0] pa_floor_want_n;
  reg [  COUNT_W-1:0] pa_floor_give_n;
  always @(*) begin
    pa_floor_want_n = {COUNT_W{1'b0}};
    pa_floor_give_n = {COUNT_W{1'b0}};
    for (part = 0; part < NUM_CORES; part = part + 1) begin
      pa_floor_want[part] = ({1'b0, pa_floor[part*FLOOR_W+:FLOOR_W]} >= pa_level_q);
      pa_floor_give[part] = pa_floor_want[part] && (pa_floor_give_n < pa_left_q);
      pa_floor_want_n = pa_floor_want_n + pa_floor_want[part];
      pa_floor_give_n = pa_floor_give_n + pa_floor_give[part];
    end
  end

  // Gain of each partition at its next stack position
  reg [NUM_CORES*GAIN_W-1:0] pa_gain;
  reg [COUNT_W-1:0] pa_held;
  integer pos;
  always @(*) begin
    pa_gain = {NUM_CORES * GAIN_W{1'b0}};
    for (part = 0; part < NUM_CORES; part = part + 1) begin
      pa_held = pa_count_q[part*COUNT_W+:COUNT_W];
      for (pos = 0; pos < NUM_WAYS; pos = pos + 1) begin
        if (pa_held == pos[COUNT_W-1:0])
          pa_gain[part*GAIN_W+:GAIN_W] = pa_gain_table[(part*NUM_WAYS+pos)*GAIN_W+:GAIN_W];
      end
    end
  end

  wire [PART_W-1:0] pa_winner = best_partition(pa_gain);

  // Rank of every enabled way and the single way of each partition when ways are short
  // Both are registered from the loaded ways, because the prefix count and the repeated
  // subtraction in series would not leave the mask compare in the same cycle.
  reg [NUM_WAYS*COUNT_W-1:0] pa_rank_next;
  reg [NUM_CORES*COUNT_W-1:0] pa_single_next;
  reg [COUNT_W-1:0] pa_rank;
  integer way;
  always @(*) begin
    pa_rank = {COUNT_W{1'b0}};
    for (way = 0; way < NUM_WAYS; way = way + 1) begin
      pa_rank_next[way*COUNT_W+:COUNT_W] = pa_rank;
      pa_rank = pa_rank + pa_ways_q[way];
    end
    for (part = 0; part < NUM_CORES; part = part + 1)
    pa_single_next[part*COUNT_W+:COUNT_W] = rank_of_single(part[PART_W-1:0], pa_enabled_q);
  end

  reg [ NUM_WAYS*COUNT_W-1:0] pa_rank_q;
  reg [NUM_CORES*COUNT_W-1:0] pa_single_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pa_rank_q   <= {NUM_WAYS * COUNT_W{1'b0}};
      pa_single_q <= {NUM_CORES * COUNT_W{1'b0}};
    end else begin
      pa_rank_q   <= pa_rank_next;
      pa_single_q <= pa_single_next;
    end
  end

  // Masks contiguous in the rank of the enabled ways, partition 0 lowest
  reg [ MASK_W-1:0] pa_mask_next;
  reg [COUNT_W-1:0] pa_first;
  reg [COUNT_W-1:0] pa_last;
  always @(*) begin
    pa_mask_next = {MASK_W{1'b0}};
    pa_first = {COUNT_W{1'b0}};
    for (part = 0; part < NUM_CORES; part = part + 1) begin
      pa_last = pa_first + pa_count_q[part*COUNT_W+:COUNT_W];
      for (way = 0; way < NUM_WAYS; way = way + 1) begin
        if (pa_ways_q[way]) begin
          if (pa_step_q == STEP_SINGLE) begin
            if (pa_rank_q[way*COUNT_W+:COUNT_W] == pa_single_q[part*COUNT_W+:COUNT_W])
              pa_mask_next[part*NUM_WAYS+way] = 1'b1;
          end else if ((pa_rank_q[way*COUNT_W+:COUNT_W] >= pa_first) &&
                       (pa_rank_q[way*COUNT_W+:COUNT_W] < pa_last)) begin
            pa_mask_next[part*NUM_WAYS+way] = 1'b1;
          end
        end
      end
      pa_first = pa_last;
    end
  end

  // Step through floors, gains and masks
  wire [COUNT_W-1:0] pa_enabled_now = count_ways(pa_ways);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pa_step_q <= STEP_IDLE;
      pa_ways_q <= {NUM_WAYS{1'b0}};
      pa_enabled_q <= {COUNT_W{1'b0}};
      pa_left_q <= {COUNT_W{1'b0}};
      pa_level_q <= {LEVEL_W{1'b0}};
      pa_count_q <= {NUM_CORES * COUNT_W{1'b0}};
      pa_mask_q <= {MASK_W{1'b1}};
      pa_mask_valid_q <= 1'b0;
    end else begin
      pa_mask_valid_q <= 1'b0;
      if (pa_start) begin
        pa_ways_q <= pa_ways;
        pa_enabled_q <= pa_enabled_now;
        pa_left_q <= pa_enabled_now;
        pa_level_q <= {{(LEVEL_W - 1) {1'b0}}, 1'b1};
        pa_count_q <= {NUM_CORES * COUNT_W{1'b0}};
        pa_step_q <= STEP_FLOOR;
      end else begin
        case (pa_step_q)
          STEP_FLOOR: begin
            if (pa_enabled_q < NUM_CORES[COUNT_W-1:0]) begin
              pa_step_q <= STEP_SINGLE;
            end else begin
              for (part = 0; part < NUM_CORES; part = part + 1) begin
                pa_count_q[part*COUNT_W+:COUNT_W] <=
                  pa_count_q[part*COUNT_W+:COUNT_W] + pa_floor_give[part];
              end
              pa_left_q  <= pa_left_q - pa_floor_give_n;
              pa_level_q <= pa_level_q + 1'b1;
              if ((pa_floor_want_n == {COUNT_W{1'b0}}) || (pa_floor_want_n >= pa_left_q))
                pa_step_q <= STEP_GAIN;
            end
          end
          STEP_GAIN: begin
            if (pa_left_q == {COUNT_W{1'b0}}) begin
              pa_step_q <= STEP_MASK;
            end else if (pa_gain_ready) begin
              for (part = 0; part < NUM_CORES; part = part + 1) begin
                if (pa_winner == part[PART_W-1:0])
                  pa_count_q[part*COUNT_W+:COUNT_W] <= pa_count_q[part*COUNT_W+:COUNT_W] + 1'b1;
              end
              pa_left_q <= pa_left_q - 1'b1;
            end
          end
          STEP_MASK, STEP_SINGLE: begin
            pa_mask_q <= pa_mask_next;
            pa_mask_valid_q <= 1'b1;
            pa_step_q <= STEP_IDLE;
          end
          default: pa_step_q <= STEP_IDLE;
        endcase
      end
    end
  end

  assign pa_busy = (pa_step_q != STEP_IDLE);
  assign pa_mask_valid = pa_mask_valid_q;
  assign pa_mask = pa_mask_q;

endmodule
