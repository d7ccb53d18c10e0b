// Top-level tests: internal fills and stashing

  // Fill read monitor
  // A fabric read of a stashed line that no core uses is the read of a fill MSHR. It is counted from its FREQ
  // transfer to its last fill beat, which lies inside the life of the MSHR, so the counts are lower bounds of the
  // fill MSHRs a bank holds.
  int fill_watch_part[addr_t];
  bit fill_watch_demand[addr_t];
  int fill_watch_open_part[int];
  int fill_watch_open_bank[int];
  bit fill_watch_check_reserve;
  int fill_watch_fills[NUM_BANKS];
  int fill_watch_fills_peak[NUM_BANKS];
  int fill_watch_part_now[NUM_BANKS][MAX_CORES];
  int fill_watch_part_peak[NUM_BANKS][MAX_CORES];
  int fill_watch_demand_now[NUM_BANKS];
  int fill_watch_demand_peak[NUM_BANKS];
  int fill_watch_reads_peak[NUM_BANKS];
  longint fill_watch_fill_reads;

  // Request wait monitor
  // A request is timed from its REQ transfer to the last transfer of its response, leaving out the cycles in
  // which its own core refuses an offered response.
  bit fill_watch_timing;
  bit fill_watch_req_open[MAX_CORES][NUM_TXN];
  longint fill_watch_req_start[MAX_CORES][NUM_TXN];
  longint fill_watch_req_excused[MAX_CORES][NUM_TXN];
  addr_t fill_watch_req_addr[MAX_CORES][NUM_TXN];
  longint fill_watch_req_count;
  longint fill_watch_req_worst;

  // First connected cycle and first stash taken after a reset, and the cycle each stash was answered
  longint fill_watch_connected = -1;
  longint fill_watch_first_stash = -1;
  addr_t fill_watch_stash_id[int];
  longint fill_watch_answered[addr_t];

  function automatic int fill_watch_in_flight();
    int total;
    total = 0;
    for (int b = 0; b < NUM_BANKS; b++) total += fill_watch_fills[b];
    return total;
  endfunction

  function automatic void fill_watch_clear();
    fill_watch_fill_reads = 0;
    fill_watch_req_count = 0;
    fill_watch_req_worst = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      fill_watch_fills_peak[b] = fill_watch_fills[b];
      fill_watch_demand_peak[b] = fill_watch_demand_now[b];
      fill_watch_reads_peak[b] = fill_watch_fills[b] + fill_watch_demand_now[b];
      for (int p = 0; p < MAX_CORES; p++) fill_watch_part_peak[b][p] = fill_watch_part_now[b][p];
    end
  endfunction

  function automatic void fill_watch_close(int core, int txn);
    longint taken;
    if (!fill_watch_req_open[core][txn]) return;
    fill_watch_req_open[core][txn] = 0;
    taken = cycle - fill_watch_req_start[core][txn] - fill_watch_req_excused[core][txn];
    fill_watch_req_count++;
    if (taken > fill_watch_req_worst) fill_watch_req_worst = taken;
    if (taken > RESPONSE_BOUND)
      fail($sformatf("core %0d txn %0d to line %h took %0d counted cycles from acceptance to its response, above %0d",
                     core, txn, fill_watch_req_addr[core][txn], taken, RESPONSE_BOUND));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_watch_open_part.delete();
      fill_watch_open_bank.delete();
      for (int b = 0; b < NUM_BANKS; b++) begin
        fill_watch_fills[b] = 0;
        fill_watch_demand_now[b] = 0;
        for (int p = 0; p < MAX_CORES; p++) fill_watch_part_now[b][p] = 0;
      end
      for (int c = 0; c < MAX_CORES; c++)
        for (int t = 0; t < NUM_TXN; t++) fill_watch_req_open[c][t] = 0;
      fill_watch_connected = -1;
      fill_watch_first_stash = -1;
      fill_watch_stash_id.delete();
    end else begin
      if (fill_watch_connected < 0 && fab_coh_req && fab_coh_ack) fill_watch_connected = cycle;
      if (fab_snp_valid && fab_snp_ready && fab_snp_type == FSNP_STASH) begin
        if (fill_watch_first_stash < 0) fill_watch_first_stash = cycle;
        fill_watch_stash_id[int'(fab_snp_id)] = fab_snp_addr;
      end
      if (fab_srsp_valid && fab_srsp_ready && fab_srsp_kind == FSRSP_SNP_RESP && fill_watch_stash_id.exists(int'(fab_srsp_id))) begin
        fill_watch_answered[fill_watch_stash_id[int'(fab_srsp_id)]] = cycle;
        fill_watch_stash_id.delete(int'(fab_srsp_id));
      end

      // Count fill and demand reads apart
      if (fab_req_valid && fab_req_ready && (fab_req_opcode == FOP_READ_SHARED || fab_req_opcode == FOP_READ_UNIQUE)) begin
        int txn;
        int b;
        txn = int'(fab_req_txn_id);
        b = bank_of(fab_req_addr);
        fill_watch_open_bank[txn] = b;
        if (fill_watch_part.exists(fab_req_addr) && !fill_watch_demand.exists(fab_req_addr)) begin
          int p;
          p = fill_watch_part[fab_req_addr];
          fill_watch_open_part[txn] = p;
          fill_watch_fill_reads++;
          fill_watch_fills[b]++;
          fill_watch_part_now[b][p]++;
          if (fill_watch_fills[b] > fill_watch_fills_peak[b]) fill_watch_fills_peak[b] = fill_watch_fills[b];
          if (fill_watch_part_now[b][p] > fill_watch_part_peak[b][p]) fill_watch_part_peak[b][p] = fill_watch_part_now[b][p];
          if (fill_watch_check_reserve && fill_watch_fills[b] > MSHRS_PER_BANK - FILL_RESERVE)
            fail($sformatf("bank %0d has %0d fill reads in flight, above MSHRS_PER_BANK - FILL_RESERVE = %0d", b,
                           fill_watch_fills[b], MSHRS_PER_BANK - FILL_RESERVE));
        end else begin
          fill_watch_open_part[txn] = -1;
          fill_watch_demand_now[b]++;
          if (fill_watch_demand_now[b] > fill_watch_demand_peak[b]) fill_watch_demand_peak[b] = fill_watch_demand_now[b];
        end
        if (fill_watch_fills[b] + fill_watch_demand_now[b] > fill_watch_reads_peak[b])
          fill_watch_reads_peak[b] = fill_watch_fills[b] + fill_watch_demand_now[b];
      end
      if (fab_up_valid && fab_up_ready && fab_up_data_valid && fab_up_beat && fill_watch_open_part.exists(int'(fab_up_txn_id))) begin
        int txn;
        int b;
        txn = int'(fab_up_txn_id);
        b = fill_watch_open_bank[txn];
        if (fill_watch_open_part[txn] >= 0) begin
          fill_watch_fills[b]--;
          fill_watch_part_now[b][fill_watch_open_part[txn]]--;
        end else begin
          fill_watch_demand_now[b]--;
        end
        fill_watch_open_part.delete(txn);
        fill_watch_open_bank.delete(txn);
      end

      // Time every request of every core
      if (fill_watch_timing) begin
        for (int c = 0; c < NUM_CORES; c++)
          if (core_rsp_valid[c] && !core_rsp_ready[c])
            for (int t = 0; t < NUM_TXN; t++)
              if (fill_watch_req_open[c][t]) fill_watch_req_excused[c][t]++;
        for (int c = 0; c < NUM_CORES; c++) begin
          if (core_req_valid[c] && core_req_ready[c]
              && (core_req_opcode[c*REQ_OP_W +: REQ_OP_W] != OP_WRITE_BACK || !core_req_beat[c])) begin
            int txn;
            txn = int'(core_req_txn_id[c*TXN_W +: TXN_W]);
            fill_watch_req_open[c][txn] = 1;
            fill_watch_req_start[c][txn] = cycle;
            fill_watch_req_excused[c][txn] = 0;
            fill_watch_req_addr[c][txn] = core_req_addr[c*LA_W +: LA_W];
          end
          if (core_rsp_valid[c] && core_rsp_ready[c]) begin
            if (core_rsp_data_valid[c] && core_rsp_beat[c]) fill_watch_close(c, int'(core_rsp_txn_id[c*TXN_W +: TXN_W]));
            if (core_rsp_ack_valid[c]) fill_watch_close(c, int'(core_rsp_ack_txn_id[c*TXN_W +: TXN_W]));
          end
        end
      end
    end
  end

  // Tests are static methods, so that Verilator builds each as a function of its own instead of
  // inlining every test into the one process that calls run_test
  class lt_tests_fill extends lt_tb_steps;
    static longint sent_base[MAX_CORES];
    static longint demand_hits[MAX_CORES];
    static longint demand_misses[MAX_CORES];
    static int reserve_peak;
    static longint reserve_worst;

    // Helpers

    // Reset, enable stashing of every partition and start the counts of this test
    static task fill_start();
      reset_dut();
      fill_mark();
      stash_enable(8'hff);
      $display("[%0d] stashing enabled for every partition, FILL_RESERVE %0d, FILL_SHARE %0d", cycle, FILL_RESERVE,
               FILL_SHARE);
    endtask

    // Start the expected counts from zero, as a reset leaves them
    static function void fill_mark();
      for (int p = 0; p < MAX_CORES; p++) begin
        sent_base[p] = (p < NUM_CORES) ? home.model.stashes_sent[p] : 0;
        demand_hits[p] = 0;
        demand_misses[p] = 0;
      end
    endfunction

    static function addr_t fill_line(int bank, int set, int tag);
      return make_addr(bank % NUM_BANKS, set % SETS_PER_BANK, tag);
    endfunction

    // Note a stash to a line, so the monitor knows its fill reads
    static task fill_stash(addr_t a, int part, bit wait_answer = 1);
      fill_watch_part[a] = part;
      stash(a, part, wait_answer);
    endtask

    static task fill_counts(int part, output longint filled, output longint present, output longint dropped);
      stash_counts(part, filled, present, dropped);
    endtask

    static task fill_expect(int part, longint filled, longint present, longint dropped, string what);
      longint f;
      longint pr;
      longint d;
      fill_counts(part, f, pr, d);
      if (f != filled || pr != present || d != dropped)
        fail($sformatf("%s: partition %0d stash counters filled %0d present %0d dropped %0d, expected %0d %0d %0d", what,
                       part, f, pr, d, filled, present, dropped));
    endtask

    // Wait until the outcomes of a partition add up to a number
    static task fill_wait_outcomes(int part, longint total, string what, int limit = 3000);
      longint f;
      longint pr;
      longint d;
      longint start;
      start = cycle;
      fill_counts(part, f, pr, d);
      while (f + pr + d < total && cycle < start + limit) begin
        wait_cycles(4);
        fill_counts(part, f, pr, d);
      end
      if (f + pr + d < total)
        fail($sformatf("%s: partition %0d has %0d stash outcomes after %0d cycles, expected %0d", what, part, f + pr + d,
                       limit, total));
    endtask

    // Check that every stash sent ended in exactly one outcome of its partition
    static task fill_check_sum(string what);
      longint f;
      longint pr;
      longint d;
      longint sent;
      for (int p = 0; p < NUM_CORES; p++) begin
        fill_counts(p, f, pr, d);
        sent = home.model.stashes_sent[p] - sent_base[p];
        $display("[%0d] %s: partition %0d sent %0d stashes, filled %0d, present %0d, dropped %0d", cycle, what, p, sent,
                 f, pr, d);
        if (f + pr + d != sent)
          fail($sformatf("%s: partition %0d counts %0d stash outcomes for %0d stashes sent", what, p, f + pr + d, sent));
      end
    endtask

    // Check HITS and MISSES of every partition against the counts the test expects
    static task fill_check_demand(string what);
      logic [31:0] value;
      for (int p = 0; p < NUM_CORES; p++) begin
        reg_read(REG_PART_COUNTER_BASE + PART_COUNTER_STRIDE * p + CNT_HITS, value);
        if (value != demand_hits[p]) fail($sformatf("%s: HITS of partition %0d is %0d, expected %0d", what, p, value, demand_hits[p]));
        reg_read(REG_PART_COUNTER_BASE + PART_COUNTER_STRIDE * p + CNT_MISSES, value);
        if (value != demand_misses[p])
          fail($sformatf("%s: MISSES of partition %0d is %0d, expected %0d", what, p, value, demand_misses[p]));
      end
    endtask

    static task fill_expect_evictions(int part, longint by_others, longint others, string what);
      logic [31:0] value;
      reg_read(REG_PART_COUNTER_BASE + PART_COUNTER_STRIDE * part + CNT_EVICTED_BY_OTHERS, value);
      if (value != by_others)
        fail($sformatf("%s: EVICTED_BY_OTHERS of partition %0d is %0d, expected %0d", what, part, value, by_others));
      reg_read(REG_PART_COUNTER_BASE + PART_COUNTER_STRIDE * part + CNT_EVICTED_OTHERS, value);
      if (value != others)
        fail($sformatf("%s: EVICTED_OTHERS of partition %0d is %0d, expected %0d", what, part, value, others));
    endtask

    // Read the L2 state, stored partition and way of a line; state I and way -1 when it is not in the tag array
    static task fill_line_state(addr_t a, output int state, output int part, output int way);
      logic [127:0] code;
      line_way(a, way);
      state = ST_I;
      part = -1;
      if (way < 0) return;
      peek_code(ARR_TAG, bank_of(a), set_of(a), way, 0, code);
      state = int'(code[TAG_STATE_LSB +: STATE_W]);
      part = int'(code[TAG_PART_LSB +: PART_W]);
    endtask

    static task fill_expect_line(addr_t a, int state, int part, string what);
      int seen_state;
      int seen_part;
      int way;
      fill_line_state(a, seen_state, seen_part, way);
      if (seen_state != state || (state != ST_I && seen_part != part))
        fail($sformatf("%s: line %h is %s of partition %0d in the L2 (way %0d), expected %s of partition %0d", what, a,
                       sname(seen_state), seen_part, way, sname(state), part));
    endtask

    static function int fill_reads(addr_t a, longint after = 0);
      return count_since("READ_SHARED", a, -1, after) + count_since("READ_UNIQUE", a, -1, after);
    endfunction

    // Hold FREQ with a read of another line offered at its head, so reads queued behind it stay unsent
    static task fill_block_freq(int core, addr_t blocker);
      int waited;
      freq_ready_pct = 0;
      load(core, blocker);
      waited = 0;
      while (!(fab_req_valid && fab_req_addr == blocker) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (!(fab_req_valid && fab_req_addr == blocker)) fail($sformatf("the read of line %h was never offered on FREQ", blocker));
      demand_misses[core]++;
    endtask

    // Hold FREQ with misses of one bank, as many as leave a fill an MSHR, so that the bank's own reads back up
    // behind the one offered on FREQ and a fill's read stays in its MSHR
    static task fill_block_bank(int bank, int first_core, int cores, int tag);
      addr_t lines[$];
      int count;
      int core;
      count = MSHRS_PER_BANK - FILL_RESERVE - 1;
      freq_ready_pct = 0;
      for (int i = 0; i < count; i++) begin
        lines.push_back(fill_line(bank, 100 + 7 * i, tag + i));
        core = first_core + i % cores;
        load(core, lines[i]);
        demand_misses[core]++;
      end
      foreach (lines[i]) wait_event("REQ", lines[i]);
      wait_cycles(40);
      if (!fab_req_valid) fail("no read offered on FREQ while it is held");
    endtask

    static task fill_release_freq();
      freq_ready_pct = 100;
    endtask

    // Run a scrub pass in every cycle of every bank, which ranks above fills and keeps them in the fill queue
    static task fill_scrub_flood(bit on);
      reg_write(REG_SCRUB_CTRL, on ? ((1 << SCRUB_INTERVAL_LSB) | (1 << SCRUB_EN_BIT)) : (SCRUB_INTERVAL_RESET << SCRUB_INTERVAL_LSB));
    endtask

    static task fill_one_way(int part, int way);
      reg_write(REG_CTRL, 1 << CTRL_PART_EN);
      reg_write(REG_PART_OVERRIDE_BASE + PART_OVERRIDE_STRIDE * part, (1 << OVERRIDE_EN_BIT) | (1 << way));
    endtask

    // Load lines from a core and let the reference model check them
    static task fill_read_back(addr_t lines[$], int core);
      foreach (lines[i]) load(core, lines[i]);
      wait_idle();
    endtask

    // Join tests

    // Meet a fill MSHR whose READ_SHARED has not been sent on FREQ with a WRITE_PARTIAL
    // With bank_held the bank's own reads back up on FREQ, so the fill's READ_SHARED stays in its MSHR and the store
    // must merge. Otherwise a single read of another line is held on FREQ and the fill's READ_SHARED waits behind it
    // inside the block, where the store may merge or wait.
    static task join_store_unsent(bit bank_held, int rounds);
      addr_t line;
      int reads;
      bit merged;
      int part;
      int writer;
      int reader;
      longint start;
      fill_start();
      part = 1 % NUM_CORES;
      writer = 0;
      reader = (NUM_CORES > 2) ? 2 : 1;
      for (int round = 0; round < rounds; round++) begin
        line = fill_line(round, 20 + round, 700 + round);
        if (bank_held) begin
          $display("[%0d] round %0d: stash of line %h behind %0d reads of its bank held on FREQ", cycle, round, line,
                   MSHRS_PER_BANK - FILL_RESERVE - 1);
          fill_block_bank(round, 1, NUM_CORES - 1, 710 + 20 * round);
        end else begin
          $display("[%0d] round %0d: stash of line %h behind one read held on FREQ", cycle, round, line);
          fill_block_freq(NUM_CORES - 1, fill_line(round + 1, 30 + round, 760 + round));
        end
        fill_stash(line, part);
        fill_wait_outcomes(part, round + 1, "stash before the store");
        fill_expect(part, round + 1, 0, 0, "fill MSHR allocated");
        expect_int(fill_reads(line), 0, "fabric reads of the stashed line while FREQ is held");

        // Hold the store's ack until the fill
        start = cycle;
        partial(writer, line, round == 0 ? 64'h0000_0000_00ff_ff00 : 64'hff00_0000_0000_0000);
        wait_event("REQ", line, writer, start);
        wait_cycles(80);
        expect_int(count_since("RSP_ACK", line, writer, start), 0, "acks of the merged store before the fill");
        expect_int(fill_reads(line), 0, "fabric reads of the stashed line while FREQ is held");
        demand_misses[writer]++;
        fill_release_freq();
        wait_idle();

        // Either outcome stands while the read waits inside the block, and the store then runs after the fill
        reads = fill_reads(line);
        merged = count_events("READ_SHARED", line) == 0;
        if (!bank_held)
          $display("[%0d] round %0d: the store %s", cycle, round, merged ? "merged into the fill MSHR" :
                   "waited for the fill and ran after it");
        if (bank_held || merged) begin
          expect_int(count_events("READ_UNIQUE", line), 1, "READ_UNIQUE of the fill with a merged store");
          expect_int(count_events("READ_SHARED", line), 0, "READ_SHARED of the fill with a merged store");
        end else begin
          expect_int(count_events("READ_SHARED", line), 1, "READ_SHARED of the fill");
          expect_int(count_events("READ_UNIQUE", line), event_value("FILL", line) == FUP_DATA_S ? 1 : 0,
                     "READ_UNIQUEs of the store after the fill");
        end
        expect_int(count_events("RSP_ACK", line, writer), 1, "acks of the store");
        expect_true(event_cycle("RSP_ACK", line, writer) > event_cycle("FILL", line), "store acked after the fill");
        fill_expect_line(line, ST_M, part, "line after the merged store");
        fill_expect(part, round + 1, 0, 0, "after the merged store");
        fill_check_demand("after the merged store");

        // Read the stored bytes over the I/O data back as a hit
        load(reader, line);
        wait_idle();
        demand_hits[reader]++;
        expect_int(fill_reads(line), reads, "fabric reads of the line after the read-back");
        fill_check_demand("after the read-back");
      end
      fill_check_sum(test_name);
    endtask

    static task test_fill_join_store_before();
      join_store_unsent(1, 2);
    endtask

    static task test_fill_join_store_queued();
      join_store_unsent(0, 1);
    endtask

    // Hold a store that meets a fill MSHR whose READ_SHARED has gone out, and run it after the fill as a hit
    static task test_fill_join_store_after();
      addr_t line;
      int part;
      int writer;
      int reader;
      longint start;
      fill_start();
      part = NUM_CORES - 1;
      writer = 0;
      reader = 1;
      for (int round = 0; round < 2; round++) begin
        // Grant the fill E in round 0 and S in round 1, which the store must upgrade
        home_grant_e = (round == 0) ? 100 : 0;
        line = fill_line(round + 2, 40 + round, 720 + round);
        $display("[%0d] round %0d: store behind the sent READ_SHARED of the fill of line %h, fill granted %s", cycle, round,
                 line, round == 0 ? "E" : "S");
        fill_hold[line] = 1;
        start = cycle;
        fill_stash(line, part);
        wait_event("READ_SHARED", line, -1, start);
        fill_wait_outcomes(part, round + 1, "stash with its read sent");
        fill_expect(part, round + 1, 0, 0, "fill MSHR allocated");

        start = cycle;
        partial(writer, line, round == 0 ? 64'h0000_0000_00f0_ff00 : 64'h00ff_0f00_0000_0000);
        wait_event("REQ", line, writer, start);
        wait_cycles(80);
        expect_int(count_since("RSP_ACK", line, writer, start), 0, "acks of the store before the fill");
        expect_int(count_events("READ_UNIQUE", line), 0, "READ_UNIQUEs while the fill is held");
        demand_misses[writer]++;
        fill_hold.delete(line);
        wait_idle();

        expect_int(count_events("READ_SHARED", line), 1, "READ_SHARED of the fill");
        expect_int(count_events("READ_UNIQUE", line), round, "READ_UNIQUEs of the store after the fill");
        expect_int(count_events("RSP_ACK", line, writer), 1, "acks of the store");
        expect_true(event_cycle("RSP_ACK", line, writer) > event_cycle("FILL", line), "store acked after the fill");
        fill_expect_line(line, ST_M, part, "line after the store");
        fill_check_demand("after the store");

        load(reader, line);
        wait_idle();
        demand_hits[reader]++;
        fill_check_demand("after the read-back");
      end
      home_grant_e = 50;
      fill_expect(part, 2, 0, 0, "end of test");
      fill_check_sum("fill_join_store_after");
    endtask

    // RD_SHARED and RD_UNIQUE that meet a fill MSHR before and after its READ_SHARED is sent
    static task test_fill_join_read();
      addr_t line;
      int part;
      int reader;
      bit sent;
      bit unique_read;
      int reads;
      longint start;
      fill_start();
      part = 0;
      for (int round = 0; round < 4; round++) begin
        sent = round >= 2;
        unique_read = round[0];
        reader = 1 + (round % (NUM_CORES - 1));
        home_grant_e = (round == 1) ? 100 : (round == 3) ? 0 : 50;
        line = fill_line(round, 50 + round, 730 + round);
        $display("[%0d] round %0d: %s meets the fill MSHR of line %h %s its READ_SHARED is sent", cycle, round,
                 unique_read ? "RD_UNIQUE" : "RD_SHARED", line, sent ? "after" : "before");
        start = cycle;
        if (sent) begin
          fill_hold[line] = 1;
          fill_stash(line, part);
          wait_event("READ_SHARED", line, -1, start);
        end else begin
          fill_block_bank(round, 1, NUM_CORES - 1, 740 + 20 * round);
          fill_stash(line, part);
        end
        fill_wait_outcomes(part, round + 1, "stash before the read");
        fill_expect(part, round + 1, 0, 0, "fill MSHR allocated");

        // Check that the read waits for the fill
        start = cycle;
        if (unique_read) store(reader, line);
        else load(reader, line);
        wait_event("REQ", line, reader, start);
        wait_cycles(80);
        expect_int(count_since("RSP_DATA", line, reader, start), 0, "responses before the fill");
        demand_misses[reader]++;
        if (sent) fill_hold.delete(line);
        else fill_release_freq();
        wait_idle();

        // Expect a READ_UNIQUE for the RD_UNIQUE only after a fill granted S
        reads = (unique_read && event_value("FILL", line) == FUP_DATA_S) ? 1 : 0;
        expect_int(count_events("READ_SHARED", line), 1, "READ_SHARED of the fill");
        expect_int(count_events("READ_UNIQUE", line), reads, "READ_UNIQUEs after the fill");
        expect_int(count_events("RSP_DATA", line, reader), 1, "data responses to the read");
        expect_true(event_cycle("RSP_DATA", line, reader) > event_cycle("FILL", line), "read answered after the fill");
        if (unique_read) expect_int(event_value("RSP_DATA", line, reader), GRANT_E, "grant of the RD_UNIQUE");
        fill_check_demand("after the read");
      end
      home_grant_e = 50;
      fill_expect(part, 4, 0, 0, "end of test");
      fill_check_sum("fill_join_read");
    endtask

    // Present cases

    // Hold a stash in the fill queue under scrub passes while a core fills the line, then let it find the line
    static task present_tag_array(int part, int core, addr_t line, bit open_snoop);
      longint f0;
      longint p0;
      longint d0;
      longint f;
      longint pr;
      longint d;
      longint start;
      int state;
      int line_part;
      int way;
      fill_counts(part, f0, p0, d0);
      fill_scrub_flood(1);
      wait_cycles(20);
      start = cycle;
      fill_stash(line, part);
      load(core, line);
      demand_misses[core]++;
      wait_event("RSP_DATA", line, core, start, 240);
      if (open_snoop) begin
        // Keep an SNP_INV of the line in its probe phase
        pack_hold[core] = 1;
        peer(PEER_WRITE, line);
        wait_event("PRB", line, core, start, 240);
      end
      fill_counts(part, f, pr, d);
      if (f != f0 || pr != p0 || d != d0)
        fail($sformatf("the scrub passes did not hold the stash of line %h in the fill queue, so the case was not reached",
                       line));
      fill_line_state(line, state, line_part, way);
      if (!open_snoop && (state == ST_I || line_part != core))
        fail($sformatf("line %h is %s of partition %0d before the stash's pass, expected the core's fill", line,
                       sname(state), line_part));
      fill_scrub_flood(0);
      fill_wait_outcomes(part, f0 + p0 + d0 + 1, "stash meeting the line");
      fill_expect(part, f0, p0 + 1, d0, open_snoop ? "stash meeting an open snoop" : "stash meeting the line in the tag array");
      if (!open_snoop) fill_expect_line(line, state, line_part, "line after the stash found it");
      pack_hold[core] = 0;
      wait_idle();
      expect_int(fill_reads(line, start), 1, "fabric reads of the line, the core's miss alone");
    endtask

    static task test_fill_present_cases();
      addr_t line;
      addr_t blocker;
      addr_t victim;
      addr_t held[$];
      int part;
      int other;
      int core;
      int way;
      int count;
      longint start;
      fill_start();
      home_grant_e = 0;
      l1_sets = 64;
      l1_ways = 4;
      part = 1 % NUM_CORES;
      core = 0;
      other = NUM_CORES - 1;
      count = 0;

      // Meet the line in the tag array, filled by a core while the stash waits
      line = fill_line(0, 70, 800);
      $display("[%0d] stash meets line %h in the tag array", cycle, line);
      present_tag_array(part, core, line, 0);
      count++;

      // Meet the MSHR of a core miss whose read waits behind another read on FREQ
      line = fill_line(1, 71, 801);
      blocker = fill_line(2, 72, 802);
      $display("[%0d] stash meets the MSHR of a core miss of line %h, read unsent", cycle, line);
      fill_block_freq(other, blocker);
      start = cycle;
      load(core, line);
      wait_event("REQ", line, core, start);
      wait_cycles(40);
      demand_misses[core]++;
      fill_stash(line, part);
      fill_wait_outcomes(part, count + 1, "stash meeting a core MSHR");
      fill_expect(part, 0, count + 1, 0, "stash meeting a core MSHR");
      fill_release_freq();
      wait_idle();
      expect_int(fill_reads(line, start), 1, "fabric reads of the line, the core's miss alone");
      count++;

      // Meet the MSHR of a core miss whose read waits at the home node behind the stash's I/O write
      // FSRSP is held for a fixed time, so the stash's answer and with it the push wait while the core's READ_SHARED
      // reaches the home node, which serves it once the stash is answered.
      line = fill_line(3, 78, 808);
      $display("[%0d] stash meets the MSHR of a core miss of line %h, read outstanding", cycle, line);
      srsp_ready_pct = 0;
      start = cycle;
      fill_stash(line, part, 0);
      wait_event("SNP_STASH", line, -1, start);
      load(core, line);
      demand_misses[core]++;
      wait_event("READ_SHARED", line, -1, start, 200);
      wait_cycles(int'(start + 100 - cycle));
      expect_int(count_since("STASH_RESP", line, -1, start), 0, "stash answers while FSRSP is held");
      srsp_ready_pct = 80;
      fill_wait_outcomes(part, count + 1, "stash meeting a core MSHR with its read outstanding");
      fill_expect(part, 0, count + 1, 0, "stash meeting a core MSHR with its read outstanding");
      wait_idle();
      expect_int(fill_reads(line, start), 1, "fabric reads of the line, the core's miss alone");
      expect_true(event_cycle("FILL", line, -1, start) > event_cycle("STASH_RESP", line, -1, start),
                  "core's fill after the stash's answer");
      count++;

      // Meet the fill MSHR of an earlier stash of another partition
      line = fill_line(2, 73, 803);
      blocker = fill_line(3, 74, 804);
      $display("[%0d] stash meets the fill MSHR of an earlier stash of line %h", cycle, line);
      fill_block_freq(other, blocker);
      start = cycle;
      fill_stash(line, 0);
      fill_wait_outcomes(0, 1, "first stash of the line");
      fill_expect(0, 1, 0, 0, "first stash of the line");
      fill_stash(line, part);
      fill_wait_outcomes(part, count + 1, "second stash of the line");
      fill_expect(part, 0, count + 1, 0, "stash meeting a fill MSHR");
      fill_release_freq();
      wait_idle();
      expect_int(fill_reads(line, start), 1, "fabric reads of the line, the first fill alone");
      fill_expect_line(line, ST_S, 0, "line filled once");
      count++;

      // Meet the WBB entry of a dirty line whose WRITE_BACK waits on FREQ for its COMP
      victim = fill_line(3, 75, 805);
      $display("[%0d] stash meets the WBB entry of dirty line %h", cycle, victim);
      store(core, victim);
      flush(core, victim);
      wait_idle();
      demand_misses[core]++;
      freq_ready_pct = 0;
      maint_line(MAINT_CLEAN_INV_ADDR, victim, 0);
      for (int i = 0; i < 2000 && !(fab_req_valid && fab_req_addr == victim && fab_req_opcode == FOP_WRITE_BACK); i++)
        @(posedge clk);
      if (!(fab_req_valid && fab_req_addr == victim)) fail($sformatf("the WRITE_BACK of line %h was never offered on FREQ", victim));
      start = cycle;
      fill_stash(victim, part);
      fill_wait_outcomes(part, count + 1, "stash meeting a WBB entry");
      fill_expect(part, 0, count + 1, 0, "stash meeting a WBB entry");
      fill_release_freq();
      maint_wait();
      wait_idle();
      expect_int(fill_reads(victim, start), 0, "fabric reads of the line in the WBB");
      expect_int(count_since("WRITE_BACK", victim, -1, start), 1, "WRITE_BACKs of the line");
      expect_int(event_value("COMP", victim), 0, "COMP of the WRITE_BACK after the snoop took the line, its data dropped");
      fill_expect_line(victim, ST_I, 0, "line that left through the WBB");
      count++;

      // Meet a request parked for want of an MSHR
      line = fill_line(0, 76, 806);
      $display("[%0d] stash meets a request of line %h parked for want of an MSHR", cycle, line);
      held.delete();
      for (int i = 0; i < MSHRS_PER_BANK; i++) begin
        held.push_back(fill_line(0, 80 + i, 810 + i));
        fill_hold[held[i]] = 1;
        load(1 + i % (NUM_CORES - 1), held[i]);
        demand_misses[1 + i % (NUM_CORES - 1)]++;
      end
      foreach (held[i]) wait_event("READ_SHARED", held[i]);
      start = cycle;
      load(core, line);
      demand_misses[core]++;
      wait_event("REQ", line, core, start);
      wait_cycles(40);
      expect_int(fill_reads(line, start), 0, "fabric reads of the parked request");
      fill_stash(line, part);
      fill_wait_outcomes(part, count + 1, "stash meeting a parked request");
      fill_expect(part, 0, count + 1, 0, "stash meeting a parked request");
      foreach (held[i]) fill_hold.delete(held[i]);
      wait_idle();
      expect_int(fill_reads(line, start), 1, "fabric reads of the line, the parked request alone");
      count++;

      // Meet an open snoop of the line
      line = fill_line(1, 77, 807);
      $display("[%0d] stash meets an open snoop of line %h", cycle, line);
      present_tag_array(part, core, line, 1);
      count++;

      // Read every line back from another core, then check the counters
      fill_read_back('{fill_line(0, 70, 800), fill_line(1, 71, 801), fill_line(3, 78, 808), fill_line(2, 73, 803),
                       victim, fill_line(0, 76, 806), line}, other);
      fill_expect(part, 0, count, 0, "end of test");
      fill_check_sum("fill_present_cases");
    endtask

    // Race core requests against stashes of the same lines, with the order free and the data checked
    static task test_fill_race();
      addr_t lines[$];
      int part;
      int core;
      int kind;
      int reads;
      int count;
      fill_start();
      count = 24;
      for (int i = 0; i < count; i++) begin
        lines.push_back(fill_line(i, 140 + i, 1200 + i));
        part = rnd(NUM_CORES);
        core = rnd(NUM_CORES);
        kind = rnd(3);
        fill_stash(lines[i], part, 0);
        wait_cycles(rnd(24));
        case (kind)
          0: load(core, lines[i]);
          1: store(core, lines[i]);
          default: partial(core, lines[i], 64'h0000_0000_0000_ff0f);
        endcase
        wait_idle();

        // Expect one read, and a second only for ownership of a line filled S
        reads = fill_reads(lines[i]);
        note($sformatf("line %h: stash to partition %0d, %s from core %0d, %0d fabric reads", lines[i], part,
                       kind == 0 ? "load" : kind == 1 ? "store" : "partial store", core, reads));
        if (reads < 1 || reads > (kind == 0 ? 1 : 2))
          fail($sformatf("line %h: %0d fabric reads for a stash and one core request", lines[i], reads));
      end
      fill_read_back(lines, 0);
      fill_check_sum("fill_race");
      for (int p = 0; p < NUM_CORES; p++) begin
        longint f;
        longint pr;
        longint d;
        fill_counts(p, f, pr, d);
        if (d != 0) fail($sformatf("partition %0d dropped %0d stashes with MSHRs free", p, d));
      end
    endtask

    // Resource tests

    // Flood one bank with stashes while every core misses there
    static task reserve_phase(string phase, int bank, logic [7:0] parts, int issue, int cores, int cycles,
                              ref int next_tag);
      longint stop_at;
      int p;
      fill_watch_clear();
      issue_pct = issue;
      for (int c = 0; c < NUM_CORES; c++) ops_left[c] = (issue > 0 && c < cores) ? 1000000 : 0;
      stop_at = cycle + cycles;
      p = 0;
      while (cycle < stop_at) begin
        while (!parts[p % NUM_CORES]) p++;
        fill_stash(fill_line(bank, rnd(SETS_PER_BANK), next_tag), p % NUM_CORES, 0);
        next_tag++;
        p++;
        wait_cycles(1 + rnd(3));
        if (cycle % 1000 < 4)
          $display("[%0d] %s: %0d fill reads in flight in bank %0d, %0d at most, %0d demand reads at most", cycle, phase,
                   fill_watch_fills[bank], bank, fill_watch_fills_peak[bank], fill_watch_demand_peak[bank]);
      end
      drain();
      $display("[%0d] %s: %0d fill reads, at most %0d in flight (limit %0d), demand reads at most %0d, all reads at most %0d",
               cycle, phase, fill_watch_fill_reads, fill_watch_fills_peak[bank], MSHRS_PER_BANK - FILL_RESERVE,
               fill_watch_demand_peak[bank], fill_watch_reads_peak[bank]);
      $display("[%0d] %s: %0d requests, longest %0d cycles (bound %0d)", cycle, phase, fill_watch_req_count,
               fill_watch_req_worst, RESPONSE_BOUND);
      if (fill_watch_fills_peak[bank] > reserve_peak) reserve_peak = fill_watch_fills_peak[bank];
      if (fill_watch_req_worst > reserve_worst) reserve_worst = fill_watch_req_worst;
      if (issue == 0 && fill_watch_fills_peak[bank] != MSHRS_PER_BANK - FILL_RESERVE)
        fail($sformatf("%s: at most %0d fill reads in flight, expected MSHRS_PER_BANK - FILL_RESERVE = %0d", phase,
                       fill_watch_fills_peak[bank], MSHRS_PER_BANK - FILL_RESERVE));
      if (issue > 0 && fill_watch_req_count < 50)
        fail($sformatf("%s: only %0d core requests completed", phase, fill_watch_req_count));
      foreach (fill_watch_req_open[c, t])
        if (fill_watch_req_open[c][t]) fail($sformatf("%s: core %0d txn %0d has no response", phase, c, t));
    endtask

    static task test_fill_reserve();
      int bank;
      int next_tag;
      addr_t sample[$];
      fill_start();
      log_events = 0;
      set_backpressure(100);
      bank = int'(seed % NUM_BANKS);
      for (int c = 0; c < NUM_CORES; c++) begin
        pool[c].delete();
        for (int i = 0; i < 64; i++) begin
          pool[c].push_back(fill_line(bank, rnd(SETS_PER_BANK), 100 + 64 * c + i));
          fill_watch_demand[pool[c][i]] = 1;
        end
      end
      load_pct = 60;
      fill_watch_check_reserve = 1;
      fill_watch_timing = 1;
      next_tag = 2000;
      reserve_peak = 0;
      reserve_worst = 0;
      reserve_phase("stashes alone", bank, 8'h01, 0, 0, 2000, next_tag);
      reserve_phase("stashes of one partition and light misses", bank, 8'h01, 10, 2, 4000, next_tag);
      reserve_phase("stashes of one partition and heavy misses", bank, 8'h01, 100, NUM_CORES, 4000, next_tag);
      reserve_phase("stashes of every partition and light misses", bank, 8'hff, 10, 2, 4000, next_tag);
      fill_watch_check_reserve = 0;
      fill_watch_timing = 0;
      $display("FIGURE %s: at most %0d fill reads in flight in bank %0d (limit %0d), longest request %0d cycles (bound %0d)",
               test_name, reserve_peak, bank, MSHRS_PER_BANK - FILL_RESERVE, reserve_worst,
               RESPONSE_BOUND);

      // Read some stashed lines back
      foreach (fill_watch_part[a]) if (sample.size() < 24 && bank_of(a) == bank) sample.push_back(a);
      fill_read_back(sample, 0);
      fill_check_sum("fill_reserve");
    endtask

    // Let a partition at its share give a freed MSHR to another partition's waiting fill
    // Partition full holds every fill MSHR the reserve leaves, with their fills held at the home node. One fill of
    // each partition then waits in the queue under scrub passes while one held fill completes, so exactly one MSHR
    // above the reserve is free when both pass T4, in either order.
    static task share_yield(int bank, int full, int other, int tag);
      addr_t held[$];
      addr_t waiting[2];
      int count;
      longint f0[2];
      longint p0[2];
      longint d0[2];
      longint f[2];
      longint pr[2];
      longint d[2];
      count = MSHRS_PER_BANK - FILL_RESERVE;
      fill_counts(full, f0[0], p0[0], d0[0]);
      fill_counts(other, f0[1], p0[1], d0[1]);
      for (int i = 0; i < count; i++) begin
        held.push_back(fill_line(bank, 200 + 3 * i, tag + i));
        fill_hold[held[i]] = 1;
        fill_stash(held[i], full);
      end
      foreach (held[i]) wait_event("READ_SHARED", held[i]);
      fill_expect(full, f0[0] + count, p0[0], d0[0], "fills holding every MSHR above the reserve");
      $display("[%0d] partition %0d holds %0d fill MSHRs of bank %0d, one completes while partitions %0d and %0d wait",
               cycle, full, count, bank, full, other);
      fill_scrub_flood(1);
      wait_cycles(20);
      waiting[0] = fill_line(bank, 201, tag + 100);
      waiting[1] = fill_line(bank, 202, tag + 101);
      fill_stash(waiting[0], full);
      fill_stash(waiting[1], other);
      wait_cycles(20);
      fill_expect(full, f0[0] + count, p0[0], d0[0], "fill of the partition at its share waiting in the queue");
      fill_expect(other, f0[1], p0[1], d0[1], "fill of the other partition waiting in the queue");
      fill_hold.delete(held[0]);
      wait_event("COMP_ACK", held[0]);
      wait_cycles(20);
      $display("[%0d] fill of line %h completed, scrub passes stop with both fills waiting", cycle, held[0]);
      fill_scrub_flood(0);
      fill_wait_outcomes(full, f0[0] + p0[0] + d0[0] + count + 1, "fill of the partition at its share");
      fill_wait_outcomes(other, f0[1] + p0[1] + d0[1] + 1, "fill of the other partition");
      fill_counts(full, f[0], pr[0], d[0]);
      fill_counts(other, f[1], pr[1], d[1]);
      if (f[0] - f0[0] != count || d[0] - d0[0] != 1 || f[1] - f0[1] != 1)
        fail($sformatf("freed MSHR: partition %0d at its share filled %0d and dropped %0d more, partition %0d filled %0d and dropped %0d, expected the MSHR for partition %0d",
                       full, f[0] - f0[0] - count, d[0] - d0[0], other, f[1] - f0[1], d[1] - d0[1], other));
      foreach (held[i]) fill_hold.delete(held[i]);
      wait_idle();
    endtask

    // Flood one bank with the stashes of two partitions and check that both get fills
    static task test_fill_share();
      int bank;
      int next_tag;
      int first;
      int second;
      longint filled[2];
      longint start_filled[2];
      longint present;
      longint dropped;
      fill_start();
      bank = int'((seed + 1) % NUM_BANKS);
      first = 0;
      second = NUM_CORES - 1;
      share_yield(bank, first, second, 4000);
      share_yield(bank, second, first, 4200);
      log_events = 0;
      fill_counts(first, start_filled[0], present, dropped);
      fill_counts(second, start_filled[1], present, dropped);
      fill_watch_check_reserve = 1;
      fill_watch_clear();
      next_tag = 3000;
      for (int i = 0; i < 800; i++) begin
        fill_stash(fill_line(bank, rnd(SETS_PER_BANK), next_tag), i[0] ? second : first, 0);
        next_tag++;
        wait_cycles(1 + rnd(2));
      end
      wait_idle();
      fill_watch_check_reserve = 0;
      fill_counts(first, filled[0], present, dropped);
      fill_counts(second, filled[1], present, dropped);
      filled[0] -= start_filled[0];
      filled[1] -= start_filled[1];
      $display("[%0d] partitions %0d and %0d: %0d and %0d filled, at most %0d and %0d fill reads in flight (FILL_SHARE %0d)",
               cycle, first, second, filled[0], filled[1], fill_watch_part_peak[bank][first],
               fill_watch_part_peak[bank][second], FILL_SHARE);
      $display("FIGURE %s: partitions %0d and %0d filled %0d and %0d, at most %0d and %0d fills in flight", test_name,
               first, second, filled[0], filled[1], fill_watch_part_peak[bank][first], fill_watch_part_peak[bank][second]);
      if (fill_watch_part_peak[bank][first] < FILL_SHARE || fill_watch_part_peak[bank][second] < FILL_SHARE)
        fail($sformatf("a partition never had FILL_SHARE = %0d fills in flight", FILL_SHARE));
      if (4 * filled[0] < filled[0] + filled[1] || 4 * filled[1] < filled[0] + filled[1])
        fail($sformatf("one partition was starved: %0d and %0d stashes filled", filled[0], filled[1]));
      fill_check_sum("fill_share");
    endtask

    // Drop stashes that wait 256 cycles in a bank whose T0 is kept busy
    static task test_fill_age_drop();
      addr_t first;
      addr_t second;
      addr_t other;
      addr_t after;
      int part;
      int part_other;
      int bank;
      longint pushed;
      longint f;
      longint pr;
      longint d;
      fill_start();
      bank = 1 % NUM_BANKS;
      part = 0;
      part_other = NUM_CORES - 1;
      first = fill_line(bank, 3, 900);
      second = fill_line(bank, 4, 901);
      other = fill_line(bank, 5, 902);
      after = fill_line(bank, 6, 903);
      fill_scrub_flood(1);
      wait_cycles(40);

      // Drop later stashes of the partition, of the same line and of another, at once
      fill_stash(first, part);
      pushed = fill_watch_answered.exists(first) ? fill_watch_answered[first] : cycle;
      fill_stash(other, part_other);
      fill_stash(first, part);
      fill_stash(second, part);
      fill_wait_outcomes(part, 2, "later stashes of the partition");
      fill_expect(part, 0, 0, 2, "later stashes while the first waits in the queue");
      fill_expect(part_other, 0, 0, 0, "stash of another partition waiting in its own entry");
      if (pushed + 200 > cycle) wait_cycles(int'(pushed + 200 - cycle));
      fill_expect(part, 0, 0, 2, "200 cycles after the push");
      fill_expect(part_other, 0, 0, 0, "200 cycles after the push");

      // Drop the waiting stashes once 256 cycles have passed
      fill_counts(part, f, pr, d);
      while (d < 3 && cycle < pushed + 600) begin
        wait_cycles(1);
        fill_counts(part, f, pr, d);
      end
      // The push follows the answer, and the counter is read a few cycles after the drop
      $display("[%0d] stash of line %h seen dropped %0d cycles after its answer", cycle, first, cycle - pushed);
      $display("FIGURE %s: stash seen dropped %0d cycles after its answer, counter read included", test_name,
               cycle - pushed);
      if (cycle - pushed < FILL_AGE_MAX)
        fail($sformatf("stash dropped %0d cycles after its answer, before %0d", cycle - pushed, FILL_AGE_MAX));
      if (cycle - pushed > FILL_AGE_MAX + 64)
        fail($sformatf("stash dropped %0d cycles after its answer, long after %0d", cycle - pushed, FILL_AGE_MAX));
      fill_wait_outcomes(part_other, 1, "stash of the other partition");
      fill_expect(part, 0, 0, 3, "after the age drop");
      fill_expect(part_other, 0, 0, 1, "after the age drop");

      // Fill stashes again once the scrub passes stop
      fill_scrub_flood(0);
      wait_cycles(40);
      fill_stash(after, part);
      fill_wait_outcomes(part, 4, "stash after the flood");
      fill_expect(part, 1, 0, 3, "stash after the flood");
      wait_idle();
      expect_int(fill_reads(first) + fill_reads(second) + fill_reads(other), 0, "fabric reads of the dropped stashes");
      expect_int(fill_reads(after), 1, "fabric reads of the filled stash");
      fill_read_back('{first, second, other, after}, 1);
      expect_int(fill_reads(first) + fill_reads(second) + fill_reads(other), 3, "fabric reads of the dropped lines");
      expect_int(fill_reads(after), 1, "fabric reads of the filled line after the read-back");
      fill_check_sum("fill_age_drop");
    endtask

    // Reset with fills in flight, a stash as soon as the port connects, then traffic
    static task test_fill_reset();
      addr_t lines[$];
      addr_t early;
      int waited;
      int part;
      fill_start();
      set_backpressure(80);
      for (int c = 0; c < NUM_CORES; c++) make_pool(c, 48, 8, 6, 100 * (c + 1));
      for (int round = 0; round < 3; round++) begin
        // Send stashes of every partition to every bank, holding the fills of some at the home node
        lines.delete();
        for (int i = 0; i < 4 * NUM_BANKS; i++) begin
          lines.push_back(fill_line(i, 90 + i + 20 * round, 1000 + round));
          if (i % 2 == 0) fill_hold[lines[i]] = 1;
        end
        foreach (lines[i]) fill_stash(lines[i], i % NUM_CORES);
        waited = 0;
        while (fill_watch_in_flight() < 2 && waited < 2000) begin
          wait_cycles(1);
          waited++;
        end

        // Run traffic beside the held fills, then reset in its midst
        for (int c = 0; c < NUM_CORES; c++) ops_left[c] = 100000;
        wait_cycles(200 + rnd(300));
        $display("[%0d] round %0d: reset with %0d fill reads in flight", cycle, round, fill_watch_in_flight());
        if (fill_watch_in_flight() < 2) fail("fewer than two fill reads in flight before the reset");
        for (int c = 0; c < NUM_CORES; c++) begin
          ops_left[c] = 0;
          cmd_q[c].delete();
        end
        pulse_reset(4 + rnd(8));
        foreach (lines[i]) fill_hold.delete(lines[i]);

        // Queue a stash while the block sweeps, so the home node sends it as soon as the port connects
        // The stash waits for the home node to drop this L2's transactions, which would lose it. The APB write
        // completes in the first cycle after the sweep, before the port can connect.
        while (fab_coh_ack) @(posedge clk);
        fill_mark();
        part = round % NUM_CORES;
        early = fill_line(round, 120 + round, 1100 + round);
        snoop_at_connect = 1;
        fill_stash(early, part, 0);
        stash_enable(8'hff);
        waited = 0;
        while (!(fab_coh_req && fab_coh_ack) && waited < SETS_PER_BANK + 2000) begin
          @(posedge clk);
          waited++;
        end
        fill_wait_outcomes(part, 1, "stash at the connect");
        snoop_at_connect = 0;
        fill_expect(part, 1, 0, 0, "stash taken as the port connected");
        $display("[%0d] connected at cycle %0d, first stash taken at cycle %0d", cycle, fill_watch_connected,
                 fill_watch_first_stash);
        if (fill_watch_first_stash != fill_watch_connected)
          fail($sformatf("the stash offered at the connect was taken at cycle %0d, not in the first connected cycle %0d",
                         fill_watch_first_stash, fill_watch_connected));
        wait_idle();

        // Run traffic and stashes after the reset
        for (int c = 0; c < NUM_CORES; c++) ops_left[c] = 300;
        foreach (lines[i]) fill_stash(lines[i], (i + 1) % NUM_CORES, 0);
        while (ops_left[0] > 0 && cycle < max_cycles) wait_cycles(100);
        drain();
        fill_check_sum($sformatf("round %0d", round));
        lines.push_back(early);
        fill_read_back(lines, round % NUM_CORES);
      end
    endtask

    // Victim tests

    // Take a dirty victim by a fill, from the L2 and from an L1 in M, and count it against both partitions
    static task test_fill_victim_dirty();
      addr_t victim;
      addr_t line;
      addr_t lines[$];
      int part;
      int owner;
      longint start;
      fill_start();
      home_grant_e = 0;
      part = 0;
      owner = 1 % NUM_CORES;
      fill_one_way(part, 0);
      fill_one_way(owner, 0);
      wait_cycles(100);
      for (int round = 0; round < 2; round++) begin
        victim = fill_line(round, 10 + round, 500 + round);
        line = fill_line(round, 10 + round, 510 + round);
        $display("[%0d] round %0d: stash of line %h takes dirty line %h, %s", cycle, round, line, victim,
                 round == 0 ? "held by the L2 alone" : "M in an L1");
        store(owner, victim);
        if (round == 0) flush(owner, victim);
        wait_idle();
        demand_misses[owner]++;
        if (round == 0) fill_expect_line(victim, ST_M, owner, "dirty line before the stash");
        else expect_int(ref_model.l1_of(victim, owner), ST_M, "L1 state of the dirty line before the stash");
        start = cycle;
        fill_stash(line, part);
        fill_wait_outcomes(part, round + 1, "stash with a dirty victim");
        wait_idle();
        fill_expect(part, round + 1, 0, 0, "stash with a dirty victim");
        expect_int(count_since("WRITE_BACK", victim, -1, start), 1, "WRITE_BACKs of the victim");
        expect_int(count_since("PRB", victim, owner, start), round, "back-invalidations of the L1 copy");
        expect_int(fill_reads(line, start), 1, "fabric reads of the fill");
        fill_expect_line(victim, ST_I, 0, "victim after the fill");
        fill_expect_line(line, ST_S, part, "filled line");
        lines.push_back(victim);
        lines.push_back(line);
      end
      fill_expect_evictions(part, 0, 2, "stash partition");
      fill_expect_evictions(owner, 2, 0, "victims' partition");
      fill_check_demand("after the fills");

      // Snoop a filled line away, since the home node lists this L2 as its holder from the fill on
      start = cycle;
      peer(PEER_WRITE, line);
      wait_idle();
      expect_int(count_since("SNP_INV", line, -1, start), 1, "SNP_INVs of the filled line");
      expect_int(count_since("SNP_RESP", line, -1, start), 1, "answers to the SNP_INV of the filled line");
      expect_int(event_value("SNP_RESP", line), 0, "answer to the SNP_INV of the filled line (I without data)");
      fill_expect_line(line, ST_I, 0, "filled line after the SNP_INV");

      // Read the victims back from memory
      reg_write(REG_CTRL, 0);
      wait_cycles(100);
      fill_read_back(lines, NUM_CORES - 1);
      fill_check_sum("fill_victim_dirty");
    endtask

    // Take victims with a data double-bit error, dirty and clean, and one with a tag double-bit error
    static task test_fill_victim_error();
      addr_t victim;
      addr_t line;
      addr_t lines[$];
      int part;
      int owner;
      int way;
      int bank;
      int entries;
      longint start;
      longint f;
      longint pr;
      longint d;
      log_entry_t e;
      fill_start();
      part = 0;
      owner = 1 % NUM_CORES;
      home_grant_e = 100;
      fill_one_way(part, 0);
      fill_one_way(owner, 0);
      wait_cycles(100);

      // Take a dirty victim with a data double-bit error, whose WRITE_BACK carries the word poisoned
      bank = 0;
      victim = fill_line(bank, 12, 520);
      line = fill_line(bank, 12, 521);
      $display("[%0d] stash of line %h takes dirty line %h with a data double-bit error", cycle, line, victim);
      store(owner, victim);
      flush(owner, victim);
      wait_idle();
      must_find_way(victim, way);
      flip_code_pair(ARR_DATA, bank, set_of(victim), way, 2, 3, 60);
      ref_model.poison_words(victim, 8'b0000_0100, cycle);
      start = cycle;
      fill_stash(line, part);
      fill_wait_outcomes(part, 1, "stash with a poisoned victim");
      wait_idle();
      fill_expect(part, 1, 0, 0, "stash with a poisoned victim");
      expect_int(count_since("WRITE_BACK", victim, -1, start), 1, "WRITE_BACKs of the poisoned victim");
      errlog_collect(1);
      expect_log(ERR_UE_POISONED, ARR_DATA, bank, set_of(victim), way, 2);
      expect_log_empty();
      lines.push_back(victim);
      lines.push_back(line);

      // Take a clean victim with a data double-bit error, which leaves without a write
      bank = 1 % NUM_BANKS;
      victim = fill_line(bank, 13, 530);
      line = fill_line(bank, 13, 531);
      $display("[%0d] stash of line %h takes clean line %h with a data double-bit error", cycle, line, victim);
      evict_mode = 1;
      load(owner, victim);
      wait_idle();
      flush(owner, victim);
      wait_idle();
      must_find_way(victim, way);
      flip_code_pair(ARR_DATA, bank, set_of(victim), way, 5, 9, 40);
      start = cycle;
      fill_stash(line, part);
      fill_wait_outcomes(part, 2, "stash with a clean victim in error");
      wait_idle();
      fill_expect(part, 2, 0, 0, "stash with a clean victim in error");
      expect_int(count_since("WRITE_BACK", victim, -1, start), 0, "WRITE_BACKs of the clean victim");
      fill_expect_line(victim, ST_I, 0, "clean victim after the fill");
      wait_cycles(100);
      errlog_poll();
      entries = 0;
      while (take_log(ERR_UE_RECOVERED, ARR_DATA, bank, set_of(victim), way, 5, e)) entries++;
      if (entries > 1) fail($sformatf("%0d recovered entries for one double-bit error", entries));
      $display("[%0d] clean victim in error: %0d recovered entries", cycle, entries);
      expect_log_empty();
      lines.push_back(victim);
      lines.push_back(line);

      // Meet a dirty victim with a tag double-bit error, restored from the directory copy
      bank = 2 % NUM_BANKS;
      victim = fill_line(bank, 14, 540);
      line = fill_line(bank, 14, 541);
      $display("[%0d] stash of line %h meets dirty line %h with a tag double-bit error", cycle, line, victim);
      store(owner, victim);
      flush(owner, victim);
      wait_idle();
      must_find_way(victim, way);
      flip_code_pair(ARR_TAG, bank, set_of(victim), way, 0, TAG_STATE_LSB, TAG_TAG_LSB + 1);
      start = cycle;
      fill_stash(line, part);
      fill_wait_outcomes(part, 3, "stash meeting a tag error");
      wait_idle();
      fill_counts(part, f, pr, d);
      $display("[%0d] stash meeting a tag error: filled %0d, dropped %0d", cycle, f - 2, d);
      if (pr != 0 || f + d != 3) fail($sformatf("stash meeting a tag error counted present %0d, filled %0d, dropped %0d", pr, f - 2, d));
      expect_int(count_since("WRITE_BACK", victim, -1, start), f - 2, "WRITE_BACKs of the victim with a tag error");
      errlog_collect(1);
      expect_log(ERR_UE_RECOVERED, ARR_TAG, bank, set_of(victim), way, 0);
      expect_log_empty();
      lines.push_back(victim);
      lines.push_back(line);

      // Meet a clean victim whose tag and directory entries both have double-bit errors, so the way is lost
      bank = 3 % NUM_BANKS;
      victim = fill_line(bank, 15, 550);
      line = fill_line(bank, 15, 551);
      $display("[%0d] stash of line %h meets clean line %h with tag and directory double-bit errors", cycle, line, victim);
      evict_mode = 1;
      load(owner, victim);
      wait_idle();
      flush(owner, victim);
      wait_idle();
      must_find_way(victim, way);
      flip_code_pair(ARR_TAG, bank, set_of(victim), way, 0, TAG_TAG_LSB, TAG_TAG_LSB + 2);
      flip_code_pair(ARR_DIR, bank, set_of(victim), way, 0, DIR_EXCL_BIT, DIR_PRES_LSB);
      start = cycle;
      fill_stash(line, part);
      fill_wait_outcomes(part, 4, "stash meeting a lost way");
      wait_idle();
      fill_counts(part, f, pr, d);
      $display("[%0d] stash meeting a lost way: filled %0d, dropped %0d in all", cycle, f, d);
      if (pr != 0 || f + d != 4) fail($sformatf("stash meeting a lost way counted present %0d", pr));
      expect_int(count_since("PRB", victim, -1, start), 0, "probes for the lost line");
      expect_int(count_since("WRITE_BACK", victim, -1, start), 0, "WRITE_BACKs of the lost clean line");
      errlog_collect(1);
      expect_log(ERR_UE_UNCONTAINED, ARR_TAG_AND_DIR, bank, set_of(victim), way, 0);
      expect_log_empty();
      lines.push_back(victim);
      lines.push_back(line);

      // Read every line back against the reference model
      reg_write(REG_CTRL, 0);
      wait_cycles(100);
      fill_read_back(lines, NUM_CORES - 1);
      errlog_poll();
      expect_log_empty();
      fill_check_sum("fill_victim_error");
    endtask

    // Flush a partition and disable a way while that partition's fills are in flight
    static task test_fill_flush_disable();
      addr_t dirty;
      addr_t kept;
      addr_t other_fill;
      int count;
      addr_t fills[$];
      addr_t late;
      addr_t lines[$];
      logic [31:0] status;
      int part;
      int bank;
      int way;
      int writebacks;
      int state;
      int line_part;
      int found;
      int waited;
      fill_start();
      part = 1 % NUM_CORES;

      // Make a dirty line of the partition, a line of another partition and three fills held at the home node
      dirty = fill_line(0, 30, 600);
      kept = fill_line(1, 31, 601);
      store(part, dirty);
      flush(part, dirty);
      load(0, kept);
      wait_idle();
      // Keep one MSHR above the reserve for the other partition's fill when every fill shares one bank
      count = (NUM_BANKS == 1) ? MSHRS_PER_BANK - FILL_RESERVE - 1 : 3;
      for (int i = 0; i < count; i++) begin
        fills.push_back(fill_line(i, 32 + i, 602 + i));
        fill_hold[fills[i]] = 1;
        fill_stash(fills[i], part);
      end
      other_fill = fill_line(3, 35, 605);
      fill_hold[other_fill] = 1;
      fill_stash(other_fill, 0);
      foreach (fills[i]) wait_event("READ_SHARED", fills[i]);
      wait_event("READ_SHARED", other_fill);
      $display("[%0d] flush of partition %0d with %0d fills of it and one of partition 0 in flight", cycle, part, count);
      reg_write(REG_MAINT_CMD, (1 << MAINT_START_BIT) | (part << MAINT_PART_LSB) | MAINT_FLUSH_PART);
      wait_cycles(200);
      reg_read(REG_MAINT_STATUS, status);
      if (status[MAINT_STATUS_DONE_BIT]) fail("the flush was done before the fills it covers completed");
      foreach (fills[i]) fill_hold.delete(fills[i]);
      fill_hold.delete(other_fill);
      waited = 0;
      while (!status[MAINT_STATUS_DONE_BIT] && waited < 20000) begin
        reg_read(REG_MAINT_STATUS, status);
        waited += 4;
      end
      if (!status[MAINT_STATUS_DONE_BIT]) fail("the flush was not done within 20,000 cycles");
      writebacks = int'(status[MAINT_STATUS_WRITEBACKS_LSB +: MAINT_STATUS_WRITEBACKS_W]);
      reg_write(REG_MAINT_STATUS, 1 << MAINT_STATUS_DONE_BIT);
      wait_idle();
      expect_int(writebacks, 1, "MAINT_STATUS.WRITEBACKS of the flush");
      expect_int(count_events("WRITE_BACK", dirty), 1, "WRITE_BACKs of the partition's dirty line");
      fill_expect(part, count, 0, 0, "fills covered by the flush");
      foreach (fills[i]) fill_expect_line(fills[i], ST_I, 0, "filled line after the flush");
      fill_expect_line(dirty, ST_I, 0, "dirty line after the flush");
      fill_line_state(kept, state, line_part, found);
      if (found < 0) fail($sformatf("line %h of partition 0 was removed by the flush of partition %0d", kept, part));
      fill_line_state(other_fill, state, line_part, found);
      if (found < 0 || line_part != 0)
        fail($sformatf("line %h filled for partition 0 is %s of partition %0d after the flush of partition %0d", other_fill,
                       sname(state), line_part, part));
      fill_expect(0, 1, 0, 0, "fill of another partition beside the flush");

      // Disable the only way of the partition while its fill is in flight
      bank = NUM_BANKS - 1;
      way = NUM_WAYS - 1;
      fill_one_way(part, way);
      wait_cycles(100);
      late = fill_line(bank, 36, 610);
      fill_hold[late] = 1;
      fill_stash(late, part);
      wait_event("READ_SHARED", late);
      $display("[%0d] disable of way %0d of bank %0d with the fill of line %h in flight", cycle, way, bank, late);
      reg_write(REG_WAY_ENABLE_BASE + WAY_ENABLE_STRIDE * bank, ((1 << NUM_WAYS) - 1) & ~(1 << way));
      wait_cycles(100);
      fill_hold.delete(late);
      wait_cycles(80);
      reg_read(REG_STATUS, status);
      waited = 0;
      while (status[STATUS_MAINT_BUSY] && waited < 20000) begin
        reg_read(REG_STATUS, status);
        waited += 4;
      end
      if (status[STATUS_MAINT_BUSY]) fail("the way disable sweep did not end within 20,000 cycles");
      wait_idle();
      fill_expect(part, count + 1, 0, 0, "fill covered by the way disable");
      fill_expect_line(late, ST_I, 0, "line filled into the way under its disable sweep");
      reg_read(REG_EFF_MASK_BASE + EFF_MASK_BANK_STRIDE * bank + EFF_MASK_STRIDE * part, status);
      if (status[way]) fail($sformatf("EFF_MASK[%0d][%0d] %h keeps disabled way %0d", bank, part, status, way));

      // Check that stashes of the partition allocate only in enabled ways
      for (int i = 0; i < 4; i++) begin
        lines.push_back(fill_line(bank, 36, 620 + i));
        fill_stash(lines[i], part);
      end
      wait_idle();
      foreach (lines[i]) begin
        fill_line_state(lines[i], state, line_part, found);
        if (found == way) fail($sformatf("stashed line %h allocated in disabled way %0d", lines[i], way));
      end
      reg_write(REG_WAY_ENABLE_BASE + WAY_ENABLE_STRIDE * bank, (1 << NUM_WAYS) - 1);
      reg_write(REG_CTRL, 0);
      wait_cycles(100);

      // Read every line back, so none is lost
      lines.push_back(dirty);
      lines.push_back(kept);
      lines.push_back(late);
      lines.push_back(other_fill);
      foreach (fills[i]) lines.push_back(fills[i]);
      fill_read_back(lines, NUM_CORES - 1);
      fill_check_sum("fill_flush_disable");
    endtask

    // Run a test of this group, or return 0 when the name is not one of them
    static task run(string name, output bit found);
      found = 1;
      case (name)
        "fill_join_store_before": test_fill_join_store_before();
        "fill_join_store_queued": test_fill_join_store_queued();
        "fill_join_store_after": test_fill_join_store_after();
        "fill_join_read": test_fill_join_read();
        "fill_present_cases": test_fill_present_cases();
        "fill_race": test_fill_race();
        "fill_reserve": test_fill_reserve();
        "fill_share": test_fill_share();
        "fill_age_drop": test_fill_age_drop();
        "fill_reset": test_fill_reset();
        "fill_victim_dirty": test_fill_victim_dirty();
        "fill_victim_error": test_fill_victim_error();
        "fill_flush_disable": test_fill_flush_disable();
        default: found = 0;
      endcase
    endtask
  endclass

  // Find the test in this group
  task automatic run_test_fill(string name, output bit found);
    lt_tests_fill::run(name, found);
  endtask
