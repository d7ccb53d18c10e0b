// Home node model state and behaviour

typedef enum int {
  K_READ_SHARED,
  K_READ_UNIQUE,
  K_WRITE_BACK,
  K_WRITE_CLEAN,
  K_PEER_READ,
  K_PEER_WRITE,
  K_PEER_READ_INV,
  K_IO_WRITE
} home_kind_t;

typedef enum int {
  PH_HEAD,
  PH_SNOOP,
  PH_FILL,
  PH_COMP_ACK,
  PH_WRITTEN,
  PH_STASH
} home_phase_t;

typedef struct {
  int kind;
  addr_t addr;
  int txn;
  longint arrived;
  int phase;
  int snoop_id;
  bit snoop_type;
  bit snoop_answered;
  bit snoop_with_data;
  bit snoop_state;
  bit stash;
  int part;
  int ticket;
  bit written;
} hop_t;

// I/O write with its stash, as asked by a test
typedef struct {
  addr_t addr;
  int part;
  int ticket;
} io_req_t;

// Last stash of a line: partition, snoop ID, cycles sent on FSNP and answered (-1 until then)
typedef struct {
  int part;
  int id;
  longint cycle;
  longint answered;
} stash_rec_t;

typedef struct {
  int seq;
  int txn;
  bit resp;
  int next_beat;
  line_t data;
  lpoison_t poison;
} fill_t;

typedef struct {
  line_t data;
  lpoison_t poison;
  int beats;
} dn_buf_t;

class lt_home_core;

  // Port values of the current cycle
  logic fab_req_valid;
  logic fab_req_ready;
  logic [FREQ_OP_W-1:0] fab_req_opcode;
  logic [FTXN_W-1:0] fab_req_txn_id;
  addr_t fab_req_addr;
  logic fab_srsp_kind;
  logic [FSRSP_ID_W-1:0] fab_srsp_id;
  logic fab_srsp_state;
  logic fab_srsp_data;
  logic fab_dn_kind;
  logic [FSRSP_ID_W-1:0] fab_dn_id;
  logic fab_dn_beat;
  logic [BEAT_W-1:0] fab_dn_data;
  logic [BEAT_WORDS-1:0] fab_dn_poison;

  line_t mem[addr_t];
  lpoison_t mem_poison[addr_t];
  hop_t ops[int];
  int line_q[addr_t][$];
  int next_seq;
  fill_t fill_q[$];
  int comp_q[$];
  hop_t snoop_q[$];
  int snoop_op[int];
  dn_buf_t write_buf[int];
  dn_buf_t snoop_buf[int];
  int write_txn_seq[int];
  int next_snoop;
  int peer_open;
  int dn_mid;
  int up_fill;
  bit up_has_comp;
  int ack_delay;
  bit connected;
  longint reads_accepted;
  longint snoops_sent;
  longint writebacks_accepted;
  int freq_wait;
  int freq_wait_longest;
  int snoops_since_fill[addr_t];

  // I/O agent and stashes
  io_req_t io_q[$];
  int next_ticket;
  bit io_done[int];
  longint io_writes;
  longint stashes_sent[MAX_CORES];
  longint stash_answers;
  longint stash_answer_longest;
  longint stashes_lost;
  longint stash_reads;
  stash_rec_t stash_last[addr_t];
  logic [MAX_CORES-1:0] stash_unread[addr_t];
  longint snoop_xfer[int];
  longint snoop_excused[int];
  bit stash_late[int];

  function string kname(int kind);
    case (kind)
      K_READ_SHARED: return "READ_SHARED";
      K_READ_UNIQUE: return "READ_UNIQUE";
      K_WRITE_BACK: return "WRITE_BACK";
      K_WRITE_CLEAN: return "WRITE_CLEAN";
      K_PEER_READ: return "peer read";
      K_PEER_WRITE: return "peer write";
      K_IO_WRITE: return "I/O write";
      default: return "peer read for ownership";
    endcase
  endfunction

  // Report a duty of the home node that the model itself is about to break
  function void duty_error(int duty, string msg);
    fail($sformatf("home model breaks home-node duty %0d: %s", duty, msg));
    $error("home-node duty %0d broken by the home model at cycle %0d", duty, cycle);
  endfunction

  // Report an answer of the L2 that the model does not expect
  function void answer_error(string msg);
    fail($sformatf("home model: %s", msg));
    $error("unexpected snoop answer at cycle %0d", cycle);
  endfunction

  // Tell whether a READ_SHARED or READ_UNIQUE of the line is offered on FREQ and not yet taken
  function bit read_waits(addr_t a);
    return connected && fab_req_valid === 1'b1 && fab_req_ready !== 1'b1 && fab_req_addr == a
           && (fab_req_opcode == FOP_READ_SHARED || fab_req_opcode == FOP_READ_UNIQUE);
  endfunction

  // Check that a step of a transaction may go now, at the head of its line with nothing else on the line open, and
  // that a new transaction does not start while a read of the line waits on FREQ
  function void check_start(int seq, string what, bit starts);
    addr_t a;
    a = ops[seq].addr;
    if (starts && read_waits(a)) duty_error(10, $sformatf("%s of line %h while a read of it waits on FREQ", what, a));
    if (!line_q.exists(a) || line_q[a][0] != seq)
      duty_error(1, $sformatf("%s of line %h starts behind another transaction of the line", what, a));
    foreach (line_q[a][i])
      if (line_q[a][i] != seq && ops[line_q[a][i]].phase != PH_HEAD)
        duty_error(1, $sformatf("%s of line %h starts while a %s of the line is open", what, a,
                                kname(ops[line_q[a][i]].kind)));
  endfunction

  // Check a snoop against the holder list, the open fills and FREQ before it is sent
  function void check_snoop(int seq, bit snoop_type);
    addr_t a;
    int home;
    string name;
    a = ops[seq].addr;
    home = ref_model.home_of(a);
    name = snoop_type ? "SNP_INV" : "SNP_SHARED";
    check_start(seq, name, 1);
    if (home == 0) duty_error(1, $sformatf("%s of line %h, which this L2 is not listed as holding", name, a));
    foreach (line_q[a][i])
      if ((ops[line_q[a][i]].kind == K_READ_SHARED || ops[line_q[a][i]].kind == K_READ_UNIQUE)
          && (ops[line_q[a][i]].phase == PH_FILL || ops[line_q[a][i]].phase == PH_COMP_ACK))
        duty_error(2, $sformatf("%s of line %h between a fill and its COMP_ACK", name, a));
    if (snoop_type == SNP_SHARED && home != 2)
      duty_error(9, $sformatf("SNP_SHARED of line %h, which this L2 is listed as holding in S only", a));
    if (snoops_since_fill.exists(a) && snoops_since_fill[a] >= 2)
      duty_error(9, $sformatf("third snoop of line %h since its last fill to this L2", a));
  endfunction

  function line_t mem_read(addr_t a, output lpoison_t poison);
    if (!mem.exists(a)) begin
      mem[a] = init_line(a);
      mem_poison[a] = init_poison(a);
    end
    poison = mem_poison[a];
    return mem[a];
  endfunction

  function bit is_peer(int kind);
    return kind == K_PEER_READ || kind == K_PEER_WRITE || kind == K_PEER_READ_INV;
  endfunction

  function void add_op(int kind, addr_t a, int txn);
    hop_t op;
    op = '{default: '0};
    op.kind = kind;
    op.addr = a;
    op.txn = txn;
    op.arrived = cycle;
    op.phase = PH_HEAD;
    op.snoop_id = -1;
    ops[next_seq] = op;
    line_q[a].push_back(next_seq);
    if (kind == K_WRITE_BACK || kind == K_WRITE_CLEAN) write_txn_seq[txn] = next_seq;
    if (is_peer(kind)) peer_open++;
    next_seq++;
  endfunction

  function void finish_op(int seq);
    addr_t a;
    a = ops[seq].addr;
    if (is_peer(ops[seq].kind)) begin
      peer_open--;
      peer_done++;
    end
    if (ops[seq].kind == K_IO_WRITE) io_done[ops[seq].ticket] = 1;
    ops.delete(seq);
    if (line_q.exists(a)) begin
      foreach (line_q[a][i])
        if (line_q[a][i] == seq) begin
          line_q[a].delete(i);
          break;
        end
      if (line_q[a].size() == 0) line_q.delete(a);
    end
  endfunction

  // Find the oldest read of a fabric txn, still in its fill or waiting for COMP_ACK
  function int find_read(int txn, bit delivered);
    int found;
    found = -1;
    foreach (ops[seq])
      if (found < 0 && (ops[seq].kind == K_READ_SHARED || ops[seq].kind == K_READ_UNIQUE) && ops[seq].txn == txn
          && ((ops[seq].phase == PH_COMP_ACK) == delivered)) found = seq;
    return found;
  endfunction

  function int alloc_snoop_id();
    for (int i = 0; i < 256; i++) begin
      int id;
      id = (next_snoop + i) % 256;
      if (!snoop_op.exists(id) && !snoop_buf.exists(id)) begin
        next_snoop = id + 1;
        snoop_xfer.delete(id);
        snoop_excused.delete(id);
        stash_late.delete(id);
        return id;
      end
    end
    return -1;
  endfunction

  function void send_snoop(int seq, bit snoop_type);
    int id;
    id = alloc_snoop_id();
    if (id < 0) return;
    check_snoop(seq, snoop_type);
    if (!snoops_since_fill.exists(ops[seq].addr)) snoops_since_fill[ops[seq].addr] = 0;
    snoops_since_fill[ops[seq].addr]++;
    ops[seq].snoop_id = id;
    ops[seq].snoop_type = snoop_type;
    ops[seq].phase = PH_SNOOP;
    snoop_op[id] = seq;
    snoop_q.push_back(ops[seq]);
    snoops_sent++;
    log_event(snoop_type ? "SNP_INV" : "SNP_SHARED", ops[seq].addr);
    note($sformatf("home: %s line %h sends %s id %0d", kname(ops[seq].kind), ops[seq].addr,
                   snoop_type ? "SNP_INV" : "SNP_SHARED", id));
  endfunction

  // Read the line for the peer agent, and write some words for a peer write
  function void peer_finish(int seq);
    addr_t a;
    line_t value;
    lpoison_t poison;
    line_t data;
    bmask_t mask;
    a = ops[seq].addr;
    log_event("PEER", a, -1, ops[seq].kind);
    value = mem_read(a, poison);
    void'(ref_model.check(a, value, poison, cycle, cycle, $sformatf("peer %s", kname(ops[seq].kind))));
    if (ops[seq].kind == K_PEER_WRITE) begin
      data = rnd_line();
      mask = '0;
      for (int w = 0; w < LINE_WORDS; w++) if (chance(50)) mask[8*w +: 8] = 8'hff;
      if (mask == '0) mask[8*rnd(8) +: 8] = 8'hff;
      for (int b = 0; b < LINE_BYTES; b++) if (mask[b]) mem[a][8*b +: 8] = data[8*b +: 8];
      for (int w = 0; w < LINE_WORDS; w++) if (mask[8*w]) mem_poison[a][w] = 1'b0;
      void'(ref_model.write(a, data, mask, '0, cycle, cycle));
    end
    finish_op(seq);
  endfunction

  // Queue an I/O write and stash of a line, and return its ticket
  function int io_request(addr_t a, int part);
    io_req_t req;
    req.addr = a;
    req.part = part;
    req.ticket = next_ticket++;
    io_q.push_back(req);
    return req.ticket;
  endfunction

  // Write a new full line at the home node, once no cached copy is listed
  function void io_write(int seq);
    addr_t a;
    line_t data;
    a = ops[seq].addr;
    data = rnd_line();
    mem[a] = data;
    mem_poison[a] = '0;
    void'(ref_model.write(a, data, '1, '0, cycle, cycle));
    ops[seq].written = 1;
    ops[seq].phase = PH_WRITTEN;
    io_writes++;
    log_event("IO_WRITE", a, -1, ops[seq].part);
    note($sformatf("home: I/O write of line %h done", a));
  endfunction

  // Check home-node duty 11 before a stash is sent
  function void check_stash(int seq);
    addr_t a;
    a = ops[seq].addr;
    check_start(seq, "SNP_STASH", 1);
    if (ref_model.home_of(a) != 0)
      duty_error(11, $sformatf("SNP_STASH of line %h, which this L2 is listed as holding", a));
    if (!ops[seq].written) duty_error(11, $sformatf("SNP_STASH of line %h before its I/O write completed", a));
  endfunction

  function void send_stash(int seq);
    addr_t a;
    int id;
    a = ops[seq].addr;
    if (read_waits(a)) return;
    id = alloc_snoop_id();
    if (id < 0) return;
    check_stash(seq);
    ops[seq].snoop_id = id;
    ops[seq].stash = 1;
    ops[seq].snoop_answered = 0;
    ops[seq].snoop_with_data = 0;
    ops[seq].phase = PH_STASH;
    snoop_op[id] = seq;
    snoop_q.push_back(ops[seq]);
    stashes_sent[ops[seq].part]++;
    stash_last[a] = '{part: ops[seq].part, id: id, cycle: -1, answered: -1};
    if (!stash_unread.exists(a)) stash_unread[a] = '0;
    stash_unread[a][ops[seq].part] = 1'b1;
    log_event("SNP_STASH", a, -1, ops[seq].part);
    note($sformatf("home: I/O write of line %h sends SNP_STASH id %0d to partition %0d", a, id, ops[seq].part));
  endfunction

  // Advance an I/O write: invalidate this L2's copy, write memory, then stash
  function void io_step(int seq);
    addr_t a;
    int id;
    a = ops[seq].addr;
    case (ops[seq].phase)
      PH_HEAD: begin
        if (read_waits(a)) return;
        if (ref_model.home_of(a) != 0) begin
          send_snoop(seq, SNP_INV);
          return;
        end
        check_start(seq, "I/O write", 1);
        io_write(seq);
      end
      PH_SNOOP: begin
        if (!ops[seq].snoop_answered) return;
        id = ops[seq].snoop_id;
        if (ops[seq].snoop_with_data) begin
          if (!snoop_buf.exists(id) || snoop_buf[id].beats < 2) return;
          mem[a] = snoop_buf[id].data;
          mem_poison[a] = snoop_buf[id].poison;
          snoop_buf.delete(id);
        end
        snoop_op.delete(id);
        snoop_xfer.delete(id);
        snoop_excused.delete(id);
        ref_model.set_home(a, 0);
        ops[seq].snoop_id = -1;
        io_write(seq);
      end
      PH_WRITTEN: send_stash(seq);
      default: ;
    endcase
  endfunction

  // Take the answer of a stash: state I and no data, within the snoop bound
  function void take_stash_answer(int id, int seq);
    addr_t a;
    longint waited;
    a = ops[seq].addr;
    if (fab_srsp_state != FSRSP_STATE_I)
      answer_error($sformatf("SNP_STASH id %0d of line %h answered S, expected I", id, a));
    if (fab_srsp_data) answer_error($sformatf("SNP_STASH id %0d of line %h answered with data", id, a));
    waited = snoop_xfer.exists(id) ? cycle - snoop_xfer[id] - snoop_excused[id] : -1;
    if (waited < 0) answer_error($sformatf("SNP_STASH id %0d of line %h answered before it was taken", id, a));
    if (waited > stash_answer_longest) stash_answer_longest = waited;
    stash_answers++;
    if (stash_last.exists(a) && stash_last[a].id == id) stash_last[a].answered = cycle;
    log_event("STASH_RESP", a, -1, ops[seq].part);
    note($sformatf("home: SNP_STASH id %0d of line %h answered after %0d cycles", id, a, waited));
    snoop_op.delete(id);
    snoop_xfer.delete(id);
    snoop_excused.delete(id);
    stash_late.delete(id);
    finish_op(seq);
  endfunction

  // Record a snoop taken on FSNP, and fail a stash left unanswered past the snoop bound
  function void snoop_taken();
    snoop_xfer[snoop_q[0].snoop_id] = cycle;
    snoop_excused[snoop_q[0].snoop_id] = 0;
    if (snoop_q[0].stash && stash_last.exists(snoop_q[0].addr) && stash_last[snoop_q[0].addr].id == snoop_q[0].snoop_id)
      stash_last[snoop_q[0].addr].cycle = cycle;
    void'(snoop_q.pop_front());
  endfunction

  // Leave out of the bound the cycles in which this home node refuses an offered FSRSP transfer
  function void srsp_refused();
    foreach (snoop_excused[id]) snoop_excused[id]++;
  endfunction

  function void check_stash_bound();
    foreach (snoop_xfer[id])
      if (snoop_op.exists(id) && ops.exists(snoop_op[id]) && ops[snoop_op[id]].stash && !stash_late.exists(id)
          && cycle - snoop_xfer[id] - snoop_excused[id] > stash_bound) begin
        stash_late[id] = 1;
        fail($sformatf("SNP_STASH id %0d of line %h not answered within %0d cycles", id, ops[snoop_op[id]].addr,
                       stash_bound));
      end
  endfunction

  // Advance the transaction at the head of one line
  function void step_line(addr_t a);
    int seq;
    int home;
    line_t value;
    lpoison_t poison;
    fill_t fill;
    seq = line_q[a][0];
    home = ref_model.home_of(a);
    case (ops[seq].kind)
      K_READ_SHARED, K_READ_UNIQUE: begin
        if (ops[seq].phase != PH_HEAD || cycle < ops[seq].arrived + home_rt - 2 || fill_hold.exists(a)) return;
        if (home != 0) note($sformatf("home: read of line %h from a listed holder, taken as a silent drop", a));
        check_start(seq, "fill", 0);
        snoops_since_fill[a] = 0;
        value = mem_read(a, poison);
        fill.seq = seq;
        fill.txn = ops[seq].txn;
        fill.resp = (ops[seq].kind == K_READ_UNIQUE) ? FUP_DATA_E : (chance(home_grant_e) ? FUP_DATA_E : FUP_DATA_S);
        fill.next_beat = 0;
        fill.data = value;
        fill.poison = poison;
        fill_q.push_back(fill);
        ref_model.set_home(a, fill.resp ? 2 : 1);
        ops[seq].phase = PH_FILL;
      end
      K_WRITE_BACK, K_WRITE_CLEAN: begin
        if (!write_buf.exists(ops[seq].txn) || write_buf[ops[seq].txn].beats < 2) return;
        if (cycle < ops[seq].arrived + home_comp_delay || comp_hold.exists(a)) return;
        check_start(seq, "COMP", 0);
        if (home == 2) begin
          mem[a] = write_buf[ops[seq].txn].data;
          mem_poison[a] = write_buf[ops[seq].txn].poison;
          if (ops[seq].kind == K_WRITE_BACK) ref_model.set_home(a, 0);
        end else begin
          note($sformatf("home: %s of line %h from a non-owner, data dropped", kname(ops[seq].kind), a));
        end
        write_buf.delete(ops[seq].txn);
        log_event("COMP", a, -1, home == 2);
        comp_q.push_back(ops[seq].txn);
        write_txn_seq.delete(ops[seq].txn);
        finish_op(seq);
      end
      K_IO_WRITE: io_step(seq);
      default: begin
        if (ops[seq].phase == PH_HEAD) begin
          // Start no peer transaction of a line whose read waits on FREQ, and snoop only to take a permission away
          if (cycle < ops[seq].arrived + 4 + peer_snoop_delay || read_waits(a)) return;
          if (ops[seq].kind == K_PEER_READ && home == 2) send_snoop(seq, SNP_SHARED);
          else if (ops[seq].kind == K_PEER_READ && home == 1 && chance(peer_read_snoop_pct)) send_snoop(seq, SNP_INV);
          else if (ops[seq].kind != K_PEER_READ && home != 0) send_snoop(seq, SNP_INV);
          else begin
            check_start(seq, kname(ops[seq].kind), 1);
            peer_finish(seq);
          end
        end else if (ops[seq].phase == PH_SNOOP && ops[seq].snoop_answered) begin
          int id;
          id = ops[seq].snoop_id;
          if (ops[seq].snoop_with_data) begin
            if (!snoop_buf.exists(id) || snoop_buf[id].beats < 2) return;
            mem[a] = snoop_buf[id].data;
            mem_poison[a] = snoop_buf[id].poison;
            snoop_buf.delete(id);
          end
          snoop_op.delete(id);
          if (ops[seq].snoop_type == SNP_INV || ops[seq].snoop_state == FSRSP_STATE_I) ref_model.set_home(a, 0);
          else ref_model.set_home(a, 1);
          peer_finish(seq);
        end
      end
    endcase
  endfunction

  // Drop every transaction with this L2 and forget it as a holder
  function void disconnect();
    int seqs[$];
    lpoison_t poison;
    line_t value;
    foreach (ops[seq]) seqs.push_back(seq);
    foreach (seqs[i]) if (ops[seqs[i]].kind < K_PEER_READ) finish_op(seqs[i]);
    fill_q.delete();
    comp_q.delete();
    snoop_q.delete();
    write_buf.delete();
    snoop_buf.delete();
    write_txn_seq.delete();
    dn_mid = -1;
    up_fill = -1;
    up_has_comp = 0;
    ref_model.home_state.delete();
    snoops_since_fill.delete();

    // Resynchronize the reference model, since L2 and L1 contents are lost
    foreach (ref_model.hist[a]) begin
      value = mem_read(a, poison);
      ref_model.resync(a, value, poison);
    end

    // Count open snoops as answered I without data, and stashes as lost
    seqs.delete();
    foreach (ops[seq]) if (ops[seq].phase == PH_SNOOP || ops[seq].phase == PH_STASH) seqs.push_back(seq);
    foreach (seqs[i]) begin
      if (ops[seqs[i]].kind == K_IO_WRITE && ops[seqs[i]].phase == PH_STASH) begin
        stashes_lost++;
        finish_op(seqs[i]);
        continue;
      end
      ops[seqs[i]].phase = PH_HEAD;
      ops[seqs[i]].snoop_id = -1;
      if (ops[seqs[i]].kind == K_IO_WRITE) io_write(seqs[i]);
      else peer_finish(seqs[i]);
    end
    snoop_op.delete();
    snoop_xfer.delete();
    snoop_excused.delete();
    stash_late.delete();
    stash_unread.delete();
    foreach (stash_installs[i]) if (stash_installs[i].ack_cycle < 0) stash_installs[i].looked = 1;
    note("home: this L2 disconnected, its transactions dropped");
  endfunction

  // Serve a peer transaction on the line before the L2 request that just arrived
  function void peer_first(addr_t a);
    int seq;
    int pos;
    if (!snoop_first.exists(a)) return;
    add_op(snoop_first[a] == 1 ? K_PEER_WRITE : snoop_first[a] == 2 ? K_PEER_READ : K_PEER_READ_INV, a, 0);
    seq = line_q[a].pop_back();
    pos = line_q[a].size() - 1;
    line_q[a].insert(pos, seq);
    snoop_first.delete(a);
  endfunction

  function void take_request();
    int txn;
    addr_t a;
    txn = int'(fab_req_txn_id);
    a = fab_req_addr;
    log_event(fab_req_opcode == FOP_READ_SHARED ? "READ_SHARED" : fab_req_opcode == FOP_READ_UNIQUE ? "READ_UNIQUE" :
              fab_req_opcode == FOP_WRITE_BACK ? "WRITE_BACK" : "WRITE_CLEAN", a);
    if (!connected) fail($sformatf("FREQ transfer while the port is not connected (line %h)", a));
    ref_model.on_fabric_request(int'(fab_req_opcode), a);
    case (fab_req_opcode)
      FOP_READ_SHARED, FOP_READ_UNIQUE: begin
        if (find_read(txn, 0) >= 0)
          fail($sformatf("fabric txn %h reused before its fill ended", txn));
        add_op((fab_req_opcode == FOP_READ_SHARED) ? K_READ_SHARED : K_READ_UNIQUE, a, txn);
        reads_accepted++;
        if (stash_unread.exists(a)) begin
          if (fab_req_opcode == FOP_READ_SHARED) begin
            stash_reads++;
            stash_install_open(a, stash_unread[a], next_seq - 1);
          end
          stash_unread.delete(a);
        end
      end
      default: begin
        if (write_txn_seq.exists(txn)) fail($sformatf("fabric txn %h reused before its COMP", txn));
        if (fab_req_opcode == FOP_WRITE_BACK) writebacks_accepted++;
        add_op((fab_req_opcode == FOP_WRITE_BACK) ? K_WRITE_BACK : K_WRITE_CLEAN, a, txn);
      end
    endcase
    note($sformatf("home: FREQ %s txn %h line %h, %0d transactions on the line", kname(ops[next_seq-1].kind), txn, a,
                   line_q[a].size()));
    peer_first(a);
  endfunction

  function void take_snoop_response();
    int id;
    int seq;
    id = int'(fab_srsp_id);
    if (fab_srsp_kind == FSRSP_COMP_ACK) begin
      int txn;
      txn = id & 8'h7f;
      seq = find_read(txn, 1);
      if (seq < 0) begin
        fail($sformatf("COMP_ACK for fabric txn %h, which has no delivered fill", txn));
        return;
      end
      log_event("COMP_ACK", ops[seq].addr);
      stash_install_acked(seq);
      finish_op(seq);
      return;
    end
    if (!snoop_op.exists(id) || !ops.exists(snoop_op[id])) begin
      answer_error($sformatf("snoop response for snoop id %0d, which is not open", id));
      return;
    end
    seq = snoop_op[id];
    if (ops[seq].stash) begin
      take_stash_answer(id, seq);
      return;
    end
    if (ops[seq].snoop_answered) answer_error($sformatf("second response to snoop id %0d", id));
    if (ops[seq].snoop_type == SNP_INV && fab_srsp_state != FSRSP_STATE_I)
      answer_error($sformatf("SNP_INV id %0d of line %h answered S", id, ops[seq].addr));
    if (fab_srsp_data && ref_model.home_of(ops[seq].addr) != 2)
      answer_error($sformatf("snoop id %0d of line %h answered with data, but this L2 is not listed as its owner", id,
                             ops[seq].addr));
    log_event("SNP_RESP", ops[seq].addr, -1, {fab_srsp_data, fab_srsp_state});
    ops[seq].snoop_answered = 1;
    ops[seq].snoop_with_data = fab_srsp_data;
    ops[seq].snoop_state = fab_srsp_state;
    ref_model.on_snoop_response(ops[seq].snoop_type, ops[seq].addr);
    if (!fab_srsp_data && snoop_buf.exists(id))
      answer_error($sformatf("snoop id %0d answered without data after data was sent", id));
  endfunction

  function void take_down_data();
    int id;
    id = int'(fab_dn_id);
    if (dn_mid >= 0 && (fab_dn_beat != 1'b1 || id != dn_mid))
      fail($sformatf("FDAT_DN beat 0 of id %0d not followed by its beat 1", dn_mid));
    dn_mid = (fab_dn_beat == 1'b0) ? id : -1;
    if (fab_dn_kind == FDN_WRITE_DATA) begin
      if (!write_txn_seq.exists(id & 8'h7f)) begin
        fail($sformatf("write data for fabric txn %h, which has no WRITE_BACK or WRITE_CLEAN", id));
        return;
      end
      id = id & 8'h7f;
      if (!write_buf.exists(id)) write_buf[id] = '{default: '0};
      write_buf[id].data[256*fab_dn_beat +: 256] = fab_dn_data;
      write_buf[id].poison[4*fab_dn_beat +: 4] = fab_dn_poison;
      write_buf[id].beats++;
    end else begin
      if (!snoop_op.exists(id)) begin
        answer_error($sformatf("snoop data for snoop id %0d, which is not open", id));
        return;
      end
      if (ops[snoop_op[id]].stash) begin
        answer_error($sformatf("snoop data for SNP_STASH id %0d", id));
        return;
      end
      if (ops[snoop_op[id]].snoop_answered && !ops[snoop_op[id]].snoop_with_data)
        answer_error($sformatf("snoop data for snoop id %0d, answered without data", id));
      if (ref_model.home_of(ops[snoop_op[id]].addr) != 2)
        answer_error($sformatf("snoop data for snoop id %0d of line %h, which this L2 is not listed as owning", id,
                               ops[snoop_op[id]].addr));
      if (!snoop_buf.exists(id)) snoop_buf[id] = '{default: '0};
      snoop_buf[id].data[256*fab_dn_beat +: 256] = fab_dn_data;
      snoop_buf[id].poison[4*fab_dn_beat +: 4] = fab_dn_poison;
      snoop_buf[id].beats++;
    end
  endfunction

  function void dump();
    $display("  home node: %0d transactions open, %0d fill beats and %0d COMPs queued, %0d snoops queued, %0d stashes answered",
             ops.size(), fill_q.size(), comp_q.size(), snoop_q.size(), stash_answers);
    foreach (ops[seq])
      $display("    %s line %h txn %h since cycle %0d, phase %0d, snoop %0d answered %0d", kname(ops[seq].kind),
               ops[seq].addr, ops[seq].txn, ops[seq].arrived, ops[seq].phase, ops[seq].snoop_id, ops[seq].snoop_answered);
  endfunction


  function new();
    dn_mid = -1;
    up_fill = -1;
  endfunction

  // Retire a fill beat or COMP taken by the L2
  function void up_taken(bit data_valid, bit comp_valid);
    if (data_valid) begin
      fill_beats++;
      if (fill_q[up_fill].next_beat == 1) begin
        log_event("FILL", ops.exists(fill_q[up_fill].seq) ? ops[fill_q[up_fill].seq].addr : '0, -1, fill_q[up_fill].resp);
        if (ops.exists(fill_q[up_fill].seq)) begin
          ops[fill_q[up_fill].seq].phase = PH_COMP_ACK;
          ref_model.l2_filled(ops[fill_q[up_fill].seq].addr);
        end
        fill_q.delete(up_fill);
      end else begin
        fill_q[up_fill].next_beat = 1;
      end
    end
    if (comp_valid) void'(comp_q.pop_front());
    up_fill = -1;
    up_has_comp = 0;
    progress();
  endfunction

  // Start peer transactions and advance every line
  function void step();
    addr_t active[$];
    while (peer_q.size() > 0) begin
      add_op(peer_q[0].kind == PEER_READ ? K_PEER_READ : peer_q[0].kind == PEER_WRITE ? K_PEER_WRITE : K_PEER_READ_INV,
             peer_q[0].addr, 0);
      void'(peer_q.pop_front());
    end
    while (io_q.size() > 0) begin
      add_op(K_IO_WRITE, io_q[0].addr, 0);
      ops[next_seq-1].part = io_q[0].part;
      ops[next_seq-1].ticket = io_q[0].ticket;
      void'(io_q.pop_front());
    end
    check_stash_bound();
    if (peer_pool.size() > 0 && peer_open < peer_max && chance(peer_pct))
      add_op(chance(peer_write_pct) ? K_PEER_WRITE : (chance(20) ? K_PEER_READ_INV : K_PEER_READ),
             peer_pool[rnd(peer_pool.size())], 0);
    foreach (line_q[a]) active.push_back(a);
    foreach (active[i]) if (line_q.exists(active[i])) step_line(active[i]);
  endfunction

  // Choose the next FDAT_UP transfer
  function void choose_up();
    up_fill = -1;
    if (fill_q.size() > 0 && connected) begin
      up_fill = 0;
      if (home_interleave != 0 && fill_q.size() > 1 && chance(30)) up_fill = rnd((fill_q.size() < 3) ? fill_q.size() : 3);
    end
    up_has_comp = (comp_q.size() > 0) && connected;
    home_busy = ops.size() + fill_q.size() + comp_q.size() + snoop_q.size();
    if (dump_now) dump();
  endfunction
endclass
