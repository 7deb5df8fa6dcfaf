`include "syw_defs.vh"

module syw_tun_sync_check #(
    parameter int TIME_W = `SYW_SYNC_TIME_W
) (
    input logic                          clk,
    input logic                          design_rst_n,
    input logic [   `SYW_MAC_DATA_W-1:0] mac_rx_tdata,
    input logic [   `SYW_MAC_KEEP_W-1:0] mac_rx_tkeep,
    input logic                          mac_rx_tvalid,
    input logic                          mac_rx_tready,
    input logic                          mac_rx_tlast,
    input logic                          cfg_backbone,
    input logic [                  15:0] cfg_sync_ethertype,
    input logic [  `SYW_SYNC_CORR_W-1:0] cfg_permanence,
    input logic [  `SYW_SYNC_RATE_W-1:0] cfg_clock_rate,
    input logic                          mark_valid,
    input logic [`SYW_SYNC_NUMBER_W-1:0] mark_number,
    input logic [   `SYW_TC_FLAGS_W-1:0] mark_flags,
    input logic [    `SYW_EV_SYNC_W-1:0] evt,
    input logic [            TIME_W-1:0] time_reg,
    input logic                          known_valid,
    input logic                          known_ok,
    input logic                          known_late,
    input logic [            TIME_W-1:0] known_due,
    input logic [`SYW_SYNC_NUMBER_W-1:0] known_number,
    input logic [   `SYW_TC_FLAGS_W-1:0] known_flags,
    input logic                          accept,
    input logic                          wait_valid,
    input logic                          fire,
    input logic [            TIME_W-1:0] wait_due,
    input logic [`SYW_SYNC_NUMBER_W-1:0] wait_number,
    input logic [   `SYW_TC_FLAGS_W-1:0] wait_flags,
    input logic [ `SYW_SYNC_DUE_DELAY:0] stage_valid
);

  `include "syw_check_reset.svh"

  localparam int DELAY = `SYW_SYNC_DUE_DELAY;
  localparam int NW = `SYW_SYNC_NUMBER_W;
  localparam int FW = `SYW_TC_FLAGS_W;
  localparam int CAPTURED = 32;

  wire ev_valid = evt[`SYW_EV_SYNC_VALID];
  wire ev_rejected = evt[`SYW_EV_SYNC_REJECTED];
  wire ev_late = evt[`SYW_EV_SYNC_LATE];
  wire ev_duplicate = evt[`SYW_EV_SYNC_DUPLICATE];
  wire ev_overlap = evt[`SYW_EV_SYNC_OVERLAP];
  wire ev_mode_drop = evt[`SYW_EV_SYNC_MODE_DROP];

  // history since reset, for $past over the pipeline
  logic [3:0] past_count;
  always_ff @(posedge clk) begin
    if (!rst_n) past_count <= 4'd0;
    else if (past_count != 4'(DELAY)) past_count <= past_count + 4'd1;
  end
  wire past1 = past_count != 4'd0;
  wire past_delay = past_count == 4'(DELAY);

  // shadow decode of the MAC stream
  wire beat = rst_n && mac_rx_tvalid && mac_rx_tready;
  wire last = beat && mac_rx_tlast;
  logic [3:0] shadow_count;
  logic [TIME_W-1:0] shadow_time;
  logic [TIME_W-1:0] shadow_stamp;
  logic [15:0] shadow_span;
  logic [7:0] shadow_byte[CAPTURED];
  logic frame_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_count <= 4'd0;
      shadow_time  <= '0;
      shadow_span  <= 16'd0;
      frame_done   <= 1'b0;
    end else begin
      shadow_time <= shadow_time + 1'b1;
      if (shadow_count != 4'd0 && shadow_span != 16'hFFFF) shadow_span <= shadow_span + 16'd1;
      if (beat && shadow_count == 4'd0) begin
        shadow_stamp <= shadow_time;
        shadow_span  <= 16'd1;
      end
      if (last) begin
        shadow_count <= 4'd0;
        frame_done   <= 1'b1;
      end else if (beat && shadow_count != 4'hF) begin
        shadow_count <= shadow_count + 4'd1;
      end
    end
    if (beat && shadow_count < 4'(CAPTURED / 8)) begin
      for (int b = 0; b < 8; b++) shadow_byte[8*shadow_count+b] <= mac_rx_tdata[8*b+:8];
    end
  end

  function automatic logic [7:0] frame_byte(input int n);
    if (n / 8 == int'(shadow_count)) return mac_rx_tdata[8*(n%8)+:8];
    return shadow_byte[n];
  endfunction

  // expected fields and conversion of a frame ending in this cycle
  wire [7:0] frame_length = {shadow_count, 3'b000} + 8'($countones(mac_rx_tkeep));
  wire [15:0] type12 = {frame_byte(12), frame_byte(13)};
  wire [15:0] type16 = {frame_byte(16), frame_byte(17)};
  wire untagged_sync = frame_length >= 8'd14 && type12 == cfg_sync_ethertype;
  wire tag = !untagged_sync && frame_length >= 8'd14 && type12 == 16'h8100;
  wire shadow_sync = untagged_sync || (tag && frame_length >= 8'd18 && type16 == cfg_sync_ethertype);
  wire [4:0] header = tag ? 5'd18 : 5'd14;

  logic [NW-1:0] shadow_number;
  logic [FW-1:0] shadow_flags;
  logic [31:0] shadow_correction;
  logic shadow_corr_late;
  logic [63:0] shadow_offset;
  logic shadow_late;
  logic [TIME_W-1:0] shadow_due;

  always_comb begin
    shadow_number = {
      shadow_byte[header+4], shadow_byte[header+5], shadow_byte[header+6], shadow_byte[header+7]
    };
    shadow_flags = shadow_byte[header+2][FW-1:0];
    shadow_correction = {
      shadow_byte[header+8], shadow_byte[header+9], shadow_byte[header+10], shadow_byte[header+11]
    };
    shadow_corr_late = shadow_correction >= cfg_permanence;
    shadow_offset = (64'(cfg_permanence - shadow_correction) * 64'(cfg_clock_rate) + (64'd1 << 39))
        >> 40;
    shadow_late = shadow_corr_late || shadow_offset <= 64'(shadow_span) + 64'(DELAY);
    shadow_due = shadow_stamp + TIME_W'(shadow_offset);
  end

  // a sync frame is known exactly DELAY cycles after its last beat
  logic [DELAY:1] shadow_known;
  logic [DELAY:1] shadow_in_range;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_known <= '0;
      shadow_in_range <= '0;
    end else begin
      shadow_known <= {shadow_known[DELAY-1:1], last && shadow_sync};
      shadow_in_range <= {shadow_in_range[DELAY-1:1], last && shadow_sync && !shadow_corr_late};
    end
  end
  wire known_converted = known_valid && known_ok && shadow_in_range[DELAY];

  a_known_after_delay :
  assert property (@(posedge clk) disable iff (!rst_n) known_valid == shadow_known[DELAY]);

  // the due is formed from the frame's own fields
  a_own_number :
  assert property (@(posedge clk) disable iff (!rst_n)
    known_valid && known_ok |-> known_number == $past(
      shadow_number, DELAY
  ) && known_flags == $past(
      shadow_flags, DELAY
  ));
  a_own_late :
  assert property (@(posedge clk) disable iff (!rst_n)
    known_valid && known_ok |-> known_late == $past(
      shadow_late, DELAY
  ));
  a_own_due :
  assert property (@(posedge clk) disable iff (!rst_n) known_converted |-> known_due == $past(
      shadow_due, DELAY
  ));

  // one verdict per frame, the mark cases exclusive and in backbone mode only
  a_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ev_valid || ev_rejected) == known_valid && !(ev_valid && ev_rejected));
  a_mark_cases_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ev_late, ev_duplicate, ev_overlap}
  ));
  a_mark_cases_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_late || ev_duplicate || ev_overlap |-> ev_valid && cfg_backbone);
  a_mark_case_every_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_valid && cfg_backbone |-> ev_late || ev_duplicate || ev_overlap || accept);
  a_duplicate_same_number :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_duplicate || ev_overlap |-> wait_valid && ev_duplicate == (wait_number == known_number));

  // one waiting mark, formed only when none waits and held unchanged
  a_one_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !wait_valid);
  a_formed_by_accept :
  assert property (@(posedge clk) disable iff (!rst_n) past1 && wait_valid && !$past(
      wait_valid
  ) |-> $past(
      accept
  ));
  a_accept_forms :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> wait_valid && wait_due == $past(
      known_due
  ) && wait_number == $past(
      known_number
  ) && wait_flags == $past(
      known_flags
  ));
  a_waiting_held :
  assert property (@(posedge clk) disable iff (!rst_n) past1 && wait_valid && $past(
      wait_valid
  ) |-> $stable(
      wait_due
  ) && $stable(
      wait_number
  ) && $stable(
      wait_flags
  ));
  a_wait_ends :
  assert property (@(posedge clk) disable iff (!rst_n) past1 && !wait_valid && $past(
      wait_valid
  ) |-> $past(
      mark_valid || ev_mode_drop
  ));

  // the mark leaves in its due cycle, in backbone mode only
  a_mark_backbone :
  assert property (@(posedge clk) disable iff (!rst_n) mark_valid |-> cfg_backbone);
  a_mark_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    mark_valid |-> wait_valid && wait_due == time_reg && mark_number == wait_number &&
      mark_flags == wait_flags);
  a_mark_in_due_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    wait_valid && cfg_backbone && wait_due == time_reg |-> mark_valid);
  a_mark_once :
  assert property (@(posedge clk) disable iff (!rst_n) mark_valid |=> !wait_valid);
  a_fire_waits :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> wait_valid && wait_due == time_reg);
  a_mode_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_mode_drop == (wait_valid && !cfg_backbone));
  a_counter :
  assert property (@(posedge clk) disable iff (!rst_n) time_reg == shadow_time);

  // properties proved in formal/tun_sync
  // no mark after reset before a frame that started after it has completed
  a_no_mark_before_frame :
  assert property (@(posedge clk) disable iff (!rst_n) mark_valid |-> frame_done);
  a_stages_after_frame :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid != '0 |-> frame_done);

  c_late :
  cover property (@(posedge clk) disable iff (!rst_n) ev_late);
  c_late_corr :
  cover property (@(posedge clk) disable iff (!rst_n) ev_late && !shadow_in_range[DELAY]);
  c_late_due_known :
  cover property (@(posedge clk) disable iff (!rst_n) ev_late && known_converted &&
    known_due == time_reg);
  c_due_after_known :
  cover property (@(posedge clk) disable iff (!rst_n) accept && known_due == time_reg + 1'b1);
  c_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) ev_duplicate);
  c_duplicate_in_due_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) ev_duplicate && mark_valid);
  c_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) ev_overlap);
  c_mode_drop :
  cover property (@(posedge clk) disable iff (!rst_n) ev_mode_drop);
  c_mode_drop_due :
  cover property (@(posedge clk) disable iff (!rst_n) ev_mode_drop && fire);
  c_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) ev_rejected);
  c_mark :
  cover property (@(posedge clk) disable iff (!rst_n) mark_valid);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) past_delay && known_converted && $past(
      known_converted, DELAY
  ));

endmodule

bind syw_tun_sync syw_tun_sync_check #(
    .TIME_W(TIME_W)
) u_tun_sync_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .mac_rx_tdata(mac_rx_tdata),
    .mac_rx_tkeep(mac_rx_tkeep),
    .mac_rx_tvalid(mac_rx_tvalid),
    .mac_rx_tready(mac_rx_tready),
    .mac_rx_tlast(mac_rx_tlast),
    .cfg_backbone(cfg_backbone),
    .cfg_sync_ethertype(cfg_sync_ethertype),
    .cfg_permanence(cfg_permanence),
    .cfg_clock_rate(cfg_clock_rate),
    .mark_valid(mark_valid),
    .mark_number(mark_number),
    .mark_flags(mark_flags),
    .evt(evt),
    .time_reg(time_reg),
    .known_valid(known_valid),
    .known_ok(known_ok),
    .known_late(known_late),
    .known_due(known_due),
    .known_number(known_number),
    .known_flags(known_flags),
    .accept(accept),
    .wait_valid(wait_valid_reg),
    .fire(fire_reg),
    .wait_due(wait_due_reg),
    .wait_number(wait_number_reg),
    .wait_flags(wait_flags_reg),
    .stage_valid({
      frame_valid_reg,
      diff_valid_reg,
      part_valid_reg,
      pair_valid_reg,
      offset_valid_reg,
      due_valid_reg,
      hold_valid_reg,
      wait_valid_reg
    })
);
