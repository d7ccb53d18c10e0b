// Top-level tests: store order of one core under MSHR pressure

  // Hot lines of the store order test
  // Each hot line has one writer core, which sends it nothing but WRITE_PARTIALs. The monitor below keeps the line's
  // value after each of those stores in acceptance order, built from the REQ transfers alone, and matches every read
  // of the line on the core ports against that list.
  localparam int ORDER_MAX_LINES = 16;

  typedef struct {
    bit open;
    bit store;
    int line;
    int index;
    longint sent;
    int floor;
    line_t data;
  } order_txn_t;

  bit order_on;
  int order_hot[addr_t];
  addr_t order_addr[ORDER_MAX_LINES];
  int order_writer[ORDER_MAX_LINES];
  int order_lines;
  line_t order_value[ORDER_MAX_LINES][$];
  longint order_accepted[ORDER_MAX_LINES][$];
  longint order_ack_cycle[ORDER_MAX_LINES][$];
  int order_open[ORDER_MAX_LINES];
  int order_top[ORDER_MAX_LINES];
  int order_seen[ORDER_MAX_LINES][MAX_CORES];
  longint order_last_read[ORDER_MAX_LINES];
  order_txn_t order_txn[MAX_CORES][NUM_TXN];
  int order_fabric_open[MAX_BANKS];
  int order_fabric_bank[int];

  // Figures
  longint order_stores;
  longint order_reads;
  longint order_reads_behind;
  longint order_reads_between;
  longint order_hot_fetches;
  longint order_full_cycles;
  int order_open_most;
  int order_stores_most;
  int order_errors;

  // Apply one WRITE_PARTIAL beat to a line value
  function automatic line_t order_apply(line_t value, bit beat, logic [BEAT_W-1:0] data, logic [BEAT_BYTES-1:0] mask);
    for (int b = 0; b < BEAT_BYTES; b++)
      if (mask[b]) value[BEAT_W*beat + 8*b +: 8] = data[8*b +: 8];
    return value;
  endfunction

  function automatic int order_words_differ(line_t a, line_t b);
    int count;
    count = 0;
    for (int w = 0; w < LINE_WORDS; w++) if (a[64*w +: 64] != b[64*w +: 64]) count++;
    return count;
  endfunction

  // List a line's stores with their REQ and ack cycles
  function automatic void order_list_stores(int h, int first, int last);
    if (first < 1) first = 1;
    for (int k = first; k <= last; k++)
      $display("  line %h store %0d: accepted at cycle %0d, acked at cycle %0d, value then %h", order_addr[h], k,
               order_accepted[h][k-1], order_ack_cycle[h][k-1], order_value[h][k]);
  endfunction

  function automatic void order_fail(string msg);
    order_errors++;
    fail($sformatf("store order: %s", msg));
  endfunction

  function automatic void order_request(int core, int txn, int opcode, addr_t a, bit beat, logic [BEAT_W-1:0] data,
                                        logic [BEAT_BYTES-1:0] mask);
    int h;
    order_txn_t entry;
    if (!order_hot.exists(a)) return;
    h = order_hot[a];
    if (opcode == OP_EVICT) return;
    if (order_txn[core][txn].open)
      order_fail($sformatf("core %0d reused txn %0d on line %h before its response", core, txn, a));
    entry = '{default: '0};
    entry.open = 1;
    entry.line = h;
    entry.sent = cycle;
    if (opcode == OP_WRITE_PARTIAL) begin
      if (core != order_writer[h])
        order_fail($sformatf("core %0d sent a WRITE_PARTIAL to line %h, whose writer is core %0d", core, a,
                             order_writer[h]));
      order_value[h].push_back(order_apply(order_value[h][$], beat, data, mask));
      order_accepted[h].push_back(cycle);
      order_ack_cycle[h].push_back(-1);
      order_open[h]++;
      if (order_open[h] > order_stores_most) order_stores_most = order_open[h];
      entry.store = 1;
      entry.index = order_value[h].size() - 1;
      order_stores++;
    end else if (opcode == OP_RD_SHARED) begin
      entry.floor = order_top[h];
    end else begin
      order_fail($sformatf("core %0d sent opcode %0d to hot line %h, which the test never issues", core, opcode, a));
      return;
    end
    order_txn[core][txn] = entry;
  endfunction

  function automatic void order_acked(int core, int txn);
    int h;
    if (!order_txn[core][txn].open) return;
    h = order_txn[core][txn].line;
    if (!order_txn[core][txn].store) begin
      order_fail($sformatf("core %0d txn %0d, a RD_SHARED of line %h, was answered with an ack", core, txn,
                           order_addr[h]));
      return;
    end
    if (order_txn[core][txn].index > order_top[h]) order_top[h] = order_txn[core][txn].index;
    order_ack_cycle[h][order_txn[core][txn].index - 1] = cycle;
    order_open[h]--;
    order_txn[core][txn].open = 0;
  endfunction

  // Match a finished read against the values after each prefix of the writer's stores
  // The floor is the last store acked before the read was accepted, since an acked store has taken effect and
  // the stores before it with it. The ceiling is the last store accepted before the read's last beat.
  function automatic void order_check_read(int core, int txn);
    int h;
    int floor;
    int ceiling;
    int found;
    int anywhere;
    int nearest;
    int fewest;
    int word;
    line_t seen;
    string read;
    h = order_txn[core][txn].line;
    seen = order_txn[core][txn].data;
    floor = order_txn[core][txn].floor;
    if (order_seen[h][core] > floor) floor = order_seen[h][core];
    ceiling = order_value[h].size() - 1;
    while (ceiling > 0 && order_accepted[h][ceiling-1] >= cycle) ceiling--;
    found = -1;
    anywhere = -1;
    for (int k = 0; k <= ceiling && found < 0; k++)
      if (order_value[h][k] == seen) begin
        if (anywhere < 0) anywhere = k;
        if (k >= floor) found = k;
      end
    order_reads++;
    order_last_read[h] = cycle;
    if (found >= 0) begin
      order_seen[h][core] = found;
      if (found < ceiling) order_reads_behind++;
      if (order_txn[core][txn].floor < ceiling) order_reads_between++;
      return;
    end
    read = $sformatf("line %h read by core %0d txn %0d (accepted at cycle %0d)", order_addr[h], core, txn,
                     order_txn[core][txn].sent);
    if (order_errors == 0) order_list_stores(h, floor - 4, ceiling);
    if (anywhere >= 0) begin
      order_fail($sformatf("%s holds the value after store %0d of core %0d, expected after store %0d to %0d", read,
                           anywhere, order_writer[h], floor, ceiling));
      return;
    end

    // Report the word that differs from the nearest allowed value
    nearest = floor;
    fewest = LINE_WORDS + 1;
    for (int k = floor; k <= ceiling; k++)
      if (order_words_differ(order_value[h][k], seen) < fewest) begin
        fewest = order_words_differ(order_value[h][k], seen);
        nearest = k;
      end
    word = 0;
    while (word < LINE_WORDS - 1 && order_value[h][nearest][64*word +: 64] == seen[64*word +: 64]) word++;
    order_fail($sformatf("%s is the value after no prefix of the %0d stores of core %0d (allowed %0d to %0d)", read,
                         ceiling, order_writer[h], floor, ceiling));
    order_fail($sformatf("%s: nearest is after store %0d, word %0d expected %h, read %h", read, nearest, word,
                         order_value[h][nearest][64*word +: 64], seen[64*word +: 64]));
  endfunction

  function automatic void order_data(int core, int txn, bit beat, logic [BEAT_W-1:0] data,
                                     logic [BEAT_WORDS-1:0] poison);
    if (!order_txn[core][txn].open) return;
    if (order_txn[core][txn].store) begin
      order_fail($sformatf("core %0d txn %0d, a WRITE_PARTIAL of line %h, was answered with data", core, txn,
                           order_addr[order_txn[core][txn].line]));
      return;
    end
    if (poison != '0)
      order_fail($sformatf("core %0d read line %h with poison %b on beat %0d", core,
                           order_addr[order_txn[core][txn].line], poison, beat));
    order_txn[core][txn].data[BEAT_W*beat +: BEAT_W] = data;
    if (beat) begin
      order_check_read(core, txn);
      order_txn[core][txn].open = 0;
    end
  endfunction

  // Watch the core ports and count fabric reads per bank
  // REQ transfers are taken before the RSP transfers of the same cycle, so that a read's floor counts only the acks
  // of earlier cycles.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < MAX_CORES; c++) for (int t = 0; t < NUM_TXN; t++) order_txn[c][t].open = 0;
      for (int b = 0; b < MAX_BANKS; b++) order_fabric_open[b] = 0;
      order_fabric_bank.delete();
    end else if (order_on) begin
      // Take requests, then responses
      for (int c = 0; c < NUM_CORES; c++)
        if (core_req_valid[c] && core_req_ready[c])
          order_request(c, int'(core_req_txn_id[c*TXN_W +: TXN_W]), int'(core_req_opcode[c*REQ_OP_W +: REQ_OP_W]),
                        core_req_addr[c*LA_W +: LA_W], core_req_beat[c], core_req_data[c*BEAT_W +: BEAT_W],
                        core_req_byte_mask[c*BEAT_BYTES +: BEAT_BYTES]);
      for (int c = 0; c < NUM_CORES; c++)
        if (core_rsp_valid[c] && core_rsp_ready[c]) begin
          if (core_rsp_data_valid[c])
            order_data(c, int'(core_rsp_txn_id[c*TXN_W +: TXN_W]), core_rsp_beat[c], core_rsp_data[c*BEAT_W +: BEAT_W],
                       core_rsp_poison[c*BEAT_WORDS +: BEAT_WORDS]);
          if (core_rsp_ack_valid[c]) order_acked(c, int'(core_rsp_ack_txn_id[c*TXN_W +: TXN_W]));
        end

      // Count fabric reads open per bank
      if (fab_req_valid && fab_req_ready
          && (fab_req_opcode == FOP_READ_SHARED || fab_req_opcode == FOP_READ_UNIQUE)) begin
        if (order_hot.exists(fab_req_addr)) order_hot_fetches++;
        order_fabric_bank[int'(fab_req_txn_id)] = bank_of(fab_req_addr);
        order_fabric_open[bank_of(fab_req_addr)]++;
      end
      if (fab_up_valid && fab_up_ready && fab_up_data_valid && fab_up_beat
          && order_fabric_bank.exists(int'(fab_up_txn_id))) begin
        order_fabric_open[order_fabric_bank[int'(fab_up_txn_id)]]--;
        order_fabric_bank.delete(int'(fab_up_txn_id));
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (order_fabric_open[b] >= MSHRS_PER_BANK) order_full_cycles++;
        if (order_fabric_open[b] > order_open_most) order_open_most = order_fabric_open[b];
      end
    end
  end

  // Tests are static methods, so that Verilator builds each as a function of its own instead of
  // inlining every test into the one process that calls run_test
  class lt_tests_order extends lt_tb_steps;
    static int hot_set[MAX_BANKS];
    static int own_lines[MAX_CORES][$];
    static int read_lines[MAX_CORES][$];
    static int last_store[MAX_CORES];
    static addr_t to_drop[MAX_CORES][$];
    static int busy_bank;

    // Pick a line that misses, mostly in the phase's busy bank and about a third of the time in its bank's hot set
    static function addr_t background_line();
      int bank;
      bank = chance(70) ? busy_bank : rnd(NUM_BANKS);
      return make_addr(bank, chance(35) ? hot_set[bank] : rnd(SETS_PER_BANK), 32 + rnd(1024));
    endfunction

    // Make a store mask inside one beat, with the line's key word whole and the other words whole, in part or not
    // at all, so that every two stores to one beat overlap on whole bytes
    static function bmask_t store_mask(int beat, int key);
      bmask_t mask;
      int word;
      mask = '0;
      for (int w = 0; w < BEAT_WORDS; w++) begin
        word = BEAT_WORDS * beat + w;
        if (w == key || chance(40)) mask[8*word +: 8] = 8'hff;
        else if (chance(20)) mask[8*word +: 8] = 8'(rnd(256));
      end
      return mask;
    endfunction

    static function void hot_store(int core);
      int h;
      if (own_lines[core].size() == 0) return;
      h = (last_store[core] >= 0 && chance(70)) ? last_store[core] : own_lines[core][rnd(own_lines[core].size())];
      last_store[core] = h;
      partial(core, order_addr[h], store_mask(chance(80) ? h % 2 : 1 - h % 2, h % BEAT_WORDS));
    endfunction

    static function void background_op(int core);
      addr_t a;
      int pick;
      a = background_line();
      pick = rnd(100);
      if (pick < 60) load(core, a);
      else if (pick < 80) store(core, a);
      else if (pick < 90) partial(core, a, store_mask(rnd(2), rnd(BEAT_WORDS)));
      else flush(core, a);
    endfunction

    // Queue the next command of one core
    static function void next_op(int core);
      int pick;
      int h;
      pick = rnd(100);
      if (pick < 35 && own_lines[core].size() > 0) begin
        repeat (chance(25) ? 3 : 1) hot_store(core);
      end else if (pick < 55 && read_lines[core].size() > 0) begin
        h = read_lines[core][rnd(read_lines[core].size())];
        load(core, order_addr[h]);
        to_drop[core].push_back(order_addr[h]);
      end else if (pick < 65 && to_drop[core].size() > 0) begin
        flush(core, to_drop[core].pop_front());
      end else begin
        background_op(core);
      end
    endfunction

    // Choose the hot lines, each bank's in one set, with writers spread over the cores
    static function void choose_lines(int per_bank);
      addr_t a;
      order_hot.delete();
      order_lines = 0;
      for (int c = 0; c < MAX_CORES; c++) begin
        own_lines[c].delete();
        read_lines[c].delete();
        to_drop[c].delete();
        last_store[c] = -1;
      end
      for (int b = 0; b < NUM_BANKS; b++) hot_set[b] = rnd(SETS_PER_BANK);
      for (int i = 0; i < per_bank; i++)
        for (int b = 0; b < NUM_BANKS && order_lines < ORDER_MAX_LINES; b++) begin
          a = make_addr(b, hot_set[b], 1 + i);
          order_addr[order_lines] = a;
          order_writer[order_lines] = order_lines % NUM_CORES;
          order_hot[a] = order_lines;
          order_value[order_lines] = {init_line(a)};
          order_accepted[order_lines] = {};
          order_ack_cycle[order_lines] = {};
          order_open[order_lines] = 0;
          order_top[order_lines] = 0;
          order_last_read[order_lines] = -1;
          for (int c = 0; c < MAX_CORES; c++) order_seen[order_lines][c] = 0;
          own_lines[order_lines % NUM_CORES].push_back(order_lines);
          for (int c = 0; c < NUM_CORES; c++) if (c != order_lines % NUM_CORES) read_lines[c].push_back(order_lines);
          $display("[%0d] hot line %0d: %h, bank %0d set %0d, writer core %0d", cycle, order_lines, a, b, hot_set[b],
                   order_lines % NUM_CORES);
          order_lines++;
        end
    endfunction

    static function void report(string when);
      $display("[%0d] %s: %0d stores and %0d reads of hot lines, %0d reads sent with stores open", cycle, when,
               order_stores, order_reads, order_reads_between);
      $display("[%0d] %s: %0d reads older than the last store sent, %0d fabric reads of hot lines", cycle, when,
               order_reads_behind, order_hot_fetches);
      $display("[%0d] %s: %0d bank-cycles with every MSHR on a fabric read, most open %0d", cycle, when,
               order_full_cycles, order_open_most);
      $display("[%0d] %s: at most %0d stores of one hot line outstanding", cycle, when, order_stores_most);
    endfunction

    // Random store order traffic against a slow home node
    // Each hot line's writer keeps several overlapping WRITE_PARTIALs to it outstanding, other cores read it and
    // drop it, misses of every core to other lines of the bank keep its MSHRs busy, and the peer agent snoops hot
    // lines away so that the stores meet misses in flight.
    static task test_order_store_random();
      int home_rts[4] = '{40, 100, 160, 240};
      longint stop_at;
      longint phase_at;
      longint drained_at;
      int h;
      reset_dut();
      log_events = 0;
      l1_ways = 4;
      order_stores = 0;
      order_reads = 0;
      order_reads_behind = 0;
      order_reads_between = 0;
      order_hot_fetches = 0;
      order_full_cycles = 0;
      order_open_most = 0;
      order_stores_most = 0;
      order_errors = 0;
      choose_lines(3);
      order_on = 1;

      // Run the traffic in phases of one home read latency and one busy bank each
      stop_at = cycle + 20000;
      phase_at = cycle;
      while (cycle < stop_at && cycle < max_cycles && order_errors == 0) begin
        if (cycle >= phase_at) begin
          home_rt = home_rts[rnd(4)];
          busy_bank = rnd(NUM_BANKS);
          phase_at = cycle + 2500;
          report($sformatf("home read latency %0d and busy bank %0d from here", home_rt, busy_bank));
        end
        for (int c = 0; c < NUM_CORES; c++) while (cmd_q[c].size() < 6) next_op(c);
        if (home.model.peer_open < 2 && chance(12)) begin
          h = rnd(order_lines);
          peer(chance(70) ? PEER_READ_INV : PEER_READ, order_addr[h]);
        end
        wait_cycles(4);
      end
      report("traffic stopped");
      for (int c = 0; c < NUM_CORES; c++) cmd_q[c].delete();
      drain();
      home_rt = 64;

      // Read every hot line once more from a core that dropped it, which must see every store
      drained_at = cycle;
      for (int i = 0; i < order_lines; i++) begin
        for (int c = 0; c < NUM_CORES; c++)
          if (c != order_writer[i]) begin
            flush(c, order_addr[i]);
            load(c, order_addr[i]);
            break;
          end
      end
      wait_idle();
      for (int i = 0; i < order_lines; i++) begin
        if (order_top[i] != order_value[i].size() - 1)
          order_fail($sformatf("line %h: the last store acked is %0d of %0d", order_addr[i], order_top[i],
                               order_value[i].size() - 1));
        if (order_last_read[i] < drained_at)
          order_fail($sformatf("line %h was not read on a core port after the drain", order_addr[i]));
        $display("[%0d] hot line %h: %0d stores, last read at cycle %0d", cycle, order_addr[i],
                 order_value[i].size() - 1, order_last_read[i]);
      end
      for (int c = 0; c < NUM_CORES; c++)
        for (int t = 0; t < NUM_TXN; t++)
          if (order_txn[c][t].open)
            order_fail($sformatf("core %0d txn %0d to line %h, accepted at cycle %0d, has no response", c, t,
                                 order_addr[order_txn[c][t].line], order_txn[c][t].sent));
      report("end");
      order_on = 0;
      if (order_errors == 0 && (order_stores < 200 || order_reads_between < 50 || order_full_cycles == 0
                                || order_stores_most < 3))
        fail({$sformatf("store order traffic too thin: %0d stores, %0d reads with stores open,", order_stores,
                        order_reads_between),
              $sformatf(" %0d full bank-cycles, at most %0d stores of a line open", order_full_cycles,
                        order_stores_most)});
    endtask

    // Run a test of this group, or return 0 when the name is not one of them
    static task run(string name, output bit found);
      found = 1;
      case (name)
        "order_store_random": test_order_store_random();
        default: found = 0;
      endcase
    endtask
  endclass

  // Find the test in this group
  task automatic run_test_order(string name, output bit found);
    lt_tests_order::run(name, found);
  endtask
