// Top-level tests: protocol errors at the edges of transactions

  // Fabric transfers of the models, per fabric transaction ID and per line
  longint prot_fill_done[int];
  int prot_fill_resp[int];
  longint prot_comp_cycle[int];
  int prot_dn_beats[int];
  int prot_read_txn[addr_t];
  longint prot_read_cycle[addr_t];
  int prot_write_txn[addr_t];
  longint prot_write_cycle[addr_t];

  always @(posedge clk) begin
    if (rst_n && fab_req_valid && fab_req_ready) begin
      if (fab_req_opcode == FOP_WRITE_BACK || fab_req_opcode == FOP_WRITE_CLEAN) begin
        prot_write_txn[fab_req_addr] = int'(fab_req_txn_id);
        prot_write_cycle[fab_req_addr] = cycle;
        prot_dn_beats[int'(fab_req_txn_id)] = 0;
      end else begin
        prot_read_txn[fab_req_addr] = int'(fab_req_txn_id);
        prot_read_cycle[fab_req_addr] = cycle;
      end
    end
    if (rst_n && fab_dn_valid && fab_dn_ready && fab_dn_kind == FDN_WRITE_DATA) begin
      int txn;
      txn = int'(fab_dn_id) & 8'h7f;
      if (!prot_dn_beats.exists(txn)) prot_dn_beats[txn] = 0;
      prot_dn_beats[txn]++;
    end
    if (rst_n && fab_up_valid && fab_up_ready && fab_up_data_valid && fab_up_beat) begin
      prot_fill_done[int'(fab_up_txn_id)] = cycle;
      prot_fill_resp[int'(fab_up_txn_id)] = int'(fab_up_resp);
    end
    if (rst_n && fab_up_valid && fab_up_ready && fab_up_comp_valid) prot_comp_cycle[int'(fab_up_comp_txn_id)] = cycle;
  end

  // Core whose L1 holds only the directed lines, and the bank that random traffic leaves alone
  int prot_core;
  int prot_bank;
  bit prot_busy;

  // Probe IDs sent to the directed core, per line
  logic [PRB_ID_W-1:0] prot_prb_id[addr_t];

  always @(posedge clk) begin
    if (rst_n && core_prb_valid[prot_core] && core_prb_ready[prot_core])
      prot_prb_id[core_prb_addr[prot_core*LA_W+:LA_W]] = core_prb_id[prot_core*PRB_ID_W+:PRB_ID_W];
  end

  // Tests are static methods, so that Verilator builds each as a function of its own instead of
  // inlining every test into the one process that calls run_test
  class lt_tests_prot extends lt_tb_steps;
    // Expect exactly one protocol error with its whole PROT_ERR_INFO, nothing logged, then clear it
    static task prot_expect(int cause, int id, int core, string what);
      logic [31:0] info;
      logic [31:0] want;
      logic [31:0] status;
      int errors_before;
      errors_before = errors;
      reg_read(REG_PROT_ERR_STATUS, status);
      if (status != (1 << cause))
        fail($sformatf("%s: PROT_ERR_STATUS %h, expected %h", what, status, 1 << cause));
      reg_read(REG_PROT_ERR_INFO, info);
      want = (1 << PROT_INFO_VALID_BIT) | (cause << PROT_INFO_CAUSE_LSB) | (id & 8'h7f);
      if (cause == PROT_PACK_NO_ENTRY) want |= core << PROT_INFO_CORE_LSB;
      if (info != want) fail($sformatf("%s: PROT_ERR_INFO %h, expected %h", what, info, want));
      reg_expect(REG_IRQ_STATUS, 1 << IRQ_PROTOCOL, 1 << IRQ_PROTOCOL);
      reg_expect(REG_ERRLOG_STATUS, 0);
      if (errors == errors_before) $display("[%0d] %s: cause %0d, ID %h, core %0d as expected", cycle, what, cause, id, core);
      mnt_clear_prot();
      mnt_expect_prot(0, -1, 0, 0, what);
    endtask

    static task prot_expect_none(string what);
      mnt_expect_prot(0, -1, 0, 0, what);
      reg_expect(REG_IRQ_STATUS, 0, 1 << IRQ_PROTOCOL);
    endtask

    static task prot_fire_fill(int txn, int beat, int resp, string what);
      $display("[%0d] %s: fill beat %0d for fabric transaction %h", cycle, what, beat, txn);
      mnt_up_inj_resp = resp[0];
      mnt_arm_up(1, txn, 1'(beat), 0, 0);
      mnt_fire(1, '0);
      wait_cycles(20);
      mnt_up_inj_resp = FUP_DATA_S;
    endtask

    static task prot_fire_comp(int txn, string what);
      $display("[%0d] %s: COMP for fabric transaction %h", cycle, what, txn);
      mnt_arm_up(0, 0, 0, 1, txn);
      mnt_fire(1, '0);
      wait_cycles(20);
    endtask

    static task prot_fire_pack(int core, int id, int state, bit beat, string what);
      $display("[%0d] %s: PACK id %h on core %0d, prior state %0d, beat %0d", cycle, what, id, core, state, beat);
      mnt_arm_pack(core, id, state, beat);
      mnt_fire(0, MAX_CORES'(1) << core);
      wait_cycles(20);
    endtask

    // Wait for a condition of the monitors above, failing after a limit
    static task prot_wait_read(addr_t a, longint after, output int txn);
      int waited;
      waited = 0;
      while (!(prot_read_cycle.exists(a) && prot_read_cycle[a] >= after) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 20000) fail($sformatf("no fabric read of line %h", a));
      txn = prot_read_txn.exists(a) ? prot_read_txn[a] : 0;
    endtask

    static task prot_wait_write(addr_t a, longint after, output int txn);
      int waited;
      waited = 0;
      while (!(prot_write_cycle.exists(a) && prot_write_cycle[a] >= after) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 20000) fail($sformatf("no fabric write of line %h", a));
      txn = prot_write_txn.exists(a) ? prot_write_txn[a] : 0;
    endtask

    static task prot_wait_fill(int txn, longint after);
      int waited;
      waited = 0;
      while (!(prot_fill_done.exists(txn) && prot_fill_done[txn] >= after) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 20000) fail($sformatf("no fill beat 1 for fabric transaction %h", txn));
    endtask

    static task prot_wait_comp(int txn, longint after);
      int waited;
      waited = 0;
      while (!(prot_comp_cycle.exists(txn) && prot_comp_cycle[txn] >= after) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 20000) fail($sformatf("no COMP for fabric transaction %h", txn));
    endtask

    // Let exactly one transfer of a held FDAT_DN or FREQ through
    static task prot_step(string channel);
      @(negedge clk);
      while (!((channel == "FREQ") ? fab_req_valid : fab_dn_valid)) @(negedge clk);
      if (channel == "FREQ") freq_ready_pct = 100;
      else dn_ready_pct = 100;
      @(posedge clk);
      #1;
      if (channel == "FREQ") freq_ready_pct = 0;
      else dn_ready_pct = 0;
      @(posedge clk);
      #1;
    endtask

    // Lines of the random traffic, in every bank but one
    static function addr_t prot_pool_line();
      int bank;
      bank = rnd(NUM_BANKS - 1);
      if (bank >= prot_bank) bank++;
      return make_addr(bank, rnd(8), 1 + rnd(6));
    endfunction

    // Start random traffic on every core but the directed one, away from the directed bank
    static task prot_traffic_start();
      for (int c = 0; c < NUM_CORES; c++) begin
        pool[c].delete();
        ops_left[c] = 0;
        if (c == prot_core) continue;
        for (int i = 0; i < 32; i++) pool[c].push_back(prot_pool_line());
        ops_left[c] = 1000000;
      end
      peer_pool.delete();
      for (int i = 0; i < 24; i++) peer_pool.push_back(prot_pool_line());
      peer_pct = 3;
      prot_busy = 1;
      $display("[%0d] random traffic on every core but %0d, in every bank but %0d", cycle, prot_core, prot_bank);
    endtask

    // Stop the random traffic and wait until only the listed stuck requests remain
    static task prot_traffic_stop(int stuck_core = -1, int stuck = 0);
      int quiet;
      int waited;
      for (int c = 0; c < MAX_CORES; c++) ops_left[c] = 0;
      peer_pct = 0;
      prot_busy = 0;
      quiet = 0;
      waited = 0;
      while (quiet < 16 && waited < 50000) begin
        bit settled;
        @(posedge clk);
        waited++;
        settled = peer_q.size() == 0;
        for (int c = 0; c < NUM_CORES; c++)
          if (l1_busy[c] > ((c == stuck_core) ? stuck : 0)) settled = 0;
        quiet = settled ? quiet + 1 : 0;
      end
      if (quiet < 16) fail($sformatf("random traffic did not drain within %0d cycles", waited));
      $display("[%0d] random traffic drained", cycle);
    endtask

    static task prot_wait_rsp(string kind, addr_t a, int core, longint after, string what);
      wait_event(kind, a, core, after);
      $display("[%0d] %s: line %h answered on core %0d", cycle, what, a, core);
    endtask

    static function int prot_other_core(int skip = -1, int skip_too = -1);
      int c;
      do c = rnd(NUM_CORES); while (c == prot_core || c == skip || c == skip_too);
      return c;
    endfunction

    // Choose the directed core and bank for one round
    static task prot_round_setup(int round);
      mnt_take_inputs();
      reset_dut();
      mnt_reset_check = 1;
      mnt_check_writes = 1;
      reg_write(REG_IRQ_ENABLE, 0);
      set_backpressure(80);
      for (int c = 0; c < MAX_CORES; c++) prb_core_pct[c] = -1;
      prot_core = rnd(NUM_CORES);
      prot_bank = rnd(NUM_BANKS);
      $display("[%0d] round %0d: directed core %0d, directed bank %0d", cycle, round, prot_core, prot_bank);
    endtask

    // Wait for the directed requests while random traffic may still run
    static task prot_settle();
      if (prot_busy) begin
        int waited;
        waited = 0;
        while ((l1_busy[prot_core] > 0 || cmd_q[prot_core].size() > 0) && waited < 50000) begin
          @(posedge clk);
          waited++;
        end
        if (waited >= 50000) fail($sformatf("requests of core %0d not done within %0d cycles", prot_core, waited));
        wait_cycles(20);
      end else begin
        wait_idle();
      end
    endtask

    // Fill beats and COMPs at the edges of their transactions, with the block idle and under traffic
    static task test_prot_edge_fabric();
      int rounds;
      rounds = (NUM_BANKS > 1) ? 2 : 1;
      if (NUM_BANKS == 1) $display("one bank: the round under random traffic is left out, it needs a bank of its own");
      for (int round = 0; round < rounds; round++) begin
        prot_round_setup(round);
        if (round == 1) begin
          prot_traffic_start();
          wait_cycles(300);
        end
        prot_fabric_cases(round);
        prot_write_cases(round, 0);
        prot_fabric_bad_beat();
      end
    endtask

    // COMPs that come before the data beats of their write, with the block idle and under traffic
    static task test_prot_comp_before_data();
      int rounds;
      rounds = (NUM_BANKS > 1) ? 2 : 1;
      if (NUM_BANKS == 1) $display("one bank: the round under random traffic is left out, it needs a bank of its own");
      for (int round = 0; round < rounds; round++) begin
        prot_round_setup(round);
        if (round == 1) begin
          prot_traffic_start();
          wait_cycles(300);
        end
        prot_write_cases(round, 1);
        if (round == 1) prot_traffic_stop();
      end
    endtask

    static task prot_fabric_cases(int round);
      addr_t x;
      int txn;
      int other;
      longint start;
      string mode;
      mode = prot_busy ? "under traffic" : "idle";

      // Fill beats right after the last beat of a fill, and after the read has completed
      for (int beat = 0; beat < 2; beat++) begin
        x = mnt_line(prot_bank, 40 + beat, 20 + round);
        start = cycle;
        load(prot_core, x);
        prot_wait_read(x, start, txn);
        prot_wait_fill(txn, start);
        prot_fire_fill(txn, beat, prot_fill_resp[txn], $sformatf("%s, beat %0d right after the whole fill", mode, beat));
        prot_expect(PROT_FUP_NO_ENTRY, txn, 0, "fill beat after the last beat");
        prot_wait_rsp("RSP_DATA", x, prot_core, start, mode);
        wait_event("COMP_ACK", x, -1, start);
        prot_settle();
        for (int again = 0; again < 2; again++) begin
          prot_fire_fill(txn, again, prot_fill_resp[txn], $sformatf("%s, read completed", mode));
          prot_expect(PROT_FUP_NO_ENTRY, txn, 0, "fill beat for a completed read");
        end
        other = prot_other_core();
        load(other, x);
        prot_settle();
        wait_event("RSP_DATA", x, other, start);
      end

      // A fill beat or COMP for the request at the head of a held FREQ, whose transaction has not opened yet
      for (int i = 0; i < 2; i++) begin
        int head_op;
        x = mnt_line(prot_bank, 42 + i, 20 + round);
        if (i == 1) begin
          store(prot_core, x);
          prot_settle();
        end
        freq_ready_pct = 0;
        home_grant_e = 100;
        start = cycle;
        if (i == 0) load(prot_core, x);
        else maint_line(1, x, 0);

        // Let the requests ahead of the directed one through, one at a time
        for (int step = 0; step < 200; step++) begin
          int waited;
          waited = 0;
          while (!fab_req_valid && waited < 5000) begin
            @(negedge clk);
            waited++;
          end
          if (!fab_req_valid || fab_req_addr == x) break;
          prot_step("FREQ");
        end
        if (!(fab_req_valid && fab_req_addr == x)) fail($sformatf("request of line %h not at the head of FREQ", x));
        txn = int'(fab_req_txn_id);
        head_op = int'(fab_req_opcode);

        // Give the injected beat the grant of the real fill, because the coherence checker takes the grant of a dropped beat
        if (head_op == FOP_WRITE_BACK || head_op == FOP_WRITE_CLEAN) begin
          prot_fire_comp(txn, $sformatf("%s, write still waiting on FREQ", mode));
          prot_expect(PROT_COMP_NO_ENTRY, txn, 0, "COMP for a write waiting on FREQ");
        end else begin
          prot_fire_fill(txn, 0, FUP_DATA_E, $sformatf("%s, read still waiting on FREQ", mode));
          prot_expect(PROT_FUP_NO_ENTRY, txn, 0, "fill beat for a read waiting on FREQ");
        end
        freq_ready_pct = 80;
        if (i == 1) maint_wait();
        prot_settle();
        home_grant_e = 50;
        other = prot_other_core();
        load(other, x);
        prot_settle();
        wait_event("RSP_DATA", x, other, start);
      end

      // Never-sent IDs: a write's ID in a fill, a read's ID in a COMP, indices past the entries
      for (int i = 0; i < 4; i++) begin
        txn = mnt_ftxn(rnd(NUM_BANKS), 1, rnd(16));
        prot_fire_fill(txn, rnd(2), FUP_DATA_S, $sformatf("%s, write ID", mode));
        prot_expect(PROT_FUP_NO_ENTRY, txn, 0, "fill beat with a write's ID");
        txn = mnt_ftxn(rnd(NUM_BANKS), 0, rnd(16));
        prot_fire_comp(txn, $sformatf("%s, read ID", mode));
        prot_expect(PROT_COMP_NO_ENTRY, txn, 0, "COMP with a read's ID");
        txn = mnt_ftxn(rnd(NUM_BANKS), 1, WBB_ENTRIES + rnd(16 - WBB_ENTRIES));
        prot_fire_comp(txn, $sformatf("%s, WBB index past the entries", mode));
        prot_expect(PROT_COMP_NO_ENTRY, txn, 0, "COMP past the WBB entries");
        if (MSHRS_PER_BANK < 16) begin
          txn = mnt_ftxn(rnd(NUM_BANKS), 0, MSHRS_PER_BANK + rnd(16 - MSHRS_PER_BANK));
          prot_fire_fill(txn, 0, FUP_DATA_S, $sformatf("%s, MSHR index past the entries", mode));
          prot_expect(PROT_FUP_NO_ENTRY, txn, 0, "fill beat past the MSHRs");
        end
      end

      prot_expect_none($sformatf("%s, after the fabric cases", mode));
    endtask

    // Clean and clean-invalidate a dirty line, optionally with a COMP before the data beats, then repeat the real COMP
    static task prot_write_cases(int round, bit early);
      addr_t x;
      int txn;
      int other;
      longint start;
      string mode;
      mode = prot_busy ? "under traffic" : "idle";
      for (int variant = 0; variant < 4; variant++) begin
        int op;
        int beats;
        int writes;
        op = variant / 2;
        beats = variant % 2;
        x = mnt_line(prot_bank, 44 + variant, 20 + round);
        store(prot_core, x);
        prot_settle();
        writes = mnt_get(mnt_fab_writes, x);
        dn_ready_pct = 0;
        start = cycle;
        maint_line(op, x, 0);
        prot_wait_write(x, start, txn);
        wait_cycles(10);
        for (int step = 0; step < 40 && prot_dn_beats[txn] < beats; step++) prot_step("FDAT_DN");
        wait_cycles(5);
        expect_int(prot_dn_beats[txn], beats, $sformatf("data beats of fabric transaction %h let through", txn));
        if (early) begin
          prot_fire_comp(txn, $sformatf("%s, %s with %0d of its data beats taken", mode, op != 0 ? "WRITE_BACK" : "WRITE_CLEAN",
                                         beats));
          prot_expect(PROT_COMP_NO_ENTRY, txn, 0, "COMP before the data beats");
          reg_expect(REG_MAINT_STATUS, 0, 1 << MAINT_STATUS_DONE_BIT);
        end
        dn_ready_pct = 80;
        reg_write(REG_IRQ_ENABLE, 1 << IRQ_PROTOCOL);
        prot_wait_comp(txn, start);

        // The real COMP must be taken, which irq_err shows before the next injection
        wait_cycles(8);
        if (irq_err) fail($sformatf("the real COMP of fabric transaction %h was reported as a protocol error", txn));
        reg_write(REG_IRQ_ENABLE, 0);
        prot_fire_comp(txn, $sformatf("%s, right after the real COMP", mode));
        prot_expect(PROT_COMP_NO_ENTRY, txn, 0, "COMP repeated");
        maint_wait();
        prot_settle();
        prot_fire_comp(txn, $sformatf("%s, long after the real COMP", mode));
        prot_expect(PROT_COMP_NO_ENTRY, txn, 0, "COMP repeated later");
        other = prot_other_core();
        start = cycle;
        load(other, x);
        prot_settle();
        wait_event("RSP_DATA", x, other, start);
        expect_int(mnt_get(mnt_fab_writes, x) - writes, 1, "fabric writes of the cleaned line");
      end
      prot_expect_none($sformatf("%s, after the write cases", mode));
    endtask

    // Fill beat 1 before beat 0, after which the read may never complete
    static task prot_fabric_bad_beat();
      addr_t x;
      int txn;
      longint start;
      x = mnt_line(prot_bank, 50, 30);
      fill_hold[x] = 1;
      start = cycle;
      load(prot_core, x);
      prot_wait_read(x, start, txn);
      wait_cycles(10);
      prot_fire_fill(txn, 1, FUP_DATA_S, prot_busy ? "under traffic, beat 1 first" : "idle, beat 1 first");
      prot_expect(PROT_FUP_BAD_BEAT, txn, 0, "fill beat out of order");
      fill_hold.delete(x);

      // The read may never complete, every other request must, before the response bound runs out
      if (prot_busy) begin
        wait_cycles(800);
        prot_traffic_stop(prot_core, 1);
      end
      prot_expect_none("after the fill beat out of order");
      reset_dut();
      prot_expect_none("after the reset that ends the stuck read");
    endtask

    static task prot_wait_probe_queued(int core, addr_t a, output int id);
      int waited;
      waited = 0;
      while (!(core_prb_valid[core] && core_prb_addr[core*LA_W+:LA_W] == a) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 20000) fail($sformatf("no probe of line %h queued for core %0d", a, core));
      id = int'(core_prb_id[core*PRB_ID_W+:PRB_ID_W]);
    endtask

    static function int prot_prb(int bank, int issuer);
      return (bank << PRB_ISSUER_W) | issuer;
    endfunction

    // PACKs at the edges of their probes, with the block idle and under traffic
    static task test_prot_edge_pack();
      int rounds;
      rounds = (NUM_BANKS > 1) ? 2 : 1;
      if (NUM_BANKS == 1) $display("one bank: the round under random traffic is left out, it needs a bank of its own");
      for (int round = 0; round < rounds; round++) begin
        prot_round_setup(round);
        if (round == 1) begin
          prot_traffic_start();
          wait_cycles(300);
        end
        prot_pack_cases(round);
        if (round == 0 && NUM_CORES > 2) prot_pack_other_core_between();
        for (int beats = 1; beats <= 2; beats++) begin
          if (round == 1 && beats == 2) begin
            prot_traffic_start();
            wait_cycles(300);
          end
          prot_pack_interleaved(round, beats);
        end
      end
    endtask

    static task prot_pack_cases(int round);
      addr_t x;
      int id;
      int reader;
      int wrong;
      longint start;
      string mode;
      mode = prot_busy ? "under traffic" : "idle";

      // IDs never sent to the directed core, and MSHR issuers past the configured MSHRs on any core
      for (int i = 0; i < 4; i++) begin
        id = prot_prb(rnd(4), rnd(32));
        prot_fire_pack(prot_core, id, rnd(4), 0, $sformatf("%s, ID never sent to this core", mode));
        prot_expect(PROT_PACK_NO_ENTRY, id, prot_core, "PACK never probed");
        if (MSHRS_PER_BANK < ISSUER_WBB_BASE) begin
          wrong = rnd(NUM_CORES);
          id = prot_prb(rnd(4), MSHRS_PER_BANK + rnd(ISSUER_WBB_BASE - MSHRS_PER_BANK));
          prot_fire_pack(wrong, id, ST_M, 1'(rnd(2)), $sformatf("%s, MSHR issuer past the MSHRs", mode));
          prot_expect(PROT_PACK_NO_ENTRY, id, wrong, "PACK of an issuer past the MSHRs");
        end
      end

      // PACK before its probe is sent, on a core that was not probed, and after the probe was answered
      for (int kind = 0; kind < 2; kind++) begin
        int holder;
        x = mnt_line(prot_bank, 52 + kind, 20 + round);
        holder = -1;
        store(prot_core, x);
        prot_settle();

        // Give the line a second holder in S, when the configuration leaves a core for the wrong PACK
        if (kind == 1 && NUM_CORES > 3) begin
          holder = prot_other_core();
          load(holder, x);
          wait_event("RSP_DATA", x, holder);
        end
        prot_settle();
        wait_cycles(20);
        reader = prot_other_core(holder);
        prb_core_pct[prot_core] = 0;
        start = cycle;
        if (kind == 0) load(reader, x);
        else store(reader, x);
        prot_wait_probe_queued(prot_core, x, id);
        wait_cycles(5);
        prot_fire_pack(prot_core, id, ST_I, 0, $sformatf("%s, probe still waiting on PRB", mode));
        prot_expect(PROT_PACK_NO_ENTRY, id, prot_core, "PACK before its probe was sent");
        prot_fire_pack(prot_core, id, ST_M, 1, $sformatf("%s, beat 1 while the probe waits on PRB", mode));
        prot_expect(PROT_PACK_NO_ENTRY, id, prot_core, "PACK beat 1 before its probe was sent");
        pack_hold[prot_core] = 1;
        prb_core_pct[prot_core] = -1;
        wait_event("PRB", x, prot_core, start);
        wait_cycles(5);
        if (NUM_CORES > 2) begin
          wrong = prot_other_core(reader, holder);
          prot_fire_pack(wrong, id, ST_I, 0, $sformatf("%s, probe outstanding on core %0d only", mode, prot_core));
          prot_expect(PROT_PACK_NO_ENTRY, id, wrong, "PACK on a core that was not probed");
        end
        pack_hold[prot_core] = 0;
        wait_event("PACK_SENT", x, prot_core, start);
        prot_fire_pack(prot_core, id, ST_I, 0, $sformatf("%s, probe already answered", mode));
        prot_expect(PROT_PACK_NO_ENTRY, id, prot_core, "PACK repeated after the ack");
        prot_fire_pack(prot_core, id, ST_M, 1, $sformatf("%s, beat 1 after the ack", mode));
        prot_expect(PROT_PACK_NO_ENTRY, id, prot_core, "PACK beat 1 repeated after the ack");
        prot_wait_rsp("RSP_DATA", x, reader, start, mode);
        prot_settle();
        load(prot_core, x);
        prot_settle();
      end
      prot_expect_none($sformatf("%s, after the PACK cases", mode));
    endtask

    // The one-beat ack of one core between the two beats of another core's M ack is legal
    static task prot_pack_other_core_between();
      addr_t a;
      addr_t b;
      int second;
      int reader;
      longint start;
      second = prot_other_core();
      reader = prot_other_core(second);
      a = mnt_line(prot_bank, 56, 20);
      b = mnt_line(prot_bank, 57, 20);
      home_grant_e = 100;
      store(prot_core, a);
      load(second, b);
      wait_idle();
      pack_hold[prot_core] = 1;
      pack_hold[second] = 1;
      start = cycle;
      load(reader, a);
      load(reader, b);
      wait_event("PRB", a, prot_core, start);
      wait_event("PRB", b, second, start);
      wait_cycles(5);
      $display("[%0d] idle, ack of core %0d released one cycle after the M ack of core %0d", cycle, second, prot_core);
      @(negedge clk);
      pack_hold[prot_core] = 0;
      @(negedge clk);
      pack_hold[second] = 0;
      wait_idle();
      prot_expect_none("one-beat ack of another core between the beats of an M ack");
      home_grant_e = 50;
    endtask

    // Another ack of the same core, of one or two beats, between the beats of an M ack
    static task prot_pack_interleaved(int round, int beats);
      addr_t a;
      addr_t b;
      int reader;
      longint start;
      a = mnt_line(prot_bank, 58, 20 + round);
      b = mnt_line(prot_bank, 59, 20 + round);
      reader = prot_other_core();
      home_grant_e = 100;
      store(prot_core, a);
      if (beats == 2) store(prot_core, b);
      else load(prot_core, b);
      prot_settle();
      home_grant_e = 50;
      pack_hold[prot_core] = 1;
      start = cycle;
      load(reader, a);
      wait_event("PRB", a, prot_core, start);
      load(reader, b);
      wait_event("PRB", b, prot_core, start);
      wait_cycles(5);
      expect_int(mnt_last_value("PACK", b, start) == ST_M, beats == 2, "M ack of the second line");
      pack_split[prot_core] = 1;
      while (pack_split[prot_core]) @(posedge clk);
      $display("[%0d] %s: %0d-beat ack of probe %h between the beats of the M ack of probe %h on core %0d", cycle,
               prot_busy ? "under traffic" : "idle", beats, prot_prb_id[b], prot_prb_id[a], prot_core);
      pack_hold[prot_core] = 0;
      wait_cycles(40);
      prot_expect(PROT_PACK_NO_ENTRY, prot_prb_id[a], prot_core, "PACK beat 1 with another ack between the beats");
      prot_wait_rsp("RSP_DATA", b, reader, start, "line of the ack between the beats");

      // The read of the first line may never complete, every other request must, before the response bound runs out
      if (prot_busy) begin
        wait_cycles(800);
        prot_traffic_stop(reader, 1);
      end
      prot_expect_none("after the interleaved ack");
      reset_dut();
      prot_expect_none("after the reset that ends the stuck read");
    endtask

    // Open one transfer of a held channel and present the armed injections in the same cycle
    static task prot_fire_with(string channel, bit up, logic [MAX_CORES-1:0] packs, output bit opened);
      bit idle;
      @(negedge clk);
      case (channel)
        "PRB": prb_core_pct[prot_core] = 100;
        default: freq_ready_pct = 100;
      endcase
      @(posedge clk);
      #1;
      case (channel)
        "PRB": prb_core_pct[prot_core] = 0;
        default: freq_ready_pct = 0;
      endcase
      @(negedge clk);
      idle = 1;
      if (up && (fab_up_valid || !fab_up_ready)) idle = 0;
      for (int c = 0; c < NUM_CORES; c++)
        if (packs[c] && (core_pack_valid[c] || !core_pack_ready[c])) idle = 0;
      opened = (channel == "PRB") ? (core_prb_valid[prot_core] && core_prb_ready[prot_core]) : (fab_req_valid && fab_req_ready);
      if (!idle) fail("no idle cycle for the injection beside the opened transfer");
      if (!opened) fail($sformatf("%s transfer not ready in the cycle of the injection", channel));
      mnt_up_inj = up;
      mnt_pack_inj = packs[NUM_CORES-1:0];
      @(posedge clk);
      #1;
      mnt_up_inj = 1'b0;
      mnt_pack_inj = '0;
      $display("[%0d] injected in the cycle of the %s transfer", cycle, channel);
      wait_cycles(20);
    endtask

    // Fill beat, COMP and PACK in the same cycle as the transfer that opens their transaction
    static task test_prot_same_cycle();
      addr_t x;
      int id;
      int txn;
      int reader;
      bit opened;
      longint start;
      prot_round_setup(0);
      for (int round = 0; round < 2; round++) begin
        // Fill beat 0 in the cycle of its read's FREQ transfer
        x = mnt_line(prot_bank, 36 + round, 20);
        freq_ready_pct = 0;
        start = cycle;
        load(prot_core, x);
        while (!(fab_req_valid && fab_req_addr == x)) @(posedge clk);
        txn = int'(fab_req_txn_id);
        mnt_up_inj_resp = FUP_DATA_S;
        mnt_arm_up(1, txn, 0, 0, 0);
        prot_fire_with("FREQ", 1, '0, opened);
        prot_expect(PROT_FUP_NO_ENTRY, txn, 0, "fill beat in the cycle of its FREQ transfer");
        freq_ready_pct = 80;
        prot_wait_rsp("RSP_DATA", x, prot_core, start, "read after the early fill beat");
        wait_idle();

        // COMP in the cycle of its write's FREQ transfer
        store(prot_core, x);
        wait_idle();
        freq_ready_pct = 0;
        start = cycle;
        maint_line(round, x, 0);
        while (!(fab_req_valid && fab_req_addr == x && (fab_req_opcode == FOP_WRITE_BACK || fab_req_opcode == FOP_WRITE_CLEAN)))
          @(posedge clk);
        txn = int'(fab_req_txn_id);
        mnt_arm_up(0, 0, 0, 1, txn);
        prot_fire_with("FREQ", 1, '0, opened);
        prot_expect(PROT_COMP_NO_ENTRY, txn, 0, "COMP in the cycle of its FREQ transfer");
        freq_ready_pct = 80;
        maint_wait();
        wait_idle();
        reader = prot_other_core();
        load(reader, x);
        wait_idle();

        // PACK in the cycle of its probe's PRB transfer
        store(prot_core, x);
        wait_idle();
        prb_core_pct[prot_core] = 0;
        start = cycle;
        load(reader, x);
        prot_wait_probe_queued(prot_core, x, id);
        mnt_arm_pack(prot_core, id, round != 0 ? ST_M : ST_I, 0);
        prot_fire_with("PRB", 0, MAX_CORES'(1) << prot_core, opened);
        prot_expect(PROT_PACK_NO_ENTRY, id, prot_core, "PACK in the cycle of its PRB transfer");
        prb_core_pct[prot_core] = -1;
        prot_wait_rsp("RSP_DATA", x, reader, start, "read after the early PACK");
        wait_idle();
        prot_expect_none("after the same-cycle transfers");
      end
    endtask

    // Run a test of this group, or return 0 when the name is not one of them
    static task run(string name, output bit found);
      found = 1;
      case (name)
        "prot_edge_fabric": test_prot_edge_fabric();
        "prot_edge_pack": test_prot_edge_pack();
        "prot_comp_before_data": test_prot_comp_before_data();
        "prot_same_cycle": test_prot_same_cycle();
        default: found = 0;
      endcase
    endtask
  endclass

  // Find the test in this group
  task automatic run_test_prot(string name, output bit found);
    lt_tests_prot::run(name, found);
  endtask
