// Partitioning checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_part_chk #(
    parameter int NUM_CORES = 4,
    parameter int NUM_WAYS = 16,
    parameter int NUM_BANKS = 4,
    parameter int STEP_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic csr_part_en,
    input logic csr_umon_en,
    input logic part_epoch_end,
    input logic [NUM_BANKS-1:0] part_rerun,
    input logic part_run_q,
    input logic part_run_epoch_q,
    input logic part_halve,
    input logic [NUM_BANKS*NUM_WAYS-1:0] mnt_alloc_ways,
    input logic [NUM_BANKS*NUM_CORES*NUM_WAYS-1:0] part_eff_mask,
    input logic part_thr_decide,
    input logic [NUM_CORES*STEP_W-1:0] part_thr_step_next,
    input logic [NUM_CORES*STEP_W-1:0] part_pref_step
);
  /* verilator lint_off UNUSEDPARAM */
  `include "lt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Bound on the cycles from the last start of a run to its end, below the 64 the masks may take
  localparam int RUN_BOUND = 60;

  // Check from the second edge on, since the design holds no known value before its first edge
  logic clocked;
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  logic [NUM_BANKS*NUM_WAYS-1:0] ways_last;
  always_ff @(posedge clk) ways_last <= mnt_alloc_ways;

  // Masks are never empty and never hold a way that allocation may not use
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    for (genvar part = 0; part < NUM_CORES; part++) begin : g_part
      logic [NUM_WAYS-1:0] mask;
      assign mask = part_eff_mask[(bank*NUM_CORES+part)*NUM_WAYS+:NUM_WAYS];

      a_mask_nonempty :
      assert property (@(posedge clk) disable iff (!rst_n || !clocked) mask != '0)
      else $error("lt_part_chk: bank %0d partition %0d has an empty mask", bank, part);

      a_mask_in_ways :
      assert property (@(posedge clk) disable iff (!rst_n || !clocked) $past(
          rst_n
      ) |-> (mask & ~ways_last[bank*NUM_WAYS+:NUM_WAYS]) == '0)
      else
        $error(
            "lt_part_chk: bank %0d partition %0d mask holds a way allocation may not use",
            bank,
            part
        );

      a_mask_off :
      assert property (@(posedge clk) disable iff (!rst_n || !clocked) $past(
          rst_n
      ) && $past(
          !csr_part_en
      ) |-> mask == ways_last[bank*NUM_WAYS+:NUM_WAYS])
      else
        $error(
            "lt_part_chk: bank %0d partition %0d mask differs from the ways with partitioning off",
            bank,
            part
        );
    end

    // Allocation always has a way to use
    a_ways_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked)
        mnt_alloc_ways[bank*NUM_WAYS+:NUM_WAYS] != '0)
    else $error("lt_part_chk: bank %0d has no way allocation may use", bank);
  end

  // A run ends within the bound after its last start
  int run_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_cycles <= 0;
    else if (part_epoch_end || (part_rerun != '0)) run_cycles <= 0;
    else if (part_run_q) run_cycles <= run_cycles + 1;
    else run_cycles <= 0;
  end

  a_run_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) run_cycles <= RUN_BOUND)
  else $error("lt_part_chk: allocation run longer than %0d cycles", RUN_BOUND);

  // Counters are halved only by an epoch run
  a_halve_epoch :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      part_halve |-> part_run_q && part_run_epoch_q)
  else $error("lt_part_chk: hit counters halved outside an epoch run");

  c_epoch :
  cover property (@(posedge clk) disable iff (!rst_n) part_halve);

  // Every throttle step is full while the monitors are off
  a_step_full_off :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) $past(
      rst_n
  ) && $past(
      !csr_umon_en
  ) |-> part_pref_step == {NUM_CORES{PREF_STEP_FULL}})
  else $error("lt_part_chk: throttle step not full with the monitors off");

  // A step changes only at a throttle decision or when the monitors are turned off
  a_step_source :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) $past(
      rst_n
  ) && part_pref_step != $past(
      part_pref_step
  ) |-> $past(
      part_thr_decide || !csr_umon_en
  ))
  else $error("lt_part_chk: throttle step changed outside a decision");

  // Each step is chosen by some decision
  logic [3:0] step_chosen;
  always_comb begin
    step_chosen = '0;
    for (int part = 0; part < NUM_CORES; part++) begin
      if (part_thr_decide) step_chosen[part_thr_step_next[part*STEP_W+:STEP_W]] = 1'b1;
    end
  end

  c_step_full :
  cover property (@(posedge clk) disable iff (!rst_n) step_chosen[PREF_STEP_FULL]);

  c_step_half :
  cover property (@(posedge clk) disable iff (!rst_n) step_chosen[PREF_STEP_HALF]);

  c_step_quarter :
  cover property (@(posedge clk) disable iff (!rst_n) step_chosen[PREF_STEP_QUARTER]);

  c_step_zero :
  cover property (@(posedge clk) disable iff (!rst_n) step_chosen[PREF_STEP_ZERO]);

  c_step_without_partitioning :
  cover property (@(posedge clk) disable iff (!rst_n) part_thr_decide && !csr_part_en);

  c_rerun :
  cover property (@(posedge clk) disable iff (!rst_n) part_rerun != '0);

endmodule

bind lt_part lt_part_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_WAYS(NUM_WAYS),
    .NUM_BANKS(NUM_BANKS),
    .STEP_W(PREF_STEP_W)
) u_lt_part_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_part_en(csr_part_en),
    .csr_umon_en(csr_umon_en),
    .part_epoch_end(part_epoch_end),
    .part_rerun(part_rerun),
    .part_run_q(part_run_q),
    .part_run_epoch_q(part_run_epoch_q),
    .part_halve(part_halve),
    .mnt_alloc_ways(mnt_alloc_ways),
    .part_eff_mask(part_eff_mask),
    .part_thr_decide(part_thr_decide),
    .part_thr_step_next(part_thr_step_next),
    .part_pref_step(part_pref_step)
);

/* verilator lint_on SYNCASYNCNET */
