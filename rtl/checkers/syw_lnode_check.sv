`include "syw_defs.vh"

module syw_lnode_check (
    input logic clk,
    input logic rst_n,

    input logic [`SYW_LN_DATA_W*`SYW_LN_STREAMS-1:0] s_tx_tdata,
    input logic [`SYW_LN_KEEP_W*`SYW_LN_STREAMS-1:0] s_tx_tkeep,
    input logic [               `SYW_LN_STREAMS-1:0] s_tx_tvalid,
    input logic [               `SYW_LN_STREAMS-1:0] s_tx_tready,
    input logic [               `SYW_LN_STREAMS-1:0] s_tx_tlast,
    input logic [               `SYW_LN_STREAMS-1:0] s_tx_tuser,

    input logic                   m_offer_valid,
    input logic [`SYW_CHAR_W-1:0] m_offer_data,
    input logic                   m_offer_ready,
    input logic                   start_ok,
    input logic                   offer_grant,

    input logic                  cfg_sched_en,
    input logic                  cfg_share_prio,
    input logic                  synced_ahead,
    input logic                  row_allow,
    input logic [`SYW_PID_W-1:0] proto_cur,
    input logic [           1:0] offer_stream,

    input logic                   s_out_valid,
    input logic [`SYW_CHAR_W-1:0] s_out_data,
    input logic                   s_out_ready,

    input logic [`SYW_LN_DATA_W*`SYW_LN_STREAMS-1:0] m_rx_tdata,
    input logic [`SYW_LN_KEEP_W*`SYW_LN_STREAMS-1:0] m_rx_tkeep,
    input logic [               `SYW_LN_STREAMS-1:0] m_rx_tvalid,
    input logic [               `SYW_LN_STREAMS-1:0] m_rx_tready,
    input logic [               `SYW_LN_STREAMS-1:0] m_rx_tlast,
    input logic [               `SYW_LN_STREAMS-1:0] m_rx_tuser
);

  localparam int STREAMS = `SYW_LN_STREAMS;
  localparam int DW = `SYW_LN_DATA_W;
  localparam int KW = `SYW_LN_KEEP_W;

  function automatic logic keep_ok(input logic [KW-1:0] keep, input logic last);
    return last ? (keep == 4'h1 || keep == 4'h3 || keep == 4'h7 || keep == 4'hF) : keep == 4'hF;
  endfunction

  // packet ownership seen from the offer side
  logic in_packet;
  logic [STREAMS-1:0] granted;
  wire take = m_offer_valid && m_offer_ready;
  wire lead_take = take && !in_packet;
  wire end_take = take && in_packet && m_offer_data[`SYW_CHAR_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
      granted   <= '0;
    end else if (lead_take) begin
      in_packet <= 1'b1;
      granted   <= s_tx_tready;
    end else if (end_take) begin
      in_packet <= 1'b0;
      granted   <= '0;
    end
  end

  // an offer granted by port 25 and not yet taken
  logic offer_granted;

  always_ff @(posedge clk) begin
    if (!rst_n || !m_offer_valid || in_packet) begin
      offer_granted <= 1'b0;
    end else begin
      offer_granted <= offer_granted || offer_grant;
    end
  end

  // only the granted stream sees tready
  a_tready_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(s_tx_tready));
  a_tready_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_packet && !lead_take |-> s_tx_tready == '0);
  a_tready_lead :
  assert property (@(posedge clk) disable iff (!rst_n) lead_take |-> $onehot(
      s_tx_tready & s_tx_tvalid
  ));
  a_tready_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_packet |-> (s_tx_tready & ~granted) == '0);

  // offer stability
  a_offer_lead_is_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_offer_valid && !in_packet |-> !m_offer_data[`SYW_CHAR_W-1]);
  a_offer_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_offer_valid && !m_offer_ready && in_packet |=> m_offer_valid && $stable(
      m_offer_data
  ));
  a_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_offer_valid && !m_offer_ready && !in_packet |=> !m_offer_valid || $stable(
      m_offer_data
  ));
  a_offer_no_withdraw_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_offer_valid && !m_offer_ready && start_ok |=> m_offer_valid);
  a_offer_kept_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_offer_valid && !m_offer_ready && !in_packet && (offer_granted || offer_grant)
      |=> m_offer_valid);
  a_offer_end_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_offer_valid && m_offer_data[`SYW_CHAR_W-1] |->
      m_offer_data == `SYW_CHAR_EOP || m_offer_data == `SYW_CHAR_EEP);

  // port 25 grants in an allowed slot, judged by the mode of two cycles
  // before the grant and the published row and sync state of the grant cycle
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  logic [1:0] history;
  logic [1:0] sched_pipe;
  logic [1:0] share_pipe;
  logic [1:0] synced_pipe;
  always_ff @(posedge clk) begin
    if (!rst_n) history <= 2'd0;
    else if (history != 2'd2) history <= history + 2'd1;
    sched_pipe  <= {sched_pipe[0], cfg_sched_en};
    share_pipe  <= {share_pipe[0], cfg_share_prio};
    synced_pipe <= {synced_pipe[0], synced_ahead};
  end

  wire whole_slot_ok = proto_cur[`SYW_PID_W-1] && proto_cur[1:0] == offer_stream;

  a_grant_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      history == 2'd2 && offer_grant && sched_pipe[1] |->
      synced_pipe[1] && (share_pipe[1] ? row_allow : whole_slot_ok));

  // crossbar output 25
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_out_valid && !s_out_ready |=> s_out_valid && $stable(
      s_out_data
  ));

  // stream rules on all eight streams
  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    a_tx_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_tx_tvalid[s] && !s_tx_tready[s] |=> s_tx_tvalid[s] &&
        $stable(
        s_tx_tdata[DW*s+:DW]
    ) && $stable(
        s_tx_tkeep[KW*s+:KW]
    ) && $stable(
        s_tx_tlast[s]
    ) && $stable(
        s_tx_tuser[s]
    ));
    a_tx_keep :
    assert property (@(posedge clk) disable iff (!rst_n) s_tx_tvalid[s] |-> keep_ok(
        s_tx_tkeep[KW*s+:KW], s_tx_tlast[s]
    ));
    a_rx_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_rx_tvalid[s] && !m_rx_tready[s] |=> m_rx_tvalid[s] &&
        $stable(
        m_rx_tdata[DW*s+:DW]
    ) && $stable(
        m_rx_tkeep[KW*s+:KW]
    ) && $stable(
        m_rx_tlast[s]
    ) && $stable(
        m_rx_tuser[s]
    ));
    a_rx_keep :
    assert property (@(posedge clk) disable iff (!rst_n) m_rx_tvalid[s] |-> keep_ok(
        m_rx_tkeep[KW*s+:KW], m_rx_tlast[s]
    ));
  end

endmodule

bind syw_lnode syw_lnode_check u_lnode_check (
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
    .synced_ahead(synced_ahead),
    .row_allow(row_allow),
    .proto_cur(proto_cur),
    .offer_stream(u_tx.sel_reg),
    .s_out_valid(s_out_valid),
    .s_out_data(s_out_data),
    .s_out_ready(s_out_ready),
    .m_rx_tdata(m_rx_tdata),
    .m_rx_tkeep(m_rx_tkeep),
    .m_rx_tvalid(m_rx_tvalid),
    .m_rx_tready(m_rx_tready),
    .m_rx_tlast(m_rx_tlast),
    .m_rx_tuser(m_rx_tuser)
);
