// Patrol scrubber

module lt_ras_scrub (
    clk,
    rst_n,
    csr_scrub_en,
    csr_scrub_interval,
    bk_scrub_valid,
    bk_scrub_ready,
    bk_scrub_set,
    bk_scrub_way
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than this block uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LAST_SET_INDEX = SETS_PER_BANK - 1;
  localparam integer LAST_WAY_INDEX = NUM_WAYS - 1;
  localparam [SET_W-1:0] LAST_SET = LAST_SET_INDEX[SET_W-1:0];
  localparam [WAY_W-1:0] LAST_WAY = LAST_WAY_INDEX[WAY_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire csr_scrub_en;
  input wire [SCRUB_INTERVAL_W-1:0] csr_scrub_interval;
  output wire [NUM_BANKS-1:0] bk_scrub_valid;
  input wire [NUM_BANKS-1:0] bk_scrub_ready;
  output wire [NUM_BANKS*SET_W-1:0] bk_scrub_set;
  output wire [NUM_BANKS*WAY_W-1:0] bk_scrub_way;

  // Count the interval, where 0 acts as 1
  reg [SCRUB_INTERVAL_W-1:0] scrub_timer_q;
  wire [SCRUB_INTERVAL_W:0] scrub_timer_inc = {1'b0, scrub_timer_q} + 1'b1;
  wire [SCRUB_INTERVAL_W:0] scrub_interval_eff =
      (csr_scrub_interval == {SCRUB_INTERVAL_W{1'b0}}) ? 1 : {1'b0, csr_scrub_interval};
  wire scrub_tick = csr_scrub_en && (scrub_timer_inc >= scrub_interval_eff);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) scrub_timer_q <= {SCRUB_INTERVAL_W{1'b0}};
    else if (!csr_scrub_en || scrub_tick) scrub_timer_q <= {SCRUB_INTERVAL_W{1'b0}};
    else scrub_timer_q <= scrub_timer_inc[SCRUB_INTERVAL_W-1:0];
  end

  // Offer a pass per bank on each tick, and step its position when the bank takes it
  reg [NUM_BANKS-1:0] scrub_valid_q;
  reg [NUM_BANKS*SET_W-1:0] scrub_set_q;
  reg [NUM_BANKS*WAY_W-1:0] scrub_way_q;
  integer bank;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_valid_q <= {NUM_BANKS{1'b0}};
      scrub_set_q   <= {NUM_BANKS * SET_W{1'b0}};
      scrub_way_q   <= {NUM_BANKS * WAY_W{1'b0}};
    end else begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        if (scrub_valid_q[bank] && bk_scrub_ready[bank]) begin
          scrub_valid_q[bank] <= 1'b0;
          if (scrub_set_q[bank*SET_W+:SET_W] == LAST_SET) begin
            scrub_set_q[bank*SET_W+:SET_W] <= {SET_W{1'b0}};
            if (scrub_way_q[bank*WAY_W+:WAY_W] == LAST_WAY)
              scrub_way_q[bank*WAY_W+:WAY_W] <= {WAY_W{1'b0}};
            else scrub_way_q[bank*WAY_W+:WAY_W] <= scrub_way_q[bank*WAY_W+:WAY_W] + 1'b1;
          end else begin
            scrub_set_q[bank*SET_W+:SET_W] <= scrub_set_q[bank*SET_W+:SET_W] + 1'b1;
          end
        end
        if (scrub_tick) scrub_valid_q[bank] <= 1'b1;
      end
    end
  end

  assign bk_scrub_valid = scrub_valid_q;
  assign bk_scrub_set   = scrub_set_q;
  assign bk_scrub_way   = scrub_way_q;

endmodule
