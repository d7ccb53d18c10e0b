// Proof harness for lt_l2

module lt_fv_top #(
    // Bounds of the directed runs, in which core 0 reads alone against a prompt environment
    parameter int DIRECTED_PROGRESS_BOUND = 48,
    parameter int DIRECTED_TXN_BOUND = 96,
    parameter int MASK_SETTLE = 64,
    // Stall count, request age and snoop age that the progress covers must reach. They stay within
    // reach of the start-state search, far below the bounds of the free environment.
    parameter int PROGRESS_WAIT = 36,
    parameter int TXN_WAIT = 95,
    parameter int SNOOP_WAIT = 80,
    // Core 0 reads alone against a prompt environment, for the deep runs
    parameter bit DIRECTED = 1'b0,
    // Let the prover replace PACK and FDAT_UP transfers with transfers of its own
    parameter bit STRAY = 1'b0,
    // First step at which a stray transfer can come
    parameter int STRAY_FROM = 0,
    // With DIRECTED, core 0 reads line 0 and then line 1 unique and stores into line 0, and
    // partition 0 has way 0 alone, so line 0 is evicted with a probe and a WRITE_BACK
    parameter bit DIRTY_EVICT = 1'b0,
    // Partition IDs and effective masks are cut to free values, for the allocation run
    parameter bit FREE_PART = 1'b0,
    // The pushes of lt_prefetch are cut to free prefetch fills of the harness's lines
    parameter bit PREF_FREE = 1'b0,
    // MSHRs per bank, 2 in the proof configuration and 3 for the fill-join run
    parameter int MSHRS_PER_BANK = 2
) (
    input logic clk,

    // Free choices of the prover, per core
    input logic [1:0] pick_req,
    input logic [5:0] pick_op,
    input logic [3:0] pick_line,
    input logic [3:0] pick_id,
    input logic [1:0] pick_rsp_ready,
    input logic [1:0] pick_prb_ready,
    input logic [1:0] pick_pack,
    input logic [3:0] pick_pack_line,
    input logic [1:0] pick_silent,
    input logic [1:0] pick_silent_store,
    input logic [3:0] pick_silent_line,

    // Free choices of the prover, home node
    input logic       pick_req_ready,
    input logic       pick_resp_e,
    input logic       pick_srsp_ready,
    input logic       pick_dn_ready,
    input logic       pick_fill,
    input logic [0:0] pick_fill_idx,
    input logic       pick_comp,
    input logic [2:0] pick_comp_idx,
    input logic       pick_snoop,
    input logic       pick_snoop_type,
    input logic [1:0] pick_snoop_line,
    input logic       pick_stash,
    input logic [2:0] pick_stash_part,
    input logic       pick_connect,

    // Partition override and stash enables, taken in the reset cycle
    input logic       pick_cfg_on,
    input logic       pick_cfg_part,
    input logic [3:0] pick_cfg_mask,
    input logic [1:0] pick_cfg_stash,

    // Stray transfers, used only with STRAY
    input logic [ 1:0] pick_stray_pack,
    input logic [13:0] pick_stray_pack_id,
    input logic [ 3:0] pick_stray_pack_state,
    input logic [ 1:0] pick_stray_pack_beat,
    input logic        pick_stray_fill,
    input logic [ 6:0] pick_stray_fill_id,
    input logic        pick_stray_fill_beat,
    input logic        pick_stray_comp,
    input logic [ 6:0] pick_stray_comp_id,

    // Prefetch pushes, used only to search the start states of the pref tasks
    input logic       pick_pref,
    input logic [0:0] pick_pref_part,
    input logic [1:0] pick_pref_line
);
  // Proof configuration, as in the proof file list
  localparam int NUM_CORES = 2;
  localparam int NUM_WAYS = 4;
  localparam int NUM_BANKS = 1;
  localparam int SETS_PER_BANK = 4;
  localparam int PA_WIDTH = 16;

  `include "lt_defs.vh"
  `include "lt_regs.vh"
  `include "lt_bounds.vh"

  // Figures of the abstract L1s and home node, and the bounds of the chains at the proof configuration
  localparam int PROBE_TAKE = 3;
  localparam int PROBE_ANSWER = 4;
  localparam int HOME_READ = 8;
  localparam int HOME_WRITE = 11;
  localparam int FABRIC_STALL = 2;
  localparam int PROGRESS_BOUND = lt_progress_bound(
      NUM_BANKS, MSHRS_PER_BANK, PROBE_TAKE, PROBE_ANSWER, HOME_READ, HOME_WRITE
  );
  localparam int TXN_BOUND = lt_request_bound(
      NUM_CORES, NUM_BANKS, MSHRS_PER_BANK, PROBE_TAKE, PROBE_ANSWER, HOME_READ, HOME_WRITE
  );
  localparam int SNOOP_BOUND = lt_snoop_bound(
      NUM_BANKS, MSHRS_PER_BANK, PROBE_TAKE, PROBE_ANSWER, FABRIC_STALL
  );

  localparam int LA_W = PA_WIDTH - OFFSET_W;
  localparam int NUM_LINES = 4;
  localparam int NUM_IDS = 4;
  localparam int AGE_W = 14;
  localparam int MIDX_W = MSHRS_PER_BANK > 2 ? 2 : 1;
  localparam int PROGRESS_LIMIT = DIRECTED ? DIRECTED_PROGRESS_BOUND : PROGRESS_BOUND;
  localparam int TXN_LIMIT = DIRECTED ? DIRECTED_TXN_BOUND : TXN_BOUND;

  // Three lines of set 0 and one of set 1
  localparam logic [4*LA_W-1:0] LINE_ADDR = {10'h001, 10'h008, 10'h004, 10'h000};

  // Reset in the first cycle only
  logic rst_done = 1'b0;
  wire  rst_n = rst_done;

  always_ff @(posedge clk) rst_done <= 1'b1;

  // Count steps up to the stray window
  logic [7:0] step_q = 8'd0;
  always_ff @(posedge clk) if (step_q != 8'hff) step_q <= step_q + 8'd1;

  logic stray_open;
  assign stray_open = STRAY && (step_q >= STRAY_FROM);

  // Partition override and stash enables chosen once per trace
  logic cfg_on;
  logic cfg_part;
  logic [NUM_WAYS-1:0] cfg_mask;
  logic [NUM_CORES-1:0] cfg_stash;

  always_ff @(posedge clk) begin
    if (!rst_done) begin
      cfg_on    <= ((pick_cfg_on && !DIRECTED) || DIRTY_EVICT) && !FREE_PART;
      cfg_part  <= DIRTY_EVICT ? 1'b0 : pick_cfg_part;
      cfg_mask  <= DIRTY_EVICT ? 4'b0001 : pick_cfg_mask;
      cfg_stash <= DIRECTED ? '0 : pick_cfg_stash;
    end
  end

  // Write CTRL.PART_EN and one PART_OVERRIDE, then STASH_CTRL, before the cores start. A write
  // that the trace does not need is skipped, so a trace without either takes one cycle.
  localparam logic [1:0] CFG_SETUP = 2'd0;
  localparam logic [1:0] CFG_ACCESS = 2'd1;
  localparam logic [1:0] CFG_DONE = 2'd2;

  localparam logic [1:0] WRITE_CTRL = 2'd0;
  localparam logic [1:0] WRITE_OVERRIDE = 2'd1;
  localparam logic [1:0] WRITE_STASH = 2'd2;
  localparam logic [1:0] WRITE_NONE = 2'd3;

  logic [1:0] cfg_state_q;
  logic [1:0] cfg_write_q;
  logic [1:0] cfg_write;
  logic [1:0] cfg_write_next;
  logic apb_psel;
  logic apb_penable;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq_err;
  logic cfg_done;

  // Pick the write in progress and the one after it
  always_comb begin
    cfg_write = cfg_write_q;
    if (cfg_write == WRITE_CTRL && !cfg_on) cfg_write = WRITE_STASH;
    if (cfg_write == WRITE_STASH && cfg_stash == '0) cfg_write = WRITE_NONE;
    case (cfg_write)
      WRITE_CTRL: cfg_write_next = WRITE_OVERRIDE;
      WRITE_OVERRIDE: cfg_write_next = (cfg_stash != '0) ? WRITE_STASH : WRITE_NONE;
      default: cfg_write_next = WRITE_NONE;
    endcase
  end

  assign apb_psel = cfg_state_q != CFG_DONE && cfg_write != WRITE_NONE;
  assign apb_penable = cfg_state_q == CFG_ACCESS;
  assign apb_paddr = (cfg_write == WRITE_CTRL) ? REG_CTRL :
      (cfg_write == WRITE_OVERRIDE) ? REG_PART_OVERRIDE_BASE + {11'd0, cfg_part} * PART_OVERRIDE_STRIDE :
      REG_STASH_CTRL;
  assign apb_pwdata = (cfg_write == WRITE_CTRL) ? (32'd1 << CTRL_PART_EN) :
      (cfg_write == WRITE_OVERRIDE) ? ((32'd1 << OVERRIDE_EN_BIT) | {28'd0, cfg_mask}) :
      {{(APB_DATA_W - NUM_CORES) {1'b0}}, cfg_stash};
  assign cfg_done = cfg_state_q == CFG_DONE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_state_q <= CFG_SETUP;
      cfg_write_q <= WRITE_CTRL;
    end else begin
      case (cfg_state_q)
        CFG_SETUP: cfg_state_q <= (cfg_write == WRITE_NONE) ? CFG_DONE : CFG_ACCESS;
        CFG_ACCESS:
        if (apb_pready) begin
          cfg_state_q <= (cfg_write_next == WRITE_NONE) ? CFG_DONE : CFG_SETUP;
          cfg_write_q <= cfg_write_next;
        end
        default: cfg_state_q <= CFG_DONE;
      endcase
    end
  end

  // Expected allocation mask of a partition
  function automatic logic [NUM_WAYS-1:0] expected_mask(input logic part);
    if (cfg_on && part == cfg_part && cfg_mask != '0) expected_mask = cfg_mask;
    else expected_mask = {NUM_WAYS{1'b1}};
  endfunction

  // Core port wires
  logic [NUM_CORES-1:0] core_req_valid;
  logic [NUM_CORES-1:0] core_req_ready;
  logic [NUM_CORES*3-1:0] core_req_opcode;
  logic [NUM_CORES*5-1:0] core_req_txn_id;
  logic [NUM_CORES*LA_W-1:0] core_req_addr;
  logic [NUM_CORES-1:0] core_req_beat;
  logic [NUM_CORES-1:0] core_rsp_valid;
  logic [NUM_CORES-1:0] core_rsp_ready;
  logic [NUM_CORES-1:0] core_rsp_data_valid;
  logic [NUM_CORES*5-1:0] core_rsp_txn_id;
  logic [NUM_CORES-1:0] core_rsp_grant;
  logic [NUM_CORES-1:0] core_rsp_beat;
  logic [NUM_CORES*BEAT_W-1:0] core_rsp_data;
  logic [NUM_CORES*BEAT_WORDS-1:0] core_rsp_poison;
  logic [NUM_CORES-1:0] core_rsp_ack_valid;
  logic [NUM_CORES*5-1:0] core_rsp_ack_txn_id;
  logic [NUM_CORES-1:0] core_prb_valid;
  logic [NUM_CORES-1:0] core_prb_ready;
  logic [NUM_CORES-1:0] core_prb_type;
  logic [NUM_CORES*7-1:0] core_prb_id;
  logic [NUM_CORES*LA_W-1:0] core_prb_addr;
  logic [NUM_CORES-1:0] core_pack_valid;
  logic [NUM_CORES-1:0] core_pack_ready;
  logic [NUM_CORES*7-1:0] core_pack_id;
  logic [NUM_CORES*2-1:0] core_pack_state;
  logic [NUM_CORES-1:0] core_pack_beat;

  // Fabric port wires
  logic fab_req_valid;
  logic fab_req_ready;
  logic [1:0] fab_req_opcode;
  logic [6:0] fab_req_txn_id;
  logic [LA_W-1:0] fab_req_addr;
  logic fab_snp_valid;
  logic fab_snp_ready;
  logic [FSNP_TYPE_W-1:0] fab_snp_type;
  logic [PART_W-1:0] fab_snp_part;
  logic [7:0] fab_snp_id;
  logic [LA_W-1:0] fab_snp_addr;
  logic fab_srsp_valid;
  logic fab_srsp_ready;
  logic fab_srsp_kind;
  logic [7:0] fab_srsp_id;
  logic fab_srsp_state;
  logic fab_srsp_data;
  logic fab_dn_valid;
  logic fab_dn_ready;
  logic fab_dn_kind;
  logic [7:0] fab_dn_id;
  logic fab_dn_beat;
  logic [BEAT_W-1:0] fab_dn_data;
  logic [BEAT_WORDS-1:0] fab_dn_poison;
  logic fab_up_valid;
  logic fab_up_ready;
  logic fab_up_data_valid;
  logic fab_up_resp;
  logic [6:0] fab_up_txn_id;
  logic fab_up_beat;
  logic fab_up_comp_valid;
  logic [6:0] fab_up_comp_txn_id;
  logic fab_coh_req;
  logic fab_coh_ack;

  // Design under proof; every data value is zero because no property reads data
  lt_l2 #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH)
  ) u_l2 (
      .clk(clk),
      .rst_n(rst_n),
      .core_req_valid(core_req_valid),
      .core_req_ready(core_req_ready),
      .core_req_opcode(core_req_opcode),
      .core_req_txn_id(core_req_txn_id),
      .core_req_addr(core_req_addr),
      .core_req_beat(core_req_beat),
      .core_req_data('0),
      .core_req_byte_mask({NUM_CORES * BEAT_BYTES{1'b1}}),
      .core_req_poison('0),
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
      .core_pack_data('0),
      .core_pack_poison('0),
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
      .fab_up_data('0),
      .fab_up_poison('0),
      .fab_up_comp_valid(fab_up_comp_valid),
      .fab_up_comp_txn_id(fab_up_comp_txn_id),
      .fab_coh_req(fab_coh_req),
      .fab_coh_ack(fab_coh_ack),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(1'b1),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq_err(irq_err)
  );

  // Abstract L1s
  logic [NUM_CORES-1:0] l1_pack_valid;
  logic [NUM_CORES*7-1:0] l1_pack_id;
  logic [NUM_CORES*2-1:0] l1_pack_state;
  logic [NUM_CORES-1:0] l1_pack_beat;
  logic [NUM_CORES*2*NUM_LINES-1:0] l1_state;
  logic [NUM_CORES*NUM_IDS*AGE_W-1:0] l1_age;
  logic [NUM_CORES*NUM_IDS-1:0] l1_open;
  logic [NUM_CORES-1:0] l1_bad_rsp;
  logic [NUM_CORES-1:0] l1_bad_upgrade_ack;
  logic [NUM_CORES-1:0] l1_bad_probe;

  // Script the eviction: line 0 first, then line 1, and a store into line 0
  logic evict_second_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) evict_second_q <= 1'b0;
    else if (core_req_valid[0] && core_req_ready[0]) evict_second_q <= 1'b1;
  end

  logic [1:0] evict_req;
  logic [3:0] evict_line;
  logic [1:0] evict_silent;
  logic [1:0] evict_store;
  logic [3:0] evict_silent_line;
  assign evict_req = DIRTY_EVICT ? 2'b01 : pick_req;
  assign evict_line = DIRTY_EVICT ? {3'b000, evict_second_q} : pick_line;
  assign evict_silent = DIRTY_EVICT ? 2'b01 : pick_silent;
  assign evict_store = DIRTY_EVICT ? 2'b01 : pick_silent_store;
  assign evict_silent_line = DIRTY_EVICT ? 4'b0000 : pick_silent_line;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_l1
    lt_fv_l1 #(
        .LA_W(LA_W),
        .NUM_LINES(NUM_LINES),
        .LINE_ADDR(LINE_ADDR),
        .NUM_IDS(NUM_IDS),
        .AGE_W(AGE_W)
    ) u_l1 (
        .clk(clk),
        .rst_n(rst_n),
        .start_ok(cfg_done),
        .pick_req(evict_req[core] && !(DIRECTED && core != 0)),
        .pick_op(DIRTY_EVICT ? OP_RD_UNIQUE : DIRECTED ? OP_RD_SHARED : pick_op[core*3+:3]),
        .pick_line(evict_line[core*2+:2]),
        .pick_id(DIRTY_EVICT ? evict_line[core*2+:2] : pick_id[core*2+:2]),
        .pick_rsp_ready(pick_rsp_ready[core] || DIRECTED),
        .pick_prb_ready(pick_prb_ready[core] || DIRECTED),
        .pick_pack(pick_pack[core] || DIRECTED),
        .pick_pack_line(pick_pack_line[core*2+:2]),
        .pick_silent(evict_silent[core] && (!DIRECTED || DIRTY_EVICT)),
        .pick_silent_store(evict_store[core]),
        .pick_silent_line(evict_silent_line[core*2+:2]),
        .req_valid(core_req_valid[core]),
        .req_ready(core_req_ready[core]),
        .req_opcode(core_req_opcode[core*3+:3]),
        .req_txn_id(core_req_txn_id[core*5+:5]),
        .req_addr(core_req_addr[core*LA_W+:LA_W]),
        .req_beat(core_req_beat[core]),
        .rsp_valid(core_rsp_valid[core]),
        .rsp_ready(core_rsp_ready[core]),
        .rsp_data_valid(core_rsp_data_valid[core]),
        .rsp_txn_id(core_rsp_txn_id[core*5+:5]),
        .rsp_grant(core_rsp_grant[core]),
        .rsp_beat(core_rsp_beat[core]),
        .rsp_ack_valid(core_rsp_ack_valid[core]),
        .rsp_ack_txn_id(core_rsp_ack_txn_id[core*5+:5]),
        .prb_valid(core_prb_valid[core]),
        .prb_ready(core_prb_ready[core]),
        .prb_type(core_prb_type[core]),
        .prb_id(core_prb_id[core*7+:7]),
        .prb_addr(core_prb_addr[core*LA_W+:LA_W]),
        .pack_valid(l1_pack_valid[core]),
        .pack_ready(core_pack_ready[core]),
        .pack_id(l1_pack_id[core*7+:7]),
        .pack_state(l1_pack_state[core*2+:2]),
        .pack_beat(l1_pack_beat[core]),
        .line_state(l1_state[core*2*NUM_LINES+:2*NUM_LINES]),
        .txn_age(l1_age[core*NUM_IDS*AGE_W+:NUM_IDS*AGE_W]),
        .txn_open(l1_open[core*NUM_IDS+:NUM_IDS]),
        .bad_rsp(l1_bad_rsp[core]),
        .bad_upgrade_ack(l1_bad_upgrade_ack[core]),
        .bad_probe(l1_bad_probe[core])
    );
  end

  // Abstract home node
  logic home_up_valid;
  logic home_up_data_valid;
  logic [6:0] home_up_txn_id;
  logic home_up_beat;
  logic home_up_comp_valid;
  logic [6:0] home_up_comp_txn_id;
  logic connected;
  logic [2*NUM_LINES-1:0] home_view;
  logic [NUM_LINES*AGE_W-1:0] snoop_age;
  logic [NUM_LINES-1:0] snoop_open;
  logic home_bad_fabric;
  logic home_bad_snoop_answer;
  logic home_bad_unconnected;

  lt_fv_home #(
      .LA_W(LA_W),
      .NUM_LINES(NUM_LINES),
      .LINE_ADDR(LINE_ADDR),
      .NUM_MSHRS(MSHRS_PER_BANK),
      .AGE_W(AGE_W),
      .IDX_W(MIDX_W)
  ) u_home (
      .clk(clk),
      .rst_n(rst_n),
      .pick_req_ready(pick_req_ready || DIRECTED),
      .pick_resp_e(pick_resp_e),
      .pick_srsp_ready(pick_srsp_ready || DIRECTED),
      .pick_dn_ready(pick_dn_ready || DIRECTED),
      .pick_fill(pick_fill || DIRECTED),
      .pick_fill_idx(pick_fill_idx),
      .pick_comp(pick_comp || DIRECTED),
      .pick_comp_idx(pick_comp_idx),
      .pick_snoop(pick_snoop && !DIRECTED),
      .pick_snoop_type(pick_snoop_type),
      .pick_snoop_line(pick_snoop_line),
      .pick_stash(pick_stash && !DIRECTED),
      .pick_stash_part(pick_stash_part),
      .pick_connect(pick_connect || DIRECTED),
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
      .fab_up_valid(home_up_valid),
      .fab_up_ready(fab_up_ready),
      .fab_up_data_valid(home_up_data_valid),
      .fab_up_resp(fab_up_resp),
      .fab_up_txn_id(home_up_txn_id),
      .fab_up_beat(home_up_beat),
      .fab_up_comp_valid(home_up_comp_valid),
      .fab_up_comp_txn_id(home_up_comp_txn_id),
      .fab_coh_req(fab_coh_req),
      .fab_coh_ack(fab_coh_ack),
      .connected(connected),
      .l2_state(home_view),
      .snoop_age(snoop_age),
      .snoop_open(snoop_open),
      .bad_fabric(home_bad_fabric),
      .bad_snoop_answer(home_bad_snoop_answer),
      .bad_unconnected(home_bad_unconnected)
  );

  // Replace PACK transfers with stray ones
  // The models still count a replaced transfer as made, so after a stray transfer only the
  // bank report property holds, and every other property is off in this environment.
  logic [NUM_CORES-1:0] stray_pack;
  assign stray_pack = stray_open ? pick_stray_pack : '0;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_stray_pack
    assign core_pack_valid[core] = stray_pack[core] || l1_pack_valid[core];
    assign core_pack_id[core*7+:7] = stray_pack[core] ? pick_stray_pack_id[core*7+:7] : l1_pack_id[core*7+:7];
    assign core_pack_state[core*2+:2] =
        stray_pack[core] ? pick_stray_pack_state[core*2+:2] : l1_pack_state[core*2+:2];
    assign core_pack_beat[core] = stray_pack[core] ? pick_stray_pack_beat[core] : l1_pack_beat[core];
  end

  // Replace fill beats and COMPs with stray ones
  logic stray_fill;
  logic stray_comp;
  assign stray_fill = stray_open && pick_stray_fill;
  assign stray_comp = stray_open && pick_stray_comp;
  assign fab_up_valid = home_up_valid || stray_fill || stray_comp;
  assign fab_up_data_valid = home_up_data_valid || stray_fill;
  assign fab_up_txn_id = stray_fill ? pick_stray_fill_id : home_up_txn_id;
  assign fab_up_beat = stray_fill ? pick_stray_fill_beat : home_up_beat;
  assign fab_up_comp_valid = home_up_comp_valid || stray_comp;
  assign fab_up_comp_txn_id = stray_comp ? pick_stray_comp_id : home_up_comp_txn_id;

  // Fold the L1 states into per-line holder counts
  logic single_writer_ok;
  logic home_view_ok;
  logic inclusion_ok;
  logic progress_ok;
  logic snoop_progress_ok;
  logic way_mask_ok;
  logic [NUM_LINES-1:0] held_any;
  logic [NUM_LINES-1:0] held_owned;
  logic [1:0] state_of;
  logic [1:0] owners;
  logic [1:0] holders;
  logic [LA_W-1:0] freq_addr;

  always_comb begin
    single_writer_ok = 1'b1;
    home_view_ok = 1'b1;
    held_any = '0;
    held_owned = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      owners  = 2'd0;
      holders = 2'd0;
      for (int core = 0; core < NUM_CORES; core++) begin
        state_of = l1_state[core*2*NUM_LINES+2*line+:2];
        if (state_of == ST_E || state_of == ST_M) owners = owners + 2'd1;
        if (state_of != ST_I) holders = holders + 2'd1;
      end
      held_any[line]   = holders != 2'd0;
      held_owned[line] = owners != 2'd0;
      if (owners > 2'd1 || (owners == 2'd1 && holders > 2'd1)) single_writer_ok = 1'b0;
      if (owners != 2'd0 && home_view[2*line+:2] != 2'd2) home_view_ok = 1'b0;
      if (holders != 2'd0 && home_view[2*line+:2] == 2'd0) home_view_ok = 1'b0;
    end
  end

  // A read leaves for the fabric only for a line no L1 can still hold that way
  always_comb begin
    inclusion_ok = 1'b1;
    for (int line = 0; line < NUM_LINES; line++) begin
      freq_addr = LINE_ADDR[line*LA_W+:LA_W];
      if (fab_req_valid && fab_req_ready && fab_req_addr == freq_addr) begin
        if (fab_req_opcode == FOP_READ_SHARED && held_any[line]) inclusion_ok = 1'b0;
        if (fab_req_opcode == FOP_READ_UNIQUE && held_owned[line]) inclusion_ok = 1'b0;
      end
    end
  end

  // Count cycles without a finished request while any is open
  logic [NUM_CORES*NUM_IDS-1:0] l1_open_q;
  logic [AGE_W-1:0] stall_q;
  logic txn_bound_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_open_q <= '0;
      stall_q   <= '0;
    end else begin
      l1_open_q <= l1_open;
      if (l1_open == '0 || (l1_open_q & ~l1_open) != '0) stall_q <= '0;
      else if (stall_q != {AGE_W{1'b1}}) stall_q <= stall_q + 1'b1;
    end
  end

  always_comb begin
    progress_ok  = stall_q < PROGRESS_LIMIT;
    txn_bound_ok = 1'b1;
    for (int index = 0; index < NUM_CORES * NUM_IDS; index++) begin
      if (l1_open[index] && l1_age[index*AGE_W+:AGE_W] >= TXN_LIMIT) txn_bound_ok = 1'b0;
    end
    snoop_progress_ok = 1'b1;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (snoop_open[line] && snoop_age[line*AGE_W+:AGE_W] >= SNOOP_BOUND) snoop_progress_ok = 1'b0;
    end
  end

  // Allocation point: the MSHR allocation of a miss at T4 names the target way
  wire alloc_t4 = u_l2.g_bank[0].u_bank.tp_mshr_alloc_t4;
  wire [1:0] alloc_kind_t4 = u_l2.g_bank[0].u_bank.tp_mshr_alloc_kind_t4;
  wire [1:0] alloc_way_t4 = u_l2.g_bank[0].u_bank.tp_mshr_alloc_way_t4;
  wire alloc_core_t4 = u_l2.g_bank[0].u_bank.tp_mshr_alloc_core_t4;
  wire [4:0] alloc_txn_t4 = u_l2.g_bank[0].u_bank.tp_mshr_alloc_txn_t4;
  wire [MIDX_W-1:0] alloc_idx_t4 = u_l2.g_bank[0].u_bank.tp_mshr_alloc_idx_t4;
  wire [LA_W-1:0] alloc_addr_t4 = u_l2.g_bank[0].u_bank.tp_mshr_alloc_addr_t4;
  wire [2:0] alloc_opcode_t4 = u_l2.g_bank[0].u_bank.tp_mshr_alloc_opcode_t4;
  wire [PART_W-1:0] alloc_fill_part_t4 = u_l2.g_bank[0].u_bank.tp_mshr_alloc_part_t4;

  // Internal fills: pushes from the snoop tracker, fill allocations at T4 and the outcome report
  // of each fill pass, which the bank registers and so gives one cycle after T4
  localparam logic [2:0] OP_FILL = 3'd7;
  wire fill_push = u_l2.fab_ifill_valid[0];
  wire [PART_W-1:0] fill_push_part = u_l2.fab_ifill_part;
  wire [LA_W-1:0] fill_push_addr = u_l2.fab_ifill_addr;
  wire fill_event = u_l2.bk_ifill_evt_valid[0];
  wire [FILL_OUT_W-1:0] fill_outcome = u_l2.bk_ifill_evt_outcome[FILL_OUT_W-1:0];
  wire [PART_W-1:0] fill_event_part = u_l2.bk_ifill_evt_part[PART_W-1:0];
  wire stash_bad_part_error = u_l2.fab_prot_err[PROT_STASH_BAD_PART];
  wire fill_filled_t4 = alloc_t4 && alloc_opcode_t4 == OP_FILL;
  wire [PART_W-1:0] fill_part_t4 = alloc_fill_part_t4;
  wire alloc_pref_t4 = fill_filled_t4 && u_l2.g_bank[0].u_bank.u_tagpipe.pref_t4;
  wire stash_filled_t4 = fill_filled_t4 && !alloc_pref_t4;

  // A fill that took an MSHR is not a demand allocation of any core
  wire alloc_miss_t4 = alloc_t4 && alloc_kind_t4 == 2'd0 && !fill_filled_t4;

  // Find the line of an address of the harness
  function automatic logic [2:0] line_of(input logic [LA_W-1:0] addr);
    line_of = 3'd4;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (addr == LINE_ADDR[line*LA_W+:LA_W]) line_of = 3'(line);
    end
  endfunction

  // Follow each stash from its acceptance to its answer, its push and its protocol error
  wire stash_take = fab_snp_valid && fab_snp_ready && fab_snp_type == FSNP_STASH;
  wire [1:0] stash_line = fab_snp_id[1:0];
  wire stash_good_part = fab_snp_part < PART_W'(NUM_CORES);
  wire snoop_answer = fab_srsp_valid && fab_srsp_ready && fab_srsp_kind == FSRSP_SNP_RESP;
  wire [2:0] push_line = line_of(fill_push_addr);
  wire [2:0] alloc_line = line_of(alloc_addr_t4);

  logic [NUM_LINES-1:0] stash_open_q;
  logic [NUM_LINES-1:0] stash_bad_q;
  logic [NUM_LINES*NUM_CORES-1:0] push_wait_q;
  logic [NUM_LINES*NUM_CORES-1:0] pushed_q;
  logic [MSHRS_PER_BANK-1:0] fill_mshr_q;
  logic [NUM_LINES-1:0] bad_clear;
  logic fill_alloc_q;
  logic [PART_W-1:0] fill_alloc_part_q;

  // Clear the lowest bad-partition stash on each error
  always_comb begin
    bad_clear = '0;
    for (int line = NUM_LINES - 1; line >= 0; line--) begin
      if (stash_bad_part_error && stash_bad_q[line]) begin
        bad_clear = '0;
        bad_clear[line] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_open_q <= '0;
      stash_bad_q <= '0;
      push_wait_q <= '0;
      pushed_q <= '0;
      fill_mshr_q <= '0;
      fill_alloc_q <= 1'b0;
      fill_alloc_part_q <= '0;
    end else begin
      fill_alloc_q <= fill_filled_t4;
      fill_alloc_part_q <= fill_part_t4;
      if (snoop_answer && fab_srsp_id[7:2] == 6'd0) stash_open_q[fab_srsp_id[1:0]] <= 1'b0;
      stash_bad_q <= stash_bad_q & ~bad_clear;
      if (fill_push && push_line < 3'd4 && fill_push_part < PART_W'(NUM_CORES)) begin
        push_wait_q[push_line[1:0]*NUM_CORES+int'(fill_push_part)] <= 1'b0;
        pushed_q[push_line[1:0]*NUM_CORES+int'(fill_push_part)] <= 1'b1;
      end
      if (stash_filled_t4 && alloc_line < 3'd4 && fill_part_t4 < PART_W'(NUM_CORES))
        pushed_q[alloc_line[1:0]*NUM_CORES+int'(fill_part_t4)] <= 1'b0;
      if (stash_take) begin
        stash_open_q[stash_line] <= 1'b1;
        if (!stash_good_part) stash_bad_q[stash_line] <= 1'b1;
        else if (cfg_stash[fab_snp_part[0]]) push_wait_q[stash_line*NUM_CORES+int'(fab_snp_part[0])] <= 1'b1;
      end

      // Mark a fill's MSHR until its read goes out
      if (fab_req_valid && fab_req_ready && fab_req_txn_id[4] == FTXN_KIND_MSHR)
        fill_mshr_q[fab_req_txn_id[MIDX_W-1:0]] <= 1'b0;
      if (fill_filled_t4) fill_mshr_q[alloc_idx_t4] <= 1'b1;
    end
  end

  // A push follows a stash of an enabled partition that the configuration has, once per stash
  logic fill_push_ok;
  assign fill_push_ok = !fill_push ||
      (push_line < 3'd4 && fill_push_part < PART_W'(NUM_CORES) &&
       push_wait_q[push_line[1:0]*NUM_CORES+int'(fill_push_part)]);

  // A fill takes an MSHR for a line that its partition had pushed, and its outcome report says
  // filled, for that partition, exactly in the cycle after
  logic fill_alloc_ok;
  assign fill_alloc_ok = (!stash_filled_t4 ||
      (alloc_line < 3'd4 && fill_part_t4 < PART_W'(NUM_CORES) &&
       pushed_q[alloc_line[1:0]*NUM_CORES+int'(fill_part_t4)])) &&
      ((fill_event && fill_outcome == FILL_FILLED) == fill_alloc_q) &&
      (!fill_alloc_q || fill_event_part == fill_alloc_part_q);

  // The error comes only for a stash of a missing partition, and by the time its answer leaves
  logic stash_error_ok;
  assign stash_error_ok = !(stash_bad_part_error && stash_bad_q == '0) &&
      !(snoop_answer && fab_srsp_id[7:2] == 6'd0 && stash_bad_q[fab_srsp_id[1:0]] &&
        !bad_clear[fab_srsp_id[1:0]]);

  // Count down the mask update window after each register write
  logic [AGE_W-1:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle_q <= '0;
    else if (apb_psel && apb_penable && apb_pready && cfg_write != WRITE_STASH)
      settle_q <= AGE_W'(MASK_SETTLE);
    else if (settle_q != '0) settle_q <= settle_q - 1'b1;
  end

  // Inside the window the old mask (every way) is allowed as well, so only later allocations are checked
  always_comb begin
    way_mask_ok = 1'b1;
    if (alloc_miss_t4 && cfg_done && settle_q == '0) begin
      way_mask_ok = expected_mask(alloc_core_t4) [alloc_way_t4];
    end
    if (fill_filled_t4 && cfg_done && settle_q == '0) begin
      way_mask_ok = fill_part_t4 < PART_W'(NUM_CORES) && expected_mask(fill_part_t4[0]) [alloc_way_t4];
    end
  end

  // Values at the cuts of the allocation run
  localparam int MASK_W = NUM_CORES * NUM_WAYS;
  wire [NUM_CORES*PART_W-1:0] cut_core_part = u_l2.csr_core_part;
  wire [MASK_W-1:0] cut_eff_mask = u_l2.part_eff_mask;

  // Keep the partition of each request from its acceptance, and the masks of the cycle before
  logic [NUM_CORES*NUM_IDS*PART_W-1:0] txn_part_q;
  logic [MASK_W-1:0] eff_mask_t3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txn_part_q  <= '0;
      eff_mask_t3 <= '0;
    end else begin
      eff_mask_t3 <= cut_eff_mask;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (core_req_valid[core] && core_req_ready[core] &&
            !(core_req_opcode[core*3+:3] == OP_WRITE_BACK && core_req_beat[core])) begin
          txn_part_q[(core*NUM_IDS+int'(core_req_txn_id[core*5+:2]))*PART_W+:PART_W] <=
              cut_core_part[core*PART_W+:PART_W];
        end
      end
    end
  end

  // A miss allocates a way of its partition's mask as the bank saw it at T3
  logic alloc_mask_ok;
  logic [PART_W-1:0] alloc_part;
  logic [NUM_WAYS-1:0] alloc_mask;
  logic [NUM_WAYS-1:0] fill_mask;

  always_comb begin
    alloc_part = txn_part_q[(int'(alloc_core_t4)*NUM_IDS+int'(alloc_txn_t4[1:0]))*PART_W+:PART_W];
    alloc_mask = '0;
    for (int part = 0; part < NUM_CORES; part++) begin
      if (alloc_part == PART_W'(part)) alloc_mask = eff_mask_t3[part*NUM_WAYS+:NUM_WAYS];
    end
    alloc_mask_ok = !alloc_miss_t4 || alloc_mask[alloc_way_t4];

    // A fill allocates inside the mask of the partition it names
    fill_mask = '0;
    for (int part = 0; part < NUM_CORES; part++) begin
      if (fill_part_t4 == PART_W'(part)) fill_mask = eff_mask_t3[part*NUM_WAYS+:NUM_WAYS];
    end
    if (fill_filled_t4) alloc_mask_ok = fill_mask[alloc_way_t4];
  end

  // The register block never holds a partition ID of NUM_CORES or more
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_part_range
    a_part_range :
    assume property (@(posedge clk) !FREE_PART ||
                     cut_core_part[core*PART_W+:PART_W] < PART_W'(NUM_CORES));
  end

  // Properties; the directed runs check progress only, and the stray runs the bank reports only
  localparam bit CHECK_ALL = !DIRECTED && !STRAY && !FREE_PART;

  p_single_writer :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || single_writer_ok);
  p_home_view :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || home_view_ok);
  p_inclusion :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || inclusion_ok);
  p_one_response :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || l1_bad_rsp == '0);
  p_upgrade_ack :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || l1_bad_upgrade_ack == '0);
  p_probe_legal :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || l1_bad_probe == '0);
  p_progress :
  assert property (@(posedge clk) !rst_n || STRAY || FREE_PART || progress_ok);
  p_txn_bound :
  assert property (@(posedge clk) !rst_n || STRAY || FREE_PART || txn_bound_ok);
  p_snoop_progress :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || snoop_progress_ok);
  p_way_mask :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || way_mask_ok);
  p_fabric_legal :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || !home_bad_fabric);
  p_snoop_answer :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || !home_bad_snoop_answer);
  p_connect :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || !home_bad_unconnected);
  p_fill_ready :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || !connected || fab_up_ready);
  p_config_write :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || !(apb_penable && apb_pready && apb_pslverr));
  p_bank_prot_quiet :
  assert property (@(posedge clk) !rst_n || !(CHECK_ALL || STRAY) || u_l2.bk_prot_err == '0);
  p_alloc_mask :
  assert property (@(posedge clk) !rst_n || !FREE_PART || alloc_mask_ok);
  p_fill_push :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || fill_push_ok);
  p_fill_alloc :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || fill_alloc_ok);
  p_stash_error :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || stash_error_ok);

  // Links of the progress chains at T0, whose bounds the depths reach
  // Each restates an assertion of the tag pipeline checker on the bank of the harness, so that the
  // proofs check the rules that the chains of the progress bounds are built from.
  localparam logic [2:0] KIND_COMPLETION = 3'd2;
  localparam logic KIND_LOOKUP = 1'b0;
  localparam int PASSED_W = $clog2(MSHRS_PER_BANK + 2);
  wire t0_open = u_l2.g_bank[0].u_bank.u_tagpipe.u_arb.tp_init_done &&
      u_l2.g_bank[0].u_bank.u_tagpipe.u_arb.dat_room && !u_l2.g_bank[0].u_bank.u_tagpipe.u_arb.pass_hold;
  wire turn_first = u_l2.g_bank[0].u_bank.u_tagpipe.u_arb.turn_first;
  wire wake_first = u_l2.g_bank[0].u_bank.u_tagpipe.u_arb.wake_first;
  wire urgent_taken = (turn_first && u_l2.g_bank[0].u_bank.u_tagpipe.u_arb.turn_taken) ||
      (wake_first && u_l2.g_bank[0].u_bank.u_tagpipe.tp_wake_take);
  wire [MSHRS_PER_BANK-1:0] completion_eligible = u_l2.g_bank[0].u_bank.u_tagpipe.u_arb.cpl_elig;
  wire completion_taken = u_l2.g_bank[0].u_bank.u_tagpipe.sel_valid_t0 &&
      u_l2.g_bank[0].u_bank.u_tagpipe.sel_kind_t0 == KIND_COMPLETION;
  wire [MIDX_W-1:0] completion_mshr = u_l2.g_bank[0].u_bank.u_tagpipe.sel_mshr_t0;
  wire lookup_ready = u_l2.g_bank[0].u_bank.u_tagpipe.bk_snp_valid &&
      u_l2.g_bank[0].u_bank.u_tagpipe.bk_snp_kind == KIND_LOOKUP &&
      !u_l2.g_bank[0].u_bank.u_tagpipe.u_arb.snp_held &&
      !u_l2.g_bank[0].u_bank.u_tagpipe.u_arb.snp_lookup_held;
  wire lookup_taken = u_l2.g_bank[0].u_bank.u_tagpipe.bk_snp_ready;

  logic [PASSED_W-1:0] completion_passed[MSHRS_PER_BANK];
  logic [PASSED_W-1:0] lookup_passed;
  logic completion_bound_ok;

  // Count the completion passes taken while a completion pass or a lookup stays eligible
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int mshr = 0; mshr < MSHRS_PER_BANK; mshr++) completion_passed[mshr] <= '0;
      lookup_passed <= '0;
    end else begin
      for (int mshr = 0; mshr < MSHRS_PER_BANK; mshr++) begin
        if (!completion_eligible[mshr] || (completion_taken && completion_mshr == MIDX_W'(mshr)))
          completion_passed[mshr] <= '0;
        else if (completion_taken && int'(completion_passed[mshr]) < MSHRS_PER_BANK)
          completion_passed[mshr] <= completion_passed[mshr] + 1'b1;
      end
      if (!lookup_ready || lookup_taken) lookup_passed <= '0;
      else if (completion_taken && int'(lookup_passed) <= MSHRS_PER_BANK)
        lookup_passed <= lookup_passed + 1'b1;
    end
  end

  always_comb begin
    completion_bound_ok = 1'b1;
    for (int mshr = 0; mshr < MSHRS_PER_BANK; mshr++) begin
      if (int'(completion_passed[mshr]) >= MSHRS_PER_BANK) completion_bound_ok = 1'b0;
    end
  end

  p_urgent_first :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || !(t0_open && (turn_first || wake_first)) ||
                   urgent_taken);
  p_completion_bound :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || completion_bound_ok);
  p_lookup_bound :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || int'(lookup_passed) <= MSHRS_PER_BANK);

  // Find a line that both L1s hold in S
  logic shared_by_two;

  always_comb begin
    shared_by_two = 1'b0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (l1_state[2*line+:2] == ST_S && l1_state[2*NUM_LINES+2*line+:2] == ST_S) shared_by_two = 1'b1;
    end
  end

  // Reachability of the cases the properties are about
  logic cov_owned;
  assign cov_owned = rst_n && held_owned != '0;
  c_owned :
  cover property (@(posedge clk) cov_owned);
  logic cov_shared_by_two;
  assign cov_shared_by_two = rst_n && shared_by_two;
  c_shared_by_two :
  cover property (@(posedge clk) cov_shared_by_two);
  logic cov_snoop_answered;
  assign cov_snoop_answered = rst_n && fab_srsp_valid && fab_srsp_ready &&
      fab_srsp_kind == FSRSP_SNP_RESP;
  c_snoop_answered :
  cover property (@(posedge clk) cov_snoop_answered);
  logic cov_write_back;
  assign cov_write_back = rst_n && fab_req_valid && fab_req_ready &&
      fab_req_opcode == FOP_WRITE_BACK;
  c_write_back :
  cover property (@(posedge clk) cov_write_back);
  logic cov_masked_alloc;
  assign cov_masked_alloc = rst_n && cfg_done && alloc_t4 && alloc_kind_t4 == 2'd0 &&
      expected_mask(alloc_core_t4) != {NUM_WAYS{1'b1}};
  c_masked_alloc :
  cover property (@(posedge clk) cov_masked_alloc);
  logic cov_free_victim_alloc;
  assign cov_free_victim_alloc = rst_n && FREE_PART && u_l2.g_bank[0].u_bank.bk_evt_evict_valid;
  c_free_victim_alloc :
  cover property (@(posedge clk) cov_free_victim_alloc);
  logic cov_free_masked_alloc;
  assign cov_free_masked_alloc = rst_n && FREE_PART && alloc_miss_t4 && alloc_part == 3'd1 &&
      alloc_mask != {NUM_WAYS{1'b1}} && eff_mask_t3[NUM_WAYS-1:0] != alloc_mask;
  c_free_masked_alloc :
  cover property (@(posedge clk) cov_free_masked_alloc);

  // Reachability of the stash and fill cases
  logic cov_stash_answered;
  assign cov_stash_answered = rst_n && snoop_answer && fab_srsp_id[7:2] == 6'd0 &&
      stash_open_q[fab_srsp_id[1:0]];
  c_stash_answered :
  cover property (@(posedge clk) cov_stash_answered);
  logic cov_stash_bad_part;
  assign cov_stash_bad_part = rst_n && stash_bad_part_error;
  c_stash_bad_part :
  cover property (@(posedge clk) cov_stash_bad_part);
  logic cov_fill_allocated;
  assign cov_fill_allocated = rst_n && fill_filled_t4;
  c_fill_allocated :
  cover property (@(posedge clk) cov_fill_allocated);
  logic cov_fill_dropped_t4;
  assign cov_fill_dropped_t4 = rst_n && fill_event && fill_outcome == FILL_DROPPED;
  c_fill_dropped_t4 :
  cover property (@(posedge clk) cov_fill_dropped_t4);
  logic cov_fill_present;
  assign cov_fill_present = rst_n && fill_event && fill_outcome == FILL_PRESENT;
  c_fill_present :
  cover property (@(posedge clk) cov_fill_present);

  // A store that joined a fill before its read turns the read into READ_UNIQUE
  logic cov_fill_joined_by_store;
  assign cov_fill_joined_by_store = rst_n && fab_req_valid && fab_req_ready &&
      fab_req_opcode == FOP_READ_UNIQUE && fab_req_txn_id[4] == FTXN_KIND_MSHR &&
      fill_mshr_q[fab_req_txn_id[MIDX_W-1:0]];
  c_fill_joined_by_store :
  cover property (@(posedge clk) cov_fill_joined_by_store);

  // A fill MSHR whose read has waited three cycles to be loaded into the bank's read register
  wire [MSHRS_PER_BANK-1:0] fill_read_unloaded = fill_mshr_q &
      u_l2.g_bank[0].u_bank.u_mshr.entry_freq_pending;
  logic [1:0] fill_read_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_read_wait_q <= '0;
    else if (fill_read_unloaded == '0) fill_read_wait_q <= '0;
    else if (fill_read_wait_q != 2'd3) fill_read_wait_q <= fill_read_wait_q + 2'd1;
  end

  logic cov_fill_read_held;
  assign cov_fill_read_held = rst_n && fill_read_wait_q == 2'd3;
  c_fill_read_held :
  cover property (@(posedge clk) cov_fill_read_held);
  logic cov_free_fill_masked;
  assign cov_free_fill_masked = rst_n && FREE_PART && fill_filled_t4 &&
      fill_mask != {NUM_WAYS{1'b1}};
  c_free_fill_masked :
  cover property (@(posedge clk) cov_free_fill_masked);

  // Prefetch fills chosen by the prover
  // lt_prefetch still runs, but the cutpoint of the pref tasks replaces its three push outputs,
  // and these assumptions keep the pushes to what the prefetcher may send: one bank, the line's
  // own bank, a partition of the configuration, a line of the harness and a free prefetch entry.
  // No push comes while the synchronized reset of lt_l2 still holds the units, because the banks
  // would lose it and lt_prefetch is held in the same reset.
  wire [NUM_BANKS-1:0] pref_push_valid = u_l2.pf_fill_valid;
  wire [PART_W-1:0] pref_push_part = u_l2.pf_fill_part;
  wire [LA_W-1:0] pref_push_addr = u_l2.pf_fill_addr;
  wire [NUM_CORES-1:0] pref_busy = u_l2.bk_pref_busy[NUM_CORES-1:0];
  wire pref_push = pref_push_valid[0];
  wire [2:0] pref_push_line = line_of(pref_push_addr);

  logic pref_push_legal;
  assign pref_push_legal = (pref_push_valid & (pref_push_valid - 1'b1)) == '0 &&
      (!pref_push || (u_l2.l2_rst_n && pref_push_part < PART_W'(NUM_CORES) &&
                      pref_push_line < 3'd4 && !pref_busy[pref_push_part[0]]));

  a_pref_push :
  assume property (@(posedge clk) !PREF_FREE || !rst_n || pref_push_legal);

  // Drive the pushes from the picks in the simulation that finds a start state
  // The search joins these wires to the cut outputs in place of the cutpoint, and the tasks that
  // start from its state cut the outputs again. The picks follow the same rules as the assumption.
  (* keep *) wire [NUM_BANKS-1:0] pref_pick_valid;
  (* keep *) wire [PART_W-1:0] pref_pick_part;
  (* keep *) wire [LA_W-1:0] pref_pick_addr;

  assign pref_pick_valid = NUM_BANKS'(PREF_FREE && u_l2.l2_rst_n && pick_pref &&
                                      !pref_busy[pick_pref_part]);
  assign pref_pick_part = PART_W'(pick_pref_part);
  assign pref_pick_addr = LINE_ADDR[pick_pref_line*LA_W+:LA_W];

  // Follow the prefetch pushes and the lines that a prefetch fill took an MSHR for
  logic [NUM_LINES*NUM_CORES-1:0] pref_pushed_q;
  logic [NUM_LINES-1:0] pref_alloc_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pref_pushed_q <= '0;
      pref_alloc_seen_q <= '0;
    end else begin
      if (pref_push && pref_push_line < 3'd4 && pref_push_part < PART_W'(NUM_CORES))
        pref_pushed_q[pref_push_line[1:0]*NUM_CORES+int'(pref_push_part)] <= 1'b1;
      if (alloc_pref_t4 && alloc_line < 3'd4 && fill_part_t4 < PART_W'(NUM_CORES)) begin
        pref_pushed_q[alloc_line[1:0]*NUM_CORES+int'(fill_part_t4)] <= 1'b0;
        pref_alloc_seen_q[alloc_line[1:0]] <= 1'b1;
      end
    end
  end

  // A prefetch fill takes an MSHR only for a line that its partition had pushed
  logic pref_alloc_ok;
  assign pref_alloc_ok = !alloc_pref_t4 ||
      (alloc_line < 3'd4 && fill_part_t4 < PART_W'(NUM_CORES) &&
       pref_pushed_q[alloc_line[1:0]*NUM_CORES+int'(fill_part_t4)]);

  // Read every tag row that the bank writes, way by way
  localparam int PF_SET_W = $clog2(SETS_PER_BANK);
  localparam int PF_TAG_W = LA_W - PF_SET_W;
  localparam int PF_ENTRY_W = PF_TAG_W + STATE_W + PART_W;

  wire pf_row_write = u_l2.g_bank[0].u_bank.u_tagpipe.tag_wr_t5 &&
      !u_l2.g_bank[0].u_bank.u_tagpipe.init_active_q;
  wire [NUM_WAYS*PF_ENTRY_W-1:0] pf_row_entries = u_l2.g_bank[0].u_bank.u_tagpipe.tag_wr_row_t5;
  wire [NUM_WAYS-1:0] pf_row_bits = u_l2.g_bank[0].u_bank.u_tagpipe.pf_wr_row_t5;
  wire [LA_W-1:0] pf_row_addr = u_l2.g_bank[0].u_bank.u_tagpipe.addr_t5;

  // A valid entry has its prefetched bit only for a line that a prefetch fill took an MSHR for
  logic pref_bit_ok;
  logic [PF_ENTRY_W-1:0] pf_entry;
  logic [2:0] pf_line;

  always_comb begin
    pref_bit_ok = 1'b1;
    for (int way = 0; way < NUM_WAYS; way++) begin
      pf_entry = pf_row_entries[way*PF_ENTRY_W+:PF_ENTRY_W];
      pf_line = line_of({pf_entry[PF_ENTRY_W-1-:PF_TAG_W], pf_row_addr[PF_SET_W-1:0]});
      if (pf_row_write && pf_row_bits[way] && pf_entry[PART_W+:STATE_W] != ST_I &&
          !(pf_line < 3'd4 && pref_alloc_seen_q[pf_line[1:0]]))
        pref_bit_ok = 1'b0;
    end
  end

  // Count each partition's prefetches between their push and their outcome
  // An outcome is a T4 report of source prefetch or a queue drop, and neither comes without a push.
  localparam int PREF_LIVE_MAX = 6;
  wire [NUM_CORES-1:0] pref_qdrop = u_l2.bk_pfill_qdrop[NUM_CORES-1:0];
  logic [2:0] pref_live_q[NUM_CORES];
  logic pref_outcome_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int part = 0; part < NUM_CORES; part++) pref_live_q[part] <= '0;
    end else begin
      for (int part = 0; part < NUM_CORES; part++) begin
        pref_live_q[part] <= pref_live_q[part] +
            3'((pref_push && pref_push_part == PART_W'(part)) ? 1 : 0) -
            3'(pref_qdrop[part] ? 1 : 0) -
            3'((fill_event && u_l2.bk_ifill_evt_src[0] && fill_event_part == PART_W'(part)) ? 1 : 0);
      end
    end
  end

  always_comb begin
    pref_outcome_ok = 1'b1;
    for (int part = 0; part < NUM_CORES; part++) begin
      if (int'(pref_live_q[part]) < (pref_qdrop[part] ? 1 : 0) +
          (fill_event && u_l2.bk_ifill_evt_src[0] && fill_event_part == PART_W'(part) ? 1 : 0))
        pref_outcome_ok = 1'b0;
      if (int'(pref_live_q[part]) > PREF_LIVE_MAX) pref_outcome_ok = 1'b0;
    end
  end

  p_pref_alloc :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || pref_alloc_ok);
  p_pref_outcome :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || pref_outcome_ok);
  p_pref_bit :
  assert property (@(posedge clk) !rst_n || !CHECK_ALL || pref_bit_ok);

  // Reachability of the prefetch cases
  wire pref_event = fill_event && u_l2.bk_ifill_evt_src[0];

  logic cov_pref_filled;
  assign cov_pref_filled = rst_n && alloc_pref_t4;
  c_pref_filled :
  cover property (@(posedge clk) cov_pref_filled);
  logic cov_pref_bit_set;
  assign cov_pref_bit_set = rst_n && pf_row_write && pf_row_bits != '0;
  c_pref_bit_set :
  cover property (@(posedge clk) cov_pref_bit_set);
  logic cov_pref_first_hit;
  assign cov_pref_first_hit = rst_n && u_l2.bk_pref_hit_valid[0];
  c_pref_first_hit :
  cover property (@(posedge clk) cov_pref_first_hit);
  logic cov_pref_dropped;
  assign cov_pref_dropped = rst_n && ((pref_event && fill_outcome == FILL_DROPPED) ||
                                      u_l2.bk_pfill_qdrop[NUM_CORES-1:0] != '0);
  c_pref_dropped :
  cover property (@(posedge clk) cov_pref_dropped);
  logic cov_pref_present;
  assign cov_pref_present = rst_n && pref_event && fill_outcome == FILL_PRESENT;
  c_pref_present :
  cover property (@(posedge clk) cov_pref_present);
  logic cov_free_pref_masked;
  assign cov_free_pref_masked = rst_n && FREE_PART && alloc_pref_t4 && fill_mask != {NUM_WAYS{1'b1}};
  c_free_pref_masked :
  cover property (@(posedge clk) cov_free_pref_masked);

  // Find the races and evictions that the properties guard
  wire [WBB_ENTRIES-1:0] wbb_valid = u_l2.g_bank[0].u_bank.u_evict.u_wbb.valid_q;
  wire [WBB_ENTRIES-1:0] wbb_probing = u_l2.g_bank[0].u_bank.u_evict.u_wbb.probing_q;
  wire [WBB_ENTRIES-1:0] wbb_sent = u_l2.g_bank[0].u_bank.u_evict.u_wbb.sent_q;
  wire [WBB_ENTRIES*LA_W-1:0] wbb_addr;
  for (genvar entry = 0; entry < WBB_ENTRIES; entry++) begin : g_wbb_addr
    assign wbb_addr[entry*LA_W+:LA_W] = u_l2.g_bank[0].u_bank.u_evict.u_wbb.addr_q[entry];
  end

  logic owned_read_by_other;
  logic owned_written_by_other;
  logic upgrade_of_shared;
  logic snoop_on_victim;
  logic snoop_on_write_back;
  logic back_invalidate;
  logic [1:0] other_state;
  logic [1:0] own_state;
  logic [2:0] req_op;

  always_comb begin
    owned_read_by_other = 1'b0;
    owned_written_by_other = 1'b0;
    upgrade_of_shared = 1'b0;
    snoop_on_victim = 1'b0;
    snoop_on_write_back = 1'b0;
    back_invalidate = 1'b0;
    other_state = ST_I;
    own_state = ST_I;
    req_op = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        own_state = l1_state[core*2*NUM_LINES+2*line+:2];
        other_state = l1_state[(1-core)*2*NUM_LINES+2*line+:2];
        req_op = core_req_opcode[core*3+:3];

        // Requests that meet a line the other L1 owns or shares
        if (core_req_valid[core] && core_req_ready[core] &&
            core_req_addr[core*LA_W+:LA_W] == LINE_ADDR[line*LA_W+:LA_W]) begin
          if ((other_state == ST_E || other_state == ST_M) && req_op == OP_RD_SHARED)
            owned_read_by_other = 1'b1;
          if ((other_state == ST_E || other_state == ST_M) &&
              (req_op == OP_RD_UNIQUE || req_op == OP_WRITE_PARTIAL))
            owned_written_by_other = 1'b1;
          if (own_state == ST_S && other_state == ST_S && req_op == OP_UPGRADE)
            upgrade_of_shared = 1'b1;
        end

        // Invalidate probes of a victim that an L1 still holds
        for (int entry = 0; entry < WBB_ENTRIES; entry++) begin
          if (core_prb_valid[core] && core_prb_ready[core] && core_prb_type[core] == PRB_INVALIDATE &&
              core_prb_addr[core*LA_W+:LA_W] == LINE_ADDR[line*LA_W+:LA_W] &&
              wbb_valid[entry] && wbb_probing[entry] &&
              wbb_addr[entry*LA_W+:LA_W] == LINE_ADDR[line*LA_W+:LA_W] && own_state != ST_I)
            back_invalidate = 1'b1;
        end
      end
    end

    // Snoops that meet a victim in the WBB, or its WRITE_BACK on its way
    for (int entry = 0; entry < WBB_ENTRIES; entry++) begin
      if (fab_snp_valid && fab_snp_ready && wbb_valid[entry] &&
          wbb_addr[entry*LA_W+:LA_W] == fab_snp_addr) begin
        snoop_on_victim = 1'b1;
        if (wbb_sent[entry]) snoop_on_write_back = 1'b1;
      end
    end
    if (fab_snp_valid && fab_snp_ready && fab_req_valid && fab_req_opcode == FOP_WRITE_BACK &&
        fab_req_addr == fab_snp_addr)
      snoop_on_write_back = 1'b1;
  end

  // Find the longest waits that the progress properties count
  logic [AGE_W-1:0] oldest_txn;
  logic [AGE_W-1:0] oldest_snoop;

  always_comb begin
    oldest_txn = '0;
    for (int index = 0; index < NUM_CORES * NUM_IDS; index++) begin
      if (l1_open[index] && l1_age[index*AGE_W+:AGE_W] > oldest_txn)
        oldest_txn = l1_age[index*AGE_W+:AGE_W];
    end
    oldest_snoop = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (snoop_open[line] && snoop_age[line*AGE_W+:AGE_W] > oldest_snoop)
        oldest_snoop = snoop_age[line*AGE_W+:AGE_W];
    end
  end

  logic cov_owned_read_by_other;
  assign cov_owned_read_by_other = rst_n && owned_read_by_other;
  c_owned_read_by_other :
  cover property (@(posedge clk) cov_owned_read_by_other);
  logic cov_owned_written_by_other;
  assign cov_owned_written_by_other = rst_n && owned_written_by_other;
  c_owned_written_by_other :
  cover property (@(posedge clk) cov_owned_written_by_other);
  logic cov_upgrade_of_shared;
  assign cov_upgrade_of_shared = rst_n && upgrade_of_shared;
  c_upgrade_of_shared :
  cover property (@(posedge clk) cov_upgrade_of_shared);
  logic cov_snoop_on_victim;
  assign cov_snoop_on_victim = rst_n && snoop_on_victim;
  c_snoop_on_victim :
  cover property (@(posedge clk) cov_snoop_on_victim);
  logic cov_snoop_on_write_back;
  assign cov_snoop_on_write_back = rst_n && snoop_on_write_back;
  c_snoop_on_write_back :
  cover property (@(posedge clk) cov_snoop_on_write_back);

  // Find a WRITE_BACK that the home node stalls on FREQ while it may still snoop the line
  logic write_back_held;

  always_comb begin
    write_back_held = 1'b0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (fab_req_valid && !fab_req_ready && fab_req_opcode == FOP_WRITE_BACK &&
          fab_req_addr == LINE_ADDR[line*LA_W+:LA_W] && home_view[2*line+:2] != 2'd0 &&
          !snoop_open[line] && !fab_snp_valid)
        write_back_held = 1'b1;
    end
  end

  logic cov_write_back_held;
  assign cov_write_back_held = rst_n && write_back_held;
  c_write_back_held :
  cover property (@(posedge clk) cov_write_back_held);

  // Keep the ID of a snoop that met a waiting WRITE_BACK until its answer
  logic race_open_q;
  logic [7:0] race_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      race_open_q <= 1'b0;
      race_id_q   <= '0;
    end else if (snoop_on_write_back) begin
      race_open_q <= 1'b1;
      race_id_q   <= fab_snp_id;
    end else if (fab_srsp_valid && fab_srsp_ready && fab_srsp_kind == FSRSP_SNP_RESP &&
                 fab_srsp_id == race_id_q) begin
      race_open_q <= 1'b0;
    end
  end

  logic cov_write_back_snoop_answered;
  assign cov_write_back_snoop_answered = rst_n && race_open_q && fab_srsp_valid && fab_srsp_ready &&
      fab_srsp_kind == FSRSP_SNP_RESP && fab_srsp_id == race_id_q;
  c_write_back_snoop_answered :
  cover property (@(posedge clk) cov_write_back_snoop_answered);
  logic cov_back_invalidate;
  assign cov_back_invalidate = rst_n && back_invalidate;
  c_back_invalidate :
  cover property (@(posedge clk) cov_back_invalidate);
  logic cov_victim_masked_alloc;
  assign cov_victim_masked_alloc = rst_n && CHECK_ALL && cfg_done && settle_q == '0 &&
      u_l2.g_bank[0].u_bank.bk_evt_evict_valid && expected_mask(alloc_core_t4) != {NUM_WAYS{1'b1}};
  c_victim_masked_alloc :
  cover property (@(posedge clk) cov_victim_masked_alloc);
  logic cov_txn_wait;
  assign cov_txn_wait = rst_n && oldest_txn >= AGE_W'(TXN_WAIT);
  c_txn_wait :
  cover property (@(posedge clk) cov_txn_wait);
  logic cov_progress_wait;
  assign cov_progress_wait = rst_n && stall_q >= AGE_W'(PROGRESS_WAIT);
  c_progress_wait :
  cover property (@(posedge clk) cov_progress_wait);
  logic cov_snoop_wait;
  assign cov_snoop_wait = rst_n && oldest_snoop >= AGE_W'(SNOOP_WAIT);
  c_snoop_wait :
  cover property (@(posedge clk) cov_snoop_wait);

  // Reachability of the links of the progress chains
  logic cov_urgent_taken;
  assign cov_urgent_taken = rst_n && urgent_taken;
  c_urgent_taken :
  cover property (@(posedge clk) cov_urgent_taken);
  logic cov_completion_passed;
  assign cov_completion_passed = rst_n && completion_taken && completion_eligible != '0 &&
      (completion_eligible & ~(MSHRS_PER_BANK'(1) << completion_mshr)) != '0;
  c_completion_passed :
  cover property (@(posedge clk) cov_completion_passed);
  logic cov_lookup_passed;
  assign cov_lookup_passed = rst_n && lookup_ready && !lookup_taken && completion_taken;
  c_lookup_passed :
  cover property (@(posedge clk) cov_lookup_passed);

  // Reachability of stray transfers that the cluster units pass on to the bank
  if (STRAY) begin : g_stray_cover
    logic cov_stray_fill_passed;
    assign cov_stray_fill_passed = rst_n && stray_fill && u_l2.u_fabric.fb_fill_good;
    c_stray_fill_passed :
    cover property (@(posedge clk) cov_stray_fill_passed);
    logic cov_stray_comp_passed;
    assign cov_stray_comp_passed = rst_n && stray_comp && u_l2.u_fabric.fb_comp_good;
    c_stray_comp_passed :
    cover property (@(posedge clk) cov_stray_comp_passed);
    logic cov_stray_pack_passed;
    assign cov_stray_pack_passed = rst_n && stray_pack[0] && u_l2.u_ingress.g_core[0].ig_deliver;
    c_stray_pack_passed :
    cover property (@(posedge clk) cov_stray_pack_passed);
  end
endmodule
