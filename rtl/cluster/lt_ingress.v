// Core request and probe-ack ingress

module lt_ingress (
    clk,
    rst_n,
    bk_init_done,
    csr_core_part,
    core_req_valid,
    core_req_ready,
    core_req_opcode,
    core_req_txn_id,
    core_req_addr,
    core_req_beat,
    core_req_data,
    core_req_byte_mask,
    core_req_poison,
    core_pack_valid,
    core_pack_ready,
    core_pack_id,
    core_pack_state,
    core_pack_beat,
    core_pack_data,
    core_pack_poison,
    ig_req_valid,
    ig_req_core,
    ig_req_opcode,
    ig_req_txn,
    ig_req_addr,
    ig_req_part,
    ig_req_data,
    ig_req_mask,
    ig_req_poison,
    bk_credit_return,
    ig_pack_valid,
    ig_pack_issuer,
    ig_pack_state,
    ig_pack_data,
    ig_pack_poison,
    eg_prb_sent_valid,
    eg_prb_sent_id,
    ig_prot_err_valid,
    ig_prot_err_id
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
  `include "lt_hash.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Input queue entry holding one REQ beat with its bank and partition
  localparam ENTRY_OPCODE_LSB = 0;
  localparam ENTRY_TXN_LSB = ENTRY_OPCODE_LSB + REQ_OP_W;
  localparam ENTRY_ADDR_LSB = ENTRY_TXN_LSB + TXN_W;
  localparam ENTRY_BEAT_LSB = ENTRY_ADDR_LSB + LA_W;
  localparam ENTRY_DATA_LSB = ENTRY_BEAT_LSB + 1;
  localparam ENTRY_MASK_LSB = ENTRY_DATA_LSB + BEAT_W;
  localparam ENTRY_POISON_LSB = ENTRY_MASK_LSB + BEAT_BYTES;
  localparam ENTRY_BANK_LSB = ENTRY_POISON_LSB + BEAT_WORDS;
  localparam ENTRY_PART_LSB = ENTRY_BANK_LSB + BANK_W;
  localparam ENTRY_W = ENTRY_PART_LSB + PART_W;

  localparam CREDIT_W = $clog2(RB_SLOTS + 1);
  localparam RETURN_W = 2;
  localparam LINE_MASK_W = LINE_BYTES;
  localparam PROBES_PER_CORE = NUM_BANKS * (1 << PRB_ISSUER_W);

  input wire clk;
  input wire rst_n;
  input wire bk_init_done;
  input wire [NUM_CORES*PART_W-1:0] csr_core_part;
  input wire [NUM_CORES-1:0] core_req_valid;
  output wire [NUM_CORES-1:0] core_req_ready;
  input wire [NUM_CORES*REQ_OP_W-1:0] core_req_opcode;
  input wire [NUM_CORES*TXN_W-1:0] core_req_txn_id;
  input wire [NUM_CORES*LA_W-1:0] core_req_addr;
  input wire [NUM_CORES-1:0] core_req_beat;
  input wire [NUM_CORES*BEAT_W-1:0] core_req_data;
  input wire [NUM_CORES*BEAT_BYTES-1:0] core_req_byte_mask;
  input wire [NUM_CORES*BEAT_WORDS-1:0] core_req_poison;
  input wire [NUM_CORES-1:0] core_pack_valid;
  output wire [NUM_CORES-1:0] core_pack_ready;
  input wire [NUM_CORES*PRB_ID_W-1:0] core_pack_id;
  input wire [NUM_CORES*STATE_W-1:0] core_pack_state;
  input wire [NUM_CORES-1:0] core_pack_beat;
  input wire [NUM_CORES*BEAT_W-1:0] core_pack_data;
  input wire [NUM_CORES*BEAT_WORDS-1:0] core_pack_poison;
  output wire [NUM_BANKS-1:0] ig_req_valid;
  output wire [NUM_BANKS*CORE_W-1:0] ig_req_core;
  output wire [NUM_BANKS*REQ_OP_W-1:0] ig_req_opcode;
  output wire [NUM_BANKS*TXN_W-1:0] ig_req_txn;
  output wire [NUM_BANKS*LA_W-1:0] ig_req_addr;
  output wire [NUM_BANKS*PART_W-1:0] ig_req_part;
  output wire [NUM_BANKS*LINE_W-1:0] ig_req_data;
  output wire [NUM_BANKS*LINE_MASK_W-1:0] ig_req_mask;
  output wire [NUM_BANKS*LINE_WORDS-1:0] ig_req_poison;
  input wire [NUM_BANKS*NUM_CORES*RETURN_W-1:0] bk_credit_return;
  output wire [NUM_BANKS*NUM_CORES-1:0] ig_pack_valid;
  output wire [NUM_CORES*PRB_ISSUER_W-1:0] ig_pack_issuer;
  output wire [NUM_CORES*STATE_W-1:0] ig_pack_state;
  output wire [NUM_CORES*LINE_W-1:0] ig_pack_data;
  output wire [NUM_CORES*LINE_WORDS-1:0] ig_pack_poison;
  input wire [NUM_CORES-1:0] eg_prb_sent_valid;
  input wire [NUM_CORES*PRB_ID_W-1:0] eg_prb_sent_id;
  output wire [NUM_CORES-1:0] ig_prot_err_valid;
  output wire [NUM_CORES*PRB_ID_W-1:0] ig_prot_err_id;

  // Open the ports once the init sweep is over
  reg ig_live_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ig_live_q <= 1'b0;
    else ig_live_q <= 1'b1;
  end

  // Gate the banks' flag with a local flop, so the ports stay closed before the first reset edge
  wire ig_open = ig_live_q && bk_init_done;

  // Per-core dispatch candidates
  wire [NUM_CORES-1:0] ig_cand_valid;
  wire [NUM_CORES*BANK_W-1:0] ig_cand_bank;
  wire [NUM_CORES*REQ_OP_W-1:0] ig_cand_opcode;
  wire [NUM_CORES*TXN_W-1:0] ig_cand_txn;
  wire [NUM_CORES*LA_W-1:0] ig_cand_addr;
  wire [NUM_CORES*PART_W-1:0] ig_cand_part;
  wire [NUM_CORES*LINE_W-1:0] ig_cand_data;
  wire [NUM_CORES*LINE_MASK_W-1:0] ig_cand_mask;
  wire [NUM_CORES*LINE_WORDS-1:0] ig_cand_poison;

  // Grants per bank and core, and the resulting pops per core
  wire [NUM_BANKS*NUM_CORES-1:0] ig_grant;
  wire [NUM_CORES-1:0] ig_core_taken;

  genvar core;
  genvar bank;
  generate
    for (core = 0; core < NUM_CORES; core = core + 1) begin : g_core
      // Input queue of two beats, with both entries visible so a WRITE_BACK leaves whole
      reg [ENTRY_W-1:0] ig_entry0_q;
      reg [ENTRY_W-1:0] ig_entry1_q;
      reg [1:0] ig_count_q;

      wire [LA_W-1:0] ig_in_addr = core_req_addr[core*LA_W+:LA_W];
      wire [ENTRY_W-1:0] ig_in_entry = {
        csr_core_part[core*PART_W+:PART_W],
        lt_bank_of(ig_in_addr),
        core_req_poison[core*BEAT_WORDS+:BEAT_WORDS],
        core_req_byte_mask[core*BEAT_BYTES+:BEAT_BYTES],
        core_req_data[core*BEAT_W+:BEAT_W],
        core_req_beat[core],
        ig_in_addr,
        core_req_txn_id[core*TXN_W+:TXN_W],
        core_req_opcode[core*REQ_OP_W+:REQ_OP_W]
      };

      wire ig_in_ready = ig_open && (ig_count_q != 2'd2);
      wire ig_push = core_req_valid[core] && ig_in_ready;
      assign core_req_ready[core] = ig_in_ready;

      // Decode the head entry
      wire [REQ_OP_W-1:0] ig_head_opcode = ig_entry0_q[ENTRY_OPCODE_LSB+:REQ_OP_W];
      wire ig_head_beat = ig_entry0_q[ENTRY_BEAT_LSB];
      wire [BEAT_W-1:0] ig_head_data = ig_entry0_q[ENTRY_DATA_LSB+:BEAT_W];
      wire [BEAT_BYTES-1:0] ig_head_mask = ig_entry0_q[ENTRY_MASK_LSB+:BEAT_BYTES];
      wire [BEAT_WORDS-1:0] ig_head_poison = ig_entry0_q[ENTRY_POISON_LSB+:BEAT_WORDS];
      wire ig_head_wb = (ig_head_opcode == OP_WRITE_BACK);
      wire ig_head_partial = (ig_head_opcode == OP_WRITE_PARTIAL);
      wire ig_head_complete = !ig_head_wb || (ig_count_q == 2'd2);

      // Build the line-wide request
      reg [LINE_W-1:0] ig_line_data;
      reg [LINE_MASK_W-1:0] ig_line_mask;
      reg [LINE_WORDS-1:0] ig_line_poison;
      always @(*) begin
        ig_line_data   = {LINE_W{1'b0}};
        ig_line_mask   = {LINE_MASK_W{1'b0}};
        ig_line_poison = {LINE_WORDS{1'b0}};
        if (ig_head_wb) begin
          ig_line_data   = {ig_entry1_q[ENTRY_DATA_LSB+:BEAT_W], ig_head_data};
          ig_line_mask   = {LINE_MASK_W{1'b1}};
          ig_line_poison = {ig_entry1_q[ENTRY_POISON_LSB+:BEAT_WORDS], ig_head_poison};
        end else if (ig_head_partial && ig_head_beat) begin
          ig_line_data[BEAT_W+:BEAT_W] = ig_head_data;
          ig_line_mask[BEAT_BYTES+:BEAT_BYTES] = ig_head_mask;
          ig_line_poison[BEAT_WORDS+:BEAT_WORDS] = ig_head_poison;
        end else if (ig_head_partial) begin
          ig_line_data[0+:BEAT_W] = ig_head_data;
          ig_line_mask[0+:BEAT_BYTES] = ig_head_mask;
          ig_line_poison[0+:BEAT_WORDS] = ig_head_poison;
        end
      end

      // Credits for every bank's request buffer
      reg [NUM_BANKS*CREDIT_W-1:0] ig_credit_q;
      wire [BANK_W-1:0] ig_head_bank = ig_entry0_q[ENTRY_BANK_LSB+:BANK_W];
      reg ig_head_credit;
      integer credit_bank;
      always @(*) begin
        ig_head_credit = 1'b0;
        for (credit_bank = 0; credit_bank < NUM_BANKS; credit_bank = credit_bank + 1) begin
          if ((ig_head_bank == credit_bank[BANK_W-1:0])
              && (ig_credit_q[credit_bank*CREDIT_W+:CREDIT_W] != {CREDIT_W{1'b0}}))
            ig_head_credit = 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (credit_bank = 0; credit_bank < NUM_BANKS; credit_bank = credit_bank + 1) begin
            ig_credit_q[credit_bank*CREDIT_W+:CREDIT_W] <= RB_SLOTS[CREDIT_W-1:0];
          end
        end else begin
          for (credit_bank = 0; credit_bank < NUM_BANKS; credit_bank = credit_bank + 1) begin
            ig_credit_q[credit_bank*CREDIT_W+:CREDIT_W] <=
                ig_credit_q[credit_bank*CREDIT_W+:CREDIT_W]
                + {{(CREDIT_W - RETURN_W) {1'b0}},
                   bk_credit_return[(credit_bank*NUM_CORES+core)*RETURN_W+:RETURN_W]}
                - {{(CREDIT_W - 1) {1'b0}}, ig_grant[credit_bank*NUM_CORES+core]};
          end
        end
      end

      assign ig_cand_valid[core] = (ig_count_q != 2'd0) && ig_head_complete && ig_head_credit;
      assign ig_cand_bank[core*BANK_W+:BANK_W] = ig_head_bank;
      assign ig_cand_opcode[core*REQ_OP_W+:REQ_OP_W] = ig_head_opcode;
      assign ig_cand_txn[core*TXN_W+:TXN_W] = ig_entry0_q[ENTRY_TXN_LSB+:TXN_W];
      assign ig_cand_addr[core*LA_W+:LA_W] = ig_entry0_q[ENTRY_ADDR_LSB+:LA_W];
      assign ig_cand_part[core*PART_W+:PART_W] = ig_entry0_q[ENTRY_PART_LSB+:PART_W];
      assign ig_cand_data[core*LINE_W+:LINE_W] = ig_line_data;
      assign ig_cand_mask[core*LINE_MASK_W+:LINE_MASK_W] = ig_line_mask;
      assign ig_cand_poison[core*LINE_WORDS+:LINE_WORDS] = ig_line_poison;

      // Pop one beat, or both beats of a WRITE_BACK
      wire [1:0] ig_pop_count = !ig_core_taken[core] ? 2'd0 : (ig_head_wb ? 2'd2 : 2'd1);
      wire [1:0] ig_kept = ig_count_q - ig_pop_count;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) ig_count_q <= 2'd0;
        else ig_count_q <= ig_kept + {1'b0, ig_push};
      end

      always @(posedge clk) begin
        if ((ig_pop_count == 2'd1) && (ig_count_q == 2'd2)) ig_entry0_q <= ig_entry1_q;
        if (ig_push && (ig_kept == 2'd0)) ig_entry0_q <= ig_in_entry;
        if (ig_push && (ig_kept == 2'd1)) ig_entry1_q <= ig_in_entry;
      end

      // Probe IDs outstanding at this core, set when the probe transfers
      reg [PROBES_PER_CORE-1:0] ig_probe_open_q;
      wire [PRB_ID_W-1:0] ig_pack_in_id = core_pack_id[core*PRB_ID_W+:PRB_ID_W];
      wire [PRB_ID_W-1:0] ig_sent_id = eg_prb_sent_id[core*PRB_ID_W+:PRB_ID_W];
      reg ig_pack_known;
      integer probe;
      always @(*) begin
        ig_pack_known = 1'b0;
        for (probe = 0; probe < PROBES_PER_CORE; probe = probe + 1) begin
          if (ig_pack_in_id == probe[PRB_ID_W-1:0]) ig_pack_known = ig_probe_open_q[probe];
        end
      end

      // Hold an M ack until its second beat
      wire ig_pack_take = core_pack_valid[core] && ig_open;
      wire ig_pack_in_m = (core_pack_state[core*STATE_W+:STATE_W] == ST_M);
      wire ig_pack_in_beat = core_pack_beat[core];
      reg ig_pend_q;
      reg ig_pend_ok_q;
      reg [PRB_ID_W-1:0] ig_pend_id_q;
      reg ig_pack_valid_q;
      reg [PRB_ID_W-1:0] ig_pack_id_q;
      reg [STATE_W-1:0] ig_pack_state_q;
      reg [LINE_W-1:0] ig_pack_data_q;
      reg [LINE_WORDS-1:0] ig_pack_poison_q;
      reg ig_err_q;
      reg [PRB_ID_W-1:0] ig_err_id_q;

      wire ig_first_beat = ig_pack_take && !ig_pack_in_beat;
      wire ig_second_beat = ig_pack_take && ig_pack_in_beat;
      wire ig_deliver = (ig_first_beat && !ig_pack_in_m && ig_pack_known)
          || (ig_second_beat && ig_pend_q && ig_pend_ok_q);
      wire ig_reject = (ig_first_beat && !ig_pack_known)
          || (ig_second_beat && !(ig_pend_q && ig_pend_ok_q));
      wire [PRB_ID_W-1:0] ig_close_id = ig_second_beat ? ig_pend_id_q : ig_pack_in_id;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ig_pend_q <= 1'b0;
          ig_pend_ok_q <= 1'b0;
          ig_pend_id_q <= {PRB_ID_W{1'b0}};
          ig_pack_valid_q <= 1'b0;
          ig_pack_id_q <= {PRB_ID_W{1'b0}};
          ig_pack_state_q <= ST_I;
          ig_err_q <= 1'b0;
          ig_err_id_q <= {PRB_ID_W{1'b0}};
          ig_probe_open_q <= {PROBES_PER_CORE{1'b0}};
        end else begin
          if (ig_first_beat) begin
            ig_pend_q <= ig_pack_in_m;
            ig_pend_ok_q <= ig_pack_known;
            ig_pend_id_q <= ig_pack_in_id;
          end else if (ig_second_beat) begin
            ig_pend_q <= 1'b0;
          end
          ig_pack_valid_q <= ig_deliver;
          if (ig_deliver) begin
            ig_pack_id_q <= ig_close_id;
            ig_pack_state_q <= core_pack_state[core*STATE_W+:STATE_W];
          end
          ig_err_q <= ig_reject;
          if (ig_reject) ig_err_id_q <= ig_pack_in_id;
          for (probe = 0; probe < PROBES_PER_CORE; probe = probe + 1) begin
            if (eg_prb_sent_valid[core] && (ig_sent_id == probe[PRB_ID_W-1:0]))
              ig_probe_open_q[probe] <= 1'b1;
            if (ig_deliver && (ig_close_id == probe[PRB_ID_W-1:0])) ig_probe_open_q[probe] <= 1'b0;
          end
        end
      end

      // Keep the line in one register, since the next ack's beat 0 lands after the bank took this one
      always @(posedge clk) begin
        if (ig_pack_take && !ig_pack_in_beat) begin
          ig_pack_data_q[0+:BEAT_W] <= core_pack_data[core*BEAT_W+:BEAT_W];
          ig_pack_poison_q[0+:BEAT_WORDS] <= core_pack_poison[core*BEAT_WORDS+:BEAT_WORDS];
          ig_pack_data_q[BEAT_W+:BEAT_W] <= {BEAT_W{1'b0}};
          ig_pack_poison_q[BEAT_WORDS+:BEAT_WORDS] <= {BEAT_WORDS{1'b0}};
        end
        if (ig_pack_take && ig_pack_in_beat) begin
          ig_pack_data_q[BEAT_W+:BEAT_W] <= core_pack_data[core*BEAT_W+:BEAT_W];
          ig_pack_poison_q[BEAT_WORDS+:BEAT_WORDS] <= core_pack_poison[core*BEAT_WORDS+:BEAT_WORDS];
        end
      end

      assign core_pack_ready[core] = ig_open;
      assign ig_pack_issuer[core*PRB_ISSUER_W+:PRB_ISSUER_W] = ig_pack_id_q[PRB_ISSUER_W-1:0];
      assign ig_pack_state[core*STATE_W+:STATE_W] = ig_pack_state_q;
      assign ig_pack_data[core*LINE_W+:LINE_W] = ig_pack_data_q;
      assign ig_pack_poison[core*LINE_WORDS+:LINE_WORDS] = ig_pack_poison_q;
      assign ig_prot_err_valid[core] = ig_err_q;
      assign ig_prot_err_id[core*PRB_ID_W+:PRB_ID_W] = ig_err_id_q;

      // Steer the ack to the bank named in its probe ID
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_pack_bank
        assign ig_pack_valid[bank*NUM_CORES+core] = ig_pack_valid_q
            && (ig_pack_id_q[PRB_ISSUER_W+:PRB_BANK_W] == bank[PRB_BANK_W-1:0]);
      end
    end

    // One request per bank and cycle, round robin over the cores
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      reg [NUM_CORES-1:0] ig_bank_req;
      integer req_core;
      always @(*) begin
        for (req_core = 0; req_core < NUM_CORES; req_core = req_core + 1) begin
          ig_bank_req[req_core] = ig_cand_valid[req_core]
              && (ig_cand_bank[req_core*BANK_W+:BANK_W] == bank[BANK_W-1:0]);
        end
      end

      lt_rr_arb #(
          .NUM_CORES(NUM_CORES),
          .NUM_WAYS(NUM_WAYS),
          .NUM_BANKS(NUM_BANKS),
          .SETS_PER_BANK(SETS_PER_BANK),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .PA_WIDTH(PA_WIDTH),
          .NUM_REQ(NUM_CORES)
      ) u_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req(ig_bank_req),
          .accept(1'b1),
          .grant(ig_grant[bank*NUM_CORES+:NUM_CORES])
      );

      // Select the granted core's request
      reg [CORE_W-1:0] ig_sel_core;
      reg [REQ_OP_W-1:0] ig_sel_opcode;
      reg [TXN_W-1:0] ig_sel_txn;
      reg [LA_W-1:0] ig_sel_addr;
      reg [PART_W-1:0] ig_sel_part;
      reg [LINE_W-1:0] ig_sel_data;
      reg [LINE_MASK_W-1:0] ig_sel_mask;
      reg [LINE_WORDS-1:0] ig_sel_poison;
      always @(*) begin
        ig_sel_core = {CORE_W{1'b0}};
        ig_sel_opcode = {REQ_OP_W{1'b0}};
        ig_sel_txn = {TXN_W{1'b0}};
        ig_sel_addr = {LA_W{1'b0}};
        ig_sel_part = {PART_W{1'b0}};
        ig_sel_data = {LINE_W{1'b0}};
        ig_sel_mask = {LINE_MASK_W{1'b0}};
        ig_sel_poison = {LINE_WORDS{1'b0}};
        for (req_core = 0; req_core < NUM_CORES; req_core = req_core + 1) begin
          if (ig_grant[bank*NUM_CORES+req_core]) begin
            ig_sel_core = ig_sel_core | req_core[CORE_W-1:0];
            ig_sel_opcode = ig_sel_opcode | ig_cand_opcode[req_core*REQ_OP_W+:REQ_OP_W];
            ig_sel_txn = ig_sel_txn | ig_cand_txn[req_core*TXN_W+:TXN_W];
            ig_sel_addr = ig_sel_addr | ig_cand_addr[req_core*LA_W+:LA_W];
            ig_sel_part = ig_sel_part | ig_cand_part[req_core*PART_W+:PART_W];
            ig_sel_data = ig_sel_data | ig_cand_data[req_core*LINE_W+:LINE_W];
            ig_sel_mask = ig_sel_mask | ig_cand_mask[req_core*LINE_MASK_W+:LINE_MASK_W];
            ig_sel_poison = ig_sel_poison | ig_cand_poison[req_core*LINE_WORDS+:LINE_WORDS];
          end
        end
      end

      // Register the request toward the bank
      reg ig_req_valid_q;
      reg [CORE_W-1:0] ig_req_core_q;
      reg [REQ_OP_W-1:0] ig_req_opcode_q;
      reg [TXN_W-1:0] ig_req_txn_q;
      reg [LA_W-1:0] ig_req_addr_q;
      reg [PART_W-1:0] ig_req_part_q;
      reg [LINE_W-1:0] ig_req_data_q;
      reg [LINE_MASK_W-1:0] ig_req_mask_q;
      reg [LINE_WORDS-1:0] ig_req_poison_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ig_req_valid_q <= 1'b0;
          ig_req_core_q <= {CORE_W{1'b0}};
          ig_req_opcode_q <= {REQ_OP_W{1'b0}};
          ig_req_txn_q <= {TXN_W{1'b0}};
        end else begin
          ig_req_valid_q <= (ig_bank_req != {NUM_CORES{1'b0}});
          ig_req_core_q <= ig_sel_core;
          ig_req_opcode_q <= ig_sel_opcode;
          ig_req_txn_q <= ig_sel_txn;
        end
      end

      always @(posedge clk) begin
        ig_req_addr_q   <= ig_sel_addr;
        ig_req_part_q   <= ig_sel_part;
        ig_req_data_q   <= ig_sel_data;
        ig_req_mask_q   <= ig_sel_mask;
        ig_req_poison_q <= ig_sel_poison;
      end

      assign ig_req_valid[bank] = ig_req_valid_q;
      assign ig_req_core[bank*CORE_W+:CORE_W] = ig_req_core_q;
      assign ig_req_opcode[bank*REQ_OP_W+:REQ_OP_W] = ig_req_opcode_q;
      assign ig_req_txn[bank*TXN_W+:TXN_W] = ig_req_txn_q;
      assign ig_req_addr[bank*LA_W+:LA_W] = ig_req_addr_q;
      assign ig_req_part[bank*PART_W+:PART_W] = ig_req_part_q;
      assign ig_req_data[bank*LINE_W+:LINE_W] = ig_req_data_q;
      assign ig_req_mask[bank*LINE_MASK_W+:LINE_MASK_W] = ig_req_mask_q;
      assign ig_req_poison[bank*LINE_WORDS+:LINE_WORDS] = ig_req_poison_q;
    end

    // A core is popped when the bank of its head granted it
    for (core = 0; core < NUM_CORES; core = core + 1) begin : g_taken
      reg ig_taken;
      integer grant_bank;
      always @(*) begin
        ig_taken = 1'b0;
        for (grant_bank = 0; grant_bank < NUM_BANKS; grant_bank = grant_bank + 1) begin
          ig_taken = ig_taken | ig_grant[grant_bank*NUM_CORES+core];
        end
      end
      assign ig_core_taken[core] = ig_taken;
    end
  endgenerate

endmodule
