// Miss status holding registers

module lt_mshr (
    clk,
    rst_n,
    tp_cam_addr_t1,
    mshr_cam_hit_t1,
    mshr_rq_cam_hit_t1,
    mshr_valid,
    mshr_state,
    mshr_kind,
    mshr_way,
    mshr_set,
    mshr_addr,
    mshr_core,
    mshr_respond,
    mshr_merge_ok,
    mshr_free_any,
    mshr_free_idx,
    mshr_fill_room,
    rec_wait,
    rec_alloc_t4,
    rec_rsv,
    tp_mshr_alloc_t4,
    tp_mshr_alloc_idx_t4,
    tp_mshr_alloc_kind_t4,
    tp_mshr_alloc_fop_valid_t4,
    tp_mshr_alloc_fop_t4,
    tp_mshr_alloc_core_t4,
    tp_mshr_alloc_txn_t4,
    tp_mshr_alloc_opcode_t4,
    tp_mshr_alloc_part_t4,
    tp_mshr_alloc_addr_t4,
    tp_mshr_alloc_way_t4,
    tp_mshr_alloc_victim_valid_t4,
    tp_mshr_alloc_victim_idx_t4,
    tp_mshr_alloc_probe_cores_t4,
    tp_mshr_alloc_probe_type_t4,
    tp_mshr_alloc_pre_state_t4,
    tp_mshr_alloc_grant_t4,
    tp_mshr_alloc_data_t4,
    tp_mshr_alloc_mask_t4,
    tp_mshr_alloc_poison_t4,
    tp_mshr_merge_t4,
    tp_mshr_merge_idx_t4,
    tp_mshr_merge_core_t4,
    tp_mshr_merge_txn_t4,
    tp_mshr_merge_data_t4,
    tp_mshr_merge_mask_t4,
    tp_mshr_merge_poison_t4,
    tp_mshr_snoop_inv_t4,
    tp_mshr_snoop_inv_idx_t4,
    mshr_cpl_req,
    tp_mshr_cpl_t0,
    tp_mshr_cpl_idx_t0,
    tp_mshr_cpl_t4,
    tp_mshr_cpl_idx_t4,
    tp_mshr_cpl_present_t4,
    mshr_cpl_data,
    mshr_cpl_poison,
    mshr_cpl_grant,
    mshr_cpl_respond,
    mshr_cpl_nodata,
    mshr_cpl_refetched,
    mshr_cpl_state,
    mshr_cpl_core,
    mshr_cpl_txn,
    mshr_cpl_opcode,
    mshr_cpl_kind,
    mshr_cpl_addr,
    mshr_cpl_way,
    mshr_cpl_part,
    mshr_cpl_probe_cores,
    mshr_cpl_probe_type,
    mshr_cpl_compack,
    mshr_cpl_ack_valid,
    mshr_cpl_ack_core,
    mshr_cpl_ack_txn,
    dir_pack_valid,
    dir_pack_issuer,
    dir_pack_state,
    dir_pack_data,
    dir_pack_poison,
    dir_probe_done,
    mshr_probe_valid,
    mshr_probe_ready,
    mshr_probe_issuer,
    mshr_probe_cores,
    mshr_probe_type,
    mshr_probe_addr,
    dat_mshr_valid,
    dat_mshr_idx,
    dat_mshr_data,
    dat_mshr_poison,
    dat_mshr_dbe,
    ev_probe_done,
    ev_release_pulse,
    bk_rd_valid,
    bk_rd_ready,
    bk_rd_opcode,
    bk_rd_mshr,
    bk_rd_addr,
    bk_fill_valid,
    bk_fill_mshr,
    bk_fill_resp,
    bk_fill_beat,
    bk_fill_data,
    bk_fill_poison,
    bk_compack_valid,
    bk_compack_ready,
    bk_compack_mshr,
    mshr_prot_err,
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
    mshr_wake_valid,
    mshr_wake_slot,
    tp_wake_take
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the MSHRs use, and the bank number does not
  // change the MSHR logic.
  parameter BANK_ID = 0;
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam M = MSHRS_PER_BANK;

  input wire clk;
  input wire rst_n;

  // T1 lookup
  input wire [LA_W-1:0] tp_cam_addr_t1;
  output reg [M-1:0] mshr_cam_hit_t1;
  output wire mshr_rq_cam_hit_t1;

  // Live status
  output wire [M-1:0] mshr_valid;
  output wire [M*MSHR_ST_W-1:0] mshr_state;
  output wire [M*MSHR_KIND_W-1:0] mshr_kind;
  output wire [M*WAY_W-1:0] mshr_way;
  output wire [M*SET_W-1:0] mshr_set;
  output wire [M*LA_W-1:0] mshr_addr;
  output wire [M*CORE_W-1:0] mshr_core;
  output wire [M-1:0] mshr_respond;
  output wire [M-1:0] mshr_merge_ok;
  output wire mshr_free_any;
  input wire rec_wait;
  input wire rec_alloc_t4;
  output wire rec_rsv;
  output reg [MSHR_W-1:0] mshr_free_idx;
  output wire mshr_fill_room;

  // Allocation at T4
  input wire tp_mshr_alloc_t4;
  input wire [MSHR_W-1:0] tp_mshr_alloc_idx_t4;
  input wire [MSHR_KIND_W-1:0] tp_mshr_alloc_kind_t4;
  input wire tp_mshr_alloc_fop_valid_t4;
  input wire [FREQ_OP_W-1:0] tp_mshr_alloc_fop_t4;
  input wire [CORE_W-1:0] tp_mshr_alloc_core_t4;
  input wire [TXN_W-1:0] tp_mshr_alloc_txn_t4;
  input wire [REQ_OP_W-1:0] tp_mshr_alloc_opcode_t4;
  input wire [PART_W-1:0] tp_mshr_alloc_part_t4;
  input wire [LA_W-1:0] tp_mshr_alloc_addr_t4;
  input wire [WAY_W-1:0] tp_mshr_alloc_way_t4;
  input wire tp_mshr_alloc_victim_valid_t4;
  input wire [WBB_IDX_W-1:0] tp_mshr_alloc_victim_idx_t4;
  input wire [NUM_CORES-1:0] tp_mshr_alloc_probe_cores_t4;
  input wire tp_mshr_alloc_probe_type_t4;
  input wire [STATE_W-1:0] tp_mshr_alloc_pre_state_t4;
  input wire tp_mshr_alloc_grant_t4;
  input wire [LINE_W-1:0] tp_mshr_alloc_data_t4;
  input wire [LINE_BYTES-1:0] tp_mshr_alloc_mask_t4;
  input wire [LINE_WORDS-1:0] tp_mshr_alloc_poison_t4;

  // Store merge at T4
  input wire tp_mshr_merge_t4;
  input wire [MSHR_W-1:0] tp_mshr_merge_idx_t4;
  input wire [CORE_W-1:0] tp_mshr_merge_core_t4;
  input wire [TXN_W-1:0] tp_mshr_merge_txn_t4;
  input wire [LINE_W-1:0] tp_mshr_merge_data_t4;
  input wire [LINE_BYTES-1:0] tp_mshr_merge_mask_t4;
  input wire [LINE_WORDS-1:0] tp_mshr_merge_poison_t4;

  // Snoop on an upgrade's S copy
  input wire tp_mshr_snoop_inv_t4;
  input wire [MSHR_W-1:0] tp_mshr_snoop_inv_idx_t4;

  // Completion pass
  output wire [M-1:0] mshr_cpl_req;
  input wire tp_mshr_cpl_t0;
  input wire [MSHR_W-1:0] tp_mshr_cpl_idx_t0;
  input wire tp_mshr_cpl_t4;
  input wire [MSHR_W-1:0] tp_mshr_cpl_idx_t4;
  input wire tp_mshr_cpl_present_t4;
  output reg [LINE_W-1:0] mshr_cpl_data;
  output reg [LINE_WORDS-1:0] mshr_cpl_poison;
  output reg mshr_cpl_grant;
  output reg mshr_cpl_respond;
  output reg mshr_cpl_nodata;
  output reg mshr_cpl_refetched;
  output reg [STATE_W-1:0] mshr_cpl_state;
  output reg [CORE_W-1:0] mshr_cpl_core;
  output reg [TXN_W-1:0] mshr_cpl_txn;
  output reg [REQ_OP_W-1:0] mshr_cpl_opcode;
  output reg [MSHR_KIND_W-1:0] mshr_cpl_kind;
  output reg [LA_W-1:0] mshr_cpl_addr;
  output reg [WAY_W-1:0] mshr_cpl_way;
  output reg [PART_W-1:0] mshr_cpl_part;
  output reg [NUM_CORES-1:0] mshr_cpl_probe_cores;
  output reg mshr_cpl_probe_type;
  output reg mshr_cpl_compack;
  output reg [MERGE_MAX-1:0] mshr_cpl_ack_valid;
  output reg [MERGE_MAX*CORE_W-1:0] mshr_cpl_ack_core;
  output reg [MERGE_MAX*TXN_W-1:0] mshr_cpl_ack_txn;

  // Probe acks and data
  input wire [NUM_CORES-1:0] dir_pack_valid;
  input wire [NUM_CORES*PRB_ISSUER_W-1:0] dir_pack_issuer;
  input wire [NUM_CORES*STATE_W-1:0] dir_pack_state;
  input wire [NUM_CORES*LINE_W-1:0] dir_pack_data;
  input wire [NUM_CORES*LINE_WORDS-1:0] dir_pack_poison;
  input wire [ISSUERS-1:0] dir_probe_done;
  output reg mshr_probe_valid;
  input wire mshr_probe_ready;
  output reg [PRB_ISSUER_W-1:0] mshr_probe_issuer;
  output reg [NUM_CORES-1:0] mshr_probe_cores;
  output reg mshr_probe_type;
  output reg [LA_W-1:0] mshr_probe_addr;
  input wire dat_mshr_valid;
  input wire [MSHR_W-1:0] dat_mshr_idx;
  input wire [LINE_W-1:0] dat_mshr_data;
  input wire [LINE_WORDS-1:0] dat_mshr_poison;
  input wire dat_mshr_dbe;
  input wire [WBB_ENTRIES-1:0] ev_probe_done;
  input wire [WBB_ENTRIES-1:0] ev_release_pulse;

  // Fabric
  output wire bk_rd_valid;
  input wire bk_rd_ready;
  output wire [FREQ_OP_W-1:0] bk_rd_opcode;
  output wire [MSHR_W-1:0] bk_rd_mshr;
  output wire [LA_W-1:0] bk_rd_addr;
  input wire bk_fill_valid;
  input wire [MSHR_W-1:0] bk_fill_mshr;
  input wire bk_fill_resp;
  input wire bk_fill_beat;
  input wire [BEAT_W-1:0] bk_fill_data;
  input wire [BEAT_WORDS-1:0] bk_fill_poison;
  output wire bk_compack_valid;
  input wire bk_compack_ready;
  output wire [MSHR_W-1:0] bk_compack_mshr;
  output reg [PROT_ERR_W-1:0] mshr_prot_err;

  // Replay queue
  input wire tp_park_t4;
  input wire [SLOT_W-1:0] tp_park_slot_t4;
  input wire [LA_W-1:0] tp_park_addr_t4;
  input wire [WAKE_W-1:0] tp_park_wake_t4;
  input wire [MSHR_W-1:0] tp_park_mshr_t4;
  input wire [WBB_IDX_W-1:0] tp_park_wbb_t4;
  input wire tp_replay_t4;
  input wire [SLOT_W-1:0] tp_replay_slot_t4;
  input wire tp_snp_done_t4;
  input wire [NUM_SLOTS-1:0] tp_rb_busy;
  output wire mshr_wake_valid;
  output wire [SLOT_W-1:0] mshr_wake_slot;
  input wire tp_wake_take;

  // Per-entry outputs
  wire [M*TXN_W-1:0] entry_txn;
  wire [M*REQ_OP_W-1:0] entry_opcode;
  wire [M*PART_W-1:0] entry_part;
  wire [M*NUM_CORES-1:0] entry_probe_cores;
  wire [M-1:0] entry_probe_type;
  wire [M*NUM_CORES-1:0] entry_send_cores;
  wire [M-1:0] entry_send_type;
  wire [M*FREQ_OP_W-1:0] entry_fop;
  wire [M-1:0] entry_fop_valid;
  wire [M-1:0] entry_freq_pending;
  wire [M-1:0] entry_fill_wait;
  wire [M-1:0] entry_fill_next_beat;
  wire [M-1:0] entry_probe_want;
  wire [M-1:0] entry_upgrade_only;
  wire [M-1:0] entry_refetched;
  wire [M-1:0] entry_grant;
  wire [M*STATE_W-1:0] entry_install_state;
  wire [M*LINE_W-1:0] entry_line_data;
  wire [M*LINE_WORDS-1:0] entry_line_poison;
  wire [M*MERGE_MAX-1:0] entry_ack_valid;
  wire [M*MERGE_MAX*CORE_W-1:0] entry_ack_core;
  wire [M*MERGE_MAX*TXN_W-1:0] entry_ack_txn;

  // Per-entry inputs
  reg [M-1:0] l1_wr;
  reg [M-1:0] probe_kept;
  reg [M*LINE_W-1:0] l1_data;
  reg [M*LINE_WORDS-1:0] l1_poison;
  wire [M-1:0] freq_load;
  wire [M-1:0] probe_grant;
  wire [M-1:0] probe_issue;
  reg [MSHR_W-1:0] probe_grant_idx;
  reg [NUM_CORES-1:0] probe_grant_cores;
  reg probe_grant_type;
  reg [LA_W-1:0] probe_grant_addr;
  wire [M-1:0] freq_sent;

  reg fill_waiting;
  reg fill_in_order;
  wire fill_accept = bk_fill_valid && fill_waiting && fill_in_order;

  // Check a fill beat against its MSHR
  integer fill_entry;
  always @(*) begin
    fill_waiting  = 1'b0;
    fill_in_order = 1'b0;
    for (fill_entry = 0; fill_entry < M; fill_entry = fill_entry + 1) begin
      if (bk_fill_mshr == fill_entry[MSHR_W-1:0]) begin
        fill_waiting  = entry_fill_wait[fill_entry];
        fill_in_order = (bk_fill_beat == entry_fill_next_beat[fill_entry]);
      end
    end
  end

  // Route probe acks to the MSHR that issued the probe: prior state, and L1 dirty data
  integer entry;
  integer core;
  always @(*) begin
    l1_wr = {M{1'b0}};
    probe_kept = {M{1'b0}};
    l1_data = {(M * LINE_W) {1'b0}};
    l1_poison = {(M * LINE_WORDS) {1'b0}};
    for (entry = 0; entry < M; entry = entry + 1) begin
      for (core = 0; core < NUM_CORES; core = core + 1) begin
        if (dir_pack_valid[core] &&
            {{(32 - PRB_ISSUER_W) {1'b0}}, dir_pack_issuer[core*PRB_ISSUER_W+:PRB_ISSUER_W]} ==
            ISSUER_MSHR_BASE + entry && dir_pack_state[core*STATE_W+:STATE_W] != ST_I) begin
          probe_kept[entry] = 1'b1;
        end
        if (dir_pack_valid[core] &&
            {{(32 - PRB_ISSUER_W) {1'b0}}, dir_pack_issuer[core*PRB_ISSUER_W+:PRB_ISSUER_W]} ==
            ISSUER_MSHR_BASE + entry &&
            dir_pack_state[core*STATE_W+:STATE_W] == ST_M) begin
          l1_wr[entry] = 1'b1;
          l1_data[entry*LINE_W+:LINE_W] = l1_data[entry*LINE_W+:LINE_W] |
              dir_pack_data[core*LINE_W+:LINE_W];
          l1_poison[entry*LINE_WORDS+:LINE_WORDS] = l1_poison[entry*LINE_WORDS+:LINE_WORDS] |
              dir_pack_poison[core*LINE_WORDS+:LINE_WORDS];
        end
      end
    end
  end

  // Instantiate the entries
  genvar index;
  generate
    for (index = 0; index < M; index = index + 1) begin : g_entry
      lt_mshr_entry #(
          .NUM_CORES(NUM_CORES),
          .NUM_WAYS(NUM_WAYS),
          .NUM_BANKS(NUM_BANKS),
          .SETS_PER_BANK(SETS_PER_BANK),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .PA_WIDTH(PA_WIDTH)
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .mshr_alloc(tp_mshr_alloc_t4 && tp_mshr_alloc_idx_t4 == index),
          .mshr_alloc_kind(tp_mshr_alloc_kind_t4),
          .mshr_alloc_fop_valid(tp_mshr_alloc_fop_valid_t4),
          .mshr_alloc_fop(tp_mshr_alloc_fop_t4),
          .mshr_alloc_core(tp_mshr_alloc_core_t4),
          .mshr_alloc_txn(tp_mshr_alloc_txn_t4),
          .mshr_alloc_opcode(tp_mshr_alloc_opcode_t4),
          .mshr_alloc_part(tp_mshr_alloc_part_t4),
          .mshr_alloc_addr(tp_mshr_alloc_addr_t4),
          .mshr_alloc_way(tp_mshr_alloc_way_t4),
          .mshr_alloc_victim_valid(tp_mshr_alloc_victim_valid_t4),
          .mshr_alloc_victim_idx(tp_mshr_alloc_victim_idx_t4),
          .mshr_alloc_probe_cores(tp_mshr_alloc_probe_cores_t4),
          .mshr_alloc_probe_type(tp_mshr_alloc_probe_type_t4),
          .mshr_alloc_pre_state(tp_mshr_alloc_pre_state_t4),
          .mshr_alloc_grant(tp_mshr_alloc_grant_t4),
          .mshr_alloc_data(tp_mshr_alloc_data_t4),
          .mshr_alloc_mask(tp_mshr_alloc_mask_t4),
          .mshr_alloc_poison(tp_mshr_alloc_poison_t4),
          .mshr_merge(tp_mshr_merge_t4 && tp_mshr_merge_idx_t4 == index),
          .mshr_merge_core(tp_mshr_merge_core_t4),
          .mshr_merge_txn(tp_mshr_merge_txn_t4),
          .mshr_merge_data(tp_mshr_merge_data_t4),
          .mshr_merge_mask(tp_mshr_merge_mask_t4),
          .mshr_merge_poison(tp_mshr_merge_poison_t4),
          .mshr_fill(fill_accept && bk_fill_mshr == index),
          .mshr_fill_beat(bk_fill_beat),
          .mshr_fill_resp(bk_fill_resp),
          .mshr_fill_data(bk_fill_data),
          .mshr_fill_poison(bk_fill_poison),
          .mshr_l1_wr(l1_wr[index]),
          .mshr_l1_data(l1_data[index*LINE_W+:LINE_W]),
          .mshr_l1_poison(l1_poison[index*LINE_WORDS+:LINE_WORDS]),
          .mshr_l2_wr(dat_mshr_valid && dat_mshr_idx == index),
          .mshr_l2_data(dat_mshr_data),
          .mshr_l2_poison(dat_mshr_poison),
          .mshr_l2_dbe(dat_mshr_dbe),
          .mshr_probe_done(dir_probe_done[ISSUER_MSHR_BASE+index]),
          .mshr_probe_issue(probe_issue[index]),
          .mshr_probe_kept(probe_kept[index]),
          .ev_probe_done(ev_probe_done),
          .mshr_freq_load(freq_load[index]),
          .mshr_freq_sent(freq_sent[index]),
          .mshr_snoop_inv(tp_mshr_snoop_inv_t4 && tp_mshr_snoop_inv_idx_t4 == index),
          .mshr_cpl_start(tp_mshr_cpl_t0 && tp_mshr_cpl_idx_t0 == index),
          .mshr_cpl_done(tp_mshr_cpl_t4 && tp_mshr_cpl_idx_t4 == index),
          .mshr_valid(mshr_valid[index]),
          .mshr_state(mshr_state[index*MSHR_ST_W+:MSHR_ST_W]),
          .mshr_kind(mshr_kind[index*MSHR_KIND_W+:MSHR_KIND_W]),
          .mshr_addr(mshr_addr[index*LA_W+:LA_W]),
          .mshr_way(mshr_way[index*WAY_W+:WAY_W]),
          .mshr_core(mshr_core[index*CORE_W+:CORE_W]),
          .mshr_txn(entry_txn[index*TXN_W+:TXN_W]),
          .mshr_opcode(entry_opcode[index*REQ_OP_W+:REQ_OP_W]),
          .mshr_part(entry_part[index*PART_W+:PART_W]),
          .mshr_probe_cores(entry_probe_cores[index*NUM_CORES+:NUM_CORES]),
          .mshr_probe_type(entry_probe_type[index]),
          .mshr_send_cores(entry_send_cores[index*NUM_CORES+:NUM_CORES]),
          .mshr_send_type(entry_send_type[index]),
          .mshr_fop(entry_fop[index*FREQ_OP_W+:FREQ_OP_W]),
          .mshr_fop_valid(entry_fop_valid[index]),
          .mshr_freq_pending(entry_freq_pending[index]),
          .mshr_fill_wait(entry_fill_wait[index]),
          .mshr_fill_next_beat(entry_fill_next_beat[index]),
          .mshr_probe_want(entry_probe_want[index]),
          .mshr_merge_ok(mshr_merge_ok[index]),
          .mshr_cpl_req(mshr_cpl_req[index]),
          .mshr_respond(mshr_respond[index]),
          .mshr_upgrade_only(entry_upgrade_only[index]),
          .mshr_refetched(entry_refetched[index]),
          .mshr_grant(entry_grant[index]),
          .mshr_install_state(entry_install_state[index*STATE_W+:STATE_W]),
          .mshr_line_data(entry_line_data[index*LINE_W+:LINE_W]),
          .mshr_line_poison(entry_line_poison[index*LINE_WORDS+:LINE_WORDS]),
          .mshr_ack_valid(entry_ack_valid[index*MERGE_MAX+:MERGE_MAX]),
          .mshr_ack_core(entry_ack_core[index*MERGE_MAX*CORE_W+:MERGE_MAX*CORE_W]),
          .mshr_ack_txn(entry_ack_txn[index*MERGE_MAX*TXN_W+:MERGE_MAX*TXN_W])
      );

      assign mshr_set[index*SET_W+:SET_W] = mshr_addr[index*LA_W+BANK_BITS+:SET_W];
    end
  endgenerate

  // Look up MSHRs at T1 and find the lowest free one
  integer lookup;
  always @(*) begin
    mshr_free_idx = {MSHR_W{1'b0}};
    for (lookup = M - 1; lookup >= 0; lookup = lookup - 1) begin
      mshr_cam_hit_t1[lookup] = mshr_valid[lookup] &&
          (mshr_addr[lookup*LA_W+:LA_W] == tp_cam_addr_t1);
      if (!mshr_valid[lookup]) mshr_free_idx = lookup[MSHR_W-1:0];
    end
  end

  // Drive the completion pass
  integer cpl_entry;
  always @(*) begin
    mshr_cpl_data = {LINE_W{1'b0}};
    mshr_cpl_poison = {LINE_WORDS{1'b0}};
    mshr_cpl_grant = GRANT_S;
    mshr_cpl_respond = 1'b0;
    mshr_cpl_nodata = 1'b0;
    mshr_cpl_refetched = 1'b0;
    mshr_cpl_state = ST_I;
    mshr_cpl_core = {CORE_W{1'b0}};
    mshr_cpl_txn = {TXN_W{1'b0}};
    mshr_cpl_opcode = {REQ_OP_W{1'b0}};
    mshr_cpl_kind = MSHR_MISS;
    mshr_cpl_addr = {LA_W{1'b0}};
    mshr_cpl_way = {WAY_W{1'b0}};
    mshr_cpl_part = {PART_W{1'b0}};
    mshr_cpl_probe_cores = {NUM_CORES{1'b0}};
    mshr_cpl_probe_type = PRB_INVALIDATE;
    mshr_cpl_compack = 1'b0;
    mshr_cpl_ack_valid = {MERGE_MAX{1'b0}};
    mshr_cpl_ack_core = {(MERGE_MAX * CORE_W) {1'b0}};
    mshr_cpl_ack_txn = {(MERGE_MAX * TXN_W) {1'b0}};
    for (cpl_entry = 0; cpl_entry < M; cpl_entry = cpl_entry + 1) begin
      if (tp_mshr_cpl_idx_t4 == cpl_entry[MSHR_W-1:0]) begin
        mshr_cpl_data = entry_line_data[cpl_entry*LINE_W+:LINE_W];
        mshr_cpl_poison = entry_line_poison[cpl_entry*LINE_WORDS+:LINE_WORDS];
        mshr_cpl_grant = entry_grant[cpl_entry];
        mshr_cpl_respond = mshr_respond[cpl_entry];
        mshr_cpl_nodata = entry_upgrade_only[cpl_entry] && tp_mshr_cpl_present_t4;
        mshr_cpl_refetched = entry_refetched[cpl_entry];
        mshr_cpl_state = entry_install_state[cpl_entry*STATE_W+:STATE_W];
        mshr_cpl_core = mshr_core[cpl_entry*CORE_W+:CORE_W];
        mshr_cpl_txn = entry_txn[cpl_entry*TXN_W+:TXN_W];
        mshr_cpl_opcode = entry_opcode[cpl_entry*REQ_OP_W+:REQ_OP_W];
        mshr_cpl_kind = mshr_kind[cpl_entry*MSHR_KIND_W+:MSHR_KIND_W];
        mshr_cpl_addr = mshr_addr[cpl_entry*LA_W+:LA_W];
        mshr_cpl_way = mshr_way[cpl_entry*WAY_W+:WAY_W];
        mshr_cpl_part = entry_part[cpl_entry*PART_W+:PART_W];
        mshr_cpl_probe_cores = entry_probe_cores[cpl_entry*NUM_CORES+:NUM_CORES];
        mshr_cpl_probe_type = entry_probe_type[cpl_entry];
        mshr_cpl_compack = entry_fop_valid[cpl_entry];
        mshr_cpl_ack_valid = entry_ack_valid[cpl_entry*MERGE_MAX+:MERGE_MAX];
        mshr_cpl_ack_core = entry_ack_core[cpl_entry*MERGE_MAX*CORE_W+:MERGE_MAX*CORE_W];
        mshr_cpl_ack_txn = entry_ack_txn[cpl_entry*MERGE_MAX*TXN_W+:MERGE_MAX*TXN_W];
      end
    end
  end

  // Send the deferred probes of upgrades and refetches one at a time
  wire probe_free = !mshr_probe_valid || mshr_probe_ready;
  wire probe_load = probe_free && (entry_probe_want != {M{1'b0}});

  assign probe_issue = probe_load ? probe_grant : {M{1'b0}};

  lt_rr_arb #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .NUM_REQ(M)
  ) u_probe_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(entry_probe_want),
      .accept(probe_load),
      .grant(probe_grant)
  );

  integer probe_entry;
  always @(*) begin
    probe_grant_idx   = {MSHR_W{1'b0}};
    probe_grant_cores = {NUM_CORES{1'b0}};
    probe_grant_type  = PRB_INVALIDATE;
    probe_grant_addr  = {LA_W{1'b0}};
    for (probe_entry = 0; probe_entry < M; probe_entry = probe_entry + 1) begin
      if (probe_grant[probe_entry]) begin
        probe_grant_idx   = probe_entry[MSHR_W-1:0];
        probe_grant_cores = entry_send_cores[probe_entry*NUM_CORES+:NUM_CORES];
        probe_grant_type  = entry_send_type[probe_entry];
        probe_grant_addr  = mshr_addr[probe_entry*LA_W+:LA_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_probe_valid  <= 1'b0;
      mshr_probe_issuer <= {PRB_ISSUER_W{1'b0}};
      mshr_probe_cores  <= {NUM_CORES{1'b0}};
      mshr_probe_type   <= PRB_INVALIDATE;
      mshr_probe_addr   <= {LA_W{1'b0}};
    end else if (probe_free) begin
      mshr_probe_valid <= probe_load;
      if (probe_load) begin
        mshr_probe_issuer <= ISSUER_MSHR_BASE[PRB_ISSUER_W-1:0] |
            {{(PRB_ISSUER_W - MSHR_W) {1'b0}}, probe_grant_idx};
        mshr_probe_cores <= probe_grant_cores;
        mshr_probe_type <= probe_grant_type;
        mshr_probe_addr <= probe_grant_addr;
      end
    end
  end

  // Flag fill beats that no MSHR waits for
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_prot_err <= {PROT_ERR_W{1'b0}};
    end else begin
      mshr_prot_err <= {PROT_ERR_W{1'b0}};
      mshr_prot_err[PROT_FUP_NO_ENTRY] <= bk_fill_valid && !fill_waiting;
      mshr_prot_err[PROT_FUP_BAD_BEAT] <= bk_fill_valid && fill_waiting && !fill_in_order;
    end
  end

  // Send reads and COMP_ACKs
  lt_mshr_fabric #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_fabric (
      .clk(clk),
      .rst_n(rst_n),
      .mshr_freq_pending(entry_freq_pending),
      .mshr_fop(entry_fop),
      .mshr_addr(mshr_addr),
      .mshr_compack_push(tp_mshr_cpl_t4 && mshr_cpl_compack),
      .mshr_compack_push_idx(tp_mshr_cpl_idx_t4),
      .mshr_merge(tp_mshr_merge_t4),
      .mshr_merge_idx(tp_mshr_merge_idx_t4),
      .mshr_freq_load(freq_load),
      .mshr_freq_sent(freq_sent),
      .bk_rd_valid(bk_rd_valid),
      .bk_rd_ready(bk_rd_ready),
      .bk_rd_opcode(bk_rd_opcode),
      .bk_rd_mshr(bk_rd_mshr),
      .bk_rd_addr(bk_rd_addr),
      .bk_compack_valid(bk_compack_valid),
      .bk_compack_ready(bk_compack_ready),
      .bk_compack_mshr(bk_compack_mshr)
  );

  // Park and wake requests
  lt_replay #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_replay (
      .clk(clk),
      .rst_n(rst_n),
      .tp_cam_addr_t1(tp_cam_addr_t1),
      .mshr_rq_cam_hit_t1(mshr_rq_cam_hit_t1),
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
      .tp_mshr_alloc_t4(tp_mshr_alloc_t4),
      .mshr_valid(mshr_valid),
      .mshr_addr(mshr_addr),
      .mshr_release(tp_mshr_cpl_t4),
      .mshr_release_idx(tp_mshr_cpl_idx_t4),
      .ev_release_pulse(ev_release_pulse),
      .mshr_free_any(mshr_free_any),
      .mshr_fill_room(mshr_fill_room),
      .rec_wait(rec_wait),
      .rec_alloc_t4(rec_alloc_t4),
      .rec_rsv(rec_rsv),
      .mshr_wake_valid(mshr_wake_valid),
      .mshr_wake_slot(mshr_wake_slot),
      .tp_wake_take(tp_wake_take)
  );

endmodule
