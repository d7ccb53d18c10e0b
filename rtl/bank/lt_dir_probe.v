// Directory probe engine

module lt_dir_probe (
    clk,
    rst_n,
    tp_probe_t4,
    tp_probe_issuer_t4,
    tp_probe_cores_t4,
    tp_probe_type_t4,
    tp_probe_addr_t4,
    mshr_probe_valid,
    mshr_probe_ready,
    mshr_probe_issuer,
    mshr_probe_cores,
    mshr_probe_type,
    mshr_probe_addr,
    bk_prb_valid,
    bk_prb_ready,
    bk_prb_cores,
    bk_prb_type,
    bk_prb_issuer,
    bk_prb_addr,
    bk_pack_valid,
    bk_pack_issuer,
    bk_pack_state,
    bk_pack_data,
    bk_pack_poison,
    dir_pack_valid,
    dir_pack_issuer,
    dir_pack_state,
    dir_pack_data,
    dir_pack_poison,
    dir_probe_done,
    dir_prior_state,
    bk_snp_pack_valid,
    bk_snp_pack_entry,
    bk_snp_pack_data,
    bk_snp_pack_poison,
    bk_snp_probe_done,
    dir_prot_err
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the probe engine uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire tp_probe_t4;
  input wire [PRB_ISSUER_W-1:0] tp_probe_issuer_t4;
  input wire [NUM_CORES-1:0] tp_probe_cores_t4;
  input wire tp_probe_type_t4;
  input wire [LA_W-1:0] tp_probe_addr_t4;
  input wire mshr_probe_valid;
  output wire mshr_probe_ready;
  input wire [PRB_ISSUER_W-1:0] mshr_probe_issuer;
  input wire [NUM_CORES-1:0] mshr_probe_cores;
  input wire mshr_probe_type;
  input wire [LA_W-1:0] mshr_probe_addr;
  output wire bk_prb_valid;
  input wire bk_prb_ready;
  output wire [NUM_CORES-1:0] bk_prb_cores;
  output wire bk_prb_type;
  output wire [PRB_ISSUER_W-1:0] bk_prb_issuer;
  output wire [LA_W-1:0] bk_prb_addr;

  input wire [NUM_CORES-1:0] bk_pack_valid;
  input wire [NUM_CORES*PRB_ISSUER_W-1:0] bk_pack_issuer;
  input wire [NUM_CORES*STATE_W-1:0] bk_pack_state;
  input wire [NUM_CORES*LINE_W-1:0] bk_pack_data;
  input wire [NUM_CORES*LINE_WORDS-1:0] bk_pack_poison;
  output reg [NUM_CORES-1:0] dir_pack_valid;
  output reg [NUM_CORES*PRB_ISSUER_W-1:0] dir_pack_issuer;
  output reg [NUM_CORES*STATE_W-1:0] dir_pack_state;
  output reg [NUM_CORES*LINE_W-1:0] dir_pack_data;
  output reg [NUM_CORES*LINE_WORDS-1:0] dir_pack_poison;
  output reg [ISSUERS-1:0] dir_probe_done;
  output wire [ISSUERS*NUM_CORES*STATE_W-1:0] dir_prior_state;
  output wire [NUM_CORES-1:0] bk_snp_pack_valid;
  output wire [NUM_CORES*SNP_ENTRY_W-1:0] bk_snp_pack_entry;
  output wire [NUM_CORES*LINE_W-1:0] bk_snp_pack_data;
  output wire [NUM_CORES*LINE_WORDS-1:0] bk_snp_pack_poison;
  output wire [SNP_ENTRIES-1:0] bk_snp_probe_done;
  output reg dir_prot_err;

  reg [ISSUERS-1:0] pend_q;
  reg [NUM_CORES-1:0] cores_q[0:ISSUERS-1];
  reg type_q[0:ISSUERS-1];
  reg [LA_W-1:0] addr_q[0:ISSUERS-1];
  reg [ISSUERS*NUM_CORES-1:0] wait_q;
  reg [NUM_CORES*STATE_W-1:0] prior_q[0:ISSUERS-1];

  reg send_valid_q;
  reg [PRB_ISSUER_W-1:0] send_issuer_q;
  reg [PRB_ISSUER_W-1:0] rr_ptr_q;

  reg [ISSUERS-1:0] pick_pool;
  reg pick_found;
  reg [PRB_ISSUER_W-1:0] pick_issuer;
  reg [NUM_CORES-1:0] ack_match;
  reg [NUM_CORES-1:0] wait_next[0:ISSUERS-1];
  reg [ISSUERS-1:0] done_next;
  wire send_fire = send_valid_q && bk_prb_ready;

  // An MSHR asks only for its own issuer, which T4 never probes in the same cycle.
  assign mshr_probe_ready = 1'b1;
  wire send_load = !send_valid_q || bk_prb_ready;

  integer issuer;
  integer core;
  integer step;
  integer candidate;

  // Present the held probe
  assign bk_prb_valid  = send_valid_q;
  assign bk_prb_issuer = send_issuer_q;
  assign bk_prb_cores  = cores_q[send_issuer_q];
  assign bk_prb_type   = type_q[send_issuer_q];
  assign bk_prb_addr   = addr_q[send_issuer_q];

  // Pick the next pending issuer round robin
  always @(*) begin
    pick_pool = pend_q;
    if (send_valid_q) pick_pool[send_issuer_q] = 1'b0;
    pick_found  = 1'b0;
    pick_issuer = {PRB_ISSUER_W{1'b0}};
    for (step = ISSUERS - 1; step >= 0; step = step - 1) begin
      candidate = {{(32 - PRB_ISSUER_W) {1'b0}}, rr_ptr_q} + step;
      if (candidate >= ISSUERS) candidate = candidate - ISSUERS;
      if (pick_pool[candidate[PRB_ISSUER_W-1:0]]) begin
        pick_found  = 1'b1;
        pick_issuer = candidate[PRB_ISSUER_W-1:0];
      end
    end
  end

  // Hold one probe on the port until it is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_valid_q <= 1'b0;
      send_issuer_q <= {PRB_ISSUER_W{1'b0}};
      rr_ptr_q <= {PRB_ISSUER_W{1'b0}};
    end else if (send_load) begin
      send_valid_q <= pick_found;
      if (pick_found) begin
        send_issuer_q <= pick_issuer;
        rr_ptr_q <= pick_issuer + 1'b1;
      end
    end
  end

  // Match acks against the cores each issuer waits for
  always @(*) begin
    ack_match = {NUM_CORES{1'b0}};
    for (issuer = 0; issuer < ISSUERS; issuer = issuer + 1) begin
      wait_next[issuer] = wait_q[issuer*NUM_CORES+:NUM_CORES];
    end
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      if (bk_pack_valid[core] &&
          wait_q[bk_pack_issuer[core*PRB_ISSUER_W+:PRB_ISSUER_W]*NUM_CORES+core]) begin
        ack_match[core] = 1'b1;
        wait_next[bk_pack_issuer[core*PRB_ISSUER_W+:PRB_ISSUER_W]][core] = 1'b0;
      end
    end
    for (issuer = 0; issuer < ISSUERS; issuer = issuer + 1) begin
      done_next[issuer] = (wait_q[issuer*NUM_CORES+:NUM_CORES] != 0) && (wait_next[issuer] == 0);
    end
  end

  // Track pending probes, outstanding acks and prior states
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= {ISSUERS{1'b0}};
      dir_probe_done <= {ISSUERS{1'b0}};
      dir_pack_valid <= {NUM_CORES{1'b0}};
      dir_prot_err <= 1'b0;
      wait_q <= {(ISSUERS * NUM_CORES) {1'b0}};
      for (issuer = 0; issuer < ISSUERS; issuer = issuer + 1) begin
        prior_q[issuer] <= {(NUM_CORES * STATE_W) {1'b0}};
      end
    end else begin
      for (issuer = 0; issuer < ISSUERS; issuer = issuer + 1) begin
        wait_q[issuer*NUM_CORES+:NUM_CORES] <= wait_next[issuer];
      end
      for (core = 0; core < NUM_CORES; core = core + 1) begin
        if (ack_match[core]) begin
          prior_q[bk_pack_issuer[core*PRB_ISSUER_W+:PRB_ISSUER_W]][core*STATE_W+:STATE_W] <=
              bk_pack_state[core*STATE_W+:STATE_W];
        end
      end
      if (send_fire) pend_q[send_issuer_q] <= 1'b0;

      // Unprobed cores read back as S so that they never look gone
      if (tp_probe_t4) begin
        pend_q[tp_probe_issuer_t4] <= 1'b1;
        wait_q[tp_probe_issuer_t4*NUM_CORES+:NUM_CORES] <= tp_probe_cores_t4;
        prior_q[tp_probe_issuer_t4] <= {NUM_CORES{ST_S}};
      end
      if (mshr_probe_valid) begin
        pend_q[mshr_probe_issuer] <= 1'b1;
        wait_q[mshr_probe_issuer*NUM_CORES+:NUM_CORES] <= mshr_probe_cores;
        prior_q[mshr_probe_issuer] <= {NUM_CORES{ST_S}};
      end

      dir_probe_done <= done_next;
      dir_pack_valid <= ack_match;
      dir_prot_err   <= |(bk_pack_valid & ~ack_match);
    end
  end

  // Keep the probe payload per issuer
  always @(posedge clk) begin
    if (tp_probe_t4) begin
      cores_q[tp_probe_issuer_t4] <= tp_probe_cores_t4;
      type_q[tp_probe_issuer_t4]  <= tp_probe_type_t4;
      addr_q[tp_probe_issuer_t4]  <= tp_probe_addr_t4;
    end
    if (mshr_probe_valid) begin
      cores_q[mshr_probe_issuer] <= mshr_probe_cores;
      type_q[mshr_probe_issuer]  <= mshr_probe_type;
      addr_q[mshr_probe_issuer]  <= mshr_probe_addr;
    end
  end

  // Forward ack data one cycle later, beside the done pulse
  always @(posedge clk) begin
    dir_pack_issuer <= bk_pack_issuer;
    dir_pack_state  <= bk_pack_state;
    dir_pack_data   <= bk_pack_data;
    dir_pack_poison <= bk_pack_poison;
  end

  genvar flat;
  generate
    for (flat = 0; flat < ISSUERS; flat = flat + 1) begin : g_prior
      assign dir_prior_state[flat*NUM_CORES*STATE_W+:NUM_CORES*STATE_W] = prior_q[flat];
    end
    for (flat = 0; flat < NUM_CORES; flat = flat + 1) begin : g_snp_pack
      assign bk_snp_pack_valid[flat] = dir_pack_valid[flat] &&
          (dir_pack_issuer[flat*PRB_ISSUER_W+:PRB_ISSUER_W] >= ISSUER_SNP_BASE) &&
          (dir_pack_state[flat*STATE_W+:STATE_W] == ST_M);
      assign bk_snp_pack_entry[flat*SNP_ENTRY_W+:SNP_ENTRY_W] =
          dir_pack_issuer[flat*PRB_ISSUER_W+:SNP_ENTRY_W];
    end
  endgenerate

  assign bk_snp_pack_data   = dir_pack_data;
  assign bk_snp_pack_poison = dir_pack_poison;
  assign bk_snp_probe_done  = dir_probe_done[ISSUER_SNP_BASE+:SNP_ENTRIES];

endmodule
