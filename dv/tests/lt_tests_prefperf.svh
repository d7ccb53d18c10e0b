// Top-level tests: prefetcher performance, throttle, isolation and random traffic

  // Read latency of one core, from the request transfer to beat 0 of its data
  bit prefperf_watch;
  int prefperf_core;
  longint prefperf_start[NUM_TXN];
  addr_t prefperf_addr[NUM_TXN];
  int prefperf_stride;
  longint prefperf_early_sum;
  longint prefperf_early_count;
  longint prefperf_latency_sum;
  longint prefperf_latency_count;
  longint prefperf_latency_worst;
  int prefperf_open;
  longint prefperf_open_sum;
  longint prefperf_open_samples;

  always @(posedge clk) begin
    if (!rst_n) begin
      prefperf_open = 0;
      for (int t = 0; t < NUM_TXN; t++) prefperf_start[t] = -1;
    end else if (prefperf_watch) begin
      int core;
      int txn;
      core = prefperf_core;
      if (core_req_valid[core] && core_req_ready[core]
          && core_req_opcode[core*REQ_OP_W +: REQ_OP_W] == OP_RD_SHARED) begin
        txn = int'(core_req_txn_id[core*TXN_W +: TXN_W]);
        prefperf_start[txn] = cycle;
        prefperf_addr[txn] = core_req_addr[core*LA_W +: LA_W];
        prefperf_open++;
      end
      if (core_rsp_valid[core] && core_rsp_ready[core] && core_rsp_data_valid[core] && !core_rsp_beat[core]) begin
        txn = int'(core_rsp_txn_id[core*TXN_W +: TXN_W]);
        if (prefperf_start[txn] >= 0) begin
          longint latency;
          latency = cycle - prefperf_start[txn];
          prefperf_latency_sum += latency;
          prefperf_latency_count++;
          if (latency > prefperf_latency_worst) prefperf_latency_worst = latency;

          // Split off the first 16 loads of each page in stream order
          if (stream_position(prefperf_addr[txn], prefperf_stride) < 16) begin
            prefperf_early_sum += latency;
            prefperf_early_count++;
          end
          prefperf_start[txn] = -1;
          prefperf_open--;
        end
      end
      prefperf_open_sum += prefperf_open;
      prefperf_open_samples++;
    end
  end

  // Position of a line in its page, in the order of a stream at a stride
  function automatic int stream_position(addr_t a, int stride);
    if (stride > 0) return int'(a[5:0]) / stride;
    if (stride < 0) return (63 - int'(a[5:0])) / (-stride);
    return 0;
  endfunction

  // Streams of loads kept queued for one core, page after page at stride +1
  bit prefperf_feed_on[MAX_CORES];
  bit prefperf_feed_running[MAX_CORES];
  addr_t prefperf_feed_line[MAX_CORES];
  int prefperf_feed_page_step[MAX_CORES];
  longint prefperf_feed_loads[MAX_CORES];

  // Background prefetcher enable for random tests of other groups
  bit prefperf_background_on;
  bit prefperf_background_running;

  // Tests are static methods, so that Verilator builds each as a function of its own
  class lt_tests_prefperf extends lt_tb_steps;
    // Register helpers
    static task pref_ctrl(int p, bit enable, int max);
      reg_write(REG_PREF_CTRL_BASE + PREF_CTRL_STRIDE * p, (32'(enable) << PREF_EN_BIT) | (max << PREF_MAX_LSB));
    endtask

    static task pref_distance(int p, output int distance, output int step);
      logic [31:0] value;
      reg_read(REG_PREF_DISTANCE_BASE + PREF_DISTANCE_STRIDE * p, value);
      distance = int'(value[PREF_DISTANCE_LSB +: PREF_DISTANCE_W]);
      step = int'(value[PREF_STEP_LSB +: PREF_STEP_W]);
    endtask

    static task pref_counts(int p, output longint counts[PREF_CNT_KINDS]);
      logic [31:0] value;
      for (int k = 0; k < PREF_CNT_KINDS; k++) begin
        reg_read(REG_PREF_COUNTER_BASE + PREF_COUNTER_STRIDE * p + 4 * k, value);
        counts[k] = value;
      end
    endtask

    static function string pref_text(longint counts[PREF_CNT_KINDS]);
      return $sformatf("filled %0d, present %0d, dropped %0d, first hits %0d, reports dropped %0d", counts[0], counts[1],
                       counts[2], counts[3], counts[4]);
    endfunction

    static function string step_name(int step);
      case (step)
        PREF_STEP_FULL: return "full";
        PREF_STEP_HALF: return "half";
        PREF_STEP_QUARTER: return "quarter";
        default: return "zero";
      endcase
    endfunction

    // Step and distance from the throttle's rule
    static function int throttle_step(longint ways, longint tail, longint all);
      if (8 * ways * tail <= all) return PREF_STEP_FULL;
      if (4 * ways * tail <= all) return PREF_STEP_HALF;
      if (2 * ways * tail <= all) return PREF_STEP_QUARTER;
      return PREF_STEP_ZERO;
    endfunction

    static function int step_distance(int max, int step);
      case (step)
        PREF_STEP_FULL: return max;
        PREF_STEP_HALF: return (max / 2 > 0 || max == 0) ? max / 2 : 1;
        PREF_STEP_QUARTER: return (max / 4 > 0 || max == 0) ? max / 4 : 1;
        default: return 0;
      endcase
    endfunction

    static task expect_distance(int p, int max, int step, string where);
      int distance;
      int seen_step;
      pref_distance(p, distance, seen_step);
      $display("[%0d] %s: partition %0d PREF_DISTANCE %0d, step %s", cycle, where, p, distance, step_name(seen_step));
      if (seen_step != step || distance != step_distance(max, step))
        fail($sformatf("%s: PREF_DISTANCE of partition %0d reads distance %0d step %0d, expected %0d step %0d", where, p,
                       distance, seen_step, step_distance(max, step), step));
    endtask

    // Line at an offset of a page
    static function addr_t page_line(longint unsigned page, int offset);
      return addr_t'((page << 6) | longint'(offset));
    endfunction

    // Keep a core's command queue topped up with a stride +1 stream, moving on by page_step pages at a page's end
    static task feed_start(int core, longint unsigned first_page, int page_step);
      prefperf_feed_line[core] = page_line(first_page, 0);
      prefperf_feed_page_step[core] = page_step;
      prefperf_feed_loads[core] = 0;
      prefperf_feed_on[core] = 1;
      prefperf_feed_running[core] = 1;
      fork
        feed_loop(core);
      join_none
    endtask

    static task feed_loop(int core);
      addr_t line;
      while (prefperf_feed_on[core]) begin
        while (cmd_q[core].size() < 32) begin
          line = prefperf_feed_line[core];
          load(core, line);
          prefperf_feed_loads[core]++;
          if (line[5:0] == 6'h3f) prefperf_feed_line[core] = page_line((line >> 6) + prefperf_feed_page_step[core], 0);
          else prefperf_feed_line[core] = line + 1;
        end
        @(posedge clk);
      end
      prefperf_feed_running[core] = 0;
    endtask

    static task feed_stop(int core);
      prefperf_feed_on[core] = 0;
      while (prefperf_feed_running[core]) @(posedge clk);
      cmd_q[core].delete();
    endtask

    // Loads of one core at a stride through pages, with the average latency from acceptance to beat 0.
    // The first page is left out of the average, so that the figure is of the stream running.
    static task stream_latency(int stride, bit prefetch, int loads, output real average, output real open_average,
                               output longint counted);
      int per_page;
      int pages;
      int queued;
      longint counts[PREF_CNT_KINDS];
      longint unsigned base_page;
      string mode;
      int done_base;
      reset_dut();
      log_events = 0;
      set_backpressure(100);
      home_rt = 64;
      l1_sets = 64;
      l1_ways = 8;
      evict_mode = 0;
      l1_max_out = 16;
      reg_write(REG_CTRL, 0);
      pref_ctrl(0, prefetch, prefetch ? PREF_DIST_MAX : 0);
      per_page = 64 / ((stride < 0) ? -stride : stride);
      pages = loads / per_page;
      base_page = 64'h400;

      // Queue every load, pages upwards at a positive stride and downwards at a negative one
      done_base = cmd_done[0];
      queued = 0;
      for (int k = 0; k < pages; k++) begin
        longint unsigned page;
        page = (stride > 0) ? base_page + k : base_page + pages - 1 - k;
        for (int i = 0; i < per_page; i++) begin
          load(0, page_line(page, (stride > 0) ? i * stride : 64 + (i + 1) * stride));
          queued++;
        end
      end
      mode = prefetch ? "at distance 31" : "off";
      $display("[%0d] core 0 streams %0d loads at stride %0d through %0d pages, 16 at a time, prefetcher %s", cycle, queued,
               stride, pages, mode);

      // Measure from the second page on
      prefperf_core = 0;
      prefperf_stride = stride;
      prefperf_early_sum = 0;
      prefperf_early_count = 0;
      prefperf_latency_sum = 0;
      prefperf_latency_count = 0;
      prefperf_latency_worst = 0;
      prefperf_open_sum = 0;
      prefperf_open_samples = 0;
      while (cmd_done[0] - done_base < per_page && cycle < max_cycles) @(posedge clk);
      prefperf_watch = 1;
      wait_idle();
      prefperf_watch = 0;
      counted = prefperf_latency_count;
      average = (counted > 0) ? real'(prefperf_latency_sum) / real'(counted) : 0.0;
      open_average = (prefperf_open_samples > 0) ? real'(prefperf_open_sum) / real'(prefperf_open_samples) : 0.0;
      if (counted < queued - 2 * per_page)
        fail($sformatf("%0d reads measured of the %0d loads after the first page", counted, queued - per_page));

      // Check that the prefetcher ran only when enabled
      pref_counts(0, counts);
      $display("[%0d] average %0.1f cycles over %0d reads, worst %0d, %0.1f reads open on average; prefetches %s", cycle,
               average, counted, prefperf_latency_worst, open_average, pref_text(counts));
      if (prefperf_early_count > 0 && counted > prefperf_early_count)
        $display("[%0d] first 16 loads of each page %0.1f cycles on average (%0d reads), the others %0.1f (%0d reads)", cycle,
                 real'(prefperf_early_sum) / real'(prefperf_early_count), prefperf_early_count,
                 real'(prefperf_latency_sum - prefperf_early_sum) / real'(counted - prefperf_early_count),
                 counted - prefperf_early_count);
      if (prefetch && (counts[CNT_PREF_FILLED / 4] == 0 || counts[CNT_PREF_FIRST_HIT / 4] == 0))
        fail("the prefetcher filled no line or counted no first hit while the core streamed");
      if (!prefetch && (counts[CNT_PREF_FILLED / 4] + counts[CNT_PREF_PRESENT / 4] + counts[CNT_PREF_DROPPED / 4]) != 0)
        fail("prefetches were counted with PREF_CTRL zero");
    endtask

    // Streaming loads with and without the prefetcher, at most half the latency with it
    static task stream_pair(string name, int stride);
      real without;
      real with_prefetch;
      real open_without;
      real open_with;
      longint reads_without;
      longint reads_with;
      real ratio;
      stream_latency(stride, 0, 1536, without, open_without, reads_without);
      stream_latency(stride, 1, 1536, with_prefetch, open_with, reads_with);
      ratio = (without > 0.0) ? with_prefetch / without : 1.0;
      $display("FIGURE %s: average read latency %0.1f cycles with the prefetcher at distance 31, %0.1f without (ratio %0.3f, target at most 0.5), %0.1f and %0.1f reads open",
               name, with_prefetch, without, ratio, open_with, open_without);
      if (without <= 0.0 || ratio > 0.5)
        fail($sformatf("stride %0d: latency with the prefetcher %0.1f is above half of %0.1f without", stride,
                       with_prefetch, without));
    endtask

    // Throttle runs. Mode 0: computed masks, victim hits spread over every way. Mode 1: an override of two ways and
    // hits spread over two lines per set. Mode 2: partitioning off and half the ways of the last bank disabled.
    static task throttle_run(int mode);
      int victim;
      int streamer;
      int lines;
      int sets;
      int epochs_seen;
      int ways;
      int model_step;
      longint tail;
      longint all;
      longint start;
      logic [31:0] status;
      victim = 0;
      streamer = 1;
      sets = 2;
      lt_tests_part::part_setup();
      set_backpressure(100);
      l1_max_out = 4;
      pref_ctrl(victim, 1, PREF_DIST_MAX);
      pref_ctrl(streamer, 1, PREF_DIST_MAX);
      case (mode)
        0: begin
          lt_tests_part::part_ctrl(1, 1);
          lines = NUM_WAYS;
        end
        1: begin
          lt_tests_part::part_ctrl(1, 1);
          lt_tests_part::part_override(victim, 1, MAX_WAYS'(3));
          lines = 2;
        end
        default: begin
          lt_tests_part::part_ctrl(0, 1);
          lt_tests_part::part_ways(NUM_BANKS - 1, MAX_WAYS'((1 << (NUM_WAYS / 2)) - 1));
          lines = NUM_WAYS / 2;
        end
      endcase
      $display("[%0d] throttle mode %0d: victim core %0d over %0d lines per sampled set, core %0d streams", cycle, mode,
               victim, lines, streamer);

      // Every step is full before the first epoch end
      expect_distance(victim, PREF_DIST_MAX, PREF_STEP_FULL, "before the first epoch");
      expect_distance(streamer, PREF_DIST_MAX, PREF_STEP_FULL, "before the first epoch");

      // Warm the victim's shadow rows, with the stream running
      feed_start(streamer, 64'h2000, 1);
      lt_tests_part::part_pattern(victim, 1, lines, 300 * NUM_BANKS, sets);
      while (cmd_q[victim].size() > 0 && cycle < max_cycles) wait_cycles(50);

      // Start a short epoch with the traffic running
      lt_tests_part::part_pattern(victim, 1, lines, 2000 * NUM_BANKS, sets);
      reg_read(REG_PART_STATUS, status);
      epochs_seen = status[PART_STATUS_EPOCHS_LSB +: PART_STATUS_EPOCHS_W];
      reg_write(REG_PART_EPOCH, 4096);
      start = cycle;
      for (int round = 0; round < ((mode == 2) ? 1 : 2); round++) begin
        if (mode == 2) begin
          wait_cycles(4096 - 300);
          expect_distance(victim, PREF_DIST_MAX, PREF_STEP_FULL, "shortly before the epoch end");
          wait_cycles(300 + 64 + 40);
        end else begin
          while (status[PART_STATUS_EPOCHS_LSB +: PART_STATUS_EPOCHS_W] == epochs_seen && cycle - start < 3 * 4096)
            reg_read(REG_PART_STATUS, status);
          if (status[PART_STATUS_EPOCHS_LSB +: PART_STATUS_EPOCHS_W] == epochs_seen) begin
            fail($sformatf("no epoch end counted %0d cycles after PART_EPOCH was written to 4096", cycle - start));
            break;
          end
          epochs_seen = status[PART_STATUS_EPOCHS_LSB +: PART_STATUS_EPOCHS_W];
        end

        // Work out the victim's step from the partition model, near enough to the epoch end
        ways = NUM_WAYS;
        for (int b = 0; b < NUM_BANKS; b++)
          if ($countones(part_model.eff_mask(b, victim)) < ways) ways = $countones(part_model.eff_mask(b, victim));
        tail = part_model.hits[victim][ways-1];
        all = 0;
        for (int w = 0; w < ways; w++) all += part_model.hits[victim][w];
        model_step = throttle_step(ways, tail, all);
        $display("[%0d] epoch end %0d: model A %0d, H_tail %0d, H_all %0d, step %s; shadow hits by position:%s", cycle,
                 round + 1, ways, tail, all, step_name(model_step), part_model.hits_text(victim, NUM_WAYS));
        if (model_step != PREF_STEP_ZERO)
          fail($sformatf("the victim's pattern did not spread its hits over its %0d ways (model step %s)", ways,
                         step_name(model_step)));
        part_model.epoch_end();

        // Read the steps within 64 cycles of the epoch end
        if (mode != 2) wait_cycles(64 + 8);
        expect_distance(victim, PREF_DIST_MAX, PREF_STEP_ZERO, $sformatf("epoch end %0d, victim", round + 1));
        expect_distance(streamer, PREF_DIST_MAX, PREF_STEP_FULL, $sformatf("epoch end %0d, stream", round + 1));
        start = cycle;
      end

      // Stop the traffic
      reg_write(REG_PART_EPOCH, PART_LONG_EPOCH);
      feed_stop(streamer);
      cmd_q[victim].delete();
      wait_idle();
      $display("[%0d] stream made %0d loads", cycle, prefperf_feed_loads[streamer]);
    endtask

    // Stashes of partition 0 into bank 0: alone, beside a stream without prefetches, and beside one at distance 31
    static task stash_phase(int phase, int count, int streamer, output longint filled, output longint present,
                            output longint dropped);
      longint first[3];
      longint last[3];
      longint counts[PREF_CNT_KINDS];
      addr_t a;
      stash_counts(0, first[0], first[1], first[2]);
      if (phase > 0) begin
        pref_ctrl(streamer, phase == 2, (phase == 2) ? PREF_DIST_MAX : 0);
        feed_start(streamer, 64'h3000 + 64'h400 * phase, 1);
        wait_cycles(2000);
      end
      for (int i = 0; i < count; i++) begin
        a = make_addr(0, (7 * i) % SETS_PER_BANK, 7000 + 100 * phase + i / SETS_PER_BANK);
        stash(a, 0);
        wait_cycles(40 + rnd(40));
      end
      if (phase > 0) feed_stop(streamer);
      stash_settle();
      stash_counts(0, last[0], last[1], last[2]);
      filled = last[0] - first[0];
      present = last[1] - first[1];
      dropped = last[2] - first[2];
      pref_counts(streamer, counts);
      $display("[%0d] stash phase %0d: %0d stashes, %0d filled, %0d present, %0d dropped; stream %0d loads, its prefetches so far %s",
               cycle, phase, count, filled, present, dropped, prefperf_feed_loads[streamer], pref_text(counts));
      if (filled + present + dropped != count)
        fail($sformatf("stash phase %0d: outcomes add up to %0d of %0d stashes", phase, filled + present + dropped, count));
    endtask

    static task test_fill_pref_stash_share();
      int streamer;
      int count;
      longint filled[3];
      longint present[3];
      longint dropped[3];
      longint counts[PREF_CNT_KINDS];
      streamer = NUM_CORES - 1;
      count = 64;
      reset_dut();
      log_events = 0;
      set_backpressure(100);
      l1_sets = 64;
      l1_ways = 8;
      evict_mode = 0;

      // Keep the stream's own misses to half the block's MSHRs, or at one bank its demand alone holds them all
      l1_max_out = (MSHRS_PER_BANK * NUM_BANKS / 2 < 16) ? MSHRS_PER_BANK * NUM_BANKS / 2 : 16;
      stash_enable(8'h01);
      for (int phase = 0; phase < 3; phase++) stash_phase(phase, count, streamer, filled[phase], present[phase], dropped[phase]);
      pref_counts(streamer, counts);
      $display("FIGURE fill_pref_stash_share: stashes of partition 0 filled %0d of %0d alone, %0d beside the stream of core %0d, %0d beside its prefetches at distance 31; dropped %0d, %0d and %0d",
               filled[0], count, filled[1], streamer, filled[2], dropped[0], dropped[1], dropped[2]);
      if (dropped[0] != 0) fail($sformatf("%0d stashes dropped with no other traffic", dropped[0]));
      if (counts[CNT_PREF_FILLED / 4] == 0) fail("the stream's prefetcher filled no line");
      if (dropped[2] > dropped[1])
        fail($sformatf("the prefetches of partition %0d dropped stashes of partition 0: %0d dropped beside them, %0d beside the stream alone",
                       streamer, dropped[2], dropped[1]));
    endtask

    // Isolation run of part_isolation with the aggressor's prefetcher at distance 31. Kinds: 0 idle, 1 the random new
    // lines of part_isolation in the victim's sets, 2 a stride +1 stream through pages that hold the victim's sets.
    static task isolation_run(int aggressor, output real rate, output longint hits, output longint misses,
                              output real report_share);
      int victim;
      int attacker;
      int stride;
      int sets;
      int page_step;
      longint counts[PART_CNT_KINDS];
      longint attacker_counts[PART_CNT_KINDS];
      longint pref[PREF_CNT_KINDS];
      string masks;
      string what;
      victim = 1;
      attacker = NUM_CORES - 1;
      lt_tests_part::part_setup();
      part_watch = 0;
      log_events = 0;
      set_backpressure(100);
      load_pct = 100;
      partial_pct = 0;
      issue_pct = 100;
      l1_max_out = 16;
      lt_tests_part::part_ctrl(1, 1);
      reg_write(REG_PART_EPOCH, 4 * EPOCH_MIN);
      pref_ctrl(attacker, aggressor != 0, PREF_DIST_MAX);

      // Four lines in each of 8 sets per bank for the victim, as part_isolation has them
      stride = (SETS_PER_BANK > 8) ? SETS_PER_BANK / 8 : 1;
      sets = SETS_PER_BANK / stride;
      pool[victim].delete();
      for (int b = 0; b < NUM_BANKS; b++)
        for (int s = 0; s < sets; s++)
          for (int i = 0; i < 4; i++) pool[victim].push_back(make_addr(b, s * stride, 10 + i));

      // Stream through pages that hold the victim's sets, so that its fills meet the victim there
      page_step = (stride << BANK_BITS) / 64;
      if (page_step < 1) page_step = 1;
      case (aggressor)
        0: what = "idle";
        1: what = "missing on random new lines of the victim's sets, prefetcher at distance 31";
        default: what = $sformatf("streaming at stride +1 every %0d pages, prefetcher at distance 31", page_step);
      endcase
      $display("[%0d] victim core %0d: %0d lines, one load every %0d cycles; aggressor core %0d %s", cycle, victim,
               pool[victim].size(), ISOLATION_GAP, attacker, what);
      if (aggressor == 1) begin
        pool[attacker].delete();
        for (int i = 0; i < 40000; i++)
          pool[attacker].push_back(make_addr(rnd(NUM_BANKS), rnd(sets) * stride, 5000 + rnd(1 << 20)));
        ops_left[attacker] = 100000000;
      end
      if (aggressor == 2) feed_start(attacker, 64'h10000 * page_step, page_step);
      foreach (pool[victim][i]) load(victim, pool[victim][i]);
      lt_tests_part::isolation_victim_loads(victim, 600);
      lt_tests_part::wait_victim(victim);
      lt_tests_part::part_counter_clear();

      // Measure
      lt_tests_part::isolation_victim_loads(victim, 600);
      lt_tests_part::wait_victim(victim);
      reg_write(REG_COUNTER_CTRL, 1 << COUNTER_FREEZE_BIT);
      lt_tests_part::part_counts(victim, counts);
      lt_tests_part::part_counts(attacker, attacker_counts);
      pref_counts(attacker, pref);
      reg_write(REG_COUNTER_CTRL, 0);
      hits = counts[0];
      misses = counts[1];
      rate = (hits + misses > 0) ? real'(hits) / real'(hits + misses) : 0.0;

      // Reports are made by the aggressor's misses and first hits at their first lookup. A first hit at a replay
      // follows a miss that already reported, so misses plus first hits bound the reports from above.
      report_share = (attacker_counts[1] + pref[CNT_PREF_FIRST_HIT / 4] > 0) ?
          real'(pref[CNT_PREF_REPORTS_DROPPED / 4]) / real'(attacker_counts[1] + pref[CNT_PREF_FIRST_HIT / 4]) : 0.0;
      lt_tests_part::part_read_masks(0, masks);
      $display("[%0d] victim hit rate %0.4f (%0d hits, %0d misses), masks of bank 0:%s", cycle, rate, hits, misses, masks);
      if (aggressor != 0)
        $display("[%0d] aggressor: %0d hits, %0d misses, prefetches %s", cycle, attacker_counts[0], attacker_counts[1],
                 pref_text(pref));
      if (aggressor == 2 && pref[CNT_PREF_FILLED / 4] == 0) fail("the aggressor's prefetcher filled no line");

      // The measure assumes that the victim's working set fits its ways
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic [31:0] mask;
        reg_read(REG_EFF_MASK_BASE + EFF_MASK_BANK_STRIDE * b + EFF_MASK_STRIDE * victim, mask);
        if ($countones(mask) < 4)
          fail($sformatf("the victim's partition has %0d ways in bank %0d (mask %h), fewer than its 4 lines per set",
                         $countones(mask), b, mask));
      end
      if (aggressor == 2) feed_stop(attacker);
      drain();
    endtask

    static task test_part_isolation_pref();
      real alone;
      real shared[3];
      real ratio[3];
      real share[3];
      longint hits;
      longint misses;
      isolation_run(0, alone, hits, misses, share[0]);
      if (hits + misses < 300) fail($sformatf("victim made only %0d counted requests alone", hits + misses));
      for (int kind = 1; kind < 3; kind++) begin
        isolation_run(kind, shared[kind], hits, misses, share[kind]);
        if (hits + misses < 300) fail($sformatf("victim made only %0d counted requests with the aggressor", hits + misses));
        ratio[kind] = (alone > 0.0) ? shared[kind] / alone : 0.0;
        if (ratio[kind] < 0.98) fail($sformatf("isolation ratio %0.4f is below 0.98 (aggressor kind %0d)", ratio[kind], kind));
      end
      $display("FIGURE part_isolation_pref: %0.4f with the aggressor of part_isolation, %0.4f with a streaming aggressor, both with the aggressor's prefetcher at distance 31 (victim hit rate %0.4f and %0.4f, %0.4f alone; target at least 0.98); share of the aggressor's reports dropped at least %0.4f and %0.4f",
               ratio[1], ratio[2], shared[1], shared[2], alone, share[1], share[2]);
    endtask

    // Random traffic over whole pages with stride walks, peer traffic, stashes and every prefetcher on
    static task test_rand_shared_pref_stash(int ops);
      longint unsigned pages[$];
      int page_step;
      longint counts[PREF_CNT_KINDS];
      longint filled;
      longint made;
      reset_dut();
      log_events = 0;
      set_backpressure(70);

      // Six pages that map onto the same sets, the first half of each in the random pools
      page_step = (NUM_BANKS * SETS_PER_BANK) / 64;
      if (page_step < 1) page_step = 1;
      for (int k = 0; k < 6; k++) pages.push_back(64'h800 + longint'(k * page_step));
      for (int c = 0; c < NUM_CORES; c++) begin
        pool[c].delete();
        for (int i = 0; i < 48; i++) pool[c].push_back(page_line(pages[rnd(pages.size())], rnd(32)));
        ops_left[c] = ops;
      end
      peer_pool = pool[0];
      peer_pct = 5;

      // Every prefetcher on, with epochs that move the masks and the throttle
      for (int p = 0; p < NUM_CORES; p++) pref_ctrl(p, 1, PREF_DIST_MAX);
      reg_write(REG_PART_EPOCH, 4096);
      reg_write(REG_CTRL, (1 << CTRL_PART_EN) | (1 << CTRL_UMON_EN));
      stash_traffic_start();
      wait_cycles(200);

      // Give a core a walk at a random stride now and then, loads with some stores, beside its random operations
      while (busy_total() > 0 || ops_left[0] > 0) begin
        int core;
        int stride;
        int length;
        int offset;
        longint unsigned page;
        wait_cycles(30 + rnd(90));
        if (cycle > max_cycles) break;
        if (ops_left[0] == 0 && ops_left[NUM_CORES-1] == 0) break;
        core = rnd(NUM_CORES);
        if (cmd_q[core].size() > 4) continue;
        case (rnd(8))
          0: stride = 1;
          1: stride = -1;
          2: stride = 2;
          3: stride = -2;
          4: stride = 3;
          5: stride = 4;
          6: stride = -8;
          default: stride = 8;
        endcase
        length = 6 + rnd(10);
        page = pages[rnd(pages.size())];
        offset = (stride > 0) ? rnd(64 - stride * (length - 1) > 0 ? 64 - stride * (length - 1) : 1)
                              : 63 - rnd(64 + stride * (length - 1) > 0 ? 64 + stride * (length - 1) : 1);
        for (int i = 0; i < length; i++) begin
          int at;
          at = offset + i * stride;
          if (at < 0 || at > 63) break;
          if (chance(20)) store(core, page_line(page, at));
          else load(core, page_line(page, at));
        end
      end
      stash_traffic_stop();
      drain();
      stash_traffic_check();

      // Check that the prefetchers ran. With 4 MSHRs per bank the random misses keep a bank at its fill reserve
      // nearly all the time, so every prefetch can end present or dropped there.
      filled = 0;
      made = 0;
      for (int p = 0; p < NUM_CORES; p++) begin
        pref_counts(p, counts);
        $display("[%0d] partition %0d prefetches: %s", cycle, p, pref_text(counts));
        filled += counts[CNT_PREF_FILLED / 4];
        made += counts[CNT_PREF_FILLED / 4] + counts[CNT_PREF_PRESENT / 4] + counts[CNT_PREF_DROPPED / 4];
      end
      if (made == 0) fail("the prefetchers made no prefetch during the random traffic");
      if (filled == 0 && MSHRS_PER_BANK >= 8) fail("no prefetch filled a line during the random traffic");
    endtask

    // Turn every prefetcher on after each reset's connect, and off once the random traffic has run out. After
    // turning them off it holds the register port for the fill queue's age limit, so that no prefetch pushed before
    // is still queued when the test's next register command (a flush, for example) starts.
    static task background_start();
      prefperf_background_on = 1;
      prefperf_background_running = 1;
      fork
        background_loop();
      join_none
    endtask

    static task background_loop();
      bit armed;
      bit traffic_seen;
      bit any;
      int countdown;
      longint walks;
      longint counts[PREF_CNT_KINDS];
      longint made;
      armed = 0;
      traffic_seen = 0;
      countdown = 0;
      walks = 0;
      while (prefperf_background_on) begin
        @(posedge clk);
        if (in_reset) begin
          armed = 0;
          traffic_seen = 0;
          continue;
        end
        if (!armed && fab_coh_req && fab_coh_ack) begin
          for (int p = 0; p < NUM_CORES; p++) pref_ctrl(p, 1, PREF_DIST_MAX);
          armed = 1;
          $display("[%0d] prefetchers of every partition on at distance 31", cycle);
        end
        any = 0;
        for (int c = 0; c < NUM_CORES; c++) if (ops_left[c] > 0) any = 1;
        if (any) traffic_seen = 1;

        // Add a walk of loads through the page of a pool line now and then, so that streams form
        if (armed && any && --countdown <= 0) begin
          countdown = 60 + rnd(120);
          if (background_walk()) walks++;
        end

        if (armed && traffic_seen && !any) begin
          made = 0;
          for (int p = 0; p < NUM_CORES; p++) begin
            pref_counts(p, counts);
            made += counts[CNT_PREF_FILLED / 4] + counts[CNT_PREF_PRESENT / 4] + counts[CNT_PREF_DROPPED / 4];
            $display("[%0d] partition %0d prefetches: %s", cycle, p, pref_text(counts));
          end
          $display("[%0d] %0d stride walks added to the random traffic, %0d prefetches made", cycle, walks, made);
          if (made == 0) fail("the prefetchers made no prefetch during the random traffic");
          for (int p = 0; p < NUM_CORES; p++) pref_ctrl(p, 0, 0);
          $display("[%0d] prefetchers off as the random traffic ends", cycle);
          apb_bus.get();
          repeat (FILL_AGE_MAX + 64) @(posedge clk);
          apb_bus.put();
          prefperf_background_on = 0;
        end
      end
      prefperf_background_running = 0;
    endtask

    // Queue 6 to 15 loads at a random stride from a random pool line of a core, inside the line's page
    static function bit background_walk();
      int core;
      int stride;
      int length;
      addr_t start;
      int offset;
      core = rnd(NUM_CORES);
      if (pool[core].size() == 0 || cmd_q[core].size() > 4) return 0;
      start = pool[core][rnd(pool[core].size())];
      case (rnd(6))
        0: stride = 1;
        1: stride = -1;
        2: stride = 2;
        3: stride = -2;
        4: stride = 4;
        default: stride = -8;
      endcase
      length = 6 + rnd(10);
      offset = int'(start[5:0]);
      for (int i = 0; i < length; i++) begin
        if (offset + i * stride < 0 || offset + i * stride > 63) break;
        load(core, page_line(start >> 6, offset + i * stride));
      end
      return 1;
    endfunction

    static task run(string name, output bit found);
      found = 1;
      case (name)
        "perf_pref_stream_up": stream_pair(name, 1);
        "perf_pref_stream_down": stream_pair(name, -2);
        "part_pref_throttle": throttle_run(0);
        "part_pref_throttle_override": throttle_run(1);
        "part_pref_throttle_off": throttle_run(2);
        "fill_pref_stash_share": test_fill_pref_stash_share();
        "part_isolation_pref": test_part_isolation_pref();
        "rand_shared_pref_stash": test_rand_shared_pref_stash(800);
        "err_accept_random_pref_stash": begin
          stash_variant = 1;
          background_start();
          lt_tests_err::test_err_accept_random();
        end
        "err_accept_multi_pref_stash": begin
          stash_variant = 1;
          background_start();
          lt_tests_err::test_err_accept_random(3, 1, 1);
        end
        "maint_reconfig_traffic_pref": begin
          background_start();
          lt_tests_maint::test_maint_reconfig_traffic();
        end
        default: found = 0;
      endcase
    endtask
  endclass

  // Find the test in this group
  task automatic run_test_prefperf(string name, output bit found);
    lt_tests_prefperf::run(name, found);
  endtask
