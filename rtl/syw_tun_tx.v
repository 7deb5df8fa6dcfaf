`include "syw_defs.vh"

module syw_tun_tx #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // lanes from inputs 1 to N_LINKS+1
    input  wire [N_LINKS:0]                  s_lane_valid,
    input  wire [`SYW_CHAR_W*(N_LINKS+1)-1:0] s_lane_data,
    output wire [N_LINKS:0]                  s_lane_ready,

    // time-code to send
    input wire                      tc_valid,
    input wire [`SYW_TC_VALUE_W-1:0] tc_value,
    input wire [`SYW_TC_FLAGS_W-1:0] tc_flags,

    // frames to the MAC
    output wire [`SYW_MAC_DATA_W-1:0] m_mac_tdata,
    output wire [`SYW_MAC_KEEP_W-1:0] m_mac_tkeep,
    output wire                      m_mac_tvalid,
    input  wire                      m_mac_tready,
    output wire                      m_mac_tlast,
    output wire                      m_mac_tuser,

    // controls
    input wire                       cfg_tunnel_en,
    input wire [`SYW_MAC_ADDR_W-1:0]  cfg_mac_local,
    input wire [`SYW_MAC_ADDR_W-1:0]  cfg_mac_remote,
    input wire                       cfg_vlan_en,
    input wire [15:0]                cfg_vlan_tci,
    input wire [15:0]                cfg_ethertype,
    input wire [`SYW_FRAME_LEN_W-1:0] cfg_max_frame,
    input wire [`SYW_FLUSH_W-1:0]     cfg_flush_timeout,

    // status and events
    output wire                     tunnel_running,
    output wire [15:0]              tx_sequence,
    output wire [`SYW_EV_TX_W-1:0]   evt
);
endmodule
