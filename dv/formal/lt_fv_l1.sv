// Abstract L1 for proofs

module lt_fv_l1 #(
    parameter int LA_W = 10,
    parameter int NUM_LINES = 4,
    parameter logic [4*LA_W-1:0] LINE_ADDR = '0,
    parameter int NUM_IDS = 4,
    parameter int STALL_MAX = 2,
    parameter int PACK_MAX = 3,
    parameter int AGE_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic start_ok,

    // Free choices of the prover
    input logic       pick_req,
    input logic [2:0] pick_op,
    input logic [1:0] pick_line,
    input logic [1:0] pick_id,
    input logic       pick_rsp_ready,
    input logic       pick_prb_ready,
    input logic       pick_pack,
    input logic [1:0] pick_pack_line,
    input logic       pick_silent,
    input logic       pick_silent_store,
    input logic [1:0] pick_silent_line,

    // Core port
    output logic            req_valid,
    input  logic            req_ready,
    output logic [     2:0] req_opcode,
    output logic [     4:0] req_txn_id,
    output logic [LA_W-1:0] req_addr,
    output logic            req_beat,
    input  logic            rsp_valid,
    output logic            rsp_ready,
    input  logic            rsp_data_valid,
    input  logic [     4:0] rsp_txn_id,
    input  logic            rsp_grant,
    input  logic            rsp_beat,
    input  logic            rsp_ack_valid,
    input  logic [     4:0] rsp_ack_txn_id,
    input  logic            prb_valid,
    output logic            prb_ready,
    input  logic            prb_type,
    input  logic [     6:0] prb_id,
    input  logic [LA_W-1:0] prb_addr,
    output logic            pack_valid,
    input  logic            pack_ready,
    output logic [     6:0] pack_id,
    output logic [     1:0] pack_state,
    output logic            pack_beat,

    // Tracking for the properties
    output logic [2*NUM_LINES-1:0] line_state,
    output logic [NUM_IDS*AGE_W-1:0] txn_age,
    output logic [NUM_IDS-1:0] txn_open,
    output logic bad_rsp,
    output logic bad_upgrade_ack,
    output logic bad_probe
);
  `include "lt_defs.vh"

  // Line state and outstanding requests
  logic [1:0] state_q[NUM_LINES];
  logic wb_pend_q[NUM_LINES];
  logic wb_first_q[NUM_LINES];
  logic ev_pend_q[NUM_LINES];
  logic rd_pend_q[NUM_LINES];
  logic [1:0] wp_count_q[NUM_LINES];

  // Transactions by ID
  logic busy_q[NUM_IDS];
  logic sent_q[NUM_IDS];
  logic beat0_q[NUM_IDS];
  logic [2:0] op_q[NUM_IDS];
  logic [1:0] tline_q[NUM_IDS];
  logic [AGE_W-1:0] age_q[NUM_IDS];

  // REQ channel
  logic rq_valid_q;
  logic [2:0] rq_op_q;
  logic [1:0] rq_id_q;
  logic [1:0] rq_line_q;
  logic rq_beat_q;

  // Data response in progress
  logic open_q;
  logic [4:0] open_id_q;

  // Probes awaiting their ack
  logic pp_q[NUM_LINES];
  logic [6:0] pp_id_q[NUM_LINES];
  logic [1:0] pp_state_q[NUM_LINES];
  logic [2:0] pp_age_q[NUM_LINES];
  logic pk_valid_q;
  logic [1:0] pk_line_q;
  logic pk_beat_q;

  // Back-pressure counters
  logic [2:0] rsp_stall_q;
  logic [2:0] prb_stall_q;

  // Next-state copies
  logic [1:0] state_n[NUM_LINES];
  logic wb_pend_n[NUM_LINES];
  logic wb_first_n[NUM_LINES];
  logic ev_pend_n[NUM_LINES];
  logic rd_pend_n[NUM_LINES];
  logic [1:0] wp_count_n[NUM_LINES];
  logic busy_n[NUM_IDS];
  logic sent_n[NUM_IDS];
  logic beat0_n[NUM_IDS];
  logic [2:0] op_n[NUM_IDS];
  logic [1:0] tline_n[NUM_IDS];
  logic rq_valid_n;
  logic [2:0] rq_op_n;
  logic [1:0] rq_id_n;
  logic [1:0] rq_line_n;
  logic rq_beat_n;
  logic open_n;
  logic [4:0] open_id_n;
  logic pp_n[NUM_LINES];
  logic [6:0] pp_id_n[NUM_LINES];
  logic [1:0] pp_state_n[NUM_LINES];
  logic pk_valid_n;
  logic [1:0] pk_line_n;
  logic pk_beat_n;
  logic bad_rsp_c;
  logic bad_upgrade_ack_c;
  logic bad_probe_c;

  logic [1:0] id_line;
  logic [1:0] probe_line;
  logic probe_known;
  logic [1:0] prior;
  logic chan_free;
  logic quiet_line;
  logic legal;
  logic [1:0] pack_pick;
  logic pack_found;

  // Drive the port
  assign req_valid = rq_valid_q;
  assign req_opcode = rq_op_q;
  assign req_txn_id = {3'd0, rq_id_q};
  assign req_addr = LINE_ADDR[rq_line_q*LA_W+:LA_W];
  assign req_beat = rq_beat_q;
  assign rsp_ready = pick_rsp_ready || (rsp_stall_q >= STALL_MAX[2:0]);
  assign prb_ready = pick_prb_ready || (prb_stall_q >= STALL_MAX[2:0]);
  assign pack_valid = pk_valid_q;
  assign pack_id = pp_id_q[pk_line_q];
  assign pack_state = pp_state_q[pk_line_q];
  assign pack_beat = pk_beat_q;
  assign bad_rsp = bad_rsp_c;
  assign bad_upgrade_ack = bad_upgrade_ack_c;
  assign bad_probe = bad_probe_c;

  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      line_state[2*line+:2] = state_q[line];
    end
    for (int id = 0; id < NUM_IDS; id++) begin
      txn_age[id*AGE_W+:AGE_W] = age_q[id];
      txn_open[id] = busy_q[id] && sent_q[id];
    end
  end

  // Compute the next state, responses and probes before new requests
  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      state_n[line] = state_q[line];
      wb_pend_n[line] = wb_pend_q[line];
      wb_first_n[line] = wb_first_q[line];
      ev_pend_n[line] = ev_pend_q[line];
      rd_pend_n[line] = rd_pend_q[line];
      wp_count_n[line] = wp_count_q[line];
      pp_n[line] = pp_q[line];
      pp_id_n[line] = pp_id_q[line];
      pp_state_n[line] = pp_state_q[line];
    end
    for (int id = 0; id < NUM_IDS; id++) begin
      busy_n[id] = busy_q[id];
      sent_n[id] = sent_q[id];
      beat0_n[id] = beat0_q[id];
      op_n[id] = op_q[id];
      tline_n[id] = tline_q[id];
    end
    rq_valid_n = rq_valid_q;
    rq_op_n = rq_op_q;
    rq_id_n = rq_id_q;
    rq_line_n = rq_line_q;
    rq_beat_n = rq_beat_q;
    open_n = open_q;
    open_id_n = open_id_q;
    pk_valid_n = pk_valid_q;
    pk_line_n = pk_line_q;
    pk_beat_n = pk_beat_q;
    bad_rsp_c = 1'b0;
    bad_upgrade_ack_c = 1'b0;
    bad_probe_c = 1'b0;
    id_line = 2'd0;
    probe_line = 2'd0;
    probe_known = 1'b0;
    prior = ST_I;
    chan_free = 1'b0;
    quiet_line = 1'b0;
    legal = 1'b0;
    pack_pick = 2'd0;
    pack_found = 1'b0;

    // Take the REQ transfer
    if (rq_valid_q && req_ready) begin
      if (rq_op_q == OP_WRITE_BACK && !rq_beat_q) begin
        rq_beat_n = 1'b1;
      end else begin
        rq_valid_n = 1'b0;
        sent_n[rq_id_q] = 1'b1;
      end
    end

    // Take the RSP transfer, data beat first
    if (rsp_valid && rsp_ready && rsp_data_valid) begin
      if (rsp_txn_id >= NUM_IDS || !busy_n[rsp_txn_id[1:0]] || !sent_n[rsp_txn_id[1:0]]) begin
        bad_rsp_c = 1'b1;
      end else begin
        id_line = tline_n[rsp_txn_id[1:0]];
        if (op_n[rsp_txn_id[1:0]] != OP_RD_SHARED && op_n[rsp_txn_id[1:0]] != OP_RD_UNIQUE &&
            op_n[rsp_txn_id[1:0]] != OP_UPGRADE) begin
          bad_rsp_c = 1'b1;
        end
        if (rsp_beat != beat0_n[rsp_txn_id[1:0]]) bad_rsp_c = 1'b1;
        if (open_q && open_id_q != rsp_txn_id) bad_rsp_c = 1'b1;
        if (op_n[rsp_txn_id[1:0]] != OP_RD_SHARED && rsp_grant != GRANT_E) bad_rsp_c = 1'b1;
        if (!rsp_beat) begin
          beat0_n[rsp_txn_id[1:0]] = 1'b1;
          open_n = 1'b1;
          open_id_n = rsp_txn_id;
        end else begin
          busy_n[rsp_txn_id[1:0]] = 1'b0;
          rd_pend_n[id_line] = 1'b0;
          state_n[id_line] = (rsp_grant == GRANT_E) ? ST_E : ST_S;
          open_n = 1'b0;
        end
      end
    end
    if (rsp_valid && rsp_ready && rsp_ack_valid) begin
      if (rsp_ack_txn_id >= NUM_IDS || !busy_n[rsp_ack_txn_id[1:0]] ||
          !sent_n[rsp_ack_txn_id[1:0]] || beat0_n[rsp_ack_txn_id[1:0]]) begin
        bad_rsp_c = 1'b1;
      end else begin
        id_line = tline_n[rsp_ack_txn_id[1:0]];
        busy_n[rsp_ack_txn_id[1:0]] = 1'b0;
        case (op_n[rsp_ack_txn_id[1:0]])
          OP_UPGRADE: begin
            if (state_n[id_line] != ST_S) bad_upgrade_ack_c = 1'b1;
            state_n[id_line]   = ST_E;
            rd_pend_n[id_line] = 1'b0;
          end
          OP_WRITE_BACK: begin
            wb_pend_n[id_line]  = 1'b0;
            wb_first_n[id_line] = 1'b0;
          end
          OP_EVICT: ev_pend_n[id_line] = 1'b0;
          OP_WRITE_PARTIAL: wp_count_n[id_line] = wp_count_n[id_line] - 2'd1;
          default: bad_rsp_c = 1'b1;
        endcase
      end
    end

    // Take the PACK transfer
    if (pk_valid_q && pack_ready) begin
      if (pp_state_q[pk_line_q] == ST_M && !pk_beat_q) begin
        pk_beat_n = 1'b1;
      end else begin
        pk_valid_n = 1'b0;
        pp_n[pk_line_q] = 1'b0;
      end
    end

    // Take the PRB transfer after the response of the same cycle
    if (prb_valid && prb_ready) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        if (prb_addr == LINE_ADDR[line*LA_W+:LA_W]) begin
          probe_known = 1'b1;
          probe_line  = line[1:0];
        end
      end
      if (!probe_known || pp_n[probe_line]) begin
        bad_probe_c = 1'b1;
      end else begin
        prior = state_n[probe_line];
        if (wb_pend_n[probe_line] && wb_first_n[probe_line]) begin
          prior = ST_M;
          wb_first_n[probe_line] = 1'b0;
        end
        if (prb_type == PRB_INVALIDATE) state_n[probe_line] = ST_I;
        else if (state_n[probe_line] != ST_I) state_n[probe_line] = ST_S;
        pp_n[probe_line] = 1'b1;
        pp_id_n[probe_line] = prb_id;
        pp_state_n[probe_line] = prior;
      end
    end

    // Choose the next probe ack, oldest overdue first
    if (!pk_valid_n) begin
      for (int line = NUM_LINES - 1; line >= 0; line--) begin
        if (pp_q[line] && pp_n[line] && pp_age_q[line] >= PACK_MAX[2:0]) begin
          pack_found = 1'b1;
          pack_pick  = line[1:0];
        end
      end
      if (!pack_found && pick_pack && pick_pack_line < NUM_LINES && pp_q[pick_pack_line] &&
          pp_n[pick_pack_line]) begin
        pack_found = 1'b1;
        pack_pick  = pick_pack_line;
      end
      if (pack_found) begin
        pk_valid_n = 1'b1;
        pk_line_n  = pack_pick;
        pk_beat_n  = 1'b0;
      end
    end

    // Issue a new request
    chan_free = !rq_valid_n;
    quiet_line = !rd_pend_n[pick_line] && !wb_pend_n[pick_line] && !ev_pend_n[pick_line] &&
        wp_count_n[pick_line] == 2'd0;
    case (pick_op)
      OP_RD_SHARED, OP_RD_UNIQUE:
      legal = state_n[pick_line] == ST_I && !rd_pend_n[pick_line] && wp_count_n[pick_line] == 2'd0;
      OP_UPGRADE: legal = state_n[pick_line] == ST_S && quiet_line;
      OP_WRITE_BACK: legal = state_n[pick_line] == ST_M && quiet_line;
      OP_EVICT: legal = (state_n[pick_line] == ST_S || state_n[pick_line] == ST_E) && quiet_line;
      OP_WRITE_PARTIAL:
      legal = state_n[pick_line] == ST_I && !rd_pend_n[pick_line] && !wb_pend_n[pick_line] &&
          !ev_pend_n[pick_line] && wp_count_n[pick_line] != 2'd3;
      default: legal = 1'b0;
    endcase
    if (start_ok && chan_free && pick_req && legal && pick_line < NUM_LINES && !busy_n[pick_id] &&
        pick_id < NUM_IDS) begin
      rq_valid_n = 1'b1;
      rq_op_n = pick_op;
      rq_id_n = pick_id;
      rq_line_n = pick_line;
      rq_beat_n = 1'b0;
      busy_n[pick_id] = 1'b1;
      sent_n[pick_id] = 1'b0;
      beat0_n[pick_id] = 1'b0;
      op_n[pick_id] = pick_op;
      tline_n[pick_id] = pick_line;
      case (pick_op)
        OP_RD_SHARED, OP_RD_UNIQUE, OP_UPGRADE: rd_pend_n[pick_line] = 1'b1;
        OP_WRITE_BACK: begin
          state_n[pick_line] = ST_I;
          wb_pend_n[pick_line] = 1'b1;
          wb_first_n[pick_line] = 1'b1;
        end
        OP_EVICT: begin
          state_n[pick_line]   = ST_I;
          ev_pend_n[pick_line] = 1'b1;
        end
        default: wp_count_n[pick_line] = wp_count_n[pick_line] + 2'd1;
      endcase
    end else if (start_ok && pick_silent && pick_silent_line < NUM_LINES &&
                 !rd_pend_n[pick_silent_line] && !wb_pend_n[pick_silent_line] &&
                 !ev_pend_n[pick_silent_line] && wp_count_n[pick_silent_line] == 2'd0) begin
      // Drop a clean line or store into an E line without telling the L2
      if (pick_silent_store) begin
        if (state_n[pick_silent_line] == ST_E) state_n[pick_silent_line] = ST_M;
      end else if (state_n[pick_silent_line] == ST_S || state_n[pick_silent_line] == ST_E) begin
        state_n[pick_silent_line] = ST_I;
      end
    end
  end

  // Register the state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        state_q[line] <= ST_I;
        wb_pend_q[line] <= 1'b0;
        wb_first_q[line] <= 1'b0;
        ev_pend_q[line] <= 1'b0;
        rd_pend_q[line] <= 1'b0;
        wp_count_q[line] <= 2'd0;
        pp_q[line] <= 1'b0;
        pp_id_q[line] <= 7'd0;
        pp_state_q[line] <= ST_I;
        pp_age_q[line] <= 3'd0;
      end
      for (int id = 0; id < NUM_IDS; id++) begin
        busy_q[id] <= 1'b0;
        sent_q[id] <= 1'b0;
        beat0_q[id] <= 1'b0;
        op_q[id] <= 3'd0;
        tline_q[id] <= 2'd0;
        age_q[id] <= '0;
      end
      rq_valid_q <= 1'b0;
      rq_op_q <= 3'd0;
      rq_id_q <= 2'd0;
      rq_line_q <= 2'd0;
      rq_beat_q <= 1'b0;
      open_q <= 1'b0;
      open_id_q <= 5'd0;
      pk_valid_q <= 1'b0;
      pk_line_q <= 2'd0;
      pk_beat_q <= 1'b0;
      rsp_stall_q <= 3'd0;
      prb_stall_q <= 3'd0;
    end else begin
      for (int line = 0; line < NUM_LINES; line++) begin
        state_q[line] <= state_n[line];
        wb_pend_q[line] <= wb_pend_n[line];
        wb_first_q[line] <= wb_first_n[line];
        ev_pend_q[line] <= ev_pend_n[line];
        rd_pend_q[line] <= rd_pend_n[line];
        wp_count_q[line] <= wp_count_n[line];
        pp_q[line] <= pp_n[line];
        pp_id_q[line] <= pp_id_n[line];
        pp_state_q[line] <= pp_state_n[line];
        pp_age_q[line] <= (pp_n[line] && pp_q[line]) ? pp_age_q[line] + {2'd0, pp_age_q[line] != 3'd7} : 3'd0;
      end
      for (int id = 0; id < NUM_IDS; id++) begin
        busy_q[id] <= busy_n[id];
        sent_q[id] <= sent_n[id];
        beat0_q[id] <= beat0_n[id];
        op_q[id] <= op_n[id];
        tline_q[id] <= tline_n[id];
        age_q[id] <= (busy_n[id] && sent_n[id] && busy_q[id]) ?
            age_q[id] + {{(AGE_W - 1) {1'b0}}, age_q[id] != {AGE_W{1'b1}}} : '0;
      end
      rq_valid_q <= rq_valid_n;
      rq_op_q <= rq_op_n;
      rq_id_q <= rq_id_n;
      rq_line_q <= rq_line_n;
      rq_beat_q <= rq_beat_n;
      open_q <= open_n;
      open_id_q <= open_id_n;
      pk_valid_q <= pk_valid_n;
      pk_line_q <= pk_line_n;
      pk_beat_q <= pk_beat_n;
      rsp_stall_q <= (rsp_valid && !rsp_ready) ? rsp_stall_q + 3'd1 : 3'd0;
      prb_stall_q <= (prb_valid && !prb_ready) ? prb_stall_q + 3'd1 : 3'd0;
    end
  end
endmodule
