// Snoop tracker checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_snoop_tracker_chk #(
    parameter int NUM_CORES = 4,
    parameter int NUM_WAYS = 16,
    parameter int NUM_BANKS = 4,
    parameter int SETS_PER_BANK = 512,
    parameter int MSHRS_PER_BANK = 12,
    parameter int PA_WIDTH = 44
) (
    clk,
    rst_n,
    fab_snp_ready,
    fb_valid_q,
    fb_phase_q,
    fb_bank_q,
    fb_rsp_pending_q,
    fb_dn_pending_q,
    fb_dn_busy_q,
    fb_dn_entry_q,
    fb_snp_valid,
    fb_snp_entry,
    bk_snp_result_valid,
    bk_snp_result_entry,
    bk_snp_rdata_valid,
    bk_snp_rdata_entry,
    bk_snp_pack_valid,
    bk_snp_pack_entry
);
  /* verilator lint_off UNUSEDPARAM */
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int PHASE_W = 3;
  localparam logic [PHASE_W-1:0] PH_WAIT_RESULT = 3'd1;

  input logic clk;
  input logic rst_n;
  input logic fab_snp_ready;
  input logic [SNP_ENTRIES-1:0] fb_valid_q;
  input logic [SNP_ENTRIES*PHASE_W-1:0] fb_phase_q;
  input logic [SNP_ENTRIES*BANK_W-1:0] fb_bank_q;
  input logic [SNP_ENTRIES-1:0] fb_rsp_pending_q;
  input logic [SNP_ENTRIES-1:0] fb_dn_pending_q;
  input logic fb_dn_busy_q;
  input logic [SNP_ENTRY_W-1:0] fb_dn_entry_q;
  input logic [NUM_BANKS-1:0] fb_snp_valid;
  input logic [NUM_BANKS*SNP_ENTRY_W-1:0] fb_snp_entry;
  input logic [NUM_BANKS-1:0] bk_snp_result_valid;
  input logic [NUM_BANKS*SNP_ENTRY_W-1:0] bk_snp_result_entry;
  input logic [NUM_BANKS-1:0] bk_snp_rdata_valid;
  input logic [NUM_BANKS*SNP_ENTRY_W-1:0] bk_snp_rdata_entry;
  input logic [NUM_BANKS*NUM_CORES-1:0] bk_snp_pack_valid;
  input logic [NUM_BANKS*NUM_CORES*SNP_ENTRY_W-1:0] bk_snp_pack_entry;

  // Check from the second edge on, since the design holds no known value before its first edge
  logic clocked;
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // FSNP is ready only with a free entry
  a_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) fab_snp_ready |-> fb_valid_q != '1)
  else $error("lt_snoop_tracker_chk: FSNP ready with every entry in use");

  // Every entry holds its own bank's state
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic [SNP_ENTRY_W-1:0] pass_entry;
    logic [SNP_ENTRY_W-1:0] result_entry;
    logic [SNP_ENTRY_W-1:0] rdata_entry;
    assign pass_entry   = fb_snp_entry[bank*SNP_ENTRY_W+:SNP_ENTRY_W];
    assign result_entry = bk_snp_result_entry[bank*SNP_ENTRY_W+:SNP_ENTRY_W];
    assign rdata_entry  = bk_snp_rdata_entry[bank*SNP_ENTRY_W+:SNP_ENTRY_W];

    // A pass goes to the bank of its line and is held until taken
    a_pass_bank :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked)
        fb_snp_valid[bank] |-> fb_valid_q[pass_entry]
        && fb_bank_q[pass_entry*BANK_W+:BANK_W] == BANK_W'(bank))
    else $error("lt_snoop_tracker_chk: pass to bank %0d for a free entry or another bank", bank);

    // The bank answers only entries that wait for an answer
    a_result_waiting :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked)
        bk_snp_result_valid[bank] |-> fb_valid_q[result_entry]
        && fb_phase_q[result_entry*PHASE_W+:PHASE_W] == PH_WAIT_RESULT
        && fb_bank_q[result_entry*BANK_W+:BANK_W] == BANK_W'(bank))
    else
      $error(
          "lt_snoop_tracker_chk: bank %0d answered entry %0d that waits for no answer",
          bank,
          result_entry
      );

    a_rdata_open :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked)
        bk_snp_rdata_valid[bank] |-> fb_valid_q[rdata_entry]
        && (fb_dn_pending_q[rdata_entry] || fb_phase_q[rdata_entry*PHASE_W+:PHASE_W] == PH_WAIT_RESULT))
    else
      $error(
          "lt_snoop_tracker_chk: bank %0d sent snoop data to entry %0d that expects none",
          bank,
          rdata_entry
      );

    for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
      logic [SNP_ENTRY_W-1:0] pack_entry;
      assign pack_entry = bk_snp_pack_entry[(bank*NUM_CORES+core)*SNP_ENTRY_W+:SNP_ENTRY_W];

      a_pack_open :
      assert property (@(posedge clk) disable iff (!rst_n || !clocked)
          bk_snp_pack_valid[bank*NUM_CORES+core] |-> fb_valid_q[pack_entry])
      else $error("lt_snoop_tracker_chk: probe data from core %0d for a free entry", core);
    end
  end

  // Snoop data is sent only for an entry that owes it
  a_dn_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) fb_dn_busy_q |-> fb_dn_pending_q[fb_dn_entry_q])
  else $error("lt_snoop_tracker_chk: snoop data sent for an entry that owes none");

  // An entry is released only after its response and data have left
  logic [SNP_ENTRIES-1:0] valid_prev;
  logic [SNP_ENTRIES-1:0] owed_prev;
  always_ff @(posedge clk) begin
    valid_prev <= fb_valid_q;
    owed_prev  <= fb_rsp_pending_q | fb_dn_pending_q;
  end

  a_release_clean :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) (valid_prev & ~fb_valid_q & owed_prev) == '0)
  else $error("lt_snoop_tracker_chk: entry released with a response or data owed");

endmodule

bind lt_snoop_tracker lt_snoop_tracker_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_WAYS(NUM_WAYS),
    .NUM_BANKS(NUM_BANKS),
    .SETS_PER_BANK(SETS_PER_BANK),
    .MSHRS_PER_BANK(MSHRS_PER_BANK),
    .PA_WIDTH(PA_WIDTH)
) u_snoop_tracker_chk (.*);

/* verilator lint_on SYNCASYNCNET */
