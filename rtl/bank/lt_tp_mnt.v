// Maintenance and scrub pass decision

module lt_tp_mnt (
    mnt_valid_t4,
    mnt_sub_t4,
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
  /* verilator lint_on UNUSEDPARAM */

  localparam M = MSHRS_PER_BANK;
  localparam IDX_W = FTXN_INDEX_W;
  localparam DAT_FREE_W = lt_index_bits(DQ_DEPTH + 1);
  localparam [PRB_ISSUER_W-1:0] WBB_BASE = ISSUER_WBB_BASE;

  input wire mnt_valid_t4;
  /* verilator lint_off UNUSEDSIGNAL */
  // The present body answers every pass DONE and leaves the set as the shared path corrected it,
  // so the line, lock and buffer inputs are not read yet.
  input wire [MNT_SUB_W-1:0] mnt_sub_t4;
  input wire [MNT_OP_W-1:0] mnt_op_t4;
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
  input wire [WBB_ENTRIES-1:0] ev_probing;
  input wire [WBB_ENTRIES-1:0] ev_dirty;
  input wire [DAT_FREE_W-1:0] dat_free;
  input wire [WBB_ENTRIES-1:0] ev_clean;
  input wire [WBB_ENTRIES*LA_W-1:0] ev_clean_addr;
  input wire [WBB_ENTRIES*WAY_W-1:0] ev_clean_way;
  input wire [IPASS_KIND_W-1:0] ev_ipass_kind;
  input wire [WBB_IDX_W-1:0] ev_ipass_idx;
  input wire [LA_W-1:0] ev_ipass_addr;
  input wire [LINE_W-1:0] ev_pass_data_t4;
  input wire [LINE_WORDS-1:0] ev_pass_poison_t4;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire mnt_tag_wr_t4;
  output wire [NUM_WAYS*TAG_ENTRY_W-1:0] mnt_tag_row_t4;
  output wire mnt_dir_wr_t4;
  output wire [NUM_WAYS*DIR_ENTRY_W-1:0] mnt_dir_row_t4;
  output wire mnt_wbb_alloc_t4;
  output wire [LA_W-1:0] mnt_wbb_addr_t4;
  output wire mnt_wbb_dirty_t4;
  output wire mnt_wbb_drop_t4;
  output wire [NUM_CORES-1:0] mnt_wbb_probe_cores_t4;
  output wire [WBB_KIND_W-1:0] mnt_wbb_kind_t4;
  output wire [WAY_W-1:0] mnt_wbb_way_t4;
  output wire mnt_wbb_mnt_t4;
  output wire mnt_probe_t4;
  output wire [PRB_ISSUER_W-1:0] mnt_probe_issuer_t4;
  output wire [NUM_CORES-1:0] mnt_probe_cores_t4;
  output wire mnt_probe_type_t4;
  output wire mnt_dop_valid_t4;
  output wire [DOP_W-1:0] mnt_dop_kind_t4;
  output wire [WAY_W-1:0] mnt_dop_way_t4;
  output wire [IDX_W-1:0] mnt_dop_idx_t4;
  output wire mnt_dop_dirty_t4;
  output wire mnt_dop_scrub_t4;
  output wire [LINE_W-1:0] mnt_dop_data_t4;
  output wire [LINE_W/8-1:0] mnt_dop_mask_t4;
  output wire [LINE_WORDS-1:0] mnt_dop_poison_t4;
  output wire mnt_ipass_done_t4;
  output wire mnt_wbb_merged_t4;
  output wire mnt_wbb_finish_t4;
  output wire [WBB_IDX_W-1:0] mnt_wbb_pass_idx_t4;
  output wire bk_mnt_res_valid;
  output wire [MNT_RES_W-1:0] bk_mnt_res_code;

  // Rebuild the line address of a way in this set
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the tag field of the entry and the set bits of the address are read.
  function automatic [LA_W-1:0] line_of_way;
    input [TAG_ENTRY_W-1:0] entry;
    input [LA_W-1:0] set_addr;
    reg [LA_W-1:0] upper;
    begin
      upper = {LA_W{1'b0}};
      upper[LA_W-1:BANK_BITS+SET_W] = entry[TAG_TAG_LSB+:TAG_W];
      upper[BANK_BITS+:SET_W] = set_addr[BANK_BITS+:SET_W];
      line_of_way = upper;
      if (BANK_BITS > 0) begin
        line_of_way[BANK_W-1:0] = BANK_ID[BANK_W-1:0] ^ lt_bank_fold(upper);
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Select the entry of the hit way
  reg [TAG_ENTRY_W-1:0] hit_tag;
  integer way;
  always @(*) begin
    hit_tag = {TAG_ENTRY_W{1'b0}};
    for (way = 0; way < NUM_WAYS; way = way + 1) begin
      if (hit_way_t4 == way[WAY_W-1:0]) hit_tag = tag_row_t4[way*TAG_ENTRY_W+:TAG_ENTRY_W];
    end
  end

  // Leave the corrected rows as they are
  assign mnt_tag_wr_t4 = 1'b0;
  assign mnt_tag_row_t4 = tag_row_t4;
  assign mnt_dir_wr_t4 = 1'b0;
  assign mnt_dir_row_t4 = dir_row_t4;

  // Start no writeback, probe or data read
  assign mnt_wbb_alloc_t4 = 1'b0;
  assign mnt_wbb_addr_t4 = line_of_way(hit_tag, addr_t4);
  assign mnt_wbb_dirty_t4 = 1'b0;
  assign mnt_wbb_drop_t4 = 1'b0;
  assign mnt_wbb_probe_cores_t4 = {NUM_CORES{1'b0}};
  assign mnt_wbb_kind_t4 = WBB_CLEAN;
  assign mnt_probe_t4 = 1'b0;
  assign mnt_probe_issuer_t4 = WBB_BASE;
  assign mnt_probe_cores_t4 = {NUM_CORES{1'b0}};
  assign mnt_probe_type_t4 = PRB_INVALIDATE;
  assign mnt_dop_valid_t4 = 1'b0;
  assign mnt_dop_kind_t4 = DOP_ACK;
  assign mnt_dop_way_t4 = mnt_way_t4;
  assign mnt_dop_idx_t4 = {IDX_W{1'b0}};
  assign mnt_dop_dirty_t4 = 1'b0;
  assign mnt_dop_scrub_t4 = 1'b0;
  assign mnt_dop_data_t4 = ev_pass_data_t4;
  assign mnt_dop_mask_t4 = {(LINE_W / 8) {1'b1}};
  assign mnt_dop_poison_t4 = ev_pass_poison_t4;
  assign mnt_wbb_way_t4 = hit_way_t4;
  assign mnt_wbb_mnt_t4 = 1'b0;
  assign mnt_ipass_done_t4 = 1'b0;
  assign mnt_wbb_merged_t4 = 1'b0;
  assign mnt_wbb_finish_t4 = 1'b0;
  assign mnt_wbb_pass_idx_t4 = ev_ipass_idx;

  // Answer every pass
  assign bk_mnt_res_valid = mnt_valid_t4 &&
      (mnt_sub_t4 == MNT_SUB_ADDR || mnt_sub_t4 == MNT_SUB_SET_WAY);
  assign bk_mnt_res_code = MNT_RES_DONE;

endmodule
