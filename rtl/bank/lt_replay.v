// Replay queue

module lt_replay (
    clk,
    rst_n,
    tp_cam_addr_t1,
    mshr_rq_cam_hit_t1,
    tp_park_t4,
    tp_park_slot_t4,
    tp_park_addr_t4,
    tp_park_wake_t4,
    tp_park_mshr_t4,
    tp_park_wbb_t4,
    tp_replay_t4,
    tp_replay_slot_t4,
    tp_snp_done_t4,
    tp_rb_busy,
    tp_mshr_alloc_t4,
    mshr_valid,
    mshr_addr,
    mshr_release,
    mshr_release_idx,
    ev_release_pulse,
    mshr_free_any,
    mshr_fill_room,
    rec_wait,
    rec_alloc_t4,
    rec_rsv,
    mshr_wake_valid,
    mshr_wake_slot,
    tp_wake_take
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the queue uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam M = MSHRS_PER_BANK;
  localparam S = NUM_SLOTS;
  localparam COUNT_W = $clog2(M + 1);
  localparam HISTORY = 3;

  input wire clk;
  input wire rst_n;

  input wire [LA_W-1:0] tp_cam_addr_t1;
  output reg mshr_rq_cam_hit_t1;

  input wire tp_park_t4;
  input wire [SLOT_W-1:0] tp_park_slot_t4;
  input wire [LA_W-1:0] tp_park_addr_t4;
  input wire [WAKE_W-1:0] tp_park_wake_t4;
  input wire [MSHR_W-1:0] tp_park_mshr_t4;
  input wire [WBB_IDX_W-1:0] tp_park_wbb_t4;
  input wire tp_replay_t4;
  input wire [SLOT_W-1:0] tp_replay_slot_t4;
  input wire tp_snp_done_t4;
  input wire [S-1:0] tp_rb_busy;
  input wire tp_mshr_alloc_t4;

  input wire [M-1:0] mshr_valid;
  input wire [M*LA_W-1:0] mshr_addr;
  input wire mshr_release;
  input wire [MSHR_W-1:0] mshr_release_idx;
  input wire [WBB_ENTRIES-1:0] ev_release_pulse;

  output wire mshr_free_any;
  output reg mshr_fill_room;
  input wire rec_wait;
  input wire rec_alloc_t4;
  output reg rec_rsv;
  output reg mshr_wake_valid;
  output reg [SLOT_W-1:0] mshr_wake_slot;
  input wire tp_wake_take;

  // Slot state
  reg [S-1:0] active_q;
  reg [S-1:0] inflight_q;
  reg [S-1:0] met_q;
  reg [S-1:0] rsv_q;
  reg [S-1:0] ghost_q;
  reg [WAKE_W-1:0] wake_q[0:S-1];
  reg [MSHR_W-1:0] wait_mshr_q[0:S-1];
  reg [WBB_IDX_W-1:0] wait_wbb_q[0:S-1];
  reg [LA_W-1:0] addr_q[0:S-1];

  // Order: older_q[j][i] is set when slot j parked before slot i. line_before_q[i][j] is set when
  // slot j is an older request of the same line as slot i.
  reg [S-1:0] older_q[0:S-1];
  reg [S-1:0] line_before_q[0:S-1];

  reg [COUNT_W-1:0] reserved_q;
  reg [WBB_ENTRIES-1:0] release_history_q[0:HISTORY-1];

  reg [COUNT_W-1:0] free_count;
  reg [S-1:0] head;
  reg [S-1:0] eligible;
  reg [S-1:0] eligible_rest;
  reg [S-1:0] offer_pick;
  reg [S-1:0] rest_pick;
  reg [S-1:0] waiter;
  reg [S-1:0] waiter_pick;
  reg [S-1:0] park_match;
  reg [S-1:0] release_wake;
  reg [SLOT_W-1:0] offer_idx;
  reg [SLOT_W-1:0] rest_idx;
  reg [SLOT_W-1:0] waiter_idx;
  reg [WBB_ENTRIES-1:0] release_window;
  reg [SET_W-1:0] release_set;
  reg park_met;
  reg park_mshr_gone;

  // A replay that left the queue keeps its place in line while its request is still in the
  // request buffer (a hit waiting for its data check, or a recovery after a double-bit error),
  // so that it parks again ahead of younger requests of its line.
  wire [S-1:0] placed = active_q | ghost_q;
  wire park_keeps_place = active_q[tp_park_slot_t4] ||
      (ghost_q[tp_park_slot_t4] && addr_q[tp_park_slot_t4] == tp_park_addr_t4);
  wire park_new = tp_park_t4 && !park_keeps_place;
  wire replay_rsv = tp_replay_t4 && rsv_q[tp_replay_slot_t4];
  wire replay_leaves = tp_replay_t4 && !(tp_park_t4 && tp_park_slot_t4 == tp_replay_slot_t4);
  wire take = tp_wake_take && mshr_wake_valid;
  wire alloc_unreserved = tp_mshr_alloc_t4 && !replay_rsv && !rec_alloc_t4;
  wire unreserved_free = ({1'b0, free_count} > {1'b0, reserved_q} +
                          {{COUNT_W{1'b0}}, alloc_unreserved});
  wire waiter_found = (waiter_pick != {S{1'b0}});

  // A waiting directory recovery takes the next free MSHR ahead of parked requests, so that
  // requests cannot starve it. It keeps the MSHR until a recovery pass allocates it or the
  // recovery queue runs empty.
  wire rec_grab = rec_wait && !rec_rsv && unreserved_free;
  wire rec_drop = rec_rsv && (rec_alloc_t4 || !rec_wait);
  wire reserve = waiter_found && !rec_grab && unreserved_free;

  // A replay that holds a reservation may take any free MSHR, others only unreserved ones
  assign mshr_free_any = replay_rsv ? (free_count != {COUNT_W{1'b0}}) : (free_count > reserved_q);

  // Count free MSHRs
  integer mshr_index;
  always @(*) begin
    free_count  = {COUNT_W{1'b0}};
    release_set = {SET_W{1'b0}};
    for (mshr_index = 0; mshr_index < M; mshr_index = mshr_index + 1) begin
      free_count = free_count + {{(COUNT_W - 1) {1'b0}}, !mshr_valid[mshr_index]};
      if (mshr_release_idx == mshr_index[MSHR_W-1:0]) begin
        release_set = mshr_addr[mshr_index*LA_W+BANK_BITS+:SET_W];
      end
    end
  end

  // Look up the line at T1
  integer cam_slot;
  always @(*) begin
    mshr_rq_cam_hit_t1 = 1'b0;
    for (cam_slot = 0; cam_slot < S; cam_slot = cam_slot + 1) begin
      if (active_q[cam_slot] && addr_q[cam_slot] == tp_cam_addr_t1) mshr_rq_cam_hit_t1 = 1'b1;
    end
  end

  // Check the wake condition against live state at parking
  integer history;
  integer named;
  always @(*) begin
    park_mshr_gone = 1'b1;
    for (named = 0; named < M; named = named + 1) begin
      if (tp_park_mshr_t4 == named[MSHR_W-1:0]) begin
        park_mshr_gone = !mshr_valid[named] || (mshr_addr[named*LA_W+:LA_W] != tp_park_addr_t4);
      end
    end
    release_window = ev_release_pulse;
    for (history = 0; history < HISTORY; history = history + 1) begin
      release_window = release_window | release_history_q[history];
    end
    case (tp_park_wake_t4)
      WAKE_NOW, WAKE_LINE: park_met = 1'b1;
      WAKE_MSHR: park_met = park_mshr_gone;
      WAKE_WBB: park_met = release_window[tp_park_wbb_t4];
      WAKE_WAY: park_met = (release_window != {WBB_ENTRIES{1'b0}});
      default: park_met = 1'b0;
    endcase
  end

  // Find line heads, woken slots and waiters for a free MSHR
  integer slot;
  integer other;
  always @(*) begin
    for (slot = 0; slot < S; slot = slot + 1) begin
      head[slot] = ((line_before_q[slot] & placed) == {S{1'b0}});
      eligible[slot] = active_q[slot] && !inflight_q[slot] && met_q[slot] && head[slot];
      eligible_rest[slot] = eligible[slot] &&
          !(mshr_wake_valid && mshr_wake_slot == slot[SLOT_W-1:0]);
      waiter[slot] = active_q[slot] && !inflight_q[slot] && !met_q[slot] && head[slot] &&
          (wake_q[slot] == WAKE_ANY_MSHR);
      park_match[slot] = placed[slot] && (addr_q[slot] == tp_park_addr_t4) &&
          (slot[SLOT_W-1:0] != tp_park_slot_t4);
      release_wake[slot] = 1'b0;
      case (wake_q[slot])
        WAKE_MSHR: release_wake[slot] = mshr_release && (wait_mshr_q[slot] == mshr_release_idx);
        WAKE_WBB: release_wake[slot] = ev_release_pulse[wait_wbb_q[slot]];
        WAKE_WAY:
        release_wake[slot] = (mshr_release && addr_q[slot][BANK_BITS+:SET_W] == release_set) ||
            (tp_snp_done_t4 && addr_q[slot][BANK_BITS+:SET_W] == tp_park_addr_t4[BANK_BITS+:SET_W]) ||
            (ev_release_pulse != {WBB_ENTRIES{1'b0}});
        default: release_wake[slot] = 1'b0;
      endcase
    end
  end

  // Pick the oldest woken slot, the oldest besides the one on offer, and the oldest waiter. The
  // take from T0 arrives late in the cycle, so it only chooses between the first two.
  always @(*) begin
    offer_idx  = {SLOT_W{1'b0}};
    rest_idx   = {SLOT_W{1'b0}};
    waiter_idx = {SLOT_W{1'b0}};
    for (slot = 0; slot < S; slot = slot + 1) begin
      offer_pick[slot]  = eligible[slot];
      rest_pick[slot]   = eligible_rest[slot];
      waiter_pick[slot] = waiter[slot];
      for (other = 0; other < S; other = other + 1) begin
        if (older_q[other][slot] && eligible[other]) offer_pick[slot] = 1'b0;
        if (older_q[other][slot] && eligible_rest[other]) rest_pick[slot] = 1'b0;
        if (older_q[other][slot] && waiter[other]) waiter_pick[slot] = 1'b0;
      end
      if (offer_pick[slot]) offer_idx = slot[SLOT_W-1:0];
      if (rest_pick[slot]) rest_idx = slot[SLOT_W-1:0];
      if (waiter_pick[slot]) waiter_idx = slot[SLOT_W-1:0];
    end
  end

  // Offer one woken slot per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_wake_valid <= 1'b0;
      mshr_wake_slot  <= {SLOT_W{1'b0}};
    end else begin
      if (take) begin
        mshr_wake_valid <= (rest_pick != {S{1'b0}});
        mshr_wake_slot  <= rest_idx;
      end else begin
        mshr_wake_valid <= (offer_pick != {S{1'b0}});
        mshr_wake_slot  <= offer_idx;
      end
    end
  end

  // Keep recent WBB releases for the parking check
  integer shift;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (shift = 0; shift < HISTORY; shift = shift + 1) begin
        release_history_q[shift] <= {WBB_ENTRIES{1'b0}};
      end
    end else begin
      release_history_q[0] <= ev_release_pulse;
      for (shift = 1; shift < HISTORY; shift = shift + 1) begin
        release_history_q[shift] <= release_history_q[shift-1];
      end
    end
  end

  // Count reserved MSHRs
  wire [COUNT_W-1:0] reserved_next = reserved_q + {{(COUNT_W - 1) {1'b0}}, reserve} +
      {{(COUNT_W - 1) {1'b0}}, rec_grab} - {{(COUNT_W - 1) {1'b0}}, replay_rsv} -
      {{(COUNT_W - 1) {1'b0}}, rec_drop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= {COUNT_W{1'b0}};
    end else begin
      reserved_q <= reserved_next;
    end
  end

  // Register the room for a fill, more than FILL_RESERVE unreserved MSHRs, for the next T4
  // An MSHR is taken and freed only at T4, so the next free count is exact.
  wire [COUNT_W:0] free_after = {1'b0, free_count} - {{COUNT_W{1'b0}}, tp_mshr_alloc_t4} +
      {{COUNT_W{1'b0}}, mshr_release};
  wire [COUNT_W:0] room_floor = {1'b0, reserved_next} + FILL_RESERVE[COUNT_W:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mshr_fill_room <= 1'b0;
    else mshr_fill_room <= (free_after > room_floor);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rec_rsv <= 1'b0;
    else if (rec_grab) rec_rsv <= 1'b1;
    else if (rec_drop) rec_rsv <= 1'b0;
  end

  // Update slot state
  integer update;
  integer column;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= {S{1'b0}};
      inflight_q <= {S{1'b0}};
      met_q <= {S{1'b0}};
      rsv_q <= {S{1'b0}};
      ghost_q <= {S{1'b0}};
      for (update = 0; update < S; update = update + 1) begin
        wake_q[update] <= WAKE_NOW;
        wait_mshr_q[update] <= {MSHR_W{1'b0}};
        wait_wbb_q[update] <= {WBB_IDX_W{1'b0}};
        older_q[update] <= {S{1'b0}};
        line_before_q[update] <= {S{1'b0}};
      end
    end else begin
      for (update = 0; update < S; update = update + 1) begin
        if (tp_park_t4 && tp_park_slot_t4 == update[SLOT_W-1:0]) begin
          active_q[update] <= 1'b1;
          inflight_q[update] <= 1'b0;
          met_q[update] <= park_met;
          rsv_q[update] <= 1'b0;
          ghost_q[update] <= 1'b0;
          wake_q[update] <= tp_park_wake_t4;
          wait_mshr_q[update] <= tp_park_mshr_t4;
          wait_wbb_q[update] <= tp_park_wbb_t4;
        end else if (replay_leaves && tp_replay_slot_t4 == update[SLOT_W-1:0]) begin
          active_q[update] <= 1'b0;
          inflight_q[update] <= 1'b0;
          met_q[update] <= 1'b0;
          rsv_q[update] <= 1'b0;
          ghost_q[update] <= 1'b1;
        end else begin
          if (!tp_rb_busy[update]) ghost_q[update] <= 1'b0;
          if (take && mshr_wake_slot == update[SLOT_W-1:0]) begin
            inflight_q[update] <= 1'b1;
            met_q[update] <= 1'b0;
          end else if (active_q[update] && !inflight_q[update] && release_wake[update]) begin
            met_q[update] <= 1'b1;
          end
          if (reserve && waiter_idx == update[SLOT_W-1:0]) begin
            met_q[update] <= 1'b1;
            rsv_q[update] <= 1'b1;
          end
        end
      end

      // Place a new request behind every slot in the queue. A replay that parks again keeps
      // its place.
      if (park_new) begin
        older_q[tp_park_slot_t4] <= {S{1'b0}};
        line_before_q[tp_park_slot_t4] <= park_match;
        for (column = 0; column < S; column = column + 1) begin
          if (column[SLOT_W-1:0] != tp_park_slot_t4) begin
            older_q[column][tp_park_slot_t4] <= placed[column];
            line_before_q[column][tp_park_slot_t4] <= 1'b0;
          end
        end
      end
    end
  end

  // Record the line of a parked request
  always @(posedge clk) begin
    if (tp_park_t4) addr_q[tp_park_slot_t4] <= tp_park_addr_t4;
  end

endmodule
