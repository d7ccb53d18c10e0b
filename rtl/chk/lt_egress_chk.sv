// Egress checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_egress_chk #(
    parameter int NUM_CORES = 4,
    parameter int NUM_WAYS = 16,
    parameter int NUM_BANKS = 4,
    parameter int SETS_PER_BANK = 512,
    parameter int MSHRS_PER_BANK = 12,
    parameter int PA_WIDTH = 44
) (
    clk,
    rst_n,
    bk_rsp_valid,
    bk_rsp_core,
    eg_slot_return,
    bk_ack_valid,
    bk_ack_core,
    bk_ack_txn,
    bk_prb_valid,
    eg_prb_ready,
    bk_prb_cores,
    bk_prb_type,
    bk_prb_issuer,
    bk_prb_addr,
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
    core_prb_addr
);
  /* verilator lint_off UNUSEDPARAM */
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int RSP_W = 1 + TXN_W + 1 + 1 + BEAT_W + BEAT_WORDS + 1 + TXN_W;
  localparam int PRB_W = 1 + PRB_ID_W + LA_W;
  localparam int BANK_PRB_W = NUM_CORES + 1 + PRB_ISSUER_W + LA_W;

  input logic clk;
  input logic rst_n;
  input logic [NUM_BANKS-1:0] bk_rsp_valid;
  input logic [NUM_BANKS*CORE_W-1:0] bk_rsp_core;
  input logic [NUM_BANKS*NUM_CORES-1:0] eg_slot_return;
  input logic [NUM_BANKS-1:0] bk_ack_valid;
  input logic [NUM_BANKS*CORE_W-1:0] bk_ack_core;
  input logic [NUM_BANKS*TXN_W-1:0] bk_ack_txn;
  input logic [NUM_BANKS-1:0] bk_prb_valid;
  input logic [NUM_BANKS-1:0] eg_prb_ready;
  input logic [NUM_BANKS*NUM_CORES-1:0] bk_prb_cores;
  input logic [NUM_BANKS-1:0] bk_prb_type;
  input logic [NUM_BANKS*PRB_ISSUER_W-1:0] bk_prb_issuer;
  input logic [NUM_BANKS*LA_W-1:0] bk_prb_addr;
  input logic [NUM_CORES-1:0] core_rsp_valid;
  input logic [NUM_CORES-1:0] core_rsp_ready;
  input logic [NUM_CORES-1:0] core_rsp_data_valid;
  input logic [NUM_CORES*TXN_W-1:0] core_rsp_txn_id;
  input logic [NUM_CORES-1:0] core_rsp_grant;
  input logic [NUM_CORES-1:0] core_rsp_beat;
  input logic [NUM_CORES*BEAT_W-1:0] core_rsp_data;
  input logic [NUM_CORES*BEAT_WORDS-1:0] core_rsp_poison;
  input logic [NUM_CORES-1:0] core_rsp_ack_valid;
  input logic [NUM_CORES*TXN_W-1:0] core_rsp_ack_txn_id;
  input logic [NUM_CORES-1:0] core_prb_valid;
  input logic [NUM_CORES-1:0] core_prb_ready;
  input logic [NUM_CORES-1:0] core_prb_type;
  input logic [NUM_CORES*PRB_ID_W-1:0] core_prb_id;
  input logic [NUM_CORES*LA_W-1:0] core_prb_addr;

  // Check from the second edge on, since the design holds no known value before its first edge
  logic clocked;
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    logic rsp_sent;
    logic [RSP_W-1:0] rsp_payload;
    logic [PRB_W-1:0] prb_payload;
    assign rsp_sent = core_rsp_valid[core] && core_rsp_ready[core];
    assign rsp_payload = {
      core_rsp_data_valid[core],
      core_rsp_txn_id[core*TXN_W+:TXN_W],
      core_rsp_grant[core],
      core_rsp_beat[core],
      core_rsp_data[core*BEAT_W+:BEAT_W],
      core_rsp_poison[core*BEAT_WORDS+:BEAT_WORDS],
      core_rsp_ack_valid[core],
      core_rsp_ack_txn_id[core*TXN_W+:TXN_W]
    };
    assign prb_payload = {
      core_prb_type[core], core_prb_id[core*PRB_ID_W+:PRB_ID_W], core_prb_addr[core*LA_W+:LA_W]
    };

    // RSP and PRB hold valid and payload until taken
    // Keep the previous cycle in flops, because Verilator flagged held payloads as changed with $stable
    logic rsp_held_wait;
    logic [$bits(rsp_payload)-1:0] rsp_held_prev;
    always_ff @(posedge clk) begin
      rsp_held_wait <= core_rsp_valid[core] && !core_rsp_ready[core];
      rsp_held_prev <= rsp_payload;
    end

    a_rsp_held :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked) rsp_held_wait |-> core_rsp_valid[core] && (rsp_payload) == rsp_held_prev)
    else $error("lt_egress_chk: core %0d RSP not held before ready", core);

    a_rsp_fields :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked)
        core_rsp_valid[core] |-> core_rsp_data_valid[core] || core_rsp_ack_valid[core])
    else $error("lt_egress_chk: core %0d RSP valid with neither field", core);

    // Keep the previous cycle in flops, because Verilator flagged held payloads as changed with $stable
    logic prb_held_wait;
    logic [$bits(prb_payload)-1:0] prb_held_prev;
    always_ff @(posedge clk) begin
      prb_held_wait <= core_prb_valid[core] && !core_prb_ready[core];
      prb_held_prev <= prb_payload;
    end

    a_prb_held :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked) prb_held_wait |-> core_prb_valid[core] && (prb_payload) == prb_held_prev)
    else $error("lt_egress_chk: core %0d PRB not held before ready", core);

    // Two beats of one response back to back
    logic beat_open;
    logic [TXN_W-1:0] beat_txn;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_open <= 1'b0;
        beat_txn  <= '0;
      end else if (rsp_sent && core_rsp_data_valid[core]) begin
        beat_open <= !core_rsp_beat[core];
        beat_txn  <= core_rsp_txn_id[core*TXN_W+:TXN_W];
      end
    end

    a_beat_order :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked)
        rsp_sent && core_rsp_data_valid[core]
        |-> core_rsp_beat[core] == beat_open
        && (!beat_open || core_rsp_txn_id[core*TXN_W+:TXN_W] == beat_txn))
    else $error("lt_egress_chk: core %0d response beats out of order", core);

    // Acks owed: one per transaction ID, and never twice
    logic [NUM_TXN-1:0] acks_owed;
    logic [NUM_TXN-1:0] acks_set;
    always_comb begin
      acks_set = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bk_ack_valid[bank] && bk_ack_core[bank*CORE_W+:CORE_W] == CORE_W'(core))
          acks_set[bk_ack_txn[bank*TXN_W+:TXN_W]] = 1'b1;
      end
    end

    logic [NUM_TXN-1:0] acks_sent;
    always_comb begin
      acks_sent = '0;
      if (rsp_sent && core_rsp_ack_valid[core])
        acks_sent[core_rsp_ack_txn_id[core*TXN_W+:TXN_W]] = 1'b1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) acks_owed <= '0;
      else acks_owed <= (acks_owed & ~acks_sent) | acks_set;
    end

    a_ack_twice :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked) (acks_owed & acks_set) == '0)
    else $error("lt_egress_chk: core %0d given a second ack for one transaction ID", core);

    // Response slots per bank and core, as the bank counts them
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_slot
      int   used;
      logic written;
      assign written = bk_rsp_valid[bank] && bk_rsp_core[bank*CORE_W+:CORE_W] == CORE_W'(core);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) used <= 0;
        else used <= used + int'(written) - int'(eg_slot_return[bank*NUM_CORES+core]);
      end

      a_slot_overflow :
      assert property (@(posedge clk) disable iff (!rst_n || !clocked) used + int'(written) <= RSP_LINES)
      else $error("lt_egress_chk: bank %0d overfilled the response queue of core %0d", bank, core);

      a_slot_underflow :
      assert property (@(posedge clk) disable iff (!rst_n || !clocked) !eg_slot_return[bank*NUM_CORES+core] || used > 0)
      else
        $error("lt_egress_chk: slot of core %0d returned to bank %0d with none used", core, bank);
    end
  end

  // Banks hold their probes until taken
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic [BANK_PRB_W-1:0] bank_prb;
    assign bank_prb = {
      bk_prb_cores[bank*NUM_CORES+:NUM_CORES],
      bk_prb_type[bank],
      bk_prb_issuer[bank*PRB_ISSUER_W+:PRB_ISSUER_W],
      bk_prb_addr[bank*LA_W+:LA_W]
    };

    // Keep the previous cycle in flops, because Verilator flagged held payloads as changed with $stable
    logic bank_prb_held_wait;
    logic [$bits(bank_prb)-1:0] bank_prb_held_prev;
    always_ff @(posedge clk) begin
      bank_prb_held_wait <= bk_prb_valid[bank] && !eg_prb_ready[bank];
      bank_prb_held_prev <= bank_prb;
    end

    a_bank_prb_held :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked) bank_prb_held_wait |-> bk_prb_valid[bank] && (bank_prb) == bank_prb_held_prev)
    else $error("lt_egress_chk: bank %0d probe not held before ready", bank);

    a_bank_prb_cores :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked)
        bk_prb_valid[bank] |-> bk_prb_cores[bank*NUM_CORES+:NUM_CORES] != '0)
    else $error("lt_egress_chk: bank %0d probe without a target core", bank);
  end

endmodule

bind lt_egress lt_egress_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_WAYS(NUM_WAYS),
    .NUM_BANKS(NUM_BANKS),
    .SETS_PER_BANK(SETS_PER_BANK),
    .MSHRS_PER_BANK(MSHRS_PER_BANK),
    .PA_WIDTH(PA_WIDTH)
) u_egress_chk (.*);

/* verilator lint_on SYNCASYNCNET */
