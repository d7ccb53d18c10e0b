// Prefetch streams of one partition

module lt_prefetch_stream (
    clk,
    rst_n,
    ps_enable,
    ps_distance,
    ps_rpt_valid,
    ps_rpt_addr,
    ps_busy,
    ps_pushing,
    ps_grant,
    ps_ready,
    ps_pick_addr,
    ps_pick_bank,
    ps_pick_stream,
    ps_train_valid,
    ps_train_rule,
    ps_train_stream,
    ps_stream_valid,
    ps_stream_page,
    ps_stream_last,
    ps_stream_stride,
    ps_stream_conf,
    ps_stream_furthest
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
  `include "lt_hash.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam S = PREF_STREAMS;
  localparam OFF_W = PREF_OFFSET_W;
  localparam PAGE_W = LA_W - OFF_W;
  localparam DIFF_W = OFF_W + 2;
  localparam LIMIT_W = PREF_DIST_W + 4;
  localparam [PREF_STREAM_W-1:0] RANK_LRU = {PREF_STREAM_W{1'b1}};

  // Training rules, as numbered in the specification, and the new stream
  localparam RULE_W = 3;
  localparam [RULE_W-1:0] RULE_ALLOC = 3'd0;
  localparam [RULE_W-1:0] RULE_WINDOW = 3'd1;
  localparam [RULE_W-1:0] RULE_LAG = 3'd2;
  localparam [RULE_W-1:0] RULE_MATCH = 3'd3;
  localparam [RULE_W-1:0] RULE_NEW = 3'd4;
  localparam [RULE_W-1:0] RULE_RESET = 3'd5;
  localparam FIELDS_W = 1 + OFF_W + PREF_STRIDE_W + PREF_CONF_W + OFF_W;

  input wire clk;
  input wire rst_n;
  input wire ps_enable;
  input wire [PREF_DIST_W-1:0] ps_distance;
  input wire ps_rpt_valid;
  input wire [LA_W-1:0] ps_rpt_addr;
  input wire [NUM_BANKS-1:0] ps_busy;
  input wire [NUM_BANKS-1:0] ps_pushing;
  input wire ps_grant;
  output wire ps_ready;
  output reg [LA_W-1:0] ps_pick_addr;
  output reg [BANK_W-1:0] ps_pick_bank;
  output reg [PREF_STREAM_W-1:0] ps_pick_stream;
  output wire ps_train_valid;
  output wire [RULE_W-1:0] ps_train_rule;
  output reg [PREF_STREAM_W-1:0] ps_train_stream;
  output wire [S-1:0] ps_stream_valid;
  output wire [S*PAGE_W-1:0] ps_stream_page;
  output wire [S*OFF_W-1:0] ps_stream_last;
  output wire [S*PREF_STRIDE_W-1:0] ps_stream_stride;
  output wire [S*PREF_CONF_W-1:0] ps_stream_conf;
  output wire [S*OFF_W-1:0] ps_stream_furthest;

  // Return the signed distance of an offset from another
  function automatic signed [DIFF_W-1:0] offset_diff;
    input [OFF_W-1:0] to_offset;
    input [OFF_W-1:0] from_offset;
    begin
      offset_diff = $signed({2'b00, to_offset}) - $signed({2'b00, from_offset});
    end
  endfunction

  // Return the stride at the width of a difference
  function automatic signed [DIFF_W-1:0] stride_wide;
    input [PREF_STRIDE_W-1:0] stride;
    begin
      stride_wide = $signed({{(DIFF_W - PREF_STRIDE_W) {stride[PREF_STRIDE_W-1]}}, stride});
    end
  endfunction

  // Return whether an offset lies ahead of another in the stride's direction
  function automatic ahead_of;
    input [PREF_STRIDE_W-1:0] stride;
    input [OFF_W-1:0] offset;
    input [OFF_W-1:0] base;
    begin
      if (stride[PREF_STRIDE_W-1]) ahead_of = (offset < base);
      else ahead_of = (stride != {PREF_STRIDE_W{1'b0}}) && (offset > base);
    end
  endfunction

  // Return the first training rule that applies to a report of a known stream
  function automatic [RULE_W-1:0] rule_of;
    input [PREF_CONF_W-1:0] conf;
    input [PREF_STRIDE_W-1:0] stride;
    input [OFF_W-1:0] last;
    input [OFF_W-1:0] furthest;
    input [OFF_W-1:0] offset;
    reg signed [DIFF_W-1:0] delta;
    reg signed [DIFF_W-1:0] lag_max;
    reg signed [DIFF_W-1:0] stride_max;
    reg forward;
    reg backward;
    reg window;
    reg lag;
    begin
      delta = offset_diff(offset, last);
      lag_max = PREF_LAG_MAX[DIFF_W-1:0];
      stride_max = PREF_STRIDE_MAX[DIFF_W-1:0];
      forward = !stride[PREF_STRIDE_W-1] && (stride != {PREF_STRIDE_W{1'b0}});
      backward = stride[PREF_STRIDE_W-1];
      window = (conf >= PREF_CONF_SURE[PREF_CONF_W-1:0]) &&
          ((forward && (delta > 0) && (offset <= furthest)) ||
           (backward && (delta < 0) && (offset >= furthest)));
      lag = (forward && (delta <= 0) && (delta >= -lag_max)) ||
          (backward && (delta >= 0) && (delta <= lag_max)) || (delta == 0);
      if (window) rule_of = RULE_WINDOW;
      else if (lag) rule_of = RULE_LAG;
      else if (delta == stride_wide(stride)) rule_of = RULE_MATCH;
      else if ((delta >= -stride_max) && (delta <= stride_max)) rule_of = RULE_NEW;
      else rule_of = RULE_RESET;
    end
  endfunction

  // Return the confidence after one more sighting of the stride
  function automatic [PREF_CONF_W-1:0] conf_up;
    input [PREF_CONF_W-1:0] conf;
    begin
      if (conf == PREF_CONF_MAX[PREF_CONF_W-1:0]) conf_up = conf;
      else conf_up = conf + 1'b1;
    end
  endfunction

  // Return the entry after a rule, with whether the candidate found from the old entry still holds
  // The furthest passed in is the stream's, or the line that issue requests in this cycle.
  function automatic [FIELDS_W-1:0] trained;
    input [RULE_W-1:0] rule;
    input [OFF_W-1:0] last;
    input [PREF_STRIDE_W-1:0] stride;
    input [PREF_CONF_W-1:0] conf;
    input [OFF_W-1:0] furthest;
    input [OFF_W-1:0] offset;
    reg keep;
    reg [OFF_W-1:0] new_last;
    reg [PREF_STRIDE_W-1:0] new_stride;
    reg [PREF_CONF_W-1:0] new_conf;
    reg [OFF_W-1:0] new_furthest;
    /* verilator lint_off UNUSEDSIGNAL */
    // A new stride lies in -8 to +8, so its low bits are the whole value.
    reg signed [DIFF_W-1:0] delta;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      delta = offset_diff(offset, last);
      keep = 1'b0;
      new_last = offset;
      new_stride = stride;
      new_conf = conf;
      new_furthest = offset;
      case (rule)
        RULE_WINDOW: begin
          keep = 1'b1;
          new_conf = conf_up(conf);
          if (ahead_of(stride, furthest, offset)) new_furthest = furthest;
        end
        RULE_LAG: begin
          keep = 1'b1;
          new_last = last;
          new_furthest = furthest;
        end
        RULE_MATCH: begin
          new_conf = conf_up(conf);
          if (ahead_of(stride, furthest, offset)) new_furthest = furthest;
        end
        RULE_NEW: begin
          new_stride = delta[PREF_STRIDE_W-1:0];
          new_conf   = {{(PREF_CONF_W - 1) {1'b0}}, 1'b1};
        end
        default: begin
          new_stride = {PREF_STRIDE_W{1'b0}};
          new_conf   = {PREF_CONF_W{1'b0}};
        end
      endcase
      trained = {keep, new_last, new_stride, new_conf, new_furthest};
    end
  endfunction

  // Stream entries and their LRU ranks, 0 the most recently used
  reg [S-1:0] ps_valid_q;
  reg [S*PAGE_W-1:0] ps_page_q;
  reg [S*OFF_W-1:0] ps_last_q;
  reg [S*PREF_STRIDE_W-1:0] ps_stride_q;
  reg [S*PREF_CONF_W-1:0] ps_conf_q;
  reg [S*OFF_W-1:0] ps_furthest_q;
  reg [S*PREF_STREAM_W-1:0] ps_rank_q;

  // Candidates of each stream with a free entry in their bank, found one cycle ahead
  reg [S-1:0] ps_cand_valid_q;
  reg [S*OFF_W-1:0] ps_cand_off_q;
  reg [S*BANK_W-1:0] ps_cand_bank_q;

  integer stream;
  integer bank;

  // Match stage: the report's page against the entries
  wire [PAGE_W-1:0] ps_page_m = ps_rpt_addr[LA_W-1:OFF_W];
  wire [OFF_W-1:0] ps_off_m = ps_rpt_addr[OFF_W-1:0];

  reg ps_valid_t_q;
  reg [PAGE_W-1:0] ps_page_t_q;
  reg [OFF_W-1:0] ps_off_t_q;
  reg [S-1:0] ps_match_t_q;
  wire ps_write_t;
  wire ps_alloc_t;
  reg [S-1:0] ps_entry_t;

  reg [S-1:0] ps_match_m;
  always @(*) begin
    for (stream = 0; stream < S; stream = stream + 1) begin
      ps_match_m[stream] = ps_valid_q[stream] && (ps_page_q[stream*PAGE_W+:PAGE_W] == ps_page_m);
    end
  end

  // Forward the entry that training writes in this cycle, which the table does not show yet
  wire ps_same_m = ps_write_t && (ps_page_t_q == ps_page_m);
  wire [S-1:0] ps_replaced_m = (ps_write_t && ps_alloc_t) ? ps_entry_t : {S{1'b0}};
  wire [S-1:0] ps_match_fwd_m = ps_same_m ? ps_entry_t : (ps_match_m & ~ps_replaced_m);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ps_valid_t_q <= 1'b0;
      ps_page_t_q  <= {PAGE_W{1'b0}};
      ps_off_t_q   <= {OFF_W{1'b0}};
      ps_match_t_q <= {S{1'b0}};
    end else begin
      ps_valid_t_q <= ps_rpt_valid;
      ps_page_t_q  <= ps_page_m;
      ps_off_t_q   <= ps_off_m;
      ps_match_t_q <= ps_match_fwd_m;
    end
  end

  // Training stage: pick the entry, the matching one or else the first invalid or the LRU one
  wire [S-1:0] ps_hits_t = ps_match_t_q & ps_valid_q;
  assign ps_alloc_t = (ps_hits_t == {S{1'b0}});
  assign ps_write_t = ps_valid_t_q && ps_enable;

  reg [S-1:0] ps_victim_t;
  reg ps_found_t;
  always @(*) begin
    ps_victim_t = {S{1'b0}};
    ps_found_t  = 1'b0;
    for (stream = 0; stream < S; stream = stream + 1) begin
      if (!ps_valid_q[stream] && !ps_found_t) begin
        ps_victim_t[stream] = 1'b1;
        ps_found_t = 1'b1;
      end
    end
    for (stream = 0; stream < S; stream = stream + 1) begin
      if (!ps_found_t && (ps_rank_q[stream*PREF_STREAM_W+:PREF_STREAM_W] == RANK_LRU))
        ps_victim_t[stream] = 1'b1;
    end
    ps_entry_t = ps_alloc_t ? ps_victim_t : ps_hits_t;
  end

  // Read the entry and its candidate
  reg [OFF_W-1:0] ps_last_t;
  reg [PREF_STRIDE_W-1:0] ps_stride_t;
  reg [PREF_CONF_W-1:0] ps_conf_t;
  reg [OFF_W-1:0] ps_furthest_t;
  reg [OFF_W-1:0] ps_cand_off_t;
  reg [PREF_STREAM_W-1:0] ps_rank_t;
  always @(*) begin
    ps_last_t = {OFF_W{1'b0}};
    ps_stride_t = {PREF_STRIDE_W{1'b0}};
    ps_conf_t = {PREF_CONF_W{1'b0}};
    ps_furthest_t = {OFF_W{1'b0}};
    ps_cand_off_t = {OFF_W{1'b0}};
    ps_rank_t = {PREF_STREAM_W{1'b0}};
    ps_train_stream = {PREF_STREAM_W{1'b0}};
    for (stream = 0; stream < S; stream = stream + 1) begin
      if (ps_entry_t[stream]) begin
        ps_last_t = ps_last_t | ps_last_q[stream*OFF_W+:OFF_W];
        ps_stride_t = ps_stride_t | ps_stride_q[stream*PREF_STRIDE_W+:PREF_STRIDE_W];
        ps_conf_t = ps_conf_t | ps_conf_q[stream*PREF_CONF_W+:PREF_CONF_W];
        ps_furthest_t = ps_furthest_t | ps_furthest_q[stream*OFF_W+:OFF_W];
        ps_cand_off_t = ps_cand_off_t | ps_cand_off_q[stream*OFF_W+:OFF_W];
        ps_rank_t = ps_rank_t | ps_rank_q[stream*PREF_STREAM_W+:PREF_STREAM_W];
        ps_train_stream = ps_train_stream | stream[PREF_STREAM_W-1:0];
      end
    end
  end

  // Apply the rules twice, with the stream's furthest and with the line that issue requests now
  // A report that meets the request of its own stream in this cycle sees the request first, so
  // the late pick only steers the last multiplexer.
  wire [S-1:0] ps_pick;
  wire ps_pick_t = ((ps_pick & ps_entry_t) != {S{1'b0}}) && !ps_alloc_t;
  wire [RULE_W-1:0] ps_rule_plain_t = rule_of(
      ps_conf_t, ps_stride_t, ps_last_t, ps_furthest_t, ps_off_t_q
  );
  wire [RULE_W-1:0] ps_rule_issue_t = rule_of(
      ps_conf_t, ps_stride_t, ps_last_t, ps_cand_off_t, ps_off_t_q
  );
  wire [RULE_W-1:0] ps_rule_t =
      ps_alloc_t ? RULE_ALLOC : (ps_pick_t ? ps_rule_issue_t : ps_rule_plain_t);

  wire [FIELDS_W-1:0] ps_fields_plain_t = trained(
      ps_rule_plain_t, ps_last_t, ps_stride_t, ps_conf_t, ps_furthest_t, ps_off_t_q
  );
  wire [FIELDS_W-1:0] ps_fields_issue_t = trained(
      ps_rule_issue_t, ps_last_t, ps_stride_t, ps_conf_t, ps_cand_off_t, ps_off_t_q
  );
  wire [FIELDS_W-1:0] ps_fields_t = ps_alloc_t ? trained(
      RULE_ALLOC, ps_last_t, ps_stride_t, ps_conf_t, ps_furthest_t, ps_off_t_q
  ) : (ps_pick_t ? ps_fields_issue_t : ps_fields_plain_t);

  wire ps_new_cand_t;
  wire [OFF_W-1:0] ps_new_last_t;
  wire [PREF_STRIDE_W-1:0] ps_new_stride_t;
  wire [PREF_CONF_W-1:0] ps_new_conf_t;
  wire [OFF_W-1:0] ps_new_furthest_t;
  assign {ps_new_cand_t, ps_new_last_t, ps_new_stride_t, ps_new_conf_t, ps_new_furthest_t} =
      ps_fields_t;

  assign ps_train_valid = ps_write_t;
  assign ps_train_rule = ps_rule_t;

  // Candidate stage: the next line of each confident stream, inside the page and the distance
  reg [S-1:0] ps_cand_c;
  reg [S*OFF_W-1:0] ps_cand_off_c;
  reg [S*BANK_W-1:0] ps_cand_bank_c;
  reg [PREF_STRIDE_W-1:0] ps_stride_c;
  reg [OFF_W-1:0] ps_last_c;
  reg [DIFF_W-1:0] ps_next_c;
  reg [DIFF_W-1:0] ps_ahead_c;
  reg [3:0] ps_size_c;
  reg [LIMIT_W-1:0] ps_limit_c;
  always @(*) begin
    for (stream = 0; stream < S; stream = stream + 1) begin
      ps_stride_c = ps_stride_q[stream*PREF_STRIDE_W+:PREF_STRIDE_W];
      ps_last_c   = ps_last_q[stream*OFF_W+:OFF_W];
      ps_next_c   = {2'b00, ps_furthest_q[stream*OFF_W+:OFF_W]} + stride_wide(ps_stride_c);
      if (ps_stride_c[PREF_STRIDE_W-1]) begin
        ps_ahead_c = {2'b00, ps_last_c} - ps_next_c;
        ps_size_c  = 4'd0 - ps_stride_c[3:0];
      end else begin
        ps_ahead_c = ps_next_c - {2'b00, ps_last_c};
        ps_size_c  = ps_stride_c[3:0];
      end
      ps_limit_c = {4'b0000, ps_distance} * {{(LIMIT_W - 4) {1'b0}}, ps_size_c};
      ps_cand_c[stream] = ps_valid_q[stream] &&
          (ps_conf_q[stream*PREF_CONF_W+:PREF_CONF_W] >= PREF_CONF_SURE[PREF_CONF_W-1:0]) &&
          (ps_stride_c != {PREF_STRIDE_W{1'b0}}) && (ps_next_c[DIFF_W-1:OFF_W] == 2'b00) &&
          !ps_ahead_c[DIFF_W-1] && ({{(LIMIT_W - DIFF_W) {1'b0}}, ps_ahead_c} <= ps_limit_c);
      ps_cand_off_c[stream*OFF_W+:OFF_W] = ps_next_c[OFF_W-1:0];
      ps_cand_bank_c[stream*BANK_W+:BANK_W] =
          lt_bank_of({ps_page_q[stream*PAGE_W+:PAGE_W], ps_next_c[OFF_W-1:0]});
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        if (ps_cand_bank_c[stream*BANK_W+:BANK_W] == bank[BANK_W-1:0])
          ps_cand_c[stream] = ps_cand_c[stream] && !ps_busy[bank];
      end
    end
  end

  // Drop a candidate whose stream moves in this cycle, except by a window or lag report
  reg [S-1:0] ps_stale;
  always @(*) begin
    ps_stale = ps_pick;
    if (ps_write_t && !ps_new_cand_t) ps_stale = ps_stale | ps_entry_t;
  end

  // Issue: the streams whose candidate had a free entry take turns
  // The push flops of this cycle were loaded after the candidates were found, so a candidate
  // for the bank and partition being pushed now waits.
  reg [S-1:0] ps_eligible;
  always @(*) begin
    for (stream = 0; stream < S; stream = stream + 1) begin
      ps_eligible[stream] = 1'b0;
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        if (ps_cand_bank_q[stream*BANK_W+:BANK_W] == bank[BANK_W-1:0])
          ps_eligible[stream] = ps_cand_valid_q[stream] && ps_enable && !ps_pushing[bank];
      end
    end
  end

  assign ps_ready = (ps_eligible != {S{1'b0}});

  wire [S-1:0] ps_stream_grant;
  lt_rr_arb #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .NUM_REQ(S)
  ) u_stream_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(ps_eligible),
      .accept(ps_grant),
      .grant(ps_stream_grant)
  );

  assign ps_pick = ps_grant ? ps_stream_grant : {S{1'b0}};

  always @(*) begin
    ps_pick_addr   = {LA_W{1'b0}};
    ps_pick_bank   = {BANK_W{1'b0}};
    ps_pick_stream = {PREF_STREAM_W{1'b0}};
    for (stream = 0; stream < S; stream = stream + 1) begin
      if (ps_stream_grant[stream]) begin
        ps_pick_addr = ps_pick_addr |
            {ps_page_q[stream*PAGE_W+:PAGE_W], ps_cand_off_q[stream*OFF_W+:OFF_W]};
        ps_pick_bank = ps_pick_bank | ps_cand_bank_q[stream*BANK_W+:BANK_W];
        ps_pick_stream = ps_pick_stream | stream[PREF_STREAM_W-1:0];
      end
    end
  end

  // Write the entries: training, then issue's furthest, then a disable clears every stream
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ps_valid_q <= {S{1'b0}};
      ps_page_q <= {S * PAGE_W{1'b0}};
      ps_last_q <= {S * OFF_W{1'b0}};
      ps_stride_q <= {S * PREF_STRIDE_W{1'b0}};
      ps_conf_q <= {S * PREF_CONF_W{1'b0}};
      ps_furthest_q <= {S * OFF_W{1'b0}};
      for (stream = 0; stream < S; stream = stream + 1) begin
        ps_rank_q[stream*PREF_STREAM_W+:PREF_STREAM_W] <= stream[PREF_STREAM_W-1:0];
      end
    end else begin
      for (stream = 0; stream < S; stream = stream + 1) begin
        if (ps_write_t && ps_entry_t[stream]) begin
          ps_valid_q[stream] <= 1'b1;
          ps_page_q[stream*PAGE_W+:PAGE_W] <= ps_page_t_q;
          ps_last_q[stream*OFF_W+:OFF_W] <= ps_new_last_t;
          ps_stride_q[stream*PREF_STRIDE_W+:PREF_STRIDE_W] <= ps_new_stride_t;
          ps_conf_q[stream*PREF_CONF_W+:PREF_CONF_W] <= ps_new_conf_t;
          ps_furthest_q[stream*OFF_W+:OFF_W] <= ps_new_furthest_t;
        end else if (ps_pick[stream]) begin
          ps_furthest_q[stream*OFF_W+:OFF_W] <= ps_cand_off_q[stream*OFF_W+:OFF_W];
        end

        if (ps_write_t) begin
          if (ps_entry_t[stream]) ps_rank_q[stream*PREF_STREAM_W+:PREF_STREAM_W] <= 0;
          else if (ps_rank_q[stream*PREF_STREAM_W+:PREF_STREAM_W] < ps_rank_t)
            ps_rank_q[stream*PREF_STREAM_W+:PREF_STREAM_W] <=
                ps_rank_q[stream*PREF_STREAM_W+:PREF_STREAM_W] + 1'b1;
        end
      end

      if (!ps_enable) ps_valid_q <= {S{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ps_cand_valid_q <= {S{1'b0}};
      ps_cand_off_q   <= {S * OFF_W{1'b0}};
      ps_cand_bank_q  <= {S * BANK_W{1'b0}};
    end else begin
      ps_cand_valid_q <= ps_enable ? (ps_cand_c & ~ps_stale) : {S{1'b0}};
      ps_cand_off_q   <= ps_cand_off_c;
      ps_cand_bank_q  <= ps_cand_bank_c;
    end
  end

  assign ps_stream_valid = ps_valid_q;
  assign ps_stream_page = ps_page_q;
  assign ps_stream_last = ps_last_q;
  assign ps_stream_stride = ps_stride_q;
  assign ps_stream_conf = ps_conf_q;
  assign ps_stream_furthest = ps_furthest_q;

endmodule
