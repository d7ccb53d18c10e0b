// Directory recovery queue

module lt_dir_recover (
    clk,
    rst_n,
    tp_rec_push_t4,
    tp_rec_set_t4,
    tp_rec_ways_t4,
    tp_rec_pass_t4,
    tp_rec_way_t4,
    tp_rec_found_t4,
    pipe_count,
    dr_room,
    dr_valid,
    dr_set,
    dr_way
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;
  parameter DEPTH = 8;
  parameter SPARE = 2;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the recovery queue uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PTR_W = lt_index_bits(DEPTH);
  localparam CNT_W = lt_index_bits(DEPTH + 1);
  localparam PIPE_CNT_W = 3;
  localparam integer LAST_I = DEPTH - 1;
  localparam integer FULL_I = DEPTH;
  localparam integer SPARE_I = SPARE;
  localparam [PTR_W-1:0] LAST = LAST_I[PTR_W-1:0];
  localparam [CNT_W-1:0] FULL = FULL_I[CNT_W-1:0];
  localparam [CNT_W-1:0] SPARE_CNT = SPARE_I[CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire tp_rec_push_t4;
  input wire [SET_W-1:0] tp_rec_set_t4;
  input wire [NUM_WAYS-1:0] tp_rec_ways_t4;
  input wire tp_rec_pass_t4;
  input wire [WAY_W-1:0] tp_rec_way_t4;
  input wire [NUM_WAYS-1:0] tp_rec_found_t4;
  input wire [PIPE_CNT_W-1:0] pipe_count;
  output wire dr_room;
  output wire dr_valid;
  output wire [SET_W-1:0] dr_set;
  output reg [WAY_W-1:0] dr_way;

  reg [SET_W-1:0] set_q[0:DEPTH-1];
  reg [NUM_WAYS-1:0] ways_q[0:DEPTH-1];
  reg [PTR_W-1:0] head_q;
  reg [PTR_W-1:0] tail_q;
  reg [CNT_W-1:0] count_q;
  integer way;

  // Offer the lowest way of the head entry
  wire [NUM_WAYS-1:0] head_ways = ways_q[head_q];

  always @(*) begin
    dr_way = {WAY_W{1'b0}};
    for (way = NUM_WAYS - 1; way >= 0; way = way - 1) begin
      if (head_ways[way]) dr_way = way[WAY_W-1:0];
    end
  end

  assign dr_valid = (count_q != {CNT_W{1'b0}});
  assign dr_set = set_q[head_q];

  // Keep room for every pass in flight and for the passes that are never held
  assign dr_room = ({{(32 - CNT_W) {1'b0}}, FULL - count_q} >
                    {{(32 - PIPE_CNT_W) {1'b0}}, pipe_count} + {{(32 - CNT_W) {1'b0}}, SPARE_CNT});

  // Clear the way of a recovery pass and add what it found in its own set
  wire [NUM_WAYS-1:0] passed = {{(NUM_WAYS - 1) {1'b0}}, 1'b1} << tp_rec_way_t4;
  wire [NUM_WAYS-1:0] head_next = (head_ways & ~passed) | tp_rec_found_t4;
  wire pop = tp_rec_pass_t4 && (head_next == {NUM_WAYS{1'b0}});
  wire push = tp_rec_push_t4 && (count_q != FULL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= {PTR_W{1'b0}};
      tail_q  <= {PTR_W{1'b0}};
      count_q <= {CNT_W{1'b0}};
    end else begin
      if (pop) head_q <= (head_q == LAST) ? {PTR_W{1'b0}} : head_q + 1'b1;
      if (push) tail_q <= (tail_q == LAST) ? {PTR_W{1'b0}} : tail_q + 1'b1;
      count_q <= count_q + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (tp_rec_pass_t4 && !pop) ways_q[head_q] <= head_next;
    if (push) begin
      set_q[tail_q]  <= tp_rec_set_t4;
      ways_q[tail_q] <= tp_rec_ways_t4;
    end
  end

endmodule
