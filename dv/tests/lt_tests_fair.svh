// Top-level tests: request and snoop waits under floods

  // Wait monitor of this group
  // A request is timed from its first REQ transfer to the last transfer of its response, and a snoop from its FSNP
  // transfer to its answer on FSRSP. A request's counted time leaves out the cycles in which its own core refuses an
  // offered response, as the coherence checker counts it. A snoop's counted time leaves out the cycles that L1 duty 2
  // gives to the L1s:
  // a core with an open request to the snooped line refusing an offered response, and a core that holds the line,
  // has an open request to it or has an unanswered probe of it refusing an offered probe.
  typedef struct {
    addr_t addr;
    int opcode;
    longint accepted;
    longint set_snoops;
    longint excused;
    bit open;
  } fair_req_t;

  typedef struct {
    addr_t addr;
    longint start;
    longint excused;
    longint set_requests;
  } fair_snp_t;

  bit fair_on;
  bit fair_flood[addr_t];
  int fair_shared_pct;
  addr_t fair_taken[$];
  int fair_bank;
  int fair_set;
  int fair_watch_core;
  fair_req_t fair_req[MAX_CORES][NUM_TXN];
  fair_snp_t fair_snp[int];
  addr_t fair_probes[MAX_CORES][$];
  longint fair_set_snoops;
  longint fair_set_requests;

  // Figures of the current phase
  longint fair_req_count;
  longint fair_req_worst;
  string fair_req_worst_what;
  longint fair_watch_count;
  longint fair_watch_met;
  longint fair_watch_worst;
  string fair_watch_worst_what;
  longint fair_snp_count;
  longint fair_snp_worst;
  longint fair_snp_raw_worst;
  string fair_snp_worst_what;
  longint fair_snp_met;
  longint fair_flood_snoops;

  function automatic string fair_op_name(int opcode);
    case (opcode)
      OP_RD_SHARED: return "RD_SHARED";
      OP_RD_UNIQUE: return "RD_UNIQUE";
      OP_UPGRADE: return "UPGRADE";
      OP_WRITE_BACK: return "WRITE_BACK";
      OP_EVICT: return "EVICT";
      default: return "WRITE_PARTIAL";
    endcase
  endfunction

  function automatic bit fair_in_set(addr_t a);
    return bank_of(a) == fair_bank && set_of(a) == fair_set;
  endfunction

  function automatic bit fair_open_to(int core, addr_t a);
    for (int t = 0; t < NUM_TXN; t++) if (fair_req[core][t].open && fair_req[core][t].addr == a) return 1;
    return 0;
  endfunction

  function automatic bit fair_probe_open(int core, addr_t a);
    foreach (fair_probes[core][i]) if (fair_probes[core][i] == a) return 1;
    return 0;
  endfunction

  // Tell whether an L1 delays the snoop of a line in this cycle, by L1 duty 2
  function automatic bit fair_excused(addr_t a, logic [NUM_CORES-1:0] rsp_refused, logic [NUM_CORES-1:0] prb_refused);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (rsp_refused[c] && fair_open_to(c, a)) return 1;
      if (prb_refused[c] && (ref_model.l1_of(a, c) != ST_I || fair_open_to(c, a) || fair_probe_open(c, a))) return 1;
    end
    return 0;
  endfunction

  function automatic void fair_clear();
    fair_req_count = 0;
    fair_req_worst = 0;
    fair_req_worst_what = "none";
    fair_watch_count = 0;
    fair_watch_met = 0;
    fair_watch_worst = 0;
    fair_watch_worst_what = "none";
    fair_snp_count = 0;
    fair_snp_worst = 0;
    fair_snp_raw_worst = 0;
    fair_snp_worst_what = "none";
    fair_snp_met = 0;
    fair_flood_snoops = 0;
  endfunction

  function automatic void fair_close(int core, int txn);
    longint taken;
    if (!fair_req[core][txn].open) return;
    fair_req[core][txn].open = 0;
    taken = cycle - fair_req[core][txn].accepted - fair_req[core][txn].excused;
    fair_req_count++;
    if (taken > fair_req_worst) begin
      fair_req_worst = taken;
      fair_req_worst_what = $sformatf("core %0d txn %0d %s of line %h, accepted at cycle %0d", core, txn,
                                      fair_op_name(fair_req[core][txn].opcode), fair_req[core][txn].addr,
                                      fair_req[core][txn].accepted);
      if (fair_req[core][txn].excused > 0)
        fair_req_worst_what = $sformatf("%s, %0d cycles before its core's RSP refusals", fair_req_worst_what,
                                        cycle - fair_req[core][txn].accepted);
    end
    if (core == fair_watch_core && fair_in_set(fair_req[core][txn].addr)) begin
      fair_watch_count++;
      if (fair_set_snoops > fair_req[core][txn].set_snoops) fair_watch_met++;
      if (taken > fair_watch_worst) begin
        fair_watch_worst = taken;
        fair_watch_worst_what = $sformatf("txn %0d %s of line %h, accepted at cycle %0d", txn,
                                          fair_op_name(fair_req[core][txn].opcode), fair_req[core][txn].addr,
                                          fair_req[core][txn].accepted);
      end
    end
    if (taken > RESPONSE_BOUND)
      fail($sformatf("core %0d txn %0d %s of line %h took %0d counted cycles from acceptance to its response, above %0d", core,
                     txn, fair_op_name(fair_req[core][txn].opcode), fair_req[core][txn].addr, taken, RESPONSE_BOUND));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < MAX_CORES; c++) begin
        for (int t = 0; t < NUM_TXN; t++) fair_req[c][t].open = 0;
        fair_probes[c].delete();
      end
      fair_snp.delete();
      fair_taken.delete();
    end else if (fair_on) begin
      // Snoop each flood line that FREQ took a read of in the cycle before, so the home node serves it after the fill
      while (fair_taken.size() > 0) begin
        peer(chance(fair_shared_pct) ? PEER_READ : PEER_WRITE, fair_taken[0]);
        void'(fair_taken.pop_front());
      end
      if (fab_req_valid && fab_req_ready && (fab_req_opcode == FOP_READ_SHARED || fab_req_opcode == FOP_READ_UNIQUE)
          && fair_flood.exists(fab_req_addr))
        fair_taken.push_back(fab_req_addr);

      // Count the L1 delays of every open snoop before this cycle's transfers
      foreach (fair_snp[id])
        if (fair_excused(fair_snp[id].addr, core_rsp_valid & ~core_rsp_ready, core_prb_valid & ~core_prb_ready))
          fair_snp[id].excused++;

      // Count the RSP refusals of every open request before this cycle's transfers
      for (int c = 0; c < NUM_CORES; c++)
        if (core_rsp_valid[c] && !core_rsp_ready[c])
          for (int t = 0; t < NUM_TXN; t++)
            if (fair_req[c][t].open) fair_req[c][t].excused++;

      // Requests, responses, probes and acks of every core
      for (int c = 0; c < NUM_CORES; c++) begin
        int txn;
        int opcode;
        if (core_req_valid[c] && core_req_ready[c]) begin
          txn = int'(core_req_txn_id[c*TXN_W +: TXN_W]);
          opcode = int'(core_req_opcode[c*REQ_OP_W +: REQ_OP_W]);
          if (opcode != OP_WRITE_BACK || !core_req_beat[c]) begin
            fair_req[c][txn].addr = core_req_addr[c*LA_W +: LA_W];
            fair_req[c][txn].opcode = opcode;
            fair_req[c][txn].accepted = cycle;
            fair_req[c][txn].set_snoops = fair_set_snoops;
            fair_req[c][txn].excused = 0;
            fair_req[c][txn].open = 1;
            if (c != fair_watch_core && fair_in_set(fair_req[c][txn].addr)) fair_set_requests++;
          end
        end
        if (core_rsp_valid[c] && core_rsp_ready[c]) begin
          if (core_rsp_data_valid[c] && core_rsp_beat[c]) fair_close(c, int'(core_rsp_txn_id[c*TXN_W +: TXN_W]));
          if (core_rsp_ack_valid[c]) fair_close(c, int'(core_rsp_ack_txn_id[c*TXN_W +: TXN_W]));
        end
        if (core_prb_valid[c] && core_prb_ready[c]) fair_probes[c].push_back(core_prb_addr[c*LA_W +: LA_W]);
        if (core_pack_valid[c] && core_pack_ready[c] && (core_pack_state[c*STATE_W +: STATE_W] != ST_M || core_pack_beat[c])
            && fair_probes[c].size() > 0)
          void'(fair_probes[c].pop_front());
      end

      // Snoops and their answers
      if (fab_srsp_valid && fab_srsp_ready && fab_srsp_kind == FSRSP_SNP_RESP && fair_snp.exists(int'(fab_srsp_id))) begin
        int id;
        longint raw;
        longint taken;
        id = int'(fab_srsp_id);
        raw = cycle - fair_snp[id].start;
        taken = raw - fair_snp[id].excused;
        fair_snp_count++;
        if (fair_set_requests > fair_snp[id].set_requests) fair_snp_met++;
        if (raw > fair_snp_raw_worst) fair_snp_raw_worst = raw;
        if (taken > fair_snp_worst) begin
          fair_snp_worst = taken;
          fair_snp_worst_what = $sformatf("snoop %0d of line %h, sent at cycle %0d, %0d cycles before L1 delays", id,
                                          fair_snp[id].addr, fair_snp[id].start, raw);
        end
        if (taken > SNOOP_BOUND)
          fail($sformatf("snoop %0d of line %h answered after %0d counted cycles (%0d in all), above %0d", id,
                         fair_snp[id].addr, taken, raw, SNOOP_BOUND));
        fair_snp.delete(id);
      end
      if (fab_snp_valid && fab_snp_ready) begin
        fair_snp[int'(fab_snp_id)] = '{addr: fab_snp_addr, start: cycle, excused: 0, set_requests: fair_set_requests};
        if (fair_in_set(fab_snp_addr)) fair_set_snoops++;
        if (fair_flood.exists(fab_snp_addr)) fair_flood_snoops++;
      end
    end
  end

  // Tests are static methods, so that Verilator builds each as a function of its own instead of
  // inlining every test into the one process that calls run_test
  class lt_tests_fair extends lt_tb_steps;
    // Apply RSP and PRB back-pressure of every core within L1 duty 2, or take it away
    static function void fair_l1_stalls(bit on);
      rsp_ready_pct = on ? 60 : 100;
      prb_ready_pct = on ? 60 : 100;
      stall_min = 20;
      stall_max = 120;
      for (int c = 0; c < NUM_CORES; c++) begin
        stall_permille[STALL_RSP + c] = on ? 4 : 0;
        stall_permille[STALL_PRB + c] = on ? 4 : 0;
      end
    endfunction

    // Queue loads and drops of the watched core's lines, with a store now and then, so that it keeps a request
    // to the set waiting
    static function void fair_watch_ops(addr_t lines[$], int count);
      for (int i = 0; i < count; i++) begin
        if (chance(20)) store(fair_watch_core, lines[i % lines.size()]);
        else load(fair_watch_core, lines[i % lines.size()]);
        flush(fair_watch_core, lines[i % lines.size()]);
      end
    endfunction

    // Queue stores to the snooped lines, so that each is fetched again once a snoop has taken it
    static function void fair_owner_ops(addr_t lines[$], int count);
      for (int i = 0; i < count; i++) begin
        foreach (lines[k]) store(fair_watch_core, lines[k]);
        pause(fair_watch_core, 2);
      end
    endfunction

    // Run a flood phase for a number of cycles, then stop every core and drain
    static task fair_run(string phase, int cycles, addr_t directed[$], bit owner);
      longint stop_at;
      stop_at = cycle + cycles;
      while (cycle < stop_at && cycle < max_cycles) begin
        if (cmd_q[fair_watch_core].size() < 16) begin
          if (owner) fair_owner_ops(directed, 8);
          else fair_watch_ops(directed, 8);
        end
        wait_cycles(20);
        if (cycle % 2000 < 20)
          $display("[%0d] %s: %0d requests and %0d snoops answered, longest waits %0d and %0d cycles so far", cycle,
                   phase, fair_req_count, fair_snp_count, fair_req_worst, fair_snp_worst);
      end
      for (int c = 0; c < NUM_CORES; c++) ops_left[c] = 0;
      cmd_q[fair_watch_core].delete();
      drain();
      fair_flood.delete();
    endtask

    // Report the phase's figures and check that the flood took place
    static function void fair_report(string phase, bit snoop_flood, ref longint req_longest, ref longint snp_longest);
      $display("[%0d] %s: %0d requests, longest %0d cycles (%s)", cycle, phase, fair_req_count, fair_req_worst,
               fair_req_worst_what);
      $display("[%0d] %s: %0d snoops, %0d of the flood lines, longest %0d counted cycles (%s), longest before L1 delays %0d",
               cycle, phase, fair_snp_count, fair_flood_snoops, fair_snp_worst, fair_snp_worst_what, fair_snp_raw_worst);
      if (snoop_flood)
        $display("[%0d] %s: core %0d sent %0d requests to the set, longest %0d cycles (%s), %0d of them met a snoop of the set",
                 cycle, phase, fair_watch_core, fair_watch_count, fair_watch_worst, fair_watch_worst_what, fair_watch_met);
      else
        $display("[%0d] %s: %0d of the snoops met a request of another core to the set", cycle, phase, fair_snp_met);
      if (fair_req_worst > req_longest) req_longest = fair_req_worst;
      if (fair_snp_worst > snp_longest) snp_longest = fair_snp_worst;

      // Check that every request and snoop was answered
      for (int c = 0; c < NUM_CORES; c++)
        for (int t = 0; t < NUM_TXN; t++)
          if (fair_req[c][t].open)
            fail($sformatf("%s: core %0d txn %0d %s of line %h, accepted at cycle %0d, has no response", phase, c, t,
                           fair_op_name(fair_req[c][t].opcode), fair_req[c][t].addr, fair_req[c][t].accepted));
      foreach (fair_snp[id])
        fail($sformatf("%s: snoop %0d of line %h, sent at cycle %0d, has no answer", phase, id, fair_snp[id].addr,
                       fair_snp[id].start));

      // Check that the flood put the set under the pressure it names
      if (fair_flood_snoops < 100) fail($sformatf("%s: only %0d snoops of the flood lines", phase, fair_flood_snoops));
      if (snoop_flood && (fair_watch_count < 50 || 4 * fair_watch_met < fair_watch_count))
        fail($sformatf("%s: core %0d sent %0d requests to the set, of which %0d met a snoop", phase, fair_watch_core,
                       fair_watch_count, fair_watch_met));
      if (!snoop_flood && 4 * fair_snp_met < fair_snp_count)
        fail($sformatf("%s: only %0d of %0d snoops met a request of another core to the set", phase, fair_snp_met,
                       fair_snp_count));
    endfunction

    // Snoop flood against a waiting request
    // Every other core keeps its own lines of one set in E or M, and the home node snoops each line away as soon as
    // the fill's COMP_ACK lets it, while the watched core loads and drops other lines of the set.
    static task fair_snoop_phase(string phase, int cycles, ref longint req_longest, ref longint snp_longest);
      addr_t watched[$];
      int per_core;
      int tag;
      longint alone;
      per_core = (NUM_WAYS - 2) / (NUM_CORES - 1);
      if (per_core < 1) per_core = 1;
      if (per_core > 4) per_core = 4;
      tag = 100;
      for (int i = 0; i < 2; i++) watched.push_back(make_addr(fair_bank, fair_set, 200 + i));

      // Time the watched core's requests alone first, once its lines are in the L2
      fair_watch_ops(watched, 2);
      wait_idle();
      fair_clear();
      fair_watch_ops(watched, 12);
      wait_idle();
      alone = fair_watch_worst;
      $display("[%0d] %s: core %0d's requests to the set take up to %0d cycles alone", cycle, phase, fair_watch_core,
               alone);
      fair_clear();

      load_pct = 30;
      partial_pct = 0;
      upgrade_pct = 100;
      issue_pct = 100;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (c == fair_watch_core) continue;
        pool[c].delete();
        for (int i = 0; i < per_core; i++) begin
          pool[c].push_back(make_addr(fair_bank, fair_set, tag));
          fair_flood[make_addr(fair_bank, fair_set, tag)] = 1;
          tag++;
        end
        ops_left[c] = 1000000;
      end
      $display("[%0d] %s: bank %0d set %0d, %0d cores with %0d lines each under snoops, core %0d on lines %h and %h",
               cycle, phase, fair_bank, fair_set, NUM_CORES - 1, per_core, fair_watch_core, watched[0], watched[1]);
      fair_run(phase, cycles, watched, 0);
      fair_report(phase, 1, req_longest, snp_longest);
    endtask

    // Request flood against a snoop
    // The watched core keeps two lines of the set in M and the home node snoops each away as soon as it may, while
    // every other core loads, stores and drops lines of the same set, more of them than the set has ways. The other
    // cores also take the snooped lines now and then, so that a snoop can meet a probe phase or a completion on its
    // own line.
    static task fair_request_phase(string phase, int cycles, ref longint req_longest, ref longint snp_longest);
      addr_t owned[$];
      addr_t shared[$];
      int per_core;
      fair_clear();
      per_core = (NUM_WAYS + 4) / (NUM_CORES - 1);
      if (per_core < 2) per_core = 2;
      for (int i = 0; i < 2; i++) begin
        owned.push_back(make_addr(fair_bank, fair_set, 300 + i));
        fair_flood[owned[i]] = 1;
        shared.push_back(make_addr(fair_bank, fair_set, 310 + i));
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        if (c == fair_watch_core) continue;
        pool[c] = shared;
        foreach (owned[i]) pool[c].push_back(owned[i]);
        for (int i = 0; i < per_core; i++) pool[c].push_back(make_addr(fair_bank, fair_set, 400 + 20 * c + i));
        ops_left[c] = 1000000;
      end
      load_pct = 50;
      partial_pct = 10;
      upgrade_pct = 70;
      issue_pct = 100;
      $display("[%0d] %s: bank %0d set %0d, %0d cores on %0d lines each, core %0d owns lines %h and %h under snoops",
               cycle, phase, fair_bank, fair_set, NUM_CORES - 1, per_core + 4, fair_watch_core, owned[0], owned[1]);
      fair_run(phase, cycles, owned, 1);
      fair_report(phase, 0, req_longest, snp_longest);
    endtask

    // Set the run up and print the test's longest waits
    static task fair_start();
      reset_dut();
      log_events = 0;
      set_backpressure(100);
      home_grant_e = 100;
      evict_mode = 1;
      fair_watch_core = 0;
      fair_shared_pct = 30;
      fair_bank = int'(seed % NUM_BANKS);
      fair_set = int'((37 + 11 * seed) % SETS_PER_BANK);
      fair_on = 1;
    endtask

    static function void fair_finish(longint req_longest, longint snp_longest);
      fair_on = 0;
      $display("longest request wait %0d cycles", req_longest);
      $display("longest snoop wait %0d cycles", snp_longest);
      $display("FIGURE %s: longest request wait %0d cycles (bound %0d), longest snoop wait %0d cycles (bound %0d)",
               test_name, req_longest, RESPONSE_BOUND, snp_longest, SNOOP_BOUND);
    endfunction

    static task test_fair_snoop_flood();
      longint req_longest;
      longint snp_longest;
      req_longest = 0;
      snp_longest = 0;
      fair_start();
      fair_snoop_phase("snoop flood", 20000, req_longest, snp_longest);
      fair_finish(req_longest, snp_longest);
    endtask

    static task test_fair_request_flood();
      longint req_longest;
      longint snp_longest;
      req_longest = 0;
      snp_longest = 0;
      fair_start();
      fair_request_phase("request flood", 20000, req_longest, snp_longest);
      fair_finish(req_longest, snp_longest);
    endtask

    static task test_fair_flood_stalls();
      longint req_longest;
      longint snp_longest;
      req_longest = 0;
      snp_longest = 0;
      fair_start();
      fair_l1_stalls(1);
      fair_snoop_phase("snoop flood, L1 stalls", 15000, req_longest, snp_longest);
      fair_l1_stalls(1);
      fair_request_phase("request flood, L1 stalls", 15000, req_longest, snp_longest);
      fair_l1_stalls(0);
      fair_finish(req_longest, snp_longest);
    endtask

    // Run a test of this group, or return 0 when the name is not one of them
    static task run(string name, output bit found);
      found = 1;
      case (name)
        "fair_snoop_flood": test_fair_snoop_flood();
        "fair_request_flood": test_fair_request_flood();
        "fair_flood_stalls": test_fair_flood_stalls();
        default: found = 0;
      endcase
    endtask
  endclass

  // Find the test in this group
  task automatic run_test_fair(string name, output bit found);
    lt_tests_fair::run(name, found);
  endtask
