// Allocation isolation checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_alloc_chk #(
    parameter int NUM_CORES = 4,
    parameter int NUM_WAYS = 16,
    parameter int WAY_W = 4,
    parameter int PART_W = 3,
    parameter int MSHR_KIND_W = 2,
    parameter logic [MSHR_KIND_W-1:0] KIND_MISS = '0
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CORES*NUM_WAYS-1:0] bk_eff_mask,
    input logic tp_mshr_alloc_t4,
    input logic [MSHR_KIND_W-1:0] tp_mshr_alloc_kind_t4,
    input logic [PART_W-1:0] tp_mshr_alloc_part_t4,
    input logic [WAY_W-1:0] tp_mshr_alloc_way_t4,
    input logic alloc_fill_t4,
    input logic alloc_pref_t4
);
  // The victim is chosen at T3 from the mask of that cycle
  logic [NUM_CORES*NUM_WAYS-1:0] mask_t4;
  always_ff @(posedge clk) mask_t4 <= bk_eff_mask;

  logic [NUM_WAYS-1:0] part_mask_t4;
  assign part_mask_t4 = mask_t4[tp_mshr_alloc_part_t4*NUM_WAYS+:NUM_WAYS];

  // A miss allocates only inside its partition's effective mask
  a_alloc_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_mshr_alloc_t4 && tp_mshr_alloc_kind_t4 == KIND_MISS |->
      int'(tp_mshr_alloc_part_t4) < NUM_CORES && int'(tp_mshr_alloc_way_t4) < NUM_WAYS &&
      part_mask_t4[tp_mshr_alloc_way_t4])
  else
    $error(
        "lt_alloc_chk: partition %0d allocated way %0d outside its mask %h",
        tp_mshr_alloc_part_t4,
        tp_mshr_alloc_way_t4,
        part_mask_t4
    );

  c_alloc :
  cover property (@(posedge clk) disable iff (!rst_n)
      tp_mshr_alloc_t4 && tp_mshr_alloc_kind_t4 == KIND_MISS && part_mask_t4 != '1);

  // A fill allocates as a miss of its named partition, so the check above covers it
  c_fill_alloc :
  cover property (@(posedge clk) disable iff (!rst_n)
      tp_mshr_alloc_t4 && alloc_fill_t4 && part_mask_t4 != '1);

  c_pref_alloc :
  cover property (@(posedge clk) disable iff (!rst_n)
      tp_mshr_alloc_t4 && alloc_pref_t4 && part_mask_t4 != '1);

endmodule

bind lt_bank lt_alloc_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_WAYS(NUM_WAYS),
    .WAY_W(WAY_W),
    .PART_W(PART_W),
    .MSHR_KIND_W(MSHR_KIND_W),
    .KIND_MISS(MSHR_MISS)
) u_lt_alloc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bk_eff_mask(bk_eff_mask),
    .tp_mshr_alloc_t4(tp_mshr_alloc_t4),
    .tp_mshr_alloc_kind_t4(tp_mshr_alloc_kind_t4),
    .tp_mshr_alloc_part_t4(tp_mshr_alloc_part_t4),
    .tp_mshr_alloc_way_t4(tp_mshr_alloc_way_t4),
    .alloc_fill_t4(tp_mshr_alloc_opcode_t4 == OP_FILL),
    .alloc_pref_t4(tp_mshr_alloc_opcode_t4 == OP_FILL && u_tagpipe.pref_t4)
);

/* verilator lint_on SYNCASYNCNET */
