// Bank eviction unit

module lt_evict (
    clk,
    rst_n,
    tp_init_valid,
    tp_init_set,
    tp_rd_en_t1,
    tp_rd_set_t1,
    tp_valid_ways_t3,
    tp_locked_ways_t3,
    tp_alloc_mask_t3,
    ev_victim_way_t3,
    ev_victim_ok_t3,
    tp_plru_touch_t4,
    tp_plru_set_t4,
    tp_plru_way_t4,
    tp_cam_addr_t1,
    ev_cam_hit_t1,
    ev_free_any,
    ev_free_idx,
    ev_probing,
    ev_dirty,
    ev_probe_done,
    ev_release_pulse,
    tp_wbb_alloc_t4,
    tp_wbb_alloc_idx_t4,
    tp_wbb_alloc_addr_t4,
    tp_wbb_alloc_dirty_t4,
    tp_wbb_alloc_drop_t4,
    tp_wbb_alloc_probe_cores_t4,
    tp_wbb_alloc_kind_t4,
    tp_wbb_snoop_t4,
    tp_wbb_snoop_idx_t4,
    tp_wbb_snoop_entry_t4,
    tp_wbb_snoop_type_t4,
    dir_pack_valid,
    dir_pack_issuer,
    dir_pack_state,
    dir_pack_data,
    dir_pack_poison,
    dir_probe_done,
    dat_victim_valid,
    dat_victim_idx,
    dat_victim_data,
    dat_victim_poison,
    ev_snp_data_valid,
    ev_snp_data_entry,
    ev_snp_data,
    ev_snp_data_poison,
    dat_ev_snp_ready,
    bk_wb_valid,
    bk_wb_ready,
    bk_wb_opcode,
    bk_wb_entry,
    bk_wb_addr,
    bk_wb_data,
    bk_wb_poison,
    bk_comp_valid,
    bk_comp_entry,
    ev_prot_err,
    ev_err_valid,
    ev_err_class,
    ev_err_set,
    ev_err_syndrome
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // Every bank unit takes its bank number, and the eviction unit has no use for it.
  parameter BANK_ID = 0;
  /* verilator lint_on UNUSEDPARAM */

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the eviction unit uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SYNDROME_W = 8;

  input wire clk;
  input wire rst_n;
  input wire tp_init_valid;
  input wire [SET_W-1:0] tp_init_set;
  input wire tp_rd_en_t1;
  input wire [SET_W-1:0] tp_rd_set_t1;
  input wire [NUM_WAYS-1:0] tp_valid_ways_t3;
  input wire [NUM_WAYS-1:0] tp_locked_ways_t3;
  input wire [NUM_WAYS-1:0] tp_alloc_mask_t3;
  output wire [WAY_W-1:0] ev_victim_way_t3;
  output wire ev_victim_ok_t3;
  input wire tp_plru_touch_t4;
  input wire [SET_W-1:0] tp_plru_set_t4;
  input wire [WAY_W-1:0] tp_plru_way_t4;
  input wire [LA_W-1:0] tp_cam_addr_t1;
  output wire [WBB_ENTRIES-1:0] ev_cam_hit_t1;
  output wire ev_free_any;
  output wire [WBB_IDX_W-1:0] ev_free_idx;
  output wire [WBB_ENTRIES-1:0] ev_probing;
  output wire [WBB_ENTRIES-1:0] ev_dirty;
  output wire [WBB_ENTRIES-1:0] ev_probe_done;
  output wire [WBB_ENTRIES-1:0] ev_release_pulse;
  input wire tp_wbb_alloc_t4;
  input wire [WBB_IDX_W-1:0] tp_wbb_alloc_idx_t4;
  input wire [LA_W-1:0] tp_wbb_alloc_addr_t4;
  input wire tp_wbb_alloc_dirty_t4;
  input wire tp_wbb_alloc_drop_t4;
  input wire [NUM_CORES-1:0] tp_wbb_alloc_probe_cores_t4;
  input wire [WBB_KIND_W-1:0] tp_wbb_alloc_kind_t4;
  input wire tp_wbb_snoop_t4;
  input wire [WBB_IDX_W-1:0] tp_wbb_snoop_idx_t4;
  input wire [SNP_ENTRY_W-1:0] tp_wbb_snoop_entry_t4;
  input wire tp_wbb_snoop_type_t4;
  input wire [NUM_CORES-1:0] dir_pack_valid;
  input wire [NUM_CORES*PRB_ISSUER_W-1:0] dir_pack_issuer;
  input wire [NUM_CORES*STATE_W-1:0] dir_pack_state;
  input wire [NUM_CORES*LINE_W-1:0] dir_pack_data;
  input wire [NUM_CORES*LINE_WORDS-1:0] dir_pack_poison;
  input wire [ISSUERS-1:0] dir_probe_done;
  input wire dat_victim_valid;
  input wire [WBB_IDX_W-1:0] dat_victim_idx;
  input wire [LINE_W-1:0] dat_victim_data;
  input wire [LINE_WORDS-1:0] dat_victim_poison;
  output wire ev_snp_data_valid;
  output wire [SNP_ENTRY_W-1:0] ev_snp_data_entry;
  output wire [LINE_W-1:0] ev_snp_data;
  output wire [LINE_WORDS-1:0] ev_snp_data_poison;
  input wire dat_ev_snp_ready;
  output wire bk_wb_valid;
  input wire bk_wb_ready;
  output wire [FREQ_OP_W-1:0] bk_wb_opcode;
  output wire [WBB_IDX_W-1:0] bk_wb_entry;
  output wire [LA_W-1:0] bk_wb_addr;
  output wire [LINE_W-1:0] bk_wb_data;
  output wire [LINE_WORDS-1:0] bk_wb_poison;
  input wire bk_comp_valid;
  input wire [WBB_IDX_W-1:0] bk_comp_entry;
  output wire [PROT_ERR_W-1:0] ev_prot_err;
  output wire ev_err_valid;
  output wire [ERR_CLASS_W-1:0] ev_err_class;
  output wire [SET_W-1:0] ev_err_set;
  output wire [SYNDROME_W-1:0] ev_err_syndrome;

  // Replacement state and victim choice
  lt_plru #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_plru (
      .clk(clk),
      .rst_n(rst_n),
      .tp_init_valid(tp_init_valid),
      .tp_init_set(tp_init_set),
      .tp_rd_en_t1(tp_rd_en_t1),
      .tp_rd_set_t1(tp_rd_set_t1),
      .tp_valid_ways_t3(tp_valid_ways_t3),
      .tp_locked_ways_t3(tp_locked_ways_t3),
      .tp_alloc_mask_t3(tp_alloc_mask_t3),
      .ev_victim_way_t3(ev_victim_way_t3),
      .ev_victim_ok_t3(ev_victim_ok_t3),
      .tp_plru_touch_t4(tp_plru_touch_t4),
      .tp_plru_set_t4(tp_plru_set_t4),
      .tp_plru_way_t4(tp_plru_way_t4),
      .ev_err_valid(ev_err_valid),
      .ev_err_class(ev_err_class),
      .ev_err_set(ev_err_set),
      .ev_err_syndrome(ev_err_syndrome)
  );

  // Writeback buffer
  lt_wbb #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_wbb (
      .clk(clk),
      .rst_n(rst_n),
      .tp_cam_addr_t1(tp_cam_addr_t1),
      .ev_cam_hit_t1(ev_cam_hit_t1),
      .ev_free_any(ev_free_any),
      .ev_free_idx(ev_free_idx),
      .ev_probing(ev_probing),
      .ev_dirty(ev_dirty),
      .ev_probe_done(ev_probe_done),
      .ev_release_pulse(ev_release_pulse),
      .tp_wbb_alloc_t4(tp_wbb_alloc_t4),
      .tp_wbb_alloc_idx_t4(tp_wbb_alloc_idx_t4),
      .tp_wbb_alloc_addr_t4(tp_wbb_alloc_addr_t4),
      .tp_wbb_alloc_dirty_t4(tp_wbb_alloc_dirty_t4),
      .tp_wbb_alloc_drop_t4(tp_wbb_alloc_drop_t4),
      .tp_wbb_alloc_probe_cores_t4(tp_wbb_alloc_probe_cores_t4),
      .tp_wbb_alloc_kind_t4(tp_wbb_alloc_kind_t4),
      .tp_wbb_snoop_t4(tp_wbb_snoop_t4),
      .tp_wbb_snoop_idx_t4(tp_wbb_snoop_idx_t4),
      .tp_wbb_snoop_entry_t4(tp_wbb_snoop_entry_t4),
      .tp_wbb_snoop_type_t4(tp_wbb_snoop_type_t4),
      .dir_pack_valid(dir_pack_valid),
      .dir_pack_issuer(dir_pack_issuer),
      .dir_pack_state(dir_pack_state),
      .dir_pack_data(dir_pack_data),
      .dir_pack_poison(dir_pack_poison),
      .dir_probe_done(dir_probe_done),
      .dat_victim_valid(dat_victim_valid),
      .dat_victim_idx(dat_victim_idx),
      .dat_victim_data(dat_victim_data),
      .dat_victim_poison(dat_victim_poison),
      .ev_snp_data_valid(ev_snp_data_valid),
      .ev_snp_data_entry(ev_snp_data_entry),
      .ev_snp_data(ev_snp_data),
      .ev_snp_data_poison(ev_snp_data_poison),
      .dat_ev_snp_ready(dat_ev_snp_ready),
      .bk_wb_valid(bk_wb_valid),
      .bk_wb_ready(bk_wb_ready),
      .bk_wb_opcode(bk_wb_opcode),
      .bk_wb_entry(bk_wb_entry),
      .bk_wb_addr(bk_wb_addr),
      .bk_wb_data(bk_wb_data),
      .bk_wb_poison(bk_wb_poison),
      .bk_comp_valid(bk_comp_valid),
      .bk_comp_entry(bk_comp_entry),
      .ev_prot_err(ev_prot_err)
  );

endmodule
