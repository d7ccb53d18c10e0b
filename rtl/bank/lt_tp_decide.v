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
    mnt_sub_t4,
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
    mshr_state,
    mshr_merge_ok,
    mshr_free_any,
    mshr_free_idx,
    ev_free_any,
    ev_free_idx,
    ev_probing,
    ev_dirty,
    ev_release_pulse,
    dir_prior_state,
    mshr_cpl_data,
    mshr_cpl_poison,
    mshr_cpl_grant,
    mshr_cpl_respond,
    mshr_cpl_acks,
    mshr_cpl_state,
    mshr_cpl_nodata,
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
    tp_wbb_alloc_t4,
    tp_wbb_alloc_idx_t4,
    tp_wbb_alloc_addr_t4,
    tp_wbb_alloc_dirty_t4,
    tp_wbb_alloc_drop_t4,
    tp_wbb_alloc_probe_cores_t4,
    tp_wbb_alloc_kind_t4,
    tp_wbb_snoop_t4,
    tp_wbb_snoop_idx_t4,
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
    bk_mnt_res_valid,
    bk_mnt_res_code,
    ev_clean,
    ev_clean_addr,
    ev_clean_way,
    ev_ipass_kind,
    ev_ipass_idx,
    ev_ipass_addr,
    ev_pass_data_t4,
    ev_pass_poison_t4,
    tp_dop_scrub_t4,
    tp_wbb_alloc_way_t4,
    tp_wbb_alloc_mnt_t4,
    tp_wbb_merged_t4,
    tp_wbb_finish_t4,
    tp_wbb_pass_idx_t4,
    tp_ipass_done_t4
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
  localparam [PRB_ISSUER_W-1:0] MSHR_BASE = ISSUER_MSHR_BASE;
  localparam [PRB_ISSUER_W-1:0] WBB_BASE = ISSUER_WBB_BASE;
  localparam [PRB_ISSUER_W-1:0] SNP_BASE = ISSUER_SNP_BASE;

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
  input wire [MNT_SUB_W-1:0] mnt_sub_t4;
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
  input wire [M*MSHR_ST_W-1:0] mshr_state;
  input wire [M-1:0] mshr_merge_ok;
  input wire mshr_free_any;
  input wire [MSHR_W-1:0] mshr_free_idx;
  input wire ev_free_any;
  input wire [WBB_IDX_W-1:0] ev_free_idx;
  input wire [WBB_ENTRIES-1:0] ev_probing;
  input wire [WBB_ENTRIES-1:0] ev_dirty;
  input wire [WBB_ENTRIES-1:0] ev_release_pulse;
  input wire [ISSUERS*NUM_CORES*STATE_W-1:0] dir_prior_state;
  input wire [LINE_W-1:0] mshr_cpl_data;
  input wire [LINE_WORDS-1:0] mshr_cpl_poison;
  input wire mshr_cpl_grant;
  input wire mshr_cpl_respond;
  input wire [ACK_LIST_W-1:0] mshr_cpl_acks;
  input wire [STATE_W-1:0] mshr_cpl_state;
  input wire mshr_cpl_nodata;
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

  output reg tp_wbb_alloc_t4;
  output wire [WBB_IDX_W-1:0] tp_wbb_alloc_idx_t4;
  output reg [LA_W-1:0] tp_wbb_alloc_addr_t4;
  output reg tp_wbb_alloc_dirty_t4;
  output reg tp_wbb_alloc_drop_t4;
  output reg [NUM_CORES-1:0] tp_wbb_alloc_probe_cores_t4;
  output reg [WBB_KIND_W-1:0] tp_wbb_alloc_kind_t4;
  output reg tp_wbb_snoop_t4;
  output reg [WBB_IDX_W-1:0] tp_wbb_snoop_idx_t4;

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
  output wire bk_mnt_res_valid;
  output wire [MNT_RES_W-1:0] bk_mnt_res_code;
  input wire [WBB_ENTRIES-1:0] ev_clean;
  input wire [WBB_ENTRIES*LA_W-1:0] ev_clean_addr;
  input wire [WBB_ENTRIES*WAY_W-1:0] ev_clean_way;
  input wire [IPASS_KIND_W-1:0] ev_ipass_kind;
  input wire [WBB_IDX_W-1:0] ev_ipass_idx;
  input wire [LA_W-1:0] ev_ipass_addr;
  input wire [LINE_W-1:0] ev_pass_data_t4;
  input wire [LINE_WORDS-1:0] ev_pass_poison_t4;
  output wire tp_dop_scrub_t4;
  output wire [WAY_W-1:0] tp_wbb_alloc_way_t4;
  output wire tp_wbb_alloc_mnt_t4;
  output wire tp_wbb_merged_t4;
  output wire tp_wbb_finish_t4;
  output wire [WBB_IDX_W-1:0] tp_wbb_pass_idx_t4;
  output wire tp_ipass_done_t4;

  // Build a tag entry for this bank's line address
  /* verilator lint_off UNUSEDSIGNAL */
  // The set and bank bits of the address are implied by the row.
  function automatic [TAG_ENTRY_W-1:0] make_tag;
    input [LA_W-1:0] line_addr;
    input [STATE_W-1:0] state;
    input [PART_W-1:0] part;
    begin
      make_tag = {line_addr[LA_W-1:BANK_BITS+SET_W], state, part};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Build a directory entry
  function automatic [DIR_ENTRY_W-1:0] make_dir;
    input [NUM_CORES-1:0] presence;
    input exclusive;
    input [TAG_ENTRY_W-1:0] copy;
    begin
      make_dir = {presence, exclusive, copy};
    end
  endfunction

  // Rebuild the line address of a way in this set
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the tag field of the entry and the set bits of the address are read.
  function automatic [LA_W-1:0] line_of_way;
    input [TAG_ENTRY_W-1:0] entry;
    input [LA_W-1:0] set_addr;
    reg [LA_W-1:0] upper;
    begin
      upper = {LA_W{1'b0}};
      upper[LA_W-1:BANK_BITS+SET_W] = entry[TAG_TAG_LSB+:TAG_W];
      upper[BANK_BITS+:SET_W] = set_addr[BANK_BITS+:SET_W];
      line_of_way = upper;
      if (BANK_BITS > 0) begin
        line_of_way[BANK_W-1:0] = BANK_ID[BANK_W-1:0] ^ lt_bank_fold(upper);
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Return the cores whose prior state was I in an issuer's last acks
  function automatic [NUM_CORES-1:0] gone_cores;
    input [PRB_ISSUER_W-1:0] issuer;
    input [ISSUERS*NUM_CORES*STATE_W-1:0] prior;
    integer core;
    begin
      gone_cores = {NUM_CORES{1'b0}};
      for (core = 0; core < NUM_CORES; core = core + 1) begin
        gone_cores[core] = (prior[(issuer*NUM_CORES+core)*STATE_W+:STATE_W] == ST_I);
      end
    end
  endfunction

  wire [NUM_CORES-1:0] core_bit = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << core_t4;
  wire [NUM_CORES-1:0] sh_core_bit = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << sh_core_t4;
  wire [TAG_ENTRY_W-1:0] hit_tag = tag_row_t4[hit_way_t4*TAG_ENTRY_W+:TAG_ENTRY_W];
  wire [DIR_ENTRY_W-1:0] hit_dir = dir_row_t4[hit_way_t4*DIR_ENTRY_W+:DIR_ENTRY_W];
  wire [STATE_W-1:0] hit_state = hit_tag[TAG_STATE_LSB+:STATE_W];
  wire [NUM_CORES-1:0] hit_pres = hit_dir[DIR_PRES_LSB+:NUM_CORES];
  wire hit_excl = hit_dir[DIR_EXCL_BIT];
  wire [NUM_CORES-1:0] others = hit_pres & ~core_bit;
  wire hit_owned = (hit_state == ST_E) || (hit_state == ST_M);

  // An exclusive flag with more than one core listed marks an entry rebuilt after a DBE. A
  // WRITE_BACK into it is taken, because only an L1 holding the line modified sends one.
  wire hit_unknown = hit_excl && ((hit_pres & (hit_pres - 1'b1)) != 0);
  wire [TAG_ENTRY_W-1:0] victim_tag = tag_row_t4[victim_way_t4*TAG_ENTRY_W+:TAG_ENTRY_W];
  wire [STATE_W-1:0] victim_state = victim_tag[TAG_STATE_LSB+:STATE_W];
  wire [NUM_CORES-1:0] victim_pres = dir_row_t4[victim_way_t4*DIR_ENTRY_W+DIR_PRES_LSB+:NUM_CORES];
  wire victim_valid = (victim_state != ST_I);
  wire victim_needs_wbb = victim_valid && ((victim_state == ST_M) || (victim_pres != 0));
  wire [NUM_CORES-1:0] cpl_pres = dir_row_t4[sh_way_t4*DIR_ENTRY_W+DIR_PRES_LSB+:NUM_CORES];
  wire cpl_unknown = dir_row_t4[sh_way_t4*DIR_ENTRY_W+DIR_EXCL_BIT] &&
      ((cpl_pres & (cpl_pres - 1'b1)) != 0);

  // Encode the matching MSHR and WBB entry
  reg mshr_hit;
  reg [MSHR_W-1:0] mshr_idx;
  reg wbb_hit;
  reg [WBB_IDX_W-1:0] wbb_idx;
  integer index;
  always @(*) begin
    mshr_hit = 1'b0;
    mshr_idx = {MSHR_W{1'b0}};
    for (index = 0; index < M; index = index + 1) begin
      if (cam_mshr_t4[index]) begin
        mshr_hit = 1'b1;
        mshr_idx = index[MSHR_W-1:0];
      end
    end
    wbb_hit = 1'b0;
    wbb_idx = {WBB_IDX_W{1'b0}};
    for (index = 0; index < WBB_ENTRIES; index = index + 1) begin
      if (cam_wbb_t4[index]) begin
        wbb_hit = 1'b1;
        wbb_idx = index[WBB_IDX_W-1:0];
      end
    end
  end

  wire [MSHR_ST_W-1:0] mshr_hit_state = mshr_state[mshr_idx*MSHR_ST_W+:MSHR_ST_W];
  wire is_write_partial = (opcode_t4 == OP_WRITE_PARTIAL);
  wire is_read = (opcode_t4 == OP_RD_SHARED) || (opcode_t4 == OP_RD_UNIQUE) ||
      (opcode_t4 == OP_UPGRADE);
  wire [PRB_ISSUER_W-1:0] snoop_issuer = SNP_BASE | {{(PRB_ISSUER_W - SNP_ENTRY_W) {1'b0}}, snp_entry_t4};
  wire [PRB_ISSUER_W-1:0] mshr_issuer = MSHR_BASE | {{(PRB_ISSUER_W - MSHR_W) {1'b0}}, mshr_free_idx};
  wire [PRB_ISSUER_W-1:0] wbb_issuer = WBB_BASE | {{(PRB_ISSUER_W - WBB_IDX_W) {1'b0}}, ev_free_idx};
  wire [PRB_ISSUER_W-1:0] cpl_issuer = MSHR_BASE | {{(PRB_ISSUER_W - MSHR_W) {1'b0}}, mshr_t4};

  assign tp_mshr_alloc_core_t4 = core_t4;
  assign tp_mshr_alloc_txn_t4 = txn_t4;
  assign tp_mshr_alloc_opcode_t4 = opcode_t4;
  assign tp_mshr_alloc_slot_t4 = slot_t4;
  assign tp_mshr_alloc_part_t4 = part_t4;
  assign tp_mshr_alloc_addr_t4 = addr_t4;
  assign tp_mshr_alloc_victim_idx_t4 = ev_free_idx;
  assign tp_mshr_alloc_data_t4 = req_data_t4;
  assign tp_mshr_alloc_mask_t4 = req_mask_t4;
  assign tp_mshr_alloc_poison_t4 = req_poison_t4;
  assign tp_mshr_merge_idx_t4 = mshr_idx;
  assign tp_mshr_snoop_inv_idx_t4 = mshr_idx;
  assign tp_mshr_cpl_idx_t4 = mshr_t4;
  // Count a demand lookup at its first pass only, as a hit when it needs no fabric read
  assign bk_evt_valid = valid_t4 && (kind_t4 == OPK_REQ) && !replay_t4 &&
      (is_read || is_write_partial);
  assign bk_evt_hit = hit_t4 && ((opcode_t4 == OP_RD_SHARED) || hit_owned);
  assign bk_evt_miss = !bk_evt_hit;

  // A rebuilt entry does not count as proof that the requester still holds its copy
  assign tp_mshr_cpl_present_t4 = ((cpl_pres & sh_core_bit) != 0) && !cpl_unknown;
  assign tp_wbb_alloc_idx_t4 = ev_free_idx;
  assign tp_probe_addr_t4 = (tp_wbb_alloc_t4) ? tp_wbb_alloc_addr_t4 : addr_t4;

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
  wire mnt_wbb_mnt_t4;
  wire is_maint_t4 = valid_t4 && (kind_t4 == OPK_MAINT);

  assign tp_dop_scrub_t4 = is_maint_t4 && mnt_dop_scrub_t4;
  assign tp_wbb_alloc_mnt_t4 = is_maint_t4 && mnt_wbb_mnt_t4;

  lt_tp_mnt #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .BANK_ID(BANK_ID)
  ) u_mnt (
      .mnt_valid_t4(valid_t4 && kind_t4 == OPK_MAINT),
      .mnt_sub_t4(mnt_sub_t4),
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
      .cam_wbb_t4(cam_wbb_t4),
      .mshr_state(mshr_state),
      .ev_free_any(ev_free_any),
      .ev_free_idx(ev_free_idx),
      .ev_probing(ev_probing),
      .ev_dirty(ev_dirty),
      .dat_free(dat_free),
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
      .mnt_probe_t4(mnt_probe_t4),
      .mnt_probe_issuer_t4(mnt_probe_issuer_t4),
      .mnt_probe_cores_t4(mnt_probe_cores_t4),
      .mnt_probe_type_t4(mnt_probe_type_t4),
      .mnt_dop_valid_t4(mnt_dop_valid_t4),
      .mnt_dop_kind_t4(mnt_dop_kind_t4),
      .mnt_dop_way_t4(mnt_dop_way_t4),
      .mnt_dop_idx_t4(mnt_dop_idx_t4),
      .mnt_dop_dirty_t4(mnt_dop_dirty_t4),
      .ev_clean(ev_clean),
      .ev_clean_addr(ev_clean_addr),
      .ev_clean_way(ev_clean_way),
      .ev_ipass_kind(ev_ipass_kind),
      .ev_ipass_idx(ev_ipass_idx),
      .ev_ipass_addr(ev_ipass_addr),
      .ev_pass_data_t4(ev_pass_data_t4),
      .ev_pass_poison_t4(ev_pass_poison_t4),
      .mnt_wbb_way_t4(tp_wbb_alloc_way_t4),
      .mnt_wbb_mnt_t4(mnt_wbb_mnt_t4),
      .mnt_dop_scrub_t4(mnt_dop_scrub_t4),
      .mnt_dop_data_t4(mnt_dop_data_t4),
      .mnt_dop_mask_t4(mnt_dop_mask_t4),
      .mnt_dop_poison_t4(mnt_dop_poison_t4),
      .mnt_ipass_done_t4(tp_ipass_done_t4),
      .mnt_wbb_merged_t4(tp_wbb_merged_t4),
      .mnt_wbb_finish_t4(tp_wbb_finish_t4),
      .mnt_wbb_pass_idx_t4(tp_wbb_pass_idx_t4),
      .bk_mnt_res_valid(bk_mnt_res_valid),
      .bk_mnt_res_code(bk_mnt_res_code)
  );

  reg [NUM_CORES-1:0] new_pres;
  reg new_excl;
  reg grant_e;
  reg upgrade_dataless;
  reg l1_dirty;
  reg l2_dirty;

  // Set every command to idle
  task clear_outputs;
    begin
      tag_wr_t4 = fix_t4;
      tag_wr_row_t4 = tag_row_t4;
      tp_dir_wr_t4 = fix_t4;
      tp_dir_wr_row_t4 = dir_row_t4;
      rb_upd_valid_t4 = 1'b0;
      rb_upd_state_t4 = RB_FREE;
      rsp_release_valid_t4 = 1'b0;
      tp_mshr_alloc_t4 = 1'b0;
      tp_mshr_alloc_idx_t4 = mshr_free_idx;
      tp_mshr_alloc_kind_t4 = MSHR_MISS;
      tp_mshr_alloc_fetch_t4 = 1'b0;
      tp_mshr_alloc_fop_t4 = FOP_READ_SHARED;
      tp_mshr_alloc_way_t4 = victim_way_t4;
      tp_mshr_alloc_victim_valid_t4 = 1'b0;
      tp_mshr_alloc_probe_cores_t4 = {NUM_CORES{1'b0}};
      tp_mshr_alloc_probe_type_t4 = PRB_INVALIDATE;
      tp_mshr_alloc_pre_state_t4 = ST_I;
      tp_mshr_alloc_grant_t4 = GRANT_S;
      tp_mshr_merge_t4 = 1'b0;
      tp_mshr_snoop_inv_t4 = 1'b0;
      tp_mshr_cpl_t4 = 1'b0;
      tp_park_t4 = 1'b0;
      tp_park_wake_t4 = WAKE_NOW;
      tp_park_idx_t4 = {IDX_W{1'b0}};
      tp_dop_valid_t4 = 1'b0;
      tp_dop_kind_t4 = DOP_ACK;
      tp_dop_way_t4 = hit_way_t4;
      tp_dop_core_t4 = core_t4;
      tp_dop_txn_t4 = txn_t4;
      tp_dop_grant_t4 = GRANT_S;
      tp_dop_respond_t4 = 1'b0;
      tp_dop_upgrade_t4 = 1'b0;
      tp_dop_ack_t4 = 1'b0;
      tp_dop_dirty_t4 = 1'b0;
      tp_dop_idx_t4 = {IDX_W{1'b0}};
      tp_dop_data_t4 = req_data_t4;
      tp_dop_mask_t4 = req_mask_t4;
      tp_dop_poison_t4 = req_poison_t4;
      tp_dop_acks_t4 = {ACK_LIST_W{1'b0}};
      tp_wbb_alloc_t4 = 1'b0;
      tp_wbb_alloc_addr_t4 = line_of_way(victim_tag, addr_t4);
      tp_wbb_alloc_dirty_t4 = 1'b0;
      tp_wbb_alloc_drop_t4 = 1'b0;
      tp_wbb_alloc_probe_cores_t4 = {NUM_CORES{1'b0}};
      tp_wbb_alloc_kind_t4 = WBB_VICTIM;
      tp_wbb_snoop_t4 = 1'b0;
      tp_wbb_snoop_idx_t4 = wbb_idx;
      tp_probe_t4 = 1'b0;
      tp_probe_issuer_t4 = {PRB_ISSUER_W{1'b0}};
      tp_probe_cores_t4 = {NUM_CORES{1'b0}};
      tp_probe_type_t4 = PRB_INVALIDATE;
      tp_plru_touch_t4 = 1'b0;
      tp_plru_way_t4 = hit_way_t4;
      snp_probing_t4 = 1'b0;
      snp_done_t4 = 1'b0;
      bk_snp_result_valid = 1'b0;
      bk_snp_result_code = SNP_RES_DONE;
      bk_snp_result_state = FSRSP_STATE_I;
      bk_snp_result_data = 1'b0;
    end
  endtask

  // Park the request in its own slot
  task park;
    input [WAKE_W-1:0] wake;
    input [IDX_W-1:0] wake_idx;
    begin
      tp_park_t4 = 1'b1;
      tp_park_wake_t4 = wake;
      tp_park_idx_t4 = wake_idx;
      rb_upd_valid_t4 = 1'b1;
      rb_upd_state_t4 = RB_PARKED;
      rsp_release_valid_t4 = rsp_t4;
    end
  endtask

  // Replace the tag and directory entry of one way
  task write_way_entry;
    input [WAY_W-1:0] way;
    input [TAG_ENTRY_W-1:0] tag_entry;
    input [NUM_CORES-1:0] presence;
    input exclusive;
    begin
      tag_wr_t4 = 1'b1;
      tp_dir_wr_t4 = 1'b1;
      tag_wr_row_t4[way*TAG_ENTRY_W+:TAG_ENTRY_W] = tag_entry;
      tp_dir_wr_row_t4[way*DIR_ENTRY_W+:DIR_ENTRY_W] = make_dir(presence, exclusive, tag_entry);
    end
  endtask

  // Hand the request to a new MSHR
  task alloc_mshr;
    input [MSHR_KIND_W-1:0] kind;
    input [WAY_W-1:0] way;
    input [NUM_CORES-1:0] probe_cores;
    begin
      tp_mshr_alloc_t4 = 1'b1;
      tp_mshr_alloc_kind_t4 = kind;
      tp_mshr_alloc_way_t4 = way;
      tp_mshr_alloc_fetch_t4 = (kind != MSHR_HIT_PROBE);
      tp_mshr_alloc_fop_t4 = (opcode_t4 == OP_RD_SHARED) ? FOP_READ_SHARED : FOP_READ_UNIQUE;
      tp_mshr_alloc_probe_cores_t4 = probe_cores;
      tp_mshr_alloc_probe_type_t4 = (opcode_t4 == OP_RD_SHARED) ? PRB_DOWNGRADE : PRB_INVALIDATE;
      tp_mshr_alloc_grant_t4 = (opcode_t4 == OP_RD_SHARED) ? GRANT_S : GRANT_E;
      // An upgrade probes the other holders itself once its fill is in.
      if (probe_cores != 0 && kind != MSHR_UPGRADE) begin
        tp_probe_t4 = 1'b1;
        tp_probe_issuer_t4 = mshr_issuer;
        tp_probe_cores_t4 = probe_cores;
        tp_probe_type_t4 = tp_mshr_alloc_probe_type_t4;
      end
      rb_upd_valid_t4 = 1'b1;
      rb_upd_state_t4 = RB_FREE;
      rsp_release_valid_t4 = rsp_t4;
    end
  endtask

  // Queue one data-pipe operation
  task data_op;
    input [DOP_W-1:0] kind;
    input [WAY_W-1:0] way;
    begin
      tp_dop_valid_t4 = 1'b1;
      tp_dop_kind_t4  = kind;
      tp_dop_way_t4   = way;
    end
  endtask

  // Answer the requester from the line and keep the slot until the data pipe is done
  task respond_hit;
    input grant;
    begin
      data_op(DOP_RD_HIT, hit_way_t4);
      tp_dop_respond_t4 = 1'b1;
      tp_dop_grant_t4 = grant;
      tp_dop_dirty_t4 = (hit_state == ST_M);
      rb_upd_valid_t4 = 1'b1;
      rb_upd_state_t4 = RB_DATA;
      tp_plru_touch_t4 = 1'b1;
      tp_plru_way_t4 = hit_way_t4;
    end
  endtask

  // Acknowledge without data
  task ack_only;
    begin
      data_op(DOP_ACK, hit_way_t4);
      tp_dop_ack_t4 = 1'b1;
      rb_upd_valid_t4 = 1'b1;
      rb_upd_state_t4 = RB_DATA;
      rsp_release_valid_t4 = rsp_t4;
    end
  endtask

  // Core request
  task decide_request;
    begin
      if (wbb_hit) begin
        if (ev_release_pulse[wbb_idx]) park(WAKE_NOW, {IDX_W{1'b0}});
        else park(WAKE_WBB, {{(IDX_W - WBB_IDX_W) {1'b0}}, wbb_idx});
      end else if (mshr_hit) begin
        if (is_write_partial && mshr_merge_ok[mshr_idx]) begin
          tp_mshr_merge_t4 = 1'b1;
          rb_upd_valid_t4  = 1'b1;
          rb_upd_state_t4  = RB_FREE;
        end else begin
          park(WAKE_MSHR, {{(IDX_W - MSHR_W) {1'b0}}, mshr_idx});
        end
      end else if (parked_t4 && !replay_t4) begin
        park(WAKE_LINE, {IDX_W{1'b0}});
      end else if (hit_t4) begin
        decide_hit;
      end else begin
        decide_miss;
      end
    end
  endtask

  // Request that hits the tag array
  task decide_hit;
    begin
      case (opcode_t4)
        OP_RD_SHARED: begin
          if (hit_excl && others != 0) begin
            if (!mshr_free_any) begin
              park(WAKE_ANY_MSHR, {IDX_W{1'b0}});
            end else begin
              alloc_mshr(MSHR_HIT_PROBE, hit_way_t4, others);
              tp_mshr_alloc_pre_state_t4 = hit_state;
              tp_mshr_alloc_grant_t4 = hit_owned ? GRANT_E : GRANT_S;
              data_op(DOP_RD_MSHR, hit_way_t4);
              tp_dop_idx_t4   = {{(IDX_W - MSHR_W) {1'b0}}, mshr_free_idx};
              tp_dop_dirty_t4 = (hit_state == ST_M);
            end
          end else begin
            grant_e = (others == 0) && hit_owned;
            respond_hit(grant_e ? GRANT_E : GRANT_S);
            write_way_entry(hit_way_t4, hit_tag, grant_e ? core_bit : (hit_pres | core_bit),
                            grant_e);
          end
        end
        OP_RD_UNIQUE, OP_UPGRADE, OP_WRITE_PARTIAL: begin
          if (!hit_owned || others != 0) begin
            if (!mshr_free_any) begin
              park(WAKE_ANY_MSHR, {IDX_W{1'b0}});
            end else if (!hit_owned) begin
              alloc_mshr(MSHR_UPGRADE, hit_way_t4, others);
              tp_mshr_alloc_pre_state_t4  = hit_state;
              tp_mshr_alloc_probe_type_t4 = PRB_INVALIDATE;
            end else begin
              alloc_mshr(MSHR_HIT_PROBE, hit_way_t4, others);
              tp_mshr_alloc_pre_state_t4 = hit_state;
              data_op(DOP_RD_MSHR, hit_way_t4);
              tp_dop_idx_t4   = {{(IDX_W - MSHR_W) {1'b0}}, mshr_free_idx};
              tp_dop_dirty_t4 = (hit_state == ST_M);
            end

            // An entry rebuilt after a DBE cannot vouch for the requester's copy, so drop its
            // presence bit and let the completion answer the UPGRADE with data.
            if (mshr_free_any && hit_unknown) begin
              write_way_entry(hit_way_t4, hit_tag, others, 1'b1);
            end
          end else if (is_write_partial) begin
            data_op(DOP_RMW, hit_way_t4);
            tp_dop_ack_t4 = 1'b1;
            tp_dop_dirty_t4 = (hit_state == ST_M);
            rb_upd_valid_t4 = 1'b1;
            rb_upd_state_t4 = RB_DATA;
            tp_plru_touch_t4 = 1'b1;
            write_way_entry(hit_way_t4, make_tag(addr_t4, ST_M, hit_tag[TAG_PART_LSB+:PART_W]),
                            {NUM_CORES{1'b0}}, 1'b0);
          end else begin
            upgrade_dataless = (opcode_t4 == OP_UPGRADE) && ((hit_pres & core_bit) != 0);
            respond_hit(GRANT_E);
            if (upgrade_dataless) begin
              tp_dop_kind_t4 = DOP_UPG_GRANT;
              tp_dop_respond_t4 = 1'b0;
              tp_dop_upgrade_t4 = 1'b1;
            end
            write_way_entry(hit_way_t4, hit_tag, core_bit, 1'b1);
          end
        end
        OP_WRITE_BACK: begin
          if ((hit_excl && hit_pres == core_bit) || (hit_unknown && (hit_pres & core_bit) != 0))
          begin
            data_op(DOP_WR_LINE, hit_way_t4);
            tp_dop_ack_t4   = 1'b1;
            tp_dop_mask_t4  = {(LINE_W / 8) {1'b1}};
            rb_upd_valid_t4 = 1'b1;
            rb_upd_state_t4 = RB_DATA;
            write_way_entry(hit_way_t4, make_tag(addr_t4, ST_M, hit_tag[TAG_PART_LSB+:PART_W]),
                            others, hit_unknown && (others != 0));
          end else begin
            ack_only;
            write_way_entry(hit_way_t4, hit_tag, others, hit_excl && (others != 0));
          end
        end
        default: begin
          ack_only;
          write_way_entry(hit_way_t4, hit_tag, others, hit_excl && (others != 0));
        end
      endcase
    end
  endtask

  // Request that misses the tag array
  task decide_miss;
    begin
      if (!is_read && !is_write_partial) begin
        ack_only;
      end else if (!mshr_free_any) begin
        park(WAKE_ANY_MSHR, {IDX_W{1'b0}});
      end else if (!victim_ok_t4) begin
        park(WAKE_WAY, {IDX_W{1'b0}});
      end else if (victim_needs_wbb && !ev_free_any) begin
        park(WAKE_WAY, {IDX_W{1'b0}});
      end else begin
        alloc_mshr(MSHR_MISS, victim_way_t4, {NUM_CORES{1'b0}});
        tp_mshr_alloc_victim_valid_t4 = victim_needs_wbb;
        write_way_entry(victim_way_t4, {TAG_ENTRY_W{1'b0}}, {NUM_CORES{1'b0}}, 1'b0);
        if (victim_needs_wbb) begin
          tp_wbb_alloc_t4 = 1'b1;
          tp_wbb_alloc_dirty_t4 = (victim_state == ST_M);
          tp_wbb_alloc_probe_cores_t4 = victim_pres;
          data_op(DOP_RD_VICTIM, victim_way_t4);
          tp_dop_idx_t4   = {{(IDX_W - WBB_IDX_W) {1'b0}}, ev_free_idx};
          tp_dop_dirty_t4 = (victim_state == ST_M);
          if (victim_pres != 0) begin
            tp_probe_t4 = 1'b1;
            tp_probe_issuer_t4 = wbb_issuer;
            tp_probe_cores_t4 = victim_pres;
            tp_probe_type_t4 = PRB_INVALIDATE;
          end
        end
      end
    end
  endtask

  // MSHR completion pass
  task decide_completion;
    begin
      tp_mshr_cpl_t4 = 1'b1;
      rsp_release_valid_t4 = rsp_t4 && !mshr_cpl_respond;
      tp_plru_touch_t4 = 1'b1;
      tp_plru_way_t4 = sh_way_t4;
      upgrade_dataless = mshr_cpl_nodata || ((sh_kind_t4 == MSHR_HIT_PROBE) &&
                                             (sh_opcode_t4 == OP_UPGRADE) &&
                                             tp_mshr_cpl_present_t4);
      case (sh_opcode_t4)
        OP_RD_SHARED: begin
          if (mshr_cpl_grant == GRANT_E) begin
            new_pres = sh_core_bit;
            new_excl = 1'b1;
          end else if (sh_kind_t4 == MSHR_MISS) begin
            new_pres = sh_core_bit;
            new_excl = 1'b0;
          end else begin
            new_pres = (cpl_pres & ~(sh_probed_t4 & gone_cores(cpl_issuer, dir_prior_state))) |
                sh_core_bit;
            new_excl = 1'b0;
          end
        end
        OP_WRITE_PARTIAL: begin
          new_pres = {NUM_CORES{1'b0}};
          new_excl = 1'b0;
        end
        default: begin
          new_pres = sh_core_bit;
          new_excl = 1'b1;
        end
      endcase
      write_way_entry(sh_way_t4, make_tag(addr_t4, mshr_cpl_state, sh_part_t4), new_pres, new_excl);
      data_op(DOP_WR_LINE, sh_way_t4);
      tp_dop_core_t4 = sh_core_t4;
      tp_dop_txn_t4 = sh_txn_t4;
      tp_dop_grant_t4 = mshr_cpl_grant;
      tp_dop_respond_t4 = mshr_cpl_respond && !upgrade_dataless;
      tp_dop_upgrade_t4 = mshr_cpl_respond && upgrade_dataless;
      tp_dop_data_t4 = mshr_cpl_data;
      tp_dop_mask_t4 = {(LINE_W / 8) {1'b1}};
      tp_dop_poison_t4 = mshr_cpl_poison;
      tp_dop_acks_t4 = mshr_cpl_acks;
      tp_dop_idx_t4 = {{(IDX_W - MSHR_W) {1'b0}}, mshr_t4};
      tp_dop_dirty_t4 = (mshr_cpl_state == ST_M);
    end
  endtask

  // Clean-line recovery pass
  task decide_recovery;
    begin
      if (!hit_t4) begin
        park(WAKE_NOW, {IDX_W{1'b0}});
      end else if (hit_pres == 0) begin
        write_way_entry(hit_way_t4, {TAG_ENTRY_W{1'b0}}, {NUM_CORES{1'b0}}, 1'b0);
        park(WAKE_NOW, {IDX_W{1'b0}});
      end else if (!ev_free_any) begin
        rb_upd_valid_t4 = 1'b1;
        rb_upd_state_t4 = RB_RECOVER;
      end else begin
        write_way_entry(hit_way_t4, {TAG_ENTRY_W{1'b0}}, {NUM_CORES{1'b0}}, 1'b0);
        tp_wbb_alloc_t4 = 1'b1;
        tp_wbb_alloc_addr_t4 = addr_t4;
        tp_wbb_alloc_drop_t4 = 1'b1;
        tp_wbb_alloc_kind_t4 = WBB_RECOVER;
        tp_wbb_alloc_probe_cores_t4 = hit_pres;
        tp_probe_t4 = 1'b1;
        tp_probe_issuer_t4 = wbb_issuer;
        tp_probe_cores_t4 = hit_pres;
        tp_probe_type_t4 = PRB_INVALIDATE;
        park(WAKE_WBB, {{(IDX_W - WBB_IDX_W) {1'b0}}, ev_free_idx});
      end
    end
  endtask

  // Answer a snoop from the tag array once no L1 needs a probe
  task snoop_answer;
    begin
      l1_dirty = (kind_t4 == OPK_SNP_CPL) && snp_l1_dirty_t4;
      l2_dirty = hit_t4 && (hit_state == ST_M);
      bk_snp_result_valid = 1'b1;
      bk_snp_result_code = SNP_RES_DONE;
      bk_snp_result_data = l1_dirty || l2_dirty;
      if (snp_type_t4 == SNP_INV) begin
        bk_snp_result_state = FSRSP_STATE_I;
        if (hit_t4) write_way_entry(hit_way_t4, {TAG_ENTRY_W{1'b0}}, {NUM_CORES{1'b0}}, 1'b0);
        if (l2_dirty && !l1_dirty) begin
          data_op(DOP_RD_SNOOP, hit_way_t4);
          tp_dop_idx_t4 = {{(IDX_W - SNP_ENTRY_W) {1'b0}}, snp_entry_t4};
        end
      end else begin
        bk_snp_result_state = hit_t4 ? FSRSP_STATE_S : FSRSP_STATE_I;
        if (hit_t4) begin
          new_pres = (kind_t4 == OPK_SNP_CPL) ?
              (hit_pres & ~gone_cores(snoop_issuer, dir_prior_state)) : hit_pres;
          write_way_entry(hit_way_t4, make_tag(addr_t4, ST_S, hit_tag[TAG_PART_LSB+:PART_W]),
                          new_pres, 1'b0);
        end
        if (l1_dirty && hit_t4) begin
          data_op(DOP_WR_LINE, hit_way_t4);
          tp_dop_data_t4 = snp_data_t4;
          tp_dop_mask_t4 = {(LINE_W / 8) {1'b1}};
          tp_dop_poison_t4 = snp_poison_t4;
          tp_dop_idx_t4 = {{(IDX_W - SNP_ENTRY_W) {1'b0}}, snp_entry_t4};
        end else if (l2_dirty) begin
          data_op(DOP_RD_SNOOP, hit_way_t4);
          tp_dop_idx_t4 = {{(IDX_W - SNP_ENTRY_W) {1'b0}}, snp_entry_t4};
        end
      end
    end
  endtask

  // Snoop lookup
  task decide_snoop;
    begin
      if (kind_t4 == OPK_SNP_CPL) begin
        snp_done_t4 = 1'b1;
        snoop_answer;
      end else if (wbb_hit) begin
        bk_snp_result_valid = 1'b1;
        if (ev_probing[wbb_idx]) begin
          bk_snp_result_code = SNP_RES_RETRY;
        end else begin
          bk_snp_result_code = SNP_RES_DONE;
          bk_snp_result_state = FSRSP_STATE_I;
          bk_snp_result_data = ev_dirty[wbb_idx];
          tp_wbb_snoop_t4 = ev_dirty[wbb_idx];
        end
      end else if (mshr_hit) begin
        bk_snp_result_valid = 1'b1;
        if (mshr_hit_state == MSHR_UPGRADE_WAIT) begin
          if (!hit_t4 || snp_type_t4 == SNP_SHARED) begin
            bk_snp_result_code = SNP_RES_DONE;
            bk_snp_result_state = (hit_t4 && snp_type_t4 == SNP_SHARED) ? FSRSP_STATE_S :
                FSRSP_STATE_I;
          end else begin
            tp_mshr_snoop_inv_t4 = 1'b1;
            write_way_entry(hit_way_t4, {TAG_ENTRY_W{1'b0}}, {NUM_CORES{1'b0}}, 1'b0);
            if (hit_pres != 0) begin
              bk_snp_result_code = SNP_RES_PROBING;
              snp_probing_t4 = 1'b1;
              tp_probe_t4 = 1'b1;
              tp_probe_issuer_t4 = snoop_issuer;
              tp_probe_cores_t4 = hit_pres;
              tp_probe_type_t4 = PRB_INVALIDATE;
            end else begin
              bk_snp_result_code  = SNP_RES_DONE;
              bk_snp_result_state = FSRSP_STATE_I;
            end
          end
        end else if (mshr_hit_state == MSHR_WAIT_FABRIC) begin
          bk_snp_result_code  = SNP_RES_DONE;
          bk_snp_result_state = FSRSP_STATE_I;
        end else begin
          bk_snp_result_code = SNP_RES_RETRY;
        end
      end else if (hit_t4 && ((snp_type_t4 == SNP_INV && hit_pres != 0) ||
                              (snp_type_t4 == SNP_SHARED && hit_excl && hit_pres != 0))) begin
        bk_snp_result_valid = 1'b1;
        bk_snp_result_code = SNP_RES_PROBING;
        snp_probing_t4 = 1'b1;
        tp_probe_t4 = 1'b1;
        tp_probe_issuer_t4 = snoop_issuer;
        tp_probe_cores_t4 = hit_pres;
        tp_probe_type_t4 = (snp_type_t4 == SNP_INV) ? PRB_INVALIDATE : PRB_DOWNGRADE;
      end else begin
        snoop_answer;
      end
    end
  endtask

  // Take the maintenance decision, on top of the shared correction write-back
  task decide_maint;
    begin
      tag_wr_t4 = fix_t4 || mnt_tag_wr_t4;
      tag_wr_row_t4 = mnt_tag_row_t4;
      tp_dir_wr_t4 = fix_t4 || mnt_dir_wr_t4;
      tp_dir_wr_row_t4 = mnt_dir_row_t4;
      tp_wbb_alloc_t4 = mnt_wbb_alloc_t4;
      tp_wbb_alloc_addr_t4 = mnt_wbb_addr_t4;
      tp_wbb_alloc_dirty_t4 = mnt_wbb_dirty_t4;
      tp_wbb_alloc_drop_t4 = mnt_wbb_drop_t4;
      tp_wbb_alloc_probe_cores_t4 = mnt_wbb_probe_cores_t4;
      tp_wbb_alloc_kind_t4 = mnt_wbb_kind_t4;
      tp_probe_t4 = mnt_probe_t4;
      tp_probe_issuer_t4 = mnt_probe_issuer_t4;
      tp_probe_cores_t4 = mnt_probe_cores_t4;
      tp_probe_type_t4 = mnt_probe_type_t4;
      tp_dop_valid_t4 = mnt_dop_valid_t4;
      tp_dop_kind_t4 = mnt_dop_kind_t4;
      tp_dop_way_t4 = mnt_dop_way_t4;
      tp_dop_idx_t4 = mnt_dop_idx_t4;
      tp_dop_dirty_t4 = mnt_dop_dirty_t4;
      tp_dop_data_t4 = mnt_dop_data_t4;
      tp_dop_mask_t4 = mnt_dop_mask_t4;
      tp_dop_poison_t4 = mnt_dop_poison_t4;
    end
  endtask

  // Decide
  // The tasks below read module signals, which an implicit sensitivity list does not see, so
  // the list is spelled out and must name every signal the tasks read.
  always @(valid_t4 or kind_t4 or mshr_t4 or addr_t4 or core_t4 or rsp_t4 or replay_t4 or snp_entry_t4 or snp_type_t4 or snp_l1_dirty_t4 or snp_data_t4 or snp_poison_t4 or opcode_t4 or txn_t4 or req_data_t4 or req_mask_t4 or req_poison_t4 or sh_kind_t4 or sh_core_t4 or sh_txn_t4 or sh_opcode_t4 or sh_part_t4 or sh_way_t4 or sh_probed_t4 or tag_row_t4 or dir_row_t4 or fix_t4 or hit_t4 or hit_way_t4 or victim_way_t4 or victim_ok_t4 or parked_t4 or mshr_merge_ok or mshr_free_any or mshr_free_idx or ev_free_any or ev_free_idx or ev_probing or ev_dirty or ev_release_pulse or dir_prior_state or mshr_cpl_data or mshr_cpl_poison or mshr_cpl_grant or mshr_cpl_respond or mshr_cpl_acks or mshr_cpl_state or mshr_cpl_nodata or core_bit or sh_core_bit or hit_tag or hit_state or hit_pres or hit_excl or others or hit_owned or hit_unknown or victim_tag or victim_state or victim_pres or victim_needs_wbb or cpl_pres or mshr_hit_state or is_write_partial or is_read or snoop_issuer or mshr_issuer or wbb_issuer or cpl_issuer or tp_mshr_cpl_present_t4 or mshr_hit or mshr_idx or wbb_hit or wbb_idx or mnt_tag_wr_t4 or mnt_tag_row_t4 or mnt_dir_wr_t4 or mnt_dir_row_t4 or mnt_wbb_alloc_t4 or mnt_wbb_addr_t4 or mnt_wbb_dirty_t4 or mnt_wbb_drop_t4 or mnt_wbb_probe_cores_t4 or mnt_wbb_kind_t4 or mnt_probe_t4 or mnt_probe_issuer_t4 or mnt_probe_cores_t4 or mnt_probe_type_t4 or mnt_dop_valid_t4 or mnt_dop_kind_t4 or mnt_dop_way_t4 or mnt_dop_idx_t4 or mnt_dop_dirty_t4 or mnt_dop_data_t4 or mnt_dop_mask_t4 or mnt_dop_poison_t4) begin
    new_pres = {NUM_CORES{1'b0}};
    new_excl = 1'b0;
    grant_e = 1'b0;
    upgrade_dataless = 1'b0;
    l1_dirty = 1'b0;
    l2_dirty = 1'b0;
    clear_outputs;
    if (valid_t4) begin
      case (kind_t4)
        OPK_REQ: decide_request;
        OPK_MSHR_CPL: decide_completion;
        OPK_RECOVER: decide_recovery;
        OPK_SNP_LOOKUP, OPK_SNP_CPL: decide_snoop;
        OPK_MAINT: decide_maint;
        default: ;
      endcase
    end
    if (!valid_t4) begin
      tag_wr_t4 = 1'b0;
      tp_dir_wr_t4 = 1'b0;
    end
  end

endmodule
