// MSHR fabric read and COMP_ACK queues

module lt_mshr_fabric (
    clk,
    rst_n,
    mshr_freq_pending,
    mshr_fop,
    mshr_addr,
    mshr_compack_push,
    mshr_compack_push_idx,
    mshr_merge,
    mshr_merge_idx,
    mshr_freq_load,
    mshr_freq_sent,
    bk_rd_valid,
    bk_rd_ready,
    bk_rd_opcode,
    bk_rd_mshr,
    bk_rd_addr,
    bk_compack_valid,
    bk_compack_ready,
    bk_compack_mshr
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the queues use.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam M = MSHRS_PER_BANK;

  input wire clk;
  input wire rst_n;
  input wire [M-1:0] mshr_freq_pending;
  input wire [M*FREQ_OP_W-1:0] mshr_fop;
  input wire [M*LA_W-1:0] mshr_addr;
  input wire mshr_compack_push;
  input wire [MSHR_W-1:0] mshr_compack_push_idx;
  input wire mshr_merge;
  input wire [MSHR_W-1:0] mshr_merge_idx;
  output wire [M-1:0] mshr_freq_load;
  output wire [M-1:0] mshr_freq_sent;

  output reg bk_rd_valid;
  input wire bk_rd_ready;
  output reg [FREQ_OP_W-1:0] bk_rd_opcode;
  output reg [MSHR_W-1:0] bk_rd_mshr;
  output reg [LA_W-1:0] bk_rd_addr;

  output reg bk_compack_valid;
  input wire bk_compack_ready;
  output reg [MSHR_W-1:0] bk_compack_mshr;

  reg [M-1:0] compack_pending_q;
  reg [M-1:0] compack_owed;
  reg [M-1:0] rd_sent;
  wire [M-1:0] rd_request;
  wire [M-1:0] rd_grant;
  wire [M-1:0] compack_grant;
  reg [MSHR_W-1:0] rd_grant_idx;
  reg [FREQ_OP_W-1:0] rd_grant_fop;
  reg [LA_W-1:0] rd_grant_addr;
  reg [MSHR_W-1:0] compack_grant_idx;

  wire rd_free = !bk_rd_valid || bk_rd_ready;
  wire rd_load = rd_free && (rd_request != {M{1'b0}});
  wire compack_free = !bk_compack_valid || bk_compack_ready;
  wire compack_load = compack_free && (compack_pending_q != {M{1'b0}});

  // Hold a read back while the COMP_ACK of the same index is still owed, so a fabric
  // transaction ID is never reused before its COMP_ACK
  integer index;
  always @(*) begin
    rd_grant_idx = {MSHR_W{1'b0}};
    rd_grant_fop = FREQ_OP_W'(0);
    rd_grant_addr = {LA_W{1'b0}};
    compack_grant_idx = {MSHR_W{1'b0}};
    for (index = 0; index < M; index = index + 1) begin
      compack_owed[index] = compack_pending_q[index] ||
          (bk_compack_valid && bk_compack_mshr == index[MSHR_W-1:0]);
      rd_sent[index] = bk_rd_valid && bk_rd_ready && bk_rd_mshr == index[MSHR_W-1:0];
      if (rd_grant[index]) begin
        rd_grant_idx  = index[MSHR_W-1:0];
        rd_grant_fop  = mshr_fop[index*FREQ_OP_W+:FREQ_OP_W];
        rd_grant_addr = mshr_addr[index*LA_W+:LA_W];
      end
      if (compack_grant[index]) compack_grant_idx = index[MSHR_W-1:0];
    end
  end

  assign rd_request = mshr_freq_pending & ~compack_owed;
  assign mshr_freq_load = rd_load ? rd_grant : {M{1'b0}};
  assign mshr_freq_sent = rd_sent;

  // Pick reads round robin
  lt_rr_arb #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .NUM_REQ(M)
  ) u_rd_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(rd_request),
      .accept(rd_load),
      .grant(rd_grant)
  );

  // Pick COMP_ACKs round robin
  lt_rr_arb #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .NUM_REQ(M)
  ) u_compack_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(compack_pending_q),
      .accept(compack_load),
      .grant(compack_grant)
  );

  // Load the read register
  // A store that merges into a fill in the cycle its READ_SHARED is loaded turns the loaded read
  // into READ_UNIQUE, because the entry promotes its read for every merge before the load.
  wire rd_merged = mshr_merge && (mshr_merge_idx == rd_grant_idx);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_rd_valid  <= 1'b0;
      bk_rd_opcode <= FOP_READ_SHARED;
      bk_rd_mshr   <= {MSHR_W{1'b0}};
      bk_rd_addr   <= {LA_W{1'b0}};
    end else if (rd_free) begin
      bk_rd_valid <= rd_load;
      if (rd_load) begin
        bk_rd_opcode <= rd_merged ? FOP_READ_UNIQUE : rd_grant_fop;
        bk_rd_mshr   <= rd_grant_idx;
        bk_rd_addr   <= rd_grant_addr;
      end
    end
  end

  // Queue COMP_ACKs from completion passes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compack_pending_q <= {M{1'b0}};
      bk_compack_valid  <= 1'b0;
      bk_compack_mshr   <= {MSHR_W{1'b0}};
    end else begin
      for (index = 0; index < M; index = index + 1) begin
        if (mshr_compack_push && mshr_compack_push_idx == index[MSHR_W-1:0]) begin
          compack_pending_q[index] <= 1'b1;
        end else if (compack_load && compack_grant[index]) begin
          compack_pending_q[index] <= 1'b0;
        end
      end
      if (compack_free) begin
        bk_compack_valid <= compack_load;
        if (compack_load) bk_compack_mshr <= compack_grant_idx;
      end
    end
  end

endmodule
