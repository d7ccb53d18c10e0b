// Core L1 model

module lt_l1_model
  import lt_tb_pkg::*;
#(
  parameter int CORE = 0
) (
  input  logic clk,
  input  logic rst_n,

  output logic req_valid,
  input  logic req_ready,
  output logic [REQ_OP_W-1:0] req_opcode,
  output logic [TXN_W-1:0] req_txn_id,
  output addr_t req_addr,
  output logic req_beat,
  output logic [BEAT_W-1:0] req_data,
  output logic [BEAT_BYTES-1:0] req_byte_mask,
  output logic [BEAT_WORDS-1:0] req_poison,

  input  logic rsp_valid,
  output logic rsp_ready,
  input  logic rsp_data_valid,
  input  logic [TXN_W-1:0] rsp_txn_id,
  input  logic rsp_grant,
  input  logic rsp_beat,
  input  logic [BEAT_W-1:0] rsp_data,
  input  logic [BEAT_WORDS-1:0] rsp_poison,
  input  logic rsp_ack_valid,
  input  logic [TXN_W-1:0] rsp_ack_txn_id,

  input  logic prb_valid,
  output logic prb_ready,
  input  logic prb_type,
  input  logic [PRB_ID_W-1:0] prb_id,
  input  addr_t prb_addr,

  output logic pack_valid,
  input  logic pack_ready,
  output logic [PRB_ID_W-1:0] pack_id,
  output logic [STATE_W-1:0] pack_state,
  output logic pack_beat,
  output logic [BEAT_W-1:0] pack_data,
  output logic [BEAT_WORDS-1:0] pack_poison
);

  lt_l1_core model;

  always @(posedge clk or negedge rst_n) begin
    stream_enter(STREAM_CORE + CORE);
    if (model == null) model = new(CORE);
    if (!rst_n) begin
      model.reset_model();
      req_valid <= 1'b0;
      rsp_ready <= 1'b0;
      prb_ready <= 1'b0;
      pack_valid <= 1'b0;
      l1_busy[CORE] = cmd_q[CORE].size();
    end else begin
      // Take transfers in handshake order, RSP before PRB
      model.rsp_txn_id = rsp_txn_id;
      model.rsp_grant = rsp_grant;
      model.rsp_beat = rsp_beat;
      model.rsp_data = rsp_data;
      model.rsp_poison = rsp_poison;
      model.rsp_ack_txn_id = rsp_ack_txn_id;
      model.prb_type = prb_type;
      model.prb_id = prb_id;
      model.prb_addr = prb_addr;
      if (req_valid && req_ready) model.req_taken();
      if (rsp_valid && rsp_ready) model.rsp_taken(rsp_data_valid, rsp_ack_valid);
      if (prb_valid && prb_ready) model.probe_taken();
      if (pack_valid && pack_ready) model.pack_taken();
      model.cpu_step();
      if (pack_split[CORE] && !(pack_valid && !pack_ready)) begin
        if (!model.split_pack()) fail($sformatf("core %0d: no ack queued behind an M ack to move", CORE));
        pack_split[CORE] = 0;
      end

      // Drive the next cycle
      if (model.req_q.size() > 0 && !(req_hold[CORE] && !(req_valid && !req_ready)
                                      && !(model.req_q[0].opcode == OP_WRITE_BACK && model.req_q[0].beat))) begin
        req_valid <= 1'b1;
        req_opcode <= model.req_q[0].opcode;
        req_txn_id <= model.req_q[0].txn;
        req_addr <= model.req_q[0].addr;
        req_beat <= model.req_q[0].beat;
        req_data <= model.req_q[0].data;
        req_byte_mask <= model.req_q[0].mask;
        req_poison <= model.req_q[0].poison;
      end else begin
        req_valid <= 1'b0;
      end
      if (model.pack_q.size() > 0 && !(pack_hold[CORE] && !(pack_valid && !pack_ready))
          && (model.pack_q[0].due <= cycle || (pack_valid && !pack_ready))) begin
        pack_valid <= 1'b1;
        pack_id <= model.pack_q[0].id;
        pack_state <= model.pack_q[0].state;
        pack_beat <= model.pack_q[0].beat;
        pack_data <= model.pack_q[0].data;
        pack_poison <= model.pack_q[0].poison;
      end else begin
        pack_valid <= 1'b0;
      end
      rsp_ready <= !stalled(STALL_RSP + CORE) && !rsp_hold[CORE] && chance(rsp_ready_pct);
      prb_ready <= !stalled(STALL_PRB + CORE) && chance(prb_core_pct[CORE] >= 0 ? prb_core_pct[CORE] : prb_ready_pct);
    end
    stream_leave();
  end

endmodule
