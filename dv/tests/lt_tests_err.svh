// Top-level tests: errors, recovery and the error log

  // Tests are static methods, so that Verilator builds each as a function of its own instead of
  // inlining every test into the one process that calls run_test
  class lt_tests_err extends lt_tb_steps;
    // Install a line clean in the L2 with no L1 holding it
    static task clean_line(addr_t a, int core = 0);
      evict_mode = 1;
      load(core, a);
      wait_idle();
      flush(core, a);
      wait_idle();
    endtask

    // Install a line dirty in the L2 with no L1 holding it
    static task dirty_line(addr_t a, int core = 0);
      store(core, a);
      wait_idle();
      flush(core, a);
      wait_idle();
    endtask

    // Flip two distinct bits of one code word
    static task flip_double(int array, int bank, int set, int way, int word, int first, int second);
      flip_code_pair(array, bank, set, way, word, first, second);
    endtask

    static function int set_index(int set);
      return set % SETS_PER_BANK;
    endfunction

    // Probe every core after a presence-vector double-bit error found by a hit that probes
    static task test_err_dir_dbe_probe();
      addr_t x;
      addr_t y;
      int bank;
      int way;
      int way_y;
      longint start;
      logic [127:0] code;
      logic [127:0] now_code;
      reset_dut();
      home_grant_e = 100;
      evict_mode = 1;
      bank = 1 % NUM_BANKS;

      // Hit on an E line held in S by cores 0 and 1, directory error found by the lookup
      x = make_addr(bank, set_index(20), 3);
      load(0, x);
      wait_idle();
      load(1, x);
      wait_idle();
      must_find_way(x, way);
      flip_double(ARR_DIR, bank, set_index(20), way, 0, DIR_PRES_LSB, DIR_PRES_LSB + NUM_CORES - 1);
      start = cycle;
      store(NUM_CORES - 1, x);
      wait_idle();
      for (int c = 0; c < NUM_CORES; c++)
        expect_true(count_since("PRB", x, c, start) >= 1, $sformatf("core %0d probed for line %h", c, x));
      expect_int(count_since("RSP_DATA", x, NUM_CORES - 1, start), 1, "responses to the store's RD_UNIQUE");
      for (int c = 0; c < NUM_CORES; c++) load(c, x);
      wait_idle();
      errlog_collect(1);
      expect_log(ERR_UE_RECOVERED, ARR_DIR, bank, set_index(20), way, 0);
      expect_log_empty();
      reg_expect(REG_IRQ_STATUS, 1 << IRQ_UE_RECOVERED, 1 << IRQ_UE_RECOVERED);

      // Flip the presence vector while the hit's probe waits for an ack
      y = make_addr(bank, set_index(21), 3);
      load(0, y);
      wait_idle();
      load(1, y);
      wait_idle();
      must_find_way(y, way_y);
      pack_hold[0] = 1;
      start = cycle;
      store(2, y);
      wait_event("PRB", y, 0, start);
      start = cycle;
      flip_capture(ARR_DIR, bank, set_index(21), way_y, 0, DIR_PRES_LSB + 1, DIR_PRES_LSB + 2, code);
      wait_cycles(20);
      pack_hold[0] = 0;
      wait_idle();
      load(NUM_CORES - 1, y);
      wait_idle();
      for (int c = 0; c < NUM_CORES; c++) load(c, y);
      wait_idle();
      errlog_collect(0);
      wait_cycles(200);
      errlog_poll();
      // The RD_UNIQUE's completion pass finds the error and writes the entry whole, so only the new
      // owner is probed when the other cores read the line
      if (log_entries.size() > 0) begin
        expect_log(ERR_UE_RECOVERED, ARR_DIR, bank, set_index(21), way_y, 0);
        expect_true(count_since("PRB", y, 2, start) >= 1, $sformatf("core 2 probed for line %h", y));
      end else begin
        peek_code(ARR_DIR, bank, set_index(21), way_y, 0, now_code);
        expect_true(now_code != code, "the directory entry with the error was rewritten when no event was logged");
      end
      expect_log_empty();
    endtask

    // Correct a single-bit error and write it back, so a second flip is again a single-bit error
    static task test_err_sbe_writeback();
      addr_t x;
      addr_t y;
      int bank;
      int way;
      reset_dut();
      bank = 2 % NUM_BANKS;
      x = make_addr(bank, set_index(40), 5);
      clean_line(x);
      must_find_way(x, way);
      flip_code(ARR_DATA, bank, set_index(40), way, 3, 10);
      load(1, x);
      wait_idle();
      flush(1, x);
      wait_idle();
      errlog_collect(1);
      expect_log(ERR_CORRECTABLE, ARR_DATA, bank, set_index(40), way, 3);
      flip_code(ARR_DATA, bank, set_index(40), way, 3, 11);
      load(2 % NUM_CORES, x);
      wait_idle();
      errlog_collect(1);
      expect_log(ERR_CORRECTABLE, ARR_DATA, bank, set_index(40), way, 3);

      // The same for a tag entry
      y = make_addr(bank, set_index(42), 5);
      dirty_line(y);
      must_find_way(y, way);
      flip_code(ARR_TAG, bank, set_index(42), way, 0, TAG_TAG_LSB);
      load(1, y);
      wait_idle();
      flush(1, y);
      wait_idle();
      errlog_collect(1);
      expect_log(ERR_CORRECTABLE, ARR_TAG, bank, set_index(42), way, 0);
      flip_code(ARR_TAG, bank, set_index(42), way, 0, TAG_TAG_LSB + 1);
      load(0, y);
      wait_idle();
      errlog_collect(1);
      expect_log(ERR_CORRECTABLE, ARR_TAG, bank, set_index(42), way, 0);
      expect_log_empty();
      reg_expect(REG_IRQ_STATUS, 1 << IRQ_CORRECTABLE, 8'hff);
    endtask

    // Let the scrubber correct an idle line and invalidate a clean line with a double-bit error
    static task test_err_scrub_idle();
      addr_t x;
      addr_t y;
      int bank;
      int way_x;
      int way_y;
      longint start;
      reset_dut();
      bank = 0;
      x = make_addr(bank, set_index(50), 1);
      y = make_addr(bank, set_index(51), 1);
      clean_line(x);
      clean_line(y);
      must_find_way(x, way_x);
      must_find_way(y, way_y);
      flip_code(ARR_DATA, bank, set_index(50), way_x, 1, 7);
      flip_double(ARR_DATA, bank, set_index(51), way_y, 6, 2, 30);
      reg_write(REG_SCRUB_CTRL, (1 << SCRUB_EN_BIT) | (4 << SCRUB_INTERVAL_LSB));
      errlog_collect(2, SETS_PER_BANK * NUM_WAYS * 24 + 4000);
      reg_write(REG_SCRUB_CTRL, 4 << SCRUB_INTERVAL_LSB);
      expect_log(ERR_CORRECTABLE, ARR_DATA, bank, set_index(50), way_x, 1);
      expect_log(ERR_UE_RECOVERED, ARR_DATA, bank, set_index(51), way_y, 6);
      expect_log_empty();

      // The clean line refetches with correct data, the corrected one hits and was written back
      start = cycle;
      load(1, y);
      load(1, x);
      wait_idle();
      expect_int(count_since("READ_SHARED", y, -1, start), 1, "refetches of the invalidated line");
      expect_int(count_since("READ_SHARED", x, -1, start), 0, "refetches of the corrected line");
      flip_code(ARR_DATA, bank, set_index(50), way_x, 1, 8);
      flush(1, x);
      wait_idle();
      load(2 % NUM_CORES, x);
      wait_idle();
      errlog_collect(1);
      expect_log(ERR_CORRECTABLE, ARR_DATA, bank, set_index(50), way_x, 1);
      expect_log_empty();
    endtask

    // Carry the poison of a dirty-line double-bit error through RSP, a peer snoop and a WRITE_BACK
    static task test_err_dirty_poison_paths();
      addr_t x;
      addr_t z;
      addr_t z2;
      int way;
      longint start;
      reset_dut();
      home_grant_e = 100;
      evict_mode = 1;
      one_way(1);
      x = make_addr(3 % NUM_BANKS, set_index(41), 1);
      dirty_line(x, 1);
      must_find_way(x, way);
      flip_double(ARR_DATA, bank_of(x), set_index(41), way, 5, 3, 60);
      ref_model.poison_words(x, 8'b0010_0000, cycle);
      load(1, x);
      wait_idle();
      errlog_collect(1);
      expect_log(ERR_UE_POISONED, ARR_DATA, bank_of(x), set_index(41), way, 5);
      start = cycle;
      peer(PEER_READ, x);
      wait_idle();
      expect_true(count_since("SNP_SHARED", x, -1, start) == 1, "one SNP_SHARED for the peer read");
      expect_true(event_value("SNP_RESP", x) == 3, "snoop answered S with data");
      load(2 % NUM_CORES, x);
      wait_idle();

      // Dirty victim with a double-bit error leaves poisoned in its WRITE_BACK
      z = make_addr(2 % NUM_BANKS, set_index(30), 1);
      z2 = make_addr(2 % NUM_BANKS, set_index(30), 2);
      dirty_line(z, 0);
      must_find_way(z, way);
      flip_double(ARR_DATA, bank_of(z), set_index(30), way, 2, 0, 72);
      ref_model.poison_words(z, 8'b0000_0100, cycle);
      start = cycle;
      load(0, z2);
      wait_idle();
      expect_int(count_since("WRITE_BACK", z, -1, start), 1, "WRITE_BACKs of the poisoned victim");
      errlog_collect(1);
      expect_log(ERR_UE_POISONED, ARR_DATA, bank_of(z), set_index(30), way, 2);
      load(1, z);
      wait_idle();
      peer(PEER_READ_INV, z);
      wait_idle();
      expect_log_empty();
      reg_expect(REG_IRQ_STATUS, 1 << IRQ_UE_POISONED, 8'hff);
    endtask

    // Restore tag entries with double-bit errors from the directory copy, for a dirty line and an L1-held line
    static task test_err_tag_dbe();
      addr_t x;
      addr_t y;
      int bank;
      int way_x;
      int way_y;
      reset_dut();
      home_grant_e = 100;
      bank = 1 % NUM_BANKS;
      x = make_addr(bank, set_index(60), 2);
      y = make_addr(bank, set_index(61), 2);
      dirty_line(x, 0);
      store(1, y);
      wait_idle();
      must_find_way(x, way_x);
      must_find_way(y, way_y);
      flip_double(ARR_TAG, bank, set_index(60), way_x, 0, TAG_STATE_LSB, TAG_TAG_LSB + 1);
      flip_double(ARR_TAG, bank, set_index(61), way_y, 0, TAG_PART_LSB, TAG_TAG_LSB);
      load(2 % NUM_CORES, x);
      load(2 % NUM_CORES, y);
      wait_idle();
      errlog_collect(2);
      expect_log(ERR_UE_RECOVERED, ARR_TAG, bank, set_index(60), way_x, 0);
      expect_log(ERR_UE_RECOVERED, ARR_TAG, bank, set_index(61), way_y, 0);
      expect_log_empty();

      // The dirty data reach memory
      peer(PEER_READ_INV, x);
      peer(PEER_READ_INV, y);
      wait_idle();
      load(0, x);
      load(0, y);
      wait_idle();
      reg_expect(REG_IRQ_STATUS, 1 << IRQ_UE_RECOVERED, 8'hff);
    endtask

    // Lose a clean line whose tag and directory entries both have double-bit errors
    static task test_err_tag_dir_uncontained();
      addr_t x;
      int bank;
      int way;
      longint start;
      reset_dut();
      bank = 2 % NUM_BANKS;
      x = make_addr(bank, set_index(70), 3);
      clean_line(x);
      must_find_way(x, way);
      flip_double(ARR_TAG, bank, set_index(70), way, 0, TAG_TAG_LSB, TAG_TAG_LSB + 2);
      flip_double(ARR_DIR, bank, set_index(70), way, 0, DIR_EXCL_BIT, DIR_PRES_LSB);
      start = cycle;
      load(1, x);
      wait_idle();
      expect_int(count_since("PRB", x, -1, start), 0, "probes for the lost line");
      expect_int(count_since("READ_SHARED", x, -1, start), 1, "refetches of the lost line");
      errlog_collect(1);
      expect_log(ERR_UE_UNCONTAINED, ARR_TAG_AND_DIR, bank, set_index(70), way, 0);
      expect_log_empty();
      reg_expect(REG_IRQ_STATUS, 1 << IRQ_UE_UNCONTAINED, 1 << IRQ_UE_UNCONTAINED);
      load(2 % NUM_CORES, x);
      wait_idle();
    endtask

    // Reset a PLRU word with a double-bit error and keep allocating in its set
    static task test_err_plru_dbe();
      int set;
      reset_dut();
      set = set_index(80);
      for (int t = 1; t <= 4; t++) load(t % NUM_CORES, make_addr(0, set, t));
      wait_idle();
      flip_double(ARR_PLRU, 0, set, 0, 0, 0, 1);
      for (int t = 5; t <= NUM_WAYS + 4; t++) load(t % NUM_CORES, make_addr(0, set, t));
      wait_idle();
      for (int t = 1; t <= NUM_WAYS + 4; t++) load(0, make_addr(0, set, t));
      wait_idle();
      errlog_collect(1);
      expect_log(ERR_UE_RECOVERED, ARR_PLRU, 0, set, 0, 0);
      expect_log_empty();
    endtask

    // Fill the log, see the overflow flag, then pop every entry in order
    static task test_err_log_overflow();
      addr_t lines[10];
      int ways[10];
      logic [31:0] status;
      logic [31:0] data0;
      logic [31:0] data1;
      reset_dut();
      for (int i = 0; i < 10; i++) begin
        lines[i] = make_addr(i % NUM_BANKS, set_index(100 + i), 1);
        clean_line(lines[i]);
        must_find_way(lines[i], ways[i]);
      end
      for (int i = 0; i < 10; i++) begin
        flip_code(ARR_DATA, bank_of(lines[i]), set_index(100 + i), ways[i], i % LINE_WORDS, i);
        load(1, lines[i]);
        wait_idle();
      end
      wait_cycles(100);
      reg_read(REG_ERRLOG_STATUS, status);
      expect_int(status[3:0], 8, "ERRLOG_STATUS.COUNT with a full log");
      expect_true(status[ERRLOG_OVERFLOW_BIT], "ERRLOG_STATUS.OVERFLOW after two events found the log full");
      reg_expect(REG_IRQ_STATUS, (1 << IRQ_LOG_OVERFLOW) | (1 << IRQ_CORRECTABLE),
                 (1 << IRQ_LOG_OVERFLOW) | (1 << IRQ_CORRECTABLE));

      // Pop the oldest first
      for (int i = 0; i < 8; i++) begin
        reg_read(REG_ERRLOG_DATA0, data0);
        reg_read(REG_ERRLOG_DATA1, data1);
        expect_true(data0[ERRLOG_VALID_BIT], $sformatf("ERRLOG_DATA0.VALID with %0d entries", 8 - i));
        expect_int(data0[2:0], ERR_CORRECTABLE, $sformatf("class of entry %0d", i));
        expect_int(data0[6:4], ARR_DATA, $sformatf("array of entry %0d", i));
        expect_int(data0[9:8], bank_of(lines[i]), $sformatf("bank of entry %0d", i));
        expect_int(data0[15:12], ways[i], $sformatf("way of entry %0d", i));
        expect_int(data0[18:16], i % LINE_WORDS, $sformatf("word of entry %0d", i));
        expect_int(data1[8:0], set_index(100 + i), $sformatf("set of entry %0d", i));
        expect_true(data1[23:16] != 0, $sformatf("non-zero syndrome of entry %0d", i));
        reg_write(REG_ERRLOG_POP, 32'h0);
        reg_read(REG_ERRLOG_STATUS, status);
        expect_int(status[3:0], 7 - i, $sformatf("ERRLOG_STATUS.COUNT after %0d pops", i + 1));
      end
      reg_expect(REG_ERRLOG_DATA0, 32'h0, 1 << ERRLOG_VALID_BIT);
      reg_write(REG_ERRLOG_POP, 32'h1);
      reg_expect(REG_ERRLOG_STATUS, 1 << ERRLOG_OVERFLOW_BIT, 32'h1ff);
      reg_write(REG_ERRLOG_STATUS, 1 << ERRLOG_OVERFLOW_BIT);
      reg_expect(REG_ERRLOG_STATUS, 32'h0, 32'h1ff);
      reg_write(REG_IRQ_STATUS, 1 << IRQ_LOG_OVERFLOW);
      reg_expect(REG_IRQ_STATUS, 1 << IRQ_CORRECTABLE, (1 << IRQ_LOG_OVERFLOW) | (1 << IRQ_CORRECTABLE));

      // The log takes new events again
      flip_code(ARR_DATA, bank_of(lines[0]), set_index(100), ways[0], 7, 3);
      flush(1, lines[0]);
      wait_idle();
      load(2 % NUM_CORES, lines[0]);
      wait_idle();
      errlog_collect(1);
      expect_log(ERR_CORRECTABLE, ARR_DATA, bank_of(lines[0]), set_index(100), ways[0], 7);
      expect_log_empty();
    endtask

    // Disable a way whose correctable count reaches CE_THRESHOLD
    static task test_err_ce_threshold();
      int bank;
      int way;
      int waited;
      logic [31:0] value;
      reset_dut();
      bank = 1 % NUM_BANKS;
      way = 5;
      reg_write(REG_CE_THRESHOLD, 3);
      for (int i = 0; i < 3; i++) begin
        flip_code(ARR_TAG, bank, set_index(10 + i), way, 0, i + 2);
        load(0, make_addr(bank, set_index(10 + i), 1));
        wait_idle();
        errlog_collect(i + 1);
        if (i < 2) begin
          reg_read(REG_CE_COUNT_BASE + CE_COUNT_BANK_STRIDE * bank + 4 * (way / 4), value);
          expect_int(value[8*(way%4) +: 8], i + 1, $sformatf("CE_COUNT of bank %0d way %0d", bank, way));
        end
      end

      // The way leaves WAY_ENABLE after its sweep
      waited = 0;
      value = '1;
      while (value[way] && waited < 20000) begin
        progress();
        reg_read(REG_WAY_ENABLE_BASE + WAY_ENABLE_STRIDE * bank, value);
        waited += 3;
      end
      expect_true(!value[way], $sformatf("WAY_ENABLE[%0d] bit %0d cleared by the threshold", bank, way));
      expect_int(value[NUM_WAYS-1:0], ((1 << NUM_WAYS) - 1) & ~(1 << way), "enabled ways after the disable");
      wait_irq(IRQ_WAY_DISABLED);
      errlog_collect(4);
      for (int i = 0; i < 3; i++) expect_log(ERR_CORRECTABLE, ARR_TAG, bank, set_index(10 + i), way, 0);
      expect_log(ERR_WAY_DISABLED, -1, bank, -1, way, 0);
      expect_log_empty();
      for (int p = 0; p < NUM_CORES; p++) begin
        reg_read(REG_EFF_MASK_BASE + EFF_MASK_BANK_STRIDE * bank + EFF_MASK_STRIDE * p, value);
        expect_true(!value[way], $sformatf("EFF_MASK[%0d][%0d] excludes the disabled way", bank, p));
      end

      // A write clears the four counts of the group
      reg_write(REG_CE_COUNT_BASE + CE_COUNT_BANK_STRIDE * bank + 4 * (way / 4), 32'h0);
      reg_expect(REG_CE_COUNT_BASE + CE_COUNT_BANK_STRIDE * bank + 4 * (way / 4), 32'h0);
      for (int t = 2; t < 2 + NUM_WAYS; t++) load(t % NUM_CORES, make_addr(bank, set_index(10), t));
      wait_idle();
    endtask

    // Make correctable errors in one line of a way and read it back as a hit, then pop the log. Extra 1 adds a
    // tag entry error and extra 2 a directory entry error to the data words.
    static task correctable_burst(addr_t a, int way, int core, int words, int extra, int salt);
      int bank;
      int set;
      longint start;
      bank = bank_of(a);
      set = set_of(a);
      for (int w = 0; w < words; w++) flip_code(ARR_DATA, bank, set, way, w, (5 * salt + 9 * w) % DATA_WORD_CODE_W);
      if (extra == 1) flip_code(ARR_TAG, bank, set, way, 0, TAG_TAG_LSB + salt % 3);
      if (extra == 2) flip_code(ARR_DIR, bank, set, way, 0, DIR_PRES_LSB + salt % NUM_CORES);
      start = cycle;
      load(core, a);
      flush(core, a);
      wait_idle();
      errlog_collect(words + (extra > 0 ? 1 : 0));
      for (int w = 0; w < words; w++) expect_log(ERR_CORRECTABLE, ARR_DATA, bank, set, way, w);
      if (extra == 1) expect_log(ERR_CORRECTABLE, ARR_TAG, bank, set, way, 0);
      if (extra == 2) expect_log(ERR_CORRECTABLE, ARR_DIR, bank, set, way, 0);
      expect_log_empty();
      expect_int(count_since("READ_SHARED", a, -1, start) + count_since("READ_UNIQUE", a, -1, start), 0,
                 $sformatf("fabric reads of line %h, which must hit in way %0d", a, way));
    endtask

    // Poll one way's correctable count until it reads a value, failing after the limit
    static task ce_count_poll(int bank, int way, int want, string what, input int limit = 64);
      logic [31:0] value;
      longint start;
      start = cycle;
      reg_read(REG_CE_COUNT_BASE + CE_COUNT_BANK_STRIDE * bank + 4 * (way / 4), value);
      while (int'(value[8*(way%4) +: 8]) != want && cycle - start < limit)
        reg_read(REG_CE_COUNT_BASE + CE_COUNT_BANK_STRIDE * bank + 4 * (way / 4), value);
      if (int'(value[8*(way%4) +: 8]) != want)
        fail($sformatf("CE_COUNT of bank %0d way %0d reads %0d %s, expected %0d within %0d cycles", bank, way,
                       value[8*(way%4) +: 8], what, want, limit));
    endtask

    // Read every CE_COUNT register of every bank, expecting zero outside one way's count
    static task ce_counts_expect(int bank, int way, int want, string what);
      logic [31:0] value;
      logic [31:0] expected;
      for (int b = 0; b < NUM_BANKS; b++)
        for (int g = 0; g < (NUM_WAYS + 3) / 4; g++) begin
          reg_read(REG_CE_COUNT_BASE + CE_COUNT_BANK_STRIDE * b + 4 * g, value);
          expected = (b == bank && g == way / 4) ? want << (8 * (way % 4)) : 32'h0;
          if (value != expected)
            fail($sformatf("CE_COUNT[%0d][%0d] reads %h %s, expected %h with only way %0d of bank %0d counting", b, g,
                           value, what, expected, way, bank));
        end
    endtask

    // Compare the whole of IRQ_STATUS
    static task irq_expect(logic [31:0] want, string what);
      logic [31:0] value;
      reg_read(REG_IRQ_STATUS, value);
      if (value != want) fail($sformatf("IRQ_STATUS reads %h %s, expected exactly %h", value, what, want));
    endtask

    // Saturate the correctable count of a way with CE_THRESHOLD at its reset value, which never disables it
    static task test_err_ce_threshold_reset();
      addr_t lines[4];
      int bank;
      int way;
      int found;
      int count_reg;
      int present;
      int total;
      int want;
      int budget;
      int extra;
      int step;
      int waited;
      int reset_errors;
      longint start;
      logic [31:0] value;
      reset_dut();
      evict_mode = 1;
      bank = 2 % NUM_BANKS;
      way = 5;
      present = (1 << NUM_WAYS) - 1;
      count_reg = REG_CE_COUNT_BASE + CE_COUNT_BANK_STRIDE * bank + 4 * (way / 4);

      // Check the threshold reset value the test relies on
      reg_read(REG_CE_THRESHOLD, value);
      if (value != 0) fail($sformatf("CE_THRESHOLD reads %h after reset, expected 0, which never disables a way", value));
      reset_errors = errors;

      // Install four clean lines in the way through a one-way override of partition 0
      reg_write(REG_CTRL, 1 << CTRL_PART_EN);
      reg_write(REG_PART_OVERRIDE_BASE + PART_OVERRIDE_STRIDE * 0, (1 << OVERRIDE_EN_BIT) | (1 << way));
      wait_cycles(100);
      for (int i = 0; i < 4; i++) begin
        lines[i] = make_addr(bank, set_index(20 + 3 * i), 7 + i);
        load(0, lines[i]);
        flush(0, lines[i]);
      end
      wait_idle();
      reg_write(REG_PART_OVERRIDE_BASE + PART_OVERRIDE_STRIDE * 0, 32'h0);
      reg_write(REG_CTRL, 32'h0);
      wait_cycles(100);
      for (int i = 0; i < 4; i++) begin
        must_find_way(lines[i], found);
        expect_int(found, way, $sformatf("way of line %h", lines[i]));
      end
      if (errors > reset_errors) begin
        $display("[%0d] the lines did not land in way %0d, stopping", cycle, way);
        end_test();
      end
      expect_no_ce();
      irq_expect(32'h0, "before any error");
      $display("[%0d] lines installed in bank %0d way %0d, CE_THRESHOLD left at its reset value", cycle, bank, way);

      // Count up to the maximum in steps of at most eight events, then past it
      start = cycle;
      total = 0;
      step = 0;
      while (total < 255 + 17) begin
        if (total < 255) budget = (255 - total < 8) ? 255 - total : 8;
        else if (total == 255) budget = 1;
        else budget = 8;
        extra = (budget < 2) ? 0 : (step % 4 == 1) ? 1 : (step % 4 == 3) ? 2 : 0;
        correctable_burst(lines[step % 4], way, step % NUM_CORES, budget - (extra > 0 ? 1 : 0), extra, step);
        total += budget;
        want = (total < 255) ? total : 255;
        ce_count_poll(bank, way, want, $sformatf("after %0d events", total));
        reg_expect(REG_WAY_ENABLE_BASE + WAY_ENABLE_STRIDE * bank, present);
        irq_expect(1 << IRQ_CORRECTABLE, $sformatf("after %0d correctable events", total));

        // Read the count again, and every bank's counts on every eighth step
        if (step % 8 == 0) ce_counts_expect(bank, way, want, $sformatf("after %0d events", total));
        reg_read(count_reg, value);
        expect_int(value, longint'(want) << (8 * (way % 4)),
                   $sformatf("CE_COUNT group of way %0d read again after %0d events", way, total));
        $display("[%0d] step %0d: %0d correctable events after line %h, CE_COUNT %0d", cycle, step, total,
                 lines[step % 4], value[8*(way%4) +: 8]);
        if (errors > reset_errors) begin
          $display("[%0d] way %0d of bank %0d changed state with CE_THRESHOLD never written, stopping", cycle, way, bank);
          end_test();
        end
        step++;
      end

      // Nothing disables the way late, and every line of it still hits
      wait_cycles(2 * SETS_PER_BANK * NUM_WAYS + 1000);
      reg_expect(REG_STATUS, 0, 1 << STATUS_MAINT_BUSY);
      for (int b = 0; b < NUM_BANKS; b++) reg_expect(REG_WAY_ENABLE_BASE + WAY_ENABLE_STRIDE * b, present);
      irq_expect(1 << IRQ_CORRECTABLE, "after the count saturated");
      ce_counts_expect(bank, way, 255, "after the count saturated");
      errlog_poll();
      expect_log_empty();
      expect_int(log_overflows, 0, "error log overflows");
      for (int i = 0; i < 4; i++) begin
        load((i + 1) % NUM_CORES, lines[i]);
        flush((i + 1) % NUM_CORES, lines[i]);
      end
      wait_idle();
      for (int i = 0; i < 4; i++) begin
        expect_int(count_since("READ_SHARED", lines[i], -1, start) + count_since("READ_UNIQUE", lines[i], -1, start), 0,
                   $sformatf("fabric reads of line %h while its way took errors", lines[i]));
        must_find_way(lines[i], found);
        expect_int(found, way, $sformatf("way of line %h after the count saturated", lines[i]));
      end
      $display("[%0d] way %0d still enabled and hit with CE_COUNT at 255 after %0d events", cycle, way, total);

      // Arm a threshold one above a fresh count, so the next error disables the way
      reg_write(count_reg, 32'h0);
      reg_expect(count_reg, 32'h0);
      correctable_burst(lines[0], way, 1 % NUM_CORES, 1, 0, step);
      ce_count_poll(bank, way, 1, "after one event on a cleared count");
      reg_expect(REG_WAY_ENABLE_BASE + WAY_ENABLE_STRIDE * bank, present);
      irq_expect(1 << IRQ_CORRECTABLE, "after one event on a cleared count");

      // Read the counts again later, because a late count would reach the threshold early
      wait_cycles(64);
      ce_counts_expect(bank, way, 1, "64 cycles after the count reached 1");
      reg_write(REG_CE_THRESHOLD, 2);
      reg_expect(REG_CE_THRESHOLD, 2);
      flip_code(ARR_DATA, bank, set_of(lines[1]), way, 3, 11);
      load(2 % NUM_CORES, lines[1]);
      flush(2 % NUM_CORES, lines[1]);
      wait_idle();
      $display("[%0d] CE_THRESHOLD 2 written and a second error made, waiting for the disable", cycle);
      waited = 0;
      value = '1;
      while (value[way] && waited < 20000) begin
        progress();
        reg_read(REG_WAY_ENABLE_BASE + WAY_ENABLE_STRIDE * bank, value);
        waited += 3;
      end
      expect_int(value, present & ~(1 << way), $sformatf("WAY_ENABLE[%0d] after the count reached CE_THRESHOLD", bank));
      wait_irq(IRQ_WAY_DISABLED);

      // Wait for the sweep to end
      wait_maint_idle("threshold sweep");

      // Expect no maintenance flags from a sweep of clean lines
      reg_read(REG_MAINT_STATUS, value);
      expect_int(value, 0, "MAINT_STATUS after a threshold sweep of clean lines");
      irq_expect((1 << IRQ_CORRECTABLE) | (1 << IRQ_WAY_DISABLED), "after the threshold sweep");
      ce_counts_expect(bank, way, 2, "after the threshold sweep");
      errlog_collect(2);
      expect_log(ERR_CORRECTABLE, ARR_DATA, bank, set_of(lines[1]), way, 3);
      expect_log(ERR_WAY_DISABLED, -1, bank, -1, way, 0);
      expect_log_empty();

      // The swept lines refetch into other ways
      start = cycle;
      for (int i = 0; i < 4; i++) load(i % NUM_CORES, lines[i]);
      wait_idle();
      for (int i = 0; i < 4; i++) begin
        expect_int(count_since("READ_SHARED", lines[i], -1, start) + count_since("READ_UNIQUE", lines[i], -1, start), 1,
                   $sformatf("fabric reads of line %h after its way was disabled", lines[i]));
        must_find_way(lines[i], found);
        expect_true(found != way, $sformatf("line %h refetched outside the disabled way %0d", lines[i], way));
      end
      irq_expect((1 << IRQ_CORRECTABLE) | (1 << IRQ_WAY_DISABLED), "after the refetches");
      ce_counts_expect(bank, way, 2, "after the refetches");
      $display("[%0d] way %0d of bank %0d disabled by the threshold and its lines refetched", cycle, way, bank);
    endtask

    // Raise irq_err from IRQ_STATUS AND IRQ_ENABLE and drop it on a write of 1
    static task test_err_irq();
      addr_t x;
      addr_t y;
      int way;
      reset_dut();
      expect_true(irq_err == 1'b0, "irq_err low after reset");
      reg_write(REG_IRQ_ENABLE, 1 << IRQ_CORRECTABLE);
      x = make_addr(0, set_index(120), 1);
      clean_line(x);
      must_find_way(x, way);
      flip_code(ARR_DATA, 0, set_index(120), way, 0, 5);
      load(1, x);
      wait_idle();
      wait_irq(IRQ_CORRECTABLE);
      wait_cycles(2);
      expect_true(irq_err == 1'b1, "irq_err high with CORRECTABLE set and enabled");
      reg_write(REG_IRQ_STATUS, 1 << IRQ_UE_RECOVERED);
      wait_cycles(2);
      expect_true(irq_err == 1'b1, "irq_err still high after clearing another bit");
      reg_write(REG_IRQ_STATUS, 1 << IRQ_CORRECTABLE);
      wait_cycles(2);
      expect_true(irq_err == 1'b0, "irq_err low after the W1C");
      reg_expect(REG_IRQ_STATUS, 32'h0, 1 << IRQ_CORRECTABLE);

      // A status bit without its enable leaves irq_err low until the enable is set
      reg_write(REG_IRQ_ENABLE, 32'h0);
      y = make_addr(0, set_index(121), 1);
      clean_line(y);
      must_find_way(y, way);
      flip_code(ARR_DATA, 0, set_index(121), way, 4, 9);
      load(1, y);
      wait_idle();
      wait_irq(IRQ_CORRECTABLE);
      expect_true(irq_err == 1'b0, "irq_err low with CORRECTABLE set but not enabled");
      reg_write(REG_IRQ_ENABLE, 1 << IRQ_CORRECTABLE);
      wait_cycles(2);
      expect_true(irq_err == 1'b1, "irq_err high once the enable is set");
      reg_write(REG_IRQ_STATUS, 32'hff);
      wait_cycles(2);
      expect_true(irq_err == 1'b0, "irq_err low after clearing every bit");
      errlog_collect(2);
      expect_log(ERR_CORRECTABLE, ARR_DATA, 0, set_index(120), -1, 0);
      expect_log(ERR_CORRECTABLE, ARR_DATA, 0, set_index(121), -1, 4);
      expect_log_empty();
    endtask

    // Log each of several errors found by one lookup once
    static task test_err_multi_pass();
      addr_t x;
      addr_t y;
      int bank;
      int way;
      int other;
      reset_dut();
      bank = 3 % NUM_BANKS;
      x = make_addr(bank, set_index(90), 1);
      clean_line(x);
      must_find_way(x, way);
      other = (way + 3) % NUM_WAYS;
      flip_code(ARR_TAG, bank, set_index(90), way, 0, TAG_TAG_LSB);
      flip_code(ARR_TAG, bank, set_index(90), other, 0, 1);
      load(1, x);
      wait_idle();
      errlog_collect(2);
      wait_cycles(200);
      errlog_poll();
      expect_log(ERR_CORRECTABLE, ARR_TAG, bank, set_index(90), way, 0);
      expect_log(ERR_CORRECTABLE, ARR_TAG, bank, set_index(90), other, 0);
      expect_log_empty();

      // Two words of one line
      y = make_addr(bank, set_index(91), 1);
      clean_line(y);
      must_find_way(y, way);
      flip_code(ARR_DATA, bank, set_index(91), way, 1, 20);
      flip_code(ARR_DATA, bank, set_index(91), way, 6, 64);
      load(2 % NUM_CORES, y);
      wait_idle();
      errlog_collect(2);
      wait_cycles(200);
      errlog_poll();
      expect_log(ERR_CORRECTABLE, ARR_DATA, bank, set_index(91), way, 1);
      expect_log(ERR_CORRECTABLE, ARR_DATA, bank, set_index(91), way, 6);
      expect_log_empty();
    endtask

    // Correct single-bit errors in a directory entry and a PLRU word, counting only the directory one
    static task test_err_sbe_dir_plru();
      addr_t x;
      int bank;
      int way;
      int total;
      logic [31:0] value;
      reset_dut();
      bank = 2 % NUM_BANKS;
      x = make_addr(bank, set_index(130), 1);
      dirty_line(x, 0);
      must_find_way(x, way);
      flip_code(ARR_DIR, bank, set_index(130), way, 0, DIR_PRES_LSB + 1);
      flip_code(ARR_PLRU, bank, set_index(130), 0, 0, 0);
      load(1, x);
      load(2 % NUM_CORES, make_addr(bank, set_index(130), 2));
      wait_idle();
      errlog_collect(2);
      wait_cycles(200);
      errlog_poll();
      expect_log(ERR_CORRECTABLE, ARR_DIR, bank, set_index(130), way, 0);
      expect_log(ERR_CORRECTABLE, ARR_PLRU, bank, set_index(130), 0, 0);
      expect_log_empty();
      total = 0;
      for (int g = 0; g < (NUM_WAYS + 3) / 4; g++) begin
        reg_read(REG_CE_COUNT_BASE + CE_COUNT_BANK_STRIDE * bank + 4 * g, value);
        for (int i = 0; i < 4; i++) total += int'(value[8*i +: 8]);
        if (g == way / 4) expect_int(value[8*(way%4) +: 8], 1, $sformatf("CE_COUNT of bank %0d way %0d", bank, way));
      end
      expect_int(total, 1, $sformatf("sum of the correctable counts of bank %0d, where PLRU errors do not count", bank));
      peer(PEER_READ, x);
      wait_idle();
    endtask

    static function int count_value_since(string kind, addr_t a, int core, longint after, int value);
      int count;
      count = 0;
      foreach (events[i])
        if (events[i].kind == kind && events[i].addr == a && (core < 0 || events[i].core == core)
            && events[i].cycle >= after && events[i].value == value)
          count++;
      return count;
    endfunction

    // Wait a number of cycles on purpose, so a deliberate hold does not trip the watchdog
    static task hold_cycles(int cycles);
      for (int waited = 0; waited < cycles; waited += 100) begin
        wait_cycles(100);
        progress();
      end
    endtask

    // Log a clean-line double-bit error once when the scrubber and a probing hit both read it
    static task test_err_dbe_clean_scrub_probe();
      addr_t x;
      int bank;
      int set;
      int way;
      longint start;
      reset_dut();
      home_grant_e = 100;
      evict_mode = 1;
      bank = 1 % NUM_BANKS;
      set = set_index(24);
      x = make_addr(bank, set, 4);

      // Make core 0 the M holder
      store(0, x);
      wait_idle();
      must_find_way(x, way);
      flip_double(ARR_DATA, bank, set, way, 3, 5, 41);

      // Hold core 0's probe ack while the scrubber sweeps, far below the response bound
      pack_hold[0] = 1;
      reg_write(REG_SCRUB_CTRL, (1 << SCRUB_EN_BIT) | (1 << SCRUB_INTERVAL_LSB));
      start = cycle;
      load(1, x);
      wait_event("PRB", x, 0, start);
      hold_cycles((SETS_PER_BANK * NUM_WAYS + 200 < 1500) ? SETS_PER_BANK * NUM_WAYS + 200 : 1500);
      pack_hold[0] = 0;
      wait_idle();
      reg_write(REG_SCRUB_CTRL, 1 << SCRUB_INTERVAL_LSB);
      expect_int(count_since("RSP_DATA", x, 1, start), 1, "data responses to core 1");

      // Expect one event for the word
      errlog_collect(1);
      wait_cycles(200);
      errlog_poll();
      expect_log(ERR_UE_RECOVERED, ARR_DATA, bank, set, way, 3);
      expect_log_empty();
      load(2 % NUM_CORES, x);
      wait_idle();
    endtask

    // Send a probing hit a few cycles before the scrubber reads the line's set and way, over a window of start cycles
    static task test_err_dbe_clean_scrub_window();
      addr_t x;
      int bank;
      int set;
      int way;
      int pass;
      int attempt;
      bank = 0;
      set = set_index(8);
      attempt = 0;
      for (int lead = -24; lead <= 8; lead += 2) begin
        reset_dut();
        home_grant_e = 100;
        evict_mode = 1;
        x = make_addr(bank, set, 4 + attempt);
        attempt++;

        // Make core 0 the M holder and flip two bits
        store(0, x);
        wait_idle();
        must_find_way(x, way);
        flip_double(ARR_DATA, bank, set, way, 3, 5, 41);

        // Scrub pass k reads set k mod SETS_PER_BANK and way k div SETS_PER_BANK, one pass every 4 cycles from reset
        pass = way * SETS_PER_BANK + set;
        reg_write(REG_SCRUB_CTRL, (1 << SCRUB_EN_BIT) | (4 << SCRUB_INTERVAL_LSB));
        if (4 * pass + lead > 0) wait_cycles(4 * pass + lead);
        load(1, x);
        wait_idle();
        reg_write(REG_SCRUB_CTRL, 4 << SCRUB_INTERVAL_LSB);

        // Expect one event for the word
        errlog_collect(1);
        wait_cycles(200);
        errlog_poll();
        note($sformatf("attempt %0d, lead %0d: %0d entries", attempt, lead, log_entries.size()));
        expect_log(ERR_UE_RECOVERED, ARR_DATA, bank, set, way, 3);
        expect_log_empty();
        load(2 % NUM_CORES, x);
        wait_idle();
      end
      $display("[%0d] %0d attempts around scrub pass %0d", cycle, attempt, pass);
    endtask

    // Judge a WRITE_BACK that meets a rebuilt directory entry: drop a stale one, and take a live one's data from the
    // requester's first probe ack
    static task test_err_dir_dbe_writeback();
      addr_t x;
      addr_t y;
      int bank;
      int set;
      int way;
      longint start;
      reset_dut();
      home_grant_e = 100;
      evict_mode = 1;
      bank = 1 % NUM_BANKS;
      set = set_index(28);

      // Hold a stale WRITE_BACK behind a store
      x = make_addr(bank, set, 2);
      store(1, x);
      wait_idle();
      req_hold[1] = 1;
      flush(1, x);
      wait_cycles(20);
      start = cycle;
      partial(0, x, 64'h0000_0000_00ff_ff00);
      wait_event("RSP_ACK", x, 0, start);
      must_find_way(x, way);
      flip_double(ARR_DIR, bank, set, way, 0, DIR_PRES_LSB, DIR_PRES_LSB + 1);
      req_hold[1] = 0;
      wait_idle();
      expect_int(count_value_since("PACK", x, 1, start, ST_M), 1, "M acks of core 1, for the store's probe only");
      expect_true(count_since("PRB", x, 1, start) >= 2, "core 1 probed again for the rebuilt entry");
      expect_int(count_value_since("RSP_ACK", x, 1, start, OP_WRITE_BACK), 1, "acks to core 1's WRITE_BACK");
      load(2 % NUM_CORES, x);
      wait_idle();
      errlog_collect(1);
      wait_cycles(200);
      errlog_poll();
      expect_log(ERR_UE_RECOVERED, ARR_DIR, bank, set, way, 0);
      expect_log_empty();

      // Hold a live WRITE_BACK
      y = make_addr(bank, set, 3);
      store(1, y);
      wait_idle();
      req_hold[1] = 1;
      flush(1, y);
      wait_cycles(20);
      must_find_way(y, way);
      flip_double(ARR_DIR, bank, set, way, 0, DIR_PRES_LSB, DIR_PRES_LSB + 1);
      start = cycle;
      req_hold[1] = 0;
      wait_idle();
      expect_int(count_value_since("PACK", y, 1, start, ST_M), 1, "M acks of core 1 for the rebuilt entry");
      expect_int(count_value_since("RSP_ACK", y, 1, start, OP_WRITE_BACK), 1, "acks to core 1's WRITE_BACK");
      load(2 % NUM_CORES, y);
      wait_idle();
      errlog_collect(1);
      wait_cycles(200);
      errlog_poll();
      expect_log(ERR_UE_RECOVERED, ARR_DIR, bank, set, way, 0);
      expect_log_empty();
    endtask

    // Log a clean-line double-bit error once when two cores read the line back to back
    static task test_err_dbe_clean_two_readers();
      addr_t x;
      int bank;
      int set;
      int way;
      int other;
      longint start;
      reset_dut();
      bank = 2 % NUM_BANKS;
      set = set_index(25);
      other = 2 % NUM_CORES;
      x = make_addr(bank, set, 5);
      clean_line(x);
      must_find_way(x, way);
      flip_double(ARR_DATA, bank, set, way, 6, 12, 50);
      start = cycle;
      load(1, x);
      load(other, x);
      wait_idle();
      expect_int(count_since("RSP_DATA", x, 1, start), 1, "data responses to core 1");
      expect_int(count_since("RSP_DATA", x, other, start), 1, $sformatf("data responses to core %0d", other));
      expect_true(count_since("READ_SHARED", x, -1, start) >= 1, "the line refetched");
      errlog_collect(1);
      wait_cycles(200);
      errlog_poll();
      expect_log(ERR_UE_RECOVERED, ARR_DATA, bank, set, way, 6);
      expect_log_empty();
    endtask

    // Send an UPGRADE from S while a downgrading hit refetches the line after a clean-line double-bit error
    static task test_err_upgrade_refetch();
      addr_t x;
      int bank;
      int set;
      int way;
      int tries;
      bit reached;
      longint start;
      reset_dut();
      home_grant_e = 100;
      evict_mode = 1;
      bank = 3 % NUM_BANKS;
      set = set_index(26);
      reached = 0;

      // Retry on a new line when core 1 was invalidated before its UPGRADE left
      for (tries = 0; tries < 6 && !reached; tries++) begin
        x = make_addr(bank, set, 10 + tries);
        load(1, x);
        wait_idle();
        must_find_way(x, way);
        flip_double(ARR_DATA, bank, set, way, 2, 7, 33);
        start = cycle;
        load(0, x);
        wait_event("PACK_SENT", x, 1, start);
        upgrade(1, x);
        wait_idle();
        reached = count_value_since("REQ", x, 1, start, OP_UPGRADE) > 0;
        errlog_collect(1);
        wait_cycles(200);
        errlog_poll();
        expect_log(ERR_UE_RECOVERED, ARR_DATA, bank, set, way, 2);
        expect_log_empty();
        if (!reached) continue;

        // Check the UPGRADE's data response
        expect_true(count_value_since("PRB", x, 1, start, PRB_INVALIDATE) >= 1, "core 1 invalidated by the recovery");
        expect_int(count_since("RSP_ACK", x, 1, start), 0, "acks to core 1's UPGRADE");
        expect_int(count_value_since("RSP_DATA", x, 1, start, GRANT_E), 1, "GRANT_E data responses to core 1's UPGRADE");
        expect_int(count_since("RSP_DATA", x, 0, start), 1, "data responses to core 0's RD_SHARED");
        load(2 % NUM_CORES, x);
        wait_idle();
      end
      if (!reached) fail($sformatf("core 1 never sent its UPGRADE from S in %0d tries", tries));
      $display("[%0d] UPGRADE sent during the recovery after %0d tries", cycle, tries);
    endtask

    // Recover a clean-line double-bit error while every WBB entry of the bank holds a victim whose COMP waits at the
    // home node for a snoop of that victim
    static task test_err_recover_wbb_snoops();
      addr_t dirty[8];
      addr_t fresh[8];
      addr_t y;
      int bank;
      int set;
      int way;
      int sent;
      longint start;
      reset_dut();
      if (NUM_WAYS < 16 || NUM_CORES < 4) begin
        fail("err_recover_wbb_snoops needs 16 ways and 4 cores");
        return;
      end
      home_grant_e = 100;
      evict_mode = 1;
      bank = 1 % NUM_BANKS;
      set = set_index(27);

      // Split the ways between core pairs
      reg_write(REG_CTRL, 1 << CTRL_PART_EN);
      for (int p = 0; p < NUM_CORES; p++)
        reg_write(REG_PART_OVERRIDE_BASE + 4 * p, (1 << OVERRIDE_EN_BIT) | ((p < 2) ? 32'h00ff : 32'hff00));
      wait_cycles(100);

      // Fill eight dirty lines and one shared line
      for (int i = 0; i < 8; i++) begin
        dirty[i] = make_addr(bank, set, 1 + i);
        fresh[i] = make_addr(bank, set, 20 + i);
        store(0, dirty[i]);
      end
      wait_idle();
      for (int i = 0; i < 8; i++) flush(0, dirty[i]);
      y = make_addr(bank, set, 40);
      load(2 % NUM_CORES, y);
      wait_idle();
      load(3 % NUM_CORES, y);
      wait_idle();
      must_find_way(y, way);

      // Delay a peer read ahead of each WRITE_BACK
      for (int i = 0; i < 8; i++) snoop_first[dirty[i]] = 2;
      peer_snoop_delay = 600;
      start = cycle;
      for (int i = 0; i < 8; i++) load(1, fresh[i]);
      wait_cycles(300);
      sent = 0;
      for (int i = 0; i < 8; i++) sent += count_since("WRITE_BACK", dirty[i], -1, start);
      expect_int(sent, 8, "WRITE_BACKs of the eight victims before the read");
      flip_double(ARR_DATA, bank, set, way, 4, 3, 44);
      load(0, y);
      wait_idle();
      peer_snoop_delay = 0;

      // Check snoops, COMPs and the refetch
      for (int i = 0; i < 8; i++) begin
        expect_int(count_since("SNP_RESP", dirty[i], -1, start), 1, $sformatf("snoop answers for victim %0d", i));
        expect_int(count_since("COMP", dirty[i], -1, start), 1, $sformatf("COMPs for victim %0d", i));
      end
      expect_int(count_since("RSP_DATA", y, 0, start), 1, "data responses to core 0");
      expect_true(count_since("READ_SHARED", y, -1, start) >= 1, "the line refetched");
      errlog_collect(1);
      wait_cycles(200);
      errlog_poll();
      expect_log(ERR_UE_RECOVERED, ARR_DATA, bank, set, way, 4);
      expect_log_empty();
    endtask

    // Expect every correctable count at zero
    static task expect_no_ce();
      logic [31:0] value;
      for (int b = 0; b < NUM_BANKS; b++)
        for (int g = 0; g < (NUM_WAYS + 3) / 4; g++) begin
          reg_read(REG_CE_COUNT_BASE + CE_COUNT_BANK_STRIDE * b + 4 * g, value);
          expect_int(value, 0, $sformatf("CE_COUNT of bank %0d ways %0d to %0d", b, 4 * g, 4 * g + 3));
        end
    endtask

    static function bmask_t word_masks(logic [7:0] m0, logic [7:0] m1, logic [7:0] m2, logic [7:0] m3, bit beat);
      bmask_t mask;
      mask = '0;
      mask[32*beat +: 32] = {m3, m2, m1, m0};
      return mask;
    endfunction

    // Send a WRITE_PARTIAL, or a WRITE_BACK by flushing an M line, with bits of one line word flipped in its
    // payload row as soon as the row holds it, and return the payload word that held the line word
    // A double-bit error poisons the whole word, so the reference model takes it as poisoned with any data.
    static task payload_request(int core, int opcode, addr_t a, bmask_t mask, int word, int first, int second,
                                output int pos);
      bit hit;
      arm_payload(core, opcode, 1, a, word, first, second);
      if (opcode == OP_WRITE_PARTIAL) partial(core, a, mask);
      else flush(core, a);
      wait_payload(4000, hit);
      pos = pay_pos;
      if (!hit) begin
        fail($sformatf("no request-buffer row of bank %0d took the data of core %0d's request to line %h", bank_of(a),
                       core, a));
        pos = -1;
        return;
      end
      note($sformatf("flipped line word %0d of line %h in payload word %0d of row %0d", word, a, pos, pay_row));
      if (second >= 0 && opcode == OP_WRITE_PARTIAL) begin
        if (!poison_store_word(a, pay_req.data, pay_req.mask, word))
          fail($sformatf("no open store of core %0d to line %h in the reference model", core, a));
      end else if (second >= 0) begin
        ref_model.poison_words(a, lpoison_t'(1) << word, cycle);
      end
    endtask

    // Check one payload event and the request's single response
    static task payload_done(int cls, addr_t a, int core, int opcode, int pos, longint start);
      wait_idle();
      expect_int(count_value_since("RSP_ACK", a, core, start, opcode), 1,
                 $sformatf("acks to core %0d's request to line %h", core, a));
      errlog_collect(1);
      wait_cycles(200);
      errlog_poll();
      expect_log(cls, ARR_PAYLOAD, bank_of(a), set_of(a), 0, pos);
      expect_log_empty();
      load((core + 1) % NUM_CORES, a);
      wait_idle();
    endtask

    // Correct single-bit errors in the payload of WRITE_PARTIALs and WRITE_BACKs before their data is applied
    static task test_err_payload_sbe();
      addr_t x;
      addr_t y;
      addr_t z;
      addr_t v;
      int bank;
      int pos;
      longint start;
      reset_dut();
      evict_mode = 1;
      bank = 2 % NUM_BANKS;

      // WRITE_PARTIAL that hits a dirty line, data bit
      x = make_addr(bank, set_index(44), 1);
      dirty_line(x, 0);
      start = cycle;
      payload_request(1, OP_WRITE_PARTIAL, x, word_masks(8'h00, 8'hff, 8'h3c, 8'h81, 0), 2, 17, -1, pos);
      payload_done(ERR_CORRECTABLE, x, 1, OP_WRITE_PARTIAL, pos, start);

      // WRITE_PARTIAL that misses and merges into its MSHR, byte-mask bit
      y = make_addr(bank, set_index(45), 1);
      start = cycle;
      payload_request(1, OP_WRITE_PARTIAL, y, word_masks(8'hff, 8'h0f, 8'h00, 8'h00, 1), 4, WORD_W + 2, -1, pos);
      payload_done(ERR_CORRECTABLE, y, 1, OP_WRITE_PARTIAL, pos, start);

      // WRITE_PARTIAL parked behind a read miss whose fill is held, check bit
      z = make_addr(bank, set_index(46), 1);
      fill_hold[z] = 1;
      start = cycle;
      load(0, z);
      wait_event("READ_SHARED", z, -1, start);
      payload_request(1, OP_WRITE_PARTIAL, z, word_masks(8'hff, 8'hf0, 8'h00, 8'h00, 0), 0, PAYLOAD_WORD_W + 3, -1,
                      pos);
      hold_cycles(300);
      expect_int(count_since("RSP_ACK", z, 1, start), 0, "acks to the WRITE_PARTIAL parked behind the held fill");
      fill_hold.delete(z);
      payload_done(ERR_CORRECTABLE, z, 1, OP_WRITE_PARTIAL, pos, start);

      // WRITE_BACK, poison bit and then a data bit
      v = make_addr(bank, set_index(47), 1);
      store(1, v);
      wait_idle();
      start = cycle;
      payload_request(1, OP_WRITE_BACK, v, '1, 6, WORD_W + 8, -1, pos);
      payload_done(ERR_CORRECTABLE, v, 1, OP_WRITE_BACK, pos, start);
      store(1, v);
      wait_idle();
      start = cycle;
      payload_request(1, OP_WRITE_BACK, v, '1, 3, 40, -1, pos);
      payload_done(ERR_CORRECTABLE, v, 1, OP_WRITE_BACK, pos, start);

      // No correctable count moves, and only the correctable status bit is set
      expect_no_ce();
      reg_expect(REG_IRQ_STATUS, 1 << IRQ_CORRECTABLE, 8'hff);
    endtask

    // Poison the whole word of a WRITE_PARTIAL or WRITE_BACK whose payload has a double-bit error, and apply the
    // other words as their masks say
    static task test_err_payload_dbe();
      addr_t x;
      addr_t y;
      addr_t z;
      addr_t v;
      int bank;
      int pos;
      longint start;
      reset_dut();
      evict_mode = 1;
      bank = 1 % NUM_BANKS;

      // WRITE_PARTIAL that hits a dirty line, a data bit and a byte-mask bit
      x = make_addr(bank, set_index(54), 1);
      dirty_line(x, 0);
      start = cycle;
      payload_request(1, OP_WRITE_PARTIAL, x, word_masks(8'hff, 8'h0f, 8'h00, 8'hc0, 1), 5, 5, WORD_W + 6, pos);
      payload_done(ERR_UE_POISONED, x, 1, OP_WRITE_PARTIAL, pos, start);

      // WRITE_BACK, the poison bit and a data bit
      v = make_addr(bank, set_index(55), 1);
      store(1, v);
      wait_idle();
      start = cycle;
      payload_request(1, OP_WRITE_BACK, v, '1, 2, WORD_W + 8, 40, pos);
      payload_done(ERR_UE_POISONED, v, 1, OP_WRITE_BACK, pos, start);

      // WRITE_PARTIAL that misses and merges into its MSHR, two byte-mask bits
      y = make_addr(bank, set_index(56), 1);
      start = cycle;
      payload_request(1, OP_WRITE_PARTIAL, y, word_masks(8'hff, 8'h00, 8'h00, 8'hff, 0), 3, WORD_W, WORD_W + 7, pos);
      payload_done(ERR_UE_POISONED, y, 1, OP_WRITE_PARTIAL, pos, start);

      // WRITE_PARTIAL parked behind a read miss whose fill is held, two data bits
      z = make_addr(bank, set_index(57), 1);
      fill_hold[z] = 1;
      start = cycle;
      load(0, z);
      wait_event("READ_SHARED", z, -1, start);
      payload_request(1, OP_WRITE_PARTIAL, z, word_masks(8'h00, 8'hff, 8'h18, 8'h00, 0), 2, 2, 60, pos);
      hold_cycles(300);
      expect_int(count_since("RSP_ACK", z, 1, start), 0, "acks to the WRITE_PARTIAL parked behind the held fill");
      fill_hold.delete(z);
      payload_done(ERR_UE_POISONED, z, 1, OP_WRITE_PARTIAL, pos, start);

      // The poison leaves with the lines and comes back with their refetch
      peer(PEER_READ_INV, x);
      peer(PEER_READ_INV, v);
      wait_idle();
      load(2 % NUM_CORES, x);
      load(2 % NUM_CORES, v);
      wait_idle();
      expect_log_empty();
      expect_no_ce();
      reg_expect(REG_IRQ_STATUS, 1 << IRQ_UE_POISONED, 8'hff);
    endtask

    // Make a demand access of a core to a line of a sampled set, and let the monitor take it
    static task shadow_access(int core, int bank, int set, int tag);
      addr_t a;
      a = make_addr(bank, set, tag);
      flush(core, a);
      load(core, a);
      wait_idle();
      wait_cycles(40);
    endtask

    // Expect no error log entry after the monitor has had time to report
    static task expect_quiet_log();
      wait_cycles(200);
      errlog_poll();
      expect_log_empty();
    endtask

    // Correct and invalidate shadow-tag entries with errors, and ignore rows that no access has written
    static task test_err_shadow_ecc();
      int bank;
      int set;
      int other_set;
      int core;
      int other;
      int row;
      int tag;
      bit valid;
      logic [31:0] value;
      logic [127:0] code;
      reset_dut();
      evict_mode = 1;
      reg_write(REG_CTRL, 1 << CTRL_UMON_EN);
      bank = 1 % NUM_BANKS;
      set = (2 * SHADOW_STRIDE) % SETS_PER_BANK;
      other_set = (3 * SHADOW_STRIDE) % SETS_PER_BANK;
      core = NUM_CORES - 1;
      other = 0;
      row = shadow_row(core, bank, set);

      // Fill four entries of the row, the latest at position 0
      for (int t = 1; t <= 4; t++) shadow_access(core, bank, set, t);
      for (int p = 0; p < 4; p++) begin
        shadow_entry(core, bank, set, p, valid, tag);
        expect_true(valid && tag == partial_tag(make_addr(bank, set, 4 - p)),
                    $sformatf("shadow-tag row %0d position %0d holds the partial tag of tag %0d", row, p, 4 - p));
      end
      expect_quiet_log();

      // Single-bit error at position 2, corrected by the next access
      flip_at(ARR_SHADOW, 0, row, 2 * SHADOW_CODE_W, 3, -1, code);
      shadow_access(core, bank, set, 5);
      errlog_collect(1);
      expect_log(ERR_CORRECTABLE, ARR_SHADOW, bank, set, 2, core);
      expect_quiet_log();
      shadow_entry(core, bank, set, 3, valid, tag);
      expect_true(valid && tag == partial_tag(make_addr(bank, set, 2)),
                  "the corrected entry of tag 2 written back at position 3");
      shadow_access(core, bank, set, 6);
      expect_quiet_log();

      // Double-bit error at position 1, valid bit and a tag bit
      flip_at(ARR_SHADOW, 0, row, SHADOW_CODE_W, SHADOW_TAG_W, 0, code);
      shadow_access(core, bank, set, 7);
      errlog_collect(1);
      expect_log(ERR_UE_RECOVERED, ARR_SHADOW, bank, set, 1, core);
      expect_quiet_log();
      shadow_access(core, bank, set, 8);
      expect_quiet_log();

      // An error in another core's row waits for that core's access, which hits the entry
      shadow_access(other, bank, set, 20);
      shadow_access(other, bank, set, 21);
      flip_at(ARR_SHADOW, 0, shadow_row(other, bank, set), SHADOW_CODE_W, SHADOW_CODE_W - 1, -1, code);
      shadow_access(core, bank, set, 3);
      expect_quiet_log();
      shadow_access(other, bank, set, 20);
      errlog_collect(1);
      expect_log(ERR_CORRECTABLE, ARR_SHADOW, bank, set, 1, other);
      expect_quiet_log();

      // Errors in a row that no access has written since reset are never reported
      flip_at(ARR_SHADOW, 0, shadow_row(core, bank, other_set), 0, 5, -1, code);
      flip_at(ARR_SHADOW, 0, shadow_row(core, bank, other_set), 3 * SHADOW_CODE_W, 1, 6, code);
      shadow_access(core, bank, other_set, 1);
      shadow_access(core, bank, other_set, 2);
      expect_quiet_log();

      // The monitor dropped no event, and no correctable count moved
      reg_read(REG_UMON_DROPS, value);
      expect_int(value, 0, "UMON_DROPS");
      expect_no_ce();
      reg_expect(REG_IRQ_STATUS, (1 << IRQ_CORRECTABLE) | (1 << IRQ_UE_RECOVERED), 8'hff);
    endtask

    // Random traffic on four cores with bit flips in every array, the scrubber and a log drained by software
    static task test_err_accept_random(int open_per_set = 1, bit hits = 0, bit predict_clean = 0);
      int ops;
      int limit;
      int waited;
      longint injected;
      err_model = new();
      ref_model = err_model;
      reset_dut();
      log_events = 0;
      check_hits = hits;
      inject_open_per_set = open_per_set;
      inject_predict_clean = predict_clean;
      evict_mode = 2;
      set_backpressure(80);
      ops = 2500;

      // Run the monitors without epochs, so shadow-tag rows fill while the masks stay as set below
      reg_write(REG_PART_EPOCH, 32'hffff_ffff);
      reg_write(REG_CTRL, 1 << CTRL_UMON_EN);
      shadow_snapshot();
      new_array_pct = 12;
      for (int c = 0; c < NUM_CORES; c++) begin
        make_pool(c, 48, 8, 6);
        ops_left[c] = ops;
      end
      peer_pool = pool[0];
      peer_pct = 4;
      if (stash_variant) stash_traffic_start();
      one_way(1 << (NUM_CORES - 1));
      reg_write(REG_CTRL, (1 << CTRL_PART_EN) | (1 << CTRL_UMON_EN));
      reg_write(REG_SCRUB_CTRL, (1 << SCRUB_EN_BIT) | (8 << SCRUB_INTERVAL_LSB));
      inject_stop = 0;
      poll_stop = 0;

      // Inject and watch in one thread, drain the log in another
      inject_running = 1;
      fork
        begin
          while (!inject_stop) begin
            wait_cycles(inject_gap / 2 + rnd(inject_gap));
            if (!inject_stop) inject_random();
            watch_injections(2000);
          end
          inject_running = 0;
        end
        begin
          while (!poll_stop) begin
            wait_cycles(16);
            poll_and_match();
          end
        end
      join_none

      // Run the traffic out
      wait_cycles(200);
      while (busy_total() > 0 || ops_left[0] > 0) begin
        wait_cycles(100);
        if (cycle > max_cycles) break;
        if (ops_left[0] == 0 && ops_left[NUM_CORES-1] == 0) break;
      end
      inject_stop = 1;
      while (inject_running) wait_cycles(1);
      if (stash_variant) stash_traffic_stop();
      drain();
      if (stash_variant) stash_traffic_check();
      injected = injections.size();
      $display("[%0d] traffic done, %0d errors injected, %0d still open", cycle, injected, open_injections());
      poll_and_match();
      close_new_arrays();

      // Close with a scrub of every set and way
      apb_lock.get();
      reg_write(REG_SCRUB_CTRL, (1 << SCRUB_EN_BIT) | (1 << SCRUB_INTERVAL_LSB));
      apb_lock.put();
      limit = SETS_PER_BANK * NUM_WAYS * 20 + 20000;
      waited = 0;
      while (open_injections() > 0 && waited < limit) begin
        wait_cycles(256);
        waited += 256;
        watch_injections(2000);
        release_left_lines();
      end
      poll_stop = 1;
      wait_cycles(64);
      poll_and_match();
      $display("[%0d] closing scrub done after %0d cycles", cycle, waited);

      // Every injected error is logged, or was rewritten before any read
      foreach (injections[i])
        if (injections[i].logged < 0 && !injections[i].overwritten) begin
          if (log_overflows > 0) $display("note: %s not logged, the log overflowed", inj_text(injections[i]));
          else if (injections[i].changed >= 0)
            fail($sformatf("%s never logged, its code word rewritten at cycle %0d", inj_text(injections[i]),
                           injections[i].changed));
          else fail($sformatf("%s never logged, its code word still corrupt after the closing scrub",
                              inj_text(injections[i])));
        end

      check_ce_counts();

      // Every logged class, and only those, has its IRQ_STATUS bit
      begin
        logic [31:0] irq;
        bit seen[4];
        foreach (injections[i]) if (injections[i].cls >= 0 && injections[i].cls < 4) seen[injections[i].cls] = 1;
        reg_read(REG_IRQ_STATUS, irq);
        for (int k = 0; k < 4; k++)
          if (irq[k] != seen[k])
            fail($sformatf("IRQ_STATUS bit %0d is %0d, but the log %s an event of class %0d", k, irq[k],
                           seen[k] ? "gave" : "gave no", k));
        if (irq[IRQ_LOG_OVERFLOW] != (log_overflows > 0))
          fail($sformatf("IRQ_STATUS.LOG_OVERFLOW is %0d after %0d overflows", irq[IRQ_LOG_OVERFLOW], log_overflows));
      end

      // Read every line once more
      progress();
      for (int c = 0; c < NUM_CORES; c++) foreach (pool[c][i]) flush(c, pool[c][i]);
      wait_idle();
      for (int c = 0; c < NUM_CORES; c++) foreach (pool[c][i]) load((c + 1) % NUM_CORES, pool[c][i]);
      wait_idle();
      begin
        int logged;
        int poisoned;
        logged = 0;
        poisoned = 0;
        foreach (injections[i]) begin
          if (injections[i].logged >= 0) logged++;
          if (injections[i].cls == ERR_UE_POISONED) poisoned++;
        end
        if (inject_predict_clean)
          $display("%0d data double-bit errors logged in lines that were clean in the L2 for sure, each checked as recovered",
                   err_model.predicted_clean);
        $display("rewritten without an event, by array: tag %0d, directory %0d, PLRU %0d, data %0d, payload %0d, shadow tag %0d",
                 rewritten_by_array[ARR_TAG], rewritten_by_array[ARR_DIR], rewritten_by_array[ARR_PLRU],
                 rewritten_by_array[ARR_DATA], rewritten_by_array[ARR_PAYLOAD], rewritten_by_array[ARR_SHADOW]);
        $display("request payload errors: %0d injected, %0d logged, %0d left in dropped WRITE_BACK data, shadow-tag errors: %0d injected, %0d logged",
                 count_array(ARR_PAYLOAD, 0), count_array(ARR_PAYLOAD, 1), payload_unapplied,
                 count_array(ARR_SHADOW, 0), count_array(ARR_SHADOW, 1));
        $display("FIGURE %s: %0d errors injected, %0d logged (%0d poisoned), %0d rewritten and %0d left unread in an invalid way, %0d log overflows, %0d poison outcomes left open",
                 test_name, injections.size(), logged, poisoned, overwritten_count, left_count, log_overflows, err_model.ambiguous);
      end
    endtask

    // Count the injections into one array, or only those logged
    static function int count_array(int array, bit logged_only);
      int count;
      count = 0;
      foreach (injections[i]) if (injections[i].array == array && (!logged_only || injections[i].logged >= 0)) count++;
      return count;
    endfunction

    // Run a test of this group, or return 0 when the name is not one of them
    static task run(string name, output bit found);
      found = 1;
      case (name)
        "err_accept_random": test_err_accept_random();
        "err_accept_multi": test_err_accept_random(3, 1, 1);
        "err_accept_random_stash": begin
          stash_variant = 1;
          test_err_accept_random();
        end
        "err_accept_multi_stash": begin
          stash_variant = 1;
          test_err_accept_random(3, 1, 1);
        end
        "err_dbe_clean_scrub_probe": test_err_dbe_clean_scrub_probe();
        "err_dbe_clean_two_readers": test_err_dbe_clean_two_readers();
        "err_dbe_clean_scrub_window": test_err_dbe_clean_scrub_window();
        "err_dir_dbe_writeback": test_err_dir_dbe_writeback();
        "err_upgrade_refetch": test_err_upgrade_refetch();
        "err_recover_wbb_snoops": test_err_recover_wbb_snoops();
        "err_dir_dbe_probe": test_err_dir_dbe_probe();
        "err_sbe_writeback": test_err_sbe_writeback();
        "err_scrub_idle": test_err_scrub_idle();
        "err_dirty_poison_paths": test_err_dirty_poison_paths();
        "err_tag_dbe": test_err_tag_dbe();
        "err_tag_dir_uncontained": test_err_tag_dir_uncontained();
        "err_plru_dbe": test_err_plru_dbe();
        "err_log_overflow": test_err_log_overflow();
        "err_ce_threshold": test_err_ce_threshold();
        "err_ce_threshold_reset": test_err_ce_threshold_reset();
        "err_irq": test_err_irq();
        "err_multi_pass": test_err_multi_pass();
        "err_sbe_dir_plru": test_err_sbe_dir_plru();
        "err_payload_sbe": test_err_payload_sbe();
        "err_payload_dbe": test_err_payload_dbe();
        "err_shadow_ecc": test_err_shadow_ecc();
        default: found = 0;
      endcase
    endtask
  endclass

  // Find the test in this group
  task automatic run_test_err(string name, output bit found);
    lt_tests_err::run(name, found);
  endtask
