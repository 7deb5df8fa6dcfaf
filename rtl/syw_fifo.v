module syw_fifo #(
    parameter WIDTH = 9,
    parameter DEPTH_LOG2 = 3
) (
    input wire clk,
    input wire rst_n,

    input  wire             s_valid,
    input  wire [WIDTH-1:0] s_data,
    output wire             s_ready,

    output wire             m_valid,
    output wire [WIDTH-1:0] m_data,
    input  wire             m_ready,

    output wire [DEPTH_LOG2:0] count
);
endmodule
