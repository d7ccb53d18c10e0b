// Internal fill queue

module lt_tp_fill (
    clk,
    rst_n,
    bk_ifill_valid,
    bk_ifill_part,
    bk_ifill_addr,
    bk_ifill_qdrop,
    bk_pfill_valid,
    bk_pfill_part,
    bk_pfill_addr,
    bk_pfill_qdrop,
    bk_pref_busy,
    fill_sel_t0,
    fill_sel_entry_t0,
    fill_alloc_t4,
    fill_alloc_part_t4,
    fill_cpl_t4,
    fill_cpl_part_t4,
    fill_pipe_valid,
    fill_pipe_part,
    fill_valid,
    fill_new,
    fill_addr,
    fill_block
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the fill queue uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FILL_ENTRIES = FILL_SOURCES * NUM_CORES;
  localparam FILL_ENTRY_W = lt_index_bits(FILL_ENTRIES);
  localparam COUNT_W = MSHR_W + 1;
  localparam [FILL_AGE_W-1:0] AGE_LAST = FILL_AGE_MAX - 1;
  localparam [COUNT_W-1:0] SHARE = FILL_SHARE[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire bk_ifill_valid;
  input wire [PART_W-1:0] bk_ifill_part;
  input wire [LA_W-1:0] bk_ifill_addr;
  output reg [NUM_CORES-1:0] bk_ifill_qdrop;
  input wire bk_pfill_valid;
  input wire [PART_W-1:0] bk_pfill_part;
  input wire [LA_W-1:0] bk_pfill_addr;
  output reg [NUM_CORES-1:0] bk_pfill_qdrop;
  output wire [NUM_CORES-1:0] bk_pref_busy;

  input wire fill_sel_t0;
  input wire [FILL_ENTRY_W-1:0] fill_sel_entry_t0;
  input wire fill_alloc_t4;
  input wire [PART_W-1:0] fill_alloc_part_t4;
  input wire fill_cpl_t4;
  input wire [PART_W-1:0] fill_cpl_part_t4;
  input wire [2:0] fill_pipe_valid;
  input wire [3*PART_W-1:0] fill_pipe_part;

  output wire [FILL_ENTRIES-1:0] fill_valid;
  output wire [FILL_ENTRIES-1:0] fill_new;
  output wire [FILL_ENTRIES*LA_W-1:0] fill_addr;
  output wire [NUM_CORES-1:0] fill_block;

  // Entry e holds source e / NUM_CORES of partition e % NUM_CORES
  reg [FILL_ENTRIES-1:0] valid_q;
  reg [LA_W-1:0] addr_q[0:FILL_ENTRIES-1];
  reg [FILL_AGE_W-1:0] age_q[0:FILL_ENTRIES-1];

  reg [FILL_ENTRIES-1:0] taken;
  reg [FILL_ENTRIES-1:0] aged;
  reg [FILL_ENTRIES-1:0] pushed;
  reg [FILL_ENTRIES-1:0] accept;
  reg [FILL_ENTRIES-1:0] valid_next;
  reg [NUM_CORES-1:0] drop;
  reg [NUM_CORES-1:0] stash_drop;
  reg [NUM_CORES-1:0] pref_drop;
  reg [FILL_ENTRIES-1:0] new_q;
  integer source;
  integer part;
  integer entry;
  integer update;
  integer count;
  integer stage;

  // Free taken and aged entries, and give a push the entry freed in its cycle
  always @(*) begin
    for (entry = 0; entry < FILL_ENTRIES; entry = entry + 1) begin
      taken[entry] = fill_sel_t0 && (fill_sel_entry_t0 == entry[FILL_ENTRY_W-1:0]);
      aged[entry]  = valid_q[entry] && (age_q[entry] == AGE_LAST) && !taken[entry];
    end
    stash_drop = {NUM_CORES{1'b0}};
    pref_drop  = {NUM_CORES{1'b0}};
    for (source = 0; source < FILL_SOURCES; source = source + 1) begin
      drop = {NUM_CORES{1'b0}};
      for (part = 0; part < NUM_CORES; part = part + 1) begin
        entry = source * NUM_CORES + part;
        if (source == FILL_SRC_PREF)
          pushed[entry] = bk_pfill_valid && (bk_pfill_part == part[PART_W-1:0]);
        else pushed[entry] = bk_ifill_valid && (bk_ifill_part == part[PART_W-1:0]);
        accept[entry] = pushed[entry] && (!valid_q[entry] || taken[entry] || aged[entry]);
        valid_next[entry] = accept[entry] || (valid_q[entry] && !taken[entry] && !aged[entry]);
        if (aged[entry] || (pushed[entry] && !accept[entry])) drop[part] = 1'b1;
      end
      if (source == FILL_SRC_PREF) pref_drop = drop;
      else stash_drop = drop;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {FILL_ENTRIES{1'b0}};
      new_q <= {FILL_ENTRIES{1'b0}};
      bk_ifill_qdrop <= {NUM_CORES{1'b0}};
      bk_pfill_qdrop <= {NUM_CORES{1'b0}};
      for (update = 0; update < FILL_ENTRIES; update = update + 1) begin
        age_q[update] <= {FILL_AGE_W{1'b0}};
      end
    end else begin
      valid_q <= valid_next;
      new_q <= accept;
      bk_ifill_qdrop <= stash_drop;
      bk_pfill_qdrop <= pref_drop;
      for (update = 0; update < FILL_ENTRIES; update = update + 1) begin
        if (accept[update]) age_q[update] <= {FILL_AGE_W{1'b0}};
        else if (valid_q[update]) age_q[update] <= age_q[update] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (update = 0; update < FILL_ENTRIES; update = update + 1) begin
      if (accept[update])
        addr_q[update] <= (update / NUM_CORES == FILL_SRC_PREF) ? bk_pfill_addr : bk_ifill_addr;
    end
  end

  genvar gentry;
  generate
    for (gentry = 0; gentry < FILL_ENTRIES; gentry = gentry + 1) begin : g_flat
      assign fill_addr[gentry*LA_W+:LA_W] = addr_q[gentry];
    end
  endgenerate
  assign fill_valid = valid_q;
  assign fill_new = new_q;
  assign bk_pref_busy = valid_q[FILL_SRC_PREF*NUM_CORES+:NUM_CORES];

  // Count fill MSHRs per partition and register the share rule for T4
  // The T4 pass reads one flag per partition. The count already holds the allocation of the
  // pass ahead, and the wait flag the queue and T1 to T3 of the cycle the pass decides in. A
  // fill selected right behind another still waits for its MSHR, so it counts as waiting.
  reg [COUNT_W-1:0] count_q[0:NUM_CORES-1];
  reg [COUNT_W-1:0] count_next[0:NUM_CORES-1];
  reg [NUM_CORES-1:0] full_q;
  reg [NUM_CORES-1:0] other_wait_q;
  reg [NUM_CORES-1:0] waiting_next;
  reg [NUM_CORES-1:0] other_wait_next;

  always @(*) begin
    for (part = 0; part < NUM_CORES; part = part + 1) begin
      count_next[part] = count_q[part] +
          {{(COUNT_W - 1) {1'b0}}, fill_alloc_t4 && fill_alloc_part_t4 == part[PART_W-1:0]} -
          {{(COUNT_W - 1) {1'b0}}, fill_cpl_t4 && fill_cpl_part_t4 == part[PART_W-1:0]};
      waiting_next[part] = 1'b0;
      for (source = 0; source < FILL_SOURCES; source = source + 1) begin
        if (valid_next[source*NUM_CORES+part]) waiting_next[part] = 1'b1;
      end
      for (stage = 0; stage < 3; stage = stage + 1) begin
        if (fill_pipe_valid[stage] && fill_pipe_part[stage*PART_W+:PART_W] == part[PART_W-1:0])
          waiting_next[part] = 1'b1;
      end
    end
    for (part = 0; part < NUM_CORES; part = part + 1) begin
      other_wait_next[part] = (waiting_next & ~({{(NUM_CORES - 1) {1'b0}}, 1'b1} << part)) !=
          {NUM_CORES{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= {NUM_CORES{1'b0}};
      other_wait_q <= {NUM_CORES{1'b0}};
      for (count = 0; count < NUM_CORES; count = count + 1) begin
        count_q[count] <= {COUNT_W{1'b0}};
      end
    end else begin
      other_wait_q <= other_wait_next;
      for (count = 0; count < NUM_CORES; count = count + 1) begin
        count_q[count] <= count_next[count];
        full_q[count]  <= (count_next[count] >= SHARE);
      end
    end
  end

  assign fill_block = full_q & other_wait_q;

endmodule
