// Prefetch throttle unit testbench

// The reference model computes in int and compares with narrower design fields.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_lt_throttle_run #(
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
  `include "lt_regs.vh"

  localparam int MASK_W = NUM_CORES * NUM_WAYS;
  localparam int EPOCH = 1024;

  string name;
  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  always #1 clk = !clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Register-block levels and pulses
  logic csr_part_en = 1'b0;
  logic csr_umon_en = 1'b0;
  logic [NUM_CORES-1:0] csr_override_en = '0;
  logic [NUM_CORES*NUM_WAYS-1:0] csr_override_mask = '0;
  logic [NUM_CORES*FLOOR_W-1:0] csr_floor = '0;
  logic [31:0] csr_epoch_len = EPOCH;
  logic csr_epoch_restart = 1'b0;
  logic [NUM_CORES*PART_W-1:0] csr_core_part = '0;
  logic [NUM_BANKS*NUM_WAYS-1:0] mnt_alloc_ways = '1;

  // Monitor hit counts, driven here in place of the monitors
  logic [NUM_CORES*NUM_WAYS*UMON_CNT_W-1:0] umon_hit_count = '0;

  wire part_halve;
  wire [NUM_BANKS*MASK_W-1:0] part_eff_mask;
  wire [NUM_CORES-1:0] part_fallback;
  wire [15:0] part_epochs;
  wire part_busy;
  wire [NUM_CORES*PREF_STEP_W-1:0] part_pref_step;

  lt_part #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_part (
      .clk(clk),
      .rst_n(rst_n),
      .csr_part_en(csr_part_en),
      .csr_umon_en(csr_umon_en),
      .csr_override_en(csr_override_en),
      .csr_override_mask(csr_override_mask),
      .csr_floor(csr_floor),
      .csr_epoch_len(csr_epoch_len),
      .csr_epoch_restart(csr_epoch_restart),
      .csr_core_part(csr_core_part),
      .mnt_alloc_ways(mnt_alloc_ways),
      .umon_hit_count(umon_hit_count),
      .part_halve(part_halve),
      .part_eff_mask(part_eff_mask),
      .part_fallback(part_fallback),
      .part_epochs(part_epochs),
      .part_busy(part_busy),
      .part_pref_step(part_pref_step)
  );

  function automatic void fail(string what);
    $display("%s: FAIL seed %0d cycle %0d: %s", name, SEED, cycle, what);
    errors++;
  endfunction

  // Bench copies of the levels the formula reads
  int hits[NUM_CORES][NUM_WAYS];
  int core_part[NUM_CORES];
  int ways_of[NUM_CORES];
  int expected_step[NUM_CORES];
  int step_count[4];

  function automatic string step_name(int step);
    case (step)
      PREF_STEP_FULL: return "full";
      PREF_STEP_HALF: return "half";
      PREF_STEP_QUARTER: return "quarter";
      PREF_STEP_ZERO: return "zero";
      default: return "unknown";
    endcase
  endfunction

  // The throttle's formula, from the partition's ways and its cores' hits
  function automatic int formula_step(int part, int ways);
    longint tail = 0;
    longint all = 0;
    for (int core = 0; core < NUM_CORES; core++)
    if (core_part[core] == part) begin
      tail += hits[core][ways-1];
      for (int pos = 0; pos < ways; pos++) all += hits[core][pos];
    end
    if (8 * ways * tail <= all) return PREF_STEP_FULL;
    if (4 * ways * tail <= all) return PREF_STEP_HALF;
    if (2 * ways * tail <= all) return PREF_STEP_QUARTER;
    return PREF_STEP_ZERO;
  endfunction

  function automatic void drive_hits();
    for (int core = 0; core < NUM_CORES; core++)
    for (int pos = 0; pos < NUM_WAYS; pos++)
    umon_hit_count[(core*NUM_WAYS+pos)*UMON_CNT_W+:UMON_CNT_W] = hits[core][pos];
  endfunction

  // Halve the counts on the allocation's pulse, as the monitors do. The steps must come from the
  // counts before it.
  int halvings;
  always @(posedge clk)
    if (rst_n && part_halve === 1'b1) begin
      foreach (hits[core, pos]) hits[core][pos] = hits[core][pos] / 2;
      for (int core = 0; core < NUM_CORES; core++)
      for (int pos = 0; pos < NUM_WAYS; pos++)
      umon_hit_count[(core*NUM_WAYS+pos)*UMON_CNT_W+:UMON_CNT_W] <= hits[core][pos];
      halvings++;
    end

  function automatic void clear_hits();
    foreach (hits[core, pos]) hits[core][pos] = 0;
  endfunction

  function automatic void set_core_parts();
    for (int core = 0; core < NUM_CORES; core++)
    csr_core_part[core*PART_W+:PART_W] = core_part[core];
  endfunction

  function automatic int cores_of(int part);
    int count = 0;
    for (int core = 0; core < NUM_CORES; core++) if (core_part[core] == part) count++;
    return count;
  endfunction

  // Spread a total over the partition's cores at one stack position. The totals stay far below
  // the counters' limit, so the shapes hold exactly.
  function automatic void add_hits(int part, int pos, int total);
    int cores[$];
    for (int core = 0; core < NUM_CORES; core++) if (core_part[core] == part) cores.push_back(core);
    if (cores.size() == 0) return;
    while (total > 0) begin
      int core = cores[$urandom_range(cores.size()-1)];
      int amount = $urandom_range((total < 64) ? total : 64, 1);
      hits[core][pos] += amount;
      total -= amount;
    end
  endfunction

  // Hits at the positions past the partition's ways, which the formula must not read
  function automatic void add_noise(int part, int ways);
    for (int pos = ways; pos < NUM_WAYS; pos++) add_hits(part, pos, $urandom_range(400));
  endfunction

  // Kinds of hit pattern per partition
  localparam int EVEN = 0;
  localparam int STREAM = 1;
  localparam int EXACT_FULL = 2;
  localparam int BELOW_FULL = 3;
  localparam int EXACT_HALF = 4;
  localparam int BELOW_HALF = 5;
  localparam int EXACT_QUARTER = 6;
  localparam int BELOW_QUARTER = 7;
  localparam int RANDOM = 8;
  localparam int KINDS = 9;

  function automatic string kind_name(int kind);
    case (kind)
      EVEN: return "even";
      STREAM: return "streaming";
      EXACT_FULL: return "8x exactly";
      BELOW_FULL: return "8x less one";
      EXACT_HALF: return "4x exactly";
      BELOW_HALF: return "4x less one";
      EXACT_QUARTER: return "2x exactly";
      BELOW_QUARTER: return "2x less one";
      default: return "random";
    endcase
  endfunction

  // Give a partition the hit pattern of a kind over its A ways
  function automatic void shape_hits(int part, int ways, int kind);
    int tail = $urandom_range(120, 1);
    int factor = 0;
    int rest;
    case (kind)
      EVEN: begin
        int each = $urandom_range(300, 1);
        for (int pos = 0; pos < ways; pos++) add_hits(part, pos, each);
      end
      STREAM: ;
      EXACT_FULL, BELOW_FULL: factor = 8;
      EXACT_HALF, BELOW_HALF: factor = 4;
      EXACT_QUARTER, BELOW_QUARTER: factor = 2;
      default: for (int pos = 0; pos < ways; pos++) add_hits(part, pos, $urandom_range(500));
    endcase
    if (factor != 0) begin
      rest = factor * ways * tail - tail;
      if (kind == BELOW_FULL || kind == BELOW_HALF || kind == BELOW_QUARTER) rest--;
      add_hits(part, ways - 1, tail);
      for (int pos = 0; pos < ways - 1; pos++) begin
        int share = (pos == ways - 2) ? rest : $urandom_range(rest);
        add_hits(part, pos, share);
        rest -= share;
      end
    end
    add_noise(part, ways);
  endfunction

  function automatic int kind_least_ways(int kind);
    return (kind >= EXACT_FULL && kind <= BELOW_QUARTER) ? 2 : 1;
  endfunction

  // Smallest number of ways a partition holds over the banks, from its masks
  function automatic int smallest_mask(int part);
    int least = NUM_WAYS;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      int count = $countones(part_eff_mask[(bank*NUM_CORES+part)*NUM_WAYS+:NUM_WAYS]);
      if (count < least) least = count;
    end
    return least;
  endfunction

  function automatic int smallest_enabled();
    int least = NUM_WAYS;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      int count = $countones(mnt_alloc_ways[bank*NUM_WAYS+:NUM_WAYS]);
      if (count < least) least = count;
    end
    return least;
  endfunction

  function automatic logic [NUM_WAYS-1:0] random_ways(int count);
    logic [NUM_WAYS-1:0] ways = '0;
    while ($countones(ways) < count) ways[$urandom_range(NUM_WAYS-1)] = 1'b1;
    return ways;
  endfunction

  task automatic check_steps(string what, int latest[NUM_CORES]);
    for (int part = 0; part < NUM_CORES; part++)
      if (part_pref_step[part*PREF_STEP_W+:PREF_STEP_W] !== latest[part])
        fail($sformatf(
             "%s: partition %0d step %s, expected %s (A %0d)",
             what,
             part,
             step_name(
                 part_pref_step[part*PREF_STEP_W+:PREF_STEP_W]
             ),
             step_name(
                 latest[part]
             ),
             ways_of[part]
             ));
  endtask

  // Drive the counts, restart the epoch and check the steps before and after its end.
  // With computed masks, A is read from the masks shortly before the end.
  task automatic run_epoch(string what, bit masks_computed);
    int previous[NUM_CORES];
    for (int part = 0; part < NUM_CORES; part++)
      previous[part] = csr_umon_en ? expected_step[part] : PREF_STEP_FULL;
    @(negedge clk);
    drive_hits();
    csr_epoch_restart = 1'b1;
    @(negedge clk);
    csr_epoch_restart = 1'b0;
    repeat (EPOCH - 40) @(negedge clk);
    check_steps({what, ", before the epoch ends"}, previous);
    for (int part = 0; part < NUM_CORES; part++) begin
      if (masks_computed) ways_of[part] = smallest_mask(part);
      expected_step[part] = csr_umon_en ? formula_step(part, ways_of[part]) : PREF_STEP_FULL;
      step_count[expected_step[part]]++;
    end
    repeat (40 + 64 + 8) @(negedge clk);
    check_steps(what, expected_step);
  endtask

  // One epoch in which each partition gets a hit pattern of its own
  task automatic pattern_epoch(string what, bit masks_computed, int kinds[NUM_CORES]);
    clear_hits();
    for (int part = 0; part < NUM_CORES; part++) begin
      int ways = masks_computed ? smallest_mask(part) : ways_of[part];
      if (ways < kind_least_ways(kinds[part])) kinds[part] = STREAM;
      shape_hits(part, ways, kinds[part]);
    end
    $display("%s: %s, %s", name, what, kinds_text(kinds));
    run_epoch(what, masks_computed);
  endtask

  function automatic string kinds_text(int kinds[NUM_CORES]);
    string text = "";
    for (int part = 0; part < NUM_CORES; part++)
    text = {text, $sformatf("%s%0d: %s", (part == 0) ? "" : ", ", part, kind_name(kinds[part]))};
    return text;
  endfunction

  // Every kind on every partition in turn, with the kinds rotated across the partitions
  task automatic kinds_sweep(string what, bit masks_computed);
    for (int round = 0; round < KINDS; round++) begin
      int kinds[NUM_CORES];
      for (int part = 0; part < NUM_CORES; part++) kinds[part] = (round + part) % KINDS;
      pattern_epoch(what, masks_computed, kinds);
    end
  endtask

  // Clear the counts and restart the epoch, so that no epoch ends while the levels settle
  task automatic settle();
    @(negedge clk);
    clear_hits();
    drive_hits();
    csr_epoch_restart = 1'b1;
    @(negedge clk);
    csr_epoch_restart = 1'b0;
    repeat (70) @(negedge clk);
  endtask

  task automatic map_cores();
    for (int core = 0; core < NUM_CORES; core++) core_part[core] = core;
    // Two cores share a partition and one partition has none
    if (NUM_CORES > 2) core_part[NUM_CORES-1] = 0;
    @(negedge clk);
    set_core_parts();
  endtask

  initial run();

  task automatic run();
    int full[NUM_CORES];
    name = $sformatf("tb_lt_throttle C%0dW%0dB%0d", NUM_CORES, NUM_WAYS, NUM_BANKS);
    void'($urandom(SEED));
    errors = 0;
    for (int part = 0; part < NUM_CORES; part++) begin
      full[part] = PREF_STEP_FULL;
      expected_step[part] = PREF_STEP_FULL;
      csr_floor[part*FLOOR_W+:FLOOR_W] = 1;
    end
    map_cores();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    check_steps("reset", full);

    // Monitors off: every step full, whatever the counts
    $display("%s: case monitors off", name);
    for (int part = 0; part < NUM_CORES; part++) ways_of[part] = NUM_WAYS;
    begin
      int kinds[NUM_CORES];
      for (int part = 0; part < NUM_CORES; part++) kinds[part] = EVEN;
      pattern_epoch("monitors off", 1'b0, kinds);
    end

    // Partitioning off: A is the smallest number of enabled ways of a bank
    $display("%s: case partitioning off", name);
    csr_umon_en = 1'b1;
    for (int bank = 0; bank < NUM_BANKS; bank++)
      mnt_alloc_ways[bank*NUM_WAYS+:NUM_WAYS] = random_ways($urandom_range(NUM_WAYS, NUM_WAYS / 2));
    mnt_alloc_ways[$urandom_range(NUM_BANKS-1)*NUM_WAYS+:NUM_WAYS] = random_ways(NUM_WAYS - 3);
    settle();
    for (int part = 0; part < NUM_CORES; part++) ways_of[part] = smallest_enabled();
    kinds_sweep("partitioning off", 1'b0);

    // Monitors cleared after a zero step: full within a few cycles
    $display("%s: case monitors cleared", name);
    begin
      int kinds[NUM_CORES];
      for (int part = 0; part < NUM_CORES; part++) kinds[part] = EVEN;
      pattern_epoch("even before the monitors are cleared", 1'b0, kinds);
    end
    @(negedge clk);
    csr_umon_en = 1'b0;
    repeat (4) @(negedge clk);
    check_steps("monitors cleared", full);
    repeat (EPOCH + 100) @(negedge clk);
    check_steps("monitors cleared, an epoch later", full);
    settle();
    csr_umon_en = 1'b1;
    for (int part = 0; part < NUM_CORES; part++) expected_step[part] = PREF_STEP_FULL;
    repeat (8) @(negedge clk);
    check_steps("monitors set again, before an epoch ends", full);

    // An override of two ways sets A to 2 under partitioning
    $display("%s: case override of two ways", name);
    mnt_alloc_ways = '1;
    csr_part_en = 1'b1;
    for (int part = 0; part < NUM_CORES; part++) begin
      csr_override_en[part] = 1'b1;
      csr_override_mask[part*NUM_WAYS+:NUM_WAYS] = random_ways(2);
      ways_of[part] = 2;
    end
    settle();
    kinds_sweep("override of two ways", 1'b0);

    // One bank without one of a partition's override ways gives that partition A = 1
    begin
      int part = $urandom_range(NUM_CORES - 1);
      int bank = $urandom_range(NUM_BANKS - 1);
      int kinds[NUM_CORES];
      logic [NUM_WAYS-1:0] ways = '1;
      for (int way = 0; way < NUM_WAYS; way++)
      if (csr_override_mask[part*NUM_WAYS+way]) begin
        ways[way] = 1'b0;
        break;
      end
      mnt_alloc_ways[bank*NUM_WAYS+:NUM_WAYS] = ways;
      settle();
      for (int index = 0; index < NUM_CORES; index++) begin
        ways_of[index] = 2;
        if (($countones(csr_override_mask[index*NUM_WAYS+:NUM_WAYS] & ways)) < 2)
          ways_of[index] = 1;
        kinds[index] = (index == part) ? EVEN : STREAM;
      end
      $display("%s: case override with a way gone in bank %0d", name, bank);
      pattern_epoch("override with a way gone", 1'b0, kinds);
      mnt_alloc_ways = '1;
      settle();
    end

    // Overrides on some partitions, computed masks for the rest.
    // A of a computed mask is read from the effective masks before the epoch ends.
    $display("%s: case overrides beside computed masks", name);
    for (int part = 0; part < NUM_CORES; part++) csr_override_en[part] = part % 2;
    settle();
    for (int round = 0; round < 4; round++) begin
      int kinds[NUM_CORES];
      for (int part = 0; part < NUM_CORES; part++) kinds[part] = $urandom_range(KINDS - 1);
      pattern_epoch("overrides beside computed masks", 1'b1, kinds);
    end

    // Partitioning off again, with all ways: even hits over sixteen ways stop the prefetcher
    $display("%s: case partitioning off, every way", name);
    csr_part_en = 1'b0;
    csr_override_en = '0;
    settle();
    for (int part = 0; part < NUM_CORES; part++) ways_of[part] = NUM_WAYS;
    kinds_sweep("partitioning off, every way", 1'b0);

    // Every step must have been expected somewhere
    $display("%s: steps expected full %0d, half %0d, quarter %0d, zero %0d, %0d halvings", name,
             step_count[0], step_count[1], step_count[2], step_count[3], halvings);
    if (halvings == 0) fail("no epoch halved the counts");
    foreach (step_count[step])
      if (step_count[step] == 0) fail($sformatf("step %s never expected", step_name(step)));
    $display("%s: %0d errors", name, errors);
    done = 1'b1;
  endtask

endmodule

module tb_lt_throttle;
  bit done  [3];
  int errors[3];

  tb_lt_throttle_run #(
      .SEED(1)
  ) u_default (
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_lt_throttle_run #(
      .NUM_CORES(8),
      .NUM_WAYS(8),
      .NUM_BANKS(4),
      .SETS_PER_BANK(16),
      .MSHRS_PER_BANK(4),
      .SEED(2)
  ) u_c8w8b4 (
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_lt_throttle_run #(
      .NUM_CORES(2),
      .NUM_WAYS(8),
      .NUM_BANKS(1),
      .SETS_PER_BANK(16),
      .MSHRS_PER_BANK(4),
      .PA_WIDTH(32),
      .SEED(3)
  ) u_c2w8b1 (
      .done  (done[2]),
      .errors(errors[2])
  );

  initial begin
    wait (done[0] && done[1] && done[2]);
    if (errors[0] + errors[1] + errors[2] == 0) $display("tb_lt_throttle: PASS");
    else $display("tb_lt_throttle: %0d failed", errors[0] + errors[1] + errors[2]);
    $finish;
  end

  initial begin
    #4000000;
    $display("tb_lt_throttle: FAIL watchdog");
    $finish;
  end

endmodule
