// Abstract home node for proofs

module lt_fv_home #(
    parameter int LA_W = 10,
    parameter int NUM_LINES = 4,
    parameter logic [4*LA_W-1:0] LINE_ADDR = '0,
    parameter int NUM_MSHRS = 2,
    parameter int STALL_MAX = 2,
    parameter int HOME_MAX = 3,
    parameter int AGE_W = 8,
    parameter int IDX_W = 1
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the prover
    input logic       pick_req_ready,
    input logic       pick_resp_e,
    input logic       pick_srsp_ready,
    input logic       pick_dn_ready,
    input logic       pick_fill,
    input logic [0:0] pick_fill_idx,
    input logic       pick_comp,
    input logic [2:0] pick_comp_idx,
    input logic       pick_snoop,
    input logic       pick_snoop_type,
    input logic [1:0] pick_snoop_line,
    input logic       pick_stash,
    input logic [2:0] pick_stash_part,
    input logic       pick_connect,

    // Fabric port
    input  logic            fab_req_valid,
    output logic            fab_req_ready,
    input  logic [     1:0] fab_req_opcode,
    input  logic [     6:0] fab_req_txn_id,
    input  logic [LA_W-1:0] fab_req_addr,
    output logic            fab_snp_valid,
    input  logic            fab_snp_ready,
    output logic [     1:0] fab_snp_type,
    output logic [     2:0] fab_snp_part,
    output logic [     7:0] fab_snp_id,
    output logic [LA_W-1:0] fab_snp_addr,
    input  logic            fab_srsp_valid,
    output logic            fab_srsp_ready,
    input  logic            fab_srsp_kind,
    input  logic [     7:0] fab_srsp_id,
    input  logic            fab_srsp_state,
    input  logic            fab_srsp_data,
    input  logic            fab_dn_valid,
    output logic            fab_dn_ready,
    input  logic            fab_dn_kind,
    input  logic [     7:0] fab_dn_id,
    input  logic            fab_dn_beat,
    output logic            fab_up_valid,
    input  logic            fab_up_ready,
    output logic            fab_up_data_valid,
    output logic            fab_up_resp,
    output logic [     6:0] fab_up_txn_id,
    output logic            fab_up_beat,
    output logic            fab_up_comp_valid,
    output logic [     6:0] fab_up_comp_txn_id,
    input  logic            fab_coh_req,
    output logic            fab_coh_ack,

    // Tracking for the properties
    output logic connected,
    output logic [2*NUM_LINES-1:0] l2_state,
    output logic [NUM_LINES*AGE_W-1:0] snoop_age,
    output logic [NUM_LINES-1:0] snoop_open,
    output logic bad_fabric,
    output logic bad_snoop_answer,
    output logic bad_unconnected
);
  `include "lt_defs.vh"

  localparam logic [1:0] HOME_I = 2'd0;
  localparam logic [1:0] HOME_S = 2'd1;
  localparam logic [1:0] HOME_E = 2'd2;

  localparam logic [1:0] READ_IDLE = 2'd0;
  localparam logic [1:0] READ_BEAT0 = 2'd1;
  localparam logic [1:0] READ_BEAT1 = 2'd2;
  localparam logic [1:0] READ_COMP_ACK = 2'd3;

  localparam logic [1:0] WRITE_IDLE = 2'd0;
  localparam logic [1:0] WRITE_DATA = 2'd1;
  localparam logic [1:0] WRITE_COMP = 2'd2;

  localparam logic [1:0] SNOOP_IDLE = 2'd0;
  localparam logic [1:0] SNOOP_OFFERED = 2'd1;
  localparam logic [1:0] SNOOP_OPEN = 2'd2;

  localparam int NUM_WRITES = 8;

  // Home view of this L2 and per-line serialization
  logic [1:0] view_q[NUM_LINES];
  logic rd_busy_q[NUM_LINES];
  logic wr_busy_q[NUM_LINES];

  // Reads by MSHR index
  logic [1:0] rd_st_q[NUM_MSHRS];
  logic [1:0] rd_line_q[NUM_MSHRS];
  logic rd_resp_q[NUM_MSHRS];
  logic [2:0] rd_age_q[NUM_MSHRS];

  // Writes by WBB index
  logic [1:0] wr_st_q[NUM_WRITES];
  logic [1:0] wr_line_q[NUM_WRITES];
  logic [1:0] wr_beats_q[NUM_WRITES];
  logic wr_owner_q[NUM_WRITES];
  logic wr_clean_q[NUM_WRITES];
  logic [2:0] wr_age_q[NUM_WRITES];

  // Snoops by line, the snoop ID is the line index
  logic [1:0] sn_st_q[NUM_LINES];
  logic [FSNP_TYPE_W-1:0] sn_type_q[NUM_LINES];
  logic sn_rsp_q[NUM_LINES];
  logic sn_data_q[NUM_LINES];
  logic [1:0] sn_beats_q[NUM_LINES];
  logic [AGE_W-1:0] sn_age_q[NUM_LINES];
  logic snp_valid_q;
  logic [FSNP_TYPE_W-1:0] snp_type_q;
  logic [PART_W-1:0] snp_part_q;
  logic [1:0] snp_line_q;

  // FDAT_UP offer
  logic up_valid_q;
  logic up_data_q;
  logic up_resp_q;
  logic [IDX_W-1:0] up_idx_q;
  logic up_beat_q;
  logic up_comp_q;
  logic [2:0] up_comp_idx_q;

  logic coh_ack_q;
  logic [2:0] req_stall_q;
  logic [2:0] srsp_stall_q;
  logic [2:0] dn_stall_q;
  logic [1:0] coh_wait_q;

  // Next-state copies
  logic [1:0] view_n[NUM_LINES];
  logic rd_busy_n[NUM_LINES];
  logic wr_busy_n[NUM_LINES];
  logic [1:0] rd_st_n[NUM_MSHRS];
  logic [1:0] rd_line_n[NUM_MSHRS];
  logic rd_resp_n[NUM_MSHRS];
  logic [1:0] wr_st_n[NUM_WRITES];
  logic [1:0] wr_line_n[NUM_WRITES];
  logic [1:0] wr_beats_n[NUM_WRITES];
  logic wr_owner_n[NUM_WRITES];
  logic wr_clean_n[NUM_WRITES];
  logic [1:0] sn_st_n[NUM_LINES];
  logic [FSNP_TYPE_W-1:0] sn_type_n[NUM_LINES];
  logic sn_rsp_n[NUM_LINES];
  logic sn_data_n[NUM_LINES];
  logic [1:0] sn_beats_n[NUM_LINES];
  logic snp_valid_n;
  logic [FSNP_TYPE_W-1:0] snp_type_n;
  logic [PART_W-1:0] snp_part_n;
  logic [1:0] snp_line_n;
  logic up_valid_n;
  logic up_data_n;
  logic up_resp_n;
  logic [IDX_W-1:0] up_idx_n;
  logic up_beat_n;
  logic up_comp_n;
  logic [2:0] up_comp_idx_n;
  logic bad_fabric_c;
  logic bad_snoop_answer_c;

  logic req_known;
  logic [1:0] req_line;
  logic req_is_read;
  logic [3:0] req_idx;
  logic can_take;
  logic fill_found;
  logic [IDX_W-1:0] fill_idx;
  logic comp_found;
  logic [2:0] comp_idx;
  logic [1:0] sline;
  logic [1:0] wline;
  logic head_busy;
  logic snoop_allowed;

  assign connected   = fab_coh_req && coh_ack_q;
  assign fab_coh_ack = coh_ack_q;

  // Decode the FREQ head
  always_comb begin
    req_known = 1'b0;
    req_line  = 2'd0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (fab_req_addr == LINE_ADDR[line*LA_W+:LA_W]) begin
        req_known = 1'b1;
        req_line  = line[1:0];
      end
    end
    req_is_read = (fab_req_opcode == FOP_READ_SHARED) || (fab_req_opcode == FOP_READ_UNIQUE);
    req_idx = fab_req_txn_id[3:0];
    can_take = connected && req_known && !rd_busy_q[req_line] && !wr_busy_q[req_line] &&
        sn_st_q[req_line] == SNOOP_IDLE && fab_req_txn_id[6:5] == 2'd0 &&
        (req_is_read ? (fab_req_txn_id[4] == FTXN_KIND_MSHR && req_idx < NUM_MSHRS &&
                        rd_st_q[req_idx[IDX_W-1:0]] == READ_IDLE) :
                       (fab_req_txn_id[4] == FTXN_KIND_WBB && req_idx < NUM_WRITES &&
                        wr_st_q[req_idx[2:0]] == WRITE_IDLE));
  end

  assign fab_req_ready = can_take && (pick_req_ready || req_stall_q >= STALL_MAX[2:0]);
  assign fab_srsp_ready = pick_srsp_ready || (srsp_stall_q >= STALL_MAX[2:0]);
  assign fab_dn_ready = pick_dn_ready || (dn_stall_q >= STALL_MAX[2:0]);

  assign fab_snp_valid = snp_valid_q;
  assign fab_snp_type = snp_type_q;
  assign fab_snp_part = snp_part_q;
  assign fab_snp_id = {6'd0, snp_line_q};
  assign fab_snp_addr = LINE_ADDR[snp_line_q*LA_W+:LA_W];

  assign fab_up_valid = up_valid_q;
  assign fab_up_data_valid = up_data_q;
  assign fab_up_resp = up_resp_q;
  assign fab_up_txn_id = {2'd0, FTXN_KIND_MSHR, 4'(up_idx_q)};
  assign fab_up_beat = up_beat_q;
  assign fab_up_comp_valid = up_comp_q;
  assign fab_up_comp_txn_id = {2'd0, FTXN_KIND_WBB, 1'b0, up_comp_idx_q};

  assign bad_fabric = bad_fabric_c;
  assign bad_snoop_answer = bad_snoop_answer_c;
  assign bad_unconnected = !connected && (fab_req_valid || fab_srsp_valid || fab_dn_valid);

  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      l2_state[2*line+:2] = view_q[line];
      snoop_age[line*AGE_W+:AGE_W] = sn_age_q[line];
      snoop_open[line] = sn_st_q[line] != SNOOP_IDLE;
    end
  end

  // Compute the next state
  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      view_n[line] = view_q[line];
      rd_busy_n[line] = rd_busy_q[line];
      wr_busy_n[line] = wr_busy_q[line];
      sn_st_n[line] = sn_st_q[line];
      sn_type_n[line] = sn_type_q[line];
      sn_rsp_n[line] = sn_rsp_q[line];
      sn_data_n[line] = sn_data_q[line];
      sn_beats_n[line] = sn_beats_q[line];
    end
    for (int m = 0; m < NUM_MSHRS; m++) begin
      rd_st_n[m]   = rd_st_q[m];
      rd_line_n[m] = rd_line_q[m];
      rd_resp_n[m] = rd_resp_q[m];
    end
    for (int w = 0; w < NUM_WRITES; w++) begin
      wr_st_n[w] = wr_st_q[w];
      wr_line_n[w] = wr_line_q[w];
      wr_beats_n[w] = wr_beats_q[w];
      wr_owner_n[w] = wr_owner_q[w];
      wr_clean_n[w] = wr_clean_q[w];
    end
    snp_valid_n = snp_valid_q;
    snp_type_n = snp_type_q;
    snp_part_n = snp_part_q;
    snp_line_n = snp_line_q;
    up_valid_n = up_valid_q;
    up_data_n = up_data_q;
    up_resp_n = up_resp_q;
    up_idx_n = up_idx_q;
    up_beat_n = up_beat_q;
    up_comp_n = up_comp_q;
    up_comp_idx_n = up_comp_idx_q;
    bad_fabric_c = 1'b0;
    bad_snoop_answer_c = 1'b0;
    fill_found = 1'b0;
    fill_idx = '0;
    comp_found = 1'b0;
    comp_idx = 3'd0;
    sline = 2'd0;
    wline = 2'd0;
    head_busy = 1'b0;
    snoop_allowed = 1'b0;

    // Accept a fabric request
    if (fab_req_valid && connected && !req_known) bad_fabric_c = 1'b1;
    if (fab_req_valid && fab_req_ready) begin
      if (req_is_read) begin
        rd_st_n[req_idx[IDX_W-1:0]] = READ_BEAT0;
        rd_line_n[req_idx[IDX_W-1:0]] = req_line;
        rd_resp_n[req_idx[IDX_W-1:0]] = (fab_req_opcode == FOP_READ_UNIQUE) ? FUP_DATA_E :
            (pick_resp_e ? FUP_DATA_E : FUP_DATA_S);
        rd_busy_n[req_line] = 1'b1;
      end else begin
        wr_st_n[req_idx[2:0]] = WRITE_DATA;
        wr_line_n[req_idx[2:0]] = req_line;
        wr_beats_n[req_idx[2:0]] = 2'd0;
        wr_owner_n[req_idx[2:0]] = view_q[req_line] == HOME_E;
        wr_clean_n[req_idx[2:0]] = fab_req_opcode == FOP_WRITE_CLEAN;
        wr_busy_n[req_line] = 1'b1;
      end
    end

    // Take write and snoop data
    if (fab_dn_valid && fab_dn_ready) begin
      if (fab_dn_kind == FDN_WRITE_DATA) begin
        if (fab_dn_id[7:5] != 3'd0 || fab_dn_id[4] != FTXN_KIND_WBB || fab_dn_id[3] ||
            wr_st_n[fab_dn_id[2:0]] != WRITE_DATA ||
            wr_beats_n[fab_dn_id[2:0]] != {1'b0, fab_dn_beat}) begin
          bad_fabric_c = 1'b1;
        end else if (fab_dn_beat) begin
          wr_beats_n[fab_dn_id[2:0]] = 2'd2;
          wr_st_n[fab_dn_id[2:0]] = WRITE_COMP;
          wline = wr_line_n[fab_dn_id[2:0]];
          // The owner gives the line up once its data, L1 data included, is in.
          if (wr_owner_n[fab_dn_id[2:0]] && !wr_clean_n[fab_dn_id[2:0]]) view_n[wline] = HOME_I;
        end else begin
          wr_beats_n[fab_dn_id[2:0]] = 2'd1;
        end
      end else begin
        sline = fab_dn_id[1:0];
        if (fab_dn_id[7:2] != 6'd0 || fab_dn_id[1:0] >= NUM_LINES ||
            sn_st_n[sline] != SNOOP_OPEN || sn_beats_n[sline] != {1'b0, fab_dn_beat} ||
            (sn_rsp_n[sline] && !sn_data_n[sline])) begin
          bad_fabric_c = 1'b1;
        end else begin
          sn_beats_n[sline] = sn_beats_n[sline] + 2'd1;
        end
      end
    end

    // Take snoop responses and COMP_ACKs
    if (fab_srsp_valid && fab_srsp_ready) begin
      if (fab_srsp_kind == FSRSP_COMP_ACK) begin
        if (fab_srsp_id[7:4] != 4'd0 || fab_srsp_id[3:0] >= NUM_MSHRS ||
            rd_st_n[fab_srsp_id[IDX_W-1:0]] != READ_COMP_ACK) begin
          bad_fabric_c = 1'b1;
        end else begin
          rd_st_n[fab_srsp_id[IDX_W-1:0]] = READ_IDLE;
          rd_busy_n[rd_line_n[fab_srsp_id[IDX_W-1:0]]] = 1'b0;
        end
      end else begin
        sline = fab_srsp_id[1:0];
        if (fab_srsp_id[7:2] != 6'd0 || fab_srsp_id[1:0] >= NUM_LINES ||
            sn_st_n[sline] != SNOOP_OPEN || sn_rsp_n[sline] ||
            (!fab_srsp_data && sn_beats_n[sline] != 2'd0)) begin
          bad_fabric_c = 1'b1;
        end else begin
          if (sn_type_n[sline] == FSNP_INV && fab_srsp_state == FSRSP_STATE_S) begin
            bad_snoop_answer_c = 1'b1;
          end

          // A stash is answered I without data and leaves the view as it was
          if (sn_type_n[sline] == FSNP_STASH) begin
            if (fab_srsp_state != FSRSP_STATE_I || fab_srsp_data) bad_snoop_answer_c = 1'b1;
            sn_rsp_n[sline]  = 1'b1;
            sn_data_n[sline] = 1'b0;
          end else begin
            sn_rsp_n[sline]  = 1'b1;
            sn_data_n[sline] = fab_srsp_data;
            view_n[sline] = (fab_srsp_state == FSRSP_STATE_S) ? HOME_S : HOME_I;
          end
        end
      end
    end

    // Close snoops whose answer and data are in
    for (int line = 0; line < NUM_LINES; line++) begin
      if (sn_st_n[line] == SNOOP_OPEN && sn_rsp_n[line] &&
          sn_beats_n[line] == (sn_data_n[line] ? 2'd2 : 2'd0)) begin
        sn_st_n[line] = SNOOP_IDLE;
      end
    end

    // Hand the snoop to the L2
    if (snp_valid_q && fab_snp_ready) begin
      snp_valid_n = 1'b0;
      sn_st_n[snp_line_q] = SNOOP_OPEN;
      sn_rsp_n[snp_line_q] = 1'b0;
      sn_data_n[snp_line_q] = 1'b0;
      sn_beats_n[snp_line_q] = 2'd0;
    end

    // Start a snoop for a peer agent, only to take a permission away and never on a line the L2
    // is reading. A WRITE_BACK waiting on FREQ can still meet a snoop, because each snoop lowers
    // the view and at most two can come before the view is I.
    head_busy = fab_req_valid && req_is_read &&
        fab_req_addr == LINE_ADDR[pick_snoop_line*LA_W+:LA_W];
    snoop_allowed = !snp_valid_q && connected && pick_snoop_line < NUM_LINES &&
        !rd_busy_n[pick_snoop_line] && !wr_busy_n[pick_snoop_line] &&
        sn_st_n[pick_snoop_line] == SNOOP_IDLE && !head_busy;
    if (snoop_allowed && pick_snoop &&
        (pick_snoop_type == SNP_INV ? view_q[pick_snoop_line] != HOME_I :
                                      view_q[pick_snoop_line] == HOME_E)) begin
      snp_valid_n = 1'b1;
      snp_type_n = pick_snoop_type ? FSNP_INV : FSNP_SHARED;
      snp_part_n = '0;
      snp_line_n = pick_snoop_line;
      sn_st_n[pick_snoop_line] = SNOOP_OFFERED;
      sn_type_n[pick_snoop_line] = snp_type_n;
    end

    // Stash the I/O write of a line that the view does not list, with any partition ID. The write
    // itself has no data to model, and its SNP_INV is an ordinary snoop of the choice above.
    if (snoop_allowed && !pick_snoop && pick_stash && view_q[pick_snoop_line] == HOME_I) begin
      snp_valid_n = 1'b1;
      snp_type_n = FSNP_STASH;
      snp_part_n = pick_stash_part;
      snp_line_n = pick_snoop_line;
      sn_st_n[pick_snoop_line] = SNOOP_OFFERED;
      sn_type_n[pick_snoop_line] = FSNP_STASH;
    end

    // Offer the next FDAT_UP transfer, overdue fills and COMPs first
    if (up_valid_q && fab_up_ready) up_valid_n = 1'b0;
    if (!up_valid_n && connected) begin
      for (int m = NUM_MSHRS - 1; m >= 0; m--) begin
        if ((rd_st_q[m] == READ_BEAT0 || rd_st_q[m] == READ_BEAT1) && rd_age_q[m] >= HOME_MAX) begin
          fill_found = 1'b1;
          fill_idx   = m[IDX_W-1:0];
        end
      end
      if (!fill_found && pick_fill && pick_fill_idx < NUM_MSHRS &&
          (rd_st_q[pick_fill_idx] == READ_BEAT0 || rd_st_q[pick_fill_idx] == READ_BEAT1)) begin
        fill_found = 1'b1;
        fill_idx   = IDX_W'(pick_fill_idx);
      end
      for (int w = NUM_WRITES - 1; w >= 0; w--) begin
        if (wr_st_q[w] == WRITE_COMP && wr_age_q[w] >= HOME_MAX) begin
          comp_found = 1'b1;
          comp_idx   = w[2:0];
        end
      end
      if (!comp_found && pick_comp && wr_st_q[pick_comp_idx] == WRITE_COMP) begin
        comp_found = 1'b1;
        comp_idx   = pick_comp_idx;
      end
      up_valid_n = fill_found || comp_found;
      up_data_n = fill_found;
      up_resp_n = rd_resp_n[fill_idx];
      up_idx_n = fill_idx;
      up_beat_n = rd_st_q[fill_idx] == READ_BEAT1;
      up_comp_n = comp_found;
      up_comp_idx_n = comp_idx;
      if (fill_found) begin
        rd_st_n[fill_idx] = (rd_st_q[fill_idx] == READ_BEAT0) ? READ_BEAT1 : READ_COMP_ACK;
        if (rd_st_q[fill_idx] == READ_BEAT0) begin
          view_n[rd_line_q[fill_idx]] = (rd_resp_q[fill_idx] == FUP_DATA_E) ? HOME_E : HOME_S;
        end
      end
      if (comp_found) begin
        wr_st_n[comp_idx] = WRITE_IDLE;
        wr_busy_n[wr_line_q[comp_idx]] = 1'b0;
      end
    end
  end

  // Register the state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        view_q[line] <= HOME_I;
        rd_busy_q[line] <= 1'b0;
        wr_busy_q[line] <= 1'b0;
        sn_st_q[line] <= SNOOP_IDLE;
        sn_type_q[line] <= FSNP_SHARED;
        sn_rsp_q[line] <= 1'b0;
        sn_data_q[line] <= 1'b0;
        sn_beats_q[line] <= 2'd0;
        sn_age_q[line] <= '0;
      end
      for (int m = 0; m < NUM_MSHRS; m++) begin
        rd_st_q[m]   <= READ_IDLE;
        rd_line_q[m] <= 2'd0;
        rd_resp_q[m] <= 1'b0;
        rd_age_q[m]  <= 3'd0;
      end
      for (int w = 0; w < NUM_WRITES; w++) begin
        wr_st_q[w] <= WRITE_IDLE;
        wr_line_q[w] <= 2'd0;
        wr_beats_q[w] <= 2'd0;
        wr_owner_q[w] <= 1'b0;
        wr_clean_q[w] <= 1'b0;
        wr_age_q[w] <= 3'd0;
      end
      snp_valid_q <= 1'b0;
      snp_type_q <= FSNP_SHARED;
      snp_part_q <= '0;
      snp_line_q <= 2'd0;
      up_valid_q <= 1'b0;
      up_data_q <= 1'b0;
      up_resp_q <= 1'b0;
      up_idx_q <= '0;
      up_beat_q <= 1'b0;
      up_comp_q <= 1'b0;
      up_comp_idx_q <= 3'd0;
      coh_ack_q <= 1'b0;
      coh_wait_q <= 2'd0;
      req_stall_q <= 3'd0;
      srsp_stall_q <= 3'd0;
      dn_stall_q <= 3'd0;
    end else begin
      for (int line = 0; line < NUM_LINES; line++) begin
        view_q[line] <= view_n[line];
        rd_busy_q[line] <= rd_busy_n[line];
        wr_busy_q[line] <= wr_busy_n[line];
        sn_st_q[line] <= sn_st_n[line];
        sn_type_q[line] <= sn_type_n[line];
        sn_rsp_q[line] <= sn_rsp_n[line];
        sn_data_q[line] <= sn_data_n[line];
        sn_beats_q[line] <= sn_beats_n[line];
        sn_age_q[line] <= (sn_st_n[line] != SNOOP_IDLE) ?
            sn_age_q[line] + {{(AGE_W - 1) {1'b0}}, sn_age_q[line] != {AGE_W{1'b1}}} : '0;
      end
      for (int m = 0; m < NUM_MSHRS; m++) begin
        rd_st_q[m] <= rd_st_n[m];
        rd_line_q[m] <= rd_line_n[m];
        rd_resp_q[m] <= rd_resp_n[m];
        rd_age_q[m] <= (rd_st_n[m] == rd_st_q[m] && rd_st_q[m] != READ_IDLE) ?
            rd_age_q[m] + {2'd0, rd_age_q[m] != 3'd7} : 3'd0;
      end
      for (int w = 0; w < NUM_WRITES; w++) begin
        wr_st_q[w] <= wr_st_n[w];
        wr_line_q[w] <= wr_line_n[w];
        wr_beats_q[w] <= wr_beats_n[w];
        wr_owner_q[w] <= wr_owner_n[w];
        wr_clean_q[w] <= wr_clean_n[w];
        wr_age_q[w] <= (wr_st_n[w] == wr_st_q[w] && wr_st_q[w] != WRITE_IDLE) ?
            wr_age_q[w] + {2'd0, wr_age_q[w] != 3'd7} : 3'd0;
      end
      snp_valid_q <= snp_valid_n;
      snp_type_q <= snp_type_n;
      snp_part_q <= snp_part_n;
      snp_line_q <= snp_line_n;
      up_valid_q <= up_valid_n;
      up_data_q <= up_data_n;
      up_resp_q <= up_resp_n;
      up_idx_q <= up_idx_n;
      up_beat_q <= up_beat_n;
      up_comp_q <= up_comp_n;
      up_comp_idx_q <= up_comp_idx_n;

      // Raise the connect acknowledge within a few cycles of the request
      if (!fab_coh_req) begin
        coh_ack_q  <= 1'b0;
        coh_wait_q <= 2'd0;
      end else if (!coh_ack_q) begin
        coh_ack_q  <= pick_connect || coh_wait_q == 2'd2;
        coh_wait_q <= coh_wait_q + 2'd1;
      end

      req_stall_q  <= (fab_req_valid && can_take && !fab_req_ready) ? req_stall_q + 3'd1 : 3'd0;
      srsp_stall_q <= (fab_srsp_valid && !fab_srsp_ready) ? srsp_stall_q + 3'd1 : 3'd0;
      dn_stall_q   <= (fab_dn_valid && !fab_dn_ready) ? dn_stall_q + 3'd1 : 3'd0;
    end
  end
endmodule
