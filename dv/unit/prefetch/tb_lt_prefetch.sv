// Prefetcher unit testbench

// The reference model computes in int and compares with narrower design fields.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_lt_prefetch_run #(
    parameter int NUM_CORES = 4,
    parameter int NUM_WAYS = 16,
    parameter int NUM_BANKS = 4,
    parameter int SETS_PER_BANK = 512,
    parameter int MSHRS_PER_BANK = 12,
    parameter int PA_WIDTH = 44,
    parameter int SEED = 1
) (
    output bit done,
    output int errors
);
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_hash.vh"

  localparam int PAGE_LINES = 64;
  localparam int PAGE_W = LA_W - PREF_OFFSET_W;
  localparam int ENTRIES = NUM_BANKS * NUM_CORES;
  localparam int POP_LIMIT = 64;
  localparam int DISABLE_GRACE = 4;

  string name;
  bit verbose;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Register and throttle levels
  logic [NUM_CORES-1:0] csr_pref_enable = '0;
  logic [NUM_CORES*PREF_DIST_W-1:0] csr_pref_max = '0;
  logic [NUM_CORES*PREF_STEP_W-1:0] part_pref_step = '0;
  wire [NUM_CORES*PREF_DIST_W-1:0] pf_distance;

  // Bank side
  logic [NUM_BANKS-1:0] bk_pref_rpt_valid = '0;
  wire [NUM_BANKS-1:0] bk_pref_rpt_pop;
  logic [NUM_BANKS*LA_W-1:0] bk_pref_rpt_addr = '0;
  logic [NUM_BANKS*PART_W-1:0] bk_pref_rpt_part = '0;
  wire [NUM_BANKS*NUM_CORES-1:0] bk_pref_busy;
  wire [NUM_BANKS-1:0] pf_fill_valid;
  wire [PART_W-1:0] pf_fill_part;
  wire [LA_W-1:0] pf_fill_addr;

  lt_prefetch #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_pref_enable(csr_pref_enable),
      .csr_pref_max(csr_pref_max),
      .part_pref_step(part_pref_step),
      .pf_distance(pf_distance),
      .bk_pref_rpt_valid(bk_pref_rpt_valid),
      .bk_pref_rpt_pop(bk_pref_rpt_pop),
      .bk_pref_rpt_addr(bk_pref_rpt_addr),
      .bk_pref_rpt_part(bk_pref_rpt_part),
      .bk_pref_busy(bk_pref_busy),
      .pf_fill_valid(pf_fill_valid),
      .pf_fill_part(pf_fill_part),
      .pf_fill_addr(pf_fill_addr)
  );

  function automatic void fail(string what);
    $display("%s: FAIL seed %0d cycle %0d: %s", name, SEED, cycle, what);
    errors++;
  endfunction

  function automatic logic [LA_W-1:0] line_of(longint page, int offset);
    logic [LA_W-1:0] line;
    line = page;
    line = (line << PREF_OFFSET_W) | offset[PREF_OFFSET_W-1:0];
    return line;
  endfunction

  function automatic longint page_of(logic [LA_W-1:0] line);
    return longint'(line >> PREF_OFFSET_W);
  endfunction

  function automatic int bank_of(logic [LA_W-1:0] line);
    return int'(lt_bank_of(line));
  endfunction

  // Report queues of the banks: the head is held until the prefetcher pops it
  logic [LA_W-1:0] queue_addr[NUM_BANKS][$];
  int queue_part[NUM_BANKS][$];
  int head_wait[NUM_BANKS];
  int reports_taken;

  function automatic void drive_reports();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bk_pref_rpt_valid[bank] = queue_addr[bank].size() != 0;
      bk_pref_rpt_addr[bank*LA_W+:LA_W] = (queue_addr[bank].size() != 0) ? queue_addr[bank][0] : '0;
      bk_pref_rpt_part[bank*PART_W+:PART_W] =
          (queue_part[bank].size() != 0) ? queue_part[bank][0] : 0;
    end
  endfunction

  always @(negedge clk) drive_reports();

  function automatic int queued_reports();
    int total = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) total += queue_addr[bank].size();
    return total;
  endfunction

  // Prefetch entries of the banks: valid from the cycle after a push for a random time
  // With late_flag set the banks show each entry one cycle later, which the unit interface allows.
  logic [ENTRIES-1:0] entry_valid = '0;
  logic [ENTRIES-1:0] entry_shown = '0;
  logic [ENTRIES-1:0] force_busy = '0;
  bit late_flag = 1'b0;
  int entry_hold[ENTRIES];
  int hold_max = 4;
  assign bk_pref_busy = (late_flag ? entry_shown : entry_valid) | force_busy;

  // Reference model of the stream tables
  bit model_valid[NUM_CORES][PREF_STREAMS];
  longint model_page[NUM_CORES][PREF_STREAMS];
  int model_last[NUM_CORES][PREF_STREAMS];
  int model_stride[NUM_CORES][PREF_STREAMS];
  int model_conf[NUM_CORES][PREF_STREAMS];
  int model_furthest[NUM_CORES][PREF_STREAMS];
  longint model_used[NUM_CORES][PREF_STREAMS];
  longint use_clock;
  bit model_enable[NUM_CORES];
  longint disabled_at[NUM_CORES];
  int model_max[NUM_CORES];
  int model_step[NUM_CORES];
  int rule_count[7];

  // Expected pushes by partition and page, each list in issue order
  logic [LA_W-1:0] expected[string][$];
  int expected_total;
  int pushes_seen;
  int pushes_free;

  // Streams that report their own pushed lines, as demand hits of prefetched lines would
  bit follow_pushes;
  logic [LA_W-1:0] pushed_lines[string][$];
  int taken_count[string];

  // Random mode: pushes are checked against the pages the model holds, not line by line
  bit loose;
  longint evicted_at[string];

  function automatic string key_of(int part, longint page);
    return $sformatf("%0d:%0h", part, page);
  endfunction

  function automatic int scaled_distance(int max, int step);
    case (step)
      PREF_STEP_FULL: return max;
      PREF_STEP_HALF: return (max == 0) ? 0 : ((max / 2 > 0) ? max / 2 : 1);
      PREF_STEP_QUARTER: return (max == 0) ? 0 : ((max / 4 > 0) ? max / 4 : 1);
      default: return 0;
    endcase
  endfunction

  function automatic int model_distance(int part);
    return scaled_distance(model_max[part], model_step[part]);
  endfunction

  function automatic int sign_of(int value);
    return (value < 0) ? -1 : 1;
  endfunction

  function automatic int magnitude(int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic void expect_push(int part, longint page, int offset);
    string key = key_of(part, page);
    expected[key].push_back(line_of(page, offset));
    expected_total++;
  endfunction

  // Issue every candidate of the partition's confident streams, each stream in order
  function automatic void model_issue(int part);
    int distance = model_distance(part);
    if (!model_enable[part] || distance == 0) return;
    for (int entry = 0; entry < PREF_STREAMS; entry++) begin
      if (model_valid[part][entry] && model_conf[part][entry] >= PREF_CONF_SURE) begin
        int stride = model_stride[part][entry];
        forever begin
          int next = model_furthest[part][entry] + stride;
          if (next < 0 || next >= PAGE_LINES) break;
          if ((next - model_last[part][entry]) * sign_of(stride) > distance * magnitude(stride))
            break;
          model_furthest[part][entry] = next;
          expect_push(part, model_page[part][entry], next);
        end
      end
    end
  endfunction

  // Apply one report as the training rules state them
  function automatic void model_report(int part, logic [LA_W-1:0] line);
    longint page = page_of(line);
    int offset = int'(line[PREF_OFFSET_W-1:0]);
    int entry = -1;
    if (!model_enable[part]) begin
      rule_count[6]++;
      return;
    end
    for (int index = 0; index < PREF_STREAMS; index++)
    if (model_valid[part][index] && model_page[part][index] == page) entry = index;
    if (entry < 0) begin
      for (int index = PREF_STREAMS - 1; index >= 0; index--)
      if (!model_valid[part][index]) entry = index;
      if (entry < 0) begin
        entry = 0;
        for (int index = 1; index < PREF_STREAMS; index++)
        if (model_used[part][index] < model_used[part][entry]) entry = index;
        evicted_at[key_of(part, model_page[part][entry])] = cycle;
      end
      model_valid[part][entry] = 1'b1;
      model_page[part][entry] = page;
      model_last[part][entry] = offset;
      model_furthest[part][entry] = offset;
      model_stride[part][entry] = 0;
      model_conf[part][entry] = 0;
      model_used[part][entry] = ++use_clock;
      rule_count[0]++;
    end else begin
      int last = model_last[part][entry];
      int stride = model_stride[part][entry];
      int furthest = model_furthest[part][entry];
      int step = offset - last;
      int ahead = (offset - last) * sign_of(stride);
      model_used[part][entry] = ++use_clock;
      if (model_conf[part][entry] >= PREF_CONF_SURE && stride != 0 && ahead > 0 &&
          (furthest - offset) * sign_of(
              stride
          ) >= 0) begin
        model_last[part][entry] = offset;
        if (model_conf[part][entry] < PREF_CONF_MAX) model_conf[part][entry]++;
        rule_count[1]++;
      end else if ((stride != 0 && ahead <= 0 && ahead >= -PREF_LAG_MAX) || step == 0) begin
        rule_count[2]++;
      end else if (step == stride) begin
        model_last[part][entry] = offset;
        if (model_conf[part][entry] < PREF_CONF_MAX) model_conf[part][entry]++;
        rule_count[3]++;
      end else if (step >= -PREF_STRIDE_MAX && step <= PREF_STRIDE_MAX) begin
        model_stride[part][entry] = step;
        model_conf[part][entry] = 1;
        model_last[part][entry] = offset;
        model_furthest[part][entry] = offset;
        rule_count[4]++;
      end else begin
        model_stride[part][entry] = 0;
        model_conf[part][entry] = 0;
        model_last[part][entry] = offset;
        model_furthest[part][entry] = offset;
        rule_count[5]++;
      end

      // Pull furthest up to last when it is not ahead of it
      stride = model_stride[part][entry];
      if (stride != 0 && (model_furthest[part][entry] - model_last[part][entry]) * sign_of(
              stride
          ) <= 0)
        model_furthest[part][entry] = model_last[part][entry];
    end
    model_issue(part);
  endfunction

  function automatic void model_clear_part(int part);
    string keys[$];
    for (int entry = 0; entry < PREF_STREAMS; entry++) model_valid[part][entry] = 1'b0;
    foreach (expected[key]) if (key.atoi() == part) keys.push_back(key);
    foreach (keys[index]) begin
      expected_total -= expected[keys[index]].size();
      expected.delete(keys[index]);
    end
  endfunction

  function automatic void model_clear();
    for (int part = 0; part < NUM_CORES; part++) model_clear_part(part);
    expected.delete();
    expected_total = 0;
  endfunction

  // Check one push against the bank model and the expected lines
  function automatic void check_push(int bank, int part, logic [LA_W-1:0] line);
    string key;
    int found = -1;
    pushes_seen++;
    if (verbose)
      $display("%s: cycle %0d push %h partition %0d bank %0d", name, cycle, line, part, bank);
    if (part >= NUM_CORES) begin
      fail($sformatf("push of partition %0d, which the configuration lacks", part));
      return;
    end
    if (bank != bank_of(line))
      fail($sformatf("line %h pushed to bank %0d, expected bank %0d", line, bank, bank_of(line)));
    if (entry_valid[bank*NUM_CORES+part] || force_busy[bank*NUM_CORES+part])
      fail($sformatf(
           "line %h of partition %0d pushed into the busy entry of bank %0d", line, part, bank));
    if (!model_enable[part]) begin
      if (cycle - disabled_at[part] > DISABLE_GRACE)
        fail($sformatf(
             "line %h pushed for partition %0d, disabled since cycle %0d",
             line,
             part,
             disabled_at[part]
             ));
      pushes_free++;
      return;
    end
    key = key_of(part, page_of(line));
    if (loose) begin
      bit held = 1'b0;
      for (int entry = 0; entry < PREF_STREAMS; entry++)
      if (model_valid[part][entry] && model_page[part][entry] == page_of(line)) held = 1'b1;
      if (!held && !(evicted_at.exists(key) && cycle - evicted_at[key] <= 16))
        fail($sformatf(
             "line %h pushed for partition %0d, whose streams do not hold its page", line, part));
      pushes_free++;
      return;
    end
    if (expected.exists(key))
      for (int index = 0; index < expected[key].size(); index++)
      if (found < 0 && expected[key][index] == line) found = index;
    if (found < 0) begin
      fail($sformatf(
           "unexpected push of line %h, partition %0d, bank %0d (expected next %s)",
           line,
           part,
           bank,
           (expected.exists(
               key
           ) && expected[key].size() != 0) ? $sformatf(
               "%h", expected[key][0]
           ) : "none in this page"
           ));
      return;
    end
    if (found > 0)
      fail($sformatf(
           "line %h of partition %0d pushed out of order, expected %h first",
           line,
           part,
           expected[key][0]
           ));
    expected[key].delete(found);
    expected_total--;
    if (expected[key].size() == 0) expected.delete(key);
    if (follow_pushes) pushed_lines[key].push_back(line);
  endfunction

  // Take the head of a bank's queue into the model
  logic [LA_W-1:0] taken_log[$];
  function automatic void take_report(int bank);
    logic [LA_W-1:0] line = queue_addr[bank].pop_front();
    int part = queue_part[bank].pop_front();
    reports_taken++;
    taken_log.push_back(line);
    taken_count[key_of(part, page_of(line))]++;
    if (verbose)
      $display("%s: cycle %0d report %h partition %0d bank %0d", name, cycle, line, part, bank);
    model_report(part, line);
  endfunction

  // Watch the ports each cycle
  int reset_cycles;
  always @(posedge clk) watch_cycle();

  task automatic watch_cycle();
    if (!rst_n) begin
      reset_cycles <= reset_cycles + 1;
      if (reset_cycles >= 1 && bk_pref_rpt_pop !== '0) fail("report popped during reset");
      if (reset_cycles >= 1 && pf_fill_valid !== '0) fail("fill pushed during reset");
      entry_valid <= '0;
    end else begin
      reset_cycles <= 0;

      // Pops, at most one per cycle and only of a valid head
      if (!$onehot0(bk_pref_rpt_pop)) fail($sformatf("pops %b in one cycle", bk_pref_rpt_pop));
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bk_pref_rpt_pop[bank] === 1'b1) begin
          if (!bk_pref_rpt_valid[bank]) fail($sformatf("bank %0d popped with no report", bank));
          else take_report(bank);
          head_wait[bank] = 0;
        end else if (bk_pref_rpt_valid[bank]) begin
          head_wait[bank]++;
          if (head_wait[bank] == POP_LIMIT)
            fail($sformatf("report at the head of bank %0d not taken in %0d cycles", bank, POP_LIMIT
                 ));
        end
      end

      // Pushes, at most one per cycle
      if (!$onehot0(pf_fill_valid)) fail($sformatf("fill pushes %b in one cycle", pf_fill_valid));
      for (int bank = 0; bank < NUM_BANKS; bank++)
      if (pf_fill_valid[bank] === 1'b1) check_push(bank, int'(pf_fill_part), pf_fill_addr);
      if ($isunknown(pf_fill_valid) || $isunknown(bk_pref_rpt_pop))
        fail("unknown push or pop after reset");

      // Fill and drain the prefetch entries
      entry_shown <= entry_valid;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        int bank = entry / NUM_CORES;
        int part = entry % NUM_CORES;
        if (pf_fill_valid[bank] === 1'b1 && int'(pf_fill_part) == part) begin
          entry_valid[entry] <= 1'b1;
          entry_hold[entry] = $urandom_range(hold_max, 1);
        end else if (entry_valid[entry]) begin
          if (entry_hold[entry] <= 1) entry_valid[entry] <= 1'b0;
          entry_hold[entry]--;
        end
      end
    end
  endtask

  // Stimulus helpers
  longint used_pages[longint];

  function automatic longint fresh_page();
    longint page;
    do begin
      page = {$urandom, $urandom};
      page = page & ((longint'(1) << PAGE_W) - 1);
    end while (used_pages.exists(
        page
    ));
    used_pages[page] = 1;
    return page;
  endfunction

  function automatic void queue_report(int part, logic [LA_W-1:0] line);
    int bank = bank_of(line);
    queue_addr[bank].push_back(line);
    queue_part[bank].push_back(part);
    drive_reports();
  endfunction

  // Put a report in its bank's queue and wait until it is taken
  task automatic report(int part, longint page, int offset);
    int taken = reports_taken;
    @(negedge clk);
    queue_report(part, line_of(page, offset));
    for (int waited = 0; waited < POP_LIMIT + 8 && reports_taken == taken; waited++) @(negedge clk);
  endtask

  // Pushes still to come, less those of a partition whose entry the case holds busy
  int held_part = -1;
  function automatic int outstanding();
    int total = 0;
    foreach (expected[key]) if (key.atoi() != held_part) total += expected[key].size();
    return total;
  endfunction

  // Wait until every expected push has come, then watch for strays
  task automatic quiesce(string what);
    int limit = 64 + 16 * outstanding() + 64 * queued_reports();
    int waited = 0;
    while ((outstanding() != 0 || queued_reports() != 0) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (outstanding() != 0) begin
      string keys[$];
      foreach (expected[key])
      if (key.atoi() != held_part) begin
        fail($sformatf(
             "%s: %0d pushes of %s missing, next %h",
             what,
             expected[key].size(),
             key,
             expected[key][0]
             ));
        keys.push_back(key);
      end
      foreach (keys[index]) begin
        expected_total -= expected[keys[index]].size();
        expected.delete(keys[index]);
      end
    end
    if (queued_reports() != 0)
      fail($sformatf("%s: %0d reports left queued", what, queued_reports()));
    repeat (32) @(negedge clk);
  endtask

  task automatic report_quiet(int part, longint page, int offset, string what);
    report(part, page, offset);
    quiesce(what);
  endtask

  // Three reports of one stride make the stream confident
  task automatic train(int part, longint page, int start, int stride, string what);
    for (int index = 0; index < 3; index++) report_quiet(part, page, start + index * stride, what);
  endtask

  int distance_latency;
  task automatic check_distance(string what, int limit);
    int waited = 0;
    bit match;
    do begin
      match = 1'b1;
      for (int part = 0; part < NUM_CORES; part++)
      if (pf_distance[part*PREF_DIST_W+:PREF_DIST_W] !== model_distance(part)) match = 1'b0;
      if (!match) @(negedge clk);
      waited++;
    end while (!match && waited <= limit);
    if (match && waited > distance_latency) distance_latency = waited;
    if (!match)
      for (int part = 0; part < NUM_CORES; part++)
        if (pf_distance[part*PREF_DIST_W+:PREF_DIST_W] !== model_distance(part))
          fail($sformatf(
               "%s: partition %0d distance %0d, expected %0d (max %0d, step %0d)",
               what,
               part,
               pf_distance[part*PREF_DIST_W+:PREF_DIST_W],
               model_distance(
                   part
               ),
               model_max[part],
               model_step[part]
               ));
  endtask

  // Change a partition's maximum and step, and issue what the new distance allows
  task automatic set_distance(int part, int max, int step);
    @(negedge clk);
    csr_pref_max[part*PREF_DIST_W+:PREF_DIST_W] = max;
    part_pref_step[part*PREF_STEP_W+:PREF_STEP_W] = step;
    model_max[part] = max;
    model_step[part] = step;
    model_issue(part);
    if (verbose)
      fork
        for (int index = 0; index < 5; index++) begin
          @(posedge clk);
          #0
          $display(
              "%s: cycle %0d partition %0d distance %0d max %0d",
              name,
              cycle,
              part,
              pf_distance[part*PREF_DIST_W+:PREF_DIST_W],
              max
          );
        end
      join_none
    @(negedge clk);
    check_distance($sformatf("max %0d step %0d", max, step), 4);
    if (outstanding() != 0) quiesce($sformatf("max %0d step %0d", max, step));
  endtask

  task automatic set_enable(int part, bit enable);
    @(negedge clk);
    csr_pref_enable[part] = enable;
    if (!enable && model_enable[part]) begin
      model_clear_part(part);
      disabled_at[part] = cycle;
    end
    model_enable[part] = enable;
    repeat (8) @(negedge clk);
  endtask

  function automatic logic [LA_W-1:0] next_expected(int part, longint page);
    string key = key_of(part, page);
    if (expected.exists(key) && expected[key].size() != 0) return expected[key][0];
    return '1;
  endfunction

  function automatic int expected_count(int part);
    int total = 0;
    foreach (expected[key]) if (key.atoi() == part) total += expected[key].size();
    return total;
  endfunction

  int case_start;
  task automatic begin_case(string what);
    $display("%s: case %s", name, what);
    case_start = pushes_seen;
  endtask

  task automatic end_case(string what, int least);
    if (pushes_seen - case_start < least)
      fail($sformatf(
           "%s: %0d pushes, the case needs at least %0d", what, pushes_seen - case_start, least));
  endtask

  function automatic int random_part();
    return $urandom_range(NUM_CORES - 1);
  endfunction

  function automatic int start_for(int stride);
    if (stride > 0) return $urandom_range(4, 0);
    return PAGE_LINES - 1 - $urandom_range(4, 0);
  endfunction

  function automatic int stream_last(int part, longint page);
    for (int entry = 0; entry < PREF_STREAMS; entry++)
    if (model_valid[part][entry] && model_page[part][entry] == page) return model_last[part][entry];
    return -1;
  endfunction

  // Strides of one and eight lines either way, confident and followed by first hits
  task automatic case_strides();
    int strides[4] = '{1, -1, 8, -8};
    foreach (strides[index]) begin
      int part = random_part();
      longint page = fresh_page();
      int stride = strides[index];
      int start = start_for(stride);
      string what = $sformatf("stride %0d", stride);
      begin_case(what);
      train(part, page, start, stride, what);
      for (int hit = 1; hit <= 3; hit++)
      report_quiet(part, page, stream_last(part, page) + stride, what);
      end_case(what, (magnitude(stride) == 1) ? 34 : 5);
    end
  endtask

  // A stream stops at the page's edge, and the next page starts afresh
  task automatic case_page_edge();
    for (int index = 0; index < 2; index++) begin
      int stride = (index == 0) ? 1 : -1;
      int part = random_part();
      longint page = fresh_page();
      longint next_page = (page + stride) & ((longint'(1) << PAGE_W) - 1);
      int start = (stride > 0) ? 52 : 11;
      string what = $sformatf("page edge stride %0d", stride);
      used_pages[next_page] = 1;
      begin_case(what);
      train(part, page, start, stride, what);
      for (int hit = 3; hit < 11; hit++) report_quiet(part, page, start + hit * stride, what);
      report_quiet(part, next_page, (stride > 0) ? 0 : 63, what);
      report_quiet(part, next_page, (stride > 0) ? 1 : 62, what);
      end_case(what, 9);
    end
  endtask

  // A step of nine lines is no stride, however often it repeats
  task automatic case_wide_step();
    int part = random_part();
    longint page = fresh_page();
    begin_case("step of nine");
    for (int index = 0; index < 4; index++) report_quiet(part, page, 9 * index, "step of nine");
    page = fresh_page();
    for (int index = 0; index < 4; index++)
      report_quiet(part, page, 63 - 9 * index, "step of nine");
    if (pushes_seen != case_start) fail("a step of nine lines prefetched");
  endtask

  // Two streams of one partition in two pages, trained and used together
  task automatic case_two_pages();
    int part = random_part();
    longint first = fresh_page();
    longint second = fresh_page();
    begin_case("two pages");
    for (int index = 0; index < 3; index++) begin
      report_quiet(part, first, 10 + index, "two pages");
      report_quiet(part, second, 40 - 2 * index, "two pages");
    end
    for (int index = 3; index < 6; index++) begin
      report_quiet(part, second, 40 - 2 * index, "two pages");
      report_quiet(part, first, 10 + index, "two pages");
    end
    end_case("two pages", 20);
  endtask

  // Two streams interleaved in one page share one entry
  task automatic case_one_page();
    int part = random_part();
    longint page = fresh_page();
    begin_case("one page, no common stride");
    for (int index = 0; index < 4; index++) begin
      report_quiet(part, page, index, "one page, no common stride");
      report_quiet(part, page, 32 + 3 * index, "one page, no common stride");
    end
    end_case("one page, no common stride", 0);
    if (pushes_seen != case_start) fail("interleaved streams without a common stride prefetched");
    page = fresh_page();
    begin_case("one page, common stride");
    for (int index = 0; index < 3; index++) begin
      report_quiet(part, page, 2 * index, "one page, common stride");
      report_quiet(part, page, 2 * index + 1, "one page, common stride");
    end
    end_case("one page, common stride", 20);
  endtask

  // A fifth page replaces the least recently used stream of its partition only
  task automatic case_lru();
    int part = random_part();
    int other = (part + 1) % NUM_CORES;
    longint pages[5];
    longint other_page = fresh_page();
    foreach (pages[index]) pages[index] = fresh_page();
    set_distance(part, 4, PREF_STEP_FULL);
    set_distance(other, 4, PREF_STEP_FULL);
    begin_case("fifth page");
    if (other != part) train(other, other_page, 0, 1, "fifth page");
    for (int index = 0; index < 4; index++) train(part, pages[index], 0, 1, "fifth page");
    report_quiet(part, pages[0], 3, "fifth page");
    train(part, pages[4], 20, 2, "fifth page");
    report_quiet(part, pages[1], 3, "fifth page");
    report_quiet(part, pages[0], 4, "fifth page");
    report_quiet(part, pages[3], 3, "fifth page");
    if (other != part)
      report_quiet(other, other_page, stream_last(other, other_page) + 1, "fifth page");
    end_case("fifth page", 20);
    set_distance(part, PREF_DIST_MAX, PREF_STEP_FULL);
    set_distance(other, PREF_DIST_MAX, PREF_STEP_FULL);
  endtask

  // Find two lines ahead of the stream in different banks, where the banks allow it
  function automatic int other_bank_hit(longint page, int first, int stride);
    for (int step = 1; step < 8; step++) begin
      int offset = first + step * stride;
      if (offset < 0 || offset >= PAGE_LINES) break;
      if (NUM_BANKS == 1 || bank_of(line_of(page, offset)) != bank_of(line_of(page, first)))
        return offset;
    end
    return first + stride;
  endfunction

  // Reports delivered out of order keep the stream confident and issuing
  task automatic case_out_of_order();
    for (int index = 0; index < 2; index++) begin
      int stride = (index == 0) ? 1 : -2;
      int part = random_part();
      longint page = fresh_page();
      int start = (stride > 0) ? 0 : 63;
      int late, early;
      int inversions = 0;
      int most = PREF_LAG_MAX / magnitude(stride);
      string what = $sformatf("out of order stride %0d", stride);
      begin_case(what);
      train(part, page, start, stride, what);

      // A later line of another bank first, then the earlier one
      early = stream_last(part, page) + stride;
      late  = other_bank_hit(page, early, stride);
      report_quiet(part, page, late, what);
      report_quiet(part, page, early, what);
      report_quiet(part, page, late + stride, what);

      // Then lines in order into every bank's queue at once, taken in the prefetcher's rotation.
      // A round spans at most the lag window, so any order of taking them keeps the stream.
      for (int round = 0; round < 3; round++) begin
        int first = stream_last(part, page) + stride;
        int count = 0;
        int taken = reports_taken;
        @(negedge clk);
        taken_log.delete();
        for (
            int offset = first; count < most && offset >= 0 && offset < PAGE_LINES; offset += stride
        ) begin
          while (queue_addr[bank_of(
              line_of(page, offset)
          )].size() >= PREF_RPT_DEPTH)
          @(negedge clk);
          queue_report(part, line_of(page, offset));
          count++;
        end
        quiesce(what);
        if (reports_taken - taken != count)
          fail($sformatf("%s: %0d of %0d reports taken", what, reports_taken - taken, count));
        for (int later = 1; later < taken_log.size(); later++)
        if ((int'(taken_log[later]) - int'(taken_log[later-1])) * stride < 0) inversions++;
      end
      $display("%s: %s, %0d reports taken behind an earlier one", name, what, inversions);
      end_case(what, 10);
    end
  endtask

  // Reports at or behind the last offset change nothing, up to eight lines back
  task automatic case_lag();
    int part = random_part();
    longint page = fresh_page();
    int last;
    begin_case("lag");
    train(part, page, 16, 1, "lag");
    last = stream_last(part, page);
    report_quiet(part, page, last, "lag");
    report_quiet(part, page, last - 3, "lag");
    report_quiet(part, page, last - PREF_LAG_MAX, "lag");
    report_quiet(part, page, last + 1, "lag");
    report_quiet(part, page, last + 2, "lag");
    report_quiet(part, page, last + 2 - PREF_LAG_MAX - 1, "lag");
    report_quiet(part, page, last + 6, "lag");
    report_quiet(part, page, last + 7, "lag");
    end_case("lag", 33);

    // A negative stride lags upward
    page = fresh_page();
    begin_case("lag, negative stride");
    train(part, page, 50, -2, "lag, negative stride");
    last = stream_last(part, page);
    report_quiet(part, page, last + 1, "lag, negative stride");
    report_quiet(part, page, last + PREF_LAG_MAX, "lag, negative stride");
    report_quiet(part, page, last - 2, "lag, negative stride");
    report_quiet(part, page, last - 2 + PREF_LAG_MAX + 1, "lag, negative stride");
    end_case("lag, negative stride", 10);
  endtask

  // A busy prefetch entry holds the stream's candidate, and the stream goes on in order after it
  task automatic case_busy();
    int part = random_part();
    int other = (part + 1) % NUM_CORES;
    longint page = fresh_page();
    longint other_page = fresh_page();
    int bank = bank_of(line_of(page, 4));
    int blocked = (bank_of(line_of(page, 3)) == bank) ? 3 : 4;
    int prior;
    set_distance(part, 12, PREF_STEP_FULL);
    begin_case("busy entry");
    @(negedge clk);
    force_busy[bank*NUM_CORES+part] = 1'b1;
    held_part = part;
    train(part, page, 0, 1, "busy entry");
    repeat (100) @(negedge clk);
    if (next_expected(
            part, page
        ) != line_of(
            page, blocked
        ) || pushes_seen - case_start != blocked - 3)
      fail($sformatf("busy entry: the stream did not wait at line %h", line_of(page, blocked)));
    prior = pushes_seen;

    // Another partition's stream runs while this one waits
    if (other != part) begin
      train(other, other_page, 30, -1, "busy entry, other partition");
      if (pushes_seen == prior) fail("busy entry: the other partition's stream was held");
    end
    @(negedge clk);
    force_busy[bank*NUM_CORES+part] = 1'b0;
    held_part = -1;
    quiesce("busy entry");

    // Every bank busy for the partition holds all of its pushes
    page = fresh_page();
    @(negedge clk);
    for (int index = 0; index < NUM_BANKS; index++) force_busy[index*NUM_CORES+part] = 1'b1;
    hold_max = 12;
    for (int index = 0; index < 3; index++) report(part, page, 10 + 3 * index);
    prior = pushes_seen;
    repeat (150) @(negedge clk);
    if (pushes_seen != prior) fail("busy entry: pushes while every entry was busy");
    @(negedge clk);
    force_busy = '0;
    quiesce("busy entry, every bank");
    hold_max = 4;
    end_case("busy entry", 12);
    set_distance(part, PREF_DIST_MAX, PREF_STEP_FULL);
  endtask

  // Disable discards reports, invalidates the streams and stops issue
  task automatic case_disable();
    int part = random_part();
    int other = (part + 1) % NUM_CORES;
    longint page = fresh_page();
    longint other_page = fresh_page();
    int last;
    int prior;
    int bank;
    set_distance(part, 8, PREF_STEP_FULL);
    begin_case("disable");
    train(part, page, 0, 1, "disable");
    last = stream_last(part, page);
    bank = bank_of(line_of(page, model_furthest_of(part, page) + 1));
    @(negedge clk);
    force_busy[bank*NUM_CORES+part] = 1'b1;
    held_part = part;
    report_quiet(part, page, last + 1, "disable");
    if (expected_count(part) == 0) fail("disable: no candidate held at the busy entry");
    prior = pushes_seen;
    set_enable(part, 1'b0);
    held_part = -1;
    repeat (8) @(negedge clk);
    force_busy[bank*NUM_CORES+part] = 1'b0;

    // Reports queued before the banks saw the change are taken and dropped
    @(negedge clk);
    for (int index = 2; index < 6; index++) queue_report(part, line_of(page, last + index));
    quiesce("disable, queued reports");
    if (other != part) train(other, other_page, 0, 1, "disable, other partition");
    if (pushes_seen - prior < ((other != part) ? 30 : 0))
      fail("disable: the enabled partition did not issue");
    prior = pushes_seen;
    repeat (64) @(negedge clk);
    if (pushes_seen != prior) fail("disable: pushes after the partition was disabled");

    // Enabled again, the partition starts with no stream
    set_enable(part, 1'b1);
    report_quiet(part, page, last + 6, "disable, enabled again");
    report_quiet(part, page, last + 7, "disable, enabled again");
    if (pushes_seen != prior) fail("disable: a stream survived the disable");
    report_quiet(part, page, last + 8, "disable, enabled again");
    end_case("disable", 8);
    set_distance(part, PREF_DIST_MAX, PREF_STEP_FULL);
  endtask

  function automatic int model_furthest_of(int part, longint page);
    for (int entry = 0; entry < PREF_STREAMS; entry++)
    if (model_valid[part][entry] && model_page[part][entry] == page)
      return model_furthest[part][entry];
    return -1;
  endfunction

  // Every step at maximum 0, 1, 31 and one other, the distance read back and used
  task automatic case_distance();
    int maxima[4];
    maxima = '{0, 1, PREF_DIST_MAX, $urandom_range(PREF_DIST_MAX - 1, 2)};
    foreach (maxima[index]) begin
      for (int step = 0; step < 4; step++) begin
        int part = random_part();
        longint page = fresh_page();
        string what = $sformatf("distance max %0d step %0d", maxima[index], step);
        set_distance(part, maxima[index], step);
        begin_case(what);
        train(part, page, 0, 1, what);
        end_case(what, scaled_distance(maxima[index], step));
        if (pushes_seen - case_start != scaled_distance(maxima[index], step))
          fail($sformatf(
               "%s: %0d pushes, expected %0d",
               what,
               pushes_seen - case_start,
               scaled_distance(
                   maxima[index], step
               )
               ));
      end
    end

    // Partitions keep their own distances, and a larger one takes effect on a waiting stream
    for (int part = 0; part < NUM_CORES; part++)
      set_distance(part, $urandom_range(PREF_DIST_MAX), $urandom_range(3));
    begin
      int part = random_part();
      longint page = fresh_page();
      begin_case("distance raised");
      set_distance(part, 2, PREF_STEP_FULL);
      train(part, page, 8, 2, "distance raised");
      set_distance(part, 9, PREF_STEP_FULL);
      quiesce("distance raised");
      set_distance(part, 9, PREF_STEP_QUARTER);
      report_quiet(part, page, stream_last(part, page) + 2, "distance lowered");
      set_distance(part, 9, PREF_STEP_ZERO);
      report_quiet(part, page, stream_last(part, page) + 2, "distance zero");
      set_distance(part, 9, PREF_STEP_HALF);
      quiesce("distance half again");
      end_case("distance raised", 9);
    end
    for (int part = 0; part < NUM_CORES; part++) set_distance(part, PREF_DIST_MAX, PREF_STEP_FULL);
  endtask

  // Reset with streams trained, pushes held and reports queued, and a report in the first cycle
  task automatic case_reset();
    int part = random_part();
    int other = (part + 1) % NUM_CORES;
    longint page = fresh_page();
    longint other_page = fresh_page();
    int last;
    int prior;
    begin_case("reset");
    train(part, page, 0, 1, "reset");
    if (other != part) train(other, other_page, 63, -1, "reset");
    last = stream_last(part, page);
    @(negedge clk);
    force_busy = '1;
    report(part, page, last + 1);
    queue_report(part, line_of(page, last + 2));
    queue_report(part, line_of(page, last + 3));
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    force_busy = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      queue_addr[bank].delete();
      queue_part[bank].delete();
      head_wait[bank] = 0;
    end
    model_clear();
    drive_reports();
    repeat (4) @(negedge clk);

    // The first report waits at its bank's head as reset ends
    queue_report(part, line_of(page, last + 4));
    prior = reports_taken;
    rst_n = 1'b1;
    check_distance("after reset", 8);
    quiesce("reset, first report");
    if (reports_taken != prior + 1) fail("reset: the first report after reset was not taken");
    prior = pushes_seen;
    report_quiet(part, page, last + 5, "reset");
    if (other != part) report_quiet(other, other_page, stream_last(other, other_page) - 1, "reset");
    if (pushes_seen != prior) fail("reset: a stream survived reset");
    report_quiet(part, page, last + 6, "reset");
    end_case("reset", 20);
  endtask

  function automatic int taken_of(string key);
    return taken_count.exists(key) ? taken_count[key] : 0;
  endfunction

  function automatic bit stream_at_edge(int part, longint page);
    for (int entry = 0; entry < PREF_STREAMS; entry++)
    if (model_valid[part][entry] && model_page[part][entry] == page) begin
      int next = model_furthest[part][entry] + model_stride[part][entry];
      return model_conf[part][entry] >= PREF_CONF_SURE && (next < 0 || next >= PAGE_LINES);
    end
    return 1'b0;
  endfunction

  // Train one stream, then report each line it pushes, in order but delayed, so that reports of
  // several banks and streams meet the stream's own requests. Every report lies in the stream's
  // window and no more than the lag behind, which keeps the model exact in any timing.
  function automatic int pushed_waiting(int part, longint page);
    string key = key_of(part, page);
    return pushed_lines.exists(key) ? pushed_lines[key].size() : 0;
  endfunction

  function automatic bit stream_finished(int part, longint page, int sent);
    string key = key_of(part, page);
    return pushed_waiting(
        part, page
    ) == 0 && taken_of(
        key
    ) == sent && !expected.exists(
        key
    ) && stream_at_edge(
        part, page
    );
  endfunction

  // The key is formed afresh at each use, because one simulator shares a string local between
  // calls of a task that run at once
  task automatic follow_stream(int part, longint page, int stride, int start);
    int most = PREF_LAG_MAX / magnitude(stride);
    int sent = 0;
    int waited = 0;
    logic [LA_W-1:0] line;
    for (int index = 0; index < 3; index++) begin
      line = line_of(page, start + index * stride);
      @(negedge clk);
      while (queue_addr[bank_of(line)].size() >= PREF_RPT_DEPTH) @(negedge clk);
      queue_report(part, line);
      sent++;
      while (taken_of(
          key_of(part, page)
      ) != sent && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
    end
    waited = 0;
    while (!stream_finished(
        part, page, sent
    ) && waited < 20000) begin
      @(negedge clk);
      waited++;
      if (pushed_waiting(part, page) != 0 && sent - taken_of(key_of(part, page)) < most) begin
        line = pushed_lines[key_of(part, page)][0];
        if (queue_addr[bank_of(line)].size() < PREF_RPT_DEPTH && $urandom_range(2) == 0) begin
          void'(pushed_lines[key_of(part, page)].pop_front());
          queue_report(part, line);
          sent++;
        end
      end
    end
    if (!stream_finished(part, page, sent))
      fail($sformatf("streams together: stream %s did not reach its page edge", key_of(part, page)
           ));
  endtask

  // Up to four streams in every partition at once, each following its own pushes
  task automatic case_streams_together();
    begin_case("streams together");
    follow_pushes = 1'b1;
    hold_max = 8;
    for (int part = 0; part < NUM_CORES; part++)
      set_distance(part, $urandom_range(PREF_DIST_MAX, 1), $urandom_range(2));
    for (int round = 0; round < 3; round++) begin
      for (int part = 0; part < NUM_CORES; part++) begin
        int count = $urandom_range(PREF_STREAMS, 1);
        for (int index = 0; index < count; index++) begin
          int stride = $urandom_range(PREF_STRIDE_MAX, 1) * (($urandom_range(1) == 0) ? 1 : -1);
          int start = (stride > 0) ? $urandom_range(8) : PAGE_LINES - 1 - $urandom_range(8);
          longint page = fresh_page();
          // Copy the arguments at the fork, so each stream keeps its own
          fork
            automatic int stream_part = part;
            automatic longint stream_page = page;
            automatic int stream_stride = stride;
            automatic int stream_start = start;
            follow_stream(stream_part, stream_page, stream_stride, stream_start);
          join_none
        end
      end
      wait fork;
      quiesce("streams together");
    end
    follow_pushes = 1'b0;
    pushed_lines.delete();
    hold_max = 4;
    end_case("streams together", 100);
    for (int part = 0; part < NUM_CORES; part++) set_distance(part, PREF_DIST_MAX, PREF_STEP_FULL);
  endtask

  // Random reports over a few pages per partition, with the checks that do not need an order
  task automatic case_random();
    longint pages[NUM_CORES][6];
    int offsets[NUM_CORES][6];
    int strides[NUM_CORES][6];
    begin_case("random");
    loose = 1'b1;
    hold_max = 6;
    for (int part = 0; part < NUM_CORES; part++)
      for (int index = 0; index < 6; index++) begin
        pages[part][index]   = fresh_page();
        strides[part][index] = $urandom_range(16) - 8;
        offsets[part][index] = (strides[part][index] < 0) ? 63 : 0;
      end
    for (int index = 0; index < 1500; index++) begin
      int part = random_part();
      int which = $urandom_range(5);
      int offset;
      @(negedge clk);
      if ($urandom_range(99) < 2) begin
        int changed = random_part();
        csr_pref_max[changed*PREF_DIST_W+:PREF_DIST_W] = $urandom_range(PREF_DIST_MAX);
        part_pref_step[changed*PREF_STEP_W+:PREF_STEP_W] = $urandom_range(3);
        model_max[changed] = csr_pref_max[changed*PREF_DIST_W+:PREF_DIST_W];
        model_step[changed] = part_pref_step[changed*PREF_STEP_W+:PREF_STEP_W];
      end
      if ($urandom_range(199) == 0) begin
        int changed = random_part();
        csr_pref_enable[changed] = !csr_pref_enable[changed];
        if (!csr_pref_enable[changed]) begin
          model_clear_part(changed);
          disabled_at[changed] = cycle;
        end
        model_enable[changed] = csr_pref_enable[changed];
        repeat (8) @(negedge clk);
      end
      offsets[part][which] += strides[part][which] + (($urandom_range(9) == 0) ? 1 : 0);
      if (offsets[part][which] < 0 || offsets[part][which] >= PAGE_LINES) begin
        pages[part][which]   = fresh_page();
        strides[part][which] = $urandom_range(16) - 8;
        offsets[part][which] = (strides[part][which] < 0) ? 63 : 0;
      end
      offset = offsets[part][which];
      while (queue_addr[bank_of(
          line_of(pages[part][which], offset)
      )].size() >= PREF_RPT_DEPTH)
      @(negedge clk);
      queue_report(part, line_of(pages[part][which], offset));
      if ($urandom_range(3) == 0) repeat ($urandom_range(6)) @(negedge clk);
    end

    // Let the table settle; the pushes left are bounded by the distances
    begin
      int quiet = 0;
      int waited = 0;
      int prior;
      while (quiet < 64 && waited < 20000) begin
        prior = pushes_seen;
        @(negedge clk);
        waited++;
        quiet = (pushes_seen == prior && queued_reports() == 0) ? quiet + 1 : 0;
      end
      if (quiet < 64) fail("random: pushes did not stop");
    end
    expected.delete();
    expected_total = 0;
    loose = 1'b0;
    hold_max = 4;
    end_case("random", 50);
  endtask

  initial run();

  task automatic run();
    name = $sformatf("tb_lt_prefetch C%0dB%0d", NUM_CORES, NUM_BANKS);
    verbose = $test$plusargs("verbose");
    void'($urandom(SEED));
    errors = 0;
    for (int part = 0; part < NUM_CORES; part++) begin
      model_max[part] = PREF_DIST_MAX;
      model_step[part] = PREF_STEP_FULL;
      csr_pref_max[part*PREF_DIST_W+:PREF_DIST_W] = PREF_DIST_MAX;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    check_distance("reset", 4);

    // Reports of a disabled prefetcher are taken and dropped
    begin_case("all disabled");
    report_quiet(0, fresh_page(), 0, "all disabled");
    for (int part = 0; part < NUM_CORES; part++) set_enable(part, 1'b1);

    case_strides();
    case_page_edge();
    case_wide_step();
    case_two_pages();
    case_one_page();
    case_lru();
    case_out_of_order();
    case_lag();
    case_busy();
    case_disable();
    case_distance();
    case_reset();
    case_streams_together();

    // Run the streams again with bank flags that show a push one cycle late
    late_flag = 1'b1;
    case_streams_together();
    late_flag = 1'b0;
    case_random();

    // Reset again and check a plain stream after the random traffic
    @(negedge clk);
    rst_n = 1'b0;
    force_busy = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      queue_addr[bank].delete();
      queue_part[bank].delete();
      head_wait[bank] = 0;
    end
    model_clear();
    drive_reports();
    for (int part = 0; part < NUM_CORES; part++) begin
      csr_pref_enable[part] = 1'b1;
      model_enable[part] = 1'b1;
      csr_pref_max[part*PREF_DIST_W+:PREF_DIST_W] = PREF_DIST_MAX;
      part_pref_step[part*PREF_STEP_W+:PREF_STEP_W] = PREF_STEP_FULL;
      model_max[part] = PREF_DIST_MAX;
      model_step[part] = PREF_STEP_FULL;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (8) @(negedge clk);
    begin
      int part = random_part();
      longint page = fresh_page();
      begin_case("after the random traffic");
      train(part, page, 3, 1, "after the random traffic");
      end_case("after the random traffic", 31);
    end

    // Every training rule must have been reached
    $display("%s: rules new %0d window %0d lag %0d match %0d stride %0d reset %0d discarded %0d",
             name, rule_count[0], rule_count[1], rule_count[2], rule_count[3], rule_count[4],
             rule_count[5], rule_count[6]);
    foreach (rule_count[index])
      if (rule_count[index] == 0) fail($sformatf("training case %0d never reached", index));
    $display("%s: %0d reports taken, %0d pushes, distance followed its inputs within %0d cycles",
             name, reports_taken, pushes_seen, distance_latency + 1);
    $display("%s: %0d errors", name, errors);
    done = 1'b1;
  endtask

endmodule

module tb_lt_prefetch;
  bit done  [2];
  int errors[2];

  tb_lt_prefetch_run #(
      .SEED(1)
  ) u_default (
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_lt_prefetch_run #(
      .NUM_CORES(8),
      .NUM_WAYS(16),
      .NUM_BANKS(1),
      .SETS_PER_BANK(64),
      .MSHRS_PER_BANK(8),
      .PA_WIDTH(32),
      .SEED(2)
  ) u_c8b1 (
      .done  (done[1]),
      .errors(errors[1])
  );

  initial begin
    wait (done[0] && done[1]);
    if (errors[0] + errors[1] == 0) $display("tb_lt_prefetch: PASS");
    else $display("tb_lt_prefetch: %0d failed", errors[0] + errors[1]);
    $finish;
  end

  initial begin
    #2000000;
    $display("tb_lt_prefetch: FAIL watchdog");
    $finish;
  end

endmodule
