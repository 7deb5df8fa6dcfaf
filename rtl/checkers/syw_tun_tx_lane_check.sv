module syw_tun_tx_lane_check (
    input logic clk,
    input logic design_rst_n,

    input logic [8:0] write_pos,
    input logic [8:0] committed,
    input logic [8:0] released,
    input logic       end_push,
    input logic       end_pop,
    input logic       end_full,
    input logic       end_valid,
    input logic       running,
    input logic       cut,
    input logic       discard,
    input logic       in_packet
);

  `include "syw_check_reset.svh"

  // staging region of 256 bytes
  a_region_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 9'(write_pos - released) <= 9'd256);

  a_committed_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      9'(committed - released) <= 9'(write_pos - released));

  a_end_room :
  assert property (@(posedge clk) disable iff (!rst_n) end_push |-> !end_full || end_pop);

  a_end_pop :
  assert property (@(posedge clk) disable iff (!rst_n) end_pop |-> end_valid);

  // a packet counted as cut starts while the tunnel is off, outside any other
  a_cut_while_off :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> !running && !discard && !in_packet);

  a_cut_discards :
  assert property (@(posedge clk) disable iff (!rst_n) cut |=> discard);

endmodule

bind syw_tun_tx_lane syw_tun_tx_lane_check u_lane_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .write_pos(write_pos_reg),
    .committed(committed_reg),
    .released(released_reg),
    .end_push(end_push),
    .end_pop(end_pop),
    .end_full(end_full),
    .end_valid(end_valid),
    .running(running),
    .cut(cut_now),
    .discard(discard_reg),
    .in_packet(in_packet_reg)
);
