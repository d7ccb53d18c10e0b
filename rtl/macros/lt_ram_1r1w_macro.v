// One-read one-write RAM on ASAP7 macros

module lt_ram_1r1w_macro (
    clk,
    rd_en,
    rd_addr,
    rd_data,
    wr_en,
    wr_addr,
    wr_data
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;
  parameter DEPTH = 512;
  parameter WIDTH = 20;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than a common module uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Candidate macros: 0 fakeregfile_128x64, 1 fakeregfile_64x64, 2 fakeregfile_32x46
  localparam CANDIDATES = 3;

  // Return the depth of a candidate macro
  function automatic integer macro_depth;
    input integer select;
    begin
      case (select)
        0: macro_depth = 128;
        1: macro_depth = 64;
        default: macro_depth = 32;
      endcase
    end
  endfunction

  // Return the width of a candidate macro
  function automatic integer macro_width;
    input integer select;
    begin
      case (select)
        0: macro_width = 64;
        1: macro_width = 64;
        default: macro_width = 46;
      endcase
    end
  endfunction

  // Pick the candidate with the fewest bits, counting 2,048 bits of overhead per macro
  function automatic integer macro_select;
    input integer depth;
    input integer width;
    integer select;
    integer tiles;
    integer cost;
    integer best_cost;
    begin
      macro_select = 0;
      best_cost = -1;
      for (select = 0; select < CANDIDATES; select = select + 1) begin
        tiles = ((depth + macro_depth(select) - 1) / macro_depth(select)) *
            ((width + macro_width(select) - 1) / macro_width(select));
        cost = tiles * (macro_depth(select) * macro_width(select) + 2048);
        if (best_cost < 0 || cost < best_cost) begin
          best_cost = cost;
          macro_select = select;
        end
      end
    end
  endfunction

  localparam ADDR_W = lt_index_bits(DEPTH);
  localparam SELECT = macro_select(DEPTH, WIDTH);
  localparam MACRO_DEPTH = macro_depth(SELECT);
  localparam MACRO_WIDTH = macro_width(SELECT);
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = lt_index_bits(ROWS);
  localparam PAD_W = COLS * MACRO_WIDTH;

  input wire clk;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;

  wire [MACRO_ADDR_W-1:0] rd_macro_addr;
  wire [MACRO_ADDR_W-1:0] wr_macro_addr;
  wire [ROW_W-1:0] rd_row;
  wire [ROW_W-1:0] wr_row;
  wire [PAD_W-1:0] wr_data_pad;
  wire [PAD_W-1:0] wr_mask_pad;
  wire [ROWS*PAD_W-1:0] row_rdata;
  reg [ROW_W-1:0] rd_row_q;

  // Split the addresses into row and macro address
  generate
    if (ROWS > 1) begin : g_rows
      assign rd_macro_addr = rd_addr[MACRO_ADDR_W-1:0];
      assign wr_macro_addr = wr_addr[MACRO_ADDR_W-1:0];
      assign rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      assign wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
    end else if (ADDR_W >= MACRO_ADDR_W) begin : g_one_row
      assign rd_macro_addr = rd_addr[MACRO_ADDR_W-1:0];
      assign wr_macro_addr = wr_addr[MACRO_ADDR_W-1:0];
      assign rd_row = 1'b0;
      assign wr_row = 1'b0;
    end else begin : g_short
      assign rd_macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      assign wr_macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      assign rd_row = 1'b0;
      assign wr_row = 1'b0;
    end
  endgenerate

  // Pad the write data to whole macros and write only the used bits
  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
      assign wr_mask_pad = {{(PAD_W - WIDTH) {1'b0}}, {WIDTH{1'b1}}};
    end else begin : g_no_pad
      assign wr_data_pad = wr_data;
      assign wr_mask_pad = {PAD_W{1'b1}};
    end
  endgenerate

  // Place the macros
  genvar row_index;
  genvar col_index;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
      wire row_ren = rd_en && (rd_row == row_index);
      wire row_wen = wr_en && (wr_row == row_index);
      for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_col
        localparam integer LSB = row_index * PAD_W + col_index * MACRO_WIDTH;
        localparam integer COL_LSB = col_index * MACRO_WIDTH;
        if (SELECT == 0) begin : g_128x64
          fakeregfile_128x64 u_ram (
              .rclk(clk),
              .ren_in(row_ren),
              .raddr_in(rd_macro_addr),
              .rdata_out(row_rdata[LSB+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(row_wen),
              .waddr_in(wr_macro_addr),
              .wdata_in(wr_data_pad[COL_LSB+:MACRO_WIDTH]),
              .wmask_in(wr_mask_pad[COL_LSB+:MACRO_WIDTH])
          );
        end else if (SELECT == 1) begin : g_64x64
          fakeregfile_64x64 u_ram (
              .rclk(clk),
              .ren_in(row_ren),
              .raddr_in(rd_macro_addr),
              .rdata_out(row_rdata[LSB+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(row_wen),
              .waddr_in(wr_macro_addr),
              .wdata_in(wr_data_pad[COL_LSB+:MACRO_WIDTH]),
              .wmask_in(wr_mask_pad[COL_LSB+:MACRO_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_ram (
              .rclk(clk),
              .ren_in(row_ren),
              .raddr_in(rd_macro_addr),
              .rdata_out(row_rdata[LSB+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(row_wen),
              .waddr_in(wr_macro_addr),
              .wdata_in(wr_data_pad[COL_LSB+:MACRO_WIDTH]),
              .wmask_in(wr_mask_pad[COL_LSB+:MACRO_WIDTH])
          );
        end
      end
    end
  endgenerate

  // Remember which row was read last
  always @(posedge clk) begin
    if (rd_en) rd_row_q <= rd_row;
  end

  assign rd_data = row_rdata[rd_row_q*PAD_W+:WIDTH];

endmodule
