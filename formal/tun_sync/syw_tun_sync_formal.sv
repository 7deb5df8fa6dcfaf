`include "syw_defs.vh"

module syw_tun_sync_formal (
    input logic clk,
    input logic reset_n,

    input logic [`SYW_MAC_DATA_W-1:0] mac_rx_tdata,
    input logic [`SYW_MAC_KEEP_W-1:0] mac_rx_tkeep,
    input logic                       mac_rx_tvalid,
    input logic                       mac_rx_tready,
    input logic                       mac_rx_tlast,
    input logic                       mac_rx_tuser,

    input logic                          cfg_backbone,
    input logic [   `SYW_MAC_ADDR_W-1:0] cfg_mac_local,
    input logic                          cfg_vlan_en,
    input logic [        `SYW_VID_W-1:0] cfg_vlan_vid,
    input logic [                  15:0] cfg_sync_ethertype,
    input logic [   `SYW_MAC_ADDR_W-1:0] cfg_sync_group,
    input logic [`SYW_SYNC_DOMAIN_W-1:0] cfg_sync_domain,
    input logic [  `SYW_SYNC_CORR_W-1:0] cfg_permanence,
    input logic [  `SYW_SYNC_RATE_W-1:0] cfg_clock_rate
);

  localparam int TIME_W = 8;

  logic                          rst_n;
  logic                          mark_valid;
  logic [`SYW_SYNC_NUMBER_W-1:0] mark_number;
  logic [   `SYW_TC_FLAGS_W-1:0] mark_flags;
  logic [    `SYW_EV_SYNC_W-1:0] evt;

  syw_tun_sync #(
      .TIME_W(TIME_W)
  ) u_sync (
      .clk(clk),
      .rst_n(rst_n),
      .mac_rx_tdata(mac_rx_tdata),
      .mac_rx_tkeep(mac_rx_tkeep),
      .mac_rx_tvalid(mac_rx_tvalid),
      .mac_rx_tready(mac_rx_tready),
      .mac_rx_tlast(mac_rx_tlast),
      .mac_rx_tuser(mac_rx_tuser),
      .cfg_backbone(cfg_backbone),
      .cfg_mac_local(cfg_mac_local),
      .cfg_vlan_en(cfg_vlan_en),
      .cfg_vlan_vid(cfg_vlan_vid),
      .cfg_sync_ethertype(cfg_sync_ethertype),
      .cfg_sync_group(cfg_sync_group),
      .cfg_sync_domain(cfg_sync_domain),
      .cfg_permanence(cfg_permanence),
      .cfg_clock_rate(cfg_clock_rate),
      .mark_valid(mark_valid),
      .mark_number(mark_number),
      .mark_flags(mark_flags),
      .evt(evt)
  );

  // reset at the start and whenever reset_n is low
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init && reset_n;

  // a frame has ended since the last reset
  logic frame_done;
  always_ff @(posedge clk) begin
    if (!rst_n) frame_done <= 1'b0;
    else if (mac_rx_tvalid && mac_rx_tready && mac_rx_tlast) frame_done <= 1'b1;
  end

  wire [`SYW_SYNC_DUE_DELAY:0] stage_valid = {
    u_sync.frame_valid_reg,
    u_sync.diff_valid_reg,
    u_sync.part_valid_reg,
    u_sync.pair_valid_reg,
    u_sync.offset_valid_reg,
    u_sync.due_valid_reg,
    u_sync.hold_valid_reg,
    u_sync.wait_valid_reg
  };

  // one waiting mark
  a_one_waiting :
  assert property (@(posedge clk) !rst_n || !(u_sync.accept && u_sync.wait_valid_reg));

  // a mark leaves only in backbone mode and in the due cycle of the waiting mark
  a_mark_backbone :
  assert property (@(posedge clk) !rst_n || !mark_valid || cfg_backbone);
  a_mark_due :
  assert property (@(posedge clk) !rst_n || !mark_valid ||
    (u_sync.wait_valid_reg && u_sync.wait_due_reg == u_sync.time_reg));
  a_fire_waits :
  assert property (@(posedge clk) !rst_n || !u_sync.fire_reg ||
    (u_sync.wait_valid_reg && u_sync.wait_due_reg == u_sync.time_reg));

  // no mark after reset before a frame has completed
  a_no_mark_before_frame :
  assert property (@(posedge clk) !rst_n || !mark_valid || frame_done);
  a_stages_after_frame :
  assert property (@(posedge clk) !rst_n || stage_valid == '0 || frame_done);

endmodule
