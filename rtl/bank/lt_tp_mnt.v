// Maintenance and scrub pass decision

module lt_tp_mnt (
    mnt_valid_t4,
    mnt_sub_t4,
    mnt_by_addr_t4,
    mnt_from_maint_t4,
    mnt_internal_t4,
    mnt_op_t4,
    mnt_way_t4,
    mnt_part_en_t4,
    mnt_part_t4,
    addr_t4,
    tag_row_t4,
    dir_row_t4,
    fix_t4,
    tag_sbe_t4,
    tag_dbe_t4,
    dir_sbe_t4,
    dir_dbe_t4,
    hit_t4,
    hit_way_t4,
    locked_t4,
    cam_mshr_t4,
    cam_wbb_t4,
    mshr_state,
    ev_free_any,
    ev_free_idx,
    mshr_free_idx,
    ev_probing,
    ev_dirty,
    dat_free,
    ev_clean,
    ev_clean_addr,
    ev_clean_way,
    ev_ipass_kind,
    ev_ipass_idx,
    ev_ipass_addr,
    ev_pass_data_t4,
    ev_pass_poison_t4,
    ev_pass_rebuild_t4,
    ev_pass_merge_data_t4,
    dir_prior_state,
    mnt_tag_wr_t4,
    mnt_tag_row_t4,
    mnt_dir_wr_t4,
    mnt_dir_row_t4,
    mnt_wbb_alloc_t4,
    mnt_wbb_addr_t4,
    mnt_wbb_dirty_t4,
    mnt_wbb_drop_t4,
    mnt_wbb_probe_cores_t4,
    mnt_wbb_kind_t4,
    mnt_wbb_way_t4,
    mnt_wbb_mnt_t4,
    mnt_wbb_rebuild_t4,
    mnt_probe_t4,
    mnt_probe_issuer_t4,
    mnt_probe_cores_t4,
    mnt_probe_type_t4,
    mnt_dop_valid_t4,
    mnt_dop_kind_t4,
    mnt_dop_way_t4,
    mnt_dop_idx_t4,
    mnt_dop_dirty_t4,
    mnt_dop_scrub_t4,
    mnt_dop_data_t4,
    mnt_dop_mask_t4,
    mnt_dop_poison_t4,
    mnt_ipass_done_t4,
    mnt_mshr_alloc_t4,
    mnt_rec_pass_t4,
    mnt_wbb_merged_t4,
    mnt_wbb_finish_t4,
    mnt_wbb_pass_idx_t4,
    bk_mnt_res_valid,
    bk_mnt_res_code
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;
  parameter BANK_ID = 0;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the maintenance decision uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  `include "lt_hash.vh"
  `include "lt_entry.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam M = MSHRS_PER_BANK;
  localparam IDX_W = FTXN_INDEX_W;
  localparam DAT_FREE_W = lt_index_bits(DQ_DEPTH + 1);
  localparam [PRB_ISSUER_W-1:0] WBB_BASE = ISSUER_WBB_BASE;
  localparam [PRB_ISSUER_W-1:0] MSHR_BASE = ISSUER_MSHR_BASE;

  input wire mnt_valid_t4;
  input wire [MNT_SUB_W-1:0] mnt_sub_t4;
  input wire mnt_by_addr_t4;
  input wire mnt_from_maint_t4;
  input wire mnt_internal_t4;
  input wire [MNT_OP_W-1:0] mnt_op_t4;
  /* verilator lint_off UNUSEDSIGNAL */
  // The named way arrives as the hit way, and the correction write-back, the MSHR states, the
  // snoop-facing WBB flags and the data-queue room are dealt with before T4.
  input wire [WAY_W-1:0] mnt_way_t4;
  input wire mnt_part_en_t4;
  input wire [PART_W-1:0] mnt_part_t4;
  input wire [LA_W-1:0] addr_t4;
  input wire [NUM_WAYS*TAG_ENTRY_W-1:0] tag_row_t4;
  input wire [NUM_WAYS*DIR_ENTRY_W-1:0] dir_row_t4;
  input wire fix_t4;
  input wire [NUM_WAYS-1:0] tag_sbe_t4;
  input wire [NUM_WAYS-1:0] tag_dbe_t4;
  input wire [NUM_WAYS-1:0] dir_sbe_t4;
  input wire [NUM_WAYS-1:0] dir_dbe_t4;
  input wire hit_t4;
  input wire [WAY_W-1:0] hit_way_t4;
  input wire [NUM_WAYS-1:0] locked_t4;
  input wire [M-1:0] cam_mshr_t4;
  input wire [WBB_ENTRIES-1:0] cam_wbb_t4;
  input wire [M*MSHR_ST_W-1:0] mshr_state;
  input wire ev_free_any;
  input wire [WBB_IDX_W-1:0] ev_free_idx;
  input wire [MSHR_W-1:0] mshr_free_idx;
  input wire [WBB_ENTRIES-1:0] ev_probing;
  input wire [WBB_ENTRIES-1:0] ev_dirty;
  input wire [DAT_FREE_W-1:0] dat_free;
  input wire [WBB_ENTRIES-1:0] ev_clean;
  input wire [WBB_ENTRIES*LA_W-1:0] ev_clean_addr;
  input wire [WBB_ENTRIES*WAY_W-1:0] ev_clean_way;
  input wire [IPASS_KIND_W-1:0] ev_ipass_kind;
  input wire [WBB_IDX_W-1:0] ev_ipass_idx;
  input wire [LA_W-1:0] ev_ipass_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LINE_W-1:0] ev_pass_data_t4;
  input wire [LINE_WORDS-1:0] ev_pass_poison_t4;
  input wire ev_pass_rebuild_t4;
  input wire ev_pass_merge_data_t4;
  input wire [ISSUERS*NUM_CORES*STATE_W-1:0] dir_prior_state;

  output reg mnt_tag_wr_t4;
  output reg [NUM_WAYS*TAG_ENTRY_W-1:0] mnt_tag_row_t4;
  output reg mnt_dir_wr_t4;
  output reg [NUM_WAYS*DIR_ENTRY_W-1:0] mnt_dir_row_t4;
  output reg mnt_wbb_alloc_t4;
  output wire [LA_W-1:0] mnt_wbb_addr_t4;
  output reg mnt_wbb_dirty_t4;
  output reg mnt_wbb_drop_t4;
  output reg [NUM_CORES-1:0] mnt_wbb_probe_cores_t4;
  output reg [WBB_KIND_W-1:0] mnt_wbb_kind_t4;
  output wire [WAY_W-1:0] mnt_wbb_way_t4;
  output reg mnt_wbb_mnt_t4;
  output reg mnt_wbb_rebuild_t4;
  output reg mnt_probe_t4;
  output wire [PRB_ISSUER_W-1:0] mnt_probe_issuer_t4;
  output reg [NUM_CORES-1:0] mnt_probe_cores_t4;
  output reg mnt_probe_type_t4;
  output reg mnt_dop_valid_t4;
  output reg [DOP_W-1:0] mnt_dop_kind_t4;
  output wire [WAY_W-1:0] mnt_dop_way_t4;
  output wire [IDX_W-1:0] mnt_dop_idx_t4;
  output reg mnt_dop_dirty_t4;
  output reg mnt_dop_scrub_t4;
  output wire [LINE_W-1:0] mnt_dop_data_t4;
  output wire [LINE_W/8-1:0] mnt_dop_mask_t4;
  output wire [LINE_WORDS-1:0] mnt_dop_poison_t4;
  output wire mnt_ipass_done_t4;
  output reg mnt_mshr_alloc_t4;
  output wire mnt_rec_pass_t4;
  output reg mnt_wbb_merged_t4;
  output reg mnt_wbb_finish_t4;
  output wire [WBB_IDX_W-1:0] mnt_wbb_pass_idx_t4;
  output wire bk_mnt_res_valid;
  output reg [MNT_RES_W-1:0] bk_mnt_res_code;

  // Return whether a clean in flight holds a line
  function automatic clean_holds;
    input [LA_W-1:0] line_addr;
    input [WBB_ENTRIES-1:0] clean;
    input [WBB_ENTRIES*LA_W-1:0] clean_addr;
    integer entry;
    begin
      clean_holds = 1'b0;
      for (entry = 0; entry < WBB_ENTRIES; entry = entry + 1) begin
        if (clean[entry] && (clean_addr[entry*LA_W+:LA_W] == line_addr)) clean_holds = 1'b1;
      end
    end
  endfunction

  // Target way and its entries
  wire [WAY_W-1:0] way = hit_way_t4;
  wire [TAG_ENTRY_W-1:0] way_tag = tag_row_t4[way*TAG_ENTRY_W+:TAG_ENTRY_W];
  wire [DIR_ENTRY_W-1:0] way_dir = dir_row_t4[way*DIR_ENTRY_W+:DIR_ENTRY_W];
  wire [STATE_W-1:0] way_state = way_tag[TAG_STATE_LSB+:STATE_W];
  wire [PART_W-1:0] way_part = way_tag[TAG_PART_LSB+:PART_W];
  wire [NUM_CORES-1:0] way_pres = way_dir[DIR_PRES_LSB+:NUM_CORES];
  wire way_excl = way_dir[DIR_EXCL_BIT];
  wire way_dirty = (way_state == ST_M);
  wire way_unknown = way_excl && ((way_pres & (way_pres - 1'b1)) != {NUM_CORES{1'b0}});

  // Return the cores that answered an issuer's probes with I
  function automatic [NUM_CORES-1:0] gone_cores;
    input [PRB_ISSUER_W-1:0] issuer;
    input [ISSUERS*NUM_CORES*STATE_W-1:0] prior;
    integer core;
    begin
      gone_cores = {NUM_CORES{1'b0}};
      for (core = 0; core < NUM_CORES; core = core + 1) begin
        gone_cores[core] = (prior[(issuer*NUM_CORES+core)*STATE_W+:STATE_W] == ST_I);
      end
    end
  endfunction

  wire [PRB_ISSUER_W-1:0] clean_issuer = WBB_BASE |
      {{(PRB_ISSUER_W - WBB_IDX_W) {1'b0}}, ev_ipass_idx};
  wire [NUM_CORES-1:0] clean_gone = gone_cores(clean_issuer, dir_prior_state);

  wire by_addr = mnt_by_addr_t4;
  wire [LA_W-1:0] way_line = by_addr ? addr_t4 : lt_bank_line_of_way(
      way_tag, addr_t4, BANK_ID[BANK_W-1:0]
  );

  // Holders of the line or way
  // A pass by set and way looked up a set number in the CAMs, so only the MSHR way locks and
  // the cleans in flight speak for it.
  wire held_mshr = locked_t4[way] || (by_addr && (cam_mshr_t4 != {M{1'b0}}));
  wire held_clean = hit_t4 && clean_holds(way_line, ev_clean, ev_clean_addr);
  wire held = held_mshr || held_clean;
  wire part_differs = mnt_part_en_t4 && (way_part != mnt_part_t4);

  // The internal pass names a clean's line, which may have left the way since
  wire ipass_hit = hit_t4 && (way_tag[TAG_TAG_LSB+:TAG_W] == ev_ipass_addr[LA_W-1:BANK_BITS+SET_W]);
  wire from_maint = mnt_from_maint_t4;
  wire internal = mnt_internal_t4;

  assign bk_mnt_res_valid = mnt_valid_t4 && from_maint;
  assign mnt_ipass_done_t4 = mnt_valid_t4 && internal;
  assign mnt_wbb_addr_t4 = way_line;
  assign mnt_wbb_way_t4 = way;
  assign mnt_rec_pass_t4 = mnt_valid_t4 && internal && (ev_ipass_kind == IPASS_DIR);
  assign mnt_probe_issuer_t4 = mnt_rec_pass_t4 ?
      (MSHR_BASE | {{(PRB_ISSUER_W - MSHR_W) {1'b0}}, mshr_free_idx}) :
      (WBB_BASE | {{(PRB_ISSUER_W - WBB_IDX_W) {1'b0}}, ev_free_idx});
  assign mnt_dop_way_t4 = way;
  assign mnt_dop_idx_t4 = mnt_rec_pass_t4 ? {{(IDX_W - MSHR_W) {1'b0}}, mshr_free_idx} :
      {{(IDX_W - WBB_IDX_W) {1'b0}}, ev_free_idx};
  assign mnt_dop_data_t4 = ev_pass_data_t4;
  assign mnt_dop_mask_t4 = {(LINE_W / 8) {1'b1}};
  assign mnt_dop_poison_t4 = ev_pass_poison_t4;
  assign mnt_wbb_pass_idx_t4 = ev_ipass_idx;

  // Decide the pass
  always @(*) begin
    mnt_tag_wr_t4 = 1'b0;
    mnt_tag_row_t4 = tag_row_t4;
    mnt_dir_wr_t4 = 1'b0;
    mnt_dir_row_t4 = dir_row_t4;
    mnt_wbb_alloc_t4 = 1'b0;
    mnt_wbb_dirty_t4 = way_dirty;
    mnt_wbb_drop_t4 = 1'b0;
    mnt_wbb_probe_cores_t4 = way_pres;
    mnt_wbb_kind_t4 = WBB_VICTIM;
    mnt_wbb_mnt_t4 = 1'b0;
    mnt_wbb_rebuild_t4 = 1'b0;
    mnt_probe_t4 = 1'b0;
    mnt_probe_cores_t4 = way_pres;
    mnt_probe_type_t4 = PRB_INVALIDATE;
    mnt_dop_valid_t4 = 1'b0;
    mnt_dop_kind_t4 = DOP_RD_VICTIM;
    mnt_dop_dirty_t4 = way_dirty;
    mnt_dop_scrub_t4 = 1'b0;
    mnt_wbb_merged_t4 = 1'b0;
    mnt_wbb_finish_t4 = 1'b0;
    mnt_mshr_alloc_t4 = 1'b0;
    bk_mnt_res_code = MNT_RES_DONE;

    if (mnt_valid_t4 && from_maint) begin
      if (held) begin
        bk_mnt_res_code = MNT_RES_RETRY;
      end else if (!hit_t4 || part_differs) begin
        bk_mnt_res_code = MNT_RES_DONE;
      end else if (mnt_op_t4 == MNT_CLEAN_INV) begin

        // Remove the line like a victim
        if ((way_dirty || way_pres != {NUM_CORES{1'b0}}) && !ev_free_any) begin
          bk_mnt_res_code = MNT_RES_RETRY;
        end else begin
          mnt_tag_wr_t4 = 1'b1;
          mnt_dir_wr_t4 = 1'b1;
          mnt_tag_row_t4[way*TAG_ENTRY_W+:TAG_ENTRY_W] = {TAG_ENTRY_W{1'b0}};
          mnt_dir_row_t4[way*DIR_ENTRY_W+:DIR_ENTRY_W] = {DIR_ENTRY_W{1'b0}};
          if (way_dirty || way_pres != {NUM_CORES{1'b0}}) begin
            bk_mnt_res_code = MNT_RES_STARTED;
            mnt_wbb_alloc_t4 = 1'b1;
            mnt_wbb_mnt_t4 = 1'b1;
            mnt_dop_valid_t4 = 1'b1;
            mnt_probe_t4 = (way_pres != {NUM_CORES{1'b0}});
          end
        end
      end else begin

        // Clean the line in place, probing an exclusive L1 for its dirty data first
        mnt_wbb_probe_cores_t4 = way_excl ? way_pres : {NUM_CORES{1'b0}};
        mnt_probe_cores_t4 = mnt_wbb_probe_cores_t4;
        mnt_probe_type_t4 = PRB_DOWNGRADE;
        if (!way_dirty && mnt_probe_cores_t4 == {NUM_CORES{1'b0}}) begin
          bk_mnt_res_code = MNT_RES_DONE;
        end else if (!ev_free_any) begin
          bk_mnt_res_code = MNT_RES_RETRY;
        end else begin
          bk_mnt_res_code = MNT_RES_STARTED;
          mnt_wbb_alloc_t4 = 1'b1;
          mnt_wbb_kind_t4 = WBB_CLEAN;
          mnt_wbb_mnt_t4 = 1'b1;
          mnt_dop_valid_t4 = 1'b1;
          mnt_probe_t4 = (mnt_probe_cores_t4 != {NUM_CORES{1'b0}});
          mnt_wbb_rebuild_t4 = way_unknown;
          if (way_excl) begin
            mnt_dir_wr_t4 = 1'b1;
            mnt_dir_row_t4[way*DIR_ENTRY_W+DIR_EXCL_BIT] = 1'b0;
          end
        end
      end
    end

    // Read a scrubbed way through the data pipe
    if (mnt_valid_t4 && (mnt_sub_t4 == MNT_SUB_SCRUB) && hit_t4 && !held) begin
      mnt_dop_valid_t4 = 1'b1;
      mnt_dop_kind_t4  = DOP_RD_HIT;
      mnt_dop_scrub_t4 = 1'b1;
    end

    if (mnt_valid_t4 && internal) begin
      case (ev_ipass_kind)

        // Drop a clean line whose data the scrubber found unreadable
        IPASS_RECOVER: begin
          if (hit_t4 && !way_dirty && !held && (way_pres == {NUM_CORES{1'b0}} || ev_free_any)) begin
            mnt_tag_wr_t4 = 1'b1;
            mnt_dir_wr_t4 = 1'b1;
            mnt_tag_row_t4[way*TAG_ENTRY_W+:TAG_ENTRY_W] = {TAG_ENTRY_W{1'b0}};
            mnt_dir_row_t4[way*DIR_ENTRY_W+:DIR_ENTRY_W] = {DIR_ENTRY_W{1'b0}};
            if (way_pres != {NUM_CORES{1'b0}}) begin
              mnt_wbb_alloc_t4 = 1'b1;
              mnt_wbb_kind_t4 = WBB_RECOVER;
              mnt_wbb_drop_t4 = 1'b1;
              mnt_wbb_dirty_t4 = 1'b0;
              mnt_probe_t4 = 1'b1;
            end
          end
        end

        // Write L1 dirty data of a clean into the line, which becomes M, and rebuild the entry
        // of a clean that met a rebuilt one from its acks
        IPASS_MERGE: begin
          mnt_wbb_merged_t4 = 1'b1;
          if (ipass_hit && ev_pass_rebuild_t4) begin
            mnt_dir_wr_t4 = 1'b1;
            mnt_dir_row_t4[way*DIR_ENTRY_W+DIR_PRES_LSB+:NUM_CORES] = way_pres & ~clean_gone;
            mnt_dir_row_t4[way*DIR_ENTRY_W+DIR_EXCL_BIT] = 1'b0;
          end
          if (ipass_hit && ev_pass_merge_data_t4) begin
            mnt_dop_valid_t4 = 1'b1;
            mnt_dop_kind_t4 = DOP_WR_LINE;
            mnt_tag_wr_t4 = 1'b1;
            mnt_dir_wr_t4 = 1'b1;
            mnt_tag_row_t4[way*TAG_ENTRY_W+:TAG_ENTRY_W] =
                lt_bank_tag_entry(ev_ipass_addr, ST_M, way_part);
            mnt_dir_row_t4[way*DIR_ENTRY_W+DIR_COPY_LSB+:TAG_ENTRY_W] =
                lt_bank_tag_entry(ev_ipass_addr, ST_M, way_part);
          end
        end

        // Downgrade every core of a rebuilt entry from an MSHR that rebuilds it from the acks.
        // The recovery holds a reserved MSHR. A line held by another operation is left to that
        // operation's own probe round.
        IPASS_DIR: begin
          if (hit_t4 && way_unknown && !held) begin
            mnt_mshr_alloc_t4 = 1'b1;
            mnt_probe_t4 = 1'b1;
            mnt_probe_type_t4 = PRB_DOWNGRADE;
            mnt_dop_valid_t4 = 1'b1;
            mnt_dop_kind_t4 = DOP_RD_MSHR;
          end
        end

        // Turn a cleaned line that is still M into E after its COMP
        default: begin
          mnt_wbb_finish_t4 = 1'b1;
          if (ipass_hit && way_dirty) begin
            mnt_tag_wr_t4 = 1'b1;
            mnt_dir_wr_t4 = 1'b1;
            mnt_tag_row_t4[way*TAG_ENTRY_W+:TAG_ENTRY_W] =
                lt_bank_tag_entry(ev_ipass_addr, ST_E, way_part);
            mnt_dir_row_t4[way*DIR_ENTRY_W+DIR_COPY_LSB+:TAG_ENTRY_W] =
                lt_bank_tag_entry(ev_ipass_addr, ST_E, way_part);
          end
        end
      endcase
    end
  end

endmodule
