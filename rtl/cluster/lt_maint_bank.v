// Maintenance pass issue for one bank

module lt_maint_bank (
    clk,
    rst_n,
    mnt_load,
    mnt_load_single,
    mnt_load_set,
    mnt_load_ways,
    mnt_go,
    mnt_idle,
    bk_mnt_valid,
    bk_mnt_ready,
    bk_mnt_set,
    bk_mnt_way,
    bk_mnt_res_valid,
    bk_mnt_res_code
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the pass issue uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Passes offered, in flight or waiting to retry, at most
  localparam QUEUE_DEPTH = 8;
  localparam COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam PASS_W = SET_W + WAY_W;

  // Cycles between a RETRY result and the next offer of a retried pass, so that a pass
  // waiting for a long miss does not take every other lookup slot of its bank
  localparam RETRY_HOLD = 15;
  localparam HOLD_W = 4;

  input wire clk;
  input wire rst_n;
  input wire mnt_load;
  input wire mnt_load_single;
  input wire [SET_W-1:0] mnt_load_set;
  input wire [NUM_WAYS-1:0] mnt_load_ways;
  input wire mnt_go;
  output wire mnt_idle;
  output reg bk_mnt_valid;
  input wire bk_mnt_ready;
  output reg [SET_W-1:0] bk_mnt_set;
  output reg [WAY_W-1:0] bk_mnt_way;
  input wire bk_mnt_res_valid;
  input wire [MNT_RES_W-1:0] bk_mnt_res_code;

  // Return the index of the lowest set bit
  function automatic [WAY_W-1:0] lowest_way;
    input [NUM_WAYS-1:0] ways;
    integer way;
    begin
      lowest_way = {WAY_W{1'b0}};
      for (way = NUM_WAYS - 1; way >= 0; way = way - 1) begin
        if (ways[way]) lowest_way = way[WAY_W-1:0];
      end
    end
  endfunction

  reg single_q;
  reg [SET_W-1:0] set_q;
  reg [NUM_WAYS-1:0] todo_q;
  reg [HOLD_W-1:0] hold_q;

  wire [COUNT_W-1:0] flight_count;
  wire [COUNT_W-1:0] retry_count;
  wire flight_head_valid;
  wire [PASS_W-1:0] flight_head;
  wire retry_head_valid;
  wire [PASS_W-1:0] retry_head;

  /* verilator lint_off UNUSEDSIGNAL */
  // The queue bound keeps both FIFOs from filling, and lt_maint_chk asserts that it does.
  wire flight_room;
  wire retry_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // Offer register and its next pass
  wire take = bk_mnt_valid && bk_mnt_ready;
  wire offer_free = !bk_mnt_valid || take;
  wire [WAY_W-1:0] next_way = lowest_way(todo_q);
  wire sweep_left = (todo_q != {NUM_WAYS{1'b0}});
  wire [COUNT_W+1:0] held = {2'b00, flight_count} + {2'b00, retry_count} + {{(COUNT_W + 1) {1'b0}}, take};
  wire room_new = (held < QUEUE_DEPTH);
  wire new_ok = mnt_go && sweep_left && room_new;
  wire retry_ok = mnt_go && retry_head_valid && (hold_q == {HOLD_W{1'b0}});
  wire load_retry = offer_free && retry_ok;
  wire load_new = offer_free && !retry_ok && new_ok;
  wire res_retry = bk_mnt_res_valid && (bk_mnt_res_code == MNT_RES_RETRY);
  wire last_set = single_q || (set_q == SETS_PER_BANK[SET_W-1:0] - 1'b1) || (SETS_PER_BANK == 1);

  // Step through the sweep, one set after another within each way
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_q <= 1'b0;
      set_q <= {SET_W{1'b0}};
      todo_q <= {NUM_WAYS{1'b0}};
      hold_q <= {HOLD_W{1'b0}};
      bk_mnt_valid <= 1'b0;
    end else begin
      if (mnt_load) begin
        single_q <= mnt_load_single;
        set_q <= mnt_load_set;
        todo_q <= mnt_load_ways;
      end else if (load_new) begin
        if (last_set) begin
          todo_q <= todo_q & ~({{(NUM_WAYS - 1) {1'b0}}, 1'b1} << next_way);
          if (!single_q) set_q <= {SET_W{1'b0}};
        end else begin
          set_q <= set_q + 1'b1;
        end
      end

      if (res_retry) hold_q <= RETRY_HOLD[HOLD_W-1:0];
      else if (hold_q != {HOLD_W{1'b0}}) hold_q <= hold_q - 1'b1;

      if (load_retry || load_new) bk_mnt_valid <= 1'b1;
      else if (take) bk_mnt_valid <= 1'b0;
    end
  end

  // Pass payload, held while it waits for ready
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_mnt_set <= {SET_W{1'b0}};
      bk_mnt_way <= {WAY_W{1'b0}};
    end else if (load_retry) begin
      bk_mnt_set <= retry_head[WAY_W+:SET_W];
      bk_mnt_way <= retry_head[WAY_W-1:0];
    end else if (load_new) begin
      bk_mnt_set <= set_q;
      bk_mnt_way <= next_way;
    end
  end

  // Passes taken and waiting for their result, in the bank's order
  lt_fifo #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .WIDTH(PASS_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_flight (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(take),
      .in_ready(flight_room),
      .in_data({bk_mnt_set, bk_mnt_way}),
      .out_valid(flight_head_valid),
      .out_ready(bk_mnt_res_valid),
      .out_data(flight_head),
      .count(flight_count)
  );

  // Passes the bank asked to offer again
  lt_fifo #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .WIDTH(PASS_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_retry (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(res_retry),
      .in_ready(retry_room),
      .in_data(flight_head),
      .out_valid(retry_head_valid),
      .out_ready(load_retry),
      .out_data(retry_head),
      .count(retry_count)
  );

  assign mnt_idle = !sweep_left && !bk_mnt_valid && !flight_head_valid && !retry_head_valid;

endmodule
