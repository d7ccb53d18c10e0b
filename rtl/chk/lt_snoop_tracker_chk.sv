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
    fb_connected,
    fab_snp_valid,
    fab_snp_ready,
    fab_snp_type,
    fab_snp_id,
    fab_snp_addr,
    fab_snp_part,
    csr_stash_enable,
    fb_alloc,
    fb_stash_q,
    fb_part_q,
    fb_addr_q,
    fb_st_rsp_valid,
    fb_st_rsp_state,
    fb_st_rsp_data,
    fb_st_rsp_stash,
    fb_st_rsp_entry,
    fb_st_stash_sent,
    fb_st_stash_sent_entry,
    fb_ifill_valid,
    fb_ifill_part,
    fb_ifill_addr,
    fb_stash_drop_valid,
    fb_stash_drop_part,
    fb_stash_bad_part,
    fb_stash_bad_id,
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
  `include "lt_hash.vh"
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int PHASE_W = 3;
  localparam logic [PHASE_W-1:0] PH_WAIT_RESULT = 3'd1;
  localparam logic [PHASE_W-1:0] PH_ANSWER = 3'd4;

  input logic clk;
  input logic rst_n;
  input logic fb_connected;
  input logic fab_snp_valid;
  input logic fab_snp_ready;
  input logic [FSNP_TYPE_W-1:0] fab_snp_type;
  input logic [SNP_ID_W-1:0] fab_snp_id;
  input logic [LA_W-1:0] fab_snp_addr;
  input logic [PART_W-1:0] fab_snp_part;
  input logic [NUM_CORES-1:0] csr_stash_enable;
  input logic [SNP_ENTRIES-1:0] fb_alloc;
  input logic [SNP_ENTRIES-1:0] fb_stash_q;
  input logic [SNP_ENTRIES*PART_W-1:0] fb_part_q;
  input logic [SNP_ENTRIES*LA_W-1:0] fb_addr_q;
  input logic fb_st_rsp_valid;
  input logic fb_st_rsp_state;
  input logic fb_st_rsp_data;
  input logic fb_st_rsp_stash;
  input logic [SNP_ENTRY_W-1:0] fb_st_rsp_entry;
  input logic fb_st_stash_sent;
  input logic [SNP_ENTRY_W-1:0] fb_st_stash_sent_entry;
  input logic [NUM_BANKS-1:0] fb_ifill_valid;
  input logic [PART_W-1:0] fb_ifill_part;
  input logic [LA_W-1:0] fb_ifill_addr;
  input logic fb_stash_drop_valid;
  input logic [PART_W-1:0] fb_stash_drop_part;
  input logic fb_stash_bad_part;
  input logic [SNP_ID_W-1:0] fb_stash_bad_id;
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

    // A stash never starts a bank lookup
    a_stash_no_lookup :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked)
        fb_snp_valid[bank] |-> !fb_stash_q[pass_entry])
    else $error("lt_snoop_tracker_chk: stash in entry %0d sent to bank %0d", pass_entry, bank);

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

  // Stashes
  logic stash_taken;
  logic stash_bad;
  assign stash_taken = fab_snp_valid && fab_snp_ready && fab_snp_type == FSNP_STASH;
  assign stash_bad   = int'(fab_snp_part) >= NUM_CORES;

  // A stash entry only waits for its answer to transfer
  for (genvar slot = 0; slot < SNP_ENTRIES; slot++) begin : g_stash_entry
    a_stash_answer_phase :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked)
        fb_valid_q[slot] && fb_stash_q[slot] |-> fb_phase_q[slot*PHASE_W+:PHASE_W] == PH_ANSWER
        && !fb_dn_pending_q[slot])
    else $error("lt_snoop_tracker_chk: stash entry %0d left the answer phase", slot);

    a_stash_taken_entry :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked)
        stash_taken && fb_alloc[slot] |=> fb_valid_q[slot] && fb_stash_q[slot] && fb_rsp_pending_q[slot]
        && fb_part_q[slot*PART_W+:PART_W] == $past(
        fab_snp_part
    ) && fb_addr_q[slot*LA_W+:LA_W] == $past(
        fab_snp_addr
    ))
    else $error("lt_snoop_tracker_chk: stash not held in entry %0d", slot);
  end

  // A stash is answered I with no data
  a_stash_answer_i :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      fb_st_rsp_valid && fb_st_rsp_stash |-> !fb_st_rsp_state && !fb_st_rsp_data)
  else $error("lt_snoop_tracker_chk: stash answered with state or data");

  // The transfer of a stash's answer frees its entry
  a_stash_sent_open :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      fb_st_stash_sent |-> fb_valid_q[fb_st_stash_sent_entry] && fb_stash_q[fb_st_stash_sent_entry]
      && !fb_rsp_pending_q[fb_st_stash_sent_entry])
  else
    $error(
        "lt_snoop_tracker_chk: stash answer sent for entry %0d that owes none",
        fb_st_stash_sent_entry
    );

  a_stash_sent_frees :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      fb_st_stash_sent |=> !fb_valid_q[$past(
      fb_st_stash_sent_entry
  )])
  else $error("lt_snoop_tracker_chk: stash entry kept after its answer");

  // Each stash ends in one fill push, one drop report or one protocol error
  logic sent_prev;
  logic sent_good_prev;
  logic sent_enabled_prev;
  logic [PART_W-1:0] sent_part_prev;
  logic [LA_W-1:0] sent_addr_prev;
  logic bad_prev;
  logic [SNP_ID_W-1:0] bad_id_prev;
  always_ff @(posedge clk) begin
    sent_prev <= fb_st_stash_sent;
    sent_part_prev <= fb_part_q[fb_st_stash_sent_entry*PART_W+:PART_W];
    sent_addr_prev <= fb_addr_q[fb_st_stash_sent_entry*LA_W+:LA_W];
    sent_good_prev <= int'(fb_part_q[fb_st_stash_sent_entry*PART_W+:PART_W]) < NUM_CORES;
    sent_enabled_prev <= csr_stash_enable[fb_part_q[fb_st_stash_sent_entry*PART_W+:PART_W]];
    bad_prev <= stash_taken && stash_bad;
    bad_id_prev <= fab_snp_id;
  end

  a_stash_push :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      sent_prev && sent_good_prev && sent_enabled_prev |-> $onehot(
      fb_ifill_valid
  ) && !fb_stash_drop_valid && fb_ifill_part == sent_part_prev && fb_ifill_addr == sent_addr_prev &&
      fb_ifill_valid[lt_bank_of(
      fb_ifill_addr
  )])
  else $error("lt_snoop_tracker_chk: enabled stash not pushed to its line's bank");

  a_stash_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      sent_prev && sent_good_prev && !sent_enabled_prev |-> fb_ifill_valid == '0 && fb_stash_drop_valid
      && fb_stash_drop_part == sent_part_prev)
  else $error("lt_snoop_tracker_chk: disabled stash not reported as dropped");

  a_stash_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      !(sent_prev && sent_good_prev) |-> fb_ifill_valid == '0 && !fb_stash_drop_valid)
  else $error("lt_snoop_tracker_chk: fill push or drop report without a stash answer");

  a_stash_bad_part :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      fb_stash_bad_part == bad_prev && (!bad_prev || fb_stash_bad_id == bad_id_prev))
  else $error("lt_snoop_tracker_chk: stash partition error not reported once with its snoop ID");

  // Stash cases
  c_stash_taken :
  cover property (@(posedge clk) disable iff (!rst_n || !clocked) stash_taken);

  c_stash_pushed :
  cover property (@(posedge clk) disable iff (!rst_n || !clocked) fb_ifill_valid != '0);

  c_stash_dropped :
  cover property (@(posedge clk) disable iff (!rst_n || !clocked) fb_stash_drop_valid);

  c_stash_bad_part :
  cover property (@(posedge clk) disable iff (!rst_n || !clocked) fb_stash_bad_part);

  logic connected_prev;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) connected_prev <= 1'b0;
    else connected_prev <= fb_connected;
  end

  c_stash_first_connected :
  cover property (@(posedge clk) disable iff (!rst_n || !clocked) stash_taken && !connected_prev);

  c_stash_beside_snoops :
  cover property (@(posedge clk) disable iff (!rst_n || !clocked)
      stash_taken && (fb_valid_q | fb_alloc) == '1 && (fb_valid_q & fb_stash_q) == '0);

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
