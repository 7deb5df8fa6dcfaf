`include "syw_defs.vh"

module syw_csr #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // APB
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [15:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [3:0]  s_apb_pstrb,
    input  wire [2:0]  s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq,

    // global modes and slot parameters
    output wire                       cfg_sched_en,
    output wire                       cfg_master,
    output wire                       cfg_share_prio,
    output wire                       cfg_tunnel_en,
    output wire [`SYW_TC_FLAGS_W-1:0]  cfg_tc_flags,
    output wire [`SYW_DTS_W-1:0]       cfg_dts,
    output wire                       cfg_dts_write,
    output wire [`SYW_CTS_W-1:0]       cfg_cts,
    output wire [`SYW_CTS_W-1:0]       cfg_k,
    output wire [`SYW_TOL_W-1:0]       cfg_tol,
    output wire [2*`SYW_LN_STREAMS-1:0] cfg_ln_prio,

    // per-port controls, port p in slice p-1
    output wire [(N_LINKS+2)*(N_LINKS+2)-1:0]      cfg_allowed,
    output wire [`SYW_HOL_W*(N_LINKS+2)-1:0]        cfg_hol_timeout,
    output wire [N_LINKS-1:0]                      cfg_guard_en,
    output wire [N_LINKS-1:0]                      cfg_fail_open,
    output wire [`SYW_BUCKET_DEPTH_W*N_LINKS-1:0]   cfg_bucket_depth,
    output wire [`SYW_BUCKET_INTERVAL_W*N_LINKS-1:0] cfg_bucket_interval,
    output wire [`SYW_MAX_LEN_W*N_LINKS-1:0]        cfg_max_len,
    output wire [`SYW_OVERRUN_W*N_LINKS-1:0]        cfg_overrun,
    output wire [N_LINKS+1:0]                      cfg_tc_rx_en,
    output wire [N_LINKS+1:0]                      cfg_tc_tx_en,

    // tunnel
    output wire [`SYW_MAC_ADDR_W-1:0]              cfg_mac_local,
    output wire [`SYW_MAC_ADDR_W-1:0]              cfg_mac_remote,
    output wire                                   cfg_vlan_en,
    output wire [15:0]                            cfg_vlan_tci,
    output wire [15:0]                            cfg_ethertype,
    output wire [`SYW_FRAME_LEN_W-1:0]             cfg_max_frame,
    output wire [`SYW_FLUSH_W-1:0]                 cfg_flush_timeout,
    output wire [`SYW_QLIMIT_W*(N_LINKS+2)-1:0]     cfg_queue_limit,

    // routing table window
    output wire                  rt_req,
    output wire                  rt_write,
    output wire [`SYW_ADDR_W-1:0] rt_addr,
    output wire [N_LINKS+4:0]    rt_wdata,
    input  wire [N_LINKS+4:0]    rt_rdata,
    input  wire                  rt_ack,

    // schedule shadow bank window
    output wire                  sch_write,
    output wire [`SYW_SLOT_W-1:0] sch_row,
    output wire [N_LINKS+3:0]    sch_wdata,
    input  wire [N_LINKS+3:0]    sch_rdata,
    output wire                  swap_req,
    input  wire                  swap_pending,

    // protocol map window
    output wire                  pid_write,
    output wire [`SYW_ADDR_W-1:0] pid_addr,
    output wire [`SYW_PID_W-1:0]  pid_wdata,
    input  wire [`SYW_PID_W-1:0]  pid_rdata,

    // status
    input wire [N_LINKS-1:0]          link_running,
    input wire                        synced,
    input wire [`SYW_SLOT_W-1:0]       slot_index,
    input wire [`SYW_DTS_W-1:0]        dts_current,
    input wire                        early_flag,
    input wire                        late_flag,
    input wire                        epoch_start,
    input wire [`SYW_TC_VALUE_W-1:0]   time_value,
    input wire [`SYW_TC_FLAGS_W-1:0]   time_flags,
    input wire                        tunnel_running,
    input wire [`SYW_TUN_CELL_W:0]     tun_free_cells,
    input wire [15:0]                 tun_tx_sequence,
    input wire [15:0]                 tun_rx_sequence,

    // events
    input wire [`SYW_EV_IN_W*(N_LINKS+1)-1:0]  evt_in,
    input wire [`SYW_EV_GUARD_W*N_LINKS-1:0]   evt_guard,
    input wire [`SYW_EV_OUT_W*(N_LINKS+2)-1:0] evt_out,
    input wire [`SYW_EV_TC_W-1:0]             evt_tc,
    input wire [`SYW_EV_SLOT_W-1:0]           evt_slot,
    input wire [`SYW_EV_LN_W-1:0]             evt_ln,
    input wire [`SYW_EV_TX_W-1:0]             evt_tx,
    input wire [`SYW_EV_RX_W-1:0]             evt_rx
);
endmodule
