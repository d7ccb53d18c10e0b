// Register block checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_csr_chk #(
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
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq_err,
    csr_irq_status_q,
    csr_irq_enable_q,
    csr_prot_status_q,
    csr_prot_valid_q,
    part_eff_mask,
    csr_epoch_restart,
    csr_counter_clear,
    csr_errlog_pop,
    csr_errlog_ovf_clear,
    csr_ce_clear,
    csr_way_enable_wr,
    csr_maint_start,
    csr_maint_done_clear,
    csr_maint_rej_clear,
    csr_pref_enable,
    csr_pref_max
);
  /* verilator lint_off UNUSEDPARAM */
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic bk_init_done;
  input logic apb_psel;
  input logic apb_penable;
  input logic apb_pwrite;
  input logic [APB_ADDR_W-1:0] apb_paddr;
  input logic [APB_DATA_W-1:0] apb_pwdata;
  input logic [APB_DATA_W-1:0] apb_prdata;
  input logic apb_pready;
  input logic apb_pslverr;
  input logic irq_err;
  input logic [IRQ_W-1:0] csr_irq_status_q;
  input logic [IRQ_W-1:0] csr_irq_enable_q;
  input logic [PROT_ERR_W-1:0] csr_prot_status_q;
  input logic csr_prot_valid_q;
  input logic [NUM_BANKS*NUM_CORES*NUM_WAYS-1:0] part_eff_mask;
  input logic csr_epoch_restart;
  input logic csr_counter_clear;
  input logic csr_errlog_pop;
  input logic csr_errlog_ovf_clear;
  input logic csr_ce_clear;
  input logic csr_way_enable_wr;
  input logic csr_maint_start;
  input logic csr_maint_done_clear;
  input logic csr_maint_rej_clear;
  input logic [NUM_CORES-1:0] csr_pref_enable;
  input logic [NUM_CORES*PREF_DIST_W-1:0] csr_pref_max;

  // Check from the second edge on, since the design holds no known value before its first edge
  logic clocked;
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // No access completes in reset or the init sweep
  a_pready_closed :
  assert property (@(posedge clk) clocked && (!rst_n || !bk_init_done) |-> !apb_pready)
  else $error("lt_csr_chk: APB ready in reset or the init sweep");

  // APB master rules: the access phase follows a setup phase and holds its address
  a_apb_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) $rose(
      apb_penable
  ) |-> $past(
      apb_psel && !apb_penable
  ))
  else $error("lt_csr_chk: APB access phase without a setup phase");

  // Keep the previous cycle in flops, because Verilator flagged held payloads as changed with $stable
  logic apb_access_held_wait;
  logic [$bits({apb_pwrite, apb_paddr, apb_pwdata})-1:0] apb_access_held_prev;
  always_ff @(posedge clk) begin
    apb_access_held_wait <= apb_psel && apb_penable && !apb_pready;
    apb_access_held_prev <= {apb_pwrite, apb_paddr, apb_pwdata};
  end

  a_apb_access_held :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) apb_access_held_wait |-> apb_psel && apb_penable && ({apb_pwrite, apb_paddr, apb_pwdata}) == apb_access_held_prev)
  else $error("lt_csr_chk: APB access phase not held while waiting");

  // Slave error only at the end of an access, and it reads zero
  a_slverr_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) apb_pslverr |-> apb_pready)
  else $error("lt_csr_chk: PSLVERR without PREADY");

  a_slverr_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) apb_pslverr && !apb_pwrite |-> apb_prdata == '0)
  else $error("lt_csr_chk: failed read returned data");

  a_misaligned_error :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) apb_pready && apb_paddr[1:0] != 2'b00 |-> apb_pslverr)
  else $error("lt_csr_chk: misaligned access without PSLVERR");

  // Interrupt and protocol status
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) irq_err == ((csr_irq_status_q & csr_irq_enable_q) != '0))
  else $error("lt_csr_chk: irq_err does not follow IRQ_STATUS and IRQ_ENABLE");

  a_prot_info_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) csr_prot_valid_q == (csr_prot_status_q != '0))
  else $error("lt_csr_chk: PROT_ERR_INFO.VALID disagrees with PROT_ERR_STATUS");

  // Pulses to the units come only from a write that completes without error, one register at a time
  logic [7:0] unit_pulses;
  assign unit_pulses = {
    csr_epoch_restart,
    csr_counter_clear,
    csr_errlog_pop,
    csr_errlog_ovf_clear,
    csr_ce_clear,
    csr_way_enable_wr,
    csr_maint_start,
    csr_maint_done_clear || csr_maint_rej_clear
  };

  a_pulse_on_write :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked)
      unit_pulses != '0 |-> apb_pready && apb_pwrite && !apb_pslverr)
  else $error("lt_csr_chk: a unit pulse without a completed register write");

  a_pulse_one_register :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) $onehot0(unit_pulses))
  else $error("lt_csr_chk: pulses of two registers in one write");

  // PREF_CTRL levels change only by a completed write to PREF_CTRL
  logic pref_ctrl_write;
  assign pref_ctrl_write = apb_pready && apb_pwrite && !apb_pslverr
      && apb_paddr[APB_ADDR_W-1:5] == REG_PREF_CTRL_BASE[APB_ADDR_W-1:5];

  a_pref_ctrl_written :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) $past(
      rst_n
  ) && {csr_pref_enable, csr_pref_max} != $past(
      {csr_pref_enable, csr_pref_max}
  ) |-> $past(
      pref_ctrl_write
  ))
  else $error("lt_csr_chk: PREF_CTRL changed without a write");

  // Every effective mask keeps a way
  for (genvar mask = 0; mask < NUM_BANKS * NUM_CORES; mask++) begin : g_mask
    a_mask_not_empty :
    assert property (@(posedge clk) disable iff (!rst_n || !clocked) part_eff_mask[mask*NUM_WAYS+:NUM_WAYS] != '0)
    else $error("lt_csr_chk: effective mask %0d is empty", mask);
  end

endmodule

bind lt_csr lt_csr_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_WAYS(NUM_WAYS),
    .NUM_BANKS(NUM_BANKS),
    .SETS_PER_BANK(SETS_PER_BANK),
    .MSHRS_PER_BANK(MSHRS_PER_BANK),
    .PA_WIDTH(PA_WIDTH)
) u_csr_chk (.*);

/* verilator lint_on SYNCASYNCNET */
