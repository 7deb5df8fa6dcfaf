module syw_ram_1rw #(
    parameter WORDS  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input wire clk,

    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam FLOP_LIMIT = 4096;

`ifdef SYW_ASAP7
  localparam USE_MACRO = WORDS * WIDTH > FLOP_LIMIT;
`else
  localparam USE_MACRO = 0;
`endif

  // platform one-port macros: words, width and placed area in um2 with the
  // 2 um halo, used to pick the cheapest tiling
  localparam MACRO_COUNT = 9;

  function integer macro_words;
    input integer index;
    begin
      case (index)
        0, 1, 2, 3: macro_words = 64;
        4: macro_words = 128;
        5, 6, 7: macro_words = 256;
        default: macro_words = 2048;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 21;
        1: macro_width = 25;
        2: macro_width = 28;
        3: macro_width = 256;
        4: macro_width = 64;
        5: macro_width = 32;
        6: macro_width = 34;
        7: macro_width = 256;
        default: macro_width = 39;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer index;
    begin
      case (index)
        0: macro_area = 145;
        1: macro_area = 171;
        2: macro_area = 186;
        3: macro_area = 1892;
        4: macro_area = 530;
        5: macro_area = 569;
        6: macro_area = 595;
        7: macro_area = 3278;
        default: macro_area = 4151;
      endcase
    end
  endfunction

  `include "syw_ram_tiling.vh"

  generate
    if (!USE_MACRO) begin : g_model
      reg [WIDTH-1:0] storage_reg[0:WORDS-1];
      reg [WIDTH-1:0] rdata_reg;

      assign rdata = rdata_reg;

      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            storage_reg[addr] <= wdata;
          end else begin
            rdata_reg <= storage_reg[addr];
          end
        end
      end
    end else begin : g_macro
      localparam MACRO = best_macro(0);
      localparam M_WORDS = macro_words(MACRO);
      localparam M_WIDTH = macro_width(MACRO);
      localparam M_ADDR_W = (M_WORDS == 64) ? 6 : (M_WORDS == 128) ? 7 : (M_WORDS == 256) ? 8 : 11;
      localparam ROWS = ceil_div(WORDS, M_WORDS);
      localparam COLS = ceil_div(WIDTH, M_WIDTH);
      localparam WIDE_ADDR_W = ADDR_W > M_ADDR_W ? ADDR_W : M_ADDR_W;

      wire [ WIDE_ADDR_W-1:0] wide_addr = addr;
      wire [    M_ADDR_W-1:0] macro_addr = wide_addr[M_ADDR_W-1:0];
      wire [ WIDE_ADDR_W-1:0] row = {1'b0, wide_addr} >> M_ADDR_W;
      wire [COLS*M_WIDTH-1:0] wide_wdata = wdata;
      wire [COLS*M_WIDTH-1:0] row_rdata                            [0:ROWS-1];
      reg  [ WIDE_ADDR_W-1:0] read_row_reg;

      assign rdata = row_rdata[read_row_reg][WIDTH-1:0];

      always @(posedge clk) begin
        if (ce && !we) begin
          read_row_reg <= row;
        end
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_ce = ce && row == r;

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire [M_WIDTH-1:0] tile_wdata = wide_wdata[M_WIDTH*c+:M_WIDTH];
          wire [M_WIDTH-1:0] tile_rdata;

          assign row_rdata[r][M_WIDTH*c+:M_WIDTH] = tile_rdata;

          if (MACRO == 0) begin : g_64x21
            fakeram7_64x21 u_ram (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end else if (MACRO == 1) begin : g_64x25
            fakeram7_64x25 u_ram (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end else if (MACRO == 2) begin : g_64x28
            fakeram7_64x28 u_ram (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end else if (MACRO == 3) begin : g_64x256
            fakeram7_64x256 u_ram (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end else if (MACRO == 4) begin : g_128x64
            fakeram7_128x64 u_ram (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end else if (MACRO == 5) begin : g_256x32
            fakeram7_256x32 u_ram (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end else if (MACRO == 6) begin : g_256x34
            fakeram7_256x34 u_ram (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end else if (MACRO == 7) begin : g_256x256
            fakeram7_256x256 u_ram (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_ram (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
        end
      end
    end
  endgenerate

endmodule
