// Error injection, error log and poison bookkeeping

`include "lt_bank.vh"

  // Read requests to the RAM models, served between clock edges
  bit peek_pending;
  int peek_array;
  int peek_bank;
  int peek_entry;
  logic [1023:0] peek_value;

  // A netlist has no RAM model storage, so its build refuses every read of it.
`ifdef LT_TB_GATE
  always @(negedge clk) begin
    if (peek_pending) begin
      fail("RAM reads need the RAM models of the RTL build");
      peek_pending = 0;
    end
  end
`else
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_peek
    always @(negedge clk) begin
      if (peek_pending && peek_bank == b) begin
        peek_value = '0;
        case (peek_array)
          ARR_DATA: peek_value = dut.g_bank[b].u_bank.u_data.u_data_ram.mem[peek_entry];
          ARR_PLRU: peek_value = dut.g_bank[b].u_bank.u_evict.u_plru.u_plru_ram.mem[peek_entry];
          ARR_TAG: peek_value = dut.g_bank[b].u_bank.u_tagpipe.u_tag_ram.mem[peek_entry];
          ARR_PAYLOAD: peek_value = dut.g_bank[b].u_bank.u_tagpipe.u_rbuf.u_payload_ram.mem[peek_entry];
          ARR_SHADOW: peek_value = dut.u_umon.u_shadow.mem[peek_entry];
          default: peek_value = dut.g_bank[b].u_bank.u_dir.u_dir_ram.mem[peek_entry];
        endcase
        peek_pending = 0;
      end
    end
  end
`endif

  task automatic peek(int array, int bank, int entry, output logic [1023:0] value);
    peek_array = array;
    peek_bank = bank;
    peek_entry = entry;
    peek_pending = 1;
    while (peek_pending) @(posedge clk);
    value = peek_value;
  endtask

  // Flip one or two bits of one RAM word in the same half cycle, so no access sees only one of them, and keep the
  // word as it stands right after the flip
  bit pair_pending;
  int pair_array;
  int pair_bank;
  int pair_entry;
  int pair_bits[2];
  int pair_count;
  logic [1023:0] pair_after;

`ifdef LT_TB_GATE
  always @(negedge clk) begin
    if (pair_pending) begin
      fail("bit flips need the RAM models of the RTL build");
      pair_pending = 0;
    end
  end
`else
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_inject_pair
    always @(negedge clk) begin
      if (pair_pending && pair_bank == b) begin
        for (int i = 0; i < pair_count; i++)
          case (pair_array)
            ARR_DATA:
              dut.g_bank[b].u_bank.u_data.u_data_ram.mem[pair_entry][pair_bits[i]] =
                ~dut.g_bank[b].u_bank.u_data.u_data_ram.mem[pair_entry][pair_bits[i]];
            ARR_PLRU:
              dut.g_bank[b].u_bank.u_evict.u_plru.u_plru_ram.mem[pair_entry][pair_bits[i]] =
                ~dut.g_bank[b].u_bank.u_evict.u_plru.u_plru_ram.mem[pair_entry][pair_bits[i]];
            ARR_TAG:
              dut.g_bank[b].u_bank.u_tagpipe.u_tag_ram.mem[pair_entry][pair_bits[i]] =
                ~dut.g_bank[b].u_bank.u_tagpipe.u_tag_ram.mem[pair_entry][pair_bits[i]];
            ARR_PAYLOAD:
              dut.g_bank[b].u_bank.u_tagpipe.u_rbuf.u_payload_ram.mem[pair_entry][pair_bits[i]] =
                ~dut.g_bank[b].u_bank.u_tagpipe.u_rbuf.u_payload_ram.mem[pair_entry][pair_bits[i]];
            ARR_SHADOW:
              dut.u_umon.u_shadow.mem[pair_entry][pair_bits[i]] = ~dut.u_umon.u_shadow.mem[pair_entry][pair_bits[i]];
            default:
              dut.g_bank[b].u_bank.u_dir.u_dir_ram.mem[pair_entry][pair_bits[i]] =
                ~dut.g_bank[b].u_bank.u_dir.u_dir_ram.mem[pair_entry][pair_bits[i]];
          endcase
        case (pair_array)
          ARR_DATA: pair_after = dut.g_bank[b].u_bank.u_data.u_data_ram.mem[pair_entry];
          ARR_PLRU: pair_after = dut.g_bank[b].u_bank.u_evict.u_plru.u_plru_ram.mem[pair_entry];
          ARR_TAG: pair_after = dut.g_bank[b].u_bank.u_tagpipe.u_tag_ram.mem[pair_entry];
          ARR_PAYLOAD: pair_after = dut.g_bank[b].u_bank.u_tagpipe.u_rbuf.u_payload_ram.mem[pair_entry];
          ARR_SHADOW: pair_after = dut.u_umon.u_shadow.mem[pair_entry];
          default: pair_after = dut.g_bank[b].u_bank.u_dir.u_dir_ram.mem[pair_entry];
        endcase
        flips_done += pair_count;
        pair_pending = 0;
      end
    end
  end
`endif

  // Code width and position of one protected entry in its RAM word
  function automatic int code_width(int array);
    case (array)
      ARR_DATA: return DATA_WORD_CODE_W;
      ARR_TAG: return TAG_CODE_W;
      ARR_DIR: return DIR_CODE_W;
      ARR_PAYLOAD: return PAYLOAD_WORD_CODE_W;
      ARR_SHADOW: return SHADOW_CODE_W;
      default: return PLRU_CODE_W;
    endcase
  endfunction

  function automatic int code_base(int array, int way, int word);
    case (array)
      ARR_DATA: return word * DATA_WORD_CODE_W;
      ARR_TAG: return way * TAG_CODE_W;
      ARR_DIR: return way * DIR_CODE_W;
      default: return 0;
    endcase
  endfunction

  function automatic int ram_entry(int array, int set, int way);
    return (array == ARR_DATA) ? ((set << WAY_W) | way) : set;
  endfunction

  // Read one code word (check bits and entry) from a RAM model
  task automatic peek_code(int array, int bank, int set, int way, int word, output logic [127:0] code);
    logic [1023:0] value;
    peek(array, bank, ram_entry(array, set, way), value);
    code = '0;
    for (int i = 0; i < code_width(array); i++) code[i] = value[code_base(array, way, word) + i];
  endtask

  // Flip one bit of a code word
  task automatic flip_code(int array, int bank, int set, int way, int word, int bit_index);
    lt_tb_steps::flip(array, bank, ram_entry(array, set, way), code_base(array, way, word) + bit_index);
  endtask

  // Flip bits of one code word and return the code word right after the flip (second -1 for a single bit)
  task automatic flip_capture(int array, int bank, int set, int way, int word, int first, int second,
                              output logic [127:0] code);
    pair_array = array;
    pair_bank = bank;
    pair_entry = ram_entry(array, set, way);
    pair_bits[0] = code_base(array, way, word) + first;
    pair_bits[1] = code_base(array, way, word) + second;
    pair_count = (second < 0) ? 1 : 2;
    pair_pending = 1;
    while (pair_pending) @(posedge clk);
    code = '0;
    for (int i = 0; i < code_width(array); i++) code[i] = pair_after[code_base(array, way, word) + i];
  endtask

  task automatic flip_code_pair(int array, int bank, int set, int way, int word, int first, int second);
    logic [127:0] code;
    flip_capture(array, bank, set, way, word, first, second, code);
  endtask

  // Read and flip a code word given by its RAM row and bit offset, for the payload and shadow-tag RAMs whose
  // rows are not addressed by set and way
  task automatic peek_at(int array, int bank, int entry, int base, output logic [127:0] code);
    logic [1023:0] value;
    peek(array, bank, entry, value);
    code = '0;
    for (int i = 0; i < code_width(array); i++) code[i] = value[base + i];
  endtask

  task automatic flip_at(int array, int bank, int entry, int base, int first, int second, output logic [127:0] code);
    pair_array = array;
    pair_bank = bank;
    pair_entry = entry;
    pair_bits[0] = base + first;
    pair_bits[1] = base + second;
    pair_count = (second < 0) ? 1 : 2;
    pair_pending = 1;
    while (pair_pending) @(posedge clk);
    code = '0;
    for (int i = 0; i < code_width(array); i++) code[i] = pair_after[base + i];
  endtask

  // Shadow-tag rows: one per core and sampled set, every set sampled when the cache has 32 or fewer
  localparam int SHADOW_ALL_SETS = NUM_BANKS * SETS_PER_BANK;
  localparam int SHADOW_STRIDE = (SHADOW_ALL_SETS > UMON_SETS) ? SHADOW_ALL_SETS / UMON_SETS : 1;
  localparam int SHADOW_ROWS_PER_CORE = (SHADOW_ALL_SETS > UMON_SETS) ? UMON_SETS : SHADOW_ALL_SETS;
  localparam int SHADOW_ROWS = NUM_CORES * SHADOW_ROWS_PER_CORE;

  function automatic bit set_sampled(int set);
    return set % SHADOW_STRIDE == 0;
  endfunction

  function automatic int shadow_row(int core, int bank, int set);
    return core * SHADOW_ROWS_PER_CORE + bank * (SHADOW_ROWS_PER_CORE / NUM_BANKS) + set / SHADOW_STRIDE;
  endfunction

  // Read one shadow-tag entry: valid bit and partial tag
  task automatic shadow_entry(int core, int bank, int set, int position, output bit valid, output int tag);
    logic [127:0] code;
    peek_at(ARR_SHADOW, 0, shadow_row(core, bank, set), position * SHADOW_CODE_W, code);
    valid = code[SHADOW_TAG_W];
    tag = int'(code[SHADOW_TAG_W-1:0]);
  endtask

  function automatic int partial_tag(addr_t a);
    return int'((a >> (BANK_BITS + SET_W)) & addr_t'((1 << SHADOW_TAG_W) - 1));
  endfunction

  // Accepted core requests that carry data, which the payload flips look for in the request buffer
  typedef struct {
    int core;
    int opcode;
    addr_t addr;
    bit beat;
    line_t data;
    bmask_t mask;
    longint cycle;
    bit seen;
  } data_req_t;

  data_req_t data_reqs[$];
  logic [BEAT_W-1:0] wb_beat0[MAX_CORES];
  bit payload_record;

  // Keep a WRITE_PARTIAL with its byte mask, and a WRITE_BACK once both beats are in with every byte applied
  function automatic void data_req_take(int core, int opcode, addr_t a, bit beat, logic [BEAT_W-1:0] data,
                                        logic [BEAT_BYTES-1:0] mask);
    data_req_t r;
    if (opcode == OP_WRITE_BACK && !beat) begin
      wb_beat0[core] = data;
      return;
    end
    if (opcode != OP_WRITE_BACK && opcode != OP_WRITE_PARTIAL) return;
    r.core = core;
    r.opcode = opcode;
    r.addr = a;
    r.beat = beat;
    r.cycle = cycle;
    r.seen = 0;
    r.data = '0;
    r.mask = '0;
    if (opcode == OP_WRITE_BACK) begin
      r.data = {data, wb_beat0[core]};
      r.mask = '1;
    end else begin
      r.data[256*beat +: 256] = data;
      r.mask[32*beat +: 32] = mask;
    end
    data_reqs.push_back(r);
    while (data_reqs.size() > 64) void'(data_reqs.pop_front());
  endfunction

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_data_req
    always @(posedge clk)
      if (rst_n && payload_record && core_req_valid[c] && core_req_ready[c])
        data_req_take(c, int'(core_req_opcode[c*REQ_OP_W +: REQ_OP_W]), core_req_addr[c*LA_W +: LA_W],
                      core_req_beat[c], core_req_data[c*BEAT_W +: BEAT_W],
                      core_req_byte_mask[c*BEAT_BYTES +: BEAT_BYTES]);
  end

  // Payload flip: the next accepted request that fits is flipped in the first half cycle in which its payload
  // row holds all of its data, which is before any pass can apply it. A request found in its row is never
  // taken later, when a pass may already have read its payload. Only a row written since the last look can
  // hold a new request, because a row left by an older request can hold the same bytes.
  bit pay_armed;
  int pay_core;
  int pay_opcode;
  bit pay_match_addr;
  addr_t pay_addr;
  int pay_word;
  int pay_pick;
  int pay_bits[2];
  int pay_count;
  bit pay_exclusive;
  longint pay_since;
  bit pay_hit;
  int pay_bank;
  int pay_row;
  int pay_pos;
  int pay_line_word;
  data_req_t pay_req;
  logic [127:0] pay_code;

  function automatic bit payload_wanted(data_req_t r);
    if (pay_core >= 0 && r.core != pay_core) return 0;
    if (pay_opcode >= 0 && r.opcode != pay_opcode) return 0;
    if (pay_match_addr && r.addr != pay_addr) return 0;
    return !(pay_exclusive && set_open(bank_of(r.addr), set_of(r.addr)) > 0);
  endfunction

  // Tell whether a payload row holds every applied byte of a request, line word w in row word w - shift
  function automatic bit payload_holds(logic [1023:0] row, data_req_t r, int shift);
    int pos;
    for (int w = 0; w < LINE_WORDS; w++)
      if (r.mask[8*w +: 8] != '0) begin
        pos = w - shift;
        if (pos < 0) return 0;
        for (int b = 0; b < 8; b++)
          if (r.mask[8*w+b] && row[pos*PAYLOAD_WORD_CODE_W + 8*b +: 8] !== r.data[64*w + 8*b +: 8]) return 0;
      end
    return 1;
  endfunction

  // Pick the line word to flip: the one asked for, or one of the words the request applies
  function automatic int payload_word_of(data_req_t r);
    int applied[$];
    if (pay_word >= 0) return pay_word;
    for (int w = 0; w < LINE_WORDS; w++) if (r.mask[8*w +: 8] != '0) applied.push_back(w);
    return applied[pay_pick % applied.size()];
  endfunction

`ifdef LT_TB_GATE
  always @(negedge clk) begin
    if (pay_armed && !pay_hit) begin
      fail("payload flips need the RAM models of the RTL build");
      pay_armed = 0;
    end
  end
`else
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_payload_flip
    logic [1023:0] last_rows[NUM_SLOTS];

    always @(negedge clk) begin
      if (pay_armed && !pay_hit) begin
        logic [1023:0] row;
        int base;
        // Match the slot's line address as well as the bytes, because a request that writes few
        // bytes can match the row of an older request by content alone.
        for (int r = 0; r < NUM_SLOTS && !pay_hit; r++) begin
          row = dut.g_bank[b].u_bank.u_tagpipe.u_rbuf.u_payload_ram.mem[r];
          if (row === last_rows[r]) continue;
          foreach (data_reqs[k])
            for (int shift = 0; shift <= BEAT_WORDS && !pay_hit; shift += BEAT_WORDS)
              if (!data_reqs[k].seen && data_reqs[k].cycle >= pay_since && bank_of(data_reqs[k].addr) == b
                  && (shift == 0 || (data_reqs[k].beat && data_reqs[k].opcode == OP_WRITE_PARTIAL))
                  && dut.g_bank[b].u_bank.u_tagpipe.u_rbuf.addr_q[r] == data_reqs[k].addr
                  && payload_holds(row, data_reqs[k], shift)) begin
                data_reqs[k].seen = 1;
                if (!payload_wanted(data_reqs[k])) continue;
                pay_req = data_reqs[k];
                pay_line_word = payload_word_of(pay_req);
                pay_pos = pay_line_word - shift;
                base = pay_pos * PAYLOAD_WORD_CODE_W;
                for (int i = 0; i < pay_count; i++)
                  dut.g_bank[b].u_bank.u_tagpipe.u_rbuf.u_payload_ram.mem[r][base+pay_bits[i]] =
                    ~dut.g_bank[b].u_bank.u_tagpipe.u_rbuf.u_payload_ram.mem[r][base+pay_bits[i]];
                row = dut.g_bank[b].u_bank.u_tagpipe.u_rbuf.u_payload_ram.mem[r];
                pay_code = '0;
                for (int i = 0; i < PAYLOAD_WORD_CODE_W; i++) pay_code[i] = row[base+i];
                pay_bank = b;
                pay_row = r;
                flips_done += pay_count;
                pay_hit = 1;
              end
        end
      end
      for (int r = 0; r < NUM_SLOTS; r++) last_rows[r] = dut.g_bank[b].u_bank.u_tagpipe.u_rbuf.u_payload_ram.mem[r];
    end
  end
`endif

  // Arm a payload flip of one or two bits (second -1 for one) in a word of the next request that fits
  function automatic void arm_payload(int core, int opcode, bit match_addr, addr_t a, int word, int first,
                                      int second, bit exclusive = 0);
    pay_core = core;
    pay_opcode = opcode;
    pay_match_addr = match_addr;
    pay_addr = a;
    pay_word = word;
    // 840 is a multiple of every count of applied words from 1 to 8, so each is picked equally often
    pay_pick = int'(rnd(840));
    pay_bits[0] = first;
    pay_bits[1] = second;
    pay_count = (second < 0) ? 1 : 2;
    pay_exclusive = exclusive;
    pay_since = cycle;
    pay_hit = 0;
    payload_record = 1;
    pay_armed = 1;
  endfunction

  // Wait for the armed flip, and disarm it when no request came within a limit
  task automatic wait_payload(int limit, output bit hit);
    int waited;
    waited = 0;
    while (!pay_hit && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    hit = pay_hit;
    pay_armed = 0;
  endtask

  // Make a store's open write record take one whole word as poisoned, with its data unknown
  function automatic bit poison_store_word(addr_t a, line_t data, bmask_t mask, int word);
    bit same;
    if (!ref_model.hist.exists(a)) return 0;
    foreach (ref_model.hist[a][i])
      if (ref_model.hist[a][i].hi == OPEN && ref_model.hist[a][i].id >= 0 && ref_model.hist[a][i].mask == mask) begin
        same = 1;
        for (int b = 0; b < LINE_BYTES; b++)
          if (mask[b] && ref_model.hist[a][i].data[8*b +: 8] != data[8*b +: 8]) same = 0;
        if (!same) continue;
        ref_model.hist[a][i].mask[8*word +: 8] = 8'hff;
        ref_model.hist[a][i].any_data[8*word +: 8] = 8'hff;
        ref_model.hist[a][i].poison[word] = 1'b1;
        ref_model.hist[a][i].own_poison[word] = 1'b1;
        ref_model.hist[a][i].part_words[word] = 1'b0;
        note($sformatf("store to line %h takes word %0d as poisoned", a, word));
        return 1;
      end
    return 0;
  endfunction

  // Snapshot of the shadow-tag rows, so a row that differs from it has been written since
  logic [1023:0] shadow_first[SHADOW_ROWS];

  task automatic shadow_snapshot();
    for (int r = 0; r < SHADOW_ROWS; r++) peek(ARR_SHADOW, 0, r, shadow_first[r]);
  endtask

  // Decode the tag entry of one way: returns the state, and the line address when valid
  task automatic tag_of_way(int bank, int set, int way, output int state, output addr_t a);
    logic [127:0] code;
    longint unsigned tag;
    peek_code(ARR_TAG, bank, set, way, 0, code);
    state = int'(code[TAG_STATE_LSB +: STATE_W]);
    tag = 0;
    for (int i = 0; i < TAG_W; i++) tag[i] = code[TAG_TAG_LSB + i];
    a = make_addr(bank, set, tag);
  endtask

  // Find the way that holds a line, or -1
  task automatic line_way(addr_t a, output int way);
    int state;
    addr_t held;
    way = -1;
    for (int w = 0; w < NUM_WAYS; w++) begin
      tag_of_way(bank_of(a), set_of(a), w, state, held);
      if (state != ST_I && held == a && way < 0) way = w;
    end
  endtask

  task automatic must_find_way(addr_t a, output int way);
    line_way(a, way);
    if (way < 0) begin
      fail($sformatf("line %h is not in the tag array of bank %0d set %0d", a, bank_of(a), set_of(a)));
      way = 0;
    end
  endtask

  // Error log entries as read from ERRLOG_DATA0 and ERRLOG_DATA1
  typedef struct {
    int cls;
    int arr;
    int bank;
    int way;
    int word;
    int set;
    int syndrome;
    longint cycle;
  } log_entry_t;

  log_entry_t log_entries[$];
  int log_overflows;
  semaphore apb_lock = new(1);

  function automatic string entry_text(log_entry_t e);
    return $sformatf("class %0d array %0d bank %0d set %0d way %0d word %0d syndrome %h", e.cls, e.arr, e.bank, e.set,
                     e.way, e.word, e.syndrome);
  endfunction

  // Pop every entry the log holds, and clear the overflow flag when it is set
  task automatic errlog_poll();
    logic [31:0] status;
    logic [31:0] data0;
    logic [31:0] data1;
    log_entry_t e;
    apb_lock.get();
    progress();
    lt_tb_steps::reg_read(REG_ERRLOG_STATUS, status);
    if (status[ERRLOG_OVERFLOW_BIT]) begin
      log_overflows++;
      lt_tb_steps::reg_write(REG_ERRLOG_STATUS, 1 << ERRLOG_OVERFLOW_BIT);
    end
    for (int i = 0; i < int'(status[3:0]); i++) begin
      lt_tb_steps::reg_read(REG_ERRLOG_DATA0, data0);
      lt_tb_steps::reg_read(REG_ERRLOG_DATA1, data1);
      lt_tb_steps::reg_write(REG_ERRLOG_POP, 32'h1);
      if (!data0[ERRLOG_VALID_BIT]) fail("ERRLOG_DATA0.VALID is clear while ERRLOG_STATUS.COUNT is not zero");
      e.cls = int'(data0[2:0]);
      e.arr = int'(data0[6:4]);
      e.bank = int'(data0[9:8]);
      e.way = int'(data0[15:12]);
      e.word = int'(data0[18:16]);
      e.set = int'(data1[8:0]);
      e.syndrome = int'(data1[23:16]);
      e.cycle = cycle;
      note($sformatf("error log: %s", entry_text(e)));
      log_entries.push_back(e);
    end
    apb_lock.put();
  endtask

  // Poll the log until it has given at least a number of entries
  task automatic errlog_collect(int count, int limit = 6000);
    int waited;
    waited = 0;
    errlog_poll();
    while (log_entries.size() < count && waited < limit) begin
      lt_tb_steps::wait_cycles(32);
      waited += 32;
      errlog_poll();
    end
    if (log_entries.size() < count)
      fail($sformatf("the error log gave %0d entries within %0d cycles, expected %0d", log_entries.size(), limit, count));
  endtask

  // Take one matching entry from the collected ones; way, set and word -1 match anything
  function automatic bit take_log(int cls, int arr, int bank, int set, int way, int word, output log_entry_t found);
    foreach (log_entries[i]) begin
      log_entry_t e;
      e = log_entries[i];
      if (e.cls == cls && (arr < 0 || e.arr == arr) && e.bank == bank && (set < 0 || e.set == set) && (way < 0 || e.way == way)
          && (word < 0 || e.word == word)) begin
        found = e;
        log_entries.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void expect_log(int cls, int arr, int bank, int set, int way, int word);
    log_entry_t e;
    if (!take_log(cls, arr, bank, set, way, word, e)) begin
      fail($sformatf("no error log entry of class %0d array %0d bank %0d set %0d way %0d word %0d", cls, arr, bank, set,
                     way, word));
      foreach (log_entries[i]) $display("  logged: %s", entry_text(log_entries[i]));
    end else if (cls != ERR_WAY_DISABLED && e.syndrome == 0) begin
      fail($sformatf("error log entry %s has a zero syndrome", entry_text(e)));
    end else if (cls == ERR_WAY_DISABLED && e.syndrome != 0) begin
      fail($sformatf("way-disabled log entry %s has a non-zero syndrome", entry_text(e)));
    end
  endfunction

  function automatic void expect_log_empty();
    foreach (log_entries[i]) fail($sformatf("unexpected error log entry: %s", entry_text(log_entries[i])));
    log_entries.delete();
  endfunction

  // Wait for an IRQ_STATUS bit
  task automatic wait_irq(int bit_index, int limit = 20000);
    logic [31:0] status;
    int waited;
    waited = 0;
    status = '0;
    while (!status[bit_index] && waited < limit) begin
      progress();
      lt_tb_steps::reg_read(REG_IRQ_STATUS, status);
      waited += 3;
    end
    if (!status[bit_index]) fail($sformatf("IRQ_STATUS bit %0d not set within %0d cycles", bit_index, limit));
  endtask

  // Injected errors of the random test
  typedef struct {
    int array;
    int bank;
    int set;
    int way;
    int word;
    int bits;
    longint cycle;
    logic [127:0] code;
    addr_t addr;
    bit has_addr;
    int pend;
    longint logged;
    int cls;
    longint changed;
    bit overwritten;
    int ram_bank;
    int entry;
    int base;
    bit must_log;
  } inj_t;

  // Poison of a data word with a double-bit error, as the model learns it from the log
  localparam int PEND_OPEN = 0;
  localparam int PEND_CLEAN = 1;
  localparam int PEND_POISONED = 2;
  localparam int PEND_EITHER = 3;
  localparam int PEND_DONE = 4;

  typedef struct {
    addr_t addr;
    int word;
    longint lo;
    longint commit;
    int state;
    bit poison_seen;
    bit pre_poison;
  } pend_t;

  // Reference model that accepts either outcome of a data double-bit error until the log says which
  class lt_err_model extends lt_ref_model;
    pend_t pends[$];
    longint m_last[addr_t];
    int wb_open[addr_t];
    longint ambiguous;
    longint fill_last[addr_t];
    longint dirty_last[addr_t];
    int store_open[addr_t];
    longint predicted_clean;

    // Remember when an L1 last held the line in M or handed M data to the L2
    virtual function void set_l1(int core, addr_t a, int state);
      bit was_m;
      was_m = 0;
      for (int c = 0; c < NUM_CORES; c++) if (l1_of(a, c) == ST_M) was_m = 1;
      super.set_l1(core, a, state);
      if (state == ST_M || was_m) m_last[a] = cycle;
    endfunction

    // Let either outcome stand once L1 data without poison may have replaced a poisoned word
    virtual function void l1_data_given(addr_t a, lpoison_t poison);
      m_last[a] = cycle;
      dirty_last[a] = cycle;
      foreach (pends[i])
        if (pends[i].addr == a && pends[i].state == PEND_POISONED && !poison[pends[i].word]) release_word(i);
    endfunction

    // Count the WRITE_BACKs of each line that are sent and not yet acked
    virtual function void l1_writeback(addr_t a, bit open);
      if (!wb_open.exists(a)) wb_open[a] = 0;
      wb_open[a] += open ? 1 : -1;
      // Count a WRITE_BACK acked before the log is polled as an M write, because its data can land after the error
      if (!open) m_last[a] = cycle;
      dirty_last[a] = cycle;
    endfunction

    virtual function void l2_store(addr_t a, bit open);
      if (!store_open.exists(a)) store_open[a] = 0;
      store_open[a] += open ? 1 : -1;
      dirty_last[a] = cycle;
    endfunction

    virtual function void l2_filled(addr_t a);
      fill_last[a] = cycle;
    endfunction

    // Tell whether the L2 copy of a line is clean for sure: filled before a cycle and given no data since, by a
    // WRITE_BACK, an M probe ack or a WRITE_PARTIAL, with none of them still open
    function bit surely_clean(addr_t a, longint injected);
      if (!fill_last.exists(a) || fill_last[a] >= injected) return 0;
      if (dirty_last.exists(a) && dirty_last[a] >= fill_last[a]) return 0;
      if (wb_open.exists(a) && wb_open[a] > 0) return 0;
      return !(store_open.exists(a) && store_open[a] > 0);
    endfunction

    function bit l1_owns(addr_t a);
      for (int c = 0; c < NUM_CORES; c++) if (l1_of(a, c) == ST_E || l1_of(a, c) == ST_M) return 1;
      return 0;
    endfunction

    function int add_pend(addr_t a, int word);
      pend_t p;
      p.addr = a;
      p.word = word;
      p.lo = cycle;
      p.commit = OPEN;
      p.state = PEND_OPEN;
      p.poison_seen = 0;
      pends.push_back(p);
      return pends.size() - 1;
    endfunction

    // Poison the word from now on, unless a store or an L1 M copy may have replaced it since the injection
    function void resolve_poisoned(int i);
      bit touched;
      addr_t a;
      line_t value;
      lpoison_t poison;
      a = pends[i].addr;
      touched = l1_owns(a) || (m_last.exists(a) && m_last[a] >= pends[i].lo) || (wb_open.exists(a) && wb_open[a] > 0);
      if (hist.exists(a))
        foreach (hist[a][j])
          if (hist[a][j].hi >= pends[i].lo && hist[a][j].mask[8*pends[i].word +: 8] != '0 && hist[a][j].any_data == '0)
            touched = 1;
      note($sformatf("poison outcome of line %h word %0d: %s (L1 states %s)", a, pends[i].word,
                     touched ? "either" : "poisoned", l1_states(a)));
      if (touched) begin
        pends[i].state = PEND_EITHER;
        pends[i].commit = cycle;
        ambiguous++;
        return;
      end
      value = latest(a, poison);
      pends[i].pre_poison = poison[pends[i].word];
      pends[i].state = PEND_POISONED;
      pends[i].commit = cycle;
      poison_words(a, lpoison_t'(1) << pends[i].word, cycle);
    endfunction

    function void resolve_clean(int i, string why);
      pends[i].state = PEND_CLEAN;
      if (pends[i].poison_seen)
        fail($sformatf("line %h word %0d was read with poison, but its double-bit error %s", pends[i].addr,
                       pends[i].word, why));
    endfunction

    // End a settled outcome once a later store has replaced the whole word
    function void retire_stale(addr_t a);
      foreach (pends[i])
        if (pends[i].addr == a && (pends[i].state == PEND_POISONED || pends[i].state == PEND_EITHER))
          foreach (hist[a][j])
            if (hist[a][j].id >= 0 && hist[a][j].any_data == '0 && hist[a][j].lo > pends[i].commit
                && hist[a][j].mask[8*pends[i].word +: 8] == 8'hff) begin
              pends[i].state = PEND_DONE;
              note($sformatf("poison outcome of line %h word %0d: replaced by a store", a, pends[i].word));
            end
    endfunction

    // An L1 granted E on its own older copy can give that copy back, so either value stands from now on
    // The copy may hold any value the word could have had without the poisoning, so every write that would
    // still be live without it goes back on the history, not just the one that record order picks.
    function void release_word(int i);
      addr_t a;
      bmask_t word_bytes;
      bmask_t later;
      bmask_t kept;
      wrec_t sources[$];
      wrec_t rec;
      line_t now_value;
      lpoison_t now_poison;
      a = pends[i].addr;
      word_bytes = words_to_bytes(lpoison_t'(1) << pends[i].word);
      note($sformatf("poison outcome of line %h word %0d: either, L1 data can replace it", a, pends[i].word));

      // Collect the writes live now with the poisoning records left out, but keep the value that this word's own
      // poisoning record saved with the poison from before it, because an L1 copy can be older than a store still
      // open at the release, and no other record may hold the bytes that store would replace.
      foreach (hist[a][j]) begin
        bit own_record;
        own_record = hist[a][j].any_data != '0 && hist[a][j].lo == pends[i].commit && hist[a][j].lo == hist[a][j].hi;
        if (hist[a][j].id < 0 || (hist[a][j].any_data != '0 && !own_record) || (hist[a][j].mask & word_bytes) == '0)
          continue;
        later = '0;
        foreach (hist[a][k])
          if (k != j && hist[a][k].id >= 0 && hist[a][k].any_data == '0 && hist[a][j].hi < hist[a][k].lo
              && hist[a][k].hi < cycle)
            later |= hist[a][k].mask;
        kept = hist[a][j].mask & word_bytes & ~later;
        if (kept == '0) continue;
        rec = hist[a][j];
        rec.mask = kept;
        rec.poison = lpoison_t'(own_record ? pends[i].pre_poison : hist[a][j].poison[pends[i].word]) << pends[i].word;
        rec.own_poison = rec.poison;
        rec.part_words = '0;
        sources.push_back(rec);
      end

      // Keep the record-order value with the poison it had before
      now_value = latest(a, now_poison);
      rec = '{default: '0};
      rec.data[64*pends[i].word +: 64] = now_value[64*pends[i].word +: 64];
      rec.mask = word_bytes;
      rec.poison = lpoison_t'(pends[i].pre_poison) << pends[i].word;
      rec.own_poison = rec.poison;
      sources.push_back(rec);

      // Put the copies back as writes of this cycle
      foreach (sources[j]) begin
        sources[j].any_data = '0;
        sources[j].lo = cycle;
        sources[j].hi = cycle;
        sources[j].id = next_write++;
        hist[a].push_back(sources[j]);
      end
      if (hist[a].size() > 12) prune(a);
      pends[i].state = PEND_EITHER;
      pends[i].commit = cycle;
      ambiguous++;
    endfunction

    // Tell whether an older error on the same word can explain its poison
    function bit other_open(int i);
      foreach (pends[j])
        if (j != i && pends[j].addr == pends[i].addr && pends[j].word == pends[i].word && pends[j].state != PEND_CLEAN
            && pends[j].state != PEND_DONE)
          return 1;
      return 0;
    endfunction

    static function bit has_text(string text, string part);
      for (int i = 0; i + part.len() <= text.len(); i++) if (text.substr(i, i + part.len() - 1) == part) return 1;
      return 0;
    endfunction

    // Check with a poisoned alternative for every word whose outcome is open
    // A copy that an L1 already held can predate the poisoning, so it may also read unpoisoned.
    virtual function bit check(addr_t a, line_t data, lpoison_t poison, longint t0, longint t1, string who);
      int added;
      bit result;
      bit l1_copy;
      wrec_t rec;
      lpoison_t known;
      touch(a);
      added = 0;
      l1_copy = has_text(who, "kept by UPGRADE") || has_text(who, "L1 copy");
      retire_stale(a);
      void'(latest(a, known));

      // Settle outcomes before any alternative goes on the history, because the alternatives are taken off its end
      foreach (pends[i])
        if (pends[i].addr == a && pends[i].lo <= t1) begin
          if (pends[i].state == PEND_OPEN && poison[pends[i].word] && !known[pends[i].word]
              && !other_open(i))
            pends[i].poison_seen = 1;
          if (pends[i].state == PEND_POISONED && l1_copy) release_word(i);
        end

      // Add a poisoned alternative for every word whose outcome is open
      foreach (pends[i])
        if (pends[i].addr == a && pends[i].lo <= t1) begin
          if (pends[i].state == PEND_OPEN || pends[i].state == PEND_EITHER
              || (pends[i].state == PEND_POISONED && (t0 < pends[i].commit || l1_copy))) begin
            rec.data = '0;
            rec.mask = words_to_bytes(lpoison_t'(1) << pends[i].word);
            rec.any_data = rec.mask;
            rec.poison = lpoison_t'(1) << pends[i].word;
            rec.lo = pends[i].lo;
            rec.hi = OPEN;
            rec.id = -1;
            hist[a].push_back(rec);
            added++;
          end
        end
      result = super.check(a, data, poison, t0, t1, who);
      repeat (added) void'(hist[a].pop_back());
      return result;
    endfunction
  endclass

  inj_t injections[$];
  lt_err_model err_model;
  bit inject_stop;
  bit poll_stop;
  int inject_gap = 60;
  int inject_dbe_pct = 40;
  int inject_open_per_set = 1;
  bit inject_predict_clean;
  longint log_unmatched;
  longint overwritten_count;
  int rewritten_by_array[7];
  int new_array_pct;
  int payload_unapplied;
  int ce_tally[MAX_BANKS][MAX_WAYS];
  bit inject_running;
  longint left_count;

  function automatic string inj_text(inj_t x);
    return $sformatf("%0d-bit error in array %0d bank %0d set %0d way %0d word %0d at cycle %0d", x.bits, x.array,
                     x.bank, x.set, x.way, x.word, x.cycle);
  endfunction

  function automatic bit inj_open(int i);
    return injections[i].logged < 0 && !injections[i].overwritten;
  endfunction

  // Count the open errors of a set, leaving out the shadow tags, which no access to the line can meet
  function automatic int set_open(int bank, int set);
    int count;
    count = 0;
    foreach (injections[i])
      if (injections[i].bank == bank && injections[i].set == set && injections[i].array != ARR_SHADOW && inj_open(i))
        count++;
    return count;
  endfunction

  function automatic bit logs_word(int array);
    return array == ARR_DATA || array == ARR_PAYLOAD || array == ARR_SHADOW;
  endfunction

  // Refuse a second open error in one code word, whose flips can add up to another class, and tag and directory
  // errors open together in one way, which are logged as one uncontained event
  function automatic bit word_busy(inj_t x);
    foreach (injections[i])
      if (injections[i].bank == x.bank && injections[i].set == x.set && inj_open(i)) begin
        if (injections[i].array == x.array && injections[i].way == x.way && injections[i].word == x.word) return 1;
        if ((x.array == ARR_TAG || x.array == ARR_DIR) && (injections[i].array == ARR_TAG
            || injections[i].array == ARR_DIR) && injections[i].way == x.way)
          return 1;
      end
    return 0;
  endfunction

  // Tell whether a way's tag entry has an open error, so its peeked line address cannot be trusted
  function automatic bit tag_open(int bank, int set, int way);
    foreach (injections[i])
      if (injections[i].array == ARR_TAG && injections[i].bank == bank && injections[i].set == set
          && injections[i].way == way && inj_open(i))
        return 1;
    return 0;
  endfunction

  // Expected class of a logged event for an injected error
  function automatic void match_entry(log_entry_t e);
    int found;
    found = -1;
    foreach (injections[i])
      if (found < 0 && injections[i].logged < 0 && injections[i].array == e.arr && injections[i].bank == e.bank
          && injections[i].set == e.set && (injections[i].array == ARR_PLRU || injections[i].way == e.way)
          && (!logs_word(injections[i].array) || injections[i].word == e.word) && !injections[i].overwritten)
        found = i;
    foreach (injections[i])
      if (found < 0 && injections[i].logged < 0 && injections[i].array == e.arr && injections[i].bank == e.bank
          && injections[i].set == e.set && (injections[i].array == ARR_PLRU || injections[i].way == e.way)
          && (!logs_word(injections[i].array) || injections[i].word == e.word))
        found = i;
    if (found < 0) begin
      log_unmatched++;
      fail($sformatf("error log entry with no injected error left to match it: %s", entry_text(e)));
      return;
    end
    injections[found].logged = e.cycle;
    injections[found].cls = e.cls;
    if (e.cls == ERR_CORRECTABLE && (e.arr == ARR_TAG || e.arr == ARR_DIR || e.arr == ARR_DATA))
      ce_tally[e.bank][e.way]++;
    if (e.syndrome == 0) fail($sformatf("error log entry %s has a zero syndrome", entry_text(e)));
    if (e.arr == ARR_PLRU && (e.way != 0 || e.word != 0))
      fail($sformatf("PLRU error log entry %s has a non-zero way or word", entry_text(e)));
    if (!logs_word(e.arr) && e.word != 0) fail($sformatf("error log entry %s has a non-zero word", entry_text(e)));
    if (e.arr == ARR_PAYLOAD && e.way != 0)
      fail($sformatf("request payload error log entry %s has a non-zero way", entry_text(e)));
    if (injections[found].bits == 1) begin
      if (e.cls != ERR_CORRECTABLE)
        fail($sformatf("%s logged as class %0d, expected correctable", inj_text(injections[found]), e.cls));
    end else if (e.arr == ARR_DATA) begin
      if (e.cls != ERR_UE_RECOVERED && e.cls != ERR_UE_POISONED)
        fail($sformatf("%s logged as class %0d, expected recovered or poisoned", inj_text(injections[found]), e.cls));
      if (inject_predict_clean && injections[found].pend >= 0
          && err_model.surely_clean(injections[found].addr, injections[found].cycle)) begin
        err_model.predicted_clean++;
        if (e.cls != ERR_UE_RECOVERED)
          fail($sformatf("%s in line %h, clean in the L2 since its fill, logged as class %0d, expected recovered",
                         inj_text(injections[found]), injections[found].addr, e.cls));
      end
      if (injections[found].pend >= 0) begin
        if (e.cls == ERR_UE_POISONED) err_model.resolve_poisoned(injections[found].pend);
        else err_model.resolve_clean(injections[found].pend, "was logged as recovered");
      end
    end else if (e.arr == ARR_PAYLOAD) begin
      if (e.cls != ERR_UE_POISONED)
        fail($sformatf("%s logged as class %0d, expected uncorrectable poisoned", inj_text(injections[found]), e.cls));
      if (injections[found].pend >= 0) err_model.resolve_poisoned(injections[found].pend);
    end else if (e.cls != ERR_UE_RECOVERED) begin
      fail($sformatf("%s logged as class %0d, expected uncorrectable recovered", inj_text(injections[found]), e.cls));
    end
  endfunction

  task automatic poll_and_match();
    errlog_poll();
    while (log_entries.size() > 0) match_entry(log_entries.pop_front());
  endtask

  // Start an injection record with nothing logged yet
  function automatic void inj_start(ref inj_t x);
    x.cycle = cycle;
    x.logged = -1;
    x.cls = -1;
    x.changed = -1;
    x.overwritten = 0;
    x.must_log = 0;
    x.pend = -1;
  endfunction

  // Flip one or two bits of a word that the next fitting WRITE_PARTIAL or WRITE_BACK applies
  // A WRITE_PARTIAL always applies its data, so its flip must be logged. A double-bit error leaves the word open
  // to poison until the log tells, as a data double-bit error does, because the store's place among other
  // agents' writes in its window is not known. A WRITE_BACK whose data is dropped checks nothing.
  task automatic inject_payload();
    inj_t x;
    bit hit;
    int first;
    int second;
    x.bits = chance(inject_dbe_pct) ? 2 : 1;
    first = rnd(PAYLOAD_WORD_CODE_W);
    second = (first + 1 + rnd(PAYLOAD_WORD_CODE_W - 1)) % PAYLOAD_WORD_CODE_W;
    arm_payload(-1, -1, 0, '0, -1, first, (x.bits == 2) ? second : -1, 1);
    wait_payload(400, hit);
    if (!hit) return;
    inj_start(x);
    x.array = ARR_PAYLOAD;
    x.addr = pay_req.addr;
    x.has_addr = 1;
    x.bank = pay_bank;
    x.set = set_of(pay_req.addr);
    x.way = 0;
    x.word = pay_pos;
    x.code = pay_code;
    x.ram_bank = pay_bank;
    x.entry = pay_row;
    x.base = pay_pos * PAYLOAD_WORD_CODE_W;
    x.must_log = pay_req.opcode == OP_WRITE_PARTIAL;
    if (x.bits == 2) x.pend = err_model.add_pend(x.addr, pay_line_word);
    note($sformatf("inject %s, line %h, %s of core %0d, line word %0d, request buffer row %0d", inj_text(x), x.addr,
                   (pay_req.opcode == OP_WRITE_BACK) ? "WRITE_BACK" : "WRITE_PARTIAL", pay_req.core, pay_line_word,
                   pay_row));
    injections.push_back(x);
  endtask

  // Flip one or two bits of a valid entry in a shadow-tag row written since the snapshot
  task automatic inject_shadow();
    inj_t x;
    addr_t a;
    int core;
    int first;
    int second;
    logic [1023:0] row;
    int positions[$];
    core = rnd(NUM_CORES);
    a = pool[core][rnd(pool[core].size())];
    if (!set_sampled(set_of(a))) return;
    inj_start(x);
    x.array = ARR_SHADOW;
    x.bank = bank_of(a);
    x.set = set_of(a);
    x.word = core;
    x.ram_bank = 0;
    x.entry = shadow_row(core, x.bank, x.set);
    peek(ARR_SHADOW, 0, x.entry, row);
    if (row === shadow_first[x.entry]) return;
    for (int p = 0; p < NUM_WAYS; p++) if (row[p*SHADOW_CODE_W + SHADOW_TAG_W]) positions.push_back(p);
    if (positions.size() == 0) return;
    x.way = positions[rnd(positions.size())];
    x.base = x.way * SHADOW_CODE_W;
    if (word_busy(x)) return;
    x.bits = chance(inject_dbe_pct) ? 2 : 1;
    first = rnd(SHADOW_CODE_W);
    second = (first + 1 + rnd(SHADOW_CODE_W - 1)) % SHADOW_CODE_W;
    flip_at(ARR_SHADOW, 0, x.entry, x.base, first, (x.bits == 2) ? second : -1, x.code);
    x.cycle = cycle;
    x.addr = '0;
    x.has_addr = 0;
    note($sformatf("inject %s, shadow-tag row %0d of core %0d", inj_text(x), x.entry, core));
    injections.push_back(x);
  endtask

  // Flip one or two bits somewhere in a pool line's set
  task automatic inject_random();
    inj_t x;
    addr_t a;
    addr_t held;
    int state;
    int pick;
    int first;
    int second;
    int valid_ways[$];
    if (new_array_pct > 0 && chance(new_array_pct)) begin
      if (chance(50)) inject_payload();
      else inject_shadow();
      return;
    end
    a = pool[rnd(NUM_CORES)][rnd(pool[0].size())];
    x.bank = bank_of(a);
    x.set = set_of(a);
    if (set_open(x.bank, x.set) >= inject_open_per_set) return;
    pick = rnd(100);
    x.array = (pick < 50) ? ARR_DATA : (pick < 70) ? ARR_TAG : (pick < 90) ? ARR_DIR : ARR_PLRU;
    x.bits = chance(inject_dbe_pct) ? 2 : 1;
    x.way = (x.array == ARR_PLRU) ? 0 : rnd(NUM_WAYS);
    x.word = (x.array == ARR_DATA) ? rnd(LINE_WORDS) : 0;
    x.has_addr = 0;
    x.addr = '0;
    x.pend = -1;
    if (x.array == ARR_DATA) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        tag_of_way(x.bank, x.set, w, state, held);
        if (state != ST_I && !tag_open(x.bank, x.set, w)) valid_ways.push_back(w);
      end
      if (valid_ways.size() == 0) return;
      x.way = valid_ways[rnd(valid_ways.size())];
      tag_of_way(x.bank, x.set, x.way, state, held);
      x.addr = held;
      x.has_addr = 1;
    end
    if (word_busy(x)) return;
    first = rnd(code_width(x.array));
    second = (first + 1 + rnd(code_width(x.array) - 1)) % code_width(x.array);
    flip_capture(x.array, x.bank, x.set, x.way, x.word, first, (x.bits == 2) ? second : -1, x.code);
    inj_start(x);
    x.ram_bank = x.bank;
    x.entry = ram_entry(x.array, x.set, x.way);
    x.base = code_base(x.array, x.way, x.word);
    if (x.array == ARR_DATA && x.bits == 2) x.pend = err_model.add_pend(x.addr, x.word);
    note($sformatf("inject %s, line %h", inj_text(x), x.addr));
    injections.push_back(x);
  endtask

  // Notice injected errors whose code word was rewritten without an event, after a grace time for the log
  task automatic watch_injections(int grace);
    logic [127:0] code;
    foreach (injections[i])
      if (injections[i].logged < 0 && !injections[i].overwritten) begin
        peek_at(injections[i].array, injections[i].ram_bank, injections[i].entry, injections[i].base, code);
        if (code != injections[i].code && injections[i].changed < 0) injections[i].changed = cycle;
        if (injections[i].changed >= 0 && cycle - injections[i].changed > grace) begin
          injections[i].overwritten = 1;
          overwritten_count++;
          rewritten_by_array[injections[i].array]++;
          note($sformatf("rewritten without an event: %s", inj_text(injections[i])));
          if (injections[i].must_log && log_overflows == 0)
            fail($sformatf("%s in a WRITE_PARTIAL to line %h, rewritten and never logged", inj_text(injections[i]),
                           injections[i].addr));
          if (injections[i].pend >= 0) err_model.resolve_clean(injections[i].pend, "was rewritten without an event");
        end
      end
  endtask

  function automatic int open_injections();
    int count;
    count = 0;
    foreach (injections[i]) if (injections[i].logged < 0 && !injections[i].overwritten) count++;
    return count;
  endfunction

  // Release data errors whose line has left its way without a data read, once traffic has stopped
  task automatic release_left_lines();
    int state;
    addr_t held;
    foreach (injections[i])
      if (injections[i].array == ARR_DATA && inj_open(i)
          && !tag_open(injections[i].bank, injections[i].set, injections[i].way)) begin
        tag_of_way(injections[i].bank, injections[i].set, injections[i].way, state, held);
        if (state == ST_I || held != injections[i].addr) begin
          injections[i].overwritten = 1;
          left_count++;
          if (injections[i].pend >= 0) err_model.resolve_clean(injections[i].pend, "left with its line unread");
        end
      end
  endtask

  // Once traffic has stopped, release payload errors of WRITE_BACKs whose data was dropped, and give every open
  // shadow-tag error a sampled access of its core, which reads the row
  task automatic close_new_arrays();
    int count;
    count = 0;
    foreach (injections[i])
      if (injections[i].array == ARR_PAYLOAD && inj_open(i) && !injections[i].must_log) begin
        injections[i].overwritten = 1;
        payload_unapplied++;
        if (injections[i].pend >= 0) err_model.resolve_clean(injections[i].pend, "was left in dropped WRITE_BACK data");
      end
    foreach (injections[i])
      if (injections[i].array == ARR_SHADOW && inj_open(i)) begin
        load(injections[i].word, make_addr(injections[i].bank, injections[i].set, 900 + count));
        count++;
      end
    if (count > 0) lt_tb_steps::wait_idle();
    $display("[%0d] %0d payload errors left in dropped WRITE_BACK data, %0d shadow-tag rows read once more", cycle,
             payload_unapplied, count);
  endtask

  // Compare every CE_COUNT with the correctable events logged for its bank and way
  task automatic check_ce_counts();
    logic [31:0] value;
    int count;
    int want;
    for (int b = 0; b < NUM_BANKS; b++)
      for (int g = 0; g < (NUM_WAYS + 3) / 4; g++) begin
        lt_tb_steps::reg_read(REG_CE_COUNT_BASE + CE_COUNT_BANK_STRIDE * b + 4 * g, value);
        for (int i = 0; i < 4 && 4 * g + i < NUM_WAYS; i++) begin
          count = int'(value[8*i +: 8]);
          want = (ce_tally[b][4*g+i] > 255) ? 255 : ce_tally[b][4*g+i];
          if (log_overflows == 0 && count != want)
            fail($sformatf("CE_COUNT of bank %0d way %0d is %0d, the log gave %0d correctable events", b, 4 * g + i,
                           count, want));
          else if (log_overflows > 0 && count < want)
            fail($sformatf("CE_COUNT of bank %0d way %0d is %0d, below the %0d correctable events logged", b, 4 * g + i,
                           count, want));
        end
      end
  endtask
