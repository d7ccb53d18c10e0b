// One-port RAM on ASAP7 macros

module lt_ram_1p_macro (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;
  parameter DEPTH = 8192;
  parameter WIDTH = 584;
  parameter WE_COPIES = 1;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than a common module uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Candidate macros: 0 fakeram7_256x256, 1 fakeram7_2048x39, 2 fakeram7_64x256
  localparam CANDIDATES = 3;

  // Return the depth of a candidate macro
  function automatic integer macro_depth;
    input integer select;
    begin
      case (select)
        0: macro_depth = 256;
        1: macro_depth = 2048;
        default: macro_depth = 64;
      endcase
    end
  endfunction

  // Return the width of a candidate macro
  function automatic integer macro_width;
    input integer select;
    begin
      case (select)
        0: macro_width = 256;
        1: macro_width = 39;
        default: macro_width = 256;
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
  input wire en;
  input wire [WE_COPIES-1:0] we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

  wire [MACRO_ADDR_W-1:0] macro_addr;
  wire [ROW_W-1:0] row;
  wire [PAD_W-1:0] wdata_pad;
  wire [ROWS*PAD_W-1:0] row_rdata;
  reg [ROW_W-1:0] row_q;

  // Split the address into row and macro address
  generate
    if (ROWS > 1) begin : g_rows
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row = addr[ADDR_W-1:MACRO_ADDR_W];
    end else if (ADDR_W >= MACRO_ADDR_W) begin : g_one_row
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row = 1'b0;
    end else begin : g_short
      assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
      assign row = 1'b0;
    end
  endgenerate

  // Pad the write data to whole macros
  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
    end else begin : g_no_pad
      assign wdata_pad = wdata;
    end
  endgenerate

  // Place the macros
  genvar row_index;
  genvar col_index;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
      wire row_ce = en && (row == row_index);
      for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_col
        localparam integer LSB = row_index * PAD_W + col_index * MACRO_WIDTH;
        localparam integer WE_COPY = col_index % WE_COPIES;
        if (SELECT == 0) begin : g_256x256
          fakeram7_256x256 u_ram (
              .clk(clk),
              .ce_in(row_ce),
              .we_in(we[WE_COPY]),
              .addr_in(macro_addr),
              .wd_in(wdata_pad[col_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[LSB+:MACRO_WIDTH])
          );
        end else if (SELECT == 1) begin : g_2048x39
          fakeram7_2048x39 u_ram (
              .clk(clk),
              .ce_in(row_ce),
              .we_in(we[WE_COPY]),
              .addr_in(macro_addr),
              .wd_in(wdata_pad[col_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[LSB+:MACRO_WIDTH])
          );
        end else begin : g_64x256
          fakeram7_64x256 u_ram (
              .clk(clk),
              .ce_in(row_ce),
              .we_in(we[WE_COPY]),
              .addr_in(macro_addr),
              .wd_in(wdata_pad[col_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[LSB+:MACRO_WIDTH])
          );
        end
      end
    end
  endgenerate

  // Remember which row was read last, on the last copy of the write enable
  always @(posedge clk) begin
    if (en && !we[WE_COPIES-1]) row_q <= row;
  end

  assign rdata = row_rdata[row_q*PAD_W+:WIDTH];

endmodule
