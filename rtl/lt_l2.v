// Latur-L2 top level

module lt_l2 (
    clk,
    rst_n,
    core_req_valid,
    core_req_ready,
    core_req_opcode,
    core_req_txn_id,
    core_req_addr,
    core_req_beat,
    core_req_data,
    core_req_byte_mask,
    core_req_poison,
    core_rsp_valid,
    core_rsp_ready,
    core_rsp_data_valid,
    core_rsp_txn_id,
    core_rsp_grant,
    core_rsp_beat,
    core_rsp_data,
    core_rsp_poison,
    core_rsp_ack_valid,
    core_rsp_ack_txn_id,
    core_prb_valid,
    core_prb_ready,
    core_prb_type,
    core_prb_id,
    core_prb_addr,
    core_pack_valid,
    core_pack_ready,
    core_pack_id,
    core_pack_state,
    core_pack_beat,
    core_pack_data,
    core_pack_poison,
    fab_req_valid,
    fab_req_ready,
    fab_req_opcode,
    fab_req_txn_id,
    fab_req_addr,
    fab_snp_valid,
    fab_snp_ready,
    fab_snp_type,
    fab_snp_id,
    fab_snp_addr,
    fab_snp_part,
    fab_srsp_valid,
    fab_srsp_ready,
    fab_srsp_kind,
    fab_srsp_id,
    fab_srsp_state,
    fab_srsp_data,
    fab_dn_valid,
    fab_dn_ready,
    fab_dn_kind,
    fab_dn_id,
    fab_dn_beat,
    fab_dn_data,
    fab_dn_poison,
    fab_up_valid,
    fab_up_ready,
    fab_up_data_valid,
    fab_up_resp,
    fab_up_txn_id,
    fab_up_beat,
    fab_up_data,
    fab_up_poison,
    fab_up_comp_valid,
    fab_up_comp_txn_id,
    fab_coh_req,
    fab_coh_ack,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq_err
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the top level uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  `include "lt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RETURN_W = 2;
  localparam MASK_W = NUM_CORES * NUM_WAYS;

  input wire clk;
  input wire rst_n;
  input wire [NUM_CORES-1:0] core_req_valid;
  output wire [NUM_CORES-1:0] core_req_ready;
  input wire [NUM_CORES*REQ_OP_W-1:0] core_req_opcode;
  input wire [NUM_CORES*TXN_W-1:0] core_req_txn_id;
  input wire [NUM_CORES*LA_W-1:0] core_req_addr;
  input wire [NUM_CORES-1:0] core_req_beat;
  input wire [NUM_CORES*BEAT_W-1:0] core_req_data;
  input wire [NUM_CORES*BEAT_BYTES-1:0] core_req_byte_mask;
  input wire [NUM_CORES*BEAT_WORDS-1:0] core_req_poison;
  output wire [NUM_CORES-1:0] core_rsp_valid;
  input wire [NUM_CORES-1:0] core_rsp_ready;
  output wire [NUM_CORES-1:0] core_rsp_data_valid;
  output wire [NUM_CORES*TXN_W-1:0] core_rsp_txn_id;
  output wire [NUM_CORES-1:0] core_rsp_grant;
  output wire [NUM_CORES-1:0] core_rsp_beat;
  output wire [NUM_CORES*BEAT_W-1:0] core_rsp_data;
  output wire [NUM_CORES*BEAT_WORDS-1:0] core_rsp_poison;
  output wire [NUM_CORES-1:0] core_rsp_ack_valid;
  output wire [NUM_CORES*TXN_W-1:0] core_rsp_ack_txn_id;
  output wire [NUM_CORES-1:0] core_prb_valid;
  input wire [NUM_CORES-1:0] core_prb_ready;
  output wire [NUM_CORES-1:0] core_prb_type;
  output wire [NUM_CORES*PRB_ID_W-1:0] core_prb_id;
  output wire [NUM_CORES*LA_W-1:0] core_prb_addr;
  input wire [NUM_CORES-1:0] core_pack_valid;
  output wire [NUM_CORES-1:0] core_pack_ready;
  input wire [NUM_CORES*PRB_ID_W-1:0] core_pack_id;
  input wire [NUM_CORES*STATE_W-1:0] core_pack_state;
  input wire [NUM_CORES-1:0] core_pack_beat;
  input wire [NUM_CORES*BEAT_W-1:0] core_pack_data;
  input wire [NUM_CORES*BEAT_WORDS-1:0] core_pack_poison;
  output wire fab_req_valid;
  input wire fab_req_ready;
  output wire [FREQ_OP_W-1:0] fab_req_opcode;
  output wire [FTXN_W-1:0] fab_req_txn_id;
  output wire [LA_W-1:0] fab_req_addr;
  input wire fab_snp_valid;
  output wire fab_snp_ready;
  input wire [FSNP_TYPE_W-1:0] fab_snp_type;
  input wire [SNP_ID_W-1:0] fab_snp_id;
  input wire [LA_W-1:0] fab_snp_addr;
  input wire [PART_W-1:0] fab_snp_part;
  output wire fab_srsp_valid;
  input wire fab_srsp_ready;
  output wire fab_srsp_kind;
  output wire [FSRSP_ID_W-1:0] fab_srsp_id;
  output wire fab_srsp_state;
  output wire fab_srsp_data;
  output wire fab_dn_valid;
  input wire fab_dn_ready;
  output wire fab_dn_kind;
  output wire [SNP_ID_W-1:0] fab_dn_id;
  output wire fab_dn_beat;
  output wire [BEAT_W-1:0] fab_dn_data;
  output wire [BEAT_WORDS-1:0] fab_dn_poison;
  input wire fab_up_valid;
  output wire fab_up_ready;
  input wire fab_up_data_valid;
  input wire fab_up_resp;
  input wire [FTXN_W-1:0] fab_up_txn_id;
  input wire fab_up_beat;
  input wire [BEAT_W-1:0] fab_up_data;
  input wire [BEAT_WORDS-1:0] fab_up_poison;
  input wire fab_up_comp_valid;
  input wire [FTXN_W-1:0] fab_up_comp_txn_id;
  output wire fab_coh_req;
  input wire fab_coh_ack;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [APB_ADDR_W-1:0] apb_paddr;
  input wire [APB_DATA_W-1:0] apb_pwdata;
  output wire [APB_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq_err;

  // Synchronize the reset release
  wire l2_rst_n;

  lt_rst_sync #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(l2_rst_n)
  );

  // Ingress to banks
  wire [NUM_BANKS-1:0] ig_req_valid;
  wire [NUM_BANKS*CORE_W-1:0] ig_req_core;
  wire [NUM_BANKS*REQ_OP_W-1:0] ig_req_opcode;
  wire [NUM_BANKS*TXN_W-1:0] ig_req_txn;
  wire [NUM_BANKS*LA_W-1:0] ig_req_addr;
  wire [NUM_BANKS*PART_W-1:0] ig_req_part;
  wire [NUM_BANKS*LINE_W-1:0] ig_req_data;
  wire [NUM_BANKS*LINE_BYTES-1:0] ig_req_mask;
  wire [NUM_BANKS*LINE_WORDS-1:0] ig_req_poison;
  wire [NUM_BANKS*NUM_CORES*RETURN_W-1:0] bk_credit_return;
  wire [NUM_BANKS*NUM_CORES-1:0] ig_pack_valid;
  wire [NUM_CORES*PRB_ISSUER_W-1:0] ig_pack_issuer;
  wire [NUM_CORES*STATE_W-1:0] ig_pack_state;
  wire [NUM_CORES*LINE_W-1:0] ig_pack_data;
  wire [NUM_CORES*LINE_WORDS-1:0] ig_pack_poison;
  wire [NUM_CORES-1:0] ig_prot_err_valid;
  wire [NUM_CORES*PRB_ID_W-1:0] ig_prot_err_id;

  // Banks to egress
  wire [NUM_BANKS-1:0] bk_rsp_valid;
  wire [NUM_BANKS*CORE_W-1:0] bk_rsp_core;
  wire [NUM_BANKS*TXN_W-1:0] bk_rsp_txn;
  wire [NUM_BANKS-1:0] bk_rsp_upgrade;
  wire [NUM_BANKS-1:0] bk_rsp_grant;
  wire [NUM_BANKS*LA_W-1:0] bk_rsp_addr;
  wire [NUM_BANKS*LINE_W-1:0] bk_rsp_data;
  wire [NUM_BANKS*LINE_WORDS-1:0] bk_rsp_poison;
  wire [NUM_BANKS*NUM_CORES-1:0] eg_slot_return;
  wire [NUM_BANKS-1:0] bk_ack_valid;
  wire [NUM_BANKS*CORE_W-1:0] bk_ack_core;
  wire [NUM_BANKS*TXN_W-1:0] bk_ack_txn;
  wire [NUM_BANKS-1:0] bk_prb_valid;
  wire [NUM_BANKS-1:0] eg_prb_ready;
  wire [NUM_BANKS*NUM_CORES-1:0] bk_prb_cores;
  wire [NUM_BANKS-1:0] bk_prb_type;
  wire [NUM_BANKS*PRB_ISSUER_W-1:0] bk_prb_issuer;
  wire [NUM_BANKS*LA_W-1:0] bk_prb_addr;
  wire [NUM_CORES-1:0] eg_prb_sent_valid;
  wire [NUM_CORES*PRB_ID_W-1:0] eg_prb_sent_id;

  // Banks and fabric
  wire [NUM_BANKS-1:0] bk_rd_valid;
  wire [NUM_BANKS-1:0] fb_rd_ready;
  wire [NUM_BANKS*FREQ_OP_W-1:0] bk_rd_opcode;
  wire [NUM_BANKS*MSHR_W-1:0] bk_rd_mshr;
  wire [NUM_BANKS*LA_W-1:0] bk_rd_addr;
  wire [NUM_BANKS-1:0] bk_wb_valid;
  wire [NUM_BANKS-1:0] fb_wb_ready;
  wire [NUM_BANKS*FREQ_OP_W-1:0] bk_wb_opcode;
  wire [NUM_BANKS*WBB_IDX_W-1:0] bk_wb_entry;
  wire [NUM_BANKS*LA_W-1:0] bk_wb_addr;
  wire [NUM_BANKS*LINE_W-1:0] bk_wb_data;
  wire [NUM_BANKS*LINE_WORDS-1:0] bk_wb_poison;
  wire [NUM_BANKS-1:0] fb_fill_valid;
  wire [MSHR_W-1:0] fb_fill_mshr;
  wire fb_fill_resp;
  wire fb_fill_beat;
  wire [BEAT_W-1:0] fb_fill_data;
  wire [BEAT_WORDS-1:0] fb_fill_poison;
  wire [NUM_BANKS-1:0] fb_comp_valid;
  wire [WBB_IDX_W-1:0] fb_comp_entry;
  wire [NUM_BANKS-1:0] fb_data_sent_valid;
  wire [WBB_IDX_W-1:0] fb_data_sent_entry;
  wire [NUM_BANKS-1:0] bk_compack_valid;
  wire [NUM_BANKS-1:0] fb_compack_ready;
  wire [NUM_BANKS*MSHR_W-1:0] bk_compack_mshr;
  wire [NUM_BANKS*PROT_ERR_W-1:0] bk_prot_err;
  wire [PROT_ERR_W-1:0] fab_prot_err;
  wire [FTXN_W-1:0] fab_prot_fill_id;
  wire [FTXN_W-1:0] fab_prot_comp_id;
  wire [SNP_ID_W-1:0] fab_prot_snp_id;

  // Snoop passes
  wire [NUM_BANKS-1:0] fb_snp_valid;
  wire [NUM_BANKS-1:0] bk_snp_ready;
  wire [NUM_BANKS*SNP_ENTRY_W-1:0] fb_snp_entry;
  wire [NUM_BANKS-1:0] fb_snp_kind;
  wire [NUM_BANKS-1:0] fb_snp_type;
  wire [NUM_BANKS*LA_W-1:0] fb_snp_addr;
  wire [NUM_BANKS-1:0] fb_snp_l1_dirty;
  wire [NUM_BANKS*LINE_W-1:0] fb_snp_data;
  wire [NUM_BANKS*LINE_WORDS-1:0] fb_snp_poison;
  wire [NUM_BANKS-1:0] bk_snp_result_valid;
  wire [NUM_BANKS*SNP_ENTRY_W-1:0] bk_snp_result_entry;
  wire [NUM_BANKS*SNP_RES_W-1:0] bk_snp_result_code;
  wire [NUM_BANKS-1:0] bk_snp_result_state;
  wire [NUM_BANKS-1:0] bk_snp_result_data;
  wire [NUM_BANKS-1:0] bk_snp_rdata_valid;
  wire [NUM_BANKS*SNP_ENTRY_W-1:0] bk_snp_rdata_entry;
  wire [NUM_BANKS*LINE_W-1:0] bk_snp_rdata;
  wire [NUM_BANKS*LINE_WORDS-1:0] bk_snp_rdata_poison;
  wire [NUM_BANKS*NUM_CORES-1:0] bk_snp_pack_valid;
  wire [NUM_BANKS*NUM_CORES*SNP_ENTRY_W-1:0] bk_snp_pack_entry;
  wire [NUM_BANKS*NUM_CORES*LINE_W-1:0] bk_snp_pack_data;
  wire [NUM_BANKS*NUM_CORES*LINE_WORDS-1:0] bk_snp_pack_poison;
  wire [NUM_BANKS*SNP_ENTRIES-1:0] bk_snp_probe_done;
  wire [NUM_BANKS-1:0] bk_snp_wake;

  // Configuration and events
  wire [NUM_CORES*PART_W-1:0] csr_core_part;
  wire [NUM_BANKS-1:0] bk_init_done;

  // Lookup events for the counters and the utility monitors
  wire [NUM_BANKS-1:0] bk_evt_valid;
  wire [NUM_BANKS*PART_W-1:0] bk_evt_part;
  wire [NUM_BANKS-1:0] bk_evt_hit;
  wire [NUM_BANKS-1:0] bk_evt_miss;

  // Error events of the banks
  wire [NUM_BANKS-1:0] bk_err_valid;
  wire [NUM_BANKS*ERR_CLASS_W-1:0] bk_err_class;
  wire [NUM_BANKS*ERR_ARRAY_W-1:0] bk_err_array;
  wire [NUM_BANKS*SET_W-1:0] bk_err_set;
  wire [NUM_BANKS*WAY_W-1:0] bk_err_way;
  wire [NUM_BANKS*3-1:0] bk_err_word;
  wire [NUM_BANKS*8-1:0] bk_err_syndrome;
  wire [NUM_BANKS*CORE_W-1:0] bk_evt_core;
  wire [NUM_BANKS*LA_W-1:0] bk_evt_addr;
  wire [NUM_BANKS-1:0] bk_evt_evict_valid;
  wire [NUM_BANKS*PART_W-1:0] bk_evt_evict_owner;
  wire [NUM_BANKS*PART_W-1:0] bk_evt_evict_part;
  wire [NUM_BANKS-1:0] fab_ifill_valid;
  wire [PART_W-1:0] fab_ifill_part;
  wire [LA_W-1:0] fab_ifill_addr;
  wire [NUM_BANKS-1:0] bk_ifill_evt_valid;
  wire [NUM_BANKS*FILL_OUT_W-1:0] bk_ifill_evt_outcome;
  wire [NUM_BANKS*PART_W-1:0] bk_ifill_evt_part;
  wire [NUM_BANKS*NUM_CORES-1:0] bk_ifill_qdrop;
  wire fab_stash_drop_valid;
  wire [PART_W-1:0] fab_stash_drop_part;
  wire [NUM_CORES-1:0] csr_stash_enable;

  // Prefetch reports, fills and outcomes between the banks, lt_prefetch and the counters
  wire [NUM_CORES-1:0] csr_pref_enable;
  wire [NUM_CORES*PREF_DIST_W-1:0] csr_pref_max;
  wire [NUM_CORES*PREF_STEP_W-1:0] part_pref_step;
  wire [NUM_CORES*PREF_DIST_W-1:0] pf_distance;
  wire [NUM_BANKS-1:0] bk_pref_rpt_valid;
  wire [NUM_BANKS-1:0] bk_pref_rpt_pop;
  wire [NUM_BANKS*LA_W-1:0] bk_pref_rpt_addr;
  wire [NUM_BANKS*PART_W-1:0] bk_pref_rpt_part;
  wire [NUM_BANKS*NUM_CORES-1:0] bk_pref_busy;
  wire [NUM_BANKS-1:0] pf_fill_valid;
  wire [PART_W-1:0] pf_fill_part;
  wire [LA_W-1:0] pf_fill_addr;
  wire [NUM_BANKS-1:0] bk_ifill_evt_src;
  wire [NUM_BANKS*NUM_CORES-1:0] bk_pfill_qdrop;
  wire [NUM_BANKS-1:0] bk_pref_hit_valid;
  wire [NUM_BANKS*PART_W-1:0] bk_pref_hit_part;
  wire [NUM_BANKS-1:0] bk_pref_rdrop_valid;
  wire [NUM_BANKS*PART_W-1:0] bk_pref_rdrop_part;

  // Maintenance passes into the banks
  wire [NUM_BANKS-1:0] bk_mnt_valid;
  wire [NUM_BANKS*MNT_OP_W-1:0] bk_mnt_op;
  wire [NUM_BANKS-1:0] bk_mnt_by_addr;
  wire [NUM_BANKS*LA_W-1:0] bk_mnt_addr;
  wire [NUM_BANKS*SET_W-1:0] bk_mnt_set;
  wire [NUM_BANKS*WAY_W-1:0] bk_mnt_way;
  wire [NUM_BANKS-1:0] bk_mnt_part_en;
  wire [NUM_BANKS*PART_W-1:0] bk_mnt_part;
  wire [NUM_BANKS-1:0] bk_mnt_ready;
  wire [NUM_BANKS-1:0] bk_mnt_res_valid;
  wire [NUM_BANKS*MNT_RES_W-1:0] bk_mnt_res_code;
  wire [NUM_BANKS-1:0] bk_mnt_wb_sent;
  wire [NUM_BANKS-1:0] bk_mnt_pending;

  // Every bank must have finished its sweep
  wire l2_init_done = (bk_init_done == {NUM_BANKS{1'b1}});

  /* verilator lint_off UNUSEDSIGNAL */
  // Register block levels and pulses; some go to units that this design does not contain yet.
  wire csr_part_en;
  wire csr_umon_en;
  wire [NUM_CORES-1:0] csr_override_en;
  wire [MASK_W-1:0] csr_override_mask;
  wire [NUM_CORES*FLOOR_W-1:0] csr_floor;
  wire [APB_DATA_W-1:0] csr_epoch_len;
  wire csr_epoch_restart;
  wire csr_counter_clear;
  wire csr_counter_freeze;
  wire csr_scrub_en;
  wire [SCRUB_INTERVAL_W-1:0] csr_scrub_interval;
  wire [CE_THRESHOLD_W-1:0] csr_ce_threshold;
  wire csr_errlog_pop;
  wire csr_errlog_ovf_clear;
  wire csr_ce_clear;
  wire [BANK_W-1:0] csr_ce_clear_bank;
  wire [1:0] csr_ce_clear_group;
  wire csr_way_enable_wr;
  wire [BANK_W-1:0] csr_way_enable_bank;
  wire [NUM_WAYS-1:0] csr_way_enable_data;
  wire csr_maint_start;
  wire [MAINT_OP_W-1:0] csr_maint_op;
  wire [MAINT_PART_W-1:0] csr_maint_part;
  wire [LA_W-1:0] csr_maint_addr;
  wire [MAINT_SET_W-1:0] csr_maint_set;
  wire [MAINT_WAY_W-1:0] csr_maint_way;
  wire [MAINT_BANK_W-1:0] csr_maint_bank;
  wire csr_maint_done_clear;
  wire csr_maint_rej_clear;
  /* verilator lint_on UNUSEDSIGNAL */

  // Unit state read back by the register block
  wire [NUM_CORES-1:0] part_fallback;
  wire [PART_STATUS_EPOCHS_W-1:0] part_epochs;
  wire part_busy;
  wire [NUM_BANKS*MASK_W-1:0] part_eff_mask;
  wire [APB_DATA_W-1:0] umon_drops;
  wire [NUM_CORES*PART_CNT_KINDS*PART_CNT_W-1:0] cnt_value;
  wire [NUM_CORES*STASH_CNT_KINDS*PART_CNT_W-1:0] cnt_stash_value;
  wire [NUM_CORES*PREF_CNT_KINDS*PART_CNT_W-1:0] cnt_pref_value;
  wire [ERRLOG_COUNT_W-1:0] ras_errlog_count;
  wire ras_errlog_overflow;
  wire [APB_DATA_W-1:0] ras_errlog_data0;
  wire [APB_DATA_W-1:0] ras_errlog_data1;
  wire [NUM_BANKS*NUM_WAYS*CE_COUNT_W-1:0] ras_ce_count;
  wire [IRQ_W-1:0] ras_irq_set;
  wire mnt_busy;
  wire mnt_done;
  wire mnt_rejected;
  wire [MAINT_STATUS_WRITEBACKS_W-1:0] mnt_writebacks;
  wire mnt_done_set;
  wire [NUM_BANKS*NUM_WAYS-1:0] mnt_way_enable;

  // Registers
  lt_csr #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_csr (
      .clk(clk),
      .rst_n(l2_rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq_err(irq_err),
      .bk_init_done(l2_init_done),
      .fab_coh_req(fab_coh_req),
      .fab_coh_ack(fab_coh_ack),
      .bk_prot_err(bk_prot_err),
      .fab_prot_err(fab_prot_err),
      .fab_prot_fill_id(fab_prot_fill_id),
      .fab_prot_comp_id(fab_prot_comp_id),
      .fab_prot_snp_id(fab_prot_snp_id),
      .ig_prot_err_valid(ig_prot_err_valid),
      .ig_prot_err_id(ig_prot_err_id),
      .csr_core_part(csr_core_part),
      .csr_part_en(csr_part_en),
      .csr_umon_en(csr_umon_en),
      .csr_override_en(csr_override_en),
      .csr_override_mask(csr_override_mask),
      .csr_floor(csr_floor),
      .csr_epoch_len(csr_epoch_len),
      .csr_epoch_restart(csr_epoch_restart),
      .part_fallback(part_fallback),
      .part_epochs(part_epochs),
      .part_busy(part_busy),
      .part_eff_mask(part_eff_mask),
      .umon_drops(umon_drops),
      .csr_counter_clear(csr_counter_clear),
      .csr_counter_freeze(csr_counter_freeze),
      .cnt_value(cnt_value),
      .cnt_stash_value(cnt_stash_value),
      .cnt_pref_value(cnt_pref_value),
      .csr_stash_enable(csr_stash_enable),
      .csr_pref_enable(csr_pref_enable),
      .csr_pref_max(csr_pref_max),
      .part_pref_step(part_pref_step),
      .pf_distance(pf_distance),
      .csr_scrub_en(csr_scrub_en),
      .csr_scrub_interval(csr_scrub_interval),
      .csr_ce_threshold(csr_ce_threshold),
      .csr_errlog_pop(csr_errlog_pop),
      .csr_errlog_ovf_clear(csr_errlog_ovf_clear),
      .csr_ce_clear(csr_ce_clear),
      .csr_ce_clear_bank(csr_ce_clear_bank),
      .csr_ce_clear_group(csr_ce_clear_group),
      .ras_errlog_count(ras_errlog_count),
      .ras_errlog_overflow(ras_errlog_overflow),
      .ras_errlog_data0(ras_errlog_data0),
      .ras_errlog_data1(ras_errlog_data1),
      .ras_ce_count(ras_ce_count),
      .ras_irq_set(ras_irq_set),
      .csr_way_enable_wr(csr_way_enable_wr),
      .csr_way_enable_bank(csr_way_enable_bank),
      .csr_way_enable_data(csr_way_enable_data),
      .csr_maint_start(csr_maint_start),
      .csr_maint_op(csr_maint_op),
      .csr_maint_part(csr_maint_part),
      .csr_maint_addr(csr_maint_addr),
      .csr_maint_set(csr_maint_set),
      .csr_maint_way(csr_maint_way),
      .csr_maint_bank(csr_maint_bank),
      .csr_maint_done_clear(csr_maint_done_clear),
      .csr_maint_rej_clear(csr_maint_rej_clear),
      .mnt_busy(mnt_busy),
      .mnt_done(mnt_done),
      .mnt_rejected(mnt_rejected),
      .mnt_writebacks(mnt_writebacks),
      .mnt_done_set(mnt_done_set),
      .mnt_way_enable(mnt_way_enable)
  );

  // Error events and scrub passes between the banks and lt_ras
  wire [NUM_BANKS-1:0] bk_err_ready;
  wire [NUM_BANKS-1:0] ras_scrub_valid;
  wire [NUM_BANKS*SET_W-1:0] ras_scrub_set;
  wire [NUM_BANKS*WAY_W-1:0] ras_scrub_way;

  // Shadow-tag error events of the utility monitors
  wire umon_err_valid;
  wire umon_err_ready;
  wire [ERR_CLASS_W-1:0] umon_err_class;
  wire [BANK_W-1:0] umon_err_bank;
  wire [SET_W-1:0] umon_err_set;
  wire [WAY_W-1:0] umon_err_way;
  wire [2:0] umon_err_word;
  wire [7:0] umon_err_syndrome;

  // Way disable requests
  wire ras_disable_valid;
  wire [BANK_W-1:0] ras_disable_bank;
  wire [WAY_W-1:0] ras_disable_way;

  // Scrub passes and way disable requests
  wire [NUM_BANKS-1:0] bk_scrub_ready;
  wire mnt_disable_ready;
  wire mnt_disable_started;
  wire [NUM_BANKS*NUM_WAYS-1:0] mnt_ce_clear;

  // Error log, correctable counts, way disable and scrubber
  lt_ras #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_ras (
      .clk(clk),
      .rst_n(l2_rst_n),
      .bk_err_valid(bk_err_valid),
      .bk_err_ready(bk_err_ready),
      .bk_err_class(bk_err_class),
      .bk_err_array(bk_err_array),
      .bk_err_set(bk_err_set),
      .bk_err_way(bk_err_way),
      .bk_err_word(bk_err_word),
      .bk_err_syndrome(bk_err_syndrome),
      .umon_err_valid(umon_err_valid),
      .umon_err_ready(umon_err_ready),
      .umon_err_class(umon_err_class),
      .umon_err_bank(umon_err_bank),
      .umon_err_set(umon_err_set),
      .umon_err_way(umon_err_way),
      .umon_err_word(umon_err_word),
      .umon_err_syndrome(umon_err_syndrome),
      .bk_scrub_valid(ras_scrub_valid),
      .bk_scrub_ready(bk_scrub_ready),
      .bk_scrub_set(ras_scrub_set),
      .bk_scrub_way(ras_scrub_way),
      .csr_scrub_en(csr_scrub_en),
      .csr_scrub_interval(csr_scrub_interval),
      .csr_ce_threshold(csr_ce_threshold),
      .csr_errlog_pop(csr_errlog_pop),
      .csr_errlog_ovf_clear(csr_errlog_ovf_clear),
      .csr_ce_clear(csr_ce_clear),
      .csr_ce_clear_bank(csr_ce_clear_bank),
      .csr_ce_clear_group(csr_ce_clear_group),
      .ras_errlog_count(ras_errlog_count),
      .ras_errlog_overflow(ras_errlog_overflow),
      .ras_errlog_data0(ras_errlog_data0),
      .ras_errlog_data1(ras_errlog_data1),
      .ras_ce_count(ras_ce_count),
      .ras_irq_set(ras_irq_set),
      .ras_disable_valid(ras_disable_valid),
      .mnt_disable_ready(mnt_disable_ready),
      .ras_disable_bank(ras_disable_bank),
      .ras_disable_way(ras_disable_way),
      .mnt_disable_started(mnt_disable_started),
      .mnt_ce_clear(mnt_ce_clear)
  );

  // Maintenance commands, way enables and disable sweeps
  wire [NUM_BANKS*NUM_WAYS-1:0] mnt_alloc_ways;

  lt_maint #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_maint (
      .clk(clk),
      .rst_n(l2_rst_n),
      .csr_maint_start(csr_maint_start),
      .csr_maint_op(csr_maint_op),
      .csr_maint_part(csr_maint_part),
      .csr_maint_addr(csr_maint_addr),
      .csr_maint_set(csr_maint_set),
      .csr_maint_way(csr_maint_way),
      .csr_maint_bank(csr_maint_bank),
      .csr_maint_done_clear(csr_maint_done_clear),
      .csr_maint_rej_clear(csr_maint_rej_clear),
      .csr_way_enable_wr(csr_way_enable_wr),
      .csr_way_enable_bank(csr_way_enable_bank),
      .csr_way_enable_data(csr_way_enable_data),
      .ras_disable_valid(ras_disable_valid),
      .mnt_disable_ready(mnt_disable_ready),
      .ras_disable_bank(ras_disable_bank),
      .ras_disable_way(ras_disable_way),
      .mnt_disable_started(mnt_disable_started),
      .mnt_ce_clear(mnt_ce_clear),
      .mnt_alloc_ways(mnt_alloc_ways),
      .mnt_way_enable(mnt_way_enable),
      .mnt_busy(mnt_busy),
      .mnt_done(mnt_done),
      .mnt_rejected(mnt_rejected),
      .mnt_writebacks(mnt_writebacks),
      .mnt_done_set(mnt_done_set),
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
      .bk_mnt_wb_sent(bk_mnt_wb_sent),
      .bk_mnt_pending(bk_mnt_pending)
  );

  // Partitioning: utility monitors, epoch allocation and per-partition counters
  wire [NUM_CORES*NUM_WAYS*UMON_CNT_W-1:0] umon_hit_count;
  wire part_halve;

  lt_umon #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_umon (
      .clk(clk),
      .rst_n(l2_rst_n),
      .csr_umon_en(csr_umon_en),
      .csr_counter_clear(csr_counter_clear),
      .bk_evt_valid(bk_evt_valid),
      .bk_evt_core(bk_evt_core),
      .bk_evt_addr(bk_evt_addr),
      .part_halve(part_halve),
      .umon_hit_count(umon_hit_count),
      .umon_drops(umon_drops),
      .umon_err_valid(umon_err_valid),
      .umon_err_ready(umon_err_ready),
      .umon_err_class(umon_err_class),
      .umon_err_bank(umon_err_bank),
      .umon_err_set(umon_err_set),
      .umon_err_way(umon_err_way),
      .umon_err_word(umon_err_word),
      .umon_err_syndrome(umon_err_syndrome)
  );

  lt_part #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_part (
      .clk(clk),
      .rst_n(l2_rst_n),
      .csr_part_en(csr_part_en),
      .csr_umon_en(csr_umon_en),
      .csr_override_en(csr_override_en),
      .csr_override_mask(csr_override_mask),
      .csr_floor(csr_floor),
      .csr_epoch_len(csr_epoch_len),
      .csr_epoch_restart(csr_epoch_restart),
      .csr_core_part(csr_core_part),
      .mnt_alloc_ways(mnt_alloc_ways),
      .umon_hit_count(umon_hit_count),
      .part_halve(part_halve),
      .part_eff_mask(part_eff_mask),
      .part_fallback(part_fallback),
      .part_epochs(part_epochs),
      .part_busy(part_busy),
      .part_pref_step(part_pref_step)
  );

  lt_csr_counters #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_counters (
      .clk(clk),
      .rst_n(l2_rst_n),
      .bk_evt_valid(bk_evt_valid),
      .bk_evt_hit(bk_evt_hit),
      .bk_evt_miss(bk_evt_miss),
      .bk_evt_part(bk_evt_part),
      .bk_evt_evict_valid(bk_evt_evict_valid),
      .bk_evt_evict_owner(bk_evt_evict_owner),
      .bk_evt_evict_part(bk_evt_evict_part),
      .bk_ifill_evt_valid(bk_ifill_evt_valid),
      .bk_ifill_evt_src(bk_ifill_evt_src),
      .bk_ifill_evt_outcome(bk_ifill_evt_outcome),
      .bk_ifill_evt_part(bk_ifill_evt_part),
      .bk_ifill_qdrop(bk_ifill_qdrop),
      .bk_pfill_qdrop(bk_pfill_qdrop),
      .bk_pref_hit_valid(bk_pref_hit_valid),
      .bk_pref_hit_part(bk_pref_hit_part),
      .bk_pref_rdrop_valid(bk_pref_rdrop_valid),
      .bk_pref_rdrop_part(bk_pref_rdrop_part),
      .fab_stash_drop_valid(fab_stash_drop_valid),
      .fab_stash_drop_part(fab_stash_drop_part),
      .csr_counter_clear(csr_counter_clear),
      .csr_counter_freeze(csr_counter_freeze),
      .cnt_value(cnt_value),
      .cnt_stash_value(cnt_stash_value),
      .cnt_pref_value(cnt_pref_value)
  );

  // Stride prefetcher
  lt_prefetch #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_prefetch (
      .clk(clk),
      .rst_n(l2_rst_n),
      .csr_pref_enable(csr_pref_enable),
      .csr_pref_max(csr_pref_max),
      .part_pref_step(part_pref_step),
      .pf_distance(pf_distance),
      .bk_pref_rpt_valid(bk_pref_rpt_valid),
      .bk_pref_rpt_pop(bk_pref_rpt_pop),
      .bk_pref_rpt_addr(bk_pref_rpt_addr),
      .bk_pref_rpt_part(bk_pref_rpt_part),
      .bk_pref_busy(bk_pref_busy),
      .pf_fill_valid(pf_fill_valid),
      .pf_fill_part(pf_fill_part),
      .pf_fill_addr(pf_fill_addr)
  );

  // Core requests and probe acks
  lt_ingress #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_ingress (
      .clk(clk),
      .rst_n(l2_rst_n),
      .bk_init_done(l2_init_done),
      .csr_core_part(csr_core_part),
      .core_req_valid(core_req_valid),
      .core_req_ready(core_req_ready),
      .core_req_opcode(core_req_opcode),
      .core_req_txn_id(core_req_txn_id),
      .core_req_addr(core_req_addr),
      .core_req_beat(core_req_beat),
      .core_req_data(core_req_data),
      .core_req_byte_mask(core_req_byte_mask),
      .core_req_poison(core_req_poison),
      .core_pack_valid(core_pack_valid),
      .core_pack_ready(core_pack_ready),
      .core_pack_id(core_pack_id),
      .core_pack_state(core_pack_state),
      .core_pack_beat(core_pack_beat),
      .core_pack_data(core_pack_data),
      .core_pack_poison(core_pack_poison),
      .ig_req_valid(ig_req_valid),
      .ig_req_core(ig_req_core),
      .ig_req_opcode(ig_req_opcode),
      .ig_req_txn(ig_req_txn),
      .ig_req_addr(ig_req_addr),
      .ig_req_part(ig_req_part),
      .ig_req_data(ig_req_data),
      .ig_req_mask(ig_req_mask),
      .ig_req_poison(ig_req_poison),
      .bk_credit_return(bk_credit_return),
      .ig_pack_valid(ig_pack_valid),
      .ig_pack_issuer(ig_pack_issuer),
      .ig_pack_state(ig_pack_state),
      .ig_pack_data(ig_pack_data),
      .ig_pack_poison(ig_pack_poison),
      .eg_prb_sent_valid(eg_prb_sent_valid),
      .eg_prb_sent_id(eg_prb_sent_id),
      .ig_prot_err_valid(ig_prot_err_valid),
      .ig_prot_err_id(ig_prot_err_id)
  );

  // Core responses and probes
  lt_egress #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_egress (
      .clk(clk),
      .rst_n(l2_rst_n),
      .bk_rsp_valid(bk_rsp_valid),
      .bk_rsp_core(bk_rsp_core),
      .bk_rsp_txn(bk_rsp_txn),
      .bk_rsp_upgrade(bk_rsp_upgrade),
      .bk_rsp_grant(bk_rsp_grant),
      .bk_rsp_addr(bk_rsp_addr),
      .bk_rsp_data(bk_rsp_data),
      .bk_rsp_poison(bk_rsp_poison),
      .eg_slot_return(eg_slot_return),
      .bk_ack_valid(bk_ack_valid),
      .bk_ack_core(bk_ack_core),
      .bk_ack_txn(bk_ack_txn),
      .bk_prb_valid(bk_prb_valid),
      .eg_prb_ready(eg_prb_ready),
      .bk_prb_cores(bk_prb_cores),
      .bk_prb_type(bk_prb_type),
      .bk_prb_issuer(bk_prb_issuer),
      .bk_prb_addr(bk_prb_addr),
      .core_rsp_valid(core_rsp_valid),
      .core_rsp_ready(core_rsp_ready),
      .core_rsp_data_valid(core_rsp_data_valid),
      .core_rsp_txn_id(core_rsp_txn_id),
      .core_rsp_grant(core_rsp_grant),
      .core_rsp_beat(core_rsp_beat),
      .core_rsp_data(core_rsp_data),
      .core_rsp_poison(core_rsp_poison),
      .core_rsp_ack_valid(core_rsp_ack_valid),
      .core_rsp_ack_txn_id(core_rsp_ack_txn_id),
      .core_prb_valid(core_prb_valid),
      .core_prb_ready(core_prb_ready),
      .core_prb_type(core_prb_type),
      .core_prb_id(core_prb_id),
      .core_prb_addr(core_prb_addr),
      .eg_prb_sent_valid(eg_prb_sent_valid),
      .eg_prb_sent_id(eg_prb_sent_id)
  );

  // Fabric port and snoop tracker
  lt_fabric #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_fabric (
      .clk(clk),
      .rst_n(l2_rst_n),
      .bk_init_done(l2_init_done),
      .fab_req_valid(fab_req_valid),
      .fab_req_ready(fab_req_ready),
      .fab_req_opcode(fab_req_opcode),
      .fab_req_txn_id(fab_req_txn_id),
      .fab_req_addr(fab_req_addr),
      .fab_snp_valid(fab_snp_valid),
      .fab_snp_ready(fab_snp_ready),
      .fab_snp_type(fab_snp_type),
      .fab_snp_id(fab_snp_id),
      .fab_snp_addr(fab_snp_addr),
      .fab_snp_part(fab_snp_part),
      .fab_srsp_valid(fab_srsp_valid),
      .fab_srsp_ready(fab_srsp_ready),
      .fab_srsp_kind(fab_srsp_kind),
      .fab_srsp_id(fab_srsp_id),
      .fab_srsp_state(fab_srsp_state),
      .fab_srsp_data(fab_srsp_data),
      .fab_dn_valid(fab_dn_valid),
      .fab_dn_ready(fab_dn_ready),
      .fab_dn_kind(fab_dn_kind),
      .fab_dn_id(fab_dn_id),
      .fab_dn_beat(fab_dn_beat),
      .fab_dn_data(fab_dn_data),
      .fab_dn_poison(fab_dn_poison),
      .fab_up_valid(fab_up_valid),
      .fab_up_ready(fab_up_ready),
      .fab_up_data_valid(fab_up_data_valid),
      .fab_up_resp(fab_up_resp),
      .fab_up_txn_id(fab_up_txn_id),
      .fab_up_beat(fab_up_beat),
      .fab_up_data(fab_up_data),
      .fab_up_poison(fab_up_poison),
      .fab_up_comp_valid(fab_up_comp_valid),
      .fab_up_comp_txn_id(fab_up_comp_txn_id),
      .fab_coh_req(fab_coh_req),
      .fab_coh_ack(fab_coh_ack),
      .bk_rd_valid(bk_rd_valid),
      .fb_rd_ready(fb_rd_ready),
      .bk_rd_opcode(bk_rd_opcode),
      .bk_rd_mshr(bk_rd_mshr),
      .bk_rd_addr(bk_rd_addr),
      .bk_wb_valid(bk_wb_valid),
      .fb_wb_ready(fb_wb_ready),
      .bk_wb_opcode(bk_wb_opcode),
      .bk_wb_entry(bk_wb_entry),
      .bk_wb_addr(bk_wb_addr),
      .bk_wb_data(bk_wb_data),
      .bk_wb_poison(bk_wb_poison),
      .fb_fill_valid(fb_fill_valid),
      .fb_fill_mshr(fb_fill_mshr),
      .fb_fill_resp(fb_fill_resp),
      .fb_fill_beat(fb_fill_beat),
      .fb_fill_data(fb_fill_data),
      .fb_fill_poison(fb_fill_poison),
      .fb_comp_valid(fb_comp_valid),
      .fb_comp_entry(fb_comp_entry),
      .fb_data_sent_valid(fb_data_sent_valid),
      .fb_data_sent_entry(fb_data_sent_entry),
      .bk_compack_valid(bk_compack_valid),
      .fb_compack_ready(fb_compack_ready),
      .bk_compack_mshr(bk_compack_mshr),
      .fb_snp_valid(fb_snp_valid),
      .bk_snp_ready(bk_snp_ready),
      .fb_snp_entry(fb_snp_entry),
      .fb_snp_kind(fb_snp_kind),
      .fb_snp_type(fb_snp_type),
      .fb_snp_addr(fb_snp_addr),
      .fb_snp_l1_dirty(fb_snp_l1_dirty),
      .fb_snp_data(fb_snp_data),
      .fb_snp_poison(fb_snp_poison),
      .bk_snp_result_valid(bk_snp_result_valid),
      .bk_snp_result_entry(bk_snp_result_entry),
      .bk_snp_result_code(bk_snp_result_code),
      .bk_snp_result_state(bk_snp_result_state),
      .bk_snp_result_data(bk_snp_result_data),
      .bk_snp_rdata_valid(bk_snp_rdata_valid),
      .bk_snp_rdata_entry(bk_snp_rdata_entry),
      .bk_snp_rdata(bk_snp_rdata),
      .bk_snp_rdata_poison(bk_snp_rdata_poison),
      .bk_snp_pack_valid(bk_snp_pack_valid),
      .bk_snp_pack_entry(bk_snp_pack_entry),
      .bk_snp_pack_data(bk_snp_pack_data),
      .bk_snp_pack_poison(bk_snp_pack_poison),
      .bk_snp_probe_done(bk_snp_probe_done),
      .bk_snp_wake(bk_snp_wake),
      .fab_prot_err(fab_prot_err),
      .fab_prot_fill_id(fab_prot_fill_id),
      .fab_prot_comp_id(fab_prot_comp_id),
      .fab_prot_snp_id(fab_prot_snp_id),
      .csr_stash_enable(csr_stash_enable),
      .fab_ifill_valid(fab_ifill_valid),
      .fab_ifill_part(fab_ifill_part),
      .fab_ifill_addr(fab_ifill_addr),
      .fab_stash_drop_valid(fab_stash_drop_valid),
      .fab_stash_drop_part(fab_stash_drop_part)
  );

  // Banks
  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      lt_bank #(
          .NUM_CORES(NUM_CORES),
          .NUM_WAYS(NUM_WAYS),
          .NUM_BANKS(NUM_BANKS),
          .SETS_PER_BANK(SETS_PER_BANK),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .PA_WIDTH(PA_WIDTH),
          .BANK_ID(bank)
      ) u_bank (
          .clk(clk),
          .rst_n(l2_rst_n),
          .bk_req_valid(ig_req_valid[bank]),
          .bk_req_core(ig_req_core[bank*CORE_W+:CORE_W]),
          .bk_req_opcode(ig_req_opcode[bank*REQ_OP_W+:REQ_OP_W]),
          .bk_req_txn(ig_req_txn[bank*TXN_W+:TXN_W]),
          .bk_req_addr(ig_req_addr[bank*LA_W+:LA_W]),
          .bk_req_part(ig_req_part[bank*PART_W+:PART_W]),
          .bk_req_data(ig_req_data[bank*LINE_W+:LINE_W]),
          .bk_req_mask(ig_req_mask[bank*LINE_BYTES+:LINE_BYTES]),
          .bk_req_poison(ig_req_poison[bank*LINE_WORDS+:LINE_WORDS]),
          .bk_credit_return(bk_credit_return[bank*NUM_CORES*RETURN_W+:NUM_CORES*RETURN_W]),
          .bk_pack_valid(ig_pack_valid[bank*NUM_CORES+:NUM_CORES]),
          .bk_pack_issuer(ig_pack_issuer),
          .bk_pack_state(ig_pack_state),
          .bk_pack_data(ig_pack_data),
          .bk_pack_poison(ig_pack_poison),
          .bk_rsp_valid(bk_rsp_valid[bank]),
          .bk_rsp_core(bk_rsp_core[bank*CORE_W+:CORE_W]),
          .bk_rsp_txn(bk_rsp_txn[bank*TXN_W+:TXN_W]),
          .bk_rsp_upgrade(bk_rsp_upgrade[bank]),
          .bk_rsp_grant(bk_rsp_grant[bank]),
          .bk_rsp_addr(bk_rsp_addr[bank*LA_W+:LA_W]),
          .bk_rsp_data(bk_rsp_data[bank*LINE_W+:LINE_W]),
          .bk_rsp_poison(bk_rsp_poison[bank*LINE_WORDS+:LINE_WORDS]),
          .bk_slot_return(eg_slot_return[bank*NUM_CORES+:NUM_CORES]),
          .bk_ack_valid(bk_ack_valid[bank]),
          .bk_ack_core(bk_ack_core[bank*CORE_W+:CORE_W]),
          .bk_ack_txn(bk_ack_txn[bank*TXN_W+:TXN_W]),
          .bk_prb_valid(bk_prb_valid[bank]),
          .bk_prb_ready(eg_prb_ready[bank]),
          .bk_prb_cores(bk_prb_cores[bank*NUM_CORES+:NUM_CORES]),
          .bk_prb_type(bk_prb_type[bank]),
          .bk_prb_issuer(bk_prb_issuer[bank*PRB_ISSUER_W+:PRB_ISSUER_W]),
          .bk_prb_addr(bk_prb_addr[bank*LA_W+:LA_W]),
          .bk_rd_valid(bk_rd_valid[bank]),
          .bk_rd_ready(fb_rd_ready[bank]),
          .bk_rd_opcode(bk_rd_opcode[bank*FREQ_OP_W+:FREQ_OP_W]),
          .bk_rd_mshr(bk_rd_mshr[bank*MSHR_W+:MSHR_W]),
          .bk_rd_addr(bk_rd_addr[bank*LA_W+:LA_W]),
          .bk_wb_valid(bk_wb_valid[bank]),
          .bk_wb_ready(fb_wb_ready[bank]),
          .bk_wb_opcode(bk_wb_opcode[bank*FREQ_OP_W+:FREQ_OP_W]),
          .bk_wb_entry(bk_wb_entry[bank*WBB_IDX_W+:WBB_IDX_W]),
          .bk_wb_addr(bk_wb_addr[bank*LA_W+:LA_W]),
          .bk_wb_data(bk_wb_data[bank*LINE_W+:LINE_W]),
          .bk_wb_poison(bk_wb_poison[bank*LINE_WORDS+:LINE_WORDS]),
          .bk_fill_valid(fb_fill_valid[bank]),
          .bk_fill_mshr(fb_fill_mshr),
          .bk_fill_resp(fb_fill_resp),
          .bk_fill_beat(fb_fill_beat),
          .bk_fill_data(fb_fill_data),
          .bk_fill_poison(fb_fill_poison),
          .bk_comp_valid(fb_comp_valid[bank]),
          .bk_comp_entry(fb_comp_entry),
          .bk_data_sent_valid(fb_data_sent_valid[bank]),
          .bk_data_sent_entry(fb_data_sent_entry),
          .bk_compack_valid(bk_compack_valid[bank]),
          .bk_compack_ready(fb_compack_ready[bank]),
          .bk_compack_mshr(bk_compack_mshr[bank*MSHR_W+:MSHR_W]),
          .bk_prot_err(bk_prot_err[bank*PROT_ERR_W+:PROT_ERR_W]),
          .bk_snp_valid(fb_snp_valid[bank]),
          .bk_snp_ready(bk_snp_ready[bank]),
          .bk_snp_entry(fb_snp_entry[bank*SNP_ENTRY_W+:SNP_ENTRY_W]),
          .bk_snp_kind(fb_snp_kind[bank]),
          .bk_snp_type(fb_snp_type[bank]),
          .bk_snp_addr(fb_snp_addr[bank*LA_W+:LA_W]),
          .bk_snp_l1_dirty(fb_snp_l1_dirty[bank]),
          .bk_snp_data(fb_snp_data[bank*LINE_W+:LINE_W]),
          .bk_snp_poison(fb_snp_poison[bank*LINE_WORDS+:LINE_WORDS]),
          .bk_snp_result_valid(bk_snp_result_valid[bank]),
          .bk_snp_result_entry(bk_snp_result_entry[bank*SNP_ENTRY_W+:SNP_ENTRY_W]),
          .bk_snp_result_code(bk_snp_result_code[bank*SNP_RES_W+:SNP_RES_W]),
          .bk_snp_result_state(bk_snp_result_state[bank]),
          .bk_snp_result_data(bk_snp_result_data[bank]),
          .bk_snp_rdata_valid(bk_snp_rdata_valid[bank]),
          .bk_snp_rdata_entry(bk_snp_rdata_entry[bank*SNP_ENTRY_W+:SNP_ENTRY_W]),
          .bk_snp_rdata(bk_snp_rdata[bank*LINE_W+:LINE_W]),
          .bk_snp_rdata_poison(bk_snp_rdata_poison[bank*LINE_WORDS+:LINE_WORDS]),
          .bk_snp_pack_valid(bk_snp_pack_valid[bank*NUM_CORES+:NUM_CORES]),
          .bk_snp_pack_entry(bk_snp_pack_entry[bank*NUM_CORES*SNP_ENTRY_W+:NUM_CORES*SNP_ENTRY_W]),
          .bk_snp_pack_data(bk_snp_pack_data[bank*NUM_CORES*LINE_W+:NUM_CORES*LINE_W]),
          .bk_snp_pack_poison(bk_snp_pack_poison[bank*NUM_CORES*LINE_WORDS+:NUM_CORES*LINE_WORDS]),
          .bk_snp_probe_done(bk_snp_probe_done[bank*SNP_ENTRIES+:SNP_ENTRIES]),
          .bk_snp_wake(bk_snp_wake[bank]),
          .bk_eff_mask(part_eff_mask[bank*MASK_W+:MASK_W]),
          .bk_init_done(bk_init_done[bank]),
          .bk_evt_valid(bk_evt_valid[bank]),
          .bk_evt_part(bk_evt_part[bank*PART_W+:PART_W]),
          .bk_evt_hit(bk_evt_hit[bank]),
          .bk_evt_miss(bk_evt_miss[bank]),
          .bk_evt_core(bk_evt_core[bank*CORE_W+:CORE_W]),
          .bk_evt_addr(bk_evt_addr[bank*LA_W+:LA_W]),
          .bk_evt_evict_valid(bk_evt_evict_valid[bank]),
          .bk_evt_evict_owner(bk_evt_evict_owner[bank*PART_W+:PART_W]),
          .bk_evt_evict_part(bk_evt_evict_part[bank*PART_W+:PART_W]),
          .bk_ifill_valid(fab_ifill_valid[bank]),
          .bk_ifill_part(fab_ifill_part),
          .bk_ifill_addr(fab_ifill_addr),
          .bk_ifill_evt_valid(bk_ifill_evt_valid[bank]),
          .bk_ifill_evt_src(bk_ifill_evt_src[bank]),
          .bk_ifill_evt_outcome(bk_ifill_evt_outcome[bank*FILL_OUT_W+:FILL_OUT_W]),
          .bk_ifill_evt_part(bk_ifill_evt_part[bank*PART_W+:PART_W]),
          .bk_ifill_qdrop(bk_ifill_qdrop[bank*NUM_CORES+:NUM_CORES]),
          .csr_pref_enable(csr_pref_enable),
          .bk_pref_rpt_valid(bk_pref_rpt_valid[bank]),
          .bk_pref_rpt_pop(bk_pref_rpt_pop[bank]),
          .bk_pref_rpt_addr(bk_pref_rpt_addr[bank*LA_W+:LA_W]),
          .bk_pref_rpt_part(bk_pref_rpt_part[bank*PART_W+:PART_W]),
          .bk_pref_busy(bk_pref_busy[bank*NUM_CORES+:NUM_CORES]),
          .bk_pfill_valid(pf_fill_valid[bank]),
          .bk_pfill_part(pf_fill_part),
          .bk_pfill_addr(pf_fill_addr),
          .bk_pfill_qdrop(bk_pfill_qdrop[bank*NUM_CORES+:NUM_CORES]),
          .bk_pref_hit_valid(bk_pref_hit_valid[bank]),
          .bk_pref_hit_part(bk_pref_hit_part[bank*PART_W+:PART_W]),
          .bk_pref_rdrop_valid(bk_pref_rdrop_valid[bank]),
          .bk_pref_rdrop_part(bk_pref_rdrop_part[bank*PART_W+:PART_W]),
          .bk_mnt_valid(bk_mnt_valid[bank]),
          .bk_mnt_ready(bk_mnt_ready[bank]),
          .bk_mnt_op(bk_mnt_op[bank*MNT_OP_W+:MNT_OP_W]),
          .bk_mnt_by_addr(bk_mnt_by_addr[bank]),
          .bk_mnt_addr(bk_mnt_addr[bank*LA_W+:LA_W]),
          .bk_mnt_set(bk_mnt_set[bank*SET_W+:SET_W]),
          .bk_mnt_way(bk_mnt_way[bank*WAY_W+:WAY_W]),
          .bk_mnt_part_en(bk_mnt_part_en[bank]),
          .bk_mnt_part(bk_mnt_part[bank*PART_W+:PART_W]),
          .bk_mnt_res_valid(bk_mnt_res_valid[bank]),
          .bk_mnt_res_code(bk_mnt_res_code[bank*MNT_RES_W+:MNT_RES_W]),
          .bk_mnt_wb_sent(bk_mnt_wb_sent[bank]),
          .bk_mnt_pending(bk_mnt_pending[bank]),
          .bk_way_enable(mnt_way_enable[bank*NUM_WAYS+:NUM_WAYS]),
          .bk_scrub_valid(ras_scrub_valid[bank]),
          .bk_scrub_ready(bk_scrub_ready[bank]),
          .bk_scrub_set(ras_scrub_set[bank*SET_W+:SET_W]),
          .bk_scrub_way(ras_scrub_way[bank*WAY_W+:WAY_W]),
          .bk_err_valid(bk_err_valid[bank]),
          .bk_err_ready(bk_err_ready[bank]),
          .bk_err_class(bk_err_class[bank*ERR_CLASS_W+:ERR_CLASS_W]),
          .bk_err_array(bk_err_array[bank*ERR_ARRAY_W+:ERR_ARRAY_W]),
          .bk_err_set(bk_err_set[bank*SET_W+:SET_W]),
          .bk_err_way(bk_err_way[bank*WAY_W+:WAY_W]),
          .bk_err_word(bk_err_word[bank*3+:3]),
          .bk_err_syndrome(bk_err_syndrome[bank*8+:8])
      );
    end
  endgenerate

endmodule
