`include "syw_defs.vh"

// links 1 and 2 and the local node port in front of the routing table;
// the test drives sources 3, 4 and the tunnel directly, and table_error
// stands in for an uncorrectable entry in the lookups of a test slot.
// the local node slot has no guard: its start window bits all follow bit
// SYW_WIN_PORT of its slot, and its per-protocol inputs are tied off as in
// the top
module syw_port_route_tb #(
    parameter N_LINKS = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire [              2:0] s_valid,
    input  wire [3*`SYW_CHAR_W-1:0] s_data,
    output wire [              2:0] s_ready,
    input  wire [              2:0] link_running,
    input  wire [              2:0] link_error,

    output wire [                 1:0] lead_valid,
    input  wire [3*`SYW_VERDICT_W-1:0] lead_verdict,
    input  wire [  3*`SYW_WINDOWS-1:0] start_window,
    input  wire [                 2:0] cut,
    output wire [                 2:0] pkt_grant,
    output wire [                 2:0] pkt_char,
    output wire [                 2:0] pkt_cut,
    output wire [                 2:0] pkt_end,

    output wire [                 2:0] char_valid,
    output wire [   3*`SYW_CHAR_W-1:0] char_data,
    output wire [                 2:0] char_close,
    input  wire [                 2:0] lead_pp,
    input  wire [                 2:0] input_hold,
    input  wire [                 2:0] res_valid,
    input  wire [3*`SYW_VERDICT_W-1:0] res_verdict,
    input  wire [    3*`SYW_WIN_W-1:0] res_win,
    output wire [                 2:0] res_pop,
    output wire [    3*`SYW_WIN_W-1:0] pkt_win,

    output wire [              2:0] req_valid,
    output wire [3*(N_LINKS+2)-1:0] req_mask,
    output wire [              2:0] req_multi,
    input  wire [              2:0] grant,
    output wire [              2:0] m_valid,
    output wire [3*`SYW_CHAR_W-1:0] m_data,
    input  wire [              2:0] m_ready,

    input  wire [(N_LINKS+2)*(N_LINKS+2)-1:0] cfg_allowed,
    input  wire [                        2:0] table_error,
    input  wire [           3*`SYW_HOL_W-1:0] cfg_hol_timeout,
    output wire [         3*`SYW_EV_IN_W-1:0] evt,

    input  wire [                             2:0] ext_lookup_valid,
    input  wire [               3*`SYW_ADDR_W-1:0] ext_lookup_addr,
    output wire [                     N_LINKS+1:0] lookup_valid,
    output wire [                     N_LINKS+1:0] lookup_ready,
    output wire [                     N_LINKS+1:0] resp_valid,
    output wire [     (N_LINKS+2)*(N_LINKS+2)-1:0] resp_mask,
    output wire [                     N_LINKS+1:0] resp_delete,
    output wire [                     N_LINKS+1:0] resp_multi,
    output wire [`SYW_LK_STATUS_W*(N_LINKS+2)-1:0] resp_status,
    input  wire [                     N_LINKS+1:0] port_running,

    input  wire                   tbl_req,
    input  wire                   tbl_write,
    input  wire [`SYW_ADDR_W-1:0] tbl_addr,
    input  wire [    N_LINKS+4:0] tbl_wdata,
    output wire [    N_LINKS+4:0] tbl_rdata,
    output wire                   tbl_ack,
    output wire                   tbl_err,
    output wire                   tbl_ready,

    input  wire                          scrub_step,
    output wire                          scrub_busy,
    output wire                          scrub_wrap,
    input  wire                          inj_arm,
    input  wire                          inj_double,
    input  wire [                   1:0] inj_copy,
    input  wire [    `SYW_ECC_BIT_W-1:0] inj_bit_a,
    input  wire [    `SYW_ECC_BIT_W-1:0] inj_bit_b,
    output wire                          inj_taken,
    output wire [                   3:0] ecc_corrected,
    output wire [                   3:0] ecc_uncorrectable,
    output wire [     4*`SYW_ADDR_W-1:0] ecc_index,
    output wire [4*`SYW_ECC_FOUND_W-1:0] ecc_found
);

  localparam N_PORTS = N_LINKS + 2;
  localparam CW = `SYW_CHAR_W;
  localparam AW = `SYW_ADDR_W;
  localparam SW = `SYW_LK_STATUS_W;
  localparam VW = `SYW_VERDICT_W;
  localparam EW = `SYW_EV_IN_W;
  localparam HW = `SYW_HOL_W;
  localparam WN = `SYW_WINDOWS;
  localparam WW = `SYW_WIN_W;

  wire [N_PORTS*AW-1:0] lookup_addr;

  // test slot i serves route source SOURCE
  genvar i;
  generate
    for (i = 0; i < 3; i = i + 1) begin : g_port
      localparam SOURCE = (i < 2) ? i : N_LINKS;
      localparam HAS_FIFO = (i < 2) ? 1 : 0;

      syw_port_in #(
          .N_LINKS(N_LINKS),
          .PORT(SOURCE + 1),
          .HAS_FIFO(HAS_FIFO)
      ) u_port_in (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(s_valid[i]),
          .s_data(s_data[CW*i+:CW]),
          .s_ready(s_ready[i]),
          .link_running((i < 2) ? link_running[i] : 1'b1),
          .link_error((i < 2) ? link_error[i] : 1'b0),
          .lead_valid(),
          .lead_verdict((i < 2) ? lead_verdict[VW*i+:VW] : `SYW_VERDICT_PASS),
          .start_window((i < 2) ? start_window[WN*i+:WN] : {WN{start_window[WN*i+`SYW_WIN_PORT]}}),
          .cut((i < 2) ? cut[i] : 1'b0),
          .pkt_grant(pkt_grant[i]),
          .pkt_char(pkt_char[i]),
          .pkt_cut(pkt_cut[i]),
          .pkt_end(pkt_end[i]),
          .char_valid(char_valid[i]),
          .char_data(char_data[CW*i+:CW]),
          .char_close(char_close[i]),
          .lead_pp((i < 2) ? lead_pp[i] : 1'b0),
          .input_hold((i < 2) ? input_hold[i] : 1'b0),
          .res_valid((i < 2) ? res_valid[i] : 1'b0),
          .res_verdict((i < 2) ? res_verdict[VW*i+:VW] : `SYW_VERDICT_PASS),
          .res_win((i < 2) ? res_win[WW*i+:WW] : `SYW_WIN_PORT),
          .res_pop(res_pop[i]),
          .pkt_win(pkt_win[WW*i+:WW]),
          .lookup_valid(lookup_valid[SOURCE]),
          .lookup_addr(lookup_addr[AW*SOURCE+:AW]),
          .lookup_ready(lookup_ready[SOURCE]),
          .resp_valid(resp_valid[SOURCE]),
          .resp_mask(resp_mask[N_PORTS*SOURCE+:N_PORTS]),
          .resp_delete(resp_delete[SOURCE]),
          .resp_multi(resp_multi[SOURCE]),
          .resp_status(table_error[i] ? `SYW_LK_TABLE : resp_status[SW*SOURCE+:SW]),
          .req_valid(req_valid[i]),
          .req_mask(req_mask[N_PORTS*i+:N_PORTS]),
          .req_multi(req_multi[i]),
          .grant(grant[i]),
          .m_valid(m_valid[i]),
          .m_data(m_data[CW*i+:CW]),
          .m_ready(m_ready[i]),
          .cfg_allowed(cfg_allowed[N_PORTS*SOURCE+:N_PORTS]),
          .cfg_hol_timeout(cfg_hol_timeout[HW*i+:HW]),
          .evt(evt[EW*i+:EW])
      );
    end
  endgenerate

  assign lead_valid = {g_port[1].u_port_in.lead_valid, g_port[0].u_port_in.lead_valid};

  // sources 3, 4 and the tunnel
  assign lookup_valid[2] = ext_lookup_valid[0];
  assign lookup_valid[3] = ext_lookup_valid[1];
  assign lookup_valid[N_PORTS-1] = ext_lookup_valid[2];
  assign lookup_addr[AW*2+:AW] = ext_lookup_addr[0+:AW];
  assign lookup_addr[AW*3+:AW] = ext_lookup_addr[AW+:AW];
  assign lookup_addr[AW*(N_PORTS-1)+:AW] = ext_lookup_addr[2*AW+:AW];

  syw_route #(
      .N_LINKS(N_LINKS)
  ) u_route (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_valid(lookup_valid),
      .lookup_addr(lookup_addr),
      .lookup_ready(lookup_ready),
      .resp_valid(resp_valid),
      .resp_mask(resp_mask),
      .resp_delete(resp_delete),
      .resp_multi(resp_multi),
      .resp_status(resp_status),
      .cfg_allowed(cfg_allowed),
      .port_running(port_running),
      .tbl_req(tbl_req),
      .tbl_write(tbl_write),
      .tbl_addr(tbl_addr),
      .tbl_wdata(tbl_wdata),
      .tbl_rdata(tbl_rdata),
      .tbl_ack(tbl_ack),
      .tbl_err(tbl_err),
      .tbl_ready(tbl_ready),
      .scrub_step(scrub_step),
      .scrub_busy(scrub_busy),
      .scrub_wrap(scrub_wrap),
      .inj_arm(inj_arm),
      .inj_double(inj_double),
      .inj_copy(inj_copy),
      .inj_bit_a(inj_bit_a),
      .inj_bit_b(inj_bit_b),
      .inj_taken(inj_taken),
      .ecc_corrected(ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .ecc_index(ecc_index),
      .ecc_found(ecc_found)
  );

endmodule
