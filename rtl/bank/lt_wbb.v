// Writeback buffer

module lt_wbb (
    clk,
    rst_n,
    tp_cam_addr_t1,
    ev_cam_hit_t1,
    ev_free_any,
    ev_free_idx,
    ev_probing,
    ev_dirty,
    ev_probe_done,
    ev_release_pulse,
    ev_release_external,
    tp_wbb_alloc_t4,
    tp_wbb_alloc_idx_t4,
    tp_wbb_alloc_addr_t4,
    tp_wbb_alloc_dirty_t4,
    tp_wbb_alloc_drop_t4,
    tp_wbb_alloc_probe_cores_t4,
    tp_wbb_alloc_kind_t4,
    tp_wbb_alloc_way_t4,
    tp_wbb_alloc_mnt_t4,
    tp_wbb_alloc_rebuild_t4,
    tp_wbb_snoop_t4,
    tp_wbb_snoop_idx_t4,
    tp_wbb_snoop_entry_t4,
    tp_wbb_snoop_type_t4,
    tp_wbb_cancel_t4,
    tp_wbb_cancel_idx_t4,
    tp_wbb_merged_t4,
    tp_wbb_finish_t4,
    tp_wbb_pass_idx_t4,
    ev_pass_data_t4,
    ev_pass_poison_t4,
    ev_pass_rebuild_t4,
    ev_pass_merge_data_t4,
    ev_pass_valid,
    ev_pass_ready,
    ev_pass_finish,
    ev_pass_idx,
    ev_pass_addr,
    ev_clean,
    ev_clean_addr,
    ev_clean_way,
    ev_clean_wake,
    ev_mnt_pending,
    ev_mnt_wb_sent,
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
    bk_data_sent_valid,
    bk_data_sent_entry,
    ev_prot_err
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the WBB uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [LA_W-1:0] tp_cam_addr_t1;
  output wire [WBB_ENTRIES-1:0] ev_cam_hit_t1;
  output wire ev_free_any;
  output reg [WBB_IDX_W-1:0] ev_free_idx;
  output wire [WBB_ENTRIES-1:0] ev_probing;
  output wire [WBB_ENTRIES-1:0] ev_dirty;
  output wire [WBB_ENTRIES-1:0] ev_probe_done;
  output wire [WBB_ENTRIES-1:0] ev_release_pulse;
  output wire [WBB_ENTRIES-1:0] ev_release_external;
  input wire tp_wbb_alloc_t4;
  input wire [WBB_IDX_W-1:0] tp_wbb_alloc_idx_t4;
  input wire [LA_W-1:0] tp_wbb_alloc_addr_t4;
  input wire tp_wbb_alloc_dirty_t4;
  input wire tp_wbb_alloc_drop_t4;
  input wire [NUM_CORES-1:0] tp_wbb_alloc_probe_cores_t4;
  input wire [WBB_KIND_W-1:0] tp_wbb_alloc_kind_t4;
  input wire [WAY_W-1:0] tp_wbb_alloc_way_t4;
  input wire tp_wbb_alloc_mnt_t4;
  input wire tp_wbb_alloc_rebuild_t4;
  input wire tp_wbb_snoop_t4;
  input wire [WBB_IDX_W-1:0] tp_wbb_snoop_idx_t4;
  input wire [SNP_ENTRY_W-1:0] tp_wbb_snoop_entry_t4;
  /* verilator lint_off UNUSEDSIGNAL */
  // A victim in the buffer answers I to both snoop types, so the type is not needed here.
  input wire tp_wbb_snoop_type_t4;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire tp_wbb_cancel_t4;
  input wire [WBB_IDX_W-1:0] tp_wbb_cancel_idx_t4;
  input wire tp_wbb_merged_t4;
  input wire tp_wbb_finish_t4;
  input wire [WBB_IDX_W-1:0] tp_wbb_pass_idx_t4;
  output wire [LINE_W-1:0] ev_pass_data_t4;
  output wire [LINE_WORDS-1:0] ev_pass_poison_t4;
  output wire ev_pass_rebuild_t4;
  output wire ev_pass_merge_data_t4;
  output reg ev_pass_valid;
  input wire ev_pass_ready;
  output reg ev_pass_finish;
  output reg [WBB_IDX_W-1:0] ev_pass_idx;
  output wire [LA_W-1:0] ev_pass_addr;
  output wire [WBB_ENTRIES-1:0] ev_clean;
  output wire [WBB_ENTRIES*LA_W-1:0] ev_clean_addr;
  output wire [WBB_ENTRIES*WAY_W-1:0] ev_clean_way;
  output wire ev_clean_wake;
  output wire ev_mnt_pending;
  output wire ev_mnt_wb_sent;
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
  input wire bk_data_sent_valid;
  input wire [WBB_IDX_W-1:0] bk_data_sent_entry;
  output wire [PROT_ERR_W-1:0] ev_prot_err;

  // Entry state
  reg [WBB_ENTRIES-1:0] valid_q;
  reg [WBB_ENTRIES-1:0] dirty_q;
  reg [WBB_ENTRIES-1:0] clean_op_q;
  reg [WBB_ENTRIES-1:0] l2_wait_q;
  reg [WBB_ENTRIES-1:0] probing_q;
  reg [WBB_ENTRIES-1:0] l1_data_q;
  reg [WBB_ENTRIES-1:0] sent_q;
  reg [WBB_ENTRIES-1:0] data_sent_q;
  reg [WBB_ENTRIES-1:0] comp_q;
  reg [WBB_ENTRIES-1:0] cancel_q;
  reg [WBB_ENTRIES-1:0] snoop_q;
  reg [WBB_ENTRIES-1:0] mnt_q;
  reg [WBB_ENTRIES-1:0] merge_q;
  reg [WBB_ENTRIES-1:0] finish_q;
  reg [WBB_ENTRIES-1:0] pass_q;
  reg [WBB_ENTRIES-1:0] rebuild_q;
  reg [WAY_W-1:0] way_q[0:WBB_ENTRIES-1];
  reg [SNP_ENTRY_W-1:0] snoop_entry_q[0:WBB_ENTRIES-1];
  reg [LA_W-1:0] addr_q[0:WBB_ENTRIES-1];
  reg [LINE_W-1:0] data_q[0:WBB_ENTRIES-1];
  reg [LINE_WORDS-1:0] poison_q[0:WBB_ENTRIES-1];

  // Output registers of the two send channels
  reg wb_busy_q;
  reg [WBB_IDX_W-1:0] wb_idx_q;
  reg snp_busy_q;
  reg [WBB_IDX_W-1:0] snp_idx_q;

  wire [WBB_ENTRIES-1:0] collected = valid_q & ~l2_wait_q & ~probing_q;
  wire [WBB_ENTRIES-1:0] pass_req;
  wire [WBB_ENTRIES-1:0] presenting;
  wire [WBB_ENTRIES-1:0] snoop_now;
  wire [WBB_ENTRIES-1:0] cancel_now;
  wire [WBB_ENTRIES-1:0] wb_req = collected & dirty_q & ~sent_q & ~cancel_q & ~presenting &
      ~snoop_now & ~cancel_now;
  wire [WBB_ENTRIES-1:0] snp_req;
  wire [WBB_ENTRIES-1:0] release_now;
  wire [WBB_ENTRIES-1:0] wb_grant;
  wire wb_done = wb_busy_q && bk_wb_ready;
  wire snp_done = snp_busy_q && dat_ev_snp_ready;

  // Find the lowest free entry
  integer scan;

  always @* begin
    ev_free_idx = {WBB_IDX_W{1'b0}};
    for (scan = WBB_ENTRIES - 1; scan >= 0; scan = scan - 1) begin
      if (!valid_q[scan]) ev_free_idx = scan[WBB_IDX_W-1:0];
    end
  end

  assign ev_free_any = (valid_q != {WBB_ENTRIES{1'b1}});

  // Pick the next WRITE_BACK or WRITE_CLEAN round robin
  lt_rr_arb #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .NUM_REQ(WBB_ENTRIES)
  ) u_wb_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(wb_req),
      .accept(!wb_busy_q),
      .grant(wb_grant)
  );

  reg [WBB_IDX_W-1:0] wb_pick;
  reg [WBB_IDX_W-1:0] snp_pick;

  always @* begin
    wb_pick  = {WBB_IDX_W{1'b0}};
    snp_pick = {WBB_IDX_W{1'b0}};
    for (scan = WBB_ENTRIES - 1; scan >= 0; scan = scan - 1) begin
      if (wb_grant[scan]) wb_pick = scan[WBB_IDX_W-1:0];
      if (snp_req[scan]) snp_pick = scan[WBB_IDX_W-1:0];
    end
  end

  // Hold the chosen entry on the channel until the fabric takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_busy_q  <= 1'b0;
      wb_idx_q   <= {WBB_IDX_W{1'b0}};
      snp_busy_q <= 1'b0;
      snp_idx_q  <= {WBB_IDX_W{1'b0}};
    end else begin
      if (!wb_busy_q && (wb_req != {WBB_ENTRIES{1'b0}})) begin
        wb_busy_q <= 1'b1;
        wb_idx_q  <= wb_pick;
      end else if (wb_done) begin
        wb_busy_q <= 1'b0;
      end
      if (!snp_busy_q && (snp_req != {WBB_ENTRIES{1'b0}})) begin
        snp_busy_q <= 1'b1;
        snp_idx_q  <= snp_pick;
      end else if (snp_done) begin
        snp_busy_q <= 1'b0;
      end
    end
  end

  assign bk_wb_valid = wb_busy_q;
  assign bk_wb_opcode = clean_op_q[wb_idx_q] ? FOP_WRITE_CLEAN : FOP_WRITE_BACK;
  assign bk_wb_entry = wb_idx_q;
  assign bk_wb_addr = addr_q[wb_idx_q];
  assign bk_wb_data = data_q[wb_idx_q];
  assign bk_wb_poison = poison_q[wb_idx_q];

  assign ev_snp_data_valid = snp_busy_q;
  assign ev_snp_data_entry = snoop_entry_q[snp_idx_q];
  assign ev_snp_data = data_q[snp_idx_q];
  assign ev_snp_data_poison = poison_q[snp_idx_q];

  // Offer the merge and finish passes of cleans, one at a time
  // A pass keeps its entry until its T4, so the address and data below stay put meanwhile.
  wire pass_take = ev_pass_valid && ev_pass_ready;
  wire [WBB_ENTRIES-1:0] pass_taken = pass_take ?
      ({{(WBB_ENTRIES - 1) {1'b0}}, 1'b1} << ev_pass_idx) : {WBB_ENTRIES{1'b0}};
  wire [WBB_ENTRIES-1:0] pass_open = pass_req & ~pass_taken;
  reg [WBB_IDX_W-1:0] pass_pick;

  always @* begin
    pass_pick = {WBB_IDX_W{1'b0}};
    for (scan = WBB_ENTRIES - 1; scan >= 0; scan = scan - 1) begin
      if (pass_open[scan]) pass_pick = scan[WBB_IDX_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_pass_valid  <= 1'b0;
      ev_pass_finish <= 1'b0;
      ev_pass_idx    <= {WBB_IDX_W{1'b0}};
    end else if (!ev_pass_valid || pass_take) begin
      ev_pass_valid  <= (pass_open != {WBB_ENTRIES{1'b0}});
      ev_pass_finish <= !merge_q[pass_pick];
      ev_pass_idx    <= pass_pick;
    end
  end

  assign ev_pass_addr = addr_q[ev_pass_idx];
  assign ev_pass_data_t4 = data_q[tp_wbb_pass_idx_t4];
  assign ev_pass_poison_t4 = poison_q[tp_wbb_pass_idx_t4];
  assign ev_pass_rebuild_t4 = rebuild_q[tp_wbb_pass_idx_t4];
  assign ev_pass_merge_data_t4 = l1_data_q[tp_wbb_pass_idx_t4];
  assign ev_clean_wake = tp_wbb_merged_t4;
  assign ev_mnt_pending = ((valid_q & mnt_q) != {WBB_ENTRIES{1'b0}});
  assign ev_mnt_wb_sent = wb_done && mnt_q[wb_idx_q];

  // Decode COMPs and data-sent notices per entry as they arrive
  // Both are taken one cycle after arrival, from these flops, so that a release by COMP reaches
  // the T4 decision without the fabric unit's wires and entry decode. Delaying the two alike
  // keeps the check of a COMP against the data it completes as it was.
  reg [WBB_ENTRIES-1:0] comp_in_q;
  reg [WBB_ENTRIES-1:0] data_sent_in_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_in_q <= {WBB_ENTRIES{1'b0}};
      data_sent_in_q <= {WBB_ENTRIES{1'b0}};
    end else begin
      comp_in_q <= bk_comp_valid ?
          ({{(WBB_ENTRIES - 1) {1'b0}}, 1'b1} << bk_comp_entry) : {WBB_ENTRIES{1'b0}};
      data_sent_in_q <= bk_data_sent_valid ?
          ({{(WBB_ENTRIES - 1) {1'b0}}, 1'b1} << bk_data_sent_entry) : {WBB_ENTRIES{1'b0}};
    end
  end

  // Flag a COMP for an entry whose data has not left
  wire [WBB_ENTRIES-1:0] comp_match = comp_in_q & valid_q & data_sent_q & ~comp_q;

  assign ev_prot_err = ((comp_in_q != {WBB_ENTRIES{1'b0}}) && (comp_match == {WBB_ENTRIES{1'b0}})) ?
      ({{(PROT_ERR_W - 1) {1'b0}}, 1'b1} << PROT_COMP_NO_ENTRY) : {PROT_ERR_W{1'b0}};

  genvar entry;
  generate
    for (entry = 0; entry < WBB_ENTRIES; entry = entry + 1) begin : g_entry
      localparam [PRB_ISSUER_W-1:0] ISSUER = ISSUER_WBB_BASE + entry;

      wire alloc = tp_wbb_alloc_t4 && (tp_wbb_alloc_idx_t4 == entry);
      wire victim = dat_victim_valid && (dat_victim_idx == entry) && valid_q[entry];
      wire comp = comp_match[entry];
      wire data_sent = data_sent_in_q[entry] && valid_q[entry];
      wire snoop = tp_wbb_snoop_t4 && (tp_wbb_snoop_idx_t4 == entry) && valid_q[entry];
      wire cancel = tp_wbb_cancel_t4 && (tp_wbb_cancel_idx_t4 == entry) && valid_q[entry];
      wire merged = tp_wbb_merged_t4 && (tp_wbb_pass_idx_t4 == entry);
      wire finished = tp_wbb_finish_t4 && (tp_wbb_pass_idx_t4 == entry) && valid_q[entry];

      assign snoop_now[entry]  = snoop;
      assign cancel_now[entry] = cancel;
      reg l1_hit;
      reg [LINE_W-1:0] l1_data;
      reg [LINE_WORDS-1:0] l1_poison;
      integer core;

      // Take L1 dirty data from this entry's probe acks
      always @* begin
        l1_hit = 1'b0;
        l1_data = dir_pack_data[LINE_W-1:0];
        l1_poison = dir_pack_poison[LINE_WORDS-1:0];
        for (core = NUM_CORES - 1; core >= 0; core = core - 1) begin
          if (dir_pack_valid[core] && (dir_pack_issuer[core*PRB_ISSUER_W+:PRB_ISSUER_W] == ISSUER) &&
              (dir_pack_state[core*STATE_W+:STATE_W] == ST_M)) begin
            l1_hit = 1'b1;
            l1_data = dir_pack_data[core*LINE_W+:LINE_W];
            l1_poison = dir_pack_poison[core*LINE_WORDS+:LINE_WORDS];
          end
        end
      end

      wire l1_take = l1_hit && valid_q[entry];

      // Free the entry once nothing is owed for it
      // A clean line leaves when its L1 copies are gone. A sent line leaves at COMP, and a
      // cancelled one once its snoop data has gone. The tag pipeline drops its WBB match for
      // an entry released in the same cycle, so a snoop never meets a release. A clean keeps
      // its line locked after COMP until its finish pass has turned M into E, and one that
      // rebuilds a directory entry keeps it until its merge pass has written the entry.
      wire owes_snoop = snoop_q[entry] && !(snp_done && (snp_idx_q == entry));
      wire release_ok = valid_q[entry] && !owes_snoop;
      wire release_external = release_ok &&
          ((collected[entry] && !dirty_q[entry] && !merge_q[entry]) || cancel_q[entry] ||
           (!clean_op_q[entry] && (comp_q[entry] || comp)));
      assign release_now[entry] = release_external || (release_ok && finished);
      assign pass_req[entry] = valid_q[entry] && !pass_q[entry] &&
          ((merge_q[entry] && collected[entry]) || finish_q[entry]);

      assign presenting[entry] = wb_busy_q && (wb_idx_q == entry);
      assign snp_req[entry] = snoop_q[entry] && collected[entry] &&
          !(snp_busy_q && (snp_idx_q == entry));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[entry] <= 1'b0;
          dirty_q[entry] <= 1'b0;
          clean_op_q[entry] <= 1'b0;
          l2_wait_q[entry] <= 1'b0;
          probing_q[entry] <= 1'b0;
          l1_data_q[entry] <= 1'b0;
          sent_q[entry] <= 1'b0;
          data_sent_q[entry] <= 1'b0;
          comp_q[entry] <= 1'b0;
          cancel_q[entry] <= 1'b0;
          snoop_q[entry] <= 1'b0;
          mnt_q[entry] <= 1'b0;
          merge_q[entry] <= 1'b0;
          finish_q[entry] <= 1'b0;
          pass_q[entry] <= 1'b0;
          rebuild_q[entry] <= 1'b0;
        end else if (alloc) begin
          valid_q[entry] <= 1'b1;
          dirty_q[entry] <= tp_wbb_alloc_dirty_t4 && !tp_wbb_alloc_drop_t4;
          clean_op_q[entry] <= (tp_wbb_alloc_kind_t4 == WBB_CLEAN);
          l2_wait_q[entry] <= !tp_wbb_alloc_drop_t4;
          probing_q[entry] <= (tp_wbb_alloc_probe_cores_t4 != {NUM_CORES{1'b0}});
          l1_data_q[entry] <= 1'b0;
          sent_q[entry] <= 1'b0;
          data_sent_q[entry] <= 1'b0;
          comp_q[entry] <= 1'b0;
          cancel_q[entry] <= 1'b0;
          snoop_q[entry] <= 1'b0;
          mnt_q[entry] <= tp_wbb_alloc_mnt_t4;
          merge_q[entry] <= tp_wbb_alloc_rebuild_t4;
          rebuild_q[entry] <= tp_wbb_alloc_rebuild_t4;
          finish_q[entry] <= 1'b0;
          pass_q[entry] <= 1'b0;
        end else if (release_now[entry]) begin
          valid_q[entry]   <= 1'b0;
          probing_q[entry] <= 1'b0;
          l2_wait_q[entry] <= 1'b0;
          snoop_q[entry]   <= 1'b0;
          mnt_q[entry]     <= 1'b0;
          merge_q[entry]   <= 1'b0;
          finish_q[entry]  <= 1'b0;
          pass_q[entry]    <= 1'b0;
        end else begin
          if (victim) l2_wait_q[entry] <= 1'b0;
          if (l1_take) begin
            l1_data_q[entry] <= 1'b1;
            dirty_q[entry]   <= 1'b1;
            if (clean_op_q[entry]) merge_q[entry] <= 1'b1;
          end
          if (dir_probe_done[ISSUER]) probing_q[entry] <= 1'b0;
          if (wb_done && (wb_idx_q == entry)) sent_q[entry] <= 1'b1;
          if (data_sent) data_sent_q[entry] <= 1'b1;
          if (comp) comp_q[entry] <= 1'b1;
          if (comp && clean_op_q[entry]) finish_q[entry] <= 1'b1;

          // Track the merge and finish passes of a clean
          if (pass_taken[entry]) pass_q[entry] <= 1'b1;
          if (merged) begin
            merge_q[entry] <= 1'b0;
            pass_q[entry]  <= 1'b0;
          end
          if (cancel && !sent_q[entry] && !presenting[entry]) cancel_q[entry] <= 1'b1;

          // Answer a snoop from the buffer and withdraw a write not yet offered
          if (snoop) begin
            snoop_q[entry] <= 1'b1;
            if (!sent_q[entry] && !presenting[entry]) cancel_q[entry] <= 1'b1;
          end
          if (snp_done && (snp_idx_q == entry)) snoop_q[entry] <= 1'b0;
        end
      end

      // Keep L1 dirty data over L2 data whatever the order of arrival
      always @(posedge clk) begin
        if (alloc) begin
          addr_q[entry] <= tp_wbb_alloc_addr_t4;
          way_q[entry]  <= tp_wbb_alloc_way_t4;
        end
        if (snoop) snoop_entry_q[entry] <= tp_wbb_snoop_entry_t4;
        if (l1_take) begin
          data_q[entry]   <= l1_data;
          poison_q[entry] <= l1_poison;
        end else if (victim && !l1_data_q[entry]) begin
          data_q[entry]   <= dat_victim_data;
          poison_q[entry] <= dat_victim_poison;
        end
      end

      assign ev_cam_hit_t1[entry] = valid_q[entry] && (addr_q[entry] == tp_cam_addr_t1);
      assign ev_probing[entry] = valid_q[entry] && (probing_q[entry] || merge_q[entry]);
      assign ev_dirty[entry] = valid_q[entry] && dirty_q[entry];
      assign ev_probe_done[entry] = !(valid_q[entry] && probing_q[entry]);
      assign ev_release_pulse[entry] = release_now[entry];
      assign ev_release_external[entry] = release_external;
      assign ev_clean[entry] = valid_q[entry] && clean_op_q[entry];
      assign ev_clean_addr[entry*LA_W+:LA_W] = addr_q[entry];
      assign ev_clean_way[entry*WAY_W+:WAY_W] = way_q[entry];
    end
  endgenerate

endmodule
