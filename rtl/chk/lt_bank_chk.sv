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
    parameter int LINE_WORDS = 8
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
    input logic set_way_t4
);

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

endmodule

bind lt_bank lt_bank_chk #(
    .MSHRS(MSHRS_PER_BANK),
    .WBB_ENTRIES(WBB_ENTRIES),
    .LA_W(LA_W),
    .MSHR_W(MSHR_W),
    .WBB_IDX_W(WBB_IDX_W),
    .LINE_W(LINE_W),
    .LINE_WORDS(LINE_WORDS)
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
    .set_way_t4(u_tagpipe.kind_t4 == OPK_MAINT && u_tagpipe.mnt_sub_t4 != MNT_SUB_ADDR)
);

/* verilator lint_on SYNCASYNCNET */
