// Utility monitor checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_umon_chk #(
    parameter int NUM_BANKS = 4,
    parameter int NUM_WAYS = 16,
    parameter int ENTRY_W = 13,
    parameter int ROW_W = 7,
    parameter int COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic csr_counter_clear,
    input logic [NUM_BANKS-1:0] umon_push,
    input logic [NUM_BANKS-1:0] umon_queue_ready,
    input logic [NUM_BANKS-1:0] umon_queue_valid,
    input logic [NUM_BANKS-1:0] umon_grant,
    input logic [NUM_BANKS-1:0] umon_drop,
    input logic umon_valid_s1,
    input logic [ROW_W-1:0] umon_row_s1,
    input logic umon_valid_s2,
    input logic [ROW_W-1:0] umon_row_s2,
    input logic [NUM_WAYS*ENTRY_W-1:0] umon_new_row_s2,
    input logic [COUNT_W-1:0] umon_drops
);
  localparam int PTAG_W = ENTRY_W - 1;

  // Check from the second edge on, since the design holds no known value before its first edge
  logic clocked;
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // Shape of a written row: valid entries on top, no tag twice
  logic row_gap;
  logic row_twice;
  always_comb begin
    row_gap   = 1'b0;
    row_twice = 1'b0;
    for (int slot = 1; slot < NUM_WAYS; slot++) begin
      if (umon_new_row_s2[slot*ENTRY_W+PTAG_W] && !umon_new_row_s2[(slot-1)*ENTRY_W+PTAG_W])
        row_gap = 1'b1;
      for (int other = 0; other < slot; other++) begin
        if (umon_new_row_s2[slot*ENTRY_W+PTAG_W] && umon_new_row_s2[other*ENTRY_W+PTAG_W] &&
            umon_new_row_s2[slot*ENTRY_W+:PTAG_W] == umon_new_row_s2[other*ENTRY_W+:PTAG_W])
          row_twice = 1'b1;
      end
    end
  end

  a_row_top :
  assert property (@(posedge clk) disable iff (!rst_n) umon_valid_s2 |-> !row_gap)
  else $error("lt_umon_chk: row %0d written with an invalid entry above a valid one", umon_row_s2);

  a_row_unique :
  assert property (@(posedge clk) disable iff (!rst_n) umon_valid_s2 |-> !row_twice)
  else $error("lt_umon_chk: row %0d written with one tag twice", umon_row_s2);

  // One event is taken every cycle that a queue holds one
  a_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n) (umon_queue_valid != '0) |-> $onehot(
      umon_grant
  ) && (umon_grant & ~umon_queue_valid) == '0)
  else $error("lt_umon_chk: grant %b for queues %b", umon_grant, umon_queue_valid);

  a_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n) umon_drop == (umon_push & ~umon_queue_ready))
  else $error("lt_umon_chk: drop %b without a full queue", umon_drop);

  // The drop count only grows, until a clear
  a_drops_grow :
  assert property (@(posedge clk) disable iff (!rst_n || !clocked) $past(
      rst_n
  ) && $past(
      !csr_counter_clear
  ) |-> umon_drops >= $past(
      umon_drops
  ))
  else $error("lt_umon_chk: drop count fell without a clear");

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) umon_drop != '0);

  c_bypass_stage2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      umon_valid_s1 && umon_valid_s2 && umon_row_s1 == umon_row_s2);

endmodule

bind lt_umon lt_umon_chk #(
    .NUM_BANKS(NUM_BANKS),
    .NUM_WAYS(NUM_WAYS),
    .ENTRY_W(ENTRY_W),
    .ROW_W(ROW_W),
    .COUNT_W(PART_CNT_W)
) u_lt_umon_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_counter_clear(csr_counter_clear),
    .umon_push(umon_push),
    .umon_queue_ready(umon_queue_ready),
    .umon_queue_valid(umon_queue_valid),
    .umon_grant(umon_grant),
    .umon_drop(umon_drop),
    .umon_valid_s1(umon_valid_s1),
    .umon_row_s1(umon_row_s1),
    .umon_valid_s2(umon_valid_s2),
    .umon_row_s2(umon_row_s2),
    .umon_new_row_s2(umon_new_row_s2),
    .umon_drops(umon_drops)
);

/* verilator lint_on SYNCASYNCNET */
