`include "syw_defs.vh"

module syw_tcode #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // controls, bit p-1 for port p, the local node's bit is ignored
    input wire                          cfg_master,
    input wire [`SYW_TC_FLAGS_W-1:0]     cfg_flags,
    input wire [N_LINKS+1:0]            cfg_rx_en,
    input wire [N_LINKS+1:0]            cfg_tx_en,

    // link codecs
    input  wire [N_LINKS-1:0]                  tc_rx_tick,
    input  wire [`SYW_TC_VALUE_W*N_LINKS-1:0]   tc_rx_value,
    input  wire [`SYW_TC_FLAGS_W*N_LINKS-1:0]   tc_rx_flags,
    output wire [N_LINKS-1:0]                  tc_tx_tick,
    output wire [`SYW_TC_VALUE_W*N_LINKS-1:0]   tc_tx_value,
    output wire [`SYW_TC_FLAGS_W*N_LINKS-1:0]   tc_tx_flags,

    // tunnel, port N_LINKS+2
    input  wire                        tun_rx_valid,
    input  wire [`SYW_TC_VALUE_W-1:0]   tun_rx_value,
    input  wire [`SYW_TC_FLAGS_W-1:0]   tun_rx_flags,
    output wire                        tun_tx_valid,
    output wire [`SYW_TC_VALUE_W-1:0]   tun_tx_value,
    output wire [`SYW_TC_FLAGS_W-1:0]   tun_tx_flags,

    // slot engine
    output wire slot_tc_seq,
    output wire slot_tc_jump,
    input  wire epoch_start,

    // status and events
    output wire [`SYW_TC_VALUE_W-1:0] time_value,
    output wire [`SYW_TC_FLAGS_W-1:0] time_flags,
    output wire [`SYW_EV_TC_W-1:0]    evt
);
endmodule
