// Fabric port

module lt_fabric (
    clk,
    rst_n,
    bk_init_done,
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
    fab_snp_part,
    fab_srsp_valid,
    fab_srsp_ready,
    fab_srsp_kind,
    fab_srsp_id,
    fab_srsp_state,
    fab_srsp_data,
    fab_dn_valid,
    fab_dn_ready,
    fab_dn_kind,
    fab_dn_id,
    fab_dn_beat,
    fab_dn_data,
    fab_dn_poison,
    fab_up_valid,
    fab_up_ready,
    fab_up_data_valid,
    fab_up_resp,
    fab_up_txn_id,
    fab_up_beat,
    fab_up_data,
    fab_up_poison,
    fab_up_comp_valid,
    fab_up_comp_txn_id,
    fab_coh_req,
    fab_coh_ack,
    bk_rd_valid,
    fb_rd_ready,
    bk_rd_opcode,
    bk_rd_mshr,
    bk_rd_addr,
    bk_wb_valid,
    fb_wb_ready,
    bk_wb_opcode,
    bk_wb_entry,
    bk_wb_addr,
    bk_wb_data,
    bk_wb_poison,
    fb_fill_valid,
    fb_fill_mshr,
    fb_fill_resp,
    fb_fill_beat,
    fb_fill_data,
    fb_fill_poison,
    fb_comp_valid,
    fb_comp_entry,
    fb_data_sent_valid,
    fb_data_sent_entry,
    bk_compack_valid,
    fb_compack_ready,
    bk_compack_mshr,
    fb_snp_valid,
    bk_snp_ready,
    fb_snp_entry,
    fb_snp_kind,
    fb_snp_type,
    fb_snp_addr,
    fb_snp_l1_dirty,
    fb_snp_data,
    fb_snp_poison,
    bk_snp_result_valid,
    bk_snp_result_entry,
    bk_snp_result_code,
    bk_snp_result_state,
    bk_snp_result_data,
    bk_snp_rdata_valid,
    bk_snp_rdata_entry,
    bk_snp_rdata,
    bk_snp_rdata_poison,
    bk_snp_pack_valid,
    bk_snp_pack_entry,
    bk_snp_pack_data,
    bk_snp_pack_poison,
    bk_snp_probe_done,
    bk_snp_wake,
    fab_prot_err,
    fab_prot_fill_id,
    fab_prot_comp_id,
    fab_prot_snp_id,
    csr_stash_enable,
    fab_ifill_valid,
    fab_ifill_part,
    fab_ifill_addr,
    fab_stash_drop_valid,
    fab_stash_drop_part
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
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_SRC = 2 * NUM_BANKS;
  localparam WB_DEPTH = 2;
  localparam WB_ENTRY_W = FTXN_W + LINE_W + LINE_WORDS;
  localparam WB_COUNT_W = $clog2(WB_DEPTH + 1);
  localparam DN_SRC = 2;
  localparam SRSP_SRC = NUM_BANKS + 1;

  // Connect states
  localparam COH_W = 2;
  localparam [COH_W-1:0] COH_RESET = 2'd0;
  localparam [COH_W-1:0] COH_WAIT_LOW = 2'd1;
  localparam [COH_W-1:0] COH_REQUEST = 2'd2;
  localparam [COH_W-1:0] COH_UP = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire bk_init_done;
  output wire fab_req_valid;
  input wire fab_req_ready;
  output wire [FREQ_OP_W-1:0] fab_req_opcode;
  output wire [FTXN_W-1:0] fab_req_txn_id;
  output wire [LA_W-1:0] fab_req_addr;
  input wire fab_snp_valid;
  output wire fab_snp_ready;
  input wire [FSNP_TYPE_W-1:0] fab_snp_type;
  input wire [SNP_ID_W-1:0] fab_snp_id;
  input wire [LA_W-1:0] fab_snp_addr;
  input wire [PART_W-1:0] fab_snp_part;
  output wire fab_srsp_valid;
  input wire fab_srsp_ready;
  output wire fab_srsp_kind;
  output wire [FSRSP_ID_W-1:0] fab_srsp_id;
  output wire fab_srsp_state;
  output wire fab_srsp_data;
  output wire fab_dn_valid;
  input wire fab_dn_ready;
  output wire fab_dn_kind;
  output wire [SNP_ID_W-1:0] fab_dn_id;
  output wire fab_dn_beat;
  output wire [BEAT_W-1:0] fab_dn_data;
  output wire [BEAT_WORDS-1:0] fab_dn_poison;
  input wire fab_up_valid;
  output wire fab_up_ready;
  input wire fab_up_data_valid;
  input wire fab_up_resp;
  input wire [FTXN_W-1:0] fab_up_txn_id;
  input wire fab_up_beat;
  input wire [BEAT_W-1:0] fab_up_data;
  input wire [BEAT_WORDS-1:0] fab_up_poison;
  input wire fab_up_comp_valid;
  input wire [FTXN_W-1:0] fab_up_comp_txn_id;
  output wire fab_coh_req;
  input wire fab_coh_ack;
  input wire [NUM_BANKS-1:0] bk_rd_valid;
  output wire [NUM_BANKS-1:0] fb_rd_ready;
  input wire [NUM_BANKS*FREQ_OP_W-1:0] bk_rd_opcode;
  input wire [NUM_BANKS*MSHR_W-1:0] bk_rd_mshr;
  input wire [NUM_BANKS*LA_W-1:0] bk_rd_addr;
  input wire [NUM_BANKS-1:0] bk_wb_valid;
  output wire [NUM_BANKS-1:0] fb_wb_ready;
  input wire [NUM_BANKS*FREQ_OP_W-1:0] bk_wb_opcode;
  input wire [NUM_BANKS*WBB_IDX_W-1:0] bk_wb_entry;
  input wire [NUM_BANKS*LA_W-1:0] bk_wb_addr;
  input wire [NUM_BANKS*LINE_W-1:0] bk_wb_data;
  input wire [NUM_BANKS*LINE_WORDS-1:0] bk_wb_poison;
  output wire [NUM_BANKS-1:0] fb_fill_valid;
  output wire [MSHR_W-1:0] fb_fill_mshr;
  output wire fb_fill_resp;
  output wire fb_fill_beat;
  output wire [BEAT_W-1:0] fb_fill_data;
  output wire [BEAT_WORDS-1:0] fb_fill_poison;
  output wire [NUM_BANKS-1:0] fb_comp_valid;
  output wire [WBB_IDX_W-1:0] fb_comp_entry;
  output wire [NUM_BANKS-1:0] fb_data_sent_valid;
  output wire [WBB_IDX_W-1:0] fb_data_sent_entry;
  input wire [NUM_BANKS-1:0] bk_compack_valid;
  output wire [NUM_BANKS-1:0] fb_compack_ready;
  input wire [NUM_BANKS*MSHR_W-1:0] bk_compack_mshr;
  output wire [NUM_BANKS-1:0] fb_snp_valid;
  input wire [NUM_BANKS-1:0] bk_snp_ready;
  output wire [NUM_BANKS*SNP_ENTRY_W-1:0] fb_snp_entry;
  output wire [NUM_BANKS-1:0] fb_snp_kind;
  output wire [NUM_BANKS-1:0] fb_snp_type;
  output wire [NUM_BANKS*LA_W-1:0] fb_snp_addr;
  output wire [NUM_BANKS-1:0] fb_snp_l1_dirty;
  output wire [NUM_BANKS*LINE_W-1:0] fb_snp_data;
  output wire [NUM_BANKS*LINE_WORDS-1:0] fb_snp_poison;
  input wire [NUM_BANKS-1:0] bk_snp_result_valid;
  input wire [NUM_BANKS*SNP_ENTRY_W-1:0] bk_snp_result_entry;
  input wire [NUM_BANKS*SNP_RES_W-1:0] bk_snp_result_code;
  input wire [NUM_BANKS-1:0] bk_snp_result_state;
  input wire [NUM_BANKS-1:0] bk_snp_result_data;
  input wire [NUM_BANKS-1:0] bk_snp_rdata_valid;
  input wire [NUM_BANKS*SNP_ENTRY_W-1:0] bk_snp_rdata_entry;
  input wire [NUM_BANKS*LINE_W-1:0] bk_snp_rdata;
  input wire [NUM_BANKS*LINE_WORDS-1:0] bk_snp_rdata_poison;
  input wire [NUM_BANKS*NUM_CORES-1:0] bk_snp_pack_valid;
  input wire [NUM_BANKS*NUM_CORES*SNP_ENTRY_W-1:0] bk_snp_pack_entry;
  input wire [NUM_BANKS*NUM_CORES*LINE_W-1:0] bk_snp_pack_data;
  input wire [NUM_BANKS*NUM_CORES*LINE_WORDS-1:0] bk_snp_pack_poison;
  input wire [NUM_BANKS*SNP_ENTRIES-1:0] bk_snp_probe_done;
  input wire [NUM_BANKS-1:0] bk_snp_wake;
  output wire [PROT_ERR_W-1:0] fab_prot_err;
  output wire [FTXN_W-1:0] fab_prot_fill_id;
  output wire [FTXN_W-1:0] fab_prot_comp_id;
  output wire [SNP_ID_W-1:0] fab_prot_snp_id;
  input wire [NUM_CORES-1:0] csr_stash_enable;
  output wire [NUM_BANKS-1:0] fab_ifill_valid;
  output wire [PART_W-1:0] fab_ifill_part;
  output wire [LA_W-1:0] fab_ifill_addr;
  output wire fab_stash_drop_valid;
  output wire [PART_W-1:0] fab_stash_drop_part;

  // Return the fabric transaction ID of a bank resource
  function automatic [FTXN_W-1:0] fb_txn_id;
    input [FTXN_BANK_W-1:0] bank_index;
    input kind;
    input [FTXN_INDEX_W-1:0] index;
    begin
      fb_txn_id = {bank_index, kind, index};
    end
  endfunction

  // Request the connection only after the sweep and a low acknowledge
  reg [COH_W-1:0] fb_coh_q;
  reg fb_coh_req_q;
  reg fb_connected_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_coh_q <= COH_RESET;
      fb_coh_req_q <= 1'b0;
      fb_connected_q <= 1'b0;
    end else begin
      case (fb_coh_q)
        COH_RESET: begin
          if (bk_init_done) fb_coh_q <= COH_WAIT_LOW;
        end
        COH_WAIT_LOW: begin
          if (!fab_coh_ack) begin
            fb_coh_q <= COH_REQUEST;
            fb_coh_req_q <= 1'b1;
          end
        end
        COH_REQUEST: begin
          if (fab_coh_ack) fb_coh_q <= COH_UP;
        end
        default: fb_coh_q <= COH_UP;
      endcase
      fb_connected_q <= (fb_coh_q == COH_UP) && fab_coh_ack;
    end
  end

  assign fab_coh_req = fb_coh_req_q;

  // Take fabric input from the first cycle of the connection, so the acknowledge goes straight to ready
  wire fb_port_up = fb_coh_req_q && fab_coh_ack;
  assign fab_up_ready = fb_port_up;

  // Arbitrate FREQ over every bank's reads and writebacks
  reg fb_req_valid_q;
  reg [FREQ_OP_W-1:0] fb_req_opcode_q;
  reg [FTXN_W-1:0] fb_req_txn_q;
  reg [LA_W-1:0] fb_req_addr_q;
  reg fb_req_write_q;
  wire fb_req_sent = fb_req_valid_q && fab_req_ready;
  wire fb_req_load = fb_connected_q && (!fb_req_valid_q || fab_req_ready);

  wire fb_wb_room;
  wire [NUM_SRC-1:0] fb_req_grant;
  reg [NUM_SRC-1:0] fb_req_src;
  integer src_bank;
  always @(*) begin
    for (src_bank = 0; src_bank < NUM_BANKS; src_bank = src_bank + 1) begin
      fb_req_src[src_bank] = bk_rd_valid[src_bank];
      fb_req_src[NUM_BANKS+src_bank] = bk_wb_valid[src_bank] && fb_wb_room;
    end
  end

  lt_rr_arb #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .NUM_REQ(NUM_SRC)
  ) u_req_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(fb_req_src),
      .accept(fb_req_load),
      .grant(fb_req_grant)
  );

  wire [NUM_SRC-1:0] fb_req_take = fb_req_load ? fb_req_grant : {NUM_SRC{1'b0}};
  assign fb_rd_ready = fb_req_take[NUM_BANKS-1:0];
  assign fb_wb_ready = fb_req_take[NUM_SRC-1:NUM_BANKS];

  reg [FREQ_OP_W-1:0] fb_pick_opcode;
  reg [FTXN_W-1:0] fb_pick_txn;
  reg [LA_W-1:0] fb_pick_addr;
  reg [LINE_W-1:0] fb_pick_data;
  reg [LINE_WORDS-1:0] fb_pick_poison;
  always @(*) begin
    fb_pick_opcode = {FREQ_OP_W{1'b0}};
    fb_pick_txn = {FTXN_W{1'b0}};
    fb_pick_addr = {LA_W{1'b0}};
    fb_pick_data = {LINE_W{1'b0}};
    fb_pick_poison = {LINE_WORDS{1'b0}};
    for (src_bank = 0; src_bank < NUM_BANKS; src_bank = src_bank + 1) begin
      if (fb_req_grant[src_bank]) begin
        fb_pick_opcode = fb_pick_opcode | bk_rd_opcode[src_bank*FREQ_OP_W+:FREQ_OP_W];
        fb_pick_txn = fb_pick_txn | fb_txn_id(
          src_bank[FTXN_BANK_W-1:0],
          FTXN_KIND_MSHR,
          {{(FTXN_INDEX_W - MSHR_W) {1'b0}}, bk_rd_mshr[src_bank*MSHR_W+:MSHR_W]}
        );
        fb_pick_addr = fb_pick_addr | bk_rd_addr[src_bank*LA_W+:LA_W];
      end
      if (fb_req_grant[NUM_BANKS+src_bank]) begin
        fb_pick_opcode = fb_pick_opcode | bk_wb_opcode[src_bank*FREQ_OP_W+:FREQ_OP_W];
        fb_pick_txn = fb_pick_txn | fb_txn_id(
          src_bank[FTXN_BANK_W-1:0],
          FTXN_KIND_WBB,
          {{(FTXN_INDEX_W - WBB_IDX_W) {1'b0}}, bk_wb_entry[src_bank*WBB_IDX_W+:WBB_IDX_W]}
        );
        fb_pick_addr = fb_pick_addr | bk_wb_addr[src_bank*LA_W+:LA_W];
        fb_pick_data = fb_pick_data | bk_wb_data[src_bank*LINE_W+:LINE_W];
        fb_pick_poison = fb_pick_poison | bk_wb_poison[src_bank*LINE_WORDS+:LINE_WORDS];
      end
    end
  end

  wire fb_wb_take = (fb_req_take[NUM_SRC-1:NUM_BANKS] != {NUM_BANKS{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_req_valid_q <= 1'b0;
      fb_req_opcode_q <= {FREQ_OP_W{1'b0}};
      fb_req_txn_q <= {FTXN_W{1'b0}};
      fb_req_write_q <= 1'b0;
    end else if (fb_req_load) begin
      fb_req_valid_q <= (fb_req_src != {NUM_SRC{1'b0}});
      fb_req_opcode_q <= fb_pick_opcode;
      fb_req_txn_q <= fb_pick_txn;
      fb_req_write_q <= fb_wb_take;
    end else if (fb_req_sent) begin
      fb_req_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fb_req_load) fb_req_addr_q <= fb_pick_addr;
  end

  assign fab_req_valid  = fb_req_valid_q;
  assign fab_req_opcode = fb_req_opcode_q;
  assign fab_req_txn_id = fb_req_txn_q;
  assign fab_req_addr   = fb_req_addr_q;

  // Writeback data waits here until its FREQ has gone
  wire fb_wb_out_valid;
  wire fb_wb_out_pop;
  wire [WB_ENTRY_W-1:0] fb_wb_out;
  wire fb_wb_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Room is taken from in_ready, so the fill level is not needed.
  wire [WB_COUNT_W-1:0] fb_wb_count;
  /* verilator lint_on UNUSEDSIGNAL */

  lt_fifo #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .WIDTH(WB_ENTRY_W),
      .DEPTH(WB_DEPTH)
  ) u_wb_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fb_wb_take),
      .in_ready(fb_wb_in_ready),
      .in_data({fb_pick_poison, fb_pick_data, fb_pick_txn}),
      .out_valid(fb_wb_out_valid),
      .out_ready(fb_wb_out_pop),
      .out_data(fb_wb_out),
      .count(fb_wb_count)
  );

  assign fb_wb_room = fb_wb_in_ready;

  // Count writebacks whose FREQ has gone and whose data has not started
  reg [WB_COUNT_W-1:0] fb_wb_sent_q;
  wire fb_wb_start;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fb_wb_sent_q <= {WB_COUNT_W{1'b0}};
    else
      fb_wb_sent_q <= fb_wb_sent_q + {{(WB_COUNT_W - 1) {1'b0}}, fb_req_sent && fb_req_write_q}
          - {{(WB_COUNT_W - 1) {1'b0}}, fb_wb_start};
  end

  // Send writeback or snoop data on FDAT_DN, two beats back to back
  wire fb_st_dn_valid;
  wire fb_st_dn_ready;
  wire [SNP_ID_W-1:0] fb_st_dn_id;
  wire fb_st_dn_beat;
  wire [BEAT_W-1:0] fb_st_dn_data;
  wire [BEAT_WORDS-1:0] fb_st_dn_poison;

  reg fb_dn_valid_q;
  reg fb_dn_kind_q;
  reg [SNP_ID_W-1:0] fb_dn_id_q;
  reg fb_dn_beat_q;
  reg [BEAT_W-1:0] fb_dn_data_q;
  reg [BEAT_WORDS-1:0] fb_dn_poison_q;
  reg fb_dn_lock_q;
  reg [DN_SRC-1:0] fb_dn_lock_src_q;

  wire fb_dn_load = fb_connected_q && (!fb_dn_valid_q || fab_dn_ready);
  wire [DN_SRC-1:0] fb_dn_req = {
    fb_st_dn_valid, fb_wb_out_valid && (fb_wb_sent_q != {WB_COUNT_W{1'b0}})
  };
  wire [DN_SRC-1:0] fb_dn_rr;
  wire [DN_SRC-1:0] fb_dn_sel = fb_dn_lock_q ? fb_dn_lock_src_q : fb_dn_rr;
  wire fb_dn_pick = fb_dn_lock_q || (fb_dn_req != {DN_SRC{1'b0}});

  lt_rr_arb #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .NUM_REQ(DN_SRC)
  ) u_dn_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(fb_dn_req),
      .accept(fb_dn_load && !fb_dn_lock_q),
      .grant(fb_dn_rr)
  );

  wire fb_dn_from_wb = fb_dn_load && fb_dn_pick && fb_dn_sel[0];
  wire fb_dn_from_snp = fb_dn_load && fb_dn_pick && fb_dn_sel[1];
  assign fb_wb_start = fb_dn_from_wb && !fb_dn_lock_q;
  assign fb_wb_out_pop = fb_dn_from_wb && fb_dn_lock_q;
  assign fb_st_dn_ready = fb_dn_from_snp;

  wire [FTXN_W-1:0] fb_wb_out_txn = fb_wb_out[0+:FTXN_W];
  wire [LINE_W-1:0] fb_wb_out_data = fb_wb_out[FTXN_W+:LINE_W];
  wire [LINE_WORDS-1:0] fb_wb_out_poison = fb_wb_out[FTXN_W+LINE_W+:LINE_WORDS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_dn_valid_q <= 1'b0;
      fb_dn_kind_q <= FDN_WRITE_DATA;
      fb_dn_id_q <= {SNP_ID_W{1'b0}};
      fb_dn_beat_q <= 1'b0;
      fb_dn_lock_q <= 1'b0;
      fb_dn_lock_src_q <= {DN_SRC{1'b0}};
    end else if (fb_dn_load) begin
      fb_dn_valid_q <= fb_dn_pick;
      if (fb_dn_pick) begin
        fb_dn_lock_q <= !fb_dn_lock_q;
        fb_dn_lock_src_q <= fb_dn_sel;
        fb_dn_beat_q <= fb_dn_sel[1] ? fb_st_dn_beat : fb_dn_lock_q;
        fb_dn_kind_q <= fb_dn_sel[1] ? FDN_SNOOP_DATA : FDN_WRITE_DATA;
        fb_dn_id_q <= fb_dn_sel[1] ? fb_st_dn_id : {1'b0, fb_wb_out_txn};
      end
    end else if (fab_dn_ready) begin
      fb_dn_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fb_dn_load && fb_dn_pick) begin
      if (fb_dn_sel[1]) begin
        fb_dn_data_q   <= fb_st_dn_data;
        fb_dn_poison_q <= fb_st_dn_poison;
      end else if (fb_dn_lock_q) begin
        fb_dn_data_q   <= fb_wb_out_data[BEAT_W+:BEAT_W];
        fb_dn_poison_q <= fb_wb_out_poison[BEAT_WORDS+:BEAT_WORDS];
      end else begin
        fb_dn_data_q   <= fb_wb_out_data[0+:BEAT_W];
        fb_dn_poison_q <= fb_wb_out_poison[0+:BEAT_WORDS];
      end
    end
  end

  assign fab_dn_valid = fb_dn_valid_q;
  assign fab_dn_kind = fb_dn_kind_q;
  assign fab_dn_id = fb_dn_id_q;
  assign fab_dn_beat = fb_dn_beat_q;
  assign fab_dn_data = fb_dn_data_q;
  assign fab_dn_poison = fb_dn_poison_q;

  // Send snoop responses and COMP_ACKs on FSRSP
  wire fb_st_rsp_valid;
  wire fb_st_rsp_ready;
  wire [SNP_ID_W-1:0] fb_st_rsp_id;
  wire fb_st_rsp_state;
  wire fb_st_rsp_data;
  wire fb_st_rsp_stash;
  wire [SNP_ENTRY_W-1:0] fb_st_rsp_entry;

  reg fb_srsp_valid_q;
  reg fb_srsp_kind_q;
  reg [FSRSP_ID_W-1:0] fb_srsp_id_q;
  reg fb_srsp_state_q;
  reg fb_srsp_data_q;
  reg fb_srsp_stash_q;
  reg [SNP_ENTRY_W-1:0] fb_srsp_entry_q;
  wire fb_srsp_load = fb_connected_q && (!fb_srsp_valid_q || fab_srsp_ready);
  wire [SRSP_SRC-1:0] fb_srsp_req = {fb_st_rsp_valid, bk_compack_valid};
  wire [SRSP_SRC-1:0] fb_srsp_grant;

  lt_rr_arb #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .NUM_REQ(SRSP_SRC)
  ) u_srsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(fb_srsp_req),
      .accept(fb_srsp_load),
      .grant(fb_srsp_grant)
  );

  wire [SRSP_SRC-1:0] fb_srsp_take = fb_srsp_load ? fb_srsp_grant : {SRSP_SRC{1'b0}};
  assign fb_compack_ready = fb_srsp_take[NUM_BANKS-1:0];
  assign fb_st_rsp_ready  = fb_srsp_take[NUM_BANKS];

  reg [FTXN_W-1:0] fb_compack_txn;
  always @(*) begin
    fb_compack_txn = {FTXN_W{1'b0}};
    for (src_bank = 0; src_bank < NUM_BANKS; src_bank = src_bank + 1) begin
      if (fb_srsp_grant[src_bank])
        fb_compack_txn = fb_compack_txn | fb_txn_id(
          src_bank[FTXN_BANK_W-1:0],
          FTXN_KIND_MSHR,
          {{(FTXN_INDEX_W - MSHR_W) {1'b0}}, bk_compack_mshr[src_bank*MSHR_W+:MSHR_W]}
        );
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_srsp_valid_q <= 1'b0;
      fb_srsp_kind_q <= FSRSP_SNP_RESP;
      fb_srsp_id_q <= {FSRSP_ID_W{1'b0}};
      fb_srsp_state_q <= FSRSP_STATE_I;
      fb_srsp_data_q <= 1'b0;
      fb_srsp_stash_q <= 1'b0;
      fb_srsp_entry_q <= {SNP_ENTRY_W{1'b0}};
    end else if (fb_srsp_load) begin
      fb_srsp_valid_q <= (fb_srsp_req != {SRSP_SRC{1'b0}});
      if (fb_srsp_grant[NUM_BANKS]) begin
        fb_srsp_kind_q <= FSRSP_SNP_RESP;
        fb_srsp_id_q <= fb_st_rsp_id;
        fb_srsp_state_q <= fb_st_rsp_state;
        fb_srsp_data_q <= fb_st_rsp_data;
        fb_srsp_stash_q <= fb_st_rsp_stash;
        fb_srsp_entry_q <= fb_st_rsp_entry;
      end else begin
        fb_srsp_kind_q <= FSRSP_COMP_ACK;
        fb_srsp_id_q <= {1'b0, fb_compack_txn};
        fb_srsp_state_q <= FSRSP_STATE_I;
        fb_srsp_data_q <= 1'b0;
        fb_srsp_stash_q <= 1'b0;
      end
    end else if (fab_srsp_ready) begin
      fb_srsp_valid_q <= 1'b0;
    end
  end

  assign fab_srsp_valid = fb_srsp_valid_q;
  assign fab_srsp_kind = fb_srsp_kind_q;
  assign fab_srsp_id = fb_srsp_id_q;
  assign fab_srsp_state = fb_srsp_state_q;
  assign fab_srsp_data = fb_srsp_data_q;

  // Tell the tracker when a stash's answer has transferred
  wire fb_st_stash_sent = fb_srsp_valid_q && fab_srsp_ready && fb_srsp_stash_q;

  // Fabric transactions in flight, for steering checks
  reg [NUM_BANKS*MSHRS_PER_BANK-1:0] fb_read_open_q;
  reg [NUM_BANKS*MSHRS_PER_BANK-1:0] fb_read_half_q;
  reg [NUM_BANKS*WBB_ENTRIES-1:0] fb_write_open_q;

  wire fb_up_take = fab_up_valid && fb_port_up;
  wire fb_fill_in = fb_up_take && fab_up_data_valid;
  wire fb_comp_in = fb_up_take && fab_up_comp_valid;

  // A write waits for its COMP only once its data beat 1 has left on FDAT_DN
  wire fb_write_last = fb_dn_valid_q && fab_dn_ready && (fb_dn_kind_q == FDN_WRITE_DATA) &&
      fb_dn_beat_q;
  wire [FTXN_W-1:0] fb_write_last_txn = fb_dn_id_q[FTXN_W-1:0];

  // Match an incoming fill beat and COMP against the open transactions
  reg [NUM_BANKS*MSHRS_PER_BANK-1:0] fb_fill_hit;
  reg [NUM_BANKS*WBB_ENTRIES-1:0] fb_comp_hit;
  reg fb_fill_open;
  reg fb_fill_half;
  reg fb_comp_open;
  reg [NUM_BANKS*MSHRS_PER_BANK-1:0] fb_read_issue;
  reg [NUM_BANKS*WBB_ENTRIES-1:0] fb_write_issue;
  integer match_bank;
  integer match_index;
  always @(*) begin
    fb_fill_hit = {NUM_BANKS * MSHRS_PER_BANK{1'b0}};
    fb_comp_hit = {NUM_BANKS * WBB_ENTRIES{1'b0}};
    fb_read_issue = {NUM_BANKS * MSHRS_PER_BANK{1'b0}};
    fb_write_issue = {NUM_BANKS * WBB_ENTRIES{1'b0}};
    fb_fill_open = 1'b0;
    fb_fill_half = 1'b0;
    fb_comp_open = 1'b0;
    for (match_bank = 0; match_bank < NUM_BANKS; match_bank = match_bank + 1) begin
      for (match_index = 0; match_index < MSHRS_PER_BANK; match_index = match_index + 1) begin
        if (fab_up_txn_id == fb_txn_id(
                match_bank[FTXN_BANK_W-1:0], FTXN_KIND_MSHR, match_index[FTXN_INDEX_W-1:0]
            )) begin
          fb_fill_hit[match_bank*MSHRS_PER_BANK+match_index] = fb_fill_in;
          fb_fill_open = fb_read_open_q[match_bank*MSHRS_PER_BANK+match_index];
          fb_fill_half = fb_read_half_q[match_bank*MSHRS_PER_BANK+match_index];
        end
        if (fb_req_sent && !fb_req_write_q && (fb_req_txn_q == fb_txn_id(
                match_bank[FTXN_BANK_W-1:0], FTXN_KIND_MSHR, match_index[FTXN_INDEX_W-1:0]
            )))
          fb_read_issue[match_bank*MSHRS_PER_BANK+match_index] = 1'b1;
      end
      for (match_index = 0; match_index < WBB_ENTRIES; match_index = match_index + 1) begin
        if (fab_up_comp_txn_id == fb_txn_id(
                match_bank[FTXN_BANK_W-1:0], FTXN_KIND_WBB, match_index[FTXN_INDEX_W-1:0]
            )) begin
          fb_comp_hit[match_bank*WBB_ENTRIES+match_index] = fb_comp_in;
          fb_comp_open = fb_write_open_q[match_bank*WBB_ENTRIES+match_index];
        end
        if (fb_write_last && (fb_write_last_txn == fb_txn_id(
                match_bank[FTXN_BANK_W-1:0], FTXN_KIND_WBB, match_index[FTXN_INDEX_W-1:0]
            )))
          fb_write_issue[match_bank*WBB_ENTRIES+match_index] = 1'b1;
      end
    end
  end

  wire fb_fill_good = fb_fill_in && fb_fill_open && (fab_up_beat == fb_fill_half);
  wire fb_fill_no_entry = fb_fill_in && !fb_fill_open;
  wire fb_fill_bad_beat = fb_fill_in && fb_fill_open && (fab_up_beat != fb_fill_half);
  wire fb_comp_good = fb_comp_in && fb_comp_open;
  wire [NUM_BANKS*MSHRS_PER_BANK-1:0] fb_fill_close = fb_fill_good && fab_up_beat ? fb_fill_hit
                                                                                  : {NUM_BANKS * MSHRS_PER_BANK{1'b0}};
  wire [NUM_BANKS*MSHRS_PER_BANK-1:0] fb_fill_first = fb_fill_good && !fab_up_beat ? fb_fill_hit
                                                                                   : {NUM_BANKS * MSHRS_PER_BANK{1'b0}};
  wire [NUM_BANKS*WBB_ENTRIES-1:0] fb_comp_close = fb_comp_good ? fb_comp_hit : {NUM_BANKS * WBB_ENTRIES{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_read_open_q  <= {NUM_BANKS * MSHRS_PER_BANK{1'b0}};
      fb_read_half_q  <= {NUM_BANKS * MSHRS_PER_BANK{1'b0}};
      fb_write_open_q <= {NUM_BANKS * WBB_ENTRIES{1'b0}};
    end else begin
      fb_read_open_q  <= (fb_read_open_q & ~fb_fill_close) | fb_read_issue;
      fb_read_half_q  <= (fb_read_half_q & ~fb_fill_close & ~fb_read_issue) | fb_fill_first;
      fb_write_open_q <= (fb_write_open_q & ~fb_comp_close) | fb_write_issue;
    end
  end

  // Steer fill beats and COMPs to their banks
  reg [NUM_BANKS-1:0] fb_fill_valid_q;
  reg [MSHR_W-1:0] fb_fill_mshr_q;
  reg fb_fill_resp_q;
  reg fb_fill_beat_q;
  reg [BEAT_W-1:0] fb_fill_data_q;
  reg [BEAT_WORDS-1:0] fb_fill_poison_q;
  reg [NUM_BANKS-1:0] fb_comp_valid_q;
  reg [WBB_IDX_W-1:0] fb_comp_entry_q;
  reg [NUM_BANKS-1:0] fb_data_sent_valid_q;
  reg [WBB_IDX_W-1:0] fb_data_sent_entry_q;
  reg [PROT_ERR_W-1:0] fb_prot_err_q;
  reg [FTXN_W-1:0] fb_prot_fill_id_q;
  reg [FTXN_W-1:0] fb_prot_comp_id_q;

  wire [FTXN_BANK_W-1:0] fb_fill_bank = fab_up_txn_id[FTXN_W-1-:FTXN_BANK_W];
  wire [FTXN_BANK_W-1:0] fb_comp_bank = fab_up_comp_txn_id[FTXN_W-1-:FTXN_BANK_W];
  wire [FTXN_BANK_W-1:0] fb_data_sent_bank = fb_write_last_txn[FTXN_W-1-:FTXN_BANK_W];
  reg [NUM_BANKS-1:0] fb_fill_to;
  reg [NUM_BANKS-1:0] fb_comp_to;
  reg [NUM_BANKS-1:0] fb_data_sent_to;
  always @(*) begin
    for (src_bank = 0; src_bank < NUM_BANKS; src_bank = src_bank + 1) begin
      fb_fill_to[src_bank] = fb_fill_good && (fb_fill_bank == src_bank[FTXN_BANK_W-1:0]);
      fb_comp_to[src_bank] = fb_comp_good && (fb_comp_bank == src_bank[FTXN_BANK_W-1:0]);
      fb_data_sent_to[src_bank] = fb_write_last && (fb_data_sent_bank == src_bank[FTXN_BANK_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_fill_valid_q <= {NUM_BANKS{1'b0}};
      fb_comp_valid_q <= {NUM_BANKS{1'b0}};
      fb_data_sent_valid_q <= {NUM_BANKS{1'b0}};
      fb_prot_err_q <= {PROT_ERR_W{1'b0}};
      fb_prot_fill_id_q <= {FTXN_W{1'b0}};
      fb_prot_comp_id_q <= {FTXN_W{1'b0}};
    end else begin
      fb_fill_valid_q <= fb_fill_to;
      fb_comp_valid_q <= fb_comp_to;
      fb_data_sent_valid_q <= fb_data_sent_to;
      fb_prot_err_q <= {PROT_ERR_W{1'b0}};
      fb_prot_err_q[PROT_FUP_NO_ENTRY] <= fb_fill_no_entry;
      fb_prot_err_q[PROT_FUP_BAD_BEAT] <= fb_fill_bad_beat;
      fb_prot_err_q[PROT_COMP_NO_ENTRY] <= fb_comp_in && !fb_comp_open;
      if (fb_fill_in) fb_prot_fill_id_q <= fab_up_txn_id;
      if (fb_comp_in) fb_prot_comp_id_q <= fab_up_comp_txn_id;
    end
  end

  always @(posedge clk) begin
    if (fb_fill_in) begin
      fb_fill_mshr_q   <= fab_up_txn_id[MSHR_W-1:0];
      fb_fill_resp_q   <= fab_up_resp;
      fb_fill_beat_q   <= fab_up_beat;
      fb_fill_data_q   <= fab_up_data;
      fb_fill_poison_q <= fab_up_poison;
    end
    if (fb_comp_in) fb_comp_entry_q <= fab_up_comp_txn_id[WBB_IDX_W-1:0];
    if (fb_write_last) fb_data_sent_entry_q <= fb_write_last_txn[WBB_IDX_W-1:0];
  end

  assign fb_fill_valid = fb_fill_valid_q;
  assign fb_fill_mshr = fb_fill_mshr_q;
  assign fb_fill_resp = fb_fill_resp_q;
  assign fb_fill_beat = fb_fill_beat_q;
  assign fb_fill_data = fb_fill_data_q;
  assign fb_fill_poison = fb_fill_poison_q;
  assign fb_comp_valid = fb_comp_valid_q;
  assign fb_comp_entry = fb_comp_entry_q;
  assign fb_data_sent_valid = fb_data_sent_valid_q;
  assign fb_data_sent_entry = fb_data_sent_entry_q;
  wire fb_stash_bad_part;
  assign fab_prot_err = fb_prot_err_q
      | ({{(PROT_ERR_W - 1) {1'b0}}, fb_stash_bad_part} << PROT_STASH_BAD_PART);
  assign fab_prot_fill_id = fb_prot_fill_id_q;
  assign fab_prot_comp_id = fb_prot_comp_id_q;

  // Snoop tracker
  lt_snoop_tracker #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_snoop_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .fb_connected(fb_port_up),
      .fab_snp_valid(fab_snp_valid),
      .fab_snp_ready(fab_snp_ready),
      .fab_snp_type(fab_snp_type),
      .fab_snp_id(fab_snp_id),
      .fab_snp_addr(fab_snp_addr),
      .fab_snp_part(fab_snp_part),
      .csr_stash_enable(csr_stash_enable),
      .fb_snp_valid(fb_snp_valid),
      .bk_snp_ready(bk_snp_ready),
      .fb_snp_entry(fb_snp_entry),
      .fb_snp_kind(fb_snp_kind),
      .fb_snp_type(fb_snp_type),
      .fb_snp_addr(fb_snp_addr),
      .fb_snp_l1_dirty(fb_snp_l1_dirty),
      .fb_snp_data(fb_snp_data),
      .fb_snp_poison(fb_snp_poison),
      .bk_snp_result_valid(bk_snp_result_valid),
      .bk_snp_result_entry(bk_snp_result_entry),
      .bk_snp_result_code(bk_snp_result_code),
      .bk_snp_result_state(bk_snp_result_state),
      .bk_snp_result_data(bk_snp_result_data),
      .bk_snp_rdata_valid(bk_snp_rdata_valid),
      .bk_snp_rdata_entry(bk_snp_rdata_entry),
      .bk_snp_rdata(bk_snp_rdata),
      .bk_snp_rdata_poison(bk_snp_rdata_poison),
      .bk_snp_pack_valid(bk_snp_pack_valid),
      .bk_snp_pack_entry(bk_snp_pack_entry),
      .bk_snp_pack_data(bk_snp_pack_data),
      .bk_snp_pack_poison(bk_snp_pack_poison),
      .bk_snp_probe_done(bk_snp_probe_done),
      .bk_snp_wake(bk_snp_wake),
      .fb_st_rsp_valid(fb_st_rsp_valid),
      .fb_st_rsp_ready(fb_st_rsp_ready),
      .fb_st_rsp_id(fb_st_rsp_id),
      .fb_st_rsp_state(fb_st_rsp_state),
      .fb_st_rsp_data(fb_st_rsp_data),
      .fb_st_rsp_stash(fb_st_rsp_stash),
      .fb_st_rsp_entry(fb_st_rsp_entry),
      .fb_st_stash_sent(fb_st_stash_sent),
      .fb_st_stash_sent_entry(fb_srsp_entry_q),
      .fb_st_dn_valid(fb_st_dn_valid),
      .fb_st_dn_ready(fb_st_dn_ready),
      .fb_st_dn_id(fb_st_dn_id),
      .fb_st_dn_beat(fb_st_dn_beat),
      .fb_st_dn_data(fb_st_dn_data),
      .fb_st_dn_poison(fb_st_dn_poison),
      .fb_ifill_valid(fab_ifill_valid),
      .fb_ifill_part(fab_ifill_part),
      .fb_ifill_addr(fab_ifill_addr),
      .fb_stash_drop_valid(fab_stash_drop_valid),
      .fb_stash_drop_part(fab_stash_drop_part),
      .fb_stash_bad_part(fb_stash_bad_part),
      .fb_stash_bad_id(fab_prot_snp_id)
  );

endmodule
