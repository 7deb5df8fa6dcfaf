module syw_ram_1r1w #(
    parameter WORDS = 64,
    parameter WIDTH = 64,
    parameter ADDR_W = 6
) (
    input wire clk,

    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output wire [WIDTH-1:0]  rdata,

    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [WIDTH-1:0]  wdata,
    input  wire [WIDTH-1:0]  wmask
);
endmodule
