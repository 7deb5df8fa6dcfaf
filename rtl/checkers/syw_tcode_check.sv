module syw_tcode_check #(
    parameter N_LINKS = 24
) (
    input wire                   clk,
    input wire                   design_rst_n,
    input wire                   cfg_master,
    input wire [N_LINKS+1:0]     cfg_tx_en,
    input wire [N_LINKS-1:0]     tc_tx_tick,
    input wire [6*N_LINKS-1:0]   tc_tx_value,
    input wire [2*N_LINKS-1:0]   tc_tx_flags,
    input wire                   tun_tx_valid,
    input wire [5:0]             tun_tx_value,
    input wire                   slot_tc_seq,
    input wire                   slot_tc_jump,
    input wire                   epoch_start,
    input wire [5:0]             time_value,
    input wire [1:0]             time_flags,
    input wire [1:0]             evt
);

  `include "syw_check_reset.svh"

  wire master_send = cfg_master && epoch_start;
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
  assert property (@(posedge clk) disable iff (!rst_n) evt[0] == slot_tc_jump);

  a_seq_plus_one :
  assert property (@(posedge clk) disable iff (!rst_n) slot_tc_seq |-> time_value == $past(time_value) + 6'd1);

  a_jump_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_tc_jump |-> time_value != $past(time_value) && time_value != $past(time_value) + 6'd1);

  a_slave_only :
  assert property (@(posedge clk) disable iff (!rst_n) slot_tc_seq || slot_tc_jump |-> !$past(cfg_master));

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

endmodule

bind syw_tcode syw_tcode_check #(
    .N_LINKS(N_LINKS)
) u_tcode_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .cfg_master(cfg_master),
    .cfg_tx_en(cfg_tx_en),
    .tc_tx_tick(tc_tx_tick),
    .tc_tx_value(tc_tx_value),
    .tc_tx_flags(tc_tx_flags),
    .tun_tx_valid(tun_tx_valid),
    .tun_tx_value(tun_tx_value),
    .slot_tc_seq(slot_tc_seq),
    .slot_tc_jump(slot_tc_jump),
    .epoch_start(epoch_start),
    .time_value(time_value),
    .time_flags(time_flags),
    .evt(evt)
);
