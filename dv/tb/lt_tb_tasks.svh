// Testbench tasks

  function automatic void end_test();
    check_streams();
    if (errors == 0) begin
      $display("PASS %s seed %0d: %0d cycles, %0d reads, %0d value checks", test_name, seed, cycle, reads_done,
               ref_model.value_checks);
      $finish;
    end else begin
      $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
      $fatal(1, "test failed");
    end
  endfunction

  // Directed commands
  function automatic void load(int core, addr_t a);
    cmd_t cmd;
    cmd = '{default: '0};
    cmd.kind = CMD_LOAD;
    cmd.addr = a;
    cmd_q[core].push_back(cmd);
  endfunction

  function automatic void store(int core, addr_t a, bmask_t mask = '1);
    cmd_t cmd;
    cmd = '{default: '0};
    cmd.kind = CMD_STORE;
    cmd.addr = a;
    cmd.data = rnd_line();
    cmd.mask = mask;
    cmd_q[core].push_back(cmd);
  endfunction

  function automatic void upgrade(int core, addr_t a);
    cmd_t cmd;
    cmd = '{default: '0};
    cmd.kind = CMD_UPGRADE;
    cmd.addr = a;
    cmd.data = rnd_line();
    cmd.mask = '1;
    cmd_q[core].push_back(cmd);
  endfunction

  function automatic void partial(int core, addr_t a, bmask_t mask, lpoison_t poison = '0);
    cmd_t cmd;
    cmd = '{default: '0};
    cmd.kind = CMD_PARTIAL;
    cmd.addr = a;
    cmd.data = rnd_line();
    cmd.mask = mask;
    cmd.poison = poison;
    cmd_q[core].push_back(cmd);
  endfunction

  function automatic void flush(int core, addr_t a);
    cmd_t cmd;
    cmd = '{default: '0};
    cmd.kind = CMD_FLUSH;
    cmd.addr = a;
    cmd_q[core].push_back(cmd);
  endfunction

  function automatic void pause(int core, int cycles);
    cmd_t cmd;
    cmd = '{default: '0};
    cmd.kind = CMD_WAIT;
    cmd.delay = cycles;
    cmd_q[core].push_back(cmd);
  endfunction

  function automatic void peer(peer_kind_t kind, addr_t a);
    peer_cmd_t cmd;
    cmd.kind = kind;
    cmd.addr = a;
    peer_q.push_back(cmd);
  endfunction

  // Fill a core's random pool with lines spread over banks and sets
  function automatic void make_pool(int core, int lines, int sets, int tags, int tag_base = 0);
    pool[core].delete();
    for (int i = 0; i < lines; i++)
      pool[core].push_back(make_addr(rnd(NUM_BANKS), rnd(sets), tag_base + rnd(tags)));
  endfunction

  // Set every channel's back-pressure at once
  function automatic void set_backpressure(int pct);
    rsp_ready_pct = pct;
    prb_ready_pct = pct;
    freq_ready_pct = pct;
    srsp_ready_pct = pct;
    dn_ready_pct = pct;
  endfunction

  // Register offsets are computed as int from a base and a stride, so check that they fit the port
  function automatic logic [APB_ADDR_W-1:0] reg_offset(int addr);
    if (addr < 0 || addr >= (1 << APB_ADDR_W)) fail($sformatf("register offset %h is outside the APB space", addr));
    return APB_ADDR_W'(addr);
  endfunction

  // Steps that take time are static methods, so that Verilator calls them instead of copying them into
  // every test. The test classes extend this class, and other callers name it.
  class lt_tb_steps;
    // Reset the block and the L1 models, then wait for the fabric connect
    static task reset_dut(int cycles = 8);
      int waited;
      in_reset = 1;
      rst_n <= 1'b0;
      ref_model.reset_l1();
      repeat (cycles) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      in_reset = 0;
      waited = 0;
      while (!(fab_coh_req && fab_coh_ack) && waited < SETS_PER_BANK + 2000) begin
        @(posedge clk);
        waited++;
      end
      if (!(fab_coh_req && fab_coh_ack)) fail($sformatf("fabric port not connected %0d cycles after reset", waited));
      note($sformatf("connected %0d cycles after reset", waited));
    endtask

    // Assert reset without waiting, for resets in mid-traffic
    static task pulse_reset(int cycles);
      in_reset = 1;
      rst_n <= 1'b0;
      @(posedge clk);
      ref_model.reset_l1();
      repeat (cycles) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      in_reset = 0;
    endtask

    static task wait_cycles(int cycles);
      repeat (cycles) @(posedge clk);
    endtask

    // Wait until every model has been idle for a while
    static task wait_idle(int limit = 200000);
      int quiet;
      int waited;
      quiet = 0;
      waited = 0;
      while (quiet < 16 && waited < limit) begin
        @(posedge clk);
        waited++;
        if (busy_total() == 0 && peer_q.size() == 0) quiet++;
        else quiet = 0;
      end
      if (quiet < 16) fail($sformatf("traffic did not drain within %0d cycles", limit));
    endtask

    // Stop random traffic and drain
    static task drain();
      for (int c = 0; c < MAX_CORES; c++) ops_left[c] = 0;
      peer_pct = 0;
      wait_idle();
    endtask

    // APB access tasks
    static task apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data, output bit slverr);
      apb_psel <= 1'b1;
      apb_penable <= 1'b0;
      apb_pwrite <= 1'b1;
      apb_paddr <= addr;
      apb_pwdata <= data;
      @(posedge clk);
      apb_penable <= 1'b1;
      @(posedge clk);
      while (!apb_pready) @(posedge clk);
      slverr = apb_pslverr;
      apb_psel <= 1'b0;
      apb_penable <= 1'b0;
      @(posedge clk);
    endtask

    static task apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data, output bit slverr);
      apb_psel <= 1'b1;
      apb_penable <= 1'b0;
      apb_pwrite <= 1'b0;
      apb_paddr <= addr;
      @(posedge clk);
      apb_penable <= 1'b1;
      @(posedge clk);
      while (!apb_pready) @(posedge clk);
      data = apb_prdata;
      slverr = apb_pslverr;
      apb_psel <= 1'b0;
      apb_penable <= 1'b0;
      @(posedge clk);
    endtask

    static task reg_write(input int addr, input logic [APB_DATA_W-1:0] data);
      bit slverr;
      apb_write(reg_offset(addr), data, slverr);
      if (slverr) fail($sformatf("APB write of %h to %h ended with PSLVERR", data, addr));
    endtask

    static task reg_read(input int addr, output logic [APB_DATA_W-1:0] data);
      bit slverr;
      apb_read(reg_offset(addr), data, slverr);
      if (slverr) fail($sformatf("APB read of %h ended with PSLVERR", addr));
    endtask

    static task reg_expect(input int addr, input logic [APB_DATA_W-1:0] expected,
                              input logic [APB_DATA_W-1:0] mask = '1);
      logic [APB_DATA_W-1:0] data;
      reg_read(addr, data);
      if ((data & mask) != (expected & mask))
        fail($sformatf("register %h reads %h, expected %h under mask %h", addr, data, expected, mask));
    endtask

    // Flip one bit of a RAM entry between clock edges
    static task flip(int array, int bank, int entry, int bit_index);
      flip_array = array;
      flip_bank = bank;
      flip_entry = entry;
      flip_bit = bit_index;
      flip_pending = 1;
      while (flip_pending) @(posedge clk);
    endtask

    // Flip bits of one data word of a line in every way of its set, since the way is not visible
    static task flip_data_word(addr_t a, int word, int first_bit, int second_bit = -1);
      int entry;
      for (int way = 0; way < (1 << WAY_W); way++) begin
        entry = (set_of(a) << WAY_W) | way;
        flip(ARR_DATA, bank_of(a), entry, word * DATA_WORD_CODE_W + first_bit);
        if (second_bit >= 0) flip(ARR_DATA, bank_of(a), entry, word * DATA_WORD_CODE_W + second_bit);
      end
    endtask

    // Start a maintenance command on one line and wait until it is done
    static task maint_line(int op, addr_t a, bit wait_done = 1, int limit = 20000);
      logic [63:0] wide;
      logic [31:0] status;
      int waited;
      wide = 64'(a);
      reg_write(REG_MAINT_ADDR_LO, wide[31:0]);
      reg_write(REG_MAINT_ADDR_HI, wide[63:32]);
      reg_write(REG_MAINT_CMD, op | (1 << MAINT_START_BIT));
      if (!wait_done) return;
      waited = 0;
      status = '0;
      while (!status[1] && waited < limit) begin
        reg_read(REG_MAINT_STATUS, status);
        waited += 4;
      end
      if (!status[1]) fail($sformatf("maintenance command %0d on line %h not done within %0d cycles", op, a, limit));
      reg_write(REG_MAINT_STATUS, 32'h2);
    endtask

    static task maint_wait(int limit = 20000);
      logic [31:0] status;
      int waited;
      waited = 0;
      status = '0;
      while (!status[1] && waited < limit) begin
        reg_read(REG_MAINT_STATUS, status);
        waited += 4;
      end
      if (!status[1]) fail($sformatf("maintenance command not done within %0d cycles", limit));
      reg_write(REG_MAINT_STATUS, 32'h2);
    endtask
  endclass
