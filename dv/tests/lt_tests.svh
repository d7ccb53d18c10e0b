// Directed and random tests

  // Check helpers
  function automatic void expect_true(bit condition, string what);
    if (!condition) fail($sformatf("expected: %s", what));
  endfunction

  function automatic void expect_int(longint actual, longint expected, string what);
    if (actual != expected) fail($sformatf("%s is %0d, expected %0d", what, actual, expected));
  endfunction

  // Give the partitions of some cores one way, so misses in a set evict each other
  task automatic one_way(int cores);
    lt_tb_steps::reg_write(REG_CTRL, 1 << CTRL_PART_EN);
    for (int c = 0; c < NUM_CORES; c++)
      if (cores[c]) lt_tb_steps::reg_write(REG_PART_OVERRIDE_BASE + 4 * c, (1 << OVERRIDE_EN_BIT) | 1);
  endtask

  // Wait until a line's event has happened
  task automatic wait_event(string kind, addr_t a, int core = -1, longint after = 0, int limit = 20000);
    int waited;
    waited = 0;
    while (event_cycle(kind, a, core, after) < 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail($sformatf("no %s event for line %h within %0d cycles", kind, a, limit));
  endtask

  // Check that every effective way mask is non-empty and inside the enabled ways
  task automatic check_masks();
    logic [31:0] enabled;
    logic [31:0] mask;
    for (int b = 0; b < NUM_BANKS; b++) begin
      lt_tb_steps::reg_read(REG_WAY_ENABLE_BASE + 4 * b, enabled);
      for (int p = 0; p < NUM_CORES; p++) begin
        lt_tb_steps::reg_read(REG_EFF_MASK_BASE + 4 * (8 * b + p), mask);
        if (mask == 0) fail($sformatf("EFF_MASK[%0d][%0d] is empty", b, p));
        if ((mask & ~enabled) != 0) fail($sformatf("EFF_MASK[%0d][%0d] %h leaves the enabled ways %h", b, p, mask, enabled));
      end
    end
  endtask

  // Register map extent of the specification, independent of the build
  localparam int MAP_CORES = 8;
  localparam int MAP_BANKS = 4;
  localparam int MAP_WAYS = 16;

  // Tests are static methods, so that Verilator builds each as a function of its own instead of
  // inlining every test into the one process that calls run_test
  class lt_tests_base extends lt_tb_steps;
    // Miss, fill and check the data
    static task test_smoke_read_miss();
      addr_t a;
      reset_dut();
      a = make_addr(0, 1, 5);
      load(0, a);
      wait_idle();
      if (home.model.reads_accepted != 1) fail($sformatf("%0d fabric reads for one miss", home.model.reads_accepted));
      if (reads_done != 1) fail($sformatf("%0d reads completed, expected 1", reads_done));
    endtask

    // Read a line again after the L1 dropped it, hitting in the L2
    static task test_smoke_hit();
      addr_t a;
      reset_dut();
      a = make_addr(NUM_BANKS - 1, 3, 9);
      evict_mode = 0;
      load(0, a);
      flush(0, a);
      load(0, a);
      load(1, a);
      wait_idle();
      if (home.model.reads_accepted != 1) fail($sformatf("%0d fabric reads, expected 1", home.model.reads_accepted));
      if (reads_done != 3) fail($sformatf("%0d reads completed, expected 3", reads_done));
    endtask

    // Read a line that another core wrote back
    static task test_smoke_write_back();
      addr_t a;
      reset_dut();
      a = make_addr(0, 2, 7);
      store(0, a);
      flush(0, a);
      wait_idle();
      load(1, a);
      wait_idle();
      if (home.model.reads_accepted != 1) fail($sformatf("%0d fabric reads, expected 1", home.model.reads_accepted));
    endtask

    // Read the identification and configuration registers and an unmapped address
    static task test_smoke_regs();
      logic [31:0] data;
      bit slverr;
      reset_dut();
      reg_expect(REG_ID, LT_ID_VALUE);
      reg_expect(REG_VERSION, 32'h0001_0002);
      reg_expect(REG_CONFIG, (NUM_CORES << 0) | (NUM_WAYS << 4) | (NUM_BANKS << 12) | ($clog2(SETS_PER_BANK) << 16)
                             | (MSHRS_PER_BANK << 20) | (PA_WIDTH << 26));
      reg_expect(REG_STATUS, 32'h7, 32'h7);
      apb_read(12'hffc, data, slverr);
      if (!slverr) fail("unmapped register 0xffc read without PSLVERR");
      if (data != 0) fail($sformatf("unmapped register 0xffc read %h, expected zero", data));
      apb_read(12'h002, data, slverr);
      if (!slverr) fail("unaligned register address read without PSLVERR");
    endtask

    // Compare a register with a value under a mask, naming it on a mismatch
    static task expect_value(string name, int addr, logic [31:0] expected, string when, logic [31:0] mask = '1);
      int earlier;
      earlier = errors;
      reg_expect(addr, expected, mask);
      if (errors != earlier)
        fail($sformatf("%s at offset %h does not read %h under mask %h %s", name, addr, expected, mask, when));
    endtask

    // Compare a register with its reset value, naming it on a mismatch
    static task expect_reset(string name, int addr, logic [31:0] expected);
      expect_value(name, addr, expected, "after reset");
    endtask

    // Read every register of the map and compare it with its reset value
    static task check_reset_values(string when);
      logic [31:0] all_ways;
      logic [31:0] config_value;
      all_ways = (32'h1 << NUM_WAYS) - 1;
      config_value = (NUM_CORES << CONFIG_CORES_LSB) | (NUM_WAYS << CONFIG_WAYS_LSB) | (NUM_BANKS << CONFIG_BANKS_LSB)
                     | ($clog2(SETS_PER_BANK) << CONFIG_SETS_LOG2_LSB) | (MSHRS_PER_BANK << CONFIG_MSHRS_LSB)
                     | (PA_WIDTH << CONFIG_PA_WIDTH_LSB);

      // Check identification, control and status
      $display("[%0d] %s: identification, control and status", cycle, when);
      expect_reset("ID", REG_ID, 32'h4C54_4C32);
      expect_reset("VERSION", REG_VERSION, 32'h0001_0002);
      expect_reset("CONFIG", REG_CONFIG, config_value);
      expect_reset("CTRL", REG_CTRL, 0);

      // The sweep has ended and the fabric port is connected when reset_dut returns, so INIT_DONE,
      // FCOH_REQ and FCOH_ACK read 1. Nothing starts a command, sweep or epoch allocation.
      expect_reset("STATUS", REG_STATUS, (1 << STATUS_INIT_DONE) | (1 << STATUS_FCOH_REQ) | (1 << STATUS_FCOH_ACK));

      // Check interrupts and protocol errors
      $display("[%0d] %s: interrupts and protocol errors", cycle, when);
      expect_reset("IRQ_STATUS", REG_IRQ_STATUS, 0);
      expect_reset("IRQ_ENABLE", REG_IRQ_ENABLE, 0);
      expect_reset("PROT_ERR_STATUS", REG_PROT_ERR_STATUS, 0);
      expect_reset("PROT_ERR_INFO", REG_PROT_ERR_INFO, 0);

      // Check partitioning, where entries past NUM_CORES read zero
      $display("[%0d] %s: partitioning, %0d cores of %0d", cycle, when, NUM_CORES, MAP_CORES);
      for (int c = 0; c < MAP_CORES; c++)
        expect_reset($sformatf("CORE_PART[%0d]", c), REG_CORE_PART_BASE + CORE_PART_STRIDE * c, c < NUM_CORES ? c : 0);
      for (int p = 0; p < MAP_CORES; p++) begin
        expect_reset($sformatf("PART_OVERRIDE[%0d]", p), REG_PART_OVERRIDE_BASE + PART_OVERRIDE_STRIDE * p, 0);
        expect_reset($sformatf("PART_FLOOR[%0d]", p), REG_PART_FLOOR_BASE + PART_FLOOR_STRIDE * p,
                     p < NUM_CORES ? 1 : 0);
      end
      expect_reset("PART_EPOCH", REG_PART_EPOCH, 32'h0010_0000);
      expect_reset("PART_STATUS", REG_PART_STATUS, 0);
      expect_reset("UMON_DROPS", REG_UMON_DROPS, 0);

      // Check stash and prefetch control
      $display("[%0d] %s: stash and prefetch control", cycle, when);
      expect_reset("STASH_CTRL", REG_STASH_CTRL, 0);
      for (int p = 0; p < MAP_CORES; p++) begin
        expect_reset($sformatf("PREF_CTRL[%0d]", p), REG_PREF_CTRL_BASE + PREF_CTRL_STRIDE * p, 0);
        expect_reset($sformatf("PREF_DISTANCE[%0d]", p), REG_PREF_DISTANCE_BASE + PREF_DISTANCE_STRIDE * p, 0);
      end

      // Check effective masks, every present way of a present bank and partition
      $display("[%0d] %s: effective way masks, %0d banks of %0d", cycle, when, NUM_BANKS, MAP_BANKS);
      for (int b = 0; b < MAP_BANKS; b++)
        for (int p = 0; p < MAP_CORES; p++)
          expect_reset($sformatf("EFF_MASK[%0d][%0d]", b, p),
                       REG_EFF_MASK_BASE + EFF_MASK_BANK_STRIDE * b + EFF_MASK_STRIDE * p,
                       b < NUM_BANKS && p < NUM_CORES ? all_ways : 0);

      // Check scrubber, threshold and way enables
      $display("[%0d] %s: scrubber, CE_THRESHOLD and way enables", cycle, when);
      expect_reset("SCRUB_CTRL", REG_SCRUB_CTRL, 32'h0100 << SCRUB_INTERVAL_LSB);
      expect_reset("CE_THRESHOLD", REG_CE_THRESHOLD, 0);
      for (int b = 0; b < MAP_BANKS; b++)
        expect_reset($sformatf("WAY_ENABLE[%0d]", b), REG_WAY_ENABLE_BASE + WAY_ENABLE_STRIDE * b,
                     b < NUM_BANKS ? all_ways : 0);

      // Check the error log, status ahead of the entry and the write-only POP
      $display("[%0d] %s: error log", cycle, when);
      expect_reset("ERRLOG_STATUS", REG_ERRLOG_STATUS, 0);
      expect_reset("ERRLOG_DATA0", REG_ERRLOG_DATA0, 0);
      expect_reset("ERRLOG_DATA1", REG_ERRLOG_DATA1, 0);
      expect_reset("ERRLOG_POP", REG_ERRLOG_POP, 0);

      // Check maintenance
      $display("[%0d] %s: maintenance", cycle, when);
      expect_reset("MAINT_CMD", REG_MAINT_CMD, 0);
      expect_reset("MAINT_ADDR_LO", REG_MAINT_ADDR_LO, 0);
      expect_reset("MAINT_ADDR_HI", REG_MAINT_ADDR_HI, 0);
      expect_reset("MAINT_SETWAY", REG_MAINT_SETWAY, 0);
      expect_reset("MAINT_STATUS", REG_MAINT_STATUS, 0);

      // Check partition and correctable-error counters
      $display("[%0d] %s: partition counters and correctable counts", cycle, when);
      for (int p = 0; p < MAP_CORES; p++)
        for (int k = 0; k < 4; k++)
          expect_reset($sformatf("PART_COUNTER[%0d][%0d]", p, k),
                       REG_PART_COUNTER_BASE + PART_COUNTER_STRIDE * p + 4 * k, 0);
      expect_reset("COUNTER_CTRL", REG_COUNTER_CTRL, 0);
      for (int b = 0; b < MAP_BANKS; b++)
        for (int g = 0; g < MAP_WAYS / 4; g++)
          expect_reset($sformatf("CE_COUNT[%0d][%0d]", b, g),
                       REG_CE_COUNT_BASE + CE_COUNT_BANK_STRIDE * b + 4 * g, 0);

      // Check stash and prefetch counters with the unused offsets of each block
      $display("[%0d] %s: stash and prefetch counters", cycle, when);
      for (int p = 0; p < MAP_CORES; p++)
        for (int k = 0; k < 4; k++)
          expect_reset($sformatf("STASH_COUNTER[%0d][%0d]", p, k),
                       REG_STASH_COUNTER_BASE + STASH_COUNTER_STRIDE * p + 4 * k, 0);
      for (int p = 0; p < MAP_CORES; p++)
        for (int k = 0; k < 8; k++)
          expect_reset($sformatf("PREF_COUNTER[%0d][%0d]", p, k),
                       REG_PREF_COUNTER_BASE + PREF_COUNTER_STRIDE * p + 4 * k, 0);
    endtask

    // Write a register and read back what the specification says it holds
    static task write_expect(string name, int addr, logic [31:0] data, logic [31:0] expected,
                             logic [31:0] mask = '1);
      reg_write(addr, data);
      expect_value(name, addr, expected, $sformatf("after a write of %h", data), mask);
    endtask

    // Check every register after reset, then again after a reset from written values and from
    // a logged error, a finished and a rejected command, a protocol error and an epoch
    static task test_regs_reset();
      logic [31:0] all_ways;
      logic [31:0] lo_mask;
      logic [31:0] hi_mask;
      logic [31:0] kept_way[MAP_BANKS];
      logic [31:0] setway_mask;
      logic [31:0] value;
      addr_t logged;
      addr_t cleaned;
      int log_bank;
      int log_way;
      int log_set;
      int part;
      int waited;
      int prot_id;
      logic [31:0] irq_expected;
      reset_dut();
      check_reset_values("first reset");
      all_ways = (32'h1 << NUM_WAYS) - 1;

      // Leave one way in every bank. A write of zero keeps the lowest enabled way, and in bank 0 a second
      // write moves that way to the top, so way 0 leaves its reset value where the bank is the only one.
      $display("[%0d] leaving one enabled way in every bank", cycle);
      for (int b = 0; b < MAP_BANKS; b++) begin
        if (b >= NUM_BANKS) begin
          write_expect($sformatf("WAY_ENABLE[%0d]", b), REG_WAY_ENABLE_BASE + WAY_ENABLE_STRIDE * b, 32'hffff, 0);
          continue;
        end
        reg_write(REG_WAY_ENABLE_BASE + WAY_ENABLE_STRIDE * b, 0);
        wait_maint_idle($sformatf("way-disable sweep of bank %0d", b));
        expect_value($sformatf("WAY_ENABLE[%0d]", b), REG_WAY_ENABLE_BASE + WAY_ENABLE_STRIDE * b, 32'h1,
                     "after a write of zero");
        kept_way[b] = 32'h1;
        if (b == 0) begin
          reg_write(REG_WAY_ENABLE_BASE + WAY_ENABLE_STRIDE * b, 32'hffff & ~(all_ways >> 1));
          wait_maint_idle("way-disable sweep of way 0");
          kept_way[b] = 32'h1 << (NUM_WAYS - 1);
          expect_value("WAY_ENABLE[0]", REG_WAY_ENABLE_BASE, kept_way[b], "with only the top way written");
        end
      end

      // Log one correctable tag error in the enabled way of a bank
      log_bank = 1 % NUM_BANKS;
      log_way = (log_bank == 0) ? NUM_WAYS - 1 : 0;
      log_set = 10 % SETS_PER_BANK;
      logged = make_addr(log_bank, log_set, 1);
      $display("[%0d] correctable tag error in bank %0d set %0d way %0d, found by a load of core 0", cycle, log_bank,
               log_set, log_way);
      flip_code(ARR_TAG, log_bank, log_set, log_way, 0, 3);
      load(0, logged);
      wait_idle();
      waited = 0;
      value = '0;
      while (value[ERRLOG_COUNT_LSB +: ERRLOG_COUNT_W] == 0 && waited < 6000) begin
        wait_cycles(28);
        waited += 32;
        reg_read(REG_ERRLOG_STATUS, value);
      end
      expect_value("ERRLOG_STATUS", REG_ERRLOG_STATUS, 1, "after one correctable error");
      expect_value("ERRLOG_DATA0", REG_ERRLOG_DATA0,
                   (32'h1 << ERRLOG_VALID_BIT) | (ERR_CORRECTABLE << ERRLOG_CLASS_LSB) | (ARR_TAG << ERRLOG_ARRAY_LSB)
                   | (log_bank << ERRLOG_BANK_LSB) | (log_way << ERRLOG_WAY_LSB), "for the tag error");
      expect_value("ERRLOG_DATA1", REG_ERRLOG_DATA1, log_set << ERRLOG_SET_LSB, "for the tag error",
                   32'hff00_ffff);
      reg_read(REG_ERRLOG_DATA1, value);
      expect_true(value[ERRLOG_SYNDROME_LSB +: ERRLOG_SYNDROME_W] != 0, "a non-zero syndrome in ERRLOG_DATA1");
      expect_value($sformatf("CE_COUNT[%0d][%0d]", log_bank, log_way / 4),
                   REG_CE_COUNT_BASE + CE_COUNT_BANK_STRIDE * log_bank + 4 * (log_way / 4),
                   32'h1 << (8 * (log_way % 4)), "after one correctable error");
      expect_value("IRQ_STATUS", REG_IRQ_STATUS, 1 << IRQ_CORRECTABLE, "after one correctable error");

      // Clean a line that core 1 holds dirty, which sends one WRITE_CLEAN
      cleaned = make_addr(log_bank, 12 % SETS_PER_BANK, 2);
      $display("[%0d] clean by address of line %h, dirty in core 1", cycle, cleaned);
      store(1, cleaned);
      wait_idle();
      maint_line(MAINT_CLEAN_ADDR, cleaned, 0);
      waited = 0;
      value = '0;
      while (!value[MAINT_STATUS_DONE_BIT] && waited < 20000) begin
        reg_read(REG_MAINT_STATUS, value);
        waited += 4;
      end
      expect_value("MAINT_STATUS", REG_MAINT_STATUS,
                   (32'h1 << MAINT_STATUS_WRITEBACKS_LSB) | (32'h1 << MAINT_STATUS_DONE_BIT), "after the clean");

      // Start an unknown operation, which is rejected and leaves the clean's outcome
      reg_write(REG_MAINT_CMD, 32'h5 | (32'h1 << MAINT_START_BIT));
      wait_cycles(20);
      expect_value("MAINT_STATUS", REG_MAINT_STATUS,
                   (32'h1 << MAINT_STATUS_WRITEBACKS_LSB) | (32'h1 << MAINT_STATUS_REJECTED_BIT)
                   | (32'h1 << MAINT_STATUS_DONE_BIT), "after a start with OP 5");

      // Send a COMP that no write waits for
      prot_id = 7'h5a;
      $display("[%0d] COMP for fabric transaction %h, which no write waits for", cycle, prot_id);
      mnt_take_inputs();
      mnt_arm_up(0, 0, 0, 1, prot_id);
      mnt_fire(1, '0);
      wait_cycles(20);
      expect_value("PROT_ERR_STATUS", REG_PROT_ERR_STATUS, 1 << PROT_COMP_NO_ENTRY, "after a stray COMP");
      expect_value("PROT_ERR_INFO", REG_PROT_ERR_INFO,
                   (32'h1 << PROT_INFO_VALID_BIT) | (PROT_COMP_NO_ENTRY << PROT_INFO_CAUSE_LSB) | prot_id,
                   "after a stray COMP");
      irq_expected = (1 << IRQ_CORRECTABLE) | (1 << IRQ_PROTOCOL) | (1 << IRQ_MAINT_DONE);
      expect_value("IRQ_STATUS", REG_IRQ_STATUS, irq_expected, "after the error, the clean and the COMP");

      // End one short epoch, then restart it with the complement of the reset length
      $display("[%0d] one epoch of %0d cycles with partitioning and the monitors on", cycle, EPOCH_MIN);
      write_expect("CTRL", REG_CTRL, 32'h3, 32'h3);
      write_expect("PART_EPOCH", REG_PART_EPOCH, EPOCH_MIN, EPOCH_MIN);
      waited = 0;
      value = '0;
      while (value[PART_STATUS_EPOCHS_LSB +: PART_STATUS_EPOCHS_W] == 0 && waited < 20000) begin
        reg_read(REG_PART_STATUS, value);
        waited += 4;
      end
      write_expect("PART_EPOCH", REG_PART_EPOCH, ~EPOCH_RESET, ~EPOCH_RESET);
      expect_value("PART_STATUS", REG_PART_STATUS, 32'h1 << PART_STATUS_EPOCHS_LSB, "after one epoch");

      // Write the complement of every other read-write field, or the value the field takes from it
      $display("[%0d] moving every writable field off its reset value", cycle);
      lo_mask = PA_WIDTH - 6 >= 32 ? 32'hffff_ffff : (32'h1 << (PA_WIDTH - 6)) - 1;
      hi_mask = PA_WIDTH - 6 > 32 ? (32'h1 << (PA_WIDTH - 6 - 32)) - 1 : 0;
      write_expect("IRQ_ENABLE", REG_IRQ_ENABLE, 32'hff, 32'hff);
      for (int c = 0; c < MAP_CORES; c++) begin
        if (c >= NUM_CORES) begin
          write_expect($sformatf("CORE_PART[%0d]", c), REG_CORE_PART_BASE + CORE_PART_STRIDE * c, 32'h7, 0);
          continue;
        end
        part = 7 - c;
        write_expect($sformatf("CORE_PART[%0d]", c), REG_CORE_PART_BASE + CORE_PART_STRIDE * c, part,
                     part < NUM_CORES ? part : c);
        if (part >= NUM_CORES)
          write_expect($sformatf("CORE_PART[%0d]", c), REG_CORE_PART_BASE + CORE_PART_STRIDE * c,
                       c ^ (NUM_CORES - 1), c ^ (NUM_CORES - 1));
      end
      for (int p = 0; p < MAP_CORES; p++) begin
        write_expect($sformatf("PART_OVERRIDE[%0d]", p), REG_PART_OVERRIDE_BASE + PART_OVERRIDE_STRIDE * p,
                     (32'h1 << OVERRIDE_EN_BIT) | 32'hffff, p < NUM_CORES ? (32'h1 << OVERRIDE_EN_BIT) | all_ways : 0);
        write_expect($sformatf("PART_FLOOR[%0d]", p), REG_PART_FLOOR_BASE + PART_FLOOR_STRIDE * p,
                     p < NUM_CORES ? 32'h1e : 32'h1f, p < NUM_CORES ? 32'h1e : 0);
        write_expect($sformatf("PREF_CTRL[%0d]", p), REG_PREF_CTRL_BASE + PREF_CTRL_STRIDE * p,
                     (32'h1 << PREF_EN_BIT) | (32'h1f << PREF_MAX_LSB),
                     p < NUM_CORES ? (32'h1 << PREF_EN_BIT) | (32'h1f << PREF_MAX_LSB) : 0);
      end
      write_expect("STASH_CTRL", REG_STASH_CTRL, 32'hff, (32'h1 << NUM_CORES) - 1);
      write_expect("SCRUB_CTRL", REG_SCRUB_CTRL, (32'hfeff << SCRUB_INTERVAL_LSB) | (32'h1 << SCRUB_EN_BIT),
                   (32'hfeff << SCRUB_INTERVAL_LSB) | (32'h1 << SCRUB_EN_BIT));
      write_expect("CE_THRESHOLD", REG_CE_THRESHOLD, 32'hff, 32'hff);
      write_expect("MAINT_ADDR_LO", REG_MAINT_ADDR_LO, 32'hffff_ffff, lo_mask);
      write_expect("MAINT_ADDR_HI", REG_MAINT_ADDR_HI, 32'hffff_ffff, hi_mask);

      // Set, way, bank and partition values past the configuration have no defined read value, so only
      // the bits that values inside it can set are compared. The reset check reads the whole register.
      setway_mask = ((SETS_PER_BANK - 1) << MAINT_SET_LSB) | ((NUM_WAYS - 1) << MAINT_WAY_LSB)
                    | ((NUM_BANKS - 1) << MAINT_BANK_LSB);
      write_expect("MAINT_SETWAY", REG_MAINT_SETWAY, 32'h030f_01ff, 32'h030f_01ff, setway_mask);
      write_expect("MAINT_CMD", REG_MAINT_CMD, 32'h77, 32'h77, 32'h7 | ((NUM_CORES - 1) << MAINT_PART_LSB));
      write_expect("COUNTER_CTRL", REG_COUNTER_CTRL, 32'h1 << COUNTER_FREEZE_BIT, 32'h1 << COUNTER_FREEZE_BIT);
      wait_cycles(100);

      // Check that the state made above is still there
      $display("[%0d] state before the second reset", cycle);
      expect_value("IRQ_STATUS", REG_IRQ_STATUS, irq_expected, "before the second reset");
      expect_true(irq_err == 1'b1, "irq_err high before the second reset");
      expect_value("ERRLOG_STATUS", REG_ERRLOG_STATUS, 1, "before the second reset");
      expect_value($sformatf("CE_COUNT[%0d][%0d]", log_bank, log_way / 4),
                   REG_CE_COUNT_BASE + CE_COUNT_BANK_STRIDE * log_bank + 4 * (log_way / 4),
                   32'h1 << (8 * (log_way % 4)), "before the second reset");
      expect_value("MAINT_STATUS", REG_MAINT_STATUS,
                   (32'h1 << MAINT_STATUS_WRITEBACKS_LSB) | (32'h1 << MAINT_STATUS_REJECTED_BIT)
                   | (32'h1 << MAINT_STATUS_DONE_BIT), "before the second reset");
      expect_value("PROT_ERR_STATUS", REG_PROT_ERR_STATUS, 1 << PROT_COMP_NO_ENTRY, "before the second reset");
      expect_value("PART_STATUS", REG_PART_STATUS, 32'h1 << PART_STATUS_EPOCHS_LSB, "before the second reset");
      for (int p = 0; p < NUM_CORES; p++) begin
        expect_value($sformatf("PART_COUNTER[%0d][MISSES]", p), REG_PART_COUNTER_BASE + PART_COUNTER_STRIDE * p + 4,
                     p < 2 ? 1 : 0, "before the second reset");
        expect_value($sformatf("PREF_DISTANCE[%0d]", p), REG_PREF_DISTANCE_BASE + PREF_DISTANCE_STRIDE * p, 32'h1f,
                     "with MAX 31 at the full step");
      end
      for (int b = 0; b < NUM_BANKS; b++)
        for (int p = 0; p < NUM_CORES; p++)
          expect_value($sformatf("EFF_MASK[%0d][%0d]", b, p),
                       REG_EFF_MASK_BASE + EFF_MASK_BANK_STRIDE * b + EFF_MASK_STRIDE * p, kept_way[b],
                       "with one enabled way");

      reset_dut();
      expect_true(irq_err == 1'b0, "irq_err low after the second reset");
      check_reset_values("reset from written values");
    endtask

    // Run every core on a shared pool of lines, with peer traffic and back-pressure
    static task test_rand_shared();
      reset_dut();
      log_events = 0;
      set_backpressure(70);
      for (int c = 0; c < NUM_CORES; c++) begin
        make_pool(c, 48, 4, 6);
        ops_left[c] = 1500;
      end
      peer_pool = pool[0];
      peer_pct = 5;
      if (stash_variant) stash_traffic_start();
      wait_cycles(200);
      while (busy_total() > 0 || ops_left[0] > 0) begin
        wait_cycles(100);
        if (cycle > max_cycles) break;
        if (ops_left[0] == 0 && ops_left[NUM_CORES-1] == 0) break;
      end
      if (stash_variant) stash_traffic_stop();
      drain();
      if (stash_variant) stash_traffic_check();
    endtask

    // Evict clean and dirty victims through a one-way partition
    static task test_evict_victims();
      addr_t x;
      addr_t y;
      addr_t z;
      longint start;
      reset_dut();
      one_way(1);
      x = make_addr(1, 4, 1);
      y = make_addr(1, 4, 2);
      z = make_addr(1, 4, 3);
      evict_mode = 1;

      // Clean victim held by the L1: back-invalidated, then dropped silently
      load(0, x);
      wait_idle();
      start = cycle;
      load(0, y);
      wait_idle();
      expect_int(count_since("PRB", x, 0, start), 1, "invalidate probes of the clean victim");
      expect_int(count_events("WRITE_BACK", x), 0, "WRITE_BACKs of a clean victim");

      // Dirty victim in the L2 only
      store(0, z);
      flush(0, z);
      wait_idle();
      flush(0, y);
      load(0, x);
      wait_idle();
      expect_int(count_events("WRITE_BACK", z), 1, "WRITE_BACKs of the dirty victim");
      load(1, z);
      wait_idle();
      expect_int(count_events("READ_SHARED", z), 1, "reads of the written-back line");
    endtask

    // Send a dirty L1 copy of the victim in the WRITE_BACK and drop the racing one
    static task test_model_wb_cross_back_inval();
      addr_t x;
      addr_t y;
      reset_dut();
      one_way(3);
      x = make_addr(2, 7, 1);
      y = make_addr(2, 7, 2);
      store(0, x);
      wait_idle();
      req_hold[0] = 1;
      flush(0, x);
      wait_cycles(4);
      load(1, y);
      wait_event("WRITE_BACK", x);
      req_hold[0] = 0;
      wait_idle();
      expect_int(count_events("PRB", x, 0), 1, "probes of core 0 for the victim");
      expect_int(event_value("PACK", x, 0), ST_M, "prior state in the victim probe ack");
      load(1, x);
      wait_idle();
    endtask

    // Miss on one line from every core with one fabric read
    static task test_secondary_miss();
      addr_t x;
      reset_dut();
      x = make_addr(0, 9, 3);
      for (int c = 0; c < NUM_CORES; c++) load(c, x);
      wait_idle();
      expect_int(count_events("READ_SHARED", x), 1, "fabric reads for one line");
      expect_int(reads_done, NUM_CORES, "reads completed");
    endtask

    // Merge stores into a miss that waits for its fill
    static task test_store_merge_miss();
      addr_t x;
      bmask_t mask;
      reset_dut();
      x = make_addr(1, 11, 4);
      fill_hold[x] = 1;
      partial(0, x, 64'h0000_0000_0000_00ff);
      partial(1, x, 64'h0000_0000_ff00_0000);
      partial(0, x, 64'hff00_0000_0000_0000);
      wait_event("READ_UNIQUE", x);
      wait_cycles(200);
      expect_int(count_since("RSP_ACK", x, -1, 0), 0, "acks of merged stores before the fill");
      fill_hold.delete(x);
      wait_idle();
      expect_int(count_events("READ_UNIQUE", x), 1, "fabric reads");
      expect_int(count_events("RSP_ACK", x), 3, "store acks");
      load(2 % NUM_CORES, x);
      wait_idle();
    endtask

    // Race unique requests on an S line against SNP_INV
    static task r1_case(int variant);
      addr_t x;
      longint start;
      int requester;
      x = make_addr(variant % NUM_BANKS, 20 + variant, 6);
      home_grant_e = 0;
      load(0, x);
      wait_idle();
      home_grant_e = 50;
      snoop_first[x] = 1;
      start = cycle;
      requester = (variant == 0) ? 0 : 1;
      case (variant)
        0: upgrade(0, x);
        1: store(1, x);
        default: partial(1, x, 64'h0f0f);
      endcase
      wait_idle();
      expect_int(count_since("SNP_INV", x, -1, start), 1, "SNP_INV sent");
      expect_int(event_value("SNP_RESP", x), 0, "snoop answer (I without data)");
      expect_true(event_cycle("SNP_RESP", x) < event_cycle("FILL", x, -1, start), "snoop answered before the fill");
      expect_true(count_since("PRB", x, 0, start) >= 1, "an invalidate probe of core 0");
      if (variant == 0) begin
        expect_int(count_since("RSP_DATA", x, 0, start), 1, "data responses to the UPGRADE");
        expect_int(count_since("RSP_ACK", x, 0, start), 0, "acks to the UPGRADE");
      end
      load(NUM_CORES - 1, x);
      wait_idle();
    endtask

    static task test_review_r1_upgrade_snp_inv();
      reset_dut();
      for (int variant = 0; variant < 3; variant++) r1_case(variant);
    endtask

    // Snoop after a fill whose completion waits for a slow victim probe
    static task test_review_r2_snoop_slow_victim();
      addr_t x;
      addr_t y;
      longint start;
      reset_dut();
      one_way(3);
      x = make_addr(3, 5, 1);
      y = make_addr(3, 5, 2);
      store(1, y);
      wait_idle();
      pack_hold[1] = 1;
      start = cycle;
      load(0, x);
      wait_event("READ_SHARED", x, -1, start);
      peer(PEER_READ, x);
      wait_event("FILL", x, -1, start);
      wait_cycles(300);
      expect_int(count_since("COMP_ACK", x, -1, start), 0, "COMP_ACKs before the victim ack");
      pack_hold[1] = 0;
      wait_idle();
      expect_true(event_cycle("COMP_ACK", x, -1, start) > event_cycle("PACK_SENT", y, 1, start),
                  "COMP_ACK after the victim probe ack");
    endtask

    // Snoop while an RD_UNIQUE holds L1 dirty data
    static task test_review_r2_snoop_dirty_collect();
      addr_t x;
      longint start;
      reset_dut();
      x = make_addr(0, 6, 2);
      store(1, x);
      wait_idle();
      pack_hold[1] = 1;
      start = cycle;
      store(0, x);
      wait_event("PACK", x, 1, start);
      peer(PEER_WRITE, x);
      wait_cycles(100);
      expect_int(count_since("SNP_RESP", x, -1, start), 0, "snoop answers before the probe ack");
      pack_hold[1] = 0;
      wait_idle();
      expect_int(event_value("SNP_RESP", x) >> 1, 1, "snoop answer carries data");
    endtask

    // Send more misses to one bank than it has MSHRs, with RSP back-pressure
    static task test_review_r3_parked_slots();
      reset_dut();
      rsp_ready_pct = 30;
      l1_sets = 64;
      l1_ways = 8;
      for (int i = 0; i < 96; i++) load(0, make_addr(0, i % SETS_PER_BANK, 100 + i));
      for (int c = 1; c < NUM_CORES; c++)
        for (int i = 0; i < 24; i++) load(c, make_addr(0, i % SETS_PER_BANK, 300 + 32 * c + i));
      wait_idle();
      expect_int(reads_done, 96 + 24 * (NUM_CORES - 1), "reads completed");
    endtask

    // Reset with misses, writebacks and snoops outstanding, then access at once
    static task test_review_r6_reset_outstanding();
      addr_t first;
      reset_dut();
      log_events = 0;
      set_backpressure(70);
      for (int c = 0; c < NUM_CORES; c++) begin
        make_pool(c, 64, 16, 8);
        ops_left[c] = 100000;
      end
      peer_pool = pool[0];
      peer_pct = 5;
      for (int round = 0; round < 3; round++) begin
        wait_cycles(1500 + rnd(500));
        first = pool[0][0];
        for (int c = 0; c < NUM_CORES; c++) cmd_q[c].delete();
        load(0, first);
        pulse_reset(4 + rnd(8));
        wait_cycles(SETS_PER_BANK + 100);
      end
      drain();
    endtask

    // Hold a hit's response back so a later probe must wait behind it
    static task test_review2_c2_probe_after_hit();
      addr_t x;
      reset_dut();
      evict_mode = 0;
      for (int i = 0; i < 4; i++) begin
        x = make_addr(i % NUM_BANKS, 30 + i, 8);
        load(0, x);
        wait_idle();
        flush(0, x);
        wait_idle();
        rsp_hold[0] = 1;
        load(0, x);
        pause(1, i);
        store(1, x);
        wait_cycles(100 + 20 * i);
        rsp_hold[0] = 0;
        wait_idle();
      end
    endtask

    // Race a WRITE_BACK against a probe or a snoop
    static task wb_race(int variant);
      addr_t x;
      longint start;
      x = make_addr(variant % NUM_BANKS, 40 + variant, 5);
      store(0, x);
      wait_idle();
      start = cycle;
      req_hold[0] = 1;
      flush(0, x);
      wait_cycles(4);
      case (variant)
        0: load(1, x);
        1: peer(PEER_READ, x);
        2: peer(PEER_WRITE, x);
        default: store(1, x);
      endcase
      wait_event("PACK_SENT", x, 0, start);
      wait_cycles(50);
      req_hold[0] = 0;
      wait_idle();
      expect_int(event_value("PACK", x, 0), ST_M, "prior state answered while the WRITE_BACK waits");
      expect_int(count_since("RSP_ACK", x, 0, start), 1, "acks of the WRITE_BACK");
      if (variant == 0) expect_int(event_value("RSP_DATA", x, 1), GRANT_S, "grant to the reader");
      if (variant == 1) expect_int(count_since("SNP_RESP", x, -1, start) > 0 ? 1 : 0, 1, "snoop answered");
      if (variant == 1 || variant == 2) begin
        start = cycle;
        peer(PEER_WRITE, x);
        wait_idle();
      end
      load(NUM_CORES - 1, x);
      wait_idle();
    endtask

    static task test_model_wb_cross_downgrade();
      reset_dut();
      wb_race(0);
    endtask

    static task test_model_wb_cross_snp_shared();
      reset_dut();
      wb_race(1);
    endtask

    static task test_model_wb_cross_snp_inv();
      reset_dut();
      wb_race(2);
    endtask

    // EVICT racing an invalidate probe
    static task test_evict_race_probe();
      addr_t x;
      longint start;
      reset_dut();
      evict_mode = 1;
      home_grant_e = 100;
      x = make_addr(1, 50, 2);
      load(0, x);
      wait_idle();
      start = cycle;
      req_hold[0] = 1;
      flush(0, x);
      wait_cycles(4);
      store(1, x);
      wait_event("PACK_SENT", x, 0, start);
      req_hold[0] = 0;
      wait_idle();
      expect_int(event_value("PACK", x, 0), ST_I, "prior state answered while the EVICT waits");
      expect_int(count_since("RSP_ACK", x, 0, start), 1, "acks of the EVICT");
      load(0, x);
      wait_idle();
    endtask

    // Snoop the eviction of a dirty victim whose WRITE_BACK was sent
    static task test_model_snp_wbb_sent();
      addr_t x;
      addr_t y;
      longint start;
      reset_dut();
      one_way(1);
      x = make_addr(0, 12, 1);
      y = make_addr(0, 12, 2);
      store(0, x);
      flush(0, x);
      wait_idle();
      snoop_first[x] = 1;
      start = cycle;
      load(0, y);
      wait_idle();
      expect_int(count_since("WRITE_BACK", x, -1, start), 1, "WRITE_BACKs of the victim");
      expect_int(event_value("SNP_RESP", x), 2, "snoop answer (I with data)");
      expect_int(event_value("COMP", x), 0, "WRITE_BACK data taken by the home node (dropped as a non-owner)");
      load(1, x);
      wait_idle();
    endtask

    // Snoop during the victim's probe phase, which waits for the probe ack
    static task test_model_snp_victim_probe();
      addr_t x;
      addr_t y;
      longint start;
      reset_dut();
      one_way(3);
      x = make_addr(2, 13, 1);
      y = make_addr(2, 13, 2);
      store(1, x);
      wait_idle();
      pack_hold[1] = 1;
      start = cycle;
      load(0, y);
      wait_event("PACK", x, 1, start);
      peer(PEER_WRITE, x);
      wait_cycles(200);
      expect_int(count_since("SNP_RESP", x, -1, start), 0, "snoop answers before the victim probe ack");
      pack_hold[1] = 0;
      wait_idle();
      expect_true(event_cycle("SNP_RESP", x, -1, start) > event_cycle("PACK_SENT", x, 1, start), "snoop answered after the ack");
      load(1, x);
      wait_idle();
    endtask

    // Request a line while COMP frees its WBB entry, at several offsets
    static task test_review2_c5_park_freed_wbb();
      addr_t x;
      addr_t y;
      reset_dut();
      one_way(1);
      for (int offset = 0; offset < 6; offset++) begin
        x = make_addr(offset % NUM_BANKS, 60 + offset, 1);
        y = make_addr(offset % NUM_BANKS, 60 + offset, 2);
        store(0, x);
        flush(0, x);
        wait_idle();
        comp_hold[x] = 1;
        load(0, y);
        wait_event("WRITE_BACK", x);
        wait_cycles(50);
        comp_hold.delete(x);
        pause(1, offset);
        load(1, x);
        wait_idle();
      end
    endtask

    // Send many partial stores to missing lines with acks held back
    static task test_review2_c6_merged_acks();
      addr_t lines[4];
      reset_dut();
      for (int i = 0; i < 4; i++) lines[i] = make_addr(i % NUM_BANKS, 70 + i, 3);
      rsp_hold[0] = 1;
      for (int i = 0; i < 32; i++) partial(0, lines[i % 4], bmask_t'(1) << (i % 64));
      wait_cycles(2000);
      rsp_hold[0] = 0;
      wait_idle();
      for (int i = 0; i < 4; i++) begin
        expect_int(count_events("RSP_ACK", lines[i], 0), 8, "acks of one line's stores");
        load(1, lines[i]);
      end
      wait_idle();
    endtask

    // Run private pools with evictions on every core
    static task test_rand_private();
      reset_dut();
      log_events = 0;
      set_backpressure(70);
      for (int c = 0; c < NUM_CORES; c++) begin
        make_pool(c, 64, 4, 24, 1000 * (c + 1));
        ops_left[c] = 2000;
      end
      while (ops_left[0] > 0 && cycle < max_cycles) wait_cycles(100);
      drain();
    endtask

    // Measure the unloaded hit latency, at most 14 cycles from request transfer to first beat
    static task test_perf_hit_latency();
      addr_t x;
      longint worst;
      reset_dut();
      set_backpressure(100);
      evict_mode = 0;
      worst = 0;
      for (int i = 0; i < 8; i++) begin
        x = make_addr(i % NUM_BANKS, 3 * i + 1, 2);
        load(i % NUM_CORES, x);
        wait_idle();
        flush(i % NUM_CORES, x);
        wait_idle();
        load(i % NUM_CORES, x);
        wait_idle();
        if (hit_latency_last > worst) worst = hit_latency_last;
      end
      $display("FIGURE perf_hit_latency: %0d cycles from request transfer to first beat, worst of 8 (target at most 14)", worst);
      if (worst > 14) fail($sformatf("unloaded hit latency %0d cycles is above 14", worst));
    endtask

    // Measure random hits from every core as a share of one beat per cycle on every RSP port
    static task perf_random_hits(int mode, output real share);
      longint beats_before;
      longint start;
      int lines;
      reset_dut();
      log_events = 0;
      check_hits = 0;
      set_backpressure(100);
      l1_sets = 64;
      l1_ways = 8;
      issue_pct = 100;
      load_pct = 100;
      partial_pct = 0;
      lines = (SETS_PER_BANK * NUM_BANKS * NUM_WAYS) / (4 * NUM_CORES);
      if (lines > 2048) lines = 2048;
      for (int c = 0; c < NUM_CORES; c++) begin
        pool[c].delete();
        for (int i = 0; i < lines; i++) pool[c].push_back(make_addr(i % NUM_BANKS, (i / NUM_BANKS) % SETS_PER_BANK, 16 * c + i / (NUM_BANKS * SETS_PER_BANK)));
      end

      // Warm the L2 with every line
      evict_mode = 0;
      for (int c = 0; c < NUM_CORES; c++) foreach (pool[c][i]) load(c, pool[c][i]);
      wait_idle(2000000);

      evict_mode = mode;
      for (int c = 0; c < NUM_CORES; c++) ops_left[c] = 1000000;
      wait_cycles(2000);
      beats_before = 0;
      for (int c = 0; c < NUM_CORES; c++) beats_before += rsp_beats[c];
      start = cycle;
      wait_cycles(20000);
      share = 0;
      for (int c = 0; c < NUM_CORES; c++) share += rsp_beats[c];
      share = (share - beats_before) / (real'(cycle - start) * NUM_CORES);
      drain();
    endtask

    static task test_perf_random_hits();
      real share;
      perf_random_hits(0, share);
      $display("FIGURE perf_random_hits: %0.3f of two lines per cycle, L1s dropping clean lines silently (target at least 0.85)", share);
      if (share < 0.85) fail($sformatf("random hits reach %0.3f of the peak, below 0.85", share));
    endtask

    static task test_perf_random_hits_evict();
      real share;
      perf_random_hits(1, share);
      $display("FIGURE perf_random_hits_evict: %0.3f of two lines per cycle, L1s sending EVICT (reported beside perf_random_hits)", share);
    endtask

    // Measure all-miss fill beats per cycle on FDAT_UP against the 64-cycle home node, once the L2 is full
    static task perf_all_miss(bit dirty, output real share, output longint writebacks);
      longint beats_before;
      longint writebacks_before;
      longint start;
      longint capacity;
      reset_dut();
      log_events = 0;
      check_hits = 0;
      set_backpressure(100);
      home_rt = 64;
      l1_sets = 64;
      l1_ways = 8;
      issue_pct = 100;
      evict_mode = 0;
      load_pct = dirty ? 0 : 100;
      partial_pct = 0;
      upgrade_pct = 100;
      for (int c = 0; c < NUM_CORES; c++) begin
        pool[c].delete();
        for (int i = 0; i < 40000; i++) pool[c].push_back(make_addr(rnd(NUM_BANKS), rnd(SETS_PER_BANK), 1000 + 64 * c + rnd(1 << 20)));
        ops_left[c] = 100000000;
      end

      // Fill the L2 first, so that every miss has a victim
      capacity = longint'(SETS_PER_BANK) * NUM_BANKS * NUM_WAYS;
      while (home.model.reads_accepted < capacity + capacity / 4 && cycle < max_cycles / 2) wait_cycles(100);
      beats_before = fill_beats;
      writebacks_before = home.model.writebacks_accepted;
      start = cycle;
      wait_cycles(20000);
      share = real'(fill_beats - beats_before) / real'(cycle - start);
      writebacks = home.model.writebacks_accepted - writebacks_before;
      drain();
    endtask

    static task test_perf_all_miss();
      real share;
      longint writebacks;
      perf_all_miss(0, share, writebacks);
      $display("FIGURE perf_all_miss: fill beats on FDAT_UP in %0.3f of cycles, loads, %0d WRITE_BACKs in the window (target at least 0.80)",
               share, writebacks);
      if (share < 0.80) fail($sformatf("all-miss fill occupancy %0.3f is below 0.80", share));
    endtask

    static task test_perf_all_miss_dirty();
      real share;
      longint writebacks;
      perf_all_miss(1, share, writebacks);
      $display("FIGURE perf_all_miss_dirty: fill beats on FDAT_UP in %0.3f of cycles, stores, %0d WRITE_BACKs in the window (reported beside perf_all_miss)",
               share, writebacks);
    endtask

    // Recover a double-bit error in a clean line, found by a hit, by a refetch
    static task clean_dbe_hit(int variant);
      addr_t x;
      longint start;
      x = make_addr(1, 33 + variant, 4);
      evict_mode = 0;
      home_grant_e = 100;
      load(0, x);
      wait_idle();
      flush(0, x);
      if (variant == 1) load(1, x);
      wait_idle();
      flip_data_word(x, 2, 5, 17);
      start = cycle;
      if (variant == 2) store(0, x);
      else load(0, x);
      wait_idle();
      expect_int(count_since(variant == 2 ? "READ_UNIQUE" : "READ_SHARED", x, -1, start), 1, "refetches of the line");
      load(NUM_CORES - 1, x);
      wait_idle();
    endtask

    static task test_review_r4_clean_dbe_hit();
      reset_dut();
      clean_dbe_hit(0);
    endtask

    static task test_review_r4_clean_dbe_hit_probe();
      reset_dut();
      clean_dbe_hit(1);
    endtask

    // Refetch for an UPGRADE whose hit probes another S holder, then grant with data
    static task test_review_r4_clean_dbe_upgrade();
      addr_t x;
      longint start;
      reset_dut();
      x = make_addr(3, 35, 4);
      evict_mode = 0;
      home_grant_e = 100;
      load(0, x);
      wait_idle();
      load(1, x);
      wait_idle();
      flip_data_word(x, 4, 2, 50);
      start = cycle;
      upgrade(0, x);
      wait_idle();
      expect_int(count_since("READ_UNIQUE", x, -1, start), 1, "refetches of the line");
      expect_int(count_since("RSP_DATA", x, 0, start), 1, "data responses to the UPGRADE");
      expect_int(count_since("RSP_ACK", x, 0, start), 0, "acks to the UPGRADE");
      load(NUM_CORES - 1, x);
      wait_idle();
    endtask

    // Withhold a WRITE_PARTIAL that finds a double-bit error in a clean line, refetch, apply once
    static task partial_clean_dbe(bit listed);
      addr_t x;
      longint start;
      x = make_addr(2, 37, 4);
      evict_mode = listed ? 0 : 1;
      load(0, x);
      wait_idle();
      flush(0, x);
      wait_idle();
      flip_data_word(x, 6, 0, 40);
      start = cycle;
      partial(1, x, 64'h000f_0000_0000_0000);
      wait_idle();
      expect_int(count_since("READ_UNIQUE", x, -1, start), 1, "refetches of the line");
      peer(PEER_READ, x);
      wait_idle();
      load(2 % NUM_CORES, x);
      wait_idle();
    endtask

    static task test_review2_c4_partial_clean_dbe();
      reset_dut();
      partial_clean_dbe(0);
    endtask

    static task test_review2_c4_partial_clean_dbe_probe();
      reset_dut();
      partial_clean_dbe(1);
    endtask

    // Poison a dirty line's word for every later reader and the write back
    static task test_err_dbe_dirty_poison();
      addr_t x;
      addr_t y;
      reset_dut();
      one_way(1);
      x = make_addr(3, 41, 1);
      y = make_addr(3, 41, 2);
      store(0, x);
      flush(0, x);
      wait_idle();
      flip_data_word(x, 5, 3, 60);
      ref_model.poison_words(x, 8'b0010_0000, cycle);
      load(1, x);
      wait_idle();
      flush(1, x);
      load(0, y);
      wait_idle();
      expect_int(count_events("WRITE_BACK", x), 1, "WRITE_BACKs of the poisoned line");
      load(1, x);
      wait_idle();
    endtask

    // Run random traffic with single-bit errors in the data array, every read exact
    static task test_err_sbe_random();
      bit used[string];
      string key;
      int bank;
      int entry;
      int word;
      reset_dut();
      log_events = 0;
      set_backpressure(80);
      for (int c = 0; c < NUM_CORES; c++) begin
        make_pool(c, 48, 8, 6);
        ops_left[c] = 4000;
      end
      while (ops_left[0] > 0 && cycle < max_cycles) begin
        wait_cycles(10 + rnd(40));
        bank = rnd(NUM_BANKS);
        entry = rnd(SETS_PER_BANK << WAY_W);
        word = rnd(LINE_WORDS);
        key = $sformatf("%0d.%0d.%0d", bank, entry, word);
        if (!used.exists(key)) begin
          used[key] = 1;
          flip(ARR_DATA, bank, entry, word * DATA_WORD_CODE_W + rnd(DATA_WORD_CODE_W));
        end
      end
      drain();
      $display("FIGURE err_sbe_random: %0d single-bit errors injected", flips_done);
    endtask

    // Read the error log entry of a clean-line double-bit error
    static task test_errlog_clean_dbe();
      logic [31:0] status;
      logic [31:0] entry;
      logic [31:0] entry_set;
      reset_dut();
      clean_dbe_hit(0);
      reg_read(REG_ERRLOG_STATUS, status);
      expect_true(status[3:0] >= 1, "an error log entry after a clean-line double-bit error");
      reg_read(REG_ERRLOG_DATA0, entry);
      reg_read(REG_ERRLOG_DATA1, entry_set);
      expect_int(entry[2:0], ERR_UE_RECOVERED, "error log class");
      expect_int(entry[6:4], ARR_DATA, "error log array");
      expect_int(entry[9:8], 1, "error log bank");
      expect_int(entry[18:16], 2, "error log word");
      expect_int(entry_set[8:0], 33, "error log set");
      reg_read(REG_IRQ_STATUS, status);
      expect_true(status[IRQ_UE_RECOVERED], "IRQ_STATUS.UE_RECOVERED set");
    endtask

    // Cross a clean with SNP_SHARED before its WRITE_CLEAN is sent
    static task test_model_clean_snp_unsent();
      addr_t x;
      longint start;
      reset_dut();
      x = make_addr(0, 45, 3);
      store(0, x);
      wait_idle();
      start = cycle;
      freq_ready_pct = 0;
      maint_line(MAINT_CLEAN_ADDR, x, 0);
      wait_event("PRB", x, 0, start);
      peer(PEER_READ, x);
      wait_event("SNP_RESP", x, -1, start);
      freq_ready_pct = 80;
      maint_wait();
      wait_idle();
      expect_int(count_since("PRB", x, 0, start), 1, "probes of core 0");
      expect_int(event_value("SNP_RESP", x), 3, "snoop answer (S with data)");
      load(1, x);
      wait_idle();
    endtask

    // Cross a clean with SNP_INV after its WRITE_CLEAN is sent
    static task test_model_clean_snp_sent();
      addr_t x;
      longint start;
      reset_dut();
      x = make_addr(1, 46, 3);
      store(0, x);
      wait_idle();
      start = cycle;
      snoop_first[x] = 1;
      maint_line(MAINT_CLEAN_ADDR, x);
      wait_idle();
      expect_int(count_since("WRITE_CLEAN", x, -1, start), 1, "WRITE_CLEANs");
      expect_int(event_value("SNP_RESP", x), 2, "snoop answer (I with data)");
      expect_int(event_value("COMP", x), 0, "WRITE_CLEAN data taken by the home node (dropped as a non-owner)");
      load(1, x);
      wait_idle();
    endtask

    // Store to a line whose clean waits for its COMP
    static task test_model_clean_store();
      addr_t x;
      longint start;
      reset_dut();
      x = make_addr(2, 47, 3);
      store(0, x);
      wait_idle();
      start = cycle;
      comp_hold[x] = 1;
      maint_line(MAINT_CLEAN_ADDR, x, 0);
      wait_event("WRITE_CLEAN", x, -1, start);
      partial(1, x, 64'hff);
      wait_cycles(300);
      expect_int(count_since("RSP_ACK", x, 1, start), 0, "acks of the store before the COMP");
      comp_hold.delete(x);
      maint_wait();
      wait_idle();
      expect_int(count_since("RSP_ACK", x, 1, start), 1, "acks of the store");
      load(2 % NUM_CORES, x);
      wait_idle();
    endtask

    // Give the partitions of some cores the same ways
    static task share_ways(int cores, int mask);
      reg_write(REG_CTRL, 1 << CTRL_PART_EN);
      for (int c = 0; c < NUM_CORES; c++)
        if (cores[c]) reg_write(REG_PART_OVERRIDE_BASE + 4 * c, (1 << OVERRIDE_EN_BIT) | mask);
    endtask

    // Keep a completion response ahead of a later probe of its line
    static task test_model_px1_completion_probe();
      addr_t x;
      reset_dut();
      for (int offset = 0; offset < 10; offset++) begin
        x = make_addr(offset % NUM_BANKS, 80 + offset, 5);
        fill_hold[x] = 1;
        load(1, x);
        wait_event("READ_SHARED", x);
        fill_hold.delete(x);
        wait_cycles(home_rt - 4 + offset);
        partial(0, x, 64'hff00);
        wait_idle();
        load(1, x);
        wait_idle();
      end
    endtask

    // Keep a line under a snoop's probe phase out of victim choice
    static task test_model_px2_snoop_victim();
      addr_t x;
      addr_t y;
      addr_t z;
      longint start;
      reset_dut();
      share_ways(3, 3);
      x = make_addr(1, 90, 1);
      z = make_addr(1, 90, 2);
      y = make_addr(1, 90, 3);
      load(1, x);
      wait_idle();
      fill_hold[z] = 1;
      load(0, z);
      wait_event("READ_SHARED", z);
      start = cycle;
      pack_hold[1] = 1;
      peer(PEER_WRITE, x);
      wait_event("PRB", x, 1, start);
      load(1, y);
      wait_cycles(150);
      pack_hold[1] = 0;
      wait_cycles(50);
      fill_hold.delete(z);
      wait_idle();
      expect_int(event_value("SNP_RESP", x) >> 1, 0, "snoop answer carries data for a clean line");
      load(0, x);
      wait_idle();
    endtask

    // Meet an UPGRADE with the recovery of a clean-line double-bit error
    static task test_model_px3_upgrade_recovery();
      addr_t x;
      reset_dut();
      home_grant_e = 0;
      for (int offset = 0; offset < 6; offset++) begin
        x = make_addr(offset % NUM_BANKS, 100 + offset, 7);
        load(1, x);
        wait_idle();
        flip_data_word(x, 1, 9, 30);
        load(0, x);
        pause(1, offset);
        upgrade(1, x);
        wait_idle();
        load(2 % NUM_CORES, x);
        wait_idle();
      end
    endtask

    // Cross a WRITE_BACK with an RD_UNIQUE of another core
    static task test_model_wb_cross_rd_unique();
      reset_dut();
      wb_race(3);
    endtask

    // Disable the only way of a partition's override under traffic
    static task test_review_r7_disable_override_way();
      logic [31:0] status;
      logic [31:0] mask;
      reset_dut();
      log_events = 0;
      set_backpressure(80);
      reg_write(REG_CTRL, 1 << CTRL_PART_EN);
      reg_write(REG_PART_OVERRIDE_BASE, (1 << OVERRIDE_EN_BIT) | 1);
      for (int c = 0; c < NUM_CORES; c++) begin
        make_pool(c, 64, 16, 8);
        ops_left[c] = 1500;
      end
      wait_cycles(1500);
      reg_write(REG_WAY_ENABLE_BASE + 4 * (NUM_BANKS > 2 ? 2 : 0), ((1 << NUM_WAYS) - 1) & ~1);
      wait_cycles(100);
      reg_read(REG_PART_STATUS, status);
      expect_true(status[0], "PART_STATUS.FALLBACK[0] set once the override leaves no enabled way");
      reg_read(REG_EFF_MASK_BASE + 4 * (8 * (NUM_BANKS > 2 ? 2 : 0)), mask);
      expect_true(mask != 0 && !mask[0], "the computed mask of partition 0 in the bank, without way 0");
      check_masks();
      while (ops_left[0] > 0 && cycle < max_cycles) wait_cycles(100);
      drain();
    endtask

    // Disable ways in every bank under traffic, leaving fewer ways than partitions
    static task test_review_r7_disable_8c8w();
      reset_dut();
      log_events = 0;
      set_backpressure(80);
      for (int c = 0; c < NUM_CORES; c++) begin
        make_pool(c, 64, 16, 8);
        ops_left[c] = 1000;
      end
      wait_cycles(1000);
      // A WAY_ENABLE write during a sweep is ignored, so wait for each bank's sweep to end
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic [31:0] status;
        reg_write(REG_WAY_ENABLE_BASE + 4 * b, (1 << (NUM_WAYS / 2 - 1)) - 1);
        status = 1 << STATUS_MAINT_BUSY;
        for (int polls = 0; status[STATUS_MAINT_BUSY] && polls < 20000; polls++) reg_read(REG_STATUS, status);
        if (status[STATUS_MAINT_BUSY]) fail($sformatf("way-disable sweep of bank %0d still running", b));
        reg_expect(REG_WAY_ENABLE_BASE + 4 * b, (1 << (NUM_WAYS / 2 - 1)) - 1);
      end
      wait_cycles(100);
      check_masks();
      while (ops_left[0] > 0 && cycle < max_cycles) wait_cycles(100);
      drain();
      check_masks();
    endtask

    // Run a test of this group, or return 0 when the name is not one of them
    static task run(string name, output bit found);
      found = 1;
      case (name)
        "smoke_read_miss": test_smoke_read_miss();
        "smoke_hit": test_smoke_hit();
        "smoke_write_back": test_smoke_write_back();
        "smoke_regs": test_smoke_regs();
        "regs_reset": test_regs_reset();
        "rand_shared": test_rand_shared();
        "rand_shared_stash": begin
          stash_variant = 1;
          test_rand_shared();
        end
        "rand_private": test_rand_private();
        "review_r4_clean_dbe_hit": test_review_r4_clean_dbe_hit();
        "review_r4_clean_dbe_hit_probe": test_review_r4_clean_dbe_hit_probe();
        "review_r4_clean_dbe_upgrade": test_review_r4_clean_dbe_upgrade();
        "review2_c4_partial_clean_dbe": test_review2_c4_partial_clean_dbe();
        "review2_c4_partial_clean_dbe_probe": test_review2_c4_partial_clean_dbe_probe();
        "err_dbe_dirty_poison": test_err_dbe_dirty_poison();
        "err_sbe_random": test_err_sbe_random();
        "errlog_clean_dbe": test_errlog_clean_dbe();
        "review_r7_disable_override_way": test_review_r7_disable_override_way();
        "review_r7_disable_8c8w": test_review_r7_disable_8c8w();
        "perf_hit_latency": test_perf_hit_latency();
        "perf_random_hits": test_perf_random_hits();
        "perf_random_hits_evict": test_perf_random_hits_evict();
        "perf_all_miss": test_perf_all_miss();
        "perf_all_miss_dirty": test_perf_all_miss_dirty();
        "evict_victims": test_evict_victims();
        "secondary_miss": test_secondary_miss();
        "store_merge_miss": test_store_merge_miss();
        "evict_race_probe": test_evict_race_probe();
        "review_r1_upgrade_snp_inv": test_review_r1_upgrade_snp_inv();
        "review_r2_snoop_slow_victim": test_review_r2_snoop_slow_victim();
        "review_r2_snoop_dirty_collect": test_review_r2_snoop_dirty_collect();
        "review_r3_parked_slots": test_review_r3_parked_slots();
        "review_r6_reset_outstanding": test_review_r6_reset_outstanding();
        "review2_c2_probe_after_hit": test_review2_c2_probe_after_hit();
        "review2_c5_park_freed_wbb": test_review2_c5_park_freed_wbb();
        "review2_c6_merged_acks": test_review2_c6_merged_acks();
        "model_wb_cross_downgrade": test_model_wb_cross_downgrade();
        "model_wb_cross_snp_shared": test_model_wb_cross_snp_shared();
        "model_wb_cross_snp_inv": test_model_wb_cross_snp_inv();
        "model_wb_cross_back_inval": test_model_wb_cross_back_inval();
        "model_snp_wbb_sent": test_model_snp_wbb_sent();
        "model_snp_victim_probe": test_model_snp_victim_probe();
        "model_clean_snp_unsent": test_model_clean_snp_unsent();
        "model_px1_completion_probe": test_model_px1_completion_probe();
        "model_px2_snoop_victim": test_model_px2_snoop_victim();
        "model_px3_upgrade_recovery": test_model_px3_upgrade_recovery();
        "model_wb_cross_rd_unique": test_model_wb_cross_rd_unique();
        "model_clean_snp_sent": test_model_clean_snp_sent();
        "model_clean_store": test_model_clean_store();
        default: found = 0;
      endcase
    endtask
  endclass

  // Find the test in this group
  task automatic run_test_base(string name, output bit found);
    lt_tests_base::run(name, found);
  endtask
