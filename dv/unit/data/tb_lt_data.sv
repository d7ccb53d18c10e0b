// Data unit testbench

// The reference model computes in int and compares with narrower design fields.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_lt_data;
  localparam NUM_CORES = 4;
  localparam NUM_WAYS = 16;
  localparam NUM_BANKS = 4;
  localparam SETS_PER_BANK = 8;
  localparam MSHRS_PER_BANK = 12;
  localparam PA_WIDTH = 44;

  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"

  localparam IDX_W = FTXN_INDEX_W;
  localparam ACK_ENTRY_W = 1 + CORE_W + TXN_W;
  localparam ACK_LIST_W = MERGE_MAX * ACK_ENTRY_W;
  localparam DAT_FREE_W = lt_index_bits(DQ_DEPTH + 1);
  localparam DAT_BUSY_N = DQ_DEPTH + 3;
  localparam CODE_W = DATA_WORD_CODE_W;
  localparam WATCHDOG_CYCLES = 400000;

  typedef struct {
    int kind;
    int set;
    int way;
    int slot;
    int core;
    int txn;
    bit grant;
    bit respond;
    bit upgrade;
    bit ack;
    bit dirty;
    int idx;
    logic [LA_W-1:0] addr;
    logic [LINE_W-1:0] data;
    logic [LINE_BYTES-1:0] mask;
    logic [LINE_WORDS-1:0] poison;
    logic [ACK_LIST_W-1:0] acks;
  } op_t;

  typedef struct {
    int core;
    int txn;
    bit grant;
    bit upgrade;
    logic [LA_W-1:0] addr;
    logic [LINE_W-1:0] data;
    logic [LINE_BYTES-1:0] known;
    logic [LINE_WORDS-1:0] poison;
  } rsp_t;

  typedef struct {
    int index;
    bit bad;
    logic [LINE_W-1:0] data;
    logic [LINE_BYTES-1:0] known;
    logic [LINE_WORDS-1:0] poison;
  } ret_t;

  typedef struct {
    int set;
    int way;
    logic [LINE_WORDS-1:0] sbe;
    logic [LINE_WORDS-1:0] dbe;
    logic [LINE_WORDS*DATA_WORD_ECC_W-1:0] syndrome;
    bit recovered;
  } err_t;

  typedef struct {
    bit recover;
    int slot;
  } slot_t;

  logic clk;
  logic rst_n;

  // Operation inputs
  logic tp_dop_valid_t4;
  logic [DOP_W-1:0] tp_dop_kind_t4;
  logic [SET_W-1:0] tp_dop_set_t4;
  logic [WAY_W-1:0] tp_dop_way_t4;
  logic [SLOT_W-1:0] tp_dop_slot_t4;
  logic [CORE_W-1:0] tp_dop_core_t4;
  logic [TXN_W-1:0] tp_dop_txn_t4;
  logic tp_dop_grant_t4;
  logic tp_dop_respond_t4;
  logic tp_dop_upgrade_t4;
  logic tp_dop_ack_t4;
  logic tp_dop_dirty_t4;
  logic [LA_W-1:0] tp_dop_addr_t4;
  logic [IDX_W-1:0] tp_dop_idx_t4;
  logic [LINE_W-1:0] tp_dop_data_t4;
  logic [LINE_BYTES-1:0] tp_dop_mask_t4;
  logic [LINE_WORDS-1:0] tp_dop_poison_t4;
  logic [ACK_LIST_W-1:0] tp_dop_acks_t4;

  // Outputs
  wire [DAT_FREE_W-1:0] dat_free;
  wire [DAT_BUSY_N-1:0] dat_busy_valid;
  wire [DAT_BUSY_N*SET_W-1:0] dat_busy_set;
  wire dat_done_valid;
  wire [SLOT_W-1:0] dat_done_slot;
  wire dat_recover_valid;
  wire [SLOT_W-1:0] dat_recover_slot;
  wire bk_rsp_valid;
  wire [CORE_W-1:0] bk_rsp_core;
  wire [TXN_W-1:0] bk_rsp_txn;
  wire bk_rsp_upgrade;
  wire bk_rsp_grant;
  wire [LA_W-1:0] bk_rsp_addr;
  wire [LINE_W-1:0] bk_rsp_data;
  wire [LINE_WORDS-1:0] bk_rsp_poison;
  wire bk_ack_valid;
  wire [CORE_W-1:0] bk_ack_core;
  wire [TXN_W-1:0] bk_ack_txn;
  wire dat_victim_valid;
  wire [WBB_IDX_W-1:0] dat_victim_idx;
  wire [LINE_W-1:0] dat_victim_data;
  wire [LINE_WORDS-1:0] dat_victim_poison;
  wire dat_mshr_valid;
  wire [MSHR_W-1:0] dat_mshr_idx;
  wire [LINE_W-1:0] dat_mshr_data;
  wire [LINE_WORDS-1:0] dat_mshr_poison;
  logic ev_snp_data_valid;
  logic [SNP_ENTRY_W-1:0] ev_snp_data_entry;
  logic [LINE_W-1:0] ev_snp_data;
  logic [LINE_WORDS-1:0] ev_snp_data_poison;
  wire dat_ev_snp_ready;
  wire bk_snp_rdata_valid;
  wire [SNP_ENTRY_W-1:0] bk_snp_rdata_entry;
  wire [LINE_W-1:0] bk_snp_rdata;
  wire [LINE_WORDS-1:0] bk_snp_rdata_poison;
  wire dat_mshr_dbe;
  wire dat_err_valid;
  wire [SET_W-1:0] dat_err_set;
  wire [WAY_W-1:0] dat_err_way;
  wire [LINE_WORDS-1:0] dat_err_sbe;
  wire [LINE_WORDS-1:0] dat_err_dbe;
  wire [LINE_WORDS*DATA_WORD_ECC_W-1:0] dat_err_syndrome;
  wire dat_err_recovered;
  wire [lt_index_bits(DQ_DEPTH + 3)-1:0] dat_reads_pending;

  lt_data #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .BANK_ID(0)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .tp_dop_valid_t4(tp_dop_valid_t4),
      .tp_dop_kind_t4(tp_dop_kind_t4),
      .tp_dop_set_t4(tp_dop_set_t4),
      .tp_dop_way_t4(tp_dop_way_t4),
      .tp_dop_slot_t4(tp_dop_slot_t4),
      .tp_dop_core_t4(tp_dop_core_t4),
      .tp_dop_txn_t4(tp_dop_txn_t4),
      .tp_dop_grant_t4(tp_dop_grant_t4),
      .tp_dop_respond_t4(tp_dop_respond_t4),
      .tp_dop_upgrade_t4(tp_dop_upgrade_t4),
      .tp_dop_ack_t4(tp_dop_ack_t4),
      .tp_dop_dirty_t4(tp_dop_dirty_t4),
      .tp_dop_addr_t4(tp_dop_addr_t4),
      .tp_dop_idx_t4(tp_dop_idx_t4),
      .tp_dop_data_t4(tp_dop_data_t4),
      .tp_dop_mask_t4(tp_dop_mask_t4),
      .tp_dop_poison_t4(tp_dop_poison_t4),
      .tp_dop_acks_t4(tp_dop_acks_t4),
      .tp_dop_scrub_t4(1'b0),
      .dat_scrub_recover_valid(),
      .dat_scrub_recover_set(),
      .dat_scrub_recover_way(),
      .dat_free(dat_free),
      .dat_busy_valid(dat_busy_valid),
      .dat_busy_set(dat_busy_set),
      .dat_done_valid(dat_done_valid),
      .dat_done_slot(dat_done_slot),
      .dat_recover_valid(dat_recover_valid),
      .dat_recover_slot(dat_recover_slot),
      .bk_rsp_valid(bk_rsp_valid),
      .bk_rsp_core(bk_rsp_core),
      .bk_rsp_txn(bk_rsp_txn),
      .bk_rsp_upgrade(bk_rsp_upgrade),
      .bk_rsp_grant(bk_rsp_grant),
      .bk_rsp_addr(bk_rsp_addr),
      .bk_rsp_data(bk_rsp_data),
      .bk_rsp_poison(bk_rsp_poison),
      .bk_ack_valid(bk_ack_valid),
      .bk_ack_core(bk_ack_core),
      .bk_ack_txn(bk_ack_txn),
      .dat_victim_valid(dat_victim_valid),
      .dat_victim_idx(dat_victim_idx),
      .dat_victim_data(dat_victim_data),
      .dat_victim_poison(dat_victim_poison),
      .dat_mshr_valid(dat_mshr_valid),
      .dat_mshr_idx(dat_mshr_idx),
      .dat_mshr_data(dat_mshr_data),
      .dat_mshr_poison(dat_mshr_poison),
      .dat_mshr_dbe(dat_mshr_dbe),
      .ev_snp_data_valid(ev_snp_data_valid),
      .ev_snp_data_entry(ev_snp_data_entry),
      .ev_snp_data(ev_snp_data),
      .ev_snp_data_poison(ev_snp_data_poison),
      .dat_ev_snp_ready(dat_ev_snp_ready),
      .bk_snp_rdata_valid(bk_snp_rdata_valid),
      .bk_snp_rdata_entry(bk_snp_rdata_entry),
      .bk_snp_rdata(bk_snp_rdata),
      .bk_snp_rdata_poison(bk_snp_rdata_poison),
      .dat_err_valid(dat_err_valid),
      .dat_err_set(dat_err_set),
      .dat_err_way(dat_err_way),
      .dat_err_sbe(dat_err_sbe),
      .dat_err_dbe(dat_err_dbe),
      .dat_err_syndrome(dat_err_syndrome),
      .dat_err_recovered(dat_err_recovered),
      .dat_reads_pending(dat_reads_pending)
  );

  // Reference model of the array: data, known bytes, poison and injected flips per word
  logic [LINE_W-1:0] model_data[SETS_PER_BANK][NUM_WAYS];
  logic [LINE_BYTES-1:0] model_known[SETS_PER_BANK][NUM_WAYS];
  logic [LINE_WORDS-1:0] model_poison[SETS_PER_BANK][NUM_WAYS];
  int flip_count[SETS_PER_BANK][NUM_WAYS][LINE_WORDS];
  int flip_bit[SETS_PER_BANK][NUM_WAYS][LINE_WORDS][2];

  // Lines left unwritten with words in error, the last four the unit kept
  typedef struct {
    int set;
    int way;
    logic [LINE_WORDS-1:0] words;
    bit live;
  } kept_t;

  kept_t kept_lines[$];
  int errors_owed;
  err_t last_err;

  // Expected outputs, in the order the unit must produce them
  rsp_t exp_rsp[$];
  int exp_ack[$];
  slot_t exp_slot[$];
  err_t exp_err[$];
  ret_t exp_victim[$];
  ret_t exp_mshr[$];
  ret_t exp_snoop[$];

  int position_table[WORD_W+1];
  int case_fails;
  int case_checks;
  int cases_passed;
  int cases_failed;
  string case_name;
  longint cycle;
  longint last_rsp_cycle;

  // Count a check and report a mismatch
  task automatic check(input bit ok, input string what);
    case_checks++;
    if (!ok) begin
      case_fails++;
      if (case_fails <= 10) $display("  FAIL [%s] %s at cycle %0d", case_name, what, cycle);
    end
  endtask

  // Return the codeword position of data bit index d, skipping powers of two
  function automatic int make_position(int d);
    int position = 3;
    int count = 0;
    while (1) begin
      if ((position & (position - 1)) != 0) begin
        if (count == d) return position;
        count++;
      end
      position++;
    end
  endfunction

  // Return the position used by the syndrome for a stored code bit
  // Bits 0-63 are data, 64 is poison, 65-71 Hamming checks at powers of two, 72 overall parity.
  function automatic int code_position(int code_bit);
    if (code_bit <= WORD_W) return position_table[code_bit];
    if (code_bit < CODE_W - 1) return 1 << (code_bit - WORD_W - 1);
    return 0;
  endfunction

  // Return the textbook SECDED code of a 65-bit word
  function automatic logic [CODE_W-1:0] encode_word(logic [WORD_W:0] value);
    int syndrome = 0;
    logic [DATA_WORD_ECC_W-1:0] check_bits;
    for (int d = 0; d <= WORD_W; d++) if (value[d]) syndrome ^= position_table[d];
    check_bits[DATA_WORD_ECC_W-2:0] = syndrome[DATA_WORD_ECC_W-2:0];
    check_bits[DATA_WORD_ECC_W-1]   = (^value) ^ (^syndrome[DATA_WORD_ECC_W-2:0]);
    return {check_bits, value};
  endfunction

  // Return the XOR of the positions of the set bits and the overall parity
  function automatic int decode_syndrome(logic [CODE_W-1:0] code);
    int syndrome = 0;
    for (int b = 0; b < CODE_W; b++) if (code[b]) syndrome ^= code_position(b);
    return syndrome | ((^code) << (DATA_WORD_ECC_W - 1));
  endfunction

  // Compare two lines on the known bytes only
  function automatic bit line_match(logic [LINE_W-1:0] got, logic [LINE_W-1:0] want,
                                    logic [LINE_BYTES-1:0] known);
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (known[b] && got[b*8+:8] !== want[b*8+:8]) return 0;
    end
    return 1;
  endfunction

  function automatic logic [LA_W-1:0] line_address(int set, int way);
    return LA_W'({way, set[SET_W-1:0], 2'b00});
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] value;
    for (int w = 0; w < LINE_W / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  function automatic bit is_read(int kind);
    return kind == DOP_RD_HIT || kind == DOP_RMW || kind == DOP_RD_VICTIM ||
        kind == DOP_RD_MSHR || kind == DOP_RD_SNOOP;
  endfunction

  function automatic bit set_busy(int set);
    for (int place = 0; place < DAT_BUSY_N; place++) begin
      if (dat_busy_valid[place] && dat_busy_set[place*SET_W+:SET_W] == set[SET_W-1:0]) return 1;
    end
    return 0;
  endfunction

  // Flip one stored bit of a word in the array and in the model
  // A word keeps at most two flips on different bits, so every error stays detectable.
  task automatic inject(int set, int way, int word, int code_bit);
    int address = set * (1 << WAY_W) + way;
    check(
        !tp_dop_valid_t4 && dat_free == DQ_DEPTH && !dut.d1_valid && !dut.d2_valid && !dut.d3_valid,
        "bits flipped while operations are in flight");
    if (flip_count[set][way][word] == 2) return;
    if (flip_count[set][way][word] == 1 && flip_bit[set][way][word][0] == code_bit) return;
    dut.u_data_ram.mem[address][word*CODE_W+code_bit] = !dut.u_data_ram.mem[address][word*CODE_W+code_bit];
    flip_bit[set][way][word][flip_count[set][way][word]] = code_bit;
    flip_count[set][way][word]++;
  endtask

  // Return the logged words of a kept line
  function automatic logic [LINE_WORDS-1:0] kept_words(int set, int way);
    foreach (kept_lines[i]) begin
      if (kept_lines[i].live && kept_lines[i].set == set && kept_lines[i].way == way)
        return kept_lines[i].words;
    end
    return '0;
  endfunction

  // Forget a line once it is written
  function automatic void forget_line(int set, int way);
    foreach (kept_lines[i]) begin
      if (kept_lines[i].set == set && kept_lines[i].way == way) kept_lines[i].live = 0;
    end
  endfunction

  // Add the words in error of a line read and not rewritten
  function automatic void keep_line(int set, int way, logic [LINE_WORDS-1:0] words);
    kept_t k;
    foreach (kept_lines[i]) begin
      if (kept_lines[i].live && kept_lines[i].set == set && kept_lines[i].way == way) begin
        kept_lines[i].words |= words;
        return;
      end
    end
    k.set   = set;
    k.way   = way;
    k.words = words;
    k.live  = 1;
    kept_lines.push_back(k);
    if (kept_lines.size() > 4) void'(kept_lines.pop_front());
  endfunction

  // Model one operation and record every output it owes
  task automatic expect_op(op_t op);
    logic [LINE_W-1:0] line;
    logic [LINE_BYTES-1:0] known;
    logic [LINE_WORDS-1:0] poison;
    logic [LINE_WORDS-1:0] sbe;
    logic [LINE_WORDS-1:0] dbe;
    bit discard;
    bit recover;
    bit write;
    bit any_error;
    logic [LINE_WORDS-1:0] seen;
    int syndrome[LINE_WORDS];

    line = op.data;
    known = '1;
    poison = op.poison;
    sbe = '0;
    dbe = '0;
    discard = 0;
    recover = 0;
    write = 0;
    if (op.kind == DOP_WR_LINE) begin
      model_data[op.set][op.way]   = op.data;
      model_known[op.set][op.way]  = '1;
      model_poison[op.set][op.way] = op.poison;
      for (int w = 0; w < LINE_WORDS; w++) flip_count[op.set][op.way][w] = 0;
      forget_line(op.set, op.way);
    end else if (is_read(op.kind)) begin
      line   = model_data[op.set][op.way];
      known  = model_known[op.set][op.way];
      poison = model_poison[op.set][op.way];
      for (int w = 0; w < LINE_WORDS; w++) begin
        int flips = flip_count[op.set][op.way][w];
        syndrome[w] = 0;
        if (flips == 1) begin
          sbe[w] = 1;
          syndrome[w] = (1 << (DATA_WORD_ECC_W - 1)) |
              code_position(flip_bit[op.set][op.way][w][0]);
        end else if (flips == 2) begin
          dbe[w] = 1;
          syndrome[w] = code_position(flip_bit[op.set][op.way][w][0]) ^
              code_position(flip_bit[op.set][op.way][w][1]);
          poison[w] = 1;
          known[w*8+:8] = '0;
        end
      end
      any_error = (sbe != 0) || (dbe != 0);
      discard = (dbe != 0) && !op.dirty &&
          (op.kind == DOP_RD_HIT || op.kind == DOP_RMW || op.kind == DOP_RD_VICTIM ||
           op.kind == DOP_RD_MSHR);
      recover = discard && (op.kind == DOP_RD_HIT || op.kind == DOP_RMW);

      // Apply the store by the rule of the specification
      if (op.kind == DOP_RMW && !recover) begin
        for (int w = 0; w < LINE_WORDS; w++) begin
          logic [7:0] word_mask = op.mask[w*8+:8];
          for (int b = 0; b < 8; b++) begin
            if (word_mask[b]) begin
              line[w*64+b*8+:8] = op.data[w*64+b*8+:8];
              known[w*8+b] = 1;
            end
          end
          if (&word_mask) poison[w] = op.poison[w];
          else if (|word_mask) poison[w] = poison[w] | op.poison[w];
        end
      end
      write = (op.kind == DOP_RMW || any_error) && !discard;
      if (write) begin
        model_data[op.set][op.way]   = line;
        model_known[op.set][op.way]  = known;
        model_poison[op.set][op.way] = poison;
        for (int w = 0; w < LINE_WORDS; w++) flip_count[op.set][op.way][w] = 0;
      end

      // Report the words in error not yet logged, in one record per read
      seen = kept_words(op.set, op.way);
      if (write) forget_line(op.set, op.way);
      else if (discard) keep_line(op.set, op.way, sbe | dbe);
      if (((sbe | dbe) & ~seen) != '0) begin
        err_t e;
        e.set = op.set;
        e.way = op.way;
        e.sbe = sbe & ~seen;
        e.dbe = dbe & ~seen;
        e.recovered = discard;
        for (int w = 0; w < LINE_WORDS; w++) begin
          e.syndrome[w*DATA_WORD_ECC_W+:DATA_WORD_ECC_W] = DATA_WORD_ECC_W'(syndrome[w]);
        end
        exp_err.push_back(e);
        errors_owed++;
        last_err = e;
      end
    end

    // Response, acks and slot
    if ((op.respond || op.upgrade) && !recover) begin
      rsp_t r;
      r.core = op.core;
      r.txn = op.txn;
      r.grant = op.grant;
      r.upgrade = op.upgrade;
      r.addr = op.addr;
      r.data = line;
      r.known = op.upgrade ? '0 : known;
      r.poison = poison;
      if (op.upgrade) r.poison = 'x;
      exp_rsp.push_back(r);
    end
    if (!recover) begin
      if (op.ack) exp_ack.push_back(op.core * 32 + op.txn);
      for (int i = 0; i < MERGE_MAX; i++) begin
        logic [ACK_ENTRY_W-1:0] entry = op.acks[i*ACK_ENTRY_W+:ACK_ENTRY_W];
        if (entry[ACK_ENTRY_W-1]) exp_ack.push_back(int'(entry[ACK_ENTRY_W-2:0]));
      end
    end
    if (recover || op.kind == DOP_RD_HIT || op.kind == DOP_RMW || op.kind == DOP_ACK ||
        op.kind == DOP_UPG_GRANT || (op.kind == DOP_WR_LINE && op.ack)) begin
      slot_t s;
      s.recover = recover;
      s.slot = op.slot;
      exp_slot.push_back(s);
    end
    if (op.kind == DOP_RD_VICTIM || op.kind == DOP_RD_MSHR || op.kind == DOP_RD_SNOOP) begin
      ret_t t;
      t.index  = op.idx;
      t.bad    = discard;
      t.data   = line;
      t.known  = known;
      t.poison = poison;
      if (op.kind == DOP_RD_VICTIM) exp_victim.push_back(t);
      else if (op.kind == DOP_RD_MSHR) exp_mshr.push_back(t);
      else exp_snoop.push_back(t);
    end
  endtask

  // Return a plain operation with random identifiers
  function automatic op_t new_op(int kind, int set, int way);
    op_t op;
    op.kind = kind;
    op.set = set;
    op.way = way;
    op.slot = $urandom_range(0, NUM_SLOTS - 1);
    op.core = $urandom_range(0, NUM_CORES - 1);
    op.txn = $urandom_range(0, NUM_TXN - 1);
    op.grant = $urandom_range(0, 1);
    op.respond = (kind == DOP_RD_HIT);
    op.upgrade = (kind == DOP_UPG_GRANT);
    op.ack = (kind == DOP_RMW || kind == DOP_ACK);
    op.dirty = $urandom_range(0, 1);
    op.idx = $urandom_range(0, 7);
    op.addr = line_address(set, way);
    op.data = random_line();
    op.mask = '0;
    op.poison = '0;
    op.acks = '0;
    return op;
  endfunction

  // Present one operation at T4 once the queue has room and its set is free
  task automatic send(op_t op);
    int waited = 0;
    while (1) begin
      @(negedge clk);
      tp_dop_valid_t4 = 0;
      if (dat_free != 0 && !set_busy(op.set)) break;
      waited++;
      if (waited > 1000) begin
        check(0, "operation never accepted");
        return;
      end
    end
    tp_dop_valid_t4 = 1;
    tp_dop_kind_t4 = DOP_W'(op.kind);
    tp_dop_set_t4 = SET_W'(op.set);
    tp_dop_way_t4 = WAY_W'(op.way);
    tp_dop_slot_t4 = SLOT_W'(op.slot);
    tp_dop_core_t4 = CORE_W'(op.core);
    tp_dop_txn_t4 = TXN_W'(op.txn);
    tp_dop_grant_t4 = op.grant;
    tp_dop_respond_t4 = op.respond;
    tp_dop_upgrade_t4 = op.upgrade;
    tp_dop_ack_t4 = op.ack;
    tp_dop_dirty_t4 = op.dirty;
    tp_dop_addr_t4 = op.addr;
    tp_dop_idx_t4 = IDX_W'(op.idx);
    tp_dop_data_t4 = op.data;
    tp_dop_mask_t4 = op.mask;
    tp_dop_poison_t4 = op.poison;
    tp_dop_acks_t4 = op.acks;
    expect_op(op);
  endtask

  // Take the operation off T4 at the next falling edge
  task automatic idle();
    @(negedge clk);
    tp_dop_valid_t4 = 0;
  endtask

  // Wait until every expected output has appeared
  task automatic drain();
    int waited = 0;
    @(negedge clk);
    tp_dop_valid_t4 = 0;
    while (exp_rsp.size() + exp_ack.size() + exp_slot.size() + exp_err.size() +
           exp_victim.size() + exp_mshr.size() + exp_snoop.size() != 0 ||
           dat_busy_valid != 0 || dat_free != DQ_DEPTH) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) begin
        check(0, $sformatf(
              "outputs missing: rsp %0d ack %0d slot %0d err %0d ret %0d/%0d/%0d",
              exp_rsp.size(),
              exp_ack.size(),
              exp_slot.size(),
              exp_err.size(),
              exp_victim.size(),
              exp_mshr.size(),
              exp_snoop.size()
              ));
        exp_rsp.delete();
        exp_ack.delete();
        exp_slot.delete();
        exp_err.delete();
        exp_victim.delete();
        exp_mshr.delete();
        exp_snoop.delete();
        return;
      end
    end
    repeat (4) @(negedge clk);
  endtask

  // Check the stored codes of one line against the model
  task automatic check_array_line(int set, int way);
    int address = set * (1 << WAY_W) + way;
    for (int w = 0; w < LINE_WORDS; w++) begin
      logic [CODE_W-1:0] code = dut.u_data_ram.mem[address][w*CODE_W+:CODE_W];
      if (flip_count[set][way][w] == 0) begin
        check(decode_syndrome(code) == 0, $sformatf(
              "array set %0d way %0d word %0d not clean", set, way, w));
        check(code[WORD_W] == model_poison[set][way][w], $sformatf(
              "array set %0d way %0d word %0d poison", set, way, w));
        check(line_match(
              {
                448'b0, code[WORD_W-1:0]
              },
              {
                448'b0, model_data[set][way][w*64+:64]
              },
              {
                56'b0, model_known[set][way][w*8+:8]
              }
              ), $sformatf("array set %0d way %0d word %0d data", set, way, w));
      end
    end
  endtask

  task automatic begin_case(string name);
    case_name   = name;
    case_fails  = 0;
    case_checks = 0;
    $display("[%0t] case %s", $time, name);
  endtask

  task automatic end_case();
    drain();
    if (case_fails == 0) cases_passed++;
    else cases_failed++;
    $display("  %s: %0d checks, %0d failed", case_fails == 0 ? "pass" : "FAIL", case_checks,
             case_fails);
  endtask

  // Clock, cycle count and watchdog
  initial begin
    clk = 0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog: %0d cycles", cycle);
      $display("%0d passed, %0d failed", cases_passed, cases_failed + 1);
      $stop;
    end
  end

  // Compare every output with the next expected one
  always @(posedge clk) begin
    if (rst_n) begin
      if (bk_rsp_valid) begin
        last_rsp_cycle = cycle;
        if (exp_rsp.size() == 0) check(0, "unexpected response");
        else begin
          automatic rsp_t r = exp_rsp.pop_front();
          check(
              bk_rsp_core == r.core && bk_rsp_txn == r.txn && bk_rsp_addr == r.addr &&
                bk_rsp_upgrade == r.upgrade && (r.upgrade || bk_rsp_grant == r.grant),
              "response fields");
          check(line_match(bk_rsp_data, r.data, r.known), "response data");
          check(r.upgrade || bk_rsp_poison == r.poison, $sformatf(
                "response poison %b, expected %b", bk_rsp_poison, r.poison));
        end
      end
      if (bk_ack_valid) begin
        if (exp_ack.size() == 0) check(0, "unexpected ack");
        else check({bk_ack_core, bk_ack_txn} == exp_ack.pop_front(), "ack core and txn");
      end
      if (dat_done_valid || dat_recover_valid) begin
        if (exp_slot.size() == 0) check(0, "unexpected slot report");
        else begin
          automatic slot_t s = exp_slot.pop_front();
          check(dat_recover_valid == s.recover && dat_done_valid == !s.recover, $sformatf(
                "slot report kind: done %b recover %b", dat_done_valid, dat_recover_valid));
          check((s.recover ? dat_recover_slot : dat_done_slot) == s.slot, "slot number");
        end
      end
      if (dat_err_valid) begin
        if (exp_err.size() == 0) check(0, "unexpected error record");
        else begin
          automatic err_t e = exp_err.pop_front();
          check(
              dat_err_set == e.set && dat_err_way == e.way && dat_err_sbe == e.sbe &&
                dat_err_dbe == e.dbe && (e.dbe == 0 || dat_err_recovered == e.recovered),
              $sformatf(
              "error record set %0d way %0d sbe %b dbe %b recovered %b, expected %0d %0d %b %b %b",
              dat_err_set,
              dat_err_way,
              dat_err_sbe,
              dat_err_dbe,
              dat_err_recovered,
              e.set,
              e.way,
              e.sbe,
              e.dbe,
              e.recovered
              ));
          for (int w = 0; w < LINE_WORDS; w++) begin
            if (e.sbe[w] || e.dbe[w]) begin
              check(
                  dat_err_syndrome[w*DATA_WORD_ECC_W+:DATA_WORD_ECC_W] ==
                      e.syndrome[w*DATA_WORD_ECC_W+:DATA_WORD_ECC_W],
                  $sformatf(
                  "word %0d syndrome %h, expected %h",
                  w,
                  dat_err_syndrome[w*DATA_WORD_ECC_W+:DATA_WORD_ECC_W],
                  e.syndrome[w*DATA_WORD_ECC_W+:DATA_WORD_ECC_W]
                  ));
            end
          end
        end
      end
      if (dat_victim_valid) begin
        if (exp_victim.size() == 0) check(0, "unexpected victim data");
        else begin
          automatic ret_t t = exp_victim.pop_front();
          check(dat_victim_idx == t.index[WBB_IDX_W-1:0], "victim index");
          check(line_match(dat_victim_data, t.data, t.known) && dat_victim_poison == t.poison,
                "victim data");
        end
      end
      if (dat_mshr_valid) begin
        if (exp_mshr.size() == 0) check(0, "unexpected MSHR data");
        else begin
          automatic ret_t t = exp_mshr.pop_front();
          check(dat_mshr_idx == t.index[MSHR_W-1:0], "MSHR index");
          check(dat_mshr_dbe == t.bad, $sformatf(
                "MSHR clean-line DBE flag %b, expected %b", dat_mshr_dbe, t.bad));
          check(line_match(dat_mshr_data, t.data, t.known) && dat_mshr_poison == t.poison,
                "MSHR data");
        end
      end
      if (bk_snp_rdata_valid) begin
        if (ev_snp_data_valid && dat_ev_snp_ready) begin
          check(
              bk_snp_rdata_entry == ev_snp_data_entry && bk_snp_rdata == ev_snp_data &&
                bk_snp_rdata_poison == ev_snp_data_poison,
              "WBB snoop data passed through");
        end else if (exp_snoop.size() == 0) begin
          check(0, "unexpected snoop data");
        end else begin
          automatic ret_t t = exp_snoop.pop_front();
          check(bk_snp_rdata_entry == t.index[SNP_ENTRY_W-1:0], "snoop entry");
          check(line_match(bk_snp_rdata, t.data, t.known) && bk_snp_rdata_poison == t.poison,
                "snoop data");
        end
      end
    end
  end

  // Directed and random cases
  initial begin
    int  seed;
    op_t op;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int d = 0; d <= WORD_W; d++) position_table[d] = make_position(d);
    cycle = 0;
    cases_passed = 0;
    cases_failed = 0;
    errors_owed = 0;
    tp_dop_valid_t4 = 0;
    ev_snp_data_valid = 0;
    ev_snp_data_entry = '0;
    ev_snp_data = '0;
    ev_snp_data_poison = '0;
    rst_n = 0;
    repeat (5) @(negedge clk);
    rst_n = 1;
    $display("lt_data unit test, seed %0d, %0d sets x %0d ways", seed, SETS_PER_BANK, NUM_WAYS);

    // Fill every line and read it back
    begin_case("fill_and_read");
    for (int s = 0; s < SETS_PER_BANK; s++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        op = new_op(DOP_WR_LINE, s, w);
        op.poison = ($urandom_range(0, 7) == 0) ? LINE_WORDS'($urandom) : '0;
        send(op);
      end
    end
    for (int s = 0; s < SETS_PER_BANK; s++) begin
      for (int w = 0; w < NUM_WAYS; w++) send(new_op(DOP_RD_HIT, s, w));
    end
    drain();
    for (int s = 0; s < SETS_PER_BANK; s++)
    for (int w = 0; w < NUM_WAYS; w++) check_array_line(s, w);
    end_case();

    // Measure the unloaded hit latency
    begin_case("hit_latency");
    begin
      automatic longint start;
      op = new_op(DOP_RD_HIT, 1, 1);
      send(op);
      start = cycle;
      drain();
      $display("  response %0d cycles after T4", last_rsp_cycle - start);
      check(last_rsp_cycle - start == 4, "response four cycles after T4");
    end
    end_case();

    // Correct a single flip in every word and at every kind of bit
    begin_case("single_bit_per_word");
    for (int w = 0; w < LINE_WORDS; w++) begin
      automatic int bits[5] = '{0, 63, 64, 65 + (w % 7), 72};
      for (int k = 0; k < 5; k++) begin
        automatic int s = $urandom_range(0, SETS_PER_BANK - 1);
        automatic int way = $urandom_range(0, NUM_WAYS - 1);
        inject(s, way, w, k == 0 ? $urandom_range(0, 63) : bits[k]);
        op = new_op(DOP_RD_HIT, s, way);
        op.respond = 1;
        send(op);
        send(new_op(DOP_RD_HIT, s, way));
        drain();
        check_array_line(s, way);
      end
    end
    end_case();

    // Poison a double flip in a dirty line and rewrite it poisoned
    begin_case("double_bit_dirty");
    for (int w = 0; w < LINE_WORDS; w++) begin
      automatic int s = $urandom_range(0, SETS_PER_BANK - 1);
      automatic int way = $urandom_range(0, NUM_WAYS - 1);
      automatic int a = $urandom_range(0, CODE_W - 1);
      automatic int b;
      do b = $urandom_range(0, CODE_W - 1); while (b == a);
      inject(s, way, w, a);
      inject(s, way, w, b);
      op = new_op(DOP_RD_HIT, s, way);
      op.dirty = 1;
      send(op);
      op = new_op(DOP_RD_HIT, s, way);
      op.dirty = 1;
      send(op);
      drain();
      check(model_poison[s][way][w] == 1, "model marks the word poisoned");
      check_array_line(s, way);
    end
    end_case();

    // Withhold a hit on a clean line with a double flip and report recovery
    begin_case("double_bit_clean_recover");
    for (int w = 0; w < LINE_WORDS; w++) begin
      automatic int s = $urandom_range(0, SETS_PER_BANK - 1);
      automatic int way = $urandom_range(0, NUM_WAYS - 1);
      inject(s, way, w, $urandom_range(0, 31));
      inject(s, way, w, $urandom_range(32, CODE_W - 1));
      op = new_op(DOP_RD_HIT, s, way);
      op.dirty = 0;
      send(op);
      drain();
      check(flip_count[s][way][w] == 2, "discarded line is not rewritten");
      op = new_op(DOP_RMW, s, way);
      op.dirty = 0;
      op.mask = 64'h0000_0000_0000_00ff << (8 * (w % 4));
      send(op);
      drain();
      op = new_op(DOP_RD_VICTIM, s, way);
      op.dirty = 0;
      send(op);
      drain();
      op = new_op(DOP_WR_LINE, s, way);
      send(op);
      send(new_op(DOP_RD_HIT, s, way));
      drain();
      check_array_line(s, way);
    end
    end_case();

    // Log the words of a clean line with a double flip once, whatever reads it before its rewrite
    begin_case("double_bit_clean_logged_once");
    for (int i = 0; i < 8; i++) begin
      automatic int s = $urandom_range(0, SETS_PER_BANK - 1);
      automatic int way = $urandom_range(0, NUM_WAYS - 1);
      automatic int w = $urandom_range(0, LINE_WORDS - 1);
      automatic int errors = errors_owed;
      inject(s, way, w, $urandom_range(0, 31));
      inject(s, way, w, $urandom_range(32, CODE_W - 1));
      op = new_op(DOP_RD_HIT, s, way);
      op.dirty = 0;
      send(op);
      check(errors_owed == errors + 1, "first read of the line is logged");
      op = new_op(DOP_RD_MSHR, s, way);
      op.dirty = 0;
      send(op);
      op = new_op(DOP_RD_VICTIM, s, way);
      op.dirty = 0;
      send(op);
      check(errors_owed == errors + 1, "later reads of the line are not logged");
      drain();
      inject(s, way, (w + 1) % LINE_WORDS, 3);
      op = new_op(DOP_RD_MSHR, s, way);
      op.dirty = 0;
      send(op);
      check(
          errors_owed == errors + 2 && last_err.sbe == LINE_WORDS'(1 << ((w + 1) % LINE_WORDS)) &&
            last_err.dbe == '0,
          "a new word in error of the kept line is logged alone");
      drain();
      send(new_op(DOP_WR_LINE, s, way));
      drain();
      inject(s, way, w, 5);
      inject(s, way, w, 40);
      op = new_op(DOP_RD_MSHR, s, way);
      op.dirty = 0;
      send(op);
      check(errors_owed == errors + 3, "a new error after the rewrite is logged");
      drain();
      send(new_op(DOP_WR_LINE, s, way));
      drain();
      check_array_line(s, way);
    end
    end_case();

    // Keep the last four such lines, and log the oldest of five again
    begin_case("double_bit_clean_kept_lines");
    begin
      automatic int lines  [5];
      automatic int errors;
      for (int k = 0; k < 5; k++) begin
        lines[k] = k % SETS_PER_BANK;
        inject(lines[k], k, 2, 7);
        inject(lines[k], k, 2, 50);
      end
      for (int k = 0; k < 5; k++) begin
        op = new_op(DOP_RD_MSHR, lines[k], k);
        op.dirty = 0;
        send(op);
      end
      drain();
      for (int k = 4; k >= 0; k--) begin
        errors = errors_owed;
        op = new_op(DOP_RD_VICTIM, lines[k], k);
        op.dirty = 0;
        send(op);
        check(errors_owed == errors + (k == 0 ? 1 : 0), $sformatf("read again of kept line %0d", k
              ));
        drain();
      end
      for (int k = 0; k < 5; k++) send(new_op(DOP_WR_LINE, lines[k], k));
      drain();
      for (int k = 0; k < 5; k++) check_array_line(lines[k], k);
    end
    end_case();

    // Flag a clean-line double flip on an MSHR read and leave the array as it is
    begin_case("mshr_read_double_bit");
    for (int i = 0; i < 16; i++) begin
      automatic int s = $urandom_range(0, SETS_PER_BANK - 1);
      automatic int way = $urandom_range(0, NUM_WAYS - 1);
      automatic int w = $urandom_range(0, LINE_WORDS - 1);
      inject(s, way, w, $urandom_range(0, 31));
      inject(s, way, w, $urandom_range(32, CODE_W - 1));
      if (i % 2 == 0) inject(s, way, (w + 3) % LINE_WORDS, $urandom_range(0, CODE_W - 1));
      op = new_op(DOP_RD_MSHR, s, way);
      op.dirty = i[2];
      send(op);
      drain();
      check(flip_count[s][way][w] == (op.dirty ? 0 : 2),
            "a clean line is kept as read and a dirty one rewritten");
      check(dat_reads_pending == 0, "no read counted after the drain");
      send(new_op(DOP_WR_LINE, s, way));
      drain();
      check_array_line(s, way);
    end
    end_case();

    // Send victim, MSHR and snoop reads with errors in several words, each followed two cycles
    // later by a read of another set that waits in D1 while the first one holds D3 and writes
    begin_case("returns_with_errors");
    for (int i = 0; i < 24; i++) begin
      automatic int s = $urandom_range(0, SETS_PER_BANK - 1);
      automatic int way = $urandom_range(0, NUM_WAYS - 1);
      automatic int kinds[3] = '{DOP_RD_VICTIM, DOP_RD_MSHR, DOP_RD_SNOOP};
      for (int w = 0; w < LINE_WORDS; w++) begin
        automatic int roll = $urandom_range(0, 5);
        if (roll == 0) inject(s, way, w, $urandom_range(0, CODE_W - 1));
        else if (roll == 1) begin
          inject(s, way, w, $urandom_range(0, 36));
          inject(s, way, w, $urandom_range(37, CODE_W - 1));
        end
      end
      op = new_op(kinds[i%3], s, way);
      send(op);
      idle();
      send(new_op(DOP_RD_HIT, (s + 1) % SETS_PER_BANK, $urandom_range(0, NUM_WAYS - 1)));
      drain();
      check_array_line(s, way);
      send(new_op(DOP_WR_LINE, s, way));
      drain();
    end
    end_case();

    // Merge stores of every byte-mask shape
    begin_case("rmw_mask_shapes");
    for (int shape = 0; shape < 10; shape++) begin
      for (int rep = 0; rep < 12; rep++) begin
        automatic int s = $urandom_range(0, SETS_PER_BANK - 1);
        automatic int way = $urandom_range(0, NUM_WAYS - 1);
        automatic int half = $urandom_range(0, 1);
        automatic int w = $urandom_range(0, 3);
        automatic logic [31:0] half_mask;
        automatic int start;
        automatic int length;
        case (shape)
          0: half_mask = 32'h0;
          1: half_mask = 32'h1 << $urandom_range(0, 31);
          2: begin
            start = $urandom_range(0, 6);
            length = $urandom_range(2, 8 - start);
            half_mask = ((32'h1 << length) - 1) << (w * 8 + start);
          end
          3: half_mask = 32'hff << (w * 8);
          4: half_mask = $urandom;
          5: half_mask = 32'hffff_ffff;
          6: begin
            start = $urandom_range(1, 7);
            half_mask = ((32'h1 << 8) - 1) << (8 + start);
          end
          7: half_mask = (32'hff << (w * 8)) | (32'h1 << (((w + 1) % 4) * 8 + 3));
          8: half_mask = 32'h5555_5555 << $urandom_range(0, 1);
          default: half_mask = 32'hffff_ffff & ~(32'h1 << $urandom_range(0, 31));
        endcase
        op = new_op(DOP_RMW, s, way);
        op.mask = half ? {half_mask, 32'h0} : {32'h0, half_mask};
        op.poison = ($urandom_range(0, 3) == 0) ? LINE_WORDS'($urandom) : '0;
        if (rep % 4 == 1 || rep % 4 == 2) drain();
        if (rep % 4 == 1) inject(s, way, $urandom_range(0, 7), $urandom_range(0, CODE_W - 1));
        if (rep % 4 == 2) begin
          automatic int bad = half * 4 + w;
          op.dirty = 1;
          inject(s, way, bad, $urandom_range(0, 36));
          inject(s, way, bad, $urandom_range(37, CODE_W - 1));
        end
        send(op);
        send(new_op(DOP_RD_HIT, s, way));
      end
    end
    drain();
    for (int s = 0; s < SETS_PER_BANK; s++)
    for (int w = 0; w < NUM_WAYS; w++) check_array_line(s, w);
    end_case();

    // Run operations on one line back to back
    begin_case("back_to_back_one_line");
    for (int i = 0; i < 40; i++) begin
      automatic int s = $urandom_range(0, SETS_PER_BANK - 1);
      automatic int way = $urandom_range(0, NUM_WAYS - 1);
      send(new_op(DOP_WR_LINE, s, way));
      send(new_op(DOP_WR_LINE, s, way));
      op = new_op(DOP_RMW, s, way);
      op.mask = 64'hff << (8 * $urandom_range(0, 7));
      send(op);
      send(new_op(DOP_RD_HIT, s, way));
      op = new_op(DOP_WR_LINE, s, way);
      op.respond = 1;
      send(op);
      send(new_op(DOP_RD_MSHR, s, way));
    end
    drain();
    end_case();

    // Write back a corrected line before the next access to it
    begin_case("correction_before_next_access");
    for (int i = 0; i < 40; i++) begin
      automatic int s = $urandom_range(0, SETS_PER_BANK - 1);
      automatic int way = $urandom_range(0, NUM_WAYS - 1);
      inject(s, way, $urandom_range(0, 7), $urandom_range(0, CODE_W - 1));
      if (i % 2 == 0) begin
        inject(s, way, $urandom_range(0, 7), $urandom_range(0, 31));
      end
      send(new_op(DOP_RD_HIT, s, way));
      case (i % 4)
        0: send(new_op(DOP_WR_LINE, s, way));
        1: begin
          op = new_op(DOP_RMW, s, way);
          op.mask = 64'h0f0f << (8 * $urandom_range(0, 6));
          send(op);
        end
        2: send(new_op(DOP_RD_SNOOP, s, way));
        default: send(new_op(DOP_RD_HIT, s, way));
      endcase
      send(new_op(DOP_RD_HIT, s, way));
      drain();
      check_array_line(s, way);
    end
    end_case();

    // Queue acks, upgrade grants and completion writes with merged acks
    begin_case("acks_and_grants");
    for (int i = 0; i < 60; i++) begin
      automatic int s = $urandom_range(0, SETS_PER_BANK - 1);
      automatic int way = $urandom_range(0, NUM_WAYS - 1);
      case (i % 4)
        0: send(new_op(DOP_ACK, s, way));
        1: send(new_op(DOP_UPG_GRANT, s, way));
        2: begin
          op = new_op(DOP_WR_LINE, s, way);
          op.ack = 1;
          send(op);
        end
        default: begin
          op = new_op(DOP_WR_LINE, s, way);
          op.respond = $urandom_range(0, 1);
          op.upgrade = !op.respond && $urandom_range(0, 1);
          for (int k = 0; k < MERGE_MAX; k++) begin
            if ($urandom_range(0, 1)) begin
              op.acks[k*ACK_ENTRY_W+:ACK_ENTRY_W] = {1'b1, CORE_W'($urandom), TXN_W'($urandom)};
            end
          end
          send(op);
        end
      endcase
    end
    end_case();

    // Pass WBB snoop data beside the pipe's own snoop reads
    begin_case("snoop_data_merge");
    fork
      begin
        for (int i = 0; i < 30; i++) begin
          send(new_op(
               DOP_RD_SNOOP, $urandom_range(0, SETS_PER_BANK - 1), $urandom_range(0, NUM_WAYS - 1)
               ));
        end
        idle();
      end
      begin
        for (int i = 0; i < 30; i++) begin
          @(negedge clk);
          ev_snp_data_valid = 1;
          ev_snp_data_entry = SNP_ENTRY_W'($urandom);
          ev_snp_data = random_line();
          ev_snp_data_poison = LINE_WORDS'($urandom);
          while (!dat_ev_snp_ready) @(negedge clk);
          @(negedge clk);
          ev_snp_data_valid = 0;
        end
      end
    join
    end_case();

    // Mix random operations with errors injected between bursts
    begin_case("random_mix");
    for (int burst = 0; burst < 60; burst++) begin
      for (int e = 0; e < 3; e++) begin
        automatic int s = $urandom_range(0, SETS_PER_BANK - 1);
        automatic int way = $urandom_range(0, NUM_WAYS - 1);
        automatic int w = $urandom_range(0, 7);
        if (flip_count[s][way][w] == 0) begin
          inject(s, way, w, $urandom_range(0, CODE_W - 1));
          if ($urandom_range(0, 2) == 0) inject(s, way, w, $urandom_range(0, 1) ? 0 : CODE_W - 1);
          if (flip_count[s][way][w] == 2 && flip_bit[s][way][w][0] == flip_bit[s][way][w][1]) begin
            inject(s, way, w, flip_bit[s][way][w][0]);
            flip_count[s][way][w] = 0;
          end
        end
      end
      for (int i = 0; i < 40; i++) begin
        automatic int s = $urandom_range(0, SETS_PER_BANK - 1);
        automatic int way = $urandom_range(0, NUM_WAYS - 1);
        automatic int pick = $urandom_range(0, 9);
        automatic
        int
        kinds[10] = '{
            DOP_RD_HIT,
            DOP_RD_HIT,
            DOP_RMW,
            DOP_RMW,
            DOP_WR_LINE,
            DOP_WR_LINE,
            DOP_RD_VICTIM,
            DOP_RD_MSHR,
            DOP_ACK,
            DOP_UPG_GRANT
        };
        op = new_op(kinds[pick], s, way);
        if (op.kind == DOP_RMW) op.mask = {32'h0, 32'($urandom)} << (32 * $urandom_range(0, 1));
        if (op.kind == DOP_WR_LINE) begin
          op.ack = $urandom_range(0, 3) == 0;
          op.respond = !op.ack && $urandom_range(0, 1);
          op.poison = ($urandom_range(0, 5) == 0) ? LINE_WORDS'($urandom) : '0;
        end
        send(op);
      end
      drain();
    end
    for (int s = 0; s < SETS_PER_BANK; s++)
    for (int w = 0; w < NUM_WAYS; w++) check_array_line(s, w);
    end_case();

    $display("%0d passed, %0d failed", cases_passed, cases_failed);
    if (cases_failed != 0) $stop;
    $finish;
  end

endmodule

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
