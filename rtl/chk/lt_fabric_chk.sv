// Fabric port checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_fabric_chk #(
    parameter int NUM_CORES = 4,
    parameter int NUM_WAYS = 16,
    parameter int NUM_BANKS = 4,
    parameter int SETS_PER_BANK = 512,
    parameter int MSHRS_PER_BANK = 12,
    parameter int PA_WIDTH = 44
) (
    clk,
    rst_n,
    bk_init_done,
    fab_coh_req,
    fab_coh_ack,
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
    fab_up_ready,
    bk_rd_valid,
    fb_rd_ready,
    bk_wb_valid,
    fb_wb_ready,
    bk_compack_valid,
    fb_compack_ready,
    fb_snp_valid,
    bk_snp_ready,
    fb_wb_out_valid,
    fb_wb_out_pop,
    fb_wb_in_ready,
    fb_wb_take,
    fab_prot_err,
    fab_prot_snp_id,
    csr_stash_enable,
    fab_ifill_valid,
    fab_ifill_part,
    fab_ifill_addr,
    fab_stash_drop_valid,
    fab_stash_drop_part
);
  /* verilator lint_off UNUSEDPARAM */
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_hash.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int NUM_FTXN = 1 << FTXN_W;
  localparam int NUM_SNP_ID = 1 << SNP_ID_W;

  // Cycles with FSRSP ready within which a stash's tracker entry is freed
  localparam int STASH_FREE_BOUND = (SNP_ENTRIES + 1) * (NUM_BANKS + 1) + 4;

  input logic clk;
  input logic rst_n;
  input logic bk_init_done;
  input logic fab_coh_req;
  input logic fab_coh_ack;
  input logic fab_req_valid;
  input logic fab_req_ready;
  input logic [FREQ_OP_W-1:0] fab_req_opcode;
  input logic [FTXN_W-1:0] fab_req_txn_id;
  input logic [LA_W-1:0] fab_req_addr;
  input logic fab_snp_valid;
  input logic fab_snp_ready;
  input logic [FSNP_TYPE_W-1:0] fab_snp_type;
  input logic [SNP_ID_W-1:0] fab_snp_id;
  input logic [LA_W-1:0] fab_snp_addr;
  input logic [PART_W-1:0] fab_snp_part;
  input logic fab_srsp_valid;
  input logic fab_srsp_ready;
  input logic fab_srsp_kind;
  input logic [FSRSP_ID_W-1:0] fab_srsp_id;
  input logic fab_srsp_state;
  input logic fab_srsp_data;
  input logic fab_dn_valid;
  input logic fab_dn_ready;
  input logic fab_dn_kind;
  input logic [SNP_ID_W-1:0] fab_dn_id;
  input logic fab_dn_beat;
  input logic [BEAT_W-1:0] fab_dn_data;
  input logic [BEAT_WORDS-1:0] fab_dn_poison;
  input logic fab_up_ready;
  input logic [NUM_BANKS-1:0] bk_rd_valid;
  input logic [NUM_BANKS-1:0] fb_rd_ready;
  input logic [NUM_BANKS-1:0] bk_wb_valid;
  input logic [NUM_BANKS-1:0] fb_wb_ready;
  input logic [NUM_BANKS-1:0] bk_compack_valid;
  input logic [NUM_BANKS-1:0] fb_compack_ready;
  input logic [NUM_BANKS-1:0] fb_snp_valid;
  input logic [NUM_BANKS-1:0] bk_snp_ready;
  input logic fb_wb_out_valid;
  input logic fb_wb_out_pop;
  input logic fb_wb_in_ready;
  input logic fb_wb_take;
  input logic [PROT_ERR_W-1:0] fab_prot_err;
  input logic [SNP_ID_W-1:0] fab_prot_snp_id;
  input logic [NUM_CORES-1:0] csr_stash_enable;
  input logic [NUM_BANKS-1:0] fab_ifill_valid;
  input logic [PART_W-1:0] fab_ifill_part;
  input logic [LA_W-1:0] fab_ifill_addr;
  input logic fab_stash_drop_valid;
  input logic [PART_W-1:0] fab_stash_drop_part;

  logic port_up;
  logic req_sent;
  logic srsp_sent;
  logic dn_sent;
  logic snp_taken;
  assign port_up   = fab_coh_req && fab_coh_ack;
  assign req_sent  = fab_req_valid && fab_req_ready;
  assign srsp_sent = fab_srsp_valid && fab_srsp_ready;
  assign dn_sent   = fab_dn_valid && fab_dn_ready;
  assign snp_taken = fab_snp_valid && fab_snp_ready;

  // Check from the second edge on, since the design holds no known value before its first edge
  logic clocked;
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // Connect handshake
  a_coh_low_in_sweep :
  assert property (@(posedge clk) clocked && (!rst_n || !bk_init_done) |-> !fab_coh_req)
  else $error("lt_fabric_chk: FCOH request high in reset or the init sweep");

  a_coh_rise_after_low_ack :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) $rose(
      fab_coh_req
  ) |-> !$past(
      fab_coh_ack
  ))
  else $error("lt_fabric_chk: FCOH request raised while the acknowledge was high");

  a_coh_held :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) fab_coh_req |=> fab_coh_req)
  else $error("lt_fabric_chk: FCOH request dropped without a reset");

  // Nothing crosses the port unless it is connected
  a_ready_when_up :
  assert property (@(posedge clk) clocked && (!rst_n || !port_up) |-> !fab_up_ready && !fab_snp_ready)
  else $error("lt_fabric_chk: fabric input ready while not connected");

  a_send_when_up :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) req_sent || srsp_sent || dn_sent |-> port_up)
  else $error("lt_fabric_chk: fabric transfer while not connected");

  a_valid_before_up :
  assert property (@(posedge clk) clocked && (!rst_n || !bk_init_done) |-> !fab_req_valid && !fab_srsp_valid && !fab_dn_valid)
  else $error("lt_fabric_chk: fabric output valid in reset or the init sweep");

  a_up_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) port_up |-> fab_up_ready)
  else $error("lt_fabric_chk: FDAT_UP not ready while connected");

  // Outputs hold until taken
  // Keep the previous cycle in flops, because Verilator flagged held payloads as changed with $stable
  logic req_held_wait;
  logic [$bits({fab_req_opcode, fab_req_txn_id, fab_req_addr})-1:0] req_held_prev;
  always_ff @(posedge clk) begin
    req_held_wait <= fab_req_valid && !fab_req_ready;
    req_held_prev <= {fab_req_opcode, fab_req_txn_id, fab_req_addr};
  end

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) req_held_wait |-> fab_req_valid && ({fab_req_opcode, fab_req_txn_id, fab_req_addr}) == req_held_prev)
  else $error("lt_fabric_chk: FREQ not held before ready");

  // Keep the previous cycle in flops, because Verilator flagged held payloads as changed with $stable
  logic srsp_held_wait;
  logic [$bits({fab_srsp_kind, fab_srsp_id, fab_srsp_state, fab_srsp_data})-1:0] srsp_held_prev;
  always_ff @(posedge clk) begin
    srsp_held_wait <= fab_srsp_valid && !fab_srsp_ready;
    srsp_held_prev <= {fab_srsp_kind, fab_srsp_id, fab_srsp_state, fab_srsp_data};
  end

  a_srsp_held :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) srsp_held_wait |-> fab_srsp_valid && ({fab_srsp_kind, fab_srsp_id, fab_srsp_state, fab_srsp_data}) == srsp_held_prev)
  else $error("lt_fabric_chk: FSRSP not held before ready");

  // Keep the previous cycle in flops, because Verilator flagged held payloads as changed with $stable
  logic dn_held_wait;
  logic [$bits({fab_dn_kind, fab_dn_id, fab_dn_beat, fab_dn_data, fab_dn_poison})-1:0] dn_held_prev;
  always_ff @(posedge clk) begin
    dn_held_wait <= fab_dn_valid && !fab_dn_ready;
    dn_held_prev <= {fab_dn_kind, fab_dn_id, fab_dn_beat, fab_dn_data, fab_dn_poison};
  end

  a_dn_held :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) dn_held_wait |-> fab_dn_valid && ({fab_dn_kind, fab_dn_id, fab_dn_beat, fab_dn_data, fab_dn_poison}) == dn_held_prev)
  else $error("lt_fabric_chk: FDAT_DN not held before ready");

  // The home node holds its snoop until taken
  // Keep the previous cycle in flops, because Verilator flagged held payloads as changed with $stable
  logic snp_held_wait;
  logic [$bits({fab_snp_type, fab_snp_id, fab_snp_addr, fab_snp_part})-1:0] snp_held_prev;
  always_ff @(posedge clk) begin
    snp_held_wait <= fab_snp_valid && !fab_snp_ready;
    snp_held_prev <= {fab_snp_type, fab_snp_id, fab_snp_addr, fab_snp_part};
  end

  a_snp_held :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) snp_held_wait |-> fab_snp_valid && ({fab_snp_type, fab_snp_id, fab_snp_addr, fab_snp_part}) == snp_held_prev)
  else $error("lt_fabric_chk: FSNP not held before ready");

  // FDAT_DN beats of one line back to back
  logic dn_open;
  logic dn_open_kind;
  logic [SNP_ID_W-1:0] dn_open_id;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dn_open <= 1'b0;
      dn_open_kind <= 1'b0;
      dn_open_id <= '0;
    end else if (dn_sent) begin
      dn_open <= !fab_dn_beat;
      dn_open_kind <= fab_dn_kind;
      dn_open_id <= fab_dn_id;
    end
  end

  a_dn_beats :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      dn_sent |-> fab_dn_beat == dn_open && (!dn_open || (fab_dn_kind == dn_open_kind && fab_dn_id == dn_open_id)))
  else $error("lt_fabric_chk: FDAT_DN beats out of order");

  // Write data goes in the FREQ cycle or later
  logic [NUM_FTXN-1:0] write_sent;
  logic write_req;
  assign write_req = req_sent && (fab_req_opcode == FOP_WRITE_BACK || fab_req_opcode == FOP_WRITE_CLEAN);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_sent <= '0;
    else begin
      if (write_req) write_sent[fab_req_txn_id] <= 1'b1;
      if (dn_sent && fab_dn_kind == FDN_WRITE_DATA && fab_dn_beat)
        write_sent[fab_dn_id[FTXN_W-1:0]] <= 1'b0;
    end
  end

  a_write_data_after_req :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      dn_sent && fab_dn_kind == FDN_WRITE_DATA
      |-> write_sent[fab_dn_id[FTXN_W-1:0]] || (write_req && fab_req_txn_id == fab_dn_id[FTXN_W-1:0]))
  else $error("lt_fabric_chk: write data before its FREQ");

  // Snoop responses answer open snoops, one each
  logic [NUM_SNP_ID-1:0] snoop_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) snoop_open <= '0;
    else begin
      if (snp_taken) snoop_open[fab_snp_id] <= 1'b1;
      if (srsp_sent && fab_srsp_kind == FSRSP_SNP_RESP)
        snoop_open[fab_srsp_id[SNP_ID_W-1:0]] <= 1'b0;
    end
  end

  a_snoop_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) snp_taken |-> !snoop_open[fab_snp_id])
  else $error("lt_fabric_chk: home node reused an open snoop ID");

  a_snoop_answer_open :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      srsp_sent && fab_srsp_kind == FSRSP_SNP_RESP |-> snoop_open[fab_srsp_id[SNP_ID_W-1:0]])
  else $error("lt_fabric_chk: snoop response for no open snoop");

  a_compack_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      fab_srsp_valid && fab_srsp_kind == FSRSP_COMP_ACK |-> !fab_srsp_state && !fab_srsp_data)
  else $error("lt_fabric_chk: COMP_ACK with state or data set");

  // A stash is answered I with no data
  logic stash_taken;
  logic [NUM_SNP_ID-1:0] stash_open;
  assign stash_taken = snp_taken && fab_snp_type == FSNP_STASH;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stash_open <= '0;
    else begin
      if (snp_taken) stash_open[fab_snp_id] <= stash_taken;
      if (srsp_sent && fab_srsp_kind == FSRSP_SNP_RESP)
        stash_open[fab_srsp_id[SNP_ID_W-1:0]] <= 1'b0;
    end
  end

  a_stash_answer_i :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      srsp_sent && fab_srsp_kind == FSRSP_SNP_RESP && stash_open[fab_srsp_id[SNP_ID_W-1:0]]
      |-> fab_srsp_state == FSRSP_STATE_I && !fab_srsp_data)
  else $error("lt_fabric_chk: stash %0d answered with state or data", fab_srsp_id);

  a_stash_no_data :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      dn_sent && fab_dn_kind == FDN_SNOOP_DATA |-> !stash_open[fab_dn_id])
  else $error("lt_fabric_chk: snoop data sent for stash %0d", fab_dn_id);

  // A stash's tracker entry is freed within the bound of cycles with FSRSP ready
  int stash_ready_cycles[SNP_ENTRIES];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SNP_ENTRIES; slot++) stash_ready_cycles[slot] <= 0;
    end else begin
      for (int slot = 0; slot < SNP_ENTRIES; slot++) begin
        if (stash_taken && u_snoop_tracker.fb_alloc[slot]) stash_ready_cycles[slot] <= 0;
        else if (fab_srsp_ready) stash_ready_cycles[slot] <= stash_ready_cycles[slot] + 1;
      end
    end
  end

  for (genvar slot = 0; slot < SNP_ENTRIES; slot++) begin : g_stash_free
    a_stash_freed :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked)
        u_snoop_tracker.fb_valid_q[slot] && u_snoop_tracker.fb_stash_q[slot]
        |-> stash_ready_cycles[slot] < STASH_FREE_BOUND)
    else
      $error(
          "lt_fabric_chk: stash entry %0d held past %0d cycles of FSRSP ready",
          slot,
          STASH_FREE_BOUND
      );
  end

  // A fill goes only to the line's bank, for a partition that exists and is enabled
  logic [NUM_CORES-1:0] stash_enable_prev;
  always_ff @(posedge clk) stash_enable_prev <= csr_stash_enable;

  a_fill_push :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      fab_ifill_valid != '0 |-> $onehot(
      fab_ifill_valid
  ) && int'(fab_ifill_part) < NUM_CORES && stash_enable_prev[fab_ifill_part] &&
      fab_ifill_valid[lt_bank_of(
      fab_ifill_addr
  )])
  else
    $error(
        "lt_fabric_chk: fill push %b for partition %0d to a disabled partition or another bank",
        fab_ifill_valid,
        fab_ifill_part
    );

  a_stash_drop_part :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      fab_stash_drop_valid |-> int'(fab_stash_drop_part) < NUM_CORES && !stash_enable_prev[fab_stash_drop_part])
  else $error("lt_fabric_chk: stash drop reported for partition %0d", fab_stash_drop_part);

  // Every outcome belongs to an accepted stash
  int stash_owed;
  int stash_outcomes;
  always_comb begin
    stash_outcomes = int'(fab_ifill_valid != '0) + int'(fab_stash_drop_valid)
        + int'(fab_prot_err[PROT_STASH_BAD_PART]);
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stash_owed <= 0;
    else stash_owed <= stash_owed + int'(stash_taken) - stash_outcomes;
  end

  a_stash_outcome_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) stash_outcomes <= stash_owed)
  else $error("lt_fabric_chk: stash outcome without an accepted stash");

  a_stash_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) stash_owed <= SNP_ENTRIES + 2)
  else $error("lt_fabric_chk: %0d stashes accepted without an outcome", stash_owed);

  // Bank-side handshakes
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_rd_ready :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked) fb_rd_ready[bank] |-> bk_rd_valid[bank])
    else $error("lt_fabric_chk: bank %0d read taken without valid", bank);

    a_wb_ready :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked) fb_wb_ready[bank] |-> bk_wb_valid[bank])
    else $error("lt_fabric_chk: bank %0d writeback taken without valid", bank);

    a_compack_ready :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked) fb_compack_ready[bank] |-> bk_compack_valid[bank])
    else $error("lt_fabric_chk: bank %0d COMP_ACK taken without valid", bank);

    a_snp_pass_held :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked)
        fb_snp_valid[bank] && !bk_snp_ready[bank] |=> fb_snp_valid[bank])
    else $error("lt_fabric_chk: snoop pass to bank %0d dropped before ready", bank);
  end

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) $onehot0(fb_wb_ready))
  else $error("lt_fabric_chk: two writebacks taken in one cycle");

  // Writeback buffer
  a_wb_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) fb_wb_take |-> fb_wb_in_ready)
  else $error("lt_fabric_chk: writeback taken with its buffer full");

  a_wb_fifo_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) fb_wb_out_pop |-> fb_wb_out_valid)
  else $error("lt_fabric_chk: writeback buffer popped while empty");

endmodule

bind lt_fabric lt_fabric_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_WAYS(NUM_WAYS),
    .NUM_BANKS(NUM_BANKS),
    .SETS_PER_BANK(SETS_PER_BANK),
    .MSHRS_PER_BANK(MSHRS_PER_BANK),
    .PA_WIDTH(PA_WIDTH)
) u_fabric_chk (.*);

/* verilator lint_on SYNCASYNCNET */
