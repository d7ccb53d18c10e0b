// Top-level port checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_l2_chk #(
    parameter int NUM_CORES = 4,
    parameter int NUM_WAYS = 16,
    parameter int NUM_BANKS = 4,
    parameter int SETS_PER_BANK = 512,
    parameter int MSHRS_PER_BANK = 12,
    parameter int PA_WIDTH = 44
) (
    clk,
    rst_n,
    l2_rst_n,
    l2_init_done,
    core_req_ready,
    core_pack_ready,
    core_rsp_valid,
    core_prb_valid,
    fab_req_valid,
    fab_snp_ready,
    fab_srsp_valid,
    fab_dn_valid,
    fab_up_ready,
    fab_coh_req,
    apb_pready,
    irq_err,
    bk_prot_err,
    umon_err_valid,
    umon_err_class,
    umon_err_bank,
    umon_err_way,
    umon_err_word,
    bk_ifill_evt_valid,
    bk_ifill_evt_part
);
  /* verilator lint_off UNUSEDPARAM */
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic l2_rst_n;
  input logic l2_init_done;
  input logic [NUM_CORES-1:0] core_req_ready;
  input logic [NUM_CORES-1:0] core_pack_ready;
  input logic [NUM_CORES-1:0] core_rsp_valid;
  input logic [NUM_CORES-1:0] core_prb_valid;
  input logic fab_req_valid;
  input logic fab_snp_ready;
  input logic fab_srsp_valid;
  input logic fab_dn_valid;
  input logic fab_up_ready;
  input logic fab_coh_req;
  input logic apb_pready;
  input logic irq_err;
  input logic [NUM_BANKS*PROT_ERR_W-1:0] bk_prot_err;
  input logic umon_err_valid;
  input logic [ERR_CLASS_W-1:0] umon_err_class;
  input logic [BANK_W-1:0] umon_err_bank;
  input logic [WAY_W-1:0] umon_err_way;
  input logic [2:0] umon_err_word;
  input logic [NUM_BANKS-1:0] bk_ifill_evt_valid;
  input logic [NUM_BANKS*PART_W-1:0] bk_ifill_evt_part;

  // Check from the second edge on, since the design holds no known value before its first edge
  logic clocked;
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  logic closed;
  assign closed = !rst_n || !l2_rst_n || !l2_init_done;

  // Every ready and valid output is low in reset and the init sweep
  a_ready_low :
  assert property (@(posedge clk)
      clocked && closed |-> core_req_ready == '0 && core_pack_ready == '0 && !fab_snp_ready && !fab_up_ready && !apb_pready)
  else $error("lt_l2_chk: ready output high in reset or the init sweep");

  a_valid_low :
  assert property (@(posedge clk)
      clocked && closed |-> core_rsp_valid == '0 && core_prb_valid == '0 && !fab_req_valid && !fab_srsp_valid && !fab_dn_valid
      && !fab_coh_req)
  else $error("lt_l2_chk: valid output or FCOH request high in reset or the init sweep");

  a_irq_reset :
  assert property (@(posedge clk) clocked && !l2_rst_n |-> !irq_err)
  else $error("lt_l2_chk: irq_err high in reset");

  // The sweep ends within the specified bound after reset
  int sweep_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sweep_cycles <= 0;
    else if (!l2_init_done) sweep_cycles <= sweep_cycles + 1;
  end

  a_sweep_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) sweep_cycles <= SETS_PER_BANK + 32)
  else $error("lt_l2_chk: init sweep longer than SETS_PER_BANK + 32 cycles");

  // Expect no protocol error report from a bank
  // The fabric unit and the ingress match every fill beat, COMP and probe ack against their own
  // open lists and drop a stray one before it reaches a bank, so a bank report here means that a
  // cluster unit and a bank disagree about an open transaction.
  a_bank_prot_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) bk_prot_err == '0)
  else $error("lt_l2_chk: bank protocol report %h passed the cluster units", $sampled(bk_prot_err));

  // A shadow-tag event names a present bank, stack position and core, and a class of its own
  a_umon_err_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !l2_rst_n)
      umon_err_valid |-> int'(umon_err_bank) < NUM_BANKS && int'(umon_err_way) < NUM_WAYS
      && int'(umon_err_word) < NUM_CORES
      && (umon_err_class == ERR_CORRECTABLE || umon_err_class == ERR_UE_RECOVERED))
  else
    $error(
        "lt_l2_chk: shadow-tag event of class %0d names bank %0d position %0d core %0d",
        umon_err_class,
        umon_err_bank,
        umon_err_way,
        umon_err_word
    );

  // Stash and prefetch counters fall only by a clear and hold while frozen
  // A clear zeroes the counters one cycle after its registered pulse, and a freeze zeroes the step
  // one cycle after its registered level, which reaches the counters a cycle later. The stash
  // counters are numbered first, then the prefetch counters.
  localparam int STASH_COUNTERS = NUM_CORES * STASH_CNT_KINDS + NUM_CORES * PREF_CNT_KINDS;
  logic [STASH_COUNTERS*PART_CNT_W-1:0] stash_value;
  logic [STASH_COUNTERS*PART_CNT_W-1:0] stash_value_prev;
  logic stash_clear_prev;
  logic stash_freeze_prev;
  logic stash_freeze_prev2;
  logic clocked_twice;
  assign stash_value = {u_counters.cnt_pref_value_q, u_counters.cnt_stash_value_q};
  always_ff @(posedge clk) stash_value_prev <= stash_value;
  always_ff @(posedge clk or negedge l2_rst_n) begin
    if (!l2_rst_n) begin
      stash_clear_prev <= 1'b0;
      stash_freeze_prev <= 1'b0;
      stash_freeze_prev2 <= 1'b0;
      clocked_twice <= 1'b0;
    end else begin
      stash_clear_prev <= u_counters.cnt_clear_q;
      stash_freeze_prev <= u_counters.cnt_freeze_q;
      stash_freeze_prev2 <= stash_freeze_prev;
      clocked_twice <= 1'b1;
    end
  end

  for (genvar counter = 0; counter < STASH_COUNTERS; counter++) begin : g_stash_counter
    logic [PART_CNT_W-1:0] now_value;
    logic [PART_CNT_W-1:0] prev_value;
    assign now_value  = stash_value[counter*PART_CNT_W+:PART_CNT_W];
    assign prev_value = stash_value_prev[counter*PART_CNT_W+:PART_CNT_W];

    a_stash_counter_rises :
    assert property (@(posedge clk) disable iff (!rst_n || !l2_rst_n || !clocked_twice)
        !stash_clear_prev |-> now_value >= prev_value)
    else
      $error(
          "lt_l2_chk: stash or prefetch counter %0d fell from %0d to %0d",
          counter,
          prev_value,
          now_value
      );

    a_stash_counter_frozen :
    assert property (@(posedge clk) disable iff (!rst_n || !l2_rst_n || !clocked_twice)
        stash_freeze_prev2 && !stash_clear_prev |-> now_value == prev_value)
    else $error("lt_l2_chk: stash or prefetch counter %0d moved while frozen", counter);

    a_stash_counter_cleared :
    assert property (@(posedge clk) disable iff (!rst_n || !l2_rst_n || !clocked_twice)
        stash_clear_prev |-> now_value == '0)
    else $error("lt_l2_chk: stash or prefetch counter %0d not cleared", counter);
  end

  // Two banks report outcomes of one partition in one cycle
  logic fill_outcomes_meet;
  always_comb begin
    fill_outcomes_meet = 1'b0;
    for (int first = 0; first < NUM_BANKS; first++) begin
      for (int second = first + 1; second < NUM_BANKS; second++) begin
        if (bk_ifill_evt_valid[first] && bk_ifill_evt_valid[second] &&
            bk_ifill_evt_part[first*PART_W+:PART_W] == bk_ifill_evt_part[second*PART_W+:PART_W])
          fill_outcomes_meet = 1'b1;
      end
    end
  end

  c_fill_outcomes_meet :
  cover property (@(posedge clk) disable iff (!rst_n || !l2_rst_n) fill_outcomes_meet);

endmodule

bind lt_l2 lt_l2_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_WAYS(NUM_WAYS),
    .NUM_BANKS(NUM_BANKS),
    .SETS_PER_BANK(SETS_PER_BANK),
    .MSHRS_PER_BANK(MSHRS_PER_BANK),
    .PA_WIDTH(PA_WIDTH)
) u_l2_chk (.*);

/* verilator lint_on SYNCASYNCNET */
