// Stride prefetcher

module lt_prefetch (
    clk,
    rst_n,
    csr_pref_enable,
    csr_pref_max,
    part_pref_step,
    pf_distance,
    bk_pref_rpt_valid,
    bk_pref_rpt_pop,
    bk_pref_rpt_addr,
    bk_pref_rpt_part,
    bk_pref_busy,
    pf_fill_valid,
    pf_fill_part,
    pf_fill_addr
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the prefetcher uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam S = PREF_STREAMS;
  localparam OFF_W = PREF_OFFSET_W;
  localparam PAGE_W = LA_W - OFF_W;
  localparam RULE_W = 3;

  input wire clk;
  input wire rst_n;
  input wire [NUM_CORES-1:0] csr_pref_enable;
  input wire [NUM_CORES*PREF_DIST_W-1:0] csr_pref_max;
  input wire [NUM_CORES*PREF_STEP_W-1:0] part_pref_step;
  output wire [NUM_CORES*PREF_DIST_W-1:0] pf_distance;
  input wire [NUM_BANKS-1:0] bk_pref_rpt_valid;
  output wire [NUM_BANKS-1:0] bk_pref_rpt_pop;
  input wire [NUM_BANKS*LA_W-1:0] bk_pref_rpt_addr;
  input wire [NUM_BANKS*PART_W-1:0] bk_pref_rpt_part;
  input wire [NUM_BANKS*NUM_CORES-1:0] bk_pref_busy;
  output wire [NUM_BANKS-1:0] pf_fill_valid;
  output wire [PART_W-1:0] pf_fill_part;
  output wire [LA_W-1:0] pf_fill_addr;

  // Return the distance for a maximum and a throttle step
  function automatic [PREF_DIST_W-1:0] distance_of;
    input [PREF_DIST_W-1:0] max_distance;
    input [PREF_STEP_W-1:0] step;
    reg [PREF_DIST_W-1:0] floor_one;
    begin
      floor_one = (max_distance != {PREF_DIST_W{1'b0}}) ? {{(PREF_DIST_W - 1) {1'b0}}, 1'b1} :
          {PREF_DIST_W{1'b0}};
      case (step)
        PREF_STEP_FULL: distance_of = max_distance;
        PREF_STEP_HALF: distance_of = max_distance >> 1;
        PREF_STEP_QUARTER: distance_of = max_distance >> 2;
        default: distance_of = {PREF_DIST_W{1'b0}};
      endcase
      if ((step != PREF_STEP_FULL) && (step != PREF_STEP_ZERO) && (distance_of < floor_one))
        distance_of = floor_one;
    end
  endfunction

  integer bank;
  integer part;

  // Take one report per cycle, the banks in turn
  wire [NUM_BANKS-1:0] pf_rpt_grant;
  lt_rr_arb #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .NUM_REQ(NUM_BANKS)
  ) u_report_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(bk_pref_rpt_valid),
      .accept(1'b1),
      .grant(pf_rpt_grant)
  );

  assign bk_pref_rpt_pop = pf_rpt_grant;

  reg [  LA_W-1:0] pf_rpt_addr;
  reg [PART_W-1:0] pf_rpt_part;
  always @(*) begin
    pf_rpt_addr = {LA_W{1'b0}};
    pf_rpt_part = {PART_W{1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      if (pf_rpt_grant[bank]) begin
        pf_rpt_addr = pf_rpt_addr | bk_pref_rpt_addr[bank*LA_W+:LA_W];
        pf_rpt_part = pf_rpt_part | bk_pref_rpt_part[bank*PART_W+:PART_W];
      end
    end
  end

  reg pf_rpt_valid_q;
  reg [LA_W-1:0] pf_rpt_addr_q;
  reg [PART_W-1:0] pf_rpt_part_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_rpt_valid_q <= 1'b0;
      pf_rpt_addr_q  <= {LA_W{1'b0}};
      pf_rpt_part_q  <= {PART_W{1'b0}};
    end else begin
      pf_rpt_valid_q <= (bk_pref_rpt_valid != {NUM_BANKS{1'b0}});
      pf_rpt_addr_q  <= pf_rpt_addr;
      pf_rpt_part_q  <= pf_rpt_part;
    end
  end

  // Register each partition's enable and distance
  reg [NUM_CORES-1:0] pf_enable_q;
  reg [NUM_CORES*PREF_DIST_W-1:0] pf_distance_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_enable_q   <= {NUM_CORES{1'b0}};
      pf_distance_q <= {NUM_CORES * PREF_DIST_W{1'b0}};
    end else begin
      pf_enable_q <= csr_pref_enable;
      for (part = 0; part < NUM_CORES; part = part + 1) begin
        pf_distance_q[part*PREF_DIST_W+:PREF_DIST_W] <= distance_of(
            csr_pref_max[part*PREF_DIST_W+:PREF_DIST_W],
            part_pref_step[part*PREF_STEP_W+:PREF_STEP_W]
        );
      end
    end
  end

  assign pf_distance = pf_distance_q;

  // Push flops, and the push before them
  // A bank's busy flag can show a push two cycles late, so the candidates of a cycle treat an
  // entry as busy while it takes the push of this cycle or of the last one.
  reg [NUM_BANKS-1:0] pf_fill_valid_q;
  reg [PART_W-1:0] pf_fill_part_q;
  reg [LA_W-1:0] pf_fill_addr_q;
  reg [NUM_BANKS-1:0] pf_sent_valid_q;
  reg [PART_W-1:0] pf_sent_part_q;

  reg [NUM_CORES*NUM_BANKS-1:0] pf_busy;
  reg [NUM_CORES*NUM_BANKS-1:0] pf_pushing;
  always @(*) begin
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      for (part = 0; part < NUM_CORES; part = part + 1) begin
        pf_pushing[part*NUM_BANKS+bank] = pf_fill_valid_q[bank] &&
            (pf_fill_part_q == part[PART_W-1:0]);
        pf_busy[part*NUM_BANKS+bank] = bk_pref_busy[bank*NUM_CORES+part] ||
            pf_pushing[part*NUM_BANKS+bank] ||
            (pf_sent_valid_q[bank] && (pf_sent_part_q == part[PART_W-1:0]));
      end
    end
  end

  // Stream tables, one per partition
  wire [NUM_CORES-1:0] pf_ready;
  wire [NUM_CORES-1:0] pf_part_grant;
  wire [NUM_CORES*LA_W-1:0] pf_part_addr;
  wire [NUM_CORES*BANK_W-1:0] pf_part_bank;

  /* verilator lint_off UNUSEDSIGNAL */
  // The training results and the stream state are read by the bound checker.
  wire [NUM_CORES*PREF_STREAM_W-1:0] pf_part_stream;
  wire [NUM_CORES-1:0] pf_train_valid;
  wire [NUM_CORES*RULE_W-1:0] pf_train_rule;
  wire [NUM_CORES*PREF_STREAM_W-1:0] pf_train_stream;
  wire [NUM_CORES*S-1:0] pf_stream_valid;
  wire [NUM_CORES*S*PAGE_W-1:0] pf_stream_page;
  wire [NUM_CORES*S*OFF_W-1:0] pf_stream_last;
  wire [NUM_CORES*S*PREF_STRIDE_W-1:0] pf_stream_stride;
  wire [NUM_CORES*S*PREF_CONF_W-1:0] pf_stream_conf;
  wire [NUM_CORES*S*OFF_W-1:0] pf_stream_furthest;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar table_part;
  generate
    for (table_part = 0; table_part < NUM_CORES; table_part = table_part + 1) begin : g_part
      wire pf_part_rpt_valid = pf_rpt_valid_q && (pf_rpt_part_q == table_part[PART_W-1:0]);

      lt_prefetch_stream #(
          .NUM_CORES(NUM_CORES),
          .NUM_WAYS(NUM_WAYS),
          .NUM_BANKS(NUM_BANKS),
          .SETS_PER_BANK(SETS_PER_BANK),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .PA_WIDTH(PA_WIDTH)
      ) u_stream (
          .clk(clk),
          .rst_n(rst_n),
          .ps_enable(pf_enable_q[table_part]),
          .ps_distance(pf_distance_q[table_part*PREF_DIST_W+:PREF_DIST_W]),
          .ps_rpt_valid(pf_part_rpt_valid),
          .ps_rpt_addr(pf_rpt_addr_q),
          .ps_busy(pf_busy[table_part*NUM_BANKS+:NUM_BANKS]),
          .ps_pushing(pf_pushing[table_part*NUM_BANKS+:NUM_BANKS]),
          .ps_grant(pf_part_grant[table_part]),
          .ps_ready(pf_ready[table_part]),
          .ps_pick_addr(pf_part_addr[table_part*LA_W+:LA_W]),
          .ps_pick_bank(pf_part_bank[table_part*BANK_W+:BANK_W]),
          .ps_pick_stream(pf_part_stream[table_part*PREF_STREAM_W+:PREF_STREAM_W]),
          .ps_train_valid(pf_train_valid[table_part]),
          .ps_train_rule(pf_train_rule[table_part*RULE_W+:RULE_W]),
          .ps_train_stream(pf_train_stream[table_part*PREF_STREAM_W+:PREF_STREAM_W]),
          .ps_stream_valid(pf_stream_valid[table_part*S+:S]),
          .ps_stream_page(pf_stream_page[table_part*S*PAGE_W+:S*PAGE_W]),
          .ps_stream_last(pf_stream_last[table_part*S*OFF_W+:S*OFF_W]),
          .ps_stream_stride(pf_stream_stride[table_part*S*PREF_STRIDE_W+:S*PREF_STRIDE_W]),
          .ps_stream_conf(pf_stream_conf[table_part*S*PREF_CONF_W+:S*PREF_CONF_W]),
          .ps_stream_furthest(pf_stream_furthest[table_part*S*OFF_W+:S*OFF_W])
      );
    end
  endgenerate

  // Issue one line per cycle, the partitions in turn
  lt_rr_arb #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .NUM_REQ(NUM_CORES)
  ) u_part_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(pf_ready),
      .accept(1'b1),
      .grant(pf_part_grant)
  );

  wire pf_pick_valid = (pf_part_grant != {NUM_CORES{1'b0}});
  reg [PART_W-1:0] pf_pick_part;
  reg [LA_W-1:0] pf_pick_addr;
  reg [BANK_W-1:0] pf_pick_bank;
  reg [PREF_STREAM_W-1:0] pf_pick_stream;
  always @(*) begin
    pf_pick_part   = {PART_W{1'b0}};
    pf_pick_addr   = {LA_W{1'b0}};
    pf_pick_bank   = {BANK_W{1'b0}};
    pf_pick_stream = {PREF_STREAM_W{1'b0}};
    for (part = 0; part < NUM_CORES; part = part + 1) begin
      if (pf_part_grant[part]) begin
        pf_pick_part   = pf_pick_part | part[PART_W-1:0];
        pf_pick_addr   = pf_pick_addr | pf_part_addr[part*LA_W+:LA_W];
        pf_pick_bank   = pf_pick_bank | pf_part_bank[part*BANK_W+:BANK_W];
        pf_pick_stream = pf_pick_stream | pf_part_stream[part*PREF_STREAM_W+:PREF_STREAM_W];
      end
    end
  end

  reg [NUM_BANKS-1:0] pf_pick_onehot;
  always @(*) begin
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      pf_pick_onehot[bank] = pf_pick_valid && (pf_pick_bank == bank[BANK_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_fill_valid_q <= {NUM_BANKS{1'b0}};
      pf_fill_part_q  <= {PART_W{1'b0}};
      pf_fill_addr_q  <= {LA_W{1'b0}};
      pf_sent_valid_q <= {NUM_BANKS{1'b0}};
      pf_sent_part_q  <= {PART_W{1'b0}};
    end else begin
      pf_fill_valid_q <= pf_pick_onehot;
      pf_fill_part_q  <= pf_pick_part;
      pf_fill_addr_q  <= pf_pick_addr;
      pf_sent_valid_q <= pf_fill_valid_q;
      pf_sent_part_q  <= pf_fill_part_q;
    end
  end

  assign pf_fill_valid = pf_fill_valid_q;
  assign pf_fill_part  = pf_fill_part_q;
  assign pf_fill_addr  = pf_fill_addr_q;

endmodule
