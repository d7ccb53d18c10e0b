// Tag pipeline checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_tagpipe_chk #(
    parameter int NUM_CORES = 4,
    parameter int NUM_WAYS = 16,
    parameter int MSHRS = 12,
    parameter int SET_W = 9,
    parameter int MSHR_W = 4,
    parameter int WAY_W = 4,
    parameter int BUSY_N = 4,
    parameter int RSP_CNT_W = 3,
    parameter int RSP_LINES = 2,
    parameter int SNP_ENTRIES = 8,
    parameter int SNP_ENTRY_W = 3,
    parameter int LA_W = 38,
    parameter int BANK_BITS = 2,
    parameter int TAG_ENTRY_W = 32,
    parameter int CORE_W = 2,
    parameter int SLOT_W = 4,
    parameter int NUM_SLOTS = 16,
    parameter int PART_W = 3,
    parameter int FILL_SOURCES = 1,
    parameter int FILL_SHARE = 2,
    parameter int FILL_AGE_MAX = 256,
    parameter int RB_ST_W = 3,
    parameter logic [RB_ST_W-1:0] SLOT_FREE = 3'd0,
    parameter logic [RB_ST_W-1:0] SLOT_PARKED = 3'd3,
    parameter logic [RB_ST_W-1:0] SLOT_RECOVER = 3'd5
) (
    input logic clk,
    input logic rst_n,
    input logic bk_init_done,
    input logic sel_valid_t0,
    input logic [SET_W-1:0] sel_set_t0,
    input logic [BUSY_N-1:0] busy_valid,
    input logic [BUSY_N*SET_W-1:0] busy_set,
    input logic [NUM_CORES*RSP_CNT_W-1:0] rsp_count,
    input logic bk_req_valid,
    input logic req_slot_found,
    input logic bk_snp_valid,
    input logic bk_snp_ready,
    input logic mshr_wake_valid,
    input logic tp_wake_take,
    input logic tp_mshr_alloc_t4,
    input logic [MSHR_W-1:0] tp_mshr_alloc_idx_t4,
    input logic mshr_free_any,
    input logic [MSHRS-1:0] sh_valid,
    input logic tp_mshr_cpl_t4,
    input logic [MSHR_W-1:0] tp_mshr_cpl_idx_t4,
    input logic valid_t3,
    input logic [NUM_WAYS-1:0] hit_ways_t3,
    input logic ev_victim_ok_t3,
    input logic [WAY_W-1:0] ev_victim_way_t3,
    input logic [NUM_WAYS-1:0] tp_locked_ways_t3,
    input logic [NUM_WAYS-1:0] tp_alloc_mask_t3,
    input logic tp_wbb_alloc_t4,
    input logic ev_free_any,
    input logic [SNP_ENTRIES-1:0] snp_busy,
    input logic line_pass_t0,
    input logic [LA_W-1:0] sel_addr_t0,
    input logic valid_t4,
    input logic snoop_pass_t4,
    input logic [SNP_ENTRY_W-1:0] snp_entry_t4,
    input logic snp_probing_t4,
    input logic snp_done_t4,
    input logic [LA_W-1:0] addr_t4,
    input logic [WAY_W-1:0] hit_way_t4,
    input logic tag_wr_t4,
    input logic [NUM_WAYS*TAG_ENTRY_W-1:0] tag_row_t4,
    input logic [NUM_WAYS*TAG_ENTRY_W-1:0] tag_wr_row_t4,
    input logic dop_array_t4,
    input logic [WAY_W-1:0] tp_dop_way_t4,
    input logic miss_alloc_t4,
    input logic [WAY_W-1:0] alloc_way_t4,
    input logic new_taken_t0,
    input logic [SLOT_W-1:0] sel_slot_t0,
    input logic [CORE_W-1:0] sel_core_t0,
    input logic [NUM_SLOTS-1:0] new_oldest,
    input logic [CORE_W-1:0] turn_core,
    input logic turn_oldest,
    input logic [LA_W-1:0] bk_snp_addr,
    input logic bk_snp_kind,
    input logic snp_lookup_offer,
    input logic snp_held,
    input logic snp_lookup_held,
    input logic [MSHRS-1:0] cpl_elig,
    input logic cpl_taken_t0,
    input logic [MSHR_W-1:0] sel_mshr_t0,
    input logic t0_open,
    input logic turn_first,
    input logic wake_first,
    input logic urgent_taken,
    input logic urgent_request,
    input logic snoop_hold,
    input logic [FILL_SOURCES-1:0] fill_push,
    input logic [FILL_SOURCES*PART_W-1:0] fill_push_part,
    input logic [FILL_SOURCES*NUM_CORES-1:0] fill_entry_valid,
    input logic [FILL_SOURCES*NUM_CORES-1:0] fill_entry_new,
    input logic [FILL_SOURCES*NUM_CORES-1:0] fill_entry_taken,
    input logic [FILL_SOURCES*NUM_CORES-1:0] fill_entry_aged,
    input logic [FILL_SOURCES*NUM_CORES-1:0] fill_entry_rejected,
    input logic [FILL_SOURCES*NUM_CORES-1:0] fill_qdrop,
    input logic fill_evt_valid,
    input logic [PART_W-1:0] fill_evt_part,
    input logic fill_evt_src,
    input logic [3:0] fill_stage,
    input logic [4*PART_W-1:0] fill_stage_part,
    input logic [3:0] fill_stage_src,
    input logic fill_alloc_t4,
    input logic fill_in_tag,
    input logic fill_in_mshr,
    input logic fill_in_wbb,
    input logic fill_in_parked,
    input logic fill_in_snoop,
    input logic fill_no_reserve,
    input logic fill_no_share,
    input logic fill_no_way,
    input logic fill_no_wbb,
    input logic tp_mshr_merge_t4,
    input logic [MSHR_W-1:0] tp_mshr_merge_idx_t4,
    input logic park_on_mshr_t4,
    input logic park_store_t4,
    input logic [MSHR_W-1:0] park_mshr_t4,
    input logic cpl_pass_t4,
    input logic [MSHR_W-1:0] cpl_mshr_t4,
    input logic [WAY_W-1:0] cpl_way_t4,
    input logic [NUM_WAYS-1:0] pf_row_t4,
    input logic [NUM_WAYS-1:0] pf_wr_row_t4,
    input logic pf_clear_t4,
    input logic tag_wr_t5,
    input logic first_lookup_t4,
    input logic rpt_push_t5,
    input logic [1:0] rpt_valid,
    input logic bk_pref_rpt_pop,
    input logic bk_pref_rpt_valid,
    input logic bk_pref_hit_valid,
    input logic bk_pref_rdrop_valid,
    input logic fill_present_t4,
    input logic [NUM_SLOTS*RB_ST_W-1:0] rb_state,
    input logic [NUM_SLOTS*LA_W-1:0] rb_addr,
    input logic [SLOT_W-1:0] slot_t4,
    input logic park_t4,
    input logic [SLOT_W-1:0] wake_slot
);

  // Select nothing before the init sweep ends
  a_no_select_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sel_valid_t0 |-> bk_init_done)
  else $error("lt_tagpipe_chk: operation selected during the init sweep in %m");

  a_no_snoop_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) bk_snp_ready |-> bk_init_done)
  else $error("lt_tagpipe_chk: snoop taken during the init sweep in %m");

  // Keep the same-set interlock
  generate
    for (genvar stage = 0; stage < BUSY_N; stage++) begin : g_interlock
      a_set_interlock :
      assert property (@(posedge clk) disable iff (!rst_n)
          sel_valid_t0 && busy_valid[stage] |-> busy_set[stage*SET_W+:SET_W] != sel_set_t0)
      else
        $error("lt_tagpipe_chk: set %0d selected while held by place %0d in %m", sel_set_t0, stage);
    end
  endgenerate

  // Keep every response-slot count between zero and its start value
  generate
    for (genvar core = 0; core < NUM_CORES; core++) begin : g_slots
      a_rsp_count_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          int'(rsp_count[core*RSP_CNT_W+:RSP_CNT_W]) <= RSP_LINES)
      else $error("lt_tagpipe_chk: response slots of core %0d out of range in %m", core);
    end
  endgenerate

  // Accept a request only into a free slot of its core
  a_req_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) bk_req_valid |-> req_slot_found)
  else $error("lt_tagpipe_chk: request without a free request-buffer slot in %m");

  // Take only what is offered
  a_snoop_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bk_snp_ready |-> bk_snp_valid)
  else $error("lt_tagpipe_chk: snoop ready without valid in %m");

  a_wake_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tp_wake_take |-> mshr_wake_valid)
  else $error("lt_tagpipe_chk: woken slot taken without an offer in %m");

  // Never allocate a busy MSHR or WBB entry, never complete a free MSHR. A directory recovery
  // takes the MSHR kept for it, which the free flag of other passes leaves out.
  a_mshr_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_mshr_alloc_t4 |-> mshr_free_any && !sh_valid[tp_mshr_alloc_idx_t4])
  else $error("lt_tagpipe_chk: MSHR %0d allocated twice in %m", tp_mshr_alloc_idx_t4);

  a_mshr_cpl_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_mshr_cpl_t4 |-> sh_valid[tp_mshr_cpl_idx_t4])
  else $error("lt_tagpipe_chk: completion pass for free MSHR %0d in %m", tp_mshr_cpl_idx_t4);

  a_wbb_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) tp_wbb_alloc_t4 |-> ev_free_any)
  else $error("lt_tagpipe_chk: WBB allocated with no free entry in %m");

  // Hold a line in at most one way of a set
  a_one_hit_way :
  assert property (@(posedge clk) disable iff (!rst_n) valid_t3 |-> $onehot0(hit_ways_t3))
  else $error("lt_tagpipe_chk: line found in two ways in %m");

  // Choose a victim inside the mask and never a locked way
  a_victim_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_t3 && ev_victim_ok_t3 |-> !tp_locked_ways_t3[ev_victim_way_t3])
  else $error("lt_tagpipe_chk: locked way %0d chosen as victim in %m", ev_victim_way_t3);

  a_victim_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_t3 && ev_victim_ok_t3 |-> tp_alloc_mask_t3[ev_victim_way_t3])
  else $error("lt_tagpipe_chk: victim way %0d outside the mask in %m", ev_victim_way_t3);

  // Follow each snoop probe phase with its line and way
  logic [SNP_ENTRIES-1:0] probing;
  logic [LA_W-1:0] probe_line[SNP_ENTRIES];
  logic [WAY_W-1:0] probe_way[SNP_ENTRIES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probing <= '0;
    end else begin
      if (snp_done_t4) probing[snp_entry_t4] <= 1'b0;
      if (snp_probing_t4) begin
        probing[snp_entry_t4] <= 1'b1;
        probe_line[snp_entry_t4] <= addr_t4;
        probe_way[snp_entry_t4] <= hit_way_t4;
      end
    end
  end

  a_probing_matches :
  assert property (@(posedge clk) disable iff (!rst_n) snp_busy == probing)
  else $error("lt_tagpipe_chk: snoop probe phases %b, expected %b in %m", snp_busy, probing);

  generate
    for (genvar entry = 0; entry < SNP_ENTRIES; entry++) begin : g_snoop_line
      wire same_set_t4 = probing[entry] &&
          probe_line[entry][BANK_BITS+:SET_W] == addr_t4[BANK_BITS+:SET_W];
      wire other_pass_t4 = valid_t4 && !(snoop_pass_t4 && snp_entry_t4 == entry);

      // Select no request, replay or completion of a line in its snoop probe phase
      a_line_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          line_pass_t0 && probing[entry] |-> sel_addr_t0 != probe_line[entry])
      else
        $error(
            "lt_tagpipe_chk: line %h selected during the probe phase of snoop %0d in %m",
            sel_addr_t0,
            entry
        );

      // Leave the snooped way to its snoop until the probe phase ends
      a_way_tag_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          other_pass_t4 && same_set_t4 && tag_wr_t4 |->
          tag_wr_row_t4[probe_way[entry]*TAG_ENTRY_W+:TAG_ENTRY_W] ==
          tag_row_t4[probe_way[entry]*TAG_ENTRY_W+:TAG_ENTRY_W])
      else
        $error(
            "lt_tagpipe_chk: way %0d of snoop %0d rewritten by another pass in %m",
            probe_way[entry],
            entry
        );

      a_way_data_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          other_pass_t4 && same_set_t4 && dop_array_t4 |-> tp_dop_way_t4 != probe_way[entry])
      else
        $error(
            "lt_tagpipe_chk: data of way %0d of snoop %0d used by another pass in %m",
            probe_way[entry],
            entry
        );

      // Cover a miss allocating beside a snoop in its probe phase
      c_alloc_beside_snoop :
      cover property (@(posedge clk) disable iff (!rst_n)
          other_pass_t4 && same_set_t4 && miss_alloc_t4 && alloc_way_t4 != probe_way[entry]);
    end
  endgenerate

  // Take the oldest new request of the core whose turn it is
  // Once that request's hold clears it waits for no other new request (a bound of zero
  // new-request selections), only for the passes that rank above new requests.
  a_turn_oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_taken_t0 && turn_oldest |-> sel_core_t0 == turn_core && new_oldest[sel_slot_t0])
  else
    $error(
        "lt_tagpipe_chk: slot %0d taken while the oldest request of core %0d was eligible in %m",
        sel_slot_t0,
        turn_core
    );

  // Keep a snoop offer until the bank takes it
  // The arbiter checks an offered snoop's set one cycle ahead, which holds only for a steady offer.
  a_snoop_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bk_snp_valid && !bk_snp_ready |=> bk_snp_valid && $stable(
      bk_snp_addr
  ) && $stable(
      bk_snp_kind
  ))
  else $error("lt_tagpipe_chk: snoop offer changed before the bank took it in %m");

  // Take a snoop only into a set that was free in the cycle before
  // Completion passes are checked the same way and rank above snoops, so a snoop cannot win the
  // first free cycle of a set from a waiting completion pass.
  logic snoop_set_free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_set_free_q <= 1'b0;
    end else begin
      snoop_set_free_q <= 1'b1;
      for (int place = 0; place < BUSY_N; place++) begin
        if (busy_valid[place] && busy_set[place*SET_W+:SET_W] == bk_snp_addr[BANK_BITS+:SET_W])
          snoop_set_free_q <= 1'b0;
      end
    end
  end

  a_snoop_set_free_before :
  assert property (@(posedge clk) disable iff (!rst_n) bk_snp_ready |-> snoop_set_free_q)
  else $error("lt_tagpipe_chk: snoop taken in the first free cycle of its set in %m");

  // Take an eligible completion pass before any other MSHR gets two
  // An MSHR has one completion pass per allocation and the rotation lets each other MSHR go ahead
  // once. Urgent maintenance passes and urgent requests are not counted, because the maintenance
  // starvation rule and the urgency counters limit them. The count restarts when the pass loses its
  // eligibility.
  localparam int CplCountW = $clog2(MSHRS + 2);
  logic [CplCountW-1:0] cpl_passed[MSHRS];

  generate
    for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : g_cpl_bound
      wire taken = cpl_taken_t0 && sel_mshr_t0 == mshr;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cpl_passed[mshr] <= '0;
        end else if (!cpl_elig[mshr] || taken) begin
          cpl_passed[mshr] <= '0;
        end else if (cpl_taken_t0 && int'(cpl_passed[mshr]) < MSHRS) begin
          cpl_passed[mshr] <= cpl_passed[mshr] + 1'b1;
        end
      end

      a_completion_bound :
      assert property (@(posedge clk) disable iff (!rst_n) int'(cpl_passed[mshr]) < MSHRS)
      else
        $error(
            "lt_tagpipe_chk: completion pass of MSHR %0d eligible behind %0d other completions in %m",
            mshr,
            MSHRS
        );
    end
  endgenerate

  // Take an eligible snoop lookup behind at most one completion pass per MSHR
  // While a lookup is eligible and not held, only completions and urgent maintenance passes rank
  // above it, and no MSHR can be allocated. The count restarts when the lookup loses its
  // eligibility or is held.
  logic snoop_lookup_ready;
  logic [CplCountW-1:0] snoop_passed;

  assign snoop_lookup_ready = snp_lookup_offer && !snp_held && !snp_lookup_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_passed <= '0;
    end else if (!snoop_lookup_ready || bk_snp_ready) begin
      snoop_passed <= '0;
    end else if (cpl_taken_t0 && int'(snoop_passed) <= MSHRS) begin
      snoop_passed <= snoop_passed + 1'b1;
    end
  end

  a_snoop_lookup_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(snoop_passed) <= MSHRS)
  else
    $error("lt_tagpipe_chk: eligible snoop lookup behind %0d completion passes in %m", MSHRS + 1);

  // Take an urgent request in the first cycle in which it is eligible
  // No pass ranks above an urgent request or wake while its hold is active, because the hold is
  // suspended while a maintenance pass is urgent.
  a_urgent_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      t0_open && (turn_first || wake_first) |-> urgent_taken)
  else $error("lt_tagpipe_chk: eligible urgent request not taken in %m");

  // Cover the urgency cases
  c_turn_urgent_taken :
  cover property (@(posedge clk) disable iff (!rst_n) turn_first && urgent_taken);

  c_wake_urgent_taken :
  cover property (@(posedge clk) disable iff (!rst_n) wake_first && urgent_taken);

  c_snoop_held_by_urgency :
  cover property (@(posedge clk) disable iff (!rst_n) bk_snp_valid && snp_lookup_held && !snp_held);

  c_snoop_let_go :
  cover property (@(posedge clk) disable iff (!rst_n)
      urgent_request && !snoop_hold && bk_snp_ready && snp_lookup_offer);

  // Cover the interesting arbitration cases
  c_turn_held :
  cover property (@(posedge clk) disable iff (!rst_n) new_taken_t0 && !turn_oldest);

  c_wake_taken :
  cover property (@(posedge clk) disable iff (!rst_n) tp_wake_take);

  c_snoop_probing :
  cover property (@(posedge clk) disable iff (!rst_n) snp_busy != '0);

  // Request order on one line
  logic [RB_ST_W-1:0] slot_state[NUM_SLOTS];
  logic [LA_W-1:0] slot_line[NUM_SLOTS];
  logic [NUM_SLOTS-1:0] line_waiting_t4;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_state[slot] = rb_state[slot*RB_ST_W+:RB_ST_W];
      slot_line[slot]  = rb_addr[slot*LA_W+:LA_W];
    end
  end

  // Find other slots of the T4 line that wait in the replay queue or for a recovery
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      line_waiting_t4[slot] = slot != int'(slot_t4) && slot_line[slot] == addr_t4 &&
          (slot_state[slot] == SLOT_PARKED || slot_state[slot] == SLOT_RECOVER);
    end
  end

  // Merge no first pass of a store ahead of them
  a_merge_behind_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_mshr_merge_t4 && first_lookup_t4 |-> line_waiting_t4 == '0)
  else
    $error(
        "lt_tagpipe_chk: slot %0d merged into MSHR %0d ahead of slots %b of line %h in %m",
        $sampled(
            slot_t4
        ),
        $sampled(
            tp_mshr_merge_idx_t4
        ),
        $sampled(
            line_waiting_t4
        ),
        $sampled(
            addr_t4
        )
    );

  // Keep the order in which slots take their place in the replay queue
  // A slot keeps its place from its first park until its request leaves the request buffer,
  // through its replays, data check and recovery.
  logic [NUM_SLOTS-1:0] placed_q;
  logic [NUM_SLOTS-1:0] placed_before_q[NUM_SLOTS];
  logic [NUM_SLOTS-1:0] line_ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placed_q <= '0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) placed_before_q[slot] <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slot_state[slot] == SLOT_FREE) placed_q[slot] <= 1'b0;
      end
      if (park_t4 && !placed_q[slot_t4]) begin
        placed_q[slot_t4] <= 1'b1;
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          placed_before_q[slot_t4][slot] <= placed_q[slot] && slot_state[slot] != SLOT_FREE &&
              slot != int'(slot_t4);
          if (slot != int'(slot_t4)) placed_before_q[slot][slot_t4] <= 1'b0;
        end
      end
    end
  end

  // Find placed requests of the offered slot's line that took their place before it
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      line_ahead[slot] = placed_q[slot] && slot_state[slot] != SLOT_FREE &&
          placed_before_q[wake_slot][slot] && slot_line[slot] == slot_line[wake_slot];
    end
  end

  // Offer a replay only at the head of its line
  a_replay_line_head :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_wake_valid |-> line_ahead == '0)
  else
    $error(
        "lt_tagpipe_chk: slot %0d offered for replay behind slots %b of its line in %m",
        $sampled(
            wake_slot
        ),
        $sampled(
            line_ahead
        )
    );

  // Cover both outcomes of a first-pass store at an MSHR
  c_merge_first_pass :
  cover property (@(posedge clk) disable iff (!rst_n) tp_mshr_merge_t4 && first_lookup_t4);

  c_store_parked_behind_line :
  cover property (@(posedge clk) disable iff (!rst_n)
      park_on_mshr_t4 && park_store_t4 && first_lookup_t4 && line_waiting_t4 != '0);

  // Internal fills
  localparam int FillEntries = FILL_SOURCES * NUM_CORES;
  localparam int LiveMax = FILL_SOURCES + 6;
  localparam int AgeW = $clog2(FILL_AGE_MAX + 2);

  // Keep the fill MSHRs of each partition from the allocations and completion passes
  logic [MSHRS-1:0] fill_mshr;
  int fill_count[NUM_CORES];
  logic [PART_W-1:0] fill_mshr_part[MSHRS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_mshr <= '0;
      for (int part = 0; part < NUM_CORES; part++) fill_count[part] <= 0;
    end else begin
      if (tp_mshr_cpl_t4 && fill_mshr[tp_mshr_cpl_idx_t4]) begin
        fill_mshr[tp_mshr_cpl_idx_t4] <= 1'b0;
        fill_count[fill_mshr_part[tp_mshr_cpl_idx_t4]] <=
            fill_count[fill_mshr_part[tp_mshr_cpl_idx_t4]] - 1;
      end
      if (tp_mshr_alloc_t4) fill_mshr[tp_mshr_alloc_idx_t4] <= fill_alloc_t4;
      if (fill_alloc_t4) begin
        fill_mshr_part[tp_mshr_alloc_idx_t4] <= fill_stage_part[3*PART_W+:PART_W];
        fill_count[fill_stage_part[3*PART_W+:PART_W]] <=
            fill_count[fill_stage_part[3*PART_W+:PART_W]] + 1 -
            ((tp_mshr_cpl_t4 && fill_mshr[tp_mshr_cpl_idx_t4] &&
              fill_mshr_part[tp_mshr_cpl_idx_t4] == fill_stage_part[3*PART_W+:PART_W]) ? 1 : 0);
      end
    end
  end

  // Follow every pushed fill of each partition until its outcome is reported
  // A fill is live from its push until its queue drop or its T4 outcome leaves the bank. It is
  // then in the queue, in a queue drop reported in the next cycle, in T1 to T4, or in the T5
  // outcome register, so a partition with none of these has no live fill.
  // Each source and partition is followed on its own, so a stash and a prefetch of one
  // partition cannot hide each other's lost outcome.
  int live[FillEntries];
  logic [FillEntries-1:0] fill_quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < FillEntries; entry++) live[entry] <= 0;
    end else begin
      for (int source = 0; source < FILL_SOURCES; source++) begin
        for (int part = 0; part < NUM_CORES; part++) begin
          live[source*NUM_CORES+part] <= live[source*NUM_CORES+part] +
              ((fill_push[source] && int'(fill_push_part[source*PART_W+:PART_W]) == part) ? 1 : 0) -
              (fill_qdrop[source*NUM_CORES+part] ? 1 : 0) -
              ((fill_evt_valid && int'(fill_evt_src) == source && int'(fill_evt_part) == part) ? 1 : 0);
        end
      end
    end
  end

  always_comb begin
    for (int source = 0; source < FILL_SOURCES; source++) begin
      for (int part = 0; part < NUM_CORES; part++) begin
        fill_quiet[source*NUM_CORES+part] = !fill_qdrop[source*NUM_CORES+part] &&
            !(fill_evt_valid && int'(fill_evt_src) == source && int'(fill_evt_part) == part) &&
            !fill_entry_valid[source*NUM_CORES+part];
        for (int stage = 0; stage < 4; stage++) begin
          if (fill_stage[stage] && int'(fill_stage_src[stage]) == source &&
              int'(fill_stage_part[stage*PART_W+:PART_W]) == part)
            fill_quiet[source*NUM_CORES+part] = 1'b0;
        end
      end
    end
  end

  generate
    for (genvar entry = 0; entry < FillEntries; entry++) begin : g_fill_part
      a_fill_one_outcome :
      assert property (@(posedge clk) disable iff (!rst_n)
          live[entry] >= 0 && live[entry] <= LiveMax &&
          (fill_quiet[entry] -> live[entry] == 0))
      else
        $error(
            "lt_tagpipe_chk: source %0d partition %0d has %0d fills without an outcome in %m",
            entry / NUM_CORES,
            entry % NUM_CORES,
            live[entry]
        );
    end
  endgenerate

  // Count how long each queue entry has waited since its push
  logic [AgeW-1:0] fill_waited[FillEntries];

  generate
    for (genvar entry = 0; entry < FillEntries; entry++) begin : g_fill_entry
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) fill_waited[entry] <= '0;
        else if (fill_entry_new[entry]) fill_waited[entry] <= AgeW'(2);
        else if (fill_entry_valid[entry] && int'(fill_waited[entry]) <= FILL_AGE_MAX)
          fill_waited[entry] <= fill_waited[entry] + 1'b1;
      end

      a_fill_age :
      assert property (@(posedge clk) disable iff (!rst_n)
          fill_entry_valid[entry] && !fill_entry_new[entry] |-> int'(fill_waited[entry]) <= FILL_AGE_MAX)
      else
        $error("lt_tagpipe_chk: fill entry %0d older than %0d cycles in %m", entry, FILL_AGE_MAX);

      a_fill_age_drop :
      assert property (@(posedge clk) disable iff (!rst_n)
          fill_entry_aged[entry] |-> int'(fill_waited[entry]) == FILL_AGE_MAX)
      else $error("lt_tagpipe_chk: fill entry %0d dropped before its age in %m", entry);
    end
  endgenerate

  // Never take a fill MSHR for a partition at its share while another partition's fill waits
  // in the queue or in T1 to T3
  logic fill_other_wait;

  always_comb begin
    fill_other_wait = 1'b0;
    for (int stage = 0; stage < 3; stage++) begin
      if (fill_stage[stage] &&
          fill_stage_part[stage*PART_W+:PART_W] != fill_stage_part[3*PART_W+:PART_W])
        fill_other_wait = 1'b1;
    end
    for (int entry = 0; entry < FillEntries; entry++) begin
      if (fill_entry_valid[entry] && (entry % NUM_CORES) != int'(fill_stage_part[3*PART_W+:PART_W]))
        fill_other_wait = 1'b1;
    end
  end

  a_fill_share :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_alloc_t4 |-> !(fill_count[fill_stage_part[3*PART_W+:PART_W]] >= FILL_SHARE &&
                          fill_other_wait))
  else
    $error(
        "lt_tagpipe_chk: partition %0d took a fill MSHR beyond its share in %m",
        $sampled(
            fill_stage_part[3*PART_W+:PART_W]
        )
    );

  // Cover the fill outcomes and the requests that meet a fill MSHR
  c_fill_allocated :
  cover property (@(posedge clk) disable iff (!rst_n) fill_alloc_t4);

  c_fill_present_tag :
  cover property (@(posedge clk) disable iff (!rst_n) fill_stage[3] && fill_in_tag);

  c_fill_present_mshr :
  cover property (@(posedge clk) disable iff (!rst_n) fill_stage[3] && fill_in_mshr);

  c_fill_present_wbb :
  cover property (@(posedge clk) disable iff (!rst_n) fill_stage[3] && fill_in_wbb);

  c_fill_present_parked :
  cover property (@(posedge clk) disable iff (!rst_n) fill_stage[3] && fill_in_parked);

  c_fill_present_snoop :
  cover property (@(posedge clk) disable iff (!rst_n) fill_stage[3] && fill_in_snoop);

  logic fill_absent_t4;
  assign fill_absent_t4 = fill_stage[3] &&
      !(fill_in_tag || fill_in_mshr || fill_in_wbb || fill_in_parked || fill_in_snoop);

  c_fill_drop_reserve :
  cover property (@(posedge clk) disable iff (!rst_n) fill_absent_t4 && fill_no_reserve);

  c_fill_drop_share :
  cover property (@(posedge clk) disable iff (!rst_n)
      fill_absent_t4 && !fill_no_reserve && fill_no_share);

  c_fill_drop_way :
  cover property (@(posedge clk) disable iff (!rst_n)
      fill_absent_t4 && !fill_no_reserve && !fill_no_share && fill_no_way);

  c_fill_drop_wbb :
  cover property (@(posedge clk) disable iff (!rst_n)
      fill_absent_t4 && !fill_no_reserve && !fill_no_share && !fill_no_way && fill_no_wbb);

  c_fill_age_drop :
  cover property (@(posedge clk) disable iff (!rst_n) fill_entry_aged != '0);

  c_fill_push_full :
  cover property (@(posedge clk) disable iff (!rst_n) fill_entry_rejected != '0);

  c_fill_store_merged :
  cover property (@(posedge clk) disable iff (!rst_n)
      tp_mshr_merge_t4 && fill_mshr[tp_mshr_merge_idx_t4]);

  c_fill_store_parked :
  cover property (@(posedge clk) disable iff (!rst_n)
      park_on_mshr_t4 && park_store_t4 && fill_mshr[park_mshr_t4]);

  c_fill_read_parked :
  cover property (@(posedge clk) disable iff (!rst_n)
      park_on_mshr_t4 && !park_store_t4 && fill_mshr[park_mshr_t4]);

  // Prefetched bit
  // Keep which MSHRs are prefetch fills and which of them gained a store
  logic [MSHRS-1:0] pref_mshr;
  logic [MSHRS-1:0] pref_merged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pref_mshr   <= '0;
      pref_merged <= '0;
    end else begin
      if (tp_mshr_alloc_t4) begin
        pref_mshr[tp_mshr_alloc_idx_t4]   <= fill_alloc_t4 && fill_stage_src[3];
        pref_merged[tp_mshr_alloc_idx_t4] <= 1'b0;
      end
      if (tp_mshr_merge_t4) pref_merged[tp_mshr_merge_idx_t4] <= 1'b1;
    end
  end

  generate
    for (genvar way = 0; way < NUM_WAYS; way++) begin : g_pf_way
      a_pf_set_by_prefetch :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid_t4 && pf_wr_row_t4[way] && !pf_row_t4[way] |->
          cpl_pass_t4 && int'(cpl_way_t4) == way && pref_mshr[cpl_mshr_t4] &&
          !pref_merged[cpl_mshr_t4])
      else $error("lt_tagpipe_chk: prefetched bit of way %0d set by another pass in %m", way);
    end
  endgenerate

  a_pf_clear_written :
  assert property (@(posedge clk) disable iff (!rst_n) pf_clear_t4 |=> tag_wr_t5 && bk_pref_hit_valid)
  else $error("lt_tagpipe_chk: first hit did not write its tag entry back in %m");

  // Report queue
  a_rpt_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) rpt_valid[1] |-> rpt_valid[0])
  else $error("lt_tagpipe_chk: report queue holds a second entry without a head in %m");

  a_rpt_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpt_push_t5 && rpt_valid[1] |=> bk_pref_rdrop_valid)
  else $error("lt_tagpipe_chk: report pushed into a full queue in %m");

  a_rpt_first_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) rpt_push_t5 |-> $past(first_lookup_t4))
  else $error("lt_tagpipe_chk: report pushed without a first lookup in %m");

  a_rpt_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bk_pref_rpt_pop |-> bk_pref_rpt_valid)
  else $error("lt_tagpipe_chk: report popped from an empty queue in %m");

  c_pref_filled :
  cover property (@(posedge clk) disable iff (!rst_n) fill_alloc_t4 && fill_stage_src[3]);

  c_pref_present :
  cover property (@(posedge clk) disable iff (!rst_n)
      fill_stage[3] && fill_stage_src[3] && fill_present_t4);

  c_pref_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
      fill_stage[3] && fill_stage_src[3] && !fill_present_t4 && !fill_alloc_t4);

  c_pref_first_hit :
  cover property (@(posedge clk) disable iff (!rst_n) pf_clear_t4);

  c_pref_report_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) bk_pref_rdrop_valid);

endmodule

bind lt_tagpipe lt_tagpipe_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_WAYS(NUM_WAYS),
    .MSHRS(MSHRS_PER_BANK),
    .SET_W(SET_W),
    .MSHR_W(MSHR_W),
    .WAY_W(WAY_W),
    .BUSY_N(BUSY_N),
    .RSP_CNT_W(3),
    .RSP_LINES(RSP_LINES),
    .SNP_ENTRIES(SNP_ENTRIES),
    .SNP_ENTRY_W(SNP_ENTRY_W),
    .LA_W(LA_W),
    .BANK_BITS(BANK_BITS),
    .TAG_ENTRY_W(TAG_ENTRY_W),
    .CORE_W(CORE_W),
    .SLOT_W(SLOT_W),
    .NUM_SLOTS(NUM_SLOTS),
    .PART_W(PART_W),
    .FILL_SOURCES(FILL_SOURCES),
    .FILL_SHARE(FILL_SHARE),
    .FILL_AGE_MAX(FILL_AGE_MAX),
    .RB_ST_W(RB_ST_W),
    .SLOT_FREE(RB_FREE),
    .SLOT_PARKED(RB_PARKED),
    .SLOT_RECOVER(RB_RECOVER)
) u_lt_tagpipe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bk_init_done(bk_init_done),
    .sel_valid_t0(sel_valid_t0),
    .sel_set_t0(sel_addr_t0[BANK_BITS+:SET_W]),
    .busy_valid(busy_valid),
    .busy_set(busy_set),
    .rsp_count(u_arb.rsp_count_q),
    .bk_req_valid(bk_req_valid),
    .req_slot_found(u_rbuf.alloc_found),
    .bk_snp_valid(bk_snp_valid),
    .bk_snp_ready(bk_snp_ready),
    .mshr_wake_valid(mshr_wake_valid),
    .tp_wake_take(tp_wake_take),
    .tp_mshr_alloc_t4(tp_mshr_alloc_t4),
    .tp_mshr_alloc_idx_t4(tp_mshr_alloc_idx_t4),
    .mshr_free_any(mshr_free_any || tp_rec_alloc_t4),
    .sh_valid(sh_valid_q),
    .tp_mshr_cpl_t4(tp_mshr_cpl_t4),
    .tp_mshr_cpl_idx_t4(tp_mshr_cpl_idx_t4),
    .valid_t3(valid_t3),
    .hit_ways_t3(hit_ways_t3),
    .ev_victim_ok_t3(ev_victim_ok_t3),
    .ev_victim_way_t3(ev_victim_way_t3),
    .tp_locked_ways_t3(tp_locked_ways_t3),
    .tp_alloc_mask_t3(tp_alloc_mask_t3),
    .tp_wbb_alloc_t4(tp_wbb_alloc_t4),
    .ev_free_any(ev_free_any),
    .snp_busy(snp_busy_q),
    .line_pass_t0(sel_valid_t0 && (sel_kind_t0 == OPK_REQ || sel_kind_t0 == OPK_MSHR_CPL ||
                                   sel_kind_t0 == OPK_RECOVER)),
    .sel_addr_t0(sel_addr_t0),
    .valid_t4(valid_t4),
    .snoop_pass_t4(kind_t4 == OPK_SNP_LOOKUP || kind_t4 == OPK_SNP_CPL),
    .snp_entry_t4(snp_entry_t4),
    .snp_probing_t4(snp_probing_t4),
    .snp_done_t4(snp_done_t4),
    .addr_t4(addr_t4),
    .hit_way_t4(hit_way_t4),
    .tag_wr_t4(tag_wr_t4),
    .tag_row_t4(tag_row_t4),
    .tag_wr_row_t4(tag_wr_row_t4),
    .dop_array_t4(tp_dop_valid_t4 && tp_dop_kind_t4 != DOP_ACK && tp_dop_kind_t4 != DOP_UPG_GRANT),
    .tp_dop_way_t4(tp_dop_way_t4),
    .miss_alloc_t4(valid_t4 && (kind_t4 == OPK_REQ || kind_t4 == OPK_FILL) && alloc_t4 &&
                   alloc_kind_t4 == MSHR_MISS),
    .alloc_way_t4(alloc_way_t4),
    .new_taken_t0(sel_valid_t0 && sel_kind_t0 == OPK_REQ && !tp_wake_take),
    .sel_slot_t0(sel_slot_t0),
    .sel_core_t0(sel_core_t0),
    .new_oldest(u_arb.new_oldest),
    .turn_core(u_arb.turn_core),
    .turn_oldest(u_arb.turn_oldest),
    .bk_snp_addr(bk_snp_addr),
    .bk_snp_kind(bk_snp_kind),
    .snp_lookup_offer(bk_snp_valid && bk_snp_kind == SNP_KIND_LOOKUP),
    .snp_held(u_arb.snp_held),
    .snp_lookup_held(u_arb.snp_lookup_held),
    .cpl_elig(u_arb.cpl_elig),
    .cpl_taken_t0(sel_valid_t0 && sel_kind_t0 == OPK_MSHR_CPL),
    .sel_mshr_t0(sel_mshr_t0),
    .t0_open(u_arb.tp_init_done && u_arb.dat_room && !u_arb.pass_hold),
    .turn_first(u_arb.turn_first),
    .wake_first(u_arb.wake_first),
    .urgent_taken((u_arb.turn_first && u_arb.turn_taken) || (u_arb.wake_first && tp_wake_take)),
    .urgent_request(u_arb.urgent_hold),
    .snoop_hold(u_arb.snoop_hold),
    .fill_push({bk_pfill_valid, bk_ifill_valid}),
    .fill_push_part({bk_pfill_part, bk_ifill_part}),
    .fill_entry_valid(u_fill.valid_q),
    .fill_entry_new(u_fill.new_q),
    .fill_entry_taken(u_fill.taken),
    .fill_entry_aged(u_fill.aged),
    .fill_entry_rejected(u_fill.pushed & ~u_fill.accept),
    .fill_qdrop({bk_pfill_qdrop, bk_ifill_qdrop}),
    .fill_evt_valid(bk_ifill_evt_valid),
    .fill_evt_part(bk_ifill_evt_part),
    .fill_evt_src(bk_ifill_evt_src),
    .fill_stage({
      valid_t4 && kind_t4 == OPK_FILL,
      valid_t3 && kind_t3 == OPK_FILL,
      valid_t2 && kind_t2 == OPK_FILL,
      valid_t1 && kind_t1 == OPK_FILL
    }),
    .fill_stage_part({part_t4, part_t3, part_t2, part_t1}),
    .fill_stage_src({pref_t4, pref_t3, pref_t2, pref_t1}),
    .fill_alloc_t4(fill_alloc_t4),
    .fill_in_tag(u_decide.fill_in_tag),
    .fill_in_mshr(u_decide.fill_in_mshr),
    .fill_in_wbb(u_decide.fill_in_wbb),
    .fill_in_parked(u_decide.fill_in_parked),
    .fill_in_snoop(u_decide.fill_in_snoop),
    .fill_no_reserve(u_decide.fill_no_reserve),
    .fill_no_share(u_decide.fill_no_share),
    .fill_no_way(u_decide.fill_no_way),
    .fill_no_wbb(u_decide.fill_no_wbb),
    .tp_mshr_merge_t4(tp_mshr_merge_t4),
    .tp_mshr_merge_idx_t4(tp_mshr_merge_idx_t4),
    .park_on_mshr_t4(tp_park_t4 && tp_park_wake_t4 == WAKE_MSHR),
    .park_store_t4(rb_opcode[slot_t4*REQ_OP_W+:REQ_OP_W] == OP_WRITE_PARTIAL),
    .park_mshr_t4(tp_park_mshr_t4),
    .cpl_pass_t4(cpl_install_t4),
    .cpl_mshr_t4(mshr_t4),
    .cpl_way_t4(sh_way_t4),
    .pf_row_t4(pf_row_t4),
    .pf_wr_row_t4(pf_wr_row_t4),
    .pf_clear_t4(pf_clear_t4),
    .tag_wr_t5(tag_wr_t5),
    .first_lookup_t4(valid_t4 && kind_t4 == OPK_REQ && !replay_t4),
    .rpt_push_t5(u_pref.push_t5),
    .rpt_valid(u_pref.valid_q),
    .bk_pref_rpt_pop(bk_pref_rpt_pop),
    .bk_pref_rpt_valid(bk_pref_rpt_valid),
    .bk_pref_hit_valid(bk_pref_hit_valid),
    .bk_pref_rdrop_valid(bk_pref_rdrop_valid),
    .fill_present_t4(u_decide.fill_present),
    .rb_state(rb_state),
    .rb_addr(rb_addr),
    .slot_t4(slot_t4),
    .park_t4(tp_park_t4),
    .wake_slot(mshr_wake_slot)
);

/* verilator lint_on SYNCASYNCNET */
