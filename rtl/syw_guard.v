`include "syw_defs.vh"

module syw_guard #(
    parameter N_LINKS = 24,
    parameter PORT = 1
) (
    input wire clk,
    input wire rst_n,

    // controls
    input wire                              cfg_sched_en,
    input wire                              cfg_guard_en,
    input wire                              cfg_fail_open,
    input wire [`SYW_BUCKET_DEPTH_W-1:0]    cfg_bucket_depth,
    input wire [`SYW_BUCKET_INTERVAL_W-1:0] cfg_bucket_interval,
    input wire [`SYW_MAX_LEN_W-1:0]         cfg_max_len,
    input wire [`SYW_OVERRUN_W-1:0]         cfg_overrun,

    // published schedule, this port's bits
    input wire synced,
    input wire row_allow,
    input wire next_allow,
    input wire closing,

    // port_in hooks
    input  wire                      lead_valid,
    output wire [`SYW_VERDICT_W-1:0] lead_verdict,
    output wire                      start_ok,
    output wire                      cut,
    input  wire                      pkt_grant,
    input  wire                      pkt_char,
    input  wire                      pkt_cut,
    input  wire                      pkt_end,

    output wire [`SYW_EV_GUARD_W-1:0] evt
);
endmodule
