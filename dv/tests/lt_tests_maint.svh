// Top-level tests: maintenance, reconfiguration and reset

  // Injected transfers, one cycle each
  logic [NUM_CORES-1:0] mnt_pack_inj;
  logic [PRB_ID_W-1:0] mnt_pack_inj_id[MAX_CORES];
  logic [STATE_W-1:0] mnt_pack_inj_state[MAX_CORES];
  logic mnt_pack_inj_beat[MAX_CORES];
  logic [NUM_CORES-1:0] mnt_req_inj;
  logic mnt_up_inj;
  logic mnt_up_inj_data_valid;
  logic mnt_up_inj_resp = FUP_DATA_S;
  logic [FTXN_W-1:0] mnt_up_inj_txn;
  logic mnt_up_inj_beat;
  logic mnt_up_inj_comp_valid;
  logic [FTXN_W-1:0] mnt_up_inj_comp_txn;
  logic mnt_snp_inj;

  // Random payload on every input channel whose valid is low
  bit mnt_noise;
  logic [575:0] mnt_noise_bits;

  always @(posedge clk) begin
    if (mnt_noise)
      for (int i = 0; i < 18; i++) mnt_noise_bits[32*i +: 32] <= draw_from(STREAM_NOISE);
  end

  // Input buses seen by the block
  logic [NUM_CORES-1:0] mnt_req_valid_bus;
  logic [NUM_CORES*REQ_OP_W-1:0] mnt_req_opcode_bus;
  logic [NUM_CORES*TXN_W-1:0] mnt_req_txn_bus;
  logic [NUM_CORES*LA_W-1:0] mnt_req_addr_bus;
  logic [NUM_CORES-1:0] mnt_req_beat_bus;
  logic [NUM_CORES*BEAT_BYTES-1:0] mnt_req_mask_bus;
  logic [NUM_CORES*BEAT_WORDS-1:0] mnt_req_poison_bus;
  logic [NUM_CORES-1:0] mnt_pack_valid_bus;
  logic [NUM_CORES*PRB_ID_W-1:0] mnt_pack_id_bus;
  logic [NUM_CORES*STATE_W-1:0] mnt_pack_state_bus;
  logic [NUM_CORES-1:0] mnt_pack_beat_bus;
  logic [NUM_CORES*BEAT_WORDS-1:0] mnt_pack_poison_bus;
  logic mnt_up_valid_bus;
  logic mnt_up_data_valid_bus;
  logic mnt_up_resp_bus;
  logic [FTXN_W-1:0] mnt_up_txn_bus;
  logic mnt_up_beat_bus;
  logic [BEAT_WORDS-1:0] mnt_up_poison_bus;
  logic mnt_up_comp_valid_bus;
  logic [FTXN_W-1:0] mnt_up_comp_txn_bus;
  logic mnt_snp_valid_bus;
  logic [FSNP_TYPE_W-1:0] mnt_snp_type_bus;
  logic [SNP_ID_W-1:0] mnt_snp_id_bus;
  logic [LA_W-1:0] mnt_snp_addr_bus;

  always_comb begin
    mnt_req_valid_bus = core_req_valid | mnt_req_inj;
    mnt_req_opcode_bus = core_req_opcode;
    mnt_req_txn_bus = core_req_txn_id;
    mnt_req_addr_bus = core_req_addr;
    mnt_req_beat_bus = core_req_beat;
    mnt_req_mask_bus = core_req_byte_mask;
    mnt_req_poison_bus = core_req_poison;
    mnt_pack_valid_bus = core_pack_valid | mnt_pack_inj;
    mnt_pack_id_bus = core_pack_id;
    mnt_pack_state_bus = core_pack_state;
    mnt_pack_beat_bus = core_pack_beat;
    mnt_pack_poison_bus = core_pack_poison;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (mnt_req_inj[c]) begin
        mnt_req_opcode_bus[c*REQ_OP_W +: REQ_OP_W] = OP_RD_SHARED;
        mnt_req_txn_bus[c*TXN_W +: TXN_W] = TXN_W'(c);
        mnt_req_addr_bus[c*LA_W +: LA_W] = '0;
        mnt_req_beat_bus[c] = 1'b0;
      end else if (mnt_noise && !core_req_valid[c]) begin
        mnt_req_opcode_bus[c*REQ_OP_W +: REQ_OP_W] = mnt_noise_bits[8*c +: REQ_OP_W];
        mnt_req_txn_bus[c*TXN_W +: TXN_W] = mnt_noise_bits[64 + 8*c +: TXN_W];
        mnt_req_addr_bus[c*LA_W +: LA_W] = mnt_noise_bits[128 + 8*c +: LA_W];
        mnt_req_beat_bus[c] = mnt_noise_bits[200 + c];
        mnt_req_mask_bus[c*BEAT_BYTES +: BEAT_BYTES] = mnt_noise_bits[210 + c +: BEAT_BYTES];
        mnt_req_poison_bus[c*BEAT_WORDS +: BEAT_WORDS] = mnt_noise_bits[250 + c +: BEAT_WORDS];
      end
      if (mnt_pack_inj[c]) begin
        mnt_pack_id_bus[c*PRB_ID_W +: PRB_ID_W] = mnt_pack_inj_id[c];
        mnt_pack_state_bus[c*STATE_W +: STATE_W] = mnt_pack_inj_state[c];
        mnt_pack_beat_bus[c] = mnt_pack_inj_beat[c];
        mnt_pack_poison_bus[c*BEAT_WORDS +: BEAT_WORDS] = '0;
      end else if (mnt_noise && !core_pack_valid[c]) begin
        mnt_pack_id_bus[c*PRB_ID_W +: PRB_ID_W] = mnt_noise_bits[300 + 8*c +: PRB_ID_W];
        mnt_pack_state_bus[c*STATE_W +: STATE_W] = mnt_noise_bits[370 + 2*c +: STATE_W];
        mnt_pack_beat_bus[c] = mnt_noise_bits[390 + c];
        mnt_pack_poison_bus[c*BEAT_WORDS +: BEAT_WORDS] = mnt_noise_bits[400 + 4*c +: BEAT_WORDS];
      end
    end
    mnt_up_valid_bus = fab_up_valid | mnt_up_inj;
    mnt_up_data_valid_bus = fab_up_data_valid;
    mnt_up_resp_bus = fab_up_resp;
    mnt_up_txn_bus = fab_up_txn_id;
    mnt_up_beat_bus = fab_up_beat;
    mnt_up_poison_bus = fab_up_poison;
    mnt_up_comp_valid_bus = fab_up_comp_valid;
    mnt_up_comp_txn_bus = fab_up_comp_txn_id;
    if (mnt_up_inj) begin
      mnt_up_data_valid_bus = mnt_up_inj_data_valid;
      mnt_up_resp_bus = mnt_up_inj_resp;
      mnt_up_txn_bus = mnt_up_inj_txn;
      mnt_up_beat_bus = mnt_up_inj_beat;
      mnt_up_poison_bus = '0;
      mnt_up_comp_valid_bus = mnt_up_inj_comp_valid;
      mnt_up_comp_txn_bus = mnt_up_inj_comp_txn;
    end else if (mnt_noise && !fab_up_valid) begin
      mnt_up_data_valid_bus = mnt_noise_bits[440];
      mnt_up_resp_bus = mnt_noise_bits[441];
      mnt_up_txn_bus = mnt_noise_bits[442 +: FTXN_W];
      mnt_up_beat_bus = mnt_noise_bits[450];
      mnt_up_poison_bus = mnt_noise_bits[451 +: BEAT_WORDS];
      mnt_up_comp_valid_bus = mnt_noise_bits[456];
      mnt_up_comp_txn_bus = mnt_noise_bits[457 +: FTXN_W];
    end
    mnt_snp_valid_bus = fab_snp_valid | mnt_snp_inj;
    mnt_snp_type_bus = fab_snp_type;
    mnt_snp_id_bus = fab_snp_id;
    mnt_snp_addr_bus = fab_snp_addr;
    if (mnt_noise && !fab_snp_valid) begin
      mnt_snp_type_bus = {1'b0, mnt_noise_bits[470]};
      mnt_snp_id_bus = mnt_noise_bits[471 +: SNP_ID_W];
      mnt_snp_addr_bus = mnt_noise_bits[480 +: LA_W];
    end
  end

  // Drive the block's inputs through the multiplexers above
  task automatic mnt_take_inputs();
    mnt_req_inj = '0;
    mnt_pack_inj = '0;
    mnt_up_inj = 1'b0;
    mnt_snp_inj = 1'b0;
    force dut.core_req_valid = mnt_req_valid_bus;
    force dut.core_req_opcode = mnt_req_opcode_bus;
    force dut.core_req_txn_id = mnt_req_txn_bus;
    force dut.core_req_addr = mnt_req_addr_bus;
    force dut.core_req_beat = mnt_req_beat_bus;
    force dut.core_req_byte_mask = mnt_req_mask_bus;
    force dut.core_req_poison = mnt_req_poison_bus;
    force dut.core_pack_valid = mnt_pack_valid_bus;
    force dut.core_pack_id = mnt_pack_id_bus;
    force dut.core_pack_state = mnt_pack_state_bus;
    force dut.core_pack_beat = mnt_pack_beat_bus;
    force dut.core_pack_poison = mnt_pack_poison_bus;
    force dut.fab_up_valid = mnt_up_valid_bus;
    force dut.fab_up_data_valid = mnt_up_data_valid_bus;
    force dut.fab_up_resp = mnt_up_resp_bus;
    force dut.fab_up_txn_id = mnt_up_txn_bus;
    force dut.fab_up_beat = mnt_up_beat_bus;
    force dut.fab_up_poison = mnt_up_poison_bus;
    force dut.fab_up_comp_valid = mnt_up_comp_valid_bus;
    force dut.fab_up_comp_txn_id = mnt_up_comp_txn_bus;
    force dut.fab_snp_valid = mnt_snp_valid_bus;
    force dut.fab_snp_type = mnt_snp_type_bus;
    force dut.fab_snp_id = mnt_snp_id_bus;
    force dut.fab_snp_addr = mnt_snp_addr_bus;
  endtask

  // Fabric transfers seen by the testbench, per line
  int mnt_fab_writes[addr_t];
  int mnt_fab_reads[addr_t];
  int mnt_clean_owner_writes;
  bit mnt_check_writes;
  longint mnt_last_write_cycle[addr_t];
  int mnt_last_write_op[addr_t];
  addr_t mnt_txn_addr[int];
  int mnt_txn_op[int];
  line_t mnt_dn_line[int];
  lpoison_t mnt_dn_poison[int];
  int mnt_writes_open;
  logic [PRB_ID_W-1:0] mnt_last_prb_id[MAX_CORES];
  addr_t mnt_last_prb_addr[MAX_CORES];
  addr_t mnt_prb_addr[int];
  longint mnt_txn_req_cycle[int];
  longint mnt_last_write_req[addr_t];
  longint mnt_dirtied_cycle[addr_t];

  function automatic void mnt_count(ref int counts[addr_t], input addr_t a);
    if (!counts.exists(a)) counts[a] = 0;
    counts[a]++;
  endfunction

  function automatic int mnt_get(ref int counts[addr_t], input addr_t a);
    return counts.exists(a) ? counts[a] : 0;
  endfunction

  // Flag a write of unchanged data from the owner, which means a clean line was written back
  // An L1 can store the bytes a line already holds, and its WRITE_BACK or M ack then makes the
  // line M again with data equal to memory. Such a write is flagged only when no WRITE_BACK,
  // WRITE_PARTIAL or M ack of the line came since the request of its previous write.
  always @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      addr_t a;
      int key;
      a = core_req_addr[c*LA_W +: LA_W];
      if (rst_n && core_req_valid[c] && core_req_ready[c]
          && (core_req_opcode[c*REQ_OP_W +: REQ_OP_W] == OP_WRITE_BACK
              || core_req_opcode[c*REQ_OP_W +: REQ_OP_W] == OP_WRITE_PARTIAL))
        mnt_dirtied_cycle[a] = cycle;
      key = (c << PRB_ID_W) | int'(core_prb_id[c*PRB_ID_W +: PRB_ID_W]);
      if (rst_n && core_prb_valid[c] && core_prb_ready[c]) mnt_prb_addr[key] = core_prb_addr[c*LA_W +: LA_W];
      key = (c << PRB_ID_W) | int'(core_pack_id[c*PRB_ID_W +: PRB_ID_W]);
      if (rst_n && core_pack_valid[c] && core_pack_ready[c] && core_pack_state[c*STATE_W +: STATE_W] == ST_M
          && mnt_prb_addr.exists(key))
        mnt_dirtied_cycle[mnt_prb_addr[key]] = cycle;
    end
    if (rst_n && fab_req_valid && fab_req_ready) begin
      if (fab_req_opcode == FOP_WRITE_BACK || fab_req_opcode == FOP_WRITE_CLEAN) begin
        mnt_count(mnt_fab_writes, fab_req_addr);
        mnt_txn_addr[int'(fab_req_txn_id)] = fab_req_addr;
        mnt_txn_op[int'(fab_req_txn_id)] = int'(fab_req_opcode);
        mnt_txn_req_cycle[int'(fab_req_txn_id)] = cycle;
        mnt_writes_open++;
      end else begin
        mnt_count(mnt_fab_reads, fab_req_addr);
      end
    end
    if (rst_n && fab_dn_valid && fab_dn_ready && fab_dn_kind == FDN_WRITE_DATA) begin
      int txn;
      txn = int'(fab_dn_id) & 8'h7f;
      mnt_dn_line[txn][256*fab_dn_beat +: 256] = fab_dn_data;
      mnt_dn_poison[txn][4*fab_dn_beat +: 4] = fab_dn_poison;
      if (fab_dn_beat && mnt_txn_addr.exists(txn)) begin
        addr_t a;
        bit dirtied;
        a = mnt_txn_addr[txn];
        dirtied = mnt_dirtied_cycle.exists(a) && (!mnt_last_write_req.exists(a) || mnt_dirtied_cycle[a] >= mnt_last_write_req[a]);
        if (mnt_check_writes && ref_model.home_of(a) == 2 && home.model.mem.exists(a) && home.model.mem[a] == mnt_dn_line[txn]
            && home.model.mem_poison[a] == mnt_dn_poison[txn] && !dirtied) begin
          mnt_clean_owner_writes++;
          fail($sformatf("line %h: %s (txn %h) from the owner carries the data memory already holds with no store since the previous write %s at cycle %0d",
                         a, mnt_txn_op[txn] == FOP_WRITE_BACK ? "WRITE_BACK" : "WRITE_CLEAN", txn,
                         mnt_last_write_op.exists(a) ? (mnt_last_write_op[a] == FOP_WRITE_BACK ? "WRITE_BACK" : "WRITE_CLEAN") : "none",
                         mnt_last_write_cycle.exists(a) ? mnt_last_write_cycle[a] : -1));
        end
        mnt_last_write_cycle[a] = cycle;
        mnt_last_write_op[a] = mnt_txn_op[txn];
        mnt_last_write_req[a] = mnt_txn_req_cycle[txn];
      end
    end
    if (rst_n && fab_up_valid && fab_up_ready && fab_up_comp_valid && mnt_writes_open > 0) mnt_writes_open--;
    if (!rst_n) mnt_writes_open = 0;
    for (int c = 0; c < NUM_CORES; c++)
      if (rst_n && core_prb_valid[c] && core_prb_ready[c]) begin
        mnt_last_prb_id[c] = core_prb_id[c*PRB_ID_W +: PRB_ID_W];
        mnt_last_prb_addr[c] = core_prb_addr[c*LA_W +: LA_W];
      end
  end

  // First cycles after a reset ends
  longint mnt_rise_cycle = -1;
  longint mnt_first_req_ready[MAX_CORES];
  longint mnt_first_req_xfer[MAX_CORES];
  longint mnt_first_pack_ready[MAX_CORES];
  longint mnt_first_pack_xfer[MAX_CORES];
  longint mnt_first_apb_xfer;
  longint mnt_first_connect;
  longint mnt_first_snp_xfer;
  bit mnt_reset_check;

  always @(posedge clk) begin
    if (!rst_n) begin
      mnt_rise_cycle = -1;
      for (int c = 0; c < MAX_CORES; c++) begin
        mnt_first_req_ready[c] = -1;
        mnt_first_req_xfer[c] = -1;
        mnt_first_pack_ready[c] = -1;
        mnt_first_pack_xfer[c] = -1;
      end
      mnt_first_apb_xfer = -1;
      mnt_first_connect = -1;
      mnt_first_snp_xfer = -1;

      // Nothing is accepted or sent in reset, from its first edge on
      if (mnt_reset_check) begin
        if (core_req_ready != '0 || core_pack_ready != '0 || fab_snp_ready || fab_up_ready || apb_pready)
          fail("a ready output is high at a clock edge in reset");
        if (core_rsp_valid != '0 || core_prb_valid != '0 || fab_req_valid || fab_srsp_valid || fab_dn_valid || fab_coh_req)
          fail("a valid output or fab_coh_req is high at a clock edge in reset");
      end
    end else begin
      if (mnt_rise_cycle < 0) mnt_rise_cycle = cycle;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (mnt_first_req_ready[c] < 0 && core_req_ready[c]) mnt_first_req_ready[c] = cycle;
        if (mnt_first_req_xfer[c] < 0 && dut.core_req_valid[c] && core_req_ready[c]) mnt_first_req_xfer[c] = cycle;
        if (mnt_first_pack_ready[c] < 0 && core_pack_ready[c]) mnt_first_pack_ready[c] = cycle;
        if (mnt_first_pack_xfer[c] < 0 && dut.core_pack_valid[c] && core_pack_ready[c]) mnt_first_pack_xfer[c] = cycle;
      end
      if (mnt_first_apb_xfer < 0 && apb_psel && apb_penable && apb_pready) mnt_first_apb_xfer = cycle;
      if (mnt_first_connect < 0 && fab_coh_req && fab_coh_ack) mnt_first_connect = cycle;
      if (mnt_first_snp_xfer < 0 && dut.fab_snp_valid && fab_snp_ready) mnt_first_snp_xfer = cycle;

      // The fabric port takes nothing before it is connected
      if (mnt_reset_check && !(fab_coh_req && fab_coh_ack) && (fab_snp_ready || fab_up_ready))
        fail("fab_snp_ready or fab_up_ready is high while the port is not connected");
    end
  end

  // Expect PROT_ERR_STATUS, and PROT_ERR_INFO when the status is not zero
  task automatic mnt_expect_prot(logic [31:0] status, int cause = -1, int id = 0, int core = 0, string what = "");
    logic [31:0] info;
    logic [31:0] want;
    logic [31:0] mask;
    lt_tb_steps::reg_expect(REG_PROT_ERR_STATUS, status, 32'hf);
    lt_tb_steps::reg_read(REG_PROT_ERR_INFO, info);
    if (status == 0) begin
      if (info[PROT_INFO_VALID_BIT]) fail($sformatf("%s: PROT_ERR_INFO.VALID set while PROT_ERR_STATUS is zero", what));
      return;
    end
    if (cause < 0) return;
    want = (1 << PROT_INFO_VALID_BIT) | (cause << PROT_INFO_CAUSE_LSB) | (core << PROT_INFO_CORE_LSB) | id;
    mask = (1 << PROT_INFO_VALID_BIT) | (3 << PROT_INFO_CAUSE_LSB) | 8'hff;
    if (cause == PROT_PACK_NO_ENTRY) mask |= 7 << PROT_INFO_CORE_LSB;
    if ((info & mask) != (want & mask))
      fail($sformatf("%s: PROT_ERR_INFO %h, expected %h under mask %h", what, info, want, mask));
  endtask

  // Clear every protocol error and the interrupt bit
  task automatic mnt_clear_prot();
    lt_tb_steps::reg_write(REG_PROT_ERR_STATUS, 32'hf);
    lt_tb_steps::reg_write(REG_IRQ_STATUS, 1 << IRQ_PROTOCOL);
  endtask

  // Present the armed injections for one cycle in which the targeted channels are idle
  task automatic mnt_fire(bit up, logic [MAX_CORES-1:0] packs, int limit = 5000);
    bit idle;
    int waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      idle = 1;
      if (up && (fab_up_valid || !fab_up_ready)) idle = 0;
      for (int c = 0; c < NUM_CORES; c++)
        if (packs[c] && (core_pack_valid[c] || !core_pack_ready[c])) idle = 0;
    end while (!idle && waited < limit);
    if (!idle) fail("injected transfer found no idle cycle");
    mnt_up_inj = up;
    mnt_pack_inj = packs[NUM_CORES-1:0];
    @(posedge clk);
    #1;
    mnt_up_inj = 1'b0;
    mnt_pack_inj = '0;
  endtask

  task automatic mnt_arm_up(bit data_valid, int txn, bit beat, bit comp_valid, int comp_txn);
    mnt_up_inj_data_valid = data_valid;
    mnt_up_inj_txn = FTXN_W'(txn);
    mnt_up_inj_beat = beat;
    mnt_up_inj_comp_valid = comp_valid;
    mnt_up_inj_comp_txn = FTXN_W'(comp_txn);
  endtask

  task automatic mnt_arm_pack(int core, int id, int state = ST_I, bit beat = 0);
    mnt_pack_inj_id[core] = PRB_ID_W'(id);
    mnt_pack_inj_state[core] = STATE_W'(state);
    mnt_pack_inj_beat[core] = beat;
  endtask

  // Line address with the set folded into range, so lines of one set stay distinct in small configurations
  function automatic addr_t mnt_line(int bank, int set, longint unsigned tag);
    return make_addr(bank, set % SETS_PER_BANK, tag);
  endfunction

  function automatic int mnt_ftxn(int bank, int kind, int index);
    return (bank << (FTXN_INDEX_W + 1)) | (kind << FTXN_INDEX_W) | index;
  endfunction

  // Fabric read transactions by line, from the FREQ channel
  addr_t mnt_read_addr[int];

  always @(posedge clk) begin
    if (rst_n && fab_req_valid && fab_req_ready && (fab_req_opcode == FOP_READ_SHARED || fab_req_opcode == FOP_READ_UNIQUE)) begin
      int stale[$];
      foreach (mnt_read_addr[t]) if (mnt_read_addr[t] == fab_req_addr) stale.push_back(t);
      foreach (stale[i]) mnt_read_addr.delete(stale[i]);
      mnt_read_addr[int'(fab_req_txn_id)] = fab_req_addr;
    end
  end

  function automatic int mnt_last_value(string kind, addr_t a, longint after);
    int value;
    value = -1;
    foreach (events[i])
      if (events[i].kind == kind && events[i].addr == a && events[i].cycle >= after) value = events[i].value;
    return value;
  endfunction

  // Tests are static methods, so that Verilator builds each as a function of its own instead of
  // inlining every test into the one process that calls run_test
  class lt_tests_maint extends lt_tb_steps;
    // Assert reset between clock edges and check that every valid output falls at once
    static task mnt_reset_assert();
      @(negedge clk);
      #2;
      in_reset = 1;
      rst_n = 1'b0;
      #1;
      if (core_rsp_valid != '0 || core_prb_valid != '0 || fab_req_valid || fab_srsp_valid || fab_dn_valid || fab_coh_req)
        fail($sformatf("valid outputs still high 1 ns after reset was asserted: rsp %b prb %b freq %b srsp %b dn %b coh_req %b",
                       core_rsp_valid, core_prb_valid, fab_req_valid, fab_srsp_valid, fab_dn_valid, fab_coh_req));
    endtask

    static task mnt_reset_release(int cycles);
      repeat (cycles) @(posedge clk);
      ref_model.reset_l1();
      rst_n <= 1'b1;
      @(posedge clk);
      in_reset = 0;
    endtask

    static task mnt_wait_connect();
      int waited;
      waited = 0;
      while (!(fab_coh_req && fab_coh_ack) && waited < SETS_PER_BANK + 2000) begin
        @(posedge clk);
        waited++;
      end
      if (!(fab_coh_req && fab_coh_ack)) fail($sformatf("fabric port not connected %0d cycles after reset", waited));
    endtask

    // Check that every core port and the APB port accept from the same first cycle after the sweep
    static function void mnt_check_first_cycle(bit apb_waiting, int pack_core);
      longint first;
      first = mnt_first_req_ready[0];
      if (first < 0) begin
        fail("core 0 REQ never ready after reset");
        return;
      end
      if (first - mnt_rise_cycle > SETS_PER_BANK + 32 + 2)
        fail($sformatf("REQ ready %0d cycles after reset ended, above SETS_PER_BANK + 32", first - mnt_rise_cycle));
      for (int c = 0; c < NUM_CORES; c++) begin
        if (mnt_first_req_ready[c] != first)
          fail($sformatf("core %0d REQ first ready at cycle %0d, core 0 at %0d", c, mnt_first_req_ready[c], first));
        if (mnt_first_req_xfer[c] != mnt_first_req_ready[c])
          fail($sformatf("core %0d waiting request transferred at cycle %0d, first ready at %0d", c, mnt_first_req_xfer[c],
                         mnt_first_req_ready[c]));
        if (mnt_first_pack_ready[c] != first)
          fail($sformatf("core %0d PACK first ready at cycle %0d, REQ at %0d", c, mnt_first_pack_ready[c], first));
      end
      if (pack_core >= 0 && mnt_first_pack_xfer[pack_core] != first)
        fail($sformatf("waiting PACK of core %0d transferred at cycle %0d, ports open at %0d", pack_core,
                       mnt_first_pack_xfer[pack_core], first));
      if (apb_waiting && (mnt_first_apb_xfer < first || mnt_first_apb_xfer > first + 4))
        fail($sformatf("waiting APB access completed at cycle %0d, core ports open at %0d", mnt_first_apb_xfer, first));
      $display("[%0d] reset ended at cycle %0d, ports open at %0d, connected at %0d, first snoop taken at %0d", cycle,
               mnt_rise_cycle, first, mnt_first_connect, mnt_first_snp_xfer);
    endfunction

    // Read back the values of lines from one core and check them against the reference model
    static task mnt_read_all(addr_t lines[$], int core);
      foreach (lines[i]) load(core, lines[i]);
      wait_idle();
    endtask

    // Reset tests

    // Access every port in the first cycle after the init sweep, three times
    static task test_reset_first_cycle();
      addr_t lines[MAX_CORES];
      addr_t snooped;
      logic [31:0] status;
      bit slverr;
      bit apb_done;
      mnt_take_inputs();
      reset_dut();
      mnt_reset_check = 1;
      mnt_check_writes = 1;
      for (int c = 0; c < NUM_CORES; c++) begin
        lines[c] = mnt_line(c % NUM_BANKS, 20 + c, 4);
        store(c, lines[c]);
      end
      wait_idle();
      for (int round = 0; round < 3; round++) begin
        $display("[%0d] round %0d: reset with a request, a PACK, an APB read and a snoop waiting", cycle, round);
        mnt_reset_assert();
        for (int c = 0; c < NUM_CORES; c++) load(c, lines[(c + round + 1) % NUM_CORES]);
        mnt_arm_pack(round % NUM_CORES, 7'h25 + round, ST_I, 0);
        mnt_pack_inj[round % NUM_CORES] = 1'b1;
        apb_done = 0;
        fork
          begin
            apb_read(REG_STATUS, status, slverr);
            apb_done = 1;
          end
        join_none
        while (fab_coh_ack) @(posedge clk);

        // List a line in this L2 so the home node snoops it as soon as the port connects
        snooped = mnt_line(round % NUM_BANKS, 40 + round, 9);
        ref_model.set_home(snooped, 2);
        peer(round == 1 ? PEER_READ : PEER_WRITE, snooped);
        mnt_reset_release(2 + round * 3);

        // Hold the PACK until the block takes it
        while (mnt_first_pack_xfer[round % NUM_CORES] < 0) @(posedge clk);
        #1;
        mnt_pack_inj = '0;
        while (!apb_done) @(posedge clk);
        if (slverr) fail("STATUS read in the first cycle ended with PSLVERR");
        if (!status[STATUS_INIT_DONE]) fail($sformatf("STATUS read in the first cycle after the sweep is %h, INIT_DONE clear", status));
        mnt_check_first_cycle(1, round % NUM_CORES);
        mnt_wait_connect();
        wait_idle();
        if (mnt_first_snp_xfer < 0) fail("the snoop waiting at the connect was not taken");
        mnt_expect_prot(1 << PROT_PACK_NO_ENTRY, PROT_PACK_NO_ENTRY, 7'h25 + round, round % NUM_CORES,
                        "PACK in the first cycle after reset");
        reg_expect(REG_IRQ_STATUS, 1 << IRQ_PROTOCOL, 1 << IRQ_PROTOCOL);
        mnt_clear_prot();
        mnt_expect_prot(0);
      end
      for (int c = 0; c < NUM_CORES; c++) load((c + 1) % NUM_CORES, lines[c]);
      wait_idle();
    endtask

    // Reset while a transfer waits for ready on every output channel, with inputs held valid in reset
    static task test_reset_wait_ready();
      addr_t a;
      addr_t b;
      addr_t e;
      addr_t f;
      int reader;
      int waited;
      mnt_take_inputs();
      reset_dut();
      mnt_reset_check = 1;
      mnt_check_writes = 1;
      evict_mode = 0;
      home_grant_e = 100;
      reader = NUM_CORES - 1;
      for (int round = 0; round < 3; round++) begin
        $display("[%0d] round %0d: hold every output channel", cycle, round);
        a = mnt_line(0, 30 + 4 * round, 1);
        b = mnt_line(1 % NUM_BANKS, 31 + 4 * round, 1);
        e = mnt_line(2 % NUM_BANKS, 32 + 4 * round, 1);
        f = mnt_line(3 % NUM_BANKS, 33 + 4 * round, 1);
        store(0, a);
        load(reader, b);
        flush(reader, b);
        store(0, f);
        flush(0, f);
        wait_idle();

        // Make a probe, a hit response, a fabric read and a dirty snoop answer wait
        set_backpressure(0);
        rsp_ready_pct = 80;
        rsp_hold[reader] = 1;
        store(1, a);
        load(reader, b);
        load(0, e);
        peer(PEER_WRITE, f);
        waited = 0;
        while (!(core_prb_valid[0] && core_rsp_valid[reader] && fab_req_valid && fab_srsp_valid && fab_dn_valid)
               && waited < 3000) begin
          @(posedge clk);
          waited++;
        end
        $display("[%0d] waiting: PRB %b RSP %b FREQ %b FSRSP %b FDAT_DN %b", cycle, core_prb_valid[0],
                 core_rsp_valid[reader], fab_req_valid, fab_srsp_valid, fab_dn_valid);
        if (!(core_prb_valid[0] && core_rsp_valid[reader] && fab_req_valid && fab_srsp_valid && fab_dn_valid))
          fail("the probe, the response, the fabric read and the snoop answer and data did not all wait for ready");
        wait_cycles(round * 3);

        // Reset, with every input channel valid through the reset
        mnt_reset_assert();
        mnt_req_inj = '1;
        mnt_arm_pack(0, 7'h10, ST_M, 1);
        mnt_pack_inj = '1;
        mnt_arm_up(1, mnt_ftxn(0, 0, 0), 0, 1, mnt_ftxn(0, 1, 0));
        mnt_up_inj = 1'b1;
        mnt_snp_inj = 1'b1;
        apb_psel <= 1'b1;
        apb_pwrite <= 1'b1;
        apb_paddr <= REG_IRQ_ENABLE;
        apb_pwdata <= 32'hff;
        @(posedge clk);
        apb_penable <= 1'b1;
        repeat (4 + round) @(posedge clk);
        mnt_req_inj = '0;
        mnt_pack_inj = '0;
        mnt_up_inj = 1'b0;
        mnt_snp_inj = 1'b0;
        apb_psel <= 1'b0;
        apb_penable <= 1'b0;
        apb_pwrite <= 1'b0;
        set_backpressure(80);
        rsp_hold[reader] = 0;
        mnt_reset_release(1);
        mnt_wait_connect();
        wait_idle();
        mnt_expect_prot(0, -1, 0, 0, "inputs held valid in reset");
        reg_expect(REG_IRQ_ENABLE, 0);
        load(reader, a);
        load(0, b);
        load(1, f);
        load(reader, e);
        wait_idle();
      end
    endtask

    // Reset three times in mid-traffic, with an access on every core in the first cycle after each
    static task test_reset_mid_traffic();
      int in_flight;
      mnt_take_inputs();
      reset_dut();
      mnt_reset_check = 1;
      mnt_check_writes = 1;
      log_events = 0;
      set_backpressure(70);
      for (int c = 0; c < NUM_CORES; c++) begin
        make_pool(c, 64, 16, 8);
        ops_left[c] = 100000;
      end
      peer_pool = pool[0];
      peer_pct = 5;

      // Give each partition one way, so dirty victims keep WRITE_BACKs in flight
      reg_write(REG_CTRL, 1 << CTRL_PART_EN);
      for (int p = 0; p < NUM_CORES; p++) reg_write(REG_PART_OVERRIDE_BASE + 4 * p, (1 << OVERRIDE_EN_BIT) | (1 << (p % NUM_WAYS)));
      for (int round = 0; round < 3; round++) begin
        wait_cycles(1200 + rnd(800));
        for (int waited = 0; waited < 500 && mnt_writes_open == 0; waited++) @(posedge clk);
        in_flight = mnt_writes_open;
        mnt_reset_assert();
        $display("[%0d] round %0d: reset with %0d fabric writes in flight, %0d fabric transactions open", cycle, round,
                 in_flight, home.model.ops.size());
        for (int c = 0; c < NUM_CORES; c++) begin
          cmd_q[c].delete();
          load(c, pool[c][rnd(pool[c].size())]);
        end
        mnt_reset_release(1 + rnd(10));
        while (mnt_first_req_xfer[NUM_CORES-1] < 0 && cycle < max_cycles) @(posedge clk);
        mnt_check_first_cycle(0, -1);
        mnt_wait_connect();
        reg_write(REG_CTRL, 1 << CTRL_PART_EN);
        for (int p = 0; p < NUM_CORES; p++)
          reg_write(REG_PART_OVERRIDE_BASE + 4 * p, (1 << OVERRIDE_EN_BIT) | (1 << (p % NUM_WAYS)));
      end
      drain();
      mnt_expect_prot(0, -1, 0, 0, "after resets in mid-traffic");
      for (int c = 0; c < NUM_CORES; c++) mnt_read_all(pool[c], (c + 1) % NUM_CORES);
    endtask

    // Protocol errors

    // Raise each protocol error alone, read its status and info, and clear it
    static task test_prot_err_causes();
      int txn;
      int id;
      int core;
      addr_t x;
      logic [31:0] data;
      mnt_take_inputs();
      reset_dut();
      mnt_reset_check = 1;
      mnt_check_writes = 1;
      reg_write(REG_IRQ_ENABLE, 0);

      // Fill beats and COMPs for no entry, from every bank
      for (int i = 0; i < 2 * NUM_BANKS + 4; i++) begin
        txn = (i < 2 * NUM_BANKS) ? mnt_ftxn(i % NUM_BANKS, i / NUM_BANKS, rnd(MSHRS_PER_BANK)) : rnd(128);
        $display("[%0d] fill beat for fabric transaction %h with no MSHR waiting", cycle, txn);
        mnt_arm_up(1, txn, 1'(i % 2), 0, 0);
        mnt_fire(1, '0);
        wait_cycles(20);
        mnt_expect_prot(1 << PROT_FUP_NO_ENTRY, PROT_FUP_NO_ENTRY, txn, 0, "fill beat with no MSHR");
        reg_expect(REG_IRQ_STATUS, 1 << IRQ_PROTOCOL, 1 << IRQ_PROTOCOL);
        if (irq_err) fail("irq_err high with IRQ_ENABLE zero");
        mnt_clear_prot();
        mnt_expect_prot(0);
        reg_expect(REG_IRQ_STATUS, 0, 1 << IRQ_PROTOCOL);

        txn = (i < 2 * NUM_BANKS) ? mnt_ftxn(i % NUM_BANKS, 1 - i / NUM_BANKS, rnd(WBB_ENTRIES)) : rnd(128);
        $display("[%0d] COMP for fabric transaction %h with no WBB entry waiting", cycle, txn);
        mnt_arm_up(0, 0, 0, 1, txn);
        mnt_fire(1, '0);
        wait_cycles(20);
        mnt_expect_prot(1 << PROT_COMP_NO_ENTRY, PROT_COMP_NO_ENTRY, txn, 0, "COMP with no WBB entry");
        reg_write(REG_IRQ_ENABLE, 1 << IRQ_PROTOCOL);
        wait_cycles(2);
        if (!irq_err) fail("irq_err low with IRQ_STATUS.PROTOCOL and its enable set");
        reg_write(REG_IRQ_STATUS, 1 << IRQ_PROTOCOL);
        wait_cycles(2);
        if (irq_err) fail("irq_err high after IRQ_STATUS.PROTOCOL was cleared");
        reg_write(REG_IRQ_ENABLE, 0);
        mnt_expect_prot(1 << PROT_COMP_NO_ENTRY, PROT_COMP_NO_ENTRY, txn, 0, "COMP error after the interrupt was cleared");
        reg_write(REG_PROT_ERR_STATUS, 32'h0);
        mnt_expect_prot(1 << PROT_COMP_NO_ENTRY, PROT_COMP_NO_ENTRY, txn, 0, "COMP error after writing zero");
        mnt_clear_prot();
        mnt_expect_prot(0);
      end

      // PACKs with no outstanding probe, on every core, and a beat 1 with no beat 0
      for (int i = 0; i < NUM_CORES + 2; i++) begin
        core = i % NUM_CORES;
        id = rnd(128);
        $display("[%0d] PACK id %h on core %0d with no probe outstanding%s", cycle, id, core,
                 i >= NUM_CORES ? ", beat 1 alone" : "");
        if (i >= NUM_CORES) mnt_arm_pack(core, id, ST_M, 1);
        else mnt_arm_pack(core, id, rnd(3), 0);
        mnt_fire(0, MAX_CORES'(1) << core);
        wait_cycles(20);
        mnt_expect_prot(1 << PROT_PACK_NO_ENTRY, PROT_PACK_NO_ENTRY, id, core, "PACK with no probe");
        reg_expect(REG_IRQ_STATUS, 1 << IRQ_PROTOCOL, 1 << IRQ_PROTOCOL);
        mnt_clear_prot();
        mnt_expect_prot(0);
      end

      // A PACK beat 1 for a probe that is outstanding, with no beat 0 before it
      x = mnt_line(1 % NUM_BANKS, 50, 3);
      store(0, x);
      wait_idle();
      pack_hold[0] = 1;
      load(1, x);
      wait_event("PRB", x, 0);
      id = mnt_last_prb_id[0];
      $display("[%0d] PACK beat 1 alone for outstanding probe %h on core 0", cycle, id);
      mnt_arm_pack(0, id, ST_M, 1);
      mnt_fire(0, 1);
      wait_cycles(20);
      mnt_expect_prot(1 << PROT_PACK_NO_ENTRY, PROT_PACK_NO_ENTRY, id, 0, "PACK beat 1 with no beat 0");
      pack_hold[0] = 0;
      reset_dut();
      mnt_expect_prot(0, -1, 0, 0, "after reset");

      // A PACK on a core that was not probed, then the probed core's own ack twice
      x = mnt_line(2 % NUM_BANKS, 52, 3);
      store(0, x);
      wait_idle();
      pack_hold[0] = 1;
      store(1, x);
      wait_event("PACK", x, 0);
      id = mnt_last_prb_id[0];
      for (int c = 1; c < NUM_CORES && c < 3; c++) begin
        $display("[%0d] PACK id %h on core %0d, which was not probed", cycle, id, c);
        mnt_arm_pack(c, id, ST_I, 0);
        mnt_fire(0, MAX_CORES'(1) << c);
        wait_cycles(20);
        mnt_expect_prot(1 << PROT_PACK_NO_ENTRY, PROT_PACK_NO_ENTRY, id, c, "PACK on a core that was not probed");
        mnt_clear_prot();
      end
      pack_hold[0] = 0;
      wait_idle();
      mnt_expect_prot(0, -1, 0, 0, "the probed core's own ack");
      $display("[%0d] PACK id %h on core 0 again after its ack", cycle, id);
      mnt_arm_pack(0, id, ST_I, 0);
      mnt_fire(0, 1);
      wait_cycles(20);
      mnt_expect_prot(1 << PROT_PACK_NO_ENTRY, PROT_PACK_NO_ENTRY, id, 0, "second PACK for one probe");
      mnt_clear_prot();
      load(0, x);
      wait_idle();

      // Fill beats for every MSHR of a bank while a read waits on FREQ, and COMPs for every WBB entry while its WRITE_BACK waits
      one_way(1);
      x = mnt_line(NUM_BANKS - 1, 54, 1);
      store(0, x);
      flush(0, x);
      wait_idle();
      freq_ready_pct = 0;
      load(0, mnt_line(NUM_BANKS - 1, 54, 2));
      wait_cycles(100);
      if (!fab_req_valid) fail("no fabric request waiting for ready");
      for (int index = 0; index < MSHRS_PER_BANK; index++) begin
        txn = mnt_ftxn(NUM_BANKS - 1, 0, index);
        mnt_arm_up(1, txn, 0, 0, 0);
        mnt_fire(1, '0);
        wait_cycles(20);
        mnt_expect_prot(1 << PROT_FUP_NO_ENTRY, PROT_FUP_NO_ENTRY, txn, 0, "fill beat while the read waits on FREQ");
        mnt_clear_prot();
      end
      for (int index = 0; index < WBB_ENTRIES; index++) begin
        txn = mnt_ftxn(NUM_BANKS - 1, 1, index);
        mnt_arm_up(0, 0, 0, 1, txn);
        mnt_fire(1, '0);
        wait_cycles(20);
        mnt_expect_prot(1 << PROT_COMP_NO_ENTRY, PROT_COMP_NO_ENTRY, txn, 0, "COMP while the WRITE_BACK waits on FREQ");
        mnt_clear_prot();
      end
      freq_ready_pct = 80;
      reset_dut();

      // A fill beat for a miss that has its whole fill and waits for its victim's probe ack, and COMPs while a clean
      // victim's WBB entry waits for its probe ack
      for (int variant = 0; variant < 2; variant++) begin
        addr_t victim;
        longint start;
        one_way(3);
        victim = mnt_line(NUM_BANKS - 1, 56 + variant, 2);
        x = mnt_line(NUM_BANKS - 1, 56 + variant, 1);
        if (variant == 0) store(1, victim);
        else load(1, victim);
        wait_idle();
        pack_hold[1] = 1;
        start = cycle;
        load(0, x);
        if (variant == 0) begin
          wait_event("FILL", x, -1, start);
          wait_cycles(20);
          txn = mnt_read_txn(x);

          // Repeat the grant of the real fill, so only the beat order is wrong
          mnt_up_inj_resp = 1'(event_value("FILL", x));
          for (int beat = 0; beat < 2; beat++) begin
            $display("[%0d] fill beat %0d for fabric transaction %h after its whole fill", cycle, beat, txn);
            mnt_arm_up(1, txn, 1'(beat), 0, 0);
            mnt_fire(1, '0);
            wait_cycles(20);
            mnt_expect_prot(1 << PROT_FUP_NO_ENTRY, PROT_FUP_NO_ENTRY, txn, 0, "fill beat after the whole fill");
            mnt_clear_prot();
          end
          mnt_up_inj_resp = FUP_DATA_S;
        end else begin
          wait_event("PRB", victim, 1, start);
          wait_cycles(20);
          for (int index = 0; index < WBB_ENTRIES; index++) begin
            txn = mnt_ftxn(NUM_BANKS - 1, 1, index);
            $display("[%0d] COMP for fabric transaction %h while a clean victim waits for its probe ack", cycle, txn);
            mnt_arm_up(0, 0, 0, 1, txn);
            mnt_fire(1, '0);
            wait_cycles(20);
            mnt_expect_prot(1 << PROT_COMP_NO_ENTRY, PROT_COMP_NO_ENTRY, txn, 0, "COMP while a clean victim is probed");
            mnt_clear_prot();
          end
        end
        pack_hold[1] = 0;
        wait_idle();
        mnt_expect_prot(0, -1, 0, 0, "the miss completing after the dropped transfers");
        load(1, x);
        load(0, victim);
        wait_idle();
        reset_dut();
      end

      // Fill beats out of order for an MSHR that waits for its fill
      for (int variant = 0; variant < 2; variant++) begin
        x = mnt_line(variant % NUM_BANKS, 60 + variant, 3);
        fill_hold[x] = 1;
        load(0, x);
        wait_event("READ_SHARED", x);
        wait_cycles(10);
        txn = mnt_read_txn(x);
        $display("[%0d] fill beats out of order for fabric transaction %h, variant %0d", cycle, txn, variant);
        if (variant == 0) begin
          mnt_arm_up(1, txn, 1, 0, 0);
          mnt_fire(1, '0);
        end else begin
          mnt_arm_up(1, txn, 0, 0, 0);
          mnt_fire(1, '0);
          mnt_fire(1, '0);
        end
        wait_cycles(20);
        mnt_expect_prot(1 << PROT_FUP_BAD_BEAT, PROT_FUP_BAD_BEAT, txn, 0, "fill beat out of order");
        reg_expect(REG_IRQ_STATUS, 1 << IRQ_PROTOCOL, 1 << IRQ_PROTOCOL);
        fill_hold.delete(x);
        reset_dut();
      end
    endtask

    static function int mnt_read_txn(addr_t a);
      foreach (mnt_read_addr[t]) if (mnt_read_addr[t] == a) return t;
      fail($sformatf("no fabric read seen for line %h", a));
      return 0;
    endfunction

    // Raise several protocol errors in one cycle and check which one PROT_ERR_INFO records
    static task test_prot_err_first();
      int fill_txn;
      int comp_txn;
      int ids[MAX_CORES];
      int low;
      int high;
      mnt_take_inputs();
      reset_dut();
      mnt_reset_check = 1;
      mnt_check_writes = 1;
      low = (NUM_CORES > 2) ? 1 : 0;
      high = NUM_CORES - 1;
      for (int round = 0; round < 4; round++) begin
        fill_txn = mnt_ftxn(rnd(NUM_BANKS), 0, rnd(MSHRS_PER_BANK));
        comp_txn = mnt_ftxn(rnd(NUM_BANKS), 1, rnd(WBB_ENTRIES));
        for (int c = 0; c < NUM_CORES; c++) begin
          ids[c] = rnd(128);
          mnt_arm_pack(c, ids[c], ST_I, 0);
        end

        // Fill beat, COMP and PACKs of two cores in one cycle: the fill beat is recorded
        $display("[%0d] round %0d: fill beat, COMP and PACKs of cores %0d and %0d in one cycle", cycle, round, low, high);
        mnt_arm_up(1, fill_txn, 0, 1, comp_txn);
        mnt_fire(1, (MAX_CORES'(1) << low) | (MAX_CORES'(1) << high));
        wait_cycles(20);
        mnt_expect_prot(32'h7, PROT_FUP_NO_ENTRY, fill_txn, 0, "fill beat, COMP and PACKs together");
        mnt_clear_prot();
        mnt_expect_prot(0);

        // COMP and PACKs: the COMP is recorded
        mnt_arm_up(0, 0, 0, 1, comp_txn);
        mnt_fire(1, (MAX_CORES'(1) << low) | (MAX_CORES'(1) << high));
        wait_cycles(20);
        mnt_expect_prot(32'h6, PROT_COMP_NO_ENTRY, comp_txn, 0, "COMP and PACKs together");
        mnt_clear_prot();

        // PACKs of two cores: the lowest core is recorded
        mnt_fire(0, (MAX_CORES'(1) << low) | (MAX_CORES'(1) << high));
        wait_cycles(20);
        mnt_expect_prot(32'h4, PROT_PACK_NO_ENTRY, ids[low], low, "PACKs of two cores together");
        mnt_clear_prot();

        // A later error leaves the first one recorded until the status is zero
        mnt_arm_pack(high, ids[high], ST_S, 0);
        mnt_fire(0, MAX_CORES'(1) << high);
        wait_cycles(10);
        mnt_arm_up(1, fill_txn, 1, 0, 0);
        mnt_fire(1, '0);
        wait_cycles(20);
        mnt_expect_prot(32'h5, PROT_PACK_NO_ENTRY, ids[high], high, "PACK first, fill beat later");
        reg_write(REG_PROT_ERR_STATUS, 1 << PROT_PACK_NO_ENTRY);
        mnt_expect_prot(32'h1, PROT_PACK_NO_ENTRY, ids[high], high, "first error kept while a cause stays set");
        reg_write(REG_PROT_ERR_STATUS, 1 << PROT_FUP_NO_ENTRY);
        mnt_expect_prot(0);
        mnt_arm_up(0, 0, 0, 1, comp_txn);
        mnt_fire(1, '0);
        wait_cycles(20);
        mnt_expect_prot(32'h2, PROT_COMP_NO_ENTRY, comp_txn, 0, "a new first error after the status was cleared");
        mnt_clear_prot();
        low = rnd(NUM_CORES - 1);
        high = low + 1 + rnd(NUM_CORES - 1 - low);
      end

      // Normal traffic afterwards raises no protocol error
      for (int c = 0; c < NUM_CORES; c++) begin
        make_pool(c, 32, 8, 4);
        ops_left[c] = 200;
      end
      while (ops_left[0] > 0 && cycle < max_cycles) wait_cycles(100);
      drain();
      mnt_expect_prot(0, -1, 0, 0, "traffic after the protocol errors");
    endtask

    // Random traffic with random payloads on every input channel while its valid is low
    static task test_prot_idle_fields();
      mnt_take_inputs();
      reset_dut();
      mnt_reset_check = 1;
      mnt_check_writes = 1;
      mnt_noise = 1;
      set_backpressure(70);
      for (int c = 0; c < NUM_CORES; c++) begin
        make_pool(c, 48, 4, 6);
        ops_left[c] = 800;
      end
      peer_pool = pool[0];
      peer_pct = 5;
      for (int i = 0; i < 10; i++) begin
        wait_cycles(500);
        mnt_expect_prot(0, -1, 0, 0, "payloads with valid low");
        reg_expect(REG_IRQ_STATUS, 0, 1 << IRQ_PROTOCOL);
      end
      while (ops_left[0] > 0 && cycle < max_cycles) wait_cycles(100);
      drain();
      mnt_expect_prot(0, -1, 0, 0, "payloads with valid low");
      reg_expect(REG_IRQ_STATUS, 0, 1 << IRQ_PROTOCOL);
    endtask

    // WRITE_BACK waiting in the request buffer while SNP_SHARED downgrades the line
    static task test_review2_c3_wb_after_snp_shared();
      addr_t x;
      longint start;
      longint second;
      reset_dut();
      evict_mode = 0;
      for (int round = 0; round < 4; round++) begin
        x = mnt_line(round % NUM_BANKS, 110 + round, 5);
        store(0, x);
        wait_idle();
        start = cycle;

        // Keep the snoop's downgrade probe at core 0 while its WRITE_BACK reaches the block
        prb_ready_pct = 0;
        peer(PEER_READ, x);
        wait_event("SNP_SHARED", x, -1, start);
        wait_cycles(20 + 5 * round);
        flush(0, x);
        wait_event("REQ", x, 0, start);
        wait_cycles(30);
        expect_int(count_since("RSP_ACK", x, 0, start), 0, "acks of the WRITE_BACK while the snoop probes");
        prb_ready_pct = 80;
        wait_idle();
        expect_true(event_cycle("REQ", x, 0, start) < event_cycle("PRB", x, 0, start),
                    "WRITE_BACK accepted before core 0 took the probe");
        expect_int(event_value("PACK", x, 0), ST_M, "prior state in the probe ack of core 0");
        expect_int(count_since("SNP_RESP", x, -1, start), 1, "answers to SNP_SHARED");
        expect_int(mnt_last_value("SNP_RESP", x, start), 3, "SNP_SHARED answer (S with data)");
        expect_int(count_since("RSP_ACK", x, 0, start), 1, "acks of the WRITE_BACK");
        expect_int(count_since("WRITE_BACK", x, -1, start), 0, "fabric WRITE_BACKs of the shared line");
        expect_int(ref_model.home_of(x), 1, "home node state of the line (S)");

        // The line must still be clean: an invalidating snoop gets no data
        second = cycle;
        peer(PEER_WRITE, x);
        wait_idle();
        expect_int(mnt_last_value("SNP_RESP", x, second), 0, "SNP_INV answer after the dropped WRITE_BACK (I without data)");
        load(1, x);
        load(0, x);
        wait_idle();
      end
    endtask

    // Maintenance and reconfiguration

    static task mnt_set_addr(addr_t a);
      logic [63:0] wide;
      wide = 64'(a);
      reg_write(REG_MAINT_ADDR_LO, wide[31:0]);
      reg_write(REG_MAINT_ADDR_HI, wide[63:32]);
    endtask

    static task mnt_set_setway(int bank, int set, int way);
      reg_write(REG_MAINT_SETWAY, (bank << MAINT_BANK_LSB) | (way << MAINT_WAY_LSB) | (set << MAINT_SET_LSB));
    endtask

    static task mnt_start(int op, int part = 0);
      reg_write(REG_MAINT_CMD, (1 << MAINT_START_BIT) | (part << MAINT_PART_LSB) | op);
    endtask

    // Wait for MAINT_STATUS.DONE, check the busy flags and the interrupt, clear DONE and return WRITEBACKS
    static task mnt_wait_done(output int writebacks, input string what, input int limit = 30000);
      logic [31:0] status;
      logic [31:0] top;
      int waited;
      waited = 0;
      status = '0;
      writebacks = 0;
      while (!status[MAINT_STATUS_DONE_BIT] && waited < limit) begin
        reg_read(REG_MAINT_STATUS, status);
        waited += 4;
      end
      if (!status[MAINT_STATUS_DONE_BIT]) begin
        fail($sformatf("%s: MAINT_STATUS.DONE not set within %0d cycles (MAINT_STATUS %h)", what, limit, status));
        end_test();
      end
      writebacks = int'(status[MAINT_STATUS_WRITEBACKS_LSB +: MAINT_STATUS_WRITEBACKS_W]);
      if (status[MAINT_STATUS_BUSY_BIT]) fail($sformatf("%s: MAINT_STATUS.BUSY still set with DONE", what));
      reg_read(REG_STATUS, top);
      if (top[STATUS_MAINT_BUSY]) fail($sformatf("%s: STATUS.MAINT_BUSY still set after DONE", what));
      reg_read(REG_IRQ_STATUS, top);
      if (!top[IRQ_MAINT_DONE]) fail($sformatf("%s: IRQ_STATUS.MAINT_DONE clear after DONE", what));
      reg_write(REG_MAINT_STATUS, 1 << MAINT_STATUS_DONE_BIT);
      reg_write(REG_IRQ_STATUS, 1 << IRQ_MAINT_DONE);
      reg_expect(REG_MAINT_STATUS, 0, 1 << MAINT_STATUS_DONE_BIT);
      note($sformatf("%s: done with %0d writebacks", what, writebacks));
    endtask

    // Wait until no command or way-disable sweep runs, and return WRITEBACKS
    static task mnt_wait_sweep(output int writebacks, input string what, input int limit = 30000);
      logic [31:0] status;
      int waited;
      waited = 0;
      wait_cycles(80);
      reg_read(REG_STATUS, status);
      while (status[STATUS_MAINT_BUSY] && waited < limit) begin
        reg_read(REG_STATUS, status);
        waited += 4;
      end
      if (status[STATUS_MAINT_BUSY]) begin
        fail($sformatf("%s: STATUS.MAINT_BUSY still set after %0d cycles", what, limit));
        end_test();
      end
      reg_read(REG_MAINT_STATUS, status);
      if (status[MAINT_STATUS_BUSY_BIT]) fail($sformatf("%s: MAINT_STATUS.BUSY set while STATUS.MAINT_BUSY is clear", what));
      writebacks = int'(status[MAINT_STATUS_WRITEBACKS_LSB +: MAINT_STATUS_WRITEBACKS_W]);
    endtask

    // A line is dirty in this cluster when its latest value differs from the home node's memory
    static function bit mnt_dirty(addr_t a);
      line_t want;
      lpoison_t want_poison;
      lpoison_t mem_poison;
      line_t mem;
      want = ref_model.latest(a, want_poison);
      mem = home.model.mem_read(a, mem_poison);
      return want != mem || want_poison != mem_poison;
    endfunction

    static function bit mnt_in_l1(addr_t a);
      for (int c = 0; c < NUM_CORES; c++) if (ref_model.l1_of(a, c) != ST_I) return 1;
      return 0;
    endfunction

    // Check a line after it was removed: memory holds a value that a read may return now, and no L1 holds it
    static function void mnt_check_removed(addr_t a, string what);
      line_t mem;
      lpoison_t mem_poison;
      mem = home.model.mem_read(a, mem_poison);
      void'(ref_model.check(a, mem, mem_poison, cycle, cycle, $sformatf("%s: memory after removal", what)));
      if (mnt_in_l1(a)) fail($sformatf("%s: line %h still held by an L1 (%s) after removal", what, a, ref_model.l1_states(a)));
    endfunction

    // Read lines once each and check that every read misses to the home node
    static task mnt_expect_misses(addr_t lines[$], int core, string what);
      int earlier[$];
      foreach (lines[i]) earlier.push_back(mnt_get(mnt_fab_reads, lines[i]));
      foreach (lines[i]) load(core, lines[i]);
      wait_idle();
      foreach (lines[i])
        if (mnt_get(mnt_fab_reads, lines[i]) != earlier[i] + 1)
          fail($sformatf("%s: line %h read with %0d fabric reads, expected a miss", what, lines[i],
                         mnt_get(mnt_fab_reads, lines[i]) - earlier[i]));
    endtask

    static function void mnt_unique(ref addr_t lines[$]);
      addr_t kept[$];
      bit seen[addr_t];
      foreach (lines[i])
        if (!seen.exists(lines[i])) begin
          seen[lines[i]] = 1;
          kept.push_back(lines[i]);
        end
      lines = kept;
    endfunction

    // Clean and clean-invalidate by address and by set and way on quiet lines
    static task test_maint_clean_ops();
      addr_t x;
      addr_t y;
      addr_t absent;
      int wb;
      int writes;
      int reads;
      int way;
      longint start;
      logic [31:0] status;
      mnt_take_inputs();
      reset_dut();
      mnt_reset_check = 1;
      mnt_check_writes = 1;
      evict_mode = 0;

      // Clean of a line held M in an L1
      x = mnt_line(0, 7, 3);
      store(0, x);
      wait_idle();
      start = cycle;
      writes = mnt_get(mnt_fab_writes, x);
      $display("[%0d] clean by address of a line held M in core 0", cycle);
      mnt_set_addr(x);
      mnt_start(MAINT_CLEAN_ADDR);
      mnt_wait_done(wb, "clean of an L1 M line");
      wait_idle();
      expect_int(wb, 1, "MAINT_STATUS.WRITEBACKS of the clean");
      expect_int(mnt_get(mnt_fab_writes, x) - writes, 1, "fabric writes of the cleaned line");
      expect_int(count_since("WRITE_CLEAN", x, -1, start), 1, "WRITE_CLEANs of the cleaned line");
      expect_int(count_since("PRB", x, 0, start), 1, "downgrade probes of core 0");
      expect_true(!mnt_dirty(x), "memory holds the cleaned line's last store");
      expect_int(ref_model.l1_of(x, 0), ST_S, "core 0 state after the clean");
      reads = mnt_get(mnt_fab_reads, x);
      load(1, x);
      wait_idle();
      expect_int(mnt_get(mnt_fab_reads, x) - reads, 0, "fabric reads of the line kept by the clean");

      // A second clean finds nothing to write
      $display("[%0d] clean by address of a clean line", cycle);
      writes = mnt_get(mnt_fab_writes, x);
      mnt_start(MAINT_CLEAN_ADDR);
      mnt_wait_done(wb, "clean of a clean line");
      expect_int(wb, 0, "MAINT_STATUS.WRITEBACKS of a clean of a clean line");
      expect_int(mnt_get(mnt_fab_writes, x) - writes, 0, "fabric writes of a clean line");

      // Clean-invalidate after another core stored into it
      store(1, x);
      wait_idle();
      $display("[%0d] clean-invalidate by address of a line held M in core 1", cycle);
      writes = mnt_get(mnt_fab_writes, x);
      mnt_start(MAINT_CLEAN_INV_ADDR);
      mnt_wait_done(wb, "clean-invalidate of an L1 M line");
      wait_idle();
      expect_int(wb, 1, "MAINT_STATUS.WRITEBACKS of the clean-invalidate");
      expect_int(mnt_get(mnt_fab_writes, x) - writes, 1, "fabric writes of the clean-invalidated line");
      mnt_check_removed(x, "clean-invalidate by address");
      mnt_expect_misses('{x}, 0, "clean-invalidate by address");

      // Clean-invalidate of a line the cache does not hold
      absent = mnt_line(1 % NUM_BANKS, 9, 44);
      mnt_set_addr(absent);
      mnt_start(MAINT_CLEAN_INV_ADDR);
      mnt_wait_done(wb, "clean-invalidate of an absent line");
      expect_int(wb, 0, "MAINT_STATUS.WRITEBACKS for an absent line");

      // Set and way operations on a line placed in a known way by a one-way override
      way = NUM_WAYS - 1;
      reg_write(REG_CTRL, 1 << CTRL_PART_EN);
      reg_write(REG_PART_OVERRIDE_BASE, (1 << OVERRIDE_EN_BIT) | (1 << way));
      wait_cycles(100);
      y = mnt_line(NUM_BANKS - 1, 11, 6);
      store(0, y);
      wait_idle();
      $display("[%0d] clean by set and way of bank %0d set %0d way %0d", cycle, bank_of(y), set_of(y), way);
      writes = mnt_get(mnt_fab_writes, y);
      mnt_set_setway(bank_of(y), set_of(y), way);
      mnt_start(MAINT_CLEAN_SETWAY);
      mnt_wait_done(wb, "clean by set and way");
      wait_idle();
      expect_int(wb, 1, "MAINT_STATUS.WRITEBACKS of the set and way clean");
      expect_int(mnt_get(mnt_fab_writes, y) - writes, 1, "fabric writes of the set and way clean");
      expect_true(!mnt_dirty(y), "memory holds the line's last store after the set and way clean");
      store(0, y);
      wait_idle();
      writes = mnt_get(mnt_fab_writes, y);
      mnt_set_setway(bank_of(y), set_of(y), way - 1);
      mnt_start(MAINT_CLEAN_INV_SETWAY);
      mnt_wait_done(wb, "clean-invalidate of an empty way");
      expect_int(wb, 0, "MAINT_STATUS.WRITEBACKS of an empty way");
      expect_int(mnt_get(mnt_fab_writes, y) - writes, 0, "fabric writes of a line in another way");
      expect_true(mnt_in_l1(y), "the line in another way is still held by core 0");
      mnt_set_setway(bank_of(y), set_of(y), way);
      mnt_start(MAINT_CLEAN_INV_SETWAY);
      mnt_wait_done(wb, "clean-invalidate by set and way");
      wait_idle();
      expect_int(wb, 1, "MAINT_STATUS.WRITEBACKS of the set and way clean-invalidate");
      expect_int(mnt_get(mnt_fab_writes, y) - writes, 1, "fabric writes of the set and way clean-invalidate");
      mnt_check_removed(y, "clean-invalidate by set and way");
      mnt_expect_misses('{y}, 1, "clean-invalidate by set and way");
      reg_write(REG_PART_OVERRIDE_BASE, 0);
      reg_write(REG_CTRL, 0);

      // A start while a command runs, and an unknown operation, are rejected
      x = mnt_line(2 % NUM_BANKS, 13, 8);
      store(0, x);
      flush(0, x);
      wait_idle();
      comp_hold[x] = 1;
      $display("[%0d] start while a flush waits for its COMP, and unknown operations", cycle);
      mnt_start(MAINT_FLUSH_PART, 0);
      wait_event("WRITE_BACK", x, -1, cycle);
      reg_read(REG_MAINT_STATUS, status);
      expect_true(status[MAINT_STATUS_BUSY_BIT], "MAINT_STATUS.BUSY while the flush waits for its COMP");
      expect_true(!status[MAINT_STATUS_DONE_BIT], "MAINT_STATUS.DONE clear while the flush waits for its COMP");
      reg_expect(REG_STATUS, 1 << STATUS_MAINT_BUSY, 1 << STATUS_MAINT_BUSY);
      mnt_set_addr(absent);
      mnt_start(MAINT_CLEAN_ADDR);
      reg_expect(REG_MAINT_STATUS, 1 << MAINT_STATUS_REJECTED_BIT, 1 << MAINT_STATUS_REJECTED_BIT);
      reg_write(REG_MAINT_STATUS, 1 << MAINT_STATUS_REJECTED_BIT);
      reg_expect(REG_MAINT_STATUS, 0, 1 << MAINT_STATUS_REJECTED_BIT);
      wait_cycles(200);
      comp_hold.delete(x);
      mnt_wait_done(wb, "flush waiting for a COMP");
      expect_int(wb, 1, "MAINT_STATUS.WRITEBACKS of the flush");
      mnt_check_removed(x, "flush of partition 0");
      for (int op = 5; op < 8; op++) begin
        mnt_start(op);
        wait_cycles(20);
        reg_read(REG_MAINT_STATUS, status);
        expect_true(status[MAINT_STATUS_REJECTED_BIT], $sformatf("MAINT_STATUS.REJECTED after a start with OP %0d", op));
        expect_true(!status[MAINT_STATUS_DONE_BIT] && !status[MAINT_STATUS_BUSY_BIT],
                    $sformatf("no command runs after a start with OP %0d", op));
        reg_write(REG_MAINT_STATUS, 1 << MAINT_STATUS_REJECTED_BIT);
      end

      // Clean-invalidate of a line with merged stores and a secondary read pending on its miss
      for (int variant = 0; variant < 2; variant++) begin
        x = mnt_line(variant % NUM_BANKS, 17 + variant, 9);
        start = cycle;
        fill_hold[x] = 1;
        if (variant == 0) begin
          partial(0, x, 64'h00ff);
          partial(1, x, 64'hff00_0000_0000);
        end else begin
          load(0, x);
          pause(1, 10);
          load(1, x);
        end
        wait_event(variant == 0 ? "READ_UNIQUE" : "READ_SHARED", x, -1, start);
        wait_cycles(30);
        $display("[%0d] clean-invalidate of a line whose miss waits for its fill, variant %0d", cycle, variant);
        writes = mnt_get(mnt_fab_writes, x);
        mnt_set_addr(x);
        mnt_start(MAINT_CLEAN_INV_ADDR);
        wait_cycles(200);
        reg_read(REG_MAINT_STATUS, status);
        expect_true(!status[MAINT_STATUS_DONE_BIT], "clean-invalidate done before the fill of the line's miss");
        fill_hold.delete(x);
        mnt_wait_done(wb, "clean-invalidate of a line being filled");
        wait_idle();
        if (variant == 0) begin
          expect_int(wb, 1, "MAINT_STATUS.WRITEBACKS after merged stores");
          expect_int(mnt_get(mnt_fab_writes, x) - writes, 1, "fabric writes of the stored line");
          expect_int(count_since("RSP_ACK", x, -1, start), 2, "acks of the merged stores");
          mnt_check_removed(x, "clean-invalidate after merged stores");
          mnt_expect_misses('{x}, NUM_CORES - 1, "clean-invalidate after merged stores");
        end else begin
          expect_int(wb, 0, "MAINT_STATUS.WRITEBACKS of a read line");
          expect_int(count_since("RSP_DATA", x, -1, start), 2, "responses to the two reads");
        end
      end
      mnt_expect_prot(0);
    endtask

    // Flush one partition after traffic, and again while its misses wait for their fills
    static task test_maint_flush_partition();
      addr_t lines[$];
      addr_t others[$];
      addr_t fresh[$];
      int writes[addr_t];
      bit dirty[addr_t];
      int dirty_count;
      int wb;
      int part;
      mnt_take_inputs();
      reset_dut();
      mnt_reset_check = 1;
      mnt_check_writes = 1;
      set_backpressure(80);
      for (int c = 0; c < NUM_CORES; c++) begin
        make_pool(c, 48, 8, 6, 100 * (c + 1));
        ops_left[c] = 400;
      end
      while (ops_left[0] > 0 && cycle < max_cycles) wait_cycles(100);
      drain();
      for (int round = 0; round < 2; round++) begin
        part = (round == 0) ? 1 : NUM_CORES - 1;
        lines = pool[part];
        mnt_unique(lines);
        others.delete();
        for (int c = 0; c < NUM_CORES; c++) if (c != part) foreach (pool[c][i]) others.push_back(pool[c][i]);
        dirty_count = 0;
        foreach (lines[i]) begin
          dirty[lines[i]] = mnt_dirty(lines[i]);
          dirty_count += dirty[lines[i]];
          writes[lines[i]] = mnt_get(mnt_fab_writes, lines[i]);
        end
        foreach (others[i]) writes[others[i]] = mnt_get(mnt_fab_writes, others[i]);
        $display("[%0d] flush partition %0d: %0d lines, %0d dirty", cycle, part, lines.size(), dirty_count);
        mnt_start(MAINT_FLUSH_PART, part);
        mnt_wait_done(wb, "flush of a partition");
        wait_idle();
        expect_int(wb, dirty_count, "MAINT_STATUS.WRITEBACKS of the flush");
        foreach (lines[i]) begin
          if (mnt_get(mnt_fab_writes, lines[i]) - writes[lines[i]] != dirty[lines[i]])
            fail($sformatf("flush: line %h (dirty %0d) written %0d times", lines[i], dirty[lines[i]],
                           mnt_get(mnt_fab_writes, lines[i]) - writes[lines[i]]));
          mnt_check_removed(lines[i], "flush of a partition");
        end
        foreach (others[i])
          if (mnt_get(mnt_fab_writes, others[i]) != writes[others[i]])
            fail($sformatf("flush of partition %0d wrote line %h of another partition", part, others[i]));
        mnt_expect_misses(lines, part, "flush of a partition");

        // Flush while misses of the partition wait for their fills
        fresh.delete();
        for (int i = 0; i < 3; i++) begin
          fresh.push_back(mnt_line(i % NUM_BANKS, 50 + i + 4 * round, 77));
          fill_hold[fresh[i]] = 1;
        end
        store(part, fresh[0]);
        load(part, fresh[1]);
        partial(part, fresh[2], 64'hf0f0);
        foreach (fresh[i]) wait_event(i == 1 ? "READ_SHARED" : "READ_UNIQUE", fresh[i]);
        foreach (fresh[i]) writes[fresh[i]] = mnt_get(mnt_fab_writes, fresh[i]);
        $display("[%0d] flush partition %0d with three misses waiting for their fills", cycle, part);
        mnt_start(MAINT_FLUSH_PART, part);
        wait_cycles(200);
        foreach (fresh[i]) fill_hold.delete(fresh[i]);
        mnt_wait_done(wb, "flush with misses in flight");
        wait_idle();
        expect_int(wb, 2, "MAINT_STATUS.WRITEBACKS of the flush with misses in flight");
        foreach (fresh[i]) begin
          expect_int(mnt_get(mnt_fab_writes, fresh[i]) - writes[fresh[i]], i == 1 ? 0 : 1,
                     $sformatf("fabric writes of line %0d filled during the flush", i));
          mnt_check_removed(fresh[i], "flush with misses in flight");
        end
        mnt_expect_misses(fresh, part, "flush with misses in flight");
      end
      mnt_expect_prot(0);
    endtask

    // Disable ways that hold dirty lines, some of them M in an L1, then the last way, then a write while busy
    static task test_maint_way_disable();
      addr_t lines[$];
      addr_t gone[$];
      addr_t kept;
      int writes[addr_t];
      int wb;
      int bank;
      int set;
      int present;
      int kept_count;
      logic [31:0] value;
      mnt_take_inputs();
      reset_dut();
      mnt_reset_check = 1;
      mnt_check_writes = 1;
      evict_mode = 0;
      present = (1 << NUM_WAYS) - 1;
      for (int round = 0; round < 2; round++) begin
        bank = (round == 0) ? NUM_BANKS - 1 : 0;
        set = 5 + round;
        lines.delete();
        for (int i = 0; i < NUM_WAYS; i++) lines.push_back(mnt_line(bank, set, 10 + i + 100 * round));
        foreach (lines[i]) store(i % 2, lines[i]);
        wait_idle();
        foreach (lines[i]) begin
          writes[lines[i]] = mnt_get(mnt_fab_writes, lines[i]);
          if (!mnt_dirty(lines[i])) fail($sformatf("line %h should be dirty before the way disable", lines[i]));
        end
        $display("[%0d] round %0d: %0d dirty lines fill bank %0d set %0d, %0d of them M in an L1", cycle, round,
                 lines.size(), bank, set, 4);
        if (round == 0) begin
          // Disabling every way keeps the lowest enabled way
          reg_write(REG_WAY_ENABLE_BASE + 4 * bank, 0);
          mnt_wait_sweep(wb, "disable of every way");
          reg_expect(REG_WAY_ENABLE_BASE + 4 * bank, 1);
          expect_int(wb, NUM_WAYS - 1, "MAINT_STATUS.WRITEBACKS of the sweep");
        end else begin
          reg_write(REG_WAY_ENABLE_BASE + 4 * bank, present & ~(1 << 1));
          wait_cycles(40);
          reg_write(REG_WAY_ENABLE_BASE + 4 * bank, present & ~(1 << 2));
          mnt_start(MAINT_FLUSH_PART, 0);
          reg_expect(REG_MAINT_STATUS, 1 << MAINT_STATUS_REJECTED_BIT, 1 << MAINT_STATUS_REJECTED_BIT);
          reg_write(REG_MAINT_STATUS, 1 << MAINT_STATUS_REJECTED_BIT);
          mnt_wait_sweep(wb, "disable of way 1");
          reg_expect(REG_WAY_ENABLE_BASE + 4 * bank, present & ~(1 << 1));
          expect_int(wb, 1, "MAINT_STATUS.WRITEBACKS of the sweep of one way");
        end
        wait_idle();
        gone.delete();
        kept_count = 0;
        foreach (lines[i]) begin
          if (mnt_get(mnt_fab_writes, lines[i]) - writes[lines[i]] == 1) begin
            gone.push_back(lines[i]);
            mnt_check_removed(lines[i], "way disable");
          end else if (mnt_get(mnt_fab_writes, lines[i]) == writes[lines[i]]) begin
            kept = lines[i];
            kept_count++;
          end else begin
            fail($sformatf("way disable: line %h written %0d times", lines[i], mnt_get(mnt_fab_writes, lines[i]) - writes[lines[i]]));
          end
        end
        expect_int(gone.size(), round == 0 ? NUM_WAYS - 1 : 1, "lines written back by the sweep");
        for (int p = 0; p < NUM_CORES; p++) begin
          reg_read(REG_EFF_MASK_BASE + 4 * (8 * bank + p), value);
          expect_int(value, round == 0 ? 1 : present & ~(1 << 1), $sformatf("EFF_MASK[%0d][%0d] after the sweep", bank, p));
        end

        // Lines of the disabled ways miss, and no allocation reaches a disabled way
        mnt_expect_misses(gone, NUM_CORES - 1, "way disable");
        if (round == 1) begin
          mnt_set_setway(bank, set, 1);
          mnt_start(MAINT_CLEAN_INV_SETWAY);
          mnt_wait_done(wb, "clean-invalidate of a disabled way");
          expect_int(wb, 0, "MAINT_STATUS.WRITEBACKS of a disabled way");
        end
        if (round == 0) begin
          reg_write(REG_WAY_ENABLE_BASE + 4 * bank, 0);
          wait_cycles(100);
          reg_expect(REG_WAY_ENABLE_BASE + 4 * bank, 1);
        end
        reg_write(REG_WAY_ENABLE_BASE + 4 * bank, 32'hffff_ffff);
        wait_cycles(100);
        reg_expect(REG_WAY_ENABLE_BASE + 4 * bank, present);
      end
      mnt_expect_prot(0);
    endtask

    // Shrink masks, disable ways, flush partitions and clean lines while every core runs
    static task test_maint_reconfig_traffic();
      addr_t all[$];
      int wb;
      int k;
      int op;
      int part;
      int quarter;
      int present;
      logic [31:0] status;
      logic [31:0] first;
      mnt_take_inputs();
      reset_dut();
      mnt_reset_check = 1;
      mnt_check_writes = 1;
      log_events = 0;
      set_backpressure(70);
      present = (1 << NUM_WAYS) - 1;
      for (int c = 0; c < NUM_CORES; c++) begin
        make_pool(c, 64, 4, 16);
        ops_left[c] = 3000;
      end
      peer_pool = pool[0];
      peer_pct = 5;
      if (stash_variant) stash_traffic_start();
      k = (NUM_WAYS / NUM_CORES > 0) ? NUM_WAYS / NUM_CORES : 1;
      wait_cycles(1000);

      // Give each partition its own ways, then shrink them to one way
      $display("[%0d] override every partition's mask", cycle);
      reg_write(REG_CTRL, 1 << CTRL_PART_EN);
      for (int p = 0; p < NUM_CORES; p++)
        reg_write(REG_PART_OVERRIDE_BASE + 4 * p, (1 << OVERRIDE_EN_BIT) | ((((1 << k) - 1) << ((p * k) % NUM_WAYS)) & present));
      wait_cycles(800);
      $display("[%0d] shrink every partition's mask to one way", cycle);
      for (int p = 0; p < NUM_CORES; p++)
        reg_write(REG_PART_OVERRIDE_BASE + 4 * p, (1 << OVERRIDE_EN_BIT) | (1 << ((p * k) % NUM_WAYS)));
      wait_cycles(100);
      check_masks();
      wait_cycles(400);

      // Disable the top quarter of the ways of every bank
      quarter = NUM_WAYS / 4;
      for (int b = 0; b < NUM_BANKS; b++) begin
        $display("[%0d] disable ways %0d to %0d of bank %0d", cycle, NUM_WAYS - quarter, NUM_WAYS - 1, b);
        reg_write(REG_WAY_ENABLE_BASE + 4 * b, present >> quarter);
        mnt_wait_sweep(wb, "way disable under traffic");
        reg_expect(REG_WAY_ENABLE_BASE + 4 * b, present >> quarter);
        $display("[%0d] sweep of bank %0d wrote back %0d lines", cycle, b, wb);
      end
      check_masks();

      // Flush partitions and clean lines
      for (int i = 0; i < 3; i++) begin
        part = rnd(NUM_CORES);
        mnt_start(MAINT_FLUSH_PART, part);
        mnt_wait_done(wb, "flush under traffic");
        $display("[%0d] flush of partition %0d wrote back %0d lines", cycle, part, wb);
      end
      for (int i = 0; i < 20; i++) begin
        op = rnd(4);
        if (op < 2) mnt_set_addr(pool[rnd(NUM_CORES)][rnd(64)]);
        else mnt_set_setway(rnd(NUM_BANKS), rnd(4), rnd(NUM_WAYS));
        mnt_start(op);
        mnt_wait_done(wb, "clean under traffic");
      end
      $display("[%0d] 20 cleans by address and by set and way done", cycle);

      // A second start while a flush runs is rejected
      mnt_start(MAINT_FLUSH_PART, 0);
      reg_read(REG_MAINT_STATUS, first);
      mnt_start(MAINT_CLEAN_ADDR);
      reg_read(REG_MAINT_STATUS, status);
      if (first[MAINT_STATUS_BUSY_BIT] && !first[MAINT_STATUS_DONE_BIT])
        expect_true(status[MAINT_STATUS_REJECTED_BIT], "MAINT_STATUS.REJECTED after a start while a flush runs");
      mnt_wait_done(wb, "flush of partition 0 under traffic");
      if (!status[MAINT_STATUS_REJECTED_BIT]) mnt_wait_done(wb, "clean started after the flush ended");
      reg_write(REG_MAINT_STATUS, 1 << MAINT_STATUS_REJECTED_BIT);

      // Give the ways back
      for (int b = 0; b < NUM_BANKS; b++) reg_write(REG_WAY_ENABLE_BASE + 4 * b, present);
      for (int p = 0; p < NUM_CORES; p++) reg_write(REG_PART_OVERRIDE_BASE + 4 * p, 0);
      reg_write(REG_CTRL, 0);
      while (ops_left[0] > 0 && cycle < max_cycles) wait_cycles(100);
      if (stash_variant) stash_traffic_stop();
      drain();
      if (stash_variant) stash_traffic_check();

      // Flush every partition and check that no store was lost and no line is left
      for (int p = 0; p < NUM_CORES; p++) begin
        mnt_start(MAINT_FLUSH_PART, p);
        mnt_wait_done(wb, "final flush");
        $display("[%0d] final flush of partition %0d wrote back %0d lines", cycle, p, wb);
      end
      wait_idle();
      for (int c = 0; c < NUM_CORES; c++) foreach (pool[c][i]) all.push_back(pool[c][i]);
      mnt_unique(all);
      foreach (all[i]) mnt_check_removed(all[i], "final flush");
      mnt_expect_misses(all, 0, "final flush");
      if (mnt_clean_owner_writes > 0) fail($sformatf("%0d clean lines written back", mnt_clean_owner_writes));
      mnt_expect_prot(0);
    endtask

    // Start a command during reset, so it is taken in the first cycle after the sweep, and reset a running one
    static task test_maint_reset_cmd();
      addr_t x;
      int wb;
      bit slverr;
      bit apb_done;
      logic [31:0] command;
      logic [31:0] status;
      mnt_take_inputs();
      reset_dut();
      mnt_reset_check = 1;
      mnt_check_writes = 1;
      for (int round = 0; round < 3; round++) begin
        x = mnt_line(round % NUM_BANKS, 21 + round, 6);
        store(0, x);
        flush(0, x);
        wait_idle();

        // Reset while a flush waits for its COMP
        comp_hold[x] = 1;
        mnt_start(MAINT_FLUSH_PART, 0);
        wait_cycles(300);
        reg_expect(REG_STATUS, 1 << STATUS_MAINT_BUSY, 1 << STATUS_MAINT_BUSY);
        $display("[%0d] round %0d: reset while a flush runs, with a command written in reset", cycle, round);
        mnt_reset_assert();
        comp_hold.delete(x);
        for (int c = 0; c < NUM_CORES; c++) load(c, mnt_line(c % NUM_BANKS, 30 + round, 1 + c));
        apb_done = 0;
        command = (1 << MAINT_START_BIT) | (round == 1 ? MAINT_CLEAN_INV_ADDR : MAINT_FLUSH_PART);
        fork
          begin
            apb_write(REG_MAINT_CMD, command, slverr);
            apb_done = 1;
          end
        join_none
        mnt_reset_release(3);
        while (!apb_done) @(posedge clk);
        if (slverr) fail("MAINT_CMD write in the first cycle ended with PSLVERR");
        mnt_check_first_cycle(1, -1);
        mnt_wait_done(wb, "command started in the first cycle after reset");
        expect_int(wb, 0, "MAINT_STATUS.WRITEBACKS of a command on an empty cache");
        mnt_wait_connect();
        wait_idle();
        reg_read(REG_MAINT_STATUS, status);
        expect_int(status & 32'h7, 0, "MAINT_STATUS flags after the command");
        for (int b = 0; b < NUM_BANKS; b++) reg_expect(REG_WAY_ENABLE_BASE + 4 * b, (1 << NUM_WAYS) - 1);
        load(1, x);
        wait_idle();
      end
      mnt_expect_prot(0);
    endtask

    // Disable a way by correctable errors reaching CE_THRESHOLD, then refuse it when it is the last enabled way
    static task test_maint_ce_disable();
      addr_t x;
      int bank;
      int set;
      int wb;
      int writes;
      int way;
      int present;
      logic [31:0] enabled;
      logic [31:0] counts;
      mnt_take_inputs();
      reset_dut();
      mnt_reset_check = 1;
      mnt_check_writes = 1;
      evict_mode = 0;
      present = (1 << NUM_WAYS) - 1;
      bank = NUM_BANKS - 1;
      set = 9;
      x = mnt_line(bank, set, 5);
      store(0, x);
      flush(0, x);
      wait_idle();
      reg_write(REG_CE_THRESHOLD, 3);
      writes = mnt_get(mnt_fab_writes, x);

      // Three corrected reads of the dirty line's way
      for (int i = 0; i < 3; i++) begin
        flip_data_word(x, i, 5);
        load(1, x);
        flush(1, x);
        wait_idle();
      end
      $display("[%0d] three single-bit errors corrected in the way of line %h", cycle, x);
      mnt_wait_sweep(wb, "way disable by the threshold");
      wait_idle();
      reg_read(REG_WAY_ENABLE_BASE + 4 * bank, enabled);
      way = -1;
      for (int w = 0; w < NUM_WAYS; w++) if (!enabled[w]) way = (way < 0) ? w : 99;
      if (way < 0 || way == 99 || enabled[31:NUM_WAYS] != 0) begin
        fail($sformatf("WAY_ENABLE[%0d] reads %h after the threshold, expected exactly one way cleared", bank, enabled));
        end_test();
      end
      $display("[%0d] way %0d of bank %0d disabled, sweep wrote back %0d lines", cycle, way, bank, wb);
      reg_expect(REG_IRQ_STATUS, 1 << IRQ_WAY_DISABLED, 1 << IRQ_WAY_DISABLED);
      expect_int(wb, 1, "MAINT_STATUS.WRITEBACKS of the threshold sweep");
      expect_int(mnt_get(mnt_fab_writes, x) - writes, 1, "fabric writes of the dirty line in the disabled way");
      mnt_check_removed(x, "way disable by the threshold");
      reg_read(REG_CE_COUNT_BASE + CE_COUNT_BANK_STRIDE * bank + 4 * (way / 4), counts);
      expect_true(counts[8 * (way % 4) +: 8] >= 3, $sformatf("CE_COUNT of bank %0d way %0d at least 3", bank, way));
      mnt_expect_misses('{x}, 0, "way disable by the threshold");

      // Enabling the way clears its count
      reg_write(REG_WAY_ENABLE_BASE + 4 * bank, present);
      wait_cycles(100);
      reg_expect(REG_WAY_ENABLE_BASE + 4 * bank, present);
      reg_read(REG_CE_COUNT_BASE + CE_COUNT_BANK_STRIDE * bank + 4 * (way / 4), counts);
      expect_int(counts[8 * (way % 4) +: 8], 0, "CE_COUNT of the enabled way");

      // The threshold never disables the last enabled way
      reg_write(REG_WAY_ENABLE_BASE + 4 * bank, 1 << way);
      mnt_wait_sweep(wb, "disable of every way but one");
      reg_expect(REG_WAY_ENABLE_BASE + 4 * bank, 1 << way);
      reg_write(REG_IRQ_STATUS, 1 << IRQ_WAY_DISABLED);
      load(1, x);
      flush(1, x);
      wait_idle();
      for (int i = 0; i < 4; i++) begin
        flip_data_word(x, i, 7);
        load(1, x);
        flush(1, x);
        wait_idle();
      end
      $display("[%0d] four single-bit errors corrected in the last enabled way", cycle);
      mnt_wait_sweep(wb, "threshold on the last enabled way");
      reg_expect(REG_WAY_ENABLE_BASE + 4 * bank, 1 << way);
      reg_expect(REG_IRQ_STATUS, 0, 1 << IRQ_WAY_DISABLED);
      reads_done = 0;
      load(0, x);
      wait_idle();
      expect_int(reads_done, 1, "reads after the refused disable");
      reg_write(REG_WAY_ENABLE_BASE + 4 * bank, present);
      reg_write(REG_CE_THRESHOLD, 0);
      mnt_expect_prot(0);
    endtask

    // Run a test of this group, or return 0 when the name is not one of them
    static task run(string name, output bit found);
      found = 1;
      case (name)
        "reset_first_cycle": test_reset_first_cycle();
        "reset_wait_ready": test_reset_wait_ready();
        "reset_mid_traffic": test_reset_mid_traffic();
        "prot_err_causes": test_prot_err_causes();
        "prot_err_first": test_prot_err_first();
        "prot_idle_fields": test_prot_idle_fields();
        "review2_c3_wb_after_snp_shared": test_review2_c3_wb_after_snp_shared();
        "maint_clean_ops": test_maint_clean_ops();
        "maint_flush_partition": test_maint_flush_partition();
        "maint_way_disable": test_maint_way_disable();
        "maint_reconfig_traffic": test_maint_reconfig_traffic();
        "maint_reconfig_traffic_stash": begin
          stash_variant = 1;
          test_maint_reconfig_traffic();
        end
        "maint_reset_cmd": test_maint_reset_cmd();
        "maint_ce_disable": test_maint_ce_disable();
        default: found = 0;
      endcase
    endtask
  endclass

  // Find the test in this group
  task automatic run_test_maint(string name, output bit found);
    lt_tests_maint::run(name, found);
  endtask
