// Core response and probe egress

module lt_egress (
    clk,
    rst_n,
    bk_rsp_valid,
    bk_rsp_core,
    bk_rsp_txn,
    bk_rsp_upgrade,
    bk_rsp_grant,
    bk_rsp_addr,
    bk_rsp_data,
    bk_rsp_poison,
    eg_slot_return,
    bk_ack_valid,
    bk_ack_core,
    bk_ack_txn,
    bk_prb_valid,
    eg_prb_ready,
    bk_prb_cores,
    bk_prb_type,
    bk_prb_issuer,
    bk_prb_addr,
    core_rsp_valid,
    core_rsp_ready,
    core_rsp_data_valid,
    core_rsp_txn_id,
    core_rsp_grant,
    core_rsp_beat,
    core_rsp_data,
    core_rsp_poison,
    core_rsp_ack_valid,
    core_rsp_ack_txn_id,
    core_prb_valid,
    core_prb_ready,
    core_prb_type,
    core_prb_id,
    core_prb_addr,
    eg_prb_sent_valid,
    eg_prb_sent_id
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than this block uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOT_IDX_W = lt_index_bits(RSP_LINES);
  localparam SRC_W = NUM_BANKS * RSP_LINES;
  localparam PRB_DEPTH = 4;
  localparam PRB_PTR_W = lt_index_bits(PRB_DEPTH);
  localparam PRB_COUNT_W = $clog2(PRB_DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire [NUM_BANKS-1:0] bk_rsp_valid;
  input wire [NUM_BANKS*CORE_W-1:0] bk_rsp_core;
  input wire [NUM_BANKS*TXN_W-1:0] bk_rsp_txn;
  input wire [NUM_BANKS-1:0] bk_rsp_upgrade;
  input wire [NUM_BANKS-1:0] bk_rsp_grant;
  input wire [NUM_BANKS*LA_W-1:0] bk_rsp_addr;
  input wire [NUM_BANKS*LINE_W-1:0] bk_rsp_data;
  input wire [NUM_BANKS*LINE_WORDS-1:0] bk_rsp_poison;
  output wire [NUM_BANKS*NUM_CORES-1:0] eg_slot_return;
  input wire [NUM_BANKS-1:0] bk_ack_valid;
  input wire [NUM_BANKS*CORE_W-1:0] bk_ack_core;
  input wire [NUM_BANKS*TXN_W-1:0] bk_ack_txn;
  input wire [NUM_BANKS-1:0] bk_prb_valid;
  output wire [NUM_BANKS-1:0] eg_prb_ready;
  input wire [NUM_BANKS*NUM_CORES-1:0] bk_prb_cores;
  input wire [NUM_BANKS-1:0] bk_prb_type;
  input wire [NUM_BANKS*PRB_ISSUER_W-1:0] bk_prb_issuer;
  input wire [NUM_BANKS*LA_W-1:0] bk_prb_addr;
  output wire [NUM_CORES-1:0] core_rsp_valid;
  input wire [NUM_CORES-1:0] core_rsp_ready;
  output wire [NUM_CORES-1:0] core_rsp_data_valid;
  output wire [NUM_CORES*TXN_W-1:0] core_rsp_txn_id;
  output wire [NUM_CORES-1:0] core_rsp_grant;
  output wire [NUM_CORES-1:0] core_rsp_beat;
  output wire [NUM_CORES*BEAT_W-1:0] core_rsp_data;
  output wire [NUM_CORES*BEAT_WORDS-1:0] core_rsp_poison;
  output wire [NUM_CORES-1:0] core_rsp_ack_valid;
  output wire [NUM_CORES*TXN_W-1:0] core_rsp_ack_txn_id;
  output wire [NUM_CORES-1:0] core_prb_valid;
  input wire [NUM_CORES-1:0] core_prb_ready;
  output wire [NUM_CORES-1:0] core_prb_type;
  output wire [NUM_CORES*PRB_ID_W-1:0] core_prb_id;
  output wire [NUM_CORES*LA_W-1:0] core_prb_addr;
  output wire [NUM_CORES-1:0] eg_prb_sent_valid;
  output wire [NUM_CORES*PRB_ID_W-1:0] eg_prb_sent_id;

  // Take one bank's probe per cycle, and only when every target queue has room
  wire [NUM_BANKS-1:0] eg_prb_grant;
  wire [NUM_CORES-1:0] eg_prb_room;
  reg [NUM_BANKS-1:0] eg_prb_fits;
  reg [NUM_CORES-1:0] eg_prb_push;
  reg eg_prb_type_in;
  reg [PRB_ID_W-1:0] eg_prb_id_in;
  reg [LA_W-1:0] eg_prb_addr_in;
  integer intake_bank;
  integer intake_core;
  always @(*) begin
    eg_prb_push = {NUM_CORES{1'b0}};
    eg_prb_type_in = 1'b0;
    eg_prb_id_in = {PRB_ID_W{1'b0}};
    eg_prb_addr_in = {LA_W{1'b0}};
    for (intake_bank = 0; intake_bank < NUM_BANKS; intake_bank = intake_bank + 1) begin
      eg_prb_fits[intake_bank] = 1'b1;
      for (intake_core = 0; intake_core < NUM_CORES; intake_core = intake_core + 1) begin
        if (bk_prb_cores[intake_bank*NUM_CORES+intake_core] && !eg_prb_room[intake_core])
          eg_prb_fits[intake_bank] = 1'b0;
      end
      if (eg_prb_grant[intake_bank]) begin
        if (eg_prb_fits[intake_bank]) eg_prb_push = bk_prb_cores[intake_bank*NUM_CORES+:NUM_CORES];
        eg_prb_type_in = bk_prb_type[intake_bank];
        eg_prb_id_in = {
          intake_bank[PRB_BANK_W-1:0], bk_prb_issuer[intake_bank*PRB_ISSUER_W+:PRB_ISSUER_W]
        };
        eg_prb_addr_in = bk_prb_addr[intake_bank*LA_W+:LA_W];
      end
    end
  end

  assign eg_prb_ready = eg_prb_grant & eg_prb_fits;

  lt_rr_arb #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .NUM_REQ(NUM_BANKS)
  ) u_prb_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(bk_prb_valid),
      .accept(1'b1),
      .grant(eg_prb_grant)
  );

  genvar core;
  genvar bank;
  generate
    for (core = 0; core < NUM_CORES; core = core + 1) begin : g_core
      // Heads of this core's response queues, one per bank
      wire [NUM_BANKS-1:0] eg_head_pending;
      wire [NUM_BANKS-1:0] eg_head_upgrade;
      wire [NUM_BANKS-1:0] eg_head_grant;
      wire [NUM_BANKS*TXN_W-1:0] eg_head_txn;
      wire [NUM_BANKS*LINE_W-1:0] eg_head_data;
      wire [NUM_BANKS*LINE_WORDS-1:0] eg_head_poison;
      wire [NUM_BANKS*SLOT_IDX_W-1:0] eg_head_slot;
      wire [SRC_W-1:0] eg_prb_block;
      wire [SRC_W-1:0] eg_free;

      // Output register state
      reg eg_out_valid_q;
      reg eg_out_data_valid_q;
      reg [TXN_W-1:0] eg_out_txn_q;
      reg eg_out_grant_q;
      reg eg_out_beat_q;
      reg [BEAT_W-1:0] eg_out_data_q;
      reg [BEAT_WORDS-1:0] eg_out_poison_q;
      reg eg_out_ack_valid_q;
      reg [TXN_W-1:0] eg_out_ack_txn_q;
      reg [SRC_W-1:0] eg_out_free_q;
      reg eg_lock_q;
      reg [NUM_BANKS-1:0] eg_lock_bank_q;
      reg [NUM_TXN-1:0] eg_ack_pending_q;

      wire eg_sent = eg_out_valid_q && core_rsp_ready[core];
      wire eg_load = !eg_out_valid_q || core_rsp_ready[core];
      assign eg_free = eg_sent ? eg_out_free_q : {SRC_W{1'b0}};

      // Finish a started response, else pick a bank round robin
      wire [NUM_BANKS-1:0] eg_data_req = eg_head_pending & ~eg_head_upgrade;
      wire [NUM_BANKS-1:0] eg_data_rr;
      wire [NUM_BANKS-1:0] eg_data_sel = eg_lock_q ? eg_lock_bank_q : eg_data_rr;
      wire eg_data_pick = eg_lock_q || (eg_data_req != {NUM_BANKS{1'b0}});

      lt_rr_arb #(
          .NUM_CORES(NUM_CORES),
          .NUM_WAYS(NUM_WAYS),
          .NUM_BANKS(NUM_BANKS),
          .SETS_PER_BANK(SETS_PER_BANK),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .PA_WIDTH(PA_WIDTH),
          .NUM_REQ(NUM_BANKS)
      ) u_data_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req(eg_data_req),
          .accept(eg_load && !eg_lock_q),
          .grant(eg_data_rr)
      );

      // Fill the ack field with an UPGRADE grant first, then from the ack queue
      wire [NUM_BANKS-1:0] eg_upg_req = eg_head_pending & eg_head_upgrade;
      wire [NUM_BANKS-1:0] eg_upg_sel;
      wire eg_upg_pick = (eg_upg_req != {NUM_BANKS{1'b0}});
      wire [NUM_TXN-1:0] eg_ack_sel;
      wire eg_ack_pick = !eg_upg_pick && (eg_ack_pending_q != {NUM_TXN{1'b0}});

      lt_rr_arb #(
          .NUM_CORES(NUM_CORES),
          .NUM_WAYS(NUM_WAYS),
          .NUM_BANKS(NUM_BANKS),
          .SETS_PER_BANK(SETS_PER_BANK),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .PA_WIDTH(PA_WIDTH),
          .NUM_REQ(NUM_BANKS)
      ) u_upg_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req(eg_upg_req),
          .accept(eg_load),
          .grant(eg_upg_sel)
      );

      lt_rr_arb #(
          .NUM_CORES(NUM_CORES),
          .NUM_WAYS(NUM_WAYS),
          .NUM_BANKS(NUM_BANKS),
          .SETS_PER_BANK(SETS_PER_BANK),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .PA_WIDTH(PA_WIDTH),
          .NUM_REQ(NUM_TXN)
      ) u_ack_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req(eg_ack_pending_q),
          .accept(eg_load && eg_ack_pick),
          .grant(eg_ack_sel)
      );

      // Gather the selected fields
      reg [TXN_W-1:0] eg_data_txn;
      reg eg_data_grant;
      reg [LINE_W-1:0] eg_data_line;
      reg [LINE_WORDS-1:0] eg_data_line_poison;
      reg [SRC_W-1:0] eg_data_src;
      reg [TXN_W-1:0] eg_upg_txn;
      reg [SRC_W-1:0] eg_upg_src;
      reg [TXN_W-1:0] eg_ack_txn;
      integer sel_bank;
      integer sel_slot;
      integer sel_txn;
      always @(*) begin
        eg_data_txn = {TXN_W{1'b0}};
        eg_data_grant = 1'b0;
        eg_data_line = {LINE_W{1'b0}};
        eg_data_line_poison = {LINE_WORDS{1'b0}};
        eg_data_src = {SRC_W{1'b0}};
        eg_upg_txn = {TXN_W{1'b0}};
        eg_upg_src = {SRC_W{1'b0}};
        eg_ack_txn = {TXN_W{1'b0}};
        for (sel_bank = 0; sel_bank < NUM_BANKS; sel_bank = sel_bank + 1) begin
          for (sel_slot = 0; sel_slot < RSP_LINES; sel_slot = sel_slot + 1) begin
            if (eg_head_slot[sel_bank*SLOT_IDX_W+:SLOT_IDX_W] == sel_slot[SLOT_IDX_W-1:0]) begin
              eg_data_src[sel_bank*RSP_LINES+sel_slot] = eg_data_sel[sel_bank];
              eg_upg_src[sel_bank*RSP_LINES+sel_slot]  = eg_upg_sel[sel_bank];
            end
          end
          if (eg_data_sel[sel_bank]) begin
            eg_data_txn = eg_data_txn | eg_head_txn[sel_bank*TXN_W+:TXN_W];
            eg_data_grant = eg_data_grant | eg_head_grant[sel_bank];
            eg_data_line = eg_data_line | eg_head_data[sel_bank*LINE_W+:LINE_W];
            eg_data_line_poison = eg_data_line_poison | eg_head_poison[sel_bank*LINE_WORDS+:LINE_WORDS];
          end
          if (eg_upg_sel[sel_bank]) eg_upg_txn = eg_upg_txn | eg_head_txn[sel_bank*TXN_W+:TXN_W];
        end
        for (sel_txn = 0; sel_txn < NUM_TXN; sel_txn = sel_txn + 1) begin
          if (eg_ack_sel[sel_txn]) eg_ack_txn = eg_ack_txn | sel_txn[TXN_W-1:0];
        end
      end

      // Free a slot only with the last piece of its entry
      wire eg_data_beat = eg_lock_q;
      wire [SRC_W-1:0] eg_load_free = (eg_data_beat ? eg_data_src : {SRC_W{1'b0}})
          | (eg_upg_pick ? eg_upg_src : {SRC_W{1'b0}});

      // Acks owed to this core, one place per transaction ID
      reg [NUM_TXN-1:0] eg_ack_set;
      integer ack_bank;
      integer ack_txn;
      always @(*) begin
        eg_ack_set = {NUM_TXN{1'b0}};
        for (ack_bank = 0; ack_bank < NUM_BANKS; ack_bank = ack_bank + 1) begin
          for (ack_txn = 0; ack_txn < NUM_TXN; ack_txn = ack_txn + 1) begin
            if (bk_ack_valid[ack_bank] && (bk_ack_core[ack_bank*CORE_W+:CORE_W] == core[CORE_W-1:0])
                && (bk_ack_txn[ack_bank*TXN_W+:TXN_W] == ack_txn[TXN_W-1:0]))
              eg_ack_set[ack_txn] = 1'b1;
          end
        end
      end

      wire [NUM_TXN-1:0] eg_ack_clear = (eg_load && eg_ack_pick) ? eg_ack_sel : {NUM_TXN{1'b0}};

      // Load the output register
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          eg_out_valid_q <= 1'b0;
          eg_out_data_valid_q <= 1'b0;
          eg_out_txn_q <= {TXN_W{1'b0}};
          eg_out_grant_q <= 1'b0;
          eg_out_beat_q <= 1'b0;
          eg_out_ack_valid_q <= 1'b0;
          eg_out_ack_txn_q <= {TXN_W{1'b0}};
          eg_out_free_q <= {SRC_W{1'b0}};
          eg_lock_q <= 1'b0;
          eg_lock_bank_q <= {NUM_BANKS{1'b0}};
          eg_ack_pending_q <= {NUM_TXN{1'b0}};
        end else begin
          eg_ack_pending_q <= (eg_ack_pending_q & ~eg_ack_clear) | eg_ack_set;
          if (eg_load) begin
            eg_out_valid_q <= eg_data_pick || eg_upg_pick || eg_ack_pick;
            eg_out_data_valid_q <= eg_data_pick;
            eg_out_txn_q <= eg_data_txn;
            eg_out_grant_q <= eg_data_grant;
            eg_out_beat_q <= eg_data_beat;
            eg_out_ack_valid_q <= eg_upg_pick || eg_ack_pick;
            eg_out_ack_txn_q <= eg_upg_pick ? eg_upg_txn : eg_ack_txn;
            eg_out_free_q <= eg_load_free;
            if (eg_data_pick) begin
              eg_lock_q <= !eg_lock_q;
              eg_lock_bank_q <= eg_data_sel;
            end
          end
        end
      end

      always @(posedge clk) begin
        if (eg_load) begin
          eg_out_data_q <= eg_data_beat ? eg_data_line[BEAT_W+:BEAT_W] : eg_data_line[0+:BEAT_W];
          eg_out_poison_q <= eg_data_beat ? eg_data_line_poison[BEAT_WORDS+:BEAT_WORDS]
                                          : eg_data_line_poison[0+:BEAT_WORDS];
        end
      end

      assign core_rsp_valid[core] = eg_out_valid_q;
      assign core_rsp_data_valid[core] = eg_out_data_valid_q;
      assign core_rsp_txn_id[core*TXN_W+:TXN_W] = eg_out_txn_q;
      assign core_rsp_grant[core] = eg_out_grant_q;
      assign core_rsp_beat[core] = eg_out_beat_q;
      assign core_rsp_data[core*BEAT_W+:BEAT_W] = eg_out_data_q;
      assign core_rsp_poison[core*BEAT_WORDS+:BEAT_WORDS] = eg_out_poison_q;
      assign core_rsp_ack_valid[core] = eg_out_ack_valid_q;
      assign core_rsp_ack_txn_id[core*TXN_W+:TXN_W] = eg_out_ack_txn_q;

      // Response queue of each bank for this core
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
        reg [RSP_LINES-1:0] eg_pending_q;
        reg [RSP_LINES-1:0] eg_busy_q;
        reg [RSP_LINES-1:0] eg_upgrade_q;
        reg [RSP_LINES-1:0] eg_grant_q;
        reg [RSP_LINES*TXN_W-1:0] eg_txn_q;
        reg [RSP_LINES*LA_W-1:0] eg_addr_q;
        reg [RSP_LINES*LINE_W-1:0] eg_data_q;
        reg [RSP_LINES*LINE_WORDS-1:0] eg_poison_q;
        reg [SLOT_IDX_W-1:0] eg_wr_ptr_q;
        reg [SLOT_IDX_W-1:0] eg_rd_ptr_q;
        reg eg_return_q;

        wire eg_write = bk_rsp_valid[bank] && (bk_rsp_core[bank*CORE_W+:CORE_W] == core[CORE_W-1:0]);
        wire [RSP_LINES-1:0] eg_slot_free = eg_free[bank*RSP_LINES+:RSP_LINES];
        wire eg_advance = (eg_load_free[bank*RSP_LINES+:RSP_LINES] != {RSP_LINES{1'b0}}) && eg_load;
        wire [LA_W-1:0] eg_prb_addr = bk_prb_addr[bank*LA_W+:LA_W];
        reg [RSP_LINES-1:0] eg_block;
        integer slot;

        // Mark every response ahead of a probe from this bank to the same line
        always @(*) begin
          for (slot = 0; slot < RSP_LINES; slot = slot + 1) begin
            eg_block[slot] = (eg_busy_q[slot] && !eg_slot_free[slot]
                && (eg_addr_q[slot*LA_W+:LA_W] == eg_prb_addr))
                || (eg_write && (eg_wr_ptr_q == slot[SLOT_IDX_W-1:0])
                && (bk_rsp_addr[bank*LA_W+:LA_W] == eg_prb_addr));
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            eg_pending_q <= {RSP_LINES{1'b0}};
            eg_busy_q <= {RSP_LINES{1'b0}};
            eg_wr_ptr_q <= {SLOT_IDX_W{1'b0}};
            eg_rd_ptr_q <= {SLOT_IDX_W{1'b0}};
            eg_return_q <= 1'b0;
          end else begin
            eg_return_q <= (eg_slot_free != {RSP_LINES{1'b0}});
            for (slot = 0; slot < RSP_LINES; slot = slot + 1) begin
              if (eg_slot_free[slot]) eg_busy_q[slot] <= 1'b0;
              if (eg_write && (eg_wr_ptr_q == slot[SLOT_IDX_W-1:0])) begin
                eg_pending_q[slot] <= 1'b1;
                eg_busy_q[slot] <= 1'b1;
              end
              if (eg_advance && (eg_rd_ptr_q == slot[SLOT_IDX_W-1:0])) eg_pending_q[slot] <= 1'b0;
            end
            if (eg_write) begin
              if (eg_wr_ptr_q == RSP_LINES[SLOT_IDX_W-1:0] - 1'b1)
                eg_wr_ptr_q <= {SLOT_IDX_W{1'b0}};
              else eg_wr_ptr_q <= eg_wr_ptr_q + 1'b1;
            end
            if (eg_advance) begin
              if (eg_rd_ptr_q == RSP_LINES[SLOT_IDX_W-1:0] - 1'b1)
                eg_rd_ptr_q <= {SLOT_IDX_W{1'b0}};
              else eg_rd_ptr_q <= eg_rd_ptr_q + 1'b1;
            end
          end
        end

        always @(posedge clk) begin
          for (slot = 0; slot < RSP_LINES; slot = slot + 1) begin
            if (eg_write && (eg_wr_ptr_q == slot[SLOT_IDX_W-1:0])) begin
              eg_upgrade_q[slot] <= bk_rsp_upgrade[bank];
              eg_grant_q[slot] <= bk_rsp_grant[bank];
              eg_txn_q[slot*TXN_W+:TXN_W] <= bk_rsp_txn[bank*TXN_W+:TXN_W];
              eg_addr_q[slot*LA_W+:LA_W] <= bk_rsp_addr[bank*LA_W+:LA_W];
              eg_data_q[slot*LINE_W+:LINE_W] <= bk_rsp_data[bank*LINE_W+:LINE_W];
              eg_poison_q[slot*LINE_WORDS+:LINE_WORDS] <= bk_rsp_poison[bank*LINE_WORDS+:LINE_WORDS];
            end
          end
        end

        // Present the head entry, or the response arriving at an empty queue
        reg eg_rd_upgrade;
        reg eg_rd_grant;
        reg [TXN_W-1:0] eg_rd_txn;
        reg [LINE_W-1:0] eg_rd_data;
        reg [LINE_WORDS-1:0] eg_rd_poison;
        reg eg_rd_pending;
        always @(*) begin
          eg_rd_upgrade = 1'b0;
          eg_rd_grant = 1'b0;
          eg_rd_txn = {TXN_W{1'b0}};
          eg_rd_data = {LINE_W{1'b0}};
          eg_rd_poison = {LINE_WORDS{1'b0}};
          eg_rd_pending = 1'b0;
          for (slot = 0; slot < RSP_LINES; slot = slot + 1) begin
            if (eg_rd_ptr_q == slot[SLOT_IDX_W-1:0]) begin
              eg_rd_pending = eg_pending_q[slot];
              eg_rd_upgrade = eg_upgrade_q[slot];
              eg_rd_grant = eg_grant_q[slot];
              eg_rd_txn = eg_txn_q[slot*TXN_W+:TXN_W];
              eg_rd_data = eg_data_q[slot*LINE_W+:LINE_W];
              eg_rd_poison = eg_poison_q[slot*LINE_WORDS+:LINE_WORDS];
            end
          end
          if (!eg_rd_pending && eg_write) begin
            eg_rd_pending = 1'b1;
            eg_rd_upgrade = bk_rsp_upgrade[bank];
            eg_rd_grant = bk_rsp_grant[bank];
            eg_rd_txn = bk_rsp_txn[bank*TXN_W+:TXN_W];
            eg_rd_data = bk_rsp_data[bank*LINE_W+:LINE_W];
            eg_rd_poison = bk_rsp_poison[bank*LINE_WORDS+:LINE_WORDS];
          end
        end

        assign eg_head_pending[bank] = eg_rd_pending;
        assign eg_head_upgrade[bank] = eg_rd_upgrade;
        assign eg_head_grant[bank] = eg_rd_grant;
        assign eg_head_txn[bank*TXN_W+:TXN_W] = eg_rd_txn;
        assign eg_head_data[bank*LINE_W+:LINE_W] = eg_rd_data;
        assign eg_head_poison[bank*LINE_WORDS+:LINE_WORDS] = eg_rd_poison;
        assign eg_head_slot[bank*SLOT_IDX_W+:SLOT_IDX_W] = eg_rd_ptr_q;
        assign eg_prb_block[bank*RSP_LINES+:RSP_LINES] = eg_block;
        assign eg_slot_return[bank*NUM_CORES+core] = eg_return_q;
      end

      // Probe queue whose entries wait for the responses they must not pass
      reg [PRB_DEPTH-1:0] eg_prb_type_q;
      reg [PRB_DEPTH*PRB_ID_W-1:0] eg_prb_id_q;
      reg [PRB_DEPTH*LA_W-1:0] eg_prb_addr_q;
      reg [PRB_DEPTH*RSP_LINES-1:0] eg_prb_wait_q;
      reg [PRB_PTR_W-1:0] eg_prb_wr_q;
      reg [PRB_PTR_W-1:0] eg_prb_rd_q;
      reg [PRB_COUNT_W-1:0] eg_prb_count_q;

      // Select the blocking slots of the granted bank
      reg [RSP_LINES-1:0] eg_prb_block_in;
      integer block_bank;
      always @(*) begin
        eg_prb_block_in = {RSP_LINES{1'b0}};
        for (block_bank = 0; block_bank < NUM_BANKS; block_bank = block_bank + 1) begin
          if (eg_prb_grant[block_bank])
            eg_prb_block_in = eg_prb_block_in | eg_prb_block[block_bank*RSP_LINES+:RSP_LINES];
        end
      end

      // Present the head probe
      reg eg_prb_head_type;
      reg [PRB_ID_W-1:0] eg_prb_head_id;
      reg [LA_W-1:0] eg_prb_head_addr;
      reg eg_prb_head_clear;
      integer entry;
      always @(*) begin
        eg_prb_head_type = 1'b0;
        eg_prb_head_id = {PRB_ID_W{1'b0}};
        eg_prb_head_addr = {LA_W{1'b0}};
        eg_prb_head_clear = 1'b0;
        for (entry = 0; entry < PRB_DEPTH; entry = entry + 1) begin
          if (eg_prb_rd_q == entry[PRB_PTR_W-1:0]) begin
            eg_prb_head_type = eg_prb_type_q[entry];
            eg_prb_head_id = eg_prb_id_q[entry*PRB_ID_W+:PRB_ID_W];
            eg_prb_head_addr = eg_prb_addr_q[entry*LA_W+:LA_W];
            eg_prb_head_clear = (eg_prb_wait_q[entry*RSP_LINES+:RSP_LINES] == {RSP_LINES{1'b0}});
          end
        end
      end

      wire eg_prb_out_valid = (eg_prb_count_q != {PRB_COUNT_W{1'b0}}) && eg_prb_head_clear;
      wire eg_prb_pop = eg_prb_out_valid && core_prb_ready[core];
      wire eg_prb_in = eg_prb_push[core];
      assign eg_prb_room[core] = (eg_prb_count_q != PRB_DEPTH[PRB_COUNT_W-1:0]);

      // Clear waits as responses leave, and take new probes
      reg [PRB_DEPTH*RSP_LINES-1:0] eg_prb_wait_next;
      reg [PRB_BANK_W-1:0] eg_prb_entry_bank;
      integer wait_bank;
      always @(*) begin
        eg_prb_wait_next = eg_prb_wait_q;
        for (entry = 0; entry < PRB_DEPTH; entry = entry + 1) begin
          eg_prb_entry_bank = eg_prb_id_q[entry*PRB_ID_W+PRB_ISSUER_W+:PRB_BANK_W];
          for (wait_bank = 0; wait_bank < NUM_BANKS; wait_bank = wait_bank + 1) begin
            if (eg_prb_entry_bank == wait_bank[PRB_BANK_W-1:0])
              eg_prb_wait_next[entry*RSP_LINES+:RSP_LINES] = eg_prb_wait_q[entry*RSP_LINES+:RSP_LINES]
                  & ~eg_free[wait_bank*RSP_LINES+:RSP_LINES];
          end
          if (eg_prb_in && (eg_prb_wr_q == entry[PRB_PTR_W-1:0]))
            eg_prb_wait_next[entry*RSP_LINES+:RSP_LINES] = eg_prb_block_in;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          eg_prb_wait_q <= {PRB_DEPTH * RSP_LINES{1'b0}};
          eg_prb_id_q <= {PRB_DEPTH * PRB_ID_W{1'b0}};
          eg_prb_wr_q <= {PRB_PTR_W{1'b0}};
          eg_prb_rd_q <= {PRB_PTR_W{1'b0}};
          eg_prb_count_q <= {PRB_COUNT_W{1'b0}};
        end else begin
          eg_prb_wait_q <= eg_prb_wait_next;
          for (entry = 0; entry < PRB_DEPTH; entry = entry + 1) begin
            if (eg_prb_in && (eg_prb_wr_q == entry[PRB_PTR_W-1:0]))
              eg_prb_id_q[entry*PRB_ID_W+:PRB_ID_W] <= eg_prb_id_in;
          end
          if (eg_prb_in) begin
            if (eg_prb_wr_q == PRB_DEPTH[PRB_PTR_W-1:0] - 1'b1) eg_prb_wr_q <= {PRB_PTR_W{1'b0}};
            else eg_prb_wr_q <= eg_prb_wr_q + 1'b1;
          end
          if (eg_prb_pop) begin
            if (eg_prb_rd_q == PRB_DEPTH[PRB_PTR_W-1:0] - 1'b1) eg_prb_rd_q <= {PRB_PTR_W{1'b0}};
            else eg_prb_rd_q <= eg_prb_rd_q + 1'b1;
          end
          if (eg_prb_in && !eg_prb_pop) eg_prb_count_q <= eg_prb_count_q + 1'b1;
          else if (eg_prb_pop && !eg_prb_in) eg_prb_count_q <= eg_prb_count_q - 1'b1;
        end
      end

      always @(posedge clk) begin
        for (entry = 0; entry < PRB_DEPTH; entry = entry + 1) begin
          if (eg_prb_in && (eg_prb_wr_q == entry[PRB_PTR_W-1:0])) begin
            eg_prb_type_q[entry] <= eg_prb_type_in;
            eg_prb_addr_q[entry*LA_W+:LA_W] <= eg_prb_addr_in;
          end
        end
      end

      assign core_prb_valid[core] = eg_prb_out_valid;
      assign core_prb_type[core] = eg_prb_head_type;
      assign core_prb_id[core*PRB_ID_W+:PRB_ID_W] = eg_prb_head_id;
      assign core_prb_addr[core*LA_W+:LA_W] = eg_prb_head_addr;
      assign eg_prb_sent_valid[core] = eg_prb_pop;
      assign eg_prb_sent_id[core*PRB_ID_W+:PRB_ID_W] = eg_prb_head_id;
    end
  endgenerate

endmodule
