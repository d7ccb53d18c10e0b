// Top-level tests: partitioning and counters

`include "lt_part_model.svh"

  lt_part_model part_model;
  lt_count_model count_model;
  bit part_watch;
  int stream_next[MAX_CORES];

  localparam logic [31:0] PART_LONG_EPOCH = 32'h0100_0000;

  function automatic bit demand_op(logic [REQ_OP_W-1:0] opcode);
    return opcode == OP_RD_SHARED || opcode == OP_RD_UNIQUE || opcode == OP_UPGRADE || opcode == OP_WRITE_PARTIAL;
  endfunction

  // Feed every accepted demand request to the models, in acceptance order
  always @(posedge clk) begin
    if (rst_n && part_watch && part_model != null) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_req_valid[c] && core_req_ready[c] && demand_op(core_req_opcode[c*REQ_OP_W +: REQ_OP_W])) begin
          part_model.access(c, core_req_addr[c*LA_W +: LA_W]);
          count_model.access(part_model.core_part[c], core_req_addr[c*LA_W +: LA_W]);
        end
      end
    end
  end

  function automatic logic [MAX_WAYS-1:0] part_all_ways();
    return MAX_WAYS'((1 << NUM_WAYS) - 1);
  endfunction

  // Sampled sets of a bank are every stride-th set
  function automatic int sample_stride();
    int total;
    total = NUM_BANKS * SETS_PER_BANK;
    return (total > UMON_SETS) ? total / UMON_SETS : 1;
  endfunction

  function automatic addr_t sampled_addr(int bank, int index, longint unsigned tag);
    return make_addr(bank, (index * sample_stride()) % SETS_PER_BANK, tag);
  endfunction

  // Reset, start the models and make every L2 line E
  task automatic part_setup();
    reset_dut();
    part_model = new();
    count_model = new();
    for (int c = 0; c < MAX_CORES; c++) stream_next[c] = 0;
    evict_mode = 0;
    home_grant_e = 100;
    peer_pct = 0;
    part_watch = 1;
    reg_write(REG_PART_EPOCH, PART_LONG_EPOCH);
  endtask

  // Register writes that keep the model in step
  task automatic part_ctrl(bit part_en, bit umon_en);
    reg_write(REG_CTRL, (32'(part_en) << CTRL_PART_EN) | (32'(umon_en) << CTRL_UMON_EN));
    part_model.part_en = part_en;
    part_model.umon_en = umon_en;
  endtask

  task automatic part_override(int p, bit en, logic [MAX_WAYS-1:0] mask);
    reg_write(REG_PART_OVERRIDE_BASE + PART_OVERRIDE_STRIDE * p, (32'(en) << OVERRIDE_EN_BIT) | 32'(mask));
    part_model.override_en[p] = en;
    part_model.override_mask[p] = mask & part_all_ways();
  endtask

  task automatic part_floor(int p, int value);
    reg_write(REG_PART_FLOOR_BASE + PART_FLOOR_STRIDE * p, 32'(value));
    part_model.floor_value[p] = value & ((1 << FLOOR_W) - 1);
  endtask

  task automatic part_core(int c, int p);
    reg_write(REG_CORE_PART_BASE + CORE_PART_STRIDE * c, 32'(p));
    if (p < NUM_CORES) part_model.core_part[c] = p;
  endtask

  task automatic part_wait_maint(int limit = 100000);
    logic [31:0] status;
    int waited;
    waited = 0;
    reg_read(REG_STATUS, status);
    while (status[STATUS_MAINT_BUSY] && waited < limit) begin
      wait_cycles(16);
      waited += 20;
      reg_read(REG_STATUS, status);
    end
    if (status[STATUS_MAINT_BUSY]) fail($sformatf("STATUS.MAINT_BUSY still set after %0d cycles", limit));
  endtask

  // Write WAY_ENABLE of a bank and wait for its sweep
  task automatic part_ways(int b, logic [MAX_WAYS-1:0] ways);
    logic [MAX_WAYS-1:0] kept;
    part_wait_maint();
    reg_write(REG_WAY_ENABLE_BASE + WAY_ENABLE_STRIDE * b, 32'(ways));
    kept = ways & part_all_ways();
    if (kept == '0) kept = part_model.enabled[b] & -part_model.enabled[b];
    part_model.set_enabled(b, kept);
    wait_cycles(8);
    part_wait_maint();
  endtask

  // End exactly one epoch while no traffic runs: a write restarts the epoch, so a short one is started and
  // the long one put back as soon as the allocation has been counted
  task automatic part_epoch_now();
    logic [31:0] status;
    int epochs_seen;
    int waited;
    wait_cycles(64);
    reg_read(REG_PART_STATUS, status);
    epochs_seen = status[PART_STATUS_EPOCHS_LSB +: PART_STATUS_EPOCHS_W];
    if (epochs_seen != (part_model.epochs & 16'hffff))
      fail($sformatf("PART_STATUS.EPOCHS is %0d before the epoch, expected %0d", epochs_seen, part_model.epochs & 16'hffff));
    reg_write(REG_PART_EPOCH, EPOCH_MIN);
    if (!(part_model.part_en && part_model.umon_en)) begin
      wait_cycles(EPOCH_MIN + 200);
      reg_write(REG_PART_EPOCH, PART_LONG_EPOCH);
      reg_read(REG_PART_STATUS, status);
      if (status[PART_STATUS_EPOCHS_LSB +: PART_STATUS_EPOCHS_W] != epochs_seen)
        fail("PART_STATUS.EPOCHS counted an epoch with CTRL.PART_EN or CTRL.UMON_EN clear");
      return;
    end
    waited = 0;
    status[PART_STATUS_EPOCHS_LSB +: PART_STATUS_EPOCHS_W] = 16'(epochs_seen);
    while (status[PART_STATUS_EPOCHS_LSB +: PART_STATUS_EPOCHS_W] == epochs_seen && waited < 4 * EPOCH_MIN) begin
      reg_read(REG_PART_STATUS, status);
      waited += 3;
    end
    reg_write(REG_PART_EPOCH, PART_LONG_EPOCH);
    if (status[PART_STATUS_EPOCHS_LSB +: PART_STATUS_EPOCHS_W] == epochs_seen) begin
      fail($sformatf("no epoch allocation counted within %0d cycles of a %0d-cycle epoch", waited, EPOCH_MIN));
      return;
    end
    part_model.epoch_end();
  endtask

  // Compare every effective mask and PART_STATUS with the model
  task automatic part_check(string where);
    logic [31:0] value;
    logic [31:0] expected;
    int bad;
    bad = 0;
    wait_cycles(80);
    for (int b = 0; b < MAX_BANKS; b++)
      for (int p = 0; p < MAX_CORES; p++) begin
        reg_read(REG_EFF_MASK_BASE + EFF_MASK_BANK_STRIDE * b + EFF_MASK_STRIDE * p, value);
        expected = (b < NUM_BANKS && p < NUM_CORES) ? 32'(part_model.eff_mask(b, p)) : '0;
        if (value != expected) begin
          bad++;
          fail($sformatf("%s: EFF_MASK[%0d][%0d] reads %h, expected %h", where, b, p, value, expected));
        end
      end
    reg_read(REG_PART_STATUS, value);
    if (value[PART_STATUS_FALLBACK_LSB +: PART_STATUS_FALLBACK_W] != part_model.fallback())
      fail($sformatf("%s: PART_STATUS.FALLBACK reads %b, expected %b", where,
                     value[PART_STATUS_FALLBACK_LSB +: PART_STATUS_FALLBACK_W], part_model.fallback()));
    if (value[PART_STATUS_EPOCHS_LSB +: PART_STATUS_EPOCHS_W] != (part_model.epochs & 16'hffff))
      fail($sformatf("%s: PART_STATUS.EPOCHS reads %0d, expected %0d", where,
                     value[PART_STATUS_EPOCHS_LSB +: PART_STATUS_EPOCHS_W], part_model.epochs & 16'hffff));
    if (bad > 0)
      for (int c = 0; c < NUM_CORES; c++)
        $display("  core %0d partition %0d shadow hits by stack position:%s", c, part_model.core_part[c],
                 part_model.hits_text(c, NUM_WAYS));
    $display("[%0d] %s: masks of bank 0:%s", cycle, where, part_mask_text(0));
  endtask

  function automatic string part_mask_text(int b);
    string text;
    text = "";
    for (int p = 0; p < NUM_CORES; p++) text = {text, $sformatf(" %h", part_model.eff_mask(b, p))};
    return text;
  endfunction

  task automatic part_expect_drops_zero(string where);
    logic [31:0] drops;
    reg_read(REG_UMON_DROPS, drops);
    if (drops != 0) fail($sformatf("%s: UMON_DROPS is %0d, so the monitors missed events and the masks are not exact", where, drops));
  endtask

  // Queue a load that reaches the L2, because the L1 drops the line silently right after it
  function automatic void l2_load(int core, addr_t a);
    load(core, a);
    flush(core, a);
  endfunction

  // Queue loads of one core over the first sampled sets of every bank.
  // Kinds: 0 idle, 1 random among lines per set, 2 cyclic over lines per set, 3 a stream of new lines.
  function automatic void part_pattern(int core, int kind, int lines, int count, int sets, int seq_seed = -1);
    int bank;
    int index;
    int pick;
    longint unsigned tag;
    if (kind == 0) return;
    if (seq_seed >= 0) void'($urandom(seq_seed));
    for (int i = 0; i < count; i++) begin
      bank = i % NUM_BANKS;
      index = (i / NUM_BANKS) % sets;
      case (kind)
        1: pick = rnd(lines);
        2: pick = (i / (NUM_BANKS * sets)) % lines;
        default: pick = 0;
      endcase
      if (kind == 3) tag = 1000 + 1000 * core + stream_next[core]++;
      else tag = 1 + 32 * core + pick;
      l2_load(core, sampled_addr(bank, index, tag));
    end
  endfunction

  // Check the allocation of the model on cases worked out by hand
  task automatic part_model_selftest();
    lt_part_model probe;
    logic [MAX_WAYS-1:0] want;
    if (NUM_CORES != 4 || NUM_WAYS != 16) return;
    probe = new();
    probe.part_en = 1;
    probe.umon_en = 1;

    // Floors 8, 8, 4, 1 lowered to 6, 5, 4, 1, then no gain
    probe.floor_value[0] = 8;
    probe.floor_value[1] = 8;
    probe.floor_value[2] = 4;
    probe.floor_value[3] = 1;
    probe.epoch_end();
    want = 16'h003f;
    if (probe.eff_mask(0, 0) != want) fail($sformatf("model: floors give partition 0 %h, expected %h", probe.eff_mask(0, 0), want));
    if (probe.eff_mask(0, 1) != 16'h07c0) fail($sformatf("model: floors give partition 1 %h", probe.eff_mask(0, 1)));
    if (probe.eff_mask(0, 3) != 16'h8000) fail($sformatf("model: floors give partition 3 %h", probe.eff_mask(0, 3)));

    // One way left over and a tie between partitions 1 and 2
    probe.floor_value[0] = 1;
    probe.floor_value[1] = 1;
    probe.floor_value[2] = 1;
    probe.floor_value[3] = 12;
    probe.hits[1][1] = 10;
    probe.hits[2][1] = 10;
    probe.epoch_end();
    if (probe.eff_mask(0, 1) != 16'h0006) fail($sformatf("model: a tie gives partition 1 %h, expected 0006", probe.eff_mask(0, 1)));
    if (probe.hits[1][1] != 5) fail("model: counters not halved");

    // Fewer enabled ways than partitions
    probe.set_enabled(2, 16'h0a04);
    if (probe.eff_mask(2, 0) != 16'h0004 || probe.eff_mask(2, 3) != 16'h0004 || probe.eff_mask(2, 2) != 16'h0800)
      fail("model: fewer ways than partitions");
    $display("[%0d] allocation model checked on worked cases", cycle);
  endtask

  // Allocation against the model over several epochs
  task automatic test_part_alloc();
    int sets;
    int count;
    int tie_seed;
    logic [MAX_WAYS-1:0] ways;
    part_setup();
    part_model_selftest();
    l1_max_out = 1;
    set_backpressure(90);
    sets = 2;
    count = 64 * NUM_BANKS;
    part_ctrl(1, 1);
    part_check("before the first epoch");

    // Epoch 1: partitions 1 and 2 tie for the one way left over
    for (int p = 0; p < NUM_CORES; p++) part_floor(p, 1);
    part_floor(NUM_CORES - 1, NUM_WAYS - NUM_CORES);
    tie_seed = 1000 + seed;
    part_pattern(1, 1, 2, count, sets, tie_seed);
    part_pattern(2, 1, 2, count, sets, tie_seed);
    void'($urandom(seed + 17));
    wait_idle();
    part_expect_drops_zero("epoch 1");
    part_epoch_now();
    part_check("epoch 1, tie for the last way");

    // Epoch 2: mixed reuse, floors of 1
    for (int p = 0; p < NUM_CORES; p++) part_floor(p, (p == 2) ? 0 : 1);
    for (int c = 0; c < NUM_CORES; c++) begin
      case (c % 4)
        0: part_pattern(c, 1, 2, count, sets);
        1: part_pattern(c, 1, 6, count, sets);
        2: part_pattern(c, 3, 0, count, sets);
        default: part_pattern(c, 2, 10, count, sets);
      endcase
    end
    wait_idle();
    part_expect_drops_zero("epoch 2");
    part_epoch_now();
    part_check("epoch 2, mixed reuse");

    // Epoch 3: other working sets
    for (int c = 0; c < NUM_CORES; c++) begin
      case (c % 4)
        0: part_pattern(c, 1, 12, count, sets);
        1: ;
        2: part_pattern(c, 1, 3, count, sets);
        default: part_pattern(c, 3, 0, count, sets);
      endcase
    end
    wait_idle();
    part_expect_drops_zero("epoch 3");
    part_epoch_now();
    part_check("epoch 3, new working sets");

    // Epoch 4: core 3 joins partition 1, partition 3 has no core
    part_core(3, 1);
    part_pattern(0, 1, 3, count, sets);
    part_pattern(1, 2, 4, count, sets);
    part_pattern(3, 1, 5, count, sets);
    wait_idle();
    part_expect_drops_zero("epoch 4");
    part_epoch_now();
    part_check("epoch 4, two cores in partition 1");
    part_core(3, 3);

    // Epoch 5: floors that do not fit
    part_floor(0, 8);
    part_floor(1, 8);
    part_floor(2, 4);
    for (int p = 3; p < NUM_CORES; p++) part_floor(p, 1);
    for (int c = 0; c < NUM_CORES; c++) part_pattern(c, 1, 8, count, sets);
    wait_idle();
    part_expect_drops_zero("epoch 5");
    part_epoch_now();
    part_check("epoch 5, floors lowered to fit");

    // Epoch 6: traffic while the monitors are off is not counted
    for (int p = 0; p < NUM_CORES; p++) part_floor(p, 1);
    part_ctrl(1, 0);
    part_pattern(2, 1, 6, count, sets);
    wait_idle();
    part_ctrl(1, 1);
    part_pattern(1, 1, 3, count / 2, sets);
    wait_idle();
    part_expect_drops_zero("epoch 6");
    part_epoch_now();
    part_check("epoch 6, monitors off for part of it");

    // Disabled ways run steps 1 to 4 again for their bank, without halving or counting an epoch
    ways = part_all_ways() & ~MAX_WAYS'(16'h0018);
    part_ways(NUM_BANKS - 1, ways);
    part_check("ways 3 and 4 disabled in the last bank");
    part_ways(NUM_BANKS - 1, part_all_ways());
    part_check("every way enabled again");

    // Epoch 7: no traffic, counters halved once more
    part_epoch_now();
    part_check("epoch 7, no traffic");
    part_expect_drops_zero("end");
  endtask

  task automatic run_test_part(string name, output bit found);
    found = 1;
    case (name)
      "part_alloc": test_part_alloc();
      default: found = 0;
    endcase
  endtask
