// Prefetcher registers, counters and fill reads

  // Prefetch counters of one partition
  typedef struct {
    longint filled;
    longint present;
    longint dropped;
    longint first_hit;
    longint reports_dropped;
  } pref_count_t;

  // Fabric reads that no L1 read was waiting for
  // A READ_SHARED or READ_UNIQUE taken on FREQ while no core has a read of its line open is the read of a fill
  // MSHR, so without stashes it is a prefetch filled. A store merged into a fill MSHR turns its read into a
  // READ_UNIQUE that a WRITE_PARTIAL is waiting for, which this count leaves out.
  longint pref_watch_reads;
  int pref_watch_line[addr_t];
  longint pref_watch_first[addr_t];
  int pref_watch_open;
  bit pref_watch_open_txn[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      pref_watch_open = 0;
      pref_watch_open_txn.delete();
    end else begin
      if (fab_req_valid && fab_req_ready && (fab_req_opcode == FOP_READ_SHARED || fab_req_opcode == FOP_READ_UNIQUE)
          && !(l1_reads_open.exists(fab_req_addr) && l1_reads_open[fab_req_addr] > 0)) begin
        pref_watch_reads++;
        if (!pref_watch_line.exists(fab_req_addr)) begin
          pref_watch_line[fab_req_addr] = 0;
          pref_watch_first[fab_req_addr] = cycle;
        end
        pref_watch_line[fab_req_addr]++;
        pref_watch_open_txn[int'(fab_req_txn_id)] = 1;
        pref_watch_open++;
      end
      if (fab_up_valid && fab_up_ready && fab_up_data_valid && fab_up_beat
          && pref_watch_open_txn.exists(int'(fab_up_txn_id))) begin
        pref_watch_open_txn.delete(int'(fab_up_txn_id));
        pref_watch_open--;
      end
    end
  end

  // Register and counter steps of the prefetcher
  class lt_tb_pref extends lt_tb_steps;
    // Name line offset of a 4 KiB page
    static function addr_t pref_line(longint page, int offset);
      return addr_t'((page << 6) | (offset & 63));
    endfunction

    static function longint pref_page_of(addr_t a);
      return longint'(a >> 6);
    endfunction

    // Write PREF_CTRL of one partition
    static task pref_set(int part, bit enable, int max_distance);
      logic [31:0] value;
      value = '0;
      value[PREF_EN_BIT] = enable;
      value[PREF_MAX_LSB +: PREF_MAX_W] = PREF_MAX_W'(max_distance);
      reg_write(REG_PREF_CTRL_BASE + PREF_CTRL_STRIDE * part, value);
    endtask

    static task pref_off_all();
      for (int p = 0; p < MAX_CORES; p++) reg_write(REG_PREF_CTRL_BASE + PREF_CTRL_STRIDE * p, 0);
    endtask

    // Read PREF_DISTANCE of one partition
    static task pref_distance(int part, output int distance, output int step);
      logic [31:0] value;
      reg_read(REG_PREF_DISTANCE_BASE + PREF_DISTANCE_STRIDE * part, value);
      distance = int'(value[PREF_DISTANCE_LSB +: PREF_DISTANCE_W]);
      step = int'(value[PREF_STEP_LSB +: PREF_STEP_W]);
    endtask

    static task pref_expect_distance(int part, int distance, int step, string what);
      int seen_distance;
      int seen_step;
      pref_distance(part, seen_distance, seen_step);
      if (seen_distance != distance || seen_step != step)
        fail($sformatf("%s: PREF_DISTANCE[%0d] reads distance %0d step %0d, expected %0d and %0d", what, part,
                       seen_distance, seen_step, distance, step));
    endtask

    // Read the five prefetch counters of one partition
    static task pref_counts(int part, output pref_count_t counts);
      logic [31:0] value;
      int base;
      base = REG_PREF_COUNTER_BASE + PREF_COUNTER_STRIDE * part;
      reg_read(base + CNT_PREF_FILLED, value);
      counts.filled = value;
      reg_read(base + CNT_PREF_PRESENT, value);
      counts.present = value;
      reg_read(base + CNT_PREF_DROPPED, value);
      counts.dropped = value;
      reg_read(base + CNT_PREF_FIRST_HIT, value);
      counts.first_hit = value;
      reg_read(base + CNT_PREF_REPORTS_DROPPED, value);
      counts.reports_dropped = value;
    endtask

    static function string pref_text(pref_count_t c);
      return $sformatf("filled %0d, present %0d, dropped %0d, first hits %0d, reports dropped %0d", c.filled, c.present,
                       c.dropped, c.first_hit, c.reports_dropped);
    endfunction

    // Check the counters of one partition; -1 leaves a counter free
    static task pref_expect(int part, longint filled, longint present, longint dropped, longint first_hit,
                            longint reports_dropped, string what);
      pref_count_t c;
      pref_counts(part, c);
      if ((filled >= 0 && c.filled != filled) || (present >= 0 && c.present != present)
          || (dropped >= 0 && c.dropped != dropped) || (first_hit >= 0 && c.first_hit != first_hit)
          || (reports_dropped >= 0 && c.reports_dropped != reports_dropped))
        fail($sformatf("%s: prefetch counters of partition %0d are %s, expected filled %0d, present %0d, dropped %0d, first hits %0d, reports dropped %0d (-1 is free)",
                       what, part, pref_text(c), filled, present, dropped, first_hit, reports_dropped));
    endtask

    static task pref_expect_zero(string what);
      for (int p = 0; p < MAX_CORES; p++) pref_expect(p, 0, 0, 0, 0, 0, what);
    endtask

    // Check that the prefetches a test has made ended in exactly one outcome each
    static task pref_expect_outcomes(int part, longint requests, string what);
      pref_count_t c;
      pref_counts(part, c);
      $display("[%0d] %s: partition %0d made %0d prefetches, %s", cycle, what, part, requests, pref_text(c));
      if (c.filled + c.present + c.dropped != requests)
        fail($sformatf("%s: partition %0d counts %0d prefetch outcomes (%s), the stream made %0d prefetches", what, part,
                       c.filled + c.present + c.dropped, pref_text(c), requests));
    endtask

    // Wait until the outcomes of a partition add up to a number
    static task pref_wait_outcomes(int part, longint total, string what, int limit = 3000);
      pref_count_t c;
      longint start;
      start = cycle;
      pref_counts(part, c);
      while (c.filled + c.present + c.dropped < total && cycle < start + limit) begin
        wait_cycles(4);
        pref_counts(part, c);
      end
      if (c.filled + c.present + c.dropped < total)
        fail($sformatf("%s: partition %0d has %0d prefetch outcomes after %0d cycles, expected %0d", what, part,
                       c.filled + c.present + c.dropped, limit, total));
    endtask

    // Wait until traffic has drained and no prefetch can still wait in a fill queue
    static task pref_settle();
      wait_idle();
      wait_cycles(FILL_AGE_MAX + 64);
      wait_idle();
    endtask

    // Wait for the prefetches that an access started, which go out a few cycles after its lookup
    static task pref_quiet();
      wait_idle();
      wait_cycles(48);
      wait_idle();
    endtask

    // HITS and MISSES of one partition
    static task pref_demand(int part, output longint hits, output longint misses);
      logic [31:0] value;
      reg_read(REG_PART_COUNTER_BASE + PART_COUNTER_STRIDE * part + CNT_HITS, value);
      hits = value;
      reg_read(REG_PART_COUNTER_BASE + PART_COUNTER_STRIDE * part + CNT_MISSES, value);
      misses = value;
    endtask

    static task pref_expect_demand(int part, longint hits, longint misses, string what);
      longint seen_hits;
      longint seen_misses;
      pref_demand(part, seen_hits, seen_misses);
      if ((hits >= 0 && seen_hits != hits) || (misses >= 0 && seen_misses != misses))
        fail($sformatf("%s: HITS %0d and MISSES %0d of partition %0d, expected %0d and %0d (-1 is free)", what, seen_hits,
                       seen_misses, part, hits, misses));
    endtask

    // Read the prefetched bit and the way of a line from the tag RAM model; way -1 when the line is absent
    static task pref_line_bit(addr_t a, output int prefetched, output int way);
      logic [127:0] code;
      line_way(a, way);
      prefetched = 0;
      if (way < 0) return;
      peek_code(ARR_TAG, bank_of(a), set_of(a), way, 0, code);
      prefetched = int'(code[TAG_PF_BIT]);
    endtask

    static task pref_expect_bit(addr_t a, int prefetched, string what);
      int seen;
      int way;
      pref_line_bit(a, seen, way);
      if (way < 0) fail($sformatf("%s: line %h is not in the tag array", what, a));
      else if (seen != prefetched)
        fail($sformatf("%s: line %h in way %0d has the prefetched bit %0d, expected %0d", what, a, way, seen, prefetched));
    endtask

    // Fabric reads of a line since a cycle
    static function int pref_reads_of(addr_t a, longint after = 0);
      return count_since("READ_SHARED", a, -1, after) + count_since("READ_UNIQUE", a, -1, after);
    endfunction
  endclass
