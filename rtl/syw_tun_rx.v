`include "syw_defs.vh"

module syw_tun_rx #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // frames from the MAC, tuser on the last beat marks a bad frame
    input  wire [`SYW_MAC_DATA_W-1:0] s_mac_tdata,
    input  wire [`SYW_MAC_KEEP_W-1:0] s_mac_tkeep,
    input  wire                      s_mac_tvalid,
    output wire                      s_mac_tready,
    input  wire                      s_mac_tlast,
    input  wire                      s_mac_tuser,

    // controls
    input wire                                 cfg_tunnel_en,
    input wire [`SYW_MAC_ADDR_W-1:0]            cfg_mac_local,
    input wire                                 cfg_vlan_en,
    input wire [`SYW_VID_W-1:0]                 cfg_vlan_vid,
    input wire [15:0]                          cfg_ethertype,
    input wire [`SYW_QLIMIT_W*(N_LINKS+2)-1:0]  cfg_queue_limit,
    input wire [`SYW_HOL_W-1:0]                 cfg_hol_timeout,

    // route lookup as source N_LINKS+2
    output wire                        lookup_valid,
    output wire [`SYW_ADDR_W-1:0]       lookup_addr,
    input  wire                        lookup_ready,
    input  wire                        resp_valid,
    input  wire [N_LINKS+1:0]          resp_mask,
    input  wire                        resp_delete,
    input  wire                        resp_multi,
    input  wire [`SYW_LK_STATUS_W-1:0]  resp_status,

    // direct lanes to outputs 1 to N_LINKS+1
    output wire [N_LINKS:0]                  dir_req_valid,
    input  wire [N_LINKS:0]                  dir_grant,
    output wire [N_LINKS:0]                  m_dir_valid,
    output wire [`SYW_CHAR_W*(N_LINKS+1)-1:0] m_dir_data,
    input  wire [N_LINKS:0]                  m_dir_ready,
    input  wire [N_LINKS:0]                  out_running,

    // regular input N_LINKS+2 of the crossbar
    output wire                  req_valid,
    output wire [N_LINKS+1:0]    req_mask,
    output wire                  req_multi,
    input  wire                  grant,
    output wire                  m_in_valid,
    output wire [`SYW_CHAR_W-1:0] m_in_data,
    input  wire                  m_in_ready,

    // received time-codes
    output wire                      tc_valid,
    output wire [`SYW_TC_VALUE_W-1:0] tc_value,
    output wire [`SYW_TC_FLAGS_W-1:0] tc_flags,

    // status and events
    output wire [`SYW_TUN_CELL_W:0] free_cells,
    output wire [15:0]             rx_sequence,
    output wire [`SYW_EV_RX_W-1:0]  evt
);
endmodule
