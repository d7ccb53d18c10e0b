// MSHR entry and line buffer

module lt_mshr_entry (
    clk,
    rst_n,
    mshr_alloc,
    mshr_alloc_kind,
    mshr_alloc_fop_valid,
    mshr_alloc_fop,
    mshr_alloc_core,
    mshr_alloc_txn,
    mshr_alloc_opcode,
    mshr_alloc_part,
    mshr_alloc_addr,
    mshr_alloc_way,
    mshr_alloc_victim_valid,
    mshr_alloc_victim_idx,
    mshr_alloc_probe_cores,
    mshr_alloc_probe_type,
    mshr_alloc_pre_state,
    mshr_alloc_grant,
    mshr_alloc_data,
    mshr_alloc_mask,
    mshr_alloc_poison,
    mshr_merge,
    mshr_merge_core,
    mshr_merge_txn,
    mshr_merge_data,
    mshr_merge_mask,
    mshr_merge_poison,
    mshr_fill,
    mshr_fill_beat,
    mshr_fill_resp,
    mshr_fill_data,
    mshr_fill_poison,
    mshr_l1_wr,
    mshr_l1_data,
    mshr_l1_poison,
    mshr_l2_wr,
    mshr_l2_data,
    mshr_l2_poison,
    mshr_l2_dbe,
    mshr_probe_done,
    mshr_probe_issue,
    mshr_probe_kept,
    ev_probe_done,
    mshr_freq_load,
    mshr_freq_sent,
    mshr_snoop_inv,
    mshr_cpl_start,
    mshr_cpl_done,
    mshr_valid,
    mshr_state,
    mshr_kind,
    mshr_addr,
    mshr_way,
    mshr_core,
    mshr_txn,
    mshr_opcode,
    mshr_part,
    mshr_probe_cores,
    mshr_probe_type,
    mshr_send_cores,
    mshr_send_type,
    mshr_fop,
    mshr_fop_valid,
    mshr_freq_pending,
    mshr_fill_wait,
    mshr_fill_next_beat,
    mshr_probe_want,
    mshr_merge_ok,
    mshr_cpl_req,
    mshr_respond,
    mshr_upgrade_only,
    mshr_refetched,
    mshr_grant,
    mshr_install_state,
    mshr_line_data,
    mshr_line_poison,
    mshr_ack_valid,
    mshr_ack_core,
    mshr_ack_txn
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than one entry uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ACK_W = CORE_W + TXN_W;
  localparam COUNT_W = $clog2(MERGE_MAX + 1);
  localparam ACK_IDX_W = $clog2(MERGE_MAX);

  input wire clk;
  input wire rst_n;

  input wire mshr_alloc;
  input wire [MSHR_KIND_W-1:0] mshr_alloc_kind;
  input wire mshr_alloc_fop_valid;
  input wire [FREQ_OP_W-1:0] mshr_alloc_fop;
  input wire [CORE_W-1:0] mshr_alloc_core;
  input wire [TXN_W-1:0] mshr_alloc_txn;
  input wire [REQ_OP_W-1:0] mshr_alloc_opcode;
  input wire [PART_W-1:0] mshr_alloc_part;
  input wire [LA_W-1:0] mshr_alloc_addr;
  input wire [WAY_W-1:0] mshr_alloc_way;
  input wire mshr_alloc_victim_valid;
  input wire [WBB_IDX_W-1:0] mshr_alloc_victim_idx;
  input wire [NUM_CORES-1:0] mshr_alloc_probe_cores;
  input wire mshr_alloc_probe_type;
  input wire [STATE_W-1:0] mshr_alloc_pre_state;
  input wire mshr_alloc_grant;
  input wire [LINE_W-1:0] mshr_alloc_data;
  input wire [LINE_BYTES-1:0] mshr_alloc_mask;
  input wire [LINE_WORDS-1:0] mshr_alloc_poison;

  input wire mshr_merge;
  input wire [CORE_W-1:0] mshr_merge_core;
  input wire [TXN_W-1:0] mshr_merge_txn;
  input wire [LINE_W-1:0] mshr_merge_data;
  input wire [LINE_BYTES-1:0] mshr_merge_mask;
  input wire [LINE_WORDS-1:0] mshr_merge_poison;

  input wire mshr_fill;
  input wire mshr_fill_beat;
  input wire mshr_fill_resp;
  input wire [BEAT_W-1:0] mshr_fill_data;
  input wire [BEAT_WORDS-1:0] mshr_fill_poison;

  input wire mshr_l1_wr;
  input wire [LINE_W-1:0] mshr_l1_data;
  input wire [LINE_WORDS-1:0] mshr_l1_poison;

  input wire mshr_l2_wr;
  input wire [LINE_W-1:0] mshr_l2_data;
  input wire [LINE_WORDS-1:0] mshr_l2_poison;
  input wire mshr_l2_dbe;

  input wire mshr_probe_done;
  input wire mshr_probe_issue;
  input wire mshr_probe_kept;
  input wire [WBB_ENTRIES-1:0] ev_probe_done;
  input wire mshr_freq_load;
  input wire mshr_freq_sent;
  input wire mshr_snoop_inv;
  input wire mshr_cpl_start;
  input wire mshr_cpl_done;

  output wire mshr_valid;
  output reg [MSHR_ST_W-1:0] mshr_state;
  output wire [MSHR_KIND_W-1:0] mshr_kind;
  output wire [LA_W-1:0] mshr_addr;
  output wire [WAY_W-1:0] mshr_way;
  output wire [CORE_W-1:0] mshr_core;
  output wire [TXN_W-1:0] mshr_txn;
  output wire [REQ_OP_W-1:0] mshr_opcode;
  output wire [PART_W-1:0] mshr_part;
  output wire [NUM_CORES-1:0] mshr_probe_cores;
  output wire mshr_probe_type;
  output reg [NUM_CORES-1:0] mshr_send_cores;
  output reg mshr_send_type;
  output wire [FREQ_OP_W-1:0] mshr_fop;
  output wire mshr_fop_valid;
  output wire mshr_freq_pending;
  output wire mshr_fill_wait;
  output wire mshr_fill_next_beat;
  output wire mshr_probe_want;
  output wire mshr_merge_ok;
  output wire mshr_cpl_req;
  output wire mshr_respond;
  output wire mshr_upgrade_only;
  output wire mshr_refetched;
  output wire mshr_grant;
  output reg [STATE_W-1:0] mshr_install_state;
  output wire [LINE_W-1:0] mshr_line_data;
  output reg [LINE_WORDS-1:0] mshr_line_poison;
  output wire [MERGE_MAX-1:0] mshr_ack_valid;
  output wire [MERGE_MAX*CORE_W-1:0] mshr_ack_core;
  output wire [MERGE_MAX*TXN_W-1:0] mshr_ack_txn;

  // Control state
  reg valid_q;
  reg completing_q;
  reg [MSHR_KIND_W-1:0] kind_q;
  reg fop_valid_q;
  reg [FREQ_OP_W-1:0] fop_q;
  reg freq_loaded_q;
  reg freq_sent_q;
  reg [1:0] fill_beats_q;
  reg fill_exclusive_q;
  reg l1_written_q;
  reg l2_written_q;
  reg l2_bad_q;
  reg refetch_q;
  reg probe_defer_q;
  reg probe_wait_q;
  reg probe_kept_q;
  reg victim_valid_q;
  reg victim_done_q;
  reg [WBB_IDX_W-1:0] victim_idx_q;
  reg snoop_inv_q;
  reg [COUNT_W-1:0] store_count_q;
  reg [MERGE_MAX-1:0] ack_valid_q;

  // Request fields
  reg [CORE_W-1:0] core_q;
  reg [TXN_W-1:0] txn_q;
  reg [REQ_OP_W-1:0] opcode_q;
  reg [PART_W-1:0] part_q;
  reg [LA_W-1:0] addr_q;
  reg [WAY_W-1:0] way_q;
  reg [NUM_CORES-1:0] probe_cores_q;
  reg probe_type_q;
  reg [STATE_W-1:0] pre_state_q;
  reg grant_hint_q;
  reg [ACK_W-1:0] ack_list_q[0:MERGE_MAX-1];

  // Line buffer
  reg [LINE_W-1:0] line_q;
  reg [LINE_BYTES-1:0] store_mask_q;
  reg [LINE_WORDS-1:0] base_poison_q;
  reg [LINE_WORDS-1:0] store_poison_q;
  reg [LINE_WORDS-1:0] store_kill_q;

  // A merge never finds the ack list full, so the count fits the list index
  wire [ACK_IDX_W-1:0] merge_place = store_count_q[ACK_IDX_W-1:0];

  wire is_hit_probe = (kind_q == MSHR_HIT_PROBE);
  wire is_store = (opcode_q == OP_WRITE_PARTIAL);
  wire is_fill = (opcode_q == OP_FILL);

  // An EVICT or a stale WRITE_BACK that met a rebuilt entry only probes, and is acked at the end.
  // A directory recovery only probes, and answers nobody.
  wire is_release = (opcode_q == OP_EVICT) || (opcode_q == OP_WRITE_BACK) ||
      (opcode_q == OP_DIR_RECOVER);
  wire alloc_acked = (mshr_alloc_opcode == OP_WRITE_PARTIAL) ||
      (mshr_alloc_opcode == OP_EVICT) || (mshr_alloc_opcode == OP_WRITE_BACK);
  wire fill_done = (fill_beats_q == 2'b11);
  wire fetched = fill_done || (!fop_valid_q && !refetch_q);
  wire data_done = is_hit_probe ?
      (l2_written_q && !probe_wait_q && (!l2_bad_q || l1_written_q || refetch_q) && fetched) :
      fill_done;
  wire victim_ready = !victim_valid_q || victim_done_q;
  wire fill_exclusive = (fop_valid_q && fop_q == FOP_READ_UNIQUE) || fill_exclusive_q;
  wire exclusive = (is_hit_probe && !refetch_q) ? (pre_state_q == ST_E || pre_state_q == ST_M) :
      fill_exclusive;

  // Refetch a clean line whose L2 copy had a double-bit error, once the probes are over and no
  // L1 returned the whole line. The line is clean, so the home node serves the read as a drop
  // and refetch.
  wire refetch_start = valid_q && is_hit_probe && !refetch_q && l2_written_q && l2_bad_q &&
      !probe_wait_q && !l1_written_q;

  // Invalidate every L1 copy left by the hit before the read goes out, because the home node
  // takes the read as a drop of this cluster's copy. A downgrade leaves the probed cores in S,
  // and an UPGRADE requester still holds S.
  wire [NUM_CORES-1:0] requester_bit = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << core_q;
  wire [NUM_CORES-1:0] refetch_cores =
      ((probe_type_q == PRB_DOWNGRADE) ? probe_cores_q : {NUM_CORES{1'b0}}) |
      ((opcode_q == OP_UPGRADE) ? requester_bit : {NUM_CORES{1'b0}});
  wire refetch_read = valid_q && refetch_q && !fop_valid_q && !probe_defer_q && !probe_wait_q;
  wire dirty = (is_hit_probe && pre_state_q == ST_M) || (store_count_q != {COUNT_W{1'b0}}) ||
      l1_written_q;

  // Report status
  assign mshr_valid = valid_q;
  assign mshr_kind = kind_q;
  assign mshr_addr = addr_q;
  assign mshr_way = way_q;
  assign mshr_core = core_q;
  assign mshr_txn = txn_q;
  assign mshr_opcode = opcode_q;
  assign mshr_part = part_q;
  assign mshr_probe_cores = probe_cores_q;
  assign mshr_probe_type = probe_type_q;
  assign mshr_fop = fop_q;
  assign mshr_fop_valid = fop_valid_q;
  assign mshr_freq_pending = valid_q && fop_valid_q && !freq_loaded_q;
  assign mshr_fill_wait = valid_q && freq_sent_q && !fill_done;
  assign mshr_fill_next_beat = fill_beats_q[0];
  assign mshr_cpl_req = valid_q && !completing_q && data_done && !probe_defer_q && !probe_wait_q &&
      victim_ready;

  // An upgrade probes the other S holders only once its fill is in, so that its probe phase never
  // meets a snoop probe of the same line
  assign mshr_probe_want = valid_q && probe_defer_q && (fill_done || refetch_q);
  assign mshr_respond = !is_store && !is_release && !is_fill;
  // An UPGRADE that hit S or E/M keeps the requester's copy unless a snoop or a refetch took
  // it, and a miss never has one
  assign mshr_upgrade_only = (kind_q != MSHR_MISS) && (opcode_q == OP_UPGRADE) && !snoop_inv_q &&
      !refetch_q;
  assign mshr_refetched = refetch_q;
  // A downgrade hit may still grant E when every probed core answered I. The allocation hint is
  // E only when no other core is listed. A refetch has invalidated every other copy, so it grants
  // from the fill as a miss does.
  assign mshr_grant = (!is_hit_probe || refetch_q) ? (exclusive ? GRANT_E : GRANT_S) :
      (grant_hint_q && !(opcode_q == OP_RD_SHARED && probe_kept_q) && exclusive);

  // Allow a store merge only into a miss whose every target is a partial store. A fill has no
  // target of its own and takes stores until its READ_SHARED is loaded.
  assign mshr_merge_ok = valid_q && !completing_q && !is_hit_probe && (is_store || is_fill) &&
      (store_count_q < MERGE_MAX[COUNT_W-1:0]) &&
      (!freq_loaded_q || (fop_valid_q && fop_q == FOP_READ_UNIQUE));

  always @(*) begin
    if (!valid_q) mshr_state = MSHR_IDLE;
    else if (completing_q) mshr_state = MSHR_COMPLETING;
    else if (data_done) mshr_state = MSHR_HAS_DATA;
    else if (is_hit_probe && refetch_q && !probe_defer_q && !probe_wait_q)
      mshr_state = MSHR_UPGRADE_WAIT;
    else if (is_hit_probe) mshr_state = MSHR_WAIT_PROBE;
    else if (kind_q == MSHR_UPGRADE) mshr_state = MSHR_UPGRADE_WAIT;
    else mshr_state = MSHR_WAIT_FABRIC;

    if (dirty) mshr_install_state = ST_M;
    else if (exclusive) mshr_install_state = ST_E;
    else mshr_install_state = ST_S;
  end

  // Merge poison per word: stores over the fill, L1 or L2 copy
  integer word;
  always @(*) begin
    for (word = 0; word < LINE_WORDS; word = word + 1) begin
      mshr_line_poison[word] = store_poison_q[word] | (base_poison_q[word] & ~store_kill_q[word]);
    end
  end

  assign mshr_line_data = line_q;

  genvar ack;
  generate
    for (ack = 0; ack < MERGE_MAX; ack = ack + 1) begin : g_ack
      assign mshr_ack_valid[ack] = ack_valid_q[ack];
      assign mshr_ack_core[ack*CORE_W+:CORE_W] = ack_list_q[ack][ACK_W-1:TXN_W];
      assign mshr_ack_txn[ack*TXN_W+:TXN_W] = ack_list_q[ack][TXN_W-1:0];
    end
  endgenerate

  // Track the entry life
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      completing_q <= 1'b0;
      kind_q <= MSHR_MISS;
      fop_valid_q <= 1'b0;
      fop_q <= FOP_READ_SHARED;
      freq_loaded_q <= 1'b0;
      freq_sent_q <= 1'b0;
      fill_beats_q <= 2'b00;
      fill_exclusive_q <= 1'b0;
      l1_written_q <= 1'b0;
      l2_written_q <= 1'b0;
      l2_bad_q <= 1'b0;
      refetch_q <= 1'b0;
      probe_defer_q <= 1'b0;
      probe_wait_q <= 1'b0;
      probe_kept_q <= 1'b0;
      victim_valid_q <= 1'b0;
      victim_done_q <= 1'b0;
      victim_idx_q <= {WBB_IDX_W{1'b0}};
      snoop_inv_q <= 1'b0;
      store_count_q <= {COUNT_W{1'b0}};
      ack_valid_q <= {MERGE_MAX{1'b0}};
    end else if (mshr_alloc) begin
      valid_q <= 1'b1;
      completing_q <= 1'b0;
      kind_q <= mshr_alloc_kind;
      fop_valid_q <= mshr_alloc_fop_valid;
      fop_q <= mshr_alloc_fop;
      freq_loaded_q <= 1'b0;
      freq_sent_q <= 1'b0;
      fill_beats_q <= 2'b00;
      fill_exclusive_q <= 1'b0;
      l1_written_q <= 1'b0;
      l2_written_q <= 1'b0;
      l2_bad_q <= 1'b0;
      refetch_q <= 1'b0;
      probe_defer_q <= (mshr_alloc_kind == MSHR_UPGRADE) &&
          (mshr_alloc_probe_cores != {NUM_CORES{1'b0}});
      probe_wait_q <= (mshr_alloc_kind != MSHR_UPGRADE) &&
          (mshr_alloc_probe_cores != {NUM_CORES{1'b0}});
      probe_kept_q <= 1'b0;
      victim_valid_q <= mshr_alloc_victim_valid;
      victim_done_q <= 1'b0;
      victim_idx_q <= mshr_alloc_victim_idx;
      snoop_inv_q <= 1'b0;
      store_count_q <= {{(COUNT_W - 1) {1'b0}}, mshr_alloc_opcode == OP_WRITE_PARTIAL};
      ack_valid_q <= {{(MERGE_MAX - 1) {1'b0}}, alloc_acked};
    end else begin
      if (mshr_cpl_done) begin
        valid_q <= 1'b0;
        completing_q <= 1'b0;
        ack_valid_q <= {MERGE_MAX{1'b0}};
      end else if (mshr_cpl_start) begin
        completing_q <= 1'b1;
      end

      // Promote the fabric read when a store merges before it is sent
      if (mshr_merge) begin
        store_count_q <= store_count_q + 1'b1;
        ack_valid_q[merge_place] <= 1'b1;
        if (!freq_loaded_q) fop_q <= FOP_READ_UNIQUE;
      end

      if (mshr_freq_load) freq_loaded_q <= 1'b1;
      if (mshr_freq_sent) freq_sent_q <= 1'b1;

      if (mshr_fill) begin
        fill_beats_q[mshr_fill_beat] <= 1'b1;
        if (!mshr_fill_beat) fill_exclusive_q <= (mshr_fill_resp == FUP_DATA_E);
      end

      if (mshr_l1_wr) l1_written_q <= 1'b1;
      if (mshr_probe_kept) probe_kept_q <= 1'b1;
      if (mshr_l2_wr) begin
        l2_written_q <= 1'b1;
        l2_bad_q <= mshr_l2_dbe;
      end
      if (mshr_probe_issue) begin
        probe_defer_q <= 1'b0;
        probe_wait_q  <= 1'b1;
      end else if (mshr_probe_done) begin
        probe_wait_q <= 1'b0;
      end

      // Start the refetch, then send its read once the L1 copies are gone
      if (refetch_start) begin
        refetch_q <= 1'b1;
        fop_q <= (opcode_q == OP_RD_SHARED || is_release) ? FOP_READ_SHARED : FOP_READ_UNIQUE;
        probe_defer_q <= (refetch_cores != {NUM_CORES{1'b0}});
      end
      if (refetch_read) fop_valid_q <= 1'b1;
      if (mshr_snoop_inv) snoop_inv_q <= 1'b1;

      // Sample the victim probe status only from the cycle after allocation. In the allocation
      // cycle the WBB entry still shows its previous life.
      if (valid_q && victim_valid_q && ev_probe_done[victim_idx_q]) victim_done_q <= 1'b1;
    end
  end

  // Choose the probe to send
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_send_cores <= {NUM_CORES{1'b0}};
      mshr_send_type  <= PRB_INVALIDATE;
    end else if (mshr_alloc) begin
      mshr_send_cores <= mshr_alloc_probe_cores;
      mshr_send_type  <= mshr_alloc_probe_type;
    end else if (refetch_start) begin
      mshr_send_cores <= refetch_cores;
      mshr_send_type  <= PRB_INVALIDATE;
    end
  end

  // Hold the request fields
  always @(posedge clk) begin
    if (mshr_alloc) begin
      core_q <= mshr_alloc_core;
      txn_q <= mshr_alloc_txn;
      opcode_q <= mshr_alloc_opcode;
      part_q <= mshr_alloc_part;
      addr_q <= mshr_alloc_addr;
      way_q <= mshr_alloc_way;
      probe_cores_q <= mshr_alloc_probe_cores;
      probe_type_q <= mshr_alloc_probe_type;
      pre_state_q <= mshr_alloc_pre_state;
      grant_hint_q <= mshr_alloc_grant;
      ack_list_q[0] <= {mshr_alloc_core, mshr_alloc_txn};
    end else if (mshr_merge) begin
      ack_list_q[merge_place] <= {mshr_merge_core, mshr_merge_txn};
    end
  end

  // Write the line buffer: stores, then L1 dirty data, then fill or L2 data
  reg [LINE_W-1:0] line_next;
  reg [LINE_BYTES-1:0] store_mask_next;
  reg [LINE_WORDS-1:0] base_poison_next;
  reg [LINE_WORDS-1:0] store_poison_next;
  reg [LINE_WORDS-1:0] store_kill_next;
  integer beat;
  integer beat_byte;
  integer byte_index;
  integer beat_word;
  integer poison_word;
  always @(*) begin
    byte_index = 0;
    poison_word = 0;
    line_next = line_q;
    store_mask_next = store_mask_q;
    base_poison_next = base_poison_q;
    store_poison_next = store_poison_q;
    store_kill_next = store_kill_q;
    if (mshr_alloc) begin
      line_next = mshr_alloc_data;
      base_poison_next = {LINE_WORDS{1'b0}};
      if (mshr_alloc_opcode == OP_WRITE_PARTIAL) begin
        store_mask_next = mshr_alloc_mask;
        for (poison_word = 0; poison_word < LINE_WORDS; poison_word = poison_word + 1) begin
          store_poison_next[poison_word] = mshr_alloc_poison[poison_word] &&
              (mshr_alloc_mask[poison_word*8+:8] != 8'h00);
          store_kill_next[poison_word] = (mshr_alloc_mask[poison_word*8+:8] == 8'hff);
        end
      end else begin
        store_mask_next   = {LINE_BYTES{1'b0}};
        store_poison_next = {LINE_WORDS{1'b0}};
        store_kill_next   = {LINE_WORDS{1'b0}};
      end
    end else begin
      for (beat = 0; beat < 2; beat = beat + 1) begin
        for (beat_byte = 0; beat_byte < BEAT_BYTES; beat_byte = beat_byte + 1) begin
          byte_index = beat * BEAT_BYTES + beat_byte;
          if (mshr_merge && mshr_merge_mask[byte_index]) begin
            line_next[byte_index*8+:8] = mshr_merge_data[byte_index*8+:8];
          end else if (!store_mask_q[byte_index]) begin
            if (mshr_l1_wr) begin
              line_next[byte_index*8+:8] = mshr_l1_data[byte_index*8+:8];
            end else if (!l1_written_q) begin
              if (mshr_fill && mshr_fill_beat == beat[0]) begin
                line_next[byte_index*8+:8] = mshr_fill_data[beat_byte*8+:8];
              end else if (mshr_l2_wr) begin
                line_next[byte_index*8+:8] = mshr_l2_data[byte_index*8+:8];
              end
            end
          end
        end

        // Keep poison per word for the stores and for the copy under them
        for (beat_word = 0; beat_word < BEAT_WORDS; beat_word = beat_word + 1) begin
          poison_word = beat * BEAT_WORDS + beat_word;
          if (mshr_merge && mshr_merge_mask[poison_word*8+:8] == 8'hff) begin
            store_poison_next[poison_word] = mshr_merge_poison[poison_word];
            store_kill_next[poison_word]   = 1'b1;
          end else if (mshr_merge && mshr_merge_mask[poison_word*8+:8] != 8'h00) begin
            store_poison_next[poison_word] = store_poison_q[poison_word] |
                mshr_merge_poison[poison_word];
          end
          if (mshr_l1_wr) begin
            base_poison_next[poison_word] = mshr_l1_poison[poison_word];
          end else if (!l1_written_q) begin
            if (mshr_fill && mshr_fill_beat == beat[0]) begin
              base_poison_next[poison_word] = mshr_fill_poison[beat_word];
            end else if (mshr_l2_wr) begin
              base_poison_next[poison_word] = mshr_l2_poison[poison_word];
            end
          end
        end
      end
      if (mshr_merge) store_mask_next = store_mask_q | mshr_merge_mask;
    end
  end

  always @(posedge clk) begin
    line_q <= line_next;
    store_mask_q <= store_mask_next;
    base_poison_q <= base_poison_next;
    store_poison_q <= store_poison_next;
    store_kill_q <= store_kill_next;
  end

endmodule
