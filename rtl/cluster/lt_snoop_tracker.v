// Fabric snoop tracker

module lt_snoop_tracker (
    clk,
    rst_n,
    fb_connected,
    fab_snp_valid,
    fab_snp_ready,
    fab_snp_type,
    fab_snp_id,
    fab_snp_addr,
    fab_snp_part,
    csr_stash_enable,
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
    fb_st_rsp_valid,
    fb_st_rsp_ready,
    fb_st_rsp_id,
    fb_st_rsp_state,
    fb_st_rsp_data,
    fb_st_rsp_stash,
    fb_st_rsp_entry,
    fb_st_stash_sent,
    fb_st_stash_sent_entry,
    fb_st_dn_valid,
    fb_st_dn_ready,
    fb_st_dn_id,
    fb_st_dn_beat,
    fb_st_dn_data,
    fb_st_dn_poison,
    fb_ifill_valid,
    fb_ifill_part,
    fb_ifill_addr,
    fb_stash_drop_valid,
    fb_stash_drop_part,
    fb_stash_bad_part,
    fb_stash_bad_id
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
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Entry phases
  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PH_SEND = 3'd0;
  localparam [PHASE_W-1:0] PH_WAIT_RESULT = 3'd1;
  localparam [PHASE_W-1:0] PH_WAIT_WAKE = 3'd2;
  localparam [PHASE_W-1:0] PH_WAIT_PROBE = 3'd3;
  localparam [PHASE_W-1:0] PH_ANSWER = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire fb_connected;
  input wire fab_snp_valid;
  output wire fab_snp_ready;
  input wire [FSNP_TYPE_W-1:0] fab_snp_type;
  input wire [SNP_ID_W-1:0] fab_snp_id;
  input wire [LA_W-1:0] fab_snp_addr;
  input wire [PART_W-1:0] fab_snp_part;
  input wire [NUM_CORES-1:0] csr_stash_enable;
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
  output wire fb_st_rsp_valid;
  input wire fb_st_rsp_ready;
  output wire [SNP_ID_W-1:0] fb_st_rsp_id;
  output wire fb_st_rsp_state;
  output wire fb_st_rsp_data;
  output wire fb_st_rsp_stash;
  output wire [SNP_ENTRY_W-1:0] fb_st_rsp_entry;
  input wire fb_st_stash_sent;
  input wire [SNP_ENTRY_W-1:0] fb_st_stash_sent_entry;
  output wire fb_st_dn_valid;
  input wire fb_st_dn_ready;
  output wire [SNP_ID_W-1:0] fb_st_dn_id;
  output wire fb_st_dn_beat;
  output wire [BEAT_W-1:0] fb_st_dn_data;
  output wire [BEAT_WORDS-1:0] fb_st_dn_poison;
  output wire [NUM_BANKS-1:0] fb_ifill_valid;
  output wire [PART_W-1:0] fb_ifill_part;
  output wire [LA_W-1:0] fb_ifill_addr;
  output wire fb_stash_drop_valid;
  output wire [PART_W-1:0] fb_stash_drop_part;
  output wire fb_stash_bad_part;
  output wire [SNP_ID_W-1:0] fb_stash_bad_id;

  // Entry state
  reg [SNP_ENTRIES-1:0] fb_valid_q;
  reg [SNP_ENTRIES*PHASE_W-1:0] fb_phase_q;
  reg [SNP_ENTRIES-1:0] fb_kind_q;
  reg [SNP_ENTRIES-1:0] fb_type_q;
  reg [SNP_ENTRIES*SNP_ID_W-1:0] fb_id_q;
  reg [SNP_ENTRIES*LA_W-1:0] fb_addr_q;
  reg [SNP_ENTRIES*BANK_W-1:0] fb_bank_q;
  reg [SNP_ENTRIES-1:0] fb_woken_q;
  reg [SNP_ENTRIES-1:0] fb_probed_q;
  reg [SNP_ENTRIES-1:0] fb_l1_dirty_q;
  reg [SNP_ENTRIES-1:0] fb_rdata_seen_q;
  reg [SNP_ENTRIES-1:0] fb_rsp_pending_q;
  reg [SNP_ENTRIES-1:0] fb_dn_pending_q;
  reg [SNP_ENTRIES-1:0] fb_with_data_q;
  reg [SNP_ENTRIES-1:0] fb_state_q;
  reg [SNP_ENTRIES*LINE_W-1:0] fb_buf_q;
  reg [SNP_ENTRIES*LINE_WORDS-1:0] fb_buf_poison_q;
  reg [SNP_ENTRIES-1:0] fb_stash_q;
  reg [SNP_ENTRIES*PART_W-1:0] fb_part_q;

  // Allocate the lowest free entry
  reg [SNP_ENTRIES-1:0] fb_alloc;
  integer entry;
  always @(*) begin
    fb_alloc = {SNP_ENTRIES{1'b0}};
    for (entry = SNP_ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (!fb_valid_q[entry]) begin
        fb_alloc = {SNP_ENTRIES{1'b0}};
        fb_alloc[entry] = 1'b1;
      end
    end
  end

  assign fab_snp_ready = fb_connected && (fb_valid_q != {SNP_ENTRIES{1'b1}});
  wire fb_accept = fab_snp_valid && fab_snp_ready;

  // Sort the new snoop: a stash, or a lookup of SNP_SHARED or SNP_INV (type 3 acts as SNP_INV)
  wire fb_new_stash = (fab_snp_type == FSNP_STASH);
  wire fb_new_type = (fab_snp_type == FSNP_SHARED) ? SNP_SHARED : SNP_INV;
  wire fb_new_bad_part = fb_new_stash && ({1'b0, fab_snp_part} >= NUM_CORES[PART_W:0]);

  // Hold the picked entry of each bank until the bank takes it
  wire [NUM_BANKS*SNP_ENTRIES-1:0] fb_pick;
  reg [NUM_BANKS-1:0] fb_sel_valid_q;
  reg [NUM_BANKS*SNP_ENTRY_W-1:0] fb_sel_entry_q;

  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      reg [SNP_ENTRIES-1:0] fb_send_req;
      integer req_entry;
      always @(*) begin
        for (req_entry = 0; req_entry < SNP_ENTRIES; req_entry = req_entry + 1) begin
          fb_send_req[req_entry] = fb_valid_q[req_entry]
              && (fb_phase_q[req_entry*PHASE_W+:PHASE_W] == PH_SEND)
              && (fb_bank_q[req_entry*BANK_W+:BANK_W] == bank[BANK_W-1:0]);
        end
      end

      wire fb_sel_load = !fb_sel_valid_q[bank] || bk_snp_ready[bank];
      wire [SNP_ENTRIES-1:0] fb_send_grant;

      lt_rr_arb #(
          .NUM_CORES(NUM_CORES),
          .NUM_WAYS(NUM_WAYS),
          .NUM_BANKS(NUM_BANKS),
          .SETS_PER_BANK(SETS_PER_BANK),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .PA_WIDTH(PA_WIDTH),
          .NUM_REQ(SNP_ENTRIES)
      ) u_send_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req(fb_send_req),
          .accept(fb_sel_load),
          .grant(fb_send_grant)
      );

      assign fb_pick[bank*SNP_ENTRIES+:SNP_ENTRIES] = fb_sel_load ? fb_send_grant : {SNP_ENTRIES{1'b0}};

      reg [SNP_ENTRY_W-1:0] fb_pick_index;
      always @(*) begin
        fb_pick_index = {SNP_ENTRY_W{1'b0}};
        for (req_entry = 0; req_entry < SNP_ENTRIES; req_entry = req_entry + 1) begin
          if (fb_send_grant[req_entry]) fb_pick_index = fb_pick_index | req_entry[SNP_ENTRY_W-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fb_sel_valid_q[bank] <= 1'b0;
          fb_sel_entry_q[bank*SNP_ENTRY_W+:SNP_ENTRY_W] <= {SNP_ENTRY_W{1'b0}};
        end else if (fb_sel_load) begin
          fb_sel_valid_q[bank] <= (fb_send_req != {SNP_ENTRIES{1'b0}});
          fb_sel_entry_q[bank*SNP_ENTRY_W+:SNP_ENTRY_W] <= fb_pick_index;
        end
      end

      // Present the held entry
      reg fb_out_kind;
      reg fb_out_type;
      reg [LA_W-1:0] fb_out_addr;
      reg fb_out_l1_dirty;
      reg [LINE_W-1:0] fb_out_data;
      reg [LINE_WORDS-1:0] fb_out_poison;
      always @(*) begin
        fb_out_kind = 1'b0;
        fb_out_type = 1'b0;
        fb_out_addr = {LA_W{1'b0}};
        fb_out_l1_dirty = 1'b0;
        fb_out_data = {LINE_W{1'b0}};
        fb_out_poison = {LINE_WORDS{1'b0}};
        for (req_entry = 0; req_entry < SNP_ENTRIES; req_entry = req_entry + 1) begin
          if (fb_sel_entry_q[bank*SNP_ENTRY_W+:SNP_ENTRY_W] == req_entry[SNP_ENTRY_W-1:0]) begin
            fb_out_kind = fb_kind_q[req_entry];
            fb_out_type = fb_type_q[req_entry];
            fb_out_addr = fb_addr_q[req_entry*LA_W+:LA_W];
            fb_out_l1_dirty = fb_l1_dirty_q[req_entry];
            fb_out_data = fb_buf_q[req_entry*LINE_W+:LINE_W];
            fb_out_poison = fb_buf_poison_q[req_entry*LINE_WORDS+:LINE_WORDS];
          end
        end
      end

      assign fb_snp_valid[bank] = fb_sel_valid_q[bank];
      assign fb_snp_entry[bank*SNP_ENTRY_W+:SNP_ENTRY_W] = fb_sel_entry_q[bank*SNP_ENTRY_W+:SNP_ENTRY_W];
      assign fb_snp_kind[bank] = fb_out_kind;
      assign fb_snp_type[bank] = fb_out_type;
      assign fb_snp_addr[bank*LA_W+:LA_W] = fb_out_addr;
      assign fb_snp_l1_dirty[bank] = fb_out_l1_dirty;
      assign fb_snp_data[bank*LINE_W+:LINE_W] = fb_out_data;
      assign fb_snp_poison[bank*LINE_WORDS+:LINE_WORDS] = fb_out_poison;
    end
  endgenerate

  // Move an entry's response to the output register when picked
  reg fb_rsp_valid_q;
  reg [SNP_ID_W-1:0] fb_rsp_id_q;
  reg fb_rsp_state_q;
  reg fb_rsp_data_q;
  reg fb_rsp_stash_q;
  reg [SNP_ENTRY_W-1:0] fb_rsp_entry_q;
  wire fb_rsp_load = !fb_rsp_valid_q || fb_st_rsp_ready;
  wire [SNP_ENTRIES-1:0] fb_rsp_grant;

  lt_rr_arb #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .NUM_REQ(SNP_ENTRIES)
  ) u_rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(fb_rsp_pending_q),
      .accept(fb_rsp_load),
      .grant(fb_rsp_grant)
  );

  wire [SNP_ENTRIES-1:0] fb_rsp_take = fb_rsp_load ? fb_rsp_grant : {SNP_ENTRIES{1'b0}};

  reg [SNP_ID_W-1:0] fb_rsp_pick_id;
  reg fb_rsp_pick_state;
  reg fb_rsp_pick_data;
  reg fb_rsp_pick_stash;
  reg [SNP_ENTRY_W-1:0] fb_rsp_pick_entry;
  always @(*) begin
    fb_rsp_pick_id = {SNP_ID_W{1'b0}};
    fb_rsp_pick_state = 1'b0;
    fb_rsp_pick_data = 1'b0;
    fb_rsp_pick_stash = 1'b0;
    fb_rsp_pick_entry = {SNP_ENTRY_W{1'b0}};
    for (entry = 0; entry < SNP_ENTRIES; entry = entry + 1) begin
      if (fb_rsp_grant[entry]) begin
        fb_rsp_pick_id = fb_rsp_pick_id | fb_id_q[entry*SNP_ID_W+:SNP_ID_W];
        fb_rsp_pick_state = fb_rsp_pick_state | fb_state_q[entry];
        fb_rsp_pick_data = fb_rsp_pick_data | fb_with_data_q[entry];
        fb_rsp_pick_stash = fb_rsp_pick_stash | fb_stash_q[entry];
        fb_rsp_pick_entry = fb_rsp_pick_entry | entry[SNP_ENTRY_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_rsp_valid_q <= 1'b0;
      fb_rsp_id_q <= {SNP_ID_W{1'b0}};
      fb_rsp_state_q <= 1'b0;
      fb_rsp_data_q <= 1'b0;
      fb_rsp_stash_q <= 1'b0;
      fb_rsp_entry_q <= {SNP_ENTRY_W{1'b0}};
    end else if (fb_rsp_load) begin
      fb_rsp_valid_q <= (fb_rsp_pending_q != {SNP_ENTRIES{1'b0}});
      fb_rsp_id_q <= fb_rsp_pick_id;
      fb_rsp_state_q <= fb_rsp_pick_state;
      fb_rsp_data_q <= fb_rsp_pick_data;
      fb_rsp_stash_q <= fb_rsp_pick_stash;
      fb_rsp_entry_q <= fb_rsp_pick_entry;
    end
  end

  assign fb_st_rsp_valid = fb_rsp_valid_q;
  assign fb_st_rsp_id = fb_rsp_id_q;
  assign fb_st_rsp_state = fb_rsp_state_q;
  assign fb_st_rsp_data = fb_rsp_data_q;
  assign fb_st_rsp_stash = fb_rsp_stash_q;
  assign fb_st_rsp_entry = fb_rsp_entry_q;

  // Push the fill or report the drop once a stash's answer has transferred
  reg [PART_W-1:0] fb_sent_part;
  reg [  LA_W-1:0] fb_sent_addr;
  reg [BANK_W-1:0] fb_sent_bank;
  always @(*) begin
    fb_sent_part = {PART_W{1'b0}};
    fb_sent_addr = {LA_W{1'b0}};
    fb_sent_bank = {BANK_W{1'b0}};
    for (entry = 0; entry < SNP_ENTRIES; entry = entry + 1) begin
      if (fb_st_stash_sent_entry == entry[SNP_ENTRY_W-1:0]) begin
        fb_sent_part = fb_part_q[entry*PART_W+:PART_W];
        fb_sent_addr = fb_addr_q[entry*LA_W+:LA_W];
        fb_sent_bank = fb_bank_q[entry*BANK_W+:BANK_W];
      end
    end
  end

  reg fb_sent_enabled;
  integer enable_part;
  always @(*) begin
    fb_sent_enabled = 1'b0;
    for (enable_part = 0; enable_part < NUM_CORES; enable_part = enable_part + 1) begin
      if (fb_sent_part == enable_part[PART_W-1:0]) fb_sent_enabled = csr_stash_enable[enable_part];
    end
  end

  wire fb_sent_good = fb_st_stash_sent && ({1'b0, fb_sent_part} < NUM_CORES[PART_W:0]);

  reg [NUM_BANKS-1:0] fb_ifill_valid_q;
  reg [PART_W-1:0] fb_ifill_part_q;
  reg [LA_W-1:0] fb_ifill_addr_q;
  reg fb_stash_drop_q;
  reg fb_stash_bad_q;
  reg [SNP_ID_W-1:0] fb_stash_bad_id_q;
  integer push_bank;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_ifill_valid_q <= {NUM_BANKS{1'b0}};
      fb_ifill_part_q <= {PART_W{1'b0}};
      fb_ifill_addr_q <= {LA_W{1'b0}};
      fb_stash_drop_q <= 1'b0;
      fb_stash_bad_q <= 1'b0;
      fb_stash_bad_id_q <= {SNP_ID_W{1'b0}};
    end else begin
      for (push_bank = 0; push_bank < NUM_BANKS; push_bank = push_bank + 1) begin
        fb_ifill_valid_q[push_bank] <= fb_sent_good && fb_sent_enabled
            && (fb_sent_bank == push_bank[BANK_W-1:0]);
      end
      fb_stash_drop_q <= fb_sent_good && !fb_sent_enabled;
      if (fb_st_stash_sent) begin
        fb_ifill_part_q <= fb_sent_part;
        fb_ifill_addr_q <= fb_sent_addr;
      end
      fb_stash_bad_q <= fb_accept && fb_new_bad_part;
      if (fb_accept) fb_stash_bad_id_q <= fab_snp_id;
    end
  end

  assign fb_ifill_valid = fb_ifill_valid_q;
  assign fb_ifill_part = fb_ifill_part_q;
  assign fb_ifill_addr = fb_ifill_addr_q;
  assign fb_stash_drop_valid = fb_stash_drop_q;
  assign fb_stash_drop_part = fb_ifill_part_q;
  assign fb_stash_bad_part = fb_stash_bad_q;
  assign fb_stash_bad_id = fb_stash_bad_id_q;

  // Send one entry's two data beats back to back from its buffer
  reg fb_dn_busy_q;
  reg fb_dn_beat_q;
  reg [SNP_ENTRY_W-1:0] fb_dn_entry_q;
  wire [SNP_ENTRIES-1:0] fb_dn_ready_vec = fb_dn_pending_q & (fb_l1_dirty_q | fb_rdata_seen_q);
  wire [SNP_ENTRIES-1:0] fb_dn_grant;
  wire fb_dn_start = !fb_dn_busy_q && (fb_dn_ready_vec != {SNP_ENTRIES{1'b0}});
  wire fb_dn_step = fb_dn_busy_q && fb_st_dn_ready;
  wire fb_dn_last = fb_dn_step && fb_dn_beat_q;

  lt_rr_arb #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .NUM_REQ(SNP_ENTRIES)
  ) u_dn_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(fb_dn_ready_vec),
      .accept(fb_dn_start),
      .grant(fb_dn_grant)
  );

  reg [SNP_ENTRY_W-1:0] fb_dn_pick;
  always @(*) begin
    fb_dn_pick = {SNP_ENTRY_W{1'b0}};
    for (entry = 0; entry < SNP_ENTRIES; entry = entry + 1) begin
      if (fb_dn_grant[entry]) fb_dn_pick = fb_dn_pick | entry[SNP_ENTRY_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_dn_busy_q  <= 1'b0;
      fb_dn_beat_q  <= 1'b0;
      fb_dn_entry_q <= {SNP_ENTRY_W{1'b0}};
    end else if (fb_dn_start) begin
      fb_dn_busy_q  <= 1'b1;
      fb_dn_beat_q  <= 1'b0;
      fb_dn_entry_q <= fb_dn_pick;
    end else if (fb_dn_step) begin
      fb_dn_busy_q <= !fb_dn_beat_q;
      fb_dn_beat_q <= 1'b1;
    end
  end

  reg [SNP_ID_W-1:0] fb_dn_id;
  reg [LINE_W-1:0] fb_dn_line;
  reg [LINE_WORDS-1:0] fb_dn_line_poison;
  always @(*) begin
    fb_dn_id = {SNP_ID_W{1'b0}};
    fb_dn_line = {LINE_W{1'b0}};
    fb_dn_line_poison = {LINE_WORDS{1'b0}};
    for (entry = 0; entry < SNP_ENTRIES; entry = entry + 1) begin
      if (fb_dn_entry_q == entry[SNP_ENTRY_W-1:0]) begin
        fb_dn_id = fb_id_q[entry*SNP_ID_W+:SNP_ID_W];
        fb_dn_line = fb_buf_q[entry*LINE_W+:LINE_W];
        fb_dn_line_poison = fb_buf_poison_q[entry*LINE_WORDS+:LINE_WORDS];
      end
    end
  end

  assign fb_st_dn_valid = fb_dn_busy_q;
  assign fb_st_dn_id = fb_dn_id;
  assign fb_st_dn_beat = fb_dn_beat_q;
  assign fb_st_dn_data = fb_dn_beat_q ? fb_dn_line[BEAT_W+:BEAT_W] : fb_dn_line[0+:BEAT_W];
  assign fb_st_dn_poison = fb_dn_beat_q ? fb_dn_line_poison[BEAT_WORDS+:BEAT_WORDS]
                                        : fb_dn_line_poison[0+:BEAT_WORDS];

  // Entry state machines
  genvar slot;
  generate
    for (slot = 0; slot < SNP_ENTRIES; slot = slot + 1) begin : g_entry
      wire [BANK_W-1:0] fb_entry_bank = fb_bank_q[slot*BANK_W+:BANK_W];
      wire [PHASE_W-1:0] fb_phase = fb_phase_q[slot*PHASE_W+:PHASE_W];

      // Events from the entry's own bank
      reg fb_result;
      reg [SNP_RES_W-1:0] fb_result_code;
      reg fb_result_state;
      reg fb_result_data;
      reg fb_rdata;
      reg [LINE_W-1:0] fb_rdata_line;
      reg [LINE_WORDS-1:0] fb_rdata_poison;
      reg fb_pack;
      reg [LINE_W-1:0] fb_pack_line;
      reg [LINE_WORDS-1:0] fb_pack_poison;
      reg fb_probe_done;
      reg fb_wake;
      reg fb_picked;
      integer source;
      integer pack_core;
      always @(*) begin
        fb_result = 1'b0;
        fb_result_code = SNP_RES_DONE;
        fb_result_state = 1'b0;
        fb_result_data = 1'b0;
        fb_rdata = 1'b0;
        fb_rdata_line = {LINE_W{1'b0}};
        fb_rdata_poison = {LINE_WORDS{1'b0}};
        fb_pack = 1'b0;
        fb_pack_line = {LINE_W{1'b0}};
        fb_pack_poison = {LINE_WORDS{1'b0}};
        fb_probe_done = 1'b0;
        fb_wake = 1'b0;
        fb_picked = 1'b0;
        for (source = 0; source < NUM_BANKS; source = source + 1) begin
          if (fb_entry_bank == source[BANK_W-1:0]) begin
            fb_result = bk_snp_result_valid[source]
                && (bk_snp_result_entry[source*SNP_ENTRY_W+:SNP_ENTRY_W] == slot[SNP_ENTRY_W-1:0]);
            fb_result_code = bk_snp_result_code[source*SNP_RES_W+:SNP_RES_W];
            fb_result_state = bk_snp_result_state[source];
            fb_result_data = bk_snp_result_data[source];
            fb_rdata = bk_snp_rdata_valid[source]
                && (bk_snp_rdata_entry[source*SNP_ENTRY_W+:SNP_ENTRY_W] == slot[SNP_ENTRY_W-1:0]);
            fb_rdata_line = bk_snp_rdata[source*LINE_W+:LINE_W];
            fb_rdata_poison = bk_snp_rdata_poison[source*LINE_WORDS+:LINE_WORDS];
            for (pack_core = 0; pack_core < NUM_CORES; pack_core = pack_core + 1) begin
              if (bk_snp_pack_valid[source*NUM_CORES+pack_core]
                  && (bk_snp_pack_entry[(source*NUM_CORES+pack_core)*SNP_ENTRY_W+:SNP_ENTRY_W]
                  == slot[SNP_ENTRY_W-1:0])) begin
                fb_pack = 1'b1;
                fb_pack_line = bk_snp_pack_data[(source*NUM_CORES+pack_core)*LINE_W+:LINE_W];
                fb_pack_poison = bk_snp_pack_poison[(source*NUM_CORES+pack_core)*LINE_WORDS+:LINE_WORDS];
              end
            end
            fb_probe_done = bk_snp_probe_done[source*SNP_ENTRIES+slot];
            fb_wake = bk_snp_wake[source];
          end
          fb_picked = fb_picked | fb_pick[source*SNP_ENTRIES+slot];
        end
      end

      wire fb_new = fb_accept && fb_alloc[slot];
      wire fb_dn_done = fb_dn_last && (fb_dn_entry_q == slot[SNP_ENTRY_W-1:0]);
      wire fb_sent_here = fb_st_stash_sent && (fb_st_stash_sent_entry == slot[SNP_ENTRY_W-1:0]);
      wire fb_release = fb_valid_q[slot] && (fb_phase == PH_ANSWER) && !fb_rsp_pending_q[slot]
          && !fb_dn_pending_q[slot] && (!fb_stash_q[slot] || fb_sent_here);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fb_valid_q[slot] <= 1'b0;
          fb_phase_q[slot*PHASE_W+:PHASE_W] <= PH_SEND;
          fb_kind_q[slot] <= SNP_KIND_LOOKUP;
          fb_type_q[slot] <= SNP_SHARED;
          fb_id_q[slot*SNP_ID_W+:SNP_ID_W] <= {SNP_ID_W{1'b0}};
          fb_bank_q[slot*BANK_W+:BANK_W] <= {BANK_W{1'b0}};
          fb_woken_q[slot] <= 1'b0;
          fb_probed_q[slot] <= 1'b0;
          fb_l1_dirty_q[slot] <= 1'b0;
          fb_rdata_seen_q[slot] <= 1'b0;
          fb_rsp_pending_q[slot] <= 1'b0;
          fb_dn_pending_q[slot] <= 1'b0;
          fb_with_data_q[slot] <= 1'b0;
          fb_state_q[slot] <= FSRSP_STATE_I;
          fb_stash_q[slot] <= 1'b0;
          fb_part_q[slot*PART_W+:PART_W] <= {PART_W{1'b0}};
        end else if (fb_new) begin
          // A stash skips the bank and owes its answer at once
          fb_valid_q[slot] <= 1'b1;
          fb_phase_q[slot*PHASE_W+:PHASE_W] <= fb_new_stash ? PH_ANSWER : PH_SEND;
          fb_kind_q[slot] <= SNP_KIND_LOOKUP;
          fb_type_q[slot] <= fb_new_type;
          fb_id_q[slot*SNP_ID_W+:SNP_ID_W] <= fab_snp_id;
          fb_bank_q[slot*BANK_W+:BANK_W] <= lt_bank_of(fab_snp_addr);
          fb_woken_q[slot] <= 1'b0;
          fb_probed_q[slot] <= 1'b0;
          fb_l1_dirty_q[slot] <= 1'b0;
          fb_rdata_seen_q[slot] <= 1'b0;
          fb_rsp_pending_q[slot] <= fb_new_stash;
          fb_dn_pending_q[slot] <= 1'b0;
          fb_with_data_q[slot] <= 1'b0;
          fb_state_q[slot] <= FSRSP_STATE_I;
          fb_stash_q[slot] <= fb_new_stash;
          fb_part_q[slot*PART_W+:PART_W] <= fab_snp_part;
        end else if (fb_valid_q[slot]) begin
          // Record wakes and probe completions that may beat the lookup result
          if (fb_picked) begin
            fb_woken_q[slot]  <= 1'b0;
            fb_probed_q[slot] <= 1'b0;
          end else begin
            if (fb_wake) fb_woken_q[slot] <= 1'b1;
            if (fb_probe_done) fb_probed_q[slot] <= 1'b1;
          end

          if (fb_pack) fb_l1_dirty_q[slot] <= 1'b1;
          if (fb_rdata) fb_rdata_seen_q[slot] <= 1'b1;
          if (fb_rsp_take[slot]) fb_rsp_pending_q[slot] <= 1'b0;
          if (fb_dn_done) fb_dn_pending_q[slot] <= 1'b0;

          case (fb_phase)
            PH_SEND: begin
              if (fb_picked) fb_phase_q[slot*PHASE_W+:PHASE_W] <= PH_WAIT_RESULT;
            end
            PH_WAIT_RESULT: begin
              if (fb_result) begin
                case (fb_result_code)
                  SNP_RES_PROBING: begin
                    fb_kind_q[slot] <= SNP_KIND_COMPLETE;
                    if (fb_probed_q[slot] || fb_probe_done)
                      fb_phase_q[slot*PHASE_W+:PHASE_W] <= PH_SEND;
                    else fb_phase_q[slot*PHASE_W+:PHASE_W] <= PH_WAIT_PROBE;
                  end
                  SNP_RES_RETRY: begin
                    if (fb_woken_q[slot] || fb_wake) fb_phase_q[slot*PHASE_W+:PHASE_W] <= PH_SEND;
                    else fb_phase_q[slot*PHASE_W+:PHASE_W] <= PH_WAIT_WAKE;
                  end
                  default: begin
                    fb_phase_q[slot*PHASE_W+:PHASE_W] <= PH_ANSWER;
                    fb_state_q[slot] <= fb_result_state;
                    fb_rsp_pending_q[slot] <= 1'b1;
                    fb_dn_pending_q[slot] <= fb_result_data;
                    fb_with_data_q[slot] <= fb_result_data;
                  end
                endcase
              end
            end
            PH_WAIT_WAKE: begin
              if (fb_wake) fb_phase_q[slot*PHASE_W+:PHASE_W] <= PH_SEND;
            end
            PH_WAIT_PROBE: begin
              if (fb_probe_done) fb_phase_q[slot*PHASE_W+:PHASE_W] <= PH_SEND;
            end
            default: begin
              if (fb_release) fb_valid_q[slot] <= 1'b0;
            end
          endcase
        end
      end

      // Fill the line buffer, L1 dirty data over L2 data
      always @(posedge clk) begin
        if (fb_new) fb_addr_q[slot*LA_W+:LA_W] <= fab_snp_addr;
        if (fb_pack) begin
          fb_buf_q[slot*LINE_W+:LINE_W] <= fb_pack_line;
          fb_buf_poison_q[slot*LINE_WORDS+:LINE_WORDS] <= fb_pack_poison;
        end else if (fb_rdata && !fb_l1_dirty_q[slot]) begin
          fb_buf_q[slot*LINE_W+:LINE_W] <= fb_rdata_line;
          fb_buf_poison_q[slot*LINE_WORDS+:LINE_WORDS] <= fb_rdata_poison;
        end
      end
    end
  endgenerate

endmodule
