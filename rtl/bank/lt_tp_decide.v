// Tag pipeline T4 decision

module lt_tp_decide (
    valid_t4,
    kind_t4,
    slot_t4,
    mshr_t4,
    addr_t4,
    core_t4,
    rsp_t4,
    replay_t4,
    snp_entry_t4,
    snp_type_t4,
    snp_l1_dirty_t4,
    snp_data_t4,
    snp_poison_t4,
    opcode_t4,
    txn_t4,
    part_t4,
    req_data_t4,
    req_mask_t4,
    req_poison_t4,
    sh_kind_t4,
    sh_core_t4,
    sh_txn_t4,
    sh_opcode_t4,
    sh_part_t4,
    sh_way_t4,
    sh_probed_t4,
    tag_row_t4,
    dir_row_t4,
    fix_t4,
    hit_t4,
    hit_way_t4,
    victim_way_t4,
    victim_ok_t4,
    cam_mshr_t4,
    cam_wbb_t4,
    parked_t4,
    snooped_t4,
    fill_room_t4,
    fill_block_t4,
    mnt_sub_t4,
    mnt_by_addr_t4,
    mnt_from_maint_t4,
    mnt_internal_t4,
    mnt_op_t4,
    mnt_way_t4,
    mnt_part_en_t4,
    mnt_part_t4,
    tag_sbe_t4,
    tag_dbe_t4,
    dir_sbe_t4,
    dir_dbe_t4,
    locked_t4,
    dat_free,
    ev_clean,
    ev_clean_addr,
    ev_clean_way,
    ev_ipass_kind,
    ev_ipass_idx,
    ev_ipass_addr,
    ev_pass_data_t4,
    ev_pass_poison_t4,
    ev_pass_rebuild_t4,
    ev_pass_merge_data_t4,
    mshr_state,
    mshr_merge_ok,
    mshr_free_any,
    mshr_free_idx,
    ev_free_any,
    ev_free_idx,
    ev_probing,
    ev_dirty,
    ev_release_external,
    dir_prior_state,
    mshr_cpl_data,
    mshr_cpl_poison,
    mshr_cpl_grant,
    mshr_cpl_respond,
    mshr_cpl_acks,
    mshr_cpl_state,
    mshr_cpl_nodata,
    mshr_cpl_refetched,
    tp_mshr_cpl_present_t4,
    tag_wr_t4,
    tag_wr_row_t4,
    tp_dir_wr_t4,
    tp_dir_wr_row_t4,
    rb_upd_valid_t4,
    rb_upd_state_t4,
    rsp_release_valid_t4,
    tp_mshr_alloc_t4,
    tp_mshr_alloc_idx_t4,
    tp_mshr_alloc_kind_t4,
    tp_mshr_alloc_fetch_t4,
    tp_mshr_alloc_fop_t4,
    tp_mshr_alloc_core_t4,
    tp_mshr_alloc_txn_t4,
    tp_mshr_alloc_opcode_t4,
    tp_mshr_alloc_slot_t4,
    tp_mshr_alloc_part_t4,
    tp_mshr_alloc_addr_t4,
    tp_mshr_alloc_way_t4,
    tp_mshr_alloc_victim_valid_t4,
    tp_mshr_alloc_victim_idx_t4,
    tp_mshr_alloc_probe_cores_t4,
    tp_mshr_alloc_probe_type_t4,
    tp_mshr_alloc_data_t4,
    tp_mshr_alloc_mask_t4,
    tp_mshr_alloc_poison_t4,
    tp_mshr_alloc_pre_state_t4,
    tp_mshr_alloc_grant_t4,
    tp_mshr_merge_t4,
    tp_mshr_merge_idx_t4,
    tp_mshr_snoop_inv_t4,
    tp_mshr_snoop_inv_idx_t4,
    tp_mshr_cpl_t4,
    tp_mshr_cpl_idx_t4,
    tp_park_t4,
    tp_park_wake_t4,
    tp_park_idx_t4,
    tp_dop_valid_t4,
    tp_dop_kind_t4,
    tp_dop_way_t4,
    tp_dop_core_t4,
    tp_dop_txn_t4,
    tp_dop_grant_t4,
    tp_dop_respond_t4,
    tp_dop_upgrade_t4,
    tp_dop_ack_t4,
    tp_dop_dirty_t4,
    tp_dop_idx_t4,
    tp_dop_data_t4,
    tp_dop_mask_t4,
    tp_dop_poison_t4,
    tp_dop_acks_t4,
    tp_dop_scrub_t4,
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
    tp_rec_pass_t4,
    tp_rec_alloc_t4,
    tp_wbb_snoop_t4,
    tp_wbb_snoop_idx_t4,
    tp_wbb_cancel_t4,
    tp_wbb_cancel_idx_t4,
    tp_ipass_done_t4,
    tp_wbb_merged_t4,
    tp_wbb_finish_t4,
    tp_wbb_pass_idx_t4,
    tp_probe_t4,
    tp_probe_issuer_t4,
    tp_probe_cores_t4,
    tp_probe_type_t4,
    tp_probe_addr_t4,
    tp_plru_touch_t4,
    tp_plru_way_t4,
    snp_probing_t4,
    snp_done_t4,
    bk_snp_result_valid,
    bk_snp_result_code,
    bk_snp_result_state,
    bk_snp_result_data,
    bk_evt_valid,
    bk_evt_hit,
    bk_evt_miss,
    fill_alloc_t4,
    fill_outcome_t4,
    bk_mnt_res_valid,
    bk_mnt_res_code
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;
  parameter BANK_ID = 0;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the decision uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  `include "lt_hash.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam M = MSHRS_PER_BANK;
  localparam IDX_W = FTXN_INDEX_W;
  localparam ACK_LIST_W = MERGE_MAX * (1 + CORE_W + TXN_W);
  localparam DAT_FREE_W = lt_index_bits(DQ_DEPTH + 1);
  localparam [PRB_ISSUER_W-1:0] SNP_BASE = ISSUER_SNP_BASE;
  localparam [PRB_ISSUER_W-1:0] WBB_BASE = ISSUER_WBB_BASE;

  input wire valid_t4;
  input wire [OPK_W-1:0] kind_t4;
  input wire [SLOT_W-1:0] slot_t4;
  input wire [MSHR_W-1:0] mshr_t4;
  input wire [LA_W-1:0] addr_t4;
  input wire [CORE_W-1:0] core_t4;
  input wire rsp_t4;
  input wire replay_t4;
  input wire [SNP_ENTRY_W-1:0] snp_entry_t4;
  input wire snp_type_t4;
  input wire snp_l1_dirty_t4;
  input wire [LINE_W-1:0] snp_data_t4;
  input wire [LINE_WORDS-1:0] snp_poison_t4;
  input wire [REQ_OP_W-1:0] opcode_t4;
  input wire [TXN_W-1:0] txn_t4;
  input wire [PART_W-1:0] part_t4;
  input wire [LINE_W-1:0] req_data_t4;
  input wire [LINE_W/8-1:0] req_mask_t4;
  input wire [LINE_WORDS-1:0] req_poison_t4;
  input wire [MSHR_KIND_W-1:0] sh_kind_t4;
  input wire [CORE_W-1:0] sh_core_t4;
  input wire [TXN_W-1:0] sh_txn_t4;
  input wire [REQ_OP_W-1:0] sh_opcode_t4;
  input wire [PART_W-1:0] sh_part_t4;
  input wire [WAY_W-1:0] sh_way_t4;
  input wire [NUM_CORES-1:0] sh_probed_t4;
  input wire [NUM_WAYS*TAG_ENTRY_W-1:0] tag_row_t4;
  input wire [NUM_WAYS*DIR_ENTRY_W-1:0] dir_row_t4;
  input wire fix_t4;
  input wire hit_t4;
  input wire [WAY_W-1:0] hit_way_t4;
  input wire [WAY_W-1:0] victim_way_t4;
  input wire victim_ok_t4;
  input wire [M-1:0] cam_mshr_t4;
  input wire [WBB_ENTRIES-1:0] cam_wbb_t4;
  input wire parked_t4;
  input wire snooped_t4;
  input wire fill_room_t4;
  input wire [NUM_CORES-1:0] fill_block_t4;
  input wire [MNT_SUB_W-1:0] mnt_sub_t4;
  input wire mnt_by_addr_t4;
  input wire mnt_from_maint_t4;
  input wire mnt_internal_t4;
  input wire [MNT_OP_W-1:0] mnt_op_t4;
  input wire [WAY_W-1:0] mnt_way_t4;
  input wire mnt_part_en_t4;
  input wire [PART_W-1:0] mnt_part_t4;
  input wire [NUM_WAYS-1:0] tag_sbe_t4;
  input wire [NUM_WAYS-1:0] tag_dbe_t4;
  input wire [NUM_WAYS-1:0] dir_sbe_t4;
  input wire [NUM_WAYS-1:0] dir_dbe_t4;
  input wire [NUM_WAYS-1:0] locked_t4;
  input wire [DAT_FREE_W-1:0] dat_free;
  input wire [WBB_ENTRIES-1:0] ev_clean;
  input wire [WBB_ENTRIES*LA_W-1:0] ev_clean_addr;
  input wire [WBB_ENTRIES*WAY_W-1:0] ev_clean_way;
  input wire [IPASS_KIND_W-1:0] ev_ipass_kind;
  input wire [WBB_IDX_W-1:0] ev_ipass_idx;
  input wire [LA_W-1:0] ev_ipass_addr;
  input wire [LINE_W-1:0] ev_pass_data_t4;
  input wire [LINE_WORDS-1:0] ev_pass_poison_t4;
  input wire ev_pass_rebuild_t4;
  input wire ev_pass_merge_data_t4;
  input wire [M*MSHR_ST_W-1:0] mshr_state;
  input wire [M-1:0] mshr_merge_ok;
  input wire mshr_free_any;
  input wire [MSHR_W-1:0] mshr_free_idx;
  input wire ev_free_any;
  input wire [WBB_IDX_W-1:0] ev_free_idx;
  input wire [WBB_ENTRIES-1:0] ev_probing;
  input wire [WBB_ENTRIES-1:0] ev_dirty;
  input wire [WBB_ENTRIES-1:0] ev_release_external;
  input wire [ISSUERS*NUM_CORES*STATE_W-1:0] dir_prior_state;
  input wire [LINE_W-1:0] mshr_cpl_data;
  input wire [LINE_WORDS-1:0] mshr_cpl_poison;
  input wire mshr_cpl_grant;
  input wire mshr_cpl_respond;
  input wire [ACK_LIST_W-1:0] mshr_cpl_acks;
  input wire [STATE_W-1:0] mshr_cpl_state;
  input wire mshr_cpl_nodata;
  input wire mshr_cpl_refetched;
  output wire tp_mshr_cpl_present_t4;

  output reg tag_wr_t4;
  output reg [NUM_WAYS*TAG_ENTRY_W-1:0] tag_wr_row_t4;
  output reg tp_dir_wr_t4;
  output reg [NUM_WAYS*DIR_ENTRY_W-1:0] tp_dir_wr_row_t4;
  output reg rb_upd_valid_t4;
  output reg [RB_ST_W-1:0] rb_upd_state_t4;
  output reg rsp_release_valid_t4;

  output reg tp_mshr_alloc_t4;
  output reg [MSHR_W-1:0] tp_mshr_alloc_idx_t4;
  output reg [MSHR_KIND_W-1:0] tp_mshr_alloc_kind_t4;
  output reg tp_mshr_alloc_fetch_t4;
  output reg [FREQ_OP_W-1:0] tp_mshr_alloc_fop_t4;
  output wire [CORE_W-1:0] tp_mshr_alloc_core_t4;
  output wire [TXN_W-1:0] tp_mshr_alloc_txn_t4;
  output wire [REQ_OP_W-1:0] tp_mshr_alloc_opcode_t4;
  output wire [SLOT_W-1:0] tp_mshr_alloc_slot_t4;
  output wire [PART_W-1:0] tp_mshr_alloc_part_t4;
  output wire [LA_W-1:0] tp_mshr_alloc_addr_t4;
  output reg [WAY_W-1:0] tp_mshr_alloc_way_t4;
  output reg tp_mshr_alloc_victim_valid_t4;
  output wire [WBB_IDX_W-1:0] tp_mshr_alloc_victim_idx_t4;
  output reg [NUM_CORES-1:0] tp_mshr_alloc_probe_cores_t4;
  output reg tp_mshr_alloc_probe_type_t4;
  output wire [LINE_W-1:0] tp_mshr_alloc_data_t4;
  output wire [LINE_W/8-1:0] tp_mshr_alloc_mask_t4;
  output wire [LINE_WORDS-1:0] tp_mshr_alloc_poison_t4;
  output reg [STATE_W-1:0] tp_mshr_alloc_pre_state_t4;
  output reg tp_mshr_alloc_grant_t4;
  output reg tp_mshr_merge_t4;
  output wire [MSHR_W-1:0] tp_mshr_merge_idx_t4;
  output reg tp_mshr_snoop_inv_t4;
  output wire [MSHR_W-1:0] tp_mshr_snoop_inv_idx_t4;
  output reg tp_mshr_cpl_t4;
  output wire [MSHR_W-1:0] tp_mshr_cpl_idx_t4;

  output reg tp_park_t4;
  output reg [WAKE_W-1:0] tp_park_wake_t4;
  output reg [IDX_W-1:0] tp_park_idx_t4;

  output reg tp_dop_valid_t4;
  output reg [DOP_W-1:0] tp_dop_kind_t4;
  output reg [WAY_W-1:0] tp_dop_way_t4;
  output reg [CORE_W-1:0] tp_dop_core_t4;
  output reg [TXN_W-1:0] tp_dop_txn_t4;
  output reg tp_dop_grant_t4;
  output reg tp_dop_respond_t4;
  output reg tp_dop_upgrade_t4;
  output reg tp_dop_ack_t4;
  output reg tp_dop_dirty_t4;
  output reg [IDX_W-1:0] tp_dop_idx_t4;
  output reg [LINE_W-1:0] tp_dop_data_t4;
  output reg [LINE_W/8-1:0] tp_dop_mask_t4;
  output reg [LINE_WORDS-1:0] tp_dop_poison_t4;
  output reg [ACK_LIST_W-1:0] tp_dop_acks_t4;
  output wire tp_dop_scrub_t4;

  output reg tp_wbb_alloc_t4;
  output wire [WBB_IDX_W-1:0] tp_wbb_alloc_idx_t4;
  output reg [LA_W-1:0] tp_wbb_alloc_addr_t4;
  output reg tp_wbb_alloc_dirty_t4;
  output reg tp_wbb_alloc_drop_t4;
  output reg [NUM_CORES-1:0] tp_wbb_alloc_probe_cores_t4;
  output reg [WBB_KIND_W-1:0] tp_wbb_alloc_kind_t4;
  output wire [WAY_W-1:0] tp_wbb_alloc_way_t4;
  output wire tp_wbb_alloc_mnt_t4;
  output wire tp_wbb_alloc_rebuild_t4;
  output wire tp_rec_pass_t4;
  output wire tp_rec_alloc_t4;
  output reg tp_wbb_snoop_t4;
  output wire [WBB_IDX_W-1:0] tp_wbb_snoop_idx_t4;
  output wire tp_wbb_cancel_t4;
  output wire [WBB_IDX_W-1:0] tp_wbb_cancel_idx_t4;
  output wire tp_ipass_done_t4;
  output wire tp_wbb_merged_t4;
  output wire tp_wbb_finish_t4;
  output wire [WBB_IDX_W-1:0] tp_wbb_pass_idx_t4;

  output reg tp_probe_t4;
  output reg [PRB_ISSUER_W-1:0] tp_probe_issuer_t4;
  output reg [NUM_CORES-1:0] tp_probe_cores_t4;
  output reg tp_probe_type_t4;
  output wire [LA_W-1:0] tp_probe_addr_t4;

  output reg tp_plru_touch_t4;
  output reg [WAY_W-1:0] tp_plru_way_t4;

  output reg snp_probing_t4;
  output reg snp_done_t4;
  output reg bk_snp_result_valid;
  output reg [SNP_RES_W-1:0] bk_snp_result_code;
  output reg bk_snp_result_state;
  output reg bk_snp_result_data;

  output wire bk_evt_valid;
  output wire bk_evt_hit;
  output wire bk_evt_miss;
  output wire fill_alloc_t4;
  output reg [FILL_OUT_W-1:0] fill_outcome_t4;
  output wire bk_mnt_res_valid;
  output wire [MNT_RES_W-1:0] bk_mnt_res_code;

  wire is_req = valid_t4 && (kind_t4 == OPK_REQ);
  wire is_recover = valid_t4 && (kind_t4 == OPK_RECOVER);
  wire is_cpl = valid_t4 && (kind_t4 == OPK_MSHR_CPL);
  wire is_snp = valid_t4 && (kind_t4 == OPK_SNP_LOOKUP || kind_t4 == OPK_SNP_CPL);
  wire is_mnt = valid_t4 && (kind_t4 == OPK_MAINT);
  wire is_cs = is_cpl || is_snp;
  wire is_fill = valid_t4 && (kind_t4 == OPK_FILL);

  // Select the entries of the hit, victim and completion ways
  reg [TAG_ENTRY_W-1:0] hit_tag;
  reg [DIR_ENTRY_W-1:0] hit_dir;
  reg [TAG_ENTRY_W-1:0] victim_tag;
  reg [NUM_CORES-1:0] victim_pres;
  reg [NUM_CORES-1:0] cpl_pres;
  reg [PART_W-1:0] cpl_part;
  reg [NUM_WAYS-1:0] unknown_ways;
  reg hit_unknown;
  reg cpl_unknown;
  integer way;

  // Return whether an entry is rebuilt after a DBE: exclusive flag with more than one core
  function automatic entry_unknown;
    input [DIR_ENTRY_W-1:0] entry;
    reg [NUM_CORES-1:0] pres;
    begin
      pres = entry[DIR_PRES_LSB+:NUM_CORES];
      entry_unknown = entry[DIR_EXCL_BIT] && ((pres & (pres - 1'b1)) != 0);
    end
  endfunction

  // Flag rebuilt entries per way from the row flops, beside the way select
  always @(*) begin
    for (way = 0; way < NUM_WAYS; way = way + 1) begin
      unknown_ways[way] = entry_unknown(dir_row_t4[way*DIR_ENTRY_W+:DIR_ENTRY_W]);
    end
  end

  always @(*) begin
    hit_tag = {TAG_ENTRY_W{1'b0}};
    hit_dir = {DIR_ENTRY_W{1'b0}};
    hit_unknown = 1'b0;
    cpl_unknown = 1'b0;
    victim_tag = {TAG_ENTRY_W{1'b0}};
    victim_pres = {NUM_CORES{1'b0}};
    cpl_pres = {NUM_CORES{1'b0}};
    cpl_part = {PART_W{1'b0}};
    for (way = 0; way < NUM_WAYS; way = way + 1) begin
      if (hit_way_t4 == way[WAY_W-1:0]) begin
        hit_tag = tag_row_t4[way*TAG_ENTRY_W+:TAG_ENTRY_W];
        hit_dir = dir_row_t4[way*DIR_ENTRY_W+:DIR_ENTRY_W];
        hit_unknown = unknown_ways[way];
      end
      if (victim_way_t4 == way[WAY_W-1:0]) begin
        victim_tag  = tag_row_t4[way*TAG_ENTRY_W+:TAG_ENTRY_W];
        victim_pres = dir_row_t4[way*DIR_ENTRY_W+DIR_PRES_LSB+:NUM_CORES];
      end
      if (sh_way_t4 == way[WAY_W-1:0]) begin
        cpl_pres = dir_row_t4[way*DIR_ENTRY_W+DIR_PRES_LSB+:NUM_CORES];
        cpl_part = tag_row_t4[way*TAG_ENTRY_W+TAG_PART_LSB+:PART_W];
        cpl_unknown = unknown_ways[way];
      end
    end
  end

  wire [NUM_CORES-1:0] hit_pres = hit_dir[DIR_PRES_LSB+:NUM_CORES];
  wire hit_excl = hit_dir[DIR_EXCL_BIT];

  // Encode the matching MSHR and WBB entry
  reg mshr_hit;
  reg [MSHR_W-1:0] mshr_idx;
  reg [MSHR_ST_W-1:0] mshr_hit_state;
  reg mshr_hit_merge_ok;
  reg wbb_hit;
  reg [WBB_IDX_W-1:0] wbb_idx;
  reg wbb_probing;
  reg wbb_dirty;
  reg wbb_clean;
  reg req_wbb_hit;
  reg [WBB_IDX_W-1:0] req_wbb_idx;
  reg req_wbb_release;
  integer index;

  // Drop the WBB match of an entry released in this cycle
  // A clean's finish pass is the only pass that releases an entry at its own T4, and a
  // maintenance pass reads none of the matches below, so only releases from outside the
  // pipeline are taken here. That keeps the finish decode out of the snoop and request rows.
  wire [WBB_ENTRIES-1:0] cam_wbb_live_t4 = cam_wbb_t4 & ~ev_release_external;

  always @(*) begin
    mshr_hit = 1'b0;
    mshr_idx = {MSHR_W{1'b0}};
    mshr_hit_state = MSHR_IDLE;
    mshr_hit_merge_ok = 1'b0;
    for (index = 0; index < M; index = index + 1) begin
      if (cam_mshr_t4[index]) begin
        mshr_hit = 1'b1;
        mshr_idx = index[MSHR_W-1:0];
        mshr_hit_state = mshr_state[index*MSHR_ST_W+:MSHR_ST_W];
        mshr_hit_merge_ok = mshr_merge_ok[index];
      end
    end
    wbb_hit = 1'b0;
    wbb_idx = {WBB_IDX_W{1'b0}};
    wbb_probing = 1'b0;
    wbb_dirty = 1'b0;
    wbb_clean = 1'b0;
    for (index = 0; index < WBB_ENTRIES; index = index + 1) begin
      if (cam_wbb_live_t4[index]) begin
        wbb_hit = 1'b1;
        wbb_idx = index[WBB_IDX_W-1:0];
        wbb_probing = ev_probing[index];
        wbb_dirty = ev_dirty[index];
        wbb_clean = ev_clean[index];
      end
    end
  end

  // Match requests against the registered WBB CAM
  // The release pulse arrives late (snoop data leaving D3, a COMP), so it is kept out of the
  // request row's hit and miss choice. A request that meets an entry being released parks with
  // an immediate wake and replays instead.
  always @(*) begin
    req_wbb_hit = 1'b0;
    req_wbb_idx = {WBB_IDX_W{1'b0}};
    req_wbb_release = 1'b0;
    for (index = 0; index < WBB_ENTRIES; index = index + 1) begin
      if (cam_wbb_t4[index]) begin
        req_wbb_hit = 1'b1;
        req_wbb_idx = index[WBB_IDX_W-1:0];
        req_wbb_release = ev_release_external[index];
      end
    end
  end

  // Internal fill row
  // The resource checks read flops and flags registered a cycle ahead, so the row adds little
  // to the depth of the request row.
  wire [STATE_W-1:0] fill_victim_state = victim_tag[TAG_STATE_LSB+:STATE_W];
  wire fill_victim_dirty = (fill_victim_state == ST_M);
  wire fill_victim_wbb = (fill_victim_state != ST_I) && (fill_victim_dirty || victim_pres != 0);
  reg fill_blocked;
  reg fill_in_tag;
  reg fill_in_mshr;
  reg fill_in_wbb;
  reg fill_in_parked;
  reg fill_in_snoop;
  reg fill_present;
  reg fill_no_reserve;
  reg fill_no_share;
  reg fill_no_way;
  reg fill_no_wbb;
  reg fill_go;
  integer fill_part;

  always @(*) begin
    fill_blocked = 1'b0;
    for (fill_part = 0; fill_part < NUM_CORES; fill_part = fill_part + 1) begin
      if (part_t4 == fill_part[PART_W-1:0]) fill_blocked = fill_block_t4[fill_part];
    end
    fill_in_tag = hit_t4;
    fill_in_mshr = (cam_mshr_t4 != {M{1'b0}});
    fill_in_wbb = (cam_wbb_t4 != {WBB_ENTRIES{1'b0}});
    fill_in_parked = parked_t4;
    fill_in_snoop = snooped_t4;
    fill_present = fill_in_tag || fill_in_mshr || fill_in_wbb || fill_in_parked || fill_in_snoop;
    fill_no_reserve = !fill_room_t4 || !mshr_free_any;
    fill_no_share = fill_blocked;
    fill_no_way = !victim_ok_t4;
    fill_no_wbb = fill_victim_wbb && !ev_free_any;
    fill_go = !fill_present && !fill_no_reserve && !fill_no_share && !fill_no_way && !fill_no_wbb;
    if (fill_present) fill_outcome_t4 = FILL_PRESENT;
    else if (fill_go) fill_outcome_t4 = FILL_FILLED;
    else fill_outcome_t4 = FILL_DROPPED;
  end

  assign fill_alloc_t4 = is_fill && fill_go;
  wire fill_victim_t4 = fill_alloc_t4 && fill_victim_wbb;
  wire [PRB_ISSUER_W-1:0] fill_wbb_issuer = WBB_BASE |
      {{(PRB_ISSUER_W - WBB_IDX_W) {1'b0}}, ev_free_idx};

  // Request and recovery rows
  wire req_wr;
  wire [WAY_W-1:0] req_wr_way;
  wire [TAG_ENTRY_W-1:0] req_wr_tag;
  wire [NUM_CORES-1:0] req_wr_pres;
  wire req_wr_excl;
  wire req_rb_upd;
  wire [RB_ST_W-1:0] req_rb_state;
  wire req_rsp_release;
  wire req_alloc;
  wire [MSHR_KIND_W-1:0] req_alloc_kind;
  wire [WAY_W-1:0] req_alloc_way;
  wire req_alloc_fetch;
  wire [FREQ_OP_W-1:0] req_alloc_fop;
  wire req_alloc_victim;
  wire [NUM_CORES-1:0] req_alloc_probe_cores;
  wire req_alloc_probe_type;
  wire [STATE_W-1:0] req_alloc_pre_state;
  wire req_alloc_grant;
  wire req_alloc_writeback;
  wire req_merge;
  wire req_park;
  wire [WAKE_W-1:0] req_park_wake;
  wire [IDX_W-1:0] req_park_idx;
  wire req_dop;
  wire [DOP_W-1:0] req_dop_kind;
  wire [WAY_W-1:0] req_dop_way;
  wire req_dop_grant;
  wire req_dop_respond;
  wire req_dop_upgrade;
  wire req_dop_ack;
  wire req_dop_dirty;
  wire [IDX_W-1:0] req_dop_idx;
  wire req_dop_full;
  wire req_wbb_alloc;
  wire [LA_W-1:0] req_wbb_addr;
  wire req_wbb_dirty;
  wire req_wbb_drop;
  wire [WBB_KIND_W-1:0] req_wbb_kind;
  wire [NUM_CORES-1:0] req_wbb_probe_cores;
  wire req_probe;
  wire [PRB_ISSUER_W-1:0] req_probe_issuer;
  wire [NUM_CORES-1:0] req_probe_cores;
  wire req_probe_type;
  wire req_plru_touch;
  /* verilator lint_off UNUSEDSIGNAL */
  // A request touches the PLRU of its hit way only.
  wire [WAY_W-1:0] req_plru_way;
  /* verilator lint_on UNUSEDSIGNAL */

  lt_tp_req #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .BANK_ID(BANK_ID)
  ) u_req (
      .req_valid_t4(is_req),
      .recover_valid_t4(is_recover),
      .addr_t4(addr_t4),
      .core_t4(core_t4),
      .rsp_t4(rsp_t4),
      .replay_t4(replay_t4),
      .opcode_t4(opcode_t4),
      .hit_t4(hit_t4),
      .hit_way_t4(hit_way_t4),
      .hit_tag_t4(hit_tag),
      .hit_pres_t4(hit_pres),
      .hit_excl_t4(hit_excl),
      .hit_unknown_t4(hit_unknown),
      .victim_way_t4(victim_way_t4),
      .victim_ok_t4(victim_ok_t4),
      .victim_tag_t4(victim_tag),
      .victim_pres_t4(victim_pres),
      .parked_t4(parked_t4),
      .mshr_hit_t4(mshr_hit),
      .mshr_idx_t4(mshr_idx),
      .mshr_merge_ok_t4(mshr_hit_merge_ok),
      .wbb_hit_t4(req_wbb_hit),
      .wbb_idx_t4(req_wbb_idx),
      .wbb_release_t4(req_wbb_release),
      .mshr_free_any(mshr_free_any),
      .mshr_free_idx(mshr_free_idx),
      .ev_free_any(ev_free_any),
      .ev_free_idx(ev_free_idx),
      .req_wr(req_wr),
      .req_wr_way(req_wr_way),
      .req_wr_tag(req_wr_tag),
      .req_wr_pres(req_wr_pres),
      .req_wr_excl(req_wr_excl),
      .req_rb_upd(req_rb_upd),
      .req_rb_state(req_rb_state),
      .req_rsp_release(req_rsp_release),
      .req_alloc(req_alloc),
      .req_alloc_kind(req_alloc_kind),
      .req_alloc_way(req_alloc_way),
      .req_alloc_fetch(req_alloc_fetch),
      .req_alloc_fop(req_alloc_fop),
      .req_alloc_victim(req_alloc_victim),
      .req_alloc_probe_cores(req_alloc_probe_cores),
      .req_alloc_probe_type(req_alloc_probe_type),
      .req_alloc_pre_state(req_alloc_pre_state),
      .req_alloc_grant(req_alloc_grant),
      .req_alloc_writeback(req_alloc_writeback),
      .req_merge(req_merge),
      .req_park(req_park),
      .req_park_wake(req_park_wake),
      .req_park_idx(req_park_idx),
      .req_dop(req_dop),
      .req_dop_kind(req_dop_kind),
      .req_dop_way(req_dop_way),
      .req_dop_grant(req_dop_grant),
      .req_dop_respond(req_dop_respond),
      .req_dop_upgrade(req_dop_upgrade),
      .req_dop_ack(req_dop_ack),
      .req_dop_dirty(req_dop_dirty),
      .req_dop_idx(req_dop_idx),
      .req_dop_full(req_dop_full),
      .req_wbb_alloc(req_wbb_alloc),
      .req_wbb_addr(req_wbb_addr),
      .req_wbb_dirty(req_wbb_dirty),
      .req_wbb_drop(req_wbb_drop),
      .req_wbb_kind(req_wbb_kind),
      .req_wbb_probe_cores(req_wbb_probe_cores),
      .req_probe(req_probe),
      .req_probe_issuer(req_probe_issuer),
      .req_probe_cores(req_probe_cores),
      .req_probe_type(req_probe_type),
      .req_plru_touch(req_plru_touch),
      .req_plru_way(req_plru_way)
  );

  // Completion and snoop rows
  wire cs_wr;
  wire [WAY_W-1:0] cs_wr_way;
  wire [TAG_ENTRY_W-1:0] cs_wr_tag;
  wire [NUM_CORES-1:0] cs_wr_pres;
  wire cs_wr_excl;
  wire cs_rsp_release;
  wire cs_mshr_cpl;
  wire cs_mshr_snoop_inv;
  wire cs_plru_touch;
  wire cs_dop;
  wire [DOP_W-1:0] cs_dop_kind;
  wire [WAY_W-1:0] cs_dop_way;
  wire cs_dop_grant;
  wire cs_dop_respond;
  wire cs_dop_upgrade;
  wire cs_dop_dirty;
  wire [IDX_W-1:0] cs_dop_idx;
  wire cs_wbb_snoop;
  wire cs_wbb_cancel;
  wire cs_probe;
  wire [NUM_CORES-1:0] cs_probe_cores;
  wire cs_probe_type;
  wire cs_snp_probing;
  wire cs_snp_done;
  wire cs_snp_result_valid;
  wire [SNP_RES_W-1:0] cs_snp_result_code;
  wire cs_snp_result_state;
  wire cs_snp_result_data;

  lt_tp_cpl #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_cpl (
      .cpl_valid_t4(is_cpl),
      .snp_valid_t4(is_snp),
      .snp_cpl_t4(kind_t4 == OPK_SNP_CPL),
      .mshr_t4(mshr_t4),
      .addr_t4(addr_t4),
      .rsp_t4(rsp_t4),
      .snp_entry_t4(snp_entry_t4),
      .snp_type_t4(snp_type_t4),
      .snp_l1_dirty_t4(snp_l1_dirty_t4),
      .sh_kind_t4(sh_kind_t4),
      .sh_core_t4(sh_core_t4),
      .sh_opcode_t4(sh_opcode_t4),
      .sh_part_t4(sh_part_t4),
      .sh_way_t4(sh_way_t4),
      .sh_probed_t4(sh_probed_t4),
      .cpl_pres_t4(cpl_pres),
      .cpl_unknown_t4(cpl_unknown),
      .cpl_part_t4(cpl_part),
      .hit_t4(hit_t4),
      .hit_way_t4(hit_way_t4),
      .hit_tag_t4(hit_tag),
      .hit_pres_t4(hit_pres),
      .hit_excl_t4(hit_excl),
      .hit_unknown_t4(hit_unknown),
      .mshr_hit_t4(mshr_hit),
      .mshr_hit_state_t4(mshr_hit_state),
      .wbb_hit_t4(wbb_hit),
      .wbb_probing_t4(wbb_probing),
      .wbb_dirty_t4(wbb_dirty),
      .wbb_clean_t4(wbb_clean),
      .dir_prior_state(dir_prior_state),
      .mshr_cpl_grant(mshr_cpl_grant),
      .mshr_cpl_respond(mshr_cpl_respond),
      .mshr_cpl_state(mshr_cpl_state),
      .mshr_cpl_nodata(mshr_cpl_nodata),
      .mshr_cpl_refetched(mshr_cpl_refetched),
      .cpl_present_t4(tp_mshr_cpl_present_t4),
      .cs_wr(cs_wr),
      .cs_wr_way(cs_wr_way),
      .cs_wr_tag(cs_wr_tag),
      .cs_wr_pres(cs_wr_pres),
      .cs_wr_excl(cs_wr_excl),
      .cs_rsp_release(cs_rsp_release),
      .cs_mshr_cpl(cs_mshr_cpl),
      .cs_mshr_snoop_inv(cs_mshr_snoop_inv),
      .cs_plru_touch(cs_plru_touch),
      .cs_dop(cs_dop),
      .cs_dop_kind(cs_dop_kind),
      .cs_dop_way(cs_dop_way),
      .cs_dop_grant(cs_dop_grant),
      .cs_dop_respond(cs_dop_respond),
      .cs_dop_upgrade(cs_dop_upgrade),
      .cs_dop_dirty(cs_dop_dirty),
      .cs_dop_idx(cs_dop_idx),
      .cs_wbb_snoop(cs_wbb_snoop),
      .cs_wbb_cancel(cs_wbb_cancel),
      .cs_probe(cs_probe),
      .cs_probe_cores(cs_probe_cores),
      .cs_probe_type(cs_probe_type),
      .cs_snp_probing(cs_snp_probing),
      .cs_snp_done(cs_snp_done),
      .cs_snp_result_valid(cs_snp_result_valid),
      .cs_snp_result_code(cs_snp_result_code),
      .cs_snp_result_state(cs_snp_result_state),
      .cs_snp_result_data(cs_snp_result_data)
  );

  // Maintenance and scrub passes
  wire mnt_tag_wr_t4;
  wire [NUM_WAYS*TAG_ENTRY_W-1:0] mnt_tag_row_t4;
  wire mnt_dir_wr_t4;
  wire [NUM_WAYS*DIR_ENTRY_W-1:0] mnt_dir_row_t4;
  wire mnt_wbb_alloc_t4;
  wire [LA_W-1:0] mnt_wbb_addr_t4;
  wire mnt_wbb_dirty_t4;
  wire mnt_wbb_drop_t4;
  wire [NUM_CORES-1:0] mnt_wbb_probe_cores_t4;
  wire [WBB_KIND_W-1:0] mnt_wbb_kind_t4;
  wire [WAY_W-1:0] mnt_wbb_way_t4;
  wire mnt_wbb_mnt_t4;
  wire mnt_wbb_rebuild_t4;
  wire mnt_probe_t4;
  wire [PRB_ISSUER_W-1:0] mnt_probe_issuer_t4;
  wire [NUM_CORES-1:0] mnt_probe_cores_t4;
  wire mnt_probe_type_t4;
  wire mnt_dop_valid_t4;
  wire [DOP_W-1:0] mnt_dop_kind_t4;
  wire [WAY_W-1:0] mnt_dop_way_t4;
  wire [IDX_W-1:0] mnt_dop_idx_t4;
  wire mnt_dop_dirty_t4;
  wire mnt_dop_scrub_t4;
  wire [LINE_W-1:0] mnt_dop_data_t4;
  wire [LINE_W/8-1:0] mnt_dop_mask_t4;
  wire [LINE_WORDS-1:0] mnt_dop_poison_t4;
  wire mnt_ipass_done_t4;
  wire mnt_mshr_alloc_t4;
  wire mnt_rec_pass_t4;
  wire mnt_wbb_merged_t4;
  wire mnt_wbb_finish_t4;

  lt_tp_mnt #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .BANK_ID(BANK_ID)
  ) u_mnt (
      .mnt_valid_t4(is_mnt),
      .mnt_sub_t4(mnt_sub_t4),
      .mnt_by_addr_t4(mnt_by_addr_t4),
      .mnt_from_maint_t4(mnt_from_maint_t4),
      .mnt_internal_t4(mnt_internal_t4),
      .mnt_op_t4(mnt_op_t4),
      .mnt_way_t4(mnt_way_t4),
      .mnt_part_en_t4(mnt_part_en_t4),
      .mnt_part_t4(mnt_part_t4),
      .addr_t4(addr_t4),
      .tag_row_t4(tag_row_t4),
      .dir_row_t4(dir_row_t4),
      .fix_t4(fix_t4),
      .tag_sbe_t4(tag_sbe_t4),
      .tag_dbe_t4(tag_dbe_t4),
      .dir_sbe_t4(dir_sbe_t4),
      .dir_dbe_t4(dir_dbe_t4),
      .hit_t4(hit_t4),
      .hit_way_t4(hit_way_t4),
      .locked_t4(locked_t4),
      .cam_mshr_t4(cam_mshr_t4),
      .cam_wbb_t4(cam_wbb_live_t4),
      .mshr_state(mshr_state),
      .ev_free_any(ev_free_any),
      .ev_free_idx(ev_free_idx),
      .mshr_free_idx(mshr_free_idx),
      .ev_probing(ev_probing),
      .ev_dirty(ev_dirty),
      .dat_free(dat_free),
      .ev_clean(ev_clean),
      .ev_clean_addr(ev_clean_addr),
      .ev_clean_way(ev_clean_way),
      .ev_ipass_kind(ev_ipass_kind),
      .ev_ipass_idx(ev_ipass_idx),
      .ev_ipass_addr(ev_ipass_addr),
      .ev_pass_data_t4(ev_pass_data_t4),
      .ev_pass_poison_t4(ev_pass_poison_t4),
      .ev_pass_rebuild_t4(ev_pass_rebuild_t4),
      .ev_pass_merge_data_t4(ev_pass_merge_data_t4),
      .dir_prior_state(dir_prior_state),
      .mnt_tag_wr_t4(mnt_tag_wr_t4),
      .mnt_tag_row_t4(mnt_tag_row_t4),
      .mnt_dir_wr_t4(mnt_dir_wr_t4),
      .mnt_dir_row_t4(mnt_dir_row_t4),
      .mnt_wbb_alloc_t4(mnt_wbb_alloc_t4),
      .mnt_wbb_addr_t4(mnt_wbb_addr_t4),
      .mnt_wbb_dirty_t4(mnt_wbb_dirty_t4),
      .mnt_wbb_drop_t4(mnt_wbb_drop_t4),
      .mnt_wbb_probe_cores_t4(mnt_wbb_probe_cores_t4),
      .mnt_wbb_kind_t4(mnt_wbb_kind_t4),
      .mnt_wbb_way_t4(mnt_wbb_way_t4),
      .mnt_wbb_mnt_t4(mnt_wbb_mnt_t4),
      .mnt_wbb_rebuild_t4(mnt_wbb_rebuild_t4),
      .mnt_probe_t4(mnt_probe_t4),
      .mnt_probe_issuer_t4(mnt_probe_issuer_t4),
      .mnt_probe_cores_t4(mnt_probe_cores_t4),
      .mnt_probe_type_t4(mnt_probe_type_t4),
      .mnt_dop_valid_t4(mnt_dop_valid_t4),
      .mnt_dop_kind_t4(mnt_dop_kind_t4),
      .mnt_dop_way_t4(mnt_dop_way_t4),
      .mnt_dop_idx_t4(mnt_dop_idx_t4),
      .mnt_dop_dirty_t4(mnt_dop_dirty_t4),
      .mnt_dop_scrub_t4(mnt_dop_scrub_t4),
      .mnt_dop_data_t4(mnt_dop_data_t4),
      .mnt_dop_mask_t4(mnt_dop_mask_t4),
      .mnt_dop_poison_t4(mnt_dop_poison_t4),
      .mnt_ipass_done_t4(mnt_ipass_done_t4),
      .mnt_mshr_alloc_t4(mnt_mshr_alloc_t4),
      .mnt_rec_pass_t4(mnt_rec_pass_t4),
      .mnt_wbb_merged_t4(mnt_wbb_merged_t4),
      .mnt_wbb_finish_t4(mnt_wbb_finish_t4),
      .mnt_wbb_pass_idx_t4(tp_wbb_pass_idx_t4),
      .bk_mnt_res_valid(bk_mnt_res_valid),
      .bk_mnt_res_code(bk_mnt_res_code)
  );

  // Write the corrected set back, with the decided way entry on top
  // A fill clears its victim's way as a miss does
  wire way_wr = is_cs ? cs_wr : (req_wr || fill_alloc_t4);
  wire [WAY_W-1:0] way_wr_way = is_cs ? cs_wr_way : is_fill ? victim_way_t4 : req_wr_way;
  wire [TAG_ENTRY_W-1:0] way_wr_tag = is_cs ? cs_wr_tag : is_fill ? {TAG_ENTRY_W{1'b0}} :
      req_wr_tag;
  wire [DIR_ENTRY_W-1:0] way_wr_dir = is_cs ? {cs_wr_pres, cs_wr_excl, cs_wr_tag} :
      is_fill ? {DIR_ENTRY_W{1'b0}} : {req_wr_pres, req_wr_excl, req_wr_tag};

  always @(*) begin
    tag_wr_t4 = valid_t4 && (fix_t4 || (is_mnt ? mnt_tag_wr_t4 : way_wr));
    tp_dir_wr_t4 = valid_t4 && (fix_t4 || (is_mnt ? mnt_dir_wr_t4 : way_wr));
    tag_wr_row_t4 = is_mnt ? mnt_tag_row_t4 : tag_row_t4;
    tp_dir_wr_row_t4 = is_mnt ? mnt_dir_row_t4 : dir_row_t4;
    for (way = 0; way < NUM_WAYS; way = way + 1) begin
      if (!is_mnt && way_wr && way_wr_way == way[WAY_W-1:0]) begin
        tag_wr_row_t4[way*TAG_ENTRY_W+:TAG_ENTRY_W] = way_wr_tag;
        tp_dir_wr_row_t4[way*DIR_ENTRY_W+:DIR_ENTRY_W] = way_wr_dir;
      end
    end
  end

  // Request buffer, MSHRs and parking
  always @(*) begin
    rb_upd_valid_t4 = req_rb_upd;
    rb_upd_state_t4 = req_rb_state;
    rsp_release_valid_t4 = req_rsp_release || cs_rsp_release;
    tp_mshr_alloc_t4 = req_alloc;
    tp_mshr_alloc_idx_t4 = mshr_free_idx;
    tp_mshr_alloc_kind_t4 = req_alloc_kind;
    tp_mshr_alloc_fetch_t4 = req_alloc_fetch;
    tp_mshr_alloc_fop_t4 = req_alloc_fop;
    tp_mshr_alloc_way_t4 = req_alloc_way;
    tp_mshr_alloc_victim_valid_t4 = req_alloc_victim;
    tp_mshr_alloc_probe_cores_t4 = req_alloc_probe_cores;
    tp_mshr_alloc_probe_type_t4 = req_alloc_probe_type;
    tp_mshr_alloc_pre_state_t4 = req_alloc_pre_state;
    tp_mshr_alloc_grant_t4 = req_alloc_grant;
    tp_mshr_merge_t4 = req_merge;
    tp_mshr_snoop_inv_t4 = cs_mshr_snoop_inv;
    tp_mshr_cpl_t4 = cs_mshr_cpl;
    tp_park_t4 = req_park;
    tp_park_wake_t4 = req_park_wake;
    tp_park_idx_t4 = req_park_idx;

    // Fetch the line of a fill with READ_SHARED into its victim way
    if (is_fill) begin
      tp_mshr_alloc_t4 = fill_alloc_t4;
      tp_mshr_alloc_kind_t4 = MSHR_MISS;
      tp_mshr_alloc_fetch_t4 = 1'b1;
      tp_mshr_alloc_fop_t4 = FOP_READ_SHARED;
      tp_mshr_alloc_way_t4 = victim_way_t4;
      tp_mshr_alloc_victim_valid_t4 = fill_victim_t4;
      tp_mshr_alloc_probe_cores_t4 = {NUM_CORES{1'b0}};
      tp_mshr_alloc_probe_type_t4 = PRB_INVALIDATE;
      tp_mshr_alloc_pre_state_t4 = ST_I;
      tp_mshr_alloc_grant_t4 = GRANT_S;
    end

    // Probe every core of a rebuilt entry from the MSHR kept for the directory recovery
    if (tp_rec_alloc_t4) begin
      tp_mshr_alloc_t4 = 1'b1;
      tp_mshr_alloc_kind_t4 = MSHR_HIT_PROBE;
      tp_mshr_alloc_fetch_t4 = 1'b0;
      tp_mshr_alloc_fop_t4 = FOP_READ_SHARED;
      tp_mshr_alloc_way_t4 = hit_way_t4;
      tp_mshr_alloc_victim_valid_t4 = 1'b0;
      tp_mshr_alloc_probe_cores_t4 = mnt_probe_cores_t4;
      tp_mshr_alloc_probe_type_t4 = PRB_DOWNGRADE;
      tp_mshr_alloc_pre_state_t4 = hit_tag[TAG_STATE_LSB+:STATE_W];
      tp_mshr_alloc_grant_t4 = GRANT_S;
    end
    tp_plru_touch_t4 = req_plru_touch || cs_plru_touch;
    tp_plru_way_t4   = is_cpl ? sh_way_t4 : hit_way_t4;
  end

  // Data-pipe operation
  always @(*) begin
    // Select the fill's victim read by the pass kind, because one more input on the OR of the
    // other rows lengthened the WBB release path into the data queue push.
    tp_dop_valid_t4 = is_fill ? fill_victim_t4 : (req_dop || cs_dop || (is_mnt && mnt_dop_valid_t4));
    tp_dop_kind_t4 = req_dop_kind;
    tp_dop_way_t4 = req_dop_way;
    tp_dop_core_t4 = core_t4;
    tp_dop_txn_t4 = txn_t4;
    tp_dop_grant_t4 = req_dop_grant;
    tp_dop_respond_t4 = req_dop_respond;
    tp_dop_upgrade_t4 = req_dop_upgrade;
    tp_dop_ack_t4 = req_dop_ack;
    tp_dop_dirty_t4 = req_dop_dirty;
    tp_dop_idx_t4 = req_dop_idx;
    tp_dop_data_t4 = req_data_t4;
    tp_dop_mask_t4 = req_dop_full ? {(LINE_W / 8) {1'b1}} : req_mask_t4;
    tp_dop_poison_t4 = req_poison_t4;
    tp_dop_acks_t4 = {ACK_LIST_W{1'b0}};
    if (is_cs) begin
      tp_dop_kind_t4 = cs_dop_kind;
      tp_dop_way_t4 = cs_dop_way;
      tp_dop_grant_t4 = cs_dop_grant;
      tp_dop_respond_t4 = cs_dop_respond;
      tp_dop_upgrade_t4 = cs_dop_upgrade;
      tp_dop_ack_t4 = 1'b0;
      tp_dop_dirty_t4 = cs_dop_dirty;
      tp_dop_idx_t4 = cs_dop_idx;
      tp_dop_data_t4 = snp_data_t4;
      tp_dop_mask_t4 = {(LINE_W / 8) {1'b1}};
      tp_dop_poison_t4 = snp_poison_t4;
    end
    if (is_cpl) begin
      tp_dop_core_t4 = sh_core_t4;
      tp_dop_txn_t4 = sh_txn_t4;
      tp_dop_data_t4 = mshr_cpl_data;
      tp_dop_poison_t4 = mshr_cpl_poison;
      tp_dop_acks_t4 = mshr_cpl_acks;
    end
    if (is_fill) begin
      tp_dop_kind_t4 = DOP_RD_VICTIM;
      tp_dop_way_t4 = victim_way_t4;
      tp_dop_respond_t4 = 1'b0;
      tp_dop_ack_t4 = 1'b0;
      tp_dop_dirty_t4 = fill_victim_dirty;
      tp_dop_idx_t4 = {{(IDX_W - WBB_IDX_W) {1'b0}}, ev_free_idx};
    end
    if (is_mnt) begin
      tp_dop_kind_t4 = mnt_dop_kind_t4;
      tp_dop_way_t4 = mnt_dop_way_t4;
      tp_dop_grant_t4 = GRANT_S;
      tp_dop_respond_t4 = 1'b0;
      tp_dop_upgrade_t4 = 1'b0;
      tp_dop_ack_t4 = 1'b0;
      tp_dop_dirty_t4 = mnt_dop_dirty_t4;
      tp_dop_idx_t4 = mnt_dop_idx_t4;
      tp_dop_data_t4 = mnt_dop_data_t4;
      tp_dop_mask_t4 = mnt_dop_mask_t4;
      tp_dop_poison_t4 = mnt_dop_poison_t4;
    end
  end

  assign tp_dop_scrub_t4 = is_mnt && mnt_dop_scrub_t4;

  // WBB allocation, snoop hand-over and probes
  always @(*) begin
    tp_wbb_alloc_t4 = req_wbb_alloc || (is_mnt && mnt_wbb_alloc_t4);
    tp_wbb_alloc_addr_t4 = is_mnt ? mnt_wbb_addr_t4 : req_wbb_addr;
    tp_wbb_alloc_dirty_t4 = is_mnt ? mnt_wbb_dirty_t4 : req_wbb_dirty;
    tp_wbb_alloc_drop_t4 = is_mnt ? mnt_wbb_drop_t4 : req_wbb_drop;
    tp_wbb_alloc_probe_cores_t4 = is_mnt ? mnt_wbb_probe_cores_t4 : req_wbb_probe_cores;
    tp_wbb_alloc_kind_t4 = is_mnt ? mnt_wbb_kind_t4 : req_wbb_kind;
    tp_wbb_snoop_t4 = cs_wbb_snoop;
    tp_probe_t4 = req_probe || cs_probe || (is_mnt && mnt_probe_t4);
    tp_probe_issuer_t4 = req_probe_issuer;
    tp_probe_cores_t4 = req_probe_cores;
    tp_probe_type_t4 = req_probe_type;
    if (is_cs) begin
      tp_probe_issuer_t4 = SNP_BASE | {{(PRB_ISSUER_W - SNP_ENTRY_W) {1'b0}}, snp_entry_t4};
      tp_probe_cores_t4  = cs_probe_cores;
      tp_probe_type_t4   = cs_probe_type;
    end
    if (is_fill) begin
      tp_wbb_alloc_t4 = fill_victim_t4;
      tp_wbb_alloc_dirty_t4 = fill_victim_dirty;
      tp_wbb_alloc_probe_cores_t4 = victim_pres;
      tp_probe_t4 = fill_victim_t4 && (victim_pres != {NUM_CORES{1'b0}});
      tp_probe_issuer_t4 = fill_wbb_issuer;
      tp_probe_cores_t4 = victim_pres;
      tp_probe_type_t4 = PRB_INVALIDATE;
    end
    if (is_mnt) begin
      tp_probe_issuer_t4 = mnt_probe_issuer_t4;
      tp_probe_cores_t4  = mnt_probe_cores_t4;
      tp_probe_type_t4   = mnt_probe_type_t4;
    end
  end

  assign tp_wbb_alloc_idx_t4 = ev_free_idx;
  assign tp_wbb_alloc_way_t4 = mnt_wbb_way_t4;
  assign tp_wbb_alloc_mnt_t4 = is_mnt && mnt_wbb_mnt_t4;
  assign tp_wbb_alloc_rebuild_t4 = is_mnt && mnt_wbb_rebuild_t4;
  assign tp_rec_pass_t4 = is_mnt && mnt_rec_pass_t4;
  assign tp_rec_alloc_t4 = is_mnt && mnt_mshr_alloc_t4;
  assign tp_wbb_snoop_idx_t4 = wbb_idx;
  assign tp_wbb_cancel_t4 = cs_wbb_cancel;
  assign tp_wbb_cancel_idx_t4 = wbb_idx;
  assign tp_ipass_done_t4 = is_mnt && mnt_ipass_done_t4;
  assign tp_wbb_merged_t4 = is_mnt && mnt_wbb_merged_t4;
  assign tp_wbb_finish_t4 = is_mnt && mnt_wbb_finish_t4;
  assign tp_probe_addr_t4 = (tp_wbb_alloc_t4 || is_mnt) ? tp_wbb_alloc_addr_t4 : addr_t4;

  // Snoop results
  always @(*) begin
    snp_probing_t4 = cs_snp_probing;
    snp_done_t4 = cs_snp_done;
    bk_snp_result_valid = cs_snp_result_valid;
    bk_snp_result_code = cs_snp_result_code;
    bk_snp_result_state = cs_snp_result_state;
    bk_snp_result_data = cs_snp_result_data;
  end

  // Pass the request fields to a new MSHR
  assign tp_mshr_alloc_core_t4 = core_t4;
  assign tp_mshr_alloc_txn_t4 = is_fill ? {TXN_W{1'b0}} : txn_t4;
  // A WRITE_BACK on a rebuilt entry runs in its MSHR as a store of no bytes
  assign tp_mshr_alloc_opcode_t4 = tp_rec_alloc_t4 ? OP_DIR_RECOVER : is_fill ? OP_FILL :
      req_alloc_writeback ? OP_WRITE_PARTIAL : opcode_t4;
  assign tp_mshr_alloc_slot_t4 = slot_t4;
  assign tp_mshr_alloc_part_t4 = part_t4;
  assign tp_mshr_alloc_addr_t4 = tp_rec_alloc_t4 ? mnt_wbb_addr_t4 : addr_t4;
  assign tp_mshr_alloc_victim_idx_t4 = ev_free_idx;
  assign tp_mshr_alloc_data_t4 = req_data_t4;
  assign tp_mshr_alloc_mask_t4 = req_alloc_writeback ? {LINE_W / 8{1'b0}} : req_mask_t4;
  assign tp_mshr_alloc_poison_t4 = req_poison_t4;
  assign tp_mshr_merge_idx_t4 = mshr_idx;
  assign tp_mshr_snoop_inv_idx_t4 = mshr_idx;
  assign tp_mshr_cpl_idx_t4 = mshr_t4;

  // Count a demand lookup at its first pass only, as a hit when it needs no fabric read
  wire [STATE_W-1:0] hit_state = hit_tag[TAG_STATE_LSB+:STATE_W];
  assign bk_evt_valid = is_req && !replay_t4 && ((opcode_t4 == OP_RD_SHARED) ||
      (opcode_t4 == OP_RD_UNIQUE) || (opcode_t4 == OP_UPGRADE) || (opcode_t4 == OP_WRITE_PARTIAL));
  assign bk_evt_hit = hit_t4 && ((opcode_t4 == OP_RD_SHARED) || (hit_state == ST_E) ||
      (hit_state == ST_M));
  assign bk_evt_miss = !bk_evt_hit;

endmodule
