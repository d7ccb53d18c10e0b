// Latur-L2 top-level testbench

module lt_tb;
  import lt_tb_pkg::*;

  logic clk;
  logic rst_n;

  // Core ports, flattened as on the block
  logic [NUM_CORES-1:0] core_req_valid;
  logic [NUM_CORES-1:0] core_req_ready;
  logic [NUM_CORES*REQ_OP_W-1:0] core_req_opcode;
  logic [NUM_CORES*TXN_W-1:0] core_req_txn_id;
  logic [NUM_CORES*LA_W-1:0] core_req_addr;
  logic [NUM_CORES-1:0] core_req_beat;
  logic [NUM_CORES*BEAT_W-1:0] core_req_data;
  logic [NUM_CORES*BEAT_BYTES-1:0] core_req_byte_mask;
  logic [NUM_CORES*BEAT_WORDS-1:0] core_req_poison;
  logic [NUM_CORES-1:0] core_rsp_valid;
  logic [NUM_CORES-1:0] core_rsp_ready;
  logic [NUM_CORES-1:0] core_rsp_data_valid;
  logic [NUM_CORES*TXN_W-1:0] core_rsp_txn_id;
  logic [NUM_CORES-1:0] core_rsp_grant;
  logic [NUM_CORES-1:0] core_rsp_beat;
  logic [NUM_CORES*BEAT_W-1:0] core_rsp_data;
  logic [NUM_CORES*BEAT_WORDS-1:0] core_rsp_poison;
  logic [NUM_CORES-1:0] core_rsp_ack_valid;
  logic [NUM_CORES*TXN_W-1:0] core_rsp_ack_txn_id;
  logic [NUM_CORES-1:0] core_prb_valid;
  logic [NUM_CORES-1:0] core_prb_ready;
  logic [NUM_CORES-1:0] core_prb_type;
  logic [NUM_CORES*PRB_ID_W-1:0] core_prb_id;
  logic [NUM_CORES*LA_W-1:0] core_prb_addr;
  logic [NUM_CORES-1:0] core_pack_valid;
  logic [NUM_CORES-1:0] core_pack_ready;
  logic [NUM_CORES*PRB_ID_W-1:0] core_pack_id;
  logic [NUM_CORES*STATE_W-1:0] core_pack_state;
  logic [NUM_CORES-1:0] core_pack_beat;
  logic [NUM_CORES*BEAT_W-1:0] core_pack_data;
  logic [NUM_CORES*BEAT_WORDS-1:0] core_pack_poison;

  // Fabric port
  logic fab_req_valid;
  logic fab_req_ready;
  logic [FREQ_OP_W-1:0] fab_req_opcode;
  logic [FTXN_W-1:0] fab_req_txn_id;
  logic [LA_W-1:0] fab_req_addr;
  logic fab_snp_valid;
  logic fab_snp_ready;
  logic [FSNP_TYPE_W-1:0] fab_snp_type;
  logic [PART_W-1:0] fab_snp_part;
  logic [SNP_ID_W-1:0] fab_snp_id;
  logic [LA_W-1:0] fab_snp_addr;
  logic fab_srsp_valid;
  logic fab_srsp_ready;
  logic fab_srsp_kind;
  logic [FSRSP_ID_W-1:0] fab_srsp_id;
  logic fab_srsp_state;
  logic fab_srsp_data;
  logic fab_dn_valid;
  logic fab_dn_ready;
  logic fab_dn_kind;
  logic [FSRSP_ID_W-1:0] fab_dn_id;
  logic fab_dn_beat;
  logic [BEAT_W-1:0] fab_dn_data;
  logic [BEAT_WORDS-1:0] fab_dn_poison;
  logic fab_up_valid;
  logic fab_up_ready;
  logic fab_up_data_valid;
  logic fab_up_resp;
  logic [FTXN_W-1:0] fab_up_txn_id;
  logic fab_up_beat;
  logic [BEAT_W-1:0] fab_up_data;
  logic [BEAT_WORDS-1:0] fab_up_poison;
  logic fab_up_comp_valid;
  logic [FTXN_W-1:0] fab_up_comp_txn_id;
  logic fab_coh_req;
  logic fab_coh_ack;

  // APB
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq_err;

  // A synthesized netlist has its configuration built in and takes no parameters.
`ifdef LT_TB_GATE
  lt_l2 dut (
`else
  lt_l2 #(
    .NUM_CORES(NUM_CORES),
    .NUM_WAYS(NUM_WAYS),
    .NUM_BANKS(NUM_BANKS),
    .SETS_PER_BANK(SETS_PER_BANK),
    .MSHRS_PER_BANK(MSHRS_PER_BANK),
    .PA_WIDTH(PA_WIDTH)
  ) dut (
`endif
    .clk(clk),
    .rst_n(rst_n),
    .core_req_valid(core_req_valid),
    .core_req_ready(core_req_ready),
    .core_req_opcode(core_req_opcode),
    .core_req_txn_id(core_req_txn_id),
    .core_req_addr(core_req_addr),
    .core_req_beat(core_req_beat),
    .core_req_data(core_req_data),
    .core_req_byte_mask(core_req_byte_mask),
    .core_req_poison(core_req_poison),
    .core_rsp_valid(core_rsp_valid),
    .core_rsp_ready(core_rsp_ready),
    .core_rsp_data_valid(core_rsp_data_valid),
    .core_rsp_txn_id(core_rsp_txn_id),
    .core_rsp_grant(core_rsp_grant),
    .core_rsp_beat(core_rsp_beat),
    .core_rsp_data(core_rsp_data),
    .core_rsp_poison(core_rsp_poison),
    .core_rsp_ack_valid(core_rsp_ack_valid),
    .core_rsp_ack_txn_id(core_rsp_ack_txn_id),
    .core_prb_valid(core_prb_valid),
    .core_prb_ready(core_prb_ready),
    .core_prb_type(core_prb_type),
    .core_prb_id(core_prb_id),
    .core_prb_addr(core_prb_addr),
    .core_pack_valid(core_pack_valid),
    .core_pack_ready(core_pack_ready),
    .core_pack_id(core_pack_id),
    .core_pack_state(core_pack_state),
    .core_pack_beat(core_pack_beat),
    .core_pack_data(core_pack_data),
    .core_pack_poison(core_pack_poison),
    .fab_req_valid(fab_req_valid),
    .fab_req_ready(fab_req_ready),
    .fab_req_opcode(fab_req_opcode),
    .fab_req_txn_id(fab_req_txn_id),
    .fab_req_addr(fab_req_addr),
    .fab_snp_valid(fab_snp_valid),
    .fab_snp_ready(fab_snp_ready),
    .fab_snp_type(fab_snp_type),
    .fab_snp_id(fab_snp_id),
    .fab_snp_addr(fab_snp_addr),
    .fab_snp_part(fab_snp_part),
    .fab_srsp_valid(fab_srsp_valid),
    .fab_srsp_ready(fab_srsp_ready),
    .fab_srsp_kind(fab_srsp_kind),
    .fab_srsp_id(fab_srsp_id),
    .fab_srsp_state(fab_srsp_state),
    .fab_srsp_data(fab_srsp_data),
    .fab_dn_valid(fab_dn_valid),
    .fab_dn_ready(fab_dn_ready),
    .fab_dn_kind(fab_dn_kind),
    .fab_dn_id(fab_dn_id),
    .fab_dn_beat(fab_dn_beat),
    .fab_dn_data(fab_dn_data),
    .fab_dn_poison(fab_dn_poison),
    .fab_up_valid(fab_up_valid),
    .fab_up_ready(fab_up_ready),
    .fab_up_data_valid(fab_up_data_valid),
    .fab_up_resp(fab_up_resp),
    .fab_up_txn_id(fab_up_txn_id),
    .fab_up_beat(fab_up_beat),
    .fab_up_data(fab_up_data),
    .fab_up_poison(fab_up_poison),
    .fab_up_comp_valid(fab_up_comp_valid),
    .fab_up_comp_txn_id(fab_up_comp_txn_id),
    .fab_coh_req(fab_coh_req),
    .fab_coh_ack(fab_coh_ack),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_prdata(apb_prdata),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .irq_err(irq_err)
  );

  // L1 models, one per core
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    lt_l1_model #(
      .CORE(c)
    ) l1 (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(core_req_valid[c]),
      .req_ready(core_req_ready[c]),
      .req_opcode(core_req_opcode[c*REQ_OP_W +: REQ_OP_W]),
      .req_txn_id(core_req_txn_id[c*TXN_W +: TXN_W]),
      .req_addr(core_req_addr[c*LA_W +: LA_W]),
      .req_beat(core_req_beat[c]),
      .req_data(core_req_data[c*BEAT_W +: BEAT_W]),
      .req_byte_mask(core_req_byte_mask[c*BEAT_BYTES +: BEAT_BYTES]),
      .req_poison(core_req_poison[c*BEAT_WORDS +: BEAT_WORDS]),
      .rsp_valid(core_rsp_valid[c]),
      .rsp_ready(core_rsp_ready[c]),
      .rsp_data_valid(core_rsp_data_valid[c]),
      .rsp_txn_id(core_rsp_txn_id[c*TXN_W +: TXN_W]),
      .rsp_grant(core_rsp_grant[c]),
      .rsp_beat(core_rsp_beat[c]),
      .rsp_data(core_rsp_data[c*BEAT_W +: BEAT_W]),
      .rsp_poison(core_rsp_poison[c*BEAT_WORDS +: BEAT_WORDS]),
      .rsp_ack_valid(core_rsp_ack_valid[c]),
      .rsp_ack_txn_id(core_rsp_ack_txn_id[c*TXN_W +: TXN_W]),
      .prb_valid(core_prb_valid[c]),
      .prb_ready(core_prb_ready[c]),
      .prb_type(core_prb_type[c]),
      .prb_id(core_prb_id[c*PRB_ID_W +: PRB_ID_W]),
      .prb_addr(core_prb_addr[c*LA_W +: LA_W]),
      .pack_valid(core_pack_valid[c]),
      .pack_ready(core_pack_ready[c]),
      .pack_id(core_pack_id[c*PRB_ID_W +: PRB_ID_W]),
      .pack_state(core_pack_state[c*STATE_W +: STATE_W]),
      .pack_beat(core_pack_beat[c]),
      .pack_data(core_pack_data[c*BEAT_W +: BEAT_W]),
      .pack_poison(core_pack_poison[c*BEAT_WORDS +: BEAT_WORDS])
    );

    // Check the L2's own channel rules on this core
    lt_tb_channel_check #(
      .W(1 + TXN_W + 1 + 1 + BEAT_W + BEAT_WORDS + 1 + TXN_W)
    ) rsp_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(core_rsp_valid[c]),
      .ready(core_rsp_ready[c]),
      .payload({core_rsp_data_valid[c], core_rsp_txn_id[c*TXN_W +: TXN_W], core_rsp_grant[c], core_rsp_beat[c],
                core_rsp_data[c*BEAT_W +: BEAT_W], core_rsp_poison[c*BEAT_WORDS +: BEAT_WORDS], core_rsp_ack_valid[c],
                core_rsp_ack_txn_id[c*TXN_W +: TXN_W]})
    );
    lt_tb_channel_check #(
      .W(1 + PRB_ID_W + LA_W)
    ) prb_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(core_prb_valid[c]),
      .ready(core_prb_ready[c]),
      .payload({core_prb_type[c], core_prb_id[c*PRB_ID_W +: PRB_ID_W], core_prb_addr[c*LA_W +: LA_W]})
    );
  end

  lt_tb_channel_check #(
    .W(FREQ_OP_W + FTXN_W + LA_W)
  ) freq_check (
    .clk(clk),
    .rst_n(rst_n),
    .valid(fab_req_valid),
    .ready(fab_req_ready),
    .payload({fab_req_opcode, fab_req_txn_id, fab_req_addr})
  );
  lt_tb_channel_check #(
    .W(1 + FSRSP_ID_W + 1 + 1)
  ) srsp_check (
    .clk(clk),
    .rst_n(rst_n),
    .valid(fab_srsp_valid),
    .ready(fab_srsp_ready),
    .payload({fab_srsp_kind, fab_srsp_id, fab_srsp_state, fab_srsp_data})
  );
  lt_tb_channel_check #(
    .W(1 + FSRSP_ID_W + 1 + BEAT_W + BEAT_WORDS)
  ) dn_check (
    .clk(clk),
    .rst_n(rst_n),
    .valid(fab_dn_valid),
    .ready(fab_dn_ready),
    .payload({fab_dn_kind, fab_dn_id, fab_dn_beat, fab_dn_data, fab_dn_poison})
  );

  lt_home_model home (
    .clk(clk),
    .fab_req_valid(fab_req_valid),
    .fab_req_ready(fab_req_ready),
    .fab_req_opcode(fab_req_opcode),
    .fab_req_txn_id(fab_req_txn_id),
    .fab_req_addr(fab_req_addr),
    .fab_snp_valid(fab_snp_valid),
    .fab_snp_ready(fab_snp_ready),
    .fab_snp_type(fab_snp_type),
    .fab_snp_id(fab_snp_id),
    .fab_snp_addr(fab_snp_addr),
    .fab_snp_part(fab_snp_part),
    .fab_srsp_valid(fab_srsp_valid),
    .fab_srsp_ready(fab_srsp_ready),
    .fab_srsp_kind(fab_srsp_kind),
    .fab_srsp_id(fab_srsp_id),
    .fab_srsp_state(fab_srsp_state),
    .fab_srsp_data(fab_srsp_data),
    .fab_dn_valid(fab_dn_valid),
    .fab_dn_ready(fab_dn_ready),
    .fab_dn_kind(fab_dn_kind),
    .fab_dn_id(fab_dn_id),
    .fab_dn_beat(fab_dn_beat),
    .fab_dn_data(fab_dn_data),
    .fab_dn_poison(fab_dn_poison),
    .fab_up_valid(fab_up_valid),
    .fab_up_ready(fab_up_ready),
    .fab_up_data_valid(fab_up_data_valid),
    .fab_up_resp(fab_up_resp),
    .fab_up_txn_id(fab_up_txn_id),
    .fab_up_beat(fab_up_beat),
    .fab_up_data(fab_up_data),
    .fab_up_poison(fab_up_poison),
    .fab_up_comp_valid(fab_up_comp_valid),
    .fab_up_comp_txn_id(fab_up_comp_txn_id),
    .fab_coh_req(fab_coh_req),
    .fab_coh_ack(fab_coh_ack)
  );

  // Flip RAM bits between clock edges, through the RAM wrappers' storage
  // A netlist has no such storage, so its build refuses every flip.
`ifdef LT_TB_GATE
  always @(negedge clk) begin
    if (flip_pending) begin
      fail("bit flips need the RAM models of the RTL build");
      flip_pending = 0;
    end
  end
`else
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_inject
    always @(negedge clk) begin
      if (flip_pending && flip_bank == b) begin
        case (flip_array)
          ARR_DATA:
            dut.g_bank[b].u_bank.u_data.u_data_ram.mem[flip_entry][flip_bit] =
              ~dut.g_bank[b].u_bank.u_data.u_data_ram.mem[flip_entry][flip_bit];
          ARR_PLRU:
            dut.g_bank[b].u_bank.u_evict.u_plru.u_plru_ram.mem[flip_entry][flip_bit] =
              ~dut.g_bank[b].u_bank.u_evict.u_plru.u_plru_ram.mem[flip_entry][flip_bit];
          ARR_TAG:
            dut.g_bank[b].u_bank.u_tagpipe.u_tag_ram.mem[flip_entry][flip_bit] =
              ~dut.g_bank[b].u_bank.u_tagpipe.u_tag_ram.mem[flip_entry][flip_bit];
          ARR_DIR:
            dut.g_bank[b].u_bank.u_dir.u_dir_ram.mem[flip_entry][flip_bit] =
              ~dut.g_bank[b].u_bank.u_dir.u_dir_ram.mem[flip_entry][flip_bit];
          default: fail($sformatf("bit flips in array %0d are not supported", flip_array));
        endcase
        flips_done++;
        flip_pending = 0;
      end
    end
  end
`endif

  // Clock and cycle count
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(negedge clk) cycle = cycle + 1;

  // Check that nothing is accepted or sent during reset
  // The first edge in reset is skipped, because registers that start at a random 0 see no reset edge and are
  // only reset by that clock edge in a two-state simulator.
  int reset_edges;

  always @(posedge clk) begin
    if (rst_n) reset_edges = 0;
    else if (reset_edges < 2) reset_edges++;
    if (!rst_n && reset_edges > 1) begin
      if (core_req_ready != '0 || core_pack_ready != '0 || fab_snp_ready || fab_up_ready || apb_pready)
        fail("a ready output is high during reset");
      if (core_rsp_valid != '0 || core_prb_valid != '0 || fab_req_valid || fab_srsp_valid || fab_dn_valid || fab_coh_req)
        fail("a valid output or fab_coh_req is high during reset");
    end
  end

  // Check every control output for unknown bits from the second reset edge on
  // A design that starts from X must leave reset with these known. The flags beside a response beat count
  // only while its valid is high, like the data.
  bit known_armed;
  longint known_cycles;
  int known_failures;

  function automatic void expect_known(string name, logic value);
    if ($isunknown(value)) begin
      known_failures++;
      fail($sformatf("control output %s is unknown", name));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n && reset_edges > 1) known_armed = 1;
    if (known_armed && known_failures < 10) begin
      known_cycles++;
      for (int c = 0; c < NUM_CORES; c++) begin
        expect_known($sformatf("core_req_ready[%0d]", c), core_req_ready[c]);
        expect_known($sformatf("core_rsp_valid[%0d]", c), core_rsp_valid[c]);
        if (core_rsp_valid[c] === 1'b1) begin
          expect_known($sformatf("core_rsp_data_valid[%0d]", c), core_rsp_data_valid[c]);
          expect_known($sformatf("core_rsp_ack_valid[%0d]", c), core_rsp_ack_valid[c]);
        end
        expect_known($sformatf("core_prb_valid[%0d]", c), core_prb_valid[c]);
        expect_known($sformatf("core_pack_ready[%0d]", c), core_pack_ready[c]);
      end
      expect_known("fab_req_valid", fab_req_valid);
      expect_known("fab_snp_ready", fab_snp_ready);
      expect_known("fab_srsp_valid", fab_srsp_valid);
      expect_known("fab_dn_valid", fab_dn_valid);
      expect_known("fab_up_ready", fab_up_ready);
      expect_known("fab_coh_req", fab_coh_req);
      expect_known("apb_pready", apb_pready);
      expect_known("apb_pslverr", apb_pslverr);
      expect_known("irq_err", irq_err);
    end
  end

  final begin
    if (known_armed)
      $display("control outputs checked for unknown bits on %0d cycles, %0d unknown", known_cycles, known_failures);
    else
      $display("ERROR control outputs never checked for unknown bits, reset was not seen");
  end

  // Watchdog
  longint watchdog_limit;
  longint max_cycles;
  int wd_fired;

  function automatic int busy_total();
    int total;
    total = home_busy;
    for (int c = 0; c < NUM_CORES; c++) total += l1_busy[c];
    return total;
  endfunction

  // Time only the stretches with work outstanding, so a long register-only phase does not count against the
  // first request after it
  always @(posedge clk) begin
    if (dump_now) dump_now = 0;
    if (busy_total() == 0) last_progress = cycle;
    if (wd_fired == 0 && rst_n && busy_total() > 0 && cycle - last_progress > watchdog_limit) begin
      fail($sformatf("watchdog: no transfer for %0d cycles with work outstanding", watchdog_limit));
      dump_now = 1;
      wd_fired = 1;
    end else if (wd_fired == 0 && cycle > max_cycles) begin
      fail($sformatf("watchdog: test still running after %0d cycles", max_cycles));
      dump_now = 1;
      wd_fired = 1;
    end else if (wd_fired > 0 && ++wd_fired > 3) begin
      end_test();
    end
  end

`include "lt_tb_tasks.svh"
`include "lt_tb_err.svh"
`include "lt_tb_stash.svh"
`include "lt_tb_pref.svh"

`include "lt_tests.svh"
`include "lt_tests_err.svh"
`include "lt_tests_part.svh"
`include "lt_tests_maint.svh"
`include "lt_tests_prot.svh"
`include "lt_tests_cov.svh"
`include "lt_tests_bins.svh"
`include "lt_tests_fair.svh"
`include "lt_tests_stash.svh"
`include "lt_tests_fill.svh"
`include "lt_tests_pref.svh"
`include "lt_tests_prefperf.svh"
`include "lt_tests_order.svh"

  // Run the test named by +TEST from the group that holds it
  task automatic run_test(string name);
    bit found;
    run_test_base(name, found);
    if (!found) run_test_err(name, found);
    if (!found) run_test_part(name, found);
    if (!found) run_test_maint(name, found);
    if (!found) run_test_prot(name, found);
    if (!found) run_test_cov(name, found);
    if (!found) run_test_bins(name, found);
    if (!found) run_test_fair(name, found);
    if (!found) run_test_stash(name, found);
    if (!found) run_test_fill(name, found);
    if (!found) run_test_pref(name, found);
    if (!found) run_test_prefperf(name, found);
    if (!found) run_test_order(name, found);
    if (!found) fail($sformatf("unknown test %s", name));
  endtask

  initial begin
    // Start with an edge on rst_n so registers with random start values reset at once
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    in_reset = 1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    cycle = 0;
    errors = 0;
    wd_fired = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke_read_miss";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("VERBOSE=%d", verbose)) verbose = 0;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 20000;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 3000000;
    streams_seed(seed);
    init_salt = seed;
    ref_model = new();
    $display("TEST %s seed %0d: %0d cores, %0d ways, %0d banks, %0d sets per bank, %0d MSHRs per bank, PA %0d bits",
             test_name, seed, NUM_CORES, NUM_WAYS, NUM_BANKS, SETS_PER_BANK, MSHRS_PER_BANK, PA_WIDTH);
    run_test(test_name);
    end_test();
  end

endmodule
