// Top-level tests: partitioning and counters

`include "lt_part_model.svh"

  lt_part_model part_model;
  lt_count_model count_model;
  bit part_watch;
  int stream_next[MAX_CORES];

  localparam logic [31:0] PART_LONG_EPOCH = 32'h0100_0000;
  localparam int ISOLATION_GAP = 24;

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

  // Tests are static methods, so that Verilator builds each as a function of its own instead of
  // inlining every test into the one process that calls run_test
  class lt_tests_part extends lt_tb_steps;
    static function logic [MAX_WAYS-1:0] part_all_ways();
      return MAX_WAYS'((1 << NUM_WAYS) - 1);
    endfunction

    // Sampled sets of a bank are every stride-th set
    static function int sample_stride();
      int total;
      total = NUM_BANKS * SETS_PER_BANK;
      return (total > UMON_SETS) ? total / UMON_SETS : 1;
    endfunction

    static function addr_t sampled_addr(int bank, int index, longint unsigned tag);
      return make_addr(bank, (index * sample_stride()) % SETS_PER_BANK, tag);
    endfunction

    // Reset, start the models and make every L2 line E
    static task part_setup();
      reset_dut();
      part_model = new();
      count_model = new();
      for (int c = 0; c < MAX_CORES; c++) stream_next[c] = 0;
      evict_mode = 0;
      home_grant_e = 100;
      peer_pct = 0;
      l1_max_out = 1;
      part_watch = 1;
      reg_write(REG_PART_EPOCH, PART_LONG_EPOCH);
    endtask

    // Register writes that keep the model in step
    static task part_ctrl(bit part_en, bit umon_en);
      reg_write(REG_CTRL, (32'(part_en) << CTRL_PART_EN) | (32'(umon_en) << CTRL_UMON_EN));
      part_model.part_en = part_en;
      part_model.umon_en = umon_en;
    endtask

    static task part_override(int p, bit en, logic [MAX_WAYS-1:0] mask);
      reg_write(REG_PART_OVERRIDE_BASE + PART_OVERRIDE_STRIDE * p, (32'(en) << OVERRIDE_EN_BIT) | 32'(mask));
      part_model.override_en[p] = en;
      part_model.override_mask[p] = mask & part_all_ways();
    endtask

    static task part_floor(int p, int value);
      reg_write(REG_PART_FLOOR_BASE + PART_FLOOR_STRIDE * p, value);
      part_model.floor_value[p] = value & ((1 << FLOOR_W) - 1);
    endtask

    static task part_core(int c, int p);
      reg_write(REG_CORE_PART_BASE + CORE_PART_STRIDE * c, p);
      if (p < NUM_CORES) part_model.core_part[c] = p;
    endtask

    static task part_wait_maint(int limit = 100000);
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
    static task part_ways(int b, logic [MAX_WAYS-1:0] ways);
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
    static task part_epoch_now();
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
    static task part_check(string where);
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

    static function string part_mask_text(int b);
      string text;
      text = "";
      for (int p = 0; p < NUM_CORES; p++) text = {text, $sformatf(" %h", part_model.eff_mask(b, p))};
      return text;
    endfunction

    static task part_expect_drops_zero(string where);
      logic [31:0] drops;
      reg_read(REG_UMON_DROPS, drops);
      if (drops != 0) fail($sformatf("%s: UMON_DROPS is %0d, so the monitors missed events and the masks are not exact", where, drops));
    endtask

    // Queue a load that reaches the L2, because the L1 drops the line silently right after it
    static function void l2_load(int core, addr_t a);
      load(core, a);
      flush(core, a);
    endfunction

    // Queue loads of one core over the first sampled sets of every bank.
    // Kinds: 0 idle, 1 random among lines per set, 2 cyclic over lines per set, 3 a stream of new lines.
    static function void part_pattern(int core, int kind, int lines, int count, int sets, int seq_seed = -1);
      int bank;
      int index;
      int pick;
      longint unsigned tag;
      if (kind == 0) return;
      if (seq_seed >= 0) stream_seed(STREAM_MAIN, seq_seed);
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
    static task part_model_selftest();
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
    static task test_part_alloc();
      int sets;
      int count;
      int tie_seed;
      logic [MAX_WAYS-1:0] ways;
      part_setup();
      part_model_selftest();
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
      stream_seed(STREAM_MAIN, seed + 17);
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
      ways = part_all_ways() & ~16'h0018;
      part_ways(NUM_BANKS - 1, ways);
      part_check("ways 3 and 4 disabled in the last bank");
      part_ways(NUM_BANKS - 1, part_all_ways());
      part_check("every way enabled again");

      // Epoch 7: no traffic, counters halved once more
      part_epoch_now();
      part_check("epoch 7, no traffic");
      part_expect_drops_zero("end");
    endtask

    // Partition counters
    static task part_counter(int p, int k, output logic [31:0] value);
      reg_read(REG_PART_COUNTER_BASE + PART_COUNTER_STRIDE * p + 4 * k, value);
    endtask

    static function string counter_name(int k);
      case (k)
        0: return "HITS";
        1: return "MISSES";
        2: return "EVICTED_BY_OTHERS";
        default: return "EVICTED_OTHERS";
      endcase
    endfunction

    // Compare every partition counter with the count model
    static task part_counters_check(string where);
      logic [31:0] value;
      longint expected;
      if (count_model.unknown > 0)
        fail($sformatf("%s: %0d accesses met a set whose lost line the count model cannot name", where, count_model.unknown));
      for (int p = 0; p < MAX_CORES; p++)
        for (int k = 0; k < PART_CNT_KINDS; k++) begin
          part_counter(p, k, value);
          expected = (p < NUM_CORES) ? count_model.count[p][k] : 0;
          if (value != expected)
            fail($sformatf("%s: %s of partition %0d reads %0d, expected %0d", where, counter_name(k), p, value, expected));
        end
      $display("[%0d] %s: partition 0 counts %0d %0d %0d %0d, partition 1 counts %0d %0d %0d %0d", cycle, where,
               count_model.count[0][0], count_model.count[0][1], count_model.count[0][2], count_model.count[0][3],
               count_model.count[1][0], count_model.count[1][1], count_model.count[1][2], count_model.count[1][3]);
    endtask

    // Read the four counters of a partition
    static task part_counts(int p, output longint counts[PART_CNT_KINDS]);
      logic [31:0] value;
      for (int k = 0; k < PART_CNT_KINDS; k++) begin
        part_counter(p, k, value);
        counts[k] = value;
      end
    endtask

    static task part_counter_clear();
      reg_write(REG_COUNTER_CTRL, 1 << COUNTER_CLEAR_BIT);
      count_model.clear();
    endtask

    // Fill a set with one core's lines, one per way
    static function void fill_set(int core, int bank, int set, int tag_base);
      for (int i = 0; i < NUM_WAYS; i++) l2_load(core, make_addr(bank, set, tag_base + i));
    endfunction

    // Hits, misses and inter-partition evictions in both directions, FREEZE and CLEAR
    static task test_part_counters();
      addr_t lines[MAX_CORES][$];
      int other;
      part_setup();
      set_backpressure(80);

      // Misses, then hits on the same lines
      for (int c = 0; c < NUM_CORES; c++)
        for (int i = 0; i < 8; i++) begin
          lines[c].push_back(make_addr(c % NUM_BANKS, 20 + c, 300 + 8 * c + i));
          l2_load(c, lines[c][i]);
        end
      wait_idle();
      part_counters_check("first loads");
      for (int c = 0; c < NUM_CORES; c++) foreach (lines[c][i]) l2_load(c, lines[c][i]);
      wait_idle();
      for (int c = 0; c < NUM_CORES; c++) foreach (lines[(c + 1) % NUM_CORES][i]) l2_load(c, lines[(c + 1) % NUM_CORES][i]);
      wait_idle();
      part_counters_check("hits on own and other partitions' lines");

      // Misses of every core into one set at once replay on set conflicts and are still counted once
      l1_max_out = 4;
      for (int i = 0; i < NUM_WAYS; i++) l2_load(i % NUM_CORES, make_addr(2 % NUM_BANKS, 33, 1500 + i));
      wait_idle();
      for (int i = 0; i < NUM_WAYS; i++) l2_load((i + 1) % NUM_CORES, make_addr(2 % NUM_BANKS, 33, 1500 + i));
      wait_idle();
      l1_max_out = 1;
      part_counters_check("misses and hits of every core in one set");

      // Stores: RD_UNIQUE, WRITE_PARTIAL and UPGRADE on lines the L2 holds in E or M
      store(0, lines[1][0]);
      partial(1, lines[0][1], 64'h0000_0000_0000_00f0);
      load(2, lines[0][2]);
      wait_idle();
      load(3 % NUM_CORES, lines[0][2]);
      wait_idle();
      upgrade(3 % NUM_CORES, lines[0][2]);
      wait_idle();
      for (int c = 0; c < NUM_CORES; c++) flush(c, lines[0][2]);
      flush(0, lines[1][0]);
      wait_idle();
      part_counters_check("stores on present lines");

      // Evictions of partition 0 lines by partition 1 allocations, and the reverse
      other = 1;
      for (int k = 0; k < 4; k++) begin
        fill_set(0, k % NUM_BANKS, 60 + k, 400);
        fill_set(other, k % NUM_BANKS, 70 + k, 500);
      end
      wait_idle();
      for (int k = 0; k < 4; k++) begin
        l2_load(other, make_addr(k % NUM_BANKS, 60 + k, 600));
        l2_load(0, make_addr(k % NUM_BANKS, 70 + k, 600));
      end
      wait_idle();
      part_counters_check("evictions in both directions");

      // A core moved into partition 0 evicts partition 0 lines without counting
      part_core(2, 0);
      fill_set(0, 1 % NUM_BANKS, 80, 700);
      wait_idle();
      l2_load(2, make_addr(1 % NUM_BANKS, 80, 800));
      wait_idle();
      part_core(2, 2);
      part_counters_check("eviction within one partition from two cores");

      // Frozen counters hold
      reg_write(REG_COUNTER_CTRL, 1 << COUNTER_FREEZE_BIT);
      reg_expect(REG_COUNTER_CTRL, 1 << COUNTER_FREEZE_BIT);
      count_model.frozen = 1;
      for (int c = 0; c < NUM_CORES; c++) foreach (lines[c][i]) l2_load(c, lines[c][i]);
      fill_set(0, 2 % NUM_BANKS, 90, 900);
      fill_set(1, 3 % NUM_BANKS, 91, 1000);
      wait_idle();
      l2_load(1, make_addr(2 % NUM_BANKS, 90, 1100));
      l2_load(0, make_addr(3 % NUM_BANKS, 91, 1100));
      wait_idle();
      part_counters_check("frozen");
      reg_write(REG_COUNTER_CTRL, 0);
      count_model.frozen = 0;
      for (int c = 0; c < NUM_CORES; c++) foreach (lines[c][i]) l2_load(c, lines[c][i]);
      wait_idle();
      part_counters_check("running again");

      // Clear every counter, then count from zero
      part_counter_clear();
      reg_expect(REG_COUNTER_CTRL, 0);
      part_counters_check("cleared");
      reg_expect(REG_UMON_DROPS, 0);
      for (int c = 0; c < NUM_CORES; c++) begin
        l2_load(c, lines[c][0]);
        l2_load(c, make_addr(c % NUM_BANKS, 30 + c, 1200 + c));
      end
      wait_idle();
      part_counters_check("after the clear");
      $display("[%0d] counter saturation at 2^32 is not reached: it needs over 4e9 counted requests", cycle);
    endtask

    // Split the ways evenly into one contiguous group per partition
    static function logic [MAX_WAYS-1:0] part_group(int p);
      int size;
      size = NUM_WAYS / NUM_CORES;
      return MAX_WAYS'(((1 << size) - 1) << (size * p));
    endfunction

    // With masks that do not overlap, no allocation evicts another partition's line, also after a mask shrinks
    static task test_part_disjoint();
      longint counts[PART_CNT_KINDS];
      longint hits;
      longint misses;
      int size;
      int kept;
      int sets;
      part_setup();
      set_backpressure(80);
      size = NUM_WAYS / NUM_CORES;
      sets = 4;
      part_ctrl(1, 0);
      for (int p = 0; p < NUM_CORES; p++) part_override(p, 1, part_group(p));
      part_check("disjoint overrides");

      // Core 0 fills its own ways, the others stream through the same sets
      for (int j = 0; j < sets; j++)
        for (int i = 0; i < size; i++) l2_load(0, make_addr(j % NUM_BANKS, 40 + j, 50 + i));
      wait_idle();
      for (int c = 1; c < NUM_CORES; c++)
        for (int i = 0; i < 8 * size; i++)
          for (int j = 0; j < sets; j++) l2_load(c, make_addr(j % NUM_BANKS, 40 + j, 2000 + 100 * c + i));
      wait_idle();
      part_counter_clear();
      for (int j = 0; j < sets; j++)
        for (int i = 0; i < size; i++) l2_load(0, make_addr(j % NUM_BANKS, 40 + j, 50 + i));
      wait_idle();
      part_counts(0, counts);
      expect_int(counts[0], size * sets, "HITS of partition 0 on its own ways after the other partitions streamed");
      expect_int(counts[1], 0, "MISSES of partition 0 on its own ways after the other partitions streamed");
      part_disjoint_no_evictions("streaming into disjoint masks");

      // Shrink partition 0 to half its group: lines in the other half stay valid and no other mask reaches them
      kept = size / 2;
      part_override(0, 1, part_group(0) & ~MAX_WAYS'((1 << kept) - 1));
      part_check("partition 0 shrunk");
      for (int i = 0; i < 4 * size; i++)
        for (int j = 0; j < sets; j++) l2_load(0, make_addr(j % NUM_BANKS, 40 + j, 3000 + i));
      for (int c = 1; c < NUM_CORES; c++)
        for (int i = 0; i < 4 * size; i++)
          for (int j = 0; j < sets; j++) l2_load(c, make_addr(j % NUM_BANKS, 40 + j, 4000 + 100 * c + i));
      wait_idle();
      part_counter_clear();
      for (int j = 0; j < sets; j++)
        for (int i = 0; i < size; i++) l2_load(0, make_addr(j % NUM_BANKS, 40 + j, 50 + i));
      wait_idle();
      part_counts(0, counts);
      hits = counts[0];
      misses = counts[1];
      expect_int(hits + misses, size * sets, "HITS and MISSES of partition 0 on its first lines");
      if (hits < (size - kept) * sets)
        fail($sformatf("partition 0 hit %0d of its %0d first lines after its mask shrank, expected at least the %0d left outside every mask",
                       hits, size * sets, (size - kept) * sets));
      part_disjoint_no_evictions("after the shrink");

      // Random private traffic with stores through the same sets
      l1_max_out = 8;
      for (int c = 0; c < NUM_CORES; c++) begin
        pool[c].delete();
        for (int i = 0; i < 48; i++) pool[c].push_back(make_addr(rnd(NUM_BANKS), 40 + rnd(sets), 6000 + 100 * c + rnd(24)));
        ops_left[c] = 400;
      end
      while (ops_left[0] > 0 && cycle < max_cycles) wait_cycles(100);
      drain();
      part_disjoint_no_evictions("after random private traffic");
    endtask

    static task part_disjoint_no_evictions(string where);
      longint counts[PART_CNT_KINDS];
      for (int p = 0; p < NUM_CORES; p++) begin
        part_counts(p, counts);
        if (counts[2] != 0 || counts[3] != 0)
          fail($sformatf("%s: partition %0d has EVICTED_BY_OTHERS %0d and EVICTED_OTHERS %0d, expected 0 with disjoint masks",
                         where, p, counts[2], counts[3]));
      end
    endtask

    // Lines left outside a shrunk mask stay valid and keep hitting
    static task test_part_shrink_hits();
      longint counts[PART_CNT_KINDS];
      int sets;
      part_setup();
      set_backpressure(80);
      sets = 4;
      for (int j = 0; j < sets; j++)
        for (int i = 0; i < 12; i++) l2_load(0, make_addr(j % NUM_BANKS, 50 + j, 60 + i));
      wait_idle();
      part_ctrl(1, 0);
      part_override(0, 1, MAX_WAYS'(3));
      part_check("partition 0 shrunk to ways 0 and 1");
      part_counter_clear();
      for (int j = 0; j < sets; j++)
        for (int i = 0; i < 12; i++) l2_load(0, make_addr(j % NUM_BANKS, 50 + j, 60 + i));
      wait_idle();
      part_counts(0, counts);
      expect_int(counts[0], 12 * sets, "HITS of partition 0 on its lines outside its new mask");
      expect_int(counts[1], 0, "MISSES of partition 0 on its lines outside its new mask");

      // New lines of partition 0 replace only ways 0 and 1
      part_counter_clear();
      for (int j = 0; j < sets; j++)
        for (int i = 0; i < 6; i++) l2_load(0, make_addr(j % NUM_BANKS, 50 + j, 200 + i));
      wait_idle();
      for (int j = 0; j < sets; j++)
        for (int i = 0; i < 12; i++) l2_load(0, make_addr(j % NUM_BANKS, 50 + j, 60 + i));
      wait_idle();
      part_counts(0, counts);
      expect_int(counts[0] + counts[1], 18 * sets, "HITS and MISSES of partition 0");
      if (counts[0] < 10 * sets)
        fail($sformatf("partition 0 hit %0d times on its 12 lines per set after 6 new lines in ways 0 and 1, expected at least %0d",
                       counts[0], 10 * sets));
      expect_int(counts[3], 0, "EVICTED_OTHERS of partition 0");

      // Another partition hits on them too
      for (int j = 0; j < sets; j++)
        for (int i = 0; i < 12; i++) l2_load(1, make_addr(j % NUM_BANKS, 50 + j, 60 + i));
      wait_idle();
      part_counts(1, counts);
      expect_int(counts[0] + counts[1], 12 * sets, "HITS and MISSES of partition 1 on partition 0 lines");
      if (counts[0] < 10 * sets)
        fail($sformatf("partition 1 hit %0d times on partition 0 lines, expected at least %0d", counts[0], 10 * sets));
    endtask

    // A line keeps the partition that allocated it when another partition hits on it
    static task test_part_owner();
      int sets;
      part_setup();
      sets = 4;
      for (int j = 0; j < sets; j++) fill_set(0, j % NUM_BANKS, 110 + j, 100);
      wait_idle();
      for (int j = 0; j < sets; j++)
        for (int i = 0; i < NUM_WAYS; i++) l2_load(1, make_addr(j % NUM_BANKS, 110 + j, 100 + i));
      wait_idle();
      part_counters_check("partition 1 hits on every line of partition 0");
      for (int j = 0; j < sets; j++) l2_load(0, make_addr(j % NUM_BANKS, 110 + j, 200));
      wait_idle();
      part_counters_check("partition 0 allocates in sets of its own lines");
    endtask

    // Overrides, the FALLBACK flags and CTRL.PART_EN clear
    static task test_part_override();
      logic [MAX_WAYS-1:0] top;
      logic [MAX_WAYS-1:0] ways;
      part_setup();
      top = MAX_WAYS'(1) << (NUM_WAYS - 1);

      // Mask bits above the ways read zero
      part_override(0, 1, 16'hffff);
      reg_expect(REG_PART_OVERRIDE_BASE, (1 << OVERRIDE_EN_BIT) | 32'(part_all_ways()));
      part_check("override set with PART_EN clear");

      part_ctrl(1, 0);
      part_override(0, 1, 16'h000f);
      part_override(1, 1, '0);
      part_override(2, 1, top);
      part_check("overrides, one of them empty");
      ways = part_all_ways() & ~top;
      part_ways(NUM_BANKS - 1, ways);
      part_check("the override of partition 2 leaves no way in the last bank");

      // Flags clear while PART_EN is clear
      part_ctrl(0, 0);
      part_check("PART_EN clear");
      part_ctrl(1, 1);
      part_check("PART_EN set again");

      // Computed masks stand in for the empty overrides after an epoch
      for (int c = 0; c < NUM_CORES; c++) part_pattern(c, 1, 2 + 2 * c, 32 * NUM_BANKS, 2);
      wait_idle();
      part_epoch_now();
      part_check("after an epoch");
      part_override(1, 1, 16'h0030);
      part_check("partition 1 override usable");
      part_override(1, 0, 16'h0030);
      part_override(2, 0, top);
      part_check("overrides of partitions 1 and 2 off");
      part_ways(NUM_BANKS - 1, part_all_ways());
      part_check("every way enabled again");

      // Ways that leave allocation while the monitors are off also leave the computed masks
      part_ctrl(1, 0);
      ways = part_all_ways() & ~part_model.computed_mask(0, 1);
      part_ways(0, ways);
      part_check("the computed ways of partition 1 disabled in bank 0 with the monitors off");
      part_ways(0, part_all_ways());
      part_check("every way enabled again with the monitors off");
      part_ctrl(1, 1);

      // Traffic under the overrides, checked by the scoreboard
      part_override(2, 1, top);
      for (int c = 0; c < NUM_CORES; c++) begin
        make_pool(c, 48, 4, 24, 5000 + 100 * c);
        ops_left[c] = 400;
      end
      while (ops_left[0] > 0 && cycle < max_cycles) wait_cycles(100);
      drain();
    endtask

    // Fewer enabled ways than partitions
    static task test_part_few_ways();
      logic [MAX_WAYS-1:0] ways;
      part_setup();
      part_ctrl(1, 1);
      for (int c = 0; c < NUM_CORES; c++) part_pattern(c, 1, 1 + c, 16 * NUM_BANKS, 2);
      wait_idle();
      part_epoch_now();
      part_check("first epoch, every way enabled");

      // Spread NUM_CORES - 1 enabled ways over bank 0
      ways = '0;
      for (int i = 0; i < NUM_CORES - 1; i++) ways[(3 * i + 1) % NUM_WAYS] = 1'b1;
      part_ways(0, ways);
      part_check("fewer ways than partitions in bank 0");

      // Traffic in bank 0 under one-way masks, checked by the scoreboard
      set_backpressure(80);
      for (int c = 0; c < NUM_CORES; c++) begin
        pool[c].delete();
        for (int i = 0; i < 24; i++) pool[c].push_back(make_addr(0, rnd(4), 100 * c + rnd(8)));
        ops_left[c] = 150;
      end
      while (ops_left[0] > 0 && cycle < max_cycles) wait_cycles(100);
      drain();
      part_epoch_now();
      part_check("epoch with fewer ways than partitions");

      // One enabled way left
      part_ways(0, MAX_WAYS'(1) << (NUM_WAYS - 2));
      part_check("one way in bank 0");
      for (int c = 0; c < NUM_CORES; c++) for (int i = 0; i < 6; i++) l2_load(c, make_addr(0, 2, 100 * c + i));
      wait_idle();
      part_ways(0, part_all_ways());
      part_check("every way enabled again");
      part_epoch_now();
      part_check("last epoch");
    endtask

    // Check that the computed masks of every bank split its enabled ways in partition order
    static task part_check_shape(string where);
      logic [31:0] mask;
      logic [31:0] enabled;
      logic [MAX_WAYS-1:0] covered;
      int last_rank;
      int rank;
      for (int b = 0; b < NUM_BANKS; b++) begin
        reg_read(REG_WAY_ENABLE_BASE + WAY_ENABLE_STRIDE * b, enabled);
        covered = '0;
        last_rank = -1;
        for (int p = 0; p < NUM_CORES; p++) begin
          reg_read(REG_EFF_MASK_BASE + EFF_MASK_BANK_STRIDE * b + EFF_MASK_STRIDE * p, mask);
          if (mask == 0 || (mask & ~enabled) != 0 || (MAX_WAYS'(mask) & covered) != '0)
            fail($sformatf("%s: EFF_MASK[%0d][%0d] %h is empty, outside the enabled ways %h or overlaps %h", where, b, p, mask,
                           enabled, covered));
          rank = 0;
          for (int w = 0; w < NUM_WAYS; w++) begin
            if (mask[w]) begin
              if (rank != last_rank + 1)
                fail($sformatf("%s: EFF_MASK[%0d][%0d] %h is not the next run of enabled ways", where, b, p, mask));
              last_rank = rank;
            end
            if (enabled[w]) rank++;
          end
          covered |= MAX_WAYS'(mask);
        end
        if (covered != MAX_WAYS'(enabled))
          fail($sformatf("%s: the masks of bank %0d cover %h, not the enabled ways %h", where, b, covered, enabled));
      end
    endtask

    // Check that every mask is the bank's enabled ways and no FALLBACK flag is set
    static task part_check_enabled(string where);
      logic [31:0] enabled;
      logic [31:0] mask;
      logic [31:0] status;
      wait_cycles(80);
      for (int b = 0; b < NUM_BANKS; b++) begin
        reg_read(REG_WAY_ENABLE_BASE + WAY_ENABLE_STRIDE * b, enabled);
        for (int p = 0; p < NUM_CORES; p++) begin
          reg_read(REG_EFF_MASK_BASE + EFF_MASK_BANK_STRIDE * b + EFF_MASK_STRIDE * p, mask);
          if (mask != enabled) fail($sformatf("%s: EFF_MASK[%0d][%0d] reads %h, expected the enabled ways %h", where, b, p, mask, enabled));
        end
      end
      reg_read(REG_PART_STATUS, status);
      if (status[PART_STATUS_FALLBACK_LSB +: PART_STATUS_FALLBACK_W] != 0)
        fail($sformatf("%s: PART_STATUS.FALLBACK reads %b, expected 0", where, status[PART_STATUS_FALLBACK_LSB +: PART_STATUS_FALLBACK_W]));
    endtask

    // CTRL.PART_EN toggled under random traffic with epochs running
    static task test_part_toggle();
      logic [31:0] snapshot[MAX_BANKS][MAX_CORES];
      logic [31:0] value;
      logic [31:0] status;
      int epochs_seen;
      part_setup();
      part_watch = 0;
      l1_max_out = 32;
      set_backpressure(80);
      for (int c = 0; c < NUM_CORES; c++) begin
        make_pool(c, 64, 8, 12 + 4 * c, 100 * c);
        ops_left[c] = 100000;
      end
      part_ctrl(1, 1);
      reg_write(REG_PART_EPOCH, EPOCH_MIN);
      part_override(NUM_CORES - 1, 1, '0);
      for (int round = 0; round < 3; round++) begin
        wait_cycles(3000);

        // Take the masks where no epoch can end for a while
        reg_write(REG_PART_EPOCH, 8 * EPOCH_MIN);
        wait_cycles(100);
        part_check_shape($sformatf("round %0d", round));
        for (int b = 0; b < NUM_BANKS; b++)
          for (int p = 0; p < NUM_CORES; p++) reg_read(REG_EFF_MASK_BASE + EFF_MASK_BANK_STRIDE * b + EFF_MASK_STRIDE * p, snapshot[b][p]);
        reg_read(REG_PART_STATUS, status);
        epochs_seen = status[PART_STATUS_EPOCHS_LSB +: PART_STATUS_EPOCHS_W];
        if (status[PART_STATUS_FALLBACK_LSB +: PART_STATUS_FALLBACK_W] != (8'(1) << (NUM_CORES - 1)))
          fail($sformatf("round %0d: PART_STATUS.FALLBACK reads %b, expected only the empty override of partition %0d", round,
                         status[PART_STATUS_FALLBACK_LSB +: PART_STATUS_FALLBACK_W], NUM_CORES - 1));

        // Clear PART_EN: enabled ways everywhere, and no allocation runs
        part_ctrl(0, 1);
        reg_write(REG_PART_EPOCH, EPOCH_MIN);
        part_check_enabled($sformatf("round %0d, PART_EN clear", round));
        wait_cycles(3 * EPOCH_MIN);
        reg_read(REG_PART_STATUS, status);
        if (status[PART_STATUS_EPOCHS_LSB +: PART_STATUS_EPOCHS_W] != epochs_seen)
          fail($sformatf("round %0d: EPOCHS went from %0d to %0d while PART_EN was clear", round, epochs_seen,
                         status[PART_STATUS_EPOCHS_LSB +: PART_STATUS_EPOCHS_W]));

        // Set it again: the last computed masks come back
        reg_write(REG_PART_EPOCH, 8 * EPOCH_MIN);
        part_ctrl(1, 1);
        wait_cycles(100);
        for (int b = 0; b < NUM_BANKS; b++)
          for (int p = 0; p < NUM_CORES; p++) begin
            reg_read(REG_EFF_MASK_BASE + EFF_MASK_BANK_STRIDE * b + EFF_MASK_STRIDE * p, value);
            if (value != snapshot[b][p])
              fail($sformatf("round %0d: EFF_MASK[%0d][%0d] is %h after PART_EN was set again, expected the last computed %h",
                             round, b, p, value, snapshot[b][p]));
          end
        reg_write(REG_PART_EPOCH, EPOCH_MIN);
        $display("[%0d] round %0d: PART_EN cleared and set under traffic, %0d epochs so far", cycle, round, epochs_seen);
      end
      if (epochs_seen == 0) fail("no epoch allocation ran under traffic");
      drain();
    endtask

    // Bursts to sampled sets in every bank at once overflow the monitor queue
    static task test_part_umon_drops();
      logic [31:0] drops;
      part_setup();
      part_ctrl(0, 1);
      for (int c = 0; c < NUM_CORES; c++) begin
        pool[c].delete();
        for (int b = 0; b < NUM_BANKS; b++)
          for (int j = 0; j < SETS_PER_BANK / sample_stride(); j++)
            for (int i = 0; i < 2; i++) pool[c].push_back(sampled_addr(b, j, 1 + 32 * c + i));
        foreach (pool[c][i]) l2_load(c, pool[c][i]);
      end
      wait_idle();
      reg_read(REG_UMON_DROPS, drops);
      $display("[%0d] %0d monitor events dropped while the L2 was filled", cycle, drops);

      // Hits from every core at full rate
      set_backpressure(100);
      l1_max_out = 32;
      log_events = 0;
      load_pct = 100;
      partial_pct = 0;
      issue_pct = 100;
      for (int c = 0; c < NUM_CORES; c++) ops_left[c] = 3000;
      while (ops_left[0] > 0 && cycle < max_cycles) wait_cycles(100);
      drain();
      reg_read(REG_UMON_DROPS, drops);
      $display("[%0d] %0d monitor events dropped of %0d demand accesses to sampled sets", cycle, drops,
               part_model.sampled_accesses);
      if (drops == 0) fail("UMON_DROPS is 0 after bursts of hits to sampled sets in every bank");
      if (drops > part_model.sampled_accesses)
        fail($sformatf("UMON_DROPS %0d is above the %0d demand accesses to sampled sets", drops, part_model.sampled_accesses));
      part_counter_clear();
      reg_expect(REG_UMON_DROPS, 0);
    endtask

    // Hit rate of the victim partition over a window after the masks have settled
    static task isolation_run(bit aggressor, output real rate, output longint hits, output longint misses);
      int victim;
      int attacker;
      int stride;
      int sets;
      longint counts[PART_CNT_KINDS];
      string masks;
      victim = 1;
      attacker = 3;
      part_setup();
      part_watch = 0;
      log_events = 0;
      set_backpressure(100);
      load_pct = 100;
      partial_pct = 0;
      issue_pct = 100;
      l1_max_out = 16;
      part_ctrl(1, 1);
      reg_write(REG_PART_EPOCH, 4 * EPOCH_MIN);

      // Four lines in each of 8 sets per bank for the victim, new lines in the same sets for the aggressor
      stride = (SETS_PER_BANK > 8) ? SETS_PER_BANK / 8 : 1;
      sets = SETS_PER_BANK / stride;
      pool[victim].delete();
      for (int b = 0; b < NUM_BANKS; b++)
        for (int s = 0; s < sets; s++)
          for (int i = 0; i < 4; i++) pool[victim].push_back(make_addr(b, s * stride, 10 + i));
      pool[attacker].delete();
      for (int i = 0; i < 40000; i++)
        pool[attacker].push_back(make_addr(rnd(NUM_BANKS), rnd(sets) * stride, 5000 + rnd(1 << 20)));
      $display("[%0d] victim core %0d: %0d lines, 4 per set, one load every %0d cycles; aggressor core %0d %s", cycle, victim,
               pool[victim].size(), ISOLATION_GAP, attacker, aggressor ? "streaming" : "idle");

      // Settle over several epochs: the victim reuses each line only after many aggressor fills in its set
      if (aggressor) ops_left[attacker] = 100000000;
      foreach (pool[victim][i]) load(victim, pool[victim][i]);
      isolation_victim_loads(victim, 600);
      wait_victim(victim);
      part_counter_clear();

      // Measure
      isolation_victim_loads(victim, 600);
      wait_victim(victim);
      reg_write(REG_COUNTER_CTRL, 1 << COUNTER_FREEZE_BIT);
      part_counts(victim, counts);
      reg_write(REG_COUNTER_CTRL, 0);
      hits = counts[0];
      misses = counts[1];
      rate = (hits + misses > 0) ? real'(hits) / real'(hits + misses) : 0.0;
      part_read_masks(0, masks);
      $display("[%0d] victim hit rate %0.4f (%0d hits, %0d misses), masks of bank 0:%s", cycle, rate, hits, misses, masks);

      // The measure assumes that the victim's working set fits its ways
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic [31:0] mask;
        reg_read(REG_EFF_MASK_BASE + EFF_MASK_BANK_STRIDE * b + EFF_MASK_STRIDE * victim, mask);
        if ($countones(mask) < 4)
          fail($sformatf("the victim's partition has %0d ways in bank %0d (mask %h), fewer than its 4 lines per set",
                         $countones(mask), b, mask));
      end
      drain();
    endtask

    // Queue random loads of the victim's lines with a pause after each
    static function void isolation_victim_loads(int victim, int count);
      for (int i = 0; i < count; i++) begin
        load(victim, pool[victim][rnd(pool[victim].size())]);
        pause(victim, ISOLATION_GAP);
      end
    endfunction

    static task wait_victim(int victim);
      while ((cmd_q[victim].size() > 0 || l1_busy[victim] > 0) && cycle < max_cycles) wait_cycles(100);
    endtask

    // Read the effective masks of a bank as text
    static task part_read_masks(int b, output string text);
      logic [31:0] mask;
      text = "";
      for (int p = 0; p < NUM_CORES; p++) begin
        reg_read(REG_EFF_MASK_BASE + EFF_MASK_BANK_STRIDE * b + EFF_MASK_STRIDE * p, mask);
        text = {text, $sformatf(" %h", mask[NUM_WAYS-1:0])};
      end
    endtask

    // Requirement 3: the victim's hit rate with a streaming aggressor on core 3, over its rate alone
    static task test_part_isolation();
      real alone;
      real shared;
      real ratio;
      longint hits;
      longint misses;
      isolation_run(0, alone, hits, misses);
      if (hits + misses < 300) fail($sformatf("victim made only %0d counted requests alone", hits + misses));
      isolation_run(1, shared, hits, misses);
      if (hits + misses < 300) fail($sformatf("victim made only %0d counted requests with the aggressor", hits + misses));
      ratio = (alone > 0.0) ? shared / alone : 0.0;
      $display("FIGURE isolation_ratio: %0.4f (victim hit rate %0.4f with a streaming aggressor on core 3, %0.4f alone; target at least 0.98)",
               ratio, shared, alone);
      if (ratio < 0.98) fail($sformatf("isolation ratio %0.4f is below 0.98", ratio));
    endtask

    // Reset values, field widths and absent indices of the partitioning registers
    static task test_part_regs();
      reset_dut();
      reg_expect(REG_CTRL, 0);
      reg_expect(REG_PART_EPOCH, EPOCH_RESET);
      reg_expect(REG_PART_STATUS, 0);
      reg_expect(REG_UMON_DROPS, 0);
      reg_expect(REG_COUNTER_CTRL, 0);
      for (int p = 0; p < MAX_CORES; p++) begin
        reg_expect(REG_CORE_PART_BASE + CORE_PART_STRIDE * p, (p < NUM_CORES) ? p : 0);
        reg_expect(REG_PART_OVERRIDE_BASE + PART_OVERRIDE_STRIDE * p, 0);
        reg_expect(REG_PART_FLOOR_BASE + PART_FLOOR_STRIDE * p, (p < NUM_CORES) ? 32'(FLOOR_RESET) : 0);
        for (int k = 0; k < PART_CNT_KINDS; k++) reg_expect(REG_PART_COUNTER_BASE + PART_COUNTER_STRIDE * p + 4 * k, 0);
        for (int b = 0; b < MAX_BANKS; b++)
          reg_expect(REG_EFF_MASK_BASE + EFF_MASK_BANK_STRIDE * b + EFF_MASK_STRIDE * p,
                     (p < NUM_CORES && b < NUM_BANKS) ? 32'(part_all_ways()) : 0);
      end

      // Written values read back within their fields, and absent indices stay zero
      reg_write(REG_CTRL, 32'hffff_ffff);
      reg_expect(REG_CTRL, 32'h3);
      reg_write(REG_CTRL, 0);
      for (int p = 0; p < MAX_CORES; p++) begin
        reg_write(REG_CORE_PART_BASE + CORE_PART_STRIDE * p, (p + 1) % NUM_CORES);
        reg_expect(REG_CORE_PART_BASE + CORE_PART_STRIDE * p, (p < NUM_CORES) ? (p + 1) % NUM_CORES : 0);
        reg_write(REG_CORE_PART_BASE + CORE_PART_STRIDE * p, NUM_CORES);
        reg_expect(REG_CORE_PART_BASE + CORE_PART_STRIDE * p, (p < NUM_CORES) ? (p + 1) % NUM_CORES : 0);
        reg_write(REG_CORE_PART_BASE + CORE_PART_STRIDE * p, p);
        reg_write(REG_PART_OVERRIDE_BASE + PART_OVERRIDE_STRIDE * p, 32'hffff_ffff);
        reg_expect(REG_PART_OVERRIDE_BASE + PART_OVERRIDE_STRIDE * p,
                   (p < NUM_CORES) ? ((1 << OVERRIDE_EN_BIT) | 32'(part_all_ways())) : 0);
        reg_write(REG_PART_OVERRIDE_BASE + PART_OVERRIDE_STRIDE * p, 0);
        reg_write(REG_PART_FLOOR_BASE + PART_FLOOR_STRIDE * p, 32'hffff_ffe0 | p);
        reg_expect(REG_PART_FLOOR_BASE + PART_FLOOR_STRIDE * p, (p < NUM_CORES) ? p : 0);
      end
      reg_write(REG_PART_EPOCH, 32'h1234_5678);
      reg_expect(REG_PART_EPOCH, 32'h1234_5678);

      // Read-only registers ignore writes
      reg_write(REG_PART_STATUS, 32'hffff_ffff);
      reg_expect(REG_PART_STATUS, 0);
      reg_write(REG_UMON_DROPS, 32'hffff_ffff);
      reg_expect(REG_UMON_DROPS, 0);
      reg_write(REG_EFF_MASK_BASE, 0);
      reg_expect(REG_EFF_MASK_BASE, 32'(part_all_ways()));
      reg_write(REG_PART_COUNTER_BASE, 32'hffff_ffff);
      reg_expect(REG_PART_COUNTER_BASE, 0);
      reg_write(REG_COUNTER_CTRL, 32'hffff_ffff);
      reg_expect(REG_COUNTER_CTRL, 1 << COUNTER_FREEZE_BIT);
      reg_write(REG_COUNTER_CTRL, 0);
    endtask

    // Wait for the next epoch allocation and return the cycles since a start cycle, or -1
    static task part_epoch_wait(longint start, int limit, output longint elapsed);
      logic [31:0] status;
      int first;
      reg_read(REG_PART_STATUS, status);
      first = status[PART_STATUS_EPOCHS_LSB +: PART_STATUS_EPOCHS_W];
      elapsed = -1;
      while (cycle - start < limit) begin
        reg_read(REG_PART_STATUS, status);
        if (status[PART_STATUS_EPOCHS_LSB +: PART_STATUS_EPOCHS_W] != first) begin
          elapsed = cycle - start;
          return;
        end
      end
    endtask

    // Epoch length, its minimum, the restart on a write, and epochs that need both enables
    static task test_part_epoch_len();
      logic [31:0] status;
      longint start;
      longint elapsed;
      part_setup();
      part_ctrl(1, 1);

      // A length below the minimum acts as the minimum
      reg_write(REG_PART_EPOCH, 10);
      start = cycle - 3;
      part_epoch_wait(start, 4 * EPOCH_MIN, elapsed);
      reg_write(REG_PART_EPOCH, PART_LONG_EPOCH);
      $display("[%0d] first epoch of length 10 counted %0d cycles after the write", cycle, elapsed);
      if (elapsed < EPOCH_MIN - 8 || elapsed > EPOCH_MIN + 100)
        fail($sformatf("an epoch written as 10 cycles ended %0d cycles after the write, expected %0d plus the allocation",
                       elapsed, EPOCH_MIN));

      // A write restarts the epoch
      reg_write(REG_PART_EPOCH, 3000);
      wait_cycles(2000);
      reg_write(REG_PART_EPOCH, 3000);
      start = cycle - 3;
      part_epoch_wait(start, 6000, elapsed);
      reg_write(REG_PART_EPOCH, PART_LONG_EPOCH);
      $display("[%0d] epoch of 3000 cycles written twice counted %0d cycles after the second write", cycle, elapsed);
      if (elapsed < 3000 - 8 || elapsed > 3000 + 100)
        fail($sformatf("an epoch of 3000 cycles ended %0d cycles after it was written again, expected 3000 plus the allocation",
                       elapsed));

      // No allocation is counted without both enables
      for (int mode = 0; mode < 2; mode++) begin
        part_ctrl(mode == 0, mode == 1);
        reg_write(REG_PART_EPOCH, EPOCH_MIN);
        start = cycle;
        part_epoch_wait(start, 3 * EPOCH_MIN, elapsed);
        if (elapsed >= 0)
          fail($sformatf("an epoch allocation was counted with CTRL.PART_EN %0d and CTRL.UMON_EN %0d", mode == 0, mode == 1));
      end
      reg_write(REG_PART_EPOCH, PART_LONG_EPOCH);
      part_ctrl(1, 1);
      reg_read(REG_PART_STATUS, status);
      expect_int(status[PART_STATUS_EPOCHS_LSB +: PART_STATUS_EPOCHS_W], 2, "PART_STATUS.EPOCHS");
    endtask

    static task run(string name, output bit found);
      found = 1;
      case (name)
        "part_regs": test_part_regs();
        "part_alloc": test_part_alloc();
        "part_epoch_len": test_part_epoch_len();
        "part_counters": test_part_counters();
        "part_disjoint": test_part_disjoint();
        "part_shrink_hits": test_part_shrink_hits();
        "part_owner": test_part_owner();
        "part_override": test_part_override();
        "part_few_ways": test_part_few_ways();
        "part_toggle": test_part_toggle();
        "part_umon_drops": test_part_umon_drops();
        "part_isolation": test_part_isolation();
        default: found = 0;
      endcase
    endtask
  endclass

  // Find the test in this group
  task automatic run_test_part(string name, output bit found);
    lt_tests_part::run(name, found);
  endtask
