module syw_tcode_check #(
    parameter N_LINKS = 24
) (
    input wire                   clk,
    input wire                   design_rst_n,
    input wire                   cfg_master,
    input wire                   cfg_backbone,
    input wire [N_LINKS+1:0]     cfg_tx_en,
    input wire [N_LINKS-1:0]     tc_tx_tick,
    input wire [6*N_LINKS-1:0]   tc_tx_value,
    input wire [2*N_LINKS-1:0]   tc_tx_flags,
    input wire                   tun_tx_valid,
    input wire [5:0]             tun_tx_value,
    input wire                   mark_valid,
    input wire [31:0]            mark_number,
    input wire [1:0]             mark_flags,
    input wire [N_LINKS:0]       pending,
    input wire                   slot_tc_seq,
    input wire                   slot_tc_jump,
    input wire                   epoch_start,
    input wire [5:0]             time_value,
    input wire [1:0]             time_flags,
    input wire [31:0]            sync_last,
    input wire [3:0]             evt
);

  `include "syw_check_reset.svh"

  wire master_mode = cfg_master && !cfg_backbone;
  wire master_send = master_mode && epoch_start;
  wire mark_take = mark_valid && cfg_backbone;
  wire [5:0] time_plus_one = time_value + 6'd1;

  reg [N_LINKS-1:0] value_is_time;
  reg [N_LINKS-1:0] value_is_next;
  reg [N_LINKS-1:0] flags_are_time;
  integer l;

  always @* begin
    for (l = 0; l < N_LINKS; l = l + 1) begin
      value_is_time[l] = tc_tx_value[6*l+:6] == time_value;
      value_is_next[l] = tc_tx_value[6*l+:6] == time_plus_one;
      flags_are_time[l] = tc_tx_flags[2*l+:2] == time_flags;
    end
  end

  a_ticks_low_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen)
      !design_rst_n |-> tc_tx_tick == '0 && !tun_tx_valid);

  a_seq_or_jump :
  assert property (@(posedge clk) disable iff (!rst_n) !(slot_tc_seq && slot_tc_jump));

  a_jump_counted :
  assert property (@(posedge clk) disable iff (!rst_n) (evt[0] || evt[3]) == slot_tc_jump && !(evt[0] && evt[3]));

  a_seq_plus_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_tc_seq && !$past(mark_take) |-> time_value == $past(time_value) + 6'd1);

  a_jump_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_tc_jump && !$past(mark_take) |-> time_value != $past(time_value) && time_value != $past(time_value) + 6'd1);

  a_slave_only :
  assert property (@(posedge clk) disable iff (!rst_n) slot_tc_seq || slot_tc_jump |-> !$past(master_mode));

  a_ticks_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tc_tx_tick & ~(cfg_tx_en[N_LINKS-1:0] | $past(cfg_tx_en[N_LINKS-1:0]))) == '0);

  a_forward_carries_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      |tc_tx_tick && !master_send |-> (value_is_time & flags_are_time & tc_tx_tick) == tc_tx_tick);

  a_master_sends_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      |tc_tx_tick && master_send |-> (value_is_next & tc_tx_tick) == tc_tx_tick);

  a_forward_with_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|tc_tx_tick || tun_tx_valid) && !master_send |-> slot_tc_seq);

  a_tunnel_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      tun_tx_valid |-> tun_tx_value == (master_send ? time_plus_one : time_value));

  // marks, against the checker's own copy of the last cycle number
  logic backbone_seen;
  logic [31:0] last_model;
  wire [31:0] last_base = cfg_backbone && !backbone_seen ? 32'd0 : last_model;
  wire mark_epoch = mark_take && mark_number == last_base + 32'd1;
  wire mark_repeat = mark_take && mark_number == last_base;
  wire mark_jump = mark_take && !mark_epoch && !mark_repeat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backbone_seen <= 1'b0;
      last_model <= 32'd0;
    end else begin
      backbone_seen <= cfg_backbone;
      last_model <= mark_epoch || mark_jump ? mark_number : last_base;
    end
  end

  a_mark_in_backbone :
  assert property (@(posedge clk) disable iff (!rst_n) mark_valid |-> cfg_backbone);

  a_sync_last :
  assert property (@(posedge clk) disable iff (!rst_n) sync_last == last_model);

  a_mark_holds_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_take |=> ($past(pending) & ~pending) == '0 && !evt[1]);

  a_ignored_codes :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt[1] == $past(|pending && !mark_take && (master_mode || cfg_backbone)));

  a_mark_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_epoch || mark_jump |=> time_value == $past(mark_number[5:0]) && time_flags == $past(mark_flags));

  a_mark_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt[2] == $past(mark_repeat) && evt[3] == $past(mark_jump));

  a_mark_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_epoch |=> slot_tc_seq && tc_tx_tick == $past(cfg_tx_en[N_LINKS-1:0]) &&
      tun_tx_valid == $past(cfg_tx_en[N_LINKS+1]) && tun_tx_value == $past(mark_number[5:0]));

  a_backbone_forward_only_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|tc_tx_tick || tun_tx_valid || slot_tc_seq) && $past(cfg_backbone) |-> $past(mark_epoch));

  a_backbone_no_timer_send :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_backbone && epoch_start && !$past(mark_epoch) |-> tc_tx_tick == '0 && !tun_tx_valid);

  c_mark_epoch :
  cover property (@(posedge clk) disable iff (!rst_n) mark_epoch);
  c_mark_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) mark_repeat);
  c_mark_out_of_seq :
  cover property (@(posedge clk) disable iff (!rst_n) mark_jump);
  c_mark_with_pending :
  cover property (@(posedge clk) disable iff (!rst_n) mark_take && $countones(pending) >= 2);
  c_mark_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) mark_epoch && last_base == 32'hffff_ffff);
  c_backbone_ignored :
  cover property (@(posedge clk) disable iff (!rst_n) evt[1] && $past(cfg_backbone));
  c_backbone_entry_clears :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_backbone && !backbone_seen && last_model != 32'd0);

endmodule

bind syw_tcode syw_tcode_check #(
    .N_LINKS(N_LINKS)
) u_tcode_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .cfg_master(cfg_master),
    .cfg_backbone(cfg_backbone),
    .cfg_tx_en(cfg_tx_en),
    .tc_tx_tick(tc_tx_tick),
    .tc_tx_value(tc_tx_value),
    .tc_tx_flags(tc_tx_flags),
    .tun_tx_valid(tun_tx_valid),
    .tun_tx_value(tun_tx_value),
    .mark_valid(mark_valid),
    .mark_number(mark_number),
    .mark_flags(mark_flags),
    .pending(pending_reg),
    .slot_tc_seq(slot_tc_seq),
    .slot_tc_jump(slot_tc_jump),
    .epoch_start(epoch_start),
    .time_value(time_value),
    .time_flags(time_flags),
    .sync_last(sync_last),
    .evt(evt)
);
