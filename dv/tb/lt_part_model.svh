// Partition and counter reference models

// Utility monitors and the epoch allocation
class lt_part_model;
  int core_part[MAX_CORES];
  bit override_en[MAX_CORES];
  logic [MAX_WAYS-1:0] override_mask[MAX_CORES];
  int floor_value[MAX_CORES];
  bit part_en;
  bit umon_en;
  logic [MAX_WAYS-1:0] enabled[MAX_BANKS];
  logic [MAX_WAYS-1:0] computed[MAX_BANKS][MAX_CORES];
  bit epoch_done;
  int epochs;

  // Shadow tags, most recently used first, keyed by core and sampled set
  int unsigned stack[int][$];
  int unsigned hits[MAX_CORES][MAX_WAYS];
  longint sampled_accesses;
  longint demand_accesses;

  function new();
    reset();
  endfunction

  // Return to the register and monitor state after reset
  function void reset();
    for (int p = 0; p < MAX_CORES; p++) begin
      core_part[p] = p;
      override_en[p] = 0;
      override_mask[p] = '0;
      floor_value[p] = 1;
      for (int w = 0; w < MAX_WAYS; w++) hits[p][w] = 0;
    end
    for (int b = 0; b < MAX_BANKS; b++) begin
      enabled[b] = all_ways();
      for (int p = 0; p < MAX_CORES; p++) computed[b][p] = all_ways();
    end
    part_en = 0;
    umon_en = 0;
    epoch_done = 0;
    epochs = 0;
    stack.delete();
    sampled_accesses = 0;
    demand_accesses = 0;
  endfunction

  function logic [MAX_WAYS-1:0] all_ways();
    return MAX_WAYS'((1 << NUM_WAYS) - 1);
  endfunction

  function bit sampled(addr_t a);
    int total;
    total = NUM_BANKS * SETS_PER_BANK;
    if (total <= UMON_SETS) return 1;
    return (set_of(a) % (total / UMON_SETS)) == 0;
  endfunction

  function int unsigned shadow_tag(addr_t a);
    return int'((a >> (BANK_BITS + SET_W)) & addr_t'((1 << UMON_TAG_W) - 1));
  endfunction

  // Apply one demand access at its first lookup
  function void access(int core, addr_t a);
    int key;
    int unsigned tag;
    int found;
    demand_accesses++;
    if (!umon_en || !sampled(a)) return;
    sampled_accesses++;
    key = (core * NUM_BANKS + bank_of(a)) * SETS_PER_BANK + set_of(a);
    tag = shadow_tag(a);
    if (!stack.exists(key)) stack[key] = {};
    found = -1;
    foreach (stack[key][i]) if (found < 0 && stack[key][i] == tag) found = i;
    if (found >= 0) begin
      if (hits[core][found] < 65535) hits[core][found]++;
      stack[key].delete(found);
    end
    stack[key].push_front(tag);
    if (stack[key].size() > NUM_WAYS) void'(stack[key].pop_back());
  endfunction

  function longint gain(int part, int ways);
    longint total;
    total = 0;
    if (ways >= NUM_WAYS) return 0;
    for (int c = 0; c < NUM_CORES; c++) if (core_part[c] == part) total += hits[c][ways];
    return total;
  endfunction

  // Steps 1 to 4 for one bank
  function void allocate(int b);
    int ranked[$];
    int count[MAX_CORES];
    int sum;
    int best;
    int next;
    for (int w = 0; w < NUM_WAYS; w++) if (enabled[b][w]) ranked.push_back(w);

    // Fewer ways than partitions
    if (ranked.size() < NUM_CORES) begin
      for (int p = 0; p < NUM_CORES; p++) computed[b][p] = MAX_WAYS'(1) << ranked[p % ranked.size()];
      return;
    end

    // Floors, lowered until they fit
    sum = 0;
    for (int p = 0; p < NUM_CORES; p++) begin
      count[p] = (floor_value[p] == 0) ? 1 : floor_value[p];
      sum += count[p];
    end
    while (sum > ranked.size()) begin
      best = NUM_CORES - 1;
      for (int p = NUM_CORES - 2; p >= 0; p--) if (count[p] > count[best]) best = p;
      count[best]--;
      sum--;
    end

    // Marginal gain, one way at a time
    while (sum < ranked.size()) begin
      best = 0;
      for (int p = 1; p < NUM_CORES; p++) if (gain(p, count[p]) > gain(best, count[best])) best = p;
      count[best]++;
      sum++;
    end

    // Contiguous masks in rank order
    next = 0;
    for (int p = 0; p < NUM_CORES; p++) begin
      computed[b][p] = '0;
      for (int i = 0; i < count[p]; i++) computed[b][p][ranked[next++]] = 1'b1;
    end
  endfunction

  // End of an epoch
  function void epoch_end();
    if (!(part_en && umon_en)) return;
    for (int b = 0; b < NUM_BANKS; b++) allocate(b);
    for (int c = 0; c < NUM_CORES; c++)
      for (int w = 0; w < NUM_WAYS; w++) hits[c][w] = hits[c][w] >> 1;
    epoch_done = 1;
    epochs++;
  endfunction

  // The enabled ways of a bank changed
  function void set_enabled(int b, logic [MAX_WAYS-1:0] ways);
    if (ways == enabled[b]) return;
    enabled[b] = ways;
    if (part_en && umon_en && epoch_done) allocate(b);
  endfunction

  function logic [MAX_WAYS-1:0] eff_mask(int b, int p);
    logic [MAX_WAYS-1:0] chosen;
    if (!part_en) return enabled[b];
    chosen = override_mask[p] & enabled[b];
    if (override_en[p] && chosen != '0) return chosen;
    return computed_mask(b, p);
  endfunction

  // A computed mask loses the ways that left allocation, and one left empty gives way to every enabled way
  function logic [MAX_WAYS-1:0] computed_mask(int b, int p);
    logic [MAX_WAYS-1:0] kept;
    if (!epoch_done) return enabled[b];
    kept = computed[b][p] & enabled[b];
    return (kept != '0) ? kept : enabled[b];
  endfunction

  function logic [7:0] fallback();
    logic [7:0] flags;
    flags = '0;
    if (!part_en) return flags;
    for (int p = 0; p < NUM_CORES; p++)
      for (int b = 0; b < NUM_BANKS; b++)
        if (override_en[p] && (override_mask[p] & enabled[b]) == '0) flags[p] = 1'b1;
    return flags;
  endfunction

  function string hits_text(int core, int depth = 8);
    string text;
    text = "";
    for (int w = 0; w < depth && w < NUM_WAYS; w++) text = {text, $sformatf(" %0d", hits[core][w])};
    return text;
  endfunction
endclass

// Hit, miss and inter-partition eviction counts from the lines present in the L2.
// It holds only while every L2 line is E or M (fills granted E, no peer snoops) and every allocation may use every way,
// and it cannot tell which line of a full set leaves, so a set that has lost a line is no longer predicted.
class lt_count_model;
  int owner[addr_t];
  addr_t members[int][$];
  bit unsure[int];
  longint count[MAX_CORES][PART_CNT_KINDS];
  longint unknown;
  bit frozen;

  function new();
    reset();
  endfunction

  function void reset();
    owner.delete();
    members.delete();
    unsure.delete();
    for (int p = 0; p < MAX_CORES; p++)
      for (int k = 0; k < PART_CNT_KINDS; k++) count[p][k] = 0;
    unknown = 0;
    frozen = 0;
  endfunction

  function void clear();
    for (int p = 0; p < MAX_CORES; p++)
      for (int k = 0; k < PART_CNT_KINDS; k++) count[p][k] = 0;
  endfunction

  function void add(int part, int kind);
    if (!frozen && count[part][kind] < 64'hffff_ffff) count[part][kind]++;
  endfunction

  // Apply one demand access of a partition
  function void access(int part, addr_t a);
    int key;
    int owners[int];
    key = bank_of(a) * SETS_PER_BANK + set_of(a);
    if (unsure.exists(key)) begin
      unknown++;
      return;
    end
    if (owner.exists(a)) begin
      add(part, 0);
      return;
    end
    add(part, 1);
    if (!members.exists(key)) members[key] = {};
    if (members[key].size() >= NUM_WAYS) begin
      foreach (members[key][i]) owners[owner[members[key][i]]] = 1;
      if (owners.size() == 1) begin
        int victim_part;
        void'(owners.first(victim_part));
        if (victim_part != part) begin
          add(victim_part, 2);
          add(part, 3);
        end
      end else begin
        unknown++;
      end
      unsure[key] = 1;
    end
    owner[a] = part;
    members[key].push_back(a);
  endfunction
endclass
