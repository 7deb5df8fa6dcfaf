`include "syw_defs.vh"

module syw_lnode #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // transmit streams from the node, stream s in slice s
    input  wire [`SYW_LN_DATA_W*`SYW_LN_STREAMS-1:0] s_tx_tdata,
    input  wire [`SYW_LN_KEEP_W*`SYW_LN_STREAMS-1:0] s_tx_tkeep,
    input  wire [               `SYW_LN_STREAMS-1:0] s_tx_tvalid,
    output wire [               `SYW_LN_STREAMS-1:0] s_tx_tready,
    input  wire [               `SYW_LN_STREAMS-1:0] s_tx_tlast,
    input  wire [               `SYW_LN_STREAMS-1:0] s_tx_tuser,

    // offer to port N_LINKS+1
    output wire                   m_offer_valid,
    output wire [`SYW_CHAR_W-1:0] m_offer_data,
    input  wire                   m_offer_ready,
    output wire                   start_ok,
    input  wire                   offer_grant,

    // crossbar output N_LINKS+1
    input  wire                   s_out_valid,
    input  wire [`SYW_CHAR_W-1:0] s_out_data,
    output wire                   s_out_ready,

    // receive streams to the node
    output wire [`SYW_LN_DATA_W*`SYW_LN_STREAMS-1:0] m_rx_tdata,
    output wire [`SYW_LN_KEEP_W*`SYW_LN_STREAMS-1:0] m_rx_tkeep,
    output wire [               `SYW_LN_STREAMS-1:0] m_rx_tvalid,
    input  wire [               `SYW_LN_STREAMS-1:0] m_rx_tready,
    output wire [               `SYW_LN_STREAMS-1:0] m_rx_tlast,
    output wire [               `SYW_LN_STREAMS-1:0] m_rx_tuser,

    // controls and published schedule
    input wire                         cfg_sched_en,
    input wire                         cfg_share_prio,
    input wire [2*`SYW_LN_STREAMS-1:0] cfg_prio,
    input wire                         synced_ahead,
    input wire                         row_allow,
    input wire                         next_allow,
    input wire                         closing,
    input wire [       `SYW_PID_W-1:0] proto_cur,
    input wire [       `SYW_PID_W-1:0] proto_next,

    // protocol-identifier map window
    input  wire                   pid_write,
    input  wire [`SYW_ADDR_W-1:0] pid_addr,
    input  wire [ `SYW_PID_W-1:0] pid_wdata,
    output wire [ `SYW_PID_W-1:0] pid_rdata,

    output wire [`SYW_EV_LN_W-1:0] evt
);

  syw_lnode_tx u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .s_tx_tdata(s_tx_tdata),
      .s_tx_tkeep(s_tx_tkeep),
      .s_tx_tvalid(s_tx_tvalid),
      .s_tx_tready(s_tx_tready),
      .s_tx_tlast(s_tx_tlast),
      .s_tx_tuser(s_tx_tuser),
      .m_offer_valid(m_offer_valid),
      .m_offer_data(m_offer_data),
      .m_offer_ready(m_offer_ready),
      .start_ok(start_ok),
      .offer_grant(offer_grant),
      .cfg_sched_en(cfg_sched_en),
      .cfg_share_prio(cfg_share_prio),
      .cfg_prio(cfg_prio),
      .synced_ahead(synced_ahead),
      .row_allow(row_allow),
      .next_allow(next_allow),
      .closing(closing),
      .proto_cur(proto_cur),
      .proto_next(proto_next)
  );

  syw_lnode_rx u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .s_out_valid(s_out_valid),
      .s_out_data(s_out_data),
      .s_out_ready(s_out_ready),
      .m_rx_tdata(m_rx_tdata),
      .m_rx_tkeep(m_rx_tkeep),
      .m_rx_tvalid(m_rx_tvalid),
      .m_rx_tready(m_rx_tready),
      .m_rx_tlast(m_rx_tlast),
      .m_rx_tuser(m_rx_tuser),
      .pid_write(pid_write),
      .pid_addr(pid_addr),
      .pid_wdata(pid_wdata),
      .pid_rdata(pid_rdata),
      .evt(evt)
  );

endmodule
