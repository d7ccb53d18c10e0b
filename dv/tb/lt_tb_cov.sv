// Testbench cover points

// Cover points of one bank
module lt_tb_cov_bank
  import lt_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic valid_t4,
    input logic [2:0] kind_t4,
    input logic [REQ_OP_W-1:0] opcode_t4,
    input logic [CORE_W-1:0] core_t4,
    input logic hit_t4,
    input logic [TAG_ENTRY_W-1:0] hit_tag,
    input logic [NUM_CORES-1:0] hit_pres,
    input logic hit_excl,
    input logic [NUM_WAYS*TAG_ENTRY_W-1:0] tag_row_t4,
    input logic [NUM_WAYS*(NUM_CORES+1+TAG_ENTRY_W)-1:0] dir_row_t4,
    input logic snp_type_t4,
    input logic mshr_hit,
    input logic [2:0] mshr_hit_state,
    input logic replay_t4,
    input logic parked_t4,
    input logic mshr_merge_ok,
    input logic req_wbb_hit,
    input logic mshr_merge,
    input logic wbb_hit,
    input logic [WBB_IDX_W-1:0] wbb_idx,
    input logic wbb_probing,
    input logic wbb_dirty,
    input logic wbb_clean,
    input logic [WBB_ENTRIES-1:0] wbb_sent,
    input logic [1:0] mnt_sub_t4,
    input logic mnt_op_t4,
    input logic [WAY_W-1:0] mnt_way_t4,
    input logic mnt_part_en_t4,
    input logic maint_command,
    input logic [NUM_WAYS-1:0] tag_sbe_t4,
    input logic [NUM_WAYS-1:0] tag_dbe_t4,
    input logic [NUM_WAYS-1:0] dir_sbe_t4,
    input logic [NUM_WAYS-1:0] dir_dbe_t4,
    input logic plru_err_valid,
    input logic [ERR_CLASS_W-1:0] plru_err_class,
    input logic data_check,
    input logic [LINE_WORDS-1:0] data_sbe,
    input logic [LINE_WORDS-1:0] data_dbe,
    input logic [2:0] data_kind,
    input logic data_dirty,
    input logic data_scrub
);
  `include "lt_bank.vh"

  localparam int DIR_W = NUM_CORES + 1 + TAG_ENTRY_W;

  // Holder classes of the other L1s
  localparam logic [2:0] HOLD_NONE = 3'd0;
  localparam logic [2:0] HOLD_ONE = 3'd1;
  localparam logic [2:0] HOLD_SEVERAL = 3'd2;
  localparam logic [2:0] HOLD_EXCLUSIVE = 3'd3;
  localparam logic [2:0] HOLD_UNKNOWN = 3'd4;

  // Where a snoop finds its line
  localparam logic [2:0] WHERE_WBB_VICTIM = 3'd0;
  localparam logic [2:0] WHERE_WBB_CLEAN = 3'd1;
  localparam logic [2:0] WHERE_MSHR_S_COPY = 3'd2;
  localparam logic [2:0] WHERE_MSHR_DATA = 3'd3;
  localparam logic [2:0] WHERE_MSHR_READ = 3'd4;
  localparam logic [2:0] WHERE_TAG = 3'd5;
  localparam logic [2:0] WHERE_NOWHERE = 3'd6;

  // WBB entry phases met by a snoop
  localparam logic [2:0] ENTRY_VICTIM_PROBING = 3'd0;
  localparam logic [2:0] ENTRY_VICTIM_DIRTY = 3'd1;
  localparam logic [2:0] ENTRY_VICTIM_WRITEBACK_OPEN = 3'd2;
  localparam logic [2:0] ENTRY_VICTIM_CLEAN = 3'd3;
  localparam logic [2:0] ENTRY_CLEAN_PROBING = 3'd4;
  localparam logic [2:0] ENTRY_CLEAN_WAITING = 3'd5;
  localparam logic [2:0] ENTRY_CLEAN_OPEN = 3'd6;

  // Error arrays, lines and finders
  localparam logic [1:0] ARRAY_TAG = 2'd0;
  localparam logic [1:0] ARRAY_DIR = 2'd1;
  localparam logic [1:0] ARRAY_PLRU = 2'd2;
  localparam logic [1:0] ARRAY_DATA = 2'd3;
  localparam logic [1:0] LINE_CLEAN = 2'd0;
  localparam logic [1:0] LINE_DIRTY = 2'd1;
  localparam logic [1:0] LINE_NONE = 2'd2;
  localparam logic [3:0] FIND_REQUEST = 4'd0;
  localparam logic [3:0] FIND_COMPLETION = 4'd1;
  localparam logic [3:0] FIND_SNOOP = 4'd2;
  localparam logic [3:0] FIND_PROBING_HIT = 4'd3;
  localparam logic [3:0] FIND_SCRUB = 4'd4;
  localparam logic [3:0] FIND_MAINTENANCE = 4'd5;
  localparam logic [3:0] FIND_VICTIM_READ = 4'd6;
  localparam logic [3:0] FIND_RECOVERY = 4'd7;
  localparam logic [3:0] FIND_FILL = 4'd8;
  localparam logic [3:0] FIND_IDLE = 4'd9;

  // Maintenance operations
  localparam logic [2:0] MOP_CLEAN_ADDR = 3'd0;
  localparam logic [2:0] MOP_CLEAN_INV_ADDR = 3'd1;
  localparam logic [2:0] MOP_CLEAN_SET_WAY = 3'd2;
  localparam logic [2:0] MOP_CLEAN_INV_SET_WAY = 3'd3;
  localparam logic [2:0] MOP_FLUSH_PARTITION = 3'd4;
  localparam logic [2:0] MOP_WAY_DISABLE = 3'd5;
  localparam logic [2:0] MOP_OTHER = 3'd7;

  // Classify the L1 holders other than the requester
  function automatic logic [2:0] holder_class(input logic hit, input logic [NUM_CORES-1:0] pres,
                                              input logic excl, input logic [CORE_W-1:0] core,
                                              input logic skip_core);
    logic [NUM_CORES-1:0] others;
    others = pres;
    if (skip_core) others[core] = 1'b0;
    if (!hit) return HOLD_NONE;
    if (excl && $countones(pres) > 1) return HOLD_UNKNOWN;
    if (others == '0) return HOLD_NONE;
    if (excl) return HOLD_EXCLUSIVE;
    if ($countones(others) == 1) return HOLD_ONE;
    return HOLD_SEVERAL;
  endfunction

  // Classify where a snoop finds its line, in the order of the snoop table
  function automatic logic [2:0] snoop_where(input logic hit, input logic in_mshr,
                                             input logic [2:0] mshr_state, input logic in_wbb,
                                             input logic clean_op);
    if (in_wbb && !clean_op) return WHERE_WBB_VICTIM;
    if (in_wbb) return WHERE_WBB_CLEAN;
    if (in_mshr && hit && mshr_state == MSHR_UPGRADE_WAIT) return WHERE_MSHR_S_COPY;
    if (in_mshr && (mshr_state == MSHR_WAIT_FABRIC || mshr_state == MSHR_UPGRADE_WAIT))
      return WHERE_MSHR_READ;
    if (in_mshr) return WHERE_MSHR_DATA;
    if (hit) return WHERE_TAG;
    return WHERE_NOWHERE;
  endfunction

  // Classify the phase of the WBB entry that a snoop meets
  function automatic logic [2:0] entry_phase(input logic clean_op, input logic probing,
                                             input logic dirty, input logic sent);
    if (clean_op && probing) return ENTRY_CLEAN_PROBING;
    if (clean_op && sent) return ENTRY_CLEAN_OPEN;
    if (clean_op) return ENTRY_CLEAN_WAITING;
    if (probing) return ENTRY_VICTIM_PROBING;
    if (dirty && sent) return ENTRY_VICTIM_WRITEBACK_OPEN;
    if (dirty) return ENTRY_VICTIM_DIRTY;
    return ENTRY_VICTIM_CLEAN;
  endfunction

  // Name the operation at T4 that read the tag, directory and PLRU arrays
  function automatic logic [3:0] lookup_finder(input logic [2:0] kind, input logic [1:0] sub);
    case (kind)
      OPK_REQ: return FIND_REQUEST;
      OPK_MSHR_CPL: return FIND_COMPLETION;
      OPK_SNP_LOOKUP, OPK_SNP_CPL: return FIND_SNOOP;
      OPK_MAINT: return (sub == MNT_SUB_SCRUB) ? FIND_SCRUB : FIND_MAINTENANCE;
      OPK_FILL: return FIND_FILL;
      OPK_RECOVER: return FIND_RECOVERY;
      default: return FIND_IDLE;
    endcase
  endfunction

  // Name the data operation that read a line
  function automatic logic [3:0] data_finder(input logic [2:0] kind, input logic scrub);
    if (scrub) return FIND_SCRUB;
    case (kind)
      DOP_RD_HIT, DOP_RMW: return FIND_REQUEST;
      DOP_RD_MSHR: return FIND_PROBING_HIT;
      DOP_RD_SNOOP: return FIND_SNOOP;
      default: return FIND_VICTIM_READ;
    endcase
  endfunction

  // Name the maintenance operation of a pass
  function automatic logic [2:0] maint_kind(input logic [1:0] sub, input logic op,
                                            input logic part_en, input logic command);
    if (sub == MNT_SUB_ADDR) return (op == MNT_CLEAN) ? MOP_CLEAN_ADDR : MOP_CLEAN_INV_ADDR;
    if (sub != MNT_SUB_SET_WAY) return MOP_OTHER;
    if (!command) return MOP_WAY_DISABLE;
    if (part_en) return MOP_FLUSH_PARTITION;
    return (op == MNT_CLEAN) ? MOP_CLEAN_SET_WAY : MOP_CLEAN_INV_SET_WAY;
  endfunction

  // Take the state of one way from the tag row
  function automatic logic [1:0] way_state(input logic [NUM_WAYS*TAG_ENTRY_W-1:0] row,
                                           input logic [WAY_W-1:0] way);
    return row[way*TAG_ENTRY_W+TAG_STATE_LSB+:STATE_W];
  endfunction

  // Take the presence and exclusive flag of one way from the directory row
  function automatic logic [NUM_CORES:0] way_holders(
      input logic [NUM_WAYS*(NUM_CORES+1+TAG_ENTRY_W)-1:0] row, input logic [WAY_W-1:0] way);
    return row[way*(NUM_CORES+1+TAG_ENTRY_W)+TAG_ENTRY_W+:NUM_CORES+1];
  endfunction

  // Find the lowest way flagged in a vector
  function automatic logic [WAY_W-1:0] first_way(input logic [NUM_WAYS-1:0] ways);
    first_way = '0;
    for (int way = NUM_WAYS - 1; way >= 0; way--) begin
      if (ways[way]) first_way = way[WAY_W-1:0];
    end
  endfunction

  // Tell whether the first way flagged holds an M line
  function automatic logic [1:0] line_kind(input logic [NUM_WAYS*TAG_ENTRY_W-1:0] row,
                                           input logic [NUM_WAYS-1:0] ways);
    return (way_state(row, first_way(ways)) == ST_M) ? LINE_DIRTY : LINE_CLEAN;
  endfunction

  // Derive the values of the lookup at T4
  logic [1:0] lookup_state;
  logic [2:0] req_holders;
  logic [2:0] snp_holders;
  logic [2:0] snp_where;
  logic [2:0] snp_entry;
  logic [2:0] mnt_kind;
  logic [1:0] mnt_state;
  logic [2:0] mnt_holders;
  logic [NUM_CORES:0] mnt_dir;
  logic [3:0] lookup_finder_t4;
  logic [1:0] data_line;

  always @(*) begin
    lookup_finder_t4 = lookup_finder(kind_t4, mnt_sub_t4);

    // A snoop reads the data array only for an M line, and its read carries no dirty flag.
    data_line = (data_dirty || data_kind == DOP_RD_SNOOP) ? LINE_DIRTY : LINE_CLEAN;

    lookup_state = hit_t4 ? hit_tag[TAG_STATE_LSB+:STATE_W] : ST_I;
    req_holders = holder_class(hit_t4, hit_pres, hit_excl, core_t4, 1'b1);
    snp_holders = holder_class(hit_t4, hit_pres, hit_excl, core_t4, 1'b0);
    snp_where = snoop_where(hit_t4, mshr_hit, mshr_hit_state, wbb_hit, wbb_clean);
    snp_entry = entry_phase(wbb_clean, wbb_probing, wbb_dirty, wbb_sent[wbb_idx]);
    mnt_kind = maint_kind(mnt_sub_t4, mnt_op_t4, mnt_part_en_t4, maint_command);
    mnt_state = (mnt_sub_t4 == MNT_SUB_ADDR) ? lookup_state : way_state(tag_row_t4, mnt_way_t4);
    mnt_dir = way_holders(dir_row_t4, mnt_way_t4);
    mnt_holders = (mnt_sub_t4 == MNT_SUB_ADDR) ?
        holder_class(hit_t4, hit_pres, hit_excl, core_t4, 1'b0) :
        holder_class(mnt_state != ST_I, mnt_dir[NUM_CORES:1], mnt_dir[0], core_t4, 1'b0);
  end

  // Request at lookup
  covergroup cg_req_lookup with function sample (
      logic [REQ_OP_W-1:0] sample_opcode, logic [1:0] sample_state, logic [2:0] sample_holders
  );
    cp_opcode: coverpoint sample_opcode {
      bins rd_shared = {OP_RD_SHARED};
      bins rd_unique = {OP_RD_UNIQUE};
      bins upgrade = {OP_UPGRADE};
      bins write_back = {OP_WRITE_BACK};
      bins evict = {OP_EVICT};
      bins write_partial = {OP_WRITE_PARTIAL};
    }
    cp_state: coverpoint sample_state {
      bins i = {ST_I};
      bins s = {ST_S};
      bins e = {ST_E};
      bins m = {ST_M};
    }
    cp_holders: coverpoint sample_holders {
      bins none = {HOLD_NONE};
      bins one = {HOLD_ONE};
      bins several = {HOLD_SEVERAL};
      bins exclusive = {HOLD_EXCLUSIVE};
      bins unknown = {HOLD_UNKNOWN};
    }
    x_opcode_state_holders: cross cp_opcode, cp_state, cp_holders;
  endgroup

  // Snoop at lookup
  covergroup cg_snoop_lookup with function sample (
      logic sample_type, logic [2:0] sample_where, logic [1:0] sample_state
  );
    cp_type: coverpoint sample_type {
      bins snp_shared = {SNP_SHARED};
      bins snp_inv = {SNP_INV};
    }
    cp_where: coverpoint sample_where {
      bins wbb_victim = {WHERE_WBB_VICTIM};
      bins wbb_clean = {WHERE_WBB_CLEAN};
      bins mshr_s_copy = {WHERE_MSHR_S_COPY};
      bins mshr_data = {WHERE_MSHR_DATA};
      bins mshr_read = {WHERE_MSHR_READ};
      bins tag = {WHERE_TAG};
      bins nowhere = {WHERE_NOWHERE};
    }
    cp_state: coverpoint sample_state {
      bins i = {ST_I};
      bins s = {ST_S};
      bins e = {ST_E};
      bins m = {ST_M};
    }
    x_type_where_state: cross cp_type, cp_where, cp_state;
  endgroup

  // Snoop that finds the line in the tag array alone
  covergroup cg_snoop_tag with function sample (
      logic sample_type, logic [1:0] sample_state, logic [2:0] sample_holders
  );
    cp_type: coverpoint sample_type {
      bins snp_shared = {SNP_SHARED};
      bins snp_inv = {SNP_INV};
    }
    cp_state: coverpoint sample_state {
      bins s = {ST_S};
      bins e = {ST_E};
      bins m = {ST_M};
    }
    cp_holders: coverpoint sample_holders {
      bins none = {HOLD_NONE};
      bins one = {HOLD_ONE};
      bins several = {HOLD_SEVERAL};
      bins exclusive = {HOLD_EXCLUSIVE};
    }
    x_type_state_holders: cross cp_type, cp_state, cp_holders;
  endgroup

  // Snoop that finds a WBB entry
  covergroup cg_snoop_wbb with function sample (logic sample_type, logic [2:0] sample_entry);
    cp_type: coverpoint sample_type {
      bins snp_shared = {SNP_SHARED};
      bins snp_inv = {SNP_INV};
    }
    cp_entry: coverpoint sample_entry {
      bins victim_probing = {ENTRY_VICTIM_PROBING};
      bins victim_dirty = {ENTRY_VICTIM_DIRTY};
      bins victim_writeback_open = {ENTRY_VICTIM_WRITEBACK_OPEN};
      bins victim_clean = {ENTRY_VICTIM_CLEAN};
      bins clean_probing = {ENTRY_CLEAN_PROBING};
      bins clean_waiting = {ENTRY_CLEAN_WAITING};
      bins clean_open = {ENTRY_CLEAN_OPEN};
    }
    x_type_entry: cross cp_type, cp_entry;
  endgroup

  // Error found by an access
  covergroup cg_ecc_error with function sample (
      logic sample_double, logic [1:0] sample_array, logic [1:0] sample_line, logic [3:0] sample_finder
  );
    cp_kind: coverpoint sample_double {
      bins single = {1'b0};
      bins double = {1'b1};
    }
    cp_array: coverpoint sample_array {
      bins tag = {ARRAY_TAG};
      bins directory = {ARRAY_DIR};
      bins plru = {ARRAY_PLRU};
      bins data = {ARRAY_DATA};
    }
    cp_line: coverpoint sample_line {
      bins clean = {LINE_CLEAN};
      bins dirty = {LINE_DIRTY};
      bins none = {LINE_NONE};
    }
    cp_finder: coverpoint sample_finder {
      bins request = {FIND_REQUEST};
      bins completion = {FIND_COMPLETION};
      bins snoop = {FIND_SNOOP};
      bins probing_hit = {FIND_PROBING_HIT};
      bins scrub = {FIND_SCRUB};
      bins maintenance = {FIND_MAINTENANCE};
      bins victim_read = {FIND_VICTIM_READ};
      bins recovery = {FIND_RECOVERY};
      bins fill = {FIND_FILL};
    }
    x_kind_array_line_finder: cross cp_kind, cp_array, cp_line, cp_finder;
  endgroup

  // Maintenance pass
  covergroup cg_maint_pass with function sample (
      logic [2:0] sample_op, logic [1:0] sample_state, logic [2:0] sample_holders
  );
    cp_op: coverpoint sample_op {
      bins clean_addr = {MOP_CLEAN_ADDR};
      bins clean_inv_addr = {MOP_CLEAN_INV_ADDR};
      bins clean_set_way = {MOP_CLEAN_SET_WAY};
      bins clean_inv_set_way = {MOP_CLEAN_INV_SET_WAY};
      bins flush_partition = {MOP_FLUSH_PARTITION};
      bins way_disable = {MOP_WAY_DISABLE};
    }
    cp_state: coverpoint sample_state {
      bins i = {ST_I};
      bins s = {ST_S};
      bins e = {ST_E};
      bins m = {ST_M};
    }
    cp_holders: coverpoint sample_holders {
      bins none = {HOLD_NONE};
      bins shared = {HOLD_ONE, HOLD_SEVERAL};
      bins exclusive = {HOLD_EXCLUSIVE};
    }
    x_op_state: cross cp_op, cp_state;
    x_op_holders: cross cp_op, cp_holders;
  endgroup

  // First pass of a store that meets an MSHR of its line with room for its merge
  covergroup cg_store_merge with function sample (logic sample_parked, logic sample_merged);
    cp_parked: coverpoint sample_parked {
      bins none = {1'b0};
      bins older_parked = {1'b1};
    }
    cp_outcome: coverpoint sample_merged {
      bins parks = {1'b0};
      bins merges = {1'b1};
    }
    x_parked_outcome: cross cp_parked, cp_outcome;
  endgroup

  cg_req_lookup req_lookup = new();
  cg_store_merge store_merge = new();
  cg_snoop_lookup snoop_lookup = new();
  cg_snoop_tag snoop_tag = new();
  cg_snoop_wbb snoop_wbb = new();
  cg_ecc_error ecc_error = new();
  cg_maint_pass maint_pass = new();

  // Sample the lookups at T4
  // Every value reaches a covergroup as an argument of sample. Verilator does not see what a
  // covergroup reads, and was seen to move sample calls ahead of the assignments before them.
  always @(posedge clk) begin
    if (rst_n && valid_t4) begin
      if (kind_t4 == OPK_REQ) req_lookup.sample(opcode_t4, lookup_state, req_holders);
      if (kind_t4 == OPK_REQ && !replay_t4 && opcode_t4 == OP_WRITE_PARTIAL && !req_wbb_hit &&
          mshr_hit && mshr_merge_ok)
        store_merge.sample(parked_t4, mshr_merge);
      if (kind_t4 == OPK_SNP_LOOKUP) begin
        snoop_lookup.sample(snp_type_t4, snp_where, lookup_state);
        if (snp_where == WHERE_TAG) snoop_tag.sample(snp_type_t4, lookup_state, snp_holders);
        if (wbb_hit) snoop_wbb.sample(snp_type_t4, snp_entry);
      end
      if (kind_t4 == OPK_MAINT && mnt_kind != MOP_OTHER)
        maint_pass.sample(mnt_kind, mnt_state, mnt_holders);
    end
  end

  // Sample every error found, once per array and kind in each access
  always @(posedge clk) begin
    if (rst_n && valid_t4) begin
      if (tag_sbe_t4 != '0)
        ecc_error.sample(1'b0, ARRAY_TAG, line_kind(tag_row_t4, tag_sbe_t4), lookup_finder_t4);
      if (tag_dbe_t4 != '0)
        ecc_error.sample(1'b1, ARRAY_TAG, line_kind(tag_row_t4, tag_dbe_t4), lookup_finder_t4);
      if (dir_sbe_t4 != '0)
        ecc_error.sample(1'b0, ARRAY_DIR, line_kind(tag_row_t4, dir_sbe_t4), lookup_finder_t4);
      if (dir_dbe_t4 != '0)
        ecc_error.sample(1'b1, ARRAY_DIR, line_kind(tag_row_t4, dir_dbe_t4), lookup_finder_t4);
    end
    if (rst_n && plru_err_valid)
      ecc_error.sample(plru_err_class != ERR_CORRECTABLE, ARRAY_PLRU, LINE_NONE, lookup_finder_t4);
    if (rst_n && data_check && data_sbe != '0)
      ecc_error.sample(1'b0, ARRAY_DATA, data_line, data_finder(data_kind, data_scrub));
    if (rst_n && data_check && data_dbe != '0)
      ecc_error.sample(1'b1, ARRAY_DATA, data_line, data_finder(data_kind, data_scrub));
  end

endmodule

// Cover points of one bank's internal fills
module lt_tb_cov_fill
  import lt_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic valid_t4,
    input logic [2:0] kind_t4,
    input logic [REQ_OP_W-1:0] opcode_t4,
    input logic [MSHRS_PER_BANK-1:0] cam_mshr_t4,
    input logic in_tag,
    input logic in_mshr,
    input logic in_wbb,
    input logic in_parked,
    input logic in_snoop,
    input logic no_reserve,
    input logic no_share,
    input logic no_way,
    input logic no_wbb,
    input logic go,
    input logic [MSHRS_PER_BANK-1:0] fill_mshr,
    input logic [MSHRS_PER_BANK-1:0] read_sent,
    input logic [NUM_CORES-1:0] queue_rejected,
    input logic [NUM_CORES-1:0] queue_aged
);
  `include "lt_bank.vh"

  // Fill outcomes, with the kind of match of a present fill and the reason of a drop
  localparam logic [3:0] OUT_FILLED = 4'd0;
  localparam logic [3:0] OUT_TAG = 4'd1;
  localparam logic [3:0] OUT_REQUEST_MSHR = 4'd2;
  localparam logic [3:0] OUT_FILL_MSHR = 4'd3;
  localparam logic [3:0] OUT_WBB = 4'd4;
  localparam logic [3:0] OUT_PARKED = 4'd5;
  localparam logic [3:0] OUT_SNOOP = 4'd6;
  localparam logic [3:0] OUT_RESERVE = 4'd7;
  localparam logic [3:0] OUT_SHARE = 4'd8;
  localparam logic [3:0] OUT_NO_WAY = 4'd9;
  localparam logic [3:0] OUT_NO_WBB = 4'd10;
  localparam logic [3:0] OUT_FULL = 4'd11;
  localparam logic [3:0] OUT_AGE = 4'd12;

  // Requests that meet a fill MSHR
  localparam logic [1:0] JOIN_STORE = 2'd0;
  localparam logic [1:0] JOIN_READ = 2'd1;
  localparam logic [1:0] JOIN_OTHER = 2'd2;

  function automatic logic [1:0] join_kind(input logic [REQ_OP_W-1:0] opcode);
    if (opcode == OP_WRITE_PARTIAL) return JOIN_STORE;
    if (opcode == OP_RD_SHARED || opcode == OP_RD_UNIQUE) return JOIN_READ;
    return JOIN_OTHER;
  endfunction

  covergroup cg_fill_outcome with function sample (logic [3:0] sample_outcome);
    cp_outcome: coverpoint sample_outcome {
      bins filled = {OUT_FILLED};
      bins present_tag = {OUT_TAG};
      bins present_request_mshr = {OUT_REQUEST_MSHR};
      bins present_fill_mshr = {OUT_FILL_MSHR};
      bins present_wbb = {OUT_WBB};
      bins present_parked = {OUT_PARKED};
      bins present_snoop = {OUT_SNOOP};
      bins dropped_reserve = {OUT_RESERVE};
      bins dropped_share = {OUT_SHARE};
      bins dropped_no_way = {OUT_NO_WAY};
      bins dropped_no_wbb = {OUT_NO_WBB};
      bins dropped_full = {OUT_FULL};
      bins dropped_age = {OUT_AGE};
    }
  endgroup

  covergroup cg_fill_join with function sample (logic [1:0] sample_kind, logic sample_sent);
    cp_kind: coverpoint sample_kind {
      bins store = {JOIN_STORE};
      bins read = {JOIN_READ};
      bins other = {JOIN_OTHER};
    }
    cp_read: coverpoint sample_sent {
      bins unsent = {1'b0};
      bins sent = {1'b1};
    }
    x_kind_read: cross cp_kind, cp_read;
  endgroup

  cg_fill_outcome fill_outcome = new();
  cg_fill_join fill_join = new();

  logic [MSHRS_PER_BANK-1:0] joined;
  logic fill_pass;
  logic present;
  logic of_request;
  logic of_fill;

  always @(*) begin
    joined = cam_mshr_t4 & fill_mshr;
    fill_pass = rst_n && valid_t4 && kind_t4 == OPK_FILL;
    present = in_tag || in_mshr || in_wbb || in_parked || in_snoop;
    of_fill = in_mshr && joined != '0;
    of_request = in_mshr && (cam_mshr_t4 & ~fill_mshr) != '0;
  end

  // Sample the fill passes and the requests that meet a fill MSHR at T4, and the queue drops
  // A pass that finds its line in several places, or lacks several resources, counts in each bin.
  always @(posedge clk) begin
    if (fill_pass && present) begin
      if (in_tag) fill_outcome.sample(OUT_TAG);
      if (of_request) fill_outcome.sample(OUT_REQUEST_MSHR);
      if (of_fill) fill_outcome.sample(OUT_FILL_MSHR);
      if (in_wbb) fill_outcome.sample(OUT_WBB);
      if (in_parked) fill_outcome.sample(OUT_PARKED);
      if (in_snoop) fill_outcome.sample(OUT_SNOOP);
    end
    if (fill_pass && !present && go) fill_outcome.sample(OUT_FILLED);
    if (fill_pass && !present && !go) begin
      if (no_reserve) fill_outcome.sample(OUT_RESERVE);
      if (no_share) fill_outcome.sample(OUT_SHARE);
      if (no_way) fill_outcome.sample(OUT_NO_WAY);
      if (no_wbb) fill_outcome.sample(OUT_NO_WBB);
    end
    if (rst_n && valid_t4 && kind_t4 == OPK_REQ && joined != '0)
      fill_join.sample(join_kind(opcode_t4), (joined & read_sent) != '0);
    for (int part = 0; part < NUM_CORES; part++) begin
      if (rst_n && queue_rejected[part]) fill_outcome.sample(OUT_FULL);
      if (rst_n && queue_aged[part]) fill_outcome.sample(OUT_AGE);
    end
  end

endmodule

// Cover points of the block
module lt_tb_cov
  import lt_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  `include "lt_bank.vh"

  localparam int PRB_QUEUE_DEPTH = 4;

  // Count nothing before the first reset has ended
  // The testbench starts with random register values and raises rst_n at time zero before its
  // first reset, so only a release that follows an assertion counts.
  logic asserted = 1'b0;
  logic released = 1'b0;
  always @(negedge rst_n) asserted <= 1'b1;
  always @(posedge rst_n) released <= asserted;

  logic port_live;
  logic block_open;
  assign port_live = released && rst_n;

  // Collect the queue and buffer states of every bank and core
  logic [NUM_BANKS-1:0] mshr_full;
  logic [NUM_BANKS-1:0] wbb_full;
  logic [NUM_BANKS-1:0] replay_full;
  logic [NUM_BANKS*NUM_CORES-1:0] rbuf_core_full;
  logic [NUM_BANKS*NUM_CORES-1:0] rsp_queue_full;
  logic [NUM_CORES-1:0] ingress_full;
  logic [NUM_CORES-1:0] ingress_queued;
  logic [NUM_CORES-1:0] credit_stall;
  logic [NUM_CORES-1:0] ack_queue_full;
  logic [NUM_CORES-1:0] prb_queue_full;
  logic [NUM_BANKS-1:0] inter_eviction;
  logic [NUM_BANKS-1:0] bank_queued;
  logic [NUM_BANKS-1:0] bank_mshr_waiting;
  logic [NUM_BANKS-1:0] bank_fill_open;
  logic [NUM_BANKS-1:0] bank_completing;
  logic [NUM_BANKS-1:0] bank_writeback_open;

  // Name one MSHR state vector's members in a given set of states
  function automatic logic any_state(input logic [MSHRS_PER_BANK*MSHR_ST_W-1:0] states,
                                     input logic [MSHR_ST_W-1:0] first,
                                     input logic [MSHR_ST_W-1:0] second);
    for (int entry = 0; entry < MSHRS_PER_BANK; entry++) begin
      if (states[entry*MSHR_ST_W+:MSHR_ST_W] == first ||
          states[entry*MSHR_ST_W+:MSHR_ST_W] == second)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Tell whether every MSHR of a bank is taken
  function automatic logic all_busy(input logic [MSHRS_PER_BANK*MSHR_ST_W-1:0] states);
    for (int entry = 0; entry < MSHRS_PER_BANK; entry++) begin
      if (states[entry*MSHR_ST_W+:MSHR_ST_W] == MSHR_IDLE) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Name the transaction whose ack is offered on RSP
  // The ack at the head of the queue waits in the RSP output outside the queue's places, so a core with every
  // transaction ID waiting for its ack is counted from both.
  function automatic logic [NUM_TXN-1:0] offered_ack(input logic valid, input logic ack_valid,
                                                     input logic [TXN_W-1:0] id);
    offered_ack = '0;
    if (valid && ack_valid) offered_ack[id] = 1'b1;
  endfunction

  // Tell whether any request buffer slot is taken, or every slot of one core
  function automatic logic slot_taken(input logic [NUM_SLOTS*RB_ST_W-1:0] states,
                                      input int first, input int count);
    slot_taken = 1'b1;
    for (int slot = first; slot < first + count; slot++) begin
      if (states[slot*RB_ST_W+:RB_ST_W] == RB_FREE) slot_taken = 1'b0;
    end
  endfunction

  function automatic logic any_slot(input logic [NUM_SLOTS*RB_ST_W-1:0] states);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (states[slot*RB_ST_W+:RB_ST_W] != RB_FREE) return 1'b1;
    end
    return 1'b0;
  endfunction

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [MSHRS_PER_BANK-1:0] fill_half;
    logic [MSHRS_PER_BANK-1:0] fill_mshr;
    logic [MSHRS_PER_BANK-1:0] read_on_fabric;

    lt_tb_cov_bank u_bank_cov (
        .clk(clk),
        .rst_n(port_live),
        .valid_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.valid_t4),
        .kind_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.kind_t4),
        .opcode_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.opcode_t4),
        .core_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.core_t4),
        .hit_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.hit_t4),
        .hit_tag(dut.g_bank[b].u_bank.u_tagpipe.u_decide.hit_tag),
        .hit_pres(dut.g_bank[b].u_bank.u_tagpipe.u_decide.hit_pres),
        .hit_excl(dut.g_bank[b].u_bank.u_tagpipe.u_decide.hit_excl),
        .tag_row_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.tag_row_t4),
        .dir_row_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.dir_row_t4),
        .snp_type_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.snp_type_t4),
        .mshr_hit(dut.g_bank[b].u_bank.u_tagpipe.u_decide.mshr_hit),
        .mshr_hit_state(dut.g_bank[b].u_bank.u_tagpipe.u_decide.mshr_hit_state),
        .replay_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.replay_t4),
        .parked_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.parked_t4),
        .mshr_merge_ok(dut.g_bank[b].u_bank.u_tagpipe.u_decide.mshr_hit_merge_ok),
        .req_wbb_hit(dut.g_bank[b].u_bank.u_tagpipe.u_decide.req_wbb_hit),
        .mshr_merge(dut.g_bank[b].u_bank.u_tagpipe.u_decide.tp_mshr_merge_t4),
        .wbb_hit(dut.g_bank[b].u_bank.u_tagpipe.u_decide.wbb_hit),
        .wbb_idx(dut.g_bank[b].u_bank.u_tagpipe.u_decide.wbb_idx),
        .wbb_probing(dut.g_bank[b].u_bank.u_tagpipe.u_decide.wbb_probing),
        .wbb_dirty(dut.g_bank[b].u_bank.u_tagpipe.u_decide.wbb_dirty),
        .wbb_clean(dut.g_bank[b].u_bank.u_tagpipe.u_decide.wbb_clean),
        .wbb_sent(dut.g_bank[b].u_bank.u_evict.u_wbb.sent_q),
        .mnt_sub_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.mnt_sub_t4),
        .mnt_op_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.mnt_op_t4),
        .mnt_way_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.mnt_way_t4),
        .mnt_part_en_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.mnt_part_en_t4),
        .maint_command(dut.u_maint.is_command_q),
        .tag_sbe_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.tag_sbe_t4),
        .tag_dbe_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.tag_dbe_t4),
        .dir_sbe_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.dir_sbe_t4),
        .dir_dbe_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.dir_dbe_t4),
        .plru_err_valid(dut.g_bank[b].u_bank.u_evict.ev_err_valid),
        .plru_err_class(dut.g_bank[b].u_bank.u_evict.ev_err_class),
        .data_check(dut.g_bank[b].u_bank.u_data.d2_valid && !dut.g_bank[b].u_bank.u_data.hold &&
                    dut.g_bank[b].u_bank.u_data.read_d2),
        .data_sbe(dut.g_bank[b].u_bank.u_data.err_sbe_d2),
        .data_dbe(dut.g_bank[b].u_bank.u_data.err_dbe_d2),
        .data_kind(dut.g_bank[b].u_bank.u_data.kind_d2),
        .data_dirty(dut.g_bank[b].u_bank.u_data.dirty_d2),
        .data_scrub(dut.g_bank[b].u_bank.u_data.scrub_d2)
    );

    // Mark MSHRs that hold one fill beat of two, fill MSHRs, and MSHRs whose read has gone to the fabric port
    for (genvar entry = 0; entry < MSHRS_PER_BANK; entry++) begin : g_entry
      assign fill_half[entry] =
          ^dut.g_bank[b].u_bank.u_mshr.g_entry[entry].u_entry.fill_beats_q;
      assign fill_mshr[entry] = dut.g_bank[b].u_bank.u_mshr.g_entry[entry].u_entry.valid_q &&
          dut.g_bank[b].u_bank.u_mshr.g_entry[entry].u_entry.opcode_q == OP_FILL;

      // Mark an MSHR whose read has transferred on FREQ, until the MSHR is freed
      logic on_fabric;
      always @(posedge clk) begin
        if (!dut.g_bank[b].u_bank.u_mshr.g_entry[entry].u_entry.valid_q) on_fabric <= 1'b0;
        else if (dut.fab_req_valid && dut.fab_req_ready &&
                 (dut.fab_req_opcode == FOP_READ_SHARED || dut.fab_req_opcode == FOP_READ_UNIQUE) &&
                 dut.fab_req_txn_id == {FTXN_BANK_W'(b), FTXN_KIND_MSHR, FTXN_INDEX_W'(entry)})
          on_fabric <= 1'b1;
      end
      assign read_on_fabric[entry] = on_fabric;
    end

    lt_tb_cov_fill u_fill_cov (
        .clk(clk),
        .rst_n(port_live),
        .valid_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.valid_t4),
        .kind_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.kind_t4),
        .opcode_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.opcode_t4),
        .cam_mshr_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.cam_mshr_t4),
        .in_tag(dut.g_bank[b].u_bank.u_tagpipe.u_decide.fill_in_tag),
        .in_mshr(dut.g_bank[b].u_bank.u_tagpipe.u_decide.fill_in_mshr),
        .in_wbb(dut.g_bank[b].u_bank.u_tagpipe.u_decide.fill_in_wbb),
        .in_parked(dut.g_bank[b].u_bank.u_tagpipe.u_decide.fill_in_parked),
        .in_snoop(dut.g_bank[b].u_bank.u_tagpipe.u_decide.fill_in_snoop),
        .no_reserve(dut.g_bank[b].u_bank.u_tagpipe.u_decide.fill_no_reserve),
        .no_share(dut.g_bank[b].u_bank.u_tagpipe.u_decide.fill_no_share),
        .no_way(dut.g_bank[b].u_bank.u_tagpipe.u_decide.fill_no_way),
        .no_wbb(dut.g_bank[b].u_bank.u_tagpipe.u_decide.fill_no_wbb),
        .go(dut.g_bank[b].u_bank.u_tagpipe.u_decide.fill_go),
        .fill_mshr(fill_mshr),
        .read_sent(read_on_fabric),
        .queue_rejected(dut.g_bank[b].u_bank.u_tagpipe.u_fill.pushed[NUM_CORES-1:0] &
                        ~dut.g_bank[b].u_bank.u_tagpipe.u_fill.accept[NUM_CORES-1:0]),
        .queue_aged(dut.g_bank[b].u_bank.u_tagpipe.u_fill.aged[NUM_CORES-1:0])
    );

    // Collect the bank's queue states
    assign mshr_full[b] = all_busy(dut.g_bank[b].u_bank.u_tagpipe.u_decide.mshr_state);
    assign wbb_full[b] = &dut.g_bank[b].u_bank.u_evict.u_wbb.valid_q;
    assign replay_full[b] = &dut.g_bank[b].u_bank.u_mshr.u_replay.active_q;
    assign inter_eviction[b] = dut.g_bank[b].u_bank.bk_evt_evict_valid &&
        dut.g_bank[b].u_bank.bk_evt_evict_owner != dut.g_bank[b].u_bank.bk_evt_evict_part;
    assign bank_queued[b] = any_slot(dut.g_bank[b].u_bank.u_tagpipe.u_rbuf.rb_state);
    assign bank_mshr_waiting[b] = any_state(dut.g_bank[b].u_bank.u_tagpipe.u_decide.mshr_state,
                                            MSHR_WAIT_FABRIC, MSHR_UPGRADE_WAIT);
    assign bank_fill_open[b] = |fill_half;
    assign bank_completing[b] = any_state(dut.g_bank[b].u_bank.u_tagpipe.u_decide.mshr_state,
                                          MSHR_HAS_DATA, MSHR_COMPLETING);
    assign bank_writeback_open[b] = |(dut.g_bank[b].u_bank.u_evict.u_wbb.valid_q &
                                      dut.g_bank[b].u_bank.u_evict.u_wbb.sent_q &
                                      ~dut.g_bank[b].u_bank.u_evict.u_wbb.comp_q);

    for (genvar c = 0; c < NUM_CORES; c++) begin : g_bank_core
      assign rbuf_core_full[b*NUM_CORES+c] =
          slot_taken(dut.g_bank[b].u_bank.u_tagpipe.u_rbuf.rb_state, c * RB_SLOTS, RB_SLOTS);
      assign rsp_queue_full[b*NUM_CORES+c] = &dut.u_egress.g_core[c].g_bank[b].eg_busy_q;
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    assign ingress_full[c] = dut.u_ingress.g_core[c].ig_count_q == 2'd2;
    assign ingress_queued[c] = dut.u_ingress.g_core[c].ig_count_q != 2'd0;
    assign credit_stall[c] = dut.u_ingress.g_core[c].ig_count_q != 2'd0 &&
        dut.u_ingress.g_core[c].ig_head_complete && !dut.u_ingress.g_core[c].ig_head_credit;
    assign ack_queue_full[c] = &(dut.u_egress.g_core[c].eg_ack_pending_q |
                                 offered_ack(dut.core_rsp_valid[c], dut.core_rsp_ack_valid[c],
                                             dut.core_rsp_ack_txn_id[c*TXN_W+:TXN_W]));
    assign prb_queue_full[c] = dut.u_egress.g_core[c].eg_prb_count_q == PRB_QUEUE_DEPTH;
  end

  // Conditions sampled by the covergroups
  logic cond_ingress_queue;
  logic cond_ingress_credit;
  logic cond_request_buffer;
  logic cond_mshr;
  logic cond_wbb;
  logic cond_replay;
  logic cond_response_queue;
  logic cond_ack_queue;
  logic cond_probe_queue;
  logic cond_snoop_tracker;
  logic cond_req;
  logic cond_rsp;
  logic cond_prb;
  logic cond_pack;
  logic cond_freq;
  logic cond_fsnp;
  logic cond_fsrsp;
  logic cond_fdat_dn;
  logic cond_fdat_up;
  logic cond_fcoh;
  logic cond_apb;
  logic cond_epoch_end;
  logic cond_mask_change;
  logic cond_override_applied;
  logic cond_override_fallback;
  logic cond_inter_partition_eviction;
  logic cond_request_queued;
  logic cond_mshr_waiting;
  logic cond_fill_beats;
  logic cond_completion;
  logic cond_writeback_open;

  // Queues and buffers full while the block is open for traffic
  assign block_open = released && dut.u_ingress.ig_open;

  covergroup cg_queue_full with function sample (
      logic seen_ingress_queue, logic seen_ingress_credit, logic seen_request_buffer,
      logic seen_mshr, logic seen_wbb, logic seen_replay, logic seen_response_queue,
      logic seen_ack_queue, logic seen_probe_queue, logic seen_snoop_tracker
  );
    cp_ingress_queue: coverpoint seen_ingress_queue {bins full = {1'b1};}
    cp_ingress_credit: coverpoint seen_ingress_credit {bins stalled = {1'b1};}
    cp_request_buffer: coverpoint seen_request_buffer {bins full = {1'b1};}
    cp_mshr: coverpoint seen_mshr {bins full = {1'b1};}
    cp_wbb: coverpoint seen_wbb {bins full = {1'b1};}
    cp_replay: coverpoint seen_replay {bins full = {1'b1};}
    cp_response_queue: coverpoint seen_response_queue {bins full = {1'b1};}
    cp_ack_queue: coverpoint seen_ack_queue {bins full = {1'b1};}
    cp_probe_queue: coverpoint seen_probe_queue {bins full = {1'b1};}
    cp_snoop_tracker: coverpoint seen_snoop_tracker {bins full = {1'b1};}
  endgroup

  // Ready low while valid, on every channel of the ports
  covergroup cg_backpressure with function sample (
      logic seen_req, logic seen_rsp, logic seen_prb, logic seen_pack, logic seen_freq,
      logic seen_fsnp, logic seen_fsrsp, logic seen_fdat_dn, logic seen_fdat_up, logic seen_fcoh,
      logic seen_apb
  );
    cp_req: coverpoint seen_req {bins stalled = {1'b1};}
    cp_rsp: coverpoint seen_rsp {bins stalled = {1'b1};}
    cp_prb: coverpoint seen_prb {bins stalled = {1'b1};}
    cp_pack: coverpoint seen_pack {bins stalled = {1'b1};}
    cp_freq: coverpoint seen_freq {bins stalled = {1'b1};}
    cp_fsnp: coverpoint seen_fsnp {bins stalled = {1'b1};}
    cp_fsrsp: coverpoint seen_fsrsp {bins stalled = {1'b1};}
    cp_fdat_dn: coverpoint seen_fdat_dn {bins stalled = {1'b1};}
    cp_fdat_up: coverpoint seen_fdat_up {bins stalled = {1'b1};}
    cp_fcoh: coverpoint seen_fcoh {bins waiting = {1'b1};}
    cp_apb: coverpoint seen_apb {bins waiting = {1'b1};}
  endgroup

  // Partition events
  covergroup cg_part_events with function sample (
      logic seen_epoch_end, logic seen_mask_change, logic seen_override_applied,
      logic seen_override_fallback, logic seen_inter_partition_eviction
  );
    cp_epoch_end: coverpoint seen_epoch_end {bins seen = {1'b1};}
    cp_mask_change: coverpoint seen_mask_change {bins seen = {1'b1};}
    cp_override_applied: coverpoint seen_override_applied {bins seen = {1'b1};}
    cp_override_fallback: coverpoint seen_override_fallback {bins seen = {1'b1};}
    cp_inter_partition_eviction: coverpoint seen_inter_partition_eviction {bins seen = {1'b1};}
  endgroup

  // Phase of the misses in flight when reset is asserted
  covergroup cg_reset_phase with function sample (
      logic seen_request_queued, logic seen_mshr_waiting, logic seen_fill_beats,
      logic seen_completion, logic seen_writeback_open
  );
    cp_request_queued: coverpoint seen_request_queued {bins at_reset = {1'b1};}
    cp_mshr_waiting: coverpoint seen_mshr_waiting {bins at_reset = {1'b1};}
    cp_fill_beats: coverpoint seen_fill_beats {bins at_reset = {1'b1};}
    cp_completion: coverpoint seen_completion {bins at_reset = {1'b1};}
    cp_writeback_open: coverpoint seen_writeback_open {bins at_reset = {1'b1};}
  endgroup

  // Stashes at the fabric port and their counts
  covergroup cg_stash with function sample (
      logic seen_ctrl_drop, logic seen_missing_part, logic seen_first_cycle, logic seen_banks_one_part
  );
    cp_ctrl_drop: coverpoint seen_ctrl_drop {bins seen = {1'b1};}
    cp_missing_part: coverpoint seen_missing_part {bins seen = {1'b1};}
    cp_first_cycle: coverpoint seen_first_cycle {bins seen = {1'b1};}
    cp_banks_one_part: coverpoint seen_banks_one_part {bins seen = {1'b1};}
  endgroup

  cg_queue_full queue_full = new();
  cg_backpressure backpressure = new();
  cg_part_events part_events = new();
  cg_reset_phase reset_phase = new();
  cg_stash stash = new();

  // Count the banks that report an outcome of each partition in one cycle
  function automatic logic banks_share_part(input logic [NUM_BANKS-1:0] evt_valid,
                                            input logic [NUM_BANKS*PART_W-1:0] evt_part,
                                            input logic [NUM_BANKS*NUM_CORES-1:0] qdrop);
    int reports;
    for (int part = 0; part < NUM_CORES; part++) begin
      reports = 0;
      for (int bank = 0; bank < NUM_BANKS; bank++)
        if ((evt_valid[bank] && int'(evt_part[bank*PART_W+:PART_W]) == part) || qdrop[bank*NUM_CORES+part])
          reports++;
      if (reports > 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Mark the first cycle of each connection of the fabric port
  logic connected_q;
  logic stash_taken;
  logic cond_ctrl_drop;
  logic cond_missing_part;
  logic cond_first_cycle;
  logic cond_banks_one_part;

  always @(posedge clk) connected_q <= port_live && dut.fab_coh_req && dut.fab_coh_ack;

  always @(*) begin
    stash_taken = port_live && dut.fab_snp_valid && dut.fab_snp_ready && dut.fab_snp_type == FSNP_STASH;
    cond_ctrl_drop = port_live && dut.fab_stash_drop_valid;
    cond_missing_part = stash_taken && int'(dut.fab_snp_part) >= NUM_CORES;
    cond_first_cycle = stash_taken && dut.fab_coh_req && dut.fab_coh_ack && !connected_q;
    cond_banks_one_part = port_live &&
        banks_share_part(dut.bk_ifill_evt_valid, dut.bk_ifill_evt_part, dut.bk_ifill_qdrop);
  end

  // Derive the conditions from the block's state
  always @(*) begin
    cond_ingress_queue = block_open && |ingress_full;
    cond_ingress_credit = block_open && |credit_stall;
    cond_request_buffer = block_open && |rbuf_core_full;
    cond_mshr = block_open && |mshr_full;
    cond_wbb = block_open && |wbb_full;
    cond_replay = block_open && |replay_full;
    cond_response_queue = block_open && |rsp_queue_full;
    cond_ack_queue = block_open && |ack_queue_full;
    cond_probe_queue = block_open && |prb_queue_full;
    cond_snoop_tracker = block_open && &dut.u_fabric.u_snoop_tracker.fb_valid_q;
    cond_req = port_live && |(dut.core_req_valid & ~dut.core_req_ready);
    cond_rsp = port_live && |(dut.core_rsp_valid & ~dut.core_rsp_ready);
    cond_prb = port_live && |(dut.core_prb_valid & ~dut.core_prb_ready);
    cond_pack = port_live && |(dut.core_pack_valid & ~dut.core_pack_ready);
    cond_freq = port_live && dut.fab_req_valid && !dut.fab_req_ready;
    cond_fsnp = port_live && dut.fab_snp_valid && !dut.fab_snp_ready;
    cond_fsrsp = port_live && dut.fab_srsp_valid && !dut.fab_srsp_ready;
    cond_fdat_dn = port_live && dut.fab_dn_valid && !dut.fab_dn_ready;
    cond_fdat_up = port_live && dut.fab_up_valid && !dut.fab_up_ready;
    cond_fcoh = port_live && dut.fab_coh_req && !dut.fab_coh_ack;
    cond_apb = port_live && dut.apb_psel && dut.apb_penable && !dut.apb_pready;
    cond_epoch_end = port_live && dut.u_part.part_epoch_end;
    cond_mask_change = port_live && dut.u_part.part_eff_next != dut.u_part.part_eff_mask_q;
    cond_override_applied = port_live && dut.u_part.csr_part_en &&
        |(dut.u_part.csr_override_en & ~dut.u_part.part_fallback_next);
    cond_override_fallback = port_live && |dut.u_part.part_fallback_q;
    cond_inter_partition_eviction = port_live && |inter_eviction;
    cond_request_queued = |bank_queued || |ingress_queued;
    cond_mshr_waiting = |bank_mshr_waiting;
    cond_fill_beats = |bank_fill_open;
    cond_completion = |bank_completing;
    cond_writeback_open = |bank_writeback_open;
  end

  // Sample the queues, the ports and the partition events every cycle
  always @(posedge clk) begin
    queue_full.sample(cond_ingress_queue, cond_ingress_credit, cond_request_buffer, cond_mshr,
        cond_wbb, cond_replay, cond_response_queue, cond_ack_queue, cond_probe_queue,
        cond_snoop_tracker);
    backpressure.sample(cond_req, cond_rsp, cond_prb, cond_pack, cond_freq, cond_fsnp, cond_fsrsp,
        cond_fdat_dn, cond_fdat_up, cond_fcoh, cond_apb);
    part_events.sample(cond_epoch_end, cond_mask_change, cond_override_applied,
        cond_override_fallback, cond_inter_partition_eviction);
    stash.sample(cond_ctrl_drop, cond_missing_part, cond_first_cycle, cond_banks_one_part);
  end

  // Sample the state of the misses as reset is asserted
  always @(negedge rst_n) begin
    if (released) begin
      reset_phase.sample(cond_request_queued, cond_mshr_waiting, cond_fill_beats, cond_completion,
          cond_writeback_open);
    end
  end

endmodule

bind lt_tb lt_tb_cov u_cov (
    .clk(clk),
    .rst_n(rst_n)
);

// Cover points of the stride prefetcher in one bank
// The bank reports a fill's outcome in the cycle after its T4, so the place where a present prefetch found its
// line is taken from the T4 flags of the cycle before.
module lt_tb_cov_pref_bank
  import lt_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rpt_valid,
    input logic rpt_pop,
    input logic rdrop_valid,
    input logic evt_valid,
    input logic evt_src,
    input logic [1:0] evt_outcome,
    input logic hit_valid,
    input logic [NUM_CORES-1:0] queue_drop,
    input logic fill_t4,
    input logic in_tag,
    input logic in_mshr,
    input logic in_wbb,
    input logic in_parked,
    input logic in_snoop
);
  `include "lt_bank.vh"

  localparam logic [1:0] REPORT_TAKEN = 2'd0;
  localparam logic [1:0] REPORT_WAITING = 2'd1;
  localparam logic [1:0] REPORT_DROPPED = 2'd2;

  localparam logic [3:0] PREF_FILLED_AT = 4'd0;
  localparam logic [3:0] PREF_IN_TAG = 4'd1;
  localparam logic [3:0] PREF_IN_MSHR = 4'd2;
  localparam logic [3:0] PREF_IN_WBB = 4'd3;
  localparam logic [3:0] PREF_IN_PARKED = 4'd4;
  localparam logic [3:0] PREF_IN_SNOOP = 4'd5;
  localparam logic [3:0] PREF_DROPPED_AT = 4'd6;
  localparam logic [3:0] PREF_DROPPED_QUEUE = 4'd7;
  localparam logic [3:0] PREF_FIRST_HIT_AT = 4'd8;

  covergroup cg_pref_report with function sample (logic [1:0] sample_report);
    cp_report: coverpoint sample_report {
      bins taken = {REPORT_TAKEN};
      bins waiting = {REPORT_WAITING};
      bins dropped = {REPORT_DROPPED};
    }
  endgroup

  covergroup cg_pref_outcome with function sample (logic [3:0] sample_outcome);
    cp_outcome: coverpoint sample_outcome {
      bins filled = {PREF_FILLED_AT};
      bins present_tag = {PREF_IN_TAG};
      bins present_mshr = {PREF_IN_MSHR};
      bins present_wbb = {PREF_IN_WBB};
      bins present_parked = {PREF_IN_PARKED};
      bins present_snoop = {PREF_IN_SNOOP};
      bins dropped = {PREF_DROPPED_AT};
      bins dropped_queue = {PREF_DROPPED_QUEUE};
      bins first_hit = {PREF_FIRST_HIT_AT};
    }
  endgroup

  cg_pref_report pref_report = new();
  cg_pref_outcome pref_outcome = new();

  logic was_fill;
  logic [4:0] where;

  always @(posedge clk) begin
    was_fill <= fill_t4;
    where <= {in_snoop, in_parked, in_wbb, in_mshr, in_tag};
  end

  // Sample the reports, the outcomes of prefetch fills and the first hits
  always @(posedge clk) begin
    if (rst_n && rpt_valid && rpt_pop) pref_report.sample(REPORT_TAKEN);
    if (rst_n && rpt_valid && !rpt_pop) pref_report.sample(REPORT_WAITING);
    if (rst_n && rdrop_valid) pref_report.sample(REPORT_DROPPED);
    if (rst_n && evt_valid && evt_src == 1'(FILL_SRC_PREF)) begin
      if (evt_outcome == FILL_FILLED) pref_outcome.sample(PREF_FILLED_AT);
      if (evt_outcome == FILL_DROPPED) pref_outcome.sample(PREF_DROPPED_AT);
      if (evt_outcome == FILL_PRESENT && was_fill) begin
        if (where[0]) pref_outcome.sample(PREF_IN_TAG);
        if (where[1]) pref_outcome.sample(PREF_IN_MSHR);
        if (where[2]) pref_outcome.sample(PREF_IN_WBB);
        if (where[3]) pref_outcome.sample(PREF_IN_PARKED);
        if (where[4]) pref_outcome.sample(PREF_IN_SNOOP);
      end
    end
    if (rst_n && queue_drop != '0) pref_outcome.sample(PREF_DROPPED_QUEUE);
    if (rst_n && hit_valid) pref_outcome.sample(PREF_FIRST_HIT_AT);
  end

endmodule

// Cover points of the stride prefetcher across the block
module lt_tb_cov_pref
  import lt_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  `include "lt_bank.vh"

  // Count nothing before the first reset has ended, as the other cover points do
  logic asserted = 1'b0;
  logic released = 1'b0;
  always @(negedge rst_n) asserted <= 1'b1;
  always @(posedge rst_n) released <= asserted;

  logic port_live;
  assign port_live = released && rst_n;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    lt_tb_cov_pref_bank u_pref_bank_cov (
        .clk(clk),
        .rst_n(port_live),
        .rpt_valid(dut.g_bank[b].u_bank.bk_pref_rpt_valid),
        .rpt_pop(dut.g_bank[b].u_bank.bk_pref_rpt_pop),
        .rdrop_valid(dut.g_bank[b].u_bank.bk_pref_rdrop_valid),
        .evt_valid(dut.g_bank[b].u_bank.bk_ifill_evt_valid),
        .evt_src(dut.g_bank[b].u_bank.bk_ifill_evt_src),
        .evt_outcome(dut.g_bank[b].u_bank.bk_ifill_evt_outcome),
        .hit_valid(dut.g_bank[b].u_bank.bk_pref_hit_valid),
        .queue_drop(dut.g_bank[b].u_bank.bk_pfill_qdrop),
        .fill_t4(dut.g_bank[b].u_bank.u_tagpipe.u_decide.valid_t4 &&
                 dut.g_bank[b].u_bank.u_tagpipe.u_decide.kind_t4 == OPK_FILL),
        .in_tag(dut.g_bank[b].u_bank.u_tagpipe.u_decide.fill_in_tag),
        .in_mshr(dut.g_bank[b].u_bank.u_tagpipe.u_decide.fill_in_mshr),
        .in_wbb(dut.g_bank[b].u_bank.u_tagpipe.u_decide.fill_in_wbb),
        .in_parked(dut.g_bank[b].u_bank.u_tagpipe.u_decide.fill_in_parked),
        .in_snoop(dut.g_bank[b].u_bank.u_tagpipe.u_decide.fill_in_snoop)
    );
  end

  // Reset with prefetch fills on the fabric
  covergroup cg_pref_reset with function sample (logic sample_fills);
    cp_fills: coverpoint sample_fills {bins at_reset = {1'b1};}
  endgroup

  cg_pref_reset pref_reset = new();

  // Sample the state of the prefetch path as reset is asserted
  always @(negedge rst_n) begin
    if (released) pref_reset.sample(lt_tb.pref_watch_open > 0);
  end

endmodule

bind lt_tb lt_tb_cov_pref u_pref_cov (
    .clk(clk),
    .rst_n(rst_n)
);
