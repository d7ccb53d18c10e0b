// Tag pipeline T0 arbiter

module lt_tp_arb (
    clk,
    rst_n,
    tp_init_done,
    rb_state,
    rb_addr,
    rb_opcode,
    rb_older,
    mshr_cpl_req,
    sh_valid,
    sh_addr,
    sh_core,
    sh_respond,
    bk_snp_valid,
    bk_snp_kind,
    bk_snp_addr,
    bk_snp_ready,
    mshr_wake_valid,
    mshr_wake_slot,
    tp_wake_take,
    busy_valid,
    busy_set,
    snp_busy_valid,
    snp_busy_line,
    dat_free,
    pipe_count,
    bk_slot_return,
    rsp_release_valid_t4,
    rsp_release_core_t4,
    recover_release_valid,
    recover_release_core,
    aux_valid,
    aux_addr,
    aux_ready,
    aux_line_valid,
    aux_line,
    fill_valid,
    fill_new,
    fill_addr,
    pass_hold,
    rec_hold,
    sel_valid_t0,
    sel_kind_t0,
    sel_slot_t0,
    sel_mshr_t0,
    sel_addr_t0,
    sel_rsp_t0,
    sel_core_t0,
    sel_aux_t0,
    sel_fill_entry_t0,
    sel_fill_part_t0,
    rb_sel_valid_t0
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;
  parameter BUSY_N = 4;
  parameter DAT_FREE_W = 4;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the arbiter uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  `include "lt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam M = MSHRS_PER_BANK;
  localparam RSP_CNT_W = 3;
  localparam PIPE_CNT_W = 3;
  localparam RB_SLOT_BITS = $clog2(RB_SLOTS);
  localparam AUX_N = 3;
  localparam AUX_INTERNAL = 0;
  localparam AUX_WAIT_W = 4;
  localparam integer AUX_URGENT_CYCLES = T0_STARVE_BOUND / 4;
  localparam [AUX_WAIT_W-1:0] AUX_URGENT = AUX_URGENT_CYCLES[AUX_WAIT_W-1:0];
  localparam REQ_WAIT_W = lt_index_bits(T0_REQ_URGENT + 1);
  localparam [REQ_WAIT_W-1:0] REQ_URGENT = T0_REQ_URGENT[REQ_WAIT_W-1:0];
  localparam FILL_ENTRIES = FILL_SOURCES * NUM_CORES;
  localparam FILL_ENTRY_W = lt_index_bits(FILL_ENTRIES);

  input wire clk;
  input wire rst_n;
  input wire tp_init_done;

  input wire [NUM_SLOTS*RB_ST_W-1:0] rb_state;
  input wire [NUM_SLOTS*LA_W-1:0] rb_addr;
  input wire [NUM_SLOTS*REQ_OP_W-1:0] rb_opcode;
  input wire [NUM_SLOTS*RB_SLOTS-1:0] rb_older;

  input wire [M-1:0] mshr_cpl_req;
  input wire [M-1:0] sh_valid;
  input wire [M*LA_W-1:0] sh_addr;
  input wire [M*CORE_W-1:0] sh_core;
  input wire [M-1:0] sh_respond;

  input wire bk_snp_valid;
  input wire bk_snp_kind;
  input wire [LA_W-1:0] bk_snp_addr;
  output wire bk_snp_ready;

  input wire mshr_wake_valid;
  input wire [SLOT_W-1:0] mshr_wake_slot;
  output wire tp_wake_take;

  input wire [BUSY_N-1:0] busy_valid;
  input wire [BUSY_N*SET_W-1:0] busy_set;
  input wire [SNP_ENTRIES-1:0] snp_busy_valid;
  input wire [SNP_ENTRIES*LA_W-1:0] snp_busy_line;
  input wire [DAT_FREE_W-1:0] dat_free;
  input wire [PIPE_CNT_W-1:0] pipe_count;

  input wire [NUM_CORES-1:0] bk_slot_return;
  input wire rsp_release_valid_t4;
  input wire [CORE_W-1:0] rsp_release_core_t4;
  input wire recover_release_valid;
  input wire [CORE_W-1:0] recover_release_core;

  input wire [AUX_N-1:0] aux_valid;
  input wire [AUX_N*LA_W-1:0] aux_addr;
  output wire [AUX_N-1:0] aux_ready;
  input wire aux_line_valid;
  input wire [LA_W-1:0] aux_line;
  input wire [FILL_ENTRIES-1:0] fill_valid;
  input wire [FILL_ENTRIES-1:0] fill_new;
  input wire [FILL_ENTRIES*LA_W-1:0] fill_addr;
  input wire pass_hold;
  input wire rec_hold;

  output reg sel_valid_t0;
  output reg [OPK_W-1:0] sel_kind_t0;
  output reg [SLOT_W-1:0] sel_slot_t0;
  output reg [MSHR_W-1:0] sel_mshr_t0;
  output reg [LA_W-1:0] sel_addr_t0;
  output reg sel_rsp_t0;
  output reg [CORE_W-1:0] sel_core_t0;
  output reg [AUX_N-1:0] sel_aux_t0;
  output reg [FILL_ENTRY_W-1:0] sel_fill_entry_t0;
  output reg [PART_W-1:0] sel_fill_part_t0;
  output wire rb_sel_valid_t0;

  reg [NUM_CORES*RSP_CNT_W-1:0] rsp_count_q;
  reg [NUM_CORES-1:0] rsp_ok;
  reg [MSHR_W-1:0] cpl_ptr_q;
  reg [CORE_W-1:0] core_ptr_q;

  reg [SET_W-1:0] candidate_set;
  reg [M-1:0] cpl_held;
  reg [NUM_SLOTS-1:0] slot_held;
  reg [NUM_SLOTS-1:0] slot_recovering;
  reg [NUM_SLOTS-1:0] slot_responds;
  reg snp_held;
  reg snp_fresh;
  reg snp_lookup_held;
  reg [M-1:0] cpl_elig;
  reg [NUM_SLOTS-1:0] recover_elig;
  reg [NUM_SLOTS-1:0] new_elig;
  reg [NUM_SLOTS-1:0] new_pick;
  reg [NUM_CORES-1:0] core_has;
  reg [SLOT_W-1:0] core_slot[0:NUM_CORES-1];
  reg wake_elig;
  reg snp_elig;
  reg dat_room;
  reg [AUX_N-1:0] aux_elig;
  reg [AUX_N-1:0] aux_live;
  reg [1:0] aux_ptr_q;
  reg [AUX_WAIT_W-1:0] aux_wait_q;
  reg aux_found;
  reg [AUX_N-1:0] aux_pick;
  reg [1:0] aux_pick_idx;
  reg aux_urgent;
  reg aux_taken;
  reg [REQ_WAIT_W-1:0] req_wait_q;
  reg req_urgent;
  reg req_hold;
  reg [REQ_WAIT_W-1:0] wake_wait_q;
  reg wake_urgent;
  reg wake_hold;
  reg wake_snoop_wait;
  reg wake_parked;
  reg wake_rsp_wait;
  reg wake_first;
  reg urgent_hold;
  reg snoop_hold;
  reg turn_first;
  reg turn_taken;

  reg cpl_found;
  reg [MSHR_W-1:0] cpl_idx;
  reg recover_found;
  reg [SLOT_W-1:0] recover_idx;
  reg new_found;
  reg [CORE_W-1:0] new_core;

  integer core;
  integer index;
  integer other;
  integer step;

  // Return whether a set is held by an operation in flight
  function automatic set_busy;
    input [SET_W-1:0] set;
    input [BUSY_N-1:0] held_valid;
    input [BUSY_N*SET_W-1:0] held_set;
    integer busy_index;
    begin
      set_busy = 1'b0;
      for (busy_index = 0; busy_index < BUSY_N; busy_index = busy_index + 1) begin
        if (held_valid[busy_index] && held_set[busy_index*SET_W+:SET_W] == set) set_busy = 1'b1;
      end
    end
  endfunction

  // Return whether a line is in a snoop probe phase
  function automatic snoop_line_busy;
    input [LA_W-1:0] line_addr;
    input [SNP_ENTRIES-1:0] held_valid;
    input [SNP_ENTRIES*LA_W-1:0] held_line;
    integer entry;
    begin
      snoop_line_busy = 1'b0;
      for (entry = 0; entry < SNP_ENTRIES; entry = entry + 1) begin
        if (held_valid[entry] && held_line[entry*LA_W+:LA_W] == line_addr) snoop_line_busy = 1'b1;
      end
    end
  endfunction

  // Return whether a slot's opcode is answered with a response
  function automatic op_responds;
    input [REQ_OP_W-1:0] opcode;
    begin
      op_responds = (opcode == OP_RD_SHARED) || (opcode == OP_RD_UNIQUE) || (opcode == OP_UPGRADE);
    end
  endfunction

  // Return the set of a line address
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the set bits of the address are read.
  function automatic [SET_W-1:0] set_of;
    input [LA_W-1:0] line_addr;
    begin
      set_of = line_addr[BANK_BITS+:SET_W];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Recover-pass sets stay held until the pass has run
  reg [NUM_SLOTS-1:0] recover_hold;
  function automatic recover_busy;
    input [SET_W-1:0] set;
    input exempt_valid;
    input [SLOT_W-1:0] exempt_slot;
    input [NUM_SLOTS-1:0] held_valid;
    input [NUM_SLOTS*LA_W-1:0] held_addr;
    integer hold;
    begin
      recover_busy = 1'b0;
      for (hold = 0; hold < NUM_SLOTS; hold = hold + 1) begin
        if (held_valid[hold] && set_of(
                held_addr[hold*LA_W+:LA_W]
            ) == set && !(exempt_valid && exempt_slot == hold[SLOT_W-1:0]))
          recover_busy = 1'b1;
      end
    end
  endfunction

  // Check response slots and data-pipe room
  always @(*) begin
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      rsp_ok[core] = (rsp_count_q[core*RSP_CNT_W+:RSP_CNT_W] != {RSP_CNT_W{1'b0}});
    end
    dat_room = ({{(32 - DAT_FREE_W) {1'b0}}, dat_free} > {{(32 - PIPE_CNT_W) {1'b0}}, pipe_count});
    for (index = 0; index < NUM_SLOTS; index = index + 1) begin
      recover_hold[index] = (rb_state[index*RB_ST_W+:RB_ST_W] == RB_RECOVER);
    end
  end

  // Check the sets and lines of the waiting MSHRs and slots one cycle ahead
  // The registered checks see every place except the pass that enters T1, which is compared
  // in the cycle of selection. A slot or MSHR filled in the last cycle waits one cycle. A snoop
  // probe phase holds only its own line. Its start and end are passes of its set, so the
  // interlock covers the cycle that the registered line check lags behind.
  reg [M-1:0] cpl_held_next;
  reg [NUM_SLOTS-1:0] slot_held_next;
  reg [NUM_SLOTS-1:0] slot_recovering_next;
  reg [NUM_SLOTS-1:0] slot_snooped_next;
  reg [M-1:0] cpl_held_q;
  reg [NUM_SLOTS-1:0] slot_held_q;
  reg [NUM_SLOTS-1:0] slot_recovering_q;
  reg [NUM_SLOTS-1:0] slot_snooped_q;
  reg [M-1:0] cpl_stable_q;
  reg [NUM_SLOTS-1:0] slot_stable_q;
  reg [FILL_ENTRIES-1:0] fill_held_next;
  reg [FILL_ENTRIES-1:0] fill_held_q;
  wire [SET_W-1:0] set_t1 = busy_set[SET_W-1:0];
  reg [SET_W-1:0] ahead_set;
  integer ahead;

  always @(*) begin
    for (ahead = 0; ahead < M; ahead = ahead + 1) begin
      ahead_set = set_of(sh_addr[ahead*LA_W+:LA_W]);
      cpl_held_next[ahead] = set_busy(ahead_set, busy_valid, busy_set) ||
          snoop_line_busy(sh_addr[ahead*LA_W+:LA_W], snp_busy_valid, snp_busy_line);
    end
    for (ahead = 0; ahead < NUM_SLOTS; ahead = ahead + 1) begin
      ahead_set = set_of(rb_addr[ahead*LA_W+:LA_W]);
      slot_snooped_next[ahead] =
          snoop_line_busy(rb_addr[ahead*LA_W+:LA_W], snp_busy_valid, snp_busy_line);
      slot_held_next[ahead] = set_busy(ahead_set, busy_valid, busy_set) || slot_snooped_next[ahead];
      slot_recovering_next[ahead] =
          recover_busy(ahead_set, 1'b0, {SLOT_W{1'b0}}, recover_hold, rb_addr);
    end
    for (ahead = 0; ahead < FILL_ENTRIES; ahead = ahead + 1) begin
      ahead_set = set_of(fill_addr[ahead*LA_W+:LA_W]);
      fill_held_next[ahead] = set_busy(ahead_set, busy_valid, busy_set) ||
          recover_busy(ahead_set, 1'b0, {SLOT_W{1'b0}}, recover_hold, rb_addr);
    end
  end

  // Check the set of an offered snoop one cycle ahead
  // The snoop tracker holds its offer until the bank takes it, so only the first cycle of an offer
  // waits. A snoop checked in the cycle itself would win the first free cycle of a set from a
  // waiting completion pass, which a retried snoop lookup can repeat without limit.
  reg snp_stable_q;
  reg snp_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_stable_q <= 1'b0;
      snp_held_q   <= 1'b1;
    end else begin
      snp_stable_q <= bk_snp_valid && !bk_snp_ready;
      snp_held_q   <= set_busy(set_of(bk_snp_addr), busy_valid, busy_set);
    end
  end

  // Check the line of an internal pass one cycle ahead
  // Its descriptor is held from the offer until T4, so only the first cycle of an offer waits.
  reg  aux_line_stable_q;
  reg  aux_line_snooped_q;
  wire aux_line_held = aux_line_valid && (!aux_line_stable_q || aux_line_snooped_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aux_line_stable_q  <= 1'b0;
      aux_line_snooped_q <= 1'b0;
    end else begin
      aux_line_stable_q  <= aux_valid[AUX_INTERNAL] && !aux_ready[AUX_INTERNAL];
      aux_line_snooped_q <= snoop_line_busy(aux_line, snp_busy_valid, snp_busy_line);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_held_q <= {M{1'b1}};
      slot_held_q <= {NUM_SLOTS{1'b1}};
      slot_recovering_q <= {NUM_SLOTS{1'b1}};
      slot_snooped_q <= {NUM_SLOTS{1'b1}};
      cpl_stable_q <= {M{1'b0}};
      slot_stable_q <= {NUM_SLOTS{1'b0}};
      fill_held_q <= {FILL_ENTRIES{1'b1}};
    end else begin
      fill_held_q <= fill_held_next;
      cpl_held_q <= cpl_held_next;
      slot_held_q <= slot_held_next;
      slot_recovering_q <= slot_recovering_next;
      slot_snooped_q <= slot_snooped_next;
      cpl_stable_q <= sh_valid;
      for (index = 0; index < NUM_SLOTS; index = index + 1) begin
        slot_stable_q[index] <= (rb_state[index*RB_ST_W+:RB_ST_W] != RB_FREE);
      end
    end
  end

  // Find the sets held against each candidate
  always @(*) begin
    for (index = 0; index < M; index = index + 1) begin
      cpl_held[index] = cpl_held_q[index] || !cpl_stable_q[index] ||
          (busy_valid[0] && set_of(sh_addr[index*LA_W+:LA_W]) == set_t1);
    end
    for (index = 0; index < NUM_SLOTS; index = index + 1) begin
      slot_held[index] = slot_held_q[index] || !slot_stable_q[index] ||
          (busy_valid[0] && set_of(rb_addr[index*LA_W+:LA_W]) == set_t1);
      slot_recovering[index] = slot_recovering_q[index];
      slot_responds[index] = op_responds(rb_opcode[index*REQ_OP_W+:REQ_OP_W]);
    end

    // A recovery waiting for a WBB entry holds the maintenance and scrub passes of its set, but
    // not internal passes or snoops, because a clean's finish pass or a snoop that a victim's COMP
    // waits for can be what frees the entry. Maintenance and scrub passes on a snooped way are
    // taken and retried or skipped at T4, so that they keep their selection bound.
    for (index = 0; index < AUX_N; index = index + 1) begin
      candidate_set = set_of(aux_addr[index*LA_W+:LA_W]);
      aux_elig[index] = aux_valid[index] && !set_busy(candidate_set, busy_valid, busy_set) &&
          (index == AUX_INTERNAL || !urgent_hold) && !(index == AUX_INTERNAL && aux_line_held) &&
          (index == AUX_INTERNAL || !rec_hold) &&
          (index == AUX_INTERNAL ||
           !recover_busy(candidate_set, 1'b0, {SLOT_W{1'b0}}, recover_hold, rb_addr));
    end

    // Count an internal pass that waits for a snoop on its line as not waiting, because holding
    // new requests back cannot end the snoop. Count maintenance and scrub passes held for room
    // in the directory recovery queue as not waiting either, because the recovery that makes
    // room can wait for an MSHR kept for a woken request, which an urgent pass would hold back.
    aux_live = aux_valid & {{(AUX_N - 1) {!rec_hold}}, 1'b1};
    aux_live[AUX_INTERNAL] = aux_valid[AUX_INTERNAL] &&
        !(aux_line_valid && aux_line_stable_q && aux_line_snooped_q);

    // A snoop waits for no other snoop, because the home node sends one snoop per line at a time
    snp_held = snp_held_q || !snp_stable_q || (busy_valid[0] && set_of(bk_snp_addr) == set_t1);
    snp_lookup_held = snoop_hold && (bk_snp_kind != SNP_KIND_COMPLETE);
    snp_fresh = bk_snp_valid && !snp_stable_q && !snp_lookup_held;
  end

  // Mark eligible candidates
  // While the directory recovery queue is short of room, only completions, snoops, wakes and
  // internal passes are taken. The queue drains through recovery passes, which wait for the
  // MSHR that a completion frees.
  always @(*) begin
    for (index = 0; index < M; index = index + 1) begin
      cpl_elig[index] = mshr_cpl_req[index] && sh_valid[index] && !cpl_held[index] &&
          (!sh_respond[index] || rsp_ok[sh_core[index*CORE_W+:CORE_W]]);
    end
    snp_elig = bk_snp_valid && !snp_held && !snp_lookup_held;
    for (index = 0; index < NUM_SLOTS; index = index + 1) begin
      recover_elig[index] = recover_hold[index] && !slot_held[index] && !rec_hold;
      new_elig[index] = (rb_state[index*RB_ST_W+:RB_ST_W] == RB_NEW) && !slot_held[index] &&
          !rec_hold &&
          !slot_recovering[index] && (!slot_responds[index] || rsp_ok[index/RB_SLOTS]);
    end
    wake_elig = mshr_wake_valid && (rb_state[mshr_wake_slot*RB_ST_W+:RB_ST_W] == RB_PARKED) &&
        !slot_held[mshr_wake_slot] && !slot_recovering[mshr_wake_slot] &&
        (!slot_responds[mshr_wake_slot] || rsp_ok[mshr_wake_slot[SLOT_W-1:RB_SLOT_BITS]]);
  end

  // Mark eligible fills, held like new requests but never by their line's snoop
  // A fill pushed in the last cycle waits one cycle for its registered set check.
  reg [FILL_ENTRIES-1:0] fill_elig;
  reg [NUM_CORES-1:0] fill_part_elig;
  reg fill_found;
  reg [PART_W-1:0] fill_part;
  reg [FILL_ENTRY_W-1:0] fill_entry;
  reg [CORE_W-1:0] fill_ptr_q;
  reg [LA_W-1:0] fill_pick_addr;
  integer fill_source;
  integer fill_index;
  integer fill_number;

  always @(*) begin
    for (fill_index = 0; fill_index < FILL_ENTRIES; fill_index = fill_index + 1) begin
      fill_elig[fill_index] = fill_valid[fill_index] && !fill_new[fill_index] &&
          !fill_held_q[fill_index] && !rec_hold &&
          !(busy_valid[0] && set_of(fill_addr[fill_index*LA_W+:LA_W]) == set_t1);
    end
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      fill_part_elig[core] = 1'b0;
      for (fill_source = 0; fill_source < FILL_SOURCES; fill_source = fill_source + 1) begin
        if (fill_elig[fill_source*NUM_CORES+core]) fill_part_elig[core] = 1'b1;
      end
    end
  end

  // Return the flagged slots that no older flagged slot of the same core precedes
  function automatic [NUM_SLOTS-1:0] oldest_flagged;
    input [NUM_SLOTS-1:0] flagged;
    input [NUM_SLOTS*RB_SLOTS-1:0] older;
    integer slot;
    integer peer;
    begin
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
        oldest_flagged[slot] = flagged[slot];
        for (peer = 0; peer < RB_SLOTS; peer = peer + 1) begin
          if (older[slot*RB_SLOTS+peer] && flagged[(slot/RB_SLOTS)*RB_SLOTS+peer])
            oldest_flagged[slot] = 1'b0;
        end
      end
    end
  endfunction

  // Pick the oldest eligible new request of each core
  always @(*) begin
    new_pick = oldest_flagged(new_elig, rb_older);
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      core_has[core]  = 1'b0;
      core_slot[core] = {SLOT_W{1'b0}};
      for (other = 0; other < RB_SLOTS; other = other + 1) begin
        if (new_pick[core*RB_SLOTS+other]) begin
          core_has[core]  = 1'b1;
          core_slot[core] = {core[CORE_W-1:0], other[RB_SLOT_BITS-1:0]};
        end
      end
    end
  end

  // Return the first requester at or after the pointer, else the first one
  localparam ROTATE_N = (M > NUM_CORES) ? ((M > AUX_N) ? M : AUX_N) :
      ((NUM_CORES > AUX_N) ? NUM_CORES : AUX_N);
  localparam ROTATE_W = lt_index_bits(ROTATE_N);

  function automatic [ROTATE_W-1:0] rotate_pick;
    input [ROTATE_N-1:0] request;
    input [ROTATE_W-1:0] pointer;
    integer candidate;
    reg found_ahead;
    begin
      found_ahead = 1'b0;
      rotate_pick = {ROTATE_W{1'b0}};
      for (candidate = ROTATE_N - 1; candidate >= 0; candidate = candidate - 1) begin
        if (request[candidate] && candidate >= {{(32 - ROTATE_W) {1'b0}}, pointer}) begin
          found_ahead = 1'b1;
          rotate_pick = candidate[ROTATE_W-1:0];
        end
      end
      for (candidate = ROTATE_N - 1; candidate >= 0; candidate = candidate - 1) begin
        if (request[candidate] && !found_ahead) rotate_pick = candidate[ROTATE_W-1:0];
      end
    end
  endfunction

  // Only the index bits of each requester group are read from the picks.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ROTATE_W-1:0] turn_pick;
  reg [ROTATE_W-1:0] rotate_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // Find the oldest new request of each core and the core whose turn it is
  // The turn stays on the first core at or after the pointer with a request in RB_NEW until that
  // core's oldest one is taken, and other requests go only while that one is held. A turn thus
  // lasts one hold and the passes above new requests, and a core gets the turn after at most
  // NUM_CORES - 1 turns of the cores ahead of it.
  reg [NUM_SLOTS-1:0] new_waiting;
  reg [NUM_SLOTS-1:0] new_oldest;
  reg [NUM_CORES-1:0] core_waiting;
  reg [NUM_CORES-1:0] core_oldest_elig;
  reg [NUM_CORES-1:0] core_snoop_wait;
  reg [NUM_CORES-1:0] core_rsp_wait;
  reg turn_rsp_wait;
  reg turn_snoop_wait;
  reg [CORE_W-1:0] turn_core;
  reg turn_oldest;

  always @(*) begin
    for (index = 0; index < NUM_SLOTS; index = index + 1) begin
      new_waiting[index] = (rb_state[index*RB_ST_W+:RB_ST_W] == RB_NEW);
    end
    new_oldest = oldest_flagged(new_waiting, rb_older);
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      core_waiting[core] = |new_waiting[core*RB_SLOTS+:RB_SLOTS];
      core_oldest_elig[core] = |(new_oldest[core*RB_SLOTS+:RB_SLOTS] &
                                 new_elig[core*RB_SLOTS+:RB_SLOTS]);
      core_snoop_wait[core] = |(new_oldest[core*RB_SLOTS+:RB_SLOTS] &
                                (slot_snooped_q[core*RB_SLOTS+:RB_SLOTS] |
                                 slot_recovering_q[core*RB_SLOTS+:RB_SLOTS]));
      core_rsp_wait[core] = !rsp_ok[core] &&
          |(new_oldest[core*RB_SLOTS+:RB_SLOTS] & slot_responds[core*RB_SLOTS+:RB_SLOTS]);
    end

    turn_pick = rotate_pick({{(ROTATE_N - NUM_CORES) {1'b0}}, core_waiting},
                            {{(ROTATE_W - CORE_W) {1'b0}}, core_ptr_q});
    turn_core = turn_pick[CORE_W-1:0];
    turn_oldest = core_oldest_elig[turn_core];
    turn_snoop_wait = core_snoop_wait[turn_core];
    turn_rsp_wait = core_rsp_wait[turn_core];
  end

  // Hold the passes that can keep an urgent request out
  // The turn request or the offered wake is urgent once it has waited T0_REQ_URGENT cycles. While
  // it is eligible or waits only for its set, snoop lookups, other new requests and non-urgent
  // maintenance and scrub passes are held, and in the first cycle in which it is eligible it goes
  // ahead of every pass but an urgent maintenance pass (an urgent wake goes ahead of the turn
  // request). Completions, snoop completions, recoveries, wakes and internal passes still go while
  // it waits. The hold is suspended while it waits for anything else (response slots, a snoop probe
  // phase of its line, a recovery of its set), while the directory recovery queue is short of room
  // and while a maintenance pass is urgent. Those waits can need a snoop completion that a held
  // lookup keeps out of the tracker's single offer, and an L1 can stall its responses far longer
  // than a snoop may wait.
  always @(*) begin
    wake_parked = mshr_wake_valid && (rb_state[mshr_wake_slot*RB_ST_W+:RB_ST_W] == RB_PARKED);
    wake_snoop_wait = slot_snooped_q[mshr_wake_slot] || slot_recovering_q[mshr_wake_slot];
    wake_rsp_wait = slot_responds[mshr_wake_slot] && !rsp_ok[mshr_wake_slot[SLOT_W-1:RB_SLOT_BITS]];
    req_urgent = (req_wait_q == REQ_URGENT);
    req_hold = req_urgent && !rec_hold && !aux_urgent && !turn_rsp_wait && !turn_snoop_wait;
    wake_urgent = (wake_wait_q == REQ_URGENT);
    wake_hold = wake_urgent && !rec_hold && !aux_urgent && !wake_rsp_wait && !wake_snoop_wait;
    urgent_hold = req_hold || wake_hold;
    snoop_hold = urgent_hold;
    wake_first = wake_hold && wake_elig;
    turn_first = req_hold && !wake_hold && turn_oldest;
  end

  // Count the cycles that the turn request waits
  // Cycles with the recovery queue short of room are not counted, as for maintenance passes, and
  // neither are cycles in which the offered wake is urgent. The wake counter likewise stops while
  // the turn request is urgent, so that at most two urgent waits follow each other before a pause
  // of T0_REQ_URGENT cycles in which snoop lookups can go.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_wait_q <= {REQ_WAIT_W{1'b0}};
    end else if (core_waiting == {NUM_CORES{1'b0}} || turn_taken) begin
      req_wait_q <= {REQ_WAIT_W{1'b0}};
    end else if (!rec_hold && !req_urgent && !wake_urgent) begin
      req_wait_q <= req_wait_q + 1'b1;
    end
  end

  // Count the cycles that the offered wake waits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_wait_q <= {REQ_WAIT_W{1'b0}};
    end else if (!wake_parked || tp_wake_take) begin
      wake_wait_q <= {REQ_WAIT_W{1'b0}};
    end else if (!rec_hold && !wake_urgent && !req_urgent) begin
      wake_wait_q <= wake_wait_q + 1'b1;
    end
  end

  // Rotate over completions, recoveries and cores
  always @(*) begin
    rotate_index =
        rotate_pick({{(ROTATE_N - M) {1'b0}}, cpl_elig}, {{(ROTATE_W - MSHR_W) {1'b0}}, cpl_ptr_q});
    cpl_idx = rotate_index[MSHR_W-1:0];
    cpl_found = (cpl_elig != {M{1'b0}});

    recover_found = 1'b0;
    recover_idx = {SLOT_W{1'b0}};
    for (step = NUM_SLOTS - 1; step >= 0; step = step - 1) begin
      if (recover_elig[step]) begin
        recover_found = 1'b1;
        recover_idx   = step[SLOT_W-1:0];
      end
    end

    rotate_index =
        rotate_pick({{(ROTATE_N - AUX_N) {1'b0}}, aux_elig}, {{(ROTATE_W - 2) {1'b0}}, aux_ptr_q});
    aux_pick_idx = rotate_index[1:0];
    aux_found = (aux_elig != {AUX_N{1'b0}});
    aux_pick = aux_found ? ({{(AUX_N - 1) {1'b0}}, 1'b1} << aux_pick_idx) : {AUX_N{1'b0}};
    aux_urgent = (aux_wait_q >= AUX_URGENT);

    rotate_index = rotate_pick({{(ROTATE_N - NUM_CORES) {1'b0}}, core_has},
                               {{(ROTATE_W - CORE_W) {1'b0}}, core_ptr_q});
    new_core = rotate_index[CORE_W-1:0];
    new_found = (core_has != {NUM_CORES{1'b0}});

    // Take the partition in turn, and within it the lowest source
    rotate_index = rotate_pick({{(ROTATE_N - NUM_CORES) {1'b0}}, fill_part_elig},
                               {{(ROTATE_W - CORE_W) {1'b0}}, fill_ptr_q});
    fill_part = {PART_W{1'b0}};
    fill_part[CORE_W-1:0] = rotate_index[CORE_W-1:0];
    fill_found = (fill_part_elig != {NUM_CORES{1'b0}});
    fill_entry = {FILL_ENTRY_W{1'b0}};
    fill_pick_addr = {LA_W{1'b0}};
    fill_number = 0;
    for (fill_source = FILL_SOURCES - 1; fill_source >= 0; fill_source = fill_source - 1) begin
      for (fill_index = 0; fill_index < NUM_CORES; fill_index = fill_index + 1) begin
        if (fill_elig[fill_source*NUM_CORES+fill_index] &&
            rotate_index[CORE_W-1:0] == fill_index[CORE_W-1:0]) begin
          fill_number = fill_source * NUM_CORES + fill_index;
          fill_entry = fill_number[FILL_ENTRY_W-1:0];
          fill_pick_addr = fill_addr[fill_number*LA_W+:LA_W];
        end
      end
    end
  end

  // Read the fields of the picked completion
  reg [LA_W-1:0] cpl_addr;
  reg cpl_respond;
  reg [CORE_W-1:0] cpl_core;

  always @(*) begin
    cpl_addr = {LA_W{1'b0}};
    cpl_respond = 1'b0;
    cpl_core = {CORE_W{1'b0}};
    for (index = 0; index < M; index = index + 1) begin
      if (cpl_idx == index[MSHR_W-1:0]) begin
        cpl_addr = sh_addr[index*LA_W+:LA_W];
        cpl_respond = sh_respond[index];
        cpl_core = sh_core[index*CORE_W+:CORE_W];
      end
    end
  end

  // Select by priority
  always @(*) begin
    sel_valid_t0 = 1'b0;
    sel_kind_t0 = OPK_IDLE;
    sel_slot_t0 = {SLOT_W{1'b0}};
    sel_mshr_t0 = {MSHR_W{1'b0}};
    sel_addr_t0 = {LA_W{1'b0}};
    sel_rsp_t0 = 1'b0;
    sel_core_t0 = {CORE_W{1'b0}};
    sel_aux_t0 = {AUX_N{1'b0}};
    sel_fill_entry_t0 = fill_entry;
    sel_fill_part_t0 = fill_part;
    if (tp_init_done && dat_room && !pass_hold) begin
      if (aux_urgent && aux_found) begin
        sel_valid_t0 = 1'b1;
        sel_kind_t0  = OPK_MAINT;
        sel_aux_t0   = aux_pick;
        sel_addr_t0  = aux_address(aux_pick, aux_addr);
      end else if (wake_first) begin
        sel_valid_t0 = 1'b1;
        sel_kind_t0  = OPK_REQ;
        sel_slot_t0  = mshr_wake_slot;
        sel_addr_t0  = rb_addr[mshr_wake_slot*LA_W+:LA_W];
        sel_rsp_t0   = op_responds(rb_opcode[mshr_wake_slot*REQ_OP_W+:REQ_OP_W]);
        sel_core_t0  = mshr_wake_slot[SLOT_W-1:RB_SLOT_BITS];
      end else if (turn_first) begin
        sel_valid_t0 = 1'b1;
        sel_kind_t0  = OPK_REQ;
        sel_slot_t0  = core_slot[new_core];
        sel_addr_t0  = rb_addr[core_slot[new_core]*LA_W+:LA_W];
        sel_rsp_t0   = op_responds(rb_opcode[core_slot[new_core]*REQ_OP_W+:REQ_OP_W]);
        sel_core_t0  = new_core;
      end else if (cpl_found) begin
        sel_valid_t0 = 1'b1;
        sel_kind_t0  = OPK_MSHR_CPL;
        sel_mshr_t0  = cpl_idx;
        sel_addr_t0  = cpl_addr;
        sel_rsp_t0   = cpl_respond;
        sel_core_t0  = cpl_core;
      end else if (snp_elig) begin
        sel_valid_t0 = 1'b1;
        sel_kind_t0  = (bk_snp_kind == SNP_KIND_COMPLETE) ? OPK_SNP_CPL : OPK_SNP_LOOKUP;
        sel_addr_t0  = bk_snp_addr;
      end else if (snp_fresh) begin
        // Hold the passes below snoops in the first cycle of a snoop offer, whose registered set
        // check is not valid yet, so that no pass of a lower rank takes the set ahead of it.
      end else if (recover_found) begin
        sel_valid_t0 = 1'b1;
        sel_kind_t0  = OPK_RECOVER;
        sel_slot_t0  = recover_idx;
        sel_addr_t0  = rb_addr[recover_idx*LA_W+:LA_W];
        sel_core_t0  = recover_idx[SLOT_W-1:RB_SLOT_BITS];
      end else if (aux_urgent) begin
        // A waiting maintenance or scrub pass on a held set keeps new requests out until the set
        // drains, so that a stream of requests to that set cannot starve it.
      end else if (wake_elig) begin
        sel_valid_t0 = 1'b1;
        sel_kind_t0  = OPK_REQ;
        sel_slot_t0  = mshr_wake_slot;
        sel_addr_t0  = rb_addr[mshr_wake_slot*LA_W+:LA_W];
        sel_rsp_t0   = op_responds(rb_opcode[mshr_wake_slot*REQ_OP_W+:REQ_OP_W]);
        sel_core_t0  = mshr_wake_slot[SLOT_W-1:RB_SLOT_BITS];
      end else if (new_found && !urgent_hold) begin
        sel_valid_t0 = 1'b1;
        sel_kind_t0  = OPK_REQ;
        sel_slot_t0  = core_slot[new_core];
        sel_addr_t0  = rb_addr[core_slot[new_core]*LA_W+:LA_W];
        sel_rsp_t0   = op_responds(rb_opcode[core_slot[new_core]*REQ_OP_W+:REQ_OP_W]);
        sel_core_t0  = new_core;
      end else if (aux_found) begin
        sel_valid_t0 = 1'b1;
        sel_kind_t0  = OPK_MAINT;
        sel_aux_t0   = aux_pick;
        sel_addr_t0  = aux_address(aux_pick, aux_addr);
      end else if (fill_found && !urgent_hold) begin
        sel_valid_t0 = 1'b1;
        sel_kind_t0  = OPK_FILL;
        sel_addr_t0  = fill_pick_addr;
      end
    end
  end

  // Take the address of the picked pass
  function automatic [LA_W-1:0] aux_address;
    input [AUX_N-1:0] pick;
    input [AUX_N*LA_W-1:0] addrs;
    integer source;
    begin
      aux_address = {LA_W{1'b0}};
      for (source = 0; source < AUX_N; source = source + 1) begin
        if (pick[source]) aux_address = addrs[source*LA_W+:LA_W];
      end
    end
  endfunction

  assign bk_snp_ready = tp_init_done && dat_room && !pass_hold && !(aux_urgent && aux_found) &&
      !wake_first && !turn_first && !cpl_found && snp_elig;
  assign tp_wake_take = tp_init_done && dat_room && !pass_hold && (wake_first ||
      (!aux_urgent && !turn_first && !cpl_found && !snp_elig && !snp_fresh && !recover_found &&
       wake_elig));
  assign aux_ready = sel_aux_t0;
  assign rb_sel_valid_t0 = sel_valid_t0 && (sel_kind_t0 == OPK_REQ);

  // Advance the rotation pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_ptr_q  <= {MSHR_W{1'b0}};
      core_ptr_q <= {CORE_W{1'b0}};
    end else begin
      if (sel_valid_t0 && sel_kind_t0 == OPK_MSHR_CPL) begin
        cpl_ptr_q <= ({{(32 - MSHR_W) {1'b0}}, cpl_idx} == M - 1) ? {MSHR_W{1'b0}} : cpl_idx + 1'b1;
      end
      // Move past the core whose turn it is only with its oldest new request
      if (sel_valid_t0 && sel_kind_t0 == OPK_REQ && !tp_wake_take) begin
        if (!turn_oldest) core_ptr_q <= turn_core;
        else if ({{(32 - CORE_W) {1'b0}}, turn_core} == NUM_CORES - 1) core_ptr_q <= {CORE_W{1'b0}};
        else core_ptr_q <= turn_core + 1'b1;
      end
    end
  end

  // Move past the partition of a taken fill
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_ptr_q <= {CORE_W{1'b0}};
    end else if (sel_valid_t0 && sel_kind_t0 == OPK_FILL) begin
      if ({{(32 - PART_W) {1'b0}}, fill_part} == NUM_CORES - 1) fill_ptr_q <= {CORE_W{1'b0}};
      else fill_ptr_q <= fill_part[CORE_W-1:0] + 1'b1;
    end
  end

  // Rotate over the maintenance sources and count how long one waits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aux_ptr_q  <= 2'd0;
      aux_wait_q <= {AUX_WAIT_W{1'b0}};
    end else begin
      if (aux_taken) begin
        aux_ptr_q  <= ({30'd0, aux_pick_idx} == AUX_N - 1) ? 2'd0 : aux_pick_idx + 2'd1;
        aux_wait_q <= {AUX_WAIT_W{1'b0}};
      end else if (aux_live == {AUX_N{1'b0}}) begin
        aux_wait_q <= {AUX_WAIT_W{1'b0}};
      end else if (!aux_urgent) begin
        aux_wait_q <= aux_wait_q + 1'b1;
      end
    end
  end

  always @(*) begin
    aux_taken  = (sel_aux_t0 != {AUX_N{1'b0}});
    turn_taken = sel_valid_t0 && (sel_kind_t0 == OPK_REQ) && !tp_wake_take && turn_oldest;
  end

  // Count response slots per core
  // Only a selected pass sets sel_rsp_t0, so the count leaves out sel_valid_t0, which the fill
  // rank at the end of the priority chain makes the latest output of the arbiter.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (core = 0; core < NUM_CORES; core = core + 1) begin
        rsp_count_q[core*RSP_CNT_W+:RSP_CNT_W] <= RSP_LINES[RSP_CNT_W-1:0];
      end
    end else begin
      for (core = 0; core < NUM_CORES; core = core + 1) begin
        rsp_count_q[core*RSP_CNT_W+:RSP_CNT_W] <= rsp_count_q[core*RSP_CNT_W+:RSP_CNT_W] +
            {{(RSP_CNT_W - 1) {1'b0}}, bk_slot_return[core]} +
            {{(RSP_CNT_W - 1) {1'b0}}, rsp_release_valid_t4 && rsp_release_core_t4 == core[CORE_W-1:0]} +
            {{(RSP_CNT_W - 1) {1'b0}}, recover_release_valid && recover_release_core == core[CORE_W-1:0]} -
            {{(RSP_CNT_W - 1) {1'b0}}, sel_rsp_t0 && sel_core_t0 == core[CORE_W-1:0]};
      end
    end
  end

endmodule
