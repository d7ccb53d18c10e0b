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

  // One APB access at a time, since the stash checker reads registers beside the test thread
  semaphore apb_bus = new(1);

  // Note writes that can move an effective way mask
  longint ctrl_written;
  longint epoch_written;

  function automatic void note_mask_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    if (addr == REG_CTRL) ctrl_written = data;
    if (addr == REG_PART_EPOCH) epoch_written = data;
    if (addr == REG_CTRL || addr == REG_PART_EPOCH || addr == REG_MAINT_CMD
        || (addr >= REG_CORE_PART_BASE && addr < REG_PART_EPOCH)
        || (addr >= REG_WAY_ENABLE_BASE && addr < REG_WAY_ENABLE_BASE + 4 * MAX_BANKS))
      mask_write_cycle = cycle;
    masks_dynamic = ctrl_written[CTRL_PART_EN] && ctrl_written[CTRL_UMON_EN] && epoch_written != 32'hffff_ffff;
  endfunction

  // Count the stash installs not yet judged
  function automatic int stash_checks_open();
    return stash_installs.size();
  endfunction

  // Background I/O agent
  bit io_agent_on;
  bit io_agent_running;
  int io_agent_pct;
  logic [7:0] io_agent_parts;
  longint io_agent_stashes;
  longint stash_base[MAX_CORES];
  bit stash_variant;

  // Steps that take time are static methods, so that Verilator calls them instead of copying them into
  // every test. The test classes extend this class, and other callers name it.
  class lt_tb_steps;
    // Reset the block and the L1 models, then wait for the fabric connect
    static task reset_dut(int cycles = 8);
      int waited;
      reset_stash_view();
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
      reset_stash_view();
      in_reset = 1;
      rst_n <= 1'b0;
      @(posedge clk);
      ref_model.reset_l1();
      repeat (cycles) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      in_reset = 0;
    endtask

    // Take the registers' reset values, the stash counters included
    static function void reset_stash_view();
      ctrl_written = 0;
      epoch_written = 0;
      masks_dynamic = 0;
      mask_write_cycle = cycle;
      for (int p = 0; p < MAX_CORES; p++) stash_base[p] = home.model.stashes_sent[p];
    endfunction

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
      apb_bus.get();
      note_mask_write(addr, data);
      if (addr == REG_COUNTER_CTRL && data[COUNTER_CLEAR_BIT]) stash_counters_zeroed();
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
      apb_bus.put();
    endtask

    static task apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data, output bit slverr);
      apb_bus.get();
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
      apb_bus.put();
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

    // Wait until no maintenance command or way-disable sweep runs, giving a sweep just asked for time to start
    static task wait_maint_idle(string what, int limit = 20000);
      logic [31:0] status;
      int waited;
      wait_cycles(80);
      waited = 80;
      reg_read(REG_STATUS, status);
      while (status[STATUS_MAINT_BUSY] && waited < limit) begin
        wait_cycles(16);
        waited += 20;
        reg_read(REG_STATUS, status);
      end
      if (status[STATUS_MAINT_BUSY]) fail($sformatf("%s still running after %0d cycles", what, waited));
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

    // Have the home node's I/O agent write line a and stash it into a partition
    static task stash(addr_t a, int part, bit wait_answer = 1);
      int ticket;
      if (part < 0 || part >= MAX_CORES) begin
        fail($sformatf("stash of line %h to partition %0d, which fab_snp_part cannot carry", a, part));
        return;
      end
      ticket = home.model.io_request(a, part);
      if (wait_answer) wait_stash(ticket);
    endtask

    // Wait until the stash of a ticket has been answered (or lost by a reset)
    static task wait_stash(int ticket, int limit = 20000);
      int waited;
      waited = 0;
      while (!home.model.io_done.exists(ticket) && waited < limit) begin
        @(posedge clk);
        waited++;
      end
      if (!home.model.io_done.exists(ticket)) fail($sformatf("I/O write and stash %0d not answered within %0d cycles", ticket, limit));
    endtask

    static task stash_enable(logic [7:0] mask);
      reg_write(REG_STASH_CTRL, 32'(mask));
    endtask

    static task stash_counts(int part, output longint filled, output longint present, output longint dropped);
      logic [31:0] value;
      int base;
      base = REG_STASH_COUNTER_BASE + STASH_COUNTER_STRIDE * part;
      reg_read(base + CNT_STASH_FILLED, value);
      filled = value;
      reg_read(base + CNT_STASH_PRESENT, value);
      present = value;
      reg_read(base + CNT_STASH_DROPPED, value);
      dropped = value;
    endtask

    // Start the background I/O agent: on percent of its idle cycles it stashes a pool line into one of parts
    static task start_io_agent(int percent, logic [7:0] parts);
      if (io_agent_running) stop_io_agent();
      io_agent_pct = percent;
      io_agent_parts = parts;
      io_agent_on = 1;
      io_agent_running = 1;
      fork
        io_agent_loop();
      join_none
    endtask

    static task stop_io_agent();
      io_agent_on = 0;
      while (io_agent_running) @(posedge clk);
    endtask

    static task io_agent_loop();
      int choices[$];
      int core;
      int part;
      addr_t a;
      bit go;
      for (int p = 0; p < MAX_CORES; p++) if (io_agent_parts[p]) choices.push_back(p);
      while (io_agent_on) begin
        @(posedge clk);
        go = 0;
        stream_enter(STREAM_IO);
        if (!in_reset && home.model.connected && choices.size() > 0 && chance(io_agent_pct)) begin
          core = rnd(NUM_CORES);
          if (pool[core].size() > 0) begin
            a = pool[core][rnd(pool[core].size())];
            part = choices[rnd(choices.size())];
            go = 1;
          end
        end
        stream_leave();
        if (go) begin
          io_agent_stashes++;
          stash(a, part);
        end
      end
      io_agent_running = 0;
    endtask

    // Take the stashes sent so far as the counters' zero, after COUNTER_CTRL.CLEAR or a reset
    static function void stash_counters_zeroed();
      for (int p = 0; p < MAX_CORES; p++) stash_base[p] = home.model.stashes_sent[p];
    endfunction

    // Wait until every stash has had its outcome: traffic drained, queued fills aged out, installs checked
    static task stash_settle();
      int waited;
      wait_idle();
      wait_cycles(FILL_AGE_MAX + 64);
      wait_idle();
      waited = 0;
      while (stash_checks_open() > 0 && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (stash_checks_open() > 0) fail($sformatf("%0d stash installs still unchecked", stash_checks_open()));
    endtask

    // Run the I/O agent beside a random test, into every partition of the configuration
    static task stash_traffic_start(int percent = 3);
      stash_enable(8'((1 << NUM_CORES) - 1));
      start_io_agent(percent, 8'((1 << NUM_CORES) - 1));
      $display("[%0d] I/O agent started, stashing on %0d%% of its idle cycles", cycle, percent);
    endtask

    static task stash_traffic_stop();
      stop_io_agent();
      $display("[%0d] I/O agent stopped after %0d stashes", cycle, io_agent_stashes);
    endtask

    static task stash_traffic_check();
      stash_settle();
      stash_check_sums();
      if (home.model.stash_answers == 0) fail("the I/O agent sent no stash");
    endtask

    // Check that the stash counters of every partition add up to the stashes sent to it
    static task stash_check_sums(string when = "at the end");
      longint filled;
      longint present;
      longint dropped;
      longint sent;
      for (int p = 0; p < NUM_CORES; p++) begin
        stash_counts(p, filled, present, dropped);
        sent = home.model.stashes_sent[p] - stash_base[p];
        $display("[%0d] partition %0d stashes %s: %0d sent, %0d filled, %0d present, %0d dropped", cycle, p, when, sent,
                 filled, present, dropped);
        if (filled + present + dropped != sent)
          fail($sformatf("stash counters of partition %0d add up to %0d (filled %0d, present %0d, dropped %0d), %0d stashes sent",
                         p, filled + present + dropped, filled, present, dropped, sent));
      end
    endtask
  endclass
