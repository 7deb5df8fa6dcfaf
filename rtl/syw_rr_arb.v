module syw_rr_arb #(
    parameter N = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant
);
endmodule
