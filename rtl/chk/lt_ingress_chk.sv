// Ingress checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_ingress_chk #(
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
    core_req_valid,
    core_req_ready,
    core_req_opcode,
    core_req_txn_id,
    core_req_addr,
    core_req_beat,
    core_req_data,
    core_req_byte_mask,
    core_req_poison,
    core_pack_valid,
    core_pack_ready,
    core_pack_id,
    core_pack_state,
    core_pack_beat,
    ig_req_valid,
    ig_req_core,
    bk_credit_return,
    ig_pack_valid
);
  /* verilator lint_off UNUSEDPARAM */
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int RETURN_W = 2;
  localparam int REQ_W = REQ_OP_W + TXN_W + LA_W + 1 + BEAT_W + BEAT_BYTES + BEAT_WORDS;
  localparam int PACK_W = PRB_ID_W + STATE_W + 1;

  input logic clk;
  input logic rst_n;
  input logic bk_init_done;
  input logic [NUM_CORES-1:0] core_req_valid;
  input logic [NUM_CORES-1:0] core_req_ready;
  input logic [NUM_CORES*REQ_OP_W-1:0] core_req_opcode;
  input logic [NUM_CORES*TXN_W-1:0] core_req_txn_id;
  input logic [NUM_CORES*LA_W-1:0] core_req_addr;
  input logic [NUM_CORES-1:0] core_req_beat;
  input logic [NUM_CORES*BEAT_W-1:0] core_req_data;
  input logic [NUM_CORES*BEAT_BYTES-1:0] core_req_byte_mask;
  input logic [NUM_CORES*BEAT_WORDS-1:0] core_req_poison;
  input logic [NUM_CORES-1:0] core_pack_valid;
  input logic [NUM_CORES-1:0] core_pack_ready;
  input logic [NUM_CORES*PRB_ID_W-1:0] core_pack_id;
  input logic [NUM_CORES*STATE_W-1:0] core_pack_state;
  input logic [NUM_CORES-1:0] core_pack_beat;
  input logic [NUM_BANKS-1:0] ig_req_valid;
  input logic [NUM_BANKS*CORE_W-1:0] ig_req_core;
  input logic [NUM_BANKS*NUM_CORES*RETURN_W-1:0] bk_credit_return;
  input logic [NUM_BANKS*NUM_CORES-1:0] ig_pack_valid;

  // Check from the second edge on, since the design holds no known value before its first edge
  logic clocked;
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    logic [REQ_W-1:0] req_payload;
    assign req_payload = {
      core_req_opcode[core*REQ_OP_W+:REQ_OP_W],
      core_req_txn_id[core*TXN_W+:TXN_W],
      core_req_addr[core*LA_W+:LA_W],
      core_req_beat[core],
      core_req_data[core*BEAT_W+:BEAT_W],
      core_req_byte_mask[core*BEAT_BYTES+:BEAT_BYTES],
      core_req_poison[core*BEAT_WORDS+:BEAT_WORDS]
    };

    // Ports stay closed in reset and the init sweep
    a_req_closed :
    assert property (@(posedge clk) clocked && (!rst_n || !bk_init_done) |-> !core_req_ready[core])
    else $error("lt_ingress_chk: core %0d REQ ready before the sweep ended", core);

    a_pack_closed :
    assert property (@(posedge clk) clocked && (!rst_n || !bk_init_done) |-> !core_pack_ready[core])
    else $error("lt_ingress_chk: core %0d PACK ready before the sweep ended", core);

    a_pack_open :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked) bk_init_done |-> core_pack_ready[core])
    else $error("lt_ingress_chk: core %0d PACK not ready after the sweep", core);

    // The L1 holds its request until it is taken
    // Keep the previous cycle in flops, because Verilator flagged held payloads as changed with $stable
    logic req_wait;
    logic [REQ_W-1:0] req_prev;
    always_ff @(posedge clk) begin
      req_wait <= core_req_valid[core] && !core_req_ready[core];
      req_prev <= req_payload;
    end

    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked) req_wait |-> core_req_valid[core])
    else $error("lt_ingress_chk: core %0d dropped REQ valid before ready", core);

    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked) req_wait |-> req_payload == req_prev)
    else $error("lt_ingress_chk: core %0d changed REQ payload before ready", core);

    // A WRITE_BACK beat 0 is followed by its beat 1 on the next transfer
    logic wb_open;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) wb_open <= 1'b0;
      else if (core_req_valid[core] && core_req_ready[core])
        wb_open <= (core_req_opcode[core*REQ_OP_W+:REQ_OP_W] == OP_WRITE_BACK) && !core_req_beat[core];
    end

    a_wb_second_beat :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked)
        wb_open && core_req_valid[core] && core_req_ready[core]
        |-> (core_req_opcode[core*REQ_OP_W+:REQ_OP_W] == OP_WRITE_BACK) && core_req_beat[core])
    else $error("lt_ingress_chk: core %0d WRITE_BACK beat 1 missing", core);

    // Probe acks are held until taken as well
    logic [PACK_W-1:0] pack_payload;
    assign pack_payload = {
      core_pack_id[core*PRB_ID_W+:PRB_ID_W],
      core_pack_state[core*STATE_W+:STATE_W],
      core_pack_beat[core]
    };

    // Keep the previous cycle in flops, because Verilator flagged held payloads as changed with $stable
    logic pack_stable_wait;
    logic [$bits(pack_payload)-1:0] pack_stable_prev;
    always_ff @(posedge clk) begin
      pack_stable_wait <= core_pack_valid[core] && !core_pack_ready[core];
      pack_stable_prev <= pack_payload;
    end

    a_pack_stable :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked) pack_stable_wait |-> core_pack_valid[core] && (pack_payload) == pack_stable_prev)
    else $error("lt_ingress_chk: core %0d PACK not held before ready", core);

    // One bank at most gets this core's ack
    logic [NUM_BANKS-1:0] pack_banks;
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_pack_bank
      assign pack_banks[bank] = ig_pack_valid[bank*NUM_CORES+core];
    end

    a_pack_one_bank :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked) $onehot0(pack_banks))
    else $error("lt_ingress_chk: core %0d ack sent to several banks", core);

    // Shadow credits: a bank request is only sent against a free request-buffer slot
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_credit
      int credits;
      logic sent;
      logic [RETURN_W-1:0] returned;
      assign sent = ig_req_valid[bank] && (ig_req_core[bank*CORE_W+:CORE_W] == CORE_W'(core));
      assign returned = bk_credit_return[(bank*NUM_CORES+core)*RETURN_W+:RETURN_W];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) credits <= RB_SLOTS;
        else credits <= credits - int'(sent) + int'(returned);
      end

      a_credit_low :
      assert property (@(posedge clk) disable iff (!rst_n || !clocked) credits - int'(sent) + int'(returned) >= 0)
      else $error("lt_ingress_chk: core %0d sent to bank %0d without a credit", core, bank);

      a_credit_high :
      assert property (@(posedge clk) disable iff (!rst_n || !clocked) credits - int'(sent) + int'(returned) <= RB_SLOTS)
      else
        $error("lt_ingress_chk: bank %0d returned more slots of core %0d than it had", bank, core);
    end
  end

  // Nothing goes to a bank in reset or the sweep
  a_no_bank_req_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) !bk_init_done |-> ig_req_valid == '0)
  else $error("lt_ingress_chk: bank request before the sweep ended");

endmodule

bind lt_ingress lt_ingress_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_WAYS(NUM_WAYS),
    .NUM_BANKS(NUM_BANKS),
    .SETS_PER_BANK(SETS_PER_BANK),
    .MSHRS_PER_BANK(MSHRS_PER_BANK),
    .PA_WIDTH(PA_WIDTH)
) u_ingress_chk (.*);

/* verilator lint_on SYNCASYNCNET */
