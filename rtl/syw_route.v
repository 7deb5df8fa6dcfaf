`include "syw_defs.vh"

module syw_route #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // lookups, source p at bit p-1, the tunnel receiver is source N_LINKS+2
    input  wire [N_LINKS+1:0]                    lookup_valid,
    input  wire [`SYW_ADDR_W*(N_LINKS+2)-1:0]     lookup_addr,
    output wire [N_LINKS+1:0]                    lookup_ready,
    output wire [N_LINKS+1:0]                    resp_valid,
    output wire [(N_LINKS+2)*(N_LINKS+2)-1:0]    resp_mask,
    output wire [N_LINKS+1:0]                    resp_delete,
    output wire [N_LINKS+1:0]                    resp_multi,
    output wire [`SYW_LK_STATUS_W*(N_LINKS+2)-1:0] resp_status,

    // per-source allowed destinations and output running status
    input wire [(N_LINKS+2)*(N_LINKS+2)-1:0] cfg_allowed,
    input wire [N_LINKS+1:0]                 port_running,

    // table window: mask, delete, multi, valid from bit 0 up
    input  wire                 tbl_req,
    input  wire                 tbl_write,
    input  wire [`SYW_ADDR_W-1:0] tbl_addr,
    input  wire [N_LINKS+4:0]   tbl_wdata,
    output wire [N_LINKS+4:0]   tbl_rdata,
    output wire                 tbl_ack
);
endmodule
