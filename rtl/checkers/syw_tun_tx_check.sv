`include "syw_defs.vh"

module syw_tun_tx_check #(
    parameter int N_LINKS = 24
) (
    input logic clk,
    input logic design_rst_n,

    input logic [                  N_LINKS:0] s_lane_valid,
    input logic [`SYW_CHAR_W*(N_LINKS+1)-1:0] s_lane_data,
    input logic [                  N_LINKS:0] s_lane_ready,

    input logic [`SYW_MAC_DATA_W-1:0] m_mac_tdata,
    input logic [`SYW_MAC_KEEP_W-1:0] m_mac_tkeep,
    input logic                       m_mac_tvalid,
    input logic                       m_mac_tready,
    input logic                       m_mac_tlast,
    input logic                       m_mac_tuser,

    input logic       desc_valid,
    input logic       desc_can_push,
    input logic [8:0] buffer_write_pos,
    input logic [8:0] buffer_read_pos,

    input logic        start,
    input logic [15:0] frame_session
);

  `include "syw_check_reset.svh"

  localparam int SOURCES = N_LINKS + 1;
  localparam int CW = `SYW_CHAR_W;

  function automatic logic keep_ok(input logic [7:0] keep, input logic last);
    if (!last) return keep == 8'hff;
    return keep == 8'h01 || keep == 8'h03 || keep == 8'h07 || keep == 8'h0f ||
        keep == 8'h1f || keep == 8'h3f || keep == 8'h7f || keep == 8'hff;
  endfunction

  // lane streams
  genvar l;
  generate
    for (l = 0; l < SOURCES; l = l + 1) begin : g_lane
      a_lane_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_lane_valid[l] && !s_lane_ready[l] |=> s_lane_valid[l] &&
          $stable(
          s_lane_data[CW*l+:CW]
      ));
    end
  endgenerate

  // mac stream
  a_mac_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mac_tvalid && !m_mac_tready |=> m_mac_tvalid && $stable(
      m_mac_tdata
  ) && $stable(
      m_mac_tkeep
  ) && $stable(
      m_mac_tlast
  ) && $stable(
      m_mac_tuser
  ));

  a_mac_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mac_tvalid && m_mac_tready && !m_mac_tlast |=> m_mac_tvalid);

  a_mac_keep :
  assert property (@(posedge clk) disable iff (!rst_n) m_mac_tvalid |-> keep_ok(
      m_mac_tkeep, m_mac_tlast
  ));

  a_mac_abort_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mac_tvalid && m_mac_tuser |-> m_mac_tlast && m_mac_tkeep == 8'h01 && m_mac_tdata == 64'd0);

  // internal queues
  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> desc_can_push);

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      9'(buffer_write_pos - buffer_read_pos) <= 9'd256);

  // frames of one session carry one number
  a_session_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !start |=> $stable(frame_session));

endmodule

bind syw_tun_tx syw_tun_tx_check #(
    .N_LINKS(N_LINKS)
) u_tun_tx_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .s_lane_valid(s_lane_valid),
    .s_lane_data(s_lane_data),
    .s_lane_ready(s_lane_ready),
    .m_mac_tdata(m_mac_tdata),
    .m_mac_tkeep(m_mac_tkeep),
    .m_mac_tvalid(m_mac_tvalid),
    .m_mac_tready(m_mac_tready),
    .m_mac_tlast(m_mac_tlast),
    .m_mac_tuser(m_mac_tuser),
    .desc_valid(desc_valid),
    .desc_can_push(u_mac.desc_can_push),
    .buffer_write_pos(u_pack.write_pos_reg),
    .buffer_read_pos(buffer_read_pos),
    .start(start_reg),
    .frame_session(u_plan.frame_session_reg)
);
