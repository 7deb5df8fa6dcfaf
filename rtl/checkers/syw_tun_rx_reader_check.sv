module syw_tun_rx_reader_check #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire design_rst_n,
    input wire [2:0] state,
    input wire [4:0] held,
    input wire fetch_req,
    input wire fetch_wait,
    input wire fetch_grant,
    input wire fetch_succ,
    input wire fetch_half,
    input wire [1:0] fetch_lane,
    input wire fetch_offset,
    input wire [3:0] fetch_count,
    input wire [3:0] fill_count,
    input wire fill,
    input wire desc_req,
    input wire desc_wait,
    input wire desc_grant,
    input wire desc_done,
    input wire desc_read,
    input wire desc_check,
    input wire [4:0] desc_src,
    input wire cell_done,
    input wire packet_done,
    input wire release_pending
);

  `include "syw_check_reset.svh"

  localparam [2:0] R_HEAD = 3'd1;
  localparam [4:0] LAST_SOURCE = N_LINKS[4:0] + 5'd1;

  // byte ring
  property held_bounded;
    @(posedge clk) disable iff (!rst_n) held <= 5'd16;
  endproperty
  a_held_bounded :
  assert property (held_bounded);

  property fetch_fits;
    @(posedge clk) disable iff (!rst_n)
      (!fetch_req || {1'b0, held} + {2'd0, fetch_count} <= 6'd16) &&
        (!fetch_wait || {1'b0, held} + {2'd0, fill_count} <= 6'd16);
  endproperty
  a_fetch_fits :
  assert property (fetch_fits);

  property fetch_size;
    @(posedge clk) disable iff (!rst_n)
      fetch_req |-> fetch_count != 4'd0 && fetch_count <= 4'd8 - {3'd0, fetch_offset};
  endproperty
  a_fetch_size :
  assert property (fetch_size);

  // a deleted address byte is only ever the first byte of a cell
  property offset_first;
    @(posedge clk) disable iff (!rst_n) fetch_req && fetch_offset |-> fetch_lane == 2'd0 && !fetch_half;
  endproperty
  a_offset_first :
  assert property (offset_first);

  property fill_expected;
    @(posedge clk) disable iff (!rst_n) fill |-> fetch_wait && !fetch_req;
  endproperty
  a_fill_expected :
  assert property (fill_expected);

  property grant_requested;
    @(posedge clk) disable iff (!rst_n) (!fetch_grant || fetch_req) && (!desc_grant || desc_req);
  endproperty
  a_grant_requested :
  assert property (grant_requested);

  // descriptor port
  property done_expected;
    @(posedge clk) disable iff (!rst_n) desc_done |-> desc_wait && !desc_req;
  endproperty
  a_done_expected :
  assert property (done_expected);

  property checked_source;
    @(posedge clk) disable iff (!rst_n)
      desc_req && desc_read && desc_check |-> desc_src != 5'd0 && desc_src <= LAST_SOURCE;
  endproperty
  a_checked_source :
  assert property (checked_source);

  // a cell is left only with its own fetches complete and no release owed
  property move_clean;
    @(posedge clk) disable iff (!rst_n)
      cell_done || packet_done |-> !release_pending && (fetch_succ || !fetch_wait);
  endproperty
  a_move_clean :
  assert property (move_clean);

  property head_empty;
    @(posedge clk) disable iff (!rst_n) state == R_HEAD |-> held == 5'd0 && !fetch_req && !fetch_wait;
  endproperty
  a_head_empty :
  assert property (head_empty);

endmodule

bind syw_tun_rx_reader syw_tun_rx_reader_check #(
    .N_LINKS(N_LINKS)
) u_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .state(state_reg),
    .held(held_reg),
    .fetch_req(fetch_req),
    .fetch_wait(fetch_wait_reg),
    .fetch_grant(fetch_grant),
    .fetch_succ(fetch_succ_reg),
    .fetch_half(fetch_word[0]),
    .fetch_lane(fetch_lane),
    .fetch_offset(fetch_offset),
    .fetch_count(fetch_count),
    .fill_count(fill_count_reg),
    .fill(fill),
    .desc_req(desc_req),
    .desc_wait(desc_wait_reg),
    .desc_grant(desc_grant),
    .desc_done(desc_done),
    .desc_read(desc_read),
    .desc_check(desc_check),
    .desc_src(desc_src),
    .cell_done(cell_done),
    .packet_done(packet_done),
    .release_pending(release_pending_reg)
);
