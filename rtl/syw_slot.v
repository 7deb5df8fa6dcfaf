`include "syw_defs.vh"

module syw_slot #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // controls
    input wire                    cfg_master,
    input wire [`SYW_DTS_W-1:0]    cfg_dts,
    input wire                    cfg_dts_write,
    input wire [`SYW_CTS_W-1:0]    cfg_cts,
    input wire [`SYW_CTS_W-1:0]    cfg_k,
    input wire [`SYW_TOL_W-1:0]    cfg_tol,

    // time-codes from syw_tcode
    input wire tc_seq,
    input wire tc_jump,

    // shadow bank window
    input  wire                    sch_write,
    input  wire [`SYW_SLOT_W-1:0]   sch_row,
    input  wire [N_LINKS+3:0]      sch_wdata,
    output wire [N_LINKS+3:0]      sch_rdata,
    input  wire                    swap_req,
    output wire                    swap_pending,

    // published schedule
    output wire                  synced,
    output wire [`SYW_SLOT_W-1:0] slot_index,
    output wire [N_LINKS+3:0]    row_cur,
    output wire [N_LINKS+3:0]    row_next,
    output wire                  closing,
    output wire                  slot_start,
    output wire                  epoch_start,

    // status and events
    output wire [`SYW_DTS_W-1:0]    dts_current,
    output wire                    early_flag,
    output wire                    late_flag,
    output wire [`SYW_EV_SLOT_W-1:0] evt
);
endmodule
