// Stride prefetcher checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_prefetch_chk #(
    parameter int NUM_CORES = 4,
    parameter int NUM_WAYS = 16,
    parameter int NUM_BANKS = 4,
    parameter int SETS_PER_BANK = 512,
    parameter int MSHRS_PER_BANK = 12,
    parameter int PA_WIDTH = 44
) (
    clk,
    rst_n,
    csr_pref_enable,
    csr_pref_max,
    pf_distance,
    bk_pref_rpt_valid,
    bk_pref_rpt_pop,
    bk_pref_busy,
    pf_fill_valid,
    pf_fill_part,
    pf_fill_addr,
    pf_pick_valid,
    pf_pick_part,
    pf_pick_stream,
    pf_pick_addr,
    pf_train_valid,
    pf_train_rule,
    pf_train_stream,
    pf_stream_valid,
    pf_stream_page,
    pf_stream_last,
    pf_stream_stride,
    pf_stream_conf,
    pf_stream_furthest
);
  /* verilator lint_off UNUSEDPARAM */
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_hash.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int S = PREF_STREAMS;
  localparam int OFF_W = PREF_OFFSET_W;
  localparam int PAGE_W = LA_W - OFF_W;
  localparam int RULE_W = 3;
  localparam logic [RULE_W-1:0] RULE_ALLOC = 3'd0;
  localparam logic [RULE_W-1:0] RULE_WINDOW = 3'd1;
  localparam logic [RULE_W-1:0] RULE_LAG = 3'd2;

  input logic clk;
  input logic rst_n;
  input logic [NUM_CORES-1:0] csr_pref_enable;
  input logic [NUM_CORES*PREF_DIST_W-1:0] csr_pref_max;
  input logic [NUM_CORES*PREF_DIST_W-1:0] pf_distance;
  input logic [NUM_BANKS-1:0] bk_pref_rpt_valid;
  input logic [NUM_BANKS-1:0] bk_pref_rpt_pop;
  input logic [NUM_BANKS*NUM_CORES-1:0] bk_pref_busy;
  input logic [NUM_BANKS-1:0] pf_fill_valid;
  input logic [PART_W-1:0] pf_fill_part;
  input logic [LA_W-1:0] pf_fill_addr;
  input logic pf_pick_valid;
  input logic [PART_W-1:0] pf_pick_part;
  input logic [PREF_STREAM_W-1:0] pf_pick_stream;
  input logic [LA_W-1:0] pf_pick_addr;
  input logic [NUM_CORES-1:0] pf_train_valid;
  input logic [NUM_CORES*RULE_W-1:0] pf_train_rule;
  input logic [NUM_CORES*PREF_STREAM_W-1:0] pf_train_stream;
  input logic [NUM_CORES*S-1:0] pf_stream_valid;
  input logic [NUM_CORES*S*PAGE_W-1:0] pf_stream_page;
  input logic [NUM_CORES*S*OFF_W-1:0] pf_stream_last;
  input logic [NUM_CORES*S*PREF_STRIDE_W-1:0] pf_stream_stride;
  input logic [NUM_CORES*S*PREF_CONF_W-1:0] pf_stream_conf;
  input logic [NUM_CORES*S*OFF_W-1:0] pf_stream_furthest;

  // Check from the second edge on, since the design holds no known value before its first edge
  logic clocked;
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // Distance of the last cycle, which the candidates of this cycle were found with
  logic [NUM_CORES*PREF_DIST_W-1:0] distance_last;
  always_ff @(posedge clk) distance_last <= pf_distance;

  // Inputs of the last two cycles, which the registered state of this cycle follows
  logic [NUM_CORES-1:0] enable_last;
  logic [NUM_CORES-1:0] enable_before;
  logic [NUM_CORES*PREF_DIST_W-1:0] max_last;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_last <= '0;
      enable_before <= '0;
      max_last <= '0;
    end else begin
      enable_last <= csr_pref_enable;
      enable_before <= enable_last;
      max_last <= csr_pref_max;
    end
  end

  // Flattened index of a stream
  function automatic int stream_index(input logic [PART_W-1:0] part,
                                      input logic [PREF_STREAM_W-1:0] stream);
    return int'(part) * S + int'(stream);
  endfunction

  // Pops and pushes
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      (bk_pref_rpt_pop & ~bk_pref_rpt_valid) == '0)
  else $error("lt_prefetch_chk: report popped from a bank with none waiting");

  a_pop_one :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) $onehot0(bk_pref_rpt_pop))
  else $error("lt_prefetch_chk: more than one report taken in a cycle");

  a_fill_one :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) $onehot0(pf_fill_valid))
  else $error("lt_prefetch_chk: more than one prefetch fill pushed in a cycle");

  a_fill_part :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      (pf_fill_valid != '0) |-> (int'(pf_fill_part) < NUM_CORES))
  else $error("lt_prefetch_chk: prefetch fill of partition %0d", pf_fill_part);

  // A push follows its pick, and its line lies in the page the stream held at the pick
  logic [PAGE_W-1:0] pick_page;
  always_comb begin
    pick_page = '0;
    if (int'(pf_pick_part) < NUM_CORES)
      pick_page = pf_stream_page[stream_index(pf_pick_part, pf_pick_stream)*PAGE_W+:PAGE_W];
  end

  // Keep the pick of the last cycle
  // In Verilator 5.052, $past inside a generate loop reads another instance's history, so every
  // check of a past value in this checker reads a flop instead.
  logic reset_last;
  logic pick_valid_last;
  logic [PART_W-1:0] pick_part_last;
  logic [PAGE_W-1:0] pick_page_last;
  logic [LA_W-1:0] pick_addr_last;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_last <= 1'b1;
      pick_valid_last <= 1'b0;
      pick_part_last <= '0;
      pick_page_last <= '0;
      pick_addr_last <= '0;
    end else begin
      reset_last <= 1'b0;
      pick_valid_last <= pf_pick_valid;
      pick_part_last <= pf_pick_part;
      pick_page_last <= pick_page;
      pick_addr_last <= pf_pick_addr;
    end
  end

  a_fill_after_pick :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      !reset_last |-> ((pf_fill_valid != '0) == pick_valid_last))
  else $error("lt_prefetch_chk: prefetch fill pushed without a pick, or a pick lost");

  a_fill_page :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      !reset_last && (pf_fill_valid != '0) |->
      (pf_fill_part == pick_part_last) && (pf_fill_addr[LA_W-1:OFF_W] == pick_page_last) &&
      (pf_fill_addr == pick_addr_last))
  else
    $error(
        "lt_prefetch_chk: prefetch fill 0x%0h of partition %0d outside the page of its stream",
        pf_fill_addr,
        pf_fill_part
    );

  a_fill_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      (pf_fill_valid != '0) |-> pf_fill_valid == (NUM_BANKS'(1) << lt_bank_of(
      pf_fill_addr
  )))
  else $error("lt_prefetch_chk: prefetch fill 0x%0h pushed outside its bank", pf_fill_addr);

  // Pushes never meet a busy entry, and only an enabled partition picks
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_fill_not_busy :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked)
        pf_fill_valid[bank] && (int'(pf_fill_part) < NUM_CORES) |->
        !bk_pref_busy[bank*NUM_CORES+int'(pf_fill_part)])
    else $error("lt_prefetch_chk: prefetch fill into the busy entry of bank %0d", bank);
  end

  a_pick_enabled :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      pf_pick_valid |-> (int'(pf_pick_part) < NUM_CORES) && enable_last[int'(pf_pick_part)])
  else $error("lt_prefetch_chk: pick for disabled partition %0d", pf_pick_part);

  // A picked line is the next one of its stream, inside the page and the distance of the last cycle
  logic pick_ok;
  always_comb begin
    int index;
    int stride;
    int next;
    int ahead;
    int distance;
    pick_ok = 1'b1;
    index = 0;
    stride = 0;
    next = 0;
    ahead = 0;
    distance = 0;
    if (pf_pick_valid && (int'(pf_pick_part) < NUM_CORES)) begin
      index = stream_index(pf_pick_part, pf_pick_stream);
      stride = int'($signed(pf_stream_stride[index*PREF_STRIDE_W+:PREF_STRIDE_W]));
      next = int'(pf_stream_furthest[index*OFF_W+:OFF_W]) + stride;
      ahead = (next - int'(pf_stream_last[index*OFF_W+:OFF_W])) * ((stride < 0) ? -1 : 1);
      distance = int'(distance_last[int'(pf_pick_part)*PREF_DIST_W+:PREF_DIST_W]);
      pick_ok = pf_stream_valid[index] && (stride != 0) &&
          (pf_stream_conf[index*PREF_CONF_W+:PREF_CONF_W] >= PREF_CONF_SURE) &&
          (next >= 0) && (next < (1 << OFF_W)) && (int'(pf_pick_addr[OFF_W-1:0]) == next) &&
          (distance > 0) && (ahead > 0) && (ahead <= distance * ((stride < 0) ? -stride : stride));
    end
  end

  a_pick_next :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) !reset_last |-> pick_ok)
  else
    $error(
        "lt_prefetch_chk: partition %0d stream %0d picked line 0x%0h that is not its next candidate",
        pf_pick_part,
        pf_pick_stream,
        pf_pick_addr
    );

  // Stream tables
  for (genvar part = 0; part < NUM_CORES; part++) begin : g_part
    logic [PREF_DIST_W-1:0] distance;
    logic [S-1:0] valid;
    assign distance = pf_distance[part*PREF_DIST_W+:PREF_DIST_W];
    assign valid = pf_stream_valid[part*S+:S];

    a_distance_max :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked)
        distance <= max_last[part*PREF_DIST_W+:PREF_DIST_W])
    else
      $error(
          "lt_prefetch_chk: partition %0d distance %0d above its maximum %0d",
          part,
          distance,
          max_last[part*PREF_DIST_W+:PREF_DIST_W]
      );

    a_disabled_empty :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked)
        enable_before[part] || (valid == '0))
    else $error("lt_prefetch_chk: disabled partition %0d keeps a stream", part);

    for (genvar stream = 0; stream < S; stream++) begin : g_stream
      localparam int INDEX = part * S + stream;
      logic signed [PREF_STRIDE_W-1:0] stride;
      logic [OFF_W-1:0] last;
      logic [OFF_W-1:0] furthest;
      assign stride = $signed(pf_stream_stride[INDEX*PREF_STRIDE_W+:PREF_STRIDE_W]);
      assign last = pf_stream_last[INDEX*OFF_W+:OFF_W];
      assign furthest = pf_stream_furthest[INDEX*OFF_W+:OFF_W];

      a_stride_range :
      assert property (@(posedge clk) disable iff (!rst_n || !clocked)
          valid[stream] |-> (stride >= -PREF_STRIDE_MAX) && (stride <= PREF_STRIDE_MAX))
      else $error("lt_prefetch_chk: partition %0d stream %0d stride out of range", part, stream);

      // Furthest never lies behind last
      a_furthest_ahead :
      assert property (@(posedge clk) disable iff (!rst_n || !clocked)
          valid[stream] |->
          ((stride > 0) ? (furthest >= last) : (stride < 0) ? (furthest <= last) :
           (furthest == last)))
      else
        $error(
            "lt_prefetch_chk: partition %0d stream %0d furthest %0d behind last %0d",
            part,
            stream,
            furthest,
            last
        );

      for (genvar other = stream + 1; other < S; other++) begin : g_other
        a_page_unique :
        assert property (@(posedge clk) disable iff (!rst_n || !clocked)
            valid[stream] && valid[other] |->
            pf_stream_page[INDEX*PAGE_W+:PAGE_W] != pf_stream_page[(part*S+other)*PAGE_W+:PAGE_W])
        else
          $error(
              "lt_prefetch_chk: partition %0d streams %0d and %0d hold one page",
              part,
              stream,
              other
          );
      end

      c_confident :
      cover property (@(posedge clk) disable iff (!rst_n)
          valid[stream] && (pf_stream_conf[INDEX*PREF_CONF_W+:PREF_CONF_W] >= PREF_CONF_SURE));
    end

    logic [RULE_W-1:0] rule;
    assign rule = pf_train_rule[part*RULE_W+:RULE_W];

    c_window :
    cover property (@(posedge clk) disable iff (!rst_n) pf_train_valid[part] && (rule == RULE_WINDOW));

    c_lag :
    cover property (@(posedge clk) disable iff (!rst_n) pf_train_valid[part] && (rule == RULE_LAG) &&
        (pf_stream_stride[
        (part*S+int'(pf_train_stream[part*PREF_STREAM_W+:PREF_STREAM_W]))*PREF_STRIDE_W+:PREF_STRIDE_W]
        != '0));

    c_fifth_page :
    cover property (@(posedge clk) disable iff (!rst_n)
        pf_train_valid[part] && (rule == RULE_ALLOC) && (valid == '1));

    c_train_meets_pick :
    cover property (@(posedge clk) disable iff (!rst_n)
        pf_train_valid[part] && pf_pick_valid && (int'(pf_pick_part) == part) &&
        (pf_pick_stream == pf_train_stream[part*PREF_STREAM_W+:PREF_STREAM_W]) && (rule != RULE_ALLOC));
  end

  c_push :
  cover property (@(posedge clk) disable iff (!rst_n) pf_fill_valid != '0);

endmodule

bind lt_prefetch lt_prefetch_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_WAYS(NUM_WAYS),
    .NUM_BANKS(NUM_BANKS),
    .SETS_PER_BANK(SETS_PER_BANK),
    .MSHRS_PER_BANK(MSHRS_PER_BANK),
    .PA_WIDTH(PA_WIDTH)
) u_lt_prefetch_chk (.*);

/* verilator lint_on SYNCASYNCNET */
