// Bank checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_bank_chk #(
    parameter int MSHRS = 12,
    parameter int WBB_ENTRIES = 8,
    parameter int LA_W = 38,
    parameter int MSHR_W = 4,
    parameter int WBB_IDX_W = 3,
    parameter int LINE_W = 512,
    parameter int LINE_WORDS = 8,
    parameter int NUM_WAYS = 16,
    parameter int WAY_W = 4,
    parameter int SET_W = 9,
    parameter int PASS_DEPTH = 6,
    parameter int DATA_DEPTH = 11,
    parameter int NUM_CORES = 4,
    parameter int DIR_ENTRY_W = 30,
    parameter int DIR_PRES_LSB = 26,
    parameter int DIR_EXCL_BIT = 25,
    parameter int PAY_DEPTH = 6
) (
    input logic clk,
    input logic rst_n,
    input logic bk_init_done,
    input logic bk_rd_valid,
    input logic bk_rd_ready,
    input logic [1:0] bk_rd_opcode,
    input logic [MSHR_W-1:0] bk_rd_mshr,
    input logic [LA_W-1:0] bk_rd_addr,
    input logic bk_wb_valid,
    input logic bk_wb_ready,
    input logic [1:0] bk_wb_opcode,
    input logic [WBB_IDX_W-1:0] bk_wb_entry,
    input logic [LA_W-1:0] bk_wb_addr,
    input logic [LINE_W-1:0] bk_wb_data,
    input logic [LINE_WORDS-1:0] bk_wb_poison,
    input logic bk_compack_valid,
    input logic bk_compack_ready,
    input logic [MSHR_W-1:0] bk_compack_mshr,
    input logic bk_snp_ready,
    input logic bk_prb_valid,
    input logic bk_rsp_valid,
    input logic bk_ack_valid,
    input logic valid_t4,
    input logic hit_t4,
    input logic [MSHRS-1:0] cam_mshr_t4,
    input logic [WBB_ENTRIES-1:0] cam_wbb_t4,
    input logic [WBB_ENTRIES-1:0] ev_clean,
    input logic set_way_t4,
    input logic bk_mnt_valid,
    input logic bk_mnt_ready,
    input logic bk_mnt_res_valid,
    input logic bk_scrub_valid,
    input logic bk_scrub_ready,
    input logic [NUM_WAYS-1:0] bk_way_enable,
    input logic bk_err_valid,
    input logic bk_err_ready,
    input logic [3+3+SET_W+WAY_W+3+8-1:0] bk_err_payload,
    input logic [2:0] kind_t4,
    input logic [WAY_W-1:0] hit_way_t4,
    input logic alloc_t4,
    input logic [WAY_W-1:0] alloc_way_t4,
    input logic pass_push,
    input logic pass_pop,
    input logic [$clog2(PASS_DEPTH+1)-1:0] pass_count,
    input logic data_push,
    input logic data_pop,
    input logic [$clog2(DATA_DEPTH+1)-1:0] data_count,
    input logic [NUM_WAYS*DIR_ENTRY_W-1:0] dir_row_t4,
    input logic [NUM_WAYS-1:0] dir_dbe_t4,
    input logic rec_push_t4,
    input logic rec_full,
    input logic rec_waiting,
    input logic rec_rsv,
    input logic rec_pass_t4,
    input logic rec_alloc_t4,
    input logic rec_held_t4,
    input logic mshr_free_any,
    input logic dir_wr_t4,
    input logic [NUM_WAYS*DIR_ENTRY_W-1:0] dir_wr_row_t4,
    input logic [WAY_W-1:0] cpl_way_t4,
    input logic park_t4,
    input logic merge_t4,
    input logic snp_retry_t4,
    input logic probe_t4,
    input logic [NUM_CORES-1:0] probe_cores_t4,
    input logic [NUM_CORES-1:0] alloc_probe_cores_t4,
    input logic pay_push,
    input logic pay_pop,
    input logic [$clog2(PAY_DEPTH+1)-1:0] pay_count,
    input logic pay_apply_t4,
    input logic [2:0] pay_opcode_t4
);

  localparam logic [2:0] KIND_REQ = 3'd1;
  localparam logic [2:0] KIND_MSHR_CPL = 3'd2;
  localparam logic [2:0] KIND_SNP_LOOKUP = 3'd3;
  localparam logic [2:0] KIND_SNP_CPL = 3'd4;
  localparam logic [2:0] OPCODE_WRITE_BACK = 3'd3;
  localparam logic [2:0] OPCODE_WRITE_PARTIAL = 3'd5;

  // Hold each error event until lt_ras takes it
  lt_hs_chk #(
      .WIDTH(3 + 3 + SET_W + WAY_W + 3 + 8)
  ) u_err_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(bk_err_valid),
      .ready(bk_err_ready),
      .payload(bk_err_payload)
  );

  // Take a pass only while it is offered, and answer a maintenance pass at its T4
  a_mnt_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bk_mnt_ready |-> bk_mnt_valid)
  else $error("lt_bank_chk: maintenance pass taken while not offered in %m");

  a_scrub_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bk_scrub_ready |-> bk_scrub_valid)
  else $error("lt_bank_chk: scrub pass taken while not offered in %m");

  a_mnt_result :
  assert property (@(posedge clk) disable iff (!rst_n) bk_mnt_res_valid == $past(
      bk_mnt_valid && bk_mnt_ready, 4
  ))
  else $error("lt_bank_chk: maintenance result not at T4 of its pass in %m");

  // Never hit or allocate in a disabled way
  a_hit_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_t4 && kind_t4 == KIND_REQ && hit_t4 |-> bk_way_enable[hit_way_t4])
  else $error("lt_bank_chk: request hit in a disabled way in %m");

  a_alloc_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_t4 |-> bk_way_enable[alloc_way_t4])
  else $error("lt_bank_chk: allocation in a disabled way in %m");

  // Never push an error record into a full queue
  a_pass_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_push |-> (pass_count < PASS_DEPTH) || pass_pop)
  else $error("lt_bank_chk: pass error record lost in %m");

  a_data_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_push |-> (data_count < DATA_DEPTH) || data_pop)
  else $error("lt_bank_chk: data error record lost in %m");

  a_pay_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      pay_push |-> (pay_count < PAY_DEPTH) || pay_pop)
  else $error("lt_bank_chk: payload error record lost in %m");

  // Check a payload only in a pass that stores it
  a_pay_apply_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      pay_apply_t4 |-> (pay_opcode_t4 == OPCODE_WRITE_PARTIAL || pay_opcode_t4 == OPCODE_WRITE_BACK))
  else $error("lt_bank_chk: payload checked by a pass without data in %m");

  // Keep the fabric request ports stable until taken
  lt_hs_chk #(
      .WIDTH(2 + MSHR_W + LA_W)
  ) u_rd_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(bk_rd_valid),
      .ready(bk_rd_ready),
      .payload({bk_rd_opcode, bk_rd_mshr, bk_rd_addr})
  );

  lt_hs_chk #(
      .WIDTH(2 + WBB_IDX_W + LA_W + LINE_W + LINE_WORDS)
  ) u_wb_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(bk_wb_valid),
      .ready(bk_wb_ready),
      .payload({bk_wb_opcode, bk_wb_entry, bk_wb_addr, bk_wb_data, bk_wb_poison})
  );

  lt_hs_chk #(
      .WIDTH(MSHR_W)
  ) u_compack_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(bk_compack_valid),
      .ready(bk_compack_ready),
      .payload(bk_compack_mshr)
  );

  // Stay quiet until the init sweep ends
  a_quiet_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      !bk_init_done |-> !(bk_snp_ready || bk_prb_valid || bk_rd_valid || bk_wb_valid ||
                          bk_compack_valid || bk_rsp_valid || bk_ack_valid))
  else $error("lt_bank_chk: port active during the init sweep in %m");

  // Give every line one owner among the tag array, the MSHRs and the WBB
  a_one_mshr_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) valid_t4 |-> $onehot0(cam_mshr_t4))
  else $error("lt_bank_chk: two MSHRs hold one line in %m");

  a_one_wbb_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) valid_t4 |-> $onehot0(cam_wbb_t4))
  else $error("lt_bank_chk: two WBB entries hold one line in %m");

  a_wbb_excludes_mshr :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_t4 |-> !(cam_wbb_t4 != '0 && cam_mshr_t4 != '0))
  else $error("lt_bank_chk: a line is in the WBB and in an MSHR in %m");

  // A clean in flight keeps its line in both, and a pass by set and way looked up no line
  a_wbb_excludes_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_t4 && !set_way_t4 |-> !((cam_wbb_t4 & ~ev_clean) != '0 && hit_t4))
  else $error("lt_bank_chk: a line is in the WBB and in the tag array in %m");

  // Rebuilt directory entries
  function automatic logic [DIR_ENTRY_W-1:0] way_entry(input logic [NUM_WAYS*DIR_ENTRY_W-1:0] row,
                                                       input logic [WAY_W-1:0] way);
    return row[way*DIR_ENTRY_W+:DIR_ENTRY_W];
  endfunction

  function automatic logic [NUM_CORES-1:0] entry_pres(input logic [DIR_ENTRY_W-1:0] entry);
    return entry[DIR_PRES_LSB+:NUM_CORES];
  endfunction

  function automatic logic entry_unknown(input logic [DIR_ENTRY_W-1:0] entry);
    return entry[DIR_EXCL_BIT] && $countones(entry_pres(entry)) > 1;
  endfunction

  logic [DIR_ENTRY_W-1:0] hit_entry_t4;
  logic [DIR_ENTRY_W-1:0] hit_written_t4;
  logic [NUM_CORES-1:0] hit_listed_t4;
  logic rebuilt_met_t4;
  logic rebuilt_left_t4;
  logic round_opened_t4;
  logic [WAY_W-1:0] cpl_written_way_t4;
  logic cpl_writes_t4;

  always_comb begin
    hit_entry_t4 = way_entry(dir_row_t4, hit_way_t4);
    hit_written_t4 = dir_wr_t4 ? way_entry(dir_wr_row_t4, hit_way_t4) : hit_entry_t4;
    hit_listed_t4 = entry_pres(hit_entry_t4);
    rebuilt_met_t4 = valid_t4 && hit_t4 && (kind_t4 == KIND_REQ || kind_t4 == KIND_SNP_LOOKUP) &&
        entry_unknown(hit_entry_t4);
    rebuilt_left_t4 = rebuilt_met_t4 && !park_t4 && !merge_t4 && !snp_retry_t4 &&
        entry_unknown(hit_written_t4);
    round_opened_t4 = (alloc_t4 && (hit_listed_t4 & ~alloc_probe_cores_t4) == '0) ||
        (probe_t4 && (hit_listed_t4 & ~probe_cores_t4) == '0);
    cpl_written_way_t4 = (kind_t4 == KIND_MSHR_CPL) ? cpl_way_t4 : hit_way_t4;
    cpl_writes_t4 = valid_t4 && dir_wr_t4 &&
        (kind_t4 == KIND_MSHR_CPL || (kind_t4 == KIND_SNP_CPL && hit_t4));
  end

  // A request or snoop that finds a directory DBE, or meets an entry rebuilt after one, and
  // leaves the entry rebuilt must open a probe round to every listed core. A pass that parks or
  // retries leaves the entry to the pass that runs after it, and a store that merges into the
  // MSHR of its line leaves it to that MSHR's completion.
  a_rebuilt_probe_round :
  assert property (@(posedge clk) disable iff (!rst_n) rebuilt_left_t4 |-> round_opened_t4)
  else $error("lt_bank_chk: rebuilt directory entry left without a probe of every core in %m");

  // The completion pass of every MSHR or snoop, which ends its probe round, writes the entry of
  // its line from the acks, so no rebuilt entry outlives the round that probed it
  a_rebuilt_closed_by_round :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_writes_t4 |-> !entry_unknown(
      way_entry(dir_wr_row_t4, cpl_written_way_t4)
  ))
  else $error("lt_bank_chk: completion pass leaves its directory entry rebuilt in %m");

  c_rebuilt_found :
  cover property (@(posedge clk) disable iff (!rst_n)
      rebuilt_met_t4 && dir_dbe_t4[hit_way_t4] && round_opened_t4);

  c_rebuilt_met_later :
  cover property (@(posedge clk) disable iff (!rst_n)
      rebuilt_met_t4 && !dir_dbe_t4[hit_way_t4] && round_opened_t4);

  c_rebuilt_closed :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_writes_t4 && entry_unknown(
      way_entry(dir_row_t4, cpl_written_way_t4)
  ));

  // Directory recovery
  // A waiting recovery takes the next unreserved free MSHR, and its pass then reaches T4 within
  // REC_WAIT_BOUND cycles, behind the other internal passes, the T0 rotation and the set
  // interlock. Cycles without a free MSHR for it are not counted.
  localparam int REC_WAIT_BOUND = 64;
  int rec_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rec_wait <= 0;
    else if (!rec_waiting || rec_pass_t4) rec_wait <= 0;
    else if (rec_rsv || mshr_free_any) rec_wait <= rec_wait + 1;
  end

  a_rec_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n) rec_push_t4 |-> !rec_full)
  else $error("lt_bank_chk: directory recovery dropped on a full queue in %m");

  a_rec_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rec_wait <= REC_WAIT_BOUND)
  else $error("lt_bank_chk: directory recovery waits past its bound in %m");

  a_rec_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) rec_alloc_t4 |-> rec_rsv && rec_pass_t4)
  else $error("lt_bank_chk: directory recovery allocated an MSHR not kept for it in %m");

  // A recovery pass on a rebuilt entry that no other operation holds downgrades every listed core
  logic rec_rebuilt_t4;
  assign rec_rebuilt_t4 = rec_pass_t4 && hit_t4 && entry_unknown(hit_entry_t4);

  a_rec_round :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_rebuilt_t4 && !rec_held_t4 |-> rec_alloc_t4 && round_opened_t4)
  else $error("lt_bank_chk: directory recovery left a rebuilt entry without probes in %m");

  c_rec_probed :
  cover property (@(posedge clk) disable iff (!rst_n) rec_pass_t4 && rec_alloc_t4);

  c_rec_left_held :
  cover property (@(posedge clk) disable iff (!rst_n) rec_rebuilt_t4 && rec_held_t4);

  c_rec_waits :
  cover property (@(posedge clk) disable iff (!rst_n) rec_waiting && !rec_rsv && !mshr_free_any);

endmodule

bind lt_bank lt_bank_chk #(
    .MSHRS(MSHRS_PER_BANK),
    .WBB_ENTRIES(WBB_ENTRIES),
    .LA_W(LA_W),
    .MSHR_W(MSHR_W),
    .WBB_IDX_W(WBB_IDX_W),
    .LINE_W(LINE_W),
    .LINE_WORDS(LINE_WORDS),
    .NUM_WAYS(NUM_WAYS),
    .WAY_W(WAY_W),
    .SET_W(SET_W),
    .PASS_DEPTH(ERR_PASS_DEPTH),
    .DATA_DEPTH(ERR_DATA_DEPTH),
    .NUM_CORES(NUM_CORES),
    .DIR_ENTRY_W(DIR_ENTRY_W),
    .DIR_PRES_LSB(DIR_PRES_LSB),
    .DIR_EXCL_BIT(DIR_EXCL_BIT),
    .PAY_DEPTH(ERR_PAY_DEPTH)
) u_lt_bank_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bk_init_done(bk_init_done),
    .bk_rd_valid(bk_rd_valid),
    .bk_rd_ready(bk_rd_ready),
    .bk_rd_opcode(bk_rd_opcode),
    .bk_rd_mshr(bk_rd_mshr),
    .bk_rd_addr(bk_rd_addr),
    .bk_wb_valid(bk_wb_valid),
    .bk_wb_ready(bk_wb_ready),
    .bk_wb_opcode(bk_wb_opcode),
    .bk_wb_entry(bk_wb_entry),
    .bk_wb_addr(bk_wb_addr),
    .bk_wb_data(bk_wb_data),
    .bk_wb_poison(bk_wb_poison),
    .bk_compack_valid(bk_compack_valid),
    .bk_compack_ready(bk_compack_ready),
    .bk_compack_mshr(bk_compack_mshr),
    .bk_snp_ready(bk_snp_ready),
    .bk_prb_valid(bk_prb_valid),
    .bk_rsp_valid(bk_rsp_valid),
    .bk_ack_valid(bk_ack_valid),
    .valid_t4(u_tagpipe.valid_t4),
    .hit_t4(u_tagpipe.hit_t4),
    .cam_mshr_t4(u_tagpipe.cam_mshr_t4),
    .cam_wbb_t4(u_tagpipe.cam_wbb_t4),
    .ev_clean(u_evict.ev_clean),
    .set_way_t4(u_tagpipe.kind_t4 == OPK_MAINT && u_tagpipe.mnt_sub_t4 != MNT_SUB_ADDR),
    .bk_mnt_valid(bk_mnt_valid),
    .bk_mnt_ready(bk_mnt_ready),
    .bk_mnt_res_valid(bk_mnt_res_valid),
    .bk_scrub_valid(bk_scrub_valid),
    .bk_scrub_ready(bk_scrub_ready),
    .bk_way_enable(bk_way_enable),
    .bk_err_valid(bk_err_valid),
    .bk_err_ready(bk_err_ready),
    .bk_err_payload({
      bk_err_class, bk_err_array, bk_err_set, bk_err_way, bk_err_word, bk_err_syndrome
    }),
    .kind_t4(u_tagpipe.kind_t4),
    .hit_way_t4(u_tagpipe.hit_way_t4),
    .alloc_t4(tp_mshr_alloc_t4),
    .alloc_way_t4(tp_mshr_alloc_way_t4),
    .pass_push(u_err.pass_push),
    .pass_pop(u_err.pass_pop),
    .pass_count(u_err.pass_count_q),
    .data_push(u_err.data_push),
    .data_pop(u_err.data_pop),
    .data_count(u_err.data_count_q),
    .dir_row_t4(u_tagpipe.u_decide.dir_row_t4),
    .dir_dbe_t4(u_tagpipe.u_decide.dir_dbe_t4),
    .rec_push_t4(tp_rec_push_t4),
    .rec_full(u_dir_recover.count_q == u_dir_recover.FULL),
    .rec_waiting(dr_valid),
    .rec_rsv(dr_rsv),
    .rec_pass_t4(tp_rec_pass_t4),
    .rec_alloc_t4(tp_rec_alloc_t4),
    .rec_held_t4(u_tagpipe.u_decide.u_mnt.held),
    .mshr_free_any(mshr_free_any),
    .dir_wr_t4(u_tagpipe.u_decide.tp_dir_wr_t4),
    .dir_wr_row_t4(u_tagpipe.u_decide.tp_dir_wr_row_t4),
    .cpl_way_t4(u_tagpipe.u_decide.sh_way_t4),
    .park_t4(u_tagpipe.u_decide.tp_park_t4),
    .merge_t4(u_tagpipe.u_decide.tp_mshr_merge_t4),
    .snp_retry_t4(u_tagpipe.u_decide.bk_snp_result_valid &&
                  u_tagpipe.u_decide.bk_snp_result_code == SNP_RES_RETRY),
    .probe_t4(u_tagpipe.u_decide.tp_probe_t4),
    .probe_cores_t4(u_tagpipe.u_decide.tp_probe_cores_t4),
    .alloc_probe_cores_t4(u_tagpipe.u_decide.tp_mshr_alloc_probe_cores_t4),
    .pay_push(u_err.pay_push),
    .pay_pop(u_err.pay_pop),
    .pay_count(u_err.pay_count_q),
    .pay_apply_t4(u_tagpipe.pay_apply_t4),
    .pay_opcode_t4(u_tagpipe.req_opcode_t4)
);

/* verilator lint_on SYNCASYNCNET */
