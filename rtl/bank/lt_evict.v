// Bank eviction unit

module lt_evict (
    clk,
    rst_n,
    tp_init_valid,
    tp_init_set,
    tp_rd_en_t1,
    tp_rd_set_t1,
    tp_valid_ways_t3,
    tp_locked_ways_t3,
    tp_alloc_mask_t3,
    ev_victim_way_t3,
    ev_victim_ok_t3,
    tp_plru_touch_t4,
    tp_plru_set_t4,
    tp_plru_way_t4,
    tp_cam_addr_t1,
    ev_cam_hit_t1,
    ev_free_any,
    ev_free_idx,
    ev_probing,
    ev_dirty,
    ev_probe_done,
    ev_release_pulse,
    ev_release_external,
    tp_wbb_alloc_t4,
    tp_wbb_alloc_idx_t4,
    tp_wbb_alloc_addr_t4,
    tp_wbb_alloc_dirty_t4,
    tp_wbb_alloc_drop_t4,
    tp_wbb_alloc_probe_cores_t4,
    tp_wbb_alloc_kind_t4,
    tp_wbb_alloc_way_t4,
    tp_wbb_alloc_mnt_t4,
    tp_wbb_alloc_rebuild_t4,
    tp_wbb_snoop_t4,
    tp_wbb_snoop_idx_t4,
    tp_wbb_snoop_entry_t4,
    tp_wbb_snoop_type_t4,
    tp_wbb_cancel_t4,
    tp_wbb_cancel_idx_t4,
    tp_wbb_merged_t4,
    tp_wbb_finish_t4,
    tp_wbb_pass_idx_t4,
    tp_ipass_done_t4,
    ev_pass_data_t4,
    ev_pass_poison_t4,
    ev_pass_rebuild_t4,
    ev_pass_merge_data_t4,
    ev_clean,
    ev_clean_addr,
    ev_clean_way,
    ev_clean_wake,
    ev_mnt_pending,
    ev_mnt_wb_sent,
    ev_ipass_valid,
    dr_valid,
    dr_set,
    dr_way,
    tp_ipass_ready,
    ev_ipass_set,
    ev_ipass_way,
    ev_ipass_kind,
    ev_ipass_idx,
    ev_ipass_addr,
    dat_scrub_recover_valid,
    dat_scrub_recover_set,
    dat_scrub_recover_way,
    dir_pack_valid,
    dir_pack_issuer,
    dir_pack_state,
    dir_pack_data,
    dir_pack_poison,
    dir_probe_done,
    dat_victim_valid,
    dat_victim_idx,
    dat_victim_data,
    dat_victim_poison,
    ev_snp_data_valid,
    ev_snp_data_entry,
    ev_snp_data,
    ev_snp_data_poison,
    dat_ev_snp_ready,
    bk_wb_valid,
    bk_wb_ready,
    bk_wb_opcode,
    bk_wb_entry,
    bk_wb_addr,
    bk_wb_data,
    bk_wb_poison,
    bk_comp_valid,
    bk_comp_entry,
    bk_data_sent_valid,
    bk_data_sent_entry,
    ev_prot_err,
    ev_err_valid,
    ev_err_class,
    ev_err_set,
    ev_err_syndrome
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // Every bank unit takes its bank number, and the eviction unit has no use for it.
  parameter BANK_ID = 0;
  /* verilator lint_on UNUSEDPARAM */

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the eviction unit uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SYNDROME_W = 8;

  input wire clk;
  input wire rst_n;
  input wire tp_init_valid;
  input wire [SET_W-1:0] tp_init_set;
  input wire tp_rd_en_t1;
  input wire [SET_W-1:0] tp_rd_set_t1;
  input wire [NUM_WAYS-1:0] tp_valid_ways_t3;
  input wire [NUM_WAYS-1:0] tp_locked_ways_t3;
  input wire [NUM_WAYS-1:0] tp_alloc_mask_t3;
  output wire [WAY_W-1:0] ev_victim_way_t3;
  output wire ev_victim_ok_t3;
  input wire tp_plru_touch_t4;
  input wire [SET_W-1:0] tp_plru_set_t4;
  input wire [WAY_W-1:0] tp_plru_way_t4;
  input wire [LA_W-1:0] tp_cam_addr_t1;
  output wire [WBB_ENTRIES-1:0] ev_cam_hit_t1;
  output wire ev_free_any;
  output wire [WBB_IDX_W-1:0] ev_free_idx;
  output wire [WBB_ENTRIES-1:0] ev_probing;
  output wire [WBB_ENTRIES-1:0] ev_dirty;
  output wire [WBB_ENTRIES-1:0] ev_probe_done;
  output wire [WBB_ENTRIES-1:0] ev_release_pulse;
  output wire [WBB_ENTRIES-1:0] ev_release_external;
  input wire tp_wbb_alloc_t4;
  input wire [WBB_IDX_W-1:0] tp_wbb_alloc_idx_t4;
  input wire [LA_W-1:0] tp_wbb_alloc_addr_t4;
  input wire tp_wbb_alloc_dirty_t4;
  input wire tp_wbb_alloc_drop_t4;
  input wire [NUM_CORES-1:0] tp_wbb_alloc_probe_cores_t4;
  input wire [WBB_KIND_W-1:0] tp_wbb_alloc_kind_t4;
  input wire [WAY_W-1:0] tp_wbb_alloc_way_t4;
  input wire tp_wbb_alloc_mnt_t4;
  input wire tp_wbb_alloc_rebuild_t4;
  input wire tp_wbb_snoop_t4;
  input wire [WBB_IDX_W-1:0] tp_wbb_snoop_idx_t4;
  input wire [SNP_ENTRY_W-1:0] tp_wbb_snoop_entry_t4;
  input wire tp_wbb_snoop_type_t4;
  input wire tp_wbb_cancel_t4;
  input wire [WBB_IDX_W-1:0] tp_wbb_cancel_idx_t4;
  input wire tp_wbb_merged_t4;
  input wire tp_wbb_finish_t4;
  input wire [WBB_IDX_W-1:0] tp_wbb_pass_idx_t4;
  input wire tp_ipass_done_t4;
  output wire [LINE_W-1:0] ev_pass_data_t4;
  output wire [LINE_WORDS-1:0] ev_pass_poison_t4;
  output wire ev_pass_rebuild_t4;
  output wire ev_pass_merge_data_t4;
  output wire [WBB_ENTRIES-1:0] ev_clean;
  output wire [WBB_ENTRIES*LA_W-1:0] ev_clean_addr;
  output wire [WBB_ENTRIES*WAY_W-1:0] ev_clean_way;
  output wire ev_clean_wake;
  output wire ev_mnt_pending;
  output wire ev_mnt_wb_sent;
  output reg ev_ipass_valid;
  input wire dr_valid;
  input wire [SET_W-1:0] dr_set;
  input wire [WAY_W-1:0] dr_way;
  input wire tp_ipass_ready;
  output reg [SET_W-1:0] ev_ipass_set;
  output reg [WAY_W-1:0] ev_ipass_way;
  output reg [IPASS_KIND_W-1:0] ev_ipass_kind;
  output reg [WBB_IDX_W-1:0] ev_ipass_idx;
  output reg [LA_W-1:0] ev_ipass_addr;
  input wire dat_scrub_recover_valid;
  input wire [SET_W-1:0] dat_scrub_recover_set;
  input wire [WAY_W-1:0] dat_scrub_recover_way;
  input wire [NUM_CORES-1:0] dir_pack_valid;
  input wire [NUM_CORES*PRB_ISSUER_W-1:0] dir_pack_issuer;
  input wire [NUM_CORES*STATE_W-1:0] dir_pack_state;
  input wire [NUM_CORES*LINE_W-1:0] dir_pack_data;
  input wire [NUM_CORES*LINE_WORDS-1:0] dir_pack_poison;
  input wire [ISSUERS-1:0] dir_probe_done;
  input wire dat_victim_valid;
  input wire [WBB_IDX_W-1:0] dat_victim_idx;
  input wire [LINE_W-1:0] dat_victim_data;
  input wire [LINE_WORDS-1:0] dat_victim_poison;
  output wire ev_snp_data_valid;
  output wire [SNP_ENTRY_W-1:0] ev_snp_data_entry;
  output wire [LINE_W-1:0] ev_snp_data;
  output wire [LINE_WORDS-1:0] ev_snp_data_poison;
  input wire dat_ev_snp_ready;
  output wire bk_wb_valid;
  input wire bk_wb_ready;
  output wire [FREQ_OP_W-1:0] bk_wb_opcode;
  output wire [WBB_IDX_W-1:0] bk_wb_entry;
  output wire [LA_W-1:0] bk_wb_addr;
  output wire [LINE_W-1:0] bk_wb_data;
  output wire [LINE_WORDS-1:0] bk_wb_poison;
  input wire bk_comp_valid;
  input wire [WBB_IDX_W-1:0] bk_comp_entry;
  input wire bk_data_sent_valid;
  input wire [WBB_IDX_W-1:0] bk_data_sent_entry;
  output wire [PROT_ERR_W-1:0] ev_prot_err;
  output wire ev_err_valid;
  output wire [ERR_CLASS_W-1:0] ev_err_class;
  output wire [SET_W-1:0] ev_err_set;
  output wire [SYNDROME_W-1:0] ev_err_syndrome;

  // Replacement state and victim choice
  lt_plru #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_plru (
      .clk(clk),
      .rst_n(rst_n),
      .tp_init_valid(tp_init_valid),
      .tp_init_set(tp_init_set),
      .tp_rd_en_t1(tp_rd_en_t1),
      .tp_rd_set_t1(tp_rd_set_t1),
      .tp_valid_ways_t3(tp_valid_ways_t3),
      .tp_locked_ways_t3(tp_locked_ways_t3),
      .tp_alloc_mask_t3(tp_alloc_mask_t3),
      .ev_victim_way_t3(ev_victim_way_t3),
      .ev_victim_ok_t3(ev_victim_ok_t3),
      .tp_plru_touch_t4(tp_plru_touch_t4),
      .tp_plru_set_t4(tp_plru_set_t4),
      .tp_plru_way_t4(tp_plru_way_t4),
      .ev_err_valid(ev_err_valid),
      .ev_err_class(ev_err_class),
      .ev_err_set(ev_err_set),
      .ev_err_syndrome(ev_err_syndrome)
  );

  // Internal passes of the bank: merge and finish passes of cleans, scrub and directory recovery
  // One pass at a time is offered or in the pipe, so its T4 reads this descriptor directly.
  // A scrub recovery that finds the register full is dropped, and a later access to the line
  // finds its error again.
  wire wbb_pass_valid;
  wire wbb_pass_ready;
  wire wbb_pass_finish;
  wire [WBB_IDX_W-1:0] wbb_pass_idx;
  wire [LA_W-1:0] wbb_pass_addr;
  reg ipass_busy_q;
  reg scrub_pending_q;
  reg [SET_W-1:0] scrub_set_q;
  reg [WAY_W-1:0] scrub_way_q;

  wire take_wbb_pass = !ipass_busy_q && wbb_pass_valid;
  wire take_scrub = !ipass_busy_q && !wbb_pass_valid && scrub_pending_q;
  wire take_dir = !ipass_busy_q && !wbb_pass_valid && !scrub_pending_q && dr_valid;

  assign wbb_pass_ready = !ipass_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ipass_busy_q <= 1'b0;
      ev_ipass_valid <= 1'b0;
      ev_ipass_set <= {SET_W{1'b0}};
      ev_ipass_way <= {WAY_W{1'b0}};
      ev_ipass_kind <= IPASS_RECOVER;
      ev_ipass_idx <= {WBB_IDX_W{1'b0}};
      ev_ipass_addr <= {LA_W{1'b0}};
      scrub_pending_q <= 1'b0;
      scrub_set_q <= {SET_W{1'b0}};
      scrub_way_q <= {WAY_W{1'b0}};
    end else begin
      if (take_wbb_pass) begin
        ipass_busy_q   <= 1'b1;
        ev_ipass_valid <= 1'b1;
        ev_ipass_set   <= wbb_pass_addr[BANK_BITS+:SET_W];
        ev_ipass_way   <= ev_clean_way[wbb_pass_idx*WAY_W+:WAY_W];
        ev_ipass_kind  <= wbb_pass_finish ? IPASS_FINISH : IPASS_MERGE;
        ev_ipass_idx   <= wbb_pass_idx;
        ev_ipass_addr  <= wbb_pass_addr;
      end else if (take_scrub) begin
        ipass_busy_q   <= 1'b1;
        ev_ipass_valid <= 1'b1;
        ev_ipass_set   <= scrub_set_q;
        ev_ipass_way   <= scrub_way_q;
        ev_ipass_kind  <= IPASS_RECOVER;
        ev_ipass_addr  <= {LA_W{1'b0}};
      end else if (take_dir) begin
        ipass_busy_q   <= 1'b1;
        ev_ipass_valid <= 1'b1;
        ev_ipass_set   <= dr_set;
        ev_ipass_way   <= dr_way;
        ev_ipass_kind  <= IPASS_DIR;
        ev_ipass_addr  <= {LA_W{1'b0}};
      end else begin
        if (ev_ipass_valid && tp_ipass_ready) ev_ipass_valid <= 1'b0;
        if (tp_ipass_done_t4) ipass_busy_q <= 1'b0;
      end

      if (dat_scrub_recover_valid && (!scrub_pending_q || take_scrub)) begin
        scrub_pending_q <= 1'b1;
        scrub_set_q <= dat_scrub_recover_set;
        scrub_way_q <= dat_scrub_recover_way;
      end else if (take_scrub) begin
        scrub_pending_q <= 1'b0;
      end
    end
  end

  // Writeback buffer
  lt_wbb #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_wbb (
      .clk(clk),
      .rst_n(rst_n),
      .tp_cam_addr_t1(tp_cam_addr_t1),
      .ev_cam_hit_t1(ev_cam_hit_t1),
      .ev_free_any(ev_free_any),
      .ev_free_idx(ev_free_idx),
      .ev_probing(ev_probing),
      .ev_dirty(ev_dirty),
      .ev_probe_done(ev_probe_done),
      .ev_release_pulse(ev_release_pulse),
      .ev_release_external(ev_release_external),
      .tp_wbb_alloc_t4(tp_wbb_alloc_t4),
      .tp_wbb_alloc_idx_t4(tp_wbb_alloc_idx_t4),
      .tp_wbb_alloc_addr_t4(tp_wbb_alloc_addr_t4),
      .tp_wbb_alloc_dirty_t4(tp_wbb_alloc_dirty_t4),
      .tp_wbb_alloc_drop_t4(tp_wbb_alloc_drop_t4),
      .tp_wbb_alloc_probe_cores_t4(tp_wbb_alloc_probe_cores_t4),
      .tp_wbb_alloc_kind_t4(tp_wbb_alloc_kind_t4),
      .tp_wbb_alloc_way_t4(tp_wbb_alloc_way_t4),
      .tp_wbb_alloc_mnt_t4(tp_wbb_alloc_mnt_t4),
      .tp_wbb_alloc_rebuild_t4(tp_wbb_alloc_rebuild_t4),
      .tp_wbb_snoop_t4(tp_wbb_snoop_t4),
      .tp_wbb_snoop_idx_t4(tp_wbb_snoop_idx_t4),
      .tp_wbb_snoop_entry_t4(tp_wbb_snoop_entry_t4),
      .tp_wbb_snoop_type_t4(tp_wbb_snoop_type_t4),
      .tp_wbb_cancel_t4(tp_wbb_cancel_t4),
      .tp_wbb_cancel_idx_t4(tp_wbb_cancel_idx_t4),
      .tp_wbb_merged_t4(tp_wbb_merged_t4),
      .tp_wbb_finish_t4(tp_wbb_finish_t4),
      .tp_wbb_pass_idx_t4(tp_wbb_pass_idx_t4),
      .ev_pass_data_t4(ev_pass_data_t4),
      .ev_pass_poison_t4(ev_pass_poison_t4),
      .ev_pass_rebuild_t4(ev_pass_rebuild_t4),
      .ev_pass_merge_data_t4(ev_pass_merge_data_t4),
      .ev_pass_valid(wbb_pass_valid),
      .ev_pass_ready(wbb_pass_ready),
      .ev_pass_finish(wbb_pass_finish),
      .ev_pass_idx(wbb_pass_idx),
      .ev_pass_addr(wbb_pass_addr),
      .ev_clean(ev_clean),
      .ev_clean_addr(ev_clean_addr),
      .ev_clean_way(ev_clean_way),
      .ev_clean_wake(ev_clean_wake),
      .ev_mnt_pending(ev_mnt_pending),
      .ev_mnt_wb_sent(ev_mnt_wb_sent),
      .dir_pack_valid(dir_pack_valid),
      .dir_pack_issuer(dir_pack_issuer),
      .dir_pack_state(dir_pack_state),
      .dir_pack_data(dir_pack_data),
      .dir_pack_poison(dir_pack_poison),
      .dir_probe_done(dir_probe_done),
      .dat_victim_valid(dat_victim_valid),
      .dat_victim_idx(dat_victim_idx),
      .dat_victim_data(dat_victim_data),
      .dat_victim_poison(dat_victim_poison),
      .ev_snp_data_valid(ev_snp_data_valid),
      .ev_snp_data_entry(ev_snp_data_entry),
      .ev_snp_data(ev_snp_data),
      .ev_snp_data_poison(ev_snp_data_poison),
      .dat_ev_snp_ready(dat_ev_snp_ready),
      .bk_wb_valid(bk_wb_valid),
      .bk_wb_ready(bk_wb_ready),
      .bk_wb_opcode(bk_wb_opcode),
      .bk_wb_entry(bk_wb_entry),
      .bk_wb_addr(bk_wb_addr),
      .bk_wb_data(bk_wb_data),
      .bk_wb_poison(bk_wb_poison),
      .bk_comp_valid(bk_comp_valid),
      .bk_comp_entry(bk_comp_entry),
      .bk_data_sent_valid(bk_data_sent_valid),
      .bk_data_sent_entry(bk_data_sent_entry),
      .ev_prot_err(ev_prot_err)
  );

endmodule
