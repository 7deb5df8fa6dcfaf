`include "syw_defs.vh"

module syw_port_in #(
    parameter N_LINKS = 24,
    parameter PORT = 1,
    parameter HAS_FIFO = 1,
    parameter FIFO_DEPTH_LOG2 = 3
) (
    input wire clk,
    input wire rst_n,

    // characters from the codec, or the local node's offer on port N_LINKS+1
    input  wire                  s_valid,
    input  wire [`SYW_CHAR_W-1:0] s_data,
    output wire                  s_ready,
    input  wire                  link_running,
    input  wire                  link_error,

    // guard
    output wire                      lead_valid,
    input  wire [`SYW_VERDICT_W-1:0] lead_verdict,
    input  wire                      start_ok,
    input  wire                      cut,
    output wire                      pkt_grant,
    output wire                      pkt_char,
    output wire                      pkt_cut,
    output wire                      pkt_end,

    // route lookup
    output wire                        lookup_valid,
    output wire [`SYW_ADDR_W-1:0]      lookup_addr,
    input  wire                        lookup_ready,
    input  wire                        resp_valid,
    input  wire [N_LINKS+1:0]          resp_mask,
    input  wire                        resp_delete,
    input  wire                        resp_multi,
    input  wire [`SYW_LK_STATUS_W-1:0] resp_status,

    // crossbar request and characters
    output wire                  req_valid,
    output wire [N_LINKS+1:0]    req_mask,
    output wire                  req_multi,
    input  wire                  grant,
    output wire                  m_valid,
    output wire [`SYW_CHAR_W-1:0] m_data,
    input  wire                  m_ready,

    // controls and events
    input  wire [N_LINKS+1:0]     cfg_allowed,
    input  wire [`SYW_HOL_W-1:0]  cfg_hol_timeout,
    output wire [`SYW_EV_IN_W-1:0] evt
);
endmodule
