// Maintenance unit checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_maint_chk #(
    parameter int NUM_CORES = 4,
    parameter int NUM_WAYS = 16,
    parameter int NUM_BANKS = 4,
    parameter int SETS_PER_BANK = 512,
    parameter int MSHRS_PER_BANK = 12,
    parameter int PA_WIDTH = 44
) (
    clk,
    rst_n,
    csr_way_enable_wr,
    ras_disable_valid,
    mnt_disable_ready,
    ras_disable_bank,
    ras_disable_way,
    mnt_alloc_ways,
    mnt_way_enable,
    mnt_busy,
    mnt_done_set,
    is_command_q,
    all_idle,
    bk_mnt_valid,
    bk_mnt_ready,
    bk_mnt_op,
    bk_mnt_by_addr,
    bk_mnt_addr,
    bk_mnt_set,
    bk_mnt_way,
    bk_mnt_part_en,
    bk_mnt_part
);
  /* verilator lint_off UNUSEDPARAM */
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int NB = NUM_BANKS;
  localparam int PASS_W = MNT_OP_W + 1 + LA_W + SET_W + WAY_W + 1 + PART_W;

  input logic clk;
  input logic rst_n;
  input logic csr_way_enable_wr;
  input logic ras_disable_valid;
  input logic mnt_disable_ready;
  input logic [BANK_W-1:0] ras_disable_bank;
  input logic [WAY_W-1:0] ras_disable_way;
  input logic [NB*NUM_WAYS-1:0] mnt_alloc_ways;
  input logic [NB*NUM_WAYS-1:0] mnt_way_enable;
  input logic mnt_busy;
  input logic mnt_done_set;
  input logic is_command_q;
  input logic all_idle;
  input logic [NB-1:0] bk_mnt_valid;
  input logic [NB-1:0] bk_mnt_ready;
  input logic [NB*MNT_OP_W-1:0] bk_mnt_op;
  input logic [NB-1:0] bk_mnt_by_addr;
  input logic [NB*LA_W-1:0] bk_mnt_addr;
  input logic [NB*SET_W-1:0] bk_mnt_set;
  input logic [NB*WAY_W-1:0] bk_mnt_way;
  input logic [NB-1:0] bk_mnt_part_en;
  input logic [NB*PART_W-1:0] bk_mnt_part;

  // Keep a way enabled in every bank, and allocate only in enabled ways
  for (genvar bank = 0; bank < NB; bank++) begin : g_bank
    a_one_way_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
        mnt_way_enable[bank*NUM_WAYS+:NUM_WAYS] != '0)
    else $error("lt_maint_chk: bank %0d has no enabled way", bank);

    a_alloc_in_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
        (mnt_alloc_ways[bank*NUM_WAYS+:NUM_WAYS] & ~mnt_way_enable[bank*NUM_WAYS+:NUM_WAYS]) == '0)
    else $error("lt_maint_chk: bank %0d allocates in a disabled way", bank);

    a_alloc_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n)
        mnt_alloc_ways[bank*NUM_WAYS+:NUM_WAYS] != '0)
    else $error("lt_maint_chk: bank %0d has no way to allocate in", bank);

    // Offer passes only while a command or sweep runs
    a_pass_busy :
    assert property (@(posedge clk) disable iff (!rst_n) bk_mnt_valid[bank] |-> mnt_busy)
    else $error("lt_maint_chk: pass offered to bank %0d while idle", bank);

    lt_hs_chk #(
        .WIDTH(PASS_W)
    ) u_pass_hs (
        .clk(clk),
        .rst_n(rst_n),
        .valid(bk_mnt_valid[bank]),
        .ready(bk_mnt_ready[bank]),
        .payload({
          bk_mnt_op[bank*MNT_OP_W+:MNT_OP_W],
          bk_mnt_by_addr[bank],
          bk_mnt_addr[bank*LA_W+:LA_W],
          bk_mnt_set[bank*SET_W+:SET_W],
          bk_mnt_way[bank*WAY_W+:WAY_W],
          bk_mnt_part_en[bank],
          bk_mnt_part[bank*PART_W+:PART_W]
        })
    );
  end

  // Change the enabled ways only through a sweep or an idle write
  a_enable_steady :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_busy && $past(
      mnt_busy
  ) && !$fell(
      mnt_busy
  ) |-> $stable(
      mnt_way_enable
  ))
  else $error("lt_maint_chk: enabled ways changed during a command or sweep");

  // Finish only once every bank is idle
  a_finish_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(mnt_busy) |-> $past(all_idle))
  else $error("lt_maint_chk: maintenance finished with passes or writebacks left");

  a_done_command :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_done_set |-> $fell(
      mnt_busy
  ) && $past(
      is_command_q
  ))
  else $error("lt_maint_chk: MAINT_DONE set without a command finishing");

  // Hold a disable request of lt_ras until it is taken
  a_disable_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ras_disable_valid && !mnt_disable_ready |=> ras_disable_valid &&
      $stable(
      {ras_disable_bank, ras_disable_way}
  ))
  else $error("lt_maint_chk: lt_ras dropped a disable request before it was taken");

  c_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) mnt_busy && !is_command_q);

  c_write_while_busy :
  cover property (@(posedge clk) disable iff (!rst_n) mnt_busy && csr_way_enable_wr);

  c_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) (bk_mnt_valid & ~bk_mnt_ready) != '0);

endmodule

bind lt_maint lt_maint_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_WAYS(NUM_WAYS),
    .NUM_BANKS(NUM_BANKS),
    .SETS_PER_BANK(SETS_PER_BANK),
    .MSHRS_PER_BANK(MSHRS_PER_BANK),
    .PA_WIDTH(PA_WIDTH)
) u_lt_maint_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_way_enable_wr(csr_way_enable_wr),
    .ras_disable_valid(ras_disable_valid),
    .mnt_disable_ready(mnt_disable_ready),
    .ras_disable_bank(ras_disable_bank),
    .ras_disable_way(ras_disable_way),
    .mnt_alloc_ways(mnt_alloc_ways),
    .mnt_way_enable(mnt_way_enable),
    .mnt_busy(mnt_busy),
    .mnt_done_set(mnt_done_set),
    .is_command_q(is_command_q),
    .all_idle(all_idle),
    .bk_mnt_valid(bk_mnt_valid),
    .bk_mnt_ready(bk_mnt_ready),
    .bk_mnt_op(bk_mnt_op),
    .bk_mnt_by_addr(bk_mnt_by_addr),
    .bk_mnt_addr(bk_mnt_addr),
    .bk_mnt_set(bk_mnt_set),
    .bk_mnt_way(bk_mnt_way),
    .bk_mnt_part_en(bk_mnt_part_en),
    .bk_mnt_part(bk_mnt_part)
);

/* verilator lint_on SYNCASYNCNET */
