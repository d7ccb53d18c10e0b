// L1 model state and behaviour

typedef struct {
  logic [REQ_OP_W-1:0] opcode;
  logic [TXN_W-1:0] txn;
  addr_t addr;
  logic beat;
  logic [BEAT_W-1:0] data;
  logic [BEAT_BYTES-1:0] mask;
  logic [BEAT_WORDS-1:0] poison;
  bit last;
} req_xfer_t;

typedef struct {
  logic [PRB_ID_W-1:0] id;
  logic [STATE_W-1:0] state;
  logic beat;
  logic [BEAT_W-1:0] data;
  logic [BEAT_WORDS-1:0] poison;
  longint due;
} pack_xfer_t;

typedef struct {
  bit busy;
  logic [REQ_OP_W-1:0] opcode;
  addr_t addr;
  longint issued;
  bit sent;
  int set;
  int way;
  bit store;
  line_t store_data;
  bmask_t store_mask;
  bit got_beat0;
  line_t data;
  lpoison_t poison;
  bit grant;
  longint first_beat;
  int read_id;
  int write_id;
  line_t wb_data;
  lpoison_t wb_poison;
  bit wb_given;
} txn_t;

class lt_l1_core;
  int core;

  // Port values of the current cycle
  logic [TXN_W-1:0] rsp_txn_id;
  logic rsp_grant;
  logic rsp_beat;
  logic [BEAT_W-1:0] rsp_data;
  logic [BEAT_WORDS-1:0] rsp_poison;
  logic [TXN_W-1:0] rsp_ack_txn_id;
  logic prb_type;
  logic [PRB_ID_W-1:0] prb_id;
  addr_t prb_addr;


  // L1 arrays
  int state_array[L1_MAX_SETS][L1_MAX_WAYS];
  bit pending[L1_MAX_SETS][L1_MAX_WAYS];
  addr_t tag_array[L1_MAX_SETS][L1_MAX_WAYS];
  line_t data_array[L1_MAX_SETS][L1_MAX_WAYS];
  lpoison_t poison_array[L1_MAX_SETS][L1_MAX_WAYS];

  txn_t txns[NUM_TXN];
  req_xfer_t req_q[$];
  pack_xfer_t pack_q[$];
  addr_t pack_addr_q[$];
  logic [BEAT_WORDS-1:0] pack_low_poison;
  int mid_txn;
  int wait_cycles;
  int outstanding;
  longint hit_count;
  longint miss_count;

  function string opname(logic [REQ_OP_W-1:0] opcode);
    case (opcode)
      OP_RD_SHARED: return "RD_SHARED";
      OP_RD_UNIQUE: return "RD_UNIQUE";
      OP_UPGRADE: return "UPGRADE";
      OP_WRITE_BACK: return "WRITE_BACK";
      OP_EVICT: return "EVICT";
      OP_WRITE_PARTIAL: return "WRITE_PARTIAL";
      default: return "RESERVED";
    endcase
  endfunction

  function int set_index(addr_t a);
    return int'(a % addr_t'(l1_sets));
  endfunction

  // Find the way of a line that is valid or being filled
  function int find_way(addr_t a);
    int s;
    s = set_index(a);
    for (int w = 0; w < l1_ways; w++)
      if ((state_array[s][w] != ST_I || pending[s][w]) && tag_array[s][w] == a) return w;
    return -1;
  endfunction

  function bit is_read(logic [REQ_OP_W-1:0] opcode);
    return opcode == OP_RD_SHARED || opcode == OP_RD_UNIQUE || opcode == OP_UPGRADE;
  endfunction

  function bit line_out(addr_t a, int kind);
    foreach (txns[t])
      if (txns[t].busy && txns[t].addr == a) begin
        if (kind == 0 && is_read(txns[t].opcode)) return 1;
        if (kind == 1 && (txns[t].opcode == OP_WRITE_BACK || txns[t].opcode == OP_EVICT)) return 1;
        if (kind == 2 && txns[t].opcode == OP_WRITE_PARTIAL) return 1;
      end
    return 0;
  endfunction

  function int free_txns();
    int count;
    count = 0;
    foreach (txns[t]) if (!txns[t].busy) count++;
    return count;
  endfunction

  function int new_txn(logic [REQ_OP_W-1:0] opcode, addr_t a);
    int start;
    int t;
    start = rnd(NUM_TXN);
    for (int i = 0; i < NUM_TXN; i++) begin
      t = (start + i) % NUM_TXN;
      if (!txns[t].busy) begin
        txns[t] = '{default: '0};
        txns[t].busy = 1;
        txns[t].opcode = opcode;
        txns[t].addr = a;
        txns[t].way = -1;
        txns[t].read_id = -1;
        txns[t].write_id = -1;
        outstanding++;
        return t;
      end
    end
    return -1;
  endfunction

  function void free_txn(int t);
    txns[t].busy = 0;
    outstanding--;
  endfunction

  function void push_req(logic [REQ_OP_W-1:0] opcode, int t, addr_t a, bit beat, logic [BEAT_W-1:0] data,
                                   logic [BEAT_BYTES-1:0] mask, logic [BEAT_WORDS-1:0] poison, bit last);
    req_xfer_t x;
    x.opcode = opcode;
    x.txn = t[TXN_W-1:0];
    x.addr = a;
    x.beat = beat;
    x.data = data;
    x.mask = mask;
    x.poison = poison;
    x.last = last;
    req_q.push_back(x);
  endfunction

  function void set_state(int s, int w, int state);
    state_array[s][w] = state;
    ref_model.set_l1(core, tag_array[s][w], state);
  endfunction

  // Store whole bytes into a line held in E or M
  function void store_line(int s, int w, line_t data, bmask_t mask);
    for (int b = 0; b < LINE_BYTES; b++)
      if (mask[b]) data_array[s][w][8*b +: 8] = data[8*b +: 8];
    for (int word = 0; word < LINE_WORDS; word++)
      if (mask[8*word +: 8] == 8'hff) poison_array[s][w][word] = 1'b0;
    set_state(s, w, ST_M);
    void'(ref_model.write(tag_array[s][w], data, mask, '0, cycle, cycle));
  endfunction

  // Give up a valid line, with WRITE_BACK, EVICT or silently
  function bit evict_way(int s, int w);
    int t;
    addr_t a;
    int mode;
    a = tag_array[s][w];
    if (line_out(a, 1)) return 0;
    if (state_array[s][w] == ST_M) begin
      t = new_txn(OP_WRITE_BACK, a);
      if (t < 0) return 0;
      txns[t].wb_data = data_array[s][w];
      txns[t].wb_poison = poison_array[s][w];
      push_req(OP_WRITE_BACK, t, a, 0, data_array[s][w][255:0], '0, poison_array[s][w][3:0], 0);
      push_req(OP_WRITE_BACK, t, a, 1, data_array[s][w][511:256], '0, poison_array[s][w][7:4], 1);
    end else begin
      mode = (evict_mode == 2) ? int'(rnd(2)) : evict_mode;
      if (mode == 1) begin
        t = new_txn(OP_EVICT, a);
        if (t < 0) return 0;
        push_req(OP_EVICT, t, a, 0, '0, '0, '0, 1);
      end
    end
    set_state(s, w, ST_I);
    return 1;
  endfunction

  // Reserve a way for a read, evicting a victim when the set is full
  function int alloc_way(addr_t a);
    int s;
    int start;
    int w;
    s = set_index(a);
    for (int i = 0; i < l1_ways; i++)
      if (state_array[s][i] == ST_I && !pending[s][i]) return i;
    start = rnd(l1_ways);
    for (int i = 0; i < l1_ways; i++) begin
      w = (start + i) % l1_ways;
      if (!pending[s][w] && state_array[s][w] != ST_I && !line_out(tag_array[s][w], 1)) begin
        if (evict_way(s, w)) return w;
        return -1;
      end
    end
    return -1;
  endfunction

  function bit start_read(logic [REQ_OP_W-1:0] opcode, addr_t a, bit store, line_t data, bmask_t mask);
    int t;
    int s;
    int w;
    if (free_txns() < 2) return 0;
    s = set_index(a);
    w = find_way(a);
    if (opcode == OP_UPGRADE) begin
      if (w < 0 || state_array[s][w] != ST_S) return 0;
    end else begin
      if (w >= 0) return 0;
      w = alloc_way(a);
      if (w < 0) return 0;
    end
    t = new_txn(opcode, a);
    txns[t].set = s;
    txns[t].way = w;
    txns[t].store = store;
    txns[t].store_data = data;
    txns[t].store_mask = mask;
    pending[s][w] = 1;
    if (opcode != OP_UPGRADE) tag_array[s][w] = a;
    push_req(opcode, t, a, 0, '0, '0, '0, 1);
    return 1;
  endfunction

  function bit start_partial(addr_t a, line_t data, bmask_t mask, lpoison_t poison);
    int t;
    bit half;
    if (find_way(a) >= 0 || line_out(a, 0) || line_out(a, 1) || free_txns() < 1) return 0;
    half = (mask[31:0] == '0);

    // Keep only the beat that goes out, since a WRITE_PARTIAL carries one beat and the model records what was sent
    if (mask[31:0] != '0 && mask[63:32] != '0) begin
      $display("[%0d] core %0d: WRITE_PARTIAL mask %h of line %h has bytes in both beats, only beat 0 is sent", cycle,
               core, mask, a);
      mask[63:32] = '0;
    end
    t = new_txn(OP_WRITE_PARTIAL, a);
    txns[t].store_data = data;
    txns[t].store_mask = mask;
    txns[t].poison = poison;
    if (half) push_req(OP_WRITE_PARTIAL, t, a, 1, data[511:256], mask[63:32], poison[7:4], 1);
    else push_req(OP_WRITE_PARTIAL, t, a, 0, data[255:0], mask[31:0], poison[3:0], 1);
    return 1;
  endfunction

  // Carry out one CPU operation, or report that it must wait
  function bit try_op(cmd_t cmd);
    int w;
    int s;
    addr_t a;
    lpoison_t poison;
    a = cmd.addr;
    s = set_index(a);
    w = find_way(a);
    if (line_out(a, 2) && cmd.kind != CMD_PARTIAL && cmd.kind != CMD_WAIT) return 0;
    case (cmd.kind)
      CMD_LOAD: begin
        if (w >= 0 && state_array[s][w] != ST_I) begin
          hit_count++;
          if (check_hits != 0) void'(ref_model.check(a, data_array[s][w], poison_array[s][w], cycle, cycle,
                                                $sformatf("core %0d L1 copy in %s", core, sname(state_array[s][w]))));
          return 1;
        end
        if (line_out(a, 0)) return 0;
        miss_count++;
        return start_read(OP_RD_SHARED, a, 0, '0, '0);
      end
      CMD_STORE, CMD_RD_UNIQUE, CMD_UPGRADE: begin
        if (w >= 0 && !pending[s][w] && (state_array[s][w] == ST_E || state_array[s][w] == ST_M)) begin
          if (cmd.kind != CMD_STORE) return 1;
          store_line(s, w, cmd.data, cmd.mask);
          return 1;
        end
        if (line_out(a, 0)) return 0;
        if (w >= 0 && state_array[s][w] == ST_S) return start_read(OP_UPGRADE, a, 1, cmd.data, cmd.mask);
        if (cmd.kind == CMD_UPGRADE) return 1;
        return start_read(OP_RD_UNIQUE, a, 1, cmd.data, cmd.mask);
      end
      CMD_PARTIAL: begin
        if (w >= 0) begin
          if (pending[s][w]) return 0;
          if (!evict_way(s, w)) return 0;
          return 0;
        end
        return start_partial(a, cmd.data, cmd.mask, cmd.poison);
      end
      CMD_FLUSH: begin
        if (w < 0) return 1;
        if (pending[s][w]) return 0;
        return evict_way(s, w);
      end
      default: return 1;
    endcase
  endfunction

  // Make a random CPU operation on this core's pool
  function cmd_t random_op();
    cmd_t cmd;
    int pick;
    int half;
    cmd = '{default: '0};
    cmd.addr = pool[core][rnd(pool[core].size())];
    pick = rnd(100);
    if (pick < load_pct) cmd.kind = CMD_LOAD;
    else if (pick < load_pct + partial_pct) cmd.kind = CMD_PARTIAL;
    else if (pick < 97) cmd.kind = CMD_STORE;
    else cmd.kind = CMD_FLUSH;
    cmd.data = rnd_line();
    if (cmd.kind == CMD_PARTIAL) begin
      half = rnd(2);
      cmd.mask = '0;
      for (int b = 0; b < BEAT_BYTES; b++) cmd.mask[32*half + b] = chance(40);
      if (cmd.mask == '0) cmd.mask[32*half + rnd(32)] = 1'b1;
    end else begin
      cmd.mask = '0;
      for (int word = 0; word < LINE_WORDS; word++) if (chance(50)) cmd.mask[8*word +: 8] = 8'hff;
      if (cmd.mask == '0) cmd.mask[8*rnd(8) +: 8] = 8'hff;
    end
    if (cmd.kind == CMD_STORE && pool[core].size() > 0 && chance(100 - upgrade_pct)) begin
      int s;
      int w;
      s = set_index(cmd.addr);
      w = find_way(cmd.addr);
      if (w >= 0 && state_array[s][w] == ST_S && !pending[s][w]) cmd.kind = CMD_FLUSH;
    end
    return cmd;
  endfunction

  // Take a data beat of a read response
  function void take_data();
    int t;
    t = int'(rsp_txn_id);
    if (rsp_beat == 1'b0 && mid_txn >= 0) fail($sformatf("core %0d: beat 0 of txn %0d arrived between the beats of txn %0d", core, t, mid_txn));
    if (rsp_beat == 1'b1 && mid_txn != t) fail($sformatf("core %0d: beat 1 of txn %0d arrived without its beat 0", core, t));
    if (!txns[t].busy || !is_read(txns[t].opcode) || !txns[t].sent) begin
      fail($sformatf("core %0d: data beat for txn %0d, which has no read outstanding", core, t));
      mid_txn = -1;
      return;
    end
    rsp_beats[core]++;
    if (rsp_beat == 1'b0) begin
      txns[t].data[255:0] = rsp_data;
      txns[t].poison[3:0] = rsp_poison;
      txns[t].grant = rsp_grant;
      txns[t].got_beat0 = 1;
      txns[t].first_beat = cycle;
      mid_txn = t;
      return;
    end
    mid_txn = -1;
    log_event("RSP_DATA", txns[t].addr, core, rsp_grant);
    if (rsp_grant != txns[t].grant) fail($sformatf("core %0d: txn %0d grant differs between beats", core, t));
    txns[t].data[511:256] = rsp_data;
    txns[t].poison[7:4] = rsp_poison;
    finish_read(t, 1);
  endfunction

  // Install a granted line and apply the store it was for
  function void finish_read(int t, bit with_data);
    int s;
    int w;
    addr_t a;
    a = txns[t].addr;
    s = txns[t].set;
    w = txns[t].way;
    if (txns[t].opcode != OP_RD_SHARED && txns[t].grant != GRANT_E)
      fail($sformatf("core %0d: %s of line %h granted S", core, opname(txns[t].opcode), a));
    if (with_data) begin
      void'(ref_model.check(a, txns[t].data, txns[t].poison, txns[t].issued, cycle,
                            $sformatf("core %0d %s txn %0d", core, opname(txns[t].opcode), t)));
      hit_latency_last = txns[t].first_beat - txns[t].issued;
      tag_array[s][w] = a;
      data_array[s][w] = txns[t].data;
      poison_array[s][w] = txns[t].poison;
    end else begin
      if (state_array[s][w] != ST_S)
        fail($sformatf("core %0d: UPGRADE txn %0d of line %h acked without data while the line is %s", core, t, a,
                       sname(state_array[s][w])));
      else void'(ref_model.check(a, data_array[s][w], poison_array[s][w], cycle, cycle,
                                 $sformatf("core %0d data kept by UPGRADE txn %0d", core, t)));
    end
    note($sformatf("core %0d %s txn %0d line %h granted %s %s", core, opname(txns[t].opcode), t, a,
                   txns[t].grant ? "E" : "S", with_data ? "with data" : "without data"));
    ref_model.on_grant(core, a, txns[t].grant);
    pending[s][w] = 0;
    set_state(s, w, (txns[t].grant == GRANT_E) ? ST_E : ST_S);
    if (txns[t].store) store_line(s, w, txns[t].store_data, txns[t].store_mask);
    ref_model.read_close(txns[t].read_id);
    read_sent_done(t);
    reads_done++;
    free_txn(t);
  endfunction

  function void take_ack();
    int t;
    t = int'(rsp_ack_txn_id);
    if (!txns[t].busy || !txns[t].sent) begin
      fail($sformatf("core %0d: ack for txn %0d, which is not outstanding", core, t));
      return;
    end
    log_event("RSP_ACK", txns[t].addr, core, int'(txns[t].opcode));
    note($sformatf("core %0d ack for %s txn %0d line %h", core, opname(txns[t].opcode), t, txns[t].addr));
    case (txns[t].opcode)
      OP_WRITE_BACK, OP_EVICT: begin
        if (txns[t].opcode == OP_WRITE_BACK) ref_model.l1_writeback(txns[t].addr, 0);
        free_txn(t);
      end
      OP_WRITE_PARTIAL: begin
        ref_model.l2_store(txns[t].addr, 0);
        ref_model.close_write(txns[t].addr, txns[t].write_id, cycle);
        free_txn(t);
      end
      OP_UPGRADE: begin
        txns[t].grant = GRANT_E;
        finish_read(t, 0);
      end
      default: begin
        fail($sformatf("core %0d: ack for %s txn %0d, which needs data", core, opname(txns[t].opcode), t));
        free_txn(t);
      end
    endcase
  endfunction

  // Answer a probe from the line state or from an unacknowledged write back
  function void take_probe();
    int s;
    int w;
    int prior;
    addr_t a;
    line_t data;
    lpoison_t poison;
    pack_xfer_t x;
    a = prb_addr;
    if (mid_txn >= 0 && txns[mid_txn].addr == a)
      fail($sformatf("core %0d: probe of line %h came between the beats of txn %0d", core, a, mid_txn));
    s = set_index(a);
    w = find_way(a);
    prior = ST_I;
    data = '0;
    poison = '0;
    if (w >= 0 && state_array[s][w] != ST_I) begin
      prior = state_array[s][w];
      data = data_array[s][w];
      poison = poison_array[s][w];
      if (prb_type == PRB_INVALIDATE) set_state(s, w, ST_I);
      else set_state(s, w, ST_S);
    end else begin
      // Only the first probe after a WRITE_BACK takes its data
      foreach (txns[t])
        if (txns[t].busy && txns[t].addr == a && txns[t].opcode == OP_WRITE_BACK && !txns[t].wb_given) begin
          prior = ST_M;
          data = txns[t].wb_data;
          poison = txns[t].wb_poison;
          txns[t].wb_given = 1;
        end
    end
    note($sformatf("core %0d probe %s id %h line %h: prior %s", core, prb_type ? "INV" : "DOWN", prb_id, a, sname(prior)));
    x.id = prb_id;
    x.due = cycle + pack_delay[core];
    x.state = prior[1:0];
    x.beat = 0;
    x.data = (prior == ST_M) ? data[255:0] : '0;
    x.poison = (prior == ST_M) ? poison[3:0] : '0;
    log_event("PRB", a, core, prb_type);
    log_event("PACK", a, core, prior);
    pack_addr_q.push_back(a);
    pack_q.push_back(x);
    if (prior == ST_M) begin
      x.beat = 1;
      x.data = data[511:256];
      x.poison = poison[7:4];
      pack_q.push_back(x);
    end
  endfunction

  function void req_sent(req_xfer_t x);
    int t;
    t = int'(x.txn);
    if (!x.last) return;
    if (x.opcode == OP_WRITE_BACK) begin
      ref_model.l1_writeback(x.addr, 1);
      ref_model.l1_data_given(x.addr, txns[t].wb_poison);
    end
    log_event("REQ", x.addr, core, int'(x.opcode));
    txns[t].sent = 1;
    txns[t].issued = cycle;
    if (is_read(x.opcode)) begin
      txns[t].read_id = ref_model.read_open();
      if (!l1_reads_open.exists(x.addr)) l1_reads_open[x.addr] = 0;
      l1_reads_open[x.addr]++;
    end
    if (x.opcode == OP_WRITE_PARTIAL) begin
      ref_model.l2_store(x.addr, 1);
      txns[t].write_id = ref_model.write(x.addr, txns[t].store_data, txns[t].store_mask, txns[t].poison, cycle, OPEN,
                                         core);
    end
    note($sformatf("core %0d sent %s txn %0d line %h", core, opname(x.opcode), t, x.addr));
  endfunction

  function void dump();
    $display("  core %0d: %0d requests outstanding, %0d REQ transfers and %0d PACK transfers queued, %0d commands waiting",
             core, outstanding, req_q.size(), pack_q.size(), cmd_q[core].size());
    foreach (txns[t])
      if (txns[t].busy)
        $display("    txn %0d %s line %h bank %0d %s", t, opname(txns[t].opcode), txns[t].addr, bank_of(txns[t].addr),
                 txns[t].sent ? $sformatf("accepted at cycle %0d", txns[t].issued) : "not yet accepted");
  endfunction

  // Forget a sent read in the per-line count
  function void read_sent_done(int t);
    if (txns[t].sent && is_read(txns[t].opcode) && l1_reads_open.exists(txns[t].addr)) begin
      l1_reads_open[txns[t].addr]--;
      if (l1_reads_open[txns[t].addr] <= 0) l1_reads_open.delete(txns[t].addr);
    end
  endfunction

  function void reset_model();
    foreach (txns[t]) if (txns[t].busy && txns[t].read_id >= 0) ref_model.read_close(txns[t].read_id);
    foreach (txns[t]) if (txns[t].busy) read_sent_done(t);
    for (int s = 0; s < L1_MAX_SETS; s++)
      for (int w = 0; w < L1_MAX_WAYS; w++) begin
        state_array[s][w] = ST_I;
        pending[s][w] = 0;
      end
    foreach (txns[t]) txns[t].busy = 0;
    req_q.delete();
    pack_q.delete();
    pack_addr_q.delete();
    mid_txn = -1;
    outstanding = 0;
    wait_cycles = 0;
  endfunction


  function new(int core_index);
    core = core_index;
    reset_model();
  endfunction

  // Take this cycle's transfers, RSP before PRB
  function void req_taken();
    req_sent(req_q[0]);
    void'(req_q.pop_front());
    progress();
  endfunction

  function void rsp_taken(bit data_valid, bit ack_valid);
    if (data_valid) take_data();
    if (ack_valid) take_ack();
    if (!data_valid && !ack_valid) fail($sformatf("core %0d: RSP transfer with neither data nor ack", core));
    progress();
  endfunction

  function void probe_taken();
    take_probe();
    progress();
  endfunction

  // Move the first ack queued behind an M ack between that ack's beats, which breaks L1 duty on purpose
  function bit split_pack();
    int first;
    int moved_at;
    int moved_len;
    int acks_before_first;
    int acks_before_moved;
    int acks;
    pack_xfer_t moved[$];
    addr_t moved_addr;
    first = -1;
    moved_at = -1;
    acks = 0;
    foreach (pack_q[i]) begin
      if (first < 0 && pack_q[i].state == ST_M && !pack_q[i].beat && i + 1 < pack_q.size() && pack_q[i+1].beat) begin
        first = i;
        acks_before_first = acks;
      end else if (first >= 0 && i > first + 1 && moved_at < 0 && !pack_q[i].beat) begin
        moved_at = i;
        acks_before_moved = acks;
      end
      if (pack_q[i].state != ST_M || pack_q[i].beat) acks++;
    end
    if (moved_at < 0) return 0;
    moved_len = (pack_q[moved_at].state == ST_M) ? 2 : 1;
    if (moved_at + moved_len > pack_q.size()) return 0;
    for (int k = 0; k < moved_len; k++) moved.push_back(pack_q[moved_at + k]);
    for (int k = 0; k < moved_len; k++) pack_q.delete(moved_at);
    for (int k = moved_len - 1; k >= 0; k--) pack_q.insert(first + 1, moved[k]);

    // Keep the address queue in the order the acks complete, so M data is given for its own line
    moved_addr = pack_addr_q[acks_before_moved];
    pack_addr_q.delete(acks_before_moved);
    pack_addr_q.insert(acks_before_first, moved_addr);
    note($sformatf("core %0d: %0d-beat ack of probe %h moved between the beats of the ack of probe %h", core, moved_len,
                   moved[0].id, pack_q[first].id));
    return 1;
  endfunction

  function void pack_taken();
    if (pack_q[0].beat == 1'b0) log_event("PACK_SENT", pack_addr_q[0], core, int'(pack_q[0].state));
    if (pack_q[0].beat == 1'b0) pack_low_poison = pack_q[0].poison;
    if (pack_q[0].beat == 1'b1) ref_model.l1_data_given(pack_addr_q[0], {pack_q[0].poison, pack_low_poison});
    if (pack_q[0].state != ST_M || pack_q[0].beat) void'(pack_addr_q.pop_front());
    void'(pack_q.pop_front());
    progress();
  endfunction

  // Issue CPU operations
  function void cpu_step();
    if (wait_cycles > 0) wait_cycles--;
    else if (cmd_q[core].size() > 0 && req_q.size() < 3) begin
      if (cmd_q[core][0].kind == CMD_WAIT) begin
        wait_cycles = cmd_q[core][0].delay;
        void'(cmd_q[core].pop_front());
        cmd_done[core]++;
      end else if (outstanding < l1_max_out && try_op(cmd_q[core][0])) begin
        void'(cmd_q[core].pop_front());
        cmd_done[core]++;
      end
    end else if (ops_left[core] > 0 && pool[core].size() > 0 && req_q.size() < 2 && outstanding < l1_max_out
                 && chance(issue_pct)) begin
      if (try_op(random_op())) ops_left[core]--;
    end
    l1_busy[core] = outstanding + req_q.size() + pack_q.size() + cmd_q[core].size() + (wait_cycles > 0);
    if (dump_now) dump();
  endfunction
endclass
