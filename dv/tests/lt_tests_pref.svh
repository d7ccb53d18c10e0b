// Top-level tests: stride prefetcher

  // Tests are static methods, so that Verilator builds each as a function of its own instead of
  // inlining every test into the one process that calls run_test
  class lt_tests_pref extends lt_tb_pref;
    static longint hits[MAX_CORES];
    static longint misses[MAX_CORES];
    static longint requests[MAX_CORES];
    static longint first_hits[MAX_CORES];

    // Helpers

    // Reset with every prefetcher off, L1s that drop clean lines silently and the expected counts at zero
    static task pref_start();
      reset_dut();
      evict_mode = 0;
      home_grant_e = 50;
      for (int p = 0; p < MAX_CORES; p++) begin
        hits[p] = 0;
        misses[p] = 0;
        requests[p] = 0;
        first_hits[p] = 0;
      end
      pref_expect_zero("after reset");
    endtask

    // Tell whether every fill of the streams below gets an MSHR, which the specification's resource rule grants
    // at the default configuration for up to 31 prefetches of one page in flight
    static function bit pref_roomy();
      return NUM_BANKS == 4 && MSHRS_PER_BANK - FILL_RESERVE >= 9;
    endfunction

    // Number of strides from a line to the edge of its page
    static function int pref_steps_in_page(int first, int stride);
      return (stride > 0) ? (63 - first) / stride : first / (-stride);
    endfunction

    // Prefetches of a stream read at first + k x stride for k = 0 to count - 1, one read at a time
    // The third read makes the stream confident, and each read from then on lets it request up to distance
    // strides ahead of itself, never past the page's edge.
    static function int walk_top(int first, int stride, int count, int distance);
      int top;
      if (count < 3 || distance == 0) return 2;
      top = count - 1 + distance;
      if (top > pref_steps_in_page(first, stride)) top = pref_steps_in_page(first, stride);
      return (top < 2) ? 2 : top;
    endfunction

    static function int walk_requests(int first, int stride, int count, int distance);
      return walk_top(first, stride, count, distance) - 2;
    endfunction

    // Read lines first + k x stride for k = from to count - 1, each after the prefetches of the last have gone out
    static task walk(int core, longint page, int first, int stride, int count, int from = 0);
      for (int k = from; k < count; k++) begin
        load(core, pref_line(page, first + k * stride));
        pref_quiet();
      end
    endtask

    // Check the fabric reads of a walk: every line it requested was read once, ahead of the core's read of it,
    // and nothing beyond the stream's window was read
    static task check_walk(longint page, int first, int stride, int count, int distance, longint since, string what);
      int top;
      int steps;
      addr_t a;
      top = walk_top(first, stride, count, distance);
      steps = pref_steps_in_page(first, stride);
      for (int k = 0; k <= steps; k++) begin
        a = pref_line(page, first + k * stride);
        if (k < count || (k >= 3 && k <= top)) begin
          if (pref_reads_of(a, since) != 1)
            fail($sformatf("%s: line %h (offset %0d) read %0d times from the fabric, expected once", what, a,
                           first + k * stride, pref_reads_of(a, since)));
          if (k >= 3 && k < count && k <= top
              && event_cycle("READ_SHARED", a, -1, since) > event_cycle("REQ", a, -1, since))
            fail($sformatf("%s: line %h was read from the fabric at cycle %0d, after the core's request at cycle %0d",
                           what, a, event_cycle("READ_SHARED", a, -1, since), event_cycle("REQ", a, -1, since)));
        end else if (pref_reads_of(a, since) != 0) begin
          fail($sformatf("%s: line %h (offset %0d) outside the stream's window was read %0d times", what, a,
                         first + k * stride, pref_reads_of(a, since)));
        end
      end
    endtask

    // Add a whole walk to the expected counts of a partition
    static function void expect_walk(int part, int first, int stride, int count, int distance);
      int made;
      made = walk_requests(first, stride, count, distance);
      requests[part] += made;
      misses[part] += (count < 3) ? count : 3;
      if (count > 3) begin
        hits[part] += count - 3;
        first_hits[part] += count - 3;
      end
    endfunction

    // Check every counter of a partition against the expected counts, with no prefetch present or dropped
    static task check_exact(int part, string what);
      pref_expect(part, requests[part], 0, 0, first_hits[part], 0, what);
      pref_expect_demand(part, hits[part], misses[part], what);
    endtask

    // Check the counters where drops can happen: outcomes add up, first hits are the hits, and reads add up
    static task check_loose(int part, longint reads, string what);
      pref_count_t c;
      longint seen_hits;
      longint seen_misses;
      pref_expect_outcomes(part, requests[part], what);
      pref_counts(part, c);
      pref_demand(part, seen_hits, seen_misses);
      if (seen_hits + seen_misses != reads)
        fail($sformatf("%s: HITS %0d and MISSES %0d of partition %0d for %0d reads", what, seen_hits, seen_misses, part,
                       reads));
      if (c.first_hit != seen_hits)
        fail($sformatf("%s: %0d first hits for %0d hits, every hit being the first of a prefetched line", what,
                       c.first_hit, seen_hits));
      if (c.first_hit > c.filled) fail($sformatf("%s: more first hits than prefetches filled (%s)", what, pref_text(c)));
      if (c.reports_dropped != 0) fail($sformatf("%s: reports dropped with one read at a time (%s)", what, pref_text(c)));
    endtask

    // Stream tests

    // Walk streams at strides +1, -1, +8 and -8, each in a page of its own
    static task test_pref_strides();
      int strides[4] = '{1, -1, 8, -8};
      int firsts[4] = '{0, 63, 0, 63};
      int counts[4] = '{64, 32, 8, 8};
      longint page;
      longint since;
      longint reads;
      pref_start();
      pref_set(0, 1, 2);
      wait_cycles(8);
      pref_expect_distance(0, 2, PREF_STEP_FULL, "MAX 2 with the monitors off");
      reads = 0;
      for (int round = 0; round < 4; round++) begin
        page = 100 + round;
        since = cycle;
        $display("[%0d] stride %0d from offset %0d of page %0h, %0d reads, distance 2", cycle, strides[round],
                 firsts[round], page, counts[round]);
        walk(0, page, firsts[round], strides[round], counts[round]);
        pref_quiet();
        expect_walk(0, firsts[round], strides[round], counts[round], 2);
        reads += counts[round];
        check_walk(page, firsts[round], strides[round], counts[round], 2, since,
                   $sformatf("stride %0d", strides[round]));
        check_exact(0, $sformatf("after the stride %0d stream", strides[round]));
        $display("[%0d] stride %0d: %0d prefetches expected and counted, %0d first hits", cycle, strides[round],
                 walk_requests(firsts[round], strides[round], counts[round], 2), first_hits[0]);
      end
      pref_settle();
      check_exact(0, "at the end");
      expect_int(pref_watch_reads, requests[0], "fabric reads no core was waiting for");
      for (int p = 1; p < MAX_CORES; p++) pref_expect(p, 0, 0, 0, 0, 0, "partitions without a prefetcher");
    endtask

    // A stream stops at the edge of its page, and the next page is trained afresh, in both directions
    static task test_pref_page_cross();
      longint page;
      longint since;
      longint edge_at;
      pref_start();
      pref_set(0, 1, 2);
      wait_cycles(8);
      for (int round = 0; round < 2; round++) begin
        int stride;
        int first;
        int next_first;
        stride = (round == 0) ? 1 : -1;
        first = (round == 0) ? 48 : 15;
        next_first = (round == 0) ? 0 : 63;
        page = (round == 0) ? 200 : 301;
        since = cycle;
        $display("[%0d] stride %0d through the end of page %0h into page %0h", cycle, stride, page, page + stride);
        walk(0, page, first, stride, 16);
        pref_quiet();
        expect_walk(0, first, stride, 16, 2);
        check_walk(page, first, stride, 16, 2, since, "stream to the page's edge");
        edge_at = cycle;
        for (int k = 0; k < 64; k++)
          if (pref_reads_of(pref_line(page + stride, k), since) != 0)
            fail($sformatf("line %h of the next page read before any core asked for it",
                           pref_line(page + stride, k)));
        check_exact(0, "at the page's edge");

        // Start the next page: its first three reads miss and train a stream of its own
        walk(0, page + stride, next_first, stride, 8);
        pref_quiet();
        expect_walk(0, next_first, stride, 8, 2);
        check_walk(page + stride, next_first, stride, 8, 2, since, "stream in the next page");
        for (int k = 0; k < 3; k++)
          if (event_cycle("READ_SHARED", pref_line(page + stride, next_first + k * stride), -1, edge_at)
              < event_cycle("REQ", pref_line(page + stride, next_first + k * stride), 0, edge_at))
            fail($sformatf("line %h of the next page was read before core 0 asked for it",
                           pref_line(page + stride, next_first + k * stride)));
        check_exact(0, "after the next page");
      end
      pref_settle();
      check_exact(0, "at the end");
    endtask

    // Two streams of one partition, from two cores: interleaved in one page with one common stride, in one page
    // without one, and in two pages
    static task test_pref_two_streams();
      longint page;
      longint since;
      longint watch_before;
      int second;
      pref_start();
      second = 1;
      reg_write(REG_CORE_PART_BASE + CORE_PART_STRIDE * second, 0);
      pref_set(0, 1, 2);
      wait_cycles(8);

      // Offsets 0, 4, 8 from core 0 and 2, 6, 10 from core 1 form one stream of stride 2
      page = 400;
      since = cycle;
      $display("[%0d] two streams of stride 4 interleaved into one of stride 2 in page %0h", cycle, page);
      for (int k = 0; k < 16; k++) begin
        load(k % 2 == 0 ? 0 : second, pref_line(page, 2 * k));
        pref_quiet();
      end
      expect_walk(0, 0, 2, 16, 2);
      check_walk(page, 0, 2, 16, 2, since, "interleaved streams of one stride");
      check_exact(0, "after the interleaved streams of one stride");

      // Offsets 0, 1, 2 and 40, 41, 42 interleaved never repeat a stride, so nothing is requested
      page = 401;
      since = cycle;
      watch_before = pref_watch_reads;
      $display("[%0d] two streams of stride 1 interleaved without a common stride in page %0h", cycle, page);
      for (int k = 0; k < 8; k++) begin
        load(0, pref_line(page, k));
        pref_quiet();
        load(second, pref_line(page, 40 + k));
        pref_quiet();
      end
      misses[0] += 16;
      expect_int(pref_watch_reads - watch_before, 0, "fabric reads no core asked for");
      for (int k = 0; k < 64; k++)
        expect_int(pref_reads_of(pref_line(page, k), since), (k < 8 || (k >= 40 && k < 48)) ? 1 : 0,
                   $sformatf("fabric reads of offset %0d", k));
      check_exact(0, "after the interleaved streams without a common stride");

      // Stride +1 in one page from core 0 and -1 in another from core 1, interleaved
      since = cycle;
      $display("[%0d] streams in pages 402 and 403 interleaved", cycle);
      for (int k = 0; k < 12; k++) begin
        load(0, pref_line(402, k));
        pref_quiet();
        load(second, pref_line(403, 63 - k));
        pref_quiet();
      end
      expect_walk(0, 0, 1, 12, 2);
      expect_walk(0, 63, -1, 12, 2);
      check_walk(402, 0, 1, 12, 2, since, "stream of page 402");
      check_walk(403, 63, -1, 12, 2, since, "stream of page 403");
      pref_settle();
      check_exact(0, "at the end");
      pref_expect(second, 0, 0, 0, 0, 0, "partition 1, which has no core");
    endtask

    // Train four streams, then a fifth page replaces the least recently used one
    static task test_pref_lru_replace();
      longint pages[5] = '{500, 501, 502, 503, 504};
      longint since;
      pref_start();
      pref_set(0, 1, 2);
      wait_cycles(8);
      since = cycle;

      // Train pages 0 to 3 in turn, each requesting offsets 3 and 4
      for (int i = 0; i < 4; i++) begin
        walk(0, pages[i], 0, 1, 3);
        misses[0] += 3;
        requests[0] += 2;
      end
      check_exact(0, "four streams trained");

      // Page 4 replaces page 0, the least recently used
      load(0, pref_line(pages[4], 0));
      pref_quiet();
      misses[0]++;
      check_exact(0, "fifth page");

      // Pages 1 to 3 kept their streams, so each first hit requests one more line
      for (int i = 1; i < 4; i++) begin
        load(0, pref_line(pages[i], 3));
        pref_quiet();
        hits[0]++;
        first_hits[0]++;
        requests[0]++;
        expect_int(pref_reads_of(pref_line(pages[i], 5), since), 1, $sformatf("reads of offset 5 of page %0h", pages[i]));
      end
      check_exact(0, "streams 1 to 3 after the fifth page");

      // Page 0 lost its stream: its first hits train a new one, which replaces page 4
      load(0, pref_line(pages[0], 3));
      pref_quiet();
      load(0, pref_line(pages[0], 4));
      pref_quiet();
      hits[0] += 2;
      first_hits[0] += 2;
      expect_int(pref_reads_of(pref_line(pages[0], 5), since), 0, "reads of offset 5 of the replaced page");
      check_exact(0, "replaced stream retrained");
      load(0, pref_line(pages[0], 5));
      pref_quiet();
      misses[0]++;
      requests[0] += 2;
      expect_int(pref_reads_of(pref_line(pages[0], 6), since), 1, "reads of offset 6 of the retrained page");
      expect_int(pref_reads_of(pref_line(pages[0], 7), since), 1, "reads of offset 7 of the retrained page");
      check_exact(0, "replaced stream confident again");

      // Page 4 returns and replaces page 1, the least recently used, so pages 2 and 3 still request
      load(0, pref_line(pages[4], 1));
      pref_quiet();
      misses[0]++;
      for (int i = 2; i < 4; i++) begin
        load(0, pref_line(pages[i], 4));
        pref_quiet();
        hits[0]++;
        first_hits[0]++;
        requests[0]++;
        expect_int(pref_reads_of(pref_line(pages[i], 6), since), 1, $sformatf("reads of offset 6 of page %0h", pages[i]));
      end
      load(0, pref_line(pages[1], 4));
      pref_quiet();
      hits[0]++;
      first_hits[0]++;
      expect_int(pref_reads_of(pref_line(pages[1], 6), since), 0, "reads of offset 6 of the page replaced second");
      pref_settle();
      check_exact(0, "at the end");
    endtask

    // Reads of two lines at once, in two banks, so that their reports can reach the prefetcher in either order
    // A report behind the stream's last line lies in the lag window and changes nothing, so either order leaves
    // the stream as the reads one at a time would.
    static task test_pref_out_of_order();
      longint page;
      longint since;
      int k;
      pref_start();
      pref_set(0, 1, 4);
      wait_cycles(8);
      page = 1400;
      since = cycle;
      walk(0, page, 0, 1, 3);
      for (int pair = 0; pair < 10; pair++) begin
        k = 3 + 2 * pair;
        if (pair % 2 == 0) begin
          load(0, pref_line(page, k));
          load(0, pref_line(page, k + 1));
        end else begin
          load(0, pref_line(page, k + 1));
          load(0, pref_line(page, k));
        end
        pref_quiet();
      end
      expect_walk(0, 0, 1, 23, 4);
      check_walk(page, 0, 1, 23, 4, since, "reads two at a time");
      pref_settle();
      check_exact(0, "at the end");
    endtask

    // Count the shadow-tag rows that differ from the last snapshot
    static task shadow_changed(output int changed);
      logic [1023:0] row;
      changed = 0;
      for (int r = 0; r < SHADOW_ROWS; r++) begin
        peek(ARR_SHADOW, 0, r, row);
        if (row !== shadow_first[r]) changed++;
      end
    endtask

    // A prefetch fill is no demand access: it moves neither HITS, MISSES nor the utility monitors, while the
    // first hit of the prefetched line is a hit that the monitors see
    static task test_pref_not_demand();
      addr_t x;
      longint page;
      longint start;
      longint h;
      longint m;
      logic [31:0] drops;
      int changed;
      pref_start();
      reg_write(REG_PART_EPOCH, 32'hffff_ffff);
      reg_write(REG_CTRL, 1 << CTRL_UMON_EN);
      pref_set(0, 1, 1);
      wait_cycles(8);

      // Offset 3 of a page whose number is a multiple of four lies in a sampled set in every configuration
      page = 1504;
      x = pref_line(page, 3);
      if (!set_sampled(set_of(x))) fail($sformatf("line %h lies in set %0d, which the monitors do not sample", x, set_of(x)));

      // Train with the prefetch's fill held, then let the fill complete with the monitors watched
      fill_hold[x] = 1;
      start = cycle;
      walk(0, page, 0, 1, 2);
      load(0, pref_line(page, 2));
      wait_event("RSP_DATA", pref_line(page, 2), 0, start);
      pref_wait_outcomes(0, 1, "prefetch of the sampled line");
      wait_event("READ_SHARED", x, -1, start);
      wait_cycles(20);
      shadow_snapshot();
      pref_demand(0, h, m);
      reg_read(REG_UMON_DROPS, drops);
      fill_hold.delete(x);
      wait_idle();
      pref_expect(0, 1, 0, 0, 0, 0, "prefetch filled");
      pref_expect_bit(x, 1, "prefetched line");
      pref_expect_demand(0, h, m, "after the prefetch fill");
      expect_int(h, 0, "HITS of the training reads");
      expect_int(m, 3, "MISSES of the training reads");
      shadow_changed(changed);
      expect_int(changed, 0, "shadow-tag rows changed by the prefetch fill");
      reg_expect(REG_UMON_DROPS, drops);

      // The first hit is a demand hit, seen by the monitors
      load(0, x);
      pref_quiet();
      pref_expect(0, 2, 0, 0, 1, 0, "first hit of the prefetched line");
      pref_expect_demand(0, 1, 3, "first hit of the prefetched line");
      shadow_changed(changed);
      if (changed == 0) fail("no shadow-tag row changed after the first hit of a line in a sampled set");
      pref_settle();
      pref_expect_outcomes(0, 2, "at the end");
    endtask

    // Prefetcher enable

    // Send a burst of misses from every core at once
    static task miss_burst(int per_core, int tag_base);
      for (int c = 0; c < NUM_CORES; c++)
        for (int i = 0; i < per_core; i++)
          load(c, make_addr(i % NUM_BANKS, (i / NUM_BANKS) % SETS_PER_BANK,
                            tag_base + c + 16 * (i / (NUM_BANKS * SETS_PER_BANK))));
      wait_idle();
    endtask

    // With PREF_CTRL clear nothing is reported or requested, and clearing EN forgets the partition's streams
    static task test_pref_disabled();
      longint reads_before;
      longint since;
      longint page;
      pref_start();
      reg_expect(REG_PREF_CTRL_BASE, 0);

      // Walk a stream and send a burst of misses with every prefetcher off
      reads_before = home.model.reads_accepted;
      walk(0, 600, 0, 1, 16);
      miss_burst(16, 40);
      misses[0] += 16;
      for (int c = 0; c < NUM_CORES; c++) misses[c] += 16;
      pref_settle();
      expect_int(home.model.reads_accepted - reads_before, 16 + 16 * NUM_CORES, "fabric reads with the prefetchers off");
      expect_int(pref_watch_reads, 0, "fabric reads no core asked for");
      pref_expect_zero("with every prefetcher off");

      // Enable partition 1 alone: core 0's stream stays unseen, core 1's prefetches
      pref_set(1, 1, 2);
      wait_cycles(8);
      since = cycle;
      walk(0, 601, 0, 1, 8);
      misses[0] += 8;
      expect_int(pref_watch_reads, 0, "fabric reads of core 0's stream");
      page = 602;
      walk(1, page, 0, 1, 8);
      expect_walk(1, 0, 1, 8, 2);
      check_walk(page, 0, 1, 8, 2, since, "stream of partition 1");
      check_exact(1, "partition 1 enabled");
      check_exact(0, "partition 0 beside it");

      // Clear EN: a first hit is counted but reported to no stream
      pref_set(1, 0, 2);
      wait_cycles(8);
      load(1, pref_line(page, 8));
      pref_quiet();
      hits[1]++;
      first_hits[1]++;
      expect_int(pref_reads_of(pref_line(page, 10), since), 0, "reads of offset 10 with EN clear");
      check_exact(1, "EN cleared");

      // Set EN again: the stream starts empty, and trains on three more reports
      pref_set(1, 1, 2);
      wait_cycles(8);
      load(1, pref_line(page, 9));
      pref_quiet();
      hits[1]++;
      first_hits[1]++;
      load(1, pref_line(page, 10));
      pref_quiet();
      misses[1]++;
      expect_int(pref_reads_of(pref_line(page, 11), since), 0, "reads of offset 11 before the new stream is confident");
      load(1, pref_line(page, 11));
      pref_quiet();
      misses[1]++;
      requests[1] += 2;
      expect_int(pref_reads_of(pref_line(page, 12), since), 1, "reads of offset 12 by the new stream");
      expect_int(pref_reads_of(pref_line(page, 13), since), 1, "reads of offset 13 by the new stream");
      pref_settle();
      check_exact(1, "at the end");
      pref_expect(0, 0, 0, 0, 0, 0, "partition 0, whose prefetcher stayed off");
    endtask

    // Bursts of misses of one partition in every bank fill the report queues, and the drops are counted
    static task test_pref_report_drop();
      pref_count_t c;
      pref_count_t last;
      longint seen_hits;
      longint seen_misses;
      int per_core;
      pref_start();
      per_core = 32;
      for (int core = 0; core < NUM_CORES; core++) reg_write(REG_CORE_PART_BASE + CORE_PART_STRIDE * core, 0);

      // Distance 0 reports every miss and requests nothing
      pref_set(0, 1, 0);
      wait_cycles(8);
      pref_expect_distance(0, 0, PREF_STEP_FULL, "MAX 0");
      miss_burst(per_core, 60);
      pref_settle();
      pref_counts(0, c);
      pref_demand(0, seen_hits, seen_misses);
      $display("[%0d] %0d misses of partition 0 from %0d cores at once: %s", cycle, seen_misses, NUM_CORES, pref_text(c));
      expect_int(seen_misses, per_core * NUM_CORES, "MISSES of the burst");
      expect_int(c.filled + c.present + c.dropped, 0, "prefetches at distance 0");
      if (c.reports_dropped == 0) fail("no report dropped although every bank reported a miss in every cycle");
      if (c.reports_dropped > seen_misses) fail("more reports dropped than misses reported");
      for (int p = 1; p < MAX_CORES; p++) pref_expect(p, 0, 0, 0, 0, 0, "partitions without a core");

      // At distance 31 the same burst prefetches as well
      last = c;
      pref_set(0, 1, 31);
      wait_cycles(8);
      miss_burst(per_core, 70);
      pref_settle();
      pref_counts(0, c);
      $display("[%0d] second burst at distance 31: %s", cycle, pref_text(c));
      if (c.reports_dropped <= last.reports_dropped) fail("no report dropped in the burst at distance 31");
    endtask

    // Meeting its line

    // Make the next report of a stream at distance 1 request offset 3 of its page
    static task train_two(longint page);
      walk(0, page, 0, 1, 2);
    endtask

    static task train_third(longint page, longint outcomes);
      load(0, pref_line(page, 2));
      pref_wait_outcomes(0, outcomes, $sformatf("prefetch of line %h", pref_line(page, 3)));
    endtask

    // A prefetch finds its line in the tag array, in a core's MSHR, in the WBB, parked, under a snoop and in a
    // stash's fill MSHR, and is dropped by its age at a bank held at its reserve and for want of a victim way
    static task test_pref_present_cases();
      addr_t x;
      addr_t held[$];
      longint page;
      longint start;
      longint count;
      int core;
      int other;
      int used[MAX_CORES];
      pref_start();
      l1_sets = 64;
      l1_ways = 4;
      other = 1;
      count = 0;
      pref_set(0, 1, 1);
      wait_cycles(8);

      // Line present in the tag array, read by another partition's core
      page = 700;
      x = pref_line(page, 3);
      $display("[%0d] prefetch of line %h, which is in the tag array", cycle, x);
      start = cycle;
      train_two(page);
      load(other, x);
      wait_idle();
      train_third(page, ++count);
      wait_idle();
      pref_expect(0, 0, count, 0, 0, 0, "prefetch meeting its line in the tag array");
      expect_int(pref_reads_of(x, start), 1, "fabric reads of the line");

      // Line in the MSHR of another core's miss, its fill held at the home node
      page = 701;
      x = pref_line(page, 3);
      $display("[%0d] prefetch of line %h, which a core's miss holds", cycle, x);
      start = cycle;
      train_two(page);
      fill_hold[x] = 1;
      load(other, x);
      wait_event("READ_SHARED", x, -1, start);
      train_third(page, ++count);
      pref_expect(0, 0, count, 0, 0, 0, "prefetch meeting a core's MSHR");
      fill_hold.delete(x);
      wait_idle();
      expect_int(pref_reads_of(x, start), 1, "fabric reads of the line");

      // Line in a WBB entry whose WRITE_BACK waits for its COMP
      page = 702;
      x = pref_line(page, 3);
      $display("[%0d] prefetch of line %h, which waits in the WBB", cycle, x);
      train_two(page);
      store(other, x);
      flush(other, x);
      wait_idle();
      comp_hold[x] = 1;
      start = cycle;
      maint_line(MAINT_CLEAN_INV_ADDR, x, 0);
      wait_event("WRITE_BACK", x, -1, start);
      train_third(page, ++count);
      pref_expect(0, 0, count, 0, 0, 0, "prefetch meeting a WBB entry");
      comp_hold.delete(x);
      maint_wait();
      wait_idle();
      expect_int(pref_reads_of(x, start), 0, "fabric reads of the line in the WBB");

      // Line of a request parked for want of an MSHR, every MSHR of its bank held by misses with their fills
      // held; the parking request is core 0's, made while its prefetcher is off so that it is not reported
      // A fill is selected only while more than FILL_RESERVE MSHRs of its bank are free, so the prefetch waits in
      // its entry until the fills are released, well before its age drop, and then finds the line's request
      // parked, in an MSHR or filled. Each of these is present.
      page = 703;
      x = pref_line(page, 3);
      $display("[%0d] prefetch of line %h, whose request is parked for want of an MSHR", cycle, x);
      pref_set(0, 0, 1);
      wait_cycles(8);
      for (int c = 0; c < MAX_CORES; c++) used[c] = 0;
      held.delete();
      start = cycle;
      for (int i = 0; i < MSHRS_PER_BANK; i++) begin
        core = 1;
        while (core < NUM_CORES && used[core] >= RB_SLOTS) core++;
        if (core >= NUM_CORES) core = 0;
        used[core]++;
        held.push_back(make_addr(bank_of(x), (set_of(x) + 1 + i) % SETS_PER_BANK, 900 + i));
        fill_hold[held[i]] = 1;
        load(core, held[i]);
      end
      foreach (held[i]) wait_event("READ_SHARED", held[i], -1, start);
      load(0, x);
      wait_event("REQ", x, 0, start);
      wait_cycles(40);
      expect_int(pref_reads_of(x, start), 0, "fabric reads of the parked request");
      pref_set(0, 1, 1);
      wait_cycles(8);

      // Train with a pause after each request, since parked requests keep the models busy
      for (int k = 0; k < 3; k++) begin
        load(0, pref_line(page, k));
        wait_event("REQ", pref_line(page, k), 0, start);
        wait_cycles(40);
      end
      wait_cycles(60);
      foreach (held[i]) fill_hold.delete(held[i]);
      pref_wait_outcomes(0, ++count, "prefetch meeting a parked request");
      pref_expect(0, 0, count, 0, 0, 0, "prefetch meeting a parked request");
      wait_idle();
      expect_int(pref_reads_of(x, start), 1, "fabric reads of the line, the parked request's alone");

      // Line of a read parked behind the line's WBB entry, whose WRITE_BACK waits for its COMP
      page = 706;
      x = pref_line(page, 3);
      $display("[%0d] prefetch of line %h, whose read is parked behind its WBB entry", cycle, x);
      train_two(page);
      store(other, x);
      flush(other, x);
      wait_idle();
      comp_hold[x] = 1;
      start = cycle;
      maint_line(MAINT_CLEAN_INV_ADDR, x, 0);
      wait_event("WRITE_BACK", x, -1, start);
      load(other, x);
      wait_event("REQ", x, other, start);
      wait_cycles(40);
      expect_int(count_since("RSP_DATA", x, other, start), 0, "responses to the read behind the WBB entry");
      train_third(page, ++count);
      pref_expect(0, 0, count, 0, 0, 0, "prefetch meeting a read parked behind a WBB entry");
      comp_hold.delete(x);
      maint_wait();
      wait_idle();
      expect_int(pref_reads_of(x, start), 1, "fabric reads of the line, the parked read's alone");

      // Line in the tag array under a snoop whose probe ack is held
      page = 704;
      x = pref_line(page, 3);
      $display("[%0d] prefetch of line %h under a snoop", cycle, x);
      train_two(page);
      load(other, x);
      wait_idle();
      start = cycle;
      pack_hold[other] = 1;
      peer(PEER_WRITE, x);
      wait_event("PRB", x, other, start);
      train_third(page, ++count);
      pref_expect(0, 0, count, 0, 0, 0, "prefetch meeting a snoop");
      pack_hold[other] = 0;
      wait_idle();
      expect_int(pref_reads_of(x, start), 0, "fabric reads of the snooped line");

      // Line in the fill MSHR of a stash of another partition, its fill held at the home node
      page = 705;
      x = pref_line(page, 3);
      $display("[%0d] prefetch of line %h, which a stash's fill MSHR holds", cycle, x);
      train_two(page);
      stash_enable(8'(1 << other));
      fill_hold[x] = 1;
      start = cycle;
      stash(x, other);
      wait_event("READ_SHARED", x, -1, start);
      train_third(page, ++count);
      pref_expect(0, 0, count, 0, 0, 0, "prefetch meeting a stash's fill MSHR");
      fill_hold.delete(x);
      wait_idle();
      expect_int(pref_reads_of(x, start), 1, "fabric reads of the line, the stash's alone");
      stash_enable(8'h00);

      // Every MSHR of the line's bank held past the age drop: the prefetch waits in its entry and is dropped
      page = 708;
      x = pref_line(page, 3);
      $display("[%0d] prefetch of line %h with every MSHR of its bank held past its age drop", cycle, x);
      train_two(page);
      for (int c = 0; c < MAX_CORES; c++) used[c] = 0;
      held.delete();
      start = cycle;
      for (int i = 0; i < MSHRS_PER_BANK; i++) begin
        core = 1;
        while (core < NUM_CORES && used[core] >= RB_SLOTS) core++;
        if (core >= NUM_CORES) core = 0;
        used[core]++;
        held.push_back(make_addr(bank_of(x), (set_of(x) + 1 + i) % SETS_PER_BANK, 920 + i));
        fill_hold[held[i]] = 1;
        load(core, held[i]);
      end
      foreach (held[i]) wait_event("READ_SHARED", held[i], -1, start);
      load(0, pref_line(page, 2));
      wait_event("REQ", pref_line(page, 2), 0, start);
      wait_cycles(FILL_AGE_MAX + 100);
      pref_expect(0, 0, count, 1, 0, 0, "prefetch aged out while its bank was at the reserve");
      foreach (held[i]) fill_hold.delete(held[i]);
      wait_idle();
      expect_int(pref_reads_of(x, start), 0, "fabric reads of the dropped prefetch");

      // The prefetch's only way is locked by the miss of another line of its set: dropped at its T4
      page = 707;
      x = pref_line(page, 3);
      $display("[%0d] prefetch of line %h whose only way is locked by another miss", cycle, x);
      reg_write(REG_CTRL, 1 << CTRL_PART_EN);
      reg_write(REG_PART_OVERRIDE_BASE, (1 << OVERRIDE_EN_BIT) | 1);
      reg_write(REG_PART_OVERRIDE_BASE + PART_OVERRIDE_STRIDE * other, (1 << OVERRIDE_EN_BIT) | 1);
      wait_cycles(100);
      train_two(page);
      start = cycle;
      held.delete();
      held.push_back(make_addr(bank_of(x), set_of(x), 990));
      fill_hold[held[0]] = 1;
      load(other, held[0]);
      wait_event("READ_SHARED", held[0], -1, start);
      load(0, pref_line(page, 2));
      pref_wait_outcomes(0, count + 2, "prefetch with its only way locked");
      pref_expect(0, 0, count, 2, 0, 0, "prefetch dropped for want of a victim way");
      fill_hold.delete(held[0]);
      wait_idle();
      expect_int(pref_reads_of(x, start), 0, "fabric reads of the dropped prefetch");
      reg_write(REG_PART_OVERRIDE_BASE, 0);
      reg_write(REG_PART_OVERRIDE_BASE + PART_OVERRIDE_STRIDE * other, 0);
      reg_write(REG_CTRL, 0);
      wait_cycles(100);

      // Read every line back
      for (int i = 0; i < 9; i++) load(NUM_CORES - 1, pref_line(700 + i, 3));
      wait_idle();
      pref_settle();
      pref_expect_outcomes(0, count + 2, "at the end");
      pref_expect(0, 0, count, 2, 0, 0, "at the end");
    endtask

    // A WRITE_PARTIAL meets a prefetch MSHR before and after its READ_SHARED transfers
    static task test_pref_store_merge();
      addr_t x;
      addr_t blockers[$];
      longint page;
      longint start;
      longint hits_before;
      longint misses_before;
      longint h;
      longint m;
      int writer;
      int count;
      int core;
      bit merged;
      pref_count_t c;
      pref_start();
      home_grant_e = 100;
      writer = 1;
      pref_set(0, 1, 1);
      wait_cycles(8);

      // Round 0: the bank's reads back up behind FREQ, so the prefetch's READ_SHARED waits inside the block
      page = 800;
      x = pref_line(page, 3);
      train_two(page);
      count = MSHRS_PER_BANK - FILL_RESERVE - 1 - ((bank_of(pref_line(page, 2)) == bank_of(x)) ? 1 : 0);
      $display("[%0d] store meets the prefetch MSHR of line %h behind %0d reads of its bank held on FREQ", cycle, x, count);
      freq_ready_pct = 0;
      start = cycle;
      for (int i = 0; i < count; i++) begin
        blockers.push_back(make_addr(bank_of(x), (set_of(x) + 1 + i) % SETS_PER_BANK, 950 + i));
        core = 1 + i % (NUM_CORES - 1);
        load(core, blockers[i]);
      end
      foreach (blockers[i]) wait_event("REQ", blockers[i], -1, start);
      wait_cycles(40);
      train_third(page, 1);
      pref_expect(0, 1, 0, 0, 0, 0, "prefetch MSHR allocated");
      pref_demand(writer, hits_before, misses_before);
      partial(writer, x, 64'h0000_0000_00ff_ff00);
      wait_event("REQ", x, writer, start);
      wait_cycles(80);
      expect_int(count_since("RSP_ACK", x, writer, start), 0, "acks of the store before the fill");
      expect_int(pref_reads_of(x, start), 0, "fabric reads of the line while FREQ is held");
      freq_ready_pct = 100;
      wait_idle();

      // Both outcomes are allowed while the read waits inside the block, and the data are the same
      merged = count_since("READ_SHARED", x, -1, start) == 0;
      $display("[%0d] the store %s", cycle, merged ? "merged into the prefetch MSHR" : "waited and ran after the fill");
      if (merged) begin
        expect_int(count_since("READ_UNIQUE", x, -1, start), 1, "READ_UNIQUE of the prefetch with the merged store");
        pref_expect(0, 1, 0, 0, 0, 0, "after the merged store");
      end else begin
        expect_int(count_since("READ_SHARED", x, -1, start), 1, "READ_SHARED of the prefetch");
        expect_int(count_since("READ_UNIQUE", x, -1, start), 0, "READ_UNIQUEs after a fill granted E");
        pref_expect(0, 1, 0, 0, 1, 0, "after the store hit the prefetched line");
      end
      expect_true(event_cycle("RSP_ACK", x, writer, start) > event_cycle("FILL", x, -1, start), "store acked after the fill");
      pref_expect_bit(x, 0, "line after the store");
      pref_demand(writer, h, m);
      expect_int(m - misses_before, 1, "MISSES of the store that met the prefetch MSHR");
      expect_int(h - hits_before, 0, "HITS of the store that met the prefetch MSHR");

      // Read the stored bytes back: a hit, and no first hit
      pref_counts(0, c);
      load(0, x);
      wait_idle();
      pref_expect(0, 1, 0, 0, c.first_hit, 0, "read after the store");

      // Round 1: the READ_SHARED has transferred and its fill is held, so the store waits and then hits
      page = 801;
      x = pref_line(page, 3);
      $display("[%0d] store meets the prefetch MSHR of line %h after its READ_SHARED", cycle, x);
      train_two(page);
      fill_hold[x] = 1;
      start = cycle;
      train_third(page, 2);
      wait_event("READ_SHARED", x, -1, start);
      pref_expect(0, 2, 0, 0, -1, 0, "second prefetch MSHR allocated");
      pref_counts(0, c);
      pref_demand(writer, hits_before, misses_before);
      partial(writer, x, 64'hff00_0000_0000_0000);
      wait_event("REQ", x, writer, start);
      wait_cycles(80);
      expect_int(count_since("RSP_ACK", x, writer, start), 0, "acks of the store before the fill");
      fill_hold.delete(x);
      wait_idle();
      expect_int(count_since("READ_SHARED", x, -1, start), 1, "READ_SHARED of the prefetch");
      expect_int(count_since("READ_UNIQUE", x, -1, start), 0, "READ_UNIQUEs after a fill granted E");
      expect_true(event_cycle("RSP_ACK", x, writer, start) > event_cycle("FILL", x, -1, start), "store acked after the fill");
      pref_expect(0, 2, 0, 0, c.first_hit + 1, 0, "store replayed as the first hit");
      pref_expect_bit(x, 0, "line after the store");
      pref_demand(writer, h, m);
      expect_int(m - misses_before, 1, "MISSES of the store that met the prefetch MSHR");
      expect_int(h - hits_before, 0, "HITS of the store that met the prefetch MSHR");
      load(0, x);
      wait_idle();
      pref_settle();
      pref_expect_outcomes(0, 2, "at the end");
      home_grant_e = 50;
    endtask

    // A store is the first access to a prefetched line, granted E and granted S
    static task test_pref_store_first();
      addr_t x;
      addr_t y;
      longint page;
      longint start;
      longint total;
      int writer;
      pref_start();
      writer = 1;
      total = 0;
      pref_set(0, 1, 1);
      wait_cycles(8);
      for (int round = 0; round < 2; round++) begin
        home_grant_e = (round == 0) ? 100 : 0;
        page = 820 + round;
        x = pref_line(page, 3);
        y = pref_line(page, 4);
        $display("[%0d] round %0d: stores to prefetched lines %h and %h granted %s", cycle, round, x, y,
                 round == 0 ? "E" : "S");
        start = cycle;
        walk(0, page, 0, 1, 3);
        misses[0] += 3;
        requests[0] += 1;
        total += 1;
        pref_expect_bit(x, 1, "prefetched line");
        check_exact(0, "prefetch filled");

        // RD_UNIQUE of the prefetcher's own partition: a hit on E, a miss on S that refetches
        store(0, x);
        pref_quiet();
        requests[0] += 1;
        total += 1;
        if (round == 0) begin
          hits[0]++;
          first_hits[0]++;
          expect_int(count_since("READ_UNIQUE", x, -1, start), 0, "READ_UNIQUEs of a store hitting E");
        end else begin
          misses[0]++;
          expect_int(count_since("READ_UNIQUE", x, -1, start), 1, "READ_UNIQUEs of a store to an S line");
        end
        pref_expect_bit(x, 0, "line after the store");
        expect_int(pref_reads_of(y, start), 1, "reads of the next line, requested by the store's report");
        check_exact(0, "after the store");

        // WRITE_PARTIAL of another partition: a first hit of partition 0 on E, and no report of its own
        partial(writer, y, 64'h0000_0000_0000_ff00);
        wait_idle();
        if (round == 0) begin
          first_hits[0]++;
          pref_expect_demand(writer, round + 1, -1, "partial store hitting E");
        end else begin
          expect_int(count_since("READ_UNIQUE", y, -1, start), 1, "READ_UNIQUEs of a partial store to an S line");
        end
        pref_expect_bit(y, 0, "line after the partial store");
        expect_int(pref_reads_of(pref_line(page, 5), start), 0, "reads of offset 5, which nothing requested");
        check_exact(0, "after the partial store");
        pref_expect(writer, 0, 0, 0, 0, 0, "partition of the partial store");
        load(0, y);
        wait_idle();
        hits[0]++;
        check_exact(0, "read of the stored line");
      end
      home_grant_e = 50;
      pref_settle();
      pref_expect_outcomes(0, total, "at the end");
    endtask

    // Errors

    // Prefetch offset 3 of a fresh page into the L2 and return it with its way
    static task prefetch_one(longint page, output addr_t x, output int way);
      pref_count_t c;
      pref_counts(0, c);
      walk(0, page, 0, 1, 3);
      x = pref_line(page, 3);
      pref_wait_outcomes(0, c.filled + c.present + c.dropped + 1, $sformatf("prefetch of line %h", x));
      wait_idle();
      pref_expect(0, c.filled + 1, c.present, c.dropped, -1, -1, $sformatf("prefetch of line %h", x));
      pref_expect_bit(x, 1, "prefetched line before the error");
      must_find_way(x, way);
    endtask

    // Read a prefetched line with an error in its tag or data entry, and check the first hit and the log
    static task error_case(longint page, int array, int first, int second, int word, int expected_class,
                           bit counts_first_hit, string what);
      addr_t x;
      int way;
      longint start;
      pref_count_t counts_before;
      pref_count_t after;
      prefetch_one(page, x, way);
      $display("[%0d] %s on prefetched line %h, way %0d", cycle, what, x, way);
      if (array == ARR_TAG) flip_code_pair(ARR_TAG, bank_of(x), set_of(x), way, 0, first, second);
      else flip_code_pair(ARR_DATA, bank_of(x), set_of(x), way, word, first, second);
      pref_counts(0, counts_before);
      start = cycle;
      load(0, x);
      pref_quiet();
      pref_counts(0, after);
      expect_int(after.first_hit - counts_before.first_hit, counts_first_hit ? 1 : 0, $sformatf("first hits after the %s", what));
      if (array == ARR_DATA && expected_class == ERR_UE_RECOVERED)
        expect_int(count_since("READ_SHARED", x, -1, start), 1, "refetches of the line");
      errlog_collect(1);
      expect_log(expected_class, array, bank_of(x), set_of(x), way, array == ARR_DATA ? word : 0);
      expect_log_empty();
      reg_write(REG_IRQ_STATUS, 32'hff);
    endtask

    static task test_pref_errors();
      addr_t x;
      int way;
      pref_count_t c;
      pref_start();
      pref_set(0, 1, 1);
      wait_cycles(8);

      // Single-bit errors keep the bit, and the hit that corrects them counts the first hit
      error_case(900, ARR_TAG, TAG_PF_BIT, -1, 0, ERR_CORRECTABLE, 1, "tag single-bit error in the prefetched bit");
      error_case(901, ARR_TAG, TAG_TAG_LSB, -1, 0, ERR_CORRECTABLE, 1, "tag single-bit error in the tag");
      error_case(902, ARR_DATA, 7, -1, 2, ERR_CORRECTABLE, 1, "data single-bit error");

      // A tag restored from the directory copy has the bit clear, so no first hit
      // Whether the access that finds the error counts as a hit or a miss is not specified, so neither the
      // demand counters nor a report it may make are checked.
      error_case(903, ARR_TAG, TAG_PF_BIT, TAG_STATE_LSB, 0, ERR_UE_RECOVERED, 0, "tag double-bit error");

      // A data double-bit error in the clean line is found by the hit, which counts the first hit, then refetched
      error_case(904, ARR_DATA, 12, 50, 5, ERR_UE_RECOVERED, 1, "data double-bit error");

      // Poisoned fill data are installed with the bit set, and the read carries the poison
      x = pref_line(905, 3);
      dram_poison[x] = 8'h10;
      prefetch_one(905, x, way);
      pref_counts(0, c);
      load(0, x);
      pref_quiet();
      pref_expect(0, -1, -1, -1, c.first_hit + 1, -1, "read of a poisoned prefetched line");
      errlog_poll();
      expect_log_empty();
      pref_settle();
    endtask

    // Maintenance

    // Wait until the filled prefetches among lines have sent their READ_SHARED
    static task wait_fill_reads(addr_t lines[$], longint filled, longint since);
      int seen;
      int waited;
      waited = 0;
      seen = 0;
      while (waited < 3000) begin
        seen = 0;
        foreach (lines[i]) seen += count_since("READ_SHARED", lines[i], -1, since);
        if (seen >= filled) break;
        wait_cycles(4);
        waited += 4;
      end
      if (seen < filled) fail($sformatf("%0d READ_SHAREDs of %0d filled prefetches within 3,000 cycles", seen, filled));
    endtask

    // Flush the partition and disable a way while prefetch fills are in flight
    static task test_pref_flush_disable();
      addr_t held[$];
      addr_t a;
      longint page;
      longint start;
      longint total;
      logic [31:0] status;
      int waited;
      int way;
      int bit_value;
      pref_count_t c;
      pref_count_t counts_before;
      pref_start();
      pref_set(0, 1, 4);
      wait_cycles(8);

      // Hold the fills of offsets 3 to 6, then flush partition 0 while they are in flight
      page = 1000;
      held.delete();
      for (int k = 3; k < 7; k++) begin
        held.push_back(pref_line(page, k));
        fill_hold[pref_line(page, k)] = 1;
      end
      start = cycle;
      walk(0, page, 0, 1, 2);
      load(0, pref_line(page, 2));
      wait_event("RSP_DATA", pref_line(page, 2), 0, start);
      pref_wait_outcomes(0, 4, "prefetches before the flush");
      pref_counts(0, c);
      wait_fill_reads(held, c.filled, start);
      $display("[%0d] flush of partition 0 with %0d prefetch fills in flight (%s)", cycle, c.filled, pref_text(c));
      reg_write(REG_MAINT_CMD, (1 << MAINT_START_BIT) | (0 << MAINT_PART_LSB) | MAINT_FLUSH_PART);
      wait_cycles(200);
      reg_read(REG_MAINT_STATUS, status);
      if (c.filled > 0 && status[MAINT_STATUS_DONE_BIT]) fail("the flush was done before the prefetch fills it covers");
      foreach (held[i]) fill_hold.delete(held[i]);
      maint_wait();
      wait_idle();
      for (int k = 0; k < 7; k++) begin
        line_way(pref_line(page, k), way);
        if (way >= 0) fail($sformatf("line %h of partition 0 is in way %0d after the flush", pref_line(page, k), way));
      end

      // The stream survived the flush: the next read misses, is reported in the window and requests offset 7
      start = cycle;
      load(0, pref_line(page, 3));
      pref_quiet();
      total = 5;
      expect_int(pref_reads_of(pref_line(page, 7), start), 1, "reads of offset 7 after the flush");
      pref_expect_outcomes(0, total, "after the flush");

      // Give partition 0 ways 0 and 1, hold the fills of another stream and disable way 0 in every bank
      reg_write(REG_CTRL, 1 << CTRL_PART_EN);
      reg_write(REG_PART_OVERRIDE_BASE, (1 << OVERRIDE_EN_BIT) | 3);
      wait_cycles(100);
      page = 1001;
      held.delete();
      for (int k = 3; k < 7; k++) begin
        held.push_back(pref_line(page, k));
        fill_hold[pref_line(page, k)] = 1;
      end
      pref_counts(0, counts_before);
      start = cycle;
      walk(0, page, 0, 1, 2);
      load(0, pref_line(page, 2));
      wait_event("RSP_DATA", pref_line(page, 2), 0, start);
      total += 4;
      pref_wait_outcomes(0, total, "prefetches before the way disable");
      pref_counts(0, c);
      wait_fill_reads(held, c.filled - counts_before.filled, start);
      // A WAY_ENABLE write while a sweep runs is ignored, so the banks are disabled one after the other, the bank
      // of the first held fill first and with every fill still held as its sweep starts
      $display("[%0d] disable of way 0 in bank %0d with prefetch fills in flight (%s)", cycle, bank_of(held[0]),
               pref_text(c));
      for (int i = 0; i < NUM_BANKS; i++) begin
        int b;
        b = (bank_of(held[0]) + i) % NUM_BANKS;
        reg_write(REG_WAY_ENABLE_BASE + WAY_ENABLE_STRIDE * b, ((1 << NUM_WAYS) - 1) & ~1);
        if (i == 0) begin
          wait_cycles(200);
          foreach (held[j]) fill_hold.delete(held[j]);
        end
        wait_cycles(80);
        reg_read(REG_STATUS, status);
        waited = 0;
        while (status[STATUS_MAINT_BUSY] && waited < 20000) begin
          reg_read(REG_STATUS, status);
          waited += 4;
        end
        if (status[STATUS_MAINT_BUSY]) fail($sformatf("the way disable sweep of bank %0d did not end within 20,000 cycles", b));
        reg_expect(REG_WAY_ENABLE_BASE + WAY_ENABLE_STRIDE * b, ((1 << NUM_WAYS) - 1) & ~1);
      end
      wait_idle();
      for (int k = 0; k < 7; k++) begin
        a = pref_line(page, k);
        pref_line_bit(a, bit_value, way);
        if (way == 0) fail($sformatf("line %h is in disabled way 0 after the sweep", a));
        if (k >= 3 && way > 0 && bit_value != 1)
          fail($sformatf("prefetched line %h kept in way %0d has the prefetched bit clear", a, way));
      end

      // Restore the ways and read every line back from another partition
      for (int b = 0; b < NUM_BANKS; b++) reg_write(REG_WAY_ENABLE_BASE + WAY_ENABLE_STRIDE * b, (1 << NUM_WAYS) - 1);
      reg_write(REG_PART_OVERRIDE_BASE, 0);
      reg_write(REG_CTRL, 0);
      wait_cycles(100);
      for (int k = 0; k < 8; k++) begin
        load(NUM_CORES - 1, pref_line(1000, k));
        load(NUM_CORES - 1, pref_line(1001, k));
      end
      wait_idle();
      pref_settle();
      pref_expect_outcomes(0, total, "at the end");
    endtask

    // Reset

    // Reset with a stream trained and its prefetch fills in flight, then enable the prefetcher and read in the
    // first cycle after the reset ends
    static task test_pref_reset();
      addr_t held[$];
      longint page;
      longint start;
      longint ready_at;
      longint apb_at;
      longint after;
      pref_count_t c;
      pref_start();
      pref_set(0, 1, 2);
      wait_cycles(8);
      page = 1100;
      held.push_back(pref_line(page, 3));
      held.push_back(pref_line(page, 4));
      foreach (held[i]) fill_hold[held[i]] = 1;
      start = cycle;
      walk(0, page, 0, 1, 2);
      load(0, pref_line(page, 2));
      wait_event("RSP_DATA", pref_line(page, 2), 0, start);
      pref_wait_outcomes(0, 2, "prefetches before the reset");
      pref_expect(0, 2, 0, 0, 0, 0, "prefetches before the reset");
      wait_event("READ_SHARED", held[0], -1, start);
      wait_event("READ_SHARED", held[1], -1, start);
      $display("[%0d] reset with a trained stream and two prefetch fills in flight", cycle);

      // Reset, and offer a PREF_CTRL write and a read so both transfer in the first cycle after the sweep
      for (int c2 = 0; c2 < NUM_CORES; c2++) cmd_q[c2].delete();
      pulse_reset(6);
      foreach (held[i]) fill_hold.delete(held[i]);
      after = cycle;
      fork
        pref_set(0, 1, 2);
      join_none
      load(0, pref_line(1101, 0));
      ready_at = -1;
      apb_at = -1;
      while (ready_at < 0 || apb_at < 0) begin
        @(posedge clk);
        if (ready_at < 0 && core_req_ready[0]) ready_at = cycle;
        if (apb_at < 0 && apb_psel && apb_penable && apb_pready) apb_at = cycle;
        if (cycle > after + SETS_PER_BANK + 2000) break;
      end
      wait_cycles(2);
      $display("[%0d] core port ready at cycle %0d, PREF_CTRL written at cycle %0d, read accepted at cycle %0d", cycle,
               ready_at, apb_at, event_cycle("REQ", pref_line(1101, 0), 0, after));
      expect_int(apb_at, ready_at, "cycle of the PREF_CTRL write");
      expect_int(event_cycle("REQ", pref_line(1101, 0), 0, after), ready_at, "cycle of the first read");
      wait_idle();
      reg_expect(REG_PREF_CTRL_BASE, (1 << PREF_EN_BIT) | (2 << PREF_MAX_LSB));
      for (int p = 1; p < MAX_CORES; p++) reg_expect(REG_PREF_CTRL_BASE + PREF_CTRL_STRIDE * p, 0);
      pref_expect_distance(0, 2, PREF_STEP_FULL, "after the reset");
      pref_expect_zero("after the reset and the first read");

      // The stream of the old page is gone: its next lines miss and train a new one
      start = cycle;
      walk(0, page, 3, 1, 2);
      expect_int(pref_reads_of(pref_line(page, 5), start), 0, "reads of offset 5 of the page trained before the reset");
      walk(0, page, 5, 1, 1);
      expect_int(pref_reads_of(pref_line(page, 6), start), 1, "reads of offset 6 by the new stream");
      expect_int(pref_reads_of(pref_line(page, 7), start), 1, "reads of offset 7 by the new stream");

      // The read in the first cycle follows either PREF_CTRL value, so the new page prefetches from its third or
      // its fourth read on
      walk(0, 1101, 0, 1, 6, 1);
      pref_settle();
      pref_counts(0, c);
      $display("[%0d] after the reset: %s", cycle, pref_text(c));
      if (!((c.filled == 7 && c.first_hit == 3) || (c.filled == 6 && c.first_hit == 2)))
        fail($sformatf("prefetch counters after the reset are %s, expected 7 filled and 3 first hits, or 6 and 2",
                       pref_text(c)));
      expect_int(c.present + c.dropped + c.reports_dropped, 0, "prefetches present or dropped and reports dropped");
    endtask

    // Registers and distance

    // PREF_CTRL.MAX changes apply to later requests, and PREF_DISTANCE follows
    static task test_pref_max_change();
      longint page;
      longint start;
      longint total;
      longint reads;
      pref_start();
      page = 1200;
      pref_set(0, 1, 31);
      wait_cycles(8);
      pref_expect_distance(0, 31, PREF_STEP_FULL, "MAX 31");
      start = cycle;
      walk(0, page, 0, 1, 3);
      total = 31;
      pref_wait_outcomes(0, total, "31 prefetches");
      wait_idle();
      pref_expect_outcomes(0, total, "after training at distance 31");
      for (int k = 3; k <= 33; k++)
        if (pref_roomy()) expect_int(pref_reads_of(pref_line(page, k), start), 1, $sformatf("reads of offset %0d", k));
      expect_int(pref_reads_of(pref_line(page, 34), start), 0, "reads of offset 34");

      // Lower MAX to 8: nothing more is requested until the stream is within 8 of its furthest line
      pref_set(0, 1, 8);
      wait_cycles(4);
      pref_expect_distance(0, 8, PREF_STEP_FULL, "MAX 8");
      walk(0, page, 0, 1, 26, 3);
      pref_expect_outcomes(0, total, "reads 3 to 25 at distance 8");
      expect_int(pref_reads_of(pref_line(page, 34), start), 0, "reads of offset 34 before the stream reaches 26");
      walk(0, page, 0, 1, 31, 26);
      total += 5;
      pref_expect_outcomes(0, total, "reads 26 to 30 at distance 8");
      for (int k = 34; k <= 38; k++) expect_int(pref_reads_of(pref_line(page, k), start), 1, $sformatf("reads of offset %0d", k));

      // MAX 0 stops requests while reports go on
      pref_set(0, 1, 0);
      wait_cycles(4);
      pref_expect_distance(0, 0, PREF_STEP_FULL, "MAX 0");
      walk(0, page, 0, 1, 34, 31);
      pref_expect_outcomes(0, total, "reads 31 to 33 at distance 0");

      // MAX 4: offset 39 is requested once the stream is at 35
      pref_set(0, 1, 4);
      wait_cycles(4);
      pref_expect_distance(0, 4, PREF_STEP_FULL, "MAX 4");
      walk(0, page, 0, 1, 35, 34);
      pref_expect_outcomes(0, total, "read 34 at distance 4");
      walk(0, page, 0, 1, 36, 35);
      total += 1;
      pref_expect_outcomes(0, total, "read 35 at distance 4");
      expect_int(pref_reads_of(pref_line(page, 39), start), 1, "reads of offset 39");
      pref_settle();
      reads = 36;
      requests[0] = total;
      if (pref_roomy()) begin
        first_hits[0] = 33;
        hits[0] = 33;
        misses[0] = 3;
        check_exact(0, "at the end");
      end else begin
        check_loose(0, reads, "at the end");
      end
    endtask

    // The register map of the prefetcher: fields, read-only registers, missing partitions, freeze and clear
    static task test_pref_regs();
      logic [31:0] value;
      bit slverr;
      longint page;
      pref_start();
      reg_expect(12'h004, 32'h0001_0002);
      for (int p = 0; p < MAX_CORES; p++) begin
        reg_expect(12'h0C0 + 4 * p, 0);
        reg_expect(12'h0E0 + 4 * p, 0);
        for (int k = 0; k < 8; k++) reg_expect(12'h500 + 32 * p + 4 * k, 0);
      end

      // Every bit written: EN and MAX stay, reserved bits and missing partitions read zero
      for (int p = 0; p < MAX_CORES; p++) reg_write(12'h0C0 + 4 * p, 32'hffff_ffff);
      wait_cycles(4);
      for (int p = 0; p < MAX_CORES; p++) begin
        reg_expect(12'h0C0 + 4 * p, (p < NUM_CORES) ? 32'h0000_1f01 : 0);
        reg_expect(12'h0E0 + 4 * p, (p < NUM_CORES) ? 32'h0000_001f : 0);
      end

      // Writes to PREF_DISTANCE and the counters are ignored without an error
      for (int p = 0; p < MAX_CORES; p++) begin
        apb_write(reg_offset(12'h0E0 + 4 * p), 32'h0000_0305, slverr);
        if (slverr) fail($sformatf("write to read-only PREF_DISTANCE[%0d] ended with PSLVERR", p));
        apb_write(reg_offset(12'h500 + 32 * p), 32'h1234_5678, slverr);
        if (slverr) fail($sformatf("write to read-only PREF_FILLED of partition %0d ended with PSLVERR", p));
      end
      for (int p = 0; p < MAX_CORES; p++) begin
        reg_expect(12'h0E0 + 4 * p, (p < NUM_CORES) ? 32'h0000_001f : 0);
        for (int k = 0; k < 8; k++) reg_expect(12'h500 + 32 * p + 4 * k, 0);
        apb_read(reg_offset(12'h500 + 32 * p + 20), value, slverr);
        if (slverr) fail($sformatf("read of offset %h in the prefetch counters ended with PSLVERR", 12'h500 + 32 * p + 20));
      end
      for (int p = 0; p < MAX_CORES; p++) reg_write(12'h0C0 + 4 * p, 0);
      wait_cycles(4);
      for (int p = 0; p < MAX_CORES; p++) reg_expect(12'h0E0 + 4 * p, 0);

      // Count a short stream, freeze, count nothing, thaw and clear
      pref_set(0, 1, 1);
      wait_cycles(8);
      page = 1300;
      walk(0, page, 0, 1, 5);
      pref_expect(0, 3, 0, 0, 2, 0, "stream of five reads at distance 1");
      reg_write(REG_COUNTER_CTRL, 1 << COUNTER_FREEZE_BIT);
      walk(0, page, 0, 1, 7, 5);
      pref_expect(0, 3, 0, 0, 2, 0, "two more reads while frozen");
      expect_int(pref_reads_of(pref_line(page, 7)), 1, "reads of offset 7 requested while frozen");
      reg_write(REG_COUNTER_CTRL, 0);
      walk(0, page, 0, 1, 8, 7);
      pref_expect(0, 4, 0, 0, 3, 0, "one more read after the freeze");
      reg_write(REG_COUNTER_CTRL, 1 << COUNTER_CLEAR_BIT);
      pref_expect_zero("after CLEAR");
      pref_settle();
    endtask

    // Run a test of this group, or return 0 when the name is not one of them
    static task run(string name, output bit found);
      found = 1;
      case (name)
        "pref_strides": test_pref_strides();
        "pref_page_cross": test_pref_page_cross();
        "pref_two_streams": test_pref_two_streams();
        "pref_lru_replace": test_pref_lru_replace();
        "pref_out_of_order": test_pref_out_of_order();
        "pref_not_demand": test_pref_not_demand();
        "pref_disabled": test_pref_disabled();
        "pref_report_drop": test_pref_report_drop();
        "pref_present_cases": test_pref_present_cases();
        "pref_store_merge": test_pref_store_merge();
        "pref_store_first": test_pref_store_first();
        "pref_errors": test_pref_errors();
        "pref_flush_disable": test_pref_flush_disable();
        "pref_reset": test_pref_reset();
        "pref_max_change": test_pref_max_change();
        "pref_regs": test_pref_regs();
        default: found = 0;
      endcase
    endtask
  endclass

  // Find the test in this group
  task automatic run_test_pref(string name, output bit found);
    lt_tests_pref::run(name, found);
  endtask
