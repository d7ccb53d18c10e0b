// Tag and state pipeline

module lt_tagpipe (
    clk,
    rst_n,
    bk_req_valid,
    bk_req_core,
    bk_req_opcode,
    bk_req_txn,
    bk_req_addr,
    bk_req_part,
    bk_req_data,
    bk_req_mask,
    bk_req_poison,
    bk_credit_return,
    bk_slot_return,
    bk_snp_valid,
    bk_snp_ready,
    bk_snp_entry,
    bk_snp_kind,
    bk_snp_type,
    bk_snp_addr,
    bk_snp_l1_dirty,
    bk_snp_data,
    bk_snp_poison,
    bk_snp_result_valid,
    bk_snp_result_entry,
    bk_snp_result_code,
    bk_snp_result_state,
    bk_snp_result_data,
    bk_snp_wake,
    bk_eff_mask,
    bk_init_done,
    bk_evt_valid,
    bk_evt_part,
    bk_evt_hit,
    bk_evt_miss,
    bk_evt_core,
    bk_evt_addr,
    bk_evt_evict_valid,
    bk_evt_evict_owner,
    bk_evt_evict_part,
    bk_ifill_valid,
    bk_ifill_part,
    bk_ifill_addr,
    bk_ifill_evt_valid,
    bk_ifill_evt_outcome,
    bk_ifill_evt_part,
    bk_ifill_evt_src,
    bk_ifill_qdrop,
    bk_pfill_valid,
    bk_pfill_part,
    bk_pfill_addr,
    bk_pfill_qdrop,
    bk_pref_busy,
    csr_pref_enable,
    bk_pref_rpt_valid,
    bk_pref_rpt_pop,
    bk_pref_rpt_addr,
    bk_pref_rpt_part,
    bk_pref_hit_valid,
    bk_pref_hit_part,
    bk_pref_rdrop_valid,
    bk_pref_rdrop_part,
    bk_mnt_valid,
    bk_mnt_ready,
    bk_mnt_op,
    bk_mnt_by_addr,
    bk_mnt_addr,
    bk_mnt_set,
    bk_mnt_way,
    bk_mnt_part_en,
    bk_mnt_part,
    bk_mnt_res_valid,
    bk_mnt_res_code,
    bk_mnt_pending,
    bk_scrub_valid,
    bk_scrub_ready,
    bk_scrub_set,
    bk_scrub_way,
    bk_way_enable,
    tp_mnt_recover_valid,
    tp_mnt_recover_ready,
    tp_mnt_recover_set,
    tp_mnt_recover_way,
    tp_pass_hold,
    ev_clean,
    ev_clean_addr,
    ev_clean_way,
    ev_clean_wake,
    ev_ipass_kind,
    ev_ipass_idx,
    ev_ipass_addr,
    ev_pass_data_t4,
    ev_pass_poison_t4,
    ev_pass_rebuild_t4,
    ev_pass_merge_data_t4,
    mshr_cpl_refetched,
    tp_dop_scrub_t4,
    tp_wbb_alloc_way_t4,
    tp_wbb_alloc_mnt_t4,
    tp_wbb_alloc_rebuild_t4,
    tp_rec_push_t4,
    tp_rec_set_t4,
    tp_rec_ways_t4,
    tp_rec_pass_t4,
    tp_rec_way_t4,
    tp_rec_found_t4,
    tp_rec_alloc_t4,
    tp_rec_hold,
    tp_wbb_cancel_t4,
    tp_wbb_cancel_idx_t4,
    tp_ipass_done_t4,
    tp_wbb_merged_t4,
    tp_wbb_finish_t4,
    tp_wbb_pass_idx_t4,
    tp_err_valid_t4,
    tp_err_set_t4,
    tp_err_tag_sbe_t4,
    tp_err_tag_dbe_t4,
    tp_err_dir_sbe_t4,
    tp_err_dir_dbe_t4,
    tp_err_tag_syn_t4,
    tp_err_dir_syn_t4,
    tp_pay_err_valid_t5,
    tp_pay_err_set_t5,
    tp_pay_err_sbe_t5,
    tp_pay_err_dbe_t5,
    tp_pay_err_syn_t5,
    tp_pipe_count,
    tp_init_valid,
    tp_init_set,
    tp_rd_en_t1,
    tp_rd_set_t1,
    tp_cam_addr_t1,
    mshr_cam_hit_t1,
    ev_cam_hit_t1,
    dir_entry_t3,
    dir_sbe_t3,
    dir_dbe_t3,
    dir_syndrome_t3,
    dir_probe_done,
    dir_prior_state,
    tp_dir_wr_t4,
    tp_dir_wr_set_t4,
    tp_dir_wr_row_t4,
    tp_probe_t4,
    tp_probe_issuer_t4,
    tp_probe_cores_t4,
    tp_probe_type_t4,
    tp_probe_addr_t4,
    mshr_state,
    mshr_merge_ok,
    mshr_free_any,
    mshr_free_idx,
    mshr_fill_room,
    mshr_cpl_req,
    mshr_cpl_data,
    mshr_cpl_poison,
    mshr_cpl_grant,
    mshr_cpl_respond,
    mshr_cpl_acks,
    mshr_cpl_state,
    mshr_wake_valid,
    mshr_wake_slot,
    tp_wake_take,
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
    tp_mshr_merge_core_t4,
    tp_mshr_merge_txn_t4,
    tp_mshr_merge_data_t4,
    tp_mshr_merge_mask_t4,
    tp_mshr_merge_poison_t4,
    tp_mshr_snoop_inv_t4,
    tp_mshr_snoop_inv_idx_t4,
    tp_mshr_cpl_t0,
    tp_mshr_cpl_idx_t0,
    tp_mshr_cpl_t4,
    tp_mshr_cpl_idx_t4,
    tp_mshr_cpl_present_t4,
    mshr_cpl_nodata,
    tp_park_t4,
    tp_park_slot_t4,
    tp_park_addr_t4,
    tp_park_wake_t4,
    tp_park_mshr_t4,
    tp_park_wbb_t4,
    tp_replay_t4,
    tp_replay_slot_t4,
    tp_snp_done_t4,
    tp_rb_busy,
    dat_free,
    dat_busy_valid,
    dat_busy_set,
    dat_done_valid,
    dat_done_slot,
    dat_recover_valid,
    dat_recover_slot,
    tp_dop_valid_t4,
    tp_dop_kind_t4,
    tp_dop_set_t4,
    tp_dop_way_t4,
    tp_dop_slot_t4,
    tp_dop_core_t4,
    tp_dop_txn_t4,
    tp_dop_grant_t4,
    tp_dop_respond_t4,
    tp_dop_upgrade_t4,
    tp_dop_ack_t4,
    tp_dop_dirty_t4,
    tp_dop_addr_t4,
    tp_dop_idx_t4,
    tp_dop_data_t4,
    tp_dop_mask_t4,
    tp_dop_poison_t4,
    tp_dop_acks_t4,
    tp_valid_ways_t3,
    tp_locked_ways_t3,
    tp_alloc_mask_t3,
    ev_victim_way_t3,
    ev_victim_ok_t3,
    tp_plru_touch_t4,
    tp_plru_set_t4,
    tp_plru_way_t4,
    ev_free_any,
    ev_free_idx,
    ev_probing,
    ev_dirty,
    ev_release_pulse,
    ev_release_external,
    tp_wbb_alloc_t4,
    tp_wbb_alloc_idx_t4,
    tp_wbb_alloc_addr_t4,
    tp_wbb_alloc_dirty_t4,
    tp_wbb_alloc_drop_t4,
    tp_wbb_alloc_probe_cores_t4,
    tp_wbb_alloc_kind_t4,
    tp_wbb_snoop_t4,
    tp_wbb_snoop_idx_t4,
    tp_wbb_snoop_entry_t4,
    tp_wbb_snoop_type_t4
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;
  parameter BANK_ID = 0;
  parameter DAT_BUSY_N = 4;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the pipeline uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam M = MSHRS_PER_BANK;
  localparam IDX_W = FTXN_INDEX_W;
  localparam ACK_LIST_W = MERGE_MAX * (1 + CORE_W + TXN_W);
  localparam DAT_FREE_W = lt_index_bits(DQ_DEPTH + 1);
  localparam PIPE_STAGES = 5;
  localparam BUSY_N = PIPE_STAGES + DAT_BUSY_N;
  localparam ROW_W = NUM_WAYS * TAG_CODE_W;
  localparam [SET_W-1:0] LAST_SET = {SET_W{1'b1}};
  localparam FILL_ENTRIES = FILL_SOURCES * NUM_CORES;
  localparam FILL_ENTRY_W = lt_index_bits(FILL_ENTRIES);
  localparam PREF_ENTRY_BASE = FILL_SRC_PREF * NUM_CORES;
  localparam [FILL_ENTRY_W-1:0] PREF_ENTRY_FIRST = PREF_ENTRY_BASE[FILL_ENTRY_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire bk_req_valid;
  input wire [CORE_W-1:0] bk_req_core;
  input wire [REQ_OP_W-1:0] bk_req_opcode;
  input wire [TXN_W-1:0] bk_req_txn;
  input wire [LA_W-1:0] bk_req_addr;
  input wire [PART_W-1:0] bk_req_part;
  input wire [LINE_W-1:0] bk_req_data;
  input wire [LINE_W/8-1:0] bk_req_mask;
  input wire [LINE_WORDS-1:0] bk_req_poison;
  output wire [NUM_CORES*2-1:0] bk_credit_return;
  input wire [NUM_CORES-1:0] bk_slot_return;

  input wire bk_snp_valid;
  output wire bk_snp_ready;
  input wire [SNP_ENTRY_W-1:0] bk_snp_entry;
  input wire bk_snp_kind;
  input wire bk_snp_type;
  input wire [LA_W-1:0] bk_snp_addr;
  input wire bk_snp_l1_dirty;
  input wire [LINE_W-1:0] bk_snp_data;
  input wire [LINE_WORDS-1:0] bk_snp_poison;
  output wire bk_snp_result_valid;
  output wire [SNP_ENTRY_W-1:0] bk_snp_result_entry;
  output wire [SNP_RES_W-1:0] bk_snp_result_code;
  output wire bk_snp_result_state;
  output wire bk_snp_result_data;
  output wire bk_snp_wake;

  input wire [NUM_CORES*NUM_WAYS-1:0] bk_eff_mask;
  output wire bk_init_done;
  output wire bk_evt_valid;
  output wire [PART_W-1:0] bk_evt_part;
  output wire bk_evt_hit;
  output wire bk_evt_miss;
  output wire [CORE_W-1:0] bk_evt_core;
  output wire [LA_W-1:0] bk_evt_addr;
  output wire bk_evt_evict_valid;
  output wire [PART_W-1:0] bk_evt_evict_owner;
  output wire [PART_W-1:0] bk_evt_evict_part;
  input wire bk_ifill_valid;
  input wire [PART_W-1:0] bk_ifill_part;
  input wire [LA_W-1:0] bk_ifill_addr;
  output reg bk_ifill_evt_valid;
  output reg [FILL_OUT_W-1:0] bk_ifill_evt_outcome;
  output reg [PART_W-1:0] bk_ifill_evt_part;
  output reg bk_ifill_evt_src;
  output wire [NUM_CORES-1:0] bk_ifill_qdrop;
  input wire bk_pfill_valid;
  input wire [PART_W-1:0] bk_pfill_part;
  input wire [LA_W-1:0] bk_pfill_addr;
  output wire [NUM_CORES-1:0] bk_pfill_qdrop;
  output wire [NUM_CORES-1:0] bk_pref_busy;
  input wire [NUM_CORES-1:0] csr_pref_enable;
  output wire bk_pref_rpt_valid;
  input wire bk_pref_rpt_pop;
  output wire [LA_W-1:0] bk_pref_rpt_addr;
  output wire [PART_W-1:0] bk_pref_rpt_part;
  output wire bk_pref_hit_valid;
  output wire [PART_W-1:0] bk_pref_hit_part;
  output wire bk_pref_rdrop_valid;
  output wire [PART_W-1:0] bk_pref_rdrop_part;

  input wire bk_mnt_valid;
  output wire bk_mnt_ready;
  input wire [MNT_OP_W-1:0] bk_mnt_op;
  input wire bk_mnt_by_addr;
  input wire [LA_W-1:0] bk_mnt_addr;
  input wire [SET_W-1:0] bk_mnt_set;
  input wire [WAY_W-1:0] bk_mnt_way;
  input wire bk_mnt_part_en;
  input wire [PART_W-1:0] bk_mnt_part;
  output wire bk_mnt_res_valid;
  output wire [MNT_RES_W-1:0] bk_mnt_res_code;
  output wire bk_mnt_pending;
  input wire bk_scrub_valid;
  output wire bk_scrub_ready;
  input wire [SET_W-1:0] bk_scrub_set;
  input wire [WAY_W-1:0] bk_scrub_way;
  input wire [NUM_WAYS-1:0] bk_way_enable;
  input wire tp_mnt_recover_valid;
  output wire tp_mnt_recover_ready;
  input wire [SET_W-1:0] tp_mnt_recover_set;
  input wire [WAY_W-1:0] tp_mnt_recover_way;
  input wire tp_pass_hold;
  input wire [WBB_ENTRIES-1:0] ev_clean;
  input wire [WBB_ENTRIES*LA_W-1:0] ev_clean_addr;
  input wire [WBB_ENTRIES*WAY_W-1:0] ev_clean_way;
  input wire ev_clean_wake;
  input wire [IPASS_KIND_W-1:0] ev_ipass_kind;
  input wire [WBB_IDX_W-1:0] ev_ipass_idx;
  input wire [LA_W-1:0] ev_ipass_addr;
  input wire [LINE_W-1:0] ev_pass_data_t4;
  input wire [LINE_WORDS-1:0] ev_pass_poison_t4;
  input wire ev_pass_rebuild_t4;
  input wire ev_pass_merge_data_t4;
  input wire mshr_cpl_refetched;
  output wire tp_dop_scrub_t4;
  output wire [WAY_W-1:0] tp_wbb_alloc_way_t4;
  output wire tp_wbb_alloc_mnt_t4;
  output wire tp_wbb_alloc_rebuild_t4;
  output wire tp_rec_push_t4;
  output wire [SET_W-1:0] tp_rec_set_t4;
  output wire [NUM_WAYS-1:0] tp_rec_ways_t4;
  output wire tp_rec_pass_t4;
  output wire [WAY_W-1:0] tp_rec_way_t4;
  output wire [NUM_WAYS-1:0] tp_rec_found_t4;
  output wire tp_rec_alloc_t4;
  input wire tp_rec_hold;
  output wire tp_wbb_cancel_t4;
  output wire [WBB_IDX_W-1:0] tp_wbb_cancel_idx_t4;
  output wire tp_ipass_done_t4;
  output wire tp_wbb_merged_t4;
  output wire tp_wbb_finish_t4;
  output wire [WBB_IDX_W-1:0] tp_wbb_pass_idx_t4;

  output wire tp_err_valid_t4;
  output wire [SET_W-1:0] tp_err_set_t4;
  output wire [NUM_WAYS-1:0] tp_err_tag_sbe_t4;
  output wire [NUM_WAYS-1:0] tp_err_tag_dbe_t4;
  output wire [NUM_WAYS-1:0] tp_err_dir_sbe_t4;
  output wire [NUM_WAYS-1:0] tp_err_dir_dbe_t4;
  output wire [NUM_WAYS*TAG_ECC_W-1:0] tp_err_tag_syn_t4;
  output wire [NUM_WAYS*DIR_ECC_W-1:0] tp_err_dir_syn_t4;
  output wire tp_pay_err_valid_t5;
  output wire [SET_W-1:0] tp_pay_err_set_t5;
  output wire [LINE_WORDS-1:0] tp_pay_err_sbe_t5;
  output wire [LINE_WORDS-1:0] tp_pay_err_dbe_t5;
  output wire [LINE_WORDS*PAYLOAD_WORD_ECC_W-1:0] tp_pay_err_syn_t5;
  output wire [2:0] tp_pipe_count;

  output wire tp_init_valid;
  output wire [SET_W-1:0] tp_init_set;
  output wire tp_rd_en_t1;
  output wire [SET_W-1:0] tp_rd_set_t1;
  output wire [LA_W-1:0] tp_cam_addr_t1;
  input wire [M-1:0] mshr_cam_hit_t1;
  input wire [WBB_ENTRIES-1:0] ev_cam_hit_t1;

  input wire [NUM_WAYS*DIR_ENTRY_W-1:0] dir_entry_t3;
  input wire [NUM_WAYS-1:0] dir_sbe_t3;
  input wire [NUM_WAYS-1:0] dir_dbe_t3;
  input wire [NUM_WAYS*DIR_ECC_W-1:0] dir_syndrome_t3;
  input wire [ISSUERS-1:0] dir_probe_done;
  input wire [ISSUERS*NUM_CORES*STATE_W-1:0] dir_prior_state;
  output wire tp_dir_wr_t4;
  output wire [SET_W-1:0] tp_dir_wr_set_t4;
  output wire [NUM_WAYS*DIR_ENTRY_W-1:0] tp_dir_wr_row_t4;
  output wire tp_probe_t4;
  output wire [PRB_ISSUER_W-1:0] tp_probe_issuer_t4;
  output wire [NUM_CORES-1:0] tp_probe_cores_t4;
  output wire tp_probe_type_t4;
  output wire [LA_W-1:0] tp_probe_addr_t4;

  input wire [M*MSHR_ST_W-1:0] mshr_state;
  input wire [M-1:0] mshr_merge_ok;
  input wire mshr_free_any;
  input wire [MSHR_W-1:0] mshr_free_idx;
  input wire mshr_fill_room;
  input wire [M-1:0] mshr_cpl_req;
  input wire [LINE_W-1:0] mshr_cpl_data;
  input wire [LINE_WORDS-1:0] mshr_cpl_poison;
  input wire mshr_cpl_grant;
  input wire mshr_cpl_respond;
  input wire [ACK_LIST_W-1:0] mshr_cpl_acks;
  input wire [STATE_W-1:0] mshr_cpl_state;
  input wire mshr_wake_valid;
  input wire [SLOT_W-1:0] mshr_wake_slot;
  output wire tp_wake_take;

  output wire tp_mshr_alloc_t4;
  output wire [MSHR_W-1:0] tp_mshr_alloc_idx_t4;
  output wire [MSHR_KIND_W-1:0] tp_mshr_alloc_kind_t4;
  output wire tp_mshr_alloc_fetch_t4;
  output wire [FREQ_OP_W-1:0] tp_mshr_alloc_fop_t4;
  output wire [CORE_W-1:0] tp_mshr_alloc_core_t4;
  output wire [TXN_W-1:0] tp_mshr_alloc_txn_t4;
  output wire [REQ_OP_W-1:0] tp_mshr_alloc_opcode_t4;
  output wire [SLOT_W-1:0] tp_mshr_alloc_slot_t4;
  output wire [PART_W-1:0] tp_mshr_alloc_part_t4;
  output wire [LA_W-1:0] tp_mshr_alloc_addr_t4;
  output wire [WAY_W-1:0] tp_mshr_alloc_way_t4;
  output wire tp_mshr_alloc_victim_valid_t4;
  output wire [WBB_IDX_W-1:0] tp_mshr_alloc_victim_idx_t4;
  output wire [NUM_CORES-1:0] tp_mshr_alloc_probe_cores_t4;
  output wire tp_mshr_alloc_probe_type_t4;
  output wire [LINE_W-1:0] tp_mshr_alloc_data_t4;
  output wire [LINE_W/8-1:0] tp_mshr_alloc_mask_t4;
  output wire [LINE_WORDS-1:0] tp_mshr_alloc_poison_t4;
  output wire [STATE_W-1:0] tp_mshr_alloc_pre_state_t4;
  output wire tp_mshr_alloc_grant_t4;
  output wire tp_mshr_merge_t4;
  output wire [MSHR_W-1:0] tp_mshr_merge_idx_t4;
  output wire [CORE_W-1:0] tp_mshr_merge_core_t4;
  output wire [TXN_W-1:0] tp_mshr_merge_txn_t4;
  output wire [LINE_W-1:0] tp_mshr_merge_data_t4;
  output wire [LINE_W/8-1:0] tp_mshr_merge_mask_t4;
  output wire [LINE_WORDS-1:0] tp_mshr_merge_poison_t4;
  output wire tp_mshr_snoop_inv_t4;
  output wire [MSHR_W-1:0] tp_mshr_snoop_inv_idx_t4;
  output wire tp_mshr_cpl_t0;
  output wire [MSHR_W-1:0] tp_mshr_cpl_idx_t0;
  output wire tp_mshr_cpl_t4;
  output wire [MSHR_W-1:0] tp_mshr_cpl_idx_t4;
  output wire tp_mshr_cpl_present_t4;
  input wire mshr_cpl_nodata;
  output wire tp_park_t4;
  output wire [SLOT_W-1:0] tp_park_slot_t4;
  output wire [LA_W-1:0] tp_park_addr_t4;
  output wire [WAKE_W-1:0] tp_park_wake_t4;
  output wire [MSHR_W-1:0] tp_park_mshr_t4;
  output wire [WBB_IDX_W-1:0] tp_park_wbb_t4;
  output wire tp_replay_t4;
  output wire [SLOT_W-1:0] tp_replay_slot_t4;
  output wire tp_snp_done_t4;
  output reg [NUM_SLOTS-1:0] tp_rb_busy;

  input wire [DAT_FREE_W-1:0] dat_free;
  input wire [DAT_BUSY_N-1:0] dat_busy_valid;
  input wire [DAT_BUSY_N*SET_W-1:0] dat_busy_set;
  input wire dat_done_valid;
  input wire [SLOT_W-1:0] dat_done_slot;
  input wire dat_recover_valid;
  input wire [SLOT_W-1:0] dat_recover_slot;
  output wire tp_dop_valid_t4;
  output wire [DOP_W-1:0] tp_dop_kind_t4;
  output wire [SET_W-1:0] tp_dop_set_t4;
  output wire [WAY_W-1:0] tp_dop_way_t4;
  output wire [SLOT_W-1:0] tp_dop_slot_t4;
  output wire [CORE_W-1:0] tp_dop_core_t4;
  output wire [TXN_W-1:0] tp_dop_txn_t4;
  output wire tp_dop_grant_t4;
  output wire tp_dop_respond_t4;
  output wire tp_dop_upgrade_t4;
  output wire tp_dop_ack_t4;
  output wire tp_dop_dirty_t4;
  output wire [LA_W-1:0] tp_dop_addr_t4;
  output wire [IDX_W-1:0] tp_dop_idx_t4;
  output wire [LINE_W-1:0] tp_dop_data_t4;
  output wire [LINE_W/8-1:0] tp_dop_mask_t4;
  output wire [LINE_WORDS-1:0] tp_dop_poison_t4;
  output wire [ACK_LIST_W-1:0] tp_dop_acks_t4;

  output wire [NUM_WAYS-1:0] tp_valid_ways_t3;
  output wire [NUM_WAYS-1:0] tp_locked_ways_t3;
  output wire [NUM_WAYS-1:0] tp_alloc_mask_t3;
  input wire [WAY_W-1:0] ev_victim_way_t3;
  input wire ev_victim_ok_t3;
  output wire tp_plru_touch_t4;
  output wire [SET_W-1:0] tp_plru_set_t4;
  output wire [WAY_W-1:0] tp_plru_way_t4;
  input wire ev_free_any;
  input wire [WBB_IDX_W-1:0] ev_free_idx;
  input wire [WBB_ENTRIES-1:0] ev_probing;
  input wire [WBB_ENTRIES-1:0] ev_dirty;
  input wire [WBB_ENTRIES-1:0] ev_release_pulse;
  input wire [WBB_ENTRIES-1:0] ev_release_external;
  output wire tp_wbb_alloc_t4;
  output wire [WBB_IDX_W-1:0] tp_wbb_alloc_idx_t4;
  output wire [LA_W-1:0] tp_wbb_alloc_addr_t4;
  output wire tp_wbb_alloc_dirty_t4;
  output wire tp_wbb_alloc_drop_t4;
  output wire [NUM_CORES-1:0] tp_wbb_alloc_probe_cores_t4;
  output wire [WBB_KIND_W-1:0] tp_wbb_alloc_kind_t4;
  output wire tp_wbb_snoop_t4;
  output wire [WBB_IDX_W-1:0] tp_wbb_snoop_idx_t4;
  output wire [SNP_ENTRY_W-1:0] tp_wbb_snoop_entry_t4;
  output wire tp_wbb_snoop_type_t4;

  // Return the set of a line address
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the set bits of the address are read.
  function automatic [SET_W-1:0] set_of;
    input [LA_W-1:0] line_addr;
    begin
      set_of = line_addr[BANK_BITS+:SET_W];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Build a line address that holds only a set number
  function automatic [LA_W-1:0] set_addr;
    input [SET_W-1:0] set;
    begin
      set_addr = {LA_W{1'b0}};
      set_addr[BANK_BITS+:SET_W] = set;
    end
  endfunction

  // Return whether a pass kind came from the maintenance port
  function automatic mnt_user;
    input [MNT_SUB_W-1:0] sub;
    begin
      mnt_user = (sub == MNT_SUB_ADDR) || (sub == MNT_SUB_SET_WAY);
    end
  endfunction

  // Init sweep
  reg init_active_q;
  reg [SET_W-1:0] init_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_set_q <= {SET_W{1'b0}};
    end else if (init_active_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == LAST_SET) init_active_q <= 1'b0;
    end
  end

  assign tp_init_valid = init_active_q;
  assign tp_init_set   = init_set_q;
  assign bk_init_done  = !init_active_q;

  // Request buffer and T0 arbitration
  wire [NUM_SLOTS*RB_ST_W-1:0] rb_state;
  wire [NUM_SLOTS*LA_W-1:0] rb_addr;
  wire [NUM_SLOTS*REQ_OP_W-1:0] rb_opcode;
  wire [NUM_SLOTS*TXN_W-1:0] rb_txn;
  wire [NUM_SLOTS*PART_W-1:0] rb_part;
  wire [NUM_SLOTS*RB_SLOTS-1:0] rb_older;
  wire rb_sel_valid_t0;
  wire rb_upd_valid_t4;
  wire [RB_ST_W-1:0] rb_upd_state_t4;
  wire [LINE_W-1:0] req_data_t4;
  wire [LINE_W/8-1:0] req_mask_t4;
  wire [LINE_WORDS-1:0] req_poison_t4;
  wire pay_apply_t4;

  wire sel_valid_t0;
  wire [OPK_W-1:0] sel_kind_t0;
  wire [SLOT_W-1:0] sel_slot_t0;
  wire [MSHR_W-1:0] sel_mshr_t0;
  wire [LA_W-1:0] sel_addr_t0;
  wire sel_rsp_t0;
  wire [CORE_W-1:0] sel_core_t0;
  wire [FILL_ENTRY_W-1:0] sel_fill_entry_t0;
  wire [PART_W-1:0] sel_fill_part_t0;
  wire rsp_release_valid_t4;
  wire recover_release_valid;
  wire [CORE_W-1:0] recover_release_core;

  reg [M-1:0] sh_valid_q;
  reg [LA_W-1:0] sh_addr_q[0:M-1];
  reg [CORE_W-1:0] sh_core_q[0:M-1];
  reg [TXN_W-1:0] sh_txn_q[0:M-1];
  reg [REQ_OP_W-1:0] sh_opcode_q[0:M-1];
  reg [PART_W-1:0] sh_part_q[0:M-1];
  reg [WAY_W-1:0] sh_way_q[0:M-1];
  reg [MSHR_KIND_W-1:0] sh_kind_q[0:M-1];
  reg [NUM_CORES-1:0] sh_probed_q[0:M-1];
  reg [M-1:0] sh_respond_q;
  reg [M-1:0] sh_pref_q;
  wire [M*LA_W-1:0] sh_addr_flat;
  wire [M*CORE_W-1:0] sh_core_flat;

  reg [SNP_ENTRIES-1:0] snp_busy_q;
  reg [LA_W-1:0] snp_busy_addr_q[0:SNP_ENTRIES-1];
  reg [WAY_W-1:0] snp_busy_way_q[0:SNP_ENTRIES-1];
  wire [SNP_ENTRIES*LA_W-1:0] snp_busy_line;

  wire [BUSY_N-1:0] busy_valid;
  wire [BUSY_N*SET_W-1:0] busy_set;
  wire [2:0] pipe_count;

  // Stage registers
  reg valid_t1, valid_t2, valid_t3, valid_t4, valid_t5;
  reg [OPK_W-1:0] kind_t1, kind_t2, kind_t3, kind_t4;
  reg [SLOT_W-1:0] slot_t1, slot_t2, slot_t3, slot_t4;
  reg [MSHR_W-1:0] mshr_t1, mshr_t2, mshr_t3, mshr_t4;
  reg [LA_W-1:0] addr_t1, addr_t2, addr_t3, addr_t4, addr_t5;
  reg [CORE_W-1:0] core_t1, core_t2, core_t3, core_t4;
  reg [PART_W-1:0] part_t1, part_t2, part_t3, part_t4;
  reg pref_t1, pref_t2, pref_t3, pref_t4;
  reg rsp_t1, rsp_t2, rsp_t3, rsp_t4;
  reg replay_t1, replay_t2, replay_t3, replay_t4;
  reg [SNP_ENTRY_W-1:0] snp_entry_t1, snp_entry_t2, snp_entry_t3, snp_entry_t4;
  reg snp_type_t1, snp_type_t2, snp_type_t3, snp_type_t4;
  reg snp_l1_dirty_t1, snp_l1_dirty_t2, snp_l1_dirty_t3, snp_l1_dirty_t4;
  reg [LINE_W-1:0] snp_data_t1, snp_data_t2, snp_data_t3, snp_data_t4;
  reg [LINE_WORDS-1:0] snp_poison_t1, snp_poison_t2, snp_poison_t3, snp_poison_t4;
  reg [MNT_SUB_W-1:0] mnt_sub_t1, mnt_sub_t2, mnt_sub_t3, mnt_sub_t4;
  reg [MNT_OP_W-1:0] mnt_op_t1, mnt_op_t2, mnt_op_t3, mnt_op_t4;
  reg [WAY_W-1:0] mnt_way_t1, mnt_way_t2, mnt_way_t3, mnt_way_t4;
  reg mnt_part_en_t1, mnt_part_en_t2, mnt_part_en_t3, mnt_part_en_t4;
  reg [PART_W-1:0] mnt_part_t1, mnt_part_t2, mnt_part_t3, mnt_part_t4;

  // Maintenance sources at T0, in rotation order
  localparam AUX_N = 3;
  localparam AUX_RECOVER = 0;
  localparam AUX_MAINT = 1;
  localparam AUX_SCRUB = 2;
  wire [AUX_N-1:0] aux_valid = {bk_scrub_valid, bk_mnt_valid, tp_mnt_recover_valid};
  wire [AUX_N*LA_W-1:0] aux_addr = {
    set_addr(bk_scrub_set),
    bk_mnt_by_addr ? bk_mnt_addr : set_addr(bk_mnt_set),
    set_addr(tp_mnt_recover_set)
  };
  wire [AUX_N-1:0] aux_ready;
  wire [AUX_N-1:0] sel_aux_t0;
  reg [MNT_SUB_W-1:0] sel_mnt_sub_t0;
  reg [MNT_OP_W-1:0] sel_mnt_op_t0;
  reg [WAY_W-1:0] sel_mnt_way_t0;
  reg sel_mnt_part_en_t0;

  assign tp_mnt_recover_ready = aux_ready[AUX_RECOVER];
  assign bk_mnt_ready = aux_ready[AUX_MAINT];
  assign bk_scrub_ready = aux_ready[AUX_SCRUB];

  // Name the pass kind and the way it acts on
  always @(*) begin
    sel_mnt_sub_t0 = MNT_SUB_SCRUB;
    sel_mnt_op_t0 = MNT_CLEAN;
    sel_mnt_way_t0 = bk_scrub_way;
    sel_mnt_part_en_t0 = 1'b0;
    if (sel_aux_t0[AUX_RECOVER]) begin
      sel_mnt_sub_t0 = MNT_SUB_RECOVER;
      sel_mnt_op_t0  = MNT_CLEAN_INV;
      sel_mnt_way_t0 = tp_mnt_recover_way;
    end else if (sel_aux_t0[AUX_MAINT]) begin
      sel_mnt_sub_t0 = bk_mnt_by_addr ? MNT_SUB_ADDR : MNT_SUB_SET_WAY;
      sel_mnt_op_t0 = bk_mnt_op;
      sel_mnt_way_t0 = bk_mnt_way;
      sel_mnt_part_en_t0 = bk_mnt_part_en;
    end
  end

  lt_tp_rbuf #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_rbuf (
      .clk(clk),
      .rst_n(rst_n),
      .bk_req_valid(bk_req_valid),
      .bk_req_core(bk_req_core),
      .bk_req_opcode(bk_req_opcode),
      .bk_req_txn(bk_req_txn),
      .bk_req_addr(bk_req_addr),
      .bk_req_part(bk_req_part),
      .bk_req_data(bk_req_data),
      .bk_req_mask(bk_req_mask),
      .bk_req_poison(bk_req_poison),
      .bk_credit_return(bk_credit_return),
      .rb_sel_valid_t0(rb_sel_valid_t0 || (sel_valid_t0 && sel_kind_t0 == OPK_RECOVER)),
      .rb_sel_slot_t0(sel_slot_t0),
      .rb_upd_valid_t4(rb_upd_valid_t4),
      .rb_upd_slot_t4(slot_t4),
      .rb_upd_state_t4(rb_upd_state_t4),
      .dat_done_valid(dat_done_valid),
      .dat_done_slot(dat_done_slot),
      .dat_recover_valid(dat_recover_valid),
      .dat_recover_slot(dat_recover_slot),
      .rb_state(rb_state),
      .rb_addr(rb_addr),
      .rb_opcode(rb_opcode),
      .rb_txn(rb_txn),
      .rb_part(rb_part),
      .rb_older(rb_older),
      .rb_rd_en_t2(valid_t2 && kind_t2 == OPK_REQ),
      .rb_rd_slot_t2(slot_t2),
      .rb_rd_data_t4(req_data_t4),
      .rb_rd_mask_t4(req_mask_t4),
      .rb_rd_poison_t4(req_poison_t4),
      .rb_apply_t4(pay_apply_t4),
      .rb_apply_slot_t4(slot_t4),
      .rb_err_valid_t5(tp_pay_err_valid_t5),
      .rb_err_sbe_t5(tp_pay_err_sbe_t5),
      .rb_err_dbe_t5(tp_pay_err_dbe_t5),
      .rb_err_syndrome_t5(tp_pay_err_syn_t5)
  );

  // Internal fill queue
  wire [FILL_ENTRIES-1:0] fill_valid;
  wire [FILL_ENTRIES-1:0] fill_new;
  wire [FILL_ENTRIES*LA_W-1:0] fill_addr;
  wire [NUM_CORES-1:0] fill_block;
  wire fill_alloc_t4;
  wire fill_cpl_t4;
  wire [PART_W-1:0] fill_cpl_part_t4;

  lt_tp_fill #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .bk_ifill_valid(bk_ifill_valid),
      .bk_ifill_part(bk_ifill_part),
      .bk_ifill_addr(bk_ifill_addr),
      .bk_ifill_qdrop(bk_ifill_qdrop),
      .bk_pfill_valid(bk_pfill_valid),
      .bk_pfill_part(bk_pfill_part),
      .bk_pfill_addr(bk_pfill_addr),
      .bk_pfill_qdrop(bk_pfill_qdrop),
      .bk_pref_busy(bk_pref_busy),
      .fill_sel_t0(sel_valid_t0 && sel_kind_t0 == OPK_FILL),
      .fill_sel_entry_t0(sel_fill_entry_t0),
      .fill_alloc_t4(fill_alloc_t4),
      .fill_alloc_part_t4(part_t4),
      .fill_cpl_t4(fill_cpl_t4),
      .fill_cpl_part_t4(fill_cpl_part_t4),
      .fill_pipe_valid({
        valid_t2 && kind_t2 == OPK_FILL,
        valid_t1 && kind_t1 == OPK_FILL,
        sel_valid_t0 && sel_kind_t0 == OPK_FILL
      }),
      .fill_pipe_part({part_t2, part_t1, sel_fill_part_t0}),
      .fill_valid(fill_valid),
      .fill_new(fill_new),
      .fill_addr(fill_addr),
      .fill_block(fill_block)
  );

  lt_tp_arb #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .BUSY_N(BUSY_N),
      .DAT_FREE_W(DAT_FREE_W)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .tp_init_done(bk_init_done),
      .rb_state(rb_state),
      .rb_addr(rb_addr),
      .rb_opcode(rb_opcode),
      .rb_older(rb_older),
      .mshr_cpl_req(mshr_cpl_req),
      .sh_valid(sh_valid_q),
      .sh_addr(sh_addr_flat),
      .sh_core(sh_core_flat),
      .sh_respond(sh_respond_q),
      .bk_snp_valid(bk_snp_valid),
      .bk_snp_kind(bk_snp_kind),
      .bk_snp_addr(bk_snp_addr),
      .bk_snp_ready(bk_snp_ready),
      .mshr_wake_valid(mshr_wake_valid),
      .mshr_wake_slot(mshr_wake_slot),
      .tp_wake_take(tp_wake_take),
      .busy_valid(busy_valid),
      .busy_set(busy_set),
      .snp_busy_valid(snp_busy_q),
      .snp_busy_line(snp_busy_line),
      .dat_free(dat_free),
      .pipe_count(pipe_count),
      .bk_slot_return(bk_slot_return),
      .rsp_release_valid_t4(rsp_release_valid_t4),
      .rsp_release_core_t4(core_t4),
      .recover_release_valid(recover_release_valid),
      .recover_release_core(recover_release_core),
      .aux_valid(aux_valid),
      .aux_addr(aux_addr),
      .aux_ready(aux_ready),
      .aux_line_valid(tp_mnt_recover_valid &&
                      (ev_ipass_kind == IPASS_MERGE || ev_ipass_kind == IPASS_FINISH)),
      .aux_line(ev_ipass_addr),
      .fill_valid(fill_valid),
      .fill_new(fill_new),
      .fill_addr(fill_addr),
      .pass_hold(tp_pass_hold),
      .rec_hold(tp_rec_hold),
      .sel_valid_t0(sel_valid_t0),
      .sel_kind_t0(sel_kind_t0),
      .sel_slot_t0(sel_slot_t0),
      .sel_mshr_t0(sel_mshr_t0),
      .sel_addr_t0(sel_addr_t0),
      .sel_rsp_t0(sel_rsp_t0),
      .sel_core_t0(sel_core_t0),
      .sel_aux_t0(sel_aux_t0),
      .sel_fill_entry_t0(sel_fill_entry_t0),
      .sel_fill_part_t0(sel_fill_part_t0),
      .rb_sel_valid_t0(rb_sel_valid_t0)
  );

  // A withheld hit response gives its response slot back
  assign recover_release_valid = dat_recover_valid &&
      (rb_opcode[dat_recover_slot*REQ_OP_W+:REQ_OP_W] != OP_WRITE_PARTIAL);
  assign recover_release_core = dat_recover_slot[SLOT_W-1:SLOT_W-CORE_W];

  // Read the arrays from the registered selection
  assign tp_rd_en_t1 = valid_t1;
  assign tp_rd_set_t1 = set_of(addr_t1);

  wire snoop_sel_t0 = sel_valid_t0 && (sel_kind_t0 == OPK_SNP_LOOKUP || sel_kind_t0 == OPK_SNP_CPL);

  // Advance the control fields
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_t1 <= 1'b0;
      valid_t2 <= 1'b0;
      valid_t3 <= 1'b0;
      valid_t4 <= 1'b0;
      valid_t5 <= 1'b0;
    end else begin
      valid_t1 <= sel_valid_t0;
      valid_t2 <= valid_t1;
      valid_t3 <= valid_t2;
      valid_t4 <= valid_t3;
      valid_t5 <= valid_t4;
    end
  end

  // Advance the payload fields
  always @(posedge clk) begin
    kind_t1 <= sel_kind_t0;
    slot_t1 <= sel_slot_t0;
    mshr_t1 <= sel_mshr_t0;
    addr_t1 <= sel_addr_t0;
    core_t1 <= sel_core_t0;
    part_t1 <= sel_fill_part_t0;
    pref_t1 <= (sel_fill_entry_t0 >= PREF_ENTRY_FIRST);
    rsp_t1 <= sel_rsp_t0;
    replay_t1 <= tp_wake_take;
    snp_entry_t1 <= bk_snp_entry;
    snp_type_t1 <= bk_snp_type;
    snp_l1_dirty_t1 <= bk_snp_l1_dirty;
    if (snoop_sel_t0) begin
      snp_data_t1   <= bk_snp_data;
      snp_poison_t1 <= bk_snp_poison;
    end
    mnt_sub_t1 <= sel_mnt_sub_t0;
    mnt_op_t1 <= sel_mnt_op_t0;
    mnt_way_t1 <= sel_mnt_way_t0;
    mnt_part_en_t1 <= sel_mnt_part_en_t0;
    mnt_part_t1 <= bk_mnt_part;

    kind_t2 <= kind_t1;
    slot_t2 <= slot_t1;
    mshr_t2 <= mshr_t1;
    addr_t2 <= addr_t1;
    core_t2 <= core_t1;
    part_t2 <= part_t1;
    pref_t2 <= pref_t1;
    rsp_t2 <= rsp_t1;
    replay_t2 <= replay_t1;
    snp_entry_t2 <= snp_entry_t1;
    snp_type_t2 <= snp_type_t1;
    snp_l1_dirty_t2 <= snp_l1_dirty_t1;
    snp_data_t2 <= snp_data_t1;
    snp_poison_t2 <= snp_poison_t1;
    mnt_sub_t2 <= mnt_sub_t1;
    mnt_op_t2 <= mnt_op_t1;
    mnt_way_t2 <= mnt_way_t1;
    mnt_part_en_t2 <= mnt_part_en_t1;
    mnt_part_t2 <= mnt_part_t1;

    kind_t3 <= kind_t2;
    slot_t3 <= slot_t2;
    // Read the requester's partition at T2, because a slot in the pipe is never rewritten
    part_t3 <= (kind_t2 == OPK_FILL) ? part_t2 : rb_part[slot_t2*PART_W+:PART_W];
    pref_t3 <= pref_t2;
    mshr_t3 <= mshr_t2;
    addr_t3 <= addr_t2;
    core_t3 <= core_t2;
    rsp_t3 <= rsp_t2;
    replay_t3 <= replay_t2;
    snp_entry_t3 <= snp_entry_t2;
    snp_type_t3 <= snp_type_t2;
    snp_l1_dirty_t3 <= snp_l1_dirty_t2;
    snp_data_t3 <= snp_data_t2;
    snp_poison_t3 <= snp_poison_t2;
    mnt_sub_t3 <= mnt_sub_t2;
    mnt_op_t3 <= mnt_op_t2;
    mnt_way_t3 <= mnt_way_t2;
    mnt_part_en_t3 <= mnt_part_en_t2;
    mnt_part_t3 <= mnt_part_t2;

    kind_t4 <= kind_t3;
    slot_t4 <= slot_t3;
    mshr_t4 <= mshr_t3;
    addr_t4 <= addr_t3;
    core_t4 <= core_t3;
    part_t4 <= part_t3;
    pref_t4 <= pref_t3;
    rsp_t4 <= rsp_t3;
    replay_t4 <= replay_t3;
    snp_entry_t4 <= snp_entry_t3;
    snp_type_t4 <= snp_type_t3;
    snp_l1_dirty_t4 <= snp_l1_dirty_t3;
    snp_data_t4 <= snp_data_t3;
    snp_poison_t4 <= snp_poison_t3;
    mnt_sub_t4 <= mnt_sub_t3;
    mnt_op_t4 <= mnt_op_t3;
    mnt_way_t4 <= mnt_way_t3;
    mnt_part_en_t4 <= mnt_part_en_t3;
    mnt_part_t4 <= mnt_part_t3;

    addr_t5 <= addr_t4;
  end

  // Decode the maintenance sub-operation at T3
  // The T4 maintenance decision feeds both write rows, so it starts from these flags and not
  // from a compare on the encoded field.
  reg mnt_by_addr_t4;
  reg mnt_from_maint_t4;
  reg mnt_internal_t4;

  always @(posedge clk) begin
    mnt_by_addr_t4 <= (mnt_sub_t3 == MNT_SUB_ADDR);
    mnt_from_maint_t4 <= (mnt_sub_t3 == MNT_SUB_ADDR) || (mnt_sub_t3 == MNT_SUB_SET_WAY);
    mnt_internal_t4 <= (mnt_sub_t3 == MNT_SUB_RECOVER);
  end

  // Hold the sets of T1..T5 and of the data pipe
  assign busy_valid = {dat_busy_valid, valid_t5, valid_t4, valid_t3, valid_t2, valid_t1};
  assign busy_set = {
    dat_busy_set,
    set_of(addr_t5),
    set_of(addr_t4),
    set_of(addr_t3),
    set_of(addr_t2),
    set_of(addr_t1)
  };
  assign pipe_count = {2'b00, valid_t1} + {2'b00, valid_t2} + {2'b00, valid_t3} + {2'b00, valid_t4};

  // T1 tag array read and CAMs
  wire [ROW_W-1:0] tag_code_t2;
  wire tag_wr_t4;
  wire [NUM_WAYS*TAG_ENTRY_W-1:0] tag_wr_row_t4;
  reg [ROW_W-1:0] tag_wr_code_t5;
  integer way;
  integer index;

  // Register the written row and write it one cycle after T4
  // The encoders then start from flops. T5 is in the same-set interlock, so that no read of
  // the set is selected before the write has landed.
  reg tag_wr_t5;
  reg [NUM_WAYS*TAG_ENTRY_W-1:0] tag_wr_row_t5;
  reg [NUM_WAYS-1:0] pf_wr_row_t4;
  reg [NUM_WAYS-1:0] pf_wr_row_t5;
  wire pf_clear_t4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_wr_t5 <= 1'b0;
    else tag_wr_t5 <= tag_wr_t4 || pf_clear_t4;
  end

  // Load the row in every cycle, because the array takes it only with tag_wr_t5
  // An enable would put the late T4 write decision on every bit of the row.
  always @(posedge clk) begin
    tag_wr_row_t5 <= tag_wr_row_t4;
    pf_wr_row_t5  <= pf_wr_row_t4;
  end

  // Encode the written row, each way's word the prefetched bit above the tag entry
  wire [NUM_WAYS*TAG_WORD_W-1:0] tag_wr_word_t5;
  wire [ NUM_WAYS*TAG_ECC_W-1:0] tag_wr_ecc_t5;
  genvar gway;
  generate
    for (gway = 0; gway < NUM_WAYS; gway = gway + 1) begin : g_enc
      assign tag_wr_word_t5[gway*TAG_WORD_W+:TAG_WORD_W] = {
        pf_wr_row_t5[gway], tag_wr_row_t5[gway*TAG_ENTRY_W+:TAG_ENTRY_W]
      };

      lt_secded_enc #(
          .NUM_CORES(NUM_CORES),
          .NUM_WAYS(NUM_WAYS),
          .NUM_BANKS(NUM_BANKS),
          .SETS_PER_BANK(SETS_PER_BANK),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .PA_WIDTH(PA_WIDTH),
          .DATA_W(TAG_WORD_W)
      ) u_enc (
          .data_in(tag_wr_word_t5[gway*TAG_WORD_W+:TAG_WORD_W]),
          .ecc_out(tag_wr_ecc_t5[gway*TAG_ECC_W+:TAG_ECC_W])
      );
    end
  endgenerate

  always @(*) begin
    for (way = 0; way < NUM_WAYS; way = way + 1) begin
      tag_wr_code_t5[way*TAG_CODE_W+:TAG_CODE_W] = {
        tag_wr_ecc_t5[way*TAG_ECC_W+:TAG_ECC_W], tag_wr_word_t5[way*TAG_WORD_W+:TAG_WORD_W]
      };
    end
  end

  // An all-zero row is a valid code word holding invalid ways.
  lt_ram_1r1w #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .DEPTH(SETS_PER_BANK),
      .WIDTH(ROW_W)
  ) u_tag_ram (
      .clk(clk),
      .rd_en(tp_rd_en_t1),
      .rd_addr(tp_rd_set_t1),
      .rd_data(tag_code_t2),
      .wr_en(init_active_q || tag_wr_t5),
      .wr_addr(init_active_q ? init_set_q : set_of(addr_t5)),
      .wr_data(init_active_q ? {ROW_W{1'b0}} : tag_wr_code_t5)
  );

  assign tp_cam_addr_t1 = addr_t1;

  // Report the slots that hold a request
  always @(*) begin
    for (index = 0; index < NUM_SLOTS; index = index + 1) begin
      tp_rb_busy[index] = (rb_state[index*RB_ST_W+:RB_ST_W] != RB_FREE);
    end
  end

  // Find older parked requests on the same line
  reg parked_t1;
  always @(*) begin
    parked_t1 = 1'b0;
    for (index = 0; index < NUM_SLOTS; index = index + 1) begin
      if (rb_state[index*RB_ST_W+:RB_ST_W] == RB_PARKED && rb_addr[index*LA_W+:LA_W] == addr_t1)
        parked_t1 = 1'b1;
    end
  end

  // Find an open snoop probe phase of the line
  reg snooped_t1;
  always @(*) begin
    snooped_t1 = 1'b0;
    for (index = 0; index < SNP_ENTRIES; index = index + 1) begin
      if (snp_busy_q[index] && snp_busy_addr_q[index] == addr_t1) snooped_t1 = 1'b1;
    end
  end

  reg snooped_t2, snooped_t3, snooped_t4;
  reg [M-1:0] cam_mshr_t2, cam_mshr_t3, cam_mshr_t4;
  reg [WBB_ENTRIES-1:0] cam_wbb_t2, cam_wbb_t3, cam_wbb_t4;
  reg parked_t2, parked_t3, parked_t4;

  // Register the array row and CAM results, dropping WBB entries as they free
  always @(posedge clk) begin
    cam_mshr_t2 <= mshr_cam_hit_t1;
    cam_wbb_t2  <= ev_cam_hit_t1 & ~ev_release_pulse;
    parked_t2   <= parked_t1;
    snooped_t2  <= snooped_t1;
    snooped_t3  <= snooped_t2;
    snooped_t4  <= snooped_t3;
    cam_mshr_t3 <= cam_mshr_t2;
    cam_wbb_t3  <= cam_wbb_t2 & ~ev_release_pulse;
    parked_t3   <= parked_t2;
    cam_mshr_t4 <= cam_mshr_t3;
    cam_wbb_t4  <= cam_wbb_t3 & ~ev_release_pulse;
    parked_t4   <= parked_t3;
  end

  // T2 SECDED correction of every way
  wire [NUM_WAYS*TAG_ENTRY_W-1:0] tag_corr_t2;
  wire [NUM_WAYS-1:0] pf_corr_t2;
  wire [NUM_WAYS-1:0] tag_sbe_t2;
  wire [NUM_WAYS-1:0] tag_dbe_t2;
  wire [NUM_WAYS*TAG_ECC_W-1:0] tag_syn_t2;

  generate
    for (gway = 0; gway < NUM_WAYS; gway = gway + 1) begin : g_dec
      lt_secded_dec #(
          .NUM_CORES(NUM_CORES),
          .NUM_WAYS(NUM_WAYS),
          .NUM_BANKS(NUM_BANKS),
          .SETS_PER_BANK(SETS_PER_BANK),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .PA_WIDTH(PA_WIDTH),
          .DATA_W(TAG_WORD_W)
      ) u_dec (
          .data_in(tag_code_t2[gway*TAG_CODE_W+:TAG_WORD_W]),
          .ecc_in(tag_code_t2[gway*TAG_CODE_W+TAG_WORD_W+:TAG_ECC_W]),
          .data_out({pf_corr_t2[gway], tag_corr_t2[gway*TAG_ENTRY_W+:TAG_ENTRY_W]}),
          .sbe(tag_sbe_t2[gway]),
          .dbe(tag_dbe_t2[gway]),
          .syndrome(tag_syn_t2[gway*TAG_ECC_W+:TAG_ECC_W])
      );
    end
  endgenerate

  // Lock the target ways of MSHRs in this set, and the ways of cleans and snoops in flight
  // A clean keeps its line in the tag array until its COMP, so that way must not be chosen as a
  // victim, or the line would be written back a second time. A snoop in its probe phase keeps
  // its way the same way, and the set/way passes that meet it retry.
  reg [NUM_WAYS-1:0] locked_t2;
  integer clean_index;
  integer snoop_index;
  always @(*) begin
    locked_t2 = {NUM_WAYS{1'b0}};
    for (index = 0; index < M; index = index + 1) begin
      if (sh_valid_q[index] && set_of(sh_addr_q[index]) == set_of(addr_t2))
        locked_t2[sh_way_q[index]] = 1'b1;
    end
    for (clean_index = 0; clean_index < WBB_ENTRIES; clean_index = clean_index + 1) begin
      if (ev_clean[clean_index] && set_of(ev_clean_addr[clean_index*LA_W+:LA_W]) == set_of(addr_t2))
        locked_t2[ev_clean_way[clean_index*WAY_W+:WAY_W]] = 1'b1;
    end
    for (snoop_index = 0; snoop_index < SNP_ENTRIES; snoop_index = snoop_index + 1) begin
      if (snp_busy_q[snoop_index] && set_of(snp_busy_addr_q[snoop_index]) == set_of(addr_t2))
        locked_t2[snp_busy_way_q[snoop_index]] = 1'b1;
    end
  end

  reg [NUM_WAYS*TAG_ENTRY_W-1:0] tag_corr_t3;
  reg [NUM_WAYS-1:0] pf_corr_t3;
  reg [NUM_WAYS-1:0] tag_sbe_t3;
  reg [NUM_WAYS-1:0] tag_dbe_t3;
  reg [NUM_WAYS*TAG_ECC_W-1:0] tag_syn_t3;
  reg [NUM_WAYS-1:0] locked_t3;

  always @(posedge clk) begin
    tag_corr_t3 <= tag_corr_t2;
    pf_corr_t3  <= pf_corr_t2;
    tag_sbe_t3  <= tag_sbe_t2;
    tag_dbe_t3  <= tag_dbe_t2;
    tag_syn_t3  <= tag_syn_t2;
    locked_t3   <= locked_t2;
  end

  // T3 recovery from the other copy, compare and victim choice
  reg [NUM_WAYS*TAG_ENTRY_W-1:0] tag_fixed_t3;
  reg [NUM_WAYS-1:0] pf_fixed_t3;
  reg [NUM_WAYS*DIR_ENTRY_W-1:0] dir_fixed_t3;
  reg [NUM_WAYS-1:0] valid_ways_t3;
  reg [NUM_WAYS-1:0] hit_ways_t3;
  reg hit_t3;
  reg [WAY_W-1:0] hit_way_t3;
  reg [TAG_ENTRY_W-1:0] tag_entry;
  reg [DIR_ENTRY_W-1:0] dir_entry;

  always @(*) begin
    for (way = 0; way < NUM_WAYS; way = way + 1) begin
      tag_entry = tag_corr_t3[way*TAG_ENTRY_W+:TAG_ENTRY_W];
      dir_entry = dir_entry_t3[way*DIR_ENTRY_W+:DIR_ENTRY_W];
      if (tag_dbe_t3[way]) begin
        tag_entry = dir_dbe_t3[way] ? {TAG_ENTRY_W{1'b0}} : dir_entry[DIR_COPY_LSB+:TAG_ENTRY_W];
      end
      if (dir_dbe_t3[way]) begin
        if (tag_entry[TAG_STATE_LSB+:STATE_W] == ST_I) dir_entry = {DIR_ENTRY_W{1'b0}};
        else dir_entry = {{NUM_CORES{1'b1}}, 1'b1, tag_entry};
      end

      // A disabled way holds no line, whatever its array returns
      if (!bk_way_enable[way]) begin
        tag_entry = {TAG_ENTRY_W{1'b0}};
        dir_entry = {DIR_ENTRY_W{1'b0}};
      end
      tag_fixed_t3[way*TAG_ENTRY_W+:TAG_ENTRY_W] = tag_entry;
      dir_fixed_t3[way*DIR_ENTRY_W+:DIR_ENTRY_W] = dir_entry;
      valid_ways_t3[way] = (tag_entry[TAG_STATE_LSB+:STATE_W] != ST_I);

      // The directory's copy has no prefetched bit, and an invalid way keeps none
      pf_fixed_t3[way] = pf_corr_t3[way] && !tag_dbe_t3[way] && bk_way_enable[way] &&
          valid_ways_t3[way];
      hit_ways_t3[way] = valid_ways_t3[way] &&
          (tag_entry[TAG_TAG_LSB+:TAG_W] == addr_t3[LA_W-1:BANK_BITS+SET_W]);
    end
    hit_t3 = 1'b0;
    hit_way_t3 = {WAY_W{1'b0}};
    for (way = 0; way < NUM_WAYS; way = way + 1) begin
      if (hit_ways_t3[way]) begin
        hit_t3 = 1'b1;
        hit_way_t3 = way[WAY_W-1:0];
      end
    end

    // A pass by set and way hits the way it names when that way holds a line
    if (kind_t3 == OPK_MAINT && mnt_sub_t3 != MNT_SUB_ADDR) begin
      hit_t3 = 1'b0;
      for (way = 0; way < NUM_WAYS; way = way + 1) begin
        if (mnt_way_t3 == way[WAY_W-1:0]) hit_t3 = valid_ways_t3[way];
      end
      hit_way_t3 = mnt_way_t3;
    end
  end

  reg [NUM_WAYS-1:0] alloc_mask_t3;
  integer part;

  // Take the effective mask of the requester's partition
  always @(*) begin
    alloc_mask_t3 = {NUM_WAYS{1'b0}};
    for (part = 0; part < NUM_CORES; part = part + 1) begin
      if (part_t3 == part[PART_W-1:0]) alloc_mask_t3 = bk_eff_mask[part*NUM_WAYS+:NUM_WAYS];
    end
  end
  assign tp_valid_ways_t3  = valid_ways_t3;
  assign tp_locked_ways_t3 = locked_t3;
  assign tp_alloc_mask_t3  = alloc_mask_t3 & bk_way_enable;

  // Take the stored partition of the hit line
  reg [PART_W-1:0] hit_part_t3;
  always @(*) begin
    hit_part_t3 = {PART_W{1'b0}};
    for (way = 0; way < NUM_WAYS; way = way + 1) begin
      if (hit_ways_t3[way])
        hit_part_t3 = hit_part_t3 | tag_fixed_t3[way*TAG_ENTRY_W+TAG_PART_LSB+:PART_W];
    end
  end

  reg [NUM_WAYS*TAG_ENTRY_W-1:0] tag_row_t4;
  reg [NUM_WAYS-1:0] pf_row_t4;
  reg hit_pf_t4;
  reg [PART_W-1:0] hit_part_t4;
  reg [NUM_WAYS*DIR_ENTRY_W-1:0] dir_row_t4;
  reg fix_t4;
  reg hit_t4;
  reg [WAY_W-1:0] hit_way_t4;
  reg [WAY_W-1:0] victim_way_t4;
  reg victim_ok_t4;
  reg [NUM_WAYS-1:0] tag_sbe_t4;
  reg [NUM_WAYS-1:0] tag_dbe_t4;
  reg [NUM_WAYS-1:0] dir_sbe_t4;
  reg [NUM_WAYS-1:0] dir_dbe_t4;
  reg [NUM_WAYS*TAG_ECC_W-1:0] tag_syn_t4;
  reg [NUM_WAYS*DIR_ECC_W-1:0] dir_syn_t4;
  reg [NUM_WAYS-1:0] locked_t4;

  always @(posedge clk) begin
    tag_row_t4 <= tag_fixed_t3;
    pf_row_t4 <= pf_fixed_t3;
    hit_pf_t4 <= (hit_ways_t3 & pf_fixed_t3) != {NUM_WAYS{1'b0}};
    hit_part_t4 <= hit_part_t3;
    dir_row_t4 <= dir_fixed_t3;
    fix_t4 <= |((tag_sbe_t3 | tag_dbe_t3 | dir_sbe_t3 | dir_dbe_t3) & bk_way_enable);
    hit_t4 <= hit_t3;
    hit_way_t4 <= hit_way_t3;
    victim_way_t4 <= ev_victim_way_t3;
    victim_ok_t4 <= ev_victim_ok_t3;
    tag_sbe_t4 <= tag_sbe_t3 & bk_way_enable;
    tag_dbe_t4 <= tag_dbe_t3 & bk_way_enable;
    dir_sbe_t4 <= dir_sbe_t3 & bk_way_enable;
    dir_dbe_t4 <= dir_dbe_t3 & bk_way_enable;
    locked_t4 <= locked_t3;
    tag_syn_t4 <= tag_syn_t3;
    dir_syn_t4 <= dir_syndrome_t3;
  end

  // Read the shadow entry of the completing MSHR
  reg [LA_W-1:0] sh_addr_t4;
  reg [CORE_W-1:0] sh_core_t4;
  reg [TXN_W-1:0] sh_txn_t4;
  reg [REQ_OP_W-1:0] sh_opcode_t4;
  reg [PART_W-1:0] sh_part_t4;
  reg [WAY_W-1:0] sh_way_t4;
  reg [MSHR_KIND_W-1:0] sh_kind_t4;
  reg [NUM_CORES-1:0] sh_probed_t4;
  reg sh_pref_t4;
  integer entry;

  always @(*) begin
    sh_addr_t4 = {LA_W{1'b0}};
    sh_core_t4 = {CORE_W{1'b0}};
    sh_txn_t4 = {TXN_W{1'b0}};
    sh_opcode_t4 = OP_RD_SHARED;
    sh_part_t4 = {PART_W{1'b0}};
    sh_way_t4 = {WAY_W{1'b0}};
    sh_kind_t4 = MSHR_MISS;
    sh_probed_t4 = {NUM_CORES{1'b0}};
    sh_pref_t4 = 1'b0;
    for (entry = 0; entry < M; entry = entry + 1) begin
      if (mshr_t4 == entry[MSHR_W-1:0]) begin
        sh_addr_t4 = sh_addr_q[entry];
        sh_core_t4 = sh_core_q[entry];
        sh_txn_t4 = sh_txn_q[entry];
        sh_opcode_t4 = sh_opcode_q[entry];
        sh_part_t4 = sh_part_q[entry];
        sh_way_t4 = sh_way_q[entry];
        sh_kind_t4 = sh_kind_q[entry];
        sh_probed_t4 = sh_probed_q[entry];
        sh_pref_t4 = sh_pref_q[entry];
      end
    end
  end

  // T4 decision
  wire [FILL_OUT_W-1:0] fill_outcome_t4;
  wire snp_probing_t4;
  wire snp_done_t4;
  wire [MSHR_W-1:0] alloc_idx_t4;
  wire alloc_t4;
  wire [WAY_W-1:0] alloc_way_t4;
  wire [MSHR_KIND_W-1:0] alloc_kind_t4;
  wire [NUM_CORES-1:0] alloc_probe_cores_t4;
  wire cpl_t4;
  wire [WAY_W-1:0] dop_way_t4;
  /* verilator lint_off UNUSEDSIGNAL */
  // The wake index is cut to the MSHR or WBB index width, whichever the wake kind uses.
  wire [IDX_W-1:0] park_idx_t4;
  /* verilator lint_on UNUSEDSIGNAL */

  lt_tp_decide #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .BANK_ID(BANK_ID)
  ) u_decide (
      .valid_t4(valid_t4),
      .kind_t4(kind_t4),
      .slot_t4(slot_t4),
      .mshr_t4(mshr_t4),
      .addr_t4(addr_t4),
      .core_t4(core_t4),
      .rsp_t4(rsp_t4),
      .replay_t4(replay_t4),
      .snp_entry_t4(snp_entry_t4),
      .snp_type_t4(snp_type_t4),
      .snp_l1_dirty_t4(snp_l1_dirty_t4),
      .snp_data_t4(snp_data_t4),
      .snp_poison_t4(snp_poison_t4),
      .opcode_t4(rb_opcode[slot_t4*REQ_OP_W+:REQ_OP_W]),
      .txn_t4(rb_txn[slot_t4*TXN_W+:TXN_W]),
      .part_t4(part_t4),
      .req_data_t4(req_data_t4),
      .req_mask_t4(req_mask_t4),
      .req_poison_t4(req_poison_t4),
      .sh_kind_t4(sh_kind_t4),
      .sh_core_t4(sh_core_t4),
      .sh_txn_t4(sh_txn_t4),
      .sh_opcode_t4(sh_opcode_t4),
      .sh_part_t4(sh_part_t4),
      .sh_way_t4(sh_way_t4),
      .sh_probed_t4(sh_probed_t4),
      .tag_row_t4(tag_row_t4),
      .dir_row_t4(dir_row_t4),
      .fix_t4(fix_t4),
      .hit_t4(hit_t4),
      .hit_way_t4(hit_way_t4),
      .victim_way_t4(victim_way_t4),
      .victim_ok_t4(victim_ok_t4),
      .cam_mshr_t4(cam_mshr_t4),
      .cam_wbb_t4(cam_wbb_t4),
      .parked_t4(parked_t4),
      .snooped_t4(snooped_t4),
      .fill_room_t4(mshr_fill_room),
      .fill_block_t4(fill_block),
      .mnt_sub_t4(mnt_sub_t4),
      .mnt_by_addr_t4(mnt_by_addr_t4),
      .mnt_from_maint_t4(mnt_from_maint_t4),
      .mnt_internal_t4(mnt_internal_t4),
      .mnt_op_t4(mnt_op_t4),
      .mnt_way_t4(mnt_way_t4),
      .mnt_part_en_t4(mnt_part_en_t4),
      .mnt_part_t4(mnt_part_t4),
      .tag_sbe_t4(tag_sbe_t4),
      .tag_dbe_t4(tag_dbe_t4),
      .dir_sbe_t4(dir_sbe_t4),
      .dir_dbe_t4(dir_dbe_t4),
      .locked_t4(locked_t4),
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
      .mshr_state(mshr_state),
      .mshr_merge_ok(mshr_merge_ok),
      .mshr_free_any(mshr_free_any),
      .mshr_free_idx(mshr_free_idx),
      .ev_free_any(ev_free_any),
      .ev_free_idx(ev_free_idx),
      .ev_probing(ev_probing),
      .ev_dirty(ev_dirty),
      .ev_release_external(ev_release_external),
      .dir_prior_state(dir_prior_state),
      .mshr_cpl_data(mshr_cpl_data),
      .mshr_cpl_poison(mshr_cpl_poison),
      .mshr_cpl_grant(mshr_cpl_grant),
      .mshr_cpl_respond(mshr_cpl_respond),
      .mshr_cpl_acks(mshr_cpl_acks),
      .mshr_cpl_state(mshr_cpl_state),
      .mshr_cpl_nodata(mshr_cpl_nodata),
      .mshr_cpl_refetched(mshr_cpl_refetched),
      .tp_mshr_cpl_present_t4(tp_mshr_cpl_present_t4),
      .tag_wr_t4(tag_wr_t4),
      .tag_wr_row_t4(tag_wr_row_t4),
      .tp_dir_wr_t4(tp_dir_wr_t4),
      .tp_dir_wr_row_t4(tp_dir_wr_row_t4),
      .rb_upd_valid_t4(rb_upd_valid_t4),
      .rb_upd_state_t4(rb_upd_state_t4),
      .rsp_release_valid_t4(rsp_release_valid_t4),
      .tp_mshr_alloc_t4(alloc_t4),
      .tp_mshr_alloc_idx_t4(alloc_idx_t4),
      .tp_mshr_alloc_kind_t4(alloc_kind_t4),
      .tp_mshr_alloc_fetch_t4(tp_mshr_alloc_fetch_t4),
      .tp_mshr_alloc_fop_t4(tp_mshr_alloc_fop_t4),
      .tp_mshr_alloc_core_t4(tp_mshr_alloc_core_t4),
      .tp_mshr_alloc_txn_t4(tp_mshr_alloc_txn_t4),
      .tp_mshr_alloc_opcode_t4(tp_mshr_alloc_opcode_t4),
      .tp_mshr_alloc_slot_t4(tp_mshr_alloc_slot_t4),
      .tp_mshr_alloc_part_t4(tp_mshr_alloc_part_t4),
      .tp_mshr_alloc_addr_t4(tp_mshr_alloc_addr_t4),
      .tp_mshr_alloc_way_t4(alloc_way_t4),
      .tp_mshr_alloc_victim_valid_t4(tp_mshr_alloc_victim_valid_t4),
      .tp_mshr_alloc_victim_idx_t4(tp_mshr_alloc_victim_idx_t4),
      .tp_mshr_alloc_probe_cores_t4(alloc_probe_cores_t4),
      .tp_mshr_alloc_probe_type_t4(tp_mshr_alloc_probe_type_t4),
      .tp_mshr_alloc_data_t4(tp_mshr_alloc_data_t4),
      .tp_mshr_alloc_mask_t4(tp_mshr_alloc_mask_t4),
      .tp_mshr_alloc_poison_t4(tp_mshr_alloc_poison_t4),
      .tp_mshr_alloc_pre_state_t4(tp_mshr_alloc_pre_state_t4),
      .tp_mshr_alloc_grant_t4(tp_mshr_alloc_grant_t4),
      .tp_mshr_merge_t4(tp_mshr_merge_t4),
      .tp_mshr_merge_idx_t4(tp_mshr_merge_idx_t4),
      .tp_mshr_snoop_inv_t4(tp_mshr_snoop_inv_t4),
      .tp_mshr_snoop_inv_idx_t4(tp_mshr_snoop_inv_idx_t4),
      .tp_mshr_cpl_t4(cpl_t4),
      .tp_mshr_cpl_idx_t4(tp_mshr_cpl_idx_t4),
      .tp_park_t4(tp_park_t4),
      .tp_park_wake_t4(tp_park_wake_t4),
      .tp_park_idx_t4(park_idx_t4),
      .tp_dop_valid_t4(tp_dop_valid_t4),
      .tp_dop_kind_t4(tp_dop_kind_t4),
      .tp_dop_way_t4(dop_way_t4),
      .tp_dop_core_t4(tp_dop_core_t4),
      .tp_dop_txn_t4(tp_dop_txn_t4),
      .tp_dop_grant_t4(tp_dop_grant_t4),
      .tp_dop_respond_t4(tp_dop_respond_t4),
      .tp_dop_upgrade_t4(tp_dop_upgrade_t4),
      .tp_dop_ack_t4(tp_dop_ack_t4),
      .tp_dop_dirty_t4(tp_dop_dirty_t4),
      .tp_dop_idx_t4(tp_dop_idx_t4),
      .tp_dop_data_t4(tp_dop_data_t4),
      .tp_dop_mask_t4(tp_dop_mask_t4),
      .tp_dop_poison_t4(tp_dop_poison_t4),
      .tp_dop_acks_t4(tp_dop_acks_t4),
      .tp_dop_scrub_t4(tp_dop_scrub_t4),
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
      .tp_rec_pass_t4(tp_rec_pass_t4),
      .tp_rec_alloc_t4(tp_rec_alloc_t4),
      .tp_wbb_snoop_t4(tp_wbb_snoop_t4),
      .tp_wbb_snoop_idx_t4(tp_wbb_snoop_idx_t4),
      .tp_wbb_cancel_t4(tp_wbb_cancel_t4),
      .tp_wbb_cancel_idx_t4(tp_wbb_cancel_idx_t4),
      .tp_ipass_done_t4(tp_ipass_done_t4),
      .tp_wbb_merged_t4(tp_wbb_merged_t4),
      .tp_wbb_finish_t4(tp_wbb_finish_t4),
      .tp_wbb_pass_idx_t4(tp_wbb_pass_idx_t4),
      .tp_probe_t4(tp_probe_t4),
      .tp_probe_issuer_t4(tp_probe_issuer_t4),
      .tp_probe_cores_t4(tp_probe_cores_t4),
      .tp_probe_type_t4(tp_probe_type_t4),
      .tp_probe_addr_t4(tp_probe_addr_t4),
      .tp_plru_touch_t4(tp_plru_touch_t4),
      .tp_plru_way_t4(tp_plru_way_t4),
      .snp_probing_t4(snp_probing_t4),
      .snp_done_t4(snp_done_t4),
      .bk_snp_result_valid(bk_snp_result_valid),
      .bk_snp_result_code(bk_snp_result_code),
      .bk_snp_result_state(bk_snp_result_state),
      .bk_snp_result_data(bk_snp_result_data),
      .bk_evt_valid(bk_evt_valid),
      .bk_evt_hit(bk_evt_hit),
      .bk_evt_miss(bk_evt_miss),
      .fill_alloc_t4(fill_alloc_t4),
      .fill_outcome_t4(fill_outcome_t4),
      .bk_mnt_res_valid(bk_mnt_res_valid),
      .bk_mnt_res_code(bk_mnt_res_code)
  );

  assign tp_mshr_alloc_t4 = alloc_t4;
  assign tp_mshr_alloc_idx_t4 = alloc_idx_t4;
  assign tp_mshr_alloc_kind_t4 = alloc_kind_t4;
  assign tp_mshr_alloc_way_t4 = alloc_way_t4;
  assign tp_mshr_alloc_probe_cores_t4 = alloc_probe_cores_t4;
  assign tp_mshr_cpl_t4 = cpl_t4;
  assign tp_mshr_merge_core_t4 = core_t4;
  assign tp_mshr_merge_txn_t4 = rb_txn[slot_t4*TXN_W+:TXN_W];
  assign tp_mshr_merge_data_t4 = req_data_t4;
  assign tp_mshr_merge_mask_t4 = req_mask_t4;
  assign tp_mshr_merge_poison_t4 = req_poison_t4;
  assign tp_park_slot_t4 = slot_t4;
  assign tp_park_mshr_t4 = park_idx_t4[MSHR_W-1:0];
  assign tp_park_wbb_t4 = park_idx_t4[WBB_IDX_W-1:0];
  assign tp_replay_t4 = valid_t4 && (kind_t4 == OPK_REQ) && replay_t4;
  assign tp_replay_slot_t4 = slot_t4;
  assign tp_mshr_cpl_t0 = sel_valid_t0 && (sel_kind_t0 == OPK_MSHR_CPL);
  assign tp_mshr_cpl_idx_t0 = sel_mshr_t0;
  assign tp_park_addr_t4 = addr_t4;
  assign tp_dir_wr_set_t4 = set_of(addr_t4);
  assign tp_dop_set_t4 = set_of(addr_t4);
  assign tp_dop_way_t4 = dop_way_t4;
  assign tp_dop_slot_t4 = slot_t4;
  assign tp_dop_addr_t4 = (kind_t4 == OPK_MSHR_CPL) ? sh_addr_t4 : addr_t4;
  assign tp_plru_set_t4 = set_of(addr_t4);
  assign tp_wbb_snoop_entry_t4 = snp_entry_t4;
  assign tp_wbb_snoop_type_t4 = snp_type_t4;
  assign bk_snp_result_entry = snp_entry_t4;
  assign bk_evt_part = (kind_t4 == OPK_MSHR_CPL) ? sh_part_t4 : part_t4;
  assign bk_evt_core = core_t4;
  assign bk_evt_addr = addr_t4;

  // Report a core allocation that displaces a valid line
  reg [STATE_W-1:0] victim_state_t4;
  reg [PART_W-1:0] victim_owner_t4;
  integer victim;
  always @(*) begin
    victim_state_t4 = ST_I;
    victim_owner_t4 = {PART_W{1'b0}};
    for (victim = 0; victim < NUM_WAYS; victim = victim + 1) begin
      if (victim_way_t4 == victim[WAY_W-1:0]) begin
        victim_state_t4 = tag_row_t4[victim*TAG_ENTRY_W+TAG_STATE_LSB+:STATE_W];
        victim_owner_t4 = tag_row_t4[victim*TAG_ENTRY_W+TAG_PART_LSB+:PART_W];
      end
    end
  end

  assign bk_evt_evict_valid = valid_t4 && (kind_t4 == OPK_REQ || kind_t4 == OPK_FILL) &&
      alloc_t4 && alloc_kind_t4 == MSHR_MISS && victim_state_t4 != ST_I;
  assign bk_evt_evict_owner = victim_owner_t4;
  assign bk_evt_evict_part = part_t4;

  // Report every fill pass at T5
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_ifill_evt_valid <= 1'b0;
      bk_ifill_evt_outcome <= FILL_DROPPED;
      bk_ifill_evt_part <= {PART_W{1'b0}};
      bk_ifill_evt_src <= 1'b0;
    end else begin
      bk_ifill_evt_valid <= valid_t4 && kind_t4 == OPK_FILL;
      bk_ifill_evt_outcome <= fill_outcome_t4;
      bk_ifill_evt_part <= part_t4;
      bk_ifill_evt_src <= pref_t4;
    end
  end

  // Write the prefetched bits of the row
  // Every completion pass but a directory recovery's installs its line, which is prefetched
  // only when a prefetch fill completes with no merged store. A hit that probed other L1s has
  // already cleared the bit, and an upgrade of an S line must clear it. Every other write keeps
  // the bits read, except the one a demand hit clears.
  reg cpl_install_t4;
  reg cpl_pf_t4;
  integer merge;

  always @(*) begin
    cpl_install_t4 = valid_t4 && kind_t4 == OPK_MSHR_CPL && sh_opcode_t4 != OP_DIR_RECOVER;
    cpl_pf_t4 = sh_pref_t4;
    for (merge = 0; merge < MERGE_MAX; merge = merge + 1) begin
      if (mshr_cpl_acks[merge*(1+CORE_W+TXN_W)+CORE_W+TXN_W]) cpl_pf_t4 = 1'b0;
    end
    for (way = 0; way < NUM_WAYS; way = way + 1) begin
      if (cpl_install_t4 && sh_way_t4 == way[WAY_W-1:0]) pf_wr_row_t4[way] = cpl_pf_t4;
      else pf_wr_row_t4[way] = pf_row_t4[way] && !(pf_clear_t4 && hit_way_t4 == way[WAY_W-1:0]);
    end
  end

  // Clear the bit at a demand hit, first lookup or replay, in the T5 tag write
  wire [REQ_OP_W-1:0] req_opcode_t4 = rb_opcode[slot_t4*REQ_OP_W+:REQ_OP_W];
  wire demand_t4 = valid_t4 && kind_t4 == OPK_REQ && (req_opcode_t4 == OP_RD_SHARED ||
      req_opcode_t4 == OP_RD_UNIQUE || req_opcode_t4 == OP_UPGRADE ||
      req_opcode_t4 == OP_WRITE_PARTIAL);
  assign pf_clear_t4 = demand_t4 && bk_evt_hit && hit_pf_t4;

  // Report misses and first hits of the first lookup
  lt_tp_pref #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_pref (
      .clk(clk),
      .rst_n(rst_n),
      .csr_pref_enable(csr_pref_enable),
      .rpt_lookup_t4(bk_evt_valid),
      .rpt_want_t4(bk_evt_miss || hit_pf_t4),
      .rpt_addr_t4(addr_t4),
      .rpt_part_t4(part_t4),
      .first_hit_t4(pf_clear_t4),
      .first_hit_part_t4(hit_part_t4),
      .bk_pref_rpt_valid(bk_pref_rpt_valid),
      .bk_pref_rpt_pop(bk_pref_rpt_pop),
      .bk_pref_rpt_addr(bk_pref_rpt_addr),
      .bk_pref_rpt_part(bk_pref_rpt_part),
      .bk_pref_hit_valid(bk_pref_hit_valid),
      .bk_pref_hit_part(bk_pref_hit_part),
      .bk_pref_rdrop_valid(bk_pref_rdrop_valid),
      .bk_pref_rdrop_part(bk_pref_rdrop_part)
  );

  // Count fill MSHRs from their allocation to their completion pass
  assign fill_cpl_t4 = cpl_t4 && sh_opcode_t4 == OP_FILL;
  assign fill_cpl_part_t4 = sh_part_t4;

  // Hold maintenance pending while one of its passes is in the pipeline
  assign bk_mnt_pending = bk_mnt_ready || (valid_t1 && kind_t1 == OPK_MAINT && mnt_user(
      mnt_sub_t1
  )) || (valid_t2 && kind_t2 == OPK_MAINT && mnt_user(
      mnt_sub_t2
  )) || (valid_t3 && kind_t3 == OPK_MAINT && mnt_user(
      mnt_sub_t3
  )) || (valid_t4 && kind_t4 == OPK_MAINT && mnt_user(
      mnt_sub_t4
  ));
  // Hold each wake for a second cycle, because a RETRY answered in the cycle of the wake must
  // still see one afterwards.
  wire snp_wake_now = cpl_t4 || (|dir_probe_done) || (|ev_release_pulse) || ev_clean_wake;
  reg  snp_wake_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) snp_wake_last_q <= 1'b0;
    else snp_wake_last_q <= snp_wake_now;
  end

  assign bk_snp_wake = snp_wake_now || snp_wake_last_q;

  // MSHR shadow table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_valid_q   <= {M{1'b0}};
      sh_respond_q <= {M{1'b0}};
      sh_pref_q    <= {M{1'b0}};
    end else begin
      if (cpl_t4) sh_valid_q[mshr_t4] <= 1'b0;
      if (alloc_t4) begin
        sh_valid_q[alloc_idx_t4] <= 1'b1;
        sh_pref_q[alloc_idx_t4] <= fill_alloc_t4 && pref_t4;
        sh_respond_q[alloc_idx_t4] <= (tp_mshr_alloc_opcode_t4 != OP_WRITE_PARTIAL) &&
            (tp_mshr_alloc_opcode_t4 != OP_DIR_RECOVER) && (tp_mshr_alloc_opcode_t4 != OP_FILL) &&
            (tp_mshr_alloc_opcode_t4 != OP_EVICT) && (tp_mshr_alloc_opcode_t4 != OP_WRITE_BACK);
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_t4) begin
      sh_addr_q[alloc_idx_t4] <= tp_mshr_alloc_addr_t4;
      sh_core_q[alloc_idx_t4] <= core_t4;
      sh_txn_q[alloc_idx_t4] <= tp_mshr_alloc_txn_t4;
      sh_opcode_q[alloc_idx_t4] <= tp_mshr_alloc_opcode_t4;
      sh_part_q[alloc_idx_t4] <= tp_mshr_alloc_part_t4;
      sh_way_q[alloc_idx_t4] <= alloc_way_t4;
      sh_kind_q[alloc_idx_t4] <= alloc_kind_t4;
      sh_probed_q[alloc_idx_t4] <= alloc_probe_cores_t4;
    end
  end

  generate
    for (gway = 0; gway < M; gway = gway + 1) begin : g_sh_flat
      assign sh_addr_flat[gway*LA_W+:LA_W] = sh_addr_q[gway];
      assign sh_core_flat[gway*CORE_W+:CORE_W] = sh_core_q[gway];
    end
  endgenerate

  // Snoop probe phases, each holding its line and way
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_busy_q <= {SNP_ENTRIES{1'b0}};
    end else begin
      if (snp_done_t4) snp_busy_q[snp_entry_t4] <= 1'b0;
      if (snp_probing_t4) snp_busy_q[snp_entry_t4] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (snp_probing_t4) begin
      snp_busy_addr_q[snp_entry_t4] <= addr_t4;
      snp_busy_way_q[snp_entry_t4]  <= hit_way_t4;
    end
  end

  generate
    for (gway = 0; gway < SNP_ENTRIES; gway = gway + 1) begin : g_snp_flat
      assign snp_busy_line[gway*LA_W+:LA_W] = snp_busy_addr_q[gway];
    end
  endgenerate

  assign tp_snp_done_t4 = snp_done_t4;

  // Hand the errors of each pass to the bank's error queue
  assign tp_err_valid_t4 = valid_t4 && fix_t4;
  assign tp_err_set_t4 = set_of(addr_t4);
  assign tp_err_tag_sbe_t4 = tag_sbe_t4;
  assign tp_err_tag_dbe_t4 = tag_dbe_t4;
  assign tp_err_dir_sbe_t4 = dir_sbe_t4;
  assign tp_err_dir_dbe_t4 = dir_dbe_t4;
  assign tp_err_tag_syn_t4 = tag_syn_t4;
  assign tp_err_dir_syn_t4 = dir_syn_t4;
  assign tp_pipe_count = pipe_count;

  // Queue a directory recovery for every entry found with a DBE. A recovery pass adds what it
  // finds to its own queue entry instead.
  assign tp_rec_push_t4 = valid_t4 && (dir_dbe_t4 != {NUM_WAYS{1'b0}}) && !tp_rec_pass_t4;
  assign tp_rec_set_t4 = set_of(addr_t4);
  assign tp_rec_ways_t4 = dir_dbe_t4;
  assign tp_rec_way_t4 = hit_way_t4;
  assign tp_rec_found_t4 = dir_dbe_t4;

  // Check the payload only in the pass that stores the request's data or merges it into an MSHR
  assign pay_apply_t4 = valid_t4 && (kind_t4 == OPK_REQ) && (tp_mshr_merge_t4 ||
      (tp_mshr_alloc_t4 && req_opcode_t4 == OP_WRITE_PARTIAL) ||
      (tp_dop_valid_t4 && (tp_dop_kind_t4 == DOP_RMW || tp_dop_kind_t4 == DOP_WR_LINE)));
  assign tp_pay_err_set_t5 = set_of(addr_t5);

endmodule
