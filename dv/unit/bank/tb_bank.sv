// Bank testbench

module tb_bank;
  parameter NUM_CORES = 2;
  parameter NUM_WAYS = 4;
  parameter NUM_BANKS = 1;
  parameter SETS_PER_BANK = 8;
  parameter MSHRS_PER_BANK = 4;
  parameter PA_WIDTH = 20;
  parameter BANK_ID = 0;

  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  `include "lt_hash.vh"
  `include "lt_regs.vh"

  localparam FILL_LATENCY = 20;
  localparam DATA_LATENCY = 3;
  localparam COMP_LATENCY = 12;
  localparam PACK_LATENCY = 4;
  localparam SLOT_LATENCY = 3;
  localparam WATCHDOG = 20000;

  // Clock and reset
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = !clk;

  // Ingress side
  reg bk_req_valid;
  reg [CORE_W-1:0] bk_req_core;
  reg [REQ_OP_W-1:0] bk_req_opcode;
  reg [TXN_W-1:0] bk_req_txn;
  reg [LA_W-1:0] bk_req_addr;
  reg [PART_W-1:0] bk_req_part;
  reg [LINE_W-1:0] bk_req_data;
  reg [LINE_W/8-1:0] bk_req_mask;
  reg [LINE_WORDS-1:0] bk_req_poison;
  wire [NUM_CORES*2-1:0] bk_credit_return;

  reg [NUM_CORES-1:0] bk_pack_valid;
  reg [NUM_CORES*PRB_ISSUER_W-1:0] bk_pack_issuer;
  reg [NUM_CORES*STATE_W-1:0] bk_pack_state;
  reg [NUM_CORES*LINE_W-1:0] bk_pack_data;
  reg [NUM_CORES*LINE_WORDS-1:0] bk_pack_poison;

  // Egress side
  wire bk_rsp_valid;
  wire [CORE_W-1:0] bk_rsp_core;
  wire [TXN_W-1:0] bk_rsp_txn;
  wire bk_rsp_upgrade;
  wire bk_rsp_grant;
  wire [LA_W-1:0] bk_rsp_addr;
  wire [LINE_W-1:0] bk_rsp_data;
  wire [LINE_WORDS-1:0] bk_rsp_poison;
  reg [NUM_CORES-1:0] bk_slot_return;
  wire bk_ack_valid;
  wire [CORE_W-1:0] bk_ack_core;
  wire [TXN_W-1:0] bk_ack_txn;

  wire bk_prb_valid;
  reg bk_prb_ready;
  wire [NUM_CORES-1:0] bk_prb_cores;
  wire bk_prb_type;
  wire [PRB_ISSUER_W-1:0] bk_prb_issuer;
  wire [LA_W-1:0] bk_prb_addr;

  // Fabric side
  wire bk_rd_valid;
  reg bk_rd_ready;
  wire [FREQ_OP_W-1:0] bk_rd_opcode;
  wire [MSHR_W-1:0] bk_rd_mshr;
  wire [LA_W-1:0] bk_rd_addr;
  wire bk_wb_valid;
  reg bk_wb_ready;
  wire [FREQ_OP_W-1:0] bk_wb_opcode;
  wire [WBB_IDX_W-1:0] bk_wb_entry;
  wire [LA_W-1:0] bk_wb_addr;
  wire [LINE_W-1:0] bk_wb_data;
  wire [LINE_WORDS-1:0] bk_wb_poison;
  reg bk_fill_valid;
  reg [MSHR_W-1:0] bk_fill_mshr;
  reg bk_fill_resp;
  reg bk_fill_beat;
  reg [BEAT_W-1:0] bk_fill_data;
  reg [BEAT_WORDS-1:0] bk_fill_poison;
  reg bk_comp_valid;
  reg [WBB_IDX_W-1:0] bk_comp_entry;
  reg bk_data_sent_valid;
  reg [WBB_IDX_W-1:0] bk_data_sent_entry;
  wire bk_compack_valid;
  reg bk_compack_ready;
  wire [MSHR_W-1:0] bk_compack_mshr;
  wire [PROT_ERR_W-1:0] bk_prot_err;

  reg bk_snp_valid;
  wire bk_snp_ready;
  reg [SNP_ENTRY_W-1:0] bk_snp_entry;
  reg bk_snp_kind;
  reg bk_snp_type;
  reg [LA_W-1:0] bk_snp_addr;
  reg bk_snp_l1_dirty;
  reg [LINE_W-1:0] bk_snp_data;
  reg [LINE_WORDS-1:0] bk_snp_poison;
  wire bk_snp_result_valid;
  wire [SNP_ENTRY_W-1:0] bk_snp_result_entry;
  wire [SNP_RES_W-1:0] bk_snp_result_code;
  wire bk_snp_result_state;
  wire bk_snp_result_data;
  wire bk_snp_rdata_valid;
  wire [SNP_ENTRY_W-1:0] bk_snp_rdata_entry;
  wire [LINE_W-1:0] bk_snp_rdata;
  wire [LINE_WORDS-1:0] bk_snp_rdata_poison;
  wire [NUM_CORES-1:0] bk_snp_pack_valid;
  wire [NUM_CORES*SNP_ENTRY_W-1:0] bk_snp_pack_entry;
  wire [NUM_CORES*LINE_W-1:0] bk_snp_pack_data;
  wire [NUM_CORES*LINE_WORDS-1:0] bk_snp_pack_poison;
  wire [SNP_ENTRIES-1:0] bk_snp_probe_done;
  wire bk_snp_wake;

  // Configuration and events
  reg [NUM_CORES*NUM_WAYS-1:0] bk_eff_mask;
  wire bk_init_done;
  wire bk_evt_valid;
  wire [PART_W-1:0] bk_evt_part;
  wire bk_evt_hit;
  wire bk_evt_miss;
  wire bk_err_valid;
  wire [ERR_CLASS_W-1:0] bk_err_class;
  wire [ERR_ARRAY_W-1:0] bk_err_array;
  wire [SET_W-1:0] bk_err_set;
  wire [WAY_W-1:0] bk_err_way;
  wire [2:0] bk_err_word;
  wire [7:0] bk_err_syndrome;
  reg bk_err_ready;
  wire [CORE_W-1:0] bk_evt_core;
  wire [LA_W-1:0] bk_evt_addr;
  wire bk_evt_evict_valid;
  wire [PART_W-1:0] bk_evt_evict_owner;
  wire [PART_W-1:0] bk_evt_evict_part;

  // Internal fills
  reg bk_ifill_valid;
  reg [PART_W-1:0] bk_ifill_part;
  reg [LA_W-1:0] bk_ifill_addr;
  wire bk_ifill_evt_valid;
  wire [FILL_OUT_W-1:0] bk_ifill_evt_outcome;
  wire [PART_W-1:0] bk_ifill_evt_part;
  wire [NUM_CORES-1:0] bk_ifill_qdrop;
  wire bk_ifill_evt_src;
  reg bk_pfill_valid;
  reg [PART_W-1:0] bk_pfill_part;
  reg [LA_W-1:0] bk_pfill_addr;
  wire [NUM_CORES-1:0] bk_pfill_qdrop;
  wire [NUM_CORES-1:0] bk_pref_busy;
  reg [NUM_CORES-1:0] csr_pref_enable;
  wire bk_pref_rpt_valid;
  bit rpt_auto_pop = 1'b1;
  wire bk_pref_rpt_pop = rpt_auto_pop && bk_pref_rpt_valid;
  wire [LA_W-1:0] bk_pref_rpt_addr;
  wire [PART_W-1:0] bk_pref_rpt_part;
  wire bk_pref_hit_valid;
  wire [PART_W-1:0] bk_pref_hit_part;
  wire bk_pref_rdrop_valid;
  wire [PART_W-1:0] bk_pref_rdrop_part;

  // Maintenance and scrub passes
  reg bk_mnt_valid;
  wire bk_mnt_ready;
  reg [MNT_OP_W-1:0] bk_mnt_op;
  reg bk_mnt_by_addr;
  reg [LA_W-1:0] bk_mnt_addr;
  reg [SET_W-1:0] bk_mnt_set;
  reg [WAY_W-1:0] bk_mnt_way;
  reg bk_mnt_part_en;
  reg [PART_W-1:0] bk_mnt_part;
  wire bk_mnt_res_valid;
  wire [MNT_RES_W-1:0] bk_mnt_res_code;
  wire bk_mnt_wb_sent;
  wire bk_mnt_pending;
  reg [NUM_WAYS-1:0] bk_way_enable;
  reg bk_scrub_valid;
  wire bk_scrub_ready;
  reg [SET_W-1:0] bk_scrub_set;
  reg [WAY_W-1:0] bk_scrub_way;

  lt_bank #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .BANK_ID(BANK_ID)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .bk_req_valid(bk_req_valid),
      .bk_req_core(bk_req_core),
      .bk_req_opcode(bk_req_opcode),
      .bk_req_txn(bk_req_txn),
      .bk_req_addr(bk_req_addr),
      .bk_req_part(bk_req_part),
      .bk_req_data(bk_req_data),
      .bk_req_mask(bk_req_mask),
      .bk_req_poison(bk_req_poison),
      .bk_credit_return(bk_credit_return),
      .bk_pack_valid(bk_pack_valid),
      .bk_pack_issuer(bk_pack_issuer),
      .bk_pack_state(bk_pack_state),
      .bk_pack_data(bk_pack_data),
      .bk_pack_poison(bk_pack_poison),
      .bk_rsp_valid(bk_rsp_valid),
      .bk_rsp_core(bk_rsp_core),
      .bk_rsp_txn(bk_rsp_txn),
      .bk_rsp_upgrade(bk_rsp_upgrade),
      .bk_rsp_grant(bk_rsp_grant),
      .bk_rsp_addr(bk_rsp_addr),
      .bk_rsp_data(bk_rsp_data),
      .bk_rsp_poison(bk_rsp_poison),
      .bk_slot_return(bk_slot_return),
      .bk_ack_valid(bk_ack_valid),
      .bk_ack_core(bk_ack_core),
      .bk_ack_txn(bk_ack_txn),
      .bk_prb_valid(bk_prb_valid),
      .bk_prb_ready(bk_prb_ready),
      .bk_prb_cores(bk_prb_cores),
      .bk_prb_type(bk_prb_type),
      .bk_prb_issuer(bk_prb_issuer),
      .bk_prb_addr(bk_prb_addr),
      .bk_rd_valid(bk_rd_valid),
      .bk_rd_ready(bk_rd_ready),
      .bk_rd_opcode(bk_rd_opcode),
      .bk_rd_mshr(bk_rd_mshr),
      .bk_rd_addr(bk_rd_addr),
      .bk_wb_valid(bk_wb_valid),
      .bk_wb_ready(bk_wb_ready),
      .bk_wb_opcode(bk_wb_opcode),
      .bk_wb_entry(bk_wb_entry),
      .bk_wb_addr(bk_wb_addr),
      .bk_wb_data(bk_wb_data),
      .bk_wb_poison(bk_wb_poison),
      .bk_fill_valid(bk_fill_valid),
      .bk_fill_mshr(bk_fill_mshr),
      .bk_fill_resp(bk_fill_resp),
      .bk_fill_beat(bk_fill_beat),
      .bk_fill_data(bk_fill_data),
      .bk_fill_poison(bk_fill_poison),
      .bk_comp_valid(bk_comp_valid),
      .bk_comp_entry(bk_comp_entry),
      .bk_data_sent_valid(bk_data_sent_valid),
      .bk_data_sent_entry(bk_data_sent_entry),
      .bk_compack_valid(bk_compack_valid),
      .bk_compack_ready(bk_compack_ready),
      .bk_compack_mshr(bk_compack_mshr),
      .bk_prot_err(bk_prot_err),
      .bk_snp_valid(bk_snp_valid),
      .bk_snp_ready(bk_snp_ready),
      .bk_snp_entry(bk_snp_entry),
      .bk_snp_kind(bk_snp_kind),
      .bk_snp_type(bk_snp_type),
      .bk_snp_addr(bk_snp_addr),
      .bk_snp_l1_dirty(bk_snp_l1_dirty),
      .bk_snp_data(bk_snp_data),
      .bk_snp_poison(bk_snp_poison),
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
      .bk_eff_mask(bk_eff_mask),
      .bk_init_done(bk_init_done),
      .bk_evt_valid(bk_evt_valid),
      .bk_evt_part(bk_evt_part),
      .bk_evt_hit(bk_evt_hit),
      .bk_evt_miss(bk_evt_miss),
      .bk_evt_core(bk_evt_core),
      .bk_evt_addr(bk_evt_addr),
      .bk_evt_evict_valid(bk_evt_evict_valid),
      .bk_evt_evict_owner(bk_evt_evict_owner),
      .bk_evt_evict_part(bk_evt_evict_part),
      .bk_ifill_valid(bk_ifill_valid),
      .bk_ifill_part(bk_ifill_part),
      .bk_ifill_addr(bk_ifill_addr),
      .bk_ifill_evt_valid(bk_ifill_evt_valid),
      .bk_ifill_evt_outcome(bk_ifill_evt_outcome),
      .bk_ifill_evt_part(bk_ifill_evt_part),
      .bk_ifill_qdrop(bk_ifill_qdrop),
      .bk_ifill_evt_src(bk_ifill_evt_src),
      .bk_pfill_valid(bk_pfill_valid),
      .bk_pfill_part(bk_pfill_part),
      .bk_pfill_addr(bk_pfill_addr),
      .bk_pfill_qdrop(bk_pfill_qdrop),
      .bk_pref_busy(bk_pref_busy),
      .csr_pref_enable(csr_pref_enable),
      .bk_pref_rpt_valid(bk_pref_rpt_valid),
      .bk_pref_rpt_pop(bk_pref_rpt_pop),
      .bk_pref_rpt_addr(bk_pref_rpt_addr),
      .bk_pref_rpt_part(bk_pref_rpt_part),
      .bk_pref_hit_valid(bk_pref_hit_valid),
      .bk_pref_hit_part(bk_pref_hit_part),
      .bk_pref_rdrop_valid(bk_pref_rdrop_valid),
      .bk_pref_rdrop_part(bk_pref_rdrop_part),
      .bk_mnt_valid(bk_mnt_valid),
      .bk_mnt_ready(bk_mnt_ready),
      .bk_mnt_op(bk_mnt_op),
      .bk_mnt_by_addr(bk_mnt_by_addr),
      .bk_mnt_addr(bk_mnt_addr),
      .bk_mnt_set(bk_mnt_set),
      .bk_mnt_way(bk_mnt_way),
      .bk_mnt_part_en(bk_mnt_part_en),
      .bk_mnt_part(bk_mnt_part),
      .bk_mnt_res_valid(bk_mnt_res_valid),
      .bk_mnt_res_code(bk_mnt_res_code),
      .bk_mnt_wb_sent(bk_mnt_wb_sent),
      .bk_mnt_pending(bk_mnt_pending),
      .bk_way_enable(bk_way_enable),
      .bk_scrub_valid(bk_scrub_valid),
      .bk_scrub_ready(bk_scrub_ready),
      .bk_scrub_set(bk_scrub_set),
      .bk_scrub_way(bk_scrub_way),
      .bk_err_valid(bk_err_valid),
      .bk_err_ready(bk_err_ready),
      .bk_err_class(bk_err_class),
      .bk_err_array(bk_err_array),
      .bk_err_set(bk_err_set),
      .bk_err_way(bk_err_way),
      .bk_err_word(bk_err_word),
      .bk_err_syndrome(bk_err_syndrome)
  );

  // Reference state
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  logic [LINE_W-1:0] memory[logic [LA_W-1:0]];
  logic [LINE_W-1:0] golden[logic [LA_W-1:0]];
  logic [STATE_W-1:0] l1_state[NUM_CORES][logic [LA_W-1:0]];
  logic [LINE_W-1:0] l1_data[NUM_CORES][logic [LA_W-1:0]];

  bit wb_pending[NUM_CORES][logic [LA_W-1:0]];
  bit wb_probed[NUM_CORES][logic [LA_W-1:0]];
  logic [LINE_W-1:0] wb_data[NUM_CORES][logic [LA_W-1:0]];
  bit rd_outstanding[logic [LA_W-1:0]];
  bit wb_outstanding[logic [LA_W-1:0]];
  bit snoop_active[logic [LA_W-1:0]];
  bit peer_shared[logic [LA_W-1:0]];
  logic [LA_W-1:0] mshr_line[MSHRS_PER_BANK];
  bit rsp_seen[NUM_CORES][NUM_TXN];
  logic [LINE_W-1:0] rsp_data[NUM_CORES][NUM_TXN];
  bit rsp_grant[NUM_CORES][NUM_TXN];
  bit rsp_upgrade[NUM_CORES][NUM_TXN];
  bit ack_seen[NUM_CORES][NUM_TXN];
  logic [LA_W-1:0] ack_line[NUM_CORES][int];
  int credits[NUM_CORES];
  int fabric_reads = 0;
  int fabric_writes = 0;
  int probes_seen = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Return the memory content of a line, a fixed pattern until written
  function automatic logic [LINE_W-1:0] mem_line(input logic [LA_W-1:0] line_addr);
    logic [LINE_W-1:0] pattern;
    if (memory.exists(line_addr)) return memory[line_addr];
    for (int word = 0; word < LINE_WORDS; word++) begin
      pattern[word*WORD_W+:WORD_W] = {16'hA5A5, 16'(line_addr), 16'(word), 16'h5A5A};
    end
    return pattern;
  endfunction

  // Return the value a reader must see
  function automatic logic [LINE_W-1:0] expected_line(input logic [LA_W-1:0] line_addr);
    if (golden.exists(line_addr)) return golden[line_addr];
    return mem_line(line_addr);
  endfunction

  function automatic logic [STATE_W-1:0] l1_get(input int core, input logic [LA_W-1:0] addr);
    if (l1_state[core].exists(addr)) return l1_state[core][addr];
    return ST_I;
  endfunction

  // Record one check
  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, what);
    end
  endtask

  // Ingress credits and request driver
  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        credits[core] += bk_credit_return[core*2+:2];
      end
    end
  end

  typedef struct {
    int core;
    logic [REQ_OP_W-1:0] opcode;
    int txn;
    logic [LA_W-1:0] addr;
    logic [LINE_W-1:0] data;
    logic [LINE_W/8-1:0] mask;
  } req_t;
  req_t req_queue[$];

  // Queue a request for the driver below, which sends one per cycle as credits allow
  task automatic send(input int core, input logic [REQ_OP_W-1:0] opcode, input int txn,
                      input logic [LA_W-1:0] addr, input logic [LINE_W-1:0] data,
                      input logic [LINE_W/8-1:0] mask);
    req_t request;
    rsp_seen[core][txn] = 1'b0;
    ack_seen[core][txn] = 1'b0;
    request.core = core;
    request.opcode = opcode;
    request.txn = txn;
    request.addr = addr;
    request.data = data;
    request.mask = mask;
    req_queue.push_back(request);
  endtask

  always @(posedge clk) begin
    bk_req_valid <= 1'b0;
    if (rst_n && req_queue.size() != 0 && credits[req_queue[0].core] > 0) begin
      req_t request;
      request = req_queue.pop_front();
      credits[request.core]--;
      bk_req_valid <= 1'b1;
      bk_req_core <= CORE_W'(request.core);
      bk_req_opcode <= request.opcode;
      bk_req_txn <= TXN_W'(request.txn);
      bk_req_addr <= request.addr;
      bk_req_part <= PART_W'(request.core);
      bk_req_data <= request.data;
      bk_req_mask <= request.mask;
      bk_req_poison <= '0;
    end
  end

  // Take responses and give their slots back later
  int slot_delay[NUM_CORES][$];
  bit slot_hold = 1'b0;
  always @(posedge clk) begin
    bk_slot_return <= '0;
    if (rst_n) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (slot_delay[core].size() != 0 && slot_delay[core][0] <= cycle && !slot_hold) begin
          void'(slot_delay[core].pop_front());
          bk_slot_return[core] <= 1'b1;
        end
      end
      if (bk_rsp_valid) begin
        rsp_seen[bk_rsp_core][bk_rsp_txn] = 1'b1;
        rsp_data[bk_rsp_core][bk_rsp_txn] = bk_rsp_data;
        rsp_grant[bk_rsp_core][bk_rsp_txn] = bk_rsp_grant;
        rsp_upgrade[bk_rsp_core][bk_rsp_txn] = bk_rsp_upgrade;
        slot_delay[bk_rsp_core].push_back(int'(cycle) + SLOT_LATENCY);
        if (bk_rsp_upgrade) begin
          l1_state[bk_rsp_core][bk_rsp_addr] = ST_E;
        end else begin
          l1_state[bk_rsp_core][bk_rsp_addr] = (bk_rsp_grant == GRANT_E) ? ST_E : ST_S;
          l1_data[bk_rsp_core][bk_rsp_addr]  = bk_rsp_data;
        end
      end
      if (bk_ack_valid) begin
        ack_seen[bk_ack_core][bk_ack_txn] = 1'b1;
        if (ack_line[bk_ack_core].exists(bk_ack_txn)) begin
          wb_pending[bk_ack_core][ack_line[bk_ack_core][bk_ack_txn]] = 1'b0;
          wb_probed[bk_ack_core][ack_line[bk_ack_core][bk_ack_txn]]  = 1'b0;
        end
      end
    end
  end

  // Watch the protocol-error flags, which only a stray message sent on purpose may raise
  bit prot_expected = 1'b0;
  int prot_seen[PROT_ERR_W];
  always @(posedge clk) begin
    if (rst_n) begin
      for (int cause = 0; cause < PROT_ERR_W; cause++) begin
        if (bk_prot_err[cause]) begin
          prot_seen[cause]++;
          if (!prot_expected) check(1'b0, $sformatf("protocol error %0d raised", cause));
        end
      end
    end
  end

  // Hold the probe channel back at random while a case asks for it
  bit prb_stall = 1'b0;
  always @(posedge clk) begin
    bk_prb_ready <= !prb_stall || ($urandom_range(0, 2) != 0);
  end

  // L1 probe responder
  typedef struct {
    longint due;
    logic [PRB_ISSUER_W-1:0] issuer;
    logic [STATE_W-1:0] state;
    logic [LINE_W-1:0] data;
  } pack_t;
  pack_t pack_queue[NUM_CORES][$];

  always @(posedge clk) begin
    bk_pack_valid <= '0;
    if (rst_n) begin
      if (bk_prb_valid && bk_prb_ready) begin
        probes_seen++;
        for (int core = 0; core < NUM_CORES; core++) begin
          if (bk_prb_cores[core]) begin
            pack_t ack;
            ack.due = cycle + PACK_LATENCY;
            ack.issuer = bk_prb_issuer;
            ack.state = l1_get(core, bk_prb_addr);
            ack.data = (ack.state == ST_M) ? l1_data[core][bk_prb_addr] : '0;
            if (wb_pending[core].exists(
                    bk_prb_addr
                ) && wb_pending[core][bk_prb_addr] && !wb_probed[core][bk_prb_addr]) begin
              ack.state = ST_M;
              ack.data = wb_data[core][bk_prb_addr];
              wb_probed[core][bk_prb_addr] = 1'b1;
            end
            pack_queue[core].push_back(ack);
            if (bk_prb_type == PRB_INVALIDATE || l1_get(core, bk_prb_addr) == ST_I) begin
              l1_state[core][bk_prb_addr] = ST_I;
            end else begin
              l1_state[core][bk_prb_addr] = ST_S;
            end
          end
        end
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        if (pack_queue[core].size() != 0 && pack_queue[core][0].due <= cycle) begin
          pack_t ack;
          ack = pack_queue[core].pop_front();
          bk_pack_valid[core] <= 1'b1;
          bk_pack_issuer[core*PRB_ISSUER_W+:PRB_ISSUER_W] <= ack.issuer;
          bk_pack_state[core*STATE_W+:STATE_W] <= ack.state;
          bk_pack_data[core*LINE_W+:LINE_W] <= ack.data;
          bk_pack_poison[core*LINE_WORDS+:LINE_WORDS] <= '0;
        end
      end
    end
  end

  // Home node model
  typedef struct {
    longint due;
    logic [MSHR_W-1:0] mshr;
    logic [LA_W-1:0] addr;
    bit exclusive;
  } fill_t;
  fill_t fill_queue[$];
  typedef struct {
    longint due;
    logic [WBB_IDX_W-1:0] entry;
  } comp_t;
  comp_t comp_queue[$];
  comp_t data_queue[$];
  bit data_hold = 1'b0;
  logic [LA_W-1:0] dut_wb_addr[WBB_ENTRIES];
  bit fill_second;
  fill_t fill_current;
  bit fill_exclusive_next = 1'b1;
  bit fill_hold = 1'b0;
  bit comp_hold = 1'b0;

  always @(posedge clk) begin
    bk_fill_valid <= 1'b0;
    bk_comp_valid <= 1'b0;
    bk_data_sent_valid <= 1'b0;
    if (rst_n) begin
      if (bk_rd_valid && bk_rd_ready) begin
        fill_t fill;
        fabric_reads++;
        fill.due = cycle + FILL_LATENCY;
        fill.mshr = bk_rd_mshr;
        fill.addr = bk_rd_addr;
        fill.exclusive = (bk_rd_opcode == FOP_READ_UNIQUE) ||
            (fill_exclusive_next && !(peer_shared.exists(bk_rd_addr) && peer_shared[bk_rd_addr]));
        if (bk_rd_opcode == FOP_READ_UNIQUE) peer_shared[bk_rd_addr] = 1'b0;
        rd_outstanding[bk_rd_addr] = 1'b1;
        mshr_line[bk_rd_mshr] = bk_rd_addr;
        fill_queue.push_back(fill);
      end
      if (bk_wb_valid && bk_wb_ready) begin
        comp_t comp;
        fabric_writes++;
        memory[bk_wb_addr] = bk_wb_data;
        wb_outstanding[bk_wb_addr] = 1'b1;
        dut_wb_addr[bk_wb_entry] = bk_wb_addr;
        comp.due = cycle + DATA_LATENCY;
        comp.entry = bk_wb_entry;
        data_queue.push_back(comp);
        comp.due = cycle + COMP_LATENCY;
        comp_queue.push_back(comp);
      end
      if (fill_second) begin
        bk_fill_valid <= 1'b1;
        bk_fill_mshr <= fill_current.mshr;
        bk_fill_resp <= fill_current.exclusive ? FUP_DATA_E : FUP_DATA_S;
        bk_fill_beat <= 1'b1;
        bk_fill_data <= mem_line(fill_current.addr) >> BEAT_W;
        bk_fill_poison <= '0;
        fill_second <= 1'b0;
      end else if (fill_queue.size() != 0 && fill_queue[0].due <= cycle && !fill_hold &&
                   !(snoop_active.exists(
              fill_queue[0].addr
          ) && snoop_active[fill_queue[0].addr])) begin
        fill_current = fill_queue.pop_front();
        bk_fill_valid <= 1'b1;
        bk_fill_mshr <= fill_current.mshr;
        bk_fill_resp <= fill_current.exclusive ? FUP_DATA_E : FUP_DATA_S;
        bk_fill_beat <= 1'b0;
        bk_fill_data <= mem_line(fill_current.addr);
        bk_fill_poison <= '0;
        fill_second <= 1'b1;
      end
      if (bk_compack_valid && bk_compack_ready) rd_outstanding[mshr_line[bk_compack_mshr]] = 1'b0;
      if (data_queue.size() != 0 && data_queue[0].due <= cycle && !data_hold) begin
        comp_t sent;
        sent = data_queue.pop_front();
        bk_data_sent_valid <= 1'b1;
        bk_data_sent_entry <= sent.entry;
      end
      if (comp_queue.size() != 0 && comp_queue[0].due <= cycle && !comp_hold) begin
        comp_t comp;
        comp = comp_queue.pop_front();
        wb_outstanding[dut_wb_addr[comp.entry]] = 1'b0;
        bk_comp_valid <= 1'b1;
        bk_comp_entry <= comp.entry;
      end
    end
  end

  // Snoop tracker model
  bit snp_result_seen[SNP_ENTRIES];
  logic [SNP_RES_W-1:0] snp_result_code[SNP_ENTRIES];
  bit snp_result_state[SNP_ENTRIES];
  bit snp_result_data[SNP_ENTRIES];
  bit snp_rdata_seen[SNP_ENTRIES];
  logic [LINE_W-1:0] snp_rdata[SNP_ENTRIES];
  bit snp_l1_seen[SNP_ENTRIES];
  logic [LINE_W-1:0] snp_l1_data[SNP_ENTRIES];
  bit snp_done_seen[SNP_ENTRIES];
  bit snp_wake_seen;
  int errors_seen[ERR_ARRAY_W'(ARR_PAYLOAD) + 1][ERR_CLASS_W'(ERR_WAY_DISABLED) + 1];

  always @(posedge clk) begin
    if (rst_n) begin
      if (bk_snp_result_valid) begin
        snp_result_seen[bk_snp_result_entry]  = 1'b1;
        snp_result_code[bk_snp_result_entry]  = bk_snp_result_code;
        snp_result_state[bk_snp_result_entry] = bk_snp_result_state;
        snp_result_data[bk_snp_result_entry]  = bk_snp_result_data;
      end
      if (bk_snp_rdata_valid) begin
        snp_rdata_seen[bk_snp_rdata_entry] = 1'b1;
        snp_rdata[bk_snp_rdata_entry] = bk_snp_rdata;
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        if (bk_snp_pack_valid[core]) begin
          snp_l1_seen[bk_snp_pack_entry[core*SNP_ENTRY_W+:SNP_ENTRY_W]] = 1'b1;
          snp_l1_data[bk_snp_pack_entry[core*SNP_ENTRY_W+:SNP_ENTRY_W]] =
              bk_snp_pack_data[core*LINE_W+:LINE_W];
        end
      end
      for (int entry = 0; entry < SNP_ENTRIES; entry++) begin
        if (bk_snp_probe_done[entry]) snp_done_seen[entry] = 1'b1;
      end
      if (bk_snp_wake) snp_wake_seen = 1'b1;
      if (bk_err_valid && bk_err_ready) errors_seen[bk_err_array][bk_err_class]++;
    end
  end

  // Present one snoop pass until the bank takes it
  task automatic snoop_pass(input int entry, input bit kind, input bit snoop_type,
                            input logic [LA_W-1:0] addr);
    snp_result_seen[entry] = 1'b0;
    snp_wake_seen = 1'b0;
    bk_snp_valid <= 1'b1;
    bk_snp_entry <= SNP_ENTRY_W'(entry);
    bk_snp_kind <= kind;
    bk_snp_type <= snoop_type;
    bk_snp_addr <= addr;
    bk_snp_l1_dirty <= snp_l1_seen[entry];
    bk_snp_data <= snp_l1_data[entry];
    bk_snp_poison <= '0;
    do @(posedge clk); while (!bk_snp_ready);
    bk_snp_valid <= 1'b0;
    while (!snp_result_seen[entry]) @(posedge clk);
  endtask

  // Run a snoop to its answer the way the tracker does
  task automatic snoop(input int entry, input bit snoop_type, input logic [LA_W-1:0] addr,
                       output bit state, output bit with_data, output logic [LINE_W-1:0] data);
    bit kind = SNP_KIND_LOOKUP;
    longint start = cycle;
    snp_l1_seen[entry] = 1'b0;
    snp_done_seen[entry] = 1'b0;
    snp_rdata_seen[entry] = 1'b0;
    forever begin
      snoop_pass(entry, kind, snoop_type, addr);
      if (snp_result_code[entry] == SNP_RES_DONE) break;
      if (snp_result_code[entry] == SNP_RES_PROBING) begin
        while (!snp_done_seen[entry]) @(posedge clk);
        kind = SNP_KIND_COMPLETE;
      end else begin
        while (!snp_wake_seen) @(posedge clk);
      end
      if (cycle - start > WATCHDOG) begin
        check(1'b0, $sformatf("snoop entry %0d timed out", entry));
        return;
      end
    end
    state = snp_result_state[entry];
    with_data = snp_result_data[entry];
    data = '0;
    if (with_data) begin
      if (snp_l1_seen[entry]) begin
        data = snp_l1_data[entry];
      end else begin
        while (!snp_rdata_seen[entry]) @(posedge clk);
        data = snp_rdata[entry];
      end
    end
  endtask

  // Waits
  task automatic wait_rsp(input int core, input int txn);
    longint start = cycle;
    while (!rsp_seen[core][txn]) begin
      @(posedge clk);
      if (cycle - start > WATCHDOG) begin
        check(1'b0, $sformatf("response for core %0d txn %0d timed out", core, txn));
        return;
      end
    end
  endtask

  task automatic wait_ack(input int core, input int txn);
    longint start = cycle;
    while (!ack_seen[core][txn]) begin
      @(posedge clk);
      if (cycle - start > WATCHDOG) begin
        check(1'b0, $sformatf("ack for core %0d txn %0d timed out", core, txn));
        return;
      end
    end
  endtask

  // Read a line and check data and grant
  task automatic read_line(input int core, input logic [REQ_OP_W-1:0] opcode, input int txn,
                           input logic [LA_W-1:0] addr, input bit expect_exclusive);
    send(core, opcode, txn, addr, '0, '0);
    wait_rsp(core, txn);
    if (rsp_seen[core][txn]) begin
      check(rsp_data[core][txn] == expected_line(addr), $sformatf(
            "core %0d line %h data", core, addr));
      check(rsp_grant[core][txn] == expect_exclusive, $sformatf(
            "core %0d line %h grant %0d", core, addr, rsp_grant[core][txn]));
    end
  endtask

  // Write a modified line back from an L1
  task automatic write_back(input int core, input int txn, input logic [LA_W-1:0] addr,
                            input logic [LINE_W-1:0] data);
    golden[addr] = data;
    l1_state[core][addr] = ST_I;
    send(core, OP_WRITE_BACK, txn, addr, data, '1);
    wait_ack(core, txn);
  endtask

  // Give up a clean line
  task automatic evict_line(input int core, input int txn, input logic [LA_W-1:0] addr);
    l1_state[core][addr] = ST_I;
    send(core, OP_EVICT, txn, addr, '0, '0);
    wait_ack(core, txn);
  endtask

  // Build a line address in a given set
  function automatic logic [LA_W-1:0] line_in_set(input int set, input int tag);
    logic [LA_W-1:0] line_addr;
    line_addr = LA_W'(((tag << SET_W) | (set % SETS_PER_BANK)) << BANK_BITS);
    if (BANK_BITS > 0) line_addr[BANK_W-1:0] = BANK_W'(BANK_ID) ^ lt_bank_fold(line_addr);
    return line_addr;
  endfunction

  // Tests
  task automatic test_read_miss_hit;
    logic [LA_W-1:0] addr = line_in_set(1, 5);
    int reads_before;
    $display("[%0d] test read miss, fill and hit", cycle);
    reads_before = fabric_reads;
    read_line(0, OP_RD_SHARED, 1, addr, GRANT_E);
    check(fabric_reads == reads_before + 1, "miss sends one fabric read");
    evict_line(0, 2, addr);
    read_line(0, OP_RD_SHARED, 3, addr, GRANT_E);
    check(fabric_reads == reads_before + 1, "hit sends no fabric read");
  endtask

  task automatic test_shared_hit_probe;
    logic [LA_W-1:0] addr = line_in_set(2, 7);
    int probes_before;
    $display("[%0d] test shared read of an exclusive line", cycle);
    read_line(0, OP_RD_SHARED, 4, addr, GRANT_E);
    probes_before = probes_seen;
    read_line(1, OP_RD_SHARED, 5, addr, GRANT_S);
    check(probes_seen == probes_before + 1, "exclusive holder downgraded");
    check(l1_get(0, addr) == ST_S, "holder left in S");
  endtask

  task automatic test_dirty_eviction;
    logic [LA_W-1:0] addr = line_in_set(3, 9);
    logic [LINE_W-1:0] dirty = {16{32'hDEAD_0000 | 32'(addr)}};
    int writes_before;
    $display("[%0d] test eviction of a dirty line", cycle);
    read_line(0, OP_RD_UNIQUE, 6, addr, GRANT_E);
    write_back(0, 7, addr, dirty);
    writes_before = fabric_writes;
    for (int tag = 20; tag < 20 + 4 * NUM_WAYS && fabric_writes == writes_before; tag++) begin
      read_line(1, OP_RD_SHARED, 8, line_in_set(3, tag), GRANT_E);
      evict_line(1, 30, line_in_set(3, tag));
    end
    repeat (4 * COMP_LATENCY) @(posedge clk);
    check(fabric_writes == writes_before + 1, "dirty victim written back once");
    check(memory.exists(addr) && memory[addr] == dirty, "written-back data reaches memory");
    read_line(0, OP_RD_SHARED, 7, addr, GRANT_E);
  endtask

  task automatic test_shared_modified;
    logic [  LA_W-1:0] addr = line_in_set(5, 11);
    logic [LINE_W-1:0] dirty = {16{32'hCAFE_0000 | 32'(addr)}};
    $display("[%0d] test shared read of a line modified in an L1", cycle);
    read_line(0, OP_RD_UNIQUE, 16, addr, GRANT_E);
    l1_state[0][addr] = ST_M;
    l1_data[0][addr] = dirty;
    golden[addr] = dirty;
    read_line(1, OP_RD_SHARED, 17, addr, GRANT_S);
    check(l1_get(0, addr) == ST_S, "modified holder left in S");
  endtask

  task automatic test_held_victim;
    logic [LA_W-1:0] addr = line_in_set(4, 3);
    logic [LINE_W-1:0] dirty = {16{32'hBEEF_0000 | 32'(addr)}};
    int writes_before;
    int tag;
    $display("[%0d] test eviction of a line held modified by an L1", cycle);
    read_line(0, OP_RD_UNIQUE, 12, addr, GRANT_E);
    l1_state[0][addr] = ST_M;
    l1_data[0][addr] = dirty;
    golden[addr] = dirty;
    writes_before = fabric_writes;
    tag = 40;
    while (l1_get(
        0, addr
    ) != ST_I && tag < 40 + 4 * NUM_WAYS) begin
      read_line(1, OP_RD_SHARED, 13, line_in_set(4, tag), GRANT_E);
      evict_line(1, 14, line_in_set(4, tag));
      tag++;
    end
    repeat (4 * COMP_LATENCY) @(posedge clk);
    check(l1_get(0, addr) == ST_I, "holder invalidated by the victim probe");
    check(fabric_writes == writes_before + 1, "L1 dirty data written back");
    check(memory.exists(addr) && memory[addr] == dirty, "L1 dirty data reaches memory");
    read_line(1, OP_RD_SHARED, 15, addr, GRANT_E);
  endtask

  task automatic test_upgrade_shared_line;
    logic [LA_W-1:0] addr = line_in_set(6, 13);
    int reads_before;
    $display("[%0d] test upgrade of a line shared in the L2", cycle);
    fill_exclusive_next = 1'b0;
    read_line(0, OP_RD_SHARED, 18, addr, GRANT_S);
    read_line(1, OP_RD_SHARED, 19, addr, GRANT_S);
    fill_exclusive_next = 1'b1;
    reads_before = fabric_reads;
    send(0, OP_UPGRADE, 20, addr, '0, '0);
    wait_rsp(0, 20);
    check(rsp_upgrade[0][20], "upgrade granted without data");
    check(fabric_reads == reads_before + 1, "upgrade sends READ_UNIQUE");
    check(l1_get(1, addr) == ST_I, "other sharer invalidated");
  endtask

  task automatic test_upgrade_owned_line;
    logic [LA_W-1:0] addr = line_in_set(6, 14);
    $display("[%0d] test upgrade of a line the L2 owns", cycle);
    read_line(0, OP_RD_SHARED, 21, addr, GRANT_E);
    read_line(1, OP_RD_SHARED, 22, addr, GRANT_S);
    send(1, OP_UPGRADE, 23, addr, '0, '0);
    wait_rsp(1, 23);
    check(rsp_upgrade[1][23], "owned upgrade granted without data");
    check(l1_get(0, addr) == ST_I, "other holder invalidated");
    evict_line(1, 24, addr);
  endtask

  task automatic test_partial_store;
    logic [LA_W-1:0] addr = line_in_set(7, 15);
    logic [LINE_W-1:0] store = {16{32'h1234_5678}};
    logic [LINE_W/8-1:0] mask = {{32{1'b0}}, {8{1'b0}}, {8{1'b1}}, {16{1'b0}}};
    logic [LINE_W-1:0] merged;
    $display("[%0d] test partial store to an owned line", cycle);
    read_line(0, OP_RD_SHARED, 25, addr, GRANT_E);
    evict_line(0, 26, addr);
    merged = expected_line(addr);
    for (int byte_index = 0; byte_index < LINE_W / 8; byte_index++) begin
      if (mask[byte_index]) merged[byte_index*8+:8] = store[byte_index*8+:8];
    end
    golden[addr] = merged;
    send(1, OP_WRITE_PARTIAL, 27, addr, store, mask);
    wait_ack(1, 27);
    read_line(0, OP_RD_SHARED, 28, addr, GRANT_E);
  endtask

  task automatic test_partial_miss_merge;
    logic [LA_W-1:0] addr = line_in_set(0, 17);
    logic [LINE_W-1:0] merged = expected_line(addr);
    int reads_before = fabric_reads;
    $display("[%0d] test partial stores merging into a miss", cycle);
    for (int store = 0; store < 3; store++) begin
      logic [  LINE_W-1:0] data = {16{32'hA000_0000 | 32'(store)}};
      logic [LINE_W/8-1:0] mask = '0;
      mask[store*4+:4] = '1;
      for (int byte_index = 0; byte_index < LINE_W / 8; byte_index++) begin
        if (mask[byte_index]) merged[byte_index*8+:8] = data[byte_index*8+:8];
      end
      send(1, OP_WRITE_PARTIAL, 29 + store, addr, data, mask);
    end
    golden[addr] = merged;
    for (int store = 0; store < 3; store++) wait_ack(1, 29 + store);
    check(fabric_reads == reads_before + 1, "merged stores share one fabric read");
    read_line(0, OP_RD_SHARED, 0, addr, GRANT_E);
  endtask

  task automatic test_mshr_pressure;
    int txn_base = 8;
    int count = (3 * MSHRS_PER_BANK < 24) ? 3 * MSHRS_PER_BANK : 24;
    $display("[%0d] test more misses than MSHRs", cycle);
    for (int index = 0; index < count; index++) begin
      send(index % NUM_CORES, OP_RD_SHARED, txn_base + index, line_in_set(
           index % SETS_PER_BANK, 60 + index), '0, '0);
    end
    for (int index = 0; index < count; index++) begin
      wait_rsp(index % NUM_CORES, txn_base + index);
      check(rsp_data[index%NUM_CORES][txn_base+index] == expected_line(
            line_in_set(index % SETS_PER_BANK, 60 + index)), $sformatf(
            "pressure read %0d data", index));
    end
    for (int index = 0; index < count; index++) begin
      evict_line(index % NUM_CORES, txn_base + index, line_in_set(index % SETS_PER_BANK, 60 + index
                 ));
    end
  endtask

  task automatic test_snoops;
    logic [LA_W-1:0] clean_addr = line_in_set(1, 90);
    logic [LA_W-1:0] dirty_addr = line_in_set(2, 91);
    logic [LA_W-1:0] l2_dirty_addr = line_in_set(3, 92);
    logic [LINE_W-1:0] dirty = {16{32'hF00D_0000}};
    logic [LINE_W-1:0] l2_dirty = {16{32'hD1D1_0000}};
    logic [LINE_W-1:0] data;
    bit state;
    bit with_data;
    $display("[%0d] test snoops", cycle);
    snoop(0, SNP_INV, line_in_set(5, 93), state, with_data, data);
    check(state == FSRSP_STATE_I && !with_data, "snoop of an absent line answers I");

    read_line(0, OP_RD_SHARED, 1, clean_addr, GRANT_E);
    snoop(1, SNP_SHARED, clean_addr, state, with_data, data);
    check(state == FSRSP_STATE_S && !with_data, "SNP_SHARED of a clean line answers S");
    check(l1_get(0, clean_addr) == ST_S, "exclusive holder downgraded by the snoop");

    read_line(1, OP_RD_UNIQUE, 2, dirty_addr, GRANT_E);
    l1_state[1][dirty_addr] = ST_M;
    l1_data[1][dirty_addr]  = dirty;
    snoop(2, SNP_INV, dirty_addr, state, with_data, data);
    check(state == FSRSP_STATE_I && with_data && data == dirty,
          "SNP_INV returns the L1 dirty data");
    check(l1_get(1, dirty_addr) == ST_I, "holder invalidated by the snoop");
    memory[dirty_addr] = dirty;

    read_line(0, OP_RD_UNIQUE, 3, l2_dirty_addr, GRANT_E);
    write_back(0, 4, l2_dirty_addr, l2_dirty);
    snoop(3, SNP_INV, l2_dirty_addr, state, with_data, data);
    check(state == FSRSP_STATE_I && with_data && data == l2_dirty,
          "SNP_INV returns the L2 dirty data");
    memory[l2_dirty_addr] = l2_dirty;
    golden.delete(l2_dirty_addr);
    read_line(1, OP_RD_SHARED, 5, l2_dirty_addr, GRANT_E);
  endtask

  // Flip bits of one way's entry in the tag or directory array
  task automatic flip_tag(input int set_index, input int way, input int bit_a, input int bit_b);
    int code_w = TAG_CODE_W;
    int set = set_index % SETS_PER_BANK;
    dut.u_tagpipe.u_tag_ram.mem[set][way*code_w+bit_a] =
        !dut.u_tagpipe.u_tag_ram.mem[set][way*code_w+bit_a];
    if (bit_b >= 0) begin
      dut.u_tagpipe.u_tag_ram.mem[set][way*code_w+bit_b] =
          !dut.u_tagpipe.u_tag_ram.mem[set][way*code_w+bit_b];
    end
  endtask

  task automatic flip_dir(input int set_index, input int way, input int bit_a, input int bit_b);
    int code_w = DIR_CODE_W;
    int set = set_index % SETS_PER_BANK;
    dut.u_dir.u_dir_ram.mem[set][way*code_w+bit_a] =
        !dut.u_dir.u_dir_ram.mem[set][way*code_w+bit_a];
    if (bit_b >= 0) begin
      dut.u_dir.u_dir_ram.mem[set][way*code_w+bit_b] =
          !dut.u_dir.u_dir_ram.mem[set][way*code_w+bit_b];
    end
  endtask

  task automatic test_tag_errors;
    logic [LA_W-1:0] addr = line_in_set(4, 100);
    int reads_before;
    int correctable;
    int recovered;
    $display("[%0d] test tag and directory errors", cycle);
    for (int way = 0; way < NUM_WAYS; way++) flip_tag(4, way, 3, -1);
    correctable = errors_seen[ARR_TAG][ERR_CORRECTABLE];
    read_line(0, OP_RD_SHARED, 6, addr, GRANT_E);
    check(errors_seen[ARR_TAG][ERR_CORRECTABLE] > correctable, "tag SBE logged");
    reads_before = fabric_reads;
    for (int way = 0; way < NUM_WAYS; way++) flip_tag(4, way, 1, 6);
    recovered = errors_seen[ARR_TAG][ERR_UE_RECOVERED];
    read_line(1, OP_RD_SHARED, 7, addr, GRANT_S);
    check(fabric_reads == reads_before, "tag DBE recovered from the directory copy");
    check(errors_seen[ARR_TAG][ERR_UE_RECOVERED] > recovered, "tag DBE logged");
    for (int way = 0; way < NUM_WAYS; way++) flip_dir(4, way, 2, 9);
    recovered = errors_seen[ARR_DIR][ERR_UE_RECOVERED];
    evict_line(0, 8, addr);
    check(errors_seen[ARR_DIR][ERR_UE_RECOVERED] > recovered, "directory DBE logged");
    read_line(0, OP_RD_UNIQUE, 9, addr, GRANT_E);
    check(l1_get(1, addr) == ST_I, "holder invalidated after the directory DBE");
  endtask

  // Random traffic from every core with snoops, checked against the golden values
  int rnd_busy[NUM_CORES][logic [LA_W-1:0]];
  bit rnd_txn_busy[NUM_CORES][NUM_TXN];
  logic [LA_W-1:0] rnd_txn_line[NUM_CORES][NUM_TXN];
  logic [REQ_OP_W-1:0] rnd_txn_op[NUM_CORES][NUM_TXN];
  int rnd_outstanding[NUM_CORES];
  int rnd_done;
  bit rnd_running;
  bit swmr_reported[12];
  int flips_done;

  function automatic int rnd_busy_cores();
    int busy = 0;
    for (int core = 0; core < NUM_CORES; core++) if (rnd_outstanding[core] != 0) busy++;
    return busy;
  endfunction

  function automatic logic [LA_W-1:0] rnd_line(input int index);
    return line_in_set(index % 3, 200 + index);
  endfunction

  // Check that no line has a writer beside another holder
  always @(posedge clk) begin
    if (rst_n && rnd_running) begin
      for (int index = 0; index < 12; index++) begin
        int owners;
        int holders;
        owners  = 0;
        holders = 0;
        for (int core = 0; core < NUM_CORES; core++) begin
          logic [STATE_W-1:0] state;
          state = l1_get(core, rnd_line(index));
          if (state == ST_E || state == ST_M) owners++;
          if (state != ST_I) holders++;
        end
        if ((owners > 1 || (owners == 1 && holders > 1)) && !swmr_reported[index]) begin
          check(1'b0, $sformatf("line %h has a writer and another holder", rnd_line(index)));
          swmr_reported[index] = 1'b1;
        end
      end
    end
  end

  // Retire random requests as their responses arrive
  always @(posedge clk) begin
    if (rst_n && rnd_running) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        for (int txn = 0; txn < NUM_TXN; txn++) begin
          if (rnd_txn_busy[core][txn] && (rsp_seen[core][txn] || ack_seen[core][txn])) begin
            logic [LA_W-1:0] addr;
            addr = rnd_txn_line[core][txn];
            if (rsp_seen[core][txn]) begin
              if (rsp_upgrade[core][txn]) begin
                check(l1_data[core][addr] == expected_line(addr), $sformatf(
                      "core %0d upgrade of %h kept stale data", core, addr));
              end else begin
                check(rsp_data[core][txn] == expected_line(addr), $sformatf(
                      "core %0d read of %h data", core, addr));
              end
            end
            rnd_txn_busy[core][txn] = 1'b0;
            rnd_busy[core][addr] = 0;
            rnd_outstanding[core]--;
            rnd_done++;
          end
        end
      end
    end
  end

  task automatic random_core(input int core, input int count);
    for (int step = 0; step < count; step++) begin
      int index = $urandom_range(11);
      logic [LA_W-1:0] addr = rnd_line(index);
      logic [STATE_W-1:0] state = l1_get(core, addr);
      int txn = -1;
      int choice = $urandom_range(99);
      while (rnd_outstanding[core] >= 6) @(posedge clk);
      repeat ($urandom_range(3)) @(posedge clk);
      if (rnd_busy[core].exists(addr) && rnd_busy[core][addr] != 0) continue;
      state = l1_get(core, addr);
      for (int candidate = 0; candidate < NUM_TXN; candidate++) begin
        if (txn < 0 && !rnd_txn_busy[core][candidate]) txn = candidate;
      end
      if (txn < 0) continue;
      if ((state == ST_E || state == ST_M) && choice < 40) begin
        l1_data[core][addr] = {16{$urandom}};
        l1_state[core][addr] = ST_M;
        golden[addr] = l1_data[core][addr];
        continue;
      end
      rnd_busy[core][addr] = 1;
      rnd_txn_busy[core][txn] = 1'b1;
      rnd_txn_line[core][txn] = addr;
      rnd_outstanding[core]++;
      case (state)
        ST_I: send(core, (choice < 60) ? OP_RD_SHARED : OP_RD_UNIQUE, txn, addr, '0, '0);
        ST_S: begin
          if (choice < 50) begin
            send(core, OP_UPGRADE, txn, addr, '0, '0);
          end else begin
            l1_state[core][addr] = ST_I;
            ack_line[core][txn]  = addr;
            send(core, OP_EVICT, txn, addr, '0, '0);
          end
        end
        ST_E: begin
          l1_state[core][addr] = ST_I;
          ack_line[core][txn]  = addr;
          send(core, OP_EVICT, txn, addr, '0, '0);
        end
        default: begin
          wb_pending[core][addr] = 1'b1;
          wb_probed[core][addr] = 1'b0;
          wb_data[core][addr] = l1_data[core][addr];
          l1_state[core][addr] = ST_I;
          ack_line[core][txn] = addr;
          send(core, OP_WRITE_BACK, txn, addr, l1_data[core][addr], '1);
        end
      endcase
    end
  endtask

  task automatic random_snoops(input int count);
    for (int step = 0; step < count; step++) begin
      int index = $urandom_range(11);
      logic [LA_W-1:0] addr = rnd_line(index);
      bit snoop_type = $urandom_range(1);
      bit state;
      bit with_data;
      logic [LINE_W-1:0] data;
      repeat ($urandom_range(40, 10)) @(posedge clk);
      if ((rd_outstanding.exists(
              addr
          ) && rd_outstanding[addr]) || (wb_outstanding.exists(
              addr
          ) && wb_outstanding[addr]))
        continue;
      snoop_active[addr] = 1'b1;
      snoop(step % SNP_ENTRIES, snoop_type, addr, state, with_data, data);
      if (with_data) begin
        check(data == expected_line(addr), $sformatf("snoop of %h data", addr));
        memory[addr] = data;
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        logic [STATE_W-1:0] held = l1_get(core, addr);
        if (snoop_type == SNP_INV)
          check(held == ST_I, $sformatf("SNP_INV left %h in core %0d", addr, core));
        else check(held == ST_I || held == ST_S, $sformatf("SNP_SHARED left %h owned", addr));
      end
      if (snoop_type == SNP_INV && state == FSRSP_STATE_I) begin
        memory[addr] = {16{$urandom}};
        golden[addr] = memory[addr];
        peer_shared[addr] = 1'b0;
      end else if (snoop_type == SNP_SHARED) begin
        peer_shared[addr] = 1'b1;
        golden[addr] = expected_line(addr);
        memory[addr] = golden[addr];
      end
      snoop_active[addr] = 1'b0;
    end
  endtask

  // Flip bits in the tag and directory arrays while traffic runs
  task automatic random_flips(input int count);
    for (int step = 0; step < count; step++) begin
      int set = $urandom_range(2);
      int way = $urandom_range(NUM_WAYS - 1);
      int kind = $urandom_range(3);
      int bit_a;
      int bit_b;
      repeat ($urandom_range(60, 30)) @(negedge clk);
      if (kind < 2) begin
        bit_a = $urandom_range(TAG_CODE_W - 1);
        bit_b = (bit_a + 1 + $urandom_range(TAG_CODE_W - 2)) % TAG_CODE_W;
        flip_tag(set, way, bit_a, (kind == 1) ? bit_b : -1);
      end else begin
        bit_a = $urandom_range(DIR_CODE_W - 1);
        bit_b = (bit_a + 1 + $urandom_range(DIR_CODE_W - 2)) % DIR_CODE_W;
        flip_dir(set, way, bit_a, (kind == 3) ? bit_b : -1);
      end
      flips_done++;
    end
  endtask

  task automatic test_random(input int count, input bit with_flips);
    longint start = cycle;
    $display("[%0d] test random traffic, %0d requests per core, bit flips %0d", cycle, count,
             with_flips);
    for (int core = 0; core < NUM_CORES; core++) rnd_outstanding[core] = 0;
    rnd_done = 0;
    rnd_running = 1'b1;
    for (int core = 0; core < NUM_CORES; core++) begin
      fork
        automatic int driven = core;
        random_core(driven, count);
      join_none
    end
    fork
      random_snoops(count / 8);
      if (with_flips) random_flips(count / 20);
    join
    wait fork;
    while (rnd_busy_cores() != 0 && cycle - start < 20 * WATCHDOG) @(posedge clk);
    check(rnd_busy_cores() == 0, "every random request completed");
    rnd_running = 1'b0;
    $display("[%0d] random traffic done, %0d requests retired, %0d flips", cycle, rnd_done,
             flips_done);
  endtask

  // Flip two bits of one data word in every way of a set
  task automatic flip_data_words(input int set_index, input int word);
    int set = set_index % SETS_PER_BANK;
    for (int way = 0; way < NUM_WAYS; way++) begin
      int entry = set * NUM_WAYS + way;
      int base = word * DATA_WORD_CODE_W;
      dut.u_data.u_data_ram.mem[entry][base+3]  = !dut.u_data.u_data_ram.mem[entry][base+3];
      dut.u_data.u_data_ram.mem[entry][base+17] = !dut.u_data.u_data_ram.mem[entry][base+17];
    end
  endtask

  task automatic test_clean_data_dbe;
    logic [LA_W-1:0] addr = line_in_set(5, 120);
    int reads_before;
    int recovered;
    $display("[%0d] test double-bit data error on a clean hit", cycle);
    read_line(0, OP_RD_SHARED, 10, addr, GRANT_E);
    evict_line(0, 11, addr);
    flip_data_words(5, 2);
    reads_before = fabric_reads;
    recovered = errors_seen[ARR_DATA][ERR_UE_RECOVERED];
    read_line(1, OP_RD_SHARED, 12, addr, GRANT_E);
    check(fabric_reads == reads_before + 1, "clean line refetched after the data DBE");
    check(errors_seen[ARR_DATA][ERR_UE_RECOVERED] > recovered, "data DBE logged as recovered");
    evict_line(1, 13, addr);
  endtask

  task automatic test_clean_data_dbe_held;
    logic [LA_W-1:0] addr = line_in_set(6, 121);
    int reads_before;
    $display("[%0d] test double-bit data error on a clean line another L1 holds", cycle);
    fill_exclusive_next = 1'b0;
    read_line(0, OP_RD_SHARED, 14, addr, GRANT_S);
    fill_exclusive_next = 1'b1;
    flip_data_words(6, 5);
    reads_before = fabric_reads;
    read_line(1, OP_RD_SHARED, 15, addr, GRANT_E);
    check(l1_get(0, addr) == ST_I, "other holder invalidated by the recovery");
    check(fabric_reads == reads_before + 1, "line refetched after the recovery");
    evict_line(1, 16, addr);
  endtask

  // Return the way whose tag entry holds a line, or -1
  function automatic int way_of(input logic [LA_W-1:0] addr);
    int set = int'(addr[BANK_BITS+:SET_W]);
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (way_state(
              set, way
          ) != ST_I && dut.u_tagpipe.u_tag_ram.mem[set][way*TAG_CODE_W+TAG_TAG_LSB+:TAG_W] ==
              addr[LA_W-1:BANK_BITS+SET_W])
        return way;
    end
    return -1;
  endfunction

  // Recover a clean-line DBE found by a downgrade hit. The refetch invalidates the downgraded
  // core, so an UPGRADE that core sent from S in the meantime must get data and not a bare ack.
  task automatic test_clean_data_dbe_downgrade;
    for (int round = 0; round < 2; round++) begin
      logic [LA_W-1:0] addr = line_in_set(5, 124 + round);
      int set = int'(addr[BANK_BITS+:SET_W]);
      int way;
      int reads_before;
      int recovered;
      longint start;
      $display("[%0d] test double-bit data error on a downgrade hit, refetch fill %s", cycle,
               round == 0 ? "DATA_E" : "DATA_S");
      fill_exclusive_next = 1'b1;
      read_line(0, OP_RD_SHARED, 25, addr, GRANT_E);
      way = way_of(addr);
      check(way >= 0, "line found in the tag array");
      if (way < 0) return;

      // Corrupt one word of the clean line
      begin
        int entry = set * NUM_WAYS + way;
        int base = 3 * DATA_WORD_CODE_W;
        dut.u_data.u_data_ram.mem[entry][base+3]  = !dut.u_data.u_data_ram.mem[entry][base+3];
        dut.u_data.u_data_ram.mem[entry][base+17] = !dut.u_data.u_data_ram.mem[entry][base+17];
      end
      reads_before = fabric_reads;
      recovered = errors_seen[ARR_DATA][ERR_UE_RECOVERED];
      fill_exclusive_next = (round == 0);

      // Send the UPGRADE once the downgrade probe has left core 0 in S
      send(1, OP_RD_SHARED, 26, addr, '0, '0);
      start = cycle;
      while (l1_get(0, addr) != ST_S && cycle - start < WATCHDOG) @(posedge clk);
      check(l1_get(0, addr) == ST_S, "holder downgraded by the hit");
      send(0, OP_UPGRADE, 27, addr, '0, '0);

      wait_rsp(1, 26);
      check(rsp_data[1][26] == expected_line(addr), "refetched data");
      check(rsp_grant[1][26] == (round == 0), $sformatf(
            "refetch grant %0d follows the fill", rsp_grant[1][26]));
      check(dut.u_dir.u_dir_ram.mem[set][way*DIR_CODE_W+DIR_PRES_LSB+:NUM_CORES] == 2'b10,
            "only the requester listed after the refetch");
      check(errors_seen[ARR_DATA][ERR_UE_RECOVERED] > recovered, "data DBE logged as recovered");
      wait_rsp(0, 27);
      check(!rsp_upgrade[0][27] && rsp_data[0][27] == expected_line(addr),
            "UPGRADE of the invalidated core answered with data");
      check(fabric_reads == reads_before + 1 + (round == 0 ? 0 : 1),
            "fabric reads of the recovery");
      check(l1_get(1, addr) == ST_I, "reader invalidated by the UPGRADE");
      evict_line(0, 28, addr);
    end
    fill_exclusive_next = 1'b1;
  endtask

  // Drop a WRITE_BACK whose data a probe has already taken when it meets a directory DBE. The
  // rebuilt entry lists every core, so only probes can show that the WRITE_BACK is stale.
  task automatic test_stale_writeback_dir_dbe;
    logic [LA_W-1:0] addr = line_in_set(2, 131);
    logic [LINE_W-1:0] l1_line = {16{32'hB0B0_0001}};
    logic [LINE_W-1:0] store = {16{32'h5A5A_A5A5}};
    logic [LINE_W/8-1:0] mask = 64'h0000_00ff_0000_ff00;
    logic [LINE_W-1:0] merged;
    int way;
    int recovered;
    $display("[%0d] test stale WRITE_BACK meeting a directory double-bit error", cycle);
    read_line(1, OP_RD_UNIQUE, 10, addr, GRANT_E);

    // Store in core 1 and send its WRITE_BACK, held back in the request queue for now
    l1_state[1][addr] = ST_I;
    wb_pending[1][addr] = 1'b1;
    wb_probed[1][addr] = 1'b0;
    wb_data[1][addr] = l1_line;
    ack_line[1][11] = addr;

    // Let a partial store of core 0 take core 1's data by probe
    merged = l1_line;
    for (int byte_index = 0; byte_index < LINE_W / 8; byte_index++) begin
      if (mask[byte_index]) merged[byte_index*8+:8] = store[byte_index*8+:8];
    end
    golden[addr] = merged;
    send(0, OP_WRITE_PARTIAL, 12, addr, store, mask);
    wait_ack(0, 12);
    check(wb_probed[1][addr], "the store's probe took core 1's data");

    // Corrupt the directory entry, then deliver the stale WRITE_BACK
    way = way_of(addr);
    check(way >= 0, "line found in the tag array");
    if (way < 0) return;
    flip_dir(2, way, 2, 9);
    recovered = errors_seen[ARR_DIR][ERR_UE_RECOVERED];
    send(1, OP_WRITE_BACK, 11, addr, l1_line, '1);
    wait_ack(1, 11);
    check(errors_seen[ARR_DIR][ERR_UE_RECOVERED] > recovered, "directory DBE logged");
    read_line(0, OP_RD_SHARED, 13, addr, GRANT_E);
    evict_line(0, 14, addr);
  endtask

  // Reset the bank with traffic in flight, then use it in the first cycle after the sweep
  // Send a probe ack that no issuer waits for: it is dropped and flagged once
  task automatic test_stray_ack;
    pack_t ack;
    $display("[%0d] test probe ack with no probe", cycle);
    repeat (20) @(posedge clk);
    for (int cause = 0; cause < PROT_ERR_W; cause++) prot_seen[cause] = 0;
    prot_expected = 1'b1;
    ack.due = cycle;
    ack.issuer = PRB_ISSUER_W'(ISSUER_WBB_BASE + 3);
    ack.state = ST_M;
    ack.data = '1;
    pack_queue[NUM_CORES-1].push_back(ack);
    repeat (8) @(posedge clk);
    prot_expected = 1'b0;
    check(prot_seen[PROT_PACK_NO_ENTRY] == 1, $sformatf(
          "a stray probe ack flagged once, seen %0d times", prot_seen[PROT_PACK_NO_ENTRY]));
    check(
        prot_seen[PROT_FUP_NO_ENTRY] + prot_seen[PROT_COMP_NO_ENTRY] +
              prot_seen[PROT_FUP_BAD_BEAT] == 0,
        "no other protocol error for a stray ack");
  endtask

  // Send a COMP while the write data is held: it is flagged, and the real COMP after the data frees the entry
  task automatic test_comp_before_data;
    logic [LA_W-1:0] addr = line_in_set(4, 11);
    logic [LINE_W-1:0] dirty = {16{32'hBEEF_0000 | 32'(addr)}};
    int writes_before;
    int entry;
    comp_t comp;
    $display("[%0d] test COMP ahead of the write data", cycle);
    read_line(0, OP_RD_UNIQUE, 9, addr, GRANT_E);
    write_back(0, 10, addr, dirty);
    for (int cause = 0; cause < PROT_ERR_W; cause++) prot_seen[cause] = 0;
    prot_expected = 1'b1;
    data_hold = 1'b1;
    writes_before = fabric_writes;
    for (int tag = 40; tag < 40 + 4 * NUM_WAYS && fabric_writes == writes_before; tag++) begin
      read_line(1, OP_RD_SHARED, 8, line_in_set(4, tag), GRANT_E);
      evict_line(1, 30, line_in_set(4, tag));
    end
    check(fabric_writes == writes_before + 1, "dirty victim written back");

    // Let the early COMP arrive while the data is still held
    repeat (2 * COMP_LATENCY) @(posedge clk);
    entry = -1;
    for (int index = 0; index < WBB_ENTRIES; index++) begin
      if (dut.u_evict.u_wbb.valid_q[index] && dut_wb_addr[index] == addr) entry = index;
    end
    check(prot_seen[PROT_COMP_NO_ENTRY] == 1, $sformatf(
          "COMP before the write data flagged once, seen %0d times", prot_seen[PROT_COMP_NO_ENTRY]
          ));
    check(entry >= 0, "WBB entry kept after the early COMP");

    // Release the data, then send the real COMP
    data_hold = 1'b0;
    repeat (4) @(posedge clk);
    if (entry >= 0) begin
      comp.due   = cycle + COMP_LATENCY;
      comp.entry = WBB_IDX_W'(entry);
      comp_queue.push_back(comp);
    end
    repeat (2 * COMP_LATENCY) @(posedge clk);
    prot_expected = 1'b0;
    check(prot_seen[PROT_COMP_NO_ENTRY] == 1, "real COMP after the write data taken");
    check(
        prot_seen[PROT_FUP_NO_ENTRY] + prot_seen[PROT_PACK_NO_ENTRY] +
              prot_seen[PROT_FUP_BAD_BEAT] == 0,
        "no other protocol error for an early COMP");
    check(entry >= 0 && !dut.u_evict.u_wbb.valid_q[entry], "WBB entry freed by the real COMP");
    read_line(0, OP_RD_SHARED, 9, addr, GRANT_E);
  endtask

  task automatic test_reset_in_traffic;
    logic [LA_W-1:0] addr = line_in_set(1, 130);
    $display("[%0d] test reset with misses in flight", cycle);
    for (int index = 0; index < 4; index++) begin
      send(index % NUM_CORES, OP_RD_UNIQUE, 20 + index, line_in_set(
           index % SETS_PER_BANK, 140 + index), '0, '0);
    end
    repeat (12) @(posedge clk);
    rst_n = 1'b0;
    req_queue.delete();
    fill_queue.delete();
    comp_queue.delete();
    data_queue.delete();
    fill_second = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      l1_state[core].delete();
      l1_data[core].delete();
      wb_pending[core].delete();
      pack_queue[core].delete();
      slot_delay[core].delete();
      credits[core] = RB_SLOTS;
    end
    golden.delete();
    repeat (3) @(posedge clk);
    check(!bk_init_done && !bk_snp_ready, "bank quiet in reset");
    rst_n = 1'b1;
    @(posedge clk);
    check(!bk_init_done, "init sweep runs after reset");
    while (!bk_init_done) begin
      check(!bk_snp_ready && !bk_rsp_valid && !bk_rd_valid && !bk_prb_valid,
            "bank quiet during the sweep");
      @(posedge clk);
    end
    read_line(0, OP_RD_SHARED, 24, addr, GRANT_E);
  endtask

  task automatic test_upgrade_snoop_race;
    logic [LA_W-1:0] addr = line_in_set(7, 150);
    logic [LINE_W-1:0] data;
    bit state;
    bit with_data;
    $display("[%0d] test SNP_INV racing an upgrade of an S line", cycle);
    fill_exclusive_next = 1'b0;
    read_line(0, OP_RD_SHARED, 17, addr, GRANT_S);
    read_line(1, OP_RD_SHARED, 18, addr, GRANT_S);
    fill_exclusive_next = 1'b1;
    fill_hold = 1'b1;
    send(0, OP_UPGRADE, 19, addr, '0, '0);
    repeat (FILL_LATENCY) @(posedge clk);
    snoop(4, SNP_INV, addr, state, with_data, data);
    check(state == FSRSP_STATE_I && !with_data, "SNP_INV on the S copy answers I without data");
    check(l1_get(0, addr) == ST_I && l1_get(1, addr) == ST_I, "both S copies invalidated");
    check(!rsp_seen[0][19], "upgrade still waits for its fill");
    memory[addr] = {16{32'h5EE5_0000}};
    golden[addr] = memory[addr];
    fill_hold = 1'b0;
    wait_rsp(0, 19);
    check(!rsp_upgrade[0][19] && rsp_data[0][19] == expected_line(addr),
          "upgrade answered with the peer's data");
    evict_line(0, 20, addr);
  endtask

  task automatic test_upgrade_dir_dbe_snoop;
    logic [LA_W-1:0] addr = line_in_set(7, 151);
    logic [LINE_W-1:0] data;
    bit state;
    bit with_data;
    int reads_before;
    int recovered;
    longint start;
    $display("[%0d] test SNP_INV racing an upgrade after a directory DBE", cycle);
    fill_exclusive_next = 1'b0;
    read_line(0, OP_RD_SHARED, 21, addr, GRANT_S);
    read_line(1, OP_RD_SHARED, 22, addr, GRANT_S);
    fill_exclusive_next = 1'b1;

    // Break the directory entries of the set, then upgrade with the fill held
    for (int way = 0; way < NUM_WAYS; way++) flip_dir(7, way, 2, 9);
    recovered = errors_seen[ARR_DIR][ERR_UE_RECOVERED];
    reads_before = fabric_reads;
    fill_hold = 1'b1;
    send(0, OP_UPGRADE, 23, addr, '0, '0);
    start = cycle;
    while (fabric_reads == reads_before && cycle - start < WATCHDOG) @(posedge clk);
    check(fabric_reads == reads_before + 1, "upgrade sends READ_UNIQUE after the directory DBE");
    check(errors_seen[ARR_DIR][ERR_UE_RECOVERED] > recovered, "directory DBE logged");

    // Snoop the line while the fill waits
    snoop(5, SNP_INV, addr, state, with_data, data);
    check(state == FSRSP_STATE_I && !with_data, "SNP_INV after the DBE answers I without data");
    check(l1_get(0, addr) == ST_I, "requester's S copy invalidated before the snoop answer");
    check(l1_get(1, addr) == ST_I, "other S copy invalidated before the snoop answer");
    check(!rsp_seen[0][23], "upgrade still waits for its fill");

    // Let the fill in and expect the peer's data
    memory[addr] = {16{32'h5EE5_0DBE}};
    golden[addr] = memory[addr];
    fill_hold = 1'b0;
    wait_rsp(0, 23);
    check(!rsp_upgrade[0][23] && rsp_data[0][23] == expected_line(addr),
          "upgrade after the DBE answered with the peer's data");
    evict_line(0, 24, addr);
  endtask

  // Park misses behind full MSHRs while the response slots are slow to come back
  task automatic test_parked_slots;
    int count = MSHRS_PER_BANK + 2;
    $display("[%0d] test parked misses with response slots held", cycle);
    slot_hold = 1'b1;
    for (int index = 0; index < count; index++) begin
      send(0, OP_RD_SHARED, index, line_in_set(index, 170 + index), '0, '0);
    end
    repeat (4 * FILL_LATENCY) @(posedge clk);
    slot_hold = 1'b0;
    for (int index = 0; index < count; index++) begin
      wait_rsp(0, index);
      check(rsp_data[0][index] == expected_line(line_in_set(index, 170 + index)), $sformatf(
            "parked miss %0d data", index));
    end
    for (int index = 0; index < count; index++)
      evict_line(0, index, line_in_set(index, 170 + index));
  endtask


  // Maintenance results and scrub passes
  int mnt_results = 0;
  logic [MNT_RES_W-1:0] mnt_last_code;

  always @(posedge clk) begin
    if (rst_n && bk_mnt_res_valid) begin
      mnt_results++;
      mnt_last_code = bk_mnt_res_code;
    end
  end

  // Offer one maintenance pass and wait for its result
  task automatic mnt_pass(input bit by_addr, input logic [LA_W-1:0] addr, input int set,
                          input int way, output logic [MNT_RES_W-1:0] code, output int wait_cycles);
    int results = mnt_results;
    longint start = cycle;
    bk_mnt_valid <= 1'b1;
    bk_mnt_op <= MNT_CLEAN_INV;
    bk_mnt_by_addr <= by_addr;
    bk_mnt_addr <= addr;
    bk_mnt_set <= SET_W'(set);
    bk_mnt_way <= WAY_W'(way);
    bk_mnt_part_en <= 1'b0;
    do @(posedge clk); while (!bk_mnt_ready);
    wait_cycles = int'(cycle - start);
    bk_mnt_valid <= 1'b0;
    @(posedge clk);
    check(bk_mnt_pending, "maintenance pending while its pass is in the pipeline");
    while (mnt_results == results && cycle - start < 100) @(posedge clk);
    check(mnt_results == results + 1, "one maintenance result per pass");
    code = mnt_last_code;
    @(posedge clk);
    check(!bk_mnt_pending, "maintenance pending ends with the result");
  endtask

  // Offer one scrub pass and let it pass T4
  task automatic scrub_pass(input int set, input int way, output int wait_cycles);
    longint start = cycle;
    bk_scrub_valid <= 1'b1;
    bk_scrub_set   <= SET_W'(set);
    bk_scrub_way   <= WAY_W'(way);
    do @(posedge clk); while (!bk_scrub_ready);
    wait_cycles = int'(cycle - start);
    bk_scrub_valid <= 1'b0;
    repeat (12) @(posedge clk);
  endtask

  // Return the total of one array and class in the error events seen
  function automatic int seen(input logic [ERR_ARRAY_W-1:0] array,
                              input logic [ERR_CLASS_W-1:0] class_code);
    return errors_seen[array][class_code];
  endfunction

  // Send one maintenance pass by address and return its result, which may leave work in flight
  task automatic mnt_start(input logic [MNT_OP_W-1:0] op, input logic [LA_W-1:0] addr,
                           output logic [MNT_RES_W-1:0] code);
    int results = mnt_results;
    longint start = cycle;
    bk_mnt_valid <= 1'b1;
    bk_mnt_op <= op;
    bk_mnt_by_addr <= 1'b1;
    bk_mnt_addr <= addr;
    bk_mnt_set <= '0;
    bk_mnt_way <= '0;
    bk_mnt_part_en <= 1'b0;
    do @(posedge clk); while (!bk_mnt_ready && cycle - start < WATCHDOG);
    bk_mnt_valid <= 1'b0;
    while (mnt_results == results && cycle - start < WATCHDOG) @(posedge clk);
    check(mnt_results == results + 1, $sformatf("maintenance pass on %h answered", addr));
    code = mnt_last_code;
  endtask

  // Make a line M in the L2 with no L1 holding it
  task automatic dirty_line(input int txn, input logic [LA_W-1:0] addr);
    read_line(0, OP_RD_UNIQUE, txn, addr, GRANT_E);
    write_back(0, txn + 1, addr, {16{32'(addr) ^ 32'hD1D1_0000}});
  endtask

  // Start a clean-line DBE recovery of a line two cores hold in S and leave it without a WBB entry
  task automatic start_recovery(input logic [LA_W-1:0] addr, input int txn);
    int set = int'(addr[BANK_BITS+:SET_W]);
    int way = way_of(addr);
    check(way >= 0, "recovering line found in the tag array");
    if (way < 0) return;
    begin
      int entry = set * NUM_WAYS + way;
      int base = 1 * DATA_WORD_CODE_W;
      dut.u_data.u_data_ram.mem[entry][base+5]  = !dut.u_data.u_data_ram.mem[entry][base+5];
      dut.u_data.u_data_ram.mem[entry][base+40] = !dut.u_data.u_data_ram.mem[entry][base+40];
    end
    l1_state[0][addr] = ST_I;
    send(0, OP_RD_SHARED, txn, addr, '0, '0);
    repeat (200) @(posedge clk);
    check(!rsp_seen[0][txn], "recovery waits for a WBB entry");
  endtask

  // Fill a line in S for both cores
  task automatic shared_line(input logic [LA_W-1:0] addr);
    fill_exclusive_next = 1'b0;
    read_line(0, OP_RD_SHARED, 20, addr, GRANT_S);
    read_line(1, OP_RD_SHARED, 21, addr, GRANT_S);
    fill_exclusive_next = 1'b1;
  endtask

  // Hang found by the pipeline model: a recovery waiting for a WBB entry must not hold the
  // finish passes of the cleans that own every entry, three of them in its own set
  task automatic test_recovery_wbb_cleans;
    logic [LA_W-1:0] lines[8];
    logic [LA_W-1:0] recovering = line_in_set(3, 610);
    logic [MNT_RES_W-1:0] code;
    int writes_before;
    int recovered;
    $display("[%0d] test clean-line recovery waiting while cleans hold every WBB entry", cycle);
    for (int index = 0; index < 8; index++) begin
      lines[index] = (index < 3) ? line_in_set(3, 600 + index) :
          line_in_set((index < 6) ? index - 3 : index - 2, 620 + index);
      dirty_line(2 * index, lines[index]);
    end
    shared_line(recovering);
    for (int index = 0; index < 3; index++)
      check(way_of(lines[index]) >= 0, "dirty line of the recovering set still present");

    // Clean all eight lines while the home node holds every COMP
    comp_hold = 1'b1;
    writes_before = fabric_writes;
    for (int index = 0; index < 8; index++) begin
      mnt_start(MNT_CLEAN, lines[index], code);
      check(code == MNT_RES_STARTED, $sformatf("clean %0d started", index));
    end
    repeat (100) @(posedge clk);
    check(fabric_writes == writes_before + 8, "eight WRITE_CLEANs sent");

    // Recover a line of the set, then let the COMPs in
    recovered = errors_seen[ARR_DATA][ERR_UE_RECOVERED];
    start_recovery(recovering, 22);
    comp_hold = 1'b0;
    wait_rsp(0, 22);
    check(rsp_seen[0][22] && rsp_data[0][22] == expected_line(recovering),
          "recovered read answered with the refetched line");
    check(errors_seen[ARR_DATA][ERR_UE_RECOVERED] > recovered, "data DBE logged as recovered");
    evict_line(0, 23, recovering);
    evict_line(1, 24, recovering);
  endtask

  // Hang found by the pipeline model: a snoop of a victim in the recovering set must be answered
  // while the recovery waits, because the COMPs that free the WBB wait for that snoop
  task automatic test_recovery_wbb_snoop;
    logic [LA_W-1:0] lines[8];
    logic [LA_W-1:0] recovering = line_in_set(3, 640);
    logic [MNT_RES_W-1:0] code;
    bit state;
    bit with_data;
    bit answered;
    logic [LINE_W-1:0] data;
    $display("[%0d] test snoop of a victim in a set whose recovery waits for a WBB entry", cycle);
    for (int index = 0; index < 8; index++) begin
      lines[index] = (index == 0) ? line_in_set(3, 630) :
          line_in_set((index < 4) ? index - 1 : index, 650 + index);
      dirty_line(2 * index, lines[index]);
    end
    shared_line(recovering);
    check(way_of(lines[0]) >= 0, "dirty line of the recovering set still present");

    // Evict all eight dirty lines while the home node holds every COMP
    comp_hold = 1'b1;
    for (int index = 0; index < 8; index++) begin
      mnt_start(MNT_CLEAN_INV, lines[index], code);
      check(code == MNT_RES_STARTED, $sformatf("eviction %0d started", index));
    end
    repeat (100) @(posedge clk);

    // Snoop the victim of the recovering set, and release the COMPs only after its answer
    start_recovery(recovering, 25);
    answered = 1'b0;
    fork
      begin
        snoop(1, SNP_SHARED, lines[0], state, with_data, data);
        answered = 1'b1;
      end
    join_none
    for (int count = 0; count < 2000 && !answered; count++) @(posedge clk);
    check(answered, "snoop of the victim answered while the recovery waits");
    comp_hold = 1'b0;
    wait (answered);
    check(state == FSRSP_STATE_I && with_data && data == golden[lines[0]],
          "snoop answered I with the victim's data");
    wait_rsp(0, 25);
    check(rsp_seen[0][25] && rsp_data[0][25] == expected_line(recovering),
          "recovered read answered with the refetched line");
    evict_line(0, 26, recovering);
    evict_line(1, 27, recovering);
  endtask

  task automatic test_maint_passes;
    logic [MNT_RES_W-1:0] code;
    int wait_cycles;
    $display("[%0d] test maintenance passes by address and by set and way", cycle);
    mnt_pass(1'b1, line_in_set(2, 400), 0, 0, code, wait_cycles);
    check(code == MNT_RES_DONE, "address pass answered DONE");
    for (int way = 0; way < NUM_WAYS; way++) begin
      mnt_pass(1'b0, '0, 5, way, code, wait_cycles);
      check(code == MNT_RES_DONE, $sformatf("set and way pass %0d answered DONE", way));
    end
  endtask

  task automatic test_scrub_errors;
    int wait_cycles;
    int tag_ce = seen(ARR_TAG, ERR_CORRECTABLE);
    int dir_ce = seen(ARR_DIR, ERR_CORRECTABLE);
    int both = seen(ARR_TAG_AND_DIR, ERR_UE_UNCONTAINED);
    int tag_ue = seen(ARR_TAG, ERR_UE_RECOVERED);
    int dir_ue = seen(ARR_DIR, ERR_UE_RECOVERED);
    $display("[%0d] test one error event per entry from a scrub pass", cycle);
    flip_tag(3, 0, 2, -1);
    flip_tag(3, 1, 4, -1);
    flip_dir(3, 2, 5, -1);
    flip_tag(3, 3, 1, -1);
    flip_dir(3, 3, 1, -1);
    scrub_pass(3, 0, wait_cycles);
    check(seen(ARR_TAG, ERR_CORRECTABLE) == tag_ce + 3, "three tag SBE events from one pass");
    check(seen(ARR_DIR, ERR_CORRECTABLE) == dir_ce + 2, "two directory SBE events from one pass");
    scrub_pass(3, 1, wait_cycles);
    check(seen(ARR_TAG, ERR_CORRECTABLE) == tag_ce + 3 && seen(ARR_DIR, ERR_CORRECTABLE
          ) == dir_ce + 2, "scrub wrote the corrected entries back");

    // Give a DBE in both copies of an empty way a single event
    flip_tag(6, 1, 0, 3);
    flip_dir(6, 1, 0, 3);
    scrub_pass(6, 0, wait_cycles);
    check(seen(ARR_TAG_AND_DIR, ERR_UE_UNCONTAINED) == both + 1,
          "tag and directory DBE of one way is one event");
    check(seen(ARR_TAG, ERR_UE_RECOVERED) == tag_ue && seen(ARR_DIR, ERR_UE_RECOVERED) == dir_ue,
          "no separate tag or directory event for it");
  endtask

  // Log a clean-line DBE once when a scrub read and then a hit's data read both find it
  task automatic test_scrub_hit_same_dbe;
    logic [LA_W-1:0] addr;
    logic [LINE_W-1:0] dirty;
    int set = -1;
    int way = -1;
    int recovered;
    int entry;
    $display("[%0d] test one event for a data DBE found by a scrub read and then by a hit", cycle);
    for (int index = SETS_PER_BANK - 1; index >= 0; index--) begin
      bit empty = 1'b1;
      for (int w = 0; w < NUM_WAYS; w++) if (way_state(index, w) != ST_I) empty = 1'b0;
      if (empty) set = index;
    end
    check(set >= 0, "an empty set for the line");
    if (set < 0) return;

    // Fill the line, then let core 0 modify its copy
    addr  = line_in_set(set, 123);
    dirty = {16{32'hD1D1_0000 | 32'(addr)}};
    read_line(0, OP_RD_UNIQUE, 18, addr, GRANT_E);
    for (int w = 0; w < NUM_WAYS; w++) if (way_state(set, w) != ST_I) way = w;
    l1_state[0][addr] = ST_M;
    l1_data[0][addr] = dirty;
    golden[addr] = dirty;

    // Break one word of the clean L2 copy, scrub it and read it from core 1 right behind
    entry = set * NUM_WAYS + way;
    dut.u_data.u_data_ram.mem[entry][DATA_WORD_CODE_W+5]  = !dut.u_data.u_data_ram.mem[entry][DATA_WORD_CODE_W+5];
    dut.u_data.u_data_ram.mem[entry][DATA_WORD_CODE_W+40] = !dut.u_data.u_data_ram.mem[entry][DATA_WORD_CODE_W+40];
    recovered = seen(ARR_DATA, ERR_UE_RECOVERED);
    bk_scrub_valid <= 1'b1;
    bk_scrub_set   <= SET_W'(set);
    bk_scrub_way   <= WAY_W'(way);
    do @(posedge clk); while (!bk_scrub_ready);
    bk_scrub_valid <= 1'b0;
    read_line(1, OP_RD_SHARED, 19, addr, GRANT_S);
    repeat (40) @(posedge clk);
    check(seen(ARR_DATA, ERR_UE_RECOVERED) == recovered + 1, $sformatf(
          "one recovered data event for the word, seen %0d",
          seen(
              ARR_DATA, ERR_UE_RECOVERED
          ) - recovered
          ));
    evict_line(1, 20, addr);
    evict_line(0, 21, addr);
  endtask

  task automatic test_error_backpressure;
    int wait_cycles;
    int tag_ce = seen(ARR_TAG, ERR_CORRECTABLE);
    $display("[%0d] test error events held while the log is not ready", cycle);
    bk_err_ready <= 1'b0;
    for (int set = 0; set < 4; set++) begin
      for (int way = 0; way < NUM_WAYS; way++) flip_tag(set, way, 2 + way, -1);
      scrub_pass(set, 0, wait_cycles);
    end
    repeat (20) @(posedge clk);
    check(bk_err_valid, "an event waits for ready");
    check(seen(ARR_TAG, ERR_CORRECTABLE) == tag_ce, "no event taken without ready");
    bk_err_ready <= 1'b1;
    repeat (4 * NUM_WAYS + 20) @(posedge clk);
    check(seen(ARR_TAG, ERR_CORRECTABLE) == tag_ce + 4 * NUM_WAYS, $sformatf(
          "every held event delivered (%0d of %0d)",
          seen(
              ARR_TAG, ERR_CORRECTABLE
          ) - tag_ce,
          4 * NUM_WAYS
          ));
  endtask

  // Flip payload bits of the next request written to the request buffer, before any pass reads it
  bit pay_flip_armed = 1'b0;
  int pay_flip_slot = -1;
  int pay_flip_word;
  int pay_flip_bits[2];
  logic [LINE_WORDS-1:0] rsp_poison[NUM_CORES][NUM_TXN];
  logic [SET_W-1:0] pay_event_set;
  logic [WAY_W-1:0] pay_event_way;
  logic [2:0] pay_event_word;

  always @(posedge clk) begin
    if (pay_flip_armed && dut.u_tagpipe.u_rbuf.u_payload_ram.wr_en) begin
      pay_flip_slot  <= int'(dut.u_tagpipe.u_rbuf.u_payload_ram.wr_addr);
      pay_flip_armed <= 1'b0;
    end
    if (rst_n && bk_rsp_valid) rsp_poison[bk_rsp_core][bk_rsp_txn] = bk_rsp_poison;
    if (rst_n && bk_err_valid && bk_err_ready && bk_err_array == ARR_PAYLOAD) begin
      pay_event_set  = bk_err_set;
      pay_event_way  = bk_err_way;
      pay_event_word = bk_err_word;
    end
  end

  always @(negedge clk) begin
    if (pay_flip_slot >= 0) begin
      for (int index = 0; index < 2; index++) begin
        if (pay_flip_bits[index] >= 0) begin
          dut.u_tagpipe.u_rbuf.u_payload_ram.mem[pay_flip_slot][pay_flip_word*PAYLOAD_WORD_CODE_W+
              pay_flip_bits[index]] = !dut.u_tagpipe.u_rbuf.u_payload_ram.mem[pay_flip_slot][
              pay_flip_word*PAYLOAD_WORD_CODE_W+pay_flip_bits[index]];
        end
      end
      pay_flip_slot = -1;
    end
  end

  task automatic arm_payload_flip(input int word, input int bit_a, input int bit_b);
    pay_flip_word = word;
    pay_flip_bits[0] = bit_a;
    pay_flip_bits[1] = bit_b;
    pay_flip_armed = 1'b1;
  endtask

  // Return a line with a store's masked bytes written over it
  function automatic logic [LINE_W-1:0] store_over(input logic [LINE_W-1:0] line,
                                                   input logic [LINE_W-1:0] data,
                                                   input logic [LINE_W/8-1:0] mask);
    for (int byte_index = 0; byte_index < LINE_W / 8; byte_index++) begin
      if (mask[byte_index]) line[byte_index*8+:8] = data[byte_index*8+:8];
    end
    return line;
  endfunction

  // Read a line and check the poison of its words
  task automatic read_poison(input int core, input int txn, input logic [LA_W-1:0] addr,
                             input logic [LINE_WORDS-1:0] poison);
    read_line(core, OP_RD_SHARED, txn, addr, GRANT_E);
    @(posedge clk);
    check(rsp_poison[core][txn] == poison, $sformatf(
          "line %h poison %b, expected %b", addr, rsp_poison[core][txn], poison));
    evict_line(core, txn + 1, addr);
  endtask

  task automatic test_payload_errors;
    logic [LA_W-1:0] hit_addr = line_in_set(5, 120);
    logic [LA_W-1:0] miss_addr = line_in_set(6, 121);
    logic [LA_W-1:0] drop_addr = line_in_set(7, 122);
    logic [LA_W-1:0] replay_addr = line_in_set(3, 125);
    int recovered;
    logic [LINE_W-1:0] store = {16{32'h0BAD_F00D}};
    logic [LINE_W-1:0] bad_word;
    logic [LINE_W/8-1:0] mask;
    int correctable = seen(ARR_PAYLOAD, ERR_CORRECTABLE);
    int poisoned = seen(ARR_PAYLOAD, ERR_UE_POISONED);
    $display("[%0d] test request payload errors", cycle);

    // Correct a data SBE of a store to an owned line
    read_line(0, OP_RD_SHARED, 1, hit_addr, GRANT_E);
    evict_line(0, 2, hit_addr);
    mask = '0;
    mask[2*8+:8] = '1;
    golden[hit_addr] = store_over(expected_line(hit_addr), store, mask);
    arm_payload_flip(2, 5, -1);
    send(1, OP_WRITE_PARTIAL, 3, hit_addr, store, mask);
    wait_ack(1, 3);
    repeat (20) @(posedge clk);
    check(seen(ARR_PAYLOAD, ERR_CORRECTABLE) == correctable + 1, "payload SBE logged once");
    check(pay_event_set == SET_W'(5) && pay_event_way == '0 && pay_event_word == 3'd2,
          "payload SBE log fields");
    read_poison(0, 4, hit_addr, '0);

    // Store a word whole and poisoned after a DBE in its mask and poison bits
    mask = '0;
    mask[0+:4] = '1;
    golden[hit_addr] = store_over(expected_line(hit_addr), store, mask);
    golden[hit_addr][3*WORD_W+:WORD_W] = store[3*WORD_W+:WORD_W];
    arm_payload_flip(3, WORD_W, WORD_W + 8);
    send(1, OP_WRITE_PARTIAL, 6, hit_addr, store, mask);
    wait_ack(1, 6);
    repeat (20) @(posedge clk);
    check(seen(ARR_PAYLOAD, ERR_UE_POISONED) == poisoned + 1, "payload DBE logged poisoned");
    check(pay_event_word == 3'd3, "payload DBE log word");
    read_poison(0, 7, hit_addr, 8'b0000_1000);

    // Check the stores that allocate a miss and merge into it
    mask = '0;
    mask[4*8+:4] = '1;
    golden[miss_addr] = store_over(expected_line(miss_addr), store, mask);
    arm_payload_flip(4, WORD_W + 9, -1);
    send(1, OP_WRITE_PARTIAL, 9, miss_addr, store, mask);
    while (pay_flip_armed || pay_flip_slot >= 0) @(posedge clk);
    mask = '0;
    mask[6*8+:8] = '1;
    golden[miss_addr] = store_over(golden[miss_addr], store, mask);
    bad_word = store;
    bad_word[5*WORD_W+3] = !bad_word[5*WORD_W+3];
    bad_word[5*WORD_W+40] = !bad_word[5*WORD_W+40];
    golden[miss_addr][5*WORD_W+:WORD_W] = bad_word[5*WORD_W+:WORD_W];
    arm_payload_flip(5, 3, 40);
    send(1, OP_WRITE_PARTIAL, 10, miss_addr, store, mask);
    wait_ack(1, 9);
    wait_ack(1, 10);
    repeat (20) @(posedge clk);
    check(seen(ARR_PAYLOAD, ERR_CORRECTABLE) == correctable + 2, "miss store SBE logged");
    check(seen(ARR_PAYLOAD, ERR_UE_POISONED) == poisoned + 2, "merged store DBE logged");
    read_poison(0, 11, miss_addr, 8'b0010_0000);

    // Log a word once when the store replays after a clean-line DBE in the data array
    read_line(0, OP_RD_SHARED, 16, replay_addr, GRANT_E);
    evict_line(0, 17, replay_addr);
    flip_data_words(3, 6);
    recovered = seen(ARR_DATA, ERR_UE_RECOVERED);
    mask = '0;
    mask[1*8+:8] = '1;
    golden[replay_addr] = store_over(expected_line(replay_addr), store, mask);
    arm_payload_flip(1, 30, -1);
    send(1, OP_WRITE_PARTIAL, 18, replay_addr, store, mask);
    wait_ack(1, 18);
    repeat (20) @(posedge clk);
    check(seen(ARR_DATA, ERR_UE_RECOVERED) > recovered, "store found the clean-line DBE");
    check(seen(ARR_PAYLOAD, ERR_CORRECTABLE) == correctable + 3,
          "replayed store logs its SBE once");
    read_poison(0, 19, replay_addr, '0);

    // Check nothing in a write-back whose data is dropped
    arm_payload_flip(1, 7, 9);
    send(1, OP_WRITE_BACK, 13, drop_addr, store, '1);
    wait_ack(1, 13);
    repeat (20) @(posedge clk);
    check(seen(ARR_PAYLOAD, ERR_UE_POISONED) == poisoned + 2, "dropped write-back checks nothing");
    read_poison(0, 14, drop_addr, '0);
  endtask

  // Return the state of one way's tag entry as the array holds it
  function automatic logic [STATE_W-1:0] way_state(input int set, input int way);
    return dut.u_tagpipe.u_tag_ram.mem[set][way*TAG_CODE_W+TAG_STATE_LSB+:STATE_W];
  endfunction

  // Internal fills: outcome and queue-drop monitor, and the fabric read opcode per line
  int fill_outcomes[NUM_CORES][FILL_DROPPED+1];
  int fill_qdrops[NUM_CORES];
  logic [FREQ_OP_W-1:0] rd_opcode_of[logic [LA_W-1:0]];

  always @(posedge clk) begin
    if (rst_n) begin
      if (bk_ifill_evt_valid && bk_ifill_evt_src == 1'b0)
        fill_outcomes[bk_ifill_evt_part][bk_ifill_evt_outcome]++;
      for (int part = 0; part < NUM_CORES; part++) begin
        if (bk_ifill_qdrop[part]) fill_qdrops[part]++;
      end
      if (bk_rd_valid && bk_rd_ready) rd_opcode_of[bk_rd_addr] = bk_rd_opcode;
    end
  end

  // Prefetch monitor: outcomes, queue drops, first hits, reports taken and dropped
  typedef struct {
    logic [LA_W-1:0] addr;
    logic [PART_W-1:0] part;
  } report_t;
  int pref_outcomes[NUM_CORES][FILL_DROPPED+1];
  int pref_qdrops[NUM_CORES];
  int pref_first_hits[NUM_CORES];
  int pref_rdrops[NUM_CORES];
  report_t rpt_log[$];
  bit evt_src_log[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (bk_ifill_evt_valid) evt_src_log.push_back(bk_ifill_evt_src);
      if (bk_ifill_evt_valid && bk_ifill_evt_src == 1'b1)
        pref_outcomes[bk_ifill_evt_part][bk_ifill_evt_outcome]++;
      for (int part = 0; part < NUM_CORES; part++) begin
        if (bk_pfill_qdrop[part]) pref_qdrops[part]++;
      end
      if (bk_pref_hit_valid) pref_first_hits[bk_pref_hit_part]++;
      if (bk_pref_rdrop_valid) pref_rdrops[bk_pref_rdrop_part]++;
      if (bk_pref_rpt_pop) begin
        report_t report;
        report.addr = bk_pref_rpt_addr;
        report.part = bk_pref_rpt_part;
        rpt_log.push_back(report);
      end
    end
  end

  // Push one prefetch fill for a cycle
  task automatic push_pfill(input int part, input logic [LA_W-1:0] addr);
    bk_pfill_valid <= 1'b1;
    bk_pfill_part  <= PART_W'(part);
    bk_pfill_addr  <= addr;
    @(posedge clk);
    bk_pfill_valid <= 1'b0;
  endtask

  function automatic int pref_total(input int part);
    return pref_outcomes[part][FILL_FILLED] + pref_outcomes[part][FILL_PRESENT] +
        pref_outcomes[part][FILL_DROPPED];
  endfunction

  // Wait for a number of prefetch T4 outcomes of a partition
  task automatic wait_pref(input int part, input int count);
    longint start = cycle;
    while (pref_total(part) < count) begin
      @(posedge clk);
      if (cycle - start > WATCHDOG) begin
        check(1'b0, $sformatf("prefetch of partition %0d timed out", part));
        return;
      end
    end
  endtask

  function automatic bit way_pf(input int set, input int way);
    return dut.u_tagpipe.u_tag_ram.mem[set][way*TAG_CODE_W+TAG_PF_BIT];
  endfunction

  // Push one fill for a cycle
  task automatic push_fill(input int part, input logic [LA_W-1:0] addr);
    bk_ifill_valid <= 1'b1;
    bk_ifill_part  <= PART_W'(part);
    bk_ifill_addr  <= addr;
    @(posedge clk);
    bk_ifill_valid <= 1'b0;
  endtask

  // Wait for a number of T4 outcomes of a partition
  task automatic wait_fill(input int part, input int count);
    longint start = cycle;
    while (fill_outcomes[part][FILL_FILLED] + fill_outcomes[part][FILL_PRESENT] +
           fill_outcomes[part][FILL_DROPPED] < count) begin
      @(posedge clk);
      if (cycle - start > WATCHDOG) begin
        check(1'b0, $sformatf("fill of partition %0d timed out", part));
        return;
      end
    end
  endtask

  function automatic int fill_total(input int part);
    return fill_outcomes[part][FILL_FILLED] + fill_outcomes[part][FILL_PRESENT] +
        fill_outcomes[part][FILL_DROPPED];
  endfunction

  function automatic logic [PART_W-1:0] way_part(input int set, input int way);
    return dut.u_tagpipe.u_tag_ram.mem[set][way*TAG_CODE_W+TAG_PART_LSB+:PART_W];
  endfunction

  function automatic logic [NUM_CORES-1:0] way_holders(input int set, input int way);
    return dut.u_dir.u_dir_ram.mem[set][way*DIR_CODE_W+DIR_PRES_LSB+:NUM_CORES];
  endfunction

  // Wait until no MSHR is busy and the last completion has written its tag
  task automatic wait_mshrs_idle;
    longint start = cycle;
    while (dut.u_tagpipe.sh_valid_q != '0 || dut.u_mshr.mshr_valid != '0) begin
      @(posedge clk);
      if (cycle - start > WATCHDOG) begin
        check(1'b0, "MSHRs still busy");
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // Fill a line into partition 1, find it present, then hit it from a core
  task automatic test_fill_basic;
    logic [LA_W-1:0] addr = line_in_set(1, 300);
    int reads_before = fabric_reads;
    int filled = fill_outcomes[1][FILL_FILLED];
    int present = fill_outcomes[1][FILL_PRESENT];
    int way;
    $display("[%0d] test fill of an absent line and a second fill of it", cycle);
    push_fill(1, addr);
    wait_fill(1, fill_total(1) + 1);
    check(fill_outcomes[1][FILL_FILLED] == filled + 1, "fill of an absent line takes an MSHR");
    wait_mshrs_idle;
    check(fabric_reads == reads_before + 1, "fill sends one fabric read");
    check(rd_opcode_of[addr] == FOP_READ_SHARED, "fill reads with READ_SHARED");
    way = way_of(addr);
    check(way >= 0, "filled line in the tag array");
    if (way >= 0) begin
      check(way_part(1, way) == 1, "filled line carries the named partition");
      check(way_state(1, way) == ST_E, "filled line takes the grant state");
      check(way_holders(1, way) == '0, "filled line has no L1 holder");
    end
    push_fill(0, addr);
    wait_fill(0, fill_total(0) + 1);
    check(fill_outcomes[0][FILL_PRESENT] == 1, "fill of a cached line is present");
    check(fabric_reads == reads_before + 1, "present fill sends nothing");
    check(way_of(addr) == way && way_part(1, way) == 1, "present fill leaves the line as it was");
    read_line(0, OP_RD_SHARED, 1, addr, GRANT_E);
    check(fabric_reads == reads_before + 1, "core read of the filled line hits");
    evict_line(0, 2, addr);
    check(fill_outcomes[1][FILL_PRESENT] == present, "no other outcome reported");
  endtask

  // Push onto a full entry, and age an entry out while its set check is held
  task automatic test_fill_queue_drops;
    logic [LA_W-1:0] first = line_in_set(2, 310);
    logic [LA_W-1:0] second = line_in_set(2, 311);
    logic [LA_W-1:0] third = line_in_set(3, 312);
    int drops = fill_qdrops[0];
    int total = fill_total(0);
    $display("[%0d] test fill queue drops: full entry and age", cycle);
    push_fill(0, first);
    push_fill(0, second);
    repeat (2) @(posedge clk);
    check(fill_qdrops[0] == drops + 1, "push onto a full entry dropped");
    wait_fill(0, total + 1);
    wait_mshrs_idle;
    check(way_of(first) >= 0 && way_of(second) < 0, "the first fill was kept");

    // Hold the set check so that the entry waits its whole age, and push again in its last cycle
    force dut.u_tagpipe.u_arb.fill_held_q = '1;
    total = fill_total(0);
    drops = fill_qdrops[0];
    push_fill(0, second);
    while (dut.u_tagpipe.u_fill.age_q[0] != FILL_AGE_W'(FILL_AGE_MAX - 1)) @(posedge clk);
    bk_ifill_valid <= 1'b1;
    bk_ifill_part  <= PART_W'(0);
    bk_ifill_addr  <= third;
    @(posedge clk);
    bk_ifill_valid <= 1'b0;
    repeat (2) @(posedge clk);
    check(fill_qdrops[0] == drops + 1, "aged entry dropped once");
    check(dut.u_tagpipe.u_fill.valid_q[0] && dut.u_tagpipe.u_fill.addr_q[0] == third,
          "push in the age-drop cycle takes the freed entry");
    check(fill_total(0) == total, "aged fill reaches no T4 pass");
    release dut.u_tagpipe.u_arb.fill_held_q;
    wait_fill(0, total + 1);
    wait_mshrs_idle;
    check(way_of(third) >= 0 && way_of(second) < 0, "only the later fill was brought in");
  endtask

  // A store merges into a fill whose READ_SHARED is not yet loaded, and the fill serves it
  task automatic test_fill_store_merge;
    logic [LA_W-1:0] other = line_in_set(4, 320);
    logic [LA_W-1:0] addr = line_in_set(5, 321);
    logic [LINE_W-1:0] store = {16{32'h5AFE_0001}};
    logic [LINE_W/8-1:0] mask = '0;
    logic [LINE_W-1:0] merged;
    int way;
    int reads_before;
    $display("[%0d] test a store merging into a fill before its read is sent", cycle);
    bk_rd_ready <= 1'b0;
    send(0, OP_RD_SHARED, 3, other, '0, '0);
    while (!bk_rd_valid) @(posedge clk);
    push_fill(1, addr);
    wait_fill(1, fill_total(1) + 1);
    mask[8+:8] = '1;
    merged = expected_line(addr);
    for (int byte_index = 0; byte_index < LINE_W / 8; byte_index++) begin
      if (mask[byte_index]) merged[byte_index*8+:8] = store[byte_index*8+:8];
    end
    golden[addr] = merged;
    reads_before = fabric_reads;
    send(0, OP_WRITE_PARTIAL, 4, addr, store, mask);
    repeat (12) @(posedge clk);
    check(!ack_seen[0][4], "merged store waits for the fill");
    bk_rd_ready <= 1'b1;
    wait_rsp(0, 3);
    wait_ack(0, 4);
    wait_mshrs_idle;
    check(fabric_reads == reads_before + 2, "the store shares the fill's read");
    check(rd_opcode_of[addr] == FOP_READ_UNIQUE, "merged store turns the read into READ_UNIQUE");
    way = way_of(addr);
    check(way >= 0 && way_state(5, way) == ST_M, "filled line is M after a merged store");
    if (way >= 0) check(way_part(5, way) == 1, "merged fill keeps the named partition");
    read_line(1, OP_RD_SHARED, 5, addr, GRANT_E);
    check(fabric_reads == reads_before + 2, "read after the merged fill hits");
    evict_line(1, 6, addr);
    evict_line(0, 7, other);
  endtask

  // A store and a read that meet a fill after its read is sent park and run after it
  task automatic test_fill_parked;
    logic [LA_W-1:0] addr = line_in_set(6, 330);
    logic [LINE_W-1:0] store = {16{32'h5AFE_0002}};
    logic [LINE_W/8-1:0] mask = '0;
    logic [LINE_W-1:0] merged;
    int reads_before = fabric_reads;
    $display("[%0d] test a store and a read parked on a fill whose read is out", cycle);
    fill_hold = 1'b1;
    push_fill(0, addr);
    while (!(rd_outstanding.exists(addr) && rd_outstanding[addr])) @(posedge clk);
    mask[0+:8] = '1;
    merged = expected_line(addr);
    for (int byte_index = 0; byte_index < LINE_W / 8; byte_index++) begin
      if (mask[byte_index]) merged[byte_index*8+:8] = store[byte_index*8+:8];
    end
    send(1, OP_WRITE_PARTIAL, 8, addr, store, mask);
    send(0, OP_RD_SHARED, 9, addr, '0, '0);
    repeat (20) @(posedge clk);
    check(!ack_seen[1][8] && !rsp_seen[0][9], "store and read wait for the fill");
    check(rd_opcode_of[addr] == FOP_READ_SHARED, "fill read stays READ_SHARED");
    fill_hold = 1'b0;
    wait_ack(1, 8);
    golden[addr] = merged;
    wait_rsp(0, 9);
    check(rsp_data[0][9] == merged, "parked read sees the fill and the parked store");
    wait_mshrs_idle;
    check(fabric_reads == reads_before + 1, "parked requests send no read of their own");
    evict_line(0, 10, addr);
  endtask

  // Drop fills at T4 for the share rule, the reserve and a partition with no ways
  task automatic test_fill_resources;
    logic [LA_W-1:0] held = line_in_set(0, 340);
    logic [LA_W-1:0] same_a = line_in_set(7, 341);
    logic [LA_W-1:0] same_b = line_in_set(7, 342);
    logic [LA_W-1:0] extra = line_in_set(1, 343);
    logic [LA_W-1:0] last = line_in_set(2, 344);
    int dropped0 = fill_outcomes[0][FILL_DROPPED];
    int dropped1 = fill_outcomes[1][FILL_DROPPED];
    int filled0 = fill_outcomes[0][FILL_FILLED];
    int filled1 = fill_outcomes[1][FILL_FILLED];
    $display("[%0d] test fills dropped for the share, the reserve and the mask", cycle);
    fill_hold = 1'b1;
    push_fill(0, held);
    wait_fill(0, fill_total(0) + 1);
    check(fill_outcomes[0][FILL_FILLED] == filled0 + 1, "first fill of partition 0 filled");

    // The second fill of partition 1 waits behind the same set while partition 0's passes
    push_fill(0, same_a);
    push_fill(1, same_b);
    wait_fill(0, fill_total(0) + 1);
    wait_fill(1, fill_total(1) + 1);
    check(fill_outcomes[0][FILL_DROPPED] == dropped0 + 1,
          "partition at its share drops while another partition's fill waits");
    check(fill_outcomes[1][FILL_FILLED] == filled1 + 1, "partition below its share fills");

    // Three fill MSHRs leave FILL_RESERVE free, so the next fill is dropped
    push_fill(0, extra);
    wait_fill(0, fill_total(0) + 1);
    check(fill_outcomes[0][FILL_FILLED] == filled0 + 2, "fill with room above the reserve");
    push_fill(1, last);
    wait_fill(1, fill_total(1) + 1);
    check(fill_outcomes[1][FILL_DROPPED] == dropped1 + 1, "fill at the reserve dropped");
    fill_hold = 1'b0;
    wait_mshrs_idle;

    // A partition with an empty mask has no victim way
    bk_eff_mask[NUM_WAYS+:NUM_WAYS] = '0;
    push_fill(1, last);
    wait_fill(1, fill_total(1) + 1);
    check(fill_outcomes[1][FILL_DROPPED] == dropped1 + 2, "fill with no victim way dropped");
    bk_eff_mask = '1;
    check(way_of(last) < 0, "dropped fills leave the line out");
  endtask

  // A fill meets the line in an MSHR, a WBB entry and a parked request
  task automatic test_fill_present_kinds;
    logic [LA_W-1:0] missing = line_in_set(3, 350);
    int present = fill_outcomes[0][FILL_PRESENT];
    $display("[%0d] test fills that meet their line in flight", cycle);
    fill_hold = 1'b1;
    send(1, OP_RD_SHARED, 11, missing, '0, '0);
    while (!(rd_outstanding.exists(missing) && rd_outstanding[missing])) @(posedge clk);
    push_fill(0, missing);
    wait_fill(0, fill_total(0) + 1);
    check(fill_outcomes[0][FILL_PRESENT] == present + 1, "fill meeting a miss is present");
    fill_hold = 1'b0;
    wait_rsp(1, 11);
    evict_line(1, 12, missing);
    wait_mshrs_idle;
  endtask

  // Fill the WBB with dirty victims whose COMP is held, then meet it with fills
  task automatic test_fill_wbb_cases;
    logic [LA_W-1:0] parked_line = line_in_set(0, 430);
    logic [LINE_W-1:0] store = {16{32'h5AFE_0003}};
    logic [LINE_W/8-1:0] mask = '0;
    int present = fill_outcomes[0][FILL_PRESENT];
    int dropped = fill_outcomes[0][FILL_DROPPED];
    int txn = 0;
    $display("[%0d] test fills against a full WBB", cycle);
    mask[16+:8] = '1;
    for (int set = 0; set < 2; set++) begin
      for (int tag = 0; tag < NUM_WAYS; tag++) begin
        logic [  LA_W-1:0] addr = line_in_set(set, 400 + tag);
        logic [LINE_W-1:0] merged = expected_line(addr);
        for (int byte_index = 0; byte_index < LINE_W / 8; byte_index++) begin
          if (mask[byte_index]) merged[byte_index*8+:8] = store[byte_index*8+:8];
        end
        golden[addr] = merged;
        send(1, OP_WRITE_PARTIAL, txn % NUM_TXN, addr, store, mask);
        wait_ack(1, txn % NUM_TXN);
        txn++;
      end
    end
    wait_mshrs_idle;
    repeat (4 * COMP_LATENCY) @(posedge clk);

    // Evict the dirty lines with reads whose victims wait for their COMP
    comp_hold = 1'b1;
    txn = 0;
    for (int set = 0; set < SETS_PER_BANK && dut.ev_free_any; set++) begin
      for (int tag = 0; tag < NUM_WAYS && dut.ev_free_any; tag++) begin
        read_line(0, OP_RD_SHARED, txn, line_in_set(set, 410 + tag), GRANT_E);
        txn++;
      end
    end
    repeat (4) @(posedge clk);
    check(!dut.ev_free_any, "every WBB entry holds a victim");

    // A fill of a victim in the WBB is present, a fill with a held victim is dropped
    push_fill(0, dut.u_evict.u_wbb.addr_q[0]);
    wait_fill(0, fill_total(0) + 1);
    check(fill_outcomes[0][FILL_PRESENT] == present + 1, "fill meeting a WBB entry is present");
    push_fill(0, line_in_set(0, 420));
    wait_fill(0, fill_total(0) + 1);
    check(fill_outcomes[0][FILL_DROPPED] == dropped + 1, "fill with no free WBB entry dropped");

    // A read that parks for a WBB entry makes a fill of its line present
    send(1, OP_RD_SHARED, 20, parked_line, '0, '0);
    repeat (20) @(posedge clk);
    push_fill(0, parked_line);
    wait_fill(0, fill_total(0) + 1);
    check(fill_outcomes[0][FILL_PRESENT] == present + 2,
          "fill meeting a parked request is present");
    comp_hold = 1'b0;
    wait_rsp(1, 20);
    evict_line(1, 21, parked_line);
    for (int index = 0; index < txn; index++) begin
      evict_line(0, 22, line_in_set(index / NUM_WAYS, 410 + index % NUM_WAYS));
    end
    wait_mshrs_idle;
  endtask

  // A fill of a line in a snoop's probe phase is present, and the snoop then ends as before
  task automatic test_fill_snoop_probe;
    logic [LA_W-1:0] addr = line_in_set(4, 440);
    int present = fill_outcomes[1][FILL_PRESENT];
    int reads_before;
    $display("[%0d] test a fill meeting a snoop probe phase of its line", cycle);
    read_line(0, OP_RD_SHARED, 23, addr, GRANT_E);
    reads_before = fabric_reads;
    snp_l1_seen[5] = 1'b0;
    snp_done_seen[5] = 1'b0;
    snp_rdata_seen[5] = 1'b0;
    snoop_pass(5, SNP_KIND_LOOKUP, SNP_INV, addr);
    check(snp_result_code[5] == SNP_RES_PROBING, "SNP_INV of a held line probes its holder");
    push_fill(1, addr);
    wait_fill(1, fill_total(1) + 1);
    check(fill_outcomes[1][FILL_PRESENT] == present + 1,
          "fill meeting a snoop probe phase is present");
    while (!snp_done_seen[5]) @(posedge clk);
    snoop_pass(5, SNP_KIND_COMPLETE, SNP_INV, addr);
    check(snp_result_code[5] == SNP_RES_DONE && snp_result_state[5] == FSRSP_STATE_I,
          "snoop completes after the fill");
    wait_mshrs_idle;
    check(fabric_reads == reads_before && way_of(addr) < 0, "the present fill brought nothing in");
  endtask

  // A partition at its share yields to another partition's fill selected right behind it
  task automatic test_fill_share_behind;
    int dropped0 = fill_outcomes[0][FILL_DROPPED];
    int filled0 = fill_outcomes[0][FILL_FILLED];
    int filled1 = fill_outcomes[1][FILL_FILLED];
    $display("[%0d] test a fill at its share behind which another partition's fill passes", cycle);
    fill_hold = 1'b1;
    push_fill(0, line_in_set(5, 450));
    wait_fill(0, fill_total(0) + 1);
    check(fill_outcomes[0][FILL_FILLED] == filled0 + 1, "partition 0 takes its share");
    push_fill(0, line_in_set(6, 451));
    push_fill(1, line_in_set(7, 452));
    wait_fill(0, fill_total(0) + 1);
    wait_fill(1, fill_total(1) + 1);
    check(fill_outcomes[0][FILL_DROPPED] == dropped0 + 1,
          "partition at its share drops while another partition's fill is in the pipe");
    check(fill_outcomes[1][FILL_FILLED] == filled1 + 1, "the fill behind it takes the MSHR");
    fill_hold = 1'b0;
    wait_mshrs_idle;
  endtask

  task automatic test_way_disable;
    int wait_cycles;
    int tag_ce;
    int disabled = -1;
    $display("[%0d] test a disabled way in lookup, victim choice and error counting", cycle);
    for (int way = NUM_WAYS - 1; way >= 0; way--) begin
      bit empty = 1'b1;
      for (int set = 0; set < SETS_PER_BANK; set++) if (way_state(set, way) != ST_I) empty = 1'b0;
      if (empty) disabled = way;
    end
    check(disabled >= 0, "a way holds no line before it is disabled");
    if (disabled < 0) return;
    bk_way_enable[disabled] <= 1'b0;
    for (int index = 0; index < NUM_WAYS + 2; index++) begin
      read_line(0, OP_RD_SHARED, index, line_in_set(1, 500 + index), GRANT_E);
      check(way_state(1, disabled) == ST_I, $sformatf(
            "disabled way stays empty after fill %0d", index));
    end
    tag_ce = seen(ARR_TAG, ERR_CORRECTABLE);
    flip_tag(1, disabled, 2, -1);
    scrub_pass(1, disabled, wait_cycles);
    check(seen(ARR_TAG, ERR_CORRECTABLE) == tag_ce, "no event from a disabled way");
    for (int index = 0; index < NUM_WAYS + 2; index++)
      evict_line(0, index, line_in_set(1, 500 + index));
    flip_tag(1, disabled, 2, -1);
    bk_way_enable <= '1;
  endtask

  task automatic test_pass_starvation;
    int wait_cycles;
    int worst = 0;
    logic [MNT_RES_W-1:0] code;
    $display("[%0d] test maintenance and scrub passes against a stream of requests", cycle);
    for (int round = 0; round < 8; round++) begin
      for (int txn = 0; txn < 4; txn++) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          send(core, OP_RD_SHARED, txn, line_in_set(4 + txn, 700 + round * 8 + core), '0, '0);
        end
      end
      repeat (2 + round) @(posedge clk);
      if (round % 2 == 0) scrub_pass(round % 4, round % NUM_WAYS, wait_cycles);
      else mnt_pass(1'b0, '0, round % 4, round % NUM_WAYS, code, wait_cycles);
      if (wait_cycles > worst) worst = wait_cycles;
      for (int txn = 0; txn < 4; txn++) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          wait_rsp(core, txn);
        end
      end
      for (int txn = 0; txn < 4; txn++) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          evict_line(core, 8 + txn, line_in_set(4 + txn, 700 + round * 8 + core));
        end
      end
    end
    $display("[%0d] longest wait of a pass at T0: %0d cycles", cycle, worst);
    check(worst <= T0_STARVE_BOUND, $sformatf(
          "pass selected within %0d cycles (took %0d)", T0_STARVE_BOUND, worst));
  endtask

  // Main sequence
  // A prefetch fill sets the prefetched bit, and the first demand hit clears it and reports
  task automatic test_pref_first_hit;
    logic [LA_W-1:0] addr = line_in_set(7, 340);
    logic [LA_W-1:0] other = line_in_set(7, 341);
    logic [LA_W-1:0] quiet = line_in_set(7, 342);
    int filled = pref_outcomes[1][FILL_FILLED];
    int stash_total = fill_total(1);
    int hits = pref_first_hits[1];
    int reports;
    int way;
    $display("[%0d] test a prefetch fill, its first hit and the reports", cycle);
    csr_pref_enable = 'b1;
    push_pfill(1, addr);
    #1;
    check(bk_pref_busy == 'b10, "prefetch entry busy after its push");
    wait_pref(1, pref_total(1) + 1);
    check(pref_outcomes[1][FILL_FILLED] == filled + 1, "prefetch of an absent line fills");
    check(fill_total(1) == stash_total, "prefetch outcome not reported as a stash");
    wait_mshrs_idle;
    check(bk_pref_busy == '0, "prefetch entry free after its pass");
    way = way_of(addr);
    check(way >= 0, "prefetched line in the tag array");
    if (way >= 0) begin
      check(way_pf(7, way), "prefetch completion sets the prefetched bit");
      check(way_part(7, way) == 1, "prefetched line carries the named partition");
    end

    reports = rpt_log.size();
    read_line(0, OP_RD_SHARED, 20, addr, GRANT_E);
    repeat (4) @(posedge clk);
    check(pref_first_hits[1] == hits + 1, "first hit counted for the line's partition");
    if (way >= 0) check(!way_pf(7, way), "first hit clears the prefetched bit");
    check(rpt_log.size() == reports + 1, "first hit of an enabled partition reported");
    if (rpt_log.size() == reports + 1)
      check(rpt_log[reports].addr == addr && rpt_log[reports].part == 0,
            "report holds the line and the requester's partition");
    evict_line(0, 21, addr);

    read_line(0, OP_RD_SHARED, 22, addr, GRANT_E);
    repeat (4) @(posedge clk);
    check(pref_first_hits[1] == hits + 1, "second hit counts no first hit");
    check(rpt_log.size() == reports + 1, "hit of a line without the bit makes no report");
    evict_line(0, 23, addr);

    read_line(0, OP_RD_SHARED, 24, other, GRANT_E);
    repeat (4) @(posedge clk);
    check(rpt_log.size() == reports + 2 && rpt_log[rpt_log.size()-1].addr == other,
          "miss of an enabled partition reported");
    evict_line(0, 25, other);

    csr_pref_enable = '0;
    repeat (2) @(posedge clk);
    read_line(0, OP_RD_SHARED, 26, quiet, GRANT_E);
    repeat (4) @(posedge clk);
    check(rpt_log.size() == reports + 2, "miss of a disabled partition makes no report");
    evict_line(0, 27, quiet);
    wait_mshrs_idle;
  endtask

  // A third report behind two unpopped ones is dropped and counted
  task automatic test_pref_report_full;
    logic [LA_W-1:0] lines[3];
    int drops = pref_rdrops[0];
    int reports = rpt_log.size();
    $display("[%0d] test the report queue full", cycle);
    for (int index = 0; index < 3; index++) lines[index] = line_in_set(index, 350 + index);
    csr_pref_enable = 'b1;
    rpt_auto_pop = 1'b0;
    repeat (2) @(posedge clk);
    for (int index = 0; index < 3; index++) send(0, OP_RD_SHARED, 10 + index, lines[index], '0, '0);
    for (int index = 0; index < 3; index++) wait_rsp(0, 10 + index);
    repeat (4) @(posedge clk);
    check(dut.u_tagpipe.u_pref.valid_q == 2'b11, "two reports wait in the queue");
    check(pref_rdrops[0] == drops + 1, "third report dropped at the full queue");
    rpt_auto_pop = 1'b1;
    repeat (4) @(posedge clk);
    check(rpt_log.size() == reports + 2, "both queued reports taken");
    if (rpt_log.size() == reports + 2)
      check(rpt_log[reports].addr == lines[0] && rpt_log[reports+1].addr == lines[1],
            "reports leave in order");
    csr_pref_enable = '0;
    for (int index = 0; index < 3; index++) evict_line(0, 13 + index, lines[index]);
    wait_mshrs_idle;
  endtask

  // A store that merges into a prefetch fill leaves the bit clear
  task automatic test_pref_store_merge;
    logic [LA_W-1:0] other = line_in_set(3, 360);
    logic [LA_W-1:0] addr = line_in_set(4, 361);
    logic [LINE_W-1:0] store = {16{32'h5AFE_0003}};
    logic [LINE_W/8-1:0] mask = '0;
    logic [LINE_W-1:0] merged;
    int way;
    $display("[%0d] test a store merging into a prefetch fill", cycle);
    bk_rd_ready <= 1'b0;
    send(0, OP_RD_SHARED, 16, other, '0, '0);
    while (!bk_rd_valid) @(posedge clk);
    push_pfill(1, addr);
    wait_pref(1, pref_total(1) + 1);
    mask[16+:8] = '1;
    merged = expected_line(addr);
    for (int byte_index = 0; byte_index < LINE_W / 8; byte_index++) begin
      if (mask[byte_index]) merged[byte_index*8+:8] = store[byte_index*8+:8];
    end
    golden[addr] = merged;
    send(0, OP_WRITE_PARTIAL, 17, addr, store, mask);
    repeat (12) @(posedge clk);
    bk_rd_ready <= 1'b1;
    wait_rsp(0, 16);
    wait_ack(0, 17);
    wait_mshrs_idle;
    way = way_of(addr);
    check(way >= 0 && way_state(4, way) == ST_M, "merged prefetch installs M");
    if (way >= 0) check(!way_pf(4, way), "merged prefetch leaves the bit clear");
    evict_line(0, 18, other);
  endtask

  // Queue drops of the prefetch row, stash first within a partition, and a tag DBE
  task automatic test_pref_queue_and_errors;
    logic [LA_W-1:0] first = line_in_set(5, 370);
    logic [LA_W-1:0] second = line_in_set(5, 371);
    logic [LA_W-1:0] stashed = line_in_set(6, 372);
    logic [LA_W-1:0] fetched = line_in_set(7, 373);
    int drops = pref_qdrops[1];
    int stash_drops = fill_qdrops[1];
    int hits;
    int way;
    $display("[%0d] test prefetch queue drops, row order and a tag DBE", cycle);
    force dut.u_tagpipe.u_arb.fill_held_q = '1;
    push_pfill(1, first);
    push_pfill(1, second);
    repeat (2) @(posedge clk);
    check(pref_qdrops[1] == drops + 1, "prefetch push onto a full entry dropped");
    check(fill_qdrops[1] == stash_drops, "prefetch drop not reported as a stash drop");
    release dut.u_tagpipe.u_arb.fill_held_q;
    wait_pref(1, pref_total(1) + 1);
    wait_mshrs_idle;

    force dut.u_tagpipe.u_arb.fill_held_q = '1;
    evt_src_log.delete();
    bk_ifill_valid <= 1'b1;
    bk_ifill_part  <= PART_W'(1);
    bk_ifill_addr  <= stashed;
    push_pfill(1, fetched);
    bk_ifill_valid <= 1'b0;
    repeat (2) @(posedge clk);
    release dut.u_tagpipe.u_arb.fill_held_q;
    wait_pref(1, pref_total(1) + 1);
    wait_mshrs_idle;
    check(evt_src_log.size() == 2 && evt_src_log[0] == 1'b0 && evt_src_log[1] == 1'b1,
          "stash entry goes ahead of the prefetch entry of its partition");

    way = way_of(fetched);
    check(way >= 0 && way_pf(7, way), "second prefetch sets the bit");
    if (way >= 0) flip_tag(7, way, 0, 2);
    hits = pref_first_hits[1];
    read_line(1, OP_RD_SHARED, 19, fetched, GRANT_E);
    repeat (4) @(posedge clk);
    check(pref_first_hits[1] == hits, "tag restored from the directory copy counts no first hit");
    way = way_of(fetched);
    check(way >= 0 && !way_pf(7, way), "restored tag has the bit clear");
    evict_line(1, 20, fetched);
    wait_mshrs_idle;
  endtask

  initial begin
    bk_err_ready <= 1'b1;
    bk_mnt_valid = 1'b0;
    bk_mnt_op = MNT_CLEAN;
    bk_mnt_by_addr = 1'b0;
    bk_mnt_addr = '0;
    bk_mnt_set = '0;
    bk_mnt_way = '0;
    bk_mnt_part_en = 1'b0;
    bk_mnt_part = '0;
    bk_way_enable <= '1;
    bk_scrub_valid = 1'b0;
    bk_scrub_set = '0;
    bk_scrub_way = '0;
    bk_req_valid = 1'b0;
    bk_req_core = '0;
    bk_req_opcode = '0;
    bk_req_txn = '0;
    bk_req_addr = '0;
    bk_req_part = '0;
    bk_req_data = '0;
    bk_req_mask = '0;
    bk_req_poison = '0;
    bk_pack_valid = '0;
    bk_pack_issuer = '0;
    bk_pack_state = '0;
    bk_pack_data = '0;
    bk_pack_poison = '0;
    bk_slot_return = '0;
    bk_rd_ready = 1'b1;
    bk_wb_ready = 1'b1;
    bk_fill_valid = 1'b0;
    bk_fill_mshr = '0;
    bk_fill_resp = 1'b0;
    bk_fill_beat = 1'b0;
    bk_fill_data = '0;
    bk_fill_poison = '0;
    bk_comp_valid = 1'b0;
    bk_comp_entry = '0;
    bk_data_sent_valid = 1'b0;
    bk_data_sent_entry = '0;
    bk_compack_ready = 1'b1;
    bk_snp_valid = 1'b0;
    bk_snp_entry = '0;
    bk_snp_kind = 1'b0;
    bk_snp_type = 1'b0;
    bk_snp_addr = '0;
    bk_snp_l1_dirty = 1'b0;
    bk_snp_data = '0;
    bk_snp_poison = '0;
    bk_eff_mask = '1;
    bk_ifill_valid = 1'b0;
    bk_ifill_part = '0;
    bk_ifill_addr = '0;
    bk_pfill_valid = 1'b0;
    bk_pfill_part = '0;
    bk_pfill_addr = '0;
    csr_pref_enable = '0;
    fill_second = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) credits[core] = RB_SLOTS;

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    $display("[%0d] reset released, waiting for the init sweep", cycle);
    while (!bk_init_done) @(posedge clk);
    $display("[%0d] init sweep done", cycle);

    test_read_miss_hit;
    test_shared_hit_probe;
    test_dirty_eviction;
    test_shared_modified;
    test_held_victim;
    test_upgrade_shared_line;
    test_upgrade_owned_line;
    test_partial_store;
    test_partial_miss_merge;
    test_mshr_pressure;
    test_parked_slots;
    test_snoops;
    test_tag_errors;
    test_upgrade_snoop_race;
    test_upgrade_dir_dbe_snoop;
    test_clean_data_dbe;
    test_clean_data_dbe_held;
    test_clean_data_dbe_downgrade;
    test_stale_writeback_dir_dbe;
    test_stray_ack;
    test_comp_before_data;
    test_random(1000, 1'b0);
    prb_stall = 1'b1;
    test_random(1000, 1'b1);
    prb_stall = 1'b0;
    test_reset_in_traffic;
    test_maint_passes;
    test_recovery_wbb_cleans;
    test_recovery_wbb_snoop;
    test_scrub_errors;
    test_scrub_hit_same_dbe;
    test_error_backpressure;
    test_way_disable;
    test_pass_starvation;
    test_payload_errors;
    test_fill_basic;
    test_fill_queue_drops;
    test_fill_store_merge;
    test_fill_parked;
    test_fill_resources;
    test_fill_share_behind;
    test_fill_present_kinds;
    test_fill_wbb_cases;
    test_fill_snoop_probe;
    test_pref_first_hit;
    test_pref_report_full;
    test_pref_store_merge;
    test_pref_queue_and_errors;

    repeat (20) @(posedge clk);
    if (failed != 0) $error("bank testbench saw %0d failed checks", failed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung run
  initial begin
    #(10 * 200000);
    $display("[%0d] FAIL global watchdog", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
