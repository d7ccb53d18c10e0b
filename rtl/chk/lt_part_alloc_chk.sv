// Bank way allocation checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_part_alloc_chk #(
    parameter int NUM_CORES = 4,
    parameter int NUM_WAYS  = 16,
    parameter int COUNT_W   = 5
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_WAYS-1:0] pa_ways_q,
    input logic [COUNT_W-1:0] pa_enabled_q,
    input logic [NUM_CORES*COUNT_W-1:0] pa_count_q,
    input logic pa_mask_valid,
    input logic [NUM_CORES*NUM_WAYS-1:0] pa_mask
);
  logic [NUM_WAYS-1:0] union_ways;
  logic overlap;
  logic empty;
  int held;

  always_comb begin
    union_ways = '0;
    overlap = 1'b0;
    empty = 1'b0;
    held = 0;
    for (int part = 0; part < NUM_CORES; part++) begin
      if ((union_ways & pa_mask[part*NUM_WAYS+:NUM_WAYS]) != '0) overlap = 1'b1;
      if (pa_mask[part*NUM_WAYS+:NUM_WAYS] == '0) empty = 1'b1;
      union_ways = union_ways | pa_mask[part*NUM_WAYS+:NUM_WAYS];
      held += int'(pa_count_q[part*COUNT_W+:COUNT_W]);
    end
  end

  // Never hand out more ways than the bank has
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held <= int'(pa_enabled_q))
  else $error("lt_part_alloc_chk: %0d ways handed out of %0d", held, pa_enabled_q);

  // A new set of masks covers the enabled ways, each mask non-empty, disjoint unless ways are short
  a_masks_cover :
  assert property (@(posedge clk) disable iff (!rst_n) pa_mask_valid |-> union_ways == pa_ways_q)
  else $error("lt_part_alloc_chk: masks %h do not cover the ways %h", pa_mask, pa_ways_q);

  a_masks_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pa_mask_valid |-> !empty)
  else $error("lt_part_alloc_chk: a new mask is empty");

  a_masks_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
      pa_mask_valid && int'(pa_enabled_q) >= NUM_CORES |-> !overlap)
  else $error("lt_part_alloc_chk: masks overlap with enough ways for every partition");

endmodule

bind lt_part_alloc lt_part_alloc_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_WAYS (NUM_WAYS),
    .COUNT_W  (COUNT_W)
) u_lt_part_alloc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pa_ways_q(pa_ways_q),
    .pa_enabled_q(pa_enabled_q),
    .pa_count_q(pa_count_q),
    .pa_mask_valid(pa_mask_valid),
    .pa_mask(pa_mask)
);

/* verilator lint_on SYNCASYNCNET */
