// Maintenance commands and way enables

module lt_maint (
    clk,
    rst_n,
    csr_maint_start,
    csr_maint_op,
    csr_maint_part,
    csr_maint_addr,
    csr_maint_set,
    csr_maint_way,
    csr_maint_bank,
    csr_maint_done_clear,
    csr_maint_rej_clear,
    csr_way_enable_wr,
    csr_way_enable_bank,
    csr_way_enable_data,
    ras_disable_valid,
    mnt_disable_ready,
    ras_disable_bank,
    ras_disable_way,
    mnt_disable_started,
    mnt_ce_clear,
    mnt_alloc_ways,
    mnt_way_enable,
    mnt_busy,
    mnt_done,
    mnt_rejected,
    mnt_writebacks,
    mnt_done_set,
    bk_mnt_valid,
    bk_mnt_ready,
    bk_mnt_op,
    bk_mnt_by_addr,
    bk_mnt_addr,
    bk_mnt_set,
    bk_mnt_way,
    bk_mnt_part_en,
    bk_mnt_part,
    bk_mnt_res_valid,
    bk_mnt_res_code,
    bk_mnt_wb_sent,
    bk_mnt_pending
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than lt_maint uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_hash.vh"
  `include "lt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NB = NUM_BANKS;
  localparam WB_W = MAINT_STATUS_WRITEBACKS_W;

  // Cycles between taking a way out of allocation and its first sweep pass. lt_part applies
  // new masks within 64 cycles, and an allocation made with the old mask must have left the
  // pipeline or be held by its MSHR before the sweep reaches its set.
  localparam DISABLE_WAIT = 128;
  localparam WAIT_W = 8;

  input wire clk;
  input wire rst_n;
  input wire csr_maint_start;
  input wire [MAINT_OP_W-1:0] csr_maint_op;
  input wire [PART_W-1:0] csr_maint_part;
  input wire [LA_W-1:0] csr_maint_addr;
  input wire [MAINT_SET_W-1:0] csr_maint_set;
  input wire [MAINT_WAY_W-1:0] csr_maint_way;
  input wire [MAINT_BANK_W-1:0] csr_maint_bank;
  input wire csr_maint_done_clear;
  input wire csr_maint_rej_clear;
  input wire csr_way_enable_wr;
  input wire [BANK_W-1:0] csr_way_enable_bank;
  input wire [NUM_WAYS-1:0] csr_way_enable_data;
  input wire ras_disable_valid;
  output wire mnt_disable_ready;
  input wire [BANK_W-1:0] ras_disable_bank;
  input wire [WAY_W-1:0] ras_disable_way;
  output wire mnt_disable_started;
  output wire [NB*NUM_WAYS-1:0] mnt_ce_clear;
  output wire [NB*NUM_WAYS-1:0] mnt_alloc_ways;
  output wire [NB*NUM_WAYS-1:0] mnt_way_enable;
  output reg mnt_busy;
  output reg mnt_done;
  output reg mnt_rejected;
  output reg [WB_W-1:0] mnt_writebacks;
  output reg mnt_done_set;
  output wire [NB-1:0] bk_mnt_valid;
  input wire [NB-1:0] bk_mnt_ready;
  output wire [NB*MNT_OP_W-1:0] bk_mnt_op;
  output wire [NB-1:0] bk_mnt_by_addr;
  output wire [NB*LA_W-1:0] bk_mnt_addr;
  output wire [NB*SET_W-1:0] bk_mnt_set;
  output wire [NB*WAY_W-1:0] bk_mnt_way;
  output wire [NB-1:0] bk_mnt_part_en;
  output wire [NB*PART_W-1:0] bk_mnt_part;
  input wire [NB-1:0] bk_mnt_res_valid;
  input wire [NB*MNT_RES_W-1:0] bk_mnt_res_code;
  input wire [NB-1:0] bk_mnt_wb_sent;
  input wire [NB-1:0] bk_mnt_pending;

  // Keep only the lowest set bit
  function automatic [NUM_WAYS-1:0] lowest_bit;
    input [NUM_WAYS-1:0] ways;
    begin
      lowest_bit = ways & (~ways + 1'b1);
    end
  endfunction

  // Return the ways of one bank
  function automatic [NUM_WAYS-1:0] bank_ways;
    input [NB*NUM_WAYS-1:0] ways;
    input [BANK_W-1:0] bank;
    integer index;
    begin
      bank_ways = {NUM_WAYS{1'b0}};
      for (index = 0; index < NB; index = index + 1) begin
        if (bank == index[BANK_W-1:0]) bank_ways = ways[index*NUM_WAYS+:NUM_WAYS];
      end
    end
  endfunction

  // Count the pulses of one cycle
  function automatic [WB_W-1:0] count_ones;
    input [NB-1:0] pulses;
    integer bank;
    begin
      count_ones = {WB_W{1'b0}};
      for (bank = 0; bank < NB; bank = bank + 1) begin
        count_ones = count_ones + {{(WB_W - 1) {1'b0}}, pulses[bank]};
      end
    end
  endfunction

  // Running operation
  reg is_command_q;
  reg [MNT_OP_W-1:0] op_q;
  reg by_addr_q;
  reg [LA_W-1:0] addr_q;
  reg part_en_q;
  reg [PART_W-1:0] part_q;
  reg [BANK_W-1:0] sweep_bank_q;
  reg [NUM_WAYS-1:0] sweep_ways_q;
  reg [WAIT_W-1:0] wait_q;
  reg idle_q;

  wire [NB-1:0] bank_idle;
  wire all_idle = (bank_idle == {NB{1'b1}}) && (bk_mnt_pending == {NB{1'b0}});
  wire finish = mnt_busy && all_idle && idle_q;

  // Decode a command start
  // Register the command and the WAY_ENABLE write, so no APB decode path reaches the bank engines
  reg csr_maint_start_q;
  reg [MAINT_OP_W-1:0] csr_maint_op_q;
  reg [PART_W-1:0] csr_maint_part_q;
  reg [LA_W-1:0] csr_maint_addr_q;
  reg [MAINT_SET_W-1:0] csr_maint_set_q;
  reg [MAINT_WAY_W-1:0] csr_maint_way_q;
  reg [MAINT_BANK_W-1:0] csr_maint_bank_q;
  reg csr_maint_done_clear_q;
  reg csr_maint_rej_clear_q;
  reg csr_way_enable_wr_q;
  reg [BANK_W-1:0] csr_way_enable_bank_q;
  reg [NUM_WAYS-1:0] csr_way_enable_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_maint_start_q <= 1'b0;
      csr_maint_done_clear_q <= 1'b0;
      csr_maint_rej_clear_q <= 1'b0;
      csr_way_enable_wr_q <= 1'b0;
    end else begin
      csr_maint_start_q <= csr_maint_start;
      csr_maint_done_clear_q <= csr_maint_done_clear;
      csr_maint_rej_clear_q <= csr_maint_rej_clear;
      csr_way_enable_wr_q <= csr_way_enable_wr;
    end
  end

  always @(posedge clk) begin
    if (csr_maint_start) begin
      csr_maint_op_q   <= csr_maint_op;
      csr_maint_part_q <= csr_maint_part;
      csr_maint_addr_q <= csr_maint_addr;
      csr_maint_set_q  <= csr_maint_set;
      csr_maint_way_q  <= csr_maint_way;
      csr_maint_bank_q <= csr_maint_bank;
    end
    if (csr_way_enable_wr) begin
      csr_way_enable_bank_q <= csr_way_enable_bank;
      csr_way_enable_data_q <= csr_way_enable_data;
    end
  end

  wire start_ok = csr_maint_start_q && !mnt_busy && (csr_maint_op_q <= MAINT_FLUSH_PART);
  wire start_bad = csr_maint_start_q && !start_ok;
  wire op_by_addr = (csr_maint_op_q == MAINT_CLEAN_ADDR) || (csr_maint_op_q == MAINT_CLEAN_INV_ADDR);
  wire op_flush = (csr_maint_op_q == MAINT_FLUSH_PART);
  wire [MNT_OP_W-1:0] op_kind = ((csr_maint_op_q == MAINT_CLEAN_ADDR) ||
                                 (csr_maint_op_q == MAINT_CLEAN_SETWAY)) ? MNT_CLEAN : MNT_CLEAN_INV;
  wire [BANK_W-1:0] addr_bank = lt_bank_of(csr_maint_addr_q);
  wire setway_ok = ({{(32 - MAINT_BANK_W) {1'b0}}, csr_maint_bank_q} < NB) &&
      ({{(32 - MAINT_WAY_W) {1'b0}}, csr_maint_way_q} < NUM_WAYS) &&
      ({{(32 - MAINT_SET_W) {1'b0}}, csr_maint_set_q} < SETS_PER_BANK);

  // Decode a WAY_ENABLE write
  // A write that names no way keeps the lowest enabled way, and a write while busy is dropped.
  wire enable_bank_ok = ({{(32 - BANK_W) {1'b0}}, csr_way_enable_bank_q} < NB);
  wire enable_wr = csr_way_enable_wr_q && !mnt_busy && enable_bank_ok;
  wire [BANK_W-1:0] enable_bank = csr_way_enable_bank_q[BANK_W-1:0];
  wire [NUM_WAYS-1:0] enable_old = bank_ways(mnt_way_enable, enable_bank);
  wire [NUM_WAYS-1:0] enable_new = (csr_way_enable_data_q == {NUM_WAYS{1'b0}}) ? lowest_bit(
      enable_old
  ) : csr_way_enable_data_q;
  wire [NUM_WAYS-1:0] enable_add = enable_new & ~enable_old;
  wire [NUM_WAYS-1:0] enable_drop = enable_old & ~enable_new;

  // Decode a disable request of lt_ras
  wire [NUM_WAYS-1:0] ras_way_bit = {{(NUM_WAYS - 1) {1'b0}}, 1'b1} << ras_disable_way;
  wire [NUM_WAYS-1:0] ras_old = bank_ways(mnt_way_enable, ras_disable_bank);
  wire ras_take = ras_disable_valid && mnt_disable_ready;
  wire ras_sweep = ((ras_old & ras_way_bit) != {NUM_WAYS{1'b0}}) &&
      ((ras_old & ~ras_way_bit) != {NUM_WAYS{1'b0}}) &&
      ({{(32 - BANK_W) {1'b0}}, ras_disable_bank} < NB);

  assign mnt_disable_ready   = !mnt_busy && !csr_maint_start_q && !csr_way_enable_wr_q;
  assign mnt_disable_started = ras_sweep;

  wire sweep_start = (enable_wr && (enable_drop != {NUM_WAYS{1'b0}})) || (ras_take && ras_sweep);
  wire [BANK_W-1:0] sweep_bank = enable_wr ? enable_bank : ras_disable_bank;
  wire [NUM_WAYS-1:0] sweep_ways = enable_wr ? enable_drop : ras_way_bit;

  // Load the bank engines
  wire [NUM_WAYS-1:0] setway_bit = {{(NUM_WAYS - 1) {1'b0}}, 1'b1} << csr_maint_way_q[WAY_W-1:0];
  reg [NB-1:0] load;
  reg [NB*NUM_WAYS-1:0] load_ways;
  wire load_single = !(start_ok && op_flush) && !(!start_ok && sweep_start);
  wire [SET_W-1:0] load_set = (start_ok && !op_flush && !op_by_addr) ?
      csr_maint_set_q[SET_W-1:0] : {SET_W{1'b0}};
  integer load_bank;

  always @(*) begin
    load = {NB{1'b0}};
    load_ways = {NB * NUM_WAYS{1'b0}};
    for (load_bank = 0; load_bank < NB; load_bank = load_bank + 1) begin
      if (start_ok && op_flush) begin
        load[load_bank] = 1'b1;
        load_ways[load_bank*NUM_WAYS+:NUM_WAYS] = mnt_way_enable[load_bank*NUM_WAYS+:NUM_WAYS];
      end else if (start_ok && op_by_addr) begin
        if (addr_bank == load_bank[BANK_W-1:0]) begin
          load[load_bank] = 1'b1;
          load_ways[load_bank*NUM_WAYS] = 1'b1;
        end
      end else if (start_ok) begin
        if (setway_ok && csr_maint_bank_q == load_bank[MAINT_BANK_W-1:0]) begin
          load[load_bank] = 1'b1;
          load_ways[load_bank*NUM_WAYS+:NUM_WAYS] = setway_bit;
        end
      end else if (sweep_start && sweep_bank == load_bank[BANK_W-1:0]) begin
        load[load_bank] = 1'b1;
        load_ways[load_bank*NUM_WAYS+:NUM_WAYS] = sweep_ways;
      end
    end
  end

  // Command, sweep and status state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_busy <= 1'b0;
      mnt_done <= 1'b0;
      mnt_rejected <= 1'b0;
      mnt_writebacks <= {WB_W{1'b0}};
      mnt_done_set <= 1'b0;
      is_command_q <= 1'b0;
      op_q <= MNT_CLEAN;
      by_addr_q <= 1'b0;
      addr_q <= {LA_W{1'b0}};
      part_en_q <= 1'b0;
      part_q <= {PART_W{1'b0}};
      sweep_bank_q <= {BANK_W{1'b0}};
      sweep_ways_q <= {NUM_WAYS{1'b0}};
      wait_q <= {WAIT_W{1'b0}};
      idle_q <= 1'b0;
    end else begin
      mnt_done_set <= 1'b0;
      idle_q <= all_idle;
      if (wait_q != {WAIT_W{1'b0}}) wait_q <= wait_q - 1'b1;

      if (csr_maint_done_clear_q) mnt_done <= 1'b0;
      if (csr_maint_rej_clear_q) mnt_rejected <= 1'b0;
      if (start_bad) mnt_rejected <= 1'b1;

      if (mnt_writebacks + count_ones(bk_mnt_wb_sent) < mnt_writebacks)
        mnt_writebacks <= {WB_W{1'b1}};
      else mnt_writebacks <= mnt_writebacks + count_ones(bk_mnt_wb_sent);

      if (start_ok) begin
        mnt_busy <= 1'b1;
        mnt_done <= 1'b0;
        mnt_writebacks <= {WB_W{1'b0}};
        is_command_q <= 1'b1;
        op_q <= op_kind;
        by_addr_q <= op_by_addr;
        addr_q <= csr_maint_addr_q;
        part_en_q <= op_flush;
        part_q <= csr_maint_part_q;
        sweep_ways_q <= {NUM_WAYS{1'b0}};
        wait_q <= {WAIT_W{1'b0}};
      end else if (sweep_start) begin
        mnt_busy <= 1'b1;
        mnt_writebacks <= {WB_W{1'b0}};
        is_command_q <= 1'b0;
        op_q <= MNT_CLEAN_INV;
        by_addr_q <= 1'b0;
        part_en_q <= 1'b0;
        sweep_bank_q <= sweep_bank;
        sweep_ways_q <= sweep_ways;
        wait_q <= DISABLE_WAIT[WAIT_W-1:0];
      end else if (finish) begin
        mnt_busy <= 1'b0;
        if (is_command_q) begin
          mnt_done <= 1'b1;
          mnt_done_set <= 1'b1;
        end
      end
    end
  end

  // Enabled ways and allocation ways
  // A dropped way leaves allocation when its sweep starts and leaves lookup when it ends.
  genvar way_bank;
  generate
    for (way_bank = 0; way_bank < NB; way_bank = way_bank + 1) begin : g_ways
      localparam [BANK_W-1:0] BANK_NUM = way_bank;
      wire enable_here = (enable_bank == BANK_NUM);
      wire ras_here = (ras_disable_bank == BANK_NUM);
      wire sweep_here = (sweep_bank_q == BANK_NUM);
      reg [NUM_WAYS-1:0] enable_q;
      reg [NUM_WAYS-1:0] alloc_q;
      reg [NUM_WAYS-1:0] ce_clear_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          enable_q <= {NUM_WAYS{1'b1}};
          alloc_q <= {NUM_WAYS{1'b1}};
          ce_clear_q <= {NUM_WAYS{1'b0}};
        end else begin
          ce_clear_q <= {NUM_WAYS{1'b0}};
          if (enable_wr && enable_here) begin
            enable_q <= enable_old | enable_add;
            alloc_q <= enable_new;
            ce_clear_q <= enable_add;
          end else if (!enable_wr && ras_take && ras_sweep && ras_here) begin
            alloc_q <= ras_old & ~ras_way_bit;
          end else if (finish && !is_command_q && sweep_here) begin
            enable_q <= enable_q & ~sweep_ways_q;
          end
        end
      end

      assign mnt_way_enable[way_bank*NUM_WAYS+:NUM_WAYS] = enable_q;
      assign mnt_alloc_ways[way_bank*NUM_WAYS+:NUM_WAYS] = alloc_q;
      assign mnt_ce_clear[way_bank*NUM_WAYS+:NUM_WAYS]   = ce_clear_q;
    end
  endgenerate

  // One pass engine per bank
  wire go = mnt_busy && (wait_q == {WAIT_W{1'b0}});

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < NB; bank_index = bank_index + 1) begin : g_bank
      lt_maint_bank #(
          .NUM_CORES(NUM_CORES),
          .NUM_WAYS(NUM_WAYS),
          .NUM_BANKS(NUM_BANKS),
          .SETS_PER_BANK(SETS_PER_BANK),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .PA_WIDTH(PA_WIDTH)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .mnt_load(load[bank_index]),
          .mnt_load_single(load_single),
          .mnt_load_set(load_set),
          .mnt_load_ways(load_ways[bank_index*NUM_WAYS+:NUM_WAYS]),
          .mnt_go(go),
          .mnt_idle(bank_idle[bank_index]),
          .bk_mnt_valid(bk_mnt_valid[bank_index]),
          .bk_mnt_ready(bk_mnt_ready[bank_index]),
          .bk_mnt_set(bk_mnt_set[bank_index*SET_W+:SET_W]),
          .bk_mnt_way(bk_mnt_way[bank_index*WAY_W+:WAY_W]),
          .bk_mnt_res_valid(bk_mnt_res_valid[bank_index]),
          .bk_mnt_res_code(bk_mnt_res_code[bank_index*MNT_RES_W+:MNT_RES_W])
      );

      assign bk_mnt_op[bank_index*MNT_OP_W+:MNT_OP_W] = op_q;
      assign bk_mnt_by_addr[bank_index] = by_addr_q;
      assign bk_mnt_addr[bank_index*LA_W+:LA_W] = addr_q;
      assign bk_mnt_part_en[bank_index] = part_en_q;
      assign bk_mnt_part[bank_index*PART_W+:PART_W] = part_q;
    end
  endgenerate

endmodule
