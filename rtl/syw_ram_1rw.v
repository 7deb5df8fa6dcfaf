module syw_ram_1rw #(
    parameter WORDS = 256,
    parameter WIDTH = 32,
    parameter ADDR_W = 8
) (
    input wire clk,

    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [WIDTH-1:0]  wdata,
    output wire [WIDTH-1:0]  rdata
);
endmodule
