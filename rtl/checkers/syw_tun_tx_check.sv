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
    input logic [15:0] frame_session,

    // frame registers and the points where a frame takes and uses them
    input logic [ `SYW_MAC_ADDR_W-1:0] cfg_mac_local,
    input logic [ `SYW_MAC_ADDR_W-1:0] cfg_mac_remote,
    input logic                        cfg_vlan_en,
    input logic [                15:0] cfg_vlan_tci,
    input logic [                15:0] cfg_ethertype,
    input logic [`SYW_FRAME_LEN_W-1:0] cfg_max_frame,
    input logic                        plan_idle,
    input logic                        frame_start,
    input logic                        frame_keep,
    input logic                        header_load,
    input logic [                47:0] header_dst,
    input logic [                47:0] header_src,
    input logic [                15:0] header_tci,
    input logic [                15:0] header_ethertype,
    input logic                        header_vlan,
    input logic [`SYW_FRAME_LEN_W-1:0] header_raw_len,

    // spills of packets cut before their first data character
    input logic [N_LINKS:0] lane_cut,
    input logic [      7:0] late_spills,
    input logic [      4:0] cut_sum,
    input logic             tunnel_off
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

  // spills of cut packets wait for free cycles and are never lost. The bound
  // rests on the crossbar, which grants port 26 only while the tunnel runs, so
  // a lane is cut at most once a turn-off while every turn-off frees at least
  // two sweep cycles a lane
  a_late_spills_room :
  assert property (@(posedge clk) disable iff (!rst_n) 9'(late_spills) + 9'(cut_sum) <= 9'd255);

  // every frame is sent with the registers of its start cycle
  localparam int SETTINGS_W = 1 + `SYW_FRAME_LEN_W + 48 + 48 + 16 + 16;
  logic [SETTINGS_W-1:0] started;
  logic [SETTINGS_W-1:0] kept[$];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept.delete();
    end else begin
      if (header_load) begin
        a_header_kept :
        assert (kept.size() != 0);
        if (kept.size() != 0) begin
          a_header_taken :
          assert (header_vlan == kept[0][SETTINGS_W-1] &&
              header_raw_len <= kept[0][SETTINGS_W-2-:`SYW_FRAME_LEN_W] &&
              {header_dst, header_src, header_tci, header_ethertype} == kept[0][127:0])
          else $error("frame header differs from the registers taken at its start");
          kept.pop_front();
        end
      end
      if (frame_keep) begin
        kept.push_back(started);
      end
      if (frame_start) begin
        started <= {
          cfg_vlan_en, cfg_max_frame, cfg_mac_remote, cfg_mac_local, cfg_vlan_tci, cfg_ethertype
        };
      end
    end
  end

  // frames of one session carry one number
  a_session_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !start |=> $stable(frame_session));

  // new states
  logic past_valid;
  always_ff @(posedge clk) past_valid <= rst_n;

  c_cut_nothing_staged :
  cover property (@(posedge clk) disable iff (!rst_n) |lane_cut);
  c_cut_after_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) |lane_cut && tunnel_off);
  c_register_write_in_build :
  cover property (@(posedge clk) disable iff (!rst_n)
      past_valid && !plan_idle && !$stable(
      {cfg_mac_local, cfg_mac_remote, cfg_vlan_en, cfg_vlan_tci, cfg_ethertype, cfg_max_frame}
  ));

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
    .frame_session(u_plan.frame_session_reg),
    .cfg_mac_local(cfg_mac_local),
    .cfg_mac_remote(cfg_mac_remote),
    .cfg_vlan_en(cfg_vlan_en),
    .cfg_vlan_tci(cfg_vlan_tci),
    .cfg_ethertype(cfg_ethertype),
    .cfg_max_frame(cfg_max_frame),
    .plan_idle(plan_idle),
    .frame_start(frame_start),
    .frame_keep(frame_keep),
    .header_load(u_mac.state_reg == 2'd1),
    .header_dst(u_mac.dst),
    .header_src(u_mac.src),
    .header_tci(u_mac.tci),
    .header_ethertype(u_mac.ethertype),
    .header_vlan(u_mac.vlan_reg),
    .header_raw_len(u_mac.raw_len),
    .lane_cut(lane_cut),
    .late_spills(late_spills_reg),
    .cut_sum(cut_sum),
    .tunnel_off(state_reg == 3'd0)
);
