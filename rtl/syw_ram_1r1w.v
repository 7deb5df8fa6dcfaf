module syw_ram_1r1w #(
    parameter WORDS  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = 6,

    // up to this many bits the RAM is built from flops
    parameter FLOP_LIMIT = 4096
) (
    input wire clk,

    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata,

    input wire              wen,
    input wire [ADDR_W-1:0] waddr,
    input wire [ WIDTH-1:0] wdata,
    input wire [ WIDTH-1:0] wmask
);

`ifdef SYW_ASAP7
  localparam USE_MACRO = WORDS * WIDTH > FLOP_LIMIT;
`else
  localparam USE_MACRO = 0;
`endif

  // platform register files with a bit write mask: words, width and placed
  // area in um2 with the 2 um halo, used to pick the cheapest tiling
  localparam MACRO_COUNT = 3;

  function integer macro_words;
    input integer index;
    begin
      case (index)
        0: macro_words = 32;
        1: macro_words = 64;
        default: macro_words = 128;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 46;
        default: macro_width = 64;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer index;
    begin
      case (index)
        0: macro_area = 210;
        1: macro_area = 396;
        default: macro_area = 465;
      endcase
    end
  endfunction

  `include "syw_ram_tiling.vh"

  generate
    if (!USE_MACRO) begin : g_model
      reg [WIDTH-1:0] storage_reg[0:WORDS-1];
      reg [WIDTH-1:0] rdata_reg;

      assign rdata = rdata_reg;

      // a read of the word written in the same cycle returns the old word
      always @(posedge clk) begin
        if (ren) begin
          rdata_reg <= storage_reg[raddr];
        end
        if (wen) begin
          storage_reg[waddr] <= (storage_reg[waddr] & ~wmask) | (wdata & wmask);
        end
      end
    end else begin : g_macro
      localparam MACRO = best_macro(0);
      localparam M_WORDS = macro_words(MACRO);
      localparam M_WIDTH = macro_width(MACRO);
      localparam M_ADDR_W = (M_WORDS == 32) ? 5 : (M_WORDS == 64) ? 6 : 7;
      localparam ROWS = ceil_div(WORDS, M_WORDS);
      localparam COLS = ceil_div(WIDTH, M_WIDTH);
      localparam WIDE_ADDR_W = ADDR_W > M_ADDR_W ? ADDR_W : M_ADDR_W;

      wire [ WIDE_ADDR_W-1:0] wide_raddr = raddr;
      wire [ WIDE_ADDR_W-1:0] wide_waddr = waddr;
      wire [    M_ADDR_W-1:0] macro_raddr = wide_raddr[M_ADDR_W-1:0];
      wire [    M_ADDR_W-1:0] macro_waddr = wide_waddr[M_ADDR_W-1:0];
      wire [ WIDE_ADDR_W-1:0] read_row = {1'b0, wide_raddr} >> M_ADDR_W;
      wire [ WIDE_ADDR_W-1:0] write_row = {1'b0, wide_waddr} >> M_ADDR_W;
      wire [COLS*M_WIDTH-1:0] wide_wdata = wdata;
      wire [COLS*M_WIDTH-1:0] wide_wmask = wmask;
      wire [COLS*M_WIDTH-1:0] row_rdata                                  [0:ROWS-1];
      reg  [ WIDE_ADDR_W-1:0] read_row_reg;

      assign rdata = row_rdata[read_row_reg][WIDTH-1:0];

      always @(posedge clk) begin
        if (ren) begin
          read_row_reg <= read_row;
        end
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_ren = ren && read_row == r;
        wire row_wen = wen && write_row == r;

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire [M_WIDTH-1:0] tile_wdata = wide_wdata[M_WIDTH*c+:M_WIDTH];
          wire [M_WIDTH-1:0] tile_wmask = wide_wmask[M_WIDTH*c+:M_WIDTH];
          wire [M_WIDTH-1:0] tile_rdata;

          assign row_rdata[r][M_WIDTH*c+:M_WIDTH] = tile_rdata;

          if (MACRO == 0) begin : g_32x46
            fakeregfile_32x46 u_ram (
                .rclk(clk),
                .ren_in(row_ren),
                .raddr_in(macro_raddr),
                .rdata_out(tile_rdata),
                .wclk(clk),
                .wen_in(row_wen),
                .waddr_in(macro_waddr),
                .wdata_in(tile_wdata),
                .wmask_in(tile_wmask)
            );
          end else if (MACRO == 1) begin : g_64x64
            fakeregfile_64x64 u_ram (
                .rclk(clk),
                .ren_in(row_ren),
                .raddr_in(macro_raddr),
                .rdata_out(tile_rdata),
                .wclk(clk),
                .wen_in(row_wen),
                .waddr_in(macro_waddr),
                .wdata_in(tile_wdata),
                .wmask_in(tile_wmask)
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_ram (
                .rclk(clk),
                .ren_in(row_ren),
                .raddr_in(macro_raddr),
                .rdata_out(tile_rdata),
                .wclk(clk),
                .wen_in(row_wen),
                .waddr_in(macro_waddr),
                .wdata_in(tile_wdata),
                .wmask_in(tile_wmask)
            );
          end
        end
      end
    end
  endgenerate

endmodule
