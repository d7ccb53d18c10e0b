// Stash install checks

  longint stash_installs_checked;
  longint stash_installs_core;
  longint stash_installs_gone;
  longint stash_installs_unjudged;

  // Find the way of an installed line in the behavioral tag RAM, with the partition ID of its tag entry
  // A netlist has no RAM model storage, so its build leaves every install unjudged.
`ifdef LT_TB_GATE
  always @(negedge clk) begin
    foreach (stash_installs[i])
      if (stash_installs[i].ack_cycle >= 0 && !stash_installs[i].looked) begin
        stash_installs[i].looked = 1;
        stash_installs[i].way = -2;
      end
  end
`else
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_stash_look
    always @(negedge clk) begin
      foreach (stash_installs[i])
        if (stash_installs[i].ack_cycle >= 0 && !stash_installs[i].looked && bank_of(stash_installs[i].addr) == b) begin
          logic [1023:0] row;
          logic [TAG_CODE_W-1:0] code;
          longint unsigned tag;
          int state;
          row = '0;
          row = dut.g_bank[b].u_bank.u_tagpipe.u_tag_ram.mem[set_of(stash_installs[i].addr)];
          for (int w = 0; w < NUM_WAYS; w++) begin
            code = row[w*TAG_CODE_W +: TAG_CODE_W];
            state = int'(code[TAG_STATE_LSB +: STATE_W]);
            tag = 0;
            for (int k = 0; k < TAG_W; k++) tag[k] = code[TAG_TAG_LSB + k];
            if (state != ST_I && make_addr(b, set_of(stash_installs[i].addr), tag) == stash_installs[i].addr
                && stash_installs[i].way < 0) begin
              stash_installs[i].way = w;
              stash_installs[i].tag_part = int'(code[TAG_PART_LSB +: PART_W]);
            end
          end
          stash_installs[i].looked = 1;
        end
    end
  end
`endif

  // Note the partitions whose prefetcher has been on since reset
  // A prefetch fill of such a partition can send the READ_SHARED that follows another partition's stash.
  logic [MAX_CORES-1:0] stash_pref_parts;

  always @(posedge clk) begin
    if (!rst_n) stash_pref_parts <= '0;
    else if (apb_psel && apb_penable && apb_pwrite && apb_pready && apb_paddr >= REG_PREF_CTRL_BASE
             && apb_paddr < REG_PREF_CTRL_BASE + PREF_CTRL_STRIDE * MAX_CORES && apb_pwdata[PREF_EN_BIT])
      stash_pref_parts[(apb_paddr - REG_PREF_CTRL_BASE) / PREF_CTRL_STRIDE] <= 1'b1;
  end

  // Judge one install: a fill goes into a way of the named partition's effective mask, and a core's miss
  // that took the READ_SHARED instead goes into a way of its own partition's mask
  task automatic stash_judge(stash_install_t entry);
    logic [31:0] mask;
    logic [31:0] enabled;
    string what;
    if (entry.ack_cycle < 0 || entry.way == -1) begin
      stash_installs_gone++;
      return;
    end
    if (entry.way < 0 || tag_open(bank_of(entry.addr), set_of(entry.addr), entry.way)) begin
      stash_installs_unjudged++;
      return;
    end
    if (entry.tag_part >= MAX_CORES || !entry.parts[entry.tag_part]) begin
      stash_installs_core++;
      if (!entry.core_read && !(entry.tag_part < MAX_CORES && stash_pref_parts[entry.tag_part])) begin
        fail($sformatf("line %h stashed into partitions %b was installed by a READ_SHARED at cycle %0d in partition %0d, with no core read of it outstanding",
                       entry.addr, entry.parts, entry.read_cycle, entry.tag_part));
        return;
      end
    end
    if (entry.tag_part >= NUM_CORES) begin
      fail($sformatf("line %h installed after its stash with partition ID %0d, which the configuration lacks", entry.addr,
                     entry.tag_part));
      return;
    end
    lt_tb_steps::reg_read(REG_EFF_MASK_BASE + EFF_MASK_BANK_STRIDE * bank_of(entry.addr) + EFF_MASK_STRIDE * entry.tag_part,
                          mask);
    what = entry.parts[entry.tag_part] ? "its stash's partition" : "the partition of the core or prefetch that read it";

    // A way that the error threshold has disabled since leaves every mask without a register write
    if (!mask[entry.way]) lt_tb_steps::reg_read(REG_WAY_ENABLE_BASE + WAY_ENABLE_STRIDE * bank_of(entry.addr), enabled);
    if (mask[entry.way]) begin
      stash_installs_checked++;
    end else if (masks_dynamic || mask_write_cycle >= entry.read_cycle - stash_bound || !enabled[entry.way]) begin
      stash_installs_unjudged++;
      note($sformatf("line %h installed in way %0d outside EFF_MASK %h of partition %0d while masks were being changed",
                     entry.addr, entry.way, mask, entry.tag_part));
    end else begin
      fail($sformatf("line %h installed at cycle %0d in way %0d of bank %0d, outside EFF_MASK %h of %s %0d",
                     entry.addr, entry.ack_cycle, entry.way, bank_of(entry.addr), mask, what, entry.tag_part));
    end
  endtask

  // Judge installs as their lookups finish
  initial begin
    forever begin
      @(posedge clk);
      while (stash_installs.size() > 0 && stash_installs[0].looked) begin
        stash_install_t entry;
        entry = stash_installs[0];
        stash_judge(entry);
        void'(stash_installs.pop_front());
      end
    end
  end

  final begin
    if (home.model.stashes_sent.sum() > 0)
      $display("stashes: %0d sent, %0d answered, longest answer %0d cycles, %0d lost by reset, %0d READ_SHARED after a stash; installs %0d checked in the mask (%0d by a core's miss), %0d gone before the check, %0d not judged",
               home.model.stashes_sent.sum(), home.model.stash_answers, home.model.stash_answer_longest,
               home.model.stashes_lost, home.model.stash_reads, stash_installs_checked, stash_installs_core,
               stash_installs_gone, stash_installs_unjudged);
  end
