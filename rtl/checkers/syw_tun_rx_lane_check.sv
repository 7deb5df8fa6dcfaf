`include "syw_defs.vh"

module syw_tun_rx_lane_check #(
    parameter N_LINKS = 24,
    parameter DEPTH   = 16,
    parameter ROUTED  = 0
) (
    input wire clk,
    input wire design_rst_n,
    input wire [2:0] state,
    input wire [5:0] count,
    input wire end_pending,
    input wire ahead,
    input wire [5:0] ahead_count,
    input wire ahead_end,
    input wire to_ahead,
    input wire head_ready,
    input wire take_end,
    input wire [4:0] tail,
    input wire head_load,
    input wire fill,
    input wire [4:0] fill_count,
    input wire [DEPTH-1:0] ring_enable,
    input wire finish,
    input wire take_byte,
    input wire out_grant,
    input wire [N_LINKS+1:0] out_mask,
    input wire out_multi
);

  `include "syw_check_reset.svh"

  localparam [2:0] L_IDLE = `SYW_LANE_IDLE;
  localparam [2:0] L_LAST = `SYW_LANE_LAST;
  localparam [2:0] L_SEND = `SYW_LANE_SEND;
  localparam [2:0] L_DISCARD = `SYW_LANE_DISCARD;

  initial begin
    if (DEPTH != 16 && DEPTH != 32) $fatal(1, "lane depth must be 16 or 32");
  end

  wire loading = state != L_IDLE && state != L_DISCARD || state == L_IDLE && head_load;

  // byte ring
  a_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 6'(DEPTH));

  a_fill_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill && (loading || to_ahead) |-> {1'b0, count} + {1'b0, ahead_count} + {2'd0, fill_count} <= 7'(DEPTH));

  // two chunks a fill only into the 32-byte rings of queues 25 and 26
  a_fill_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill |-> fill_count != 5'd0 && fill_count <= (DEPTH == 32 ? 5'd16 : 5'd8));

  // enables written out from the tail, independent of the engine's shifter
  logic [DEPTH-1:0] expected_enable;
  always_comb begin
    for (int b = 0; b < DEPTH; b++) begin
      expected_enable[b] = (b - int'(tail) + DEPTH) % DEPTH < int'(fill_count);
    end
  end

  a_fill_at_tail :
  assert property (@(posedge clk) disable iff (!rst_n) fill && (loading || to_ahead) |-> ring_enable == expected_enable);

  a_fill_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) fill |-> state != L_IDLE || head_load);

  a_empty_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == L_IDLE || state == L_DISCARD |-> count == 6'd0 && !end_pending && !ahead);

  a_ahead_behind_end :
  assert property (@(posedge clk) disable iff (!rst_n) ahead |-> state == L_SEND && end_pending);

  // engine commands
  a_head_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) head_load |-> head_ready);

  a_finish_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    finish |-> (to_ahead ? !ahead_end : (state != L_IDLE || head_load) && !end_pending));

  a_no_data_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) fill |-> (to_ahead ? !ahead_end : !end_pending));

  // The route changes only when a head descriptor is loaded into an idle
  // lane, or when the next packet, whose head was loaded behind the end,
  // takes over after the end marker.
  generate
    if (ROUTED) begin : g_route
      a_route_from_head_load :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(state == L_IDLE && head_load) && !(take_end && to_ahead) |=> $stable(
          out_mask
      ) && $stable(
          out_multi
      ));
    end else begin : g_no_route
      a_no_route :
      assert property (@(posedge clk) disable iff (!rst_n) out_mask == '0 && !out_multi);
    end
  endgenerate

  // cover points
  c_fill_while_taking :
  cover property (@(posedge clk) disable iff (!rst_n) fill && loading && take_byte);
  c_grant_in_last :
  cover property (@(posedge clk) disable iff (!rst_n) state == L_LAST && out_grant);
  c_timeout_after_end :
  cover property (@(posedge clk) disable iff (!rst_n)
    state == L_LAST && !out_grant && (end_pending || finish));
  c_finish_in_discard :
  cover property (@(posedge clk) disable iff (!rst_n) state == L_DISCARD && finish);
  c_head_behind_end :
  cover property (@(posedge clk) disable iff (!rst_n) head_load && to_ahead);
  c_next_packet_ready :
  cover property (@(posedge clk) disable iff (!rst_n) take_end && ahead && ahead_count != 6'd0);
  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) count + ahead_count == 6'(DEPTH));
  c_pair_behind_end :
  cover property (@(posedge clk) disable iff (!rst_n) fill && to_ahead && fill_count > 5'd8);
  c_pair_wraps :
  cover property (@(posedge clk) disable iff (!rst_n)
    fill && fill_count > 5'd8 && int'(tail) + int'(fill_count) > DEPTH);

endmodule

bind syw_tun_rx_lane syw_tun_rx_lane_check #(
    .N_LINKS(N_LINKS),
    .DEPTH  (DEPTH),
    .ROUTED (ROUTED)
) u_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .state(state_reg),
    .count(count_reg),
    .end_pending(end_reg),
    .ahead(ahead_reg),
    .ahead_count(ahead_count_reg),
    .ahead_end(ahead_end_reg),
    .to_ahead(to_ahead),
    .head_ready(head_ready),
    .take_end(take_end),
    .tail(tail),
    .head_load(head_load),
    .fill(fill),
    .fill_count(fill_count),
    .ring_enable(ring_enable),
    .finish(finish),
    .take_byte(take_byte),
    .out_grant(out_grant),
    .out_mask(out_mask),
    .out_multi(out_multi)
);
