// Coherence checker

// The reset is asynchronous in the design and is only sampled here.
/* verilator lint_off SYNCASYNCNET */
// Tracking arrays are written with blocking assignments so that later events
// of the same cycle (a probe after a grant) see the update.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */

module lt_coh_chk #(
    parameter int NUM_CORES = 4,
    parameter int NUM_WAYS = 16,
    parameter int NUM_BANKS = 4,
    parameter int SETS_PER_BANK = 512,
    parameter int MSHRS_PER_BANK = 12,
    parameter int PA_WIDTH = 44,
    parameter int MASK_SETTLE = 64
) (
    clk,
    rst_n,
    core_req_valid,
    core_req_ready,
    core_req_opcode,
    core_req_txn_id,
    core_req_addr,
    core_req_beat,
    core_rsp_valid,
    core_rsp_ready,
    core_rsp_data_valid,
    core_rsp_txn_id,
    core_rsp_grant,
    core_rsp_beat,
    core_rsp_ack_valid,
    core_rsp_ack_txn_id,
    core_prb_valid,
    core_prb_ready,
    core_prb_type,
    core_prb_id,
    core_prb_addr,
    core_pack_valid,
    core_pack_ready,
    core_pack_id,
    core_pack_state,
    core_pack_beat,
    fab_req_valid,
    fab_req_ready,
    fab_req_opcode,
    fab_req_txn_id,
    fab_req_addr,
    fab_snp_valid,
    fab_snp_ready,
    fab_snp_type,
    fab_snp_id,
    fab_snp_addr,
    fab_srsp_valid,
    fab_srsp_ready,
    fab_srsp_kind,
    fab_srsp_id,
    fab_srsp_state,
    fab_dn_valid,
    fab_up_valid,
    fab_up_ready,
    fab_up_data_valid,
    fab_up_resp,
    fab_up_txn_id,
    fab_up_beat,
    fab_up_comp_valid,
    fab_up_comp_txn_id,
    fab_coh_req,
    fab_coh_ack,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pready,
    apb_pslverr
);
  /* verilator lint_off UNUSEDPARAM */
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  `include "lt_regs.vh"
  `include "lt_bounds.vh"

  // Response and snoop bounds of the specification at this configuration
  localparam int PROGRESS_BOUND = lt_request_bound(
      NUM_CORES,
      NUM_BANKS,
      MSHRS_PER_BANK,
      BOUND_PROBE_TAKE,
      BOUND_PROBE_ANSWER,
      BOUND_HOME_READ,
      BOUND_HOME_WRITE
  );
  localparam int SNOOP_BOUND = lt_snoop_bound(
      NUM_BANKS, MSHRS_PER_BANK, BOUND_PROBE_TAKE, BOUND_PROBE_ANSWER, BOUND_FABRIC_STALL
  );
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [NUM_CORES-1:0] core_req_valid;
  input logic [NUM_CORES-1:0] core_req_ready;
  input logic [NUM_CORES*REQ_OP_W-1:0] core_req_opcode;
  input logic [NUM_CORES*TXN_W-1:0] core_req_txn_id;
  input logic [NUM_CORES*LA_W-1:0] core_req_addr;
  input logic [NUM_CORES-1:0] core_req_beat;
  input logic [NUM_CORES-1:0] core_rsp_valid;
  input logic [NUM_CORES-1:0] core_rsp_ready;
  input logic [NUM_CORES-1:0] core_rsp_data_valid;
  input logic [NUM_CORES*TXN_W-1:0] core_rsp_txn_id;
  input logic [NUM_CORES-1:0] core_rsp_grant;
  input logic [NUM_CORES-1:0] core_rsp_beat;
  input logic [NUM_CORES-1:0] core_rsp_ack_valid;
  input logic [NUM_CORES*TXN_W-1:0] core_rsp_ack_txn_id;
  input logic [NUM_CORES-1:0] core_prb_valid;
  input logic [NUM_CORES-1:0] core_prb_ready;
  input logic [NUM_CORES-1:0] core_prb_type;
  input logic [NUM_CORES*PRB_ID_W-1:0] core_prb_id;
  input logic [NUM_CORES*LA_W-1:0] core_prb_addr;
  input logic [NUM_CORES-1:0] core_pack_valid;
  input logic [NUM_CORES-1:0] core_pack_ready;
  input logic [NUM_CORES*PRB_ID_W-1:0] core_pack_id;
  input logic [NUM_CORES*STATE_W-1:0] core_pack_state;
  input logic [NUM_CORES-1:0] core_pack_beat;
  input logic fab_req_valid;
  input logic fab_req_ready;
  input logic [FREQ_OP_W-1:0] fab_req_opcode;
  input logic [FTXN_W-1:0] fab_req_txn_id;
  input logic [LA_W-1:0] fab_req_addr;
  input logic fab_snp_valid;
  input logic fab_snp_ready;
  input logic [FSNP_TYPE_W-1:0] fab_snp_type;
  input logic [SNP_ID_W-1:0] fab_snp_id;
  input logic [LA_W-1:0] fab_snp_addr;
  input logic fab_srsp_valid;
  input logic fab_srsp_ready;
  input logic fab_srsp_kind;
  input logic [FSRSP_ID_W-1:0] fab_srsp_id;
  input logic fab_srsp_state;
  input logic fab_dn_valid;
  input logic fab_up_valid;
  input logic fab_up_ready;
  input logic fab_up_data_valid;
  input logic fab_up_resp;
  input logic [FTXN_W-1:0] fab_up_txn_id;
  input logic fab_up_beat;
  input logic fab_up_comp_valid;
  input logic [FTXN_W-1:0] fab_up_comp_txn_id;
  input logic fab_coh_req;
  input logic fab_coh_ack;
  input logic apb_psel;
  input logic apb_penable;
  input logic apb_pwrite;
  input logic [APB_ADDR_W-1:0] apb_paddr;
  input logic [APB_DATA_W-1:0] apb_pwdata;
  input logic apb_pready;
  input logic apb_pslverr;

  localparam logic [1:0] VIEW_I = 2'd0;
  localparam logic [1:0] VIEW_S = 2'd1;
  localparam logic [1:0] VIEW_E = 2'd2;

  // Line state each L1 must be in, inferred from its port. A silent drop is
  // not visible, so this view may hold a line the L1 has dropped; the L2 still
  // lists that core and must probe it. An invalidate clears the entry at once.
  // A downgrade leaves it in S until its ack, which reports prior state I when
  // the line was dropped, so the entry is then cleared (downgrade_guess).
  logic [1:0] l1_state[bit [63:0]];
  logic probe_open[bit [63:0]];
  logic [LA_W-1:0] probe_addr[bit [63:0]];
  logic downgrade_guess[bit [63:0]];

  // Transactions by core and ID
  logic txn_busy[NUM_CORES][NUM_TXN];
  logic txn_sent[NUM_CORES][NUM_TXN];
  logic txn_beat0[NUM_CORES][NUM_TXN];
  logic [REQ_OP_W-1:0] txn_op[NUM_CORES][NUM_TXN];
  logic [LA_W-1:0] txn_addr[NUM_CORES][NUM_TXN];
  int txn_age[NUM_CORES][NUM_TXN];
  logic rsp_open[NUM_CORES];
  logic [TXN_W-1:0] rsp_open_id[NUM_CORES];

  // Home node view of this L2, as a conforming home node keeps it
  logic [1:0] home_view[bit [63:0]];
  logic [LA_W-1:0] ftxn_addr[bit [7:0]];
  logic ftxn_owner[bit [7:0]];
  logic ftxn_wb[bit [7:0]];
  logic [LA_W-1:0] snoop_addr[bit [7:0]];
  logic snoop_inv[bit [7:0]];
  logic snoop_stash[bit [7:0]];
  int snoop_age[bit [7:0]];

  // Register state seen on APB
  logic part_en;
  logic [31:0] override[NUM_CORES];
  logic [PART_W-1:0] core_part[NUM_CORES];
  logic [NUM_WAYS-1:0] way_enable[NUM_BANKS];
  int since_config;

  logic err_single_writer;
  logic err_home_view;
  logic err_inclusion;
  logic err_one_response;
  logic err_upgrade_ack;
  logic err_probe;
  logic err_progress;
  logic err_snoop_progress;
  logic err_snoop_answer;
  logic err_way_mask;
  logic err_alloc_mask;

  function automatic bit [63:0] key(input int core, input logic [LA_W-1:0] addr);
    key = {core[15:0], {(48 - LA_W) {1'b0}}, addr};
  endfunction

  function automatic logic [1:0] l1_of(input int core, input logic [LA_W-1:0] addr);
    l1_of = l1_state.exists(key(core, addr)) ? l1_state[key(core, addr)] : ST_I;
  endfunction

  function automatic logic [1:0] view_of(input logic [LA_W-1:0] addr);
    view_of = home_view.exists(key(0, addr)) ? home_view[key(0, addr)] : VIEW_I;
  endfunction

  // Return the effective mask that software set for a partition in a bank
  function automatic logic [NUM_WAYS-1:0] mask_of(input int bank, input int part);
    logic [NUM_WAYS-1:0] wanted;
    wanted = override[part][NUM_WAYS-1:0] & way_enable[bank];
    if (part_en && override[part][OVERRIDE_EN_BIT] && wanted != '0) mask_of = wanted;
    else mask_of = way_enable[bank];
  endfunction

  // Check one line over every L1 and the home view
  task automatic check_line(input logic [LA_W-1:0] addr, input string where);
    int owners;
    int holders;
    owners  = 0;
    holders = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (l1_of(core, addr) == ST_E || l1_of(core, addr) == ST_M) owners++;
      if (l1_of(core, addr) != ST_I) holders++;
    end
    if (owners > 1 || (owners == 1 && holders > 1)) begin
      err_single_writer <= 1'b1;
      $error("lt_coh_chk: line %h has a writer and other holders after %s", addr, where);
    end
    if ((owners != 0 && view_of(addr) != VIEW_E) || (holders != 0 && view_of(addr) == VIEW_I)) begin
      err_home_view <= 1'b1;
      $error("lt_coh_chk: L1 copies of line %h exceed the home view after %s", addr, where);
    end
  endtask

  // Follow every channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_state.delete();
      probe_open.delete();
      probe_addr.delete();
      downgrade_guess.delete();
      home_view.delete();
      ftxn_addr.delete();
      ftxn_owner.delete();
      ftxn_wb.delete();
      snoop_addr.delete();
      snoop_inv.delete();
      snoop_stash.delete();
      snoop_age.delete();
      for (int core = 0; core < NUM_CORES; core++) begin
        for (int id = 0; id < NUM_TXN; id++) begin
          txn_busy[core][id]  <= 1'b0;
          txn_sent[core][id]  <= 1'b0;
          txn_beat0[core][id] <= 1'b0;
          txn_age[core][id]   <= 0;
        end
        rsp_open[core]  <= 1'b0;
        override[core]  <= '0;
        core_part[core] <= core[PART_W-1:0];
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) way_enable[bank] <= {NUM_WAYS{1'b1}};
      part_en <= 1'b0;
      since_config <= 0;
      err_single_writer <= 1'b0;
      err_home_view <= 1'b0;
      err_inclusion <= 1'b0;
      err_one_response <= 1'b0;
      err_upgrade_ack <= 1'b0;
      err_probe <= 1'b0;
      err_progress <= 1'b0;
      err_snoop_progress <= 1'b0;
      err_snoop_answer <= 1'b0;
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        logic [TXN_W-1:0] id;
        logic [LA_W-1:0] addr;
        logic [PRB_ID_W-1:0] pid;

        // Age the open transactions
        // A cycle in which the L1 refuses an offered response is its own
        // back-pressure, so it does not count against the L2.
        for (int txn = 0; txn < NUM_TXN; txn++) begin
          if (txn_busy[core][txn] && txn_sent[core][txn] &&
              !(core_rsp_valid[core] && !core_rsp_ready[core])) begin
            txn_age[core][txn] <= txn_age[core][txn] + 1;
            if (txn_age[core][txn] >= PROGRESS_BOUND) begin
              err_progress <= 1'b1;
              $error("lt_coh_chk: core %0d txn %0d open for %0d cycles", core, txn,
                     txn_age[core][txn]);
            end
          end
        end

        // Take a request
        if (core_req_valid[core] && core_req_ready[core]) begin
          id   = core_req_txn_id[core*TXN_W+:TXN_W];
          addr = core_req_addr[core*LA_W+:LA_W];
          if (!(core_req_opcode[core*REQ_OP_W+:REQ_OP_W] == OP_WRITE_BACK && core_req_beat[core])) begin
            txn_busy[core][id] <= 1'b1;
            txn_beat0[core][id] <= 1'b0;
            txn_op[core][id] <= core_req_opcode[core*REQ_OP_W+:REQ_OP_W];
            txn_addr[core][id] <= addr;
            txn_age[core][id] <= 0;
          end
          txn_sent[core][id] <= core_req_opcode[core*REQ_OP_W+:REQ_OP_W] != OP_WRITE_BACK ||
              core_req_beat[core];
          if (core_req_opcode[core*REQ_OP_W+:REQ_OP_W] != OP_UPGRADE)
            l1_state[key(core, addr)] = ST_I;
          downgrade_guess.delete(key(core, addr));
        end

        // Take a data beat
        if (core_rsp_valid[core] && core_rsp_ready[core] && core_rsp_data_valid[core]) begin
          id   = core_rsp_txn_id[core*TXN_W+:TXN_W];
          addr = txn_addr[core][id];
          if (!txn_busy[core][id] || txn_op[core][id] == OP_WRITE_BACK ||
              txn_op[core][id] == OP_EVICT || txn_op[core][id] == OP_WRITE_PARTIAL ||
              core_rsp_beat[core] != txn_beat0[core][id] ||
              (rsp_open[core] && rsp_open_id[core] != id)) begin
            err_one_response <= 1'b1;
            $error("lt_coh_chk: core %0d data beat for txn %0d out of turn", core, id);
          end else if (!core_rsp_beat[core]) begin
            txn_beat0[core][id] <= 1'b1;
            rsp_open[core] <= 1'b1;
            rsp_open_id[core] <= id;
          end else begin
            txn_busy[core][id] <= 1'b0;
            rsp_open[core] <= 1'b0;
            l1_state[key(core, addr)] = core_rsp_grant[core] ? ST_E : ST_S;
            downgrade_guess.delete(key(core, addr));
            check_line(addr, "a grant");
          end
        end

        // Take an ack
        if (core_rsp_valid[core] && core_rsp_ready[core] && core_rsp_ack_valid[core]) begin
          id   = core_rsp_ack_txn_id[core*TXN_W+:TXN_W];
          addr = txn_addr[core][id];
          if (!txn_busy[core][id] || txn_beat0[core][id] || txn_op[core][id] == OP_RD_SHARED ||
              txn_op[core][id] == OP_RD_UNIQUE) begin
            err_one_response <= 1'b1;
            $error("lt_coh_chk: core %0d ack for txn %0d out of turn", core, id);
          end else begin
            txn_busy[core][id] <= 1'b0;
            if (txn_op[core][id] == OP_UPGRADE) begin
              if (l1_of(core, addr) != ST_S) begin
                err_upgrade_ack <= 1'b1;
                $error("lt_coh_chk: core %0d UPGRADE of %h acked without data from I", core, addr);
              end
              l1_state[key(core, addr)] = ST_E;
              downgrade_guess.delete(key(core, addr));
              check_line(addr, "an UPGRADE ack");
            end
          end
        end

        // Take a probe after the response of the same cycle
        if (core_prb_valid[core] && core_prb_ready[core]) begin
          addr = core_prb_addr[core*LA_W+:LA_W];
          pid  = core_prb_id[core*PRB_ID_W+:PRB_ID_W];
          if (probe_open.exists(key(core, addr)) && probe_open[key(core, addr)]) begin
            err_probe <= 1'b1;
            $error("lt_coh_chk: second probe of line %h to core %0d", addr, core);
          end
          probe_open[key(core, addr)] = 1'b1;
          probe_addr[key(core, {{(LA_W-PRB_ID_W) {1'b0}}, pid})] = addr;
          downgrade_guess.delete(key(core, addr));
          if (core_prb_type[core] == PRB_INVALIDATE) begin
            l1_state[key(core, addr)] = ST_I;
          end else if (l1_of(core, addr) != ST_I) begin
            l1_state[key(core, addr)] = ST_S;
            downgrade_guess[key(core, addr)] = 1'b1;
          end
        end

        // Close a probe on its last ack transfer
        if (core_pack_valid[core] && core_pack_ready[core] &&
            (core_pack_state[core*STATE_W+:STATE_W] != ST_M || core_pack_beat[core])) begin
          pid = core_pack_id[core*PRB_ID_W+:PRB_ID_W];
          if (probe_addr.exists(key(core, {{(LA_W - PRB_ID_W) {1'b0}}, pid}))) begin
            addr = probe_addr[key(core, {{(LA_W-PRB_ID_W) {1'b0}}, pid})];
            probe_open[key(core, addr)] = 1'b0;

            // Clear a line that the ack shows was dropped silently
            if (core_pack_state[core*STATE_W+:STATE_W] == ST_I && downgrade_guess.exists(
                    key(core, addr)
                )) begin
              l1_state[key(core, addr)] = ST_I;
            end
            downgrade_guess.delete(key(core, addr));
          end
        end
      end

      // Take a fabric request
      if (fab_req_valid && fab_req_ready) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          if (fab_req_opcode == FOP_READ_SHARED && l1_of(
                  core, fab_req_addr
              ) != ST_I || fab_req_opcode == FOP_READ_UNIQUE && (l1_of(
                  core, fab_req_addr
              ) == ST_E || l1_of(
                  core, fab_req_addr
              ) == ST_M)) begin
            err_inclusion <= 1'b1;
            $error("lt_coh_chk: fabric read of line %h that core %0d still holds", fab_req_addr,
                   core);
          end
        end
        ftxn_addr[{1'b0, fab_req_txn_id}] = fab_req_addr;
        ftxn_wb[{1'b0, fab_req_txn_id}] = fab_req_opcode == FOP_WRITE_BACK;
        ftxn_owner[{1'b0, fab_req_txn_id}] = view_of(fab_req_addr) == VIEW_E;
      end

      // Take fills and COMPs
      if (fab_up_valid && fab_up_ready && fab_up_data_valid && !fab_up_beat && ftxn_addr.exists(
              {1'b0, fab_up_txn_id}
          )) begin
        home_view[key(0, ftxn_addr[{1'b0, fab_up_txn_id}])] = fab_up_resp ? VIEW_E : VIEW_S;
      end
      if (fab_up_valid && fab_up_ready && fab_up_comp_valid && ftxn_addr.exists(
              {1'b0, fab_up_comp_txn_id}
          )) begin
        if (ftxn_wb[{1'b0, fab_up_comp_txn_id}] && ftxn_owner[{1'b0, fab_up_comp_txn_id}]) begin
          home_view[key(0, ftxn_addr[{1'b0, fab_up_comp_txn_id}])] = VIEW_I;
          check_line(ftxn_addr[{1'b0, fab_up_comp_txn_id}], "a WRITE_BACK");
        end
      end

      // Take snoops and their answers
      // A stash grants nothing and takes nothing away, so its answer leaves the home view alone.
      // Type 3 acts as SNP_INV.
      if (fab_snp_valid && fab_snp_ready) begin
        snoop_addr[fab_snp_id]  = fab_snp_addr;
        snoop_inv[fab_snp_id]   = fab_snp_type != FSNP_SHARED && fab_snp_type != FSNP_STASH;
        snoop_stash[fab_snp_id] = fab_snp_type == FSNP_STASH;
        snoop_age[fab_snp_id]   = 0;
      end

      // Age the open snoops
      // A cycle in which a core with an open request to the snooped line refuses an offered
      // response, or a core that holds the snooped line, has an open request to it or an
      // unanswered probe of it refuses an offered probe, is that L1's delay, because the snoop
      // can wait for the completion pass of that request or for a probe of its line queued
      // behind the refused one. Back-pressure from any other core still counts against the L2.
      foreach (snoop_age[id]) begin
        logic l1_delay;
        logic line_open;
        l1_delay = 1'b0;
        for (int core = 0; core < NUM_CORES; core++) begin
          line_open = 1'b0;
          for (int txn = 0; txn < NUM_TXN; txn++) begin
            if (txn_busy[core][txn] && txn_addr[core][txn] == snoop_addr[id]) line_open = 1'b1;
          end
          if (core_rsp_valid[core] && !core_rsp_ready[core] && line_open) l1_delay = 1'b1;
          if (core_prb_valid[core] && !core_prb_ready[core] && (line_open || l1_of(
                  core, snoop_addr[id]
              ) != ST_I || (probe_open.exists(
                  key(core, snoop_addr[id])
              ) && probe_open[key(
                  core, snoop_addr[id]
              )])))
            l1_delay = 1'b1;
        end
        if (!l1_delay) snoop_age[id] = snoop_age[id] + 1;
        if (snoop_age[id] > SNOOP_BOUND) begin
          err_snoop_progress <= 1'b1;
          $error("lt_coh_chk: snoop %0d unanswered for %0d cycles besides L1 back-pressure", id,
                 snoop_age[id]);
        end
      end
      if (fab_srsp_valid && fab_srsp_ready && fab_srsp_kind == FSRSP_SNP_RESP && snoop_addr.exists(
              fab_srsp_id
          )) begin
        if ((snoop_inv[fab_srsp_id] || snoop_stash[fab_srsp_id]) && fab_srsp_state == FSRSP_STATE_S) begin
          err_snoop_answer <= 1'b1;
          $error("lt_coh_chk: SNP_INV or SNP_STASH %0d answered S", fab_srsp_id);
        end
        if (!snoop_stash[fab_srsp_id]) begin
          home_view[key(0, snoop_addr[fab_srsp_id])] = fab_srsp_state ? VIEW_S : VIEW_I;
          check_line(snoop_addr[fab_srsp_id], "a snoop answer");
        end
        snoop_age.delete(fab_srsp_id);
      end

      // Forget every line when the port disconnects
      if (!fab_coh_req) home_view.delete();

      // Follow the partitioning registers
      since_config <= since_config + 1;
      if (apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr) begin
        if (apb_paddr == REG_CTRL) part_en <= apb_pwdata[CTRL_PART_EN];
        for (int part = 0; part < NUM_CORES; part++) begin
          if (apb_paddr == REG_PART_OVERRIDE_BASE + APB_ADDR_W'(part * PART_OVERRIDE_STRIDE)) begin
            override[part] <= apb_pwdata;
          end
          if (apb_paddr == REG_CORE_PART_BASE + APB_ADDR_W'(part * CORE_PART_STRIDE) &&
              apb_pwdata < NUM_CORES) begin
            core_part[part] <= apb_pwdata[PART_W-1:0];
          end
        end
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          // A WAY_ENABLE write while a maintenance command or sweep runs is ignored
          if (apb_paddr == REG_WAY_ENABLE_BASE + APB_ADDR_W'(bank * WAY_ENABLE_STRIDE) &&
              apb_pwdata[NUM_WAYS-1:0] != '0 && !u_maint.mnt_busy) begin
            way_enable[bank] <= apb_pwdata[NUM_WAYS-1:0];
          end
        end
        since_config <= 0;
      end
    end
  end

  // Keep the partition of each request from its acceptance, and the masks the banks saw at T3
  logic [PART_W-1:0] txn_part[NUM_CORES][NUM_TXN];
  logic [NUM_BANKS*NUM_CORES*NUM_WAYS-1:0] eff_mask_t3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        for (int id = 0; id < NUM_TXN; id++) txn_part[core][id] <= '0;
      end
      eff_mask_t3 <= '0;
    end else begin
      eff_mask_t3 <= u_part.part_eff_mask;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (core_req_valid[core] && core_req_ready[core] &&
            !(core_req_opcode[core*REQ_OP_W+:REQ_OP_W] == OP_WRITE_BACK && core_req_beat[core])) begin
          txn_part[core][core_req_txn_id[core*TXN_W+:TXN_W]] <=
              u_csr.csr_core_part[core*PART_W+:PART_W];
        end
      end
    end
  end

  // Check allocations against the masks written by the registers, where a write leaves
  // MASK_SETTLE cycles for allocations already past the mask lookup, and against each
  // partition's effective mask at T3
  logic [NUM_BANKS-1:0] way_mask_miss;
  logic [NUM_BANKS-1:0] alloc_mask_miss;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_alloc
    wire alloc_t4 = g_bank[bank].u_bank.tp_mshr_alloc_t4;
    wire [MSHR_KIND_W-1:0] alloc_kind_t4 = g_bank[bank].u_bank.tp_mshr_alloc_kind_t4;
    wire [WAY_W-1:0] alloc_way_t4 = g_bank[bank].u_bank.tp_mshr_alloc_way_t4;
    wire [CORE_W-1:0] alloc_core_t4 = g_bank[bank].u_bank.tp_mshr_alloc_core_t4;
    wire [TXN_W-1:0] alloc_txn_t4 = g_bank[bank].u_bank.tp_mshr_alloc_txn_t4;

    // Take an internal fill's partition from the fill itself, since it has no core request
    wire alloc_fill_t4 = g_bank[bank].u_bank.tp_mshr_alloc_opcode_t4 == OP_FILL;
    wire [PART_W-1:0] alloc_fill_part_t4 = g_bank[bank].u_bank.tp_mshr_alloc_part_t4;
    wire [PART_W-1:0] alloc_part = alloc_fill_t4 ? alloc_fill_part_t4 : txn_part[alloc_core_t4][alloc_txn_t4];
    wire [PART_W-1:0] alloc_reg_part = alloc_fill_t4 ? alloc_fill_part_t4 : core_part[alloc_core_t4];

    always_comb begin
      way_mask_miss[bank] = alloc_t4 && alloc_kind_t4 == MSHR_MISS &&
          !mask_of(bank, int'(alloc_reg_part)) [alloc_way_t4] && since_config >= MASK_SETTLE;
    end

    always_comb begin
      alloc_mask_miss[bank] = alloc_t4 && alloc_kind_t4 == MSHR_MISS &&
          (int'(alloc_part) >= NUM_CORES ||
           !eff_mask_t3[(bank*NUM_CORES+int'(alloc_part))*NUM_WAYS+int'(alloc_way_t4)]);
    end

    // Name the request, way, partition and mask
    always_ff @(posedge clk) begin
      if (rst_n && alloc_mask_miss[bank]) begin
        $error(
            "lt_coh_chk: bank %0d core %0d txn %0d partition %0d allocated way %0d, mask at T3 %h",
            bank, alloc_core_t4, alloc_txn_t4, alloc_part, alloc_way_t4,
            eff_mask_t3[bank*NUM_CORES*NUM_WAYS+:NUM_CORES*NUM_WAYS]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_alloc_mask <= 1'b0;
    else if (alloc_mask_miss != '0) err_alloc_mask <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_way_mask <= 1'b0;
    else if (way_mask_miss != '0) begin
      err_way_mask <= 1'b1;
      $error("lt_coh_chk: allocation outside the effective way mask, banks %b", way_mask_miss);
    end
  end

  a_single_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !err_single_writer);
  a_home_view :
  assert property (@(posedge clk) disable iff (!rst_n) !err_home_view);
  a_inclusion :
  assert property (@(posedge clk) disable iff (!rst_n) !err_inclusion);
  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) !err_one_response);
  a_upgrade_ack :
  assert property (@(posedge clk) disable iff (!rst_n) !err_upgrade_ack);
  a_probe_legal :
  assert property (@(posedge clk) disable iff (!rst_n) !err_probe);
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) !err_progress);
  a_snoop_progress :
  assert property (@(posedge clk) disable iff (!rst_n) !err_snoop_progress);
  a_snoop_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !err_snoop_answer);
  a_way_mask :
  assert property (@(posedge clk) disable iff (!rst_n) !err_way_mask);
  a_alloc_mask :
  assert property (@(posedge clk) disable iff (!rst_n) !err_alloc_mask);
  a_connect :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fab_coh_req && fab_coh_ack) |-> !fab_req_valid && !fab_srsp_valid && !fab_dn_valid);
  a_fill_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fab_coh_req && fab_coh_ack |-> fab_up_ready);
endmodule

bind lt_l2 lt_coh_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_WAYS(NUM_WAYS),
    .NUM_BANKS(NUM_BANKS),
    .SETS_PER_BANK(SETS_PER_BANK),
    .MSHRS_PER_BANK(MSHRS_PER_BANK),
    .PA_WIDTH(PA_WIDTH)
) u_coh_chk (.*);

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */
/* verilator lint_on SYNCASYNCNET */
