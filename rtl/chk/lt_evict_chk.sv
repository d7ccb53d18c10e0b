// Eviction unit checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_evict_chk #(
    parameter int NUM_WAYS = 16,
    parameter int WAY_W = 4,
    parameter int WBB_ENTRIES = 8,
    parameter int WBB_IDX_W = 3,
    parameter int WB_W = 8,
    parameter int SNP_W = 8,
    parameter int IPASS_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic lookup_t3,
    input logic [NUM_WAYS-1:0] tp_valid_ways_t3,
    input logic [NUM_WAYS-1:0] tp_locked_ways_t3,
    input logic [NUM_WAYS-1:0] tp_alloc_mask_t3,
    input logic [WAY_W-1:0] ev_victim_way_t3,
    input logic ev_victim_ok_t3,
    input logic tp_wbb_alloc_t4,
    input logic [WBB_IDX_W-1:0] tp_wbb_alloc_idx_t4,
    input logic tp_wbb_snoop_t4,
    input logic [WBB_IDX_W-1:0] tp_wbb_snoop_idx_t4,
    input logic dat_victim_valid,
    input logic [WBB_IDX_W-1:0] dat_victim_idx,
    input logic [WBB_ENTRIES-1:0] valid_q,
    input logic [WBB_ENTRIES-1:0] l2_wait_q,
    input logic [WBB_ENTRIES-1:0] probing_q,
    input logic [WBB_ENTRIES-1:0] sent_q,
    input logic [WBB_ENTRIES-1:0] data_sent_q,
    input logic [WBB_ENTRIES-1:0] ev_release_pulse,
    input logic [WBB_ENTRIES-1:0] clean_op_q,
    input logic [WBB_ENTRIES-1:0] merge_q,
    input logic [WBB_ENTRIES-1:0] finish_q,
    input logic [WBB_ENTRIES-1:0] pass_q,
    input logic tp_wbb_cancel_t4,
    input logic [WBB_IDX_W-1:0] tp_wbb_cancel_idx_t4,
    input logic tp_wbb_merged_t4,
    input logic tp_wbb_finish_t4,
    input logic [WBB_IDX_W-1:0] tp_wbb_pass_idx_t4,
    input logic ev_ipass_valid,
    input logic tp_ipass_ready,
    input logic [IPASS_W-1:0] ev_ipass_payload,
    input logic bk_wb_valid,
    input logic bk_wb_ready,
    input logic [WBB_IDX_W-1:0] bk_wb_entry,
    input logic [WB_W-1:0] bk_wb_payload,
    input logic bk_data_sent_valid,
    input logic [WBB_IDX_W-1:0] bk_data_sent_entry,
    input logic ev_snp_data_valid,
    input logic dat_ev_snp_ready,
    input logic [SNP_W-1:0] ev_snp_payload
);

  logic [NUM_WAYS-1:0] eligible;
  logic [NUM_WAYS-1:0] empty;

  assign eligible = tp_alloc_mask_t3 & ~tp_locked_ways_t3;
  assign empty = eligible & ~tp_valid_ways_t3;

  // Choose only eligible ways, invalid ones first
  // The T3 inputs are data-path registers without reset and stay unknown until the first
  // operation reaches T3, so the victim checks apply only to cycles with a lookup at T3.
  a_victim_ok :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_t3 && !$isunknown(
      eligible
  ) |-> ev_victim_ok_t3 == (eligible != '0))
  else $error("lt_evict_chk: victim_ok does not match the eligible ways");

  a_victim_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_t3 && !$isunknown(
      eligible
  ) && ev_victim_ok_t3 |-> int'(ev_victim_way_t3) < NUM_WAYS && eligible[ev_victim_way_t3])
  else $error("lt_evict_chk: victim way %0d outside the mask or locked", ev_victim_way_t3);

  a_victim_prefers_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_t3 && !$isunknown(
      empty
  ) && (empty != '0) |-> empty[ev_victim_way_t3])
  else $error("lt_evict_chk: valid victim chosen while an invalid way was eligible");

  // Allocate free entries, and feed only entries that wait
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_wbb_alloc_t4 |-> !valid_q[tp_wbb_alloc_idx_t4])
  else $error("lt_evict_chk: WBB entry %0d allocated while in use", tp_wbb_alloc_idx_t4);

  a_victim_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_victim_valid |-> valid_q[dat_victim_idx] && l2_wait_q[dat_victim_idx])
  else $error("lt_evict_chk: victim data for entry %0d that does not wait for it", dat_victim_idx);

  // Meet snoops only on settled entries
  a_snoop_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_wbb_snoop_t4 |-> valid_q[tp_wbb_snoop_idx_t4] && !probing_q[tp_wbb_snoop_idx_t4] &&
      !ev_release_pulse[tp_wbb_snoop_idx_t4])
  else
    $error(
        "lt_evict_chk: snoop on WBB entry %0d while probing, free or releasing", tp_wbb_snoop_idx_t4
    );

  // Send each write once per allocation
  a_send_once :
  assert property (@(posedge clk) disable iff (!rst_n) bk_wb_valid |-> !sent_q[bk_wb_entry])
  else $error("lt_evict_chk: WBB entry %0d offered a second write", bk_wb_entry);

  // Send write data only after its write, and once
  a_data_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      bk_data_sent_valid |-> valid_q[bk_data_sent_entry] && sent_q[bk_data_sent_entry] &&
      !data_sent_q[bk_data_sent_entry])
  else
    $error("lt_evict_chk: data sent for WBB entry %0d with no write waiting", bk_data_sent_entry);

  // Cancel, merge and finish only cleans, and only at the step each one is owed
  a_cancel_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_wbb_cancel_t4 |-> valid_q[tp_wbb_cancel_idx_t4] && clean_op_q[tp_wbb_cancel_idx_t4] &&
      !probing_q[tp_wbb_cancel_idx_t4] && !merge_q[tp_wbb_cancel_idx_t4])
  else
    $error(
        "lt_evict_chk: snoop cancel of WBB entry %0d, which is no settled clean",
        tp_wbb_cancel_idx_t4
    );

  a_merge_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_wbb_merged_t4 |-> valid_q[tp_wbb_pass_idx_t4] && merge_q[tp_wbb_pass_idx_t4] &&
      pass_q[tp_wbb_pass_idx_t4])
  else $error("lt_evict_chk: merge pass for WBB entry %0d that owes none", tp_wbb_pass_idx_t4);

  a_finish_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_wbb_finish_t4 |-> valid_q[tp_wbb_pass_idx_t4] && finish_q[tp_wbb_pass_idx_t4] &&
      !merge_q[tp_wbb_pass_idx_t4] && pass_q[tp_wbb_pass_idx_t4])
  else $error("lt_evict_chk: finish pass for WBB entry %0d that owes none", tp_wbb_pass_idx_t4);

  a_clean_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((merge_q | finish_q) & ~(valid_q & clean_op_q)) == '0)
  else $error("lt_evict_chk: merge or finish owed by an entry that is no clean");

  lt_hs_chk #(
      .WIDTH(IPASS_W)
  ) u_ipass_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(ev_ipass_valid),
      .ready(tp_ipass_ready),
      .payload(ev_ipass_payload)
  );

  c_clean_merge :
  cover property (@(posedge clk) disable iff (!rst_n) tp_wbb_merged_t4);

  c_clean_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) tp_wbb_cancel_t4);

  c_wb_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) bk_wb_valid && !bk_wb_ready);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) valid_q == '1);

  lt_hs_chk #(
      .WIDTH(WB_W)
  ) u_wb_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(bk_wb_valid),
      .ready(bk_wb_ready),
      .payload(bk_wb_payload)
  );

  lt_hs_chk #(
      .WIDTH(SNP_W)
  ) u_snp_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(ev_snp_data_valid),
      .ready(dat_ev_snp_ready),
      .payload(ev_snp_payload)
  );

endmodule

bind lt_evict lt_evict_chk #(
    .NUM_WAYS(NUM_WAYS),
    .WAY_W(WAY_W),
    .WBB_ENTRIES(WBB_ENTRIES),
    .WBB_IDX_W(WBB_IDX_W),
    .WB_W(FREQ_OP_W + WBB_IDX_W + LA_W + LINE_W + LINE_WORDS),
    .SNP_W(SNP_ENTRY_W + LINE_W + LINE_WORDS),
    .IPASS_W(SET_W + WAY_W + IPASS_KIND_W + WBB_IDX_W + LA_W)
) u_lt_evict_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_t3(u_plru.valid_t3),
    .tp_valid_ways_t3(tp_valid_ways_t3),
    .tp_locked_ways_t3(tp_locked_ways_t3),
    .tp_alloc_mask_t3(tp_alloc_mask_t3),
    .ev_victim_way_t3(ev_victim_way_t3),
    .ev_victim_ok_t3(ev_victim_ok_t3),
    .tp_wbb_alloc_t4(tp_wbb_alloc_t4),
    .tp_wbb_alloc_idx_t4(tp_wbb_alloc_idx_t4),
    .tp_wbb_snoop_t4(tp_wbb_snoop_t4),
    .tp_wbb_snoop_idx_t4(tp_wbb_snoop_idx_t4),
    .dat_victim_valid(dat_victim_valid),
    .dat_victim_idx(dat_victim_idx),
    .valid_q(u_wbb.valid_q),
    .l2_wait_q(u_wbb.l2_wait_q),
    .probing_q(u_wbb.probing_q),
    .sent_q(u_wbb.sent_q),
    .data_sent_q(u_wbb.data_sent_q),
    .ev_release_pulse(ev_release_pulse),
    .clean_op_q(u_wbb.clean_op_q),
    .merge_q(u_wbb.merge_q),
    .finish_q(u_wbb.finish_q),
    .pass_q(u_wbb.pass_q),
    .tp_wbb_cancel_t4(tp_wbb_cancel_t4),
    .tp_wbb_cancel_idx_t4(tp_wbb_cancel_idx_t4),
    .tp_wbb_merged_t4(tp_wbb_merged_t4),
    .tp_wbb_finish_t4(tp_wbb_finish_t4),
    .tp_wbb_pass_idx_t4(tp_wbb_pass_idx_t4),
    .ev_ipass_valid(ev_ipass_valid),
    .tp_ipass_ready(tp_ipass_ready),
    .ev_ipass_payload({ev_ipass_set, ev_ipass_way, ev_ipass_kind, ev_ipass_idx, ev_ipass_addr}),
    .bk_wb_valid(bk_wb_valid),
    .bk_wb_ready(bk_wb_ready),
    .bk_wb_entry(bk_wb_entry),
    .bk_wb_payload({bk_wb_opcode, bk_wb_entry, bk_wb_addr, bk_wb_data, bk_wb_poison}),
    .bk_data_sent_valid(bk_data_sent_valid),
    .bk_data_sent_entry(bk_data_sent_entry),
    .ev_snp_data_valid(ev_snp_data_valid),
    .dat_ev_snp_ready(dat_ev_snp_ready),
    .ev_snp_payload({ev_snp_data_entry, ev_snp_data, ev_snp_data_poison})
);

/* verilator lint_on SYNCASYNCNET */
