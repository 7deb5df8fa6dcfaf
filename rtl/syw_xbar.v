`include "syw_defs.vh"

module syw_xbar #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // regular inputs 1 to N_LINKS+2, input N_LINKS+2 is the tunnel's queue
    input  wire [N_LINKS+1:0]                 in_req_valid,
    input  wire [(N_LINKS+2)*(N_LINKS+2)-1:0] in_req_mask,
    input  wire [N_LINKS+1:0]                 in_req_multi,
    output wire [N_LINKS+1:0]                 in_grant,
    input  wire [N_LINKS+1:0]                 s_in_valid,
    input  wire [`SYW_CHAR_W*(N_LINKS+2)-1:0]  s_in_data,
    output wire [N_LINKS+1:0]                 s_in_ready,

    // tunnel direct lanes, one per output 1 to N_LINKS+1
    input  wire [N_LINKS:0]                  dir_req_valid,
    output wire [N_LINKS:0]                  dir_grant,
    input  wire [N_LINKS:0]                  s_dir_valid,
    input  wire [`SYW_CHAR_W*(N_LINKS+1)-1:0] s_dir_data,
    output wire [N_LINKS:0]                  s_dir_ready,

    // outputs 1 to N_LINKS+1
    output wire [N_LINKS:0]                  m_out_valid,
    output wire [`SYW_CHAR_W*(N_LINKS+1)-1:0] m_out_data,
    input  wire [N_LINKS:0]                  m_out_ready,
    input  wire [N_LINKS:0]                  out_running,

    // output N_LINKS+2: one lane per input 1 to N_LINKS+1 into the tunnel transmitter
    output wire [N_LINKS:0]                  m_lane_valid,
    output wire [`SYW_CHAR_W*(N_LINKS+1)-1:0] m_lane_data,
    input  wire [N_LINKS:0]                  m_lane_ready,
    input  wire                              tunnel_running,

    // events per output 1 to N_LINKS+2
    output wire [`SYW_EV_OUT_W*(N_LINKS+2)-1:0] evt
);
endmodule
