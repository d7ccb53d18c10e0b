// Core request and recovery pass decision

module lt_tp_req (
    req_valid_t4,
    recover_valid_t4,
    addr_t4,
    core_t4,
    rsp_t4,
    replay_t4,
    opcode_t4,
    hit_t4,
    hit_way_t4,
    hit_tag_t4,
    hit_pres_t4,
    hit_excl_t4,
    hit_unknown_t4,
    victim_way_t4,
    victim_ok_t4,
    victim_tag_t4,
    victim_pres_t4,
    parked_t4,
    mshr_hit_t4,
    mshr_idx_t4,
    mshr_merge_ok_t4,
    wbb_hit_t4,
    wbb_idx_t4,
    wbb_release_t4,
    mshr_free_any,
    mshr_free_idx,
    ev_free_any,
    ev_free_idx,
    req_wr,
    req_wr_way,
    req_wr_tag,
    req_wr_pres,
    req_wr_excl,
    req_rb_upd,
    req_rb_state,
    req_rsp_release,
    req_alloc,
    req_alloc_kind,
    req_alloc_way,
    req_alloc_fetch,
    req_alloc_fop,
    req_alloc_victim,
    req_alloc_probe_cores,
    req_alloc_probe_type,
    req_alloc_pre_state,
    req_alloc_grant,
    req_alloc_writeback,
    req_merge,
    req_park,
    req_park_wake,
    req_park_idx,
    req_dop,
    req_dop_kind,
    req_dop_way,
    req_dop_grant,
    req_dop_respond,
    req_dop_upgrade,
    req_dop_ack,
    req_dop_dirty,
    req_dop_idx,
    req_dop_full,
    req_wbb_alloc,
    req_wbb_addr,
    req_wbb_dirty,
    req_wbb_drop,
    req_wbb_kind,
    req_wbb_probe_cores,
    req_probe,
    req_probe_issuer,
    req_probe_cores,
    req_probe_type,
    req_plru_touch,
    req_plru_way
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;
  parameter BANK_ID = 0;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the request rows use.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  `include "lt_hash.vh"
  `include "lt_entry.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = FTXN_INDEX_W;
  localparam [PRB_ISSUER_W-1:0] MSHR_BASE = ISSUER_MSHR_BASE;
  localparam [PRB_ISSUER_W-1:0] WBB_BASE = ISSUER_WBB_BASE;

  input wire req_valid_t4;
  input wire recover_valid_t4;
  input wire [LA_W-1:0] addr_t4;
  input wire [CORE_W-1:0] core_t4;
  input wire rsp_t4;
  input wire replay_t4;
  input wire [REQ_OP_W-1:0] opcode_t4;
  input wire hit_t4;
  input wire [WAY_W-1:0] hit_way_t4;
  input wire [TAG_ENTRY_W-1:0] hit_tag_t4;
  input wire [NUM_CORES-1:0] hit_pres_t4;
  input wire hit_excl_t4;
  input wire hit_unknown_t4;
  input wire [WAY_W-1:0] victim_way_t4;
  input wire victim_ok_t4;
  input wire [TAG_ENTRY_W-1:0] victim_tag_t4;
  input wire [NUM_CORES-1:0] victim_pres_t4;
  input wire parked_t4;
  input wire mshr_hit_t4;
  input wire [MSHR_W-1:0] mshr_idx_t4;
  input wire mshr_merge_ok_t4;
  input wire wbb_hit_t4;
  input wire [WBB_IDX_W-1:0] wbb_idx_t4;
  input wire wbb_release_t4;
  input wire mshr_free_any;
  input wire [MSHR_W-1:0] mshr_free_idx;
  input wire ev_free_any;
  input wire [WBB_IDX_W-1:0] ev_free_idx;

  output reg req_wr;
  output reg [WAY_W-1:0] req_wr_way;
  output reg [TAG_ENTRY_W-1:0] req_wr_tag;
  output reg [NUM_CORES-1:0] req_wr_pres;
  output reg req_wr_excl;
  output reg req_rb_upd;
  output reg [RB_ST_W-1:0] req_rb_state;
  output reg req_rsp_release;
  output reg req_alloc;
  output reg [MSHR_KIND_W-1:0] req_alloc_kind;
  output reg [WAY_W-1:0] req_alloc_way;
  output reg req_alloc_fetch;
  output reg [FREQ_OP_W-1:0] req_alloc_fop;
  output reg req_alloc_victim;
  output reg [NUM_CORES-1:0] req_alloc_probe_cores;
  output reg req_alloc_probe_type;
  output reg [STATE_W-1:0] req_alloc_pre_state;
  output reg req_alloc_grant;
  output reg req_alloc_writeback;
  output reg req_merge;
  output reg req_park;
  output reg [WAKE_W-1:0] req_park_wake;
  output reg [IDX_W-1:0] req_park_idx;
  output reg req_dop;
  output reg [DOP_W-1:0] req_dop_kind;
  output reg [WAY_W-1:0] req_dop_way;
  output reg req_dop_grant;
  output reg req_dop_respond;
  output reg req_dop_upgrade;
  output reg req_dop_ack;
  output reg req_dop_dirty;
  output reg [IDX_W-1:0] req_dop_idx;
  output reg req_dop_full;
  output reg req_wbb_alloc;
  output reg [LA_W-1:0] req_wbb_addr;
  output reg req_wbb_dirty;
  output reg req_wbb_drop;
  output reg [WBB_KIND_W-1:0] req_wbb_kind;
  output reg [NUM_CORES-1:0] req_wbb_probe_cores;
  output reg req_probe;
  output reg [PRB_ISSUER_W-1:0] req_probe_issuer;
  output reg [NUM_CORES-1:0] req_probe_cores;
  output reg req_probe_type;
  output reg req_plru_touch;
  output reg [WAY_W-1:0] req_plru_way;

  wire [NUM_CORES-1:0] core_bit = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << core_t4;
  wire [STATE_W-1:0] hit_state = hit_tag_t4[TAG_STATE_LSB+:STATE_W];
  wire [PART_W-1:0] hit_part = hit_tag_t4[TAG_PART_LSB+:PART_W];
  wire [NUM_CORES-1:0] others = hit_pres_t4 & ~core_bit;
  wire hit_owned = (hit_state == ST_E) || (hit_state == ST_M);
  wire hit_dirty = (hit_state == ST_M);

  // An exclusive flag with more than one core listed marks an entry rebuilt after a DBE. An
  // MSHR leaves it as it is, requester included, so that a snoop during the fill still probes
  // the requester's S copy, and the completion then answers an UPGRADE with data.
  wire hit_unknown = hit_unknown_t4;
  wire holder = (hit_pres_t4 & core_bit) != 0;

  // A rebuilt entry cannot tell a live WRITE_BACK from one whose data a probe already took, so on
  // an owned line it runs in an MSHR as a store of no bytes that invalidates every core, the
  // requester included. On an S line no L1 can hold M data, so the data is dropped.
  wire wb_probe_all = (opcode_t4 == OP_WRITE_BACK) && hit_unknown && hit_owned;

  // An EVICT, or a WRITE_BACK to an S line, on a rebuilt entry runs in an MSHR that downgrades
  // every core and is acked at its completion, so that the entry is rebuilt from the acks
  wire release_probe_all = hit_unknown && ((opcode_t4 == OP_EVICT) ||
      (opcode_t4 == OP_WRITE_BACK && !hit_owned));
  wire probe_all = wb_probe_all || release_probe_all;

  // A rebuilt entry probes the requester too, so that the acks give every core's state
  wire [NUM_CORES-1:0] probe_set = hit_unknown ? hit_pres_t4 : others;
  wire [STATE_W-1:0] victim_state = victim_tag_t4[TAG_STATE_LSB+:STATE_W];
  wire victim_valid = (victim_state != ST_I);
  wire victim_dirty = (victim_state == ST_M);
  wire victim_needs_wbb = victim_valid && (victim_dirty || (victim_pres_t4 != 0));
  wire is_write_partial = (opcode_t4 == OP_WRITE_PARTIAL);
  wire is_shared = (opcode_t4 == OP_RD_SHARED);
  wire is_read = is_shared || (opcode_t4 == OP_RD_UNIQUE) || (opcode_t4 == OP_UPGRADE);
  wire [PRB_ISSUER_W-1:0] mshr_issuer = MSHR_BASE | {{(PRB_ISSUER_W - MSHR_W) {1'b0}}, mshr_free_idx};
  wire [PRB_ISSUER_W-1:0] wbb_issuer = WBB_BASE | {{(PRB_ISSUER_W - WBB_IDX_W) {1'b0}}, ev_free_idx};
  wire [IDX_W-1:0] mshr_free_wake = {{(IDX_W - MSHR_W) {1'b0}}, mshr_free_idx};
  wire [IDX_W-1:0] wbb_free_wake = {{(IDX_W - WBB_IDX_W) {1'b0}}, ev_free_idx};

  // A first pass that finds older requests of its line parked must not merge ahead of them. A
  // replay is always the head of its line in the replay queue.
  wire older_parked = parked_t4 && !replay_t4;

  // Classify the request
  reg go_park;
  reg [WAKE_W-1:0] park_wake;
  reg [IDX_W-1:0] park_idx;
  reg go_merge;
  reg go_hit;
  reg go_miss;

  always @(*) begin
    go_park   = 1'b0;
    park_wake = WAKE_NOW;
    park_idx  = {IDX_W{1'b0}};
    go_merge  = 1'b0;
    go_hit    = 1'b0;
    go_miss   = 1'b0;
    if (wbb_hit_t4) begin
      go_park = 1'b1;
      if (!wbb_release_t4) begin
        park_wake = WAKE_WBB;
        park_idx  = {{(IDX_W - WBB_IDX_W) {1'b0}}, wbb_idx_t4};
      end
    end else if (mshr_hit_t4) begin
      if (is_write_partial && mshr_merge_ok_t4 && !older_parked) begin
        go_merge = 1'b1;
      end else begin
        go_park   = 1'b1;
        park_wake = WAKE_MSHR;
        park_idx  = {{(IDX_W - MSHR_W) {1'b0}}, mshr_idx_t4};
      end
    end else if (older_parked) begin
      go_park   = 1'b1;
      park_wake = WAKE_LINE;
    end else if (hit_t4) begin
      go_hit = 1'b1;
    end else begin
      go_miss = 1'b1;
    end
  end

  // Decide
  always @(*) begin
    req_wr = 1'b0;
    req_wr_way = hit_way_t4;
    req_wr_tag = hit_tag_t4;
    req_wr_pres = {NUM_CORES{1'b0}};
    req_wr_excl = 1'b0;
    req_rb_upd = 1'b0;
    req_rb_state = RB_FREE;
    req_rsp_release = 1'b0;
    req_alloc = 1'b0;
    req_alloc_kind = MSHR_MISS;
    req_alloc_way = victim_way_t4;
    req_alloc_fetch = 1'b0;
    req_alloc_fop = is_shared ? FOP_READ_SHARED : FOP_READ_UNIQUE;
    req_alloc_victim = 1'b0;
    req_alloc_probe_cores = {NUM_CORES{1'b0}};
    req_alloc_probe_type = is_shared ? PRB_DOWNGRADE : PRB_INVALIDATE;
    req_alloc_pre_state = ST_I;
    req_alloc_grant = is_shared ? GRANT_S : GRANT_E;
    req_alloc_writeback = 1'b0;
    req_merge = 1'b0;
    req_park = 1'b0;
    req_park_wake = WAKE_NOW;
    req_park_idx = {IDX_W{1'b0}};
    req_dop = 1'b0;
    req_dop_kind = DOP_ACK;
    req_dop_way = hit_way_t4;
    req_dop_grant = GRANT_S;
    req_dop_respond = 1'b0;
    req_dop_upgrade = 1'b0;
    req_dop_ack = 1'b0;
    req_dop_dirty = 1'b0;
    req_dop_idx = {IDX_W{1'b0}};
    req_dop_full = 1'b0;
    req_wbb_alloc = 1'b0;
    req_wbb_addr = lt_bank_line_of_way(victim_tag_t4, addr_t4, BANK_ID[BANK_W-1:0]);
    req_wbb_dirty = 1'b0;
    req_wbb_drop = 1'b0;
    req_wbb_kind = WBB_VICTIM;
    req_wbb_probe_cores = {NUM_CORES{1'b0}};
    req_probe = 1'b0;
    req_probe_issuer = mshr_issuer;
    req_probe_cores = {NUM_CORES{1'b0}};
    req_probe_type = PRB_INVALIDATE;
    req_plru_touch = 1'b0;
    req_plru_way = hit_way_t4;

    if (req_valid_t4) begin
      // Park or merge behind a WBB entry, an MSHR or an older parked request
      if (go_park) begin
        req_park = 1'b1;
        req_park_wake = park_wake;
        req_park_idx = park_idx;
      end
      if (go_merge) begin
        req_merge = 1'b1;
        req_rb_upd = 1'b1;
        req_rb_state = RB_FREE;
      end

      // Hit with other holders or without ownership goes to an MSHR
      if (go_hit && (is_read || is_write_partial || probe_all)) begin
        if (probe_all || (is_shared && hit_excl_t4 && others != 0) ||
            (!is_shared && (!hit_owned || others != 0))) begin
          if (!mshr_free_any) begin
            req_park = 1'b1;
            req_park_wake = WAKE_ANY_MSHR;
            req_park_idx = {IDX_W{1'b0}};
          end else begin
            req_alloc = 1'b1;
            req_alloc_kind = (!is_shared && !release_probe_all && !hit_owned) ? MSHR_UPGRADE :
                MSHR_HIT_PROBE;
            req_alloc_way = hit_way_t4;
            req_alloc_fetch = (!is_shared && !release_probe_all && !hit_owned);
            req_alloc_probe_cores = probe_set;
            req_alloc_pre_state = hit_state;
            req_alloc_writeback = wb_probe_all;
            if (release_probe_all) req_alloc_probe_type = PRB_DOWNGRADE;
            if (is_shared) req_alloc_grant = hit_owned ? GRANT_E : GRANT_S;
            if (is_shared || release_probe_all || hit_owned) begin
              req_dop = 1'b1;
              req_dop_kind = DOP_RD_MSHR;
              req_dop_idx = mshr_free_wake;
              req_dop_dirty = hit_dirty;
            end

            // An upgrade probes the other holders itself once its fill is in.
            if (others != 0 && (is_shared || release_probe_all || hit_owned)) begin
              req_probe = 1'b1;
              req_probe_cores = probe_set;
              req_probe_type = req_alloc_probe_type;
            end
          end
        end else if (is_write_partial) begin
          req_dop = 1'b1;
          req_dop_kind = DOP_RMW;
          req_dop_ack = 1'b1;
          req_dop_dirty = hit_dirty;
          req_rb_upd = 1'b1;
          req_rb_state = RB_DATA;
          req_plru_touch = 1'b1;
          req_wr = 1'b1;
          req_wr_tag = lt_bank_tag_entry(addr_t4, ST_M, hit_part);
        end else begin
          req_dop = 1'b1;
          req_dop_kind = DOP_RD_HIT;
          req_dop_respond = 1'b1;
          req_dop_grant = GRANT_E;
          req_dop_dirty = hit_dirty;
          req_rb_upd = 1'b1;
          req_rb_state = RB_DATA;
          req_plru_touch = 1'b1;
          req_wr = 1'b1;
          req_wr_pres = core_bit;
          req_wr_excl = 1'b1;
          if (is_shared) begin
            req_dop_grant = (others == 0 && hit_owned) ? GRANT_E : GRANT_S;
            req_wr_pres   = (others == 0 && hit_owned) ? core_bit : (hit_pres_t4 | core_bit);
            req_wr_excl   = (others == 0 && hit_owned);
          end else if (opcode_t4 == OP_UPGRADE && holder) begin
            req_dop_kind = DOP_UPG_GRANT;
            req_dop_respond = 1'b0;
            req_dop_upgrade = 1'b1;
          end
        end
      end

      // Write-back and eviction on a hit
      if (go_hit && !is_read && !is_write_partial && !probe_all) begin
        if (opcode_t4 == OP_WRITE_BACK && hit_excl_t4 && hit_pres_t4 == core_bit) begin
          req_dop = 1'b1;
          req_dop_kind = DOP_WR_LINE;
          req_dop_ack = 1'b1;
          req_dop_full = 1'b1;
          req_rb_upd = 1'b1;
          req_rb_state = RB_DATA;
          req_wr = 1'b1;
          req_wr_tag = lt_bank_tag_entry(addr_t4, ST_M, hit_part);
          req_wr_pres = others;
        end else begin
          req_dop = 1'b1;
          req_dop_kind = DOP_ACK;
          req_dop_ack = 1'b1;
          req_rb_upd = 1'b1;
          req_rb_state = RB_DATA;
          req_rsp_release = rsp_t4;
          req_wr = 1'b1;
          req_wr_pres = others;
          req_wr_excl = hit_excl_t4 && (others != 0);
        end
      end

      // Miss: acknowledge, park for a resource, or allocate with a victim
      if (go_miss) begin
        if (!is_read && !is_write_partial) begin
          req_dop = 1'b1;
          req_dop_kind = DOP_ACK;
          req_dop_ack = 1'b1;
          req_rb_upd = 1'b1;
          req_rb_state = RB_DATA;
          req_rsp_release = rsp_t4;
        end else if (!mshr_free_any) begin
          req_park = 1'b1;
          req_park_wake = WAKE_ANY_MSHR;
        end else if (!victim_ok_t4 || (victim_needs_wbb && !ev_free_any)) begin
          req_park = 1'b1;
          req_park_wake = WAKE_WAY;
        end else begin
          req_alloc = 1'b1;
          req_alloc_kind = MSHR_MISS;
          req_alloc_way = victim_way_t4;
          req_alloc_fetch = 1'b1;
          req_alloc_victim = victim_needs_wbb;
          req_wr = 1'b1;
          req_wr_way = victim_way_t4;
          req_wr_tag = {TAG_ENTRY_W{1'b0}};
          if (victim_needs_wbb) begin
            req_wbb_alloc = 1'b1;
            req_wbb_dirty = victim_dirty;
            req_wbb_probe_cores = victim_pres_t4;
            req_dop = 1'b1;
            req_dop_kind = DOP_RD_VICTIM;
            req_dop_way = victim_way_t4;
            req_dop_idx = wbb_free_wake;
            req_dop_dirty = victim_dirty;
            if (victim_pres_t4 != 0) begin
              req_probe = 1'b1;
              req_probe_issuer = wbb_issuer;
              req_probe_cores = victim_pres_t4;
            end
          end
        end
      end

      // A parked request or a new MSHR gives its response slot back
      if (req_park) begin
        req_rb_upd = 1'b1;
        req_rb_state = RB_PARKED;
        req_rsp_release = rsp_t4;
      end
      if (req_alloc) begin
        req_rb_upd = 1'b1;
        req_rb_state = RB_FREE;
        req_rsp_release = rsp_t4;
      end
    end

    // Clean-line recovery: drop the line, probe its holders through a WBB entry
    if (recover_valid_t4) begin
      if (!hit_t4 || hit_pres_t4 == 0) begin
        req_park = 1'b1;
        req_rb_upd = 1'b1;
        req_rb_state = RB_PARKED;
        req_rsp_release = rsp_t4;
        req_wr = hit_t4;
        req_wr_tag = {TAG_ENTRY_W{1'b0}};
      end else if (!ev_free_any) begin
        req_rb_upd   = 1'b1;
        req_rb_state = RB_RECOVER;
      end else begin
        req_wr = 1'b1;
        req_wr_tag = {TAG_ENTRY_W{1'b0}};
        req_wbb_alloc = 1'b1;
        req_wbb_addr = addr_t4;
        req_wbb_drop = 1'b1;
        req_wbb_kind = WBB_RECOVER;
        req_wbb_probe_cores = hit_pres_t4;
        req_probe = 1'b1;
        req_probe_issuer = wbb_issuer;
        req_probe_cores = hit_pres_t4;
        req_park = 1'b1;
        req_park_wake = WAKE_WBB;
        req_park_idx = wbb_free_wake;
        req_rb_upd = 1'b1;
        req_rb_state = RB_PARKED;
        req_rsp_release = rsp_t4;
      end
    end
  end

endmodule
