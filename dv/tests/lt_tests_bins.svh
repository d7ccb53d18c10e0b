// Top-level tests: timed cases for the plan's cover points

  // Tests are static methods, so that Verilator builds each as a function of its own instead of
  // inlining every test into the one process that calls run_test
  class lt_tests_bins extends lt_tb_steps;
    // Count the events of a line since a cycle that carry one value
    static function int count_value(string kind, addr_t a, int core, longint after, int value);
      int count;
      count = 0;
      foreach (events[i])
        if (events[i].kind == kind && events[i].addr == a && (core < 0 || events[i].core == core)
            && events[i].cycle >= after && events[i].value == value)
          count++;
      return count;
    endfunction

    // Check that a line is read back from the L2 or memory with its last value
    static task read_back(addr_t lines[$], int core);
      foreach (lines[i]) load(core, lines[i]);
      wait_idle();
    endtask

    // Run one maintenance command on a set and way and return WRITEBACKS
    static task setway_command(int op, addr_t a, int way, output int writebacks, input string what);
      lt_tests_maint::mnt_set_setway(bank_of(a), set_of(a), way);
      lt_tests_maint::mnt_start(op);
      lt_tests_maint::mnt_wait_done(writebacks, what);
    endtask

    // Clean and clean-invalidate S lines with S holders, an empty way and an M line without holders
    static task test_maint_shared_holders();
      addr_t x;
      addr_t y;
      addr_t z;
      int wb;
      int way;
      longint start;
      reset_dut();
      home_grant_e = 0;
      evict_mode = 1;

      // Clean-invalidate by address of an S line held S by two cores
      x = make_addr(1 % NUM_BANKS, 21, 4);
      load(0, x);
      wait_idle();
      load(1, x);
      wait_idle();
      expect_int(ref_model.l1_of(x, 1), ST_S, "core 1 state on the S line");
      $display("[%0d] clean-invalidate by address of an S line held by cores 0 and 1", cycle);
      start = cycle;
      lt_tests_maint::mnt_set_addr(x);
      lt_tests_maint::mnt_start(MAINT_CLEAN_INV_ADDR);
      lt_tests_maint::mnt_wait_done(wb, "clean-invalidate of an S line");
      wait_idle();
      expect_int(wb, 0, "MAINT_STATUS.WRITEBACKS of an S line");
      expect_int(count_value("PRB", x, 0, start, PRB_INVALIDATE), 1, "invalidate probes of core 0");
      expect_int(count_value("PRB", x, 1, start, PRB_INVALIDATE), 1, "invalidate probes of core 1");
      expect_int(count_since("WRITE_BACK", x, -1, start) + count_since("WRITE_CLEAN", x, -1, start), 0,
                 "fabric writes of an S line");
      lt_tests_maint::mnt_check_removed(x, "clean-invalidate of an S line");
      load(2 % NUM_CORES, x);
      wait_idle();
      expect_int(count_since("READ_SHARED", x, -1, start), 1, "fabric reads after the clean-invalidate");

      // Place the next lines in the last way through a one-way override of partition 0
      way = NUM_WAYS - 1;
      reg_write(REG_CTRL, 1 << CTRL_PART_EN);
      reg_write(REG_PART_OVERRIDE_BASE, (1 << OVERRIDE_EN_BIT) | (1 << way));
      wait_cycles(100);
      y = make_addr(2 % NUM_BANKS, 23, 5);
      load(0, y);
      wait_idle();
      load(1, y);
      load(2 % NUM_CORES, y);
      wait_idle();
      expect_way(y, way);

      // Clean by set and way of an empty way, then of the S line
      $display("[%0d] clean by set and way of an empty way and of an S line with S holders", cycle);
      start = cycle;
      setway_command(MAINT_CLEAN_SETWAY, y, way - 1, wb, "clean of an empty way");
      expect_int(wb, 0, "MAINT_STATUS.WRITEBACKS of an empty way");
      setway_command(MAINT_CLEAN_SETWAY, y, way, wb, "clean of an S way");
      wait_idle();
      expect_int(wb, 0, "MAINT_STATUS.WRITEBACKS of an S way");
      expect_int(count_since("PRB", y, -1, start), 0, "probes of S holders by a clean");
      expect_int(count_since("WRITE_CLEAN", y, -1, start), 0, "WRITE_CLEANs of an S line");
      for (int c = 0; c < 3 && c < NUM_CORES; c++)
        expect_int(ref_model.l1_of(y, c), ST_S, $sformatf("core %0d state after the clean", c));

      // Clean-invalidate by set and way of the S line
      $display("[%0d] clean-invalidate by set and way of an S line with S holders", cycle);
      start = cycle;
      setway_command(MAINT_CLEAN_INV_SETWAY, y, way, wb, "clean-invalidate of an S way");
      wait_idle();
      expect_int(wb, 0, "MAINT_STATUS.WRITEBACKS of the S way");
      for (int c = 0; c < 3 && c < NUM_CORES; c++)
        expect_int(count_value("PRB", y, c, start, PRB_INVALIDATE), 1, $sformatf("invalidate probes of core %0d", c));
      lt_tests_maint::mnt_check_removed(y, "clean-invalidate by set and way of an S line");

      // Clean-invalidate by set and way of an M line that no L1 holds
      z = make_addr(2 % NUM_BANKS, 23, 6);
      store(0, z);
      wait_idle();
      flush(0, z);
      wait_idle();
      expect_way(z, way);
      $display("[%0d] clean-invalidate by set and way of an M line", cycle);
      start = cycle;
      setway_command(MAINT_CLEAN_INV_SETWAY, z, way, wb, "clean-invalidate of an M way");
      wait_idle();
      expect_int(wb, 1, "MAINT_STATUS.WRITEBACKS of the M way");
      expect_int(count_since("WRITE_BACK", z, -1, start), 1, "WRITE_BACKs of the M line");
      expect_true(!lt_tests_maint::mnt_dirty(z), "memory holds the M line's store");
      lt_tests_maint::mnt_check_removed(z, "clean-invalidate by set and way of an M line");
      reg_write(REG_PART_OVERRIDE_BASE, 0);
      reg_write(REG_CTRL, 0);
      read_back('{x, y, z}, 3 % NUM_CORES);
    endtask

    // Check from the tag array that a line sits in the way its partition's override names
    static task expect_way(addr_t a, int way);
      int found;
      line_way(a, found);
      expect_int(found, way, $sformatf("way of line %h", a));
    endtask

    // Snoop a line in each phase of a clean and of a victim's WBB entry, once per snoop type
    static task test_snoop_wbb_phases();
      addr_t x;
      addr_t y;
      longint start;
      int peer_kind;
      int with_data;
      reset_dut();
      home_grant_e = 100;
      for (int kind = 0; kind < 2; kind++) begin
        peer_kind = (kind == 0) ? PEER_READ : PEER_WRITE;
        with_data = (kind == 0) ? 3 : 2;

        // Snoop a clean of an E line while its downgrade probe is unanswered
        x = make_addr(kind % NUM_BANKS, 30 + kind, 3);
        store(0, x);
        wait_idle();
        $display("[%0d] %s during the probe of a clean", cycle, kind == 0 ? "SNP_SHARED" : "SNP_INV");
        start = cycle;
        pack_hold[0] = 1;
        maint_line(MAINT_CLEAN_ADDR, x, 0);
        wait_event("PRB", x, 0, start);
        peer(peer_kind_t'(peer_kind), x);
        wait_cycles(120);
        expect_int(count_since("SNP_RESP", x, -1, start), 0, "snoop answers before the clean's probe ack");
        pack_hold[0] = 0;
        maint_wait();
        wait_idle();
        expect_int(count_since(kind == 0 ? "SNP_SHARED" : "SNP_INV", x, -1, start), 1, "snoops of the cleaned line");
        expect_int(event_value("SNP_RESP", x), with_data, "snoop answer after the clean's probe");
        load(1, x);
        wait_idle();

        // Snoop a clean of an M line whose WRITE_CLEAN waits for FREQ
        x = make_addr((kind + 1) % NUM_BANKS, 32 + kind, 3);
        store(0, x);
        wait_idle();
        $display("[%0d] %s while a WRITE_CLEAN waits for FREQ", cycle, kind == 0 ? "SNP_SHARED" : "SNP_INV");
        start = cycle;
        freq_ready_pct = 0;

        // Queue reads of other lines of the bank ahead of it on FREQ, so the WRITE_CLEAN stays in its WBB entry
        for (int i = 0; i < 6; i++) load(2 % NUM_CORES, make_addr(bank_of(x), 36 + i, 5 + kind));
        wait_cycles(40);
        maint_line(MAINT_CLEAN_ADDR, x, 0);
        wait_event("PACK_SENT", x, 0, start);
        wait_cycles(30);
        peer(peer_kind_t'(peer_kind), x);
        wait_event("SNP_RESP", x, -1, start);
        freq_ready_pct = 80;
        maint_wait();
        wait_idle();
        expect_int(event_value("SNP_RESP", x), with_data, "snoop answer while the WRITE_CLEAN waits");
        load(1, x);
        wait_idle();

        // Snoop a clean of an M line after its WRITE_CLEAN has reached the home node
        x = make_addr((kind + 2) % NUM_BANKS, 34 + kind, 3);
        store(0, x);
        wait_idle();
        $display("[%0d] %s after a WRITE_CLEAN is sent", cycle, kind == 0 ? "SNP_SHARED" : "SNP_INV");
        start = cycle;
        snoop_first[x] = (kind == 0) ? 2 : 1;
        maint_line(MAINT_CLEAN_ADDR, x);
        wait_idle();
        expect_int(count_since("WRITE_CLEAN", x, -1, start), 1, "WRITE_CLEANs of the line");
        expect_int(event_value("SNP_RESP", x), with_data, "snoop answer after the WRITE_CLEAN");
        expect_int(event_value("COMP", x), 0, "WRITE_CLEAN data taken by the home node (dropped as a non-owner)");
        load(1, x);
        wait_idle();
      end

      // Snoop a victim while its invalidate probe is unanswered, in a one-way partition
      one_way(3);
      for (int kind = 0; kind < 2; kind++) begin
        x = make_addr(3 % NUM_BANKS, 40 + kind, 1);
        y = make_addr(3 % NUM_BANKS, 40 + kind, 2);
        store(1, x);
        wait_idle();
        $display("[%0d] %s during a victim's probe", cycle, kind == 0 ? "SNP_SHARED" : "SNP_INV");
        start = cycle;
        pack_hold[1] = 1;
        load(0, y);
        wait_event("PRB", x, 1, start);
        peer(kind == 0 ? PEER_READ : PEER_WRITE, x);
        wait_cycles(150);
        expect_int(count_since("SNP_RESP", x, -1, start), 0, "snoop answers before the victim's probe ack");
        pack_hold[1] = 0;
        wait_idle();
        expect_int(count_since(kind == 0 ? "SNP_SHARED" : "SNP_INV", x, -1, start), 1, "snoops of the victim");
        expect_int(event_value("SNP_RESP", x), 2, "snoop answer of the victim (I with data)");
        expect_true(event_cycle("SNP_RESP", x, -1, start) > event_cycle("PACK_SENT", x, 1, start),
                    "snoop answered after the victim's probe ack");
        load(2 % NUM_CORES, x);
        wait_idle();
      end
    endtask

    // Cross a SNP_SHARED with this L2's read of a line that the home node still lists it as owning
    static task test_snoop_shared_read_cross();
      addr_t x;
      longint start;
      int wb;
      reset_dut();
      home_grant_e = 100;
      evict_mode = 1;
      x = make_addr(2 % NUM_BANKS, 27, 6);
      load(0, x);
      wait_idle();
      expect_int(ref_model.home_of(x), 2, "home node view of the line (E)");
      flush(0, x);
      wait_idle();

      // Drop the clean line silently, so the home node still lists this L2 as its owner
      start = cycle;
      lt_tests_maint::mnt_set_addr(x);
      lt_tests_maint::mnt_start(MAINT_CLEAN_INV_ADDR);
      lt_tests_maint::mnt_wait_done(wb, "clean-invalidate of a clean line");
      expect_int(wb, 0, "MAINT_STATUS.WRITEBACKS of a clean line");
      expect_int(count_since("WRITE_BACK", x, -1, start), 0, "WRITE_BACKs of a clean line");
      expect_int(ref_model.home_of(x), 2, "home node view after the silent drop");

      // The home node serves a peer read first, so its SNP_SHARED meets the read in flight
      $display("[%0d] SNP_SHARED against the L2's own READ_SHARED of the line", cycle);
      start = cycle;
      snoop_first[x] = 2;
      load(1, x);
      wait_idle();
      expect_int(count_since("SNP_SHARED", x, -1, start), 1, "SNP_SHAREDs of the line");
      expect_int(event_value("SNP_RESP", x), 0, "snoop answer (I without data)");
      expect_int(count_since("READ_SHARED", x, -1, start), 1, "fabric reads of the line");
      expect_int(count_since("RSP_DATA", x, 1, start), 1, "responses to core 1");
      load(3 % NUM_CORES, x);
      wait_idle();
    endtask

    // Let a WRITE_BACK reach an E or S line that other cores read while it was held in the L1
    static task test_wb_held_other_readers();
      addr_t x;
      longint start;
      int wb;
      int readers;
      reset_dut();
      home_grant_e = 100;
      for (int variant = 0; variant < 3; variant++) begin
        readers = (variant == 0) ? 1 : 2;
        x = make_addr(variant % NUM_BANKS, 50 + variant, 7);
        store(0, x);
        wait_idle();
        start = cycle;
        req_hold[0] = 1;
        flush(0, x);
        wait_cycles(10);
        expect_int(ref_model.l1_of(x, 0), ST_I, "core 0 state with its WRITE_BACK held");

        // Take the data from core 0 through a read probe or a snoop
        if (variant < 2) begin
          $display("[%0d] WRITE_BACK held while %0d cores read, then a clean makes the line E", cycle, readers);
          for (int r = 1; r <= readers; r++) load(r, x);
          for (int r = 1; r <= readers; r++) wait_event("RSP_DATA", x, r, start);
          lt_tests_maint::mnt_set_addr(x);
          lt_tests_maint::mnt_start(MAINT_CLEAN_ADDR);
          lt_tests_maint::mnt_wait_done(wb, "clean of the line read from the WRITE_BACK's data");
          expect_int(wb, 1, "MAINT_STATUS.WRITEBACKS of the clean");
        end else begin
          $display("[%0d] WRITE_BACK held while a SNP_SHARED and two reads make the line S", cycle);
          peer(PEER_READ, x);
          wait_event("SNP_RESP", x, -1, start);
          expect_int(event_value("SNP_RESP", x), 3, "snoop answer (S with data)");
          for (int r = 1; r <= readers; r++) load(r, x);
          for (int r = 1; r <= readers; r++) wait_event("RSP_DATA", x, r, start);
        end
        expect_int(count_value("PACK", x, 0, start, ST_M), 1, "M acks of core 0 from its WRITE_BACK's data");

        // Release the WRITE_BACK, whose data is dropped
        req_hold[0] = 0;
        wait_idle();
        expect_int(count_value("RSP_ACK", x, 0, start, OP_WRITE_BACK), 1, "acks of the WRITE_BACK");
        expect_int(count_since("WRITE_BACK", x, -1, start), 0, "fabric WRITE_BACKs of the line");
        load(3 % NUM_CORES, x);
        wait_idle();
      end
    endtask

    // Let the scrubber find single-bit errors in the tag and directory entries of M lines and in a PLRU word, and a
    // double-bit error in the directory entry of an M line
    static task test_err_scrub_first();
      addr_t lines[4];
      int ways[4];
      int sets[4];
      reset_dut();
      home_grant_e = 100;
      for (int i = 0; i < 4; i++) begin
        sets[i] = 8 + i;
        lines[i] = make_addr(i % NUM_BANKS, sets[i], 3);
        lt_tests_err::dirty_line(lines[i], i % NUM_CORES);
        must_find_way(lines[i], ways[i]);
      end
      flip_code(ARR_TAG, bank_of(lines[0]), sets[0], ways[0], 0, TAG_TAG_LSB + 1);
      flip_code(ARR_DIR, bank_of(lines[1]), sets[1], ways[1], 0, DIR_PRES_LSB + 1);
      flip_code(ARR_PLRU, bank_of(lines[2]), sets[2], 0, 0, 1);
      flip_code_pair(ARR_DIR, bank_of(lines[3]), sets[3], ways[3], 0, DIR_PRES_LSB, DIR_PRES_LSB + 2);
      $display("[%0d] scrubber on, errors in sets %0d to %0d", cycle, sets[0], sets[3]);
      reg_write(REG_SCRUB_CTRL, (1 << SCRUB_EN_BIT) | (4 << SCRUB_INTERVAL_LSB));
      errlog_collect(4, SETS_PER_BANK * 8 + 2000);
      reg_write(REG_SCRUB_CTRL, 4 << SCRUB_INTERVAL_LSB);
      wait_idle();
      errlog_poll();
      expect_log(ERR_CORRECTABLE, ARR_TAG, bank_of(lines[0]), sets[0], ways[0], 0);
      expect_log(ERR_CORRECTABLE, ARR_DIR, bank_of(lines[1]), sets[1], ways[1], 0);
      expect_log(ERR_CORRECTABLE, ARR_PLRU, bank_of(lines[2]), sets[2], 0, 0);
      expect_log(ERR_UE_RECOVERED, ARR_DIR, bank_of(lines[3]), sets[3], ways[3], 0);
      expect_log_empty();

      // Every line still reads its last store, the one with the rebuilt entry through a probe of every core
      read_back('{lines[0], lines[1], lines[2], lines[3]}, 1);
      peer(PEER_READ_INV, lines[3]);
      wait_idle();
      read_back('{lines[3]}, 2 % NUM_CORES);
    endtask

    // Put a single-bit error in a clean line that leaves as a victim or through a clean while an L1 holds it in E.
    // Whether the block reads the L2 copy of such a line is left open by the specification, so the test accepts
    // one correctable entry for the word or none.
    static task test_err_clean_victim_sbe();
      addr_t x;
      addr_t y;
      int way;
      int entries;
      log_entry_t e;
      reset_dut();
      home_grant_e = 100;
      evict_mode = 1;
      for (int variant = 0; variant < 3; variant++) begin
        x = make_addr(variant % NUM_BANKS, 44 + variant, 1);
        y = make_addr(variant % NUM_BANKS, 44 + variant, 2);
        if (variant == 0) one_way(3);
        load(1, x);
        wait_idle();
        expect_int(ref_model.l1_of(x, 1), ST_E, "core 1 state of the clean line");
        must_find_way(x, way);
        flip_code(ARR_DATA, bank_of(x), set_of(x), way, 3, 9);
        $display("[%0d] clean line with a data single-bit error leaves, variant %0d", cycle, variant);
        case (variant)
          0: load(0, y);
          1: maint_line(MAINT_CLEAN_INV_ADDR, x);
          default: maint_line(MAINT_CLEAN_ADDR, x);
        endcase
        wait_idle();
        if (variant == 0) begin
          reg_write(REG_PART_OVERRIDE_BASE, 0);
          reg_write(REG_PART_OVERRIDE_BASE + 4, 0);
          reg_write(REG_CTRL, 0);
        end
        wait_cycles(100);
        errlog_poll();
        entries = 0;
        while (take_log(ERR_CORRECTABLE, ARR_DATA, bank_of(x), set_of(x), way, 3, e)) entries++;
        if (entries > 1) fail($sformatf("%0d correctable entries for one single-bit error", entries));
        note($sformatf("variant %0d: %0d correctable entries", variant, entries));
        expect_log_empty();
        read_back('{x}, 2 % NUM_CORES);
        errlog_poll();
        while (take_log(ERR_CORRECTABLE, ARR_DATA, bank_of(x), set_of(x), way, 3, e)) entries++;
        if (entries > 1) fail($sformatf("%0d correctable entries for one single-bit error", entries));
        if (variant == 2) expect_int(entries, 1, "correctable entries of a line kept by its clean");
        expect_log_empty();
      end
    endtask

    // Hold every ack of one core back while all 32 of its transaction IDs wait for one
    static task test_flow_ack_queue_full();
      addr_t lines[$];
      longint start;
      int acks;
      reset_dut();
      for (int i = 0; i < NUM_TXN; i++) lines.push_back(make_addr(i % NUM_BANKS, 16 + i / NUM_BANKS, 9));
      start = cycle;
      rsp_hold[0] = 1;
      foreach (lines[i]) partial(0, lines[i], 64'hff << (8 * (i % 8)));
      foreach (lines[i]) wait_event("COMP_ACK", lines[i], -1, start, 4000);
      wait_cycles(50);
      acks = 0;
      foreach (lines[i]) acks += count_since("RSP_ACK", lines[i], 0, start);
      expect_int(acks, 0, "acks taken by core 0 while it holds RSP ready low");
      $display("[%0d] %0d stores complete in the L2, acks held by core 0", cycle, lines.size());
      rsp_hold[0] = 0;
      wait_idle();
      acks = 0;
      foreach (lines[i]) acks += count_since("RSP_ACK", lines[i], 0, start);
      expect_int(acks, NUM_TXN, "acks of the stores");
      while (lines.size() > 8) void'(lines.pop_back());
      read_back(lines, 1);
    endtask

    // Fill the snoop tracker with snoops whose probes are unanswered, and offer one more
    static task test_flow_snoop_tracker_full();
      addr_t lines[$];
      longint start;
      int answers;
      reset_dut();
      home_grant_e = 100;
      l1_sets = L1_MAX_SETS;
      for (int i = 0; i < 10; i++) lines.push_back(make_addr(i % NUM_BANKS, 20 + i, 11));
      foreach (lines[i]) store(0, lines[i]);
      wait_idle();
      foreach (lines[i]) expect_int(ref_model.l1_of(lines[i], 0), ST_M, $sformatf("core 0 state of line %0d", i));
      start = cycle;
      pack_hold[0] = 1;
      foreach (lines[i]) peer(PEER_READ, lines[i]);
      wait_cycles(160);
      answers = 0;
      foreach (lines[i]) answers += count_since("SNP_RESP", lines[i], -1, start);
      expect_int(answers, 0, "snoop answers while core 0 holds its probe acks");
      expect_true(fab_snp_valid && !fab_snp_ready, "a snoop waits on FSNP while eight are open");
      $display("[%0d] eight snoops wait for probe acks, one more waits on FSNP", cycle);
      pack_hold[0] = 0;
      wait_idle();
      foreach (lines[i]) begin
        expect_int(count_since("SNP_SHARED", lines[i], -1, start), 1, $sformatf("SNP_SHAREDs of line %0d", i));
        expect_int(event_value("SNP_RESP", lines[i]), 3, $sformatf("snoop answer of line %0d (S with data)", i));
      end
      read_back(lines, 1);
    endtask

    // Offer a fill beat while the block is in reset and in its init sweep, from a home node slow to drop it
    static task test_reset_fill_offered();
      addr_t x;
      int waited;
      int offered;
      reset_dut();
      x = make_addr(1 % NUM_BANKS, 19, 4);
      home_drop_delay = 40;
      load(0, x);
      waited = 0;
      while (!(fab_up_valid && fab_up_ready && fab_up_data_valid && !fab_up_beat) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      expect_true(waited < 2000, "beat 0 of the fill transferred");

      // Assert reset before the edge at which beat 1 is offered
      $display("[%0d] reset while beat 1 of a fill is offered", cycle);
      lt_tests_maint::mnt_reset_assert();
      lt_tests_maint::mnt_reset_release(4);
      offered = 0;
      for (int i = 0; i < 30; i++) begin
        if (fab_up_valid && fab_up_ready) fail("FDAT_UP transfer during the init sweep");
        if (fab_up_valid) offered++;
        @(posedge clk);
      end
      expect_true(offered > 0, "the fill beat still offered in the init sweep");
      waited = 0;
      while (!(fab_coh_req && fab_coh_ack) && waited < SETS_PER_BANK + 2000) begin
        @(posedge clk);
        waited++;
      end
      expect_true(fab_coh_req && fab_coh_ack, "fabric port connected again");
      home_drop_delay = 0;
      load(0, x);
      load(1, x);
      wait_idle();
    endtask

    // Set up one line for a request that meets its rebuilt directory entry: the L2 state and the L1 holders that
    // the request needs
    static task rebuilt_setup(int index, addr_t x);
      case (index)
        0: begin
          home_grant_e = 0;
          load(0, x);
        end
        1, 3, 6: begin
          home_grant_e = 100;
          load(0, x);
        end
        4: begin
          home_grant_e = 100;
          load(0, x);
          wait_idle();
          load(1, x);
        end
        5: begin
          lt_tests_err::dirty_line(x, 0);
          load(1, x);
          wait_idle();
          load(2, x);
        end
        9: begin
          home_grant_e = 100;
          store(0, x);
          wait_idle();
          req_hold[0] = 1;
          flush(0, x);
          wait_cycles(10);
          peer(PEER_READ, x);
          wait_event("SNP_RESP", x);
          wait_cycles(50);
        end
        default: begin
          lt_tests_err::dirty_line(x, 0);
          if (index == 8) load(1, x);
        end
      endcase

      // The WRITE_BACK held in core 0 keeps the models busy
      if (index != 9) wait_idle();
    endtask

    // Send the request of one case to its line
    static task rebuilt_request(int index, addr_t x);
      case (index)
        0, 1, 2: load(1, x);
        3: store(1, x);
        4, 5: upgrade(1, x);
        6, 7: partial(1, x, 64'hff00);
        8: flush(1, x);
        default: req_hold[0] = 0;
      endcase
    endtask

    // Let a pass of another line of the set find a directory double-bit error, then send a request to the line:
    // RD_SHARED on S, E and M, RD_UNIQUE on E, UPGRADE on E and M, WRITE_PARTIAL on E and M, EVICT on M and
    // WRITE_BACK on S. Core 3's probe acks are held meanwhile, so a recovery of the entry cannot end first.
    static task test_dir_dbe_rebuilt_requests();
      addr_t x;
      addr_t y;
      int way;
      int set;
      int requester;
      longint start;
      string names[10] = '{"RD_SHARED on S", "RD_SHARED on E", "RD_SHARED on M", "RD_UNIQUE on E", "UPGRADE on E",
                           "UPGRADE on M", "WRITE_PARTIAL on E", "WRITE_PARTIAL on M", "EVICT on M", "WRITE_BACK on S"};
      reset_dut();
      if (NUM_CORES < 4) begin
        fail("dir_dbe_rebuilt_requests needs four cores");
        return;
      end
      evict_mode = 1;
      for (int index = 0; index < 10; index++) begin
        set = 4 + 5 * index;
        x = make_addr(index % NUM_BANKS, set, 21);
        y = make_addr(index % NUM_BANKS, set, 22);
        requester = (index == 9) ? 0 : 1;
        rebuilt_setup(index, x);
        must_find_way(x, way);

        // Flip the entry and let core 3's miss on another line of the set find it
        $display("[%0d] %s meets a rebuilt directory entry", cycle, names[index]);
        start = cycle;
        flip_code_pair(ARR_DIR, bank_of(x), set, way, 0, DIR_PRES_LSB, DIR_PRES_LSB + 1);
        pack_hold[3] = 1;
        load(3, y);
        wait_event("RSP_DATA", y, 3, start);

        // Wait for the recovery's probe of the line to reach core 3, which keeps the entry rebuilt until its ack
        wait_event("PRB", x, 3, start);
        rebuilt_request(index, x);
        wait_cycles(150);
        pack_hold[3] = 0;
        wait_idle();

        // Check the log, the probes and the data
        errlog_poll();
        expect_log(ERR_UE_RECOVERED, ARR_DIR, bank_of(x), set, way, 0);
        expect_log_empty();
        for (int c = 0; c < NUM_CORES; c++)
          if (c != requester && count_since("PRB", x, c, start) == 0)
            fail($sformatf("%s: core %0d not probed after the directory error", names[index], c));
        read_back('{x}, 3);
        flush(3, x);
        wait_idle();
      end
    endtask

    // Let the completion pass of a miss be the first pass to read an error in the tag or directory entry of a dirty
    // line of its set. The home node holds the miss's fill while the bits are flipped, so its request pass has
    // already read the set without the error.
    static task completion_finder_case(int index, int array, int bits);
      addr_t x;
      addr_t y;
      int bank;
      int set;
      int way;
      int after;
      int state;
      int cls;
      int first;
      int second;
      addr_t held;
      longint start;
      string what;
      bank = index % NUM_BANKS;
      set = (24 + 3 * index) % SETS_PER_BANK;
      x = make_addr(bank, set, 31);
      y = make_addr(bank, set, 32);
      what = $sformatf("%0d-bit %s error in a dirty line found by a completion pass", bits,
                       array == ARR_TAG ? "tag" : "directory");

      // Leave the line M in the L2 with no L1 holder
      home_grant_e = 100;
      evict_mode = 1;
      lt_tests_err::dirty_line(x, 0);
      must_find_way(x, way);
      tag_of_way(bank, set, way, state, held);
      expect_int(state, ST_M, {what, ": L2 state of the line"});

      // Send a miss to another line of the set and hold its fill at the home node
      $display("[%0d] %s, bank %0d set %0d way %0d", cycle, what, bank, set, way);
      start = cycle;
      fill_hold[y] = 1;
      load(1, y);
      wait_event("READ_SHARED", y, -1, start);
      wait_cycles(20);
      must_find_way(x, after);
      expect_int(after, way, {what, ": way of the dirty line after the miss's lookup"});

      // Flip the bits, then release the fill
      first = (array == ARR_TAG) ? 1 : 3;
      second = (array == ARR_TAG) ? 4 : 9;
      if (bits == 2) flip_code_pair(array, bank, set, way, 0, first, second);
      else flip_code(array, bank, set, way, 0, first);
      wait_cycles(4);
      fill_hold.delete(y);
      wait_event("RSP_DATA", y, 1, start);
      wait_idle();

      // Check the log and, for a directory error, the recovery's downgrade probes
      cls = (bits == 1) ? ERR_CORRECTABLE : ERR_UE_RECOVERED;
      errlog_collect(1);
      wait_cycles(100);
      errlog_poll();
      expect_log(cls, array, bank, set, way, 0);
      expect_log_empty();
      if (array == ARR_DIR && bits == 2)
        for (int c = 0; c < NUM_CORES; c++)
          expect_true(count_value("PRB", x, c, start, PRB_DOWNGRADE) >= 1,
                      $sformatf("%s: downgrade probe of core %0d", what, c));

      // Read the line back from the L2, which holds its store, with no fabric read and no probe
      after = count_since("PRB", x, -1, start);
      read_back('{x}, 2 % NUM_CORES);
      expect_int(count_since("PRB", x, -1, start), after, {what, ": probes by a read of the line"});
      expect_int(count_since("READ_SHARED", x, -1, start) + count_since("READ_UNIQUE", x, -1, start), 0,
                 {what, ": fabric reads of the dirty line"});
      expect_int(count_since("WRITE_BACK", x, -1, start), 0, {what, ": fabric WRITE_BACKs of the dirty line"});
      must_find_way(x, after);
      expect_int(after, way, {what, ": way of the dirty line at the end"});
      tag_of_way(bank, set, way, state, held);
      expect_int(state, ST_M, {what, ": L2 state of the line at the end"});
      flush(2 % NUM_CORES, x);
      flush(1, y);
      wait_idle();
    endtask

    // Single-bit and double-bit tag errors and a directory double-bit error, each in a dirty line, found first by
    // the completion pass of a miss to another line of the set
    static task test_err_completion_finders();
      reset_dut();
      completion_finder_case(0, ARR_TAG, 1);
      completion_finder_case(1, ARR_TAG, 2);
      completion_finder_case(2, ARR_DIR, 2);
    endtask

    // Put a single-bit error in a clean line that core 0 holds in E, then let core 1's read hit it. The hit probes
    // core 0, whose ack is held, and its data read is the first read of the line.
    static task test_err_probing_hit_sbe();
      addr_t x;
      int way;
      int state;
      addr_t held;
      longint start;
      reset_dut();
      home_grant_e = 100;
      evict_mode = 1;
      x = make_addr(1 % NUM_BANKS, 26, 8);
      load(0, x);
      wait_idle();
      expect_int(ref_model.l1_of(x, 0), ST_E, "core 0 state of the clean line");
      must_find_way(x, way);
      tag_of_way(bank_of(x), set_of(x), way, state, held);
      expect_int(state, ST_E, "L2 state of the clean line");

      // Flip one bit of word 2, hold core 0's ack and let core 1's read probe it
      flip_code(ARR_DATA, bank_of(x), set_of(x), way, 2, 9);
      wait_cycles(4);
      $display("[%0d] single-bit data error in a line that a hit probes for", cycle);
      start = cycle;
      pack_hold[0] = 1;
      load(1, x);
      wait_event("PRB", x, 0, start);
      wait_cycles(30);
      expect_int(count_since("RSP_DATA", x, 1, start), 0, "responses to core 1 before core 0's ack");
      pack_hold[0] = 0;
      wait_idle();

      // Check the response, the absence of a refetch and the log
      expect_int(count_value("PRB", x, 0, start, PRB_DOWNGRADE), 1, "downgrade probes of core 0");
      expect_int(count_since("RSP_DATA", x, 1, start), 1, "responses to core 1");
      expect_int(count_since("READ_SHARED", x, -1, start) + count_since("READ_UNIQUE", x, -1, start), 0,
                 "fabric reads of the line");
      expect_int(ref_model.l1_of(x, 0), ST_S, "core 0 state after the probe");
      expect_int(ref_model.l1_of(x, 1), ST_S, "core 1 state after the read");
      errlog_collect(1);
      wait_cycles(100);
      errlog_poll();
      expect_log(ERR_CORRECTABLE, ARR_DATA, bank_of(x), set_of(x), way, 2);
      expect_log_empty();

      // Read the line again, which logs nothing once the word is written back corrected
      read_back('{x}, 2 % NUM_CORES);
      wait_cycles(100);
      errlog_poll();
      expect_log_empty();
    endtask

    // Put a double-bit error in a clean line that an L1 holds in E, then remove the line as a victim or by a
    // clean-invalidate. Whether a clean line's L2 data is read on the way out is left open by the specification, so
    // the test accepts one recovered entry for the word or none, but never poison, a refetch or a write back.
    static task test_err_clean_victim_dbe();
      addr_t x;
      addr_t y;
      int way;
      int entries;
      longint start;
      log_entry_t e;
      reset_dut();
      home_grant_e = 100;
      evict_mode = 1;
      for (int variant = 0; variant < 2; variant++) begin
        x = make_addr(variant % NUM_BANKS, 47 + variant, 1);
        y = make_addr(variant % NUM_BANKS, 47 + variant, 2);

        // Hold the clean line in E in core 1 and flip two bits of word 3
        if (variant == 0) one_way(3);
        load(1, x);
        wait_idle();
        expect_int(ref_model.l1_of(x, 1), ST_E, "core 1 state of the clean line");
        must_find_way(x, way);
        flip_code_pair(ARR_DATA, bank_of(x), set_of(x), way, 3, 9, 40);

        // Remove the line as a victim or by a clean-invalidate
        $display("[%0d] clean line with a data double-bit error leaves, %s", cycle,
                 variant == 0 ? "as a victim" : "by a clean-invalidate");
        start = cycle;
        if (variant == 0) load(0, y);
        else maint_line(MAINT_CLEAN_INV_ADDR, x);
        wait_idle();
        if (variant == 0) begin
          expect_int(count_value("PRB", x, 1, start, PRB_INVALIDATE), 1, "back-invalidation of core 1");
          reg_write(REG_PART_OVERRIDE_BASE, 0);
          reg_write(REG_PART_OVERRIDE_BASE + 4, 0);
          reg_write(REG_CTRL, 0);
        end

        // Check the L1 copy, the fabric writes, the refetches and the log
        expect_int(ref_model.l1_of(x, 1), ST_I, "core 1 state after the line left");
        expect_int(count_since("WRITE_BACK", x, -1, start) + count_since("WRITE_CLEAN", x, -1, start), 0,
                   "fabric writes of the clean line");
        expect_int(count_since("READ_SHARED", x, -1, start) + count_since("READ_UNIQUE", x, -1, start), 0,
                   "refetches of the clean line");
        wait_cycles(100);
        errlog_poll();
        entries = 0;
        while (take_log(ERR_UE_RECOVERED, ARR_DATA, bank_of(x), set_of(x), way, 3, e)) entries++;
        if (entries > 1) fail($sformatf("%0d recovered entries for one double-bit error", entries));
        note($sformatf("variant %0d: %0d recovered entries", variant, entries));
        expect_log_empty();

        // Fetch the line again from memory, without poison
        read_back('{x}, 2 % NUM_CORES);
        expect_int(count_since("READ_SHARED", x, -1, start) + count_since("READ_UNIQUE", x, -1, start), 1,
                   "fabric reads of the line after it left");
        errlog_poll();
        expect_log_empty();
      end
    endtask

    // Let the scrubber be the first to read a PLRU word with a double-bit error
    static task test_err_scrub_plru_dbe();
      addr_t x;
      int bank;
      int set;
      reset_dut();
      home_grant_e = 100;
      bank = 2 % NUM_BANKS;
      set = 13;
      x = make_addr(bank, set, 3);
      lt_tests_err::dirty_line(x, 1);
      flip_code_pair(ARR_PLRU, bank, set, 0, 0, 0, 2);
      $display("[%0d] scrubber on, PLRU double-bit error in bank %0d set %0d", cycle, bank, set);
      reg_write(REG_SCRUB_CTRL, (1 << SCRUB_EN_BIT) | (4 << SCRUB_INTERVAL_LSB));
      errlog_collect(1, SETS_PER_BANK * 8 + 2000);
      reg_write(REG_SCRUB_CTRL, 4 << SCRUB_INTERVAL_LSB);
      wait_idle();
      wait_cycles(100);
      errlog_poll();
      expect_log(ERR_UE_RECOVERED, ARR_PLRU, bank, set, 0, 0);
      expect_log_empty();

      // Read the set's lines back and miss in the set, which logs nothing after the reset of the word
      read_back('{x, make_addr(bank, set, 4)}, 2 % NUM_CORES);
      wait_cycles(100);
      errlog_poll();
      expect_log_empty();
    endtask

    // Send a SNP_SHARED to an E line that one L1 holds in S
    static task test_snoop_shared_one_holder();
      addr_t x;
      int way;
      int state;
      addr_t held;
      longint start;
      reset_dut();
      home_grant_e = 100;
      evict_mode = 1;
      x = make_addr(1 % NUM_BANKS, 29, 6);

      // Share the line in cores 0 and 1, then let core 0 evict it
      load(0, x);
      wait_idle();
      load(1, x);
      wait_idle();
      expect_int(ref_model.l1_of(x, 0), ST_S, "core 0 state after core 1's read");
      expect_int(ref_model.l1_of(x, 1), ST_S, "core 1 state");
      flush(0, x);
      wait_idle();
      expect_int(ref_model.l1_of(x, 0), ST_I, "core 0 state after its EVICT");
      expect_int(ref_model.home_of(x), 2, "home node view of the line (E)");
      must_find_way(x, way);
      tag_of_way(bank_of(x), set_of(x), way, state, held);
      expect_int(state, ST_E, "L2 state of the line");

      // Snoop the line, which needs no probe because no core is exclusive, and expect S without data
      $display("[%0d] SNP_SHARED of an E line held S by core 1", cycle);
      start = cycle;
      peer(PEER_READ, x);
      wait_idle();
      expect_int(count_since("SNP_SHARED", x, -1, start), 1, "SNP_SHAREDs of the line");
      expect_int(event_value("SNP_RESP", x), 1, "snoop answer (S without data)");
      expect_int(count_since("PRB", x, -1, start), 0, "probes by the snoop");
      expect_int(ref_model.l1_of(x, 1), ST_S, "core 1 state after the snoop");
      tag_of_way(bank_of(x), set_of(x), way, state, held);
      expect_int(state, ST_S, "L2 state after the snoop");

      // Read the line in another core, then store to it, which needs the home node again
      read_back('{x}, 2 % NUM_CORES);
      store(3 % NUM_CORES, x);
      wait_idle();
      read_back('{x}, 1);
    endtask

    // Hold core 0's PRB ready low while reads of other cores probe ten of its M lines, so its probe queue fills
    static task test_flow_probe_queue_full();
      addr_t lines[$];
      longint start;
      int taken;
      reset_dut();
      home_grant_e = 100;
      l1_sets = L1_MAX_SETS;
      for (int i = 0; i < 10; i++) lines.push_back(make_addr(i % NUM_BANKS, 40 + i, 13));
      foreach (lines[i]) store(0, lines[i]);
      wait_idle();
      foreach (lines[i]) expect_int(ref_model.l1_of(lines[i], 0), ST_M, $sformatf("core 0 state of line %0d", i));

      // Refuse every probe of core 0 while core 1 reads the lines
      start = cycle;
      prb_core_pct[0] = 0;
      foreach (lines[i]) load(1, lines[i]);
      wait_cycles(150);
      taken = 0;
      foreach (lines[i]) taken += count_since("PRB", lines[i], 0, start) + count_since("RSP_DATA", lines[i], 1, start);
      expect_int(taken, 0, "probes taken by core 0 and responses to core 1 while core 0 refuses probes");
      expect_true(core_prb_valid[0], "a probe waits on core 0's PRB");
      $display("[%0d] %0d reads wait on probes that core 0 refuses", cycle, lines.size());
      prb_core_pct[0] = -1;
      wait_idle();

      // Check one downgrade of every line, with its M data going to core 1
      foreach (lines[i]) begin
        expect_int(count_value("PRB", lines[i], 0, start, PRB_DOWNGRADE), 1, $sformatf("downgrades of line %0d", i));
        expect_int(count_value("PACK", lines[i], 0, start, ST_M), 1, $sformatf("M acks of line %0d", i));
        expect_int(count_since("RSP_DATA", lines[i], 1, start), 1, $sformatf("responses of line %0d", i));
        expect_int(ref_model.l1_of(lines[i], 0), ST_S, $sformatf("core 0 state of line %0d", i));
        expect_int(ref_model.l1_of(lines[i], 1), ST_S, $sformatf("core 1 state of line %0d", i));
      end
      read_back(lines, 2 % NUM_CORES);
    endtask

    // Send a RD_UNIQUE to an M line whose directory entry was rebuilt after a double-bit error, while the directory
    // recovery of that entry waits on a probe ack that core 3 holds
    static task test_dir_dbe_rebuilt_unique_m();
      addr_t x;
      addr_t y;
      int bank;
      int set;
      int way;
      int state;
      addr_t held;
      longint start;
      reset_dut();
      if (NUM_CORES < 4) begin
        fail("dir_dbe_rebuilt_unique_m needs four cores");
        return;
      end
      home_grant_e = 100;
      evict_mode = 1;
      bank = 2 % NUM_BANKS;
      set = 58 % SETS_PER_BANK;
      x = make_addr(bank, set, 23);
      y = make_addr(bank, set, 24);
      lt_tests_err::dirty_line(x, 0);
      must_find_way(x, way);
      tag_of_way(bank, set, way, state, held);
      expect_int(state, ST_M, "L2 state of the line");

      // Flip the entry, let core 3's miss on another line of the set find it, and wait for the recovery's probe
      start = cycle;
      flip_code_pair(ARR_DIR, bank, set, way, 0, DIR_PRES_LSB, DIR_PRES_LSB + 1);
      pack_hold[3] = 1;
      load(3, y);
      wait_event("PRB", x, 3, start);
      $display("[%0d] RD_UNIQUE of an M line while the recovery of its directory entry waits on core 3", cycle);
      store(1, x);
      wait_cycles(150);
      expect_int(count_since("RSP_DATA", x, 1, start), 0, "grants to core 1 before core 3's probe ack");
      pack_hold[3] = 0;
      wait_idle();

      // Check the grant, the probes and the log
      expect_int(count_since("RSP_DATA", x, 1, start), 1, "grants to core 1");
      expect_true(event_cycle("RSP_DATA", x, 1, start) > event_cycle("PACK_SENT", x, 3, start),
                  "grant to core 1 after core 3's probe ack");
      for (int c = 0; c < NUM_CORES; c++)
        if (c != 1) expect_true(count_since("PRB", x, c, start) >= 1, $sformatf("core %0d probed for the line", c));
      expect_int(ref_model.l1_of(x, 1), ST_M, "core 1 state after its store");
      errlog_collect(1);
      wait_cycles(100);
      errlog_poll();
      expect_log(ERR_UE_RECOVERED, ARR_DIR, bank, set, way, 0);
      expect_log_empty();

      // Read from core 3, which probes core 1 alone once the entry is restored
      start = cycle;
      read_back('{x}, 3);
      expect_int(count_value("PRB", x, 1, start, PRB_DOWNGRADE), 1, "downgrades of core 1 by core 3's read");
      expect_int(count_since("PRB", x, -1, start), 1, "probes by core 3's read");
      flush(3, x);
      wait_idle();
    endtask

    // Cross a SNP_INV with this L2's read of a line that it dropped silently, once from E and once from S
    static task test_snoop_inv_read_cross();
      addr_t x;
      longint start;
      int wb;
      int listed;
      reset_dut();
      evict_mode = 1;
      for (int variant = 0; variant < 2; variant++) begin
        home_grant_e = (variant == 0) ? 100 : 0;
        listed = (variant == 0) ? 2 : 1;
        x = make_addr((variant + 1) % NUM_BANKS, 31 + variant, 6);
        load(0, x);
        wait_idle();
        expect_int(ref_model.home_of(x), listed, "home node view of the line");
        flush(0, x);
        wait_idle();

        // Drop the clean line by a clean-invalidate, which sends nothing to the home node
        start = cycle;
        lt_tests_maint::mnt_set_addr(x);
        lt_tests_maint::mnt_start(MAINT_CLEAN_INV_ADDR);
        lt_tests_maint::mnt_wait_done(wb, "clean-invalidate of a clean line");
        expect_int(wb, 0, "MAINT_STATUS.WRITEBACKS of a clean line");
        expect_int(count_since("WRITE_BACK", x, -1, start), 0, "WRITE_BACKs of a clean line");
        expect_int(ref_model.home_of(x), listed, "home node view after the silent drop");

        // The home node serves a peer write (or a read for ownership) ahead of the L2's read, so its SNP_INV
        // meets the read in flight
        $display("[%0d] SNP_INV against the L2's own READ_SHARED of a line dropped from %s", cycle,
                 variant == 0 ? "E" : "S");
        start = cycle;
        snoop_first[x] = (variant == 0) ? 1 : 3;
        load(1, x);
        wait_idle();
        expect_int(count_since("SNP_INV", x, -1, start), 1, "SNP_INVs of the line");
        expect_int(count_since("SNP_SHARED", x, -1, start), 0, "SNP_SHAREDs of the line");
        expect_int(count_value("SNP_RESP", x, -1, start, 0), 1, "snoop answers I without data");
        expect_int(count_since("READ_SHARED", x, -1, start), 1, "fabric reads of the line");
        expect_true(event_cycle("PEER", x, -1, start) < event_cycle("FILL", x, -1, start),
                    "peer transaction served before the fill");
        expect_int(count_since("RSP_DATA", x, 1, start), 1, "responses to core 1");
        load(3 % NUM_CORES, x);
        wait_idle();
      end
    endtask

    // Snoop a dirty victim whose WRITE_BACK waits in the WBB. FREQ ready is held low with a read of another line
    // in the fabric port's output register, so the victim cannot be handed to the fabric port.
    static task test_snoop_shared_victim_dirty();
      addr_t x;
      addr_t y;
      addr_t z;
      longint start;
      int waited;
      reset_dut();
      home_grant_e = 100;
      evict_mode = 1;
      one_way(3);
      x = make_addr(2 % NUM_BANKS, 43, 1);
      y = make_addr(2 % NUM_BANKS, 43, 2);
      z = make_addr(1 % NUM_BANKS, 44, 1);
      lt_tests_err::dirty_line(x, 1);
      expect_int(ref_model.home_of(x), 2, "home node view of the dirty line");

      // Fill the fabric port's output register with a read of another line, then miss on the victim's set
      start = cycle;
      freq_ready_pct = 0;
      load(2 % NUM_CORES, z);
      waited = 0;
      while (!(fab_req_valid && fab_req_addr == z) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      expect_true(fab_req_valid && fab_req_addr == z, "the read of another line offered on FREQ");
      load(0, y);
      wait_cycles(60);
      expect_int(count_since("WRITE_BACK", x, -1, start), 0, "WRITE_BACKs while FREQ is held");

      // Snoop the victim while its WRITE_BACK waits, and expect the answer without FREQ
      $display("[%0d] SNP_SHARED of a dirty victim whose WRITE_BACK waits for FREQ", cycle);
      peer(PEER_READ, x);
      wait_event("SNP_RESP", x, -1, start, 1000);
      expect_int(count_value("SNP_RESP", x, -1, start, 2), 1, "snoop answers of the dirty victim (I with data)");
      expect_int(count_since("WRITE_BACK", x, -1, start), 0, "WRITE_BACKs before the snoop answer");
      freq_ready_pct = 80;
      wait_idle();

      // The WRITE_BACK is cancelled, or sent and its data dropped by the home node
      expect_int(count_since("SNP_SHARED", x, -1, start), 1, "SNP_SHAREDs of the victim");
      if (count_since("WRITE_BACK", x, -1, start) > 0) begin
        expect_int(count_since("WRITE_BACK", x, -1, start), 1, "WRITE_BACKs of the victim");
        expect_int(count_value("COMP", x, -1, start, 0), 1, "COMPs of a WRITE_BACK whose data the home node dropped");
      end
      note($sformatf("victim WRITE_BACK %s", count_since("WRITE_BACK", x, -1, start) > 0 ? "sent and dropped" : "cancelled"));
      expect_int(count_since("RSP_DATA", y, 0, start), 1, "responses to the miss that chose the victim");
      expect_int(count_since("RSP_DATA", z, 2 % NUM_CORES, start), 1, "responses to the read of another line");
      reg_write(REG_PART_OVERRIDE_BASE, 0);
      reg_write(REG_PART_OVERRIDE_BASE + 4, 0);
      reg_write(REG_CTRL, 0);
      read_back('{x, y}, 3 % NUM_CORES);
      expect_int(count_since("READ_SHARED", x, -1, start), 1, "fabric reads of the victim after the snoop");
    endtask

    // Hold the fills of every MSHR of one bank, then send every core's four requests to other lines of the bank,
    // so that every request-buffer slot of the bank waits in the replay queue for a free MSHR
    static task test_flow_replay_full();
      addr_t held[$];
      addr_t parked[$];
      int owner[$];
      int bank;
      int set;
      longint start;
      reset_dut();
      l1_sets = L1_MAX_SETS;
      bank = 1 % NUM_BANKS;
      set = 2;
      start = cycle;
      for (int i = 0; i < MSHRS_PER_BANK; i++) begin
        held.push_back(make_addr(bank, set % SETS_PER_BANK, 40 + set / SETS_PER_BANK));
        set++;
        fill_hold[held[i]] = 1;
        load(i % NUM_CORES, held[i]);
      end
      foreach (held[i]) wait_event("READ_SHARED", held[i], -1, start, 2000);

      // Send RB_SLOTS reads of each core, none of which finds a free MSHR
      $display("[%0d] %0d fills held, %0d more reads to bank %0d", cycle, held.size(), NUM_CORES * RB_SLOTS, bank);
      for (int c = 0; c < NUM_CORES; c++)
        for (int k = 0; k < RB_SLOTS; k++) begin
          parked.push_back(make_addr(bank, set % SETS_PER_BANK, 40 + set / SETS_PER_BANK));
          owner.push_back(c);
          set++;
          load(c, parked[parked.size() - 1]);
        end
      lt_tests_err::hold_cycles(300);
      foreach (parked[i]) begin
        expect_int(count_since("RSP_DATA", parked[i], -1, start), 0, $sformatf("responses to read %0d while every MSHR waits", i));
        expect_int(count_since("READ_SHARED", parked[i], -1, start), 0, $sformatf("fabric reads of line %0d while every MSHR waits", i));
      end

      // Release the fills and check one response per read
      $display("[%0d] fills released", cycle);
      foreach (held[i]) fill_hold.delete(held[i]);
      wait_idle();
      foreach (held[i])
        expect_int(count_since("RSP_DATA", held[i], i % NUM_CORES, start), 1, $sformatf("responses to held read %0d", i));
      foreach (parked[i]) begin
        expect_int(count_since("RSP_DATA", parked[i], owner[i], start), 1, $sformatf("responses to read %0d", i));
        expect_int(count_since("READ_SHARED", parked[i], -1, start), 1, $sformatf("fabric reads of line %0d", i));
      end
      read_back('{held[0], parked[0], parked[parked.size() - 1]}, (NUM_CORES - 1));
    endtask

    // Let a WRITE_PARTIAL hit a clean line with a data double-bit error, so that it replays as a miss, with payload
    // word 1 corrupted before its first pass and payload word 2 between its two passes. Every MSHR of the bank waits
    // on a held fill meanwhile, so the replay waits for an MSHR before the pass that applies the store.
    static task test_err_payload_replay();
      addr_t x;
      addr_t held[$];
      int bank;
      int set;
      int way;
      int pos;
      longint start;
      logic [127:0] code;
      reset_dut();
      evict_mode = 1;
      l1_sets = L1_MAX_SETS;
      bank = 3 % NUM_BANKS;
      set = lt_tests_err::set_index(60);
      x = make_addr(bank, set, 2);
      lt_tests_err::clean_line(x, 0);
      must_find_way(x, way);

      // Take every MSHR of the bank with a read of another set whose fill is held
      start = cycle;
      for (int i = 0; i < MSHRS_PER_BANK; i++) begin
        held.push_back(make_addr(bank, lt_tests_err::set_index(set + 1 + i), 3));
        fill_hold[held[i]] = 1;
        load((i % NUM_CORES == 1) ? 0 : i % NUM_CORES, held[i]);
      end
      foreach (held[i]) wait_event("READ_SHARED", held[i], -1, start, 2000);

      // Flip two bits of data word 0, which the store covers in part, and one payload bit of word 1 before any pass
      flip_code_pair(ARR_DATA, bank, set, way, 0, 5, 40);
      $display("[%0d] WRITE_PARTIAL to a clean line with a data double-bit error, payload word 1 in error", cycle);
      lt_tests_err::payload_request(1, OP_WRITE_PARTIAL, x, lt_tests_err::word_masks(8'h0f, 8'hff, 8'h81, 8'h00, 0),
                                    1, 17, -1, pos);
      errlog_collect(2, 1000);
      expect_log(ERR_UE_RECOVERED, ARR_DATA, bank, set, way, 0);
      expect_log(ERR_CORRECTABLE, ARR_PAYLOAD, bank, set, 0, pos);
      expect_log_empty();
      expect_int(count_since("RSP_ACK", x, 1, start), 0, "acks before the store is applied");
      expect_int(count_since("READ_UNIQUE", x, -1, start), 0, "refetches while every MSHR waits");

      // Flip payload word 2 between the passes, then free the MSHRs
      flip_at(ARR_PAYLOAD, pay_bank, pay_row, (pos + 1) * PAYLOAD_WORD_CODE_W, 9, -1, code);
      $display("[%0d] payload word 2 in error, fills released", cycle);
      lt_tests_err::hold_cycles(100);
      foreach (held[i]) fill_hold.delete(held[i]);
      wait_idle();

      // The applying pass logs only the word that went bad since the first pass
      expect_int(lt_tests_err::count_value_since("RSP_ACK", x, 1, start, OP_WRITE_PARTIAL), 1, "acks of the store");
      expect_int(count_since("READ_UNIQUE", x, -1, start), 1, "refetches of the line");
      errlog_collect(1);
      wait_cycles(200);
      errlog_poll();
      expect_log(ERR_CORRECTABLE, ARR_PAYLOAD, bank, set, 0, pos + 1);
      expect_log_empty();
      read_back('{x}, 2 % NUM_CORES);
      errlog_poll();
      expect_log_empty();
    endtask

    // Let the age drop of a stash in one bank and the full-entry drop of a stash of the same partition in another bank
    // reach the stash counters in the same cycle. The second bank's push is swept across the first stash's age drop,
    // with a scrub pass in every cycle holding the fills in their queues.
    static task test_stash_count_two_banks();
      addr_t first;
      addr_t waiting;
      addr_t late;
      longint filled;
      longint present;
      longint dropped;
      longint base;
      longint called;
      longint answered;
      longint latency;
      longint target;
      int part;
      reset_dut();
      if (NUM_BANKS < 2) begin
        fail("stash_count_two_banks needs two banks");
        return;
      end
      part = 0;
      stash_enable(8'hff);
      reg_write(REG_SCRUB_CTRL, (1 << SCRUB_INTERVAL_LSB) | (1 << SCRUB_EN_BIT));
      wait_cycles(40);
      for (int step = -8; step <= 8; step++) begin
        first = make_addr(0, (20 + step + 8) % SETS_PER_BANK, 600);
        waiting = make_addr(1, (20 + step + 8) % SETS_PER_BANK, 601);
        late = make_addr(1, (20 + step + 8) % SETS_PER_BANK, 602);
        stash_counts(part, filled, present, base);

        // Queue one stash in each bank, then offer a second one to the second bank near the first one's age drop
        called = cycle;
        stash(first, part);
        answered = cycle;
        latency = answered - called;
        stash(waiting, part);
        target = answered + FILL_AGE_MAX - latency + step;
        if (target > cycle) wait_cycles(int'(target - cycle));
        if (step == -8) $display("[%0d] stash answers take %0d cycles, second push swept over the age drop", cycle, latency);
        stash(late, part);

        // Every stash is dropped once and counted, whichever cycles the drops share
        dropped = base;
        for (int waited = 0; waited < 1200 && dropped < base + 3; waited += 8) begin
          wait_cycles(8);
          stash_counts(part, filled, present, dropped);
        end
        expect_int(dropped - base, 3, $sformatf("STASH_DROPPED of partition %0d, step %0d", part, step));
        expect_int(filled + present, 0, $sformatf("filled and present stashes of partition %0d, step %0d", part, step));
      end
      wait_idle();
      expect_int(home.model.stash_reads, 0, "READ_SHARED requests after dropped stashes");

      // Send pairs of stashes of one partition to two banks back to back while scrub passes take every second or
      // third cycle of both banks, so that the first bank's fill can wait one cycle at T0 and reach T4 with the
      // second bank's
      part = 1 % NUM_CORES;
      for (int interval = 2; interval <= 3; interval++) begin
        reg_write(REG_SCRUB_CTRL, (interval << SCRUB_INTERVAL_LSB) | (1 << SCRUB_EN_BIT));
        $display("[%0d] stash pairs of partition %0d into banks 0 and 1, scrub pass every %0d cycles", cycle, part,
                 interval);
        for (int pair = 0; pair < 8; pair++) begin
          stash_counts(part, base, present, dropped);
          stash(make_addr(0, 40 + 8 * interval + pair, 610), part, 0);
          stash(make_addr(1, 40 + 8 * interval + pair, 611), part);
          filled = base;
          for (int waited = 0; waited < 2000 && filled < base + 2; waited += 8) begin
            wait_cycles(8);
            stash_counts(part, filled, present, dropped);
          end
          expect_int(filled - base, 2, $sformatf("STASH_FILLED of partition %0d, pair %0d", part, pair));
        end
      end
      reg_write(REG_SCRUB_CTRL, SCRUB_INTERVAL_RESET << SCRUB_INTERVAL_LSB);
      wait_idle();
      read_back('{first, waiting, late, make_addr(0, 56, 610), make_addr(1, 56, 611)}, 1);
    endtask

    // Fill the WBB of one bank with dirty victims whose COMP the home node holds, then stash a line whose only way
    // holds a dirty line. The fill must be dropped for want of a WBB entry, and fill once the entries are free.
    static task test_fill_no_wbb_entry();
      addr_t victim;
      addr_t line;
      addr_t evicted[$];
      addr_t missed[$];
      int bank;
      int way;
      longint filled;
      longint present;
      longint dropped;
      longint start;
      reset_dut();
      if (NUM_CORES < 3) begin
        fail("fill_no_wbb_entry needs three cores");
        return;
      end
      home_grant_e = 100;
      evict_mode = 1;
      bank = 1 % NUM_BANKS;
      stash_enable(8'hff);

      // Give partition 1 way 0 and partition 0 way 1, and leave a dirty line of partition 1 in way 0
      reg_write(REG_CTRL, 1 << CTRL_PART_EN);
      reg_write(REG_PART_OVERRIDE_BASE, (1 << OVERRIDE_EN_BIT) | 2);
      reg_write(REG_PART_OVERRIDE_BASE + PART_OVERRIDE_STRIDE, (1 << OVERRIDE_EN_BIT) | 1);
      wait_cycles(100);
      victim = make_addr(bank, 30, 1);
      line = make_addr(bank, 30, 3);
      lt_tests_err::dirty_line(victim, 1);
      must_find_way(victim, way);
      expect_int(way, 0, "way of the dirty line of partition 1");

      // Leave dirty lines of partition 0 in eight other sets, then evict them all, holding the COMP of every
      // WRITE_BACK. The lines are made dirty first, because the models are not idle while a COMP is held.
      for (int i = 0; i < WBB_ENTRIES; i++) begin
        evicted.push_back(make_addr(bank, 31 + i, 1));
        missed.push_back(make_addr(bank, 31 + i, 2));
        lt_tests_err::dirty_line(evicted[i], 0);
      end
      start = cycle;
      foreach (evicted[i]) begin
        comp_hold[evicted[i]] = 1;
        load(0, missed[i]);
      end
      foreach (evicted[i]) wait_event("WRITE_BACK", evicted[i], -1, start);
      wait_cycles(20);
      $display("[%0d] %0d WRITE_BACKs of bank %0d wait for their COMP, stash of line %h into partition 1", cycle,
               WBB_ENTRIES, bank, line);

      // The fill's victim needs a WBB entry, and none is free
      stash(line, 1);
      dropped = 0;
      for (int waited = 0; waited < 400 && dropped == 0; waited += 8) begin
        wait_cycles(8);
        stash_counts(1, filled, present, dropped);
      end
      expect_int(dropped, 1, "STASH_DROPPED of partition 1 with the WBB full");
      expect_int(filled + present, 0, "filled and present stashes of partition 1 with the WBB full");
      expect_int(count_since("READ_SHARED", line, -1, start), 0, "fabric reads of the dropped stash");
      expect_int(count_since("WRITE_BACK", victim, -1, start), 0, "WRITE_BACKs of the dirty line of partition 1");
      must_find_way(victim, way);
      expect_int(way, 0, "way of the dirty line after the dropped stash");

      // Free the WBB, then the same stash fills and writes the dirty line back
      foreach (evicted[i]) comp_hold.delete(evicted[i]);
      wait_idle();
      start = cycle;
      stash(line, 1);
      for (int waited = 0; waited < 2000 && filled == 0; waited += 8) begin
        wait_cycles(8);
        stash_counts(1, filled, present, dropped);
      end
      wait_idle();
      expect_int(filled, 1, "STASH_FILLED of partition 1 once the WBB has room");
      expect_int(count_since("READ_SHARED", line, -1, start), 1, "fabric reads of the filled stash");
      expect_int(count_since("WRITE_BACK", victim, -1, start), 1, "WRITE_BACKs of the dirty victim of the fill");
      reg_write(REG_PART_OVERRIDE_BASE, 0);
      reg_write(REG_PART_OVERRIDE_BASE + PART_OVERRIDE_STRIDE, 0);
      reg_write(REG_CTRL, 0);
      read_back('{victim, line, evicted[0], evicted[WBB_ENTRIES - 1]}, 2);
    endtask

    // Offer a stash with the rising fab_coh_ack, so that it transfers in the first cycle in which the port is
    // connected, and check that it is answered and filled as any other stash
    static task test_stash_first_cycle();
      addr_t line;
      int part;
      int waited;
      longint connected_at;
      longint taken_at;
      longint filled;
      longint present;
      longint dropped;
      reset_dut();
      evict_mode = 1;
      snoop_at_connect = 1;
      for (int round = 0; round < 2; round++) begin
        part = (round + 1) % NUM_CORES;
        line = make_addr(round % NUM_BANKS, 50 + round, 1200 + round);
        pulse_reset(6);

        // Queue the stash once the home node has dropped this L2, and enable stashing during the init sweep
        while (fab_coh_ack) @(posedge clk);
        stash(line, part, 0);
        stash_enable(8'hff);
        connected_at = -1;
        taken_at = -1;
        waited = 0;
        while (taken_at < 0 && waited < SETS_PER_BANK + 2000) begin
          @(posedge clk);
          waited++;
          if (connected_at < 0 && fab_coh_req && fab_coh_ack) connected_at = cycle;
          if (taken_at < 0 && fab_snp_valid && fab_snp_ready && fab_snp_type == FSNP_STASH) taken_at = cycle;
        end
        $display("[%0d] round %0d: port connected at cycle %0d, stash of line %h taken at cycle %0d", cycle, round,
                 connected_at, line, taken_at);
        expect_true(connected_at >= 0 && taken_at == connected_at, "stash taken in the first connected cycle");

        // The stash is answered and filled, and a read hits with the I/O data
        filled = 0;
        for (int wait_fill = 0; wait_fill < 2000 && filled == 0; wait_fill += 8) begin
          wait_cycles(8);
          stash_counts(part, filled, present, dropped);
        end
        expect_int(filled, 1, $sformatf("STASH_FILLED of partition %0d after the stash at the connect", part));
        expect_int(present + dropped, 0, $sformatf("present and dropped stashes of partition %0d", part));
        wait_idle();
        load(2 % NUM_CORES, line);
        wait_idle();
        expect_int(count_events("READ_SHARED", line), 1, "fabric reads of the stashed line");
      end
      snoop_at_connect = 0;
    endtask

    // Run a test of this group, or return 0 when the name is not one of them
    static task run(string name, output bit found);
      found = 1;
      case (name)
        "maint_shared_holders": test_maint_shared_holders();
        "snoop_wbb_phases": test_snoop_wbb_phases();
        "snoop_shared_read_cross": test_snoop_shared_read_cross();
        "wb_held_other_readers": test_wb_held_other_readers();
        "err_scrub_first": test_err_scrub_first();
        "err_clean_victim_sbe": test_err_clean_victim_sbe();
        "flow_ack_queue_full": test_flow_ack_queue_full();
        "flow_snoop_tracker_full": test_flow_snoop_tracker_full();
        "reset_fill_offered": test_reset_fill_offered();
        "dir_dbe_rebuilt_requests": test_dir_dbe_rebuilt_requests();
        "err_completion_finders": test_err_completion_finders();
        "err_probing_hit_sbe": test_err_probing_hit_sbe();
        "err_clean_victim_dbe": test_err_clean_victim_dbe();
        "err_scrub_plru_dbe": test_err_scrub_plru_dbe();
        "snoop_shared_one_holder": test_snoop_shared_one_holder();
        "flow_probe_queue_full": test_flow_probe_queue_full();
        "dir_dbe_rebuilt_unique_m": test_dir_dbe_rebuilt_unique_m();
        "snoop_inv_read_cross": test_snoop_inv_read_cross();
        "snoop_shared_victim_dirty": test_snoop_shared_victim_dirty();
        "flow_replay_full": test_flow_replay_full();
        "err_payload_replay": test_err_payload_replay();
        "stash_count_two_banks": test_stash_count_two_banks();
        "fill_no_wbb_entry": test_fill_no_wbb_entry();
        "stash_first_cycle": test_stash_first_cycle();
        default: found = 0;
      endcase
    endtask
  endclass

  // Find the test in this group
  task automatic run_test_bins(string name, output bit found);
    lt_tests_bins::run(name, found);
  endtask
