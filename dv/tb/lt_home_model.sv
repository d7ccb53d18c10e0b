// Home node and DRAM model

module lt_home_model
  import lt_tb_pkg::*;
(
  input  logic clk,

  input  logic fab_req_valid,
  output logic fab_req_ready,
  input  logic [FREQ_OP_W-1:0] fab_req_opcode,
  input  logic [FTXN_W-1:0] fab_req_txn_id,
  input  addr_t fab_req_addr,

  output logic fab_snp_valid,
  input  logic fab_snp_ready,
  output logic [FSNP_TYPE_W-1:0] fab_snp_type,
  output logic [PART_W-1:0] fab_snp_part,
  output logic [SNP_ID_W-1:0] fab_snp_id,
  output addr_t fab_snp_addr,

  input  logic fab_srsp_valid,
  output logic fab_srsp_ready,
  input  logic fab_srsp_kind,
  input  logic [FSRSP_ID_W-1:0] fab_srsp_id,
  input  logic fab_srsp_state,
  input  logic fab_srsp_data,

  input  logic fab_dn_valid,
  output logic fab_dn_ready,
  input  logic fab_dn_kind,
  input  logic [FSRSP_ID_W-1:0] fab_dn_id,
  input  logic fab_dn_beat,
  input  logic [BEAT_W-1:0] fab_dn_data,
  input  logic [BEAT_WORDS-1:0] fab_dn_poison,

  output logic fab_up_valid,
  input  logic fab_up_ready,
  output logic fab_up_data_valid,
  output logic fab_up_resp,
  output logic [FTXN_W-1:0] fab_up_txn_id,
  output logic fab_up_beat,
  output logic [BEAT_W-1:0] fab_up_data,
  output logic [BEAT_WORDS-1:0] fab_up_poison,
  output logic fab_up_comp_valid,
  output logic [FTXN_W-1:0] fab_up_comp_txn_id,

  input  logic fab_coh_req,
  output logic fab_coh_ack
);

  lt_home_core model;
  int drop_wait;
  bit ack_rising;

  initial begin
    model = new();
    fab_coh_ack = 1'b0;
    fab_req_ready = 1'b0;
    fab_snp_valid = 1'b0;
    fab_srsp_ready = 1'b0;
    fab_dn_ready = 1'b0;
    fab_up_valid = 1'b0;
    fab_up_data_valid = 1'b0;
    fab_up_comp_valid = 1'b0;
  end

  always @(posedge clk) begin
    stream_enter(STREAM_HOME);
    model.connected = fab_coh_req && fab_coh_ack;
    model.fab_req_valid = fab_req_valid;
    model.fab_req_ready = fab_req_ready;
    model.fab_req_opcode = fab_req_opcode;
    model.fab_req_txn_id = fab_req_txn_id;
    model.fab_req_addr = fab_req_addr;
    model.fab_srsp_kind = fab_srsp_kind;
    model.fab_srsp_id = fab_srsp_id;
    model.fab_srsp_state = fab_srsp_state;
    model.fab_srsp_data = fab_srsp_data;
    model.fab_dn_kind = fab_dn_kind;
    model.fab_dn_id = fab_dn_id;
    model.fab_dn_beat = fab_dn_beat;
    model.fab_dn_data = fab_dn_data;
    model.fab_dn_poison = fab_dn_poison;

    // Take transfers from the L2
    if (fab_req_valid && fab_req_ready) begin
      model.take_request();
      progress();
    end
    if (fab_dn_valid && fab_dn_ready) begin
      model.take_down_data();
      progress();
    end
    if (fab_srsp_valid && fab_srsp_ready) begin
      model.take_snoop_response();
      progress();
    end
    if (fab_snp_valid && fab_snp_ready) begin
      model.snoop_taken();
      progress();
    end
    if (fab_up_valid && fab_up_ready) model.up_taken(fab_up_data_valid, fab_up_comp_valid);
    if (fab_srsp_valid === 1'b1 && fab_srsp_ready !== 1'b1) model.srsp_refused();

    // Time the request offered on FREQ against the bound of home-node duty 10
    if (fab_req_valid === 1'b1 && fab_req_ready !== 1'b1 && model.connected) begin
      model.freq_wait++;
      if (model.freq_wait > model.freq_wait_longest) model.freq_wait_longest = model.freq_wait;
      if (model.freq_wait == freq_wait_bound)
        model.duty_error(10, $sformatf("FREQ request of line %h not taken in %0d cycles", fab_req_addr, freq_wait_bound));
    end else begin
      model.freq_wait = 0;
    end

    // Check that nothing moves while the port is not connected
    if (!model.connected && !in_reset) begin
      if (fab_req_valid) fail("fab_req_valid high while the port is not connected");
      if (fab_srsp_valid) fail("fab_srsp_valid high while the port is not connected");
      if (fab_dn_valid) fail("fab_dn_valid high while the port is not connected");
    end

    // Follow the connect handshake
    // A home node slow to drop its transactions keeps offering its FDAT_UP transfer for home_drop_delay cycles
    if (!fab_coh_req && fab_coh_ack) begin
      if (model.ack_delay == 0 && drop_wait < home_drop_delay) begin
        drop_wait++;
      end else if (model.ack_delay == 0) begin
        drop_wait = 0;
        model.disconnect();
        model.ack_delay = 1 + rnd(6);
      end else if (--model.ack_delay == 0) begin
        fab_coh_ack <= 1'b0;
      end
    end else if (fab_coh_req && !fab_coh_ack) begin
      if (model.ack_delay == 0) model.ack_delay = 1 + rnd(8);
      else if (--model.ack_delay == 0) begin
        fab_coh_ack <= 1'b1;
        ack_rising = 1;
      end
    end else begin
      model.ack_delay = 0;
    end

    model.step();

    // Drive the next cycle
    // With snoop_at_connect a queued snoop is offered together with the rising fab_coh_ack, so it can transfer in
    // the first connected cycle. The home node never lowers the ack while fab_coh_req is high.
    fab_req_ready <= !stalled(STALL_FREQ) && model.connected && chance(freq_ready_pct);
    fab_srsp_ready <= !stalled(STALL_SRSP) && chance(srsp_ready_pct);
    fab_dn_ready <= !stalled(STALL_DN) && chance(dn_ready_pct);
    if (model.snoop_q.size() > 0 && (model.connected || (snoop_at_connect && ack_rising))) begin
      fab_snp_valid <= 1'b1;
      fab_snp_type <= model.snoop_q[0].stash ? FSNP_STASH : {1'b0, model.snoop_q[0].snoop_type};
      fab_snp_part <= model.snoop_q[0].stash ? model.snoop_q[0].part[PART_W-1:0] : '0;
      fab_snp_id <= model.snoop_q[0].snoop_id[SNP_ID_W-1:0];
      fab_snp_addr <= model.snoop_q[0].addr;
    end else begin
      fab_snp_valid <= 1'b0;
    end
    if (!fab_up_valid || fab_up_ready || (!model.connected && drop_wait == 0)) begin
      model.choose_up();
      fab_up_valid <= (model.up_fill >= 0) || model.up_has_comp;
      fab_up_data_valid <= (model.up_fill >= 0);
      if (model.up_fill >= 0) begin
        fab_up_resp <= model.fill_q[model.up_fill].resp;
        fab_up_txn_id <= model.fill_q[model.up_fill].txn[FTXN_W-1:0];
        fab_up_beat <= model.fill_q[model.up_fill].next_beat[0];
        fab_up_data <= model.fill_q[model.up_fill].data[256*model.fill_q[model.up_fill].next_beat +: 256];
        fab_up_poison <= model.fill_q[model.up_fill].poison[4*model.fill_q[model.up_fill].next_beat +: 4];
      end
      fab_up_comp_valid <= model.up_has_comp;
      if (model.up_has_comp) fab_up_comp_txn_id <= model.comp_q[0][FTXN_W-1:0];
    end else begin
      home_busy = model.ops.size() + model.fill_q.size() + model.comp_q.size() + model.snoop_q.size();
      if (dump_now) model.dump();
    end
    ack_rising = 0;
    stream_leave();
  end

  final $display("home node: %0d snoops sent, %0d I/O writes, longest FREQ wait %0d cycles", model.snoops_sent,
                 model.io_writes, model.freq_wait_longest);

endmodule
