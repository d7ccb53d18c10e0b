// Tree PLRU array and victim choice

module lt_plru (
    clk,
    rst_n,
    tp_init_valid,
    tp_init_set,
    tp_rd_en_t1,
    tp_rd_set_t1,
    tp_valid_ways_t3,
    tp_locked_ways_t3,
    tp_alloc_mask_t3,
    ev_victim_way_t3,
    ev_victim_ok_t3,
    tp_plru_touch_t4,
    tp_plru_set_t4,
    tp_plru_way_t4,
    ev_err_valid,
    ev_err_class,
    ev_err_set,
    ev_err_syndrome
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the PLRU uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NODES = 2 * PLRU_WAYS - 1;
  localparam SYNDROME_W = 8;

  input wire clk;
  input wire rst_n;
  input wire tp_init_valid;
  input wire [SET_W-1:0] tp_init_set;
  input wire tp_rd_en_t1;
  input wire [SET_W-1:0] tp_rd_set_t1;
  input wire [NUM_WAYS-1:0] tp_valid_ways_t3;
  input wire [NUM_WAYS-1:0] tp_locked_ways_t3;
  input wire [NUM_WAYS-1:0] tp_alloc_mask_t3;
  output reg [WAY_W-1:0] ev_victim_way_t3;
  output wire ev_victim_ok_t3;
  input wire tp_plru_touch_t4;
  input wire [SET_W-1:0] tp_plru_set_t4;
  input wire [WAY_W-1:0] tp_plru_way_t4;
  output wire ev_err_valid;
  output wire [ERR_CLASS_W-1:0] ev_err_class;
  output wire [SET_W-1:0] ev_err_set;
  output wire [SYNDROME_W-1:0] ev_err_syndrome;

  reg valid_t2;
  reg valid_t3;
  reg valid_t4;
  reg [SET_W-1:0] set_t2;
  reg [SET_W-1:0] set_t3;
  reg [SET_W-1:0] set_t4;
  reg [PLRU_W-1:0] word_t3;
  reg [PLRU_W-1:0] word_t4;
  reg sbe_t3;
  reg sbe_t4;
  reg dbe_t3;
  reg dbe_t4;
  reg [PLRU_ECC_W-1:0] syndrome_t3;
  reg [PLRU_ECC_W-1:0] syndrome_t4;

  wire [PLRU_CODE_W-1:0] code_t2;
  wire [PLRU_W-1:0] fixed_t2;
  wire sbe_t2;
  wire dbe_t2;
  wire [PLRU_ECC_W-1:0] syndrome_t2;

  // Track the read through T2 to T4
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_t2 <= 1'b0;
      valid_t3 <= 1'b0;
      valid_t4 <= 1'b0;
    end else begin
      valid_t2 <= tp_rd_en_t1;
      valid_t3 <= valid_t2;
      valid_t4 <= valid_t3;
    end
  end

  always @(posedge clk) begin
    set_t2 <= tp_rd_set_t1;
    set_t3 <= set_t2;
    set_t4 <= set_t3;
    word_t3 <= dbe_t2 ? {PLRU_W{1'b0}} : fixed_t2;
    sbe_t3 <= valid_t2 && sbe_t2;
    dbe_t3 <= valid_t2 && dbe_t2;
    syndrome_t3 <= syndrome_t2;
    word_t4 <= word_t3;
    sbe_t4 <= sbe_t3;
    dbe_t4 <= dbe_t3;
    syndrome_t4 <= syndrome_t3;
  end

  // Correct the word at T2, resetting it on a double-bit error
  lt_secded_dec #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .DATA_W(PLRU_W)
  ) u_dec (
      .data_in(code_t2[PLRU_W-1:0]),
      .ecc_in(code_t2[PLRU_CODE_W-1:PLRU_W]),
      .data_out(fixed_t2),
      .sbe(sbe_t2),
      .dbe(dbe_t2),
      .syndrome(syndrome_t2)
  );

  // Choose the victim at T3
  // Invalid ways go first. Otherwise the tree is walked toward its older half, turning away
  // from any half that has no eligible way.
  wire [NUM_WAYS-1:0] eligible = tp_alloc_mask_t3 & ~tp_locked_ways_t3;
  wire [NUM_WAYS-1:0] empty = eligible & ~tp_valid_ways_t3;
  reg [NODES-1:0] node_eligible;
  reg [WAY_W-1:0] empty_way;
  reg [WAY_W-1:0] tree_way;
  integer node;
  integer level;
  integer way;

  always @* begin
    node_eligible = {NODES{1'b0}};
    for (way = 0; way < NUM_WAYS; way = way + 1) begin
      node_eligible[PLRU_W+way] = eligible[way];
    end
    for (node = PLRU_W - 1; node >= 0; node = node - 1) begin
      node_eligible[node] = node_eligible[2*node+1] || node_eligible[2*node+2];
    end

    node = 0;
    for (level = 0; level < WAY_W; level = level + 1) begin
      if (word_t3[node] ? node_eligible[2*node+2] : !node_eligible[2*node+1]) node = 2 * node + 2;
      else node = 2 * node + 1;
    end
    tree_way  = node[WAY_W-1:0] - PLRU_W[WAY_W-1:0];

    empty_way = {WAY_W{1'b0}};
    for (way = NUM_WAYS - 1; way >= 0; way = way - 1) begin
      if (empty[way]) empty_way = way[WAY_W-1:0];
    end

    ev_victim_way_t3 = (empty != {NUM_WAYS{1'b0}}) ? empty_way : tree_way;
  end

  assign ev_victim_ok_t3 = (eligible != {NUM_WAYS{1'b0}});

  // Point every node on the touched way's path away from it
  reg [PLRU_W-1:0] touched_t4;
  integer path_node;
  integer depth;

  always @* begin
    touched_t4 = word_t4;
    path_node  = 0;
    for (depth = 0; depth < WAY_W; depth = depth + 1) begin
      touched_t4[path_node] = !tp_plru_way_t4[WAY_W-1-depth];
      path_node = 2 * path_node + 1 + {31'd0, tp_plru_way_t4[WAY_W-1-depth]};
    end
  end

  // Register the touched or repaired word and write it one cycle after T4
  // The encoder then starts from flops, and the tag pipeline holds the set at T0 until the
  // write has landed.
  wire repair_t4 = valid_t4 && (sbe_t4 || dbe_t4);
  reg wr_t5;
  reg [SET_W-1:0] wr_set_t5;
  reg [PLRU_W-1:0] wr_word_t5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_t5 <= 1'b0;
    else wr_t5 <= tp_plru_touch_t4 || repair_t4;
  end

  always @(posedge clk) begin
    if (tp_plru_touch_t4 || repair_t4) begin
      wr_set_t5  <= tp_plru_touch_t4 ? tp_plru_set_t4 : set_t4;
      wr_word_t5 <= tp_plru_touch_t4 ? touched_t4 : word_t4;
    end
  end

  // Write the init word or the registered word
  wire wr_en = tp_init_valid || wr_t5;
  wire [SET_W-1:0] wr_set = tp_init_valid ? tp_init_set : wr_set_t5;
  wire [PLRU_W-1:0] wr_word = tp_init_valid ? {PLRU_W{1'b0}} : wr_word_t5;
  wire [PLRU_ECC_W-1:0] wr_ecc;

  lt_secded_enc #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .DATA_W(PLRU_W)
  ) u_enc (
      .data_in(wr_word),
      .ecc_out(wr_ecc)
  );

  lt_ram_1r1w #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .DEPTH(SETS_PER_BANK),
      .WIDTH(PLRU_CODE_W)
  ) u_plru_ram (
      .clk(clk),
      .rd_en(tp_rd_en_t1),
      .rd_addr(tp_rd_set_t1),
      .rd_data(code_t2),
      .wr_en(wr_en),
      .wr_addr(wr_set),
      .wr_data({wr_ecc, wr_word})
  );

  // Report a corrected or reset word
  assign ev_err_valid = repair_t4;
  assign ev_err_class = dbe_t4 ? ERR_UE_RECOVERED : ERR_CORRECTABLE;
  assign ev_err_set = set_t4;
  assign ev_err_syndrome = {{(SYNDROME_W - PLRU_ECC_W) {1'b0}}, syndrome_t4};

endmodule
