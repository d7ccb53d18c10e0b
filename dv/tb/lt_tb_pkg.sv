// Testbench package

`include "lt_tb_defs.svh"

package lt_tb_pkg;

  // Block configuration
  localparam int NUM_CORES = `LT_NUM_CORES;
  localparam int NUM_WAYS = `LT_NUM_WAYS;
  localparam int NUM_BANKS = `LT_NUM_BANKS;
  localparam int SETS_PER_BANK = `LT_SETS_PER_BANK;
  localparam int MSHRS_PER_BANK = `LT_MSHRS_PER_BANK;
  localparam int PA_WIDTH = `LT_PA_WIDTH;

`include "lt_defs.vh"
`include "lt_params.vh"
`include "lt_regs.vh"
`include "lt_bounds.vh"

  // Response and snoop bounds of the specification at this configuration
  localparam int RESPONSE_BOUND = lt_request_bound(
      NUM_CORES, NUM_BANKS, MSHRS_PER_BANK, BOUND_PROBE_TAKE, BOUND_PROBE_ANSWER, BOUND_HOME_READ, BOUND_HOME_WRITE
  );
  localparam int SNOOP_BOUND = lt_snoop_bound(
      NUM_BANKS, MSHRS_PER_BANK, BOUND_PROBE_TAKE, BOUND_PROBE_ANSWER, BOUND_FABRIC_STALL
  );

  typedef logic [LA_W-1:0] addr_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [LINE_WORDS-1:0] lpoison_t;
  typedef logic [LINE_BYTES-1:0] bmask_t;

  localparam longint OPEN = 64'sh3fff_ffff_ffff_ffff;
  localparam int L1_MAX_SETS = 64;
  localparam int L1_MAX_WAYS = 8;

  // Run state
  longint cycle;
  longint last_progress;
  int errors;
  int warnings;
  int unsigned seed;
  string test_name;
  int verbose;
  bit dump_now;
  bit in_reset;

  // Report an error with the cycle
  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors == 40) $display("ERROR further errors not printed");
  endfunction

  function automatic void note(string msg);
    if (verbose > 0) $display("[%0d] %s", cycle, msg);
  endfunction

  function automatic void progress();
    last_progress = cycle;
  endfunction

  function automatic logic [63:0] mix64(logic [63:0] value);
    value = value ^ (value >> 33);
    value = value * 64'hff51afd7ed558ccd;
    value = value ^ (value >> 33);
    value = value * 64'hc4ceb9fe1a85ec53;
    value = value ^ (value >> 33);
    return value;
  endfunction

  // Random streams
  // Every model instance draws from a stream of its own, seeded from the test seed and the stream's index, because
  // a simulator may give every instance of a module the same per-process generator. The test thread and
  // anything it forks draw from STREAM_MAIN.
  localparam int STREAM_MAIN = 0;
  localparam int STREAM_HOME = 1;
  localparam int STREAM_NOISE = 2;
  localparam int STREAM_CORE = 3;

  // Stall channels, one each for RSP and PRB of every core and for FREQ, FSRSP and FDAT_DN
  localparam int STALL_RSP = 0;
  localparam int STALL_PRB = MAX_CORES;
  localparam int STALL_FREQ = 2 * MAX_CORES;
  localparam int STALL_SRSP = 2 * MAX_CORES + 1;
  localparam int STALL_DN = 2 * MAX_CORES + 2;
  localparam int STALL_CHANNELS = 2 * MAX_CORES + 3;

  localparam int STREAM_STALL = STREAM_CORE + MAX_CORES;
  localparam int STREAM_IO = STREAM_STALL + STALL_CHANNELS;
  localparam int NUM_STREAMS = STREAM_IO + 1;
  localparam logic [63:0] STREAM_GAMMA = 64'h9e3779b97f4a7c15;

  localparam int STREAM_PREFIX = 8;

  logic [63:0] stream_state[NUM_STREAMS];
  int stream_now = STREAM_MAIN;
  longint stream_draws[NUM_STREAMS];
  logic [32*STREAM_PREFIX-1:0] stream_first[NUM_STREAMS];

  function automatic void stream_seed(int stream, int unsigned value);
    stream_state[stream] = mix64({value, stream} ^ 64'h5851f42d4c957f2d);
  endfunction

  function automatic void streams_seed(int unsigned test_seed);
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      stream_seed(stream, test_seed);
      stream_draws[stream] = 0;
      stream_first[stream] = '0;
    end
  endfunction

  function automatic int unsigned draw_from(int stream);
    logic [63:0] value;
    stream_state[stream] = stream_state[stream] + STREAM_GAMMA;
    value = mix64(stream_state[stream]);
    if (stream_draws[stream] < STREAM_PREFIX) stream_first[stream][32*stream_draws[stream] +: 32] = value[63:32];
    stream_draws[stream]++;
    return value[63:32];
  endfunction

  function automatic string stream_name(int stream);
    if (stream == STREAM_MAIN) return "main";
    if (stream == STREAM_HOME) return "home";
    if (stream == STREAM_NOISE) return "noise";
    if (stream < STREAM_STALL) return $sformatf("core %0d", stream - STREAM_CORE);
    if (stream == STREAM_IO) return "I/O agent";
    return $sformatf("stall %0d", stream - STREAM_STALL);
  endfunction

  // Check that no two streams began with the same draws
  function automatic void check_streams();
    int drawn;
    int compared;
    string firsts;
    drawn = 0;
    compared = 0;
    firsts = "";
    for (int a = 0; a < NUM_STREAMS; a++) begin
      if (stream_draws[a] < STREAM_PREFIX) continue;
      drawn++;
      firsts = {firsts, $sformatf(", %s %h (%0d)", stream_name(a), stream_first[a][31:0], stream_draws[a])};
      for (int b = a + 1; b < NUM_STREAMS; b++) begin
        if (stream_draws[b] < STREAM_PREFIX) continue;
        compared++;
        if (stream_first[a] == stream_first[b])
          fail($sformatf("random streams %0d and %0d began with the same %0d draws", a, b, STREAM_PREFIX));
      end
    end
    $display("random streams: %0d drew %0d values or more, %0d pairs compared; first draw (draws)%s", drawn,
             STREAM_PREFIX, compared, firsts);
  endfunction

  // Select the stream of a model process until it waits again
  // A model process must leave its stream before it waits, so that no other process draws from it.
  function automatic void stream_enter(int stream);
    stream_now = stream;
  endfunction

  function automatic void stream_leave();
    stream_now = STREAM_MAIN;
  endfunction

  // Random helpers on the selected stream
  function automatic int unsigned rnd(int unsigned n);
    return (n == 0) ? 0 : (draw_from(stream_now) % n);
  endfunction

  function automatic bit chance(int pct);
    return (pct >= 100) ? 1'b1 : (pct <= 0) ? 1'b0 : ((draw_from(stream_now) % 100) < pct);
  endfunction

  function automatic logic [255:0] rnd_beat();
    logic [255:0] value;
    for (int i = 0; i < 8; i++) value[32*i +: 32] = draw_from(stream_now);
    return value;
  endfunction

  function automatic line_t rnd_line();
    return {rnd_beat(), rnd_beat()};
  endfunction

  // Address map, written from the specification
  // The fold's modulus is kept non-zero at one bank, where bank_of returns before it is used.
  localparam int BANK_FOLD_W = (BANK_BITS > 0) ? BANK_BITS : 1;

  function automatic int bank_of(addr_t line_addr);
    int fold;
    fold = 0;
    if (BANK_BITS == 0) return 0;
    for (int i = BANK_BITS; i < LA_W; i++) begin
      if (line_addr[i]) fold = fold ^ (1 << ((i - BANK_BITS) % BANK_FOLD_W));
    end
    return int'(line_addr & addr_t'((1 << BANK_BITS) - 1)) ^ fold;
  endfunction

  function automatic int set_of(addr_t line_addr);
    return int'((line_addr >> BANK_BITS) & (SETS_PER_BANK - 1));
  endfunction

  function automatic addr_t make_addr(int bank, int set, longint unsigned tag);
    addr_t line_addr;
    int low;
    line_addr = '0;
    line_addr = addr_t'(tag) << (BANK_BITS + SET_W);
    line_addr = line_addr | (addr_t'(set) << BANK_BITS);
    if (BANK_BITS > 0) begin
      low = bank ^ bank_of(line_addr);
      line_addr = line_addr | addr_t'(low);
    end
    return line_addr;
  endfunction

  // Memory contents before any write
  lpoison_t dram_poison[addr_t];
  int unsigned init_salt;

  function automatic line_t init_line(addr_t line_addr);
    line_t value;
    for (int w = 0; w < LINE_WORDS; w++)
      value[64*w +: 64] = mix64({16'(init_salt), 48'(line_addr)} ^ (64'(w) << 56) ^ 64'h9e3779b97f4a7c15);
    return value;
  endfunction

  function automatic lpoison_t init_poison(addr_t line_addr);
    return dram_poison.exists(line_addr) ? dram_poison[line_addr] : '0;
  endfunction

  function automatic bmask_t words_to_bytes(lpoison_t words);
    bmask_t mask;
    for (int w = 0; w < LINE_WORDS; w++) mask[8*w +: 8] = {8{words[w]}};
    return mask;
  endfunction

  function automatic string sname(int state);
    case (state)
      0: return "I";
      1: return "S";
      2: return "E";
      default: return "M";
    endcase
  endfunction

  // Test knobs
  int rsp_ready_pct = 80;
  int prb_ready_pct = 80;
  int l1_sets = 16;
  int l1_ways = 2;
  int evict_mode = 2;
  int partial_pct = 10;
  int upgrade_pct = 70;
  int load_pct = 60;
  int issue_pct = 50;
  int l1_max_out = 32;
  int freq_ready_pct = 80;
  int srsp_ready_pct = 80;
  int dn_ready_pct = 80;
  int home_rt = 64;
  int home_grant_e = 50;
  int home_interleave = 1;
  int peer_pct = 0;
  int peer_write_pct = 50;
  int peer_max = 4;
  int peer_snoop_delay = 0;
  int peer_read_snoop_pct = 20;
  int freq_wait_bound = 2000;
  int home_comp_delay = 8;
  int home_drop_delay = 0;
  int check_hits = 1;
  int stash_bound = 500;
  bit snoop_at_connect;

  // Holds that directed tests use to order events
  bit req_hold[MAX_CORES];
  bit rsp_hold[MAX_CORES];
  bit pack_hold[MAX_CORES];
  bit pack_split[MAX_CORES];
  int prb_core_pct[MAX_CORES] = '{default: -1};
  int pack_delay[MAX_CORES] = '{default: 0};
  int snoop_first[addr_t];
  bit fill_hold[addr_t];
  bit comp_hold[addr_t];

  // Long stretches of ready low
  // A channel starts a stretch with a chance in a thousand per cycle, and rests at least stall_min cycles after
  // it. Each channel draws from its own stream, and draws nothing while stall_permille is zero.
  int stall_permille[STALL_CHANNELS] = '{default: 0};
  int stall_min = 40;
  int stall_max = 200;
  int stall_left[STALL_CHANNELS] = '{default: 0};
  longint stall_cycles[STALL_CHANNELS] = '{default: 0};
  int stall_longest[STALL_CHANNELS] = '{default: 0};
  int stall_streak[STALL_CHANNELS] = '{default: 0};

  // Advance one channel by a cycle and tell whether its ready is held low in it
  function automatic bit stalled(int channel);
    if (stall_left[channel] > 0) begin
      stall_left[channel]--;
      stall_cycles[channel]++;
      stall_streak[channel]++;
      if (stall_streak[channel] > stall_longest[channel]) stall_longest[channel] = stall_streak[channel];
      if (stall_left[channel] == 0) stall_left[channel] = -stall_min;
      return 1'b1;
    end
    stall_streak[channel] = 0;
    if (stall_left[channel] < 0) begin
      stall_left[channel]++;
      return 1'b0;
    end
    if (stall_permille[channel] > 0 && (draw_from(STREAM_STALL + channel) % 1000) < stall_permille[channel])
      stall_left[channel] = stall_min + int'(draw_from(STREAM_STALL + channel) % (stall_max - stall_min + 1));
    return 1'b0;
  endfunction

  // Bit-flip request to the RAM models
  bit flip_pending;
  int flip_array;
  int flip_bank;
  int flip_entry;
  int flip_bit;
  longint flips_done;

  // Event log for directed checks
  typedef struct {
    longint cycle;
    string kind;
    addr_t addr;
    int core;
    int value;
  } event_t;

  event_t events[$];
  bit log_events = 1;

  function automatic void log_event(string kind, addr_t a, int core = -1, int value = 0);
    event_t entry;
    if (!log_events) return;
    entry.cycle = cycle;
    entry.kind = kind;
    entry.addr = a;
    entry.core = core;
    entry.value = value;
    events.push_back(entry);
  endfunction

  function automatic int count_events(string kind, addr_t a, int core = -1);
    int count;
    count = 0;
    foreach (events[i])
      if (events[i].kind == kind && events[i].addr == a && (core < 0 || events[i].core == core)) count++;
    return count;
  endfunction

  // Return the cycle of the first matching event at or after a cycle, or -1
  function automatic longint event_cycle(string kind, addr_t a, int core = -1, longint after = 0);
    foreach (events[i])
      if (events[i].kind == kind && events[i].addr == a && (core < 0 || events[i].core == core) && events[i].cycle >= after)
        return events[i].cycle;
    return -1;
  endfunction

  function automatic int count_since(string kind, addr_t a, int core, longint after);
    int count;
    count = 0;
    foreach (events[i])
      if (events[i].kind == kind && events[i].addr == a && (core < 0 || events[i].core == core) && events[i].cycle >= after)
        count++;
    return count;
  endfunction

  function automatic int event_value(string kind, addr_t a, int core = -1);
    foreach (events[i])
      if (events[i].kind == kind && events[i].addr == a && (core < 0 || events[i].core == core)) return events[i].value;
    return -1;
  endfunction

  // Random traffic
  addr_t pool[MAX_CORES][$];
  addr_t peer_pool[$];
  int ops_left[MAX_CORES];

  // Directed commands to the L1 models and the peer agent
  typedef enum int {
    CMD_LOAD,
    CMD_STORE,
    CMD_PARTIAL,
    CMD_FLUSH,
    CMD_RD_UNIQUE,
    CMD_UPGRADE,
    CMD_WAIT
  } cmd_kind_t;

  typedef struct {
    int kind;
    addr_t addr;
    line_t data;
    bmask_t mask;
    lpoison_t poison;
    int delay;
  } cmd_t;

  cmd_t cmd_q[MAX_CORES][$];
  int cmd_done[MAX_CORES];

  typedef enum int {
    PEER_READ,
    PEER_WRITE,
    PEER_READ_INV
  } peer_kind_t;

  typedef struct {
    int kind;
    addr_t addr;
  } peer_cmd_t;

  peer_cmd_t peer_q[$];
  int peer_done;

  // Activity counts for idle detection and the watchdog
  int l1_busy[MAX_CORES];
  int home_busy;

  // Reads sent by the L1 models and not yet answered, per line
  int l1_reads_open[addr_t];

  // Lines installed by a READ_SHARED that followed their stashes, checked against the partition's mask
  // A line stashed again before its fill is filled once, into the partition of any stash since its last read.
  typedef struct {
    addr_t addr;
    logic [MAX_CORES-1:0] parts;
    int seq;
    longint read_cycle;
    longint ack_cycle;
    bit core_read;
    bit looked;
    int way;
    int tag_part;
  } stash_install_t;

  stash_install_t stash_installs[$];

  // Cycle of the last register write that can change an effective way mask, and whether epochs move them
  longint mask_write_cycle = -1;
  bit masks_dynamic;

  function automatic void stash_install_open(addr_t a, logic [MAX_CORES-1:0] parts, int seq);
    stash_install_t entry;
    entry = '{default: 0};
    entry.addr = a;
    entry.parts = parts;
    entry.seq = seq;
    entry.read_cycle = cycle;
    entry.ack_cycle = -1;
    entry.core_read = l1_reads_open.exists(a) && l1_reads_open[a] > 0;
    entry.way = -1;
    entry.tag_part = -1;
    stash_installs.push_back(entry);
  endfunction

  function automatic void stash_install_acked(int seq);
    foreach (stash_installs[i])
      if (stash_installs[i].seq == seq && stash_installs[i].ack_cycle < 0) stash_installs[i].ack_cycle = cycle;
  endfunction

  // Figures gathered by the models
  longint rsp_beats[MAX_CORES];
  longint fill_beats;
  longint hit_latency_last;
  longint reads_done;

  // Stored write with the window in which it takes effect
  typedef struct {
    line_t data;
    bmask_t mask;
    bmask_t any_data;
    lpoison_t poison;
    longint lo;
    longint hi;
    int id;
    bit [LINE_WORDS-1:0] own_poison;
    bit [LINE_WORDS-1:0] part_words;
  } wrec_t;

  // Reference model of the line values and of the coherence invariants
  class lt_ref_model;
    wrec_t hist[addr_t][$];
    logic [2*MAX_CORES-1:0] l1_state[addr_t];
    logic [1:0] home_state[addr_t];
    longint open_reads[int];
    int next_read;
    int next_write;
    longint value_checks;

    // Core of each WRITE_PARTIAL by record id, so that a copy made under a new id is ordered by time alone
    int write_core[int];

    // Per read: the cycle by which each write has taken effect, and whether it had before the line was read
    longint effect_by[$];
    bit effect_seen[$];

    // Start the history of a line at its memory value
    function void touch(addr_t a);
      wrec_t rec;
      if (hist.exists(a)) return;
      rec.data = init_line(a);
      rec.mask = '1;
      rec.any_data = '0;
      rec.poison = init_poison(a);
      rec.lo = -1;
      rec.hi = -1;
      rec.id = next_write++;
      hist[a] = {rec};
    endfunction

    // Return the line after every recorded write, in record order
    function line_t latest(addr_t a, output lpoison_t poison);
      line_t value;
      touch(a);
      value = '0;
      poison = '0;
      foreach (hist[a][i]) begin
        for (int b = 0; b < LINE_BYTES; b++)
          if (hist[a][i].mask[b]) begin
            value[8*b +: 8] = hist[a][i].data[8*b +: 8];
            poison[b/8] = hist[a][i].poison[b/8];
          end
      end
      return value;
    endfunction

    function int read_open();
      int id;
      id = next_read++;
      open_reads[id] = cycle;
      return id;
    endfunction

    function void read_close(int id);
      if (open_reads.exists(id)) open_reads.delete(id);
    endfunction

    // Record a write, ORing the poison of partly covered words into the latest value
    // A core's WRITE_PARTIAL names its core, so that it keeps its place among that core's stores.
    function int write(addr_t a, line_t data, bmask_t mask, lpoison_t poison, longint lo, longint hi,
                       int core = -1);
      wrec_t rec;
      line_t old_value;
      lpoison_t old_poison;
      old_value = latest(a, old_poison);
      rec.data = data;
      rec.mask = mask;
      rec.any_data = '0;
      rec.poison = poison;
      rec.own_poison = poison;
      for (int w = 0; w < LINE_WORDS; w++)
        if (mask[8*w +: 8] != 8'hff && mask[8*w +: 8] != 8'h00) begin
          rec.poison[w] = poison[w] | old_poison[w];
          rec.part_words[w] = 1'b1;
        end
      rec.lo = lo;
      rec.hi = hi;
      rec.id = next_write++;
      if (core >= 0) write_core[rec.id] = core;
      hist[a].push_back(rec);
      if (hist[a].size() > 12) prune(a);
      return rec.id;
    endfunction

    function int writer(addr_t a, int i);
      return write_core.exists(hist[a][i].id) ? write_core[hist[a][i].id] : -1;
    endfunction

    // Tell whether write i is a store of the same core as write j, accepted before it
    function bit core_before(addr_t a, int i, int j);
      int core;
      core = writer(a, i);
      return core >= 0 && core == writer(a, j) && hist[a][i].id < hist[a][j].id;
    endfunction

    // Tell whether write i surely took effect before write j
    function bit ordered(addr_t a, int i, int j);
      return effect_by[i] < hist[a][j].lo || core_before(a, i, j);
    endfunction

    // Bound when each write took effect: by its own ack, or by the ack of a later store of its core
    function void find_effect_bounds(addr_t a);
      effect_by.delete();
      foreach (hist[a][i]) begin
        effect_by.push_back(hist[a][i].hi);
        foreach (hist[a][j]) if (core_before(a, i, j) && hist[a][j].hi < effect_by[i]) effect_by[i] = hist[a][j].hi;
      end
    endfunction

    // Mark a write as taken effect before the read, with every write ordered before it
    function bit mark_seen(addr_t a, int k);
      bit changed;
      changed = 0;
      foreach (hist[a][i])
        if ((i == k || ordered(a, i, k)) && !effect_seen[i]) begin
          effect_seen[i] = 1;
          changed = 1;
        end
      return changed;
    endfunction

    // Poison whole words after a double-bit error, leaving their data unknown
    function void poison_words(addr_t a, lpoison_t words, longint when);
      wrec_t rec;
      line_t value;
      lpoison_t old_poison;
      value = latest(a, old_poison);
      rec.data = value;
      rec.mask = words_to_bytes(words);
      rec.any_data = rec.mask;
      rec.poison = words | old_poison;
      rec.lo = when;
      rec.hi = when;
      rec.id = next_write++;
      hist[a].push_back(rec);
    endfunction

    function void close_write(addr_t a, int id, longint hi);
      if (!hist.exists(a)) return;
      foreach (hist[a][i]) if (hist[a][i].id == id) hist[a][i].hi = hi;
    endfunction

    // Drop writes that no open or future read can see
    function void prune(addr_t a);
      longint horizon;
      bmask_t later;
      wrec_t kept[$];
      horizon = cycle;
      foreach (open_reads[id]) if (open_reads[id] < horizon) horizon = open_reads[id];
      foreach (hist[a][i]) begin
        later = '0;
        foreach (hist[a][j])
          if (j != i && hist[a][i].hi < hist[a][j].lo && hist[a][j].hi < horizon) later |= hist[a][j].mask;
        if ((hist[a][i].mask & ~later) != '0) kept.push_back(hist[a][i]);
      end
      hist[a] = kept;
    endfunction

    // Take the poison of a partly stored word as the OR with a write that may have gone before it, since
    // writes from other cores whose windows overlap can be applied in either order. A later store of the same
    // core never goes first.
    function bit merged_poison(addr_t a, int i, int w, logic p);
      foreach (hist[a][j])
        if (j != i && hist[a][j].mask[8*w +: 8] != '0 && hist[a][j].lo <= hist[a][i].hi
            && hist[a][j].hi >= hist[a][i].lo && !core_before(a, i, j)
            && (hist[a][i].own_poison[w] | hist[a][j].poison[w]) == p)
          return 1;
      return 0;
    endfunction

    // Tell whether byte b of a read can come from write i
    function bit byte_from(addr_t a, int i, int b, line_t data, lpoison_t poison);
      return (hist[a][i].data[8*b +: 8] == data[8*b +: 8] || hist[a][i].any_data[b])
          && (hist[a][i].poison[b/8] == poison[b/8]
              || (hist[a][i].part_words[b/8] && merged_poison(a, i, b / 8, poison[b/8])));
    endfunction

    // Check each byte of a read seen between t0 and t1 against the writes current then
    // A write is hidden on the bytes of a later write that took effect before the read. A write has taken effect
    // once it or a later store of its core is acked before t0, or once the read shows a byte that only it can give,
    // since the line is read at one time and every write ordered before it has taken effect too.
    virtual function bit check(addr_t a, line_t data, lpoison_t poison, longint t0, longint t1, string who);
      bmask_t live[$];
      bmask_t later;
      line_t want;
      lpoison_t want_poison;
      bit changed;
      int count;
      int only;
      int bad;
      touch(a);
      value_checks++;
      find_effect_bounds(a);
      effect_seen.delete();
      foreach (hist[a][i]) effect_seen.push_back(effect_by[i] < t0);

      // Repeat until no byte shows another store that must have taken effect
      do begin
        changed = 0;
        live.delete();
        foreach (hist[a][i]) begin
          later = '0;
          foreach (hist[a][j]) if (j != i && effect_seen[j] && ordered(a, i, j)) later |= hist[a][j].mask;
          live.push_back((hist[a][i].lo <= t1) ? (hist[a][i].mask & ~later) : '0);
        end
        bad = -1;
        for (int b = 0; b < LINE_BYTES && bad < 0; b++) begin
          count = 0;
          only = -1;
          foreach (hist[a][i])
            if (live[i][b] && byte_from(a, i, b, data, poison)) begin
              count++;
              only = i;
            end
          if (count == 0) bad = b;
          else if (count == 1 && writer(a, only) >= 0 && !hist[a][only].any_data[b] && !effect_seen[only])
            changed |= mark_seen(a, only);
        end
      end while (changed && bad < 0);
      if (bad >= 0) begin
        want = latest(a, want_poison);
        fail($sformatf("%s: line %h byte %0d read %h poison %b, expected %h poison %b (window %0d..%0d)",
                       who, a, bad, data[8*bad +: 8], poison[bad/8], want[8*bad +: 8], want_poison[bad/8], t0, t1));
        if (verbose > 0) begin
          $display("  read     %h / %b", data, poison);
          foreach (hist[a][i])
            $display("  write %0d core %0d [%0d..%0d]%s mask %h poison %b data %h", hist[a][i].id, writer(a, i),
                     hist[a][i].lo, hist[a][i].hi, effect_seen[i] ? " taken effect" : "", hist[a][i].mask,
                     hist[a][i].poison, hist[a][i].data);
        end
        return 0;
      end
      return 1;
    endfunction

    // Restart the history of a line at the memory value
    function void resync(addr_t a, line_t data, lpoison_t poison);
      wrec_t rec;
      rec.data = data;
      rec.mask = '1;
      rec.any_data = '0;
      rec.poison = poison;
      rec.lo = cycle;
      rec.hi = cycle;
      rec.id = next_write++;
      hist[a] = {rec};
    endfunction

    function int l1_of(addr_t a, int core);
      if (!l1_state.exists(a)) return ST_I;
      return int'(l1_state[a][2*core +: 2]);
    endfunction

    function string l1_states(addr_t a);
      string text;
      text = "";
      for (int c = 0; c < NUM_CORES; c++) text = {text, sname(l1_of(a, c))};
      return text;
    endfunction

    // Update an L1 state and check one writer or many readers
    virtual function void set_l1(int core, addr_t a, int state);
      int owners;
      int holders;
      if (!l1_state.exists(a)) l1_state[a] = '0;
      l1_state[a][2*core +: 2] = state[1:0];
      owners = 0;
      holders = 0;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (l1_of(a, c) != ST_I) holders++;
        if (l1_of(a, c) == ST_E || l1_of(a, c) == ST_M) owners++;
      end
      if (owners > 1 || (owners == 1 && holders > 1))
        fail($sformatf("line %h: L1 states %s break one writer or many readers", a, l1_states(a)));
    endfunction

    // Hook for an L1 that has handed M data to the L2 (WRITE_BACK or probe ack), with its poison
    virtual function void l1_data_given(addr_t a, lpoison_t poison);
    endfunction

    // Hook for a WRITE_BACK sent (open) or acked
    virtual function void l1_writeback(addr_t a, bit open);
    endfunction

    // Hook for a WRITE_PARTIAL sent (open) or acked
    virtual function void l2_store(addr_t a, bit open);
    endfunction

    // Hook for the last fill beat of a fabric read taken by the L2
    virtual function void l2_filled(addr_t a);
    endfunction

    function void reset_l1();
      l1_state.delete();
    endfunction

    function int home_of(addr_t a);
      return home_state.exists(a) ? int'(home_state[a]) : 0;
    endfunction

    function void set_home(addr_t a, int state);
      home_state[a] = state[1:0];
    endfunction

    // Check what the L1s may hold when the L2 acts on the fabric
    function void on_fabric_request(int opcode, addr_t a);
      for (int c = 0; c < NUM_CORES; c++) begin
        int state;
        state = l1_of(a, c);
        case (opcode)
          FOP_READ_SHARED:
            if (state != ST_I) fail($sformatf("READ_SHARED for line %h while core %0d holds it in %s", a, c, sname(state)));
          FOP_READ_UNIQUE:
            if (state == ST_E || state == ST_M)
              fail($sformatf("READ_UNIQUE for line %h while core %0d holds it in %s", a, c, sname(state)));
          FOP_WRITE_BACK:
            if (state != ST_I) fail($sformatf("WRITE_BACK of line %h while core %0d holds it in %s", a, c, sname(state)));
          default:
            if (state == ST_E || state == ST_M)
              fail($sformatf("WRITE_CLEAN of line %h while core %0d holds it in %s", a, c, sname(state)));
        endcase
      end
    endfunction

    function void on_snoop_response(bit snoop_type, addr_t a);
      for (int c = 0; c < NUM_CORES; c++) begin
        int state;
        state = l1_of(a, c);
        if (snoop_type == SNP_INV && state != ST_I)
          fail($sformatf("SNP_INV of line %h answered while core %0d holds it in %s", a, c, sname(state)));
        if (snoop_type == SNP_SHARED && (state == ST_E || state == ST_M))
          fail($sformatf("SNP_SHARED of line %h answered while core %0d holds it in %s", a, c, sname(state)));
      end
    endfunction

    function void on_grant(int core, addr_t a, bit grant);
      int home;
      home = home_of(a);
      if (home == 0) fail($sformatf("core %0d granted line %h while the home node lists no copy in this L2", core, a));
      else if (grant == GRANT_E && home != 2)
        fail($sformatf("core %0d granted E on line %h while the home node lists this L2 as S", core, a));
    endfunction
  endclass

  lt_ref_model ref_model;

`include "lt_l1_core.svh"
`include "lt_home_core.svh"

endpackage
