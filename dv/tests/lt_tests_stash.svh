// Top-level tests: stashing of I/O writes

  class lt_tests_stash extends lt_tb_steps;
    // Pick line g of a test, in a bank and set of its own while g is below the number of sets
    static function addr_t stash_line(int g, int tag_base = 50);
      return make_addr(g % NUM_BANKS, (g / NUM_BANKS) % SETS_PER_BANK, tag_base + g);
    endfunction

    static function logic [7:0] all_parts();
      return 8'((1 << NUM_CORES) - 1);
    endfunction

    // Wait for the COMP_ACK of the fill that follows a stash
    static task wait_filled(addr_t a, longint since, int limit = 3000);
      int waited;
      waited = 0;
      while (event_cycle("COMP_ACK", a, -1, since) < 0 && waited < limit) begin
        @(posedge clk);
        waited++;
      end
      if (event_cycle("COMP_ACK", a, -1, since) < 0)
        fail($sformatf("line %h stashed at cycle %0d not filled within %0d cycles", a, since, limit));
    endtask

    static task part_counter(int part, int kind, output longint value);
      logic [31:0] data;
      reg_read(REG_PART_COUNTER_BASE + PART_COUNTER_STRIDE * part + 4 * kind, data);
      value = data;
    endtask

    static task expect_stash_counts(int part, longint filled, longint present, longint dropped, string when);
      longint f;
      longint p;
      longint d;
      stash_counts(part, f, p, d);
      if (f != filled || p != present || d != dropped)
        fail($sformatf("stash counters of partition %0d %s: filled %0d, present %0d, dropped %0d, expected %0d, %0d, %0d",
                       part, when, f, p, d, filled, present, dropped));
    endtask

    // Give each partition ways of its own, so a fill into the wrong partition's ways shows
    static task own_ways();
      int k;
      k = (NUM_WAYS / NUM_CORES > 0) ? NUM_WAYS / NUM_CORES : 1;
      reg_write(REG_CTRL, 1 << CTRL_PART_EN);
      for (int p = 0; p < NUM_CORES; p++)
        reg_write(REG_PART_OVERRIDE_BASE + PART_OVERRIDE_STRIDE * p,
                  (1 << OVERRIDE_EN_BIT) | ((((1 << k) - 1) << ((p * k) % NUM_WAYS)) & ((1 << NUM_WAYS) - 1)));
    endtask

    // Stash lines into every partition, then read them from the partition's core: every read hits
    static task test_stash_each_part();
      int lines;
      addr_t line_of[MAX_CORES][$];
      longint since;
      longint reads_before;
      longint hits[MAX_CORES];
      longint misses[MAX_CORES];
      longint value;
      longint checks_before;
      reset_dut();
      evict_mode = 0;
      lines = (NUM_BANKS * SETS_PER_BANK) / NUM_CORES;
      if (lines > 8) lines = 8;
      own_ways();
      stash_enable(8'hff);
      reg_expect(REG_STASH_CTRL, all_parts());

      // Stash each line and wait for its fill, one at a time
      for (int p = 0; p < NUM_CORES; p++)
        for (int i = 0; i < lines; i++) begin
          addr_t a;
          a = stash_line(p * lines + i);
          line_of[p].push_back(a);
          since = cycle;
          stash(a, p);
          wait_filled(a, since);
        end
      $display("[%0d] %0d lines stashed into each of %0d partitions and filled", cycle, lines, NUM_CORES);
      stash_settle();
      expect_int(home.model.stash_reads, NUM_CORES * lines, "READ_SHARED requests after a stash");
      for (int p = 0; p < NUM_CORES; p++) begin
        expect_stash_counts(p, lines, 0, 0, "after the stashes");
        part_counter(p, 0, hits[p]);
        part_counter(p, 1, misses[p]);
        expect_int(hits[p], 0, $sformatf("HITS of partition %0d after fills only", p));
        expect_int(misses[p], 0, $sformatf("MISSES of partition %0d after fills only", p));
      end
      stash_check_sums();

      // Read every line from the core of its partition
      reads_before = home.model.reads_accepted;
      checks_before = ref_model.value_checks;
      for (int p = 0; p < NUM_CORES; p++) foreach (line_of[p][i]) load(p, line_of[p][i]);
      wait_idle();
      expect_int(home.model.reads_accepted - reads_before, 0, "fabric reads for the stashed lines");
      expect_int(ref_model.value_checks - checks_before, NUM_CORES * lines, "reads checked against the I/O data");
      for (int p = 0; p < NUM_CORES; p++) begin
        part_counter(p, 0, value);
        expect_int(value - hits[p], lines, $sformatf("HITS of partition %0d for its stashed lines", p));
        part_counter(p, 1, value);
        expect_int(value - misses[p], 0, $sformatf("MISSES of partition %0d for its stashed lines", p));
      end
      if (stash_installs_checked != NUM_CORES * lines)
        fail($sformatf("%0d of %0d fills checked inside their partition's mask", stash_installs_checked,
                       NUM_CORES * lines));
      $display("[%0d] %0d stashed lines read, every read an L2 hit with the I/O data", cycle, NUM_CORES * lines);
    endtask

    // With STASH_CTRL clear every stash is dropped and counted, and no READ follows
    static task test_stash_disabled();
      int lines;
      reset_dut();
      reg_expect(REG_STASH_CTRL, 0);
      lines = 4;
      for (int p = 0; p < NUM_CORES; p++)
        for (int i = 0; i < lines; i++) stash(stash_line(p * lines + i), p);
      stash_settle();
      expect_int(home.model.reads_accepted, 0, "fabric reads after stashes to disabled partitions");
      for (int p = 0; p < NUM_CORES; p++) expect_stash_counts(p, 0, 0, lines, "with STASH_CTRL clear");
      stash_check_sums("with STASH_CTRL clear");

      // Enable partition 0 alone
      stash_enable(8'h01);
      for (int p = 0; p < NUM_CORES; p++) stash(stash_line(p * lines, 200), p);
      stash_settle();
      expect_int(home.model.reads_accepted, 1, "fabric reads after one enabled stash");
      expect_stash_counts(0, 1, 0, lines, "with partition 0 enabled");
      for (int p = 1; p < NUM_CORES; p++) expect_stash_counts(p, 0, 0, lines + 1, "with partition 0 enabled");
      stash_check_sums();
    endtask

    // A stash to a partition the configuration lacks is answered I, logged as a protocol error and counted nowhere
    static task test_stash_bad_part();
      addr_t a;
      addr_t b;
      logic [31:0] info;
      logic [31:0] want;
      int first_id;
      reset_dut();
      stash_enable(8'hff);
      if (NUM_CORES >= MAX_CORES) begin
        $display("every partition that fab_snp_part can name exists at %0d cores, nothing to test", NUM_CORES);
        return;
      end
      a = stash_line(0);
      b = stash_line(1);
      stash(a, NUM_CORES);
      first_id = home.model.stash_last[a].id;
      wait_cycles(20);
      reg_expect(REG_PROT_ERR_STATUS, 1 << PROT_STASH_BAD_PART, 32'h1f);
      want = (1 << PROT_INFO_VALID_BIT) | (PROT_STASH_BAD_PART << PROT_INFO_CAUSE_LSB) | first_id;
      reg_expect(REG_PROT_ERR_INFO, want);
      reg_expect(REG_IRQ_STATUS, 1 << IRQ_PROTOCOL, 1 << IRQ_PROTOCOL);

      // Send a second one, which leaves the first in PROT_ERR_INFO
      stash(b, MAX_CORES - 1);
      wait_cycles(20);
      reg_expect(REG_PROT_ERR_STATUS, 1 << PROT_STASH_BAD_PART, 32'h1f);
      reg_expect(REG_PROT_ERR_INFO, want);
      stash_settle();
      expect_int(home.model.reads_accepted, 0, "fabric reads after stashes to missing partitions");
      for (int p = 0; p < MAX_CORES; p++) expect_stash_counts(p, 0, 0, 0, "after stashes to missing partitions");

      // Clear the error, then a stash to an existing partition works
      reg_write(REG_PROT_ERR_STATUS, 1 << PROT_STASH_BAD_PART);
      reg_write(REG_IRQ_STATUS, 1 << IRQ_PROTOCOL);
      reg_expect(REG_PROT_ERR_STATUS, 0, 32'h1f);
      reg_read(REG_PROT_ERR_INFO, info);
      if (info[PROT_INFO_VALID_BIT]) fail("PROT_ERR_INFO.VALID still set after PROT_ERR_STATUS was cleared");
      stash(a, 0);
      stash_settle();
      expect_stash_counts(0, 1, 0, 0, "after a stash to partition 0");
      reg_expect(REG_PROT_ERR_STATUS, 0, 32'h1f);
      stash_check_sums();
    endtask

    // FREEZE holds the stash counters and CLEAR zeroes them
    static task test_stash_counters_freeze();
      int n;
      reset_dut();
      stash_enable(all_parts());
      n = 0;
      for (int p = 0; p < NUM_CORES; p++) stash(stash_line(n++), p);
      stash_settle();
      for (int p = 0; p < NUM_CORES; p++) begin
        expect_stash_counts(p, 1, 0, 0, "before the freeze");
        reg_expect(REG_STASH_COUNTER_BASE + STASH_COUNTER_STRIDE * p + 12, 0);
      end

      // Freeze, then fill and drop with nothing counted
      reg_write(REG_COUNTER_CTRL, 1 << COUNTER_FREEZE_BIT);
      reg_expect(REG_COUNTER_CTRL, 1 << COUNTER_FREEZE_BIT);
      stash_enable(8'h01);
      for (int p = 0; p < NUM_CORES; p++) stash(stash_line(n++), p);
      stash_settle();
      for (int p = 0; p < NUM_CORES; p++) expect_stash_counts(p, 1, 0, 0, "while frozen");

      // Thaw, and count on from the held values
      reg_write(REG_COUNTER_CTRL, 0);
      for (int p = 0; p < NUM_CORES; p++) stash(stash_line(n++), p);
      stash_settle();
      expect_stash_counts(0, 2, 0, 0, "after the freeze");
      for (int p = 1; p < NUM_CORES; p++) expect_stash_counts(p, 1, 0, 1, "after the freeze");

      // Clear every counter, then count again from zero
      reg_write(REG_COUNTER_CTRL, 1 << COUNTER_CLEAR_BIT);
      for (int p = 0; p < MAX_CORES; p++) expect_stash_counts(p, 0, 0, 0, "after CLEAR");

      // Check the fourth word of each partition's block, which reads zero
      for (int p = 0; p < MAX_CORES; p++) reg_expect(REG_STASH_COUNTER_BASE + STASH_COUNTER_STRIDE * p + 12, 0);
      stash_enable(all_parts());
      for (int p = 0; p < NUM_CORES; p++) stash(stash_line(n++), p);
      stash_settle();
      for (int p = 0; p < NUM_CORES; p++) expect_stash_counts(p, 1, 0, 0, "after CLEAR and one stash");
      stash_check_sums();
    endtask

    // Check that a fill is no demand access. Its victim of another partition is counted, and HITS, MISSES and the
    // monitors do not move
    static task test_stash_not_demand();
      addr_t a;
      addr_t b;
      int set;
      longint since;
      longint first[2][4];
      longint last[2][4];
      logic [31:0] drops;
      logic [1023:0] row;
      int changed;
      reset_dut();
      evict_mode = 0;
      set = SHADOW_STRIDE;
      a = make_addr(0, set, 70);
      b = make_addr(0, set, 71);

      // Give partitions 0 and 1 way 0 alone, with the monitors on and no epoch
      reg_write(REG_PART_EPOCH, 32'hffff_ffff);
      reg_write(REG_CTRL, (1 << CTRL_PART_EN) | (1 << CTRL_UMON_EN));
      reg_write(REG_PART_OVERRIDE_BASE, (1 << OVERRIDE_EN_BIT) | 1);
      reg_write(REG_PART_OVERRIDE_BASE + PART_OVERRIDE_STRIDE, (1 << OVERRIDE_EN_BIT) | 1);
      stash_enable(all_parts());
      load(0, a);
      wait_idle();
      wait_cycles(20);

      // Stash a line of the same set into partition 1, whose only way holds core 0's line
      shadow_snapshot();
      for (int p = 0; p < 2; p++) for (int k = 0; k < 4; k++) part_counter(p, k, first[p][k]);
      reg_read(REG_UMON_DROPS, drops);
      since = cycle;
      stash(b, 1);
      wait_filled(b, since);
      wait_idle();
      for (int p = 0; p < 2; p++) for (int k = 0; k < 4; k++) part_counter(p, k, last[p][k]);
      expect_int(last[1][0] - first[1][0], 0, "HITS of partition 1 after its fill");
      expect_int(last[1][1] - first[1][1], 0, "MISSES of partition 1 after its fill");
      expect_int(last[0][2] - first[0][2], 1, "EVICTED_BY_OTHERS of partition 0 after partition 1's fill took its line");
      expect_int(last[1][3] - first[1][3], 1, "EVICTED_OTHERS of partition 1 after its fill took partition 0's line");
      expect_int(last[0][0] - first[0][0] + last[0][1] - first[0][1], 0, "HITS and MISSES of partition 0");
      expect_int(ref_model.l1_of(a, 0), ST_I, "core 0's state of the line its partition lost");
      changed = 0;
      for (int r = 0; r < SHADOW_ROWS; r++) begin
        peek(ARR_SHADOW, 0, r, row);
        if (row !== shadow_first[r]) changed++;
      end
      expect_int(changed, 0, "shadow-tag rows changed by the fill");
      reg_expect(REG_UMON_DROPS, drops);
      expect_stash_counts(1, 1, 0, 0, "after the fill");

      // Read the stashed line from core 1 and the lost line from core 0
      load(1, b);
      load(0, a);
      wait_idle();
      part_counter(1, 0, last[1][0]);
      part_counter(0, 1, last[0][1]);
      expect_int(last[1][0] - first[1][0], 1, "HITS of partition 1 for its stashed line");
      expect_int(last[0][1] - first[0][1], 1, "MISSES of partition 0 for its lost line");

      // Check that the demand reads did reach the monitors, so the check above could see a change
      changed = 0;
      for (int r = 0; r < SHADOW_ROWS; r++) begin
        peek(ARR_SHADOW, 0, r, row);
        if (row !== shadow_first[r]) changed++;
      end
      if (changed == 0) fail("no shadow-tag row changed after two demand reads of a sampled set");
      stash_check_sums();
    endtask

    // A stash queued while the port is down transfers in the first connected cycle
    static task test_stash_at_connect();
      addr_t a;
      longint connected_at;
      int ticket;
      reset_dut();
      snoop_at_connect = 1;
      for (int round = 0; round < 3; round++) begin
        a = stash_line(round);

        // Reset, and queue the I/O write once the home node has dropped this L2
        reset_stash_view();
        in_reset = 1;
        rst_n <= 1'b0;
        ref_model.reset_l1();
        while (fab_coh_ack) @(posedge clk);
        ticket = home.model.io_request(a, round % NUM_CORES);
        wait_cycles(8);
        rst_n <= 1'b1;
        @(posedge clk);
        in_reset = 0;

        // Find the first connected cycle and enable stashing as early as the APB port allows
        connected_at = -1;
        fork
          stash_enable(all_parts());
        join_none
        while (connected_at < 0) begin
          @(posedge clk);
          if (fab_coh_req && fab_coh_ack) connected_at = cycle;
        end
        wait_stash(ticket);
        $display("[%0d] round %0d: port connected at cycle %0d, SNP_STASH of line %h taken at cycle %0d", cycle, round,
                 connected_at, a, home.model.stash_last[a].cycle);
        expect_int(home.model.stash_last[a].cycle, connected_at, "cycle of the SNP_STASH transfer");
        stash_settle();
        stash_check_sums($sformatf("after round %0d", round));
      end
    endtask

    // Read latency of stashed lines against the unloaded hit latency
    static task test_perf_stash_latency();
      int lines;
      addr_t a;
      longint since;
      longint reads_before;
      longint hits_before;
      longint hits_after;
      longint value;
      longint worst;
      longint total;
      longint hit_worst;
      longint hit_total;
      reset_dut();
      set_backpressure(100);
      evict_mode = 0;
      stash_enable(all_parts());
      lines = 8;

      // Stash lines into every partition and let each fill complete
      for (int p = 0; p < NUM_CORES; p++)
        for (int i = 0; i < lines; i++) begin
          a = stash_line(p * lines + i);
          since = cycle;
          stash(a, p);
          wait_filled(a, since);
        end
      stash_settle();

      // Read each stashed line alone from its partition's core
      reads_before = home.model.reads_accepted;
      hits_before = 0;
      for (int p = 0; p < NUM_CORES; p++) begin
        part_counter(p, 0, value);
        hits_before += value;
      end
      worst = 0;
      total = 0;
      for (int p = 0; p < NUM_CORES; p++)
        for (int i = 0; i < lines; i++) begin
          load(p, stash_line(p * lines + i));
          wait_idle();
          total += hit_latency_last;
          if (hit_latency_last > worst) worst = hit_latency_last;
        end
      hits_after = 0;
      for (int p = 0; p < NUM_CORES; p++) begin
        part_counter(p, 0, value);
        hits_after += value;
      end
      expect_int(home.model.reads_accepted - reads_before, 0, "fabric reads for stashed lines");
      expect_int(hits_after - hits_before, NUM_CORES * lines, "HITS for the stashed lines");

      // Measure unloaded hits of lines a core brought in itself, as perf_hit_latency does
      hit_worst = 0;
      hit_total = 0;
      for (int i = 0; i < 8; i++) begin
        a = make_addr(i % NUM_BANKS, 3 * i + 1, 2);
        load(i % NUM_CORES, a);
        wait_idle();
        flush(i % NUM_CORES, a);
        wait_idle();
        load(i % NUM_CORES, a);
        wait_idle();
        hit_total += hit_latency_last;
        if (hit_latency_last > hit_worst) hit_worst = hit_latency_last;
      end
      stash_check_sums();
      $display("FIGURE perf_stash_latency: stashed lines read in %0.1f cycles on average, worst %0d, from request transfer to first beat (%0d reads, every one an L2 hit); unloaded hits %0.1f on average, worst %0d",
               real'(total) / (NUM_CORES * lines), worst, NUM_CORES * lines, real'(hit_total) / 8, hit_worst);
    endtask

    // Run a test of this group, or return 0 when the name is not one of them
    static task run(string name, output bit found);
      found = 1;
      case (name)
        "stash_each_part": test_stash_each_part();
        "stash_disabled": test_stash_disabled();
        "stash_bad_part": test_stash_bad_part();
        "stash_counters_freeze": test_stash_counters_freeze();
        "perf_stash_latency": test_perf_stash_latency();
        "stash_at_connect": test_stash_at_connect();
        "stash_not_demand": test_stash_not_demand();
        default: found = 0;
      endcase
    endtask
  endclass

  // Find the test in this group
  task automatic run_test_stash(string name, output bit found);
    lt_tests_stash::run(name, found);
  endtask
