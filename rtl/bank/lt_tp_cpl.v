// MSHR completion and snoop pass decision

module lt_tp_cpl (
    cpl_valid_t4,
    snp_valid_t4,
    snp_cpl_t4,
    mshr_t4,
    addr_t4,
    rsp_t4,
    snp_entry_t4,
    snp_type_t4,
    snp_l1_dirty_t4,
    sh_kind_t4,
    sh_core_t4,
    sh_opcode_t4,
    sh_part_t4,
    sh_way_t4,
    sh_probed_t4,
    cpl_pres_t4,
    cpl_unknown_t4,
    cpl_part_t4,
    hit_t4,
    hit_way_t4,
    hit_tag_t4,
    hit_pres_t4,
    hit_excl_t4,
    hit_unknown_t4,
    mshr_hit_t4,
    mshr_hit_state_t4,
    wbb_hit_t4,
    wbb_probing_t4,
    wbb_dirty_t4,
    wbb_clean_t4,
    dir_prior_state,
    mshr_cpl_grant,
    mshr_cpl_respond,
    mshr_cpl_state,
    mshr_cpl_nodata,
    mshr_cpl_refetched,
    cpl_present_t4,
    cs_wr,
    cs_wr_way,
    cs_wr_tag,
    cs_wr_pres,
    cs_wr_excl,
    cs_rsp_release,
    cs_mshr_cpl,
    cs_mshr_snoop_inv,
    cs_plru_touch,
    cs_dop,
    cs_dop_kind,
    cs_dop_way,
    cs_dop_grant,
    cs_dop_respond,
    cs_dop_upgrade,
    cs_dop_dirty,
    cs_dop_idx,
    cs_wbb_snoop,
    cs_wbb_cancel,
    cs_probe,
    cs_probe_cores,
    cs_probe_type,
    cs_snp_probing,
    cs_snp_done,
    cs_snp_result_valid,
    cs_snp_result_code,
    cs_snp_result_state,
    cs_snp_result_data
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the completion and snoop rows use.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  `include "lt_hash.vh"
  `include "lt_entry.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = FTXN_INDEX_W;
  localparam [PRB_ISSUER_W-1:0] MSHR_BASE = ISSUER_MSHR_BASE;
  localparam [PRB_ISSUER_W-1:0] SNP_BASE = ISSUER_SNP_BASE;

  input wire cpl_valid_t4;
  input wire snp_valid_t4;
  input wire snp_cpl_t4;
  input wire [MSHR_W-1:0] mshr_t4;
  input wire [LA_W-1:0] addr_t4;
  input wire rsp_t4;
  input wire [SNP_ENTRY_W-1:0] snp_entry_t4;
  input wire snp_type_t4;
  input wire snp_l1_dirty_t4;
  input wire [MSHR_KIND_W-1:0] sh_kind_t4;
  input wire [CORE_W-1:0] sh_core_t4;
  input wire [REQ_OP_W-1:0] sh_opcode_t4;
  input wire [PART_W-1:0] sh_part_t4;
  input wire [WAY_W-1:0] sh_way_t4;
  input wire [NUM_CORES-1:0] sh_probed_t4;
  input wire [NUM_CORES-1:0] cpl_pres_t4;
  input wire cpl_unknown_t4;
  input wire [PART_W-1:0] cpl_part_t4;
  input wire hit_t4;
  input wire [WAY_W-1:0] hit_way_t4;
  /* verilator lint_off UNUSEDSIGNAL */
  // The snoop rows read the state and partition of the hit entry only.
  input wire [TAG_ENTRY_W-1:0] hit_tag_t4;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NUM_CORES-1:0] hit_pres_t4;
  input wire hit_excl_t4;
  input wire hit_unknown_t4;
  input wire mshr_hit_t4;
  input wire [MSHR_ST_W-1:0] mshr_hit_state_t4;
  input wire wbb_hit_t4;
  input wire wbb_probing_t4;
  input wire wbb_dirty_t4;
  input wire wbb_clean_t4;
  input wire [ISSUERS*NUM_CORES*STATE_W-1:0] dir_prior_state;
  input wire mshr_cpl_grant;
  input wire mshr_cpl_respond;
  input wire [STATE_W-1:0] mshr_cpl_state;
  input wire mshr_cpl_nodata;
  input wire mshr_cpl_refetched;
  output wire cpl_present_t4;

  output reg cs_wr;
  output reg [WAY_W-1:0] cs_wr_way;
  output reg [TAG_ENTRY_W-1:0] cs_wr_tag;
  output reg [NUM_CORES-1:0] cs_wr_pres;
  output reg cs_wr_excl;
  output reg cs_rsp_release;
  output reg cs_mshr_cpl;
  output reg cs_mshr_snoop_inv;
  output reg cs_plru_touch;
  output reg cs_dop;
  output reg [DOP_W-1:0] cs_dop_kind;
  output reg [WAY_W-1:0] cs_dop_way;
  output reg cs_dop_grant;
  output reg cs_dop_respond;
  output reg cs_dop_upgrade;
  output reg cs_dop_dirty;
  output reg [IDX_W-1:0] cs_dop_idx;
  output reg cs_wbb_snoop;
  output reg cs_wbb_cancel;
  output reg cs_probe;
  output reg [NUM_CORES-1:0] cs_probe_cores;
  output reg cs_probe_type;
  output reg cs_snp_probing;
  output reg cs_snp_done;
  output reg cs_snp_result_valid;
  output reg [SNP_RES_W-1:0] cs_snp_result_code;
  output reg cs_snp_result_state;
  output reg cs_snp_result_data;

  // Return the cores whose prior state was I in an issuer's last acks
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

  wire [NUM_CORES-1:0] sh_core_bit = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << sh_core_t4;
  wire [STATE_W-1:0] hit_state = hit_tag_t4[TAG_STATE_LSB+:STATE_W];
  wire [PRB_ISSUER_W-1:0] snoop_issuer = SNP_BASE | {{(PRB_ISSUER_W - SNP_ENTRY_W) {1'b0}}, snp_entry_t4};
  wire [PRB_ISSUER_W-1:0] cpl_issuer = MSHR_BASE | {{(PRB_ISSUER_W - MSHR_W) {1'b0}}, mshr_t4};
  wire [IDX_W-1:0] snoop_idx = {{(IDX_W - SNP_ENTRY_W) {1'b0}}, snp_entry_t4};
  wire [NUM_CORES-1:0] cpl_gone = sh_probed_t4 & gone_cores(cpl_issuer, dir_prior_state);
  wire [NUM_CORES-1:0] snoop_gone = gone_cores(snoop_issuer, dir_prior_state);

  // Keep the listed cores that kept their copy. Of a rebuilt entry only the probed cores count,
  // because a core that the MSHR did not probe was not listed when the MSHR was allocated.
  wire [NUM_CORES-1:0] cpl_kept = cpl_pres_t4 & ~cpl_gone &
      (cpl_unknown_t4 ? sh_probed_t4 : {NUM_CORES{1'b1}});

  // A rebuilt entry does not count as proof that the requester still holds its copy, and neither
  // does an entry rebuilt by a snoop when the MSHR's own probes include the requester
  assign cpl_present_t4 = ((cpl_pres_t4 & sh_core_bit & ~sh_probed_t4) != 0) && !cpl_unknown_t4;

  // A hit-probe UPGRADE whose requester kept its copy is granted without data, unless the line
  // was refetched after a clean-line DBE, which also invalidated that copy.
  wire upgrade_dataless = mshr_cpl_nodata || (!mshr_cpl_refetched &&
      sh_kind_t4 == MSHR_HIT_PROBE && sh_opcode_t4 == OP_UPGRADE && cpl_present_t4);

  // A fill takes the requester's partition, and a line that was hit keeps the one it has
  wire [PART_W-1:0] cpl_owner = (sh_kind_t4 == MSHR_MISS) ? sh_part_t4 : cpl_part_t4;

  // Classify the snoop
  reg snp_answer;
  reg snp_upgrade_inv;
  reg snp_upgrade_rebuild;
  reg snp_probe_holders;
  wire clean_entry = wbb_hit_t4 && wbb_clean_t4;
  wire victim_entry = wbb_hit_t4 && !wbb_clean_t4;

  always @(*) begin
    snp_answer = 1'b0;
    snp_upgrade_inv = 1'b0;
    snp_upgrade_rebuild = 1'b0;
    snp_probe_holders = 1'b0;
    if (snp_cpl_t4) begin
      snp_answer = 1'b1;
    end else if (victim_entry || (clean_entry && wbb_probing_t4)) begin
      snp_answer = 1'b0;
    end else if (mshr_hit_t4) begin
      snp_upgrade_inv = (mshr_hit_state_t4 == MSHR_UPGRADE_WAIT) && hit_t4 &&
          (snp_type_t4 == SNP_INV);
      snp_upgrade_rebuild = (mshr_hit_state_t4 == MSHR_UPGRADE_WAIT) && hit_t4 &&
          (snp_type_t4 == SNP_SHARED) && hit_unknown_t4;
    end else if (hit_t4 && ((snp_type_t4 == SNP_INV && hit_pres_t4 != 0) ||
                            (snp_type_t4 == SNP_SHARED && hit_excl_t4 && hit_pres_t4 != 0))) begin
      snp_probe_holders = 1'b1;
    end else begin
      snp_answer = 1'b1;
    end
  end

  // Decide
  reg l1_dirty;
  reg l2_dirty;

  always @(*) begin
    cs_wr = 1'b0;
    cs_wr_way = hit_way_t4;
    cs_wr_tag = {TAG_ENTRY_W{1'b0}};
    cs_wr_pres = {NUM_CORES{1'b0}};
    cs_wr_excl = 1'b0;
    cs_rsp_release = 1'b0;
    cs_mshr_cpl = 1'b0;
    cs_mshr_snoop_inv = 1'b0;
    cs_plru_touch = 1'b0;
    cs_dop = 1'b0;
    cs_dop_kind = DOP_ACK;
    cs_dop_way = hit_way_t4;
    cs_dop_grant = GRANT_S;
    cs_dop_respond = 1'b0;
    cs_dop_upgrade = 1'b0;
    cs_dop_dirty = 1'b0;
    cs_dop_idx = snoop_idx;
    cs_wbb_snoop = 1'b0;
    cs_wbb_cancel = 1'b0;
    cs_probe = 1'b0;
    cs_probe_cores = hit_pres_t4;
    cs_probe_type = PRB_INVALIDATE;
    cs_snp_probing = 1'b0;
    cs_snp_done = 1'b0;
    cs_snp_result_valid = 1'b0;
    cs_snp_result_code = SNP_RES_DONE;
    cs_snp_result_state = FSRSP_STATE_I;
    cs_snp_result_data = 1'b0;
    l1_dirty = snp_cpl_t4 && snp_l1_dirty_t4;
    l2_dirty = hit_t4 && (hit_state == ST_M);

    // Completion: write the line and its entry, answer the requester
    if (cpl_valid_t4) begin
      cs_mshr_cpl = 1'b1;
      cs_rsp_release = rsp_t4 && !mshr_cpl_respond;
      cs_plru_touch = 1'b1;
      cs_wr = 1'b1;
      cs_wr_way = sh_way_t4;
      cs_wr_tag = lt_bank_tag_entry(addr_t4, mshr_cpl_state, cpl_owner);
      cs_wr_pres = sh_core_bit;
      cs_wr_excl = 1'b1;
      if (sh_opcode_t4 == OP_RD_SHARED && mshr_cpl_grant != GRANT_E) begin
        cs_wr_excl = 1'b0;
        if (sh_kind_t4 != MSHR_MISS && !mshr_cpl_refetched) begin
          cs_wr_pres = cpl_kept | sh_core_bit;
        end
      end else if (sh_opcode_t4 == OP_WRITE_PARTIAL || sh_opcode_t4 == OP_FILL) begin
        cs_wr_pres = {NUM_CORES{1'b0}};
        cs_wr_excl = 1'b0;
      end else if (sh_opcode_t4 == OP_EVICT || sh_opcode_t4 == OP_WRITE_BACK) begin
        cs_wr_pres = mshr_cpl_refetched ? {NUM_CORES{1'b0}} : (cpl_kept & ~sh_core_bit);
        cs_wr_excl = 1'b0;
      end else if (sh_opcode_t4 == OP_DIR_RECOVER) begin
        cs_wr_pres = mshr_cpl_refetched ? {NUM_CORES{1'b0}} : cpl_kept;
        cs_wr_excl = 1'b0;
      end
      cs_dop = 1'b1;
      cs_dop_kind = DOP_WR_LINE;
      cs_dop_way = sh_way_t4;
      cs_dop_grant = mshr_cpl_grant;
      cs_dop_respond = mshr_cpl_respond && !upgrade_dataless;
      cs_dop_upgrade = mshr_cpl_respond && upgrade_dataless;
      cs_dop_idx = {{(IDX_W - MSHR_W) {1'b0}}, mshr_t4};
      cs_dop_dirty = (mshr_cpl_state == ST_M);
    end

    if (snp_valid_t4) begin
      cs_snp_done   = snp_cpl_t4;

      // A snoop that finds a clean in flight takes the line over from it
      cs_wbb_cancel = clean_entry && (snp_cpl_t4 || !wbb_probing_t4);

      // Victim in the WBB
      if (!snp_cpl_t4 && victim_entry) begin
        cs_snp_result_valid = 1'b1;
        if (wbb_probing_t4) begin
          cs_snp_result_code = SNP_RES_RETRY;
        end else begin
          cs_snp_result_data = wbb_dirty_t4;
          cs_wbb_snoop = wbb_dirty_t4;
        end
      end
      if (!snp_cpl_t4 && clean_entry && wbb_probing_t4) begin
        cs_snp_result_valid = 1'b1;
        cs_snp_result_code  = SNP_RES_RETRY;
      end

      // Line held by an MSHR
      if (!snp_cpl_t4 && !wbb_hit_t4 && mshr_hit_t4 || !snp_cpl_t4 && clean_entry &&
          !wbb_probing_t4 && mshr_hit_t4) begin
        cs_snp_result_valid = 1'b1;
        if (mshr_hit_state_t4 == MSHR_UPGRADE_WAIT) begin
          if (snp_upgrade_rebuild) begin
            // Downgrade every core of a rebuilt entry and answer S at the snoop's own completion,
            // which writes the entry from the acks. The S copy and the MSHR are left as they are.
            cs_snp_result_code = SNP_RES_PROBING;
            cs_snp_probing = 1'b1;
            cs_probe = 1'b1;
            cs_probe_type = PRB_DOWNGRADE;
          end else if (!snp_upgrade_inv) begin
            cs_snp_result_state = (hit_t4 && snp_type_t4 == SNP_SHARED) ? FSRSP_STATE_S :
                FSRSP_STATE_I;
          end else begin
            cs_mshr_snoop_inv = 1'b1;
            cs_wr = 1'b1;
            if (hit_pres_t4 != 0) begin
              cs_snp_result_code = SNP_RES_PROBING;
              cs_snp_probing = 1'b1;
              cs_probe = 1'b1;
            end
          end
        end else if (mshr_hit_state_t4 != MSHR_WAIT_FABRIC) begin
          cs_snp_result_code = SNP_RES_RETRY;
        end
      end

      // Probe the L1 holders first
      if (snp_probe_holders) begin
        cs_snp_result_valid = 1'b1;
        cs_snp_result_code = SNP_RES_PROBING;
        cs_snp_probing = 1'b1;
        cs_probe = 1'b1;
        cs_probe_type = (snp_type_t4 == SNP_INV) ? PRB_INVALIDATE : PRB_DOWNGRADE;
      end

      // Answer from the tag array
      if (snp_answer) begin
        cs_snp_result_valid = 1'b1;
        cs_snp_result_data  = l1_dirty || l2_dirty;
        if (snp_type_t4 == SNP_INV) begin
          cs_wr = hit_t4;
          if (l2_dirty && !l1_dirty) begin
            cs_dop = 1'b1;
            cs_dop_kind = DOP_RD_SNOOP;
          end
        end else begin
          cs_snp_result_state = hit_t4 ? FSRSP_STATE_S : FSRSP_STATE_I;
          if (hit_t4) begin
            cs_wr = 1'b1;
            cs_wr_tag = lt_bank_tag_entry(addr_t4, ST_S, hit_tag_t4[TAG_PART_LSB+:PART_W]);
            cs_wr_pres = snp_cpl_t4 ? (hit_pres_t4 & ~snoop_gone) : hit_pres_t4;
          end
          if (l1_dirty && hit_t4) begin
            cs_dop = 1'b1;
            cs_dop_kind = DOP_WR_LINE;
          end else if (l2_dirty) begin
            cs_dop = 1'b1;
            cs_dop_kind = DOP_RD_SNOOP;
          end
        end
      end
    end
  end

endmodule
