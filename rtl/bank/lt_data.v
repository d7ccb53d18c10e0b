// Bank data unit

module lt_data (
    clk,
    rst_n,
    tp_dop_valid_t4,
    tp_dop_kind_t4,
    tp_dop_set_t4,
    tp_dop_way_t4,
    tp_dop_slot_t4,
    tp_dop_core_t4,
    tp_dop_txn_t4,
    tp_dop_grant_t4,
    tp_dop_respond_t4,
    tp_dop_upgrade_t4,
    tp_dop_ack_t4,
    tp_dop_dirty_t4,
    tp_dop_addr_t4,
    tp_dop_idx_t4,
    tp_dop_data_t4,
    tp_dop_mask_t4,
    tp_dop_poison_t4,
    tp_dop_acks_t4,
    tp_dop_scrub_t4,
    dat_scrub_recover_valid,
    dat_scrub_recover_set,
    dat_scrub_recover_way,
    dat_free,
    dat_busy_valid,
    dat_busy_set,
    dat_done_valid,
    dat_done_slot,
    dat_recover_valid,
    dat_recover_slot,
    bk_rsp_valid,
    bk_rsp_core,
    bk_rsp_txn,
    bk_rsp_upgrade,
    bk_rsp_grant,
    bk_rsp_addr,
    bk_rsp_data,
    bk_rsp_poison,
    bk_ack_valid,
    bk_ack_core,
    bk_ack_txn,
    dat_victim_valid,
    dat_victim_idx,
    dat_victim_data,
    dat_victim_poison,
    dat_mshr_valid,
    dat_mshr_idx,
    dat_mshr_data,
    dat_mshr_poison,
    dat_mshr_dbe,
    ev_snp_data_valid,
    ev_snp_data_entry,
    ev_snp_data,
    ev_snp_data_poison,
    dat_ev_snp_ready,
    bk_snp_rdata_valid,
    bk_snp_rdata_entry,
    bk_snp_rdata,
    bk_snp_rdata_poison,
    dat_err_valid,
    dat_err_set,
    dat_err_way,
    dat_err_sbe,
    dat_err_dbe,
    dat_err_syndrome,
    dat_err_recovered,
    dat_reads_pending
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;
  /* verilator lint_off UNUSEDPARAM */
  // Every bank unit takes its bank number, and the data unit has no use for it.
  parameter BANK_ID = 0;
  /* verilator lint_on UNUSEDPARAM */

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the data unit uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = FTXN_INDEX_W;
  localparam ACK_ENTRY_W = 1 + CORE_W + TXN_W;
  localparam ACK_LIST_W = MERGE_MAX * ACK_ENTRY_W;
  localparam ACK_SOURCES = MERGE_MAX + 1;
  localparam DAT_FREE_W = lt_index_bits(DQ_DEPTH + 1);
  localparam DAT_BUSY_N = DQ_DEPTH + 3;
  localparam QUEUE_PTR_W = lt_index_bits(DQ_DEPTH);
  localparam RAM_DEPTH = SETS_PER_BANK * PLRU_WAYS;
  localparam ACK_FIFO_DEPTH = 2;
  localparam READS_W = lt_index_bits(DQ_DEPTH + 3);
  localparam FIFO_DEPTH = DQ_DEPTH - 1;
  localparam QUEUE_RAM_DEPTH = 1 << QUEUE_PTR_W;
  localparam SEEN_DEPTH = 4;
  localparam SEEN_PTR_W = lt_index_bits(SEEN_DEPTH);
  localparam RAM_WE_COPIES = 16;

  // Operation record fields
  localparam OPF_KIND = 0;
  localparam OPF_SET = OPF_KIND + DOP_W;
  localparam OPF_WAY = OPF_SET + SET_W;
  localparam OPF_SLOT = OPF_WAY + WAY_W;
  localparam OPF_CORE = OPF_SLOT + SLOT_W;
  localparam OPF_TXN = OPF_CORE + CORE_W;
  localparam OPF_GRANT = OPF_TXN + TXN_W;
  localparam OPF_RESPOND = OPF_GRANT + 1;
  localparam OPF_UPGRADE = OPF_RESPOND + 1;
  localparam OPF_ACK = OPF_UPGRADE + 1;
  localparam OPF_DIRTY = OPF_ACK + 1;
  localparam OPF_IDX = OPF_DIRTY + 1;
  localparam OPF_ADDR = OPF_IDX + IDX_W;
  localparam OPF_ACKS = OPF_ADDR + LA_W;
  localparam OPF_SCRUB = OPF_ACKS + ACK_LIST_W;
  localparam CTRL_W = OPF_SCRUB + 1;
  localparam OPF_POISON = CTRL_W;
  localparam OPF_MASK = OPF_POISON + LINE_WORDS;
  localparam OPF_DATA = OPF_MASK + LINE_BYTES;
  localparam OP_W = OPF_DATA + LINE_W;

  input wire clk;
  input wire rst_n;
  input wire tp_dop_valid_t4;
  input wire [DOP_W-1:0] tp_dop_kind_t4;
  input wire [SET_W-1:0] tp_dop_set_t4;
  input wire [WAY_W-1:0] tp_dop_way_t4;
  input wire [SLOT_W-1:0] tp_dop_slot_t4;
  input wire [CORE_W-1:0] tp_dop_core_t4;
  input wire [TXN_W-1:0] tp_dop_txn_t4;
  input wire tp_dop_grant_t4;
  input wire tp_dop_respond_t4;
  input wire tp_dop_upgrade_t4;
  input wire tp_dop_ack_t4;
  input wire tp_dop_dirty_t4;
  input wire [LA_W-1:0] tp_dop_addr_t4;
  input wire [IDX_W-1:0] tp_dop_idx_t4;
  input wire [LINE_W-1:0] tp_dop_data_t4;
  input wire [LINE_BYTES-1:0] tp_dop_mask_t4;
  input wire [LINE_WORDS-1:0] tp_dop_poison_t4;
  input wire [ACK_LIST_W-1:0] tp_dop_acks_t4;
  input wire tp_dop_scrub_t4;
  output wire dat_scrub_recover_valid;
  output wire [SET_W-1:0] dat_scrub_recover_set;
  output wire [WAY_W-1:0] dat_scrub_recover_way;
  output wire [DAT_FREE_W-1:0] dat_free;
  output wire [DAT_BUSY_N-1:0] dat_busy_valid;
  output wire [DAT_BUSY_N*SET_W-1:0] dat_busy_set;
  output wire dat_done_valid;
  output wire [SLOT_W-1:0] dat_done_slot;
  output wire dat_recover_valid;
  output wire [SLOT_W-1:0] dat_recover_slot;
  output wire bk_rsp_valid;
  output wire [CORE_W-1:0] bk_rsp_core;
  output wire [TXN_W-1:0] bk_rsp_txn;
  output wire bk_rsp_upgrade;
  output wire bk_rsp_grant;
  output wire [LA_W-1:0] bk_rsp_addr;
  output wire [LINE_W-1:0] bk_rsp_data;
  output wire [LINE_WORDS-1:0] bk_rsp_poison;
  output wire bk_ack_valid;
  output wire [CORE_W-1:0] bk_ack_core;
  output wire [TXN_W-1:0] bk_ack_txn;
  output wire dat_victim_valid;
  output wire [WBB_IDX_W-1:0] dat_victim_idx;
  output wire [LINE_W-1:0] dat_victim_data;
  output wire [LINE_WORDS-1:0] dat_victim_poison;
  output wire dat_mshr_valid;
  output wire [MSHR_W-1:0] dat_mshr_idx;
  output wire [LINE_W-1:0] dat_mshr_data;
  output wire [LINE_WORDS-1:0] dat_mshr_poison;
  output wire dat_mshr_dbe;
  input wire ev_snp_data_valid;
  input wire [SNP_ENTRY_W-1:0] ev_snp_data_entry;
  input wire [LINE_W-1:0] ev_snp_data;
  input wire [LINE_WORDS-1:0] ev_snp_data_poison;
  output wire dat_ev_snp_ready;
  output wire bk_snp_rdata_valid;
  output wire [SNP_ENTRY_W-1:0] bk_snp_rdata_entry;
  output wire [LINE_W-1:0] bk_snp_rdata;
  output wire [LINE_WORDS-1:0] bk_snp_rdata_poison;
  output wire dat_err_valid;
  output wire [SET_W-1:0] dat_err_set;
  output wire [WAY_W-1:0] dat_err_way;
  output wire [LINE_WORDS-1:0] dat_err_sbe;
  output wire [LINE_WORDS-1:0] dat_err_dbe;
  output wire [LINE_WORDS*DATA_WORD_ECC_W-1:0] dat_err_syndrome;
  output wire dat_err_recovered;
  output wire [READS_W-1:0] dat_reads_pending;

  // Return whether an operation reads the array
  function automatic is_read;
    input [DOP_W-1:0] kind;
    begin
      is_read = (kind == DOP_RD_HIT) || (kind == DOP_RMW) || (kind == DOP_RD_VICTIM) ||
          (kind == DOP_RD_MSHR) || (kind == DOP_RD_SNOOP);
    end
  endfunction

  // Return whether an operation needs the array port
  function automatic uses_port;
    input [DOP_W-1:0] kind;
    begin
      uses_port = (kind != DOP_ACK) && (kind != DOP_UPG_GRANT);
    end
  endfunction

  // Return whether an operation keeps its set from T0 until it retires
  function automatic holds_set;
    input [CTRL_W-1:0] ctrl;
    begin
      holds_set = is_read(ctrl[OPF_KIND+:DOP_W]) || ctrl[OPF_RESPOND] || ctrl[OPF_UPGRADE];
    end
  endfunction

  // Return whether an operation holds a request-buffer slot
  function automatic holds_slot;
    input [DOP_W-1:0] kind;
    input ack;
    begin
      holds_slot = (kind == DOP_RD_HIT) || (kind == DOP_RMW) || (kind == DOP_ACK) ||
          (kind == DOP_UPG_GRANT) || ((kind == DOP_WR_LINE) && ack);
    end
  endfunction

  wire [OP_W-1:0] op_t4 = {
    tp_dop_data_t4,
    tp_dop_mask_t4,
    tp_dop_poison_t4,
    tp_dop_scrub_t4,
    tp_dop_acks_t4,
    tp_dop_addr_t4,
    tp_dop_idx_t4,
    tp_dop_dirty_t4,
    tp_dop_ack_t4,
    tp_dop_upgrade_t4,
    tp_dop_respond_t4,
    tp_dop_grant_t4,
    tp_dop_txn_t4,
    tp_dop_core_t4,
    tp_dop_slot_t4,
    tp_dop_way_t4,
    tp_dop_set_t4,
    tp_dop_kind_t4
  };

  // Operation queue, a head register and the places behind it
  reg [FIFO_DEPTH-1:0] queue_valid;
  reg [DOP_W-1:0] queue_kind[0:FIFO_DEPTH-1];
  reg [FIFO_DEPTH-1:0] queue_respond;
  reg [FIFO_DEPTH-1:0] queue_upgrade;
  reg [SET_W-1:0] queue_set[0:FIFO_DEPTH-1];
  reg [QUEUE_PTR_W-1:0] queue_wr_ptr;
  reg [QUEUE_PTR_W-1:0] queue_rd_ptr;
  reg [DAT_FREE_W-1:0] fifo_count;
  reg head_valid;
  reg [OP_W-1:0] head_op;
  reg [DAT_FREE_W-1:0] queue_count;

  // Pipeline stages
  reg d1_valid;
  reg [OP_W-1:0] op_d1;
  reg d1_fresh;
  reg [DATA_ENTRY_W-1:0] code_d1;
  reg d2_valid;
  reg [OP_W-1:0] op_d2;
  reg [DATA_ENTRY_W-1:0] code_d2;
  reg d3_valid;
  reg [CTRL_W-1:0] ctrl_d3;
  reg [LINE_W-1:0] data_d3;
  reg [LINE_WORDS-1:0] poison_d3;
  reg write_d3;
  reg rsp_d3;
  reg done_d3;
  reg recover_d3;
  reg scrub_recover_d3;
  reg mshr_bad_d3;
  reg [ACK_SOURCES-1:0] ack_pending_d3;
  reg err_valid_d3;
  reg [LINE_WORDS-1:0] err_sbe_d3;
  reg [LINE_WORDS-1:0] err_dbe_d3;
  reg err_recovered_d3;
  reg [LINE_WORDS-1:0] bad_words_d3;
  reg [LINE_WORDS*DATA_WORD_ECC_W-1:0] syndrome_d3;
  reg [READS_W-1:0] reads_pending;

  wire fifo_empty = (fifo_count == {DAT_FREE_W{1'b0}});
  wire [DOP_W-1:0] head_kind = head_op[OPF_KIND+:DOP_W];
  wire [DOP_W-1:0] kind_t4 = tp_dop_kind_t4;

  wire d3_retire;
  wire hold = d3_valid && !d3_retire;
  wire port_taken = d3_valid && write_d3;

  // Issue from the head register only
  // Every operation from T4 passes through the head register, so that the array address,
  // enable and write data come from flops and never from the T4 decision or the queue pointers.
  wire issue_ready = !hold && (!uses_port(head_kind) || !port_taken);
  wire issue = head_valid && issue_ready;
  wire push = tp_dop_valid_t4;
  wire pop = issue;
  wire head_load = !head_valid || issue;
  wire fifo_pop = head_load && !fifo_empty;
  wire fifo_push = push && !(head_load && fifo_empty);

  // Keep the places behind the head in a RAM, and in flops the fields the busy list reads
  // The RAM read of an edge misses the write of that edge, so the operation written last is
  // also kept in flops and loads the head when it is read in the next cycle. For the same
  // reason a read while the queue is empty is never used, so the read enable leaves out the
  // push, which comes late from the T4 decision.
  wire [QUEUE_PTR_W-1:0] queue_rd_ptr_next = !fifo_pop ? queue_rd_ptr :
      (queue_rd_ptr == FIFO_DEPTH[QUEUE_PTR_W-1:0] - 1'b1) ? {QUEUE_PTR_W{1'b0}} :
      queue_rd_ptr + 1'b1;
  wire [OP_W-1:0] queue_ram_op;
  reg [OP_W-1:0] queue_last_op;
  reg queue_last_read;

  lt_ram_1r1w #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .DEPTH(QUEUE_RAM_DEPTH),
      .WIDTH(OP_W)
  ) u_queue_ram (
      .clk(clk),
      .rd_en(!fifo_empty),
      .rd_addr(queue_rd_ptr_next),
      .rd_data(queue_ram_op),
      .wr_en(fifo_push),
      .wr_addr(queue_wr_ptr),
      .wr_data(op_t4)
  );

  integer queue_entry;
  always @(posedge clk) begin
    for (queue_entry = 0; queue_entry < FIFO_DEPTH; queue_entry = queue_entry + 1) begin
      if (fifo_push && (queue_wr_ptr == queue_entry[QUEUE_PTR_W-1:0])) begin
        queue_kind[queue_entry] <= kind_t4;
        queue_respond[queue_entry] <= tp_dop_respond_t4;
        queue_upgrade[queue_entry] <= tp_dop_upgrade_t4;
        queue_set[queue_entry] <= tp_dop_set_t4;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) queue_last_read <= 1'b0;
    else queue_last_read <= fifo_push && (queue_wr_ptr == queue_rd_ptr_next);
  end

  always @(posedge clk) begin
    if (fifo_push) queue_last_op <= op_t4;
  end

  // Queue every operation, straight into the head register when it is free
  always @(posedge clk) begin
    if (fifo_pop) head_op <= queue_last_read ? queue_last_op : queue_ram_op;
    else if (head_load && push) head_op <= op_t4;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid   <= 1'b0;
      queue_valid  <= {FIFO_DEPTH{1'b0}};
      queue_wr_ptr <= {QUEUE_PTR_W{1'b0}};
      queue_rd_ptr <= {QUEUE_PTR_W{1'b0}};
      fifo_count   <= {DAT_FREE_W{1'b0}};
      queue_count  <= {DAT_FREE_W{1'b0}};
    end else begin
      if (head_load) head_valid <= !fifo_empty || push;
      if (fifo_push) begin
        queue_valid[queue_wr_ptr] <= 1'b1;
        if (queue_wr_ptr == FIFO_DEPTH[QUEUE_PTR_W-1:0] - 1'b1) queue_wr_ptr <= {QUEUE_PTR_W{1'b0}};
        else queue_wr_ptr <= queue_wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        queue_valid[queue_rd_ptr] <= 1'b0;
        if (queue_rd_ptr == FIFO_DEPTH[QUEUE_PTR_W-1:0] - 1'b1) queue_rd_ptr <= {QUEUE_PTR_W{1'b0}};
        else queue_rd_ptr <= queue_rd_ptr + 1'b1;
      end
      if (fifo_push && !fifo_pop) fifo_count <= fifo_count + 1'b1;
      else if (fifo_pop && !fifo_push) fifo_count <= fifo_count - 1'b1;
      if (push && !pop) queue_count <= queue_count + 1'b1;
      else if (pop && !push) queue_count <= queue_count - 1'b1;
    end
  end

  assign dat_free = DQ_DEPTH[DAT_FREE_W-1:0] - queue_count;

  // Drive the array port, the stage D3 write first
  // Both writers are encoded from their own flops and the code words are chosen afterwards, so
  // that the D3 port select drives one mux level and not the encoder trees.
  wire [DATA_ENTRY_W-1:0] d3_code;
  wire [DATA_ENTRY_W-1:0] head_code;
  wire [DATA_ENTRY_W-1:0] wr_code = port_taken ? d3_code : head_code;
  wire ram_en = port_taken || (issue && uses_port(head_kind));
  wire [DATA_ADDR_W-1:0] ram_addr = port_taken ?
      {ctrl_d3[OPF_SET+:SET_W], ctrl_d3[OPF_WAY+:WAY_W]} :
      {head_op[OPF_SET+:SET_W], head_op[OPF_WAY+:WAY_W]};
  wire [DATA_ENTRY_W-1:0] ram_rdata;

  // Keep every copy, because synthesis would otherwise merge equal registers into one.
  (* keep *) reg [RAM_WE_COPIES-1:0] ram_we_q;

  lt_data_enc #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_enc_d3 (
      .line_data  (data_d3),
      .line_poison(poison_d3),
      .line_code  (d3_code)
  );

  lt_data_enc #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_enc_head (
      .line_data  (head_op[OPF_DATA+:LINE_W]),
      .line_poison(head_op[OPF_POISON+:LINE_WORDS]),
      .line_code  (head_code)
  );

  lt_ram_1p #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .DEPTH(RAM_DEPTH),
      .WIDTH(DATA_ENTRY_W),
      .WE_COPIES(RAM_WE_COPIES)
  ) u_data_ram (
      .clk(clk),
      .en(ram_en),
      .we(ram_we_q),
      .addr(ram_addr),
      .wdata(wr_code),
      .rdata(ram_rdata)
  );

  // Advance stages D1 and D2 together unless D3 holds
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid <= 1'b0;
      d1_fresh <= 1'b0;
      d2_valid <= 1'b0;
    end else begin
      d1_fresh <= issue && is_read(head_kind);
      if (!hold) begin
        d1_valid <= issue;
        d2_valid <= d1_valid;
      end
    end
  end

  // Keep the read line in its first D1 cycle
  // A held D3 still writes the array, and the array output is not trusted after a write.
  always @(posedge clk) begin
    if (d1_fresh) code_d1 <= ram_rdata;
    if (!hold) begin
      if (issue) op_d1 <= head_op;
      if (d1_valid) op_d2 <= op_d1;
      if (d1_valid && is_read(op_d1[OPF_KIND+:DOP_W])) code_d2 <= d1_fresh ? ram_rdata : code_d1;
    end
  end

  // Check and correct the line in D2
  wire [DOP_W-1:0] kind_d2 = op_d2[OPF_KIND+:DOP_W];
  wire read_d2 = is_read(kind_d2);
  wire dirty_d2 = op_d2[OPF_DIRTY];
  wire [LINE_W-1:0] fixed_data_d2;
  wire [LINE_WORDS-1:0] fixed_poison_d2;
  wire [LINE_WORDS-1:0] sbe_d2;
  wire [LINE_WORDS-1:0] dbe_d2;
  wire [LINE_WORDS*DATA_WORD_ECC_W-1:0] syndrome_d2;

  lt_data_fix #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_fix (
      .line_code(code_d2),
      .merge(kind_d2 == DOP_RMW),
      .store_data(op_d2[OPF_DATA+:LINE_W]),
      .store_mask(op_d2[OPF_MASK+:LINE_BYTES]),
      .store_poison(op_d2[OPF_POISON+:LINE_WORDS]),
      .line_data(fixed_data_d2),
      .line_poison(fixed_poison_d2),
      .word_sbe(sbe_d2),
      .word_dbe(dbe_d2),
      .word_syndrome(syndrome_d2)
  );

  // Decide what the operation owes after the check
  // A clean line with a double-bit error is dropped, never rewritten, because the home
  // node still holds good data for it. An MSHR that read it refetches the line itself.
  wire [LINE_WORDS-1:0] err_sbe_d2 = read_d2 ? sbe_d2 : {LINE_WORDS{1'b0}};
  wire [LINE_WORDS-1:0] err_dbe_d2 = read_d2 ? dbe_d2 : {LINE_WORDS{1'b0}};
  wire any_err_d2 = (err_sbe_d2 != {LINE_WORDS{1'b0}}) || (err_dbe_d2 != {LINE_WORDS{1'b0}});
  wire discard_d2 = (err_dbe_d2 != {LINE_WORDS{1'b0}}) && !dirty_d2 &&
      ((kind_d2 == DOP_RD_HIT) || (kind_d2 == DOP_RMW) || (kind_d2 == DOP_RD_VICTIM) ||
       (kind_d2 == DOP_RD_MSHR));
  wire scrub_d2 = op_d2[OPF_SCRUB];
  wire recover_d2 = discard_d2 && ((kind_d2 == DOP_RD_HIT) || (kind_d2 == DOP_RMW)) && !scrub_d2;
  wire write_d2 = ((kind_d2 == DOP_RMW) || (read_d2 && any_err_d2)) && !discard_d2;
  wire rsp_d2 = (op_d2[OPF_RESPOND] || op_d2[OPF_UPGRADE]) && !recover_d2;
  wire slot_d2 = holds_slot(kind_d2, op_d2[OPF_ACK]) && !scrub_d2;

  // Register the array write enable, one copy per group of macros
  // One enable net to every macro of the array was the longest path of the bank, so the
  // enable is set a cycle ahead from what D3 and the head register will hold.
  wire port_taken_next = hold ? port_taken : (d2_valid && write_d2);
  wire head_wr_line = (head_kind == DOP_WR_LINE);
  reg queue_wr_line;
  reg head_wr_line_next;
  integer queue_index;

  always @(*) begin
    queue_wr_line = 1'b0;
    for (queue_index = 0; queue_index < FIFO_DEPTH; queue_index = queue_index + 1) begin
      if (queue_rd_ptr == queue_index[QUEUE_PTR_W-1:0])
        queue_wr_line = (queue_kind[queue_index] == DOP_WR_LINE);
    end
  end

  always @(*) begin
    head_wr_line_next = head_wr_line;
    if (fifo_pop) head_wr_line_next = queue_wr_line;
    else if (head_load && push) head_wr_line_next = (kind_t4 == DOP_WR_LINE);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ram_we_q <= {RAM_WE_COPIES{1'b0}};
    else ram_we_q <= {RAM_WE_COPIES{port_taken_next || head_wr_line_next}};
  end

  // Remember the words of lines left unreadable
  // A clean line with a double-bit error keeps its bad code words until the line is written
  // again, so every later read would find them. Its words are logged by the first read only.
  reg [SEEN_DEPTH-1:0] seen_valid;
  reg [SET_W-1:0] seen_set[0:SEEN_DEPTH-1];
  reg [WAY_W-1:0] seen_way[0:SEEN_DEPTH-1];
  reg [LINE_WORDS-1:0] seen_words[0:SEEN_DEPTH-1];
  reg [SEEN_PTR_W-1:0] seen_ptr;

  wire [SET_W-1:0] set_d3 = ctrl_d3[OPF_SET+:SET_W];
  wire [WAY_W-1:0] way_d3 = ctrl_d3[OPF_WAY+:WAY_W];
  wire rewrite_d3 = write_d3 || (ctrl_d3[OPF_KIND+:DOP_W] == DOP_WR_LINE);
  wire keep_d3 = err_recovered_d3;
  wire [SEEN_DEPTH-1:0] seen_hit_d3;
  wire [SEEN_DEPTH-1:0] seen_hit_d2;
  reg [LINE_WORDS-1:0] seen_words_d2;
  integer seen_index;
  integer seen_entry;

  genvar seen_place;
  generate
    for (seen_place = 0; seen_place < SEEN_DEPTH; seen_place = seen_place + 1) begin : g_seen
      assign seen_hit_d3[seen_place] = seen_valid[seen_place] && (seen_set[seen_place] == set_d3) &&
          (seen_way[seen_place] == way_d3);
      assign seen_hit_d2[seen_place] = seen_valid[seen_place] &&
          (seen_set[seen_place] == op_d2[OPF_SET+:SET_W]) && (seen_way[seen_place] == op_d2[OPF_WAY+:WAY_W]);
    end
  endgenerate

  // Look up the D2 line, with the update D3 makes as it retires
  wire same_line_d3 = d3_valid && (set_d3 == op_d2[OPF_SET+:SET_W]) && (way_d3 == op_d2[OPF_WAY+:WAY_W]);

  always @(*) begin
    seen_words_d2 = {LINE_WORDS{1'b0}};
    for (seen_index = 0; seen_index < SEEN_DEPTH; seen_index = seen_index + 1) begin
      if (seen_hit_d2[seen_index]) seen_words_d2 = seen_words_d2 | seen_words[seen_index];
    end
    if (same_line_d3 && rewrite_d3) seen_words_d2 = {LINE_WORDS{1'b0}};
    else if (same_line_d3 && keep_d3) seen_words_d2 = seen_words_d2 | bad_words_d3;
  end

  wire [LINE_WORDS-1:0] log_sbe_d2 = err_sbe_d2 & ~seen_words_d2;
  wire [LINE_WORDS-1:0] log_dbe_d2 = err_dbe_d2 & ~seen_words_d2;
  wire log_any_d2 = ((log_sbe_d2 | log_dbe_d2) != {LINE_WORDS{1'b0}});

  // Add the words of a kept line as D3 retires, and forget the line once it is written
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_valid <= {SEEN_DEPTH{1'b0}};
      seen_ptr   <= {SEEN_PTR_W{1'b0}};
    end else if (d3_retire) begin
      if (rewrite_d3) begin
        seen_valid <= seen_valid & ~seen_hit_d3;
      end else if (keep_d3 && (seen_hit_d3 == {SEEN_DEPTH{1'b0}})) begin
        seen_valid[seen_ptr] <= 1'b1;
        if (seen_ptr == SEEN_DEPTH[SEEN_PTR_W-1:0] - 1'b1) seen_ptr <= {SEEN_PTR_W{1'b0}};
        else seen_ptr <= seen_ptr + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (d3_retire && !rewrite_d3 && keep_d3) begin
      for (seen_entry = 0; seen_entry < SEEN_DEPTH; seen_entry = seen_entry + 1) begin
        if (seen_hit_d3[seen_entry])
          seen_words[seen_entry] <= seen_words[seen_entry] | bad_words_d3;
      end
      if (seen_hit_d3 == {SEEN_DEPTH{1'b0}}) begin
        seen_set[seen_ptr]   <= set_d3;
        seen_way[seen_ptr]   <= way_d3;
        seen_words[seen_ptr] <= bad_words_d3;
      end
    end
  end

  wire [ACK_SOURCES-1:0] acks_d2;
  genvar ack_index;
  generate
    for (ack_index = 0; ack_index < MERGE_MAX; ack_index = ack_index + 1) begin : g_ack_valid
      assign acks_d2[ack_index+1] = op_d2[OPF_ACKS+ack_index*ACK_ENTRY_W+ACK_ENTRY_W-1];
    end
  endgenerate
  assign acks_d2[0] = op_d2[OPF_ACK];

  // Load D3, or drain its acks while it holds
  wire [ACK_SOURCES-1:0] ack_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d3_valid <= 1'b0;
      ack_pending_d3 <= {ACK_SOURCES{1'b0}};
      err_valid_d3 <= 1'b0;
    end else if (!hold) begin
      d3_valid <= d2_valid;
      ack_pending_d3 <= (d2_valid && !recover_d2) ? acks_d2 : {ACK_SOURCES{1'b0}};
      err_valid_d3 <= d2_valid && log_any_d2;
    end else begin
      ack_pending_d3 <= ack_left;
      err_valid_d3   <= 1'b0;
    end
  end

  // Count the reads that have not passed the check
  wire read_in = tp_dop_valid_t4 && is_read(kind_t4);
  wire read_out = !hold && d2_valid && read_d2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reads_pending <= {READS_W{1'b0}};
    else if (read_in && !read_out) reads_pending <= reads_pending + 1'b1;
    else if (read_out && !read_in) reads_pending <= reads_pending - 1'b1;
  end

  always @(posedge clk) begin
    if (!hold && d2_valid) begin
      ctrl_d3 <= op_d2[CTRL_W-1:0];
      data_d3 <= read_d2 ? fixed_data_d2 : op_d2[OPF_DATA+:LINE_W];
      poison_d3 <= read_d2 ? fixed_poison_d2 : op_d2[OPF_POISON+:LINE_WORDS];
      write_d3 <= write_d2;
      rsp_d3 <= rsp_d2;
      done_d3 <= slot_d2 && !recover_d2;
      recover_d3 <= recover_d2;
      scrub_recover_d3 <= discard_d2 && scrub_d2;
      mshr_bad_d3 <= discard_d2 && (kind_d2 == DOP_RD_MSHR);
      err_sbe_d3 <= log_sbe_d2;
      err_dbe_d3 <= log_dbe_d2;
      err_recovered_d3 <= discard_d2;
      bad_words_d3 <= err_sbe_d2 | err_dbe_d2;
      syndrome_d3 <= syndrome_d2;
    end
  end

  // Pick the next ack of D3
  reg [ACK_SOURCES-1:0] ack_pick;
  reg [CORE_W-1:0] ack_core;
  reg [TXN_W-1:0] ack_txn;
  integer source;

  always @* begin
    ack_pick = {ACK_SOURCES{1'b0}};
    ack_core = ctrl_d3[OPF_CORE+:CORE_W];
    ack_txn  = ctrl_d3[OPF_TXN+:TXN_W];
    for (source = ACK_SOURCES - 1; source >= 0; source = source - 1) begin
      if (ack_pending_d3[source]) begin
        ack_pick = {ACK_SOURCES{1'b0}};
        ack_pick[source] = 1'b1;
        if (source == 0) begin
          ack_core = ctrl_d3[OPF_CORE+:CORE_W];
          ack_txn  = ctrl_d3[OPF_TXN+:TXN_W];
        end else begin
          ack_core = ctrl_d3[OPF_ACKS+(source-1)*ACK_ENTRY_W+TXN_W+:CORE_W];
          ack_txn  = ctrl_d3[OPF_ACKS+(source-1)*ACK_ENTRY_W+:TXN_W];
        end
      end
    end
  end

  // Queue acks one per cycle, holding D3 while the ack FIFO is full
  wire ack_fifo_ready;
  wire ack_push = d3_valid && (ack_pending_d3 != {ACK_SOURCES{1'b0}}) && ack_fifo_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // The ack FIFO drains every cycle, so its fill level is not needed.
  wire [$clog2(ACK_FIFO_DEPTH+1)-1:0] ack_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ack_left  = ack_pending_d3 & ~(ack_push ? ack_pick : {ACK_SOURCES{1'b0}});
  assign d3_retire = d3_valid && (ack_left == {ACK_SOURCES{1'b0}});

  lt_fifo #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .WIDTH(CORE_W + TXN_W),
      .DEPTH(ACK_FIFO_DEPTH)
  ) u_ack_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ack_push),
      .in_ready(ack_fifo_ready),
      .in_data({ack_core, ack_txn}),
      .out_valid(bk_ack_valid),
      .out_ready(1'b1),
      .out_data({bk_ack_core, bk_ack_txn}),
      .count(ack_fifo_count)
  );

  // Send the results when D3 retires
  wire [DOP_W-1:0] kind_d3 = ctrl_d3[OPF_KIND+:DOP_W];
  wire snoop_out = d3_retire && (kind_d3 == DOP_RD_SNOOP);

  assign bk_rsp_valid = d3_retire && rsp_d3;
  assign bk_rsp_core = ctrl_d3[OPF_CORE+:CORE_W];
  assign bk_rsp_txn = ctrl_d3[OPF_TXN+:TXN_W];
  assign bk_rsp_upgrade = ctrl_d3[OPF_UPGRADE];
  assign bk_rsp_grant = ctrl_d3[OPF_GRANT];
  assign bk_rsp_addr = ctrl_d3[OPF_ADDR+:LA_W];
  assign bk_rsp_data = data_d3;
  assign bk_rsp_poison = poison_d3;

  assign dat_done_valid = d3_retire && done_d3;
  assign dat_done_slot = ctrl_d3[OPF_SLOT+:SLOT_W];
  assign dat_recover_valid = d3_retire && recover_d3;
  assign dat_recover_slot = ctrl_d3[OPF_SLOT+:SLOT_W];

  // Scrub read hook: a clean line the scrubber found unreadable is handed to the recovery pass
  assign dat_scrub_recover_valid = d3_retire && scrub_recover_d3;
  assign dat_scrub_recover_set = ctrl_d3[OPF_SET+:SET_W];
  assign dat_scrub_recover_way = ctrl_d3[OPF_WAY+:WAY_W];

  assign dat_victim_valid = d3_retire && (kind_d3 == DOP_RD_VICTIM);
  assign dat_victim_idx = ctrl_d3[OPF_IDX+:WBB_IDX_W];
  assign dat_victim_data = data_d3;
  assign dat_victim_poison = poison_d3;

  assign dat_mshr_valid = d3_retire && (kind_d3 == DOP_RD_MSHR);
  assign dat_mshr_idx = ctrl_d3[OPF_IDX+:MSHR_W];
  assign dat_mshr_data = data_d3;
  assign dat_mshr_poison = poison_d3;
  assign dat_mshr_dbe = mshr_bad_d3;

  // Send snoop data, the data pipe's own first
  assign dat_ev_snp_ready = !snoop_out;
  assign bk_snp_rdata_valid = snoop_out || ev_snp_data_valid;
  assign bk_snp_rdata_entry = snoop_out ? ctrl_d3[OPF_IDX+:SNP_ENTRY_W] : ev_snp_data_entry;
  assign bk_snp_rdata = snoop_out ? data_d3 : ev_snp_data;
  assign bk_snp_rdata_poison = snoop_out ? poison_d3 : ev_snp_data_poison;

  // Report the words in error of a read once, in its first D3 cycle
  assign dat_err_valid = err_valid_d3;
  assign dat_err_set = ctrl_d3[OPF_SET+:SET_W];
  assign dat_err_way = ctrl_d3[OPF_WAY+:WAY_W];
  assign dat_err_sbe = err_sbe_d3;
  assign dat_err_dbe = err_dbe_d3;
  assign dat_err_syndrome = syndrome_d3;
  assign dat_err_recovered = err_recovered_d3;
  assign dat_reads_pending = reads_pending;

  // List the sets of reads and of answers until they retire
  // An answer still in the queue must hold its set, or a later pass of that set could send a
  // probe to the same core ahead of it. Acks need no such care.
  genvar place;
  generate
    for (place = 0; place < FIFO_DEPTH; place = place + 1) begin : g_busy_queue
      wire place_read = is_read(queue_kind[place]);
      assign dat_busy_valid[place] = queue_valid[place] &&
          (place_read || queue_respond[place] || queue_upgrade[place]);
      assign dat_busy_set[place*SET_W+:SET_W] = queue_set[place];
    end
  endgenerate

  assign dat_busy_valid[FIFO_DEPTH] = head_valid && holds_set(head_op[CTRL_W-1:0]);
  assign dat_busy_set[FIFO_DEPTH*SET_W+:SET_W] = head_op[OPF_SET+:SET_W];
  assign dat_busy_valid[DQ_DEPTH] = d1_valid && holds_set(op_d1[CTRL_W-1:0]);
  assign dat_busy_set[DQ_DEPTH*SET_W+:SET_W] = op_d1[OPF_SET+:SET_W];
  assign dat_busy_valid[DQ_DEPTH+1] = d2_valid && holds_set(op_d2[CTRL_W-1:0]);
  assign dat_busy_set[(DQ_DEPTH+1)*SET_W+:SET_W] = op_d2[OPF_SET+:SET_W];
  assign dat_busy_valid[DQ_DEPTH+2] = d3_valid && holds_set(ctrl_d3);
  assign dat_busy_set[(DQ_DEPTH+2)*SET_W+:SET_W] = ctrl_d3[OPF_SET+:SET_W];

endmodule
