// Cache bank

module lt_bank (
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
    bk_pack_valid,
    bk_pack_issuer,
    bk_pack_state,
    bk_pack_data,
    bk_pack_poison,
    bk_rsp_valid,
    bk_rsp_core,
    bk_rsp_txn,
    bk_rsp_upgrade,
    bk_rsp_grant,
    bk_rsp_addr,
    bk_rsp_data,
    bk_rsp_poison,
    bk_slot_return,
    bk_ack_valid,
    bk_ack_core,
    bk_ack_txn,
    bk_prb_valid,
    bk_prb_ready,
    bk_prb_cores,
    bk_prb_type,
    bk_prb_issuer,
    bk_prb_addr,
    bk_rd_valid,
    bk_rd_ready,
    bk_rd_opcode,
    bk_rd_mshr,
    bk_rd_addr,
    bk_wb_valid,
    bk_wb_ready,
    bk_wb_opcode,
    bk_wb_entry,
    bk_wb_addr,
    bk_wb_data,
    bk_wb_poison,
    bk_fill_valid,
    bk_fill_mshr,
    bk_fill_resp,
    bk_fill_beat,
    bk_fill_data,
    bk_fill_poison,
    bk_comp_valid,
    bk_comp_entry,
    bk_data_sent_valid,
    bk_data_sent_entry,
    bk_compack_valid,
    bk_compack_ready,
    bk_compack_mshr,
    bk_prot_err,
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
    bk_snp_rdata_valid,
    bk_snp_rdata_entry,
    bk_snp_rdata,
    bk_snp_rdata_poison,
    bk_snp_pack_valid,
    bk_snp_pack_entry,
    bk_snp_pack_data,
    bk_snp_pack_poison,
    bk_snp_probe_done,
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
    bk_mnt_wb_sent,
    bk_mnt_pending,
    bk_way_enable,
    bk_scrub_valid,
    bk_scrub_ready,
    bk_scrub_set,
    bk_scrub_way,
    bk_err_valid,
    bk_err_ready,
    bk_err_class,
    bk_err_array,
    bk_err_set,
    bk_err_way,
    bk_err_word,
    bk_err_syndrome
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;
  parameter BANK_ID = 0;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the bank wrapper uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam M = MSHRS_PER_BANK;
  localparam IDX_W = FTXN_INDEX_W;
  localparam ACK_ENTRY_W = 1 + CORE_W + TXN_W;
  localparam ACK_LIST_W = MERGE_MAX * ACK_ENTRY_W;
  localparam DAT_FREE_W = lt_index_bits(DQ_DEPTH + 1);
  localparam DAT_BUSY_N = DQ_DEPTH + 3;
  localparam ERR_PASS_DEPTH = 6;
  localparam ERR_DATA_DEPTH = DQ_DEPTH + 3;
  localparam ERR_PAY_DEPTH = 6;
  localparam READS_W = lt_index_bits(DQ_DEPTH + 3);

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

  input wire [NUM_CORES-1:0] bk_pack_valid;
  input wire [NUM_CORES*PRB_ISSUER_W-1:0] bk_pack_issuer;
  input wire [NUM_CORES*STATE_W-1:0] bk_pack_state;
  input wire [NUM_CORES*LINE_W-1:0] bk_pack_data;
  input wire [NUM_CORES*LINE_WORDS-1:0] bk_pack_poison;

  output wire bk_rsp_valid;
  output wire [CORE_W-1:0] bk_rsp_core;
  output wire [TXN_W-1:0] bk_rsp_txn;
  output wire bk_rsp_upgrade;
  output wire bk_rsp_grant;
  output wire [LA_W-1:0] bk_rsp_addr;
  output wire [LINE_W-1:0] bk_rsp_data;
  output wire [LINE_WORDS-1:0] bk_rsp_poison;
  input wire [NUM_CORES-1:0] bk_slot_return;
  output wire bk_ack_valid;
  output wire [CORE_W-1:0] bk_ack_core;
  output wire [TXN_W-1:0] bk_ack_txn;

  output wire bk_prb_valid;
  input wire bk_prb_ready;
  output wire [NUM_CORES-1:0] bk_prb_cores;
  output wire bk_prb_type;
  output wire [PRB_ISSUER_W-1:0] bk_prb_issuer;
  output wire [LA_W-1:0] bk_prb_addr;

  output wire bk_rd_valid;
  input wire bk_rd_ready;
  output wire [FREQ_OP_W-1:0] bk_rd_opcode;
  output wire [MSHR_W-1:0] bk_rd_mshr;
  output wire [LA_W-1:0] bk_rd_addr;
  output wire bk_wb_valid;
  input wire bk_wb_ready;
  output wire [FREQ_OP_W-1:0] bk_wb_opcode;
  output wire [WBB_IDX_W-1:0] bk_wb_entry;
  output wire [LA_W-1:0] bk_wb_addr;
  output wire [LINE_W-1:0] bk_wb_data;
  output wire [LINE_WORDS-1:0] bk_wb_poison;
  input wire bk_fill_valid;
  input wire [MSHR_W-1:0] bk_fill_mshr;
  input wire bk_fill_resp;
  input wire bk_fill_beat;
  input wire [BEAT_W-1:0] bk_fill_data;
  input wire [BEAT_WORDS-1:0] bk_fill_poison;
  input wire bk_comp_valid;
  input wire [WBB_IDX_W-1:0] bk_comp_entry;
  input wire bk_data_sent_valid;
  input wire [WBB_IDX_W-1:0] bk_data_sent_entry;
  output wire bk_compack_valid;
  input wire bk_compack_ready;
  output wire [MSHR_W-1:0] bk_compack_mshr;
  output wire [PROT_ERR_W-1:0] bk_prot_err;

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
  output wire bk_snp_rdata_valid;
  output wire [SNP_ENTRY_W-1:0] bk_snp_rdata_entry;
  output wire [LINE_W-1:0] bk_snp_rdata;
  output wire [LINE_WORDS-1:0] bk_snp_rdata_poison;
  output wire [NUM_CORES-1:0] bk_snp_pack_valid;
  output wire [NUM_CORES*SNP_ENTRY_W-1:0] bk_snp_pack_entry;
  output wire [NUM_CORES*LINE_W-1:0] bk_snp_pack_data;
  output wire [NUM_CORES*LINE_WORDS-1:0] bk_snp_pack_poison;
  output wire [SNP_ENTRIES-1:0] bk_snp_probe_done;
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
  output wire bk_ifill_evt_valid;
  output wire [FILL_OUT_W-1:0] bk_ifill_evt_outcome;
  output wire [PART_W-1:0] bk_ifill_evt_part;
  output wire bk_ifill_evt_src;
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
  output wire bk_mnt_wb_sent;
  output wire bk_mnt_pending;
  input wire [NUM_WAYS-1:0] bk_way_enable;
  input wire bk_scrub_valid;
  output wire bk_scrub_ready;
  input wire [SET_W-1:0] bk_scrub_set;
  input wire [WAY_W-1:0] bk_scrub_way;

  output wire bk_err_valid;
  input wire bk_err_ready;
  output wire [ERR_CLASS_W-1:0] bk_err_class;
  output wire [ERR_ARRAY_W-1:0] bk_err_array;
  output wire [SET_W-1:0] bk_err_set;
  output wire [WAY_W-1:0] bk_err_way;
  output wire [2:0] bk_err_word;
  output wire [7:0] bk_err_syndrome;

  // Pipeline to arrays
  wire tp_init_valid;
  wire [SET_W-1:0] tp_init_set;
  wire tp_rd_en_t1;
  wire [SET_W-1:0] tp_rd_set_t1;
  wire [LA_W-1:0] tp_cam_addr_t1;

  // Directory
  wire [NUM_WAYS*DIR_ENTRY_W-1:0] dir_entry_t3;
  wire [NUM_WAYS-1:0] dir_sbe_t3;
  wire [NUM_WAYS-1:0] dir_dbe_t3;
  wire [NUM_WAYS*DIR_ECC_W-1:0] dir_syndrome_t3;
  wire tp_dir_wr_t4;
  wire [SET_W-1:0] tp_dir_wr_set_t4;
  wire [NUM_WAYS*DIR_ENTRY_W-1:0] tp_dir_wr_row_t4;
  wire tp_probe_t4;
  wire [PRB_ISSUER_W-1:0] tp_probe_issuer_t4;
  wire [NUM_CORES-1:0] tp_probe_cores_t4;
  wire tp_probe_type_t4;
  wire [LA_W-1:0] tp_probe_addr_t4;
  wire [NUM_CORES-1:0] dir_pack_valid;
  wire [NUM_CORES*PRB_ISSUER_W-1:0] dir_pack_issuer;
  wire [NUM_CORES*STATE_W-1:0] dir_pack_state;
  wire [NUM_CORES*LINE_W-1:0] dir_pack_data;
  wire [NUM_CORES*LINE_WORDS-1:0] dir_pack_poison;
  wire [ISSUERS-1:0] dir_probe_done;
  wire [ISSUERS*NUM_CORES*STATE_W-1:0] dir_prior_state;
  wire dir_prot_err;

  // MSHRs
  wire [M-1:0] mshr_cam_hit_t1;
  /* verilator lint_off UNUSEDSIGNAL */
  // lt_tagpipe keeps its own copy of what it gave each MSHR and finds parked requests in its
  // request buffer, so these MSHR outputs are left for the bound checkers.
  wire mshr_rq_cam_hit_t1;
  wire [M-1:0] mshr_valid;
  wire [M*MSHR_ST_W-1:0] mshr_state;
  wire [M*MSHR_KIND_W-1:0] mshr_kind;
  wire [M*WAY_W-1:0] mshr_way;
  wire [M*SET_W-1:0] mshr_set;
  wire [M*LA_W-1:0] mshr_addr;
  wire [M*CORE_W-1:0] mshr_core;
  wire [M-1:0] mshr_respond;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [M-1:0] mshr_merge_ok;
  wire mshr_free_any;
  wire [MSHR_W-1:0] mshr_free_idx;
  wire mshr_fill_room;
  wire [M-1:0] mshr_cpl_req;
  wire [LINE_W-1:0] mshr_cpl_data;
  wire [LINE_WORDS-1:0] mshr_cpl_poison;
  wire mshr_cpl_grant;
  wire mshr_cpl_respond;
  wire mshr_cpl_nodata;
  wire mshr_cpl_refetched;
  wire [STATE_W-1:0] mshr_cpl_state;
  /* verilator lint_off UNUSEDSIGNAL */
  // The completion fields that lt_tagpipe already holds are left for the bound checkers.
  wire [CORE_W-1:0] mshr_cpl_core;
  wire [TXN_W-1:0] mshr_cpl_txn;
  wire [REQ_OP_W-1:0] mshr_cpl_opcode;
  wire [MSHR_KIND_W-1:0] mshr_cpl_kind;
  wire [LA_W-1:0] mshr_cpl_addr;
  wire [WAY_W-1:0] mshr_cpl_way;
  wire [PART_W-1:0] mshr_cpl_part;
  wire [NUM_CORES-1:0] mshr_cpl_probe_cores;
  wire mshr_cpl_probe_type;
  wire mshr_cpl_compack;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MERGE_MAX-1:0] mshr_cpl_ack_valid;
  wire [MERGE_MAX*CORE_W-1:0] mshr_cpl_ack_core;
  wire [MERGE_MAX*TXN_W-1:0] mshr_cpl_ack_txn;
  reg [ACK_LIST_W-1:0] mshr_cpl_acks;
  wire [PROT_ERR_W-1:0] mshr_prot_err;
  wire mshr_probe_valid;
  wire mshr_probe_ready;
  wire [PRB_ISSUER_W-1:0] mshr_probe_issuer;
  wire [NUM_CORES-1:0] mshr_probe_cores;
  wire mshr_probe_type;
  wire [LA_W-1:0] mshr_probe_addr;
  wire mshr_wake_valid;
  wire [SLOT_W-1:0] mshr_wake_slot;
  wire tp_wake_take;

  wire tp_mshr_alloc_t4;
  wire [MSHR_W-1:0] tp_mshr_alloc_idx_t4;
  wire [MSHR_KIND_W-1:0] tp_mshr_alloc_kind_t4;
  wire tp_mshr_alloc_fetch_t4;
  wire [FREQ_OP_W-1:0] tp_mshr_alloc_fop_t4;
  wire [CORE_W-1:0] tp_mshr_alloc_core_t4;
  wire [TXN_W-1:0] tp_mshr_alloc_txn_t4;
  wire [REQ_OP_W-1:0] tp_mshr_alloc_opcode_t4;
  /* verilator lint_off UNUSEDSIGNAL */
  // lt_mshr takes no slot number, because a primary request leaves the request buffer.
  wire [SLOT_W-1:0] tp_mshr_alloc_slot_t4;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PART_W-1:0] tp_mshr_alloc_part_t4;
  wire [LA_W-1:0] tp_mshr_alloc_addr_t4;
  wire [WAY_W-1:0] tp_mshr_alloc_way_t4;
  wire tp_mshr_alloc_victim_valid_t4;
  wire [WBB_IDX_W-1:0] tp_mshr_alloc_victim_idx_t4;
  wire [NUM_CORES-1:0] tp_mshr_alloc_probe_cores_t4;
  wire tp_mshr_alloc_probe_type_t4;
  wire [LINE_W-1:0] tp_mshr_alloc_data_t4;
  wire [LINE_W/8-1:0] tp_mshr_alloc_mask_t4;
  wire [LINE_WORDS-1:0] tp_mshr_alloc_poison_t4;
  wire [STATE_W-1:0] tp_mshr_alloc_pre_state_t4;
  wire tp_mshr_alloc_grant_t4;
  wire tp_mshr_merge_t4;
  wire [MSHR_W-1:0] tp_mshr_merge_idx_t4;
  wire [CORE_W-1:0] tp_mshr_merge_core_t4;
  wire [TXN_W-1:0] tp_mshr_merge_txn_t4;
  wire [LINE_W-1:0] tp_mshr_merge_data_t4;
  wire [LINE_W/8-1:0] tp_mshr_merge_mask_t4;
  wire [LINE_WORDS-1:0] tp_mshr_merge_poison_t4;
  wire tp_mshr_snoop_inv_t4;
  wire [MSHR_W-1:0] tp_mshr_snoop_inv_idx_t4;
  wire tp_mshr_cpl_t0;
  wire [MSHR_W-1:0] tp_mshr_cpl_idx_t0;
  wire tp_mshr_cpl_t4;
  wire [MSHR_W-1:0] tp_mshr_cpl_idx_t4;
  wire tp_mshr_cpl_present_t4;
  wire tp_park_t4;
  wire [SLOT_W-1:0] tp_park_slot_t4;
  wire [LA_W-1:0] tp_park_addr_t4;
  wire [WAKE_W-1:0] tp_park_wake_t4;
  wire [MSHR_W-1:0] tp_park_mshr_t4;
  wire [WBB_IDX_W-1:0] tp_park_wbb_t4;
  wire tp_replay_t4;
  wire [SLOT_W-1:0] tp_replay_slot_t4;
  wire tp_snp_done_t4;
  wire [NUM_SLOTS-1:0] tp_rb_busy;

  // Data pipe
  wire [DAT_FREE_W-1:0] dat_free;
  wire [DAT_BUSY_N-1:0] dat_busy_valid;
  wire [DAT_BUSY_N*SET_W-1:0] dat_busy_set;
  wire dat_done_valid;
  wire [SLOT_W-1:0] dat_done_slot;
  wire dat_recover_valid;
  wire [SLOT_W-1:0] dat_recover_slot;
  wire tp_dop_valid_t4;
  wire [DOP_W-1:0] tp_dop_kind_t4;
  wire [SET_W-1:0] tp_dop_set_t4;
  wire [WAY_W-1:0] tp_dop_way_t4;
  wire [SLOT_W-1:0] tp_dop_slot_t4;
  wire [CORE_W-1:0] tp_dop_core_t4;
  wire [TXN_W-1:0] tp_dop_txn_t4;
  wire tp_dop_grant_t4;
  wire tp_dop_respond_t4;
  wire tp_dop_upgrade_t4;
  wire tp_dop_ack_t4;
  wire tp_dop_dirty_t4;
  wire [LA_W-1:0] tp_dop_addr_t4;
  wire [IDX_W-1:0] tp_dop_idx_t4;
  wire [LINE_W-1:0] tp_dop_data_t4;
  wire [LINE_W/8-1:0] tp_dop_mask_t4;
  wire [LINE_WORDS-1:0] tp_dop_poison_t4;
  wire [ACK_LIST_W-1:0] tp_dop_acks_t4;
  wire dat_victim_valid;
  wire [WBB_IDX_W-1:0] dat_victim_idx;
  wire [LINE_W-1:0] dat_victim_data;
  wire [LINE_WORDS-1:0] dat_victim_poison;
  wire dat_mshr_valid;
  wire [MSHR_W-1:0] dat_mshr_idx;
  wire [LINE_W-1:0] dat_mshr_data;
  wire [LINE_WORDS-1:0] dat_mshr_poison;
  wire dat_mshr_dbe;
  wire ev_snp_data_valid;
  wire [SNP_ENTRY_W-1:0] ev_snp_data_entry;
  wire [LINE_W-1:0] ev_snp_data;
  wire [LINE_WORDS-1:0] ev_snp_data_poison;
  wire dat_ev_snp_ready;
  wire dat_err_valid;
  wire [SET_W-1:0] dat_err_set;
  wire [WAY_W-1:0] dat_err_way;
  wire [LINE_WORDS-1:0] dat_err_sbe;
  wire [LINE_WORDS-1:0] dat_err_dbe;
  wire [LINE_WORDS*DATA_WORD_ECC_W-1:0] dat_err_syndrome;
  wire dat_err_recovered;
  wire [READS_W-1:0] dat_reads_pending;

  // Victims and the WBB
  wire [NUM_WAYS-1:0] tp_valid_ways_t3;
  wire [NUM_WAYS-1:0] tp_locked_ways_t3;
  wire [NUM_WAYS-1:0] tp_alloc_mask_t3;
  wire [WAY_W-1:0] ev_victim_way_t3;
  wire ev_victim_ok_t3;
  wire tp_plru_touch_t4;
  wire [SET_W-1:0] tp_plru_set_t4;
  wire [WAY_W-1:0] tp_plru_way_t4;
  wire [WBB_ENTRIES-1:0] ev_cam_hit_t1;
  wire ev_free_any;
  wire [WBB_IDX_W-1:0] ev_free_idx;
  wire [WBB_ENTRIES-1:0] ev_probing;
  wire [WBB_ENTRIES-1:0] ev_dirty;
  wire [WBB_ENTRIES-1:0] ev_probe_done;
  wire [WBB_ENTRIES-1:0] ev_release_pulse;
  wire [WBB_ENTRIES-1:0] ev_release_external;
  wire tp_wbb_alloc_t4;
  wire [WBB_IDX_W-1:0] tp_wbb_alloc_idx_t4;
  wire [LA_W-1:0] tp_wbb_alloc_addr_t4;
  wire tp_wbb_alloc_dirty_t4;
  wire tp_wbb_alloc_drop_t4;
  wire [NUM_CORES-1:0] tp_wbb_alloc_probe_cores_t4;
  wire [WBB_KIND_W-1:0] tp_wbb_alloc_kind_t4;
  wire tp_wbb_snoop_t4;
  wire [WBB_IDX_W-1:0] tp_wbb_snoop_idx_t4;
  wire [SNP_ENTRY_W-1:0] tp_wbb_snoop_entry_t4;
  wire tp_wbb_snoop_type_t4;
  wire [PROT_ERR_W-1:0] ev_prot_err;
  wire ev_err_valid;
  wire [ERR_CLASS_W-1:0] ev_err_class;
  /* verilator lint_off UNUSEDSIGNAL */
  // A PLRU error belongs to the pass at T4, whose set comes with the pass record.
  wire [SET_W-1:0] ev_err_set;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] ev_err_syndrome;

  // Tag pipeline errors
  wire tp_err_valid_t4;
  wire [SET_W-1:0] tp_err_set_t4;
  wire [NUM_WAYS-1:0] tp_err_tag_sbe_t4;
  wire [NUM_WAYS-1:0] tp_err_tag_dbe_t4;
  wire [NUM_WAYS-1:0] tp_err_dir_sbe_t4;
  wire [NUM_WAYS-1:0] tp_err_dir_dbe_t4;
  wire [NUM_WAYS*TAG_ECC_W-1:0] tp_err_tag_syn_t4;
  wire [NUM_WAYS*DIR_ECC_W-1:0] tp_err_dir_syn_t4;
  wire tp_pay_err_valid_t5;
  wire [SET_W-1:0] tp_pay_err_set_t5;
  wire [LINE_WORDS-1:0] tp_pay_err_sbe_t5;
  wire [LINE_WORDS-1:0] tp_pay_err_dbe_t5;
  wire [LINE_WORDS*PAYLOAD_WORD_ECC_W-1:0] tp_pay_err_syn_t5;
  wire [2:0] tp_pipe_count;

  integer merge;

  // Maintenance, clean and scrub recovery between the pipeline, the WBB and the data pipe
  wire tp_mnt_recover_valid;
  wire [SET_W-1:0] tp_mnt_recover_set;
  wire [WAY_W-1:0] tp_mnt_recover_way;
  wire tp_mnt_recover_ready;
  wire [WBB_ENTRIES-1:0] ev_clean;
  wire [WBB_ENTRIES*LA_W-1:0] ev_clean_addr;
  wire [WBB_ENTRIES*WAY_W-1:0] ev_clean_way;
  wire ev_clean_wake;
  wire [IPASS_KIND_W-1:0] ev_ipass_kind;
  wire [WBB_IDX_W-1:0] ev_ipass_idx;
  wire [LA_W-1:0] ev_ipass_addr;
  wire [LINE_W-1:0] ev_pass_data_t4;
  wire [LINE_WORDS-1:0] ev_pass_poison_t4;
  wire ev_pass_rebuild_t4;
  wire ev_pass_merge_data_t4;
  wire ev_mnt_pending;
  wire ev_mnt_wb_sent;
  wire tp_dop_scrub_t4;
  wire [WAY_W-1:0] tp_wbb_alloc_way_t4;
  wire tp_wbb_alloc_mnt_t4;
  wire tp_wbb_alloc_rebuild_t4;
  wire tp_rec_push_t4;
  wire [SET_W-1:0] tp_rec_set_t4;
  wire [NUM_WAYS-1:0] tp_rec_ways_t4;
  wire tp_rec_pass_t4;
  wire [WAY_W-1:0] tp_rec_way_t4;
  wire [NUM_WAYS-1:0] tp_rec_found_t4;
  wire tp_rec_alloc_t4;
  wire tp_rec_hold;
  wire dr_room;
  wire dr_valid;
  wire dr_rsv;
  wire [SET_W-1:0] dr_set;
  wire [WAY_W-1:0] dr_way;
  wire tp_wbb_cancel_t4;
  wire [WBB_IDX_W-1:0] tp_wbb_cancel_idx_t4;
  wire tp_ipass_done_t4;
  wire tp_wbb_merged_t4;
  wire tp_wbb_finish_t4;
  wire [WBB_IDX_W-1:0] tp_wbb_pass_idx_t4;
  wire dat_scrub_recover_valid;
  wire [SET_W-1:0] dat_scrub_recover_set;
  wire [WAY_W-1:0] dat_scrub_recover_way;

  wire tp_pass_hold;
  wire tp_mnt_pending;

  assign bk_mnt_wb_sent = ev_mnt_wb_sent;
  assign bk_mnt_pending = tp_mnt_pending || ev_mnt_pending;

  // Pack the merged-store acks as {valid, core, txn}
  always @(*) begin
    for (merge = 0; merge < MERGE_MAX; merge = merge + 1) begin
      mshr_cpl_acks[merge*ACK_ENTRY_W+:ACK_ENTRY_W] = {
        mshr_cpl_ack_valid[merge],
        mshr_cpl_ack_core[merge*CORE_W+:CORE_W],
        mshr_cpl_ack_txn[merge*TXN_W+:TXN_W]
      };
    end
  end

  lt_tagpipe #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .BANK_ID(BANK_ID),
      .DAT_BUSY_N(DAT_BUSY_N)
  ) u_tagpipe (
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
      .bk_slot_return(bk_slot_return),
      .bk_snp_valid(bk_snp_valid),
      .bk_snp_ready(bk_snp_ready),
      .bk_snp_entry(bk_snp_entry),
      .bk_snp_kind(bk_snp_kind),
      .bk_snp_type(bk_snp_type),
      .bk_snp_addr(bk_snp_addr),
      .bk_snp_l1_dirty(bk_snp_l1_dirty),
      .bk_snp_data(bk_snp_data),
      .bk_snp_poison(bk_snp_poison),
      .bk_snp_result_valid(bk_snp_result_valid),
      .bk_snp_result_entry(bk_snp_result_entry),
      .bk_snp_result_code(bk_snp_result_code),
      .bk_snp_result_state(bk_snp_result_state),
      .bk_snp_result_data(bk_snp_result_data),
      .bk_snp_wake(bk_snp_wake),
      .bk_eff_mask(bk_eff_mask),
      .bk_init_done(bk_init_done),
      .bk_evt_valid(bk_evt_valid),
      .bk_evt_part(bk_evt_part),
      .bk_evt_hit(bk_evt_hit),
      .bk_evt_miss(bk_evt_miss),
      .bk_evt_core(bk_evt_core),
      .bk_evt_addr(bk_evt_addr),
      .bk_evt_evict_valid(bk_evt_evict_valid),
      .bk_evt_evict_owner(bk_evt_evict_owner),
      .bk_evt_evict_part(bk_evt_evict_part),
      .bk_ifill_valid(bk_ifill_valid),
      .bk_ifill_part(bk_ifill_part),
      .bk_ifill_addr(bk_ifill_addr),
      .bk_ifill_evt_valid(bk_ifill_evt_valid),
      .bk_ifill_evt_outcome(bk_ifill_evt_outcome),
      .bk_ifill_evt_part(bk_ifill_evt_part),
      .bk_ifill_evt_src(bk_ifill_evt_src),
      .bk_ifill_qdrop(bk_ifill_qdrop),
      .bk_pfill_valid(bk_pfill_valid),
      .bk_pfill_part(bk_pfill_part),
      .bk_pfill_addr(bk_pfill_addr),
      .bk_pfill_qdrop(bk_pfill_qdrop),
      .bk_pref_busy(bk_pref_busy),
      .csr_pref_enable(csr_pref_enable),
      .bk_pref_rpt_valid(bk_pref_rpt_valid),
      .bk_pref_rpt_pop(bk_pref_rpt_pop),
      .bk_pref_rpt_addr(bk_pref_rpt_addr),
      .bk_pref_rpt_part(bk_pref_rpt_part),
      .bk_pref_hit_valid(bk_pref_hit_valid),
      .bk_pref_hit_part(bk_pref_hit_part),
      .bk_pref_rdrop_valid(bk_pref_rdrop_valid),
      .bk_pref_rdrop_part(bk_pref_rdrop_part),
      .bk_mnt_valid(bk_mnt_valid),
      .bk_mnt_ready(bk_mnt_ready),
      .bk_mnt_op(bk_mnt_op),
      .bk_mnt_by_addr(bk_mnt_by_addr),
      .bk_mnt_addr(bk_mnt_addr),
      .bk_mnt_set(bk_mnt_set),
      .bk_mnt_way(bk_mnt_way),
      .bk_mnt_part_en(bk_mnt_part_en),
      .bk_mnt_part(bk_mnt_part),
      .bk_mnt_res_valid(bk_mnt_res_valid),
      .bk_mnt_res_code(bk_mnt_res_code),
      .bk_mnt_pending(tp_mnt_pending),
      .bk_scrub_valid(bk_scrub_valid),
      .bk_scrub_ready(bk_scrub_ready),
      .bk_scrub_set(bk_scrub_set),
      .bk_scrub_way(bk_scrub_way),
      .bk_way_enable(bk_way_enable),
      .tp_mnt_recover_valid(tp_mnt_recover_valid),
      .tp_mnt_recover_ready(tp_mnt_recover_ready),
      .tp_mnt_recover_set(tp_mnt_recover_set),
      .tp_mnt_recover_way(tp_mnt_recover_way),
      .tp_pass_hold(tp_pass_hold),
      .ev_clean(ev_clean),
      .ev_clean_addr(ev_clean_addr),
      .ev_clean_way(ev_clean_way),
      .ev_clean_wake(ev_clean_wake),
      .ev_ipass_kind(ev_ipass_kind),
      .ev_ipass_idx(ev_ipass_idx),
      .ev_ipass_addr(ev_ipass_addr),
      .ev_pass_data_t4(ev_pass_data_t4),
      .ev_pass_poison_t4(ev_pass_poison_t4),
      .ev_pass_rebuild_t4(ev_pass_rebuild_t4),
      .ev_pass_merge_data_t4(ev_pass_merge_data_t4),
      .mshr_cpl_refetched(mshr_cpl_refetched),
      .tp_dop_scrub_t4(tp_dop_scrub_t4),
      .tp_wbb_alloc_way_t4(tp_wbb_alloc_way_t4),
      .tp_wbb_alloc_mnt_t4(tp_wbb_alloc_mnt_t4),
      .tp_wbb_alloc_rebuild_t4(tp_wbb_alloc_rebuild_t4),
      .tp_rec_push_t4(tp_rec_push_t4),
      .tp_rec_set_t4(tp_rec_set_t4),
      .tp_rec_ways_t4(tp_rec_ways_t4),
      .tp_rec_pass_t4(tp_rec_pass_t4),
      .tp_rec_way_t4(tp_rec_way_t4),
      .tp_rec_found_t4(tp_rec_found_t4),
      .tp_rec_alloc_t4(tp_rec_alloc_t4),
      .tp_rec_hold(tp_rec_hold),
      .tp_wbb_cancel_t4(tp_wbb_cancel_t4),
      .tp_wbb_cancel_idx_t4(tp_wbb_cancel_idx_t4),
      .tp_ipass_done_t4(tp_ipass_done_t4),
      .tp_wbb_merged_t4(tp_wbb_merged_t4),
      .tp_wbb_finish_t4(tp_wbb_finish_t4),
      .tp_wbb_pass_idx_t4(tp_wbb_pass_idx_t4),
      .tp_err_valid_t4(tp_err_valid_t4),
      .tp_err_set_t4(tp_err_set_t4),
      .tp_err_tag_sbe_t4(tp_err_tag_sbe_t4),
      .tp_err_tag_dbe_t4(tp_err_tag_dbe_t4),
      .tp_err_dir_sbe_t4(tp_err_dir_sbe_t4),
      .tp_err_dir_dbe_t4(tp_err_dir_dbe_t4),
      .tp_err_tag_syn_t4(tp_err_tag_syn_t4),
      .tp_err_dir_syn_t4(tp_err_dir_syn_t4),
      .tp_pay_err_valid_t5(tp_pay_err_valid_t5),
      .tp_pay_err_set_t5(tp_pay_err_set_t5),
      .tp_pay_err_sbe_t5(tp_pay_err_sbe_t5),
      .tp_pay_err_dbe_t5(tp_pay_err_dbe_t5),
      .tp_pay_err_syn_t5(tp_pay_err_syn_t5),
      .tp_pipe_count(tp_pipe_count),
      .tp_init_valid(tp_init_valid),
      .tp_init_set(tp_init_set),
      .tp_rd_en_t1(tp_rd_en_t1),
      .tp_rd_set_t1(tp_rd_set_t1),
      .tp_cam_addr_t1(tp_cam_addr_t1),
      .mshr_cam_hit_t1(mshr_cam_hit_t1),
      .ev_cam_hit_t1(ev_cam_hit_t1),
      .dir_entry_t3(dir_entry_t3),
      .dir_sbe_t3(dir_sbe_t3),
      .dir_dbe_t3(dir_dbe_t3),
      .dir_syndrome_t3(dir_syndrome_t3),
      .dir_probe_done(dir_probe_done),
      .dir_prior_state(dir_prior_state),
      .tp_dir_wr_t4(tp_dir_wr_t4),
      .tp_dir_wr_set_t4(tp_dir_wr_set_t4),
      .tp_dir_wr_row_t4(tp_dir_wr_row_t4),
      .tp_probe_t4(tp_probe_t4),
      .tp_probe_issuer_t4(tp_probe_issuer_t4),
      .tp_probe_cores_t4(tp_probe_cores_t4),
      .tp_probe_type_t4(tp_probe_type_t4),
      .tp_probe_addr_t4(tp_probe_addr_t4),
      .mshr_state(mshr_state),
      .mshr_merge_ok(mshr_merge_ok),
      .mshr_free_any(mshr_free_any),
      .mshr_free_idx(mshr_free_idx),
      .mshr_fill_room(mshr_fill_room),
      .mshr_cpl_req(mshr_cpl_req),
      .mshr_cpl_data(mshr_cpl_data),
      .mshr_cpl_poison(mshr_cpl_poison),
      .mshr_cpl_grant(mshr_cpl_grant),
      .mshr_cpl_respond(mshr_cpl_respond),
      .mshr_cpl_acks(mshr_cpl_acks),
      .mshr_cpl_state(mshr_cpl_state),
      .mshr_wake_valid(mshr_wake_valid),
      .mshr_wake_slot(mshr_wake_slot),
      .tp_wake_take(tp_wake_take),
      .tp_mshr_alloc_t4(tp_mshr_alloc_t4),
      .tp_mshr_alloc_idx_t4(tp_mshr_alloc_idx_t4),
      .tp_mshr_alloc_kind_t4(tp_mshr_alloc_kind_t4),
      .tp_mshr_alloc_fetch_t4(tp_mshr_alloc_fetch_t4),
      .tp_mshr_alloc_fop_t4(tp_mshr_alloc_fop_t4),
      .tp_mshr_alloc_core_t4(tp_mshr_alloc_core_t4),
      .tp_mshr_alloc_txn_t4(tp_mshr_alloc_txn_t4),
      .tp_mshr_alloc_opcode_t4(tp_mshr_alloc_opcode_t4),
      .tp_mshr_alloc_slot_t4(tp_mshr_alloc_slot_t4),
      .tp_mshr_alloc_part_t4(tp_mshr_alloc_part_t4),
      .tp_mshr_alloc_addr_t4(tp_mshr_alloc_addr_t4),
      .tp_mshr_alloc_way_t4(tp_mshr_alloc_way_t4),
      .tp_mshr_alloc_victim_valid_t4(tp_mshr_alloc_victim_valid_t4),
      .tp_mshr_alloc_victim_idx_t4(tp_mshr_alloc_victim_idx_t4),
      .tp_mshr_alloc_probe_cores_t4(tp_mshr_alloc_probe_cores_t4),
      .tp_mshr_alloc_probe_type_t4(tp_mshr_alloc_probe_type_t4),
      .tp_mshr_alloc_data_t4(tp_mshr_alloc_data_t4),
      .tp_mshr_alloc_mask_t4(tp_mshr_alloc_mask_t4),
      .tp_mshr_alloc_poison_t4(tp_mshr_alloc_poison_t4),
      .tp_mshr_alloc_pre_state_t4(tp_mshr_alloc_pre_state_t4),
      .tp_mshr_alloc_grant_t4(tp_mshr_alloc_grant_t4),
      .tp_mshr_merge_t4(tp_mshr_merge_t4),
      .tp_mshr_merge_idx_t4(tp_mshr_merge_idx_t4),
      .tp_mshr_merge_core_t4(tp_mshr_merge_core_t4),
      .tp_mshr_merge_txn_t4(tp_mshr_merge_txn_t4),
      .tp_mshr_merge_data_t4(tp_mshr_merge_data_t4),
      .tp_mshr_merge_mask_t4(tp_mshr_merge_mask_t4),
      .tp_mshr_merge_poison_t4(tp_mshr_merge_poison_t4),
      .tp_mshr_snoop_inv_t4(tp_mshr_snoop_inv_t4),
      .tp_mshr_snoop_inv_idx_t4(tp_mshr_snoop_inv_idx_t4),
      .tp_mshr_cpl_t0(tp_mshr_cpl_t0),
      .tp_mshr_cpl_idx_t0(tp_mshr_cpl_idx_t0),
      .tp_mshr_cpl_t4(tp_mshr_cpl_t4),
      .tp_mshr_cpl_idx_t4(tp_mshr_cpl_idx_t4),
      .tp_mshr_cpl_present_t4(tp_mshr_cpl_present_t4),
      .mshr_cpl_nodata(mshr_cpl_nodata),
      .tp_park_t4(tp_park_t4),
      .tp_park_slot_t4(tp_park_slot_t4),
      .tp_park_addr_t4(tp_park_addr_t4),
      .tp_park_wake_t4(tp_park_wake_t4),
      .tp_park_mshr_t4(tp_park_mshr_t4),
      .tp_park_wbb_t4(tp_park_wbb_t4),
      .tp_replay_t4(tp_replay_t4),
      .tp_replay_slot_t4(tp_replay_slot_t4),
      .tp_snp_done_t4(tp_snp_done_t4),
      .tp_rb_busy(tp_rb_busy),
      .dat_free(dat_free),
      .dat_busy_valid(dat_busy_valid),
      .dat_busy_set(dat_busy_set),
      .dat_done_valid(dat_done_valid),
      .dat_done_slot(dat_done_slot),
      .dat_recover_valid(dat_recover_valid),
      .dat_recover_slot(dat_recover_slot),
      .tp_dop_valid_t4(tp_dop_valid_t4),
      .tp_dop_kind_t4(tp_dop_kind_t4),
      .tp_dop_set_t4(tp_dop_set_t4),
      .tp_dop_way_t4(tp_dop_way_t4),
      .tp_dop_slot_t4(tp_dop_slot_t4),
      .tp_dop_core_t4(tp_dop_core_t4),
      .tp_dop_txn_t4(tp_dop_txn_t4),
      .tp_dop_grant_t4(tp_dop_grant_t4),
      .tp_dop_respond_t4(tp_dop_respond_t4),
      .tp_dop_upgrade_t4(tp_dop_upgrade_t4),
      .tp_dop_ack_t4(tp_dop_ack_t4),
      .tp_dop_dirty_t4(tp_dop_dirty_t4),
      .tp_dop_addr_t4(tp_dop_addr_t4),
      .tp_dop_idx_t4(tp_dop_idx_t4),
      .tp_dop_data_t4(tp_dop_data_t4),
      .tp_dop_mask_t4(tp_dop_mask_t4),
      .tp_dop_poison_t4(tp_dop_poison_t4),
      .tp_dop_acks_t4(tp_dop_acks_t4),
      .tp_valid_ways_t3(tp_valid_ways_t3),
      .tp_locked_ways_t3(tp_locked_ways_t3),
      .tp_alloc_mask_t3(tp_alloc_mask_t3),
      .ev_victim_way_t3(ev_victim_way_t3),
      .ev_victim_ok_t3(ev_victim_ok_t3),
      .tp_plru_touch_t4(tp_plru_touch_t4),
      .tp_plru_set_t4(tp_plru_set_t4),
      .tp_plru_way_t4(tp_plru_way_t4),
      .ev_free_any(ev_free_any),
      .ev_free_idx(ev_free_idx),
      .ev_probing(ev_probing),
      .ev_dirty(ev_dirty),
      .ev_release_pulse(ev_release_pulse),
      .ev_release_external(ev_release_external),
      .tp_wbb_alloc_t4(tp_wbb_alloc_t4),
      .tp_wbb_alloc_idx_t4(tp_wbb_alloc_idx_t4),
      .tp_wbb_alloc_addr_t4(tp_wbb_alloc_addr_t4),
      .tp_wbb_alloc_dirty_t4(tp_wbb_alloc_dirty_t4),
      .tp_wbb_alloc_drop_t4(tp_wbb_alloc_drop_t4),
      .tp_wbb_alloc_probe_cores_t4(tp_wbb_alloc_probe_cores_t4),
      .tp_wbb_alloc_kind_t4(tp_wbb_alloc_kind_t4),
      .tp_wbb_snoop_t4(tp_wbb_snoop_t4),
      .tp_wbb_snoop_idx_t4(tp_wbb_snoop_idx_t4),
      .tp_wbb_snoop_entry_t4(tp_wbb_snoop_entry_t4),
      .tp_wbb_snoop_type_t4(tp_wbb_snoop_type_t4)
  );

  lt_dir #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_dir (
      .clk(clk),
      .rst_n(rst_n),
      .tp_init_valid(tp_init_valid),
      .tp_init_set(tp_init_set),
      .tp_rd_en_t1(tp_rd_en_t1),
      .tp_rd_set_t1(tp_rd_set_t1),
      .dir_entry_t3(dir_entry_t3),
      .dir_sbe_t3(dir_sbe_t3),
      .dir_dbe_t3(dir_dbe_t3),
      .dir_syndrome_t3(dir_syndrome_t3),
      .tp_dir_wr_t4(tp_dir_wr_t4),
      .tp_dir_wr_set_t4(tp_dir_wr_set_t4),
      .tp_dir_wr_row_t4(tp_dir_wr_row_t4),
      .tp_probe_t4(tp_probe_t4),
      .tp_probe_issuer_t4(tp_probe_issuer_t4),
      .tp_probe_cores_t4(tp_probe_cores_t4),
      .tp_probe_type_t4(tp_probe_type_t4),
      .tp_probe_addr_t4(tp_probe_addr_t4),
      .mshr_probe_valid(mshr_probe_valid),
      .mshr_probe_ready(mshr_probe_ready),
      .mshr_probe_issuer(mshr_probe_issuer),
      .mshr_probe_cores(mshr_probe_cores),
      .mshr_probe_type(mshr_probe_type),
      .mshr_probe_addr(mshr_probe_addr),
      .bk_prb_valid(bk_prb_valid),
      .bk_prb_ready(bk_prb_ready),
      .bk_prb_cores(bk_prb_cores),
      .bk_prb_type(bk_prb_type),
      .bk_prb_issuer(bk_prb_issuer),
      .bk_prb_addr(bk_prb_addr),
      .bk_pack_valid(bk_pack_valid),
      .bk_pack_issuer(bk_pack_issuer),
      .bk_pack_state(bk_pack_state),
      .bk_pack_data(bk_pack_data),
      .bk_pack_poison(bk_pack_poison),
      .dir_pack_valid(dir_pack_valid),
      .dir_pack_issuer(dir_pack_issuer),
      .dir_pack_state(dir_pack_state),
      .dir_pack_data(dir_pack_data),
      .dir_pack_poison(dir_pack_poison),
      .dir_probe_done(dir_probe_done),
      .dir_prior_state(dir_prior_state),
      .bk_snp_pack_valid(bk_snp_pack_valid),
      .bk_snp_pack_entry(bk_snp_pack_entry),
      .bk_snp_pack_data(bk_snp_pack_data),
      .bk_snp_pack_poison(bk_snp_pack_poison),
      .bk_snp_probe_done(bk_snp_probe_done),
      .dir_prot_err(dir_prot_err)
  );

  lt_mshr #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .BANK_ID(BANK_ID)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .tp_cam_addr_t1(tp_cam_addr_t1),
      .mshr_cam_hit_t1(mshr_cam_hit_t1),
      .mshr_rq_cam_hit_t1(mshr_rq_cam_hit_t1),
      .mshr_valid(mshr_valid),
      .mshr_state(mshr_state),
      .mshr_kind(mshr_kind),
      .mshr_way(mshr_way),
      .mshr_set(mshr_set),
      .mshr_addr(mshr_addr),
      .mshr_core(mshr_core),
      .mshr_respond(mshr_respond),
      .mshr_merge_ok(mshr_merge_ok),
      .mshr_free_any(mshr_free_any),
      .mshr_free_idx(mshr_free_idx),
      .mshr_fill_room(mshr_fill_room),
      .rec_wait(dr_valid),
      .rec_alloc_t4(tp_rec_alloc_t4),
      .rec_rsv(dr_rsv),
      .tp_mshr_alloc_t4(tp_mshr_alloc_t4),
      .tp_mshr_alloc_idx_t4(tp_mshr_alloc_idx_t4),
      .tp_mshr_alloc_kind_t4(tp_mshr_alloc_kind_t4),
      .tp_mshr_alloc_fop_valid_t4(tp_mshr_alloc_fetch_t4),
      .tp_mshr_alloc_fop_t4(tp_mshr_alloc_fop_t4),
      .tp_mshr_alloc_core_t4(tp_mshr_alloc_core_t4),
      .tp_mshr_alloc_txn_t4(tp_mshr_alloc_txn_t4),
      .tp_mshr_alloc_opcode_t4(tp_mshr_alloc_opcode_t4),
      .tp_mshr_alloc_part_t4(tp_mshr_alloc_part_t4),
      .tp_mshr_alloc_addr_t4(tp_mshr_alloc_addr_t4),
      .tp_mshr_alloc_way_t4(tp_mshr_alloc_way_t4),
      .tp_mshr_alloc_victim_valid_t4(tp_mshr_alloc_victim_valid_t4),
      .tp_mshr_alloc_victim_idx_t4(tp_mshr_alloc_victim_idx_t4),
      .tp_mshr_alloc_probe_cores_t4(tp_mshr_alloc_probe_cores_t4),
      .tp_mshr_alloc_probe_type_t4(tp_mshr_alloc_probe_type_t4),
      .tp_mshr_alloc_pre_state_t4(tp_mshr_alloc_pre_state_t4),
      .tp_mshr_alloc_grant_t4(tp_mshr_alloc_grant_t4),
      .tp_mshr_alloc_data_t4(tp_mshr_alloc_data_t4),
      .tp_mshr_alloc_mask_t4(tp_mshr_alloc_mask_t4),
      .tp_mshr_alloc_poison_t4(tp_mshr_alloc_poison_t4),
      .tp_mshr_merge_t4(tp_mshr_merge_t4),
      .tp_mshr_merge_idx_t4(tp_mshr_merge_idx_t4),
      .tp_mshr_merge_core_t4(tp_mshr_merge_core_t4),
      .tp_mshr_merge_txn_t4(tp_mshr_merge_txn_t4),
      .tp_mshr_merge_data_t4(tp_mshr_merge_data_t4),
      .tp_mshr_merge_mask_t4(tp_mshr_merge_mask_t4),
      .tp_mshr_merge_poison_t4(tp_mshr_merge_poison_t4),
      .tp_mshr_snoop_inv_t4(tp_mshr_snoop_inv_t4),
      .tp_mshr_snoop_inv_idx_t4(tp_mshr_snoop_inv_idx_t4),
      .mshr_cpl_req(mshr_cpl_req),
      .tp_mshr_cpl_t0(tp_mshr_cpl_t0),
      .tp_mshr_cpl_idx_t0(tp_mshr_cpl_idx_t0),
      .tp_mshr_cpl_t4(tp_mshr_cpl_t4),
      .tp_mshr_cpl_idx_t4(tp_mshr_cpl_idx_t4),
      .tp_mshr_cpl_present_t4(tp_mshr_cpl_present_t4),
      .mshr_cpl_data(mshr_cpl_data),
      .mshr_cpl_poison(mshr_cpl_poison),
      .mshr_cpl_grant(mshr_cpl_grant),
      .mshr_cpl_respond(mshr_cpl_respond),
      .mshr_cpl_nodata(mshr_cpl_nodata),
      .mshr_cpl_refetched(mshr_cpl_refetched),
      .mshr_cpl_state(mshr_cpl_state),
      .mshr_cpl_core(mshr_cpl_core),
      .mshr_cpl_txn(mshr_cpl_txn),
      .mshr_cpl_opcode(mshr_cpl_opcode),
      .mshr_cpl_kind(mshr_cpl_kind),
      .mshr_cpl_addr(mshr_cpl_addr),
      .mshr_cpl_way(mshr_cpl_way),
      .mshr_cpl_part(mshr_cpl_part),
      .mshr_cpl_probe_cores(mshr_cpl_probe_cores),
      .mshr_cpl_probe_type(mshr_cpl_probe_type),
      .mshr_cpl_compack(mshr_cpl_compack),
      .mshr_cpl_ack_valid(mshr_cpl_ack_valid),
      .mshr_cpl_ack_core(mshr_cpl_ack_core),
      .mshr_cpl_ack_txn(mshr_cpl_ack_txn),
      .dir_pack_valid(dir_pack_valid),
      .dir_pack_issuer(dir_pack_issuer),
      .dir_pack_state(dir_pack_state),
      .dir_pack_data(dir_pack_data),
      .dir_pack_poison(dir_pack_poison),
      .dir_probe_done(dir_probe_done),
      .mshr_probe_valid(mshr_probe_valid),
      .mshr_probe_ready(mshr_probe_ready),
      .mshr_probe_issuer(mshr_probe_issuer),
      .mshr_probe_cores(mshr_probe_cores),
      .mshr_probe_type(mshr_probe_type),
      .mshr_probe_addr(mshr_probe_addr),
      .dat_mshr_valid(dat_mshr_valid),
      .dat_mshr_idx(dat_mshr_idx),
      .dat_mshr_data(dat_mshr_data),
      .dat_mshr_poison(dat_mshr_poison),
      .dat_mshr_dbe(dat_mshr_dbe),
      .ev_probe_done(ev_probe_done),
      .ev_release_pulse(ev_release_pulse),
      .bk_rd_valid(bk_rd_valid),
      .bk_rd_ready(bk_rd_ready),
      .bk_rd_opcode(bk_rd_opcode),
      .bk_rd_mshr(bk_rd_mshr),
      .bk_rd_addr(bk_rd_addr),
      .bk_fill_valid(bk_fill_valid),
      .bk_fill_mshr(bk_fill_mshr),
      .bk_fill_resp(bk_fill_resp),
      .bk_fill_beat(bk_fill_beat),
      .bk_fill_data(bk_fill_data),
      .bk_fill_poison(bk_fill_poison),
      .bk_compack_valid(bk_compack_valid),
      .bk_compack_ready(bk_compack_ready),
      .bk_compack_mshr(bk_compack_mshr),
      .mshr_prot_err(mshr_prot_err),
      .tp_park_t4(tp_park_t4),
      .tp_park_slot_t4(tp_park_slot_t4),
      .tp_park_addr_t4(tp_park_addr_t4),
      .tp_park_wake_t4(tp_park_wake_t4),
      .tp_park_mshr_t4(tp_park_mshr_t4),
      .tp_park_wbb_t4(tp_park_wbb_t4),
      .tp_replay_t4(tp_replay_t4),
      .tp_replay_slot_t4(tp_replay_slot_t4),
      .tp_snp_done_t4(tp_snp_done_t4),
      .tp_rb_busy(tp_rb_busy),
      .mshr_wake_valid(mshr_wake_valid),
      .mshr_wake_slot(mshr_wake_slot),
      .tp_wake_take(tp_wake_take)
  );

  lt_data #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .BANK_ID(BANK_ID)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .tp_dop_valid_t4(tp_dop_valid_t4),
      .tp_dop_kind_t4(tp_dop_kind_t4),
      .tp_dop_set_t4(tp_dop_set_t4),
      .tp_dop_way_t4(tp_dop_way_t4),
      .tp_dop_slot_t4(tp_dop_slot_t4),
      .tp_dop_core_t4(tp_dop_core_t4),
      .tp_dop_txn_t4(tp_dop_txn_t4),
      .tp_dop_grant_t4(tp_dop_grant_t4),
      .tp_dop_respond_t4(tp_dop_respond_t4),
      .tp_dop_upgrade_t4(tp_dop_upgrade_t4),
      .tp_dop_ack_t4(tp_dop_ack_t4),
      .tp_dop_dirty_t4(tp_dop_dirty_t4),
      .tp_dop_addr_t4(tp_dop_addr_t4),
      .tp_dop_idx_t4(tp_dop_idx_t4),
      .tp_dop_data_t4(tp_dop_data_t4),
      .tp_dop_mask_t4(tp_dop_mask_t4),
      .tp_dop_poison_t4(tp_dop_poison_t4),
      .tp_dop_acks_t4(tp_dop_acks_t4),
      .tp_dop_scrub_t4(tp_dop_scrub_t4),
      .dat_scrub_recover_valid(dat_scrub_recover_valid),
      .dat_scrub_recover_set(dat_scrub_recover_set),
      .dat_scrub_recover_way(dat_scrub_recover_way),
      .dat_free(dat_free),
      .dat_busy_valid(dat_busy_valid),
      .dat_busy_set(dat_busy_set),
      .dat_done_valid(dat_done_valid),
      .dat_done_slot(dat_done_slot),
      .dat_recover_valid(dat_recover_valid),
      .dat_recover_slot(dat_recover_slot),
      .bk_rsp_valid(bk_rsp_valid),
      .bk_rsp_core(bk_rsp_core),
      .bk_rsp_txn(bk_rsp_txn),
      .bk_rsp_upgrade(bk_rsp_upgrade),
      .bk_rsp_grant(bk_rsp_grant),
      .bk_rsp_addr(bk_rsp_addr),
      .bk_rsp_data(bk_rsp_data),
      .bk_rsp_poison(bk_rsp_poison),
      .bk_ack_valid(bk_ack_valid),
      .bk_ack_core(bk_ack_core),
      .bk_ack_txn(bk_ack_txn),
      .dat_victim_valid(dat_victim_valid),
      .dat_victim_idx(dat_victim_idx),
      .dat_victim_data(dat_victim_data),
      .dat_victim_poison(dat_victim_poison),
      .dat_mshr_valid(dat_mshr_valid),
      .dat_mshr_idx(dat_mshr_idx),
      .dat_mshr_data(dat_mshr_data),
      .dat_mshr_poison(dat_mshr_poison),
      .dat_mshr_dbe(dat_mshr_dbe),
      .ev_snp_data_valid(ev_snp_data_valid),
      .ev_snp_data_entry(ev_snp_data_entry),
      .ev_snp_data(ev_snp_data),
      .ev_snp_data_poison(ev_snp_data_poison),
      .dat_ev_snp_ready(dat_ev_snp_ready),
      .bk_snp_rdata_valid(bk_snp_rdata_valid),
      .bk_snp_rdata_entry(bk_snp_rdata_entry),
      .bk_snp_rdata(bk_snp_rdata),
      .bk_snp_rdata_poison(bk_snp_rdata_poison),
      .dat_err_valid(dat_err_valid),
      .dat_err_set(dat_err_set),
      .dat_err_way(dat_err_way),
      .dat_err_sbe(dat_err_sbe),
      .dat_err_dbe(dat_err_dbe),
      .dat_err_syndrome(dat_err_syndrome),
      .dat_err_recovered(dat_err_recovered),
      .dat_reads_pending(dat_reads_pending)
  );

  lt_evict #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .BANK_ID(BANK_ID)
  ) u_evict (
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
      .tp_ipass_done_t4(tp_ipass_done_t4),
      .ev_pass_data_t4(ev_pass_data_t4),
      .ev_pass_poison_t4(ev_pass_poison_t4),
      .ev_pass_rebuild_t4(ev_pass_rebuild_t4),
      .ev_pass_merge_data_t4(ev_pass_merge_data_t4),
      .ev_clean(ev_clean),
      .ev_clean_addr(ev_clean_addr),
      .ev_clean_way(ev_clean_way),
      .ev_clean_wake(ev_clean_wake),
      .ev_mnt_pending(ev_mnt_pending),
      .ev_mnt_wb_sent(ev_mnt_wb_sent),
      .ev_ipass_valid(tp_mnt_recover_valid),
      .dr_valid(dr_valid && dr_rsv),
      .dr_set(dr_set),
      .dr_way(dr_way),
      .tp_ipass_ready(tp_mnt_recover_ready),
      .ev_ipass_set(tp_mnt_recover_set),
      .ev_ipass_way(tp_mnt_recover_way),
      .ev_ipass_kind(ev_ipass_kind),
      .ev_ipass_idx(ev_ipass_idx),
      .ev_ipass_addr(ev_ipass_addr),
      .dat_scrub_recover_valid(dat_scrub_recover_valid),
      .dat_scrub_recover_set(dat_scrub_recover_set),
      .dat_scrub_recover_way(dat_scrub_recover_way),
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
      .ev_prot_err(ev_prot_err),
      .ev_err_valid(ev_err_valid),
      .ev_err_class(ev_err_class),
      .ev_err_set(ev_err_set),
      .ev_err_syndrome(ev_err_syndrome)
  );

  assign bk_prot_err = mshr_prot_err | ev_prot_err |
      ({{(PROT_ERR_W - 1) {1'b0}}, dir_prot_err} << PROT_PACK_NO_ENTRY);

  // Queue the directory recoveries
  assign tp_rec_hold = !dr_room;

  lt_dir_recover #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_dir_recover (
      .clk(clk),
      .rst_n(rst_n),
      .tp_rec_push_t4(tp_rec_push_t4),
      .tp_rec_set_t4(tp_rec_set_t4),
      .tp_rec_ways_t4(tp_rec_ways_t4),
      .tp_rec_pass_t4(tp_rec_pass_t4),
      .tp_rec_way_t4(tp_rec_way_t4),
      .tp_rec_found_t4(tp_rec_found_t4),
      .pipe_count(tp_pipe_count),
      .dr_room(dr_room),
      .dr_valid(dr_valid),
      .dr_set(dr_set),
      .dr_way(dr_way)
  );

  // Queue the error events
  wire err_pass_room;
  assign tp_pass_hold = !err_pass_room;

  lt_bank_err #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .PIPE_STAGES(4),
      .READS_W(READS_W),
      .PASS_DEPTH(ERR_PASS_DEPTH),
      .DATA_DEPTH(ERR_DATA_DEPTH),
      .PAY_DEPTH(ERR_PAY_DEPTH)
  ) u_err (
      .clk(clk),
      .rst_n(rst_n),
      .tp_err_valid_t4(tp_err_valid_t4),
      .tp_err_set_t4(tp_err_set_t4),
      .tp_err_tag_sbe_t4(tp_err_tag_sbe_t4),
      .tp_err_tag_dbe_t4(tp_err_tag_dbe_t4),
      .tp_err_dir_sbe_t4(tp_err_dir_sbe_t4),
      .tp_err_dir_dbe_t4(tp_err_dir_dbe_t4),
      .tp_err_tag_syn_t4(tp_err_tag_syn_t4),
      .tp_err_dir_syn_t4(tp_err_dir_syn_t4),
      .ev_err_valid(ev_err_valid),
      .ev_err_class(ev_err_class),
      .ev_err_syndrome(ev_err_syndrome),
      .dat_err_valid(dat_err_valid),
      .dat_err_set(dat_err_set),
      .dat_err_way(dat_err_way),
      .dat_err_sbe(dat_err_sbe),
      .dat_err_dbe(dat_err_dbe),
      .dat_err_syndrome(dat_err_syndrome),
      .dat_err_recovered(dat_err_recovered),
      .tp_pay_err_valid_t5(tp_pay_err_valid_t5),
      .tp_pay_err_set_t5(tp_pay_err_set_t5),
      .tp_pay_err_sbe_t5(tp_pay_err_sbe_t5),
      .tp_pay_err_dbe_t5(tp_pay_err_dbe_t5),
      .tp_pay_err_syn_t5(tp_pay_err_syn_t5),
      .pipe_count(tp_pipe_count),
      .dat_reads_pending(dat_reads_pending),
      .err_pass_room(err_pass_room),
      .bk_err_valid(bk_err_valid),
      .bk_err_ready(bk_err_ready),
      .bk_err_class(bk_err_class),
      .bk_err_array(bk_err_array),
      .bk_err_set(bk_err_set),
      .bk_err_way(bk_err_way),
      .bk_err_word(bk_err_word),
      .bk_err_syndrome(bk_err_syndrome)
  );

endmodule
