// Top-level tests: directed races at known holes

  // Port monitors of this group
  longint cov_fill_beat0;
  longint cov_req_blocked[MAX_CORES];
  longint cov_snp_blocked;
  int cov_wait_run[STALL_CHANNELS];
  int cov_wait_longest[STALL_CHANNELS];

  function automatic void cov_wait_step(int channel, bit waiting);
    if (!waiting) begin
      cov_wait_run[channel] = 0;
      return;
    end
    cov_wait_run[channel]++;
    if (cov_wait_run[channel] > cov_wait_longest[channel]) cov_wait_longest[channel] = cov_wait_run[channel];
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (fab_up_valid && fab_up_ready && fab_up_data_valid && !fab_up_beat) cov_fill_beat0 = cycle;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_req_valid[c] && !core_req_ready[c]) cov_req_blocked[c]++;
        cov_wait_step(STALL_RSP + c, core_rsp_valid[c] && !core_rsp_ready[c]);
        cov_wait_step(STALL_PRB + c, core_prb_valid[c] && !core_prb_ready[c]);
      end
      cov_wait_step(STALL_FREQ, fab_req_valid && !fab_req_ready);
      cov_wait_step(STALL_SRSP, fab_srsp_valid && !fab_srsp_ready);
      cov_wait_step(STALL_DN, fab_dn_valid && !fab_dn_ready);
      if (fab_snp_valid && !fab_snp_ready) cov_snp_blocked++;
    end
  end

  // Port history of the directory-error and snoop-hold tests
  // Requests are timed from their first REQ transfer to their last response transfer, and snoops from FSNP to
  // their answer on FSRSP. A snoop's time leaves out the cycles in which a core with an open request to its line
  // holds RSP ready low against an offered response, because those cycles are the L1's delay.
  localparam int PT_PROBE = 0;
  localparam int PT_GRANT = 1;
  localparam int PT_ACK = 2;
  localparam int PT_SNOOP = 3;

  typedef struct {
    addr_t addr;
    int opcode;
    longint accepted;
    bit open;
  } pt_req_t;

  typedef struct {
    longint cycle;
    int core;
    int kind;
    int opcode;
    longint accepted;
  } pt_event_t;

  bit pt_on;
  pt_req_t pt_req[MAX_CORES][NUM_TXN];
  pt_event_t pt_line[addr_t][$];
  longint pt_snp_start[int];
  addr_t pt_snp_addr[int];
  longint pt_snp_excused[int];
  longint pt_rsp_worst;
  longint pt_snp_worst;
  longint pt_rsp_count;
  longint pt_snp_count;

  function automatic void pt_record(addr_t a, int core, int kind, int opcode, longint accepted);
    pt_event_t entry;
    entry.cycle = cycle;
    entry.core = core;
    entry.kind = kind;
    entry.opcode = opcode;
    entry.accepted = accepted;
    pt_line[a].push_back(entry);
  endfunction

  function automatic void pt_close(int core, int txn, int kind);
    longint taken;
    if (!pt_req[core][txn].open) return;
    pt_req[core][txn].open = 0;
    taken = cycle - pt_req[core][txn].accepted;
    pt_rsp_count++;
    if (taken > pt_rsp_worst) pt_rsp_worst = taken;
    if (taken > RESPONSE_BOUND)
      fail($sformatf("core %0d txn %0d on line %h took %0d cycles from acceptance to its response, above %0d", core, txn,
                     pt_req[core][txn].addr, taken, RESPONSE_BOUND));
    pt_record(pt_req[core][txn].addr, core, kind, pt_req[core][txn].opcode, pt_req[core][txn].accepted);
  endfunction

  function automatic bit pt_rsp_held(addr_t a, logic [NUM_CORES-1:0] held);
    for (int c = 0; c < NUM_CORES; c++)
      if (held[c])
        for (int t = 0; t < NUM_TXN; t++)
          if (pt_req[c][t].open && pt_req[c][t].addr == a) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < MAX_CORES; c++)
        for (int t = 0; t < NUM_TXN; t++) pt_req[c][t].open = 0;
      pt_snp_start.delete();
      pt_snp_addr.delete();
      pt_snp_excused.delete();
    end else if (pt_on) begin
      // Requests, responses and probes of every core
      for (int c = 0; c < NUM_CORES; c++) begin
        int txn;
        int opcode;
        if (core_req_valid[c] && core_req_ready[c]) begin
          txn = int'(core_req_txn_id[c*TXN_W +: TXN_W]);
          opcode = int'(core_req_opcode[c*REQ_OP_W +: REQ_OP_W]);
          if (opcode != OP_WRITE_BACK || !core_req_beat[c]) begin
            pt_req[c][txn].addr = core_req_addr[c*LA_W +: LA_W];
            pt_req[c][txn].opcode = opcode;
            pt_req[c][txn].accepted = cycle;
            pt_req[c][txn].open = 1;
          end
        end
        if (core_rsp_valid[c] && core_rsp_ready[c]) begin
          if (core_rsp_data_valid[c] && core_rsp_beat[c]) pt_close(c, int'(core_rsp_txn_id[c*TXN_W +: TXN_W]), PT_GRANT);
          if (core_rsp_ack_valid[c]) begin
            txn = int'(core_rsp_ack_txn_id[c*TXN_W +: TXN_W]);
            pt_close(c, txn, (pt_req[c][txn].opcode == OP_UPGRADE) ? PT_GRANT : PT_ACK);
          end
        end
        if (core_prb_valid[c] && core_prb_ready[c])
          pt_record(core_prb_addr[c*LA_W +: LA_W], c, PT_PROBE, int'(core_prb_type[c]), cycle);
      end

      // Snoops and their answers
      foreach (pt_snp_start[id]) if (pt_rsp_held(pt_snp_addr[id], core_rsp_valid & ~core_rsp_ready)) pt_snp_excused[id]++;
      if (fab_srsp_valid && fab_srsp_ready && fab_srsp_kind == FSRSP_SNP_RESP && pt_snp_start.exists(int'(fab_srsp_id))) begin
        int id;
        longint taken;
        id = int'(fab_srsp_id);
        taken = cycle - pt_snp_start[id] - pt_snp_excused[id];
        pt_snp_count++;
        if (taken > pt_snp_worst) pt_snp_worst = taken;
        if (taken > SNOOP_BOUND)
          fail($sformatf("snoop %0d of line %h answered after %0d cycles, above %0d", id, pt_snp_addr[id], taken,
                         SNOOP_BOUND));
        pt_record(pt_snp_addr[id], -1, PT_SNOOP, 0, pt_snp_start[id]);
        pt_snp_start.delete(id);
        pt_snp_addr.delete(id);
        pt_snp_excused.delete(id);
      end
      if (fab_snp_valid && fab_snp_ready) begin
        pt_snp_start[int'(fab_snp_id)] = cycle;
        pt_snp_addr[int'(fab_snp_id)] = fab_snp_addr;
        pt_snp_excused[int'(fab_snp_id)] = 0;
      end
    end
  end

  // Read responses of one watched line, with the cycle each read was accepted
  bit osp_on;
  addr_t osp_line;
  longint osp_issued[MAX_CORES][NUM_TXN];
  addr_t osp_addr[MAX_CORES][NUM_TXN];
  line_t osp_low[MAX_CORES];
  line_t osp_data[$];
  int osp_core[$];
  longint osp_from[$];
  longint osp_to[$];

  always @(posedge clk) begin
    if (rst_n && osp_on) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        int txn;
        if (core_req_valid[c] && core_req_ready[c]) begin
          txn = int'(core_req_txn_id[c*TXN_W +: TXN_W]);
          osp_addr[c][txn] = core_req_addr[c*LA_W +: LA_W];
          osp_issued[c][txn] = cycle;
        end
        if (core_rsp_valid[c] && core_rsp_ready[c] && core_rsp_data_valid[c]) begin
          txn = int'(core_rsp_txn_id[c*TXN_W +: TXN_W]);
          if (osp_addr[c][txn] == osp_line && !core_rsp_beat[c])
            osp_low[c][255:0] = core_rsp_data[c*BEAT_W +: BEAT_W];
          if (osp_addr[c][txn] == osp_line && core_rsp_beat[c]) begin
            osp_data.push_back({core_rsp_data[c*BEAT_W +: BEAT_W], osp_low[c][255:0]});
            osp_core.push_back(c);
            osp_from.push_back(osp_issued[c][txn]);
            osp_to.push_back(cycle);
          end
        end
      end
    end
  end

  // Kinds of line that a directory error of the random test is placed in
  localparam int DBR_WRITE_BACK = 0;
  localparam int DBR_EVICT = 1;
  localparam int DBR_UPGRADE = 2;
  localparam int DBR_READ = 3;
  localparam int DBR_MISS = 4;
  localparam int DBR_M = 5;
  localparam int DBR_E = 6;
  localparam int DBR_S = 7;
  localparam int DBR_L2 = 8;
  localparam int DBR_KINDS = 9;

  typedef struct {
    int inj;
    addr_t addr;
    int kind;
    longint cycle;
    bit moved;
  } dbr_t;

  dbr_t dbr_list[$];
  int dbr_kind_count[DBR_KINDS];

  // Rise of irq_err, which the recovery tests take as the cycle in which an error was logged
  longint rec_irq_rise = -1;
  bit rec_irq_was;

  always @(posedge clk) begin
    if (rst_n && irq_err && !rec_irq_was) rec_irq_rise = cycle;
    rec_irq_was = rst_n && irq_err;
  end

  // Tell whether the home node holds the latest value of a line
  function automatic bit rec_home_current(addr_t a);
    line_t value;
    lpoison_t poison;
    value = ref_model.latest(a, poison);
    return home.model.mem.exists(a) && home.model.mem[a] == value;
  endfunction

  // Request kinds of the races below
  localparam int COV_LOAD = 0;
  localparam int COV_STORE = 1;
  localparam int COV_PARTIAL = 2;
  localparam int COV_UPGRADE = 3;

  // Passes held behind a snoop in its probe phase
  localparam int HOLD_CLEAN_ADDR = 0;
  localparam int HOLD_CLEAN_SETWAY = 1;
  localparam int HOLD_CLEAN_L1 = 2;
  localparam int HOLD_CLEAN_INV = 3;
  localparam int HOLD_CLEAN_SNOOPED = 4;
  localparam int HOLD_SCRUB = 5;

  // Kinds of miss that a reset meets, and the resets counted by the phase they met
  localparam int RESET_LOAD = 0;
  localparam int RESET_STORE = 1;
  localparam int RESET_PARTIAL = 2;
  localparam int RESET_EVICT = 3;

  int reset_phase_hits[string];

  // First accesses that find an error
  localparam int FINDER_SNP_INV = 0;
  localparam int FINDER_SNP_SHARED = 1;
  localparam int FINDER_CLEAN_ADDR = 2;
  localparam int FINDER_CLEAN_SETWAY = 3;

  // Tests are static methods, so that Verilator builds each as a function of its own instead of
  // inlining every test into the one process that calls run_test
  class lt_tests_cov extends lt_tb_steps;
    // Request helpers
    static function string cov_kind_name(int kind);
      case (kind)
        COV_LOAD: return "RD_SHARED";
        COV_STORE: return "RD_UNIQUE";
        COV_PARTIAL: return "WRITE_PARTIAL";
        default: return "UPGRADE";
      endcase
    endfunction

    static function void cov_issue(int core, int kind, addr_t a);
      case (kind)
        COV_LOAD: load(core, a);
        COV_STORE: store(core, a);
        COV_PARTIAL: partial(core, a, 64'h0000_0000_00ff_ff00);
        default: upgrade(core, a);
      endcase
    endfunction

    // Count the responses to one core's requests on a line since a cycle
    static function int cov_responses(addr_t a, int core, longint after);
      return count_since("RSP_DATA", a, core, after) + count_since("RSP_ACK", a, core, after);
    endfunction

    static function longint cov_first_read(addr_t a, longint after);
      longint shared_at;
      longint unique_at;
      shared_at = event_cycle("READ_SHARED", a, -1, after);
      unique_at = event_cycle("READ_UNIQUE", a, -1, after);
      if (shared_at < 0) return unique_at;
      if (unique_at < 0) return shared_at;
      return (shared_at < unique_at) ? shared_at : unique_at;
    endfunction


    // WBB release in the cycle of a lookup

    // Send a request to a line whose dirty victim waits in the WBB for its COMP, at a chosen distance from the COMP.
    // The sweep aims at the cycle in which the COMP frees the entry while the request's lookup matches it. Which
    // offset reaches that cycle is seen in coverage only, so every case checks the outcome the specification gives:
    // the request waits for the entry, misses after the WRITE_BACK has completed, and gets one response.
    // With hold set, offset is the cycle of the request's release minus the cycle of the COMP's release. Without it,
    // the home node sends the COMP comp_delay cycles after the WRITE_BACK, and the request is issued offset cycles
    // after the WRITE_BACK transfer.
    static task wbb_release_case(int index, int kind, bit hold, int offset, int comp_delay, output longint seen);
      addr_t x;
      addr_t y;
      int bank;
      int set;
      longint start;
      longint comp_at;
      longint read_at;
      longint req_at;
      bank = index % NUM_BANKS;
      set = (3 + 7 * index) % SETS_PER_BANK;
      x = make_addr(bank, set, 100 + 2 * index);
      y = make_addr(bank, set, 101 + 2 * index);

      // Leave the line dirty in the L2 alone
      store(0, x);
      flush(0, x);
      wait_idle();

      // Evict it through partition 0's single way
      home_comp_delay = hold ? 8 : comp_delay;
      start = cycle;
      if (hold) comp_hold[x] = 1;
      load(0, y);
      wait_event("WRITE_BACK", x, -1, start);
      if (hold) begin
        wait_cycles(24);
        req_hold[1] = 1;
        cov_issue(1, kind, x);
        wait_cycles(4);
        if (offset >= 0) begin
          comp_hold.delete(x);
          wait_cycles(offset);
          req_hold[1] = 0;
        end else begin
          req_hold[1] = 0;
          wait_cycles(-offset);
          comp_hold.delete(x);
        end
      end else begin
        wait_cycles(offset);
        cov_issue(1, kind, x);
      end
      wait_idle();
      home_comp_delay = 8;

      // Check the order at the home node and the response
      comp_at = event_cycle("COMP", x, -1, start);
      read_at = cov_first_read(x, start);
      req_at = event_cycle("REQ", x, 1, start);
      seen = req_at - comp_at;
      expect_int(count_since("COMP", x, -1, start), 1, $sformatf("COMPs of the WRITE_BACK of line %h", x));
      expect_int(count_since("READ_SHARED", x, -1, start) + count_since("READ_UNIQUE", x, -1, start), 1,
                 $sformatf("fabric reads of line %h after its eviction", x));
      expect_true(read_at > comp_at, $sformatf("the read of line %h reaches the home node after the COMP of its WRITE_BACK", x));
      expect_int(cov_responses(x, 1, start), 1, $sformatf("responses to the %s of core 1", cov_kind_name(kind)));
      if (kind != COV_LOAD) begin
        load(0, x);
        wait_idle();
      end
    endtask

    static task test_wbb_release_sweep();
      longint seen;
      longint low;
      longint high;
      int index;
      reset_dut();
      set_backpressure(100);
      one_way(1);
      index = 0;
      low = OPEN;
      high = -OPEN;

      // Release the held COMP and the held request at every distance in the window
      for (int offset = -14; offset <= 8; offset++) begin
        for (int kind = COV_LOAD; kind <= COV_PARTIAL; kind++) begin
          wbb_release_case(index, kind, 1, offset, 0, seen);
          if (seen < low) low = seen;
          if (seen > high) high = seen;
          index++;
        end
        $display("[%0d] held release, offset %0d done", cycle, offset);
      end
      $display("[%0d] held releases: request transfer %0d to %0d cycles from the COMP", cycle, low, high);

      // Sweep the home node's COMP delay against the issue cycle of the request
      low = OPEN;
      high = -OPEN;
      for (int comp_delay = 0; comp_delay <= 12; comp_delay += 4) begin
        for (int issue = 0; issue <= 12; issue++) begin
          wbb_release_case(index, issue % 3, 0, issue, comp_delay, seen);
          if (seen < low) low = seen;
          if (seen > high) high = seen;
          index++;
        end
        $display("[%0d] COMP delay %0d done", cycle, comp_delay);
      end
      $display("[%0d] COMP delay sweep: request transfer %0d to %0d cycles from the COMP, %0d cases in all", cycle,
               low, high, index);
    endtask


    // Directory double-bit error and a snoop during an upgrading miss

    // Hold a line in S in three cores, give its directory entry a double-bit error, and race a unique request of one
    // holder against a peer transaction that the home node serves while the READ_UNIQUE waits there. A peer store
    // takes the S copy with SNP_INV. A peer read takes no snoop, because home-node duty 9 allows SNP_SHARED only for
    // a line this L2 owns, so the race of SNP_SHARED with the S copy of an upgrade cannot be reached. The error is
    // there at the request's lookup, or with at_snoop set only from the snoop's lookup on. The fill is held until
    // the log has been read, which tells whether a lookup found the error before the fill or the completion pass
    // found it. In the first case every core must be probed, and in the second only the other holders, by the MSHR
    // itself.
    static task dir_dbe_race_case(int index, int kind, bit snoop_inv, bit at_snoop);
      addr_t x;
      int bank;
      int set;
      int way;
      int requester;
      int holders[3];
      longint start;
      longint answer_at;
      bit early;
      string what;
      bank = index % NUM_BANKS;
      set = (40 + 5 * index) % SETS_PER_BANK;
      x = make_addr(bank, set, 200 + index);
      requester = index % NUM_CORES;
      for (int i = 0; i < 3; i++) holders[i] = (requester + i) % NUM_CORES;
      what = $sformatf("%s of core %0d against %s, error found by the %s", cov_kind_name(kind), requester,
                       snoop_inv ? "SNP_INV" : "a peer read without a snoop", at_snoop ? "snoop" : "request");

      // Share the line, with the home node granting S
      home_grant_e = 0;
      evict_mode = 0;
      for (int i = 0; i < 3; i++) load(holders[i], x);
      wait_idle();
      must_find_way(x, way);

      // Drop the requester's copy silently for the requests that start from I
      if (kind != COV_UPGRADE) begin
        flush(requester, x);
        wait_idle();
      end

      // Put the peer transaction ahead of the READ_UNIQUE at the home node
      snoop_first[x] = snoop_inv ? 1 : 2;
      peer_read_snoop_pct = 0;
      peer_snoop_delay = at_snoop ? 40 : 0;
      if (!at_snoop) flip_code_pair(ARR_DIR, bank, set, way, 0, DIR_PRES_LSB, DIR_PRES_LSB + 1);
      start = cycle;
      fill_hold[x] = 1;
      cov_issue(requester, kind, x);
      wait_event("READ_UNIQUE", x, -1, start);
      if (at_snoop) flip_code_pair(ARR_DIR, bank, set, way, 0, DIR_PRES_LSB, DIR_PRES_LSB + 1);

      // Read the log between the snoop answer, or the peer read, and the fill
      wait_event(snoop_inv ? "SNP_RESP" : "PEER", x, -1, start);
      wait_cycles(60);
      errlog_poll();
      early = log_entries.size() > 0;
      fill_hold.delete(x);
      wait_idle();
      peer_snoop_delay = 0;
      peer_read_snoop_pct = 20;
      home_grant_e = 50;

      // Check the snoop answer and the probes it needed, or that the peer read went without a snoop
      answer_at = event_cycle(snoop_inv ? "SNP_RESP" : "PEER", x, -1, start);
      expect_int(count_since("SNP_INV", x, -1, start), snoop_inv ? 1 : 0, {what, ": SNP_INVs sent"});
      expect_int(count_since("SNP_SHARED", x, -1, start), 0, {what, ": SNP_SHAREDs sent"});
      expect_int(count_since("SNP_RESP", x, -1, start), snoop_inv ? 1 : 0, {what, ": snoop answers"});
      if (snoop_inv) expect_int(event_value_since("SNP_RESP", x, -1, start), 0, {what, ": snoop answer (I without data)"});
      expect_true(answer_at >= 0 && answer_at < event_cycle("FILL", x, -1, start),
                  {what, snoop_inv ? ": snoop answered before the fill" : ": peer read served before the fill"});
      if (!at_snoop || snoop_inv) expect_true(early, {what, ": error logged before the fill"});
      for (int c = 0; c < NUM_CORES; c++) begin
        if (early)
          expect_true(count_since("PRB", x, c, start) >= 1, $sformatf("%s: core %0d probed for the line", what, c));
        if (snoop_inv)
          expect_true(event_cycle("PRB", x, c, start) >= 0 && event_cycle("PRB", x, c, start) < answer_at
                      && event_value_since("PRB", x, c, start) == PRB_INVALIDATE,
                      $sformatf("%s: core %0d invalidated before the snoop answer", what, c));
      end

      // Check the response and the final L1 states
      expect_int(cov_responses(x, requester, start), 1, {what, ": responses to the requester"});
      if (kind == COV_UPGRADE && snoop_inv) begin
        expect_int(count_since("RSP_DATA", x, requester, start), 1, {what, ": data responses to the UPGRADE"});
        expect_int(count_since("RSP_ACK", x, requester, start), 0, {what, ": acks to the UPGRADE"});
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        int want;
        want = (c == requester && kind != COV_PARTIAL) ? ST_M : ST_I;
        expect_int(ref_model.l1_of(x, c), want, $sformatf("%s: final L1 state of core %0d", what, c));
      end

      // Read the line everywhere and check the log entry
      for (int c = 0; c < NUM_CORES; c++) load(c, x);
      wait_idle();
      errlog_collect(1);
      wait_cycles(200);
      errlog_poll();
      expect_log(ERR_UE_RECOVERED, ARR_DIR, bank, set, way, 0);
      expect_log_empty();
      $display("[%0d] %s: answered at cycle %0d, error logged %s the fill", cycle, what, answer_at,
               early ? "before" : "after");
    endtask

    static function int event_value_since(string kind, addr_t a, int core, longint after);
      foreach (events[i])
        if (events[i].kind == kind && events[i].addr == a && (core < 0 || events[i].core == core) && events[i].cycle >= after)
          return events[i].value;
      return -1;
    endfunction

    // Run the error found by the request against SNP_INV and against a peer read, and the error found by the SNP_INV
    // lookup. With shared_lookup set the error comes while the READ_UNIQUE waits behind a peer read, which takes no
    // snoop, so the completion pass finds it where a SNP_SHARED lookup once did.
    static task test_dir_dbe_upgrade_snoop(bit shared_lookup);
      int index;
      reset_dut();
      index = shared_lookup ? 9 : 0;
      for (int at_snoop = 0; at_snoop < 2; at_snoop++)
        for (int snoop_inv = 1; snoop_inv >= 0; snoop_inv--)
          if (((at_snoop != 0) && (snoop_inv == 0)) == shared_lookup)
            for (int kind = COV_STORE; kind <= COV_UPGRADE; kind++) begin
              dir_dbe_race_case(index, kind, snoop_inv != 0, at_snoop != 0);
              index++;
            end
    endtask


    // Maintenance and scrub passes behind a snoop in its probe phase


    static function string hold_name(int kind);
      case (kind)
        HOLD_CLEAN_ADDR: return "clean by address";
        HOLD_CLEAN_SETWAY: return "clean by set/way";
        HOLD_CLEAN_L1: return "clean by address of an L1 M line";
        HOLD_CLEAN_INV: return "clean-invalidate by address";
        HOLD_CLEAN_SNOOPED: return "clean by address of the snooped line";
        default: return "patrol scrub";
      endcase
    endfunction

    // Hold core 1's probe ack of an M line under a fabric snoop, and run a maintenance command or the scrubber on
    // another line of the same set while the snoop waits
    static task snoop_hold_case(int index, int kind, bit snoop_inv, int delay);
      addr_t x;
      addr_t z;
      int bank;
      int set;
      int way;
      int owner;
      int writebacks;
      int want_writebacks;
      int reads_before;
      longint start;
      string what;
      bank = index % NUM_BANKS;
      set = (60 + 3 * index) % SETS_PER_BANK;
      x = make_addr(bank, set, 300 + 2 * index);
      z = make_addr(bank, set, 301 + 2 * index);
      owner = 2 % NUM_CORES;
      what = $sformatf("%s beside %s", hold_name(kind), snoop_inv ? "SNP_INV" : "SNP_SHARED");

      // Make core 1 the M holder of the snooped line, and the other line M in an L1 or in the L2 alone
      home_grant_e = 100;
      evict_mode = 1;
      store(1, x);
      store(owner, z);
      wait_idle();
      if (kind != HOLD_CLEAN_L1) begin
        flush(owner, z);
        wait_idle();
      end
      must_find_way(z, way);
      if (kind == HOLD_SCRUB) flip_code(ARR_DATA, bank, set, way, 2, 11);

      // Start the snoop and wait until its probe reaches core 1
      pack_delay[1] = delay;
      start = cycle;
      peer(snoop_inv ? PEER_WRITE : PEER_READ, x);
      wait_event("PRB", x, 1, start);

      // Start the maintenance or the scrubber while the ack is held
      case (kind)
        HOLD_CLEAN_SETWAY: begin
          lt_tests_maint::mnt_set_setway(bank, set, way);
          lt_tests_maint::mnt_start(MAINT_CLEAN_SETWAY);
        end
        HOLD_CLEAN_INV: begin
          lt_tests_maint::mnt_set_addr(z);
          lt_tests_maint::mnt_start(MAINT_CLEAN_INV_ADDR);
        end
        HOLD_CLEAN_SNOOPED: begin
          lt_tests_maint::mnt_set_addr(x);
          lt_tests_maint::mnt_start(MAINT_CLEAN_ADDR);
        end
        HOLD_SCRUB: reg_write(REG_SCRUB_CTRL, (1 << SCRUB_EN_BIT) | (1 << SCRUB_INTERVAL_LSB));
        default: begin
          lt_tests_maint::mnt_set_addr(z);
          lt_tests_maint::mnt_start(MAINT_CLEAN_ADDR);
        end
      endcase
      expect_int(count_since("SNP_RESP", x, -1, start), 0, {what, ": snoop answers before the held ack"});

      // Wait for the command, or for the scrubber to log the error it corrects
      if (kind == HOLD_SCRUB) begin
        errlog_collect(1, 4 * SETS_PER_BANK * NUM_WAYS + 4000);
        reg_write(REG_SCRUB_CTRL, 1 << SCRUB_INTERVAL_LSB);
        wait_cycles(100);
        errlog_poll();
        expect_log(ERR_CORRECTABLE, ARR_DATA, bank, set, way, 2);
        expect_log_empty();
      end else begin
        lt_tests_maint::mnt_wait_done(writebacks, what, 4 * delay + 20000);
        want_writebacks = (kind == HOLD_CLEAN_SNOOPED) ? 0 : 1;
        expect_int(writebacks, want_writebacks, {what, ": MAINT_STATUS.WRITEBACKS"});
      end
      pack_delay[1] = 0;
      wait_idle();

      // Check the snoop answer and the data of both lines
      expect_int(event_value_since("SNP_RESP", x, -1, start), snoop_inv ? 2 : 3,
                 {what, snoop_inv ? ": snoop answer (I with data)" : ": snoop answer (S with data)"});
      case (kind)
        HOLD_CLEAN_INV: begin
          expect_int(count_since("WRITE_BACK", z, -1, start), 1, {what, ": WRITE_BACKs of the other line"});
          lt_tests_maint::mnt_check_removed(z, what);
        end
        HOLD_CLEAN_ADDR, HOLD_CLEAN_SETWAY, HOLD_CLEAN_L1: begin
          expect_int(count_since("WRITE_CLEAN", z, -1, start), 1, {what, ": WRITE_CLEANs of the other line"});
          expect_true(!lt_tests_maint::mnt_dirty(z), {what, ": memory holds the cleaned line"});
          line_way(z, way);
          expect_true(way >= 0, {what, ": the cleaned line stays in the L2"});
        end
        default: ;
      endcase
      reads_before = count_since("READ_SHARED", z, -1, start) + count_since("READ_UNIQUE", z, -1, start);
      load(3 % NUM_CORES, z);
      load(0, x);
      wait_idle();
      if (kind == HOLD_CLEAN_INV)
        expect_int(count_since("READ_SHARED", z, -1, start) - reads_before, 1, {what, ": the removed line misses"});
      else if (kind != HOLD_CLEAN_SNOOPED && kind != HOLD_SCRUB)
        expect_int(count_since("READ_SHARED", z, -1, start) - reads_before, 0, {what, ": the cleaned line hits"});
      $display("[%0d] %s: snoop answered at cycle %0d, %0d cycles after the probe", cycle, what,
               event_cycle("SNP_RESP", x, -1, start), event_cycle("SNP_RESP", x, -1, start) - event_cycle("PRB", x, 1, start));
    endtask

    static task test_maint_snoop_probe();
      int index;
      reset_dut();
      mnt_check_writes = 1;
      index = 0;
      for (int kind = HOLD_CLEAN_ADDR; kind <= HOLD_SCRUB; kind++)
        for (int snoop_inv = 1; snoop_inv >= 0; snoop_inv--) begin
          snoop_hold_case(index, kind, snoop_inv != 0, 300);
          index++;
        end
    endtask

    // Time a clean of a line from the start command to its WRITE_CLEAN, alone and beside a snoop whose probe ack is
    // held for a while on another line of the set. The pass waits at T0 in both cases for at most the specification's
    // 16 cycles, so the two times may differ by no more than that.
    static task snoop_bound_case(int index, bit by_setway, bit race, output longint taken);
      addr_t x;
      addr_t z;
      int bank;
      int set;
      int way;
      int writebacks;
      longint start;
      longint command_at;
      bank = index % NUM_BANKS;
      set = (90 + 3 * index) % SETS_PER_BANK;
      x = make_addr(bank, set, 400 + 2 * index);
      z = make_addr(bank, set, 401 + 2 * index);
      store(1, x);
      store(0, z);
      wait_idle();
      flush(0, z);
      wait_idle();
      must_find_way(z, way);
      if (by_setway) lt_tests_maint::mnt_set_setway(bank, set, way);
      else lt_tests_maint::mnt_set_addr(z);
      start = cycle;
      if (race) begin
        pack_delay[1] = 300;
        peer(PEER_WRITE, x);
        wait_event("PRB", x, 1, start);
      end
      command_at = cycle;
      lt_tests_maint::mnt_start(by_setway ? MAINT_CLEAN_SETWAY : MAINT_CLEAN_ADDR);
      wait_event("WRITE_CLEAN", z, -1, start, 3000);
      taken = event_cycle("WRITE_CLEAN", z, -1, start) - command_at;
      lt_tests_maint::mnt_wait_done(writebacks, "timed clean", 20000);
      pack_delay[1] = 0;
      wait_idle();
    endtask

    static task test_maint_snoop_bound();
      longint alone;
      longint beside;
      reset_dut();
      set_backpressure(100);
      home_grant_e = 100;
      evict_mode = 1;
      for (int by_setway = 0; by_setway < 2; by_setway++) begin
        snoop_bound_case(2 * by_setway, by_setway != 0, 0, alone);
        snoop_bound_case(2 * by_setway + 1, by_setway != 0, 1, beside);
        $display("[%0d] clean by %s: WRITE_CLEAN %0d cycles after the command alone, %0d beside a snoop in its probe phase",
                 cycle, by_setway != 0 ? "set/way" : "address", alone, beside);
        if (beside > alone + 16)
          fail($sformatf("clean by %s beside a snoop in its probe phase took %0d cycles, %0d alone: its pass waited at T0 longer than 16 cycles",
                         by_setway != 0 ? "set/way" : "address", beside, alone));
      end
    endtask


    // Reset in each phase of a miss


    // Name the phase of a miss from the events since it started
    static function string reset_phase(addr_t a, addr_t victim, int kind, longint start);
      longint fill_at;
      if (kind == RESET_EVICT && count_since("WRITE_BACK", victim, -1, start) > 0 && count_since("COMP", victim, -1, start) == 0)
        return "WRITE_BACK open";
      if (count_since("REQ", a, 0, start) == 0) return "before acceptance";
      if (cov_responses(a, 0, start) > 0) return "completed";
      if (cov_first_read(a, start) < 0) return "queued";
      fill_at = event_cycle("FILL", a, -1, start);
      if (fill_at >= 0) return "fill taken, completion pending";
      if (cov_fill_beat0 >= start) return "between fill beats";
      return "waiting for the fabric";
    endfunction

    static task reset_phase_case(int index, int kind, int offset);
      addr_t a;
      addr_t victim;
      addr_t lines[MAX_CORES];
      int bank;
      int set;
      longint start;
      longint reset_at;
      string phase;
      logic [31:0] value;
      bank = index % NUM_BANKS;
      set = (5 + 3 * index) % SETS_PER_BANK;
      a = make_addr(bank, set, 500 + 2 * index);
      victim = make_addr(bank, set, 501 + 2 * index);

      // Make a dirty victim in partition 0's single way
      if (kind == RESET_EVICT) begin
        one_way(1);
        store(0, victim);
        flush(0, victim);
        wait_idle();
      end

      // Start the miss and reset a number of cycles after its acceptance
      start = cycle;
      cov_issue(0, kind == RESET_EVICT ? COV_LOAD : kind, a);
      wait_event("REQ", a, 0, start);
      wait_cycles(offset);
      phase = reset_phase(a, victim, kind, start);
      if (!reset_phase_hits.exists(phase)) reset_phase_hits[phase] = 0;
      reset_phase_hits[phase]++;
      note($sformatf("reset %0d cycles after acceptance of the %s of line %h: %s", offset, cov_kind_name(kind), a, phase));
      lt_tests_maint::mnt_reset_assert();
      reset_at = cycle;

      // Queue an access on every core for the first cycle after reset
      for (int c = 0; c < NUM_CORES; c++) begin
        cmd_q[c].delete();
        lines[c] = (c == 0) ? a : (c == 1) ? victim : make_addr(c % NUM_BANKS, set, 600 + c);
        load(c, lines[c]);
      end
      while (fab_coh_ack) @(posedge clk);
      lt_tests_maint::mnt_reset_release(1 + index % 4);

      // Check that the home node holds nothing of this L2 and that no L1 line survived
      if (home.model.fill_q.size() != 0 || home.model.comp_q.size() != 0 || home.model.snoop_q.size() != 0)
        fail($sformatf("home node still holds %0d fills, %0d COMPs and %0d snoops of this L2 after the disconnect",
                       home.model.fill_q.size(), home.model.comp_q.size(), home.model.snoop_q.size()));
      foreach (home.model.ops[seq])
        if (home.model.ops[seq].kind < K_PEER_READ)
          fail($sformatf("home node still holds a %s of line %h after the disconnect", home.model.kname(home.model.ops[seq].kind),
                         home.model.ops[seq].addr));
      for (int c = 0; c < NUM_CORES; c++)
        if (ref_model.l1_of(lines[c], c) != ST_I) fail($sformatf("core %0d still lists line %h after reset", c, lines[c]));

      // Take every access in the first cycle, then check that each line comes from memory again
      while (mnt_first_req_xfer[NUM_CORES-1] < 0 && cycle < max_cycles) @(posedge clk);
      lt_tests_maint::mnt_check_first_cycle(0, -1);
      lt_tests_maint::mnt_wait_connect();
      wait_idle();
      for (int c = 0; c < NUM_CORES; c++)
        expect_int(count_since("READ_SHARED", lines[c], -1, reset_at), 1,
                   $sformatf("fabric reads of line %h by core %0d after the reset (%s)", lines[c], c, phase));
      reg_expect(REG_PROT_ERR_STATUS, 0);
      reg_expect(REG_IRQ_STATUS, 0);
      reg_read(REG_ERRLOG_STATUS, value);
      expect_int(value[3:0], 0, "error log entries after the reset");
      reg_expect(REG_STATUS, (1 << STATUS_INIT_DONE) | (1 << STATUS_FCOH_REQ) | (1 << STATUS_FCOH_ACK),
                 (1 << STATUS_INIT_DONE) | (1 << STATUS_FCOH_REQ) | (1 << STATUS_FCOH_ACK));

      // Read the lines again from other cores
      for (int c = 0; c < NUM_CORES; c++) load((c + 1) % NUM_CORES, lines[c]);
      wait_idle();
    endtask

    static task test_reset_miss_phases();
      int index;
      int step;
      int last;
      reset_dut();
      mnt_reset_check = 1;
      mnt_check_writes = 1;
      set_backpressure(100);
      home_rt = 24;
      home_comp_delay = 16;
      home_grant_e = 50;
      // Step the offset by 3 where the init sweep is long, starting each kind one cycle later than the last, so the
      // one-cycle phases are still met by some kind
      step = (SETS_PER_BANK > 64) ? 3 : 1;
      index = 0;
      for (int kind = RESET_LOAD; kind <= RESET_EVICT; kind++) begin
        last = home_rt + ((kind == RESET_EVICT) ? 40 : 24);
        for (int offset = kind % step; offset <= last; offset += step) begin
          reset_phase_case(index, kind, offset);
          index++;
        end
        $display("[%0d] resets after the %s done, offsets 0 to %0d", cycle,
                 kind == RESET_EVICT ? "miss with a dirty victim" : cov_kind_name(kind), last);
      end
      foreach (reset_phase_hits[phase]) $display("[%0d] %0d resets %s", cycle, reset_phase_hits[phase], phase);
      if (!reset_phase_hits.exists("queued")) fail("no reset while a miss was queued");
      if (!reset_phase_hits.exists("waiting for the fabric")) fail("no reset while a miss waited for the fabric");
      if (!reset_phase_hits.exists("between fill beats")) fail("no reset between the beats of a fill");
      if (!reset_phase_hits.exists("fill taken, completion pending")) fail("no reset between a fill and its completion");
      if (!reset_phase_hits.exists("WRITE_BACK open")) fail("no reset while a WRITE_BACK was open");
      home_rt = 64;
      home_comp_delay = 8;
    endtask


    // Long back-pressure on every channel

    // Start snoops on many lines at once, so the snoop tracker fills
    static function void snoop_burst(int count);
      for (int i = 0; i < count; i++)
        peer(chance(50) ? PEER_WRITE : (chance(30) ? PEER_READ_INV : PEER_READ), peer_pool[rnd(peer_pool.size())]);
    endfunction

    static function string stall_name(int channel);
      if (channel < STALL_PRB) return $sformatf("RSP of core %0d", channel - STALL_RSP);
      if (channel < STALL_FREQ) return $sformatf("PRB of core %0d", channel - STALL_PRB);
      if (channel == STALL_FREQ) return "FREQ";
      if (channel == STALL_SRSP) return "FSRSP";
      return "FDAT_DN";
    endfunction

    // Run four-core random traffic while the named channels drop ready for long stretches, and check that the
    // stretches backed traffic up to the request ports or the snoop port
    static task stall_test(string which, int longest);
      bit on[STALL_CHANNELS];
      bit bursts;
      bit snoop_full;
      longint req_blocked;
      int longest_wait;
      int total_ops;
      reset_dut();
      log_events = 0;
      longest_wait = 0;
      set_backpressure(90);
      stall_min = 30;
      stall_max = longest;
      bursts = (which == "fsrsp" || which == "fdat_dn" || which == "fsnp" || which == "all");
      snoop_full = bursts;
      for (int ch = 0; ch < STALL_CHANNELS; ch++) begin
        on[ch] = 0;
        if (ch < STALL_PRB && ch - STALL_RSP < NUM_CORES) on[ch] = (which == "rsp" || which == "all");
        else if (ch >= STALL_PRB && ch < STALL_FREQ && ch - STALL_PRB < NUM_CORES) on[ch] = (which == "prb" || which == "all");
        else if (ch == STALL_FREQ) on[ch] = (which == "freq" || which == "all");
        else if (ch == STALL_SRSP) on[ch] = (which == "fsrsp" || which == "all");
        else if (ch == STALL_DN) on[ch] = (which == "fdat_dn" || which == "all");
        stall_permille[ch] = on[ch] ? 6 : 0;
        cov_wait_longest[ch] = 0;
      end
      if (which == "fsnp")
        for (int c = 0; c < NUM_CORES; c++) pack_delay[c] = 40;
      for (int c = 0; c < NUM_CORES; c++) begin
        cov_req_blocked[c] = 0;
        make_pool(c, 48, 4, 6);
        ops_left[c] = 2500;
      end
      cov_snp_blocked = 0;
      peer_pool = pool[0];
      for (int c = 1; c < NUM_CORES; c++) foreach (pool[c][i]) if (i < 8) peer_pool.push_back(pool[c][i]);
      peer_pct = 5;
      $display("[%0d] %s: stretches of %0d to %0d cycles%s", cycle, which, stall_min, stall_max,
               bursts ? ", with snoop bursts" : "");

      // Run until every core has used its operations, with a burst of snoops now and then
      while (cycle < max_cycles) begin
        wait_cycles(400);
        if (bursts) snoop_burst(12);
        total_ops = 0;
        for (int c = 0; c < NUM_CORES; c++) total_ops += ops_left[c];
        if (total_ops == 0) break;
        if (cycle % 4000 < 400) $display("[%0d] %s: %0d operations left", cycle, which, total_ops);
      end
      for (int ch = 0; ch < STALL_CHANNELS; ch++) stall_permille[ch] = 0;
      for (int c = 0; c < NUM_CORES; c++) pack_delay[c] = 0;
      drain();

      // Report and check how far each stalled channel backed up
      req_blocked = 0;
      for (int c = 0; c < NUM_CORES; c++) req_blocked += cov_req_blocked[c];
      for (int ch = 0; ch < STALL_CHANNELS; ch++)
        if (on[ch]) begin
          $display("[%0d] %s: ready low for %0d cycles, longest %0d, longest wait of a transfer %0d", cycle,
                   stall_name(ch), stall_cycles[ch], stall_longest[ch], cov_wait_longest[ch]);
          if (longest_wait < cov_wait_longest[ch]) longest_wait = cov_wait_longest[ch];
        end
      $display("[%0d] %s: requests refused at REQ for %0d cycles, snoops refused at FSNP for %0d cycles", cycle, which,
               req_blocked, cov_snp_blocked);
      if (which != "fsnp" && longest_wait < 32) fail($sformatf("%s: no transfer waited 32 cycles for ready", which));
      if (which == "fsnp" || which == "fsrsp") begin
        if (cov_snp_blocked == 0) fail($sformatf("%s: the snoop tracker never filled", which));
      end else if (which != "fdat_dn" && req_blocked == 0) begin
        fail($sformatf("%s: no request was refused at REQ", which));
      end
      if (which == "fdat_dn" && req_blocked == 0 && cov_snp_blocked == 0)
        fail("fdat_dn: neither a request nor a snoop was refused");
    endtask

    // Directory double-bit error found by an EVICT

    // Share a line, or hold it in E in one core, give its directory entry a double-bit error, and let an EVICT of
    // one holder be the first request to find it. The error table asks for every core to be probed, with a downgrade
    // because an EVICT needs nothing more. With strict set the case checks that those probes come while the block is
    // otherwise idle after the EVICT. Without it a later request of another core follows, and the case checks that
    // every core but the evicting one has been probed by the time it completes, with its grant, the data and one log
    // entry. The EVICT clears its own core's presence bit, so an entry still listing every core lists all the others.
    static task dir_dbe_evict_case(int index, bit shared, int follow, bit strict);
      addr_t x;
      int bank;
      int set;
      int way;
      int evicting;
      int other;
      int outsider;
      longint start;
      string what;
      bank = index % NUM_BANKS;
      set = (150 + 3 * index) % SETS_PER_BANK;
      x = make_addr(bank, set, 800 + index);
      evicting = index % NUM_CORES;
      other = (evicting + 1) % NUM_CORES;
      outsider = (evicting + 3) % NUM_CORES;
      what = $sformatf("EVICT of core %0d from a%s line, then %s", evicting, shared ? "n S" : "n E",
                       strict ? "nothing" : (follow == COV_UPGRADE) ? $sformatf("UPGRADE of core %0d", other)
                                            : $sformatf("%s of core %0d", cov_kind_name(follow), outsider));

      // Hold the line in S in three cores, or in E in one
      evict_mode = 0;
      home_grant_e = shared ? 0 : 100;
      load(evicting, x);
      if (shared) begin
        load(other, x);
        load((evicting + 2) % NUM_CORES, x);
      end
      wait_idle();
      home_grant_e = 50;
      must_find_way(x, way);
      flip_code_pair(ARR_DIR, bank, set, way, 0, DIR_PRES_LSB, DIR_PRES_LSB + 1);

      // Send the EVICT
      start = cycle;
      evict_mode = 1;
      flush(evicting, x);
      wait_idle();
      wait_cycles(200);
      expect_int(count_since("RSP_ACK", x, evicting, start), 1, {what, ": acks of the EVICT"});
      if (strict) begin
        for (int c = 0; c < NUM_CORES; c++)
          expect_true(count_since("PRB", x, c, start) >= 1, $sformatf("%s: core %0d probed after the EVICT", what, c));
      end else begin
        cov_issue((follow == COV_UPGRADE) ? other : outsider, follow, x);
        wait_idle();
        for (int c = 0; c < NUM_CORES; c++)
          if (c != evicting)
            expect_true(count_since("PRB", x, c, start) >= 1, $sformatf("%s: core %0d probed by the end", what, c));
        expect_int(cov_responses(x, (follow == COV_UPGRADE) ? other : outsider, start), 1, {what, ": responses"});
      end

      // Read the line everywhere and check the log entry
      for (int c = 0; c < NUM_CORES; c++) load(c, x);
      wait_idle();
      errlog_collect(1);
      wait_cycles(200);
      errlog_poll();
      expect_log(ERR_UE_RECOVERED, ARR_DIR, bank, set, way, 0);
      expect_log_empty();
      $display("[%0d] %s: %0d probes", cycle, what, count_since("PRB", x, -1, start));
    endtask

    static task test_dir_dbe_evict(bit strict);
      int index;
      reset_dut();
      index = strict ? 20 : 0;
      for (int shared = 1; shared >= 0; shared--)
        if (strict) begin
          dir_dbe_evict_case(index, shared != 0, COV_LOAD, 1);
          index++;
        end else begin
          for (int follow = COV_LOAD; follow <= COV_UPGRADE; follow++)
            if (follow != COV_PARTIAL && (shared != 0 || follow != COV_UPGRADE)) begin
              dir_dbe_evict_case(index, shared != 0, follow, 0);
              index++;
            end
        end
    endtask


    // Errors found by snoops and maintenance passes


    static function string finder_name(int finder);
      case (finder)
        FINDER_SNP_INV: return "SNP_INV";
        FINDER_SNP_SHARED: return "SNP_SHARED";
        FINDER_CLEAN_ADDR: return "clean by address";
        default: return "clean by set/way";
      endcase
    endfunction

    // Put a single-bit or double-bit error in one array entry of a line held in the L2 alone, and make a snoop or a
    // maintenance clean the first access to the line's set. A later read of the line settles an error that the first
    // access did not read, so every case expects exactly one log entry of the class the error table gives.
    static task finder_case(int index, int finder, int array, int bits, bit dirty);
      addr_t x;
      int bank;
      int set;
      int way;
      int word;
      int cls;
      int writebacks;
      int first;
      int second;
      longint start;
      string what;
      bank = index % NUM_BANKS;
      set = (120 + 3 * index) % SETS_PER_BANK;
      x = make_addr(bank, set, 700 + index);
      word = (array == ARR_DATA) ? 5 : 0;
      what = $sformatf("%0d-bit error in array %0d of a %s line found by %s", bits, array, dirty ? "dirty" : "clean",
                       finder_name(finder));

      // Leave the line in the L2 alone, E from the home node and M after a WRITE_BACK
      home_grant_e = 100;
      evict_mode = 1;
      if (dirty) store(0, x);
      else load(0, x);
      wait_idle();
      flush(0, x);
      wait_idle();
      must_find_way(x, way);

      // Flip the bits
      case (array)
        ARR_TAG: begin
          first = 1;
          second = 4;
        end
        ARR_DIR: begin
          first = 3;
          second = 9;
        end
        ARR_PLRU: begin
          first = 0;
          second = 2;
        end
        default: begin
          first = 3;
          second = 60;
        end
      endcase
      if (bits == 2) flip_code_pair(array, bank, set, way, word, first, second);
      else flip_code(array, bank, set, way, word, first);
      if (array == ARR_DATA && bits == 2) ref_model.poison_words(x, lpoison_t'(1) << word, cycle);

      // Send the snoop or run the clean
      start = cycle;
      case (finder)
        FINDER_SNP_INV: peer(PEER_WRITE, x);
        FINDER_SNP_SHARED: peer(PEER_READ, x);
        FINDER_CLEAN_ADDR: begin
          lt_tests_maint::mnt_set_addr(x);
          lt_tests_maint::mnt_start(MAINT_CLEAN_ADDR);
          lt_tests_maint::mnt_wait_done(writebacks, what);
          expect_int(writebacks, dirty ? 1 : 0, {what, ": MAINT_STATUS.WRITEBACKS"});
        end
        default: begin
          lt_tests_maint::mnt_set_setway(bank, set, way);
          lt_tests_maint::mnt_start(MAINT_CLEAN_SETWAY);
          lt_tests_maint::mnt_wait_done(writebacks, what);
          expect_int(writebacks, dirty ? 1 : 0, {what, ": MAINT_STATUS.WRITEBACKS"});
        end
      endcase
      wait_idle();
      if (finder == FINDER_SNP_INV || finder == FINDER_SNP_SHARED)
        expect_int(event_value_since("SNP_RESP", x, -1, start), (dirty ? 2 : 0) | (finder == FINDER_SNP_SHARED),
                   {what, ": snoop answer"});

      // Read the line back and check the log
      load(3 % NUM_CORES, x);
      wait_idle();
      if (bits == 1) cls = ERR_CORRECTABLE;
      else if (array == ARR_DATA) cls = ERR_UE_POISONED;
      else cls = ERR_UE_RECOVERED;
      errlog_collect(1);
      wait_cycles(200);
      errlog_poll();
      expect_log(cls, array, bank, set, (array == ARR_PLRU) ? 0 : way, word);
      expect_log_empty();
    endtask

    static task test_err_snoop_maint_finders();
      int index;
      reset_dut();
      mnt_check_writes = 1;
      index = 0;
      for (int finder = FINDER_SNP_INV; finder <= FINDER_CLEAN_SETWAY; finder++) begin
        for (int array = ARR_TAG; array <= ARR_DATA; array++)
          for (int bits = 1; bits <= 2; bits++)
            for (int dirty = 0; dirty < 2; dirty++)
              if (array != ARR_DATA || dirty != 0) begin
                finder_case(index, finder, array, bits, dirty != 0);
                index++;
              end
        $display("[%0d] errors found by %s done", cycle, finder_name(finder));
      end
    endtask

    // Directory double-bit errors under random traffic

    static function string dbr_kind_name(int kind);
      case (kind)
        DBR_WRITE_BACK: return "WRITE_BACK open";
        DBR_EVICT: return "EVICT open";
        DBR_UPGRADE: return "unique request open";
        DBR_READ: return "read hit open";
        DBR_MISS: return "miss open in the set";
        DBR_M: return "L1 in M";
        DBR_E: return "L1 in E";
        DBR_S: return "L1 in S";
        default: return "L2 only";
      endcase
    endfunction

    // Name what is going on at a line from the open requests and the L1 states
    static function int dbr_kind_of(addr_t a);
      bit reads_in_set;
      bit [7:0] ops;
      ops = '0;
      reads_in_set = 0;
      for (int c = 0; c < NUM_CORES; c++)
        for (int t = 0; t < NUM_TXN; t++)
          if (pt_req[c][t].open) begin
            if (pt_req[c][t].addr == a) ops[pt_req[c][t].opcode] = 1'b1;
            else if (bank_of(pt_req[c][t].addr) == bank_of(a) && set_of(pt_req[c][t].addr) == set_of(a)
                     && (pt_req[c][t].opcode == OP_RD_SHARED || pt_req[c][t].opcode == OP_RD_UNIQUE))
              reads_in_set = 1;
          end
      if (ops[OP_WRITE_BACK]) return DBR_WRITE_BACK;
      if (ops[OP_EVICT]) return DBR_EVICT;
      if (ops[OP_UPGRADE] || ops[OP_RD_UNIQUE] || ops[OP_WRITE_PARTIAL]) return DBR_UPGRADE;
      if (ops[OP_RD_SHARED]) return DBR_READ;
      if (reads_in_set) return DBR_MISS;
      for (int c = 0; c < NUM_CORES; c++) if (ref_model.l1_of(a, c) == ST_M) return DBR_M;
      for (int c = 0; c < NUM_CORES; c++) if (ref_model.l1_of(a, c) == ST_E) return DBR_E;
      for (int c = 0; c < NUM_CORES; c++) if (ref_model.l1_of(a, c) == ST_S) return DBR_S;
      return DBR_L2;
    endfunction

    // Read one set's tag entries with one RAM read and find the way of a line, or -1
    static task dbr_way_of(addr_t a, output int way);
      logic [1023:0] value;
      logic [127:0] code;
      longint unsigned tag;
      peek(ARR_TAG, bank_of(a), set_of(a), value);
      way = -1;
      for (int w = 0; w < NUM_WAYS; w++) begin
        code = '0;
        for (int i = 0; i < TAG_CODE_W; i++) code[i] = value[code_base(ARR_TAG, w, 0) + i];
        tag = 0;
        for (int i = 0; i < TAG_W; i++) tag[i] = code[TAG_TAG_LSB + i];
        if (code[TAG_STATE_LSB +: STATE_W] != ST_I && make_addr(bank_of(a), set_of(a), tag) == a && way < 0) way = w;
      end
    endtask

    // Wait up to a number of cycles for a pool line of the wanted kind in a set with no open error, then flip two
    // bits of its presence vector. Any line in the L2 is taken when none of that kind comes.
    static task dbr_inject(int want, int patience);
      addr_t lines[$];
      addr_t a;
      int kind;
      int way;
      int first;
      int second;
      int field;
      inj_t x;
      dbr_t d;
      for (int c = 0; c < NUM_CORES; c++) foreach (pool[c][i]) lines.push_back(pool[c][i]);
      way = -1;
      for (int waited = 0; waited <= patience && way < 0; waited++) begin
        int start;
        start = rnd(lines.size());
        for (int i = 0; i < lines.size() && way < 0; i++) begin
          a = lines[(start + i) % lines.size()];
          kind = dbr_kind_of(a);
          if ((kind == want || waited == patience) && set_open(bank_of(a), set_of(a)) == 0) begin
            dbr_way_of(a, way);
            if (way >= 0 && dbr_kind_of(a) != kind) way = -1;
          end
        end
        if (way < 0) wait_cycles(1);
      end
      if (way < 0) return;

      // Flip two bits of the presence vector, or one of them and the exclusive flag
      field = NUM_CORES + 1;
      first = rnd(NUM_CORES);
      second = (first + 1 + rnd(field - 1)) % field;
      x = '{default: '0};
      x.array = ARR_DIR;
      x.bank = bank_of(a);
      x.set = set_of(a);
      x.way = way;
      x.word = 0;
      x.bits = 2;
      x.addr = a;
      x.has_addr = 1;
      x.pend = -1;
      x.logged = -1;
      x.cls = -1;
      x.changed = -1;
      flip_capture(ARR_DIR, x.bank, x.set, way, 0, DIR_PRES_LSB + first,
                   (second == NUM_CORES) ? DIR_EXCL_BIT : DIR_PRES_LSB + second, x.code);
      x.cycle = cycle;
      injections.push_back(x);
      d.inj = injections.size() - 1;
      d.addr = a;
      d.kind = kind;
      d.cycle = cycle;
      d.moved = 0;
      dbr_kind_count[kind]++;
      note($sformatf("inject %s, line %h, %s", inj_text(x), a, dbr_kind_name(kind)));

      // Send a peer snoop to the line now and then, so snoop lookups find some of the errors
      if (chance(30)) peer(chance(50) ? PEER_READ : PEER_WRITE, a);

      // A pass already past its lookup can move the line out of the way, and the flip then lands on another entry
      wait_cycles(6);
      dbr_way_of(a, way);
      d.moved = (way != x.way);
      dbr_list.push_back(d);
    endtask

    // Tell whether a probe of a line reached a core other than one given (-1 for none) between two cycles
    static function bit dbr_probed_other(addr_t a, int requester, longint after, longint ended);
      foreach (pt_line[a][i])
        if (pt_line[a][i].kind == PT_PROBE && pt_line[a][i].core != requester && pt_line[a][i].cycle > after
            && pt_line[a][i].cycle < ended)
          return 1;
      return 0;
    endfunction

    // Check the probes that one injected error needed, from the port history of its line. Every core must be probed
    // for the line after the flip and before the first grant on the line to a request accepted after the flip, and
    // within 1,000 cycles of the poll that read the error's log entry.
    // A completion of an operation on the line that was accepted before the flip excuses both checks when its pass
    // may be the one that found the error and wrote the entry from what the operation knows, without probes: the
    // grant or store ack of an RD_UNIQUE, UPGRADE or WRITE_PARTIAL, the grant of an RD_SHARED that probed another
    // core, and the answer to a snoop that probed. At the ports an RD_SHARED has probed when a probe of the line
    // reached a core other than the requester between its acceptance and its grant, and a snoop when one reached any
    // core between FSNP and its answer. EVICT and WRITE_BACK take no MSHR and probe only after finding the error
    // themselves, so their acks excuse nothing. The completion can transfer after the poll that read the log, so one
    // up to 100 cycles after that poll still excuses.
    static function void dbr_check(dbr_t d, ref int ordered, ref int timely, ref int excused);
      bit [MAX_CORES-1:0] probed;
      bit [MAX_CORES-1:0] probed_in_time;
      bit [MAX_CORES-1:0] all;
      bit healed;
      bit decided;
      longint seen;
      string what;
      all = (1 << NUM_CORES) - 1;
      probed = '0;
      probed_in_time = '0;
      healed = 0;
      decided = 0;
      seen = injections[d.inj].logged;
      what = $sformatf("directory error in line %h (%s) at cycle %0d", d.addr, dbr_kind_name(d.kind), d.cycle);
      if (!pt_line.exists(d.addr)) pt_line[d.addr] = {};

      // Look for a completion that may have found the error
      foreach (pt_line[d.addr][i]) begin
        pt_event_t e;
        e = pt_line[d.addr][i];
        if (e.kind == PT_PROBE || e.cycle <= d.cycle || e.cycle > seen + 100 || e.accepted > d.cycle) continue;
        if (e.kind != PT_SNOOP
            && (e.opcode == OP_RD_UNIQUE || e.opcode == OP_UPGRADE || e.opcode == OP_WRITE_PARTIAL))
          healed = 1;
        else if ((e.kind == PT_SNOOP || e.opcode == OP_RD_SHARED)
                 && dbr_probed_other(d.addr, e.core, e.accepted, e.cycle))
          healed = 1;
      end

      // Collect the probes up to the first grant to a newer request
      foreach (pt_line[d.addr][i]) begin
        pt_event_t e;
        e = pt_line[d.addr][i];
        if (e.cycle <= d.cycle) continue;
        if (e.kind == PT_PROBE) begin
          probed[e.core] = 1'b1;
          if (e.cycle <= seen + 1000) probed_in_time[e.core] = 1'b1;
        end else if (e.accepted > d.cycle && e.kind == PT_GRANT && !decided) begin
          decided = 1;
          if (!healed) begin
            ordered++;
            if ((probed & all) != all)
              fail($sformatf("%s: core %0d granted the line at cycle %0d, but only cores %b were probed since the error",
                             what, e.core, e.cycle, probed & all));
          end
        end
      end
      if (healed) begin
        excused++;
        return;
      end
      timely++;
      if ((probed_in_time & all) != all)
        fail($sformatf("%s, logged by cycle %0d: only cores %b were probed for the line by cycle %0d", what, seen,
                       probed_in_time & all, seen + 1000));
      if (verbose > 0) dbr_history(d.addr, d.cycle - 200, seen + 1000);
    endfunction

    // Print the port history of a line
    static function void dbr_history(addr_t a, longint from, longint to);
      foreach (pt_line[a][i])
        if (pt_line[a][i].cycle >= from && pt_line[a][i].cycle <= to)
          $display("  line %h cycle %0d core %0d %s %0d, accepted %0d", a, pt_line[a][i].cycle, pt_line[a][i].core,
                   pt_line[a][i].kind == PT_PROBE ? "probe" : pt_line[a][i].kind == PT_GRANT ? "grant"
                   : pt_line[a][i].kind == PT_ACK ? "ack" : "snoop answer", pt_line[a][i].opcode,
                   pt_line[a][i].accepted);
    endfunction

    static task test_dir_dbe_random();
      int ops;
      int limit;
      int waited;
      int ordered;
      int timely;
      int excused;
      int moved;
      int overwritten;
      reset_dut();
      log_events = 0;
      pt_on = 1;
      set_backpressure(80);
      evict_mode = 2;
      ops = 2000;
      for (int c = 0; c < NUM_CORES; c++) begin
        make_pool(c, 48, 8, 6);
        ops_left[c] = ops;
      end
      peer_pool = pool[0];
      for (int c = 1; c < NUM_CORES; c++) foreach (pool[c][i]) if (i < 8) peer_pool.push_back(pool[c][i]);
      peer_pct = 4;
      one_way(1 << (NUM_CORES - 1));
      inject_stop = 0;
      poll_stop = 0;
      $display("[%0d] random traffic on %0d cores, directory double-bit errors every %0d to %0d cycles", cycle,
               NUM_CORES, inject_gap / 2, inject_gap / 2 + inject_gap);

      // Inject in one thread, cycling through the kinds of line, and drain the log in another
      inject_running = 1;
      fork
        begin
          int turn;
          turn = 0;
          while (!inject_stop) begin
            wait_cycles(inject_gap / 2 + rnd(inject_gap));
            if (!inject_stop) dbr_inject(turn % DBR_L2, 300);
            turn++;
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
        if (cycle % 5000 < 100) $display("[%0d] %0d operations left on core 0, %0d errors injected", cycle, ops_left[0],
                                         injections.size());
      end
      inject_stop = 1;
      while (inject_running) wait_cycles(1);
      drain();
      $display("[%0d] traffic done, %0d errors injected, %0d still open", cycle, injections.size(), open_injections());

      // Let the scrubber find the errors that no access found
      apb_lock.get();
      reg_write(REG_SCRUB_CTRL, (1 << SCRUB_EN_BIT) | (1 << SCRUB_INTERVAL_LSB));
      apb_lock.put();
      limit = SETS_PER_BANK * NUM_WAYS * 20 + 20000;
      waited = 0;
      while (open_injections() > 0 && waited < limit) begin
        wait_cycles(256);
        waited += 256;
        watch_injections(2000);
      end
      wait_idle();
      poll_stop = 1;
      wait_cycles(64);
      poll_and_match();
      apb_lock.get();
      reg_write(REG_SCRUB_CTRL, 1 << SCRUB_INTERVAL_LSB);
      apb_lock.put();
      $display("[%0d] closing scrub done after %0d cycles", cycle, waited);

      // Every error is logged as uncorrectable recovered in the directory, or was rewritten before any read
      overwritten = 0;
      foreach (injections[i])
        if (injections[i].logged < 0) begin
          if (injections[i].overwritten) overwritten++;
          else if (log_overflows > 0) fail($sformatf("%s not logged, the log overflowed", inj_text(injections[i])));
          else fail($sformatf("%s never logged, its code word %s", inj_text(injections[i]),
                              injections[i].changed >= 0 ? "rewritten" : "still corrupt after the closing scrub"));
        end

      // Check the probes of every logged error in a line that stayed in its way
      ordered = 0;
      timely = 0;
      excused = 0;
      moved = 0;
      foreach (dbr_list[i])
        if (dbr_list[i].moved) moved++;
        else if (injections[dbr_list[i].inj].logged >= 0) dbr_check(dbr_list[i], ordered, timely, excused);

      // Read every line once more
      progress();
      for (int c = 0; c < NUM_CORES; c++) foreach (pool[c][i]) flush(c, pool[c][i]);
      wait_idle();
      for (int c = 0; c < NUM_CORES; c++) foreach (pool[c][i]) load((c + 1) % NUM_CORES, pool[c][i]);
      wait_idle();

      // Report the kinds of line reached and check that every kind was
      for (int k = 0; k < DBR_KINDS; k++) $display("[%0d] errors placed with %s: %0d", cycle, dbr_kind_name(k), dbr_kind_count[k]);
      for (int k = 0; k < DBR_L2; k++)
        if (dbr_kind_count[k] == 0) fail($sformatf("no directory error was placed in a line with %s", dbr_kind_name(k)));
      $display("FIGURE %s: %0d directory errors injected, %0d rewritten before a read, %0d moved, probes checked before the next grant for %0d and within the log bound for %0d, %0d excused by a completion that may have found the error",
               test_name, injections.size(), overwritten, moved, ordered, timely, excused);
      $display("FIGURE %s: %0d responses, longest %0d cycles (bound %0d), %0d snoops, longest %0d cycles (bound %0d)",
               test_name, pt_rsp_count, pt_rsp_worst, RESPONSE_BOUND, pt_snp_count, pt_snp_worst, SNOOP_BOUND);
      if (ordered == 0) fail("no error was followed by a grant, so the probe order was never checked");
    endtask


    // Snoop held on its line only

    // Give one partition an override of some ways, or clear it when the mask is zero
    static task shl_mask(int part, int mask);
      reg_write(REG_PART_OVERRIDE_BASE + 4 * part, (mask == 0) ? 0 : ((1 << OVERRIDE_EN_BIT) | mask));
    endtask

    // Load a line from one core, wait for the data, drop the line with an EVICT and return the request's time from
    // its REQ transfer to the transfer of its last data beat
    static task shl_access(int core, addr_t a, output longint taken);
      longint start;
      start = cycle;
      load(core, a);
      flush(core, a);
      wait_event("RSP_DATA", a, core, start, 3000);
      taken = event_cycle("RSP_DATA", a, core, start) - event_cycle("REQ", a, core, start);
    endtask

    // Run hits and misses in the set one at a time: hits of core 0 on lines in the L2, misses of core 2 through its
    // two-way mask, and a last miss of core 0. Returns the worst time of each kind.
    static task shl_sequence(addr_t hits[3], addr_t misses[3], output longint hit_worst, output longint miss_worst,
                             output longint ended);
      longint taken;
      hit_worst = 0;
      miss_worst = 0;
      for (int i = 0; i < 3; i++) begin
        shl_access(0, hits[i], taken);
        note($sformatf("hit of line %h: %0d cycles", hits[i], taken));
        if (taken > hit_worst) hit_worst = taken;
        shl_access((i == 2) ? 0 : 2, misses[i], taken);
        note($sformatf("miss of line %h: %0d cycles", misses[i], taken));
        if (taken > miss_worst) miss_worst = taken;
      end
      ended = cycle;
    endtask

    // Fill one set, hold core 1's ack of a snoop probe for 300 cycles, and run hits and misses of other lines of the
    // set meanwhile. Core 2's misses may use the snooped line's way and one other, so they must take the other one, and
    // core 3's miss may use only the snooped line's way, so it must wait for the snoop and then take that way.
    // The same hits and misses run first without the snoop to give their unloaded times. They run one at a time, so
    // beside the snoop a request can wait only for the snoop's own passes on the set and for arbitration. 24 cycles
    // are allowed for that, which is far below the 300-cycle hold, so a request held by the snoop cannot pass.
    static task snoop_hold_line_case(int index, bit snoop_inv);
      addr_t lines[MAX_WAYS];
      addr_t x;
      addr_t y;
      addr_t hits[3];
      addr_t measure_misses[3];
      addr_t hold_misses[3];
      int bank;
      int set;
      int way_x;
      int way_a;
      int way_b;
      int way_c;
      int way;
      int count;
      longint hit_alone;
      longint miss_alone;
      longint hit_held;
      longint miss_held;
      longint ended;
      longint start;
      longint probe_at;
      longint release_at;
      longint answer_at;
      longint y_at;
      bit in_hold;
      string what;
      bank = index % NUM_BANKS;
      set = (200 + 5 * index) % SETS_PER_BANK;
      what = $sformatf("%s held on line", snoop_inv ? "SNP_INV" : "SNP_SHARED");

      // Fill the set with clean lines that no L1 holds, then make core 1 the M holder of the snooped line
      evict_mode = 1;
      for (int w = 0; w < NUM_WAYS; w++) lines[w] = make_addr(bank, set, 1000 + 64 * index + w);
      x = lines[NUM_WAYS-1];
      for (int w = 0; w < NUM_WAYS - 1; w++) begin
        load(0, lines[w]);
        flush(0, lines[w]);
      end
      wait_idle();
      store(1, x);
      wait_idle();
      dbr_way_of(x, way_x);
      if (way_x < 0) begin
        fail($sformatf("%s: line %h is not in the tag array", what, x));
        return;
      end
      way_a = (way_x + 1) % NUM_WAYS;
      way_b = (way_x + 2) % NUM_WAYS;
      way_c = (way_x + 3) % NUM_WAYS;

      // Take the hit lines from ways that no miss below may use
      count = 0;
      for (int w = 0; w < NUM_WAYS - 1; w++) begin
        dbr_way_of(lines[w], way);
        if (way >= 0 && way != way_x && way != way_a && way != way_b && way != way_c && count < 3) begin
          hits[count] = lines[w];
          count++;
        end
      end
      if (count < 3) begin
        fail($sformatf("%s: only %0d lines of set %0d are outside the ways the misses use", what, count, set));
        return;
      end
      for (int i = 0; i < 3; i++) begin
        measure_misses[i] = make_addr(bank, set, 1000 + 64 * index + 20 + i);
        hold_misses[i] = make_addr(bank, set, 1000 + 64 * index + 30 + i);
      end
      y = make_addr(bank, set, 1000 + 64 * index + 40);

      // Measure the unloaded times with masks that keep the misses off the snooped line's way
      reg_write(REG_CTRL, 1 << CTRL_PART_EN);
      shl_mask(0, (1 << way_b) | (1 << way_c));
      shl_mask(2, (1 << way_a) | (1 << way_b));
      wait_cycles(80);
      shl_sequence(hits, measure_misses, hit_alone, miss_alone, ended);
      $display("[%0d] %s: unloaded, hits take up to %0d cycles and misses up to %0d", cycle, what, hit_alone, miss_alone);

      // Open the masks for the run beside the snoop
      shl_mask(0, 0);
      shl_mask(2, (1 << way_x) | (1 << way_a));
      shl_mask(3, 1 << way_x);
      wait_cycles(80);

      // Start the snoop and hold core 1's ack
      pack_delay[1] = 300;
      start = cycle;
      peer(snoop_inv ? PEER_WRITE : PEER_READ, x);
      wait_event("PRB", x, 1, start);
      pack_delay[1] = 0;
      probe_at = event_cycle("PRB", x, 1, start);
      shl_sequence(hits, hold_misses, hit_held, miss_held, ended);
      in_hold = count_since("PACK_SENT", x, 1, start) == 0;
      $display("[%0d] %s: beside the snoop, hits take up to %0d cycles and misses up to %0d, done %0d cycles after the probe",
               cycle, what, hit_held, miss_held, ended - probe_at);

      // Check the times against the unloaded ones, with 24 cycles for the snoop's own passes and the arbitration
      if (hit_held > hit_alone + 24)
        fail($sformatf("%s: a hit took %0d cycles beside the snoop, %0d unloaded", what, hit_held, hit_alone));
      if (miss_held > miss_alone + 24)
        fail($sformatf("%s: a miss took %0d cycles beside the snoop, %0d unloaded", what, miss_held, miss_alone));
      if (!in_hold) begin
        fail($sformatf("%s: the hits and misses beside the snoop were still running when the held ack went out", what));
        wait_idle();
      end else begin
        // Check that no miss took the snooped line's way
        dbr_way_of(x, way);
        expect_int(way, way_x, {what, ": way of the snooped line after the misses beside the snoop"});
        dbr_way_of(hold_misses[1], way);
        expect_int(way, way_a, {what, ": way of core 2's last miss, whose mask holds the snooped line's way and one other"});

        // Send the miss that may use only the snooped line's way
        load(3, y);
        wait_idle();
        release_at = event_cycle("PACK_SENT", x, 1, start);
        answer_at = event_cycle("SNP_RESP", x, -1, start);
        y_at = event_cycle("RSP_DATA", y, 3, start);
        $display("[%0d] %s: ack released at cycle %0d, snoop answered at %0d, core 3's miss answered at %0d", cycle, what,
                 release_at, answer_at, y_at);

        // Check the snoop answer and that core 3's miss waited for it
        expect_int(count_since("SNP_RESP", x, -1, start), 1, {what, ": snoop answers"});
        expect_int(event_value_since("SNP_RESP", x, -1, start), snoop_inv ? 2 : 3,
                   {what, snoop_inv ? ": snoop answer (I with data)" : ": snoop answer (S with data)"});
        expect_true(event_cycle("REQ", y, 3, start) < release_at, {what, ": core 3's miss sent while the ack was held"});
        expect_true(answer_at > release_at, {what, ": snoop answered after the held ack"});
        expect_true(y_at > answer_at, {what, ": core 3's miss answered after the snoop"});

        // Check that the miss took the snooped line's way and removed its L1 copy
        dbr_way_of(y, way);
        expect_int(way, way_x, {what, ": way of core 3's miss"});
        dbr_way_of(x, way);
        expect_int(way, -1, {what, ": way of the snooped line after core 3's miss"});
        expect_int(ref_model.l1_of(x, 1), ST_I, {what, ": core 1's state of the snooped line"});
        if (!snoop_inv)
          expect_true(count_since("PRB", x, 1, answer_at) >= 1 && event_value_since("PRB", x, 1, answer_at) == PRB_INVALIDATE,
                      {what, ": core 1 invalidated by the eviction after the snoop"});
      end

      // Restore the masks and read both lines back
      shl_mask(2, 0);
      shl_mask(3, 0);
      reg_write(REG_CTRL, 0);
      wait_cycles(80);
      load(0, x);
      load(2, y);
      wait_idle();
    endtask

    static task test_snoop_hold_line();
      longint home_rt_was;
      reset_dut();
      pt_on = 1;
      if (NUM_CORES < 4) begin
        fail("snoop_hold_line needs four cores");
        return;
      end
      set_backpressure(100);
      home_grant_e = 100;
      home_rt_was = home_rt;
      home_rt = 32;
      for (int index = 0; index < 4; index++) snoop_hold_line_case(index, index % 2 == 0);
      home_rt = int'(home_rt_was);
      $display("FIGURE %s: %0d responses, longest %0d cycles (bound %0d), %0d snoops, longest %0d cycles (bound %0d)",
               test_name, pt_rsp_count, pt_rsp_worst, RESPONSE_BOUND, pt_snp_count, pt_snp_worst, SNOOP_BOUND);
    endtask


    // Directory recovery of a line found by another pass

    // Hold a line in M in one core, or in S in that core and the next, and return the holders
    static task rec_hold(addr_t a, int first, bit modified, output bit [MAX_CORES-1:0] holders);
      holders = '0;
      holders[first] = 1'b1;
      home_grant_e = 100;
      if (modified) begin
        store(first, a);
      end else begin
        load(first, a);
        wait_idle();
        load((first + 1) % NUM_CORES, a);
        holders[(first + 1) % NUM_CORES] = 1'b1;
      end
      wait_idle();
    endtask

    // Flip one presence bit of a line's directory entry and either the exclusive flag or another presence bit
    static task rec_flip(addr_t a, int index, int way);
      int first;
      int second;
      first = index % NUM_CORES;
      second = (index % 3 == 0) ? DIR_EXCL_BIT : DIR_PRES_LSB + (first + 1 + index % (NUM_CORES - 1)) % NUM_CORES;
      flip_code_pair(ARR_DIR, bank_of(a), set_of(a), way, 0, DIR_PRES_LSB + first, second);
    endtask

    // Check the probe round of a recovery: since a cycle every core got a probe of the line, each of them a downgrade,
    // the first no later than a bound and, with exactly_one set, no second one. Returns the cycle by which every core
    // had its first probe.
    static function longint rec_check_round(addr_t a, longint from, longint bound, bit exactly_one, string what);
      int count[MAX_CORES];
      longint first_at[MAX_CORES];
      longint last_first;
      for (int c = 0; c < MAX_CORES; c++) begin
        count[c] = 0;
        first_at[c] = -1;
      end
      foreach (events[i])
        if (events[i].kind == "PRB" && events[i].addr == a && events[i].cycle >= from) begin
          count[events[i].core]++;
          if (first_at[events[i].core] < 0) first_at[events[i].core] = events[i].cycle;
          if (events[i].value != PRB_DOWNGRADE)
            fail($sformatf("%s: core %0d got an invalidate probe of line %h at cycle %0d", what, events[i].core, a,
                           events[i].cycle));
        end
      last_first = -1;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (count[c] == 0) fail($sformatf("%s: core %0d got no probe of line %h", what, c, a));
        else if (first_at[c] > bound)
          fail($sformatf("%s: core %0d got its probe of line %h at cycle %0d, after the bound of cycle %0d", what, c, a,
                         first_at[c], bound));
        if (exactly_one && count[c] > 1)
          fail($sformatf("%s: core %0d got %0d probes of line %h, expected one", what, c, count[c], a));
        if (first_at[c] > last_first) last_first = first_at[c];
      end
      return last_first;
    endfunction

    // Check that the line went to no core's RSP and, apart from WRITE_CLEANs, not to the fabric since a cycle
    static function void rec_check_quiet(addr_t a, longint from, string what);
      expect_int(count_since("READ_SHARED", a, -1, from) + count_since("READ_UNIQUE", a, -1, from)
                 + count_since("WRITE_BACK", a, -1, from), 0, {what, ": fabric reads and WRITE_BACKs of the line"});
      expect_int(count_since("RSP_DATA", a, -1, from) + count_since("RSP_ACK", a, -1, from), 0,
                 {what, ": responses on the line"});
    endfunction

    // Check the L1 states after a rebuild: the holders in S, every other core in I
    static function void rec_check_states(addr_t a, bit [MAX_CORES-1:0] holders, string what);
      for (int c = 0; c < NUM_CORES; c++)
        expect_int(ref_model.l1_of(a, c), holders[c] ? ST_S : ST_I, $sformatf("%s: L1 state of core %0d", what, c));
    endfunction

    // Use a rebuilt entry. A read from a core that never held the line probes nothing, because the entry lists
    // holders in S only, and is granted S. A store from another such core then invalidates exactly the holders,
    // that reader included. Every core reads the line last, and every copy is dropped.
    static task rec_follow(addr_t a, bit [MAX_CORES-1:0] holders, int reader, int writer, string what);
      longint start;

      // Read from a core that never held the line
      start = cycle;
      load(reader, a);
      wait_idle();
      expect_int(count_since("PRB", a, -1, start), 0, $sformatf("%s: probes for the read of core %0d", what, reader));
      expect_int(count_since("RSP_DATA", a, reader, start), 1, $sformatf("%s: responses to core %0d", what, reader));
      expect_int(event_value_since("RSP_DATA", a, reader, start), GRANT_S, $sformatf("%s: grant to core %0d", what, reader));
      holders[reader] = 1'b1;

      // Store from another core that never held it
      start = cycle;
      store(writer, a);
      wait_idle();
      for (int c = 0; c < NUM_CORES; c++) begin
        expect_int(count_since("PRB", a, c, start), holders[c] ? 1 : 0,
                   $sformatf("%s: probes of core %0d for the store of core %0d", what, c, writer));
        if (holders[c] && count_since("PRB", a, c, start) > 0)
          expect_int(event_value_since("PRB", a, c, start), PRB_INVALIDATE,
                     $sformatf("%s: type of the probe of core %0d for the store", what, c));
      end
      expect_int(event_value_since("RSP_DATA", a, writer, start), GRANT_E, $sformatf("%s: grant to core %0d", what, writer));

      // Read everywhere, then drop every copy
      for (int c = 0; c < NUM_CORES; c++) load(c, a);
      wait_idle();
      for (int c = 0; c < NUM_CORES; c++) flush(c, a);
      wait_idle();
    endtask

    // Expect the one log entry of the error and clear the interrupt
    static task rec_check_log(addr_t a, int way);
      errlog_collect(1);
      wait_cycles(200);
      errlog_poll();
      expect_log(ERR_UE_RECOVERED, ARR_DIR, bank_of(a), set_of(a), way, 0);
      expect_log_empty();
      reg_write(REG_IRQ_STATUS, 1 << IRQ_UE_RECOVERED);
    endtask

    // Give line A's directory entry a double-bit error while one L1 holds A in M, or two hold it in S, then send a
    // read of line B of the same set from a core that holds neither. B is in the L2 alone (a hit) or nowhere (a miss).
    // The read's lookup finds the error in an entry it does not act on, so the bank runs a directory recovery of A:
    // a downgrade probe to every core, no fabric request and no response. The probes must come within 200 cycles of
    // the read's response and of the rise of irq_err. With every PRB and RSP ready and L1s that answer a probe at
    // once, the recovery needs a pass, its probes and their acks, far less than that. An M holder's data goes into the
    // L2, so the later reads return the stored value, and the holders are left in S.
    static task other_line_case(int index, bit modified, bit miss);
      addr_t a;
      addr_t b;
      bit [MAX_CORES-1:0] holders;
      int bank;
      int set;
      int way;
      int first;
      int finder;
      int writer;
      longint start;
      longint done_at;
      longint bound;
      longint probed_at;
      string what;
      bank = index % NUM_BANKS;
      set = (60 + 5 * index) % SETS_PER_BANK;
      a = make_addr(bank, set, 1200 + 4 * index);
      b = make_addr(bank, set, 1201 + 4 * index);
      first = index % NUM_CORES;
      finder = (first + 2) % NUM_CORES;
      writer = (first + 3) % NUM_CORES;
      what = $sformatf("line %h %s, %s of line %h by core %0d", a, modified ? "M in one L1" : "S in two L1s",
                       miss ? "miss" : "hit", b, finder);

      // Leave line B in the L2 alone for a hit, then hold line A
      if (!miss) begin
        load(finder, b);
        wait_idle();
        flush(finder, b);
        wait_idle();
      end
      rec_hold(a, first, modified, holders);
      must_find_way(a, way);

      // Flip the entry of line A and read line B
      rec_irq_rise = -1;
      start = cycle;
      rec_flip(a, index, way);
      load(finder, b);
      wait_idle();
      wait_cycles(200);

      // Check the read, the probe round and that nothing else happened on line A
      expect_int(count_since("RSP_DATA", b, finder, start), 1, {what, ": responses to the read of line B"});
      done_at = event_cycle("RSP_DATA", b, finder, start);
      expect_true(rec_irq_rise > start, {what, ": irq_err rose after the flip"});
      bound = done_at + 200;
      if (rec_irq_rise > start && rec_irq_rise + 200 < bound) bound = rec_irq_rise + 200;
      probed_at = rec_check_round(a, start, bound, 1, what);
      rec_check_quiet(a, start, what);
      expect_int(count_since("WRITE_CLEAN", a, -1, start), 0, {what, ": WRITE_CLEANs of line A"});
      rec_check_states(a, holders, what);
      $display("[%0d] %s: irq_err at cycle %0d, line B answered at %0d, every core probed by %0d", cycle, what,
               rec_irq_rise, done_at, probed_at);

      // Use the rebuilt entry, then check the log
      rec_follow(a, holders, finder, writer, what);
      flush(finder, b);
      wait_idle();
      rec_check_log(a, way);
    endtask

    static task test_dir_dbe_other_line();
      int index;
      reset_dut();
      if (NUM_CORES < 4) begin
        fail("dir_dbe_other_line needs four cores");
        return;
      end
      set_backpressure(100);
      evict_mode = 1;
      reg_write(REG_IRQ_ENABLE, 1 << IRQ_UE_RECOVERED);
      index = 0;
      for (int round = 0; round < 2; round++)
        for (int modified = 1; modified >= 0; modified--)
          for (int miss = 0; miss < 2; miss++) begin
            other_line_case(index, modified != 0, miss != 0);
            index++;
          end
    endtask

    // The same error found by the patrol scrubber, one pass every 4 cycles, with no access to the set. The probes
    // must come within 200 cycles of the rise of irq_err.
    static task scrub_probe_case(int index, bit modified);
      addr_t a;
      bit [MAX_CORES-1:0] holders;
      int bank;
      int set;
      int way;
      int first;
      int limit;
      int waited;
      longint start;
      longint probed_at;
      string what;
      bank = index % NUM_BANKS;
      set = (90 + 7 * index) % SETS_PER_BANK;
      a = make_addr(bank, set, 1300 + index);
      first = index % NUM_CORES;
      what = $sformatf("line %h %s, found by the scrubber", a, modified ? "M in one L1" : "S in two L1s");

      // Hold the line and flip its entry
      rec_hold(a, first, modified, holders);
      must_find_way(a, way);
      rec_irq_rise = -1;
      start = cycle;
      rec_flip(a, index, way);

      // Run the scrubber until the error is logged and 200 cycles more
      reg_write(REG_SCRUB_CTRL, (1 << SCRUB_EN_BIT) | (4 << SCRUB_INTERVAL_LSB));
      limit = 8 * SETS_PER_BANK + 2000;
      waited = 0;
      while (rec_irq_rise < 0 && waited < limit) begin
        wait_cycles(1);
        waited++;
      end
      wait_cycles(200);
      reg_write(REG_SCRUB_CTRL, 4 << SCRUB_INTERVAL_LSB);
      wait_idle();

      // Check the probe round and that nothing else happened on the line
      if (rec_irq_rise < 0) begin
        fail($sformatf("%s: irq_err did not rise within %0d cycles of the scrubber's start", what, limit));
        probed_at = -1;
      end else begin
        probed_at = rec_check_round(a, start, rec_irq_rise + 200, 1, what);
      end
      rec_check_quiet(a, start, what);
      expect_int(count_since("WRITE_CLEAN", a, -1, start), 0, {what, ": WRITE_CLEANs"});
      rec_check_states(a, holders, what);
      $display("[%0d] %s: irq_err at cycle %0d, every core probed by %0d", cycle, what, rec_irq_rise, probed_at);

      // Use the rebuilt entry, then check the log
      rec_follow(a, holders, (first + 2) % NUM_CORES, (first + 3) % NUM_CORES, what);
      rec_check_log(a, way);
    endtask

    static task test_dir_dbe_scrub_probe();
      reset_dut();
      if (NUM_CORES < 4) begin
        fail("dir_dbe_scrub_probe needs four cores");
        return;
      end
      set_backpressure(100);
      evict_mode = 1;
      reg_write(REG_IRQ_ENABLE, 1 << IRQ_UE_RECOVERED);
      for (int index = 0; index < 4; index++) scrub_probe_case(index, index % 2 == 0);
    endtask

    // Flip line A's entry as above, send the read of line B that finds the error, and start a clean by address of A
    // lead cycles after that read is handed to the L1 model, or before it when lead is negative. The sweep aims at a
    // clean whose lookup meets the entry that B's lookup wrote rebuilt, so that the recovery is left to the clean's
    // probe round. Neighbouring offsets give a clean that finds the error itself or one that comes after the recovery.
    // Which of these a case reached cannot be seen at the ports, so every case checks what holds for all of them:
    // every core gets a downgrade probe of A and no invalidate, A goes to no RSP and to the fabric only as the
    // WRITE_CLEAN of the L1's M data (MAINT_STATUS.WRITEBACKS 1 then, 0 for S holders), the holders are left in S, and
    // the entry lists exactly them afterwards: a read from a core that never held A probes nothing and is granted S,
    // and a store from another such core invalidates exactly the holders and that reader.
    static task clean_rebuilt_case(int index, bit modified, int lead);
      addr_t a;
      addr_t b;
      bit [MAX_CORES-1:0] holders;
      int bank;
      int set;
      int way;
      int first;
      int finder;
      int writebacks;
      longint start;
      longint started;
      longint probed_at;
      string what;
      bank = index % NUM_BANKS;
      set = (110 + 3 * index) % SETS_PER_BANK;
      a = make_addr(bank, set, 1400 + 4 * index);
      b = make_addr(bank, set, 1401 + 4 * index);
      first = index % NUM_CORES;
      finder = (first + 2) % NUM_CORES;
      what = $sformatf("line %h %s, clean %0d cycles after the read of line %h", a, modified ? "M in one L1" : "S in two L1s",
                       lead, b);

      // Leave line B in the L2 alone, hold line A and set the clean's address
      load(finder, b);
      wait_idle();
      flush(finder, b);
      wait_idle();
      rec_hold(a, first, modified, holders);
      must_find_way(a, way);
      lt_tests_maint::mnt_set_addr(a);

      // Flip the entry of line A, then read line B and start the clean
      rec_irq_rise = -1;
      start = cycle;
      rec_flip(a, index, way);
      fork
        begin
          if (lead < 0) wait_cycles(-lead);
          load(finder, b);
        end
        begin
          if (lead > 0) wait_cycles(lead);
          lt_tests_maint::mnt_start(MAINT_CLEAN_ADDR);
          started = cycle;
        end
      join
      lt_tests_maint::mnt_wait_done(writebacks, what);
      wait_idle();
      wait_cycles(200);

      // Check the clean, the probes and the L1 states
      expect_int(writebacks, modified ? 1 : 0, {what, ": MAINT_STATUS.WRITEBACKS"});
      expect_int(count_since("WRITE_CLEAN", a, -1, start), modified ? 1 : 0, {what, ": WRITE_CLEANs of line A"});
      if (modified) expect_true(rec_home_current(a), {what, ": the home node holds the L1's stored data"});
      expect_int(count_since("RSP_DATA", b, finder, start), 1, {what, ": responses to the read of line B"});
      probed_at = rec_check_round(a, start, cycle, 0, what);
      rec_check_quiet(a, start, what);
      rec_check_states(a, holders, what);
      $display("[%0d] %s: line B sent at cycle %0d, clean started at %0d, every core probed by %0d", cycle, what,
               event_cycle("REQ", b, finder, start), started, probed_at);

      // Use the rebuilt entry, then check the log
      rec_follow(a, holders, finder, (first + 3) % NUM_CORES, what);
      flush(finder, b);
      wait_idle();
      rec_check_log(a, way);
    endtask

    static task test_dir_dbe_clean_rebuilt();
      int index;
      reset_dut();
      if (NUM_CORES < 4) begin
        fail("dir_dbe_clean_rebuilt needs four cores");
        return;
      end
      set_backpressure(100);
      evict_mode = 1;
      mnt_check_writes = 1;
      reg_write(REG_IRQ_ENABLE, 1 << IRQ_UE_RECOVERED);
      index = 0;
      for (int modified = 1; modified >= 0; modified--)
        for (int lead = -8; lead <= 32; lead += 4) begin
          clean_rebuilt_case(index, modified != 0, lead);
          index++;
        end
      $display("[%0d] %0d cleans swept around the read that finds the error", cycle, index);
    endtask

    // Send one WRITE_PARTIAL with known data
    static function void osp_partial(int core, addr_t a, line_t data, bmask_t mask);
      cmd_t cmd;
      cmd = '{default: '0};
      cmd.kind = CMD_PARTIAL;
      cmd.addr = a;
      cmd.data = data;
      cmd.mask = mask;
      cmd_q[core].push_back(cmd);
    endfunction

    // Tell which of the stores a line shows, latest first: a letter for a store whose bytes show, lower case where
    // later stores that show cover every byte, and a dash where its bytes do not show
    static function string osp_shown(line_t value, line_t data[4], bmask_t mask[4]);
      string shown;
      string letters;
      string hidden;
      bmask_t covered;
      bmask_t open_bytes;
      bit all;
      shown = "";
      letters = "ABCD";
      hidden = "abcd";
      covered = '0;
      for (int k = 3; k >= 0; k--) begin
        open_bytes = mask[k] & ~covered;
        all = 1;
        for (int b = 0; b < LINE_BYTES; b++) if (open_bytes[b] && value[8*b +: 8] != data[k][8*b +: 8]) all = 0;
        if (open_bytes == '0) shown = {hidden.substr(k, k), shown};
        else if (all) shown = {letters.substr(k, k), shown};
        else shown = {"-", shown};
        if (open_bytes != '0 && all) covered |= mask[k];
      end
      return shown;
    endfunction

    // Hold every MSHR of bank 0 with reads whose fills wait, then send core 0's stores A and B to line X around a
    // read of X from core 1, and stores C and D once the reads have waited a while. A waits for an MSHR, so the read
    // and B park behind it. The first held fill is let go let_go cycles after A, which frees the MSHR that A
    // takes before, between or after the arrivals of C and D. Every read of X must show the memory value with a
    // prefix of A, B, C and D applied in that order, and the final line all four.
    static task order_store_case(int index, int let_go, output bit failed);
      addr_t x;
      addr_t blocking[$];
      line_t base;
      line_t data[4];
      bmask_t mask[4];
      line_t step_value[5];
      longint start;
      longint unique_at;
      int x_set;
      int matched;
      int errors_before;
      string what;
      string acks;
      string sent;
      reset_dut();
      errors_before = errors;
      osp_on = 1;
      osp_data.delete();
      osp_core.delete();
      osp_from.delete();
      osp_to.delete();
      x_set = (5 + 7 * index) % SETS_PER_BANK;
      x = make_addr(0, x_set, 2000 + index);
      osp_line = x;
      what = $sformatf("case %0d, line X %h, first fill let go %0d cycles after A", index, x, let_go);

      // Pick the stores and the line after each of them, in order
      mask[0] = {32'h26e6_f46a, 32'h0};
      mask[1] = {32'h0000_ff00, 32'h0};
      mask[2] = {32'h0, 32'h6fc4_f216};
      mask[3] = {32'h0000_ff00, 32'h0};
      for (int k = 0; k < 4; k++) data[k] = rnd_line();
      base = init_line(x);
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (mask[2][b] && data[2][8*b +: 8] == base[8*b +: 8]) data[2][8*b +: 8] = ~base[8*b +: 8];
        if (mask[3][b] && data[3][8*b +: 8] == data[1][8*b +: 8]) data[3][8*b +: 8] = ~data[1][8*b +: 8];
      end
      step_value[0] = base;
      for (int k = 0; k < 4; k++) begin
        step_value[k+1] = step_value[k];
        for (int b = 0; b < LINE_BYTES; b++) if (mask[k][b]) step_value[k+1][8*b +: 8] = data[k][8*b +: 8];
      end

      // Fill every MSHR of bank 0 with reads of other sets, whose fills are held
      for (int m = 0; m < MSHRS_PER_BANK; m++) begin
        blocking.push_back(make_addr(0, (x_set + 1 + m) % SETS_PER_BANK, 3000 + MSHRS_PER_BANK * index + m));
        fill_hold[blocking[m]] = 1;
        store(1 + m % (NUM_CORES - 1), blocking[m]);
      end
      foreach (blocking[m]) wait_event("READ_UNIQUE", blocking[m], -1, cycle - 100);

      // Send A, the read and B, then C and D, and let the first held fill go
      start = cycle;
      fork
        begin
          osp_partial(0, x, data[0], mask[0]);
          pause(0, 3);
          osp_partial(0, x, data[1], mask[1]);
          pause(0, 140);
          osp_partial(0, x, data[2], mask[2]);
          osp_partial(0, x, data[3], mask[3]);
        end
        begin
          wait_cycles(2);
          load(1, x);
        end
        begin
          wait_cycles(let_go);
          fill_hold.delete(blocking[0]);
          wait_cycles(220 - let_go);
          foreach (blocking[m]) fill_hold.delete(blocking[m]);
        end
      join
      wait_idle();

      // Read X once more from core 1
      flush(1, x);
      wait_idle();
      load(1, x);
      wait_idle();
      osp_on = 0;

      // Check every read of X against the stores in order
      unique_at = event_cycle("READ_UNIQUE", x, -1, start);
      acks = "";
      for (longint at = event_cycle("RSP_ACK", x, 0, start); at >= 0; at = event_cycle("RSP_ACK", x, 0, at + 1))
        acks = {acks, $sformatf(" %0d", at - start)};
      foreach (osp_data[i]) begin
        matched = -1;
        for (int k = 0; k <= 4; k++) if (osp_data[i] == step_value[k]) matched = k;
        if (i == osp_data.size() - 1) begin
          if (matched != 4)
            fail($sformatf("%s: final read of X by core %0d shows stores %s, expected ABCD (word 5 %h, expected %h)",
                           what, osp_core[i], osp_shown(osp_data[i], data, mask), osp_data[i][64*5 +: 64],
                           step_value[4][64*5 +: 64]));
        end else if (matched < 0) begin
          fail($sformatf("%s: read of X by core %0d, cycles %0d to %0d, shows stores %s, which is no prefix of ABCD",
                         what, osp_core[i], osp_from[i] - start, osp_to[i] - start,
                         osp_shown(osp_data[i], data, mask)));
        end
      end
      expect_true(unique_at - start > let_go, {what, ": READ_UNIQUE of X after the first held fill is let go"});
      if (osp_data.size() < 2) fail($sformatf("%s: %0d reads of X answered, expected 2", what, osp_data.size()));
      expect_int(count_since("RSP_ACK", x, 0, start), 4, {what, ": store acks"});
      sent = "";
      for (longint at = event_cycle("REQ", x, 0, start); at >= 0; at = event_cycle("REQ", x, 0, at + 1))
        sent = {sent, $sformatf(" %0d", at - start)};
      $display("[%0d] %s: stores sent at%s, READ_UNIQUE of X at %0d, acks at%s, first read of X shows %s, final %s",
               cycle, what, sent, unique_at - start, acks,
               osp_data.size() > 0 ? osp_shown(osp_data[0], data, mask) : "nothing",
               osp_data.size() > 0 ? osp_shown(osp_data[osp_data.size() - 1], data, mask) : "nothing");
      failed = errors != errors_before;
    endtask

    static task test_order_store_behind_parked();
      int cases;
      int failures;
      bit failed;
      if (NUM_CORES < 2) begin
        fail("order_store_behind_parked needs two cores");
        return;
      end
      set_backpressure(100);
      l1_sets = L1_MAX_SETS;
      l1_ways = 4;
      home_rt = 30;
      cases = 0;
      failures = 0;
      // Step by one cycle where the free meets the arrivals of C and D, by two elsewhere
      for (int let_go = 96; let_go <= 176; let_go += (let_go >= 124 && let_go < 144) ? 1 : 2) begin
        order_store_case(cases, let_go, failed);
        cases++;
        if (failed) failures++;
      end
      home_rt = 64;
      $display("[%0d] %0d cases swept over the first free MSHR, %0d failed", cycle, cases, failures);
    endtask

    // Run a test of this group, or return 0 when the name is not one of them
    static task run(string name, output bit found);
      found = 1;
      case (name)
        "wbb_release_sweep": test_wbb_release_sweep();
        "dir_dbe_upgrade_snoop": test_dir_dbe_upgrade_snoop(0);
        "dir_dbe_snp_shared_lookup": test_dir_dbe_upgrade_snoop(1);
        "maint_snoop_probe": test_maint_snoop_probe();
        "maint_snoop_bound": test_maint_snoop_bound();
        "reset_miss_phases": test_reset_miss_phases();
        "err_snoop_maint_finders": test_err_snoop_maint_finders();
        "dir_dbe_evict_then_access": test_dir_dbe_evict(0);
        "dir_dbe_evict_probes": test_dir_dbe_evict(1);
        "stall_rsp": stall_test("rsp", 250);
        "stall_prb": stall_test("prb", 250);
        "stall_freq": stall_test("freq", 250);
        "stall_fsrsp": stall_test("fsrsp", 200);
        "stall_fdat_dn": stall_test("fdat_dn", 200);
        "stall_fsnp": stall_test("fsnp", 200);
        "stall_all": stall_test("all", 120);
        "dir_dbe_random": test_dir_dbe_random();
        "snoop_hold_line": test_snoop_hold_line();
        "dir_dbe_other_line": test_dir_dbe_other_line();
        "dir_dbe_scrub_probe": test_dir_dbe_scrub_probe();
        "dir_dbe_clean_rebuilt": test_dir_dbe_clean_rebuilt();
        "order_store_behind_parked": test_order_store_behind_parked();
        default: found = 0;
      endcase
    endtask
  endclass

  // Find the test in this group
  task automatic run_test_cov(string name, output bit found);
    lt_tests_cov::run(name, found);
  endtask
