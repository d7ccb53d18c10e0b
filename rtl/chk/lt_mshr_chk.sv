// MSHR and replay queue checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_mshr_chk (
    clk,
    rst_n,
    tp_cam_addr_t1,
    mshr_rq_cam_hit_t1,
    mshr_valid,
    mshr_state,
    mshr_merge_ok,
    mshr_free_any,
    mshr_addr,
    mshr_cpl_req,
    tp_mshr_alloc_t4,
    tp_mshr_alloc_idx_t4,
    tp_mshr_alloc_fop_valid_t4,
    tp_mshr_alloc_opcode_t4,
    tp_mshr_merge_t4,
    tp_mshr_merge_idx_t4,
    tp_mshr_snoop_inv_t4,
    tp_mshr_snoop_inv_idx_t4,
    tp_mshr_cpl_t0,
    tp_mshr_cpl_idx_t0,
    tp_mshr_cpl_t4,
    tp_mshr_cpl_idx_t4,
    mshr_cpl_data,
    mshr_cpl_grant,
    mshr_cpl_respond,
    mshr_cpl_nodata,
    mshr_cpl_state,
    mshr_cpl_compack,
    mshr_cpl_ack_valid,
    ev_release_pulse,
    dat_mshr_valid,
    dat_mshr_idx,
    dat_mshr_dbe,
    dir_probe_done,
    mshr_probe_valid,
    mshr_probe_ready,
    mshr_probe_issuer,
    bk_rd_valid,
    bk_rd_ready,
    bk_rd_opcode,
    bk_rd_mshr,
    bk_rd_addr,
    bk_fill_valid,
    bk_fill_mshr,
    bk_fill_beat,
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
    tp_wake_take,
    rq_met,
    rq_reserved
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;
  // Cycles a woken request may wait for its offer while the arbiter takes others
  parameter WAKE_BOUND = 1024;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the checker uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int M = MSHRS_PER_BANK;
  localparam int S = NUM_SLOTS;
  localparam int HISTORY = 3;

  input logic clk;
  input logic rst_n;
  input logic [LA_W-1:0] tp_cam_addr_t1;
  input logic mshr_rq_cam_hit_t1;
  input logic [M-1:0] mshr_valid;
  input logic [M*MSHR_ST_W-1:0] mshr_state;
  input logic [M-1:0] mshr_merge_ok;
  input logic mshr_free_any;
  input logic [M*LA_W-1:0] mshr_addr;
  input logic [M-1:0] mshr_cpl_req;
  input logic tp_mshr_alloc_t4;
  input logic [MSHR_W-1:0] tp_mshr_alloc_idx_t4;
  input logic tp_mshr_alloc_fop_valid_t4;
  input logic [REQ_OP_W-1:0] tp_mshr_alloc_opcode_t4;
  input logic tp_mshr_merge_t4;
  input logic [MSHR_W-1:0] tp_mshr_merge_idx_t4;
  input logic tp_mshr_snoop_inv_t4;
  input logic [MSHR_W-1:0] tp_mshr_snoop_inv_idx_t4;
  input logic tp_mshr_cpl_t0;
  input logic [MSHR_W-1:0] tp_mshr_cpl_idx_t0;
  input logic tp_mshr_cpl_t4;
  input logic [MSHR_W-1:0] tp_mshr_cpl_idx_t4;
  input logic [LINE_W-1:0] mshr_cpl_data;
  input logic mshr_cpl_grant;
  input logic mshr_cpl_respond;
  input logic mshr_cpl_nodata;
  input logic [STATE_W-1:0] mshr_cpl_state;
  input logic mshr_cpl_compack;
  input logic [MERGE_MAX-1:0] mshr_cpl_ack_valid;
  input logic [WBB_ENTRIES-1:0] ev_release_pulse;
  input logic dat_mshr_valid;
  input logic [MSHR_W-1:0] dat_mshr_idx;
  input logic dat_mshr_dbe;
  input logic [ISSUERS-1:0] dir_probe_done;
  input logic mshr_probe_valid;
  input logic mshr_probe_ready;
  input logic [PRB_ISSUER_W-1:0] mshr_probe_issuer;
  input logic bk_rd_valid;
  input logic bk_rd_ready;
  input logic [FREQ_OP_W-1:0] bk_rd_opcode;
  input logic [MSHR_W-1:0] bk_rd_mshr;
  input logic [LA_W-1:0] bk_rd_addr;
  input logic bk_fill_valid;
  input logic [MSHR_W-1:0] bk_fill_mshr;
  input logic bk_fill_beat;
  input logic bk_compack_valid;
  input logic bk_compack_ready;
  input logic [MSHR_W-1:0] bk_compack_mshr;
  input logic [PROT_ERR_W-1:0] mshr_prot_err;
  input logic tp_park_t4;
  input logic [SLOT_W-1:0] tp_park_slot_t4;
  input logic [LA_W-1:0] tp_park_addr_t4;
  input logic [WAKE_W-1:0] tp_park_wake_t4;
  input logic [MSHR_W-1:0] tp_park_mshr_t4;
  input logic [WBB_IDX_W-1:0] tp_park_wbb_t4;
  input logic tp_replay_t4;
  input logic [SLOT_W-1:0] tp_replay_slot_t4;
  input logic tp_snp_done_t4;
  input logic [S-1:0] tp_rb_busy;
  input logic mshr_wake_valid;
  input logic [SLOT_W-1:0] mshr_wake_slot;
  input logic tp_wake_take;
  input logic [S-1:0] rq_met;
  input logic [$clog2(M+1)-1:0] rq_reserved;

  // Start checking after the first clock edge, because with random start values the flops behind
  // a reset that starts low take their reset only at that edge
  logic clocked;
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // MSHR model built from the ports
  logic [M-1:0] model_busy;
  logic [M-1:0] model_refetch;
  logic [M-1:0] model_fabric;
  logic [M-1:0] model_sent;
  logic [M-1:0] model_owed;
  logic [M-1:0] model_probing;
  logic [1:0] model_beats[M];
  int model_acks[M];

  logic rd_fire;
  logic compack_fire;
  logic fill_expected;
  int free_count;

  assign rd_fire = bk_rd_valid && bk_rd_ready;
  assign compack_fire = bk_compack_valid && bk_compack_ready;
  assign fill_expected = (int'(bk_fill_mshr) < M) && model_busy[bk_fill_mshr] &&
      model_sent[bk_fill_mshr] && (model_beats[bk_fill_mshr] == {1'b0, bk_fill_beat});

  always_comb begin
    free_count = 0;
    for (int entry = 0; entry < M; entry++) free_count += mshr_valid[entry] ? 0 : 1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_busy <= '0;
      model_refetch <= '0;
      model_fabric <= '0;
      model_sent <= '0;
      model_owed <= '0;
      model_probing <= '0;
      for (int entry = 0; entry < M; entry++) begin
        model_beats[entry] <= 2'd0;
        model_acks[entry]  <= 0;
      end
    end else begin
      if (tp_mshr_alloc_t4) begin
        model_busy[tp_mshr_alloc_idx_t4] <= 1'b1;
        model_refetch[tp_mshr_alloc_idx_t4] <= 1'b0;
        model_fabric[tp_mshr_alloc_idx_t4] <= tp_mshr_alloc_fop_valid_t4;
        model_sent[tp_mshr_alloc_idx_t4] <= 1'b0;
        model_beats[tp_mshr_alloc_idx_t4] <= 2'd0;
        model_acks[tp_mshr_alloc_idx_t4] <= (tp_mshr_alloc_opcode_t4 == OP_WRITE_PARTIAL ||
            tp_mshr_alloc_opcode_t4 == OP_EVICT || tp_mshr_alloc_opcode_t4 == OP_WRITE_BACK) ? 1 : 0;
      end
      if (tp_mshr_merge_t4)
        model_acks[tp_mshr_merge_idx_t4] <= model_acks[tp_mshr_merge_idx_t4] + 1;
      if (rd_fire) model_sent[bk_rd_mshr] <= 1'b1;
      if (dat_mshr_valid && dat_mshr_dbe) begin
        model_fabric[dat_mshr_idx]  <= 1'b1;
        model_refetch[dat_mshr_idx] <= 1'b1;
      end
      if (bk_fill_valid && fill_expected) begin
        model_beats[bk_fill_mshr] <= model_beats[bk_fill_mshr] + 2'd1;
      end
      if (tp_mshr_cpl_t4) begin
        model_busy[tp_mshr_cpl_idx_t4] <= 1'b0;
        if (model_sent[tp_mshr_cpl_idx_t4]) model_owed[tp_mshr_cpl_idx_t4] <= 1'b1;
      end
      if (compack_fire) model_owed[bk_compack_mshr] <= 1'b0;
      for (int entry = 0; entry < M; entry++) begin
        if (dir_probe_done[ISSUER_MSHR_BASE+entry]) model_probing[entry] <= 1'b0;
      end
      if (mshr_probe_valid && mshr_probe_ready) begin
        model_probing[mshr_probe_issuer-ISSUER_MSHR_BASE] <= 1'b1;
      end
    end
  end

  // Keep which MSHRs are fills, and require each to stay valid until its completion pass
  logic [M-1:0] model_fill;
  int fill_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_fill <= '0;
    else if (tp_mshr_alloc_t4)
      model_fill[tp_mshr_alloc_idx_t4] <= (tp_mshr_alloc_opcode_t4 == OP_FILL);
  end

  always_comb begin
    fill_busy = 0;
    for (int entry = 0; entry < M; entry++)
    fill_busy += (mshr_valid[entry] && model_fill[entry]) ? 1 : 0;
  end

  generate
    for (genvar entry = 0; entry < M; entry++) begin : g_fill
      a_fill_kept :
      assert property (@(posedge clk) disable iff (!rst_n || !clocked)
          model_fill[entry] && model_busy[entry] |-> mshr_valid[entry])
      else $error("lt_mshr_chk: fill MSHR %0d freed before its completion pass in %m", entry);
    end
  endgenerate

  // Read with READ_UNIQUE for an MSHR that a store merged into
  logic [M-1:0] model_merged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_merged <= '0;
    end else begin
      if (tp_mshr_alloc_t4) model_merged[tp_mshr_alloc_idx_t4] <= 1'b0;
      if (tp_mshr_merge_t4) model_merged[tp_mshr_merge_idx_t4] <= 1'b1;
    end
  end

  a_merged_read_unique :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      rd_fire && model_merged[bk_rd_mshr] |-> bk_rd_opcode == FOP_READ_UNIQUE)
  else $error("lt_mshr_chk: READ_SHARED sent for an MSHR with a merged store in %m");

  // Leave more than FILL_RESERVE unreserved MSHRs to a fill, and answer no core from it
  a_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      tp_mshr_alloc_t4 && tp_mshr_alloc_opcode_t4 == OP_FILL |->
      free_count - int'(rq_reserved) > FILL_RESERVE)
  else $error("lt_mshr_chk: fill took an MSHR of the reserve in %m");

  a_fill_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) fill_busy <= M - FILL_RESERVE)
  else $error("lt_mshr_chk: %0d fill MSHRs in one bank in %m", fill_busy);

  a_fill_silent :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      tp_mshr_cpl_t4 && model_fill[tp_mshr_cpl_idx_t4] |-> !mshr_cpl_respond)
  else $error("lt_mshr_chk: fill MSHR answered a core in %m");

  // Allocate only a free MSHR, merge only where allowed
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      tp_mshr_alloc_t4 |-> int'(tp_mshr_alloc_idx_t4) < M && !model_busy[tp_mshr_alloc_idx_t4] &&
      !mshr_valid[tp_mshr_alloc_idx_t4])
  else $error("lt_mshr_chk: allocation of a busy MSHR in %m");

  a_alloc_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      tp_mshr_alloc_t4 |-> free_count > 0)
  else $error("lt_mshr_chk: allocation with no MSHR free in %m");

  a_merge_allowed :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      tp_mshr_merge_t4 |-> model_busy[tp_mshr_merge_idx_t4] &&
      mshr_merge_ok[tp_mshr_merge_idx_t4] &&
      model_acks[tp_mshr_merge_idx_t4] < MERGE_MAX)
  else $error("lt_mshr_chk: store merged into an MSHR that cannot take it in %m");

  a_one_t4_command :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) $onehot0(
      {tp_mshr_alloc_t4, tp_mshr_merge_t4, tp_mshr_cpl_t4, tp_park_t4 && !tp_replay_t4}
  ))
  else $error("lt_mshr_chk: two T4 commands in one cycle in %m");

  a_snoop_inv_upgrade :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      tp_mshr_snoop_inv_t4 |-> model_busy[tp_mshr_snoop_inv_idx_t4] &&
      mshr_state[tp_mshr_snoop_inv_idx_t4*MSHR_ST_W+:MSHR_ST_W] == MSHR_UPGRADE_WAIT)
  else $error("lt_mshr_chk: snoop invalidate for an MSHR that is no upgrade in %m");

  // Send each read once, never while its COMP_ACK is owed
  a_read_once :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      rd_fire |-> model_busy[bk_rd_mshr] && model_fabric[bk_rd_mshr] && !model_sent[bk_rd_mshr] &&
      !model_owed[bk_rd_mshr])
  else $error("lt_mshr_chk: unexpected fabric read in %m");

  a_read_opcode :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      bk_rd_valid |-> bk_rd_opcode == FOP_READ_SHARED || bk_rd_opcode == FOP_READ_UNIQUE)
  else $error("lt_mshr_chk: fabric read with a write opcode in %m");

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      bk_rd_valid && !bk_rd_ready |=> bk_rd_valid && $stable(
      {bk_rd_opcode, bk_rd_mshr, bk_rd_addr}
  ))
  else $error("lt_mshr_chk: fabric read changed before ready in %m");

  a_compack_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      compack_fire |-> model_owed[bk_compack_mshr])
  else $error("lt_mshr_chk: COMP_ACK not owed in %m");

  a_compack_held :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      bk_compack_valid && !bk_compack_ready |=> bk_compack_valid && $stable(
      bk_compack_mshr
  ))
  else $error("lt_mshr_chk: COMP_ACK changed before ready in %m");

  // Probe the other S holders of an upgrade only after its fill, the L1 copies of a refetch
  // before its read, and complete after the acks
  a_probe_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      mshr_probe_valid |-> int'(mshr_probe_issuer) - ISSUER_MSHR_BASE < M &&
      model_busy[mshr_probe_issuer-ISSUER_MSHR_BASE] &&
      (model_beats[mshr_probe_issuer-ISSUER_MSHR_BASE] == 2'd2 ||
       (model_refetch[mshr_probe_issuer-ISSUER_MSHR_BASE] &&
        !model_sent[mshr_probe_issuer-ISSUER_MSHR_BASE])))
  else $error("lt_mshr_chk: deferred probe at the wrong time in %m");

  a_refetch_after_probes :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      rd_fire && model_refetch[bk_rd_mshr] |-> !model_probing[bk_rd_mshr] &&
      !(mshr_probe_valid && int'(mshr_probe_issuer) == ISSUER_MSHR_BASE + int'(bk_rd_mshr)))
  else $error("lt_mshr_chk: refetch read while L1 copies may remain in %m");

  a_probe_held :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      mshr_probe_valid && !mshr_probe_ready |=> mshr_probe_valid && $stable(
      mshr_probe_issuer
  ))
  else $error("lt_mshr_chk: probe request changed before ready in %m");

  a_cpl_after_probes :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      tp_mshr_cpl_t0 |-> !model_probing[tp_mshr_cpl_idx_t0])
  else $error("lt_mshr_chk: completion pass while the MSHR's probes are open in %m");

  // Take fill beats only into an MSHR that waits for them, in order
  a_fill_accepted :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      bk_fill_valid && fill_expected |=> !mshr_prot_err[PROT_FUP_NO_ENTRY] &&
      !mshr_prot_err[PROT_FUP_BAD_BEAT])
  else $error("lt_mshr_chk: expected fill beat flagged in %m");

  a_fill_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      bk_fill_valid && !fill_expected |=> mshr_prot_err[PROT_FUP_NO_ENTRY] ||
      mshr_prot_err[PROT_FUP_BAD_BEAT])
  else $error("lt_mshr_chk: unexpected fill beat taken in %m");

  // Complete only an MSHR whose data is in
  a_cpl_select :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      tp_mshr_cpl_t0 |-> model_busy[tp_mshr_cpl_idx_t0] && mshr_cpl_req[tp_mshr_cpl_idx_t0])
  else $error("lt_mshr_chk: completion pass for an MSHR not ready in %m");

  a_cpl_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      tp_mshr_cpl_t4 |-> model_busy[tp_mshr_cpl_idx_t4] &&
      (!model_sent[tp_mshr_cpl_idx_t4] || model_beats[tp_mshr_cpl_idx_t4] == 2'd2) &&
      mshr_state[tp_mshr_cpl_idx_t4*MSHR_ST_W+:MSHR_ST_W] == MSHR_COMPLETING)
  else $error("lt_mshr_chk: completion before the line is complete in %m");

  a_cpl_acks :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) tp_mshr_cpl_t4 |-> $countones(
      mshr_cpl_ack_valid
  ) == model_acks[tp_mshr_cpl_idx_t4] && mshr_cpl_compack == model_sent[tp_mshr_cpl_idx_t4])
  else $error("lt_mshr_chk: completion acks or COMP_ACK do not match in %m");

  a_cpl_known :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) tp_mshr_cpl_t4 |-> !$isunknown(
      {mshr_cpl_grant, mshr_cpl_respond, mshr_cpl_nodata, mshr_cpl_state, mshr_cpl_data}
  ))
  else $error("lt_mshr_chk: unknown completion outputs in %m");

  a_cpl_nodata_reads :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      tp_mshr_cpl_t4 && mshr_cpl_nodata |-> mshr_cpl_respond && mshr_cpl_grant == GRANT_E)
  else $error("lt_mshr_chk: upgrade grant without data on a store in %m");

  // Replay queue model built from the ports
  logic [S-1:0] queue_in;
  logic [S-1:0] queue_ghost;
  logic [S-1:0] queue_inflight;
  logic [S-1:0] queue_met;
  logic [LA_W-1:0] queue_addr[S];
  logic [WAKE_W-1:0] queue_wake[S];
  logic [MSHR_W-1:0] queue_mshr[S];
  logic [WBB_IDX_W-1:0] queue_wbb[S];
  longint queue_stamp[S];
  longint stamp_next;
  logic [WBB_ENTRIES-1:0] release_history[HISTORY];
  logic [WBB_ENTRIES-1:0] release_window;
  logic [S-1:0] queue_head;
  logic [S-1:0] queue_ready;
  logic park_met;
  logic cam_model;
  int wait_cycles[S];

  always_comb begin
    release_window = ev_release_pulse;
    for (int step = 0; step < HISTORY; step++) release_window |= release_history[step];
    case (tp_park_wake_t4)
      WAKE_NOW, WAKE_LINE: park_met = 1'b1;
      WAKE_MSHR:
      park_met = !mshr_valid[tp_park_mshr_t4] ||
          mshr_addr[tp_park_mshr_t4*LA_W+:LA_W] != tp_park_addr_t4;
      WAKE_WBB: park_met = release_window[tp_park_wbb_t4];
      WAKE_WAY: park_met = release_window != '0;
      default: park_met = 1'b0;
    endcase

    cam_model = 1'b0;
    for (int slot = 0; slot < S; slot++) begin
      if (queue_in[slot] && queue_addr[slot] == tp_cam_addr_t1) cam_model = 1'b1;
      queue_head[slot] = 1'b1;
      for (int other = 0; other < S; other++) begin
        if (other != slot && (queue_in[other] || queue_ghost[other]) &&
            queue_addr[other] == queue_addr[slot] &&
            queue_stamp[other] < queue_stamp[slot])
          queue_head[slot] = 1'b0;
      end
      queue_ready[slot] = queue_in[slot] && !queue_inflight[slot] && queue_head[slot] &&
          (queue_met[slot] || (queue_wake[slot] == WAKE_ANY_MSHR && rq_met[slot]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_in <= '0;
      queue_ghost <= '0;
      queue_inflight <= '0;
      queue_met <= '0;
      stamp_next <= 0;
      for (int step = 0; step < HISTORY; step++) release_history[step] <= '0;
      for (int slot = 0; slot < S; slot++) begin
        queue_stamp[slot] <= 0;
        wait_cycles[slot] <= 0;
      end
    end else begin
      release_history[0] <= ev_release_pulse;
      for (int step = 1; step < HISTORY; step++) release_history[step] <= release_history[step-1];
      for (int slot = 0; slot < S; slot++) begin
        if (queue_ready[slot] && !(mshr_wake_valid && int'(mshr_wake_slot) == slot)) begin
          wait_cycles[slot] <= wait_cycles[slot] + 1;
        end else begin
          wait_cycles[slot] <= 0;
        end

        if (tp_park_t4 && int'(tp_park_slot_t4) == slot) begin
          queue_in[slot] <= 1'b1;
          queue_inflight[slot] <= 1'b0;
          queue_met[slot] <= park_met;
          queue_addr[slot] <= tp_park_addr_t4;
          queue_wake[slot] <= tp_park_wake_t4;
          queue_mshr[slot] <= tp_park_mshr_t4;
          queue_wbb[slot] <= tp_park_wbb_t4;
          queue_ghost[slot] <= 1'b0;
          if (!queue_in[slot] && !(queue_ghost[slot] && queue_addr[slot] == tp_park_addr_t4)) begin
            queue_stamp[slot] <= stamp_next;
          end
        end else if (tp_replay_t4 && int'(tp_replay_slot_t4) == slot) begin
          queue_in[slot] <= 1'b0;
          queue_ghost[slot] <= 1'b1;
          queue_inflight[slot] <= 1'b0;
        end else if (queue_ghost[slot] && !tp_rb_busy[slot]) begin
          queue_ghost[slot] <= 1'b0;
        end else if (tp_wake_take && int'(mshr_wake_slot) == slot) begin
          queue_inflight[slot] <= 1'b1;
          queue_met[slot] <= 1'b0;
        end else if (queue_in[slot] && !queue_inflight[slot]) begin
          case (queue_wake[slot])
            WAKE_MSHR:
            if (tp_mshr_cpl_t4 && tp_mshr_cpl_idx_t4 == queue_mshr[slot]) queue_met[slot] <= 1'b1;
            WAKE_WBB: if (ev_release_pulse[queue_wbb[slot]]) queue_met[slot] <= 1'b1;
            WAKE_WAY:
            if ((ev_release_pulse != '0) || (tp_mshr_cpl_t4 &&
                mshr_addr[tp_mshr_cpl_idx_t4*LA_W+BANK_BITS+:SET_W] ==
                queue_addr[slot][BANK_BITS+:SET_W]) || (tp_snp_done_t4 &&
                tp_park_addr_t4[BANK_BITS+:SET_W] == queue_addr[slot][BANK_BITS+:SET_W]))
              queue_met[slot] <= 1'b1;
            default: ;
          endcase
        end
      end
      if (tp_park_t4 && !queue_in[tp_park_slot_t4]) stamp_next <= stamp_next + 1;

    end
  end

  // Park a slot once, and replay only slots that were taken
  a_park_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      tp_park_t4 |-> !queue_in[tp_park_slot_t4] ||
      (tp_replay_t4 && tp_replay_slot_t4 == tp_park_slot_t4))
  else $error("lt_mshr_chk: parking a slot that is already parked in %m");

  a_replay_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      tp_replay_t4 |-> queue_in[tp_replay_slot_t4] && queue_inflight[tp_replay_slot_t4])
  else $error("lt_mshr_chk: replay of a slot that was not taken in %m");

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) tp_wake_take |-> mshr_wake_valid)
  else $error("lt_mshr_chk: take without an offer in %m");

  // Offer only woken slots, and per line in arrival order
  a_offer_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      mshr_wake_valid |-> queue_ready[mshr_wake_slot])
  else $error("lt_mshr_chk: offered slot is not woken or not first of its line in %m");

  a_cam_matches :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) mshr_rq_cam_hit_t1 == cam_model)
  else $error("lt_mshr_chk: replay queue lookup disagrees with the queue in %m");

  a_reserved_free :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) int'(rq_reserved) <= free_count)
  else $error("lt_mshr_chk: more MSHRs reserved than free in %m");

  a_free_any :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) mshr_free_any |-> free_count > 0)
  else $error("lt_mshr_chk: free MSHR reported with none free in %m");

  // Offer every woken slot within the bound
  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < S; slot_index = slot_index + 1) begin : g_slot
      a_wake_bounded :
      assert property (@(posedge clk) disable iff (!rst_n || !clocked)
          wait_cycles[slot_index] < WAKE_BOUND)
      else
        $error(
            "lt_mshr_chk: woken slot %0d not offered within %0d cycles in %m",
            slot_index,
            WAKE_BOUND
        );
    end
  endgenerate

endmodule

bind lt_mshr lt_mshr_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_WAYS(NUM_WAYS),
    .NUM_BANKS(NUM_BANKS),
    .SETS_PER_BANK(SETS_PER_BANK),
    .MSHRS_PER_BANK(MSHRS_PER_BANK),
    .PA_WIDTH(PA_WIDTH)
) u_lt_mshr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tp_cam_addr_t1(tp_cam_addr_t1),
    .mshr_rq_cam_hit_t1(mshr_rq_cam_hit_t1),
    .mshr_valid(mshr_valid),
    .mshr_state(mshr_state),
    .mshr_merge_ok(mshr_merge_ok),
    .mshr_free_any(mshr_free_any),
    .mshr_addr(mshr_addr),
    .mshr_cpl_req(mshr_cpl_req),
    .tp_mshr_alloc_t4(tp_mshr_alloc_t4),
    .tp_mshr_alloc_idx_t4(tp_mshr_alloc_idx_t4),
    .tp_mshr_alloc_fop_valid_t4(tp_mshr_alloc_fop_valid_t4),
    .tp_mshr_alloc_opcode_t4(tp_mshr_alloc_opcode_t4),
    .tp_mshr_merge_t4(tp_mshr_merge_t4),
    .tp_mshr_merge_idx_t4(tp_mshr_merge_idx_t4),
    .tp_mshr_snoop_inv_t4(tp_mshr_snoop_inv_t4),
    .tp_mshr_snoop_inv_idx_t4(tp_mshr_snoop_inv_idx_t4),
    .tp_mshr_cpl_t0(tp_mshr_cpl_t0),
    .tp_mshr_cpl_idx_t0(tp_mshr_cpl_idx_t0),
    .tp_mshr_cpl_t4(tp_mshr_cpl_t4),
    .tp_mshr_cpl_idx_t4(tp_mshr_cpl_idx_t4),
    .mshr_cpl_data(mshr_cpl_data),
    .mshr_cpl_grant(mshr_cpl_grant),
    .mshr_cpl_respond(mshr_cpl_respond),
    .mshr_cpl_nodata(mshr_cpl_nodata),
    .mshr_cpl_state(mshr_cpl_state),
    .mshr_cpl_compack(mshr_cpl_compack),
    .mshr_cpl_ack_valid(mshr_cpl_ack_valid),
    .ev_release_pulse(ev_release_pulse),
    .dat_mshr_valid(dat_mshr_valid),
    .dat_mshr_idx(dat_mshr_idx),
    .dat_mshr_dbe(dat_mshr_dbe),
    .dir_probe_done(dir_probe_done),
    .mshr_probe_valid(mshr_probe_valid),
    .mshr_probe_ready(mshr_probe_ready),
    .mshr_probe_issuer(mshr_probe_issuer),
    .bk_rd_valid(bk_rd_valid),
    .bk_rd_ready(bk_rd_ready),
    .bk_rd_opcode(bk_rd_opcode),
    .bk_rd_mshr(bk_rd_mshr),
    .bk_rd_addr(bk_rd_addr),
    .bk_fill_valid(bk_fill_valid),
    .bk_fill_mshr(bk_fill_mshr),
    .bk_fill_beat(bk_fill_beat),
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
    .tp_wake_take(tp_wake_take),
    .rq_met(u_replay.met_q),
    .rq_reserved(u_replay.reserved_q)
);

/* verilator lint_on SYNCASYNCNET */
