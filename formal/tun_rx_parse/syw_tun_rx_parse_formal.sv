`include "syw_defs.vh"

module syw_tun_rx_parse_formal #(
    parameter int N_LINKS = 4
) (
    input logic clk,
    input logic reset_request,

    input logic [`SYW_MAC_DATA_W-1:0] s_mac_tdata,
    input logic [`SYW_MAC_KEEP_W-1:0] s_mac_tkeep,
    input logic                       s_mac_tvalid,
    input logic                       s_mac_tlast,
    input logic                       s_mac_tuser,

    input logic                       cfg_tunnel_en,
    input logic [`SYW_MAC_ADDR_W-1:0] cfg_mac_local,
    input logic                       cfg_vlan_en,
    input logic [     `SYW_VID_W-1:0] cfg_vlan_vid,
    input logic [               15:0] cfg_ethertype,
    input logic [               15:0] cfg_sync_ethertype,

    input logic                        lookup_ready,
    input logic [         N_LINKS+1:0] resp_mask,
    input logic                        resp_delete,
    input logic                        resp_multi,
    input logic [`SYW_LK_STATUS_W-1:0] resp_status,

    input logic m_item_ready,
    input logic m_route_ready
);

  localparam int N_PORTS = N_LINKS + 2;
  localparam int ITEMS = 8;
  localparam int ROUTES = 4;

  logic                   rst_n;
  logic                   s_mac_tready;
  logic                   lookup_valid;
  logic [`SYW_ADDR_W-1:0] lookup_addr;
  logic                   resp_valid;
  logic                   m_item_valid;
  logic [            2:0] m_item_kind;
  logic [           31:0] m_item_data;
  logic                   m_route_valid;
  logic                   m_route_spill;
  logic [            4:0] m_route_queue;
  logic                   m_route_delete;
  logic                   m_route_multi;
  logic [    N_PORTS-1:0] m_route_mask;
  logic                   ignored;

  syw_tun_rx_parse #(
      .N_LINKS(N_LINKS)
  ) u_parse (
      .clk(clk),
      .rst_n(rst_n),
      .s_mac_tdata(s_mac_tdata),
      .s_mac_tkeep(s_mac_tkeep),
      .s_mac_tvalid(s_mac_tvalid),
      .s_mac_tready(s_mac_tready),
      .s_mac_tlast(s_mac_tlast),
      .s_mac_tuser(s_mac_tuser),
      .cfg_tunnel_en(cfg_tunnel_en),
      .cfg_mac_local(cfg_mac_local),
      .cfg_vlan_en(cfg_vlan_en),
      .cfg_vlan_vid(cfg_vlan_vid),
      .cfg_ethertype(cfg_ethertype),
      .cfg_sync_ethertype(cfg_sync_ethertype),
      .lookup_valid(lookup_valid),
      .lookup_addr(lookup_addr),
      .lookup_ready(lookup_ready),
      .resp_valid(resp_valid),
      .resp_mask(resp_mask),
      .resp_delete(resp_delete),
      .resp_multi(resp_multi),
      .resp_status(resp_status),
      .m_item_valid(m_item_valid),
      .m_item_kind(m_item_kind),
      .m_item_data(m_item_data),
      .m_item_ready(m_item_ready),
      .m_route_valid(m_route_valid),
      .m_route_spill(m_route_spill),
      .m_route_queue(m_route_queue),
      .m_route_delete(m_route_delete),
      .m_route_multi(m_route_multi),
      .m_route_mask(m_route_mask),
      .m_route_ready(m_route_ready),
      .ignored(ignored)
  );

  // reset in the first cycle and in any later one, so a reset can meet
  // queued entries
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init && !reset_request;

  // route unit: a response two cycles after each accepted lookup, none
  // after a reset
  logic [1:0] lookup_age;
  always_ff @(posedge clk) begin
    if (!rst_n) lookup_age <= '0;
    else lookup_age <= {lookup_age[0], lookup_valid && lookup_ready};
  end
  assign resp_valid = lookup_age[1];

  // item queue
  // The head is compared in every cycle, empty queue included, so the load
  // in the reset cycle is checked too. The receive checker compares it only
  // while the queue holds an entry.
  wire [ 3:0] item_count = u_parse.item_count_reg;
  wire [ 2:0] item_read = u_parse.item_rd_reg;
  wire [34:0] item_head = u_parse.item_head_reg;
  wire [34:0] item_stored = u_parse.item_reg[item_read];

  a_item_head :
  assert property (@(posedge clk) !rst_n || item_head == item_stored);
  a_item_push_room :
  assert property (@(posedge clk) !rst_n || !u_parse.item_push || item_count < 4'(ITEMS));

  // route queue
  wire [2:0] route_count = u_parse.route_count_reg;
  wire [1:0] route_pending = u_parse.route_pending_reg;
  wire [1:0] route_read = u_parse.route_rd_reg;
  wire [N_LINKS+10:0] route_head = u_parse.route_head_reg;
  wire [N_LINKS+10:0] route_stored = u_parse.route_reg[route_read];

  a_route_head :
  assert property (@(posedge clk) !rst_n || route_head == route_stored);
  a_route_push_room :
  assert property (@(posedge clk) !rst_n || !resp_valid || route_count < 3'(ROUTES));
  a_resp_pending :
  assert property (@(posedge clk) !rst_n || !resp_valid || route_pending != 2'd0);

  // spilled or naming queue 1 to N_LINKS + 2
  function automatic logic queue_ok(input logic [N_LINKS+10:0] route);
    queue_ok = route[N_LINKS+9] || (route[N_LINKS+8:N_LINKS+4] >= 5'd1 &&
        route[N_LINKS+8:N_LINKS+4] <= 5'(N_PORTS));
  endfunction

  a_route_queue :
  assert property (@(posedge clk) !rst_n || !m_route_valid || m_route_spill ||
      (m_route_queue >= 5'd1 && m_route_queue <= 5'(N_PORTS)));

  // registers that judge a frame
  // From the cycle in which a frame's first unit is taken until the parser
  // waits for the next frame, they hold the configuration of that cycle.
  localparam int SETTINGS_W = 1 + `SYW_VID_W + 16 + 16;
  wire first_take = u_parse.take && u_parse.state_reg == 4'd0 && u_parse.eth_pos_reg == 2'd0;
  wire waiting = u_parse.state_reg == 4'd0 && u_parse.eth_pos_reg == 2'd0;
  wire [SETTINGS_W-1:0] settings = {cfg_vlan_en, cfg_vlan_vid, cfg_ethertype, cfg_sync_ethertype};
  wire [SETTINGS_W-1:0] frame_settings = {
    u_parse.frame_vlan_en_reg,
    u_parse.frame_vlan_vid_reg,
    u_parse.frame_ethertype_reg,
    u_parse.frame_sync_ethertype_reg
  };
  logic [SETTINGS_W-1:0] taken_settings;
  always_ff @(posedge clk) begin
    if (first_take) taken_settings <= settings;
  end

  a_frame_settings :
  assert property (@(posedge clk) !rst_n || waiting || frame_settings == taken_settings);

  // induction strengthening: pointers and counts agree, lookups in flight
  // are the pending count, and every queued route is spilled or in range
  a_item_pointers :
  assert property (@(posedge clk) !rst_n ||
      (u_parse.item_wr_reg == item_read + item_count[2:0] && item_count <= 4'(ITEMS)));
  a_route_pointers :
  assert property (@(posedge clk) !rst_n ||
      (u_parse.route_wr_reg == route_read + route_count[1:0] &&
       {1'b0, route_count} + {2'b0, route_pending} <= 4'(ROUTES)));
  a_route_in_flight :
  assert property (@(posedge clk) !rst_n || {1'b0, route_pending} == lookup_age[0] + lookup_age[1]);
  for (genvar k = 0; k < ROUTES; k++) begin : g_route_entry
    wire [N_LINKS+10:0] route = u_parse.route_reg[route_read+k[1:0]];
    a_route_entry :
    assert property (@(posedge clk) !rst_n || k >= route_count || queue_ok(route));
  end

endmodule
