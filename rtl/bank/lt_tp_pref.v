// Prefetcher report queue

module lt_tp_pref (
    clk,
    rst_n,
    csr_pref_enable,
    rpt_lookup_t4,
    rpt_want_t4,
    rpt_addr_t4,
    rpt_part_t4,
    first_hit_t4,
    first_hit_part_t4,
    bk_pref_rpt_valid,
    bk_pref_rpt_pop,
    bk_pref_rpt_addr,
    bk_pref_rpt_part,
    bk_pref_hit_valid,
    bk_pref_hit_part,
    bk_pref_rdrop_valid,
    bk_pref_rdrop_part
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the report queue uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire [NUM_CORES-1:0] csr_pref_enable;
  input wire rpt_lookup_t4;
  input wire rpt_want_t4;
  input wire [LA_W-1:0] rpt_addr_t4;
  input wire [PART_W-1:0] rpt_part_t4;
  input wire first_hit_t4;
  input wire [PART_W-1:0] first_hit_part_t4;

  output wire bk_pref_rpt_valid;
  input wire bk_pref_rpt_pop;
  output wire [LA_W-1:0] bk_pref_rpt_addr;
  output wire [PART_W-1:0] bk_pref_rpt_part;
  output reg bk_pref_hit_valid;
  output reg [PART_W-1:0] bk_pref_hit_part;
  output reg bk_pref_rdrop_valid;
  output reg [PART_W-1:0] bk_pref_rdrop_part;

  // Register the enables once, ahead of the push
  reg [NUM_CORES-1:0] enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) enable_q <= {NUM_CORES{1'b0}};
    else enable_q <= csr_pref_enable;
  end

  // Take the T4 decision into T5
  reg lookup_t5;
  reg want_t5;
  reg [LA_W-1:0] addr_t5;
  reg [PART_W-1:0] part_t5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_t5 <= 1'b0;
      want_t5   <= 1'b0;
    end else begin
      lookup_t5 <= rpt_lookup_t4;
      want_t5   <= rpt_want_t4;
    end
  end

  always @(posedge clk) begin
    addr_t5 <= rpt_addr_t4;
    part_t5 <= rpt_part_t4;
  end

  // Gate the report by its partition's enable
  reg part_enabled_t5;
  integer part;

  always @(*) begin
    part_enabled_t5 = 1'b0;
    for (part = 0; part < NUM_CORES; part = part + 1) begin
      if (part_t5 == part[PART_W-1:0]) part_enabled_t5 = enable_q[part];
    end
  end

  wire push_t5 = lookup_t5 && want_t5 && part_enabled_t5;

  // Two-entry queue, head in entry 0
  // The full flag is the second entry's valid flop, so a push that finds both entries valid is
  // dropped even when the head is popped in the same cycle.
  reg [PREF_RPT_DEPTH-1:0] valid_q;
  reg [LA_W-1:0] addr_q[0:PREF_RPT_DEPTH-1];
  reg [PART_W-1:0] part_q[0:PREF_RPT_DEPTH-1];

  wire pop = bk_pref_rpt_pop && valid_q[0];
  wire full = valid_q[1];
  wire accept = push_t5 && !full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {PREF_RPT_DEPTH{1'b0}};
    end else if (pop) begin
      valid_q[0] <= valid_q[1] || accept;
      valid_q[1] <= 1'b0;
    end else if (accept) begin
      if (valid_q[0]) valid_q[1] <= 1'b1;
      else valid_q[0] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      addr_q[0] <= valid_q[1] ? addr_q[1] : addr_t5;
      part_q[0] <= valid_q[1] ? part_q[1] : part_t5;
    end else if (accept && !valid_q[0]) begin
      addr_q[0] <= addr_t5;
      part_q[0] <= part_t5;
    end
    if (accept && valid_q[0] && !pop) begin
      addr_q[1] <= addr_t5;
      part_q[1] <= part_t5;
    end
  end

  assign bk_pref_rpt_valid = valid_q[0];
  assign bk_pref_rpt_addr  = addr_q[0];
  assign bk_pref_rpt_part  = part_q[0];

  // Report dropped reports and first hits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_pref_hit_valid <= 1'b0;
      bk_pref_hit_part <= {PART_W{1'b0}};
      bk_pref_rdrop_valid <= 1'b0;
      bk_pref_rdrop_part <= {PART_W{1'b0}};
    end else begin
      bk_pref_hit_valid <= first_hit_t4;
      bk_pref_hit_part <= first_hit_part_t4;
      bk_pref_rdrop_valid <= push_t5 && full;
      bk_pref_rdrop_part <= part_t5;
    end
  end

endmodule
