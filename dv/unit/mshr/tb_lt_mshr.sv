// MSHR unit testbench

module tb_lt_mshr;
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 4;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int M = MSHRS_PER_BANK;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Tag pipeline side
  logic [LA_W-1:0] tp_cam_addr_t1;
  logic tp_mshr_alloc_t4;
  logic [MSHR_W-1:0] tp_mshr_alloc_idx_t4;
  logic [MSHR_KIND_W-1:0] tp_mshr_alloc_kind_t4;
  logic tp_mshr_alloc_fop_valid_t4;
  logic [FREQ_OP_W-1:0] tp_mshr_alloc_fop_t4;
  logic [CORE_W-1:0] tp_mshr_alloc_core_t4;
  logic [TXN_W-1:0] tp_mshr_alloc_txn_t4;
  logic [REQ_OP_W-1:0] tp_mshr_alloc_opcode_t4;
  logic [PART_W-1:0] tp_mshr_alloc_part_t4;
  logic [LA_W-1:0] tp_mshr_alloc_addr_t4;
  logic [WAY_W-1:0] tp_mshr_alloc_way_t4;
  logic tp_mshr_alloc_victim_valid_t4;
  logic [WBB_IDX_W-1:0] tp_mshr_alloc_victim_idx_t4;
  logic [NUM_CORES-1:0] tp_mshr_alloc_probe_cores_t4;
  logic tp_mshr_alloc_probe_type_t4;
  logic [STATE_W-1:0] tp_mshr_alloc_pre_state_t4;
  logic tp_mshr_alloc_grant_t4;
  logic [LINE_W-1:0] tp_mshr_alloc_data_t4;
  logic [LINE_BYTES-1:0] tp_mshr_alloc_mask_t4;
  logic [LINE_WORDS-1:0] tp_mshr_alloc_poison_t4;
  logic tp_mshr_merge_t4;
  logic [MSHR_W-1:0] tp_mshr_merge_idx_t4;
  logic [CORE_W-1:0] tp_mshr_merge_core_t4;
  logic [TXN_W-1:0] tp_mshr_merge_txn_t4;
  logic [LINE_W-1:0] tp_mshr_merge_data_t4;
  logic [LINE_BYTES-1:0] tp_mshr_merge_mask_t4;
  logic [LINE_WORDS-1:0] tp_mshr_merge_poison_t4;
  logic tp_mshr_snoop_inv_t4;
  logic [MSHR_W-1:0] tp_mshr_snoop_inv_idx_t4;
  logic tp_mshr_cpl_t0;
  logic [MSHR_W-1:0] tp_mshr_cpl_idx_t0;
  logic tp_mshr_cpl_t4;
  logic [MSHR_W-1:0] tp_mshr_cpl_idx_t4;
  logic tp_mshr_cpl_present_t4;
  logic tp_park_t4;
  logic [SLOT_W-1:0] tp_park_slot_t4;
  logic [LA_W-1:0] tp_park_addr_t4;
  logic [WAKE_W-1:0] tp_park_wake_t4;
  logic [MSHR_W-1:0] tp_park_mshr_t4;
  logic [WBB_IDX_W-1:0] tp_park_wbb_t4;
  logic tp_replay_t4;
  logic [SLOT_W-1:0] tp_replay_slot_t4;
  logic [NUM_SLOTS-1:0] tp_rb_busy;
  logic tp_wake_take;

  // Other bank units and the fabric
  logic [NUM_CORES-1:0] dir_pack_valid;
  logic [NUM_CORES*PRB_ISSUER_W-1:0] dir_pack_issuer;
  logic [NUM_CORES*STATE_W-1:0] dir_pack_state;
  logic [NUM_CORES*LINE_W-1:0] dir_pack_data;
  logic [NUM_CORES*LINE_WORDS-1:0] dir_pack_poison;
  logic [ISSUERS-1:0] dir_probe_done;
  logic mshr_probe_ready;
  logic dat_mshr_valid;
  logic [MSHR_W-1:0] dat_mshr_idx;
  logic [LINE_W-1:0] dat_mshr_data;
  logic [LINE_WORDS-1:0] dat_mshr_poison;
  logic dat_mshr_dbe;
  logic [WBB_ENTRIES-1:0] ev_probe_done;
  logic [WBB_ENTRIES-1:0] ev_release_pulse;
  logic bk_rd_ready;
  logic bk_fill_valid;
  logic [MSHR_W-1:0] bk_fill_mshr;
  logic bk_fill_resp;
  logic bk_fill_beat;
  logic [BEAT_W-1:0] bk_fill_data;
  logic [BEAT_WORDS-1:0] bk_fill_poison;
  logic bk_compack_ready;

  // Outputs
  logic [M-1:0] mshr_cam_hit_t1;
  logic mshr_rq_cam_hit_t1;
  logic [M-1:0] mshr_valid;
  logic [M*MSHR_ST_W-1:0] mshr_state;
  logic [M*MSHR_KIND_W-1:0] mshr_kind;
  logic [M*WAY_W-1:0] mshr_way;
  logic [M*SET_W-1:0] mshr_set;
  logic [M*LA_W-1:0] mshr_addr;
  logic [M*CORE_W-1:0] mshr_core;
  logic [M-1:0] mshr_respond;
  logic [M-1:0] mshr_merge_ok;
  logic mshr_free_any;
  logic [MSHR_W-1:0] mshr_free_idx;
  logic rec_rsv;
  logic [M-1:0] mshr_cpl_req;
  logic [LINE_W-1:0] mshr_cpl_data;
  logic [LINE_WORDS-1:0] mshr_cpl_poison;
  logic mshr_cpl_grant;
  logic mshr_cpl_respond;
  logic mshr_cpl_nodata;
  logic mshr_cpl_refetched;
  logic [STATE_W-1:0] mshr_cpl_state;
  logic [CORE_W-1:0] mshr_cpl_core;
  logic [TXN_W-1:0] mshr_cpl_txn;
  logic [REQ_OP_W-1:0] mshr_cpl_opcode;
  logic [MSHR_KIND_W-1:0] mshr_cpl_kind;
  logic [LA_W-1:0] mshr_cpl_addr;
  logic [WAY_W-1:0] mshr_cpl_way;
  logic [PART_W-1:0] mshr_cpl_part;
  logic [NUM_CORES-1:0] mshr_cpl_probe_cores;
  logic mshr_cpl_probe_type;
  logic mshr_cpl_compack;
  logic [MERGE_MAX-1:0] mshr_cpl_ack_valid;
  logic [MERGE_MAX*CORE_W-1:0] mshr_cpl_ack_core;
  logic [MERGE_MAX*TXN_W-1:0] mshr_cpl_ack_txn;
  logic bk_rd_valid;
  logic [FREQ_OP_W-1:0] bk_rd_opcode;
  logic [MSHR_W-1:0] bk_rd_mshr;
  logic [LA_W-1:0] bk_rd_addr;
  logic bk_compack_valid;
  logic [MSHR_W-1:0] bk_compack_mshr;
  logic [PROT_ERR_W-1:0] mshr_prot_err;
  logic mshr_probe_valid;
  logic [PRB_ISSUER_W-1:0] mshr_probe_issuer;
  logic [NUM_CORES-1:0] mshr_probe_cores;
  logic mshr_probe_type;
  logic [LA_W-1:0] mshr_probe_addr;
  logic mshr_wake_valid;
  logic [SLOT_W-1:0] mshr_wake_slot;

  lt_mshr #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) dut (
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
      .rec_wait(1'b0),
      .rec_alloc_t4(1'b0),
      .rec_rsv(rec_rsv),
      .tp_mshr_alloc_t4(tp_mshr_alloc_t4),
      .tp_mshr_alloc_idx_t4(tp_mshr_alloc_idx_t4),
      .tp_mshr_alloc_kind_t4(tp_mshr_alloc_kind_t4),
      .tp_mshr_alloc_fop_valid_t4(tp_mshr_alloc_fop_valid_t4),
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
      .tp_snp_done_t4(1'b0),
      .tp_rb_busy(tp_rb_busy),
      .mshr_wake_valid(mshr_wake_valid),
      .mshr_wake_slot(mshr_wake_slot),
      .tp_wake_take(tp_wake_take)
  );

  int errors = 0;
  int cycle = 0;
  int prot_no_entry = 0;
  int prot_bad_beat = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("tb_lt_mshr: watchdog expired at cycle %0d", cycle);
      $finish;
    end
    if (mshr_prot_err[PROT_FUP_NO_ENTRY]) prot_no_entry <= prot_no_entry + 1;
    if (mshr_prot_err[PROT_FUP_BAD_BEAT]) prot_bad_beat <= prot_bad_beat + 1;
  end

  // Report a failed check and go on
  task automatic check(input logic ok, input string what);
    if (!ok) begin
      errors++;
      $display("tb_lt_mshr: FAIL %s (cycle %0d)", what, cycle);
    end
  endtask

  // Advance to just after the next rising edge
  task automatic step(input int cycles = 1);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // Drive every input to its idle value
  task automatic idle_inputs();
    tp_cam_addr_t1 = '0;
    tp_mshr_alloc_t4 = 1'b0;
    tp_mshr_alloc_idx_t4 = '0;
    tp_mshr_alloc_kind_t4 = MSHR_MISS;
    tp_mshr_alloc_fop_valid_t4 = 1'b0;
    tp_mshr_alloc_fop_t4 = FOP_READ_SHARED;
    tp_mshr_alloc_core_t4 = '0;
    tp_mshr_alloc_txn_t4 = '0;
    tp_mshr_alloc_opcode_t4 = OP_RD_SHARED;
    tp_mshr_alloc_part_t4 = '0;
    tp_mshr_alloc_addr_t4 = '0;
    tp_mshr_alloc_way_t4 = '0;
    tp_mshr_alloc_victim_valid_t4 = 1'b0;
    tp_mshr_alloc_victim_idx_t4 = '0;
    tp_mshr_alloc_probe_cores_t4 = '0;
    tp_mshr_alloc_probe_type_t4 = PRB_INVALIDATE;
    tp_mshr_alloc_pre_state_t4 = ST_I;
    tp_mshr_alloc_grant_t4 = GRANT_E;
    tp_mshr_alloc_data_t4 = '0;
    tp_mshr_alloc_mask_t4 = '0;
    tp_mshr_alloc_poison_t4 = '0;
    tp_mshr_merge_t4 = 1'b0;
    tp_mshr_merge_idx_t4 = '0;
    tp_mshr_merge_core_t4 = '0;
    tp_mshr_merge_txn_t4 = '0;
    tp_mshr_merge_data_t4 = '0;
    tp_mshr_merge_mask_t4 = '0;
    tp_mshr_merge_poison_t4 = '0;
    tp_mshr_snoop_inv_t4 = 1'b0;
    tp_mshr_snoop_inv_idx_t4 = '0;
    tp_mshr_cpl_t0 = 1'b0;
    tp_mshr_cpl_idx_t0 = '0;
    tp_mshr_cpl_t4 = 1'b0;
    tp_mshr_cpl_idx_t4 = '0;
    tp_mshr_cpl_present_t4 = 1'b0;
    tp_park_t4 = 1'b0;
    tp_park_slot_t4 = '0;
    tp_park_addr_t4 = '0;
    tp_park_wake_t4 = WAKE_NOW;
    tp_park_mshr_t4 = '0;
    tp_park_wbb_t4 = '0;
    tp_replay_t4 = 1'b0;
    tp_replay_slot_t4 = '0;
    tp_rb_busy = '0;
    tp_wake_take = 1'b0;
    dir_pack_valid = '0;
    dir_pack_issuer = '0;
    dir_pack_state = '0;
    dir_pack_data = '0;
    dir_pack_poison = '0;
    dir_probe_done = '0;
    mshr_probe_ready = 1'b1;
    dat_mshr_valid = 1'b0;
    dat_mshr_idx = '0;
    dat_mshr_data = '0;
    dat_mshr_poison = '0;
    dat_mshr_dbe = 1'b0;
    ev_probe_done = '1;
    ev_release_pulse = '0;
    bk_rd_ready = 1'b1;
    bk_fill_valid = 1'b0;
    bk_fill_mshr = '0;
    bk_fill_resp = FUP_DATA_S;
    bk_fill_beat = 1'b0;
    bk_fill_data = '0;
    bk_fill_poison = '0;
    bk_compack_ready = 1'b1;
  endtask

  // Return a random line
  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] line;
    for (int word = 0; word < LINE_W / 32; word++) line[word*32+:32] = $urandom;
    return line;
  endfunction

  // Apply one store to a reference line with the poison rule of the specification
  task automatic apply_store(inout logic [LINE_W-1:0] line, inout logic [LINE_WORDS-1:0] poison,
                             input logic [LINE_W-1:0] data, input logic [LINE_BYTES-1:0] mask,
                             input logic [LINE_WORDS-1:0] store_poison);
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      if (mask[byte_index]) line[byte_index*8+:8] = data[byte_index*8+:8];
    end
    for (int word = 0; word < LINE_WORDS; word++) begin
      if (mask[word*8+:8] == 8'hff) poison[word] = store_poison[word];
      else if (mask[word*8+:8] != 8'h00) poison[word] = poison[word] | store_poison[word];
    end
  endtask

  // Allocate an MSHR at T4
  task automatic alloc(input int idx, input logic [MSHR_KIND_W-1:0] kind, input logic fop_valid,
                       input logic [FREQ_OP_W-1:0] fop, input int core, input int txn,
                       input logic [REQ_OP_W-1:0] opcode, input logic [LA_W-1:0] addr,
                       input int way, input logic victim_valid = 1'b0, input int victim_idx = 0,
                       input logic [NUM_CORES-1:0] probe_cores = '0,
                       input logic [STATE_W-1:0] pre_state = ST_I, input logic grant = GRANT_E,
                       input logic [LINE_W-1:0] data = '0, input logic [LINE_BYTES-1:0] mask = '0,
                       input logic [LINE_WORDS-1:0] poison = '0);
    tp_mshr_alloc_t4 = 1'b1;
    tp_mshr_alloc_idx_t4 = idx[MSHR_W-1:0];
    tp_mshr_alloc_kind_t4 = kind;
    tp_mshr_alloc_fop_valid_t4 = fop_valid;
    tp_mshr_alloc_fop_t4 = fop;
    tp_mshr_alloc_core_t4 = core[CORE_W-1:0];
    tp_mshr_alloc_txn_t4 = txn[TXN_W-1:0];
    tp_mshr_alloc_opcode_t4 = opcode;
    tp_mshr_alloc_part_t4 = core[PART_W-1:0];
    tp_mshr_alloc_addr_t4 = addr;
    tp_mshr_alloc_way_t4 = way[WAY_W-1:0];
    tp_mshr_alloc_victim_valid_t4 = victim_valid;
    tp_mshr_alloc_victim_idx_t4 = victim_idx[WBB_IDX_W-1:0];
    tp_mshr_alloc_probe_cores_t4 = probe_cores;
    tp_mshr_alloc_pre_state_t4 = pre_state;
    tp_mshr_alloc_grant_t4 = grant;
    tp_mshr_alloc_data_t4 = data;
    tp_mshr_alloc_mask_t4 = mask;
    tp_mshr_alloc_poison_t4 = poison;
    step();
    tp_mshr_alloc_t4 = 1'b0;
  endtask

  // Merge a store at T4
  task automatic merge(input int idx, input int core, input int txn, input logic [LINE_W-1:0] data,
                       input logic [LINE_BYTES-1:0] mask, input logic [LINE_WORDS-1:0] poison);
    tp_mshr_merge_t4 = 1'b1;
    tp_mshr_merge_idx_t4 = idx[MSHR_W-1:0];
    tp_mshr_merge_core_t4 = core[CORE_W-1:0];
    tp_mshr_merge_txn_t4 = txn[TXN_W-1:0];
    tp_mshr_merge_data_t4 = data;
    tp_mshr_merge_mask_t4 = mask;
    tp_mshr_merge_poison_t4 = poison;
    step();
    tp_mshr_merge_t4 = 1'b0;
  endtask

  // Deliver one fill beat
  task automatic fill(input int idx, input int beat, input logic resp,
                      input logic [BEAT_W-1:0] data, input logic [BEAT_WORDS-1:0] poison = '0);
    bk_fill_valid  = 1'b1;
    bk_fill_mshr   = idx[MSHR_W-1:0];
    bk_fill_beat   = beat[0];
    bk_fill_resp   = resp;
    bk_fill_data   = data;
    bk_fill_poison = poison;
    step();
    bk_fill_valid = 1'b0;
  endtask

  // Wait for the fabric read of an MSHR and check it
  task automatic expect_read(input int idx, input logic [FREQ_OP_W-1:0] fop,
                             input logic [LA_W-1:0] addr, input int limit, output int waited);
    waited = 0;
    while (!(bk_rd_valid && bk_rd_ready && bk_rd_mshr == idx[MSHR_W-1:0]) && waited < limit) begin
      step();
      waited++;
    end
    check(bk_rd_valid && bk_rd_mshr == idx[MSHR_W-1:0], $sformatf(
          "fabric read of MSHR %0d within %0d cycles", idx, limit));
    check(bk_rd_opcode == fop && bk_rd_addr == addr, $sformatf(
          "fabric read of MSHR %0d opcode and address", idx));
    step();
  endtask

  // Run a completion pass from T0 to T4; outputs are sampled in the T4 cycle
  logic [LINE_W-1:0] got_data;
  logic [LINE_WORDS-1:0] got_poison;
  logic got_grant;
  logic got_respond;
  logic got_nodata;
  logic got_refetched;
  logic [STATE_W-1:0] got_state;
  logic got_compack;
  logic [MERGE_MAX-1:0] got_ack_valid;
  logic [MERGE_MAX*CORE_W-1:0] got_ack_core;
  logic [MERGE_MAX*TXN_W-1:0] got_ack_txn;

  task automatic complete(input int idx, input logic present = 1'b0);
    check(mshr_cpl_req[idx], $sformatf("MSHR %0d requests its completion pass", idx));
    tp_mshr_cpl_t0 = 1'b1;
    tp_mshr_cpl_idx_t0 = idx[MSHR_W-1:0];
    step();
    tp_mshr_cpl_t0 = 1'b0;
    check(!mshr_cpl_req[idx], $sformatf("MSHR %0d drops its request once selected", idx));
    step(3);
    tp_mshr_cpl_t4 = 1'b1;
    tp_mshr_cpl_idx_t4 = idx[MSHR_W-1:0];
    tp_mshr_cpl_present_t4 = present;
    #1;
    got_data = mshr_cpl_data;
    got_poison = mshr_cpl_poison;
    got_grant = mshr_cpl_grant;
    got_respond = mshr_cpl_respond;
    got_nodata = mshr_cpl_nodata;
    got_refetched = mshr_cpl_refetched;
    got_state = mshr_cpl_state;
    got_compack = mshr_cpl_compack;
    got_ack_valid = mshr_cpl_ack_valid;
    got_ack_core = mshr_cpl_ack_core;
    got_ack_txn = mshr_cpl_ack_txn;
    step();
    tp_mshr_cpl_t4 = 1'b0;
    tp_mshr_cpl_present_t4 = 1'b0;
    check(!mshr_valid[idx], $sformatf("MSHR %0d is free after its completion pass", idx));
  endtask

  // Park a request at T4
  task automatic park(input int slot, input logic [LA_W-1:0] addr, input logic [WAKE_W-1:0] wake,
                      input int mshr = 0, input int wbb = 0);
    tp_park_t4 = 1'b1;
    tp_park_slot_t4 = slot[SLOT_W-1:0];
    tp_park_addr_t4 = addr;
    tp_park_wake_t4 = wake;
    tp_park_mshr_t4 = mshr[MSHR_W-1:0];
    tp_park_wbb_t4 = wbb[WBB_IDX_W-1:0];
    step();
    tp_park_t4 = 1'b0;
  endtask

  // Wait for an offer and check which slot it is
  task automatic expect_offer(input int slot, input int limit);
    int waited = 0;
    while (!mshr_wake_valid && waited < limit) begin
      step();
      waited++;
    end
    check(mshr_wake_valid && mshr_wake_slot == slot[SLOT_W-1:0], $sformatf(
          "slot %0d offered (valid %0b, slot %0d)", slot, mshr_wake_valid, mshr_wake_slot));
  endtask

  // Take the offered slot at T0 and bring it to T4, where it leaves or parks again
  task automatic take_and_replay(input int slot, input logic park_again = 1'b0,
                                 input logic [WAKE_W-1:0] wake = WAKE_NOW, input int mshr = 0,
                                 input int wbb = 0, input logic alloc_mshr = 1'b0,
                                 input int alloc_idx = 0);
    tp_wake_take = 1'b1;
    step();
    tp_wake_take = 1'b0;
    step(3);
    tp_replay_t4 = 1'b1;
    tp_replay_slot_t4 = slot[SLOT_W-1:0];
    if (park_again) begin
      tp_park_t4 = 1'b1;
      tp_park_slot_t4 = slot[SLOT_W-1:0];
      tp_park_addr_t4 = tp_park_addr_t4;
      tp_park_wake_t4 = wake;
      tp_park_mshr_t4 = mshr[MSHR_W-1:0];
      tp_park_wbb_t4 = wbb[WBB_IDX_W-1:0];
    end
    if (alloc_mshr) begin
      #1;
      check(mshr_free_any, "a reserved replay sees a free MSHR");
      tp_mshr_alloc_t4 = 1'b1;
      tp_mshr_alloc_idx_t4 = alloc_idx[MSHR_W-1:0];
      tp_mshr_alloc_kind_t4 = MSHR_MISS;
      tp_mshr_alloc_fop_valid_t4 = 1'b1;
      tp_mshr_alloc_fop_t4 = FOP_READ_SHARED;
      tp_mshr_alloc_opcode_t4 = OP_RD_SHARED;
      tp_mshr_alloc_addr_t4 = 38'h3000 + LA_W'(alloc_idx);
    end
    step();
    tp_replay_t4 = 1'b0;
    tp_park_t4 = 1'b0;
    tp_mshr_alloc_t4 = 1'b0;
  endtask

  // Fill and complete an MSHR with a fabric read, checking the line and the grant
  task automatic fill_and_complete(input int idx, input logic resp, output logic [LINE_W-1:0] line);
    line = random_line();
    fill(idx, 0, resp, line[BEAT_W-1:0]);
    fill(idx, 1, resp, line[LINE_W-1:BEAT_W]);
    complete(idx);
  endtask

  // Miss with a read: FREQ timing, fill, completion request timing, grant and COMP_ACK
  task automatic test_miss_read();
    logic [LINE_W-1:0] line;
    logic [LA_W-1:0] addr = 38'h12345;
    int waited;
    $display("tb_lt_mshr: test_miss_read");
    alloc(0, MSHR_MISS, 1'b1, FOP_READ_SHARED, 1, 5, OP_RD_SHARED, addr, 3);
    check(mshr_valid[0] && mshr_state[0+:MSHR_ST_W] == MSHR_WAIT_FABRIC,
          "miss waits for the fabric");
    tp_cam_addr_t1 = addr;
    #1;
    check(mshr_cam_hit_t1 == M'(1), "CAM finds the miss");
    expect_read(0, FOP_READ_SHARED, addr, 4, waited);
    check(waited <= 1, $sformatf("fabric read presented %0d cycles after allocation", waited + 1));
    line = random_line();
    fill(0, 0, FUP_DATA_E, line[BEAT_W-1:0]);
    check(!mshr_cpl_req[0], "no completion request after one beat");
    fill(0, 1, FUP_DATA_E, line[LINE_W-1:BEAT_W]);
    check(mshr_cpl_req[0], "completion request the cycle after the second beat");
    check(mshr_state[0+:MSHR_ST_W] == MSHR_HAS_DATA, "state HAS_DATA after the fill");
    complete(0);
    check(got_data == line, "completion data equals the fill");
    check(got_grant == GRANT_E && got_state == ST_E, "DATA_E grants E and installs E");
    check(got_respond && !got_nodata && got_compack && got_ack_valid == '0,
          "read completion responds with data and queues COMP_ACK");
    waited = 0;
    while (!bk_compack_valid && waited < 4) begin
      step();
      waited++;
    end
    check(bk_compack_valid && bk_compack_mshr == 0, "COMP_ACK sent after the completion pass");
    step();

    // Grant S after DATA_S
    alloc(2, MSHR_MISS, 1'b1, FOP_READ_SHARED, 0, 7, OP_RD_SHARED, addr + 1, 1);
    expect_read(2, FOP_READ_SHARED, addr + 1, 4, waited);
    fill_and_complete(2, FUP_DATA_S, line);
    check(got_data == line && got_grant == GRANT_S && got_state == ST_S,
          "DATA_S grants S and installs S");
    step(3);
  endtask

  // Stores merged into a miss: byte order, poison rule, MERGE_MAX and the ack list
  task automatic test_store_merge();
    logic [LINE_W-1:0] line;
    logic [LINE_W-1:0] fill_line;
    logic [LINE_WORDS-1:0] poison;
    logic [LINE_W-1:0] store_data[MERGE_MAX];
    logic [LINE_BYTES-1:0] store_mask[MERGE_MAX];
    logic [LINE_WORDS-1:0] store_poison[MERGE_MAX];
    logic [LA_W-1:0] addr = 38'h2222;
    int waited;
    $display("tb_lt_mshr: test_store_merge");
    for (int store = 0; store < MERGE_MAX; store++) begin
      store_data[store]   = random_line();
      store_mask[store]   = {$urandom, $urandom};
      store_poison[store] = LINE_WORDS'($urandom);
    end
    store_mask[1][15:8] = 8'hff;
    store_mask[2][15:8] = 8'h0f;
    alloc(1, MSHR_MISS, 1'b1, FOP_READ_UNIQUE, 0, 1, OP_WRITE_PARTIAL, addr, 2, 1'b0, 0, '0, ST_I,
          GRANT_E, store_data[0], store_mask[0], store_poison[0]);
    check(mshr_merge_ok[1], "a partial-store miss accepts merges");
    check(!mshr_respond[1], "a store miss sends no data response");
    merge(1, 2, 9, store_data[1], store_mask[1], store_poison[1]);
    expect_read(1, FOP_READ_UNIQUE, addr, 4, waited);
    merge(1, 3, 4, store_data[2], store_mask[2], store_poison[2]);
    check(mshr_merge_ok[1], "three stores leave room for a fourth");
    merge(1, 0, 30, store_data[3], store_mask[3], store_poison[3]);
    check(!mshr_merge_ok[1], "MERGE_MAX stores close the MSHR to merges");
    fill_line = random_line();
    poison = 8'b1010_0101;
    fill(1, 0, FUP_DATA_E, fill_line[BEAT_W-1:0], poison[3:0]);
    fill(1, 1, FUP_DATA_E, fill_line[LINE_W-1:BEAT_W], poison[7:4]);
    line = fill_line;
    for (int store = 0; store < MERGE_MAX; store++) begin
      apply_store(line, poison, store_data[store], store_mask[store], store_poison[store]);
    end
    complete(1);
    check(got_data == line, "stores stay over the fill bytes, in arrival order");
    check(got_poison == poison, $sformatf(
          "poison per word follows the store rule (got %b, expected %b)", got_poison, poison));
    check(got_state == ST_M && !got_respond, "merged stores install M and send no data response");
    check(got_ack_valid == 4'b1111, "all four stores are acknowledged at completion");
    check(got_ack_core == {2'd0, 2'd3, 2'd2, 2'd0} && got_ack_txn == {5'd30, 5'd4, 5'd9, 5'd1},
          "acks carry the stores' cores and transaction IDs in order");

    // A read miss never takes merges
    alloc(1, MSHR_MISS, 1'b1, FOP_READ_UNIQUE, 1, 2, OP_RD_UNIQUE, addr, 2);
    check(!mshr_merge_ok[1], "a read miss refuses merges");
    expect_read(1, FOP_READ_UNIQUE, addr, 6, waited);
    fill_and_complete(1, FUP_DATA_E, line);
    check(got_data == line && got_grant == GRANT_E, "RD_UNIQUE miss grants E");
    step(3);
  endtask

  // Fill MSHRs: no target, a store merged in the cycle its read is loaded, and a bare fill
  task automatic test_fill_mshr();
    logic [LINE_W-1:0] line;
    logic [LINE_W-1:0] fill_line;
    logic [LINE_WORDS-1:0] poison;
    logic [LINE_W-1:0] store_data = random_line();
    logic [LINE_BYTES-1:0] store_mask = {$urandom, $urandom};
    logic [LA_W-1:0] addr = 38'h3456;
    int waited;
    $display("tb_lt_mshr: test_fill_mshr");
    alloc(2, MSHR_MISS, 1'b1, FOP_READ_SHARED, 0, 0, OP_FILL, addr, 1, 1'b0, 0, '0, ST_I, GRANT_S);
    check(mshr_merge_ok[2], "a fill accepts a store before its read is loaded");
    check(!mshr_respond[2], "a fill sends no data response");
    check(dut.entry_freq_pending[2] && !bk_rd_valid, "the fill's read is loaded in this cycle");
    merge(2, 1, 7, store_data, store_mask, '0);
    expect_read(2, FOP_READ_UNIQUE, addr, 4, waited);
    check(waited == 0, "the read loaded with the merge is the one sent");
    fill_line = random_line();
    poison = '0;
    fill(2, 0, FUP_DATA_E, fill_line[BEAT_W-1:0]);
    fill(2, 1, FUP_DATA_E, fill_line[LINE_W-1:BEAT_W]);
    line = fill_line;
    apply_store(line, poison, store_data, store_mask, '0);
    complete(2);
    check(got_data == line && got_state == ST_M && !got_respond,
          "a fill with a merged store installs M and answers no core");
    check(got_ack_valid == 4'b0001 && got_ack_core[CORE_W-1:0] == 1 && got_ack_txn[TXN_W-1:0] == 7,
          "the merged store is acknowledged at completion");
    check(got_compack, "a fill sends COMP_ACK");
    step(3);

    // A fill whose read has left takes no store
    alloc(2, MSHR_MISS, 1'b1, FOP_READ_SHARED, 0, 0, OP_FILL, addr + 1, 1, 1'b0, 0, '0, ST_I,
          GRANT_S);
    expect_read(2, FOP_READ_SHARED, addr + 1, 4, waited);
    check(!mshr_merge_ok[2], "a fill refuses stores once its READ_SHARED is loaded");
    fill_and_complete(2, FUP_DATA_S, line);
    check(got_data == line && got_state == ST_S && got_grant == GRANT_S && !got_respond,
          "a bare fill installs the grant state and answers no core");
    check(got_ack_valid == '0 && got_compack, "a bare fill acks nothing and sends COMP_ACK");
    step(3);
  endtask

  // Fill beats out of order, for no MSHR, and interleaved between two MSHRs
  task automatic test_fill_errors();
    logic [LINE_W-1:0] line_a;
    logic [LINE_W-1:0] line_b;
    int no_entry_before;
    int bad_beat_before;
    int waited;
    $display("tb_lt_mshr: test_fill_errors");
    no_entry_before = prot_no_entry;
    bad_beat_before = prot_bad_beat;
    line_a = random_line();
    line_b = random_line();
    fill(3, 0, FUP_DATA_E, line_a[BEAT_W-1:0]);
    bk_rd_ready = 1'b0;
    alloc(2, MSHR_MISS, 1'b1, FOP_READ_SHARED, 2, 3, OP_RD_SHARED, 38'h777, 0);
    alloc(3, MSHR_MISS, 1'b1, FOP_READ_SHARED, 3, 3, OP_RD_SHARED, 38'h778, 0);
    fill(2, 0, FUP_DATA_E, line_a[BEAT_W-1:0]);
    step(2);
    check(prot_no_entry == no_entry_before + 2, "fill beats before the read is sent are refused");
    bk_rd_ready = 1'b1;
    step(4);
    fill(2, 1, FUP_DATA_E, line_a[LINE_W-1:BEAT_W]);
    fill(2, 0, FUP_DATA_E, line_a[BEAT_W-1:0]);
    fill(3, 0, FUP_DATA_S, line_b[BEAT_W-1:0]);
    fill(2, 0, FUP_DATA_E, line_b[BEAT_W-1:0]);
    fill(3, 1, FUP_DATA_S, line_b[LINE_W-1:BEAT_W]);
    fill(2, 1, FUP_DATA_E, line_a[LINE_W-1:BEAT_W]);
    step(2);
    check(prot_bad_beat == bad_beat_before + 2, "beats out of order are refused");
    complete(2);
    check(got_data == line_a && got_grant == GRANT_E, "interleaved fill A arrives whole");
    complete(3);
    check(got_data == line_b && got_grant == GRANT_S, "interleaved fill B arrives whole");
    fill(3, 1, FUP_DATA_S, line_b[LINE_W-1:BEAT_W]);
    step(2);
    check(prot_no_entry == no_entry_before + 3, "a fill after completion is refused");
    waited = 0;
    step(4);
  endtask

  // Hit with probes: L1 dirty data over L2 data in either order, stores over both
  task automatic test_hit_probe();
    logic [LINE_W-1:0] l1_line;
    logic [LINE_W-1:0] l2_line;
    logic [LINE_W-1:0] line;
    logic [LINE_WORDS-1:0] poison;
    logic [LINE_W-1:0] store_line;
    logic [LINE_BYTES-1:0] store_mask;
    $display("tb_lt_mshr: test_hit_probe");
    for (int order = 0; order < 2; order++) begin
      l1_line = random_line();
      l2_line = random_line();
      alloc(0, MSHR_HIT_PROBE, 1'b0, FOP_READ_SHARED, 0, 11, OP_RD_SHARED, 38'h4000 + LA_W'(order),
            5, 1'b0, 0, 4'b0010, ST_E, GRANT_S);
      check(mshr_state[0+:MSHR_ST_W] == MSHR_WAIT_PROBE, "hit probe waits for its probes");
      check(!bk_rd_valid, "a hit sends no fabric read");
      if (order == 0) begin
        dir_pack_valid[1] = 1'b1;
        dir_pack_issuer[1*PRB_ISSUER_W+:PRB_ISSUER_W] = ISSUER_MSHR_BASE + 0;
        dir_pack_state[1*STATE_W+:STATE_W] = ST_M;
        dir_pack_data[1*LINE_W+:LINE_W] = l1_line;
        dir_pack_poison[1*LINE_WORDS+:LINE_WORDS] = 8'h81;
        dir_probe_done[0] = 1'b1;
        step();
        dir_pack_valid = '0;
        dir_probe_done = '0;
        check(!mshr_cpl_req[0], "no completion before the L2 read returns");
        dat_mshr_valid = 1'b1;
        dat_mshr_idx = 0;
        dat_mshr_data = l2_line;
        dat_mshr_poison = 8'h18;
        step();
        dat_mshr_valid = 1'b0;
      end else begin
        dat_mshr_valid = 1'b1;
        dat_mshr_idx = 0;
        dat_mshr_data = l2_line;
        dat_mshr_poison = 8'h18;
        step();
        dat_mshr_valid = 1'b0;
        check(!mshr_cpl_req[0], "no completion while probes are open");
        dir_pack_valid[1] = 1'b1;
        dir_pack_issuer[1*PRB_ISSUER_W+:PRB_ISSUER_W] = ISSUER_MSHR_BASE + 0;
        dir_pack_state[1*STATE_W+:STATE_W] = ST_M;
        dir_pack_data[1*LINE_W+:LINE_W] = l1_line;
        dir_pack_poison[1*LINE_WORDS+:LINE_WORDS] = 8'h81;
        step();
        dir_pack_valid = '0;
        check(!mshr_cpl_req[0], "no completion before the probe phase ends");
        dir_probe_done[0] = 1'b1;
        step();
        dir_probe_done = '0;
      end
      complete(0);
      check(got_data == l1_line && got_poison == 8'h81, $sformatf(
            "L1 dirty data wins over L2 data (order %0d)", order));
      check(got_grant == GRANT_S && got_state == ST_M && got_respond && !got_compack,
            "downgrade hit grants S, installs M, sends no COMP_ACK");
    end

    // Downgrade hit that may grant E: E only when the probed core answered I
    for (int kept = 0; kept < 2; kept++) begin
      l2_line = random_line();
      alloc(2, MSHR_HIT_PROBE, 1'b0, FOP_READ_SHARED, 3, 13, OP_RD_SHARED, 38'h4200, 7, 1'b0, 0,
            4'b0100, ST_E, GRANT_E);
      dir_pack_valid[2] = 1'b1;
      dir_pack_issuer[2*PRB_ISSUER_W+:PRB_ISSUER_W] = ISSUER_MSHR_BASE + 2;
      dir_pack_state[2*STATE_W+:STATE_W] = (kept == 1) ? ST_E : ST_I;
      dir_probe_done[2] = 1'b1;
      dat_mshr_valid = 1'b1;
      dat_mshr_idx = 2;
      dat_mshr_data = l2_line;
      dat_mshr_poison = 8'h00;
      step();
      dir_pack_valid = '0;
      dir_probe_done = '0;
      dat_mshr_valid = 1'b0;
      step();
      complete(2);
      check(got_data == l2_line && got_state == ST_E, "downgrade hit keeps the L2 copy and E");
      check(got_grant == ((kept == 1) ? GRANT_S : GRANT_E), $sformatf(
            "downgrade hit grants E only when the probed core held nothing (kept %0d)", kept));
    end

    // Store hit: the store stays over L1 and L2 data, which supply the other bytes
    l1_line = random_line();
    l2_line = random_line();
    store_line = random_line();
    store_mask = 64'h0000_00ff_0f00_ff00;
    alloc(1, MSHR_HIT_PROBE, 1'b0, FOP_READ_SHARED, 2, 12, OP_WRITE_PARTIAL, 38'h4100, 6, 1'b0, 0,
          4'b0001, ST_E, GRANT_E, store_line, store_mask, 8'h02);
    check(!mshr_merge_ok[1], "a hit never takes merges");
    dir_pack_valid[0] = 1'b1;
    dir_pack_issuer[0+:PRB_ISSUER_W] = ISSUER_MSHR_BASE + 1;
    dir_pack_state[0+:STATE_W] = ST_S;
    dir_pack_data[0+:LINE_W] = l1_line;
    dir_probe_done[1] = 1'b1;
    dat_mshr_valid = 1'b1;
    dat_mshr_idx = 1;
    dat_mshr_data = l2_line;
    dat_mshr_poison = 8'h00;
    step();
    dir_pack_valid = '0;
    dir_probe_done = '0;
    dat_mshr_valid = 1'b0;
    step();
    line   = l2_line;
    poison = 8'h00;
    apply_store(line, poison, store_line, store_mask, 8'h02);
    complete(1);
    check(got_data == line && got_poison == poison, "store over L2 data; an S ack brings no data");
    check(!got_respond && got_ack_valid == 4'b0001 && got_ack_txn[4:0] == 5'd12,
          "store hit is acknowledged from the ack list");
    check(got_state == ST_M, "store hit installs M");
    step(2);
  endtask

  // Upgrade: grant without data while the requester is listed, with data after a snoop
  task automatic test_upgrade();
    logic [LINE_W-1:0] line;
    int waited;
    $display("tb_lt_mshr: test_upgrade");
    for (int snooped = 0; snooped < 2; snooped++) begin
      alloc(1, MSHR_UPGRADE, 1'b1, FOP_READ_UNIQUE, 2, 20, OP_UPGRADE, 38'h5000 + LA_W'(snooped), 9,
            1'b0, 0, '0, ST_S, GRANT_E);
      check(mshr_state[1*MSHR_ST_W+:MSHR_ST_W] == MSHR_UPGRADE_WAIT,
            "upgrade waits with its S copy");
      expect_read(1, FOP_READ_UNIQUE, 38'h5000 + LA_W'(snooped), 4, waited);
      if (snooped == 1) begin
        tp_mshr_snoop_inv_t4 = 1'b1;
        tp_mshr_snoop_inv_idx_t4 = 1;
        step();
        tp_mshr_snoop_inv_t4 = 1'b0;
      end
      line = random_line();
      fill(1, 0, FUP_DATA_E, line[BEAT_W-1:0]);
      fill(1, 1, FUP_DATA_E, line[LINE_W-1:BEAT_W]);
      complete(1, 1'b1);
      check(got_nodata == (snooped == 0), $sformatf(
            "upgrade without data only while its S copy stands (snooped %0d)", snooped));
      check(got_grant == GRANT_E && got_respond && got_data == line, "upgrade grants E");
    end

    // Other S holders are invalidated only after the fill
    alloc(2, MSHR_UPGRADE, 1'b1, FOP_READ_UNIQUE, 1, 22, OP_RD_UNIQUE, 38'h5020, 8, 1'b0, 0,
          4'b1001, ST_S, GRANT_E);
    expect_read(2, FOP_READ_UNIQUE, 38'h5020, 4, waited);
    mshr_probe_ready = 1'b0;
    step(3);
    check(!mshr_probe_valid, "no probe of the other S holders before the fill");
    line = random_line();
    fill(2, 0, FUP_DATA_E, line[BEAT_W-1:0]);
    fill(2, 1, FUP_DATA_E, line[LINE_W-1:BEAT_W]);
    step();
    check(
        mshr_probe_valid && mshr_probe_issuer == ISSUER_MSHR_BASE + 2 &&
          mshr_probe_cores == 4'b1001 && mshr_probe_type == PRB_INVALIDATE &&
          mshr_probe_addr == 38'h5020,
        "probe of the other S holders after the fill");
    check(!mshr_cpl_req[2], "no completion before the probe is sent");
    step(2);
    mshr_probe_ready = 1'b1;
    step();
    check(!mshr_probe_valid, "probe request sent once");
    step(2);
    check(!mshr_cpl_req[2], "no completion while the probe acks are out");
    dir_probe_done[ISSUER_MSHR_BASE+2] = 1'b1;
    step();
    dir_probe_done = '0;
    complete(2, 1'b1);
    check(got_data == line && got_grant == GRANT_E && got_respond && !got_nodata,
          "RD_UNIQUE on an S line completes with the fill data");

    // UPGRADE that hits an owned line: ack only while the requester is listed
    for (int listed = 0; listed < 2; listed++) begin
      line = random_line();
      alloc(3, MSHR_HIT_PROBE, 1'b0, FOP_READ_SHARED, 1, 24, OP_UPGRADE, 38'h5030, 10, 1'b0, 0,
            4'b0001, ST_E, GRANT_E);
      dir_probe_done[ISSUER_MSHR_BASE+3] = 1'b1;
      dat_mshr_valid = 1'b1;
      dat_mshr_idx = 3;
      dat_mshr_data = line;
      step();
      dir_probe_done = '0;
      dat_mshr_valid = 1'b0;
      step();
      complete(3, listed == 1);
      check(got_nodata == (listed == 1) && got_grant == GRANT_E && got_data == line, $sformatf(
            "UPGRADE hit on an owned line gets data only when no longer listed (listed %0d)", listed
            ));
    end

    // UPGRADE that misses: the requester lost its copy, so data whatever the directory shows
    alloc(0, MSHR_MISS, 1'b1, FOP_READ_UNIQUE, 2, 25, OP_UPGRADE, 38'h5040, 11);
    expect_read(0, FOP_READ_UNIQUE, 38'h5040, 4, waited);
    line = random_line();
    fill(0, 0, FUP_DATA_E, line[BEAT_W-1:0]);
    fill(0, 1, FUP_DATA_E, line[LINE_W-1:BEAT_W]);
    complete(0, 1'b1);
    check(!got_nodata && got_data == line && got_grant == GRANT_E, "UPGRADE miss gets data");

    // Requester no longer listed: data
    alloc(1, MSHR_UPGRADE, 1'b1, FOP_READ_UNIQUE, 2, 21, OP_UPGRADE, 38'h5010, 9, 1'b0, 0, '0, ST_S,
          GRANT_E);
    expect_read(1, FOP_READ_UNIQUE, 38'h5010, 4, waited);
    fill_and_complete(1, FUP_DATA_E, line);
    check(!got_nodata && got_data == line, "upgrade of a requester no longer listed gets data");
    step(3);
  endtask

  // Victim probes hold the completion back; the allocation cycle's status is ignored
  task automatic test_victim_wait();
    logic [LINE_W-1:0] line;
    int waited;
    $display("tb_lt_mshr: test_victim_wait");
    ev_probe_done[5] = 1'b1;
    tp_mshr_alloc_t4 = 1'b0;
    alloc(0, MSHR_MISS, 1'b1, FOP_READ_SHARED, 1, 6, OP_RD_SHARED, 38'h6000, 4, 1'b1, 5);
    ev_probe_done[5] = 1'b0;
    expect_read(0, FOP_READ_SHARED, 38'h6000, 4, waited);
    line = random_line();
    fill(0, 0, FUP_DATA_E, line[BEAT_W-1:0]);
    fill(0, 1, FUP_DATA_E, line[LINE_W-1:BEAT_W]);
    step(3);
    check(!mshr_cpl_req[0], "no completion while the victim's probes are open");
    check(mshr_state[0+:MSHR_ST_W] == MSHR_HAS_DATA, "the MSHR holds the line while it waits");
    ev_probe_done[5] = 1'b1;
    step();
    ev_probe_done[5] = 1'b0;
    step();
    check(mshr_cpl_req[0], "completion request once the victim's probes are done");
    complete(0);
    ev_probe_done = '1;
    check(got_data == line, "victim wait keeps the line");
    step(3);
  endtask

  // A read is held back until the previous COMP_ACK of its MSHR is sent
  task automatic test_compack_reuse();
    logic [LINE_W-1:0] line;
    int waited;
    $display("tb_lt_mshr: test_compack_reuse");
    bk_compack_ready = 1'b0;
    alloc(3, MSHR_MISS, 1'b1, FOP_READ_SHARED, 1, 8, OP_RD_SHARED, 38'h7000, 1);
    expect_read(3, FOP_READ_SHARED, 38'h7000, 4, waited);
    fill_and_complete(3, FUP_DATA_E, line);
    alloc(3, MSHR_MISS, 1'b1, FOP_READ_SHARED, 1, 9, OP_RD_SHARED, 38'h7001, 1);
    step(6);
    check(!bk_rd_valid, "read held while the COMP_ACK of the same MSHR is owed");
    check(bk_compack_valid && bk_compack_mshr == 3, "COMP_ACK waits for ready");
    bk_compack_ready = 1'b1;
    step();
    expect_read(3, FOP_READ_SHARED, 38'h7001, 4, waited);
    fill_and_complete(3, FUP_DATA_E, line);
    check(got_data == line, "reused MSHR completes");
    step(4);
  endtask

  // Replay queue: wake conditions, order per line, parking again, reservations
  task automatic test_replay();
    logic [LINE_W-1:0] line;
    logic [LA_W-1:0] line_x = 38'h8000;
    logic [LA_W-1:0] line_y = 38'h8001;
    logic [LA_W-1:0] line_z = 38'h8002;
    logic [LA_W-1:0] line_set_a = 38'hc004;
    logic [LA_W-1:0] line_set_b = 38'hc008;
    logic [LA_W-1:0] line_way_wait = 38'hc804;
    logic [LA_W-1:0] line_ghost = 38'hf010;
    int waited;
    $display("tb_lt_mshr: test_replay");

    // Wake on an MSHR; followers of the line wait behind it
    alloc(1, MSHR_MISS, 1'b1, FOP_READ_SHARED, 0, 1, OP_RD_SHARED, line_x, 0);
    expect_read(1, FOP_READ_SHARED, line_x, 4, waited);
    park(3, line_x, WAKE_MSHR, 1);
    park(7, line_x, WAKE_LINE);
    park(9, line_y, WAKE_NOW);
    tp_cam_addr_t1 = line_x;
    #1;
    check(mshr_rq_cam_hit_t1, "replay queue lookup finds parked line");
    tp_cam_addr_t1 = line_z;
    #1;
    check(!mshr_rq_cam_hit_t1, "replay queue lookup misses an empty line");
    expect_offer(9, 4);
    take_and_replay(9);
    step(4);
    check(!mshr_wake_valid, "nothing offered while the MSHR is pending");
    fill_and_complete(1, FUP_DATA_S, line);
    expect_offer(3, 4);
    tp_wake_take = 1'b1;
    step();
    tp_wake_take = 1'b0;
    step(3);
    check(!mshr_wake_valid, "the line's follower waits while its head replays");
    tp_replay_t4 = 1'b1;
    tp_replay_slot_t4 = 3;
    step();
    tp_replay_t4 = 1'b0;
    expect_offer(7, 4);
    take_and_replay(7);
    step(3);

    // Park again and keep the place in line
    park(2, line_z, WAKE_WBB, 0, 4);
    park(5, line_z, WAKE_LINE);
    step(3);
    check(!mshr_wake_valid, "WBB waiter sleeps until its release");
    ev_release_pulse[4] = 1'b1;
    step();
    ev_release_pulse = '0;
    expect_offer(2, 4);
    tp_park_addr_t4 = line_z;
    take_and_replay(2, 1'b1, WAKE_WBB, 0, 6);
    step(4);
    check(!mshr_wake_valid, "follower stays behind its head when the head parks again");
    ev_release_pulse[6] = 1'b1;
    step();
    ev_release_pulse = '0;
    expect_offer(2, 4);
    take_and_replay(2);
    expect_offer(5, 4);
    take_and_replay(5);
    step(3);

    // Parked with the condition already met
    park(4, line_y, WAKE_MSHR, 2);
    expect_offer(4, 4);
    take_and_replay(4);
    ev_release_pulse[3] = 1'b1;
    step();
    ev_release_pulse = '0;
    step();
    park(6, line_y, WAKE_WBB, 0, 3);
    expect_offer(6, 4);
    take_and_replay(6);
    step(3);

    // A replay that left the queue but is still in the request buffer keeps its place in line
    park(12, line_ghost, WAKE_WBB, 0, 5);
    park(13, line_ghost, WAKE_LINE);
    ev_release_pulse[5] = 1'b1;
    step();
    ev_release_pulse = '0;
    expect_offer(12, 4);
    tp_rb_busy[12] = 1'b1;
    take_and_replay(12);
    step(4);
    check(!mshr_wake_valid, "follower waits while the older request is still in the buffer");
    park(12, line_ghost, WAKE_NOW);
    expect_offer(12, 4);
    take_and_replay(12);
    tp_rb_busy[12] = 1'b0;
    expect_offer(13, 4);
    take_and_replay(13);
    step(3);

    // Every way of the set locked: wake on a completion in the set or on a WBB release
    alloc(0, MSHR_MISS, 1'b1, FOP_READ_SHARED, 0, 3, OP_RD_SHARED, line_set_a, 0);
    expect_read(0, FOP_READ_SHARED, line_set_a, 4, waited);
    alloc(1, MSHR_MISS, 1'b1, FOP_READ_SHARED, 0, 4, OP_RD_SHARED, line_set_b, 0);
    expect_read(1, FOP_READ_SHARED, line_set_b, 4, waited);
    park(8, line_way_wait, WAKE_WAY);
    fill_and_complete(1, FUP_DATA_S, line);
    step(3);
    check(!mshr_wake_valid, "a completion in another set leaves the way waiter asleep");
    fill_and_complete(0, FUP_DATA_S, line);
    expect_offer(8, 4);
    tp_park_addr_t4 = line_way_wait;
    take_and_replay(8, 1'b1, WAKE_WAY);
    step(3);
    check(!mshr_wake_valid, "way waiter parked again sleeps");
    ev_release_pulse[2] = 1'b1;
    step();
    ev_release_pulse = '0;
    expect_offer(8, 4);
    take_and_replay(8);
    step(3);

    // A freed MSHR goes to the oldest waiter and stays reserved for it
    for (int idx = 0; idx < M; idx++) begin
      alloc(idx, MSHR_MISS, 1'b1, FOP_READ_SHARED, 0, idx, OP_RD_SHARED, 38'h9000 + LA_W'(idx), 0);
      expect_read(idx, FOP_READ_SHARED, 38'h9000 + LA_W'(idx), 8, waited);
    end
    check(!mshr_free_any, "no MSHR free");
    park(10, 38'ha000, WAKE_ANY_MSHR);
    park(11, 38'ha001, WAKE_ANY_MSHR);
    fill_and_complete(2, FUP_DATA_S, line);
    step();
    check(!mshr_free_any, "the freed MSHR is reserved for the oldest waiter");
    expect_offer(10, 4);
    take_and_replay(10, 1'b0, WAKE_NOW, 0, 0, 1'b1, 2);
    check(!mshr_wake_valid, "the younger waiter keeps waiting");
    expect_read(2, FOP_READ_SHARED, 38'h3002, 6, waited);
    fill_and_complete(0, FUP_DATA_S, line);
    expect_offer(11, 4);
    take_and_replay(11);
    step(2);
    check(mshr_free_any, "a reservation given back frees the MSHR for others");
    for (int idx = 1; idx < M; idx++) fill_and_complete(idx, FUP_DATA_S, line);
    step(4);
  endtask

  // Random parking and waking of every slot against the bound checker
  task automatic test_replay_random();
    int parked = 0;
    int replayed = 0;
    int slot;
    logic [NUM_SLOTS-1:0] busy = '0;
    logic [LA_W-1:0] slot_addr[NUM_SLOTS];
    int waited;
    $display("tb_lt_mshr: test_replay_random");
    for (int round = 0; round < 3000; round++) begin
      if (mshr_wake_valid && ($urandom % 4 != 0)) begin
        slot = int'(mshr_wake_slot);
        tp_park_addr_t4 = slot_addr[slot];
        if ($urandom % 3 == 0) begin
          take_and_replay(slot, 1'b1, ($urandom % 2 == 1) ? WAKE_WBB : WAKE_NOW, 0, $urandom % 8);
        end else begin
          take_and_replay(slot);
          busy[slot] = 1'b0;
          replayed++;
        end
      end else if ($urandom % 2 == 0) begin
        slot = $urandom % NUM_SLOTS;
        if (!busy[slot]) begin
          busy[slot] = 1'b1;
          slot_addr[slot] = 38'hb000 + LA_W'($urandom % 3);
          park(slot, slot_addr[slot], ($urandom % 2 == 1) ? WAKE_WBB : WAKE_LINE, 0, $urandom % 8);
          parked++;
        end else begin
          step();
        end
      end else begin
        ev_release_pulse = WBB_ENTRIES'($urandom);
        step();
        ev_release_pulse = '0;
      end
    end
    ev_release_pulse = '1;
    step();
    ev_release_pulse = '0;
    while (busy != '0) begin
      waited = 0;
      while (!mshr_wake_valid && waited < 64) begin
        step();
        waited++;
      end
      check(mshr_wake_valid, "a parked slot is offered while any is left");
      if (!mshr_wake_valid) break;
      slot = int'(mshr_wake_slot);
      check(busy[slot], $sformatf("offered slot %0d is parked", slot));
      take_and_replay(slot);
      busy[slot] = 1'b0;
      replayed++;
    end
    check(busy == '0 && replayed == parked, $sformatf(
          "every parked slot replayed (%0d parked, %0d left)", parked, replayed));
    step(4);
  endtask

  // Clean-line double-bit error on the L2 read of a hit: refetch unless an L1 returns the line.
  // Variants: 0 read after an invalidating probe, 1 L1 dirty data, 2 partial store, 3 read after
  // a downgrade, 4 UPGRADE. The last two must invalidate the remaining L1 copies first. A refetch
  // grants from its fill as a miss does, and variant 3 gets DATA_S.
  task automatic test_hit_refetch();
    logic [LINE_W-1:0] l1_line;
    logic [LINE_W-1:0] l2_line;
    logic [LINE_W-1:0] line;
    logic [LINE_WORDS-1:0] poison;
    logic [LINE_W-1:0] store_line;
    logic [LINE_BYTES-1:0] store_mask;
    logic [NUM_CORES-1:0] left_cores;
    int waited;
    $display("tb_lt_mshr: test_hit_refetch");
    for (int variant = 0; variant < 5; variant++) begin
      $display("tb_lt_mshr: test_hit_refetch variant %0d", variant);
      l1_line = random_line();
      l2_line = random_line();
      store_line = random_line();
      store_mask = 64'h00ff_0000_0000_f00f;
      left_cores = (variant == 3) ? 4'b0001 : (variant == 4) ? 4'b0100 : 4'b0000;
      tp_mshr_alloc_probe_type_t4 = (variant == 3) ? PRB_DOWNGRADE : PRB_INVALIDATE;
      if (variant == 2) begin
        alloc(1, MSHR_HIT_PROBE, 1'b0, FOP_READ_SHARED, 2, 14, OP_WRITE_PARTIAL, 38'he000, 3, 1'b0,
              0, 4'b0001, ST_E, GRANT_E, store_line, store_mask, 8'h00);
      end else if (variant == 4) begin
        alloc(1, MSHR_HIT_PROBE, 1'b0, FOP_READ_SHARED, 2, 14, OP_UPGRADE, 38'he000, 3, 1'b0, 0,
              4'b0001, ST_E, GRANT_E);
      end else begin
        alloc(1, MSHR_HIT_PROBE, 1'b0, FOP_READ_SHARED, 2, 14, OP_RD_SHARED, 38'he000, 3, 1'b0, 0,
              4'b0001, ST_E, GRANT_E);
      end
      tp_mshr_alloc_probe_type_t4 = PRB_INVALIDATE;
      dat_mshr_valid = 1'b1;
      dat_mshr_idx = 1;
      dat_mshr_data = l2_line;
      dat_mshr_poison = 8'h10;
      dat_mshr_dbe = 1'b1;
      step();
      dat_mshr_valid = 1'b0;
      dat_mshr_dbe = 1'b0;
      dir_pack_valid[0] = 1'b1;
      dir_pack_issuer[0+:PRB_ISSUER_W] = ISSUER_MSHR_BASE + 1;
      dir_pack_state[0+:STATE_W] = (variant == 1) ? ST_M : ST_S;
      dir_pack_data[0+:LINE_W] = l1_line;
      dir_pack_poison[0+:LINE_WORDS] = 8'h00;
      dir_probe_done[1] = 1'b1;
      step();
      dir_pack_valid = '0;
      dir_probe_done = '0;
      if (variant == 1) begin
        step();
        check(mshr_cpl_req[1] && !bk_rd_valid, "L1 dirty data replaces a bad L2 copy, no refetch");
        complete(1);
        check(got_data == l1_line && !got_compack && got_grant == GRANT_S,
              "hit completes with the L1 line");
        check(!got_refetched, "no refetch flag when the L1 line replaced the copy");
      end else begin
        if (left_cores != '0) begin
          waited = 0;
          while (!mshr_probe_valid && waited < 4) begin
            check(!bk_rd_valid, "no refetch read before the L1 copies are invalidated");
            step();
            waited++;
          end
          check(
              mshr_probe_valid && mshr_probe_issuer == ISSUER_MSHR_BASE + 1 &&
                mshr_probe_cores == left_cores && mshr_probe_type == PRB_INVALIDATE &&
                mshr_probe_addr == 38'he000,
              $sformatf("refetch first invalidates the L1 copies (variant %0d)", variant));
          check(mshr_state[1*MSHR_ST_W+:MSHR_ST_W] == MSHR_WAIT_PROBE && !mshr_cpl_req[1],
                "refetch waits for its invalidation acks");
          step();
          repeat (3) begin
            check(!bk_rd_valid && !mshr_cpl_req[1], "no refetch read while the acks are out");
            step();
          end
          dir_probe_done[1] = 1'b1;
          step();
          dir_probe_done = '0;
        end
        expect_read(1, (variant == 2 || variant == 4) ? FOP_READ_UNIQUE : FOP_READ_SHARED, 38'he000,
                    4, waited);
        check(mshr_state[1*MSHR_ST_W+:MSHR_ST_W] == MSHR_UPGRADE_WAIT && !mshr_cpl_req[1],
              "refetch waits for the fabric with the copy still in the tag array");
        line = random_line();
        fill(1, 0, (variant == 3) ? FUP_DATA_S : FUP_DATA_E, line[BEAT_W-1:0]);
        fill(1, 1, (variant == 3) ? FUP_DATA_S : FUP_DATA_E, line[LINE_W-1:BEAT_W]);
        poison = 8'h00;
        if (variant == 2) apply_store(line, poison, store_line, store_mask, 8'h00);
        complete(1, variant == 4);
        check(got_data == line && got_poison == poison && got_compack && !got_nodata, $sformatf(
              "refetched line replaces the bad copy (variant %0d)", variant));
        check(got_refetched, "completion shows the refetch");
        check(got_grant == ((variant == 3) ? GRANT_S : GRANT_E), "refetch grants from the fill");
        check(got_state == ((variant == 2) ? ST_M : (variant == 3) ? ST_S : ST_E),
              "refetch installs from the fill");
        step(3);
      end
    end
    step(3);
  endtask

  initial begin
    idle_inputs();
    step(4);
    rst_n = 1'b1;
    step(2);
    test_miss_read();
    test_store_merge();
    test_fill_mshr();
    test_fill_errors();
    test_hit_probe();
    test_upgrade();
    test_victim_wait();
    test_hit_refetch();
    test_compack_reuse();
    test_replay();
    test_replay_random();
    if (errors == 0) $display("tb_lt_mshr: PASS (%0d cycles)", cycle);
    else $error("tb_lt_mshr: %0d checks failed", errors);
    $finish;
  end

endmodule
