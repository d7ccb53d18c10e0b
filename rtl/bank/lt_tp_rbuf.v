// Tag pipeline request buffer

module lt_tp_rbuf (
    clk,
    rst_n,
    bk_req_valid,
    bk_req_core,
    bk_req_opcode,
    bk_req_txn,
    bk_req_addr,
    bk_req_part,
    bk_req_data,
    bk_req_mask,
    bk_req_poison,
    bk_credit_return,
    rb_sel_valid_t0,
    rb_sel_slot_t0,
    rb_upd_valid_t4,
    rb_upd_slot_t4,
    rb_upd_state_t4,
    dat_done_valid,
    dat_done_slot,
    dat_recover_valid,
    dat_recover_slot,
    rb_state,
    rb_addr,
    rb_opcode,
    rb_txn,
    rb_part,
    rb_older,
    rb_rd_en_t3,
    rb_rd_slot_t3,
    rb_rd_data_t4,
    rb_rd_mask_t4,
    rb_rd_poison_t4
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the request buffer uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RB_SLOT_BITS = $clog2(RB_SLOTS);
  localparam PAYLOAD_W = LINE_W + LINE_W / 8 + LINE_WORDS;

  input wire clk;
  input wire rst_n;

  input wire bk_req_valid;
  input wire [CORE_W-1:0] bk_req_core;
  input wire [REQ_OP_W-1:0] bk_req_opcode;
  input wire [TXN_W-1:0] bk_req_txn;
  input wire [LA_W-1:0] bk_req_addr;
  input wire [PART_W-1:0] bk_req_part;
  input wire [LINE_W-1:0] bk_req_data;
  input wire [LINE_W/8-1:0] bk_req_mask;
  input wire [LINE_WORDS-1:0] bk_req_poison;
  output reg [NUM_CORES*2-1:0] bk_credit_return;

  input wire rb_sel_valid_t0;
  input wire [SLOT_W-1:0] rb_sel_slot_t0;
  input wire rb_upd_valid_t4;
  input wire [SLOT_W-1:0] rb_upd_slot_t4;
  input wire [RB_ST_W-1:0] rb_upd_state_t4;
  input wire dat_done_valid;
  input wire [SLOT_W-1:0] dat_done_slot;
  input wire dat_recover_valid;
  input wire [SLOT_W-1:0] dat_recover_slot;

  output wire [NUM_SLOTS*RB_ST_W-1:0] rb_state;
  output wire [NUM_SLOTS*LA_W-1:0] rb_addr;
  output wire [NUM_SLOTS*REQ_OP_W-1:0] rb_opcode;
  output wire [NUM_SLOTS*TXN_W-1:0] rb_txn;
  output wire [NUM_SLOTS*PART_W-1:0] rb_part;
  output wire [NUM_SLOTS*RB_SLOTS-1:0] rb_older;

  input wire rb_rd_en_t3;
  input wire [SLOT_W-1:0] rb_rd_slot_t3;
  output wire [LINE_W-1:0] rb_rd_data_t4;
  output wire [LINE_W/8-1:0] rb_rd_mask_t4;
  output wire [LINE_WORDS-1:0] rb_rd_poison_t4;

  reg [RB_ST_W-1:0] state_q[0:NUM_SLOTS-1];
  reg [LA_W-1:0] addr_q[0:NUM_SLOTS-1];
  reg [REQ_OP_W-1:0] opcode_q[0:NUM_SLOTS-1];
  reg [TXN_W-1:0] txn_q[0:NUM_SLOTS-1];
  reg [PART_W-1:0] part_q[0:NUM_SLOTS-1];
  reg [RB_SLOTS-1:0] older_q[0:NUM_SLOTS-1];
  wire [PAYLOAD_W-1:0] payload_t4;

  reg [RB_SLOTS-1:0] core_free;
  reg [RB_SLOTS-1:0] core_used;
  reg [RB_SLOTS-1:0] alloc_onehot;
  reg alloc_found;
  reg [SLOT_W-1:0] alloc_slot;
  reg [NUM_SLOTS-1:0] freed;
  reg [1:0] freed_count;
  integer slot;
  integer index;
  integer core;

  // Pick the lowest free slot of the requesting core
  always @(*) begin
    core_free = {RB_SLOTS{1'b0}};
    core_used = {RB_SLOTS{1'b0}};
    for (index = 0; index < RB_SLOTS; index = index + 1) begin
      core_free[index] = (state_q[bk_req_core*RB_SLOTS+index] == RB_FREE);
      core_used[index] = !core_free[index];
    end
    alloc_onehot = core_free & ~(core_free - 1'b1);
    alloc_found  = 1'b0;
    alloc_slot   = {SLOT_W{1'b0}};
    for (index = 0; index < RB_SLOTS; index = index + 1) begin
      if (alloc_onehot[index]) begin
        alloc_found = 1'b1;
        alloc_slot  = {bk_req_core, index[RB_SLOT_BITS-1:0]};
      end
    end
  end

  // Collect slots leaving the buffer this cycle
  always @(*) begin
    freed = {NUM_SLOTS{1'b0}};
    if (rb_upd_valid_t4 && rb_upd_state_t4 == RB_FREE) freed[rb_upd_slot_t4] = 1'b1;
    if (dat_done_valid) freed[dat_done_slot] = 1'b1;
  end

  // Return credits per core
  always @(*) begin
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      freed_count = 2'd0;
      for (index = 0; index < RB_SLOTS; index = index + 1) begin
        freed_count = freed_count + {1'b0, freed[core*RB_SLOTS+index]};
      end
      bk_credit_return[core*2+:2] = freed_count;
    end
  end

  // Update slot states
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
        state_q[slot] <= RB_FREE;
        older_q[slot] <= {RB_SLOTS{1'b0}};
      end
    end else begin
      if (rb_sel_valid_t0) state_q[rb_sel_slot_t0] <= RB_PIPE;
      if (rb_upd_valid_t4) state_q[rb_upd_slot_t4] <= rb_upd_state_t4;
      if (dat_recover_valid) state_q[dat_recover_slot] <= RB_RECOVER;
      if (dat_done_valid) state_q[dat_done_slot] <= RB_FREE;

      // Allocate a slot, older than nothing still in the buffer
      if (bk_req_valid && alloc_found) begin
        state_q[alloc_slot] <= RB_NEW;
        older_q[alloc_slot] <= core_used;
        for (index = 0; index < RB_SLOTS; index = index + 1) begin
          older_q[bk_req_core*RB_SLOTS+index][alloc_slot-bk_req_core*RB_SLOTS] <= 1'b0;
        end
      end
    end
  end

  // Store the request payload
  always @(posedge clk) begin
    if (bk_req_valid && alloc_found) begin
      addr_q[alloc_slot] <= bk_req_addr;
      opcode_q[alloc_slot] <= bk_req_opcode;
      txn_q[alloc_slot] <= bk_req_txn;
      part_q[alloc_slot] <= bk_req_part;
    end
  end

  // Keep the data, byte mask and poison in RAM and read them at T3 for T4.
  // A slot in the pipe is never free, so the write of a new request never meets
  // the read of the same slot.
  lt_ram_1r1w #(
      .NUM_CORES(NUM_CORES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .PA_WIDTH(PA_WIDTH),
      .DEPTH(NUM_SLOTS),
      .WIDTH(PAYLOAD_W)
  ) u_payload_ram (
      .clk(clk),
      .rd_en(rb_rd_en_t3),
      .rd_addr(rb_rd_slot_t3),
      .rd_data(payload_t4),
      .wr_en(bk_req_valid && alloc_found),
      .wr_addr(alloc_slot),
      .wr_data({bk_req_poison, bk_req_mask, bk_req_data})
  );

  // Flatten the slot tables
  genvar flat;
  generate
    for (flat = 0; flat < NUM_SLOTS; flat = flat + 1) begin : g_flat
      assign rb_state[flat*RB_ST_W+:RB_ST_W] = state_q[flat];
      assign rb_addr[flat*LA_W+:LA_W] = addr_q[flat];
      assign rb_opcode[flat*REQ_OP_W+:REQ_OP_W] = opcode_q[flat];
      assign rb_txn[flat*TXN_W+:TXN_W] = txn_q[flat];
      assign rb_part[flat*PART_W+:PART_W] = part_q[flat];
      assign rb_older[flat*RB_SLOTS+:RB_SLOTS] = older_q[flat];
    end
  endgenerate

  assign rb_rd_data_t4   = payload_t4[LINE_W-1:0];
  assign rb_rd_mask_t4   = payload_t4[LINE_W+:LINE_W/8];
  assign rb_rd_poison_t4 = payload_t4[LINE_W+LINE_W/8+:LINE_WORDS];

endmodule
