`include "syw_defs.vh"

module syw_tun_rx_engine_check #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire design_rst_n,
    input wire init_done,
    input wire pick_any,
    input wire [N_LINKS+1:0] pick_grant,
    input wire [N_LINKS+1:0] busy,
    input wire [N_LINKS+1:0] waiting,
    input wire [5:0] stage_valid,
    input wire [29:0] stage_queue,
    input wire [10*(N_LINKS+2)-1:0] queue_res,
    input wire ctx_ren,
    input wire [4:0] ctx_raddr,
    input wire ctx_wen,
    input wire [4:0] ctx_waddr,
    input wire s3_valid,
    input wire [4:0] s3_queue,
    input wire s3_head,
    input wire [2:0] visit_state,
    input wire [5:0] visit_room,
    input wire visit_walk,
    input wire visit_data,
    input wire crossing,
    input wire move,
    input wire current_done,
    input wire [6:0] current_pos,
    input wire [6:0] current_count,
    input wire [3:0] chunk,
    input wire pair_fits,
    input wire paired,
    input wire [4:0] size,
    input wire finish_now,
    input wire succ_read,
    input wire still_open,
    input wire [4:0] stored_src,
    input wire [9:0] stored_next,
    input wire [N_LINKS:0] ctx_open,
    input wire [10*(N_LINKS+1)-1:0] ctx_res,
    input wire s5_valid,
    input wire s5_head,
    input wire [4:0] s5_queue,
    input wire [4:0] head_chunk,
    input wire stall,
    input wire lost,
    input wire active_head,
    input wire [4:0] active_queue,
    input wire active_move,
    input wire data_busy,
    input wire data_read,
    input wire release_valid,
    input wire s6_valid,
    input wire desc_ren,
    input wire [9:0] desc_raddr
);

  `include "syw_check_reset.svh"

  localparam int N_Q = N_LINKS + 2;
  localparam [2:0] L_IDLE = `SYW_LANE_IDLE;
  localparam [2:0] L_SEND = `SYW_LANE_SEND;

  // one visit per queue in flight, and busy says which
  logic [N_Q-1:0] in_flight;
  always_comb begin
    in_flight = '0;
    for (int s = 0; s <= 5; s++) begin
      if (stage_valid[s]) in_flight[stage_queue[5*s+:5]] = 1'b1;
    end
  end

  a_busy_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) busy == in_flight);

  a_pick_free :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      pick_grant
  ) && (pick_grant & busy) == '0 && pick_any == (pick_grant != '0));

  generate
    for (genvar a = 0; a <= 5; a++) begin : g_stage
      for (genvar b = a + 1; b <= 5; b++) begin : g_other
        a_one_visit :
        assert property (@(posedge clk) disable iff (!rst_n)
          stage_valid[a] && stage_valid[b] |-> stage_queue[5*a+:5] != stage_queue[5*b+:5]);
      end
    end
  endgenerate

  // register file: never read before written, never read while its write is due
  logic [31:0] written;
  always_ff @(posedge clk) begin
    if (!rst_n) written <= '0;
    else if (ctx_wen) written[ctx_waddr] <= 1'b1;
  end

  a_ctx_written :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_ren |-> written[ctx_raddr]);

  a_ctx_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_ren |-> !(ctx_wen && ctx_waddr == ctx_raddr));

  // decision
  a_head_visit_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_valid && s3_head |-> visit_state == L_IDLE || visit_state == L_SEND);

  a_visit_lane_active :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid && !s3_head |-> visit_state != L_IDLE);

  // room sampled at the pick only grows, so a data visit always has room
  a_room_for_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_valid && !s3_head && visit_data && !current_done |-> visit_room >= {2'd0, chunk});

  a_chunk_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_valid && move |-> chunk != 4'd0 && chunk <= 4'd8 && {3'd0, chunk} <= current_count - current_pos);

  // chunks stay aligned, a deleted address byte is only the first of a cell
  a_chunk_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_valid && move |-> current_pos[2:1] == 2'd0 &&
      (!current_pos[0] || current_pos == 7'd1));

  // a second chunk only for queues 25 and 26, from a chunk boundary of the same cell word and cell
  a_pair_fast_only :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid && paired |-> s3_queue >= 5'(N_LINKS));

  a_pair_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_valid && paired |-> current_pos[2:0] == 3'd0 && chunk == 4'd8 && size > 5'd8 && size <= 5'd16);

  a_pair_in_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_valid && move |-> {1'b0, current_pos[4:0]} + {1'b0, size} <= 6'd32);

  a_move_in_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_valid && move |-> {2'd0, size} <= current_count - current_pos && (paired || size == {1'b0, chunk}));

  a_room_for_move :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid && move |-> visit_room >= {1'b0, size});

  a_head_pair_fast_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    s5_valid && s5_head && head_chunk > 5'd8 |-> s5_queue >= 5'(N_LINKS) && head_chunk <= 5'd16);

  a_one_release :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> !(crossing && finish_now));

  // a cell is left only for a committed successor
  wire [4:0] src_index = stored_src - 5'd1;
  wire next_open = ctx_open[src_index] && ctx_res[10*src_index+:10] == stored_next;

  a_committed_successor :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid && crossing |-> !next_open);

  a_checked_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_valid && succ_read |-> stored_src != 5'd0 && stored_src <= 5'(N_LINKS + 1));

  // the writer holds a read back for at most two cycles
  a_reads_yield :
  assert property (@(posedge clk) disable iff (!rst_n) !(data_read && data_busy) && (!lost || active_move));

  a_retry_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) stall && lost |=> !lost);

  a_nothing_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !pick_any && !release_valid && busy == '0);

  a_release_in_visit :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> s6_valid);

  // a head is read only once the queue's reserve has moved past it
  a_head_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_ren && active_head |-> desc_raddr != queue_res[10*active_queue+:10]);

  a_waiting_not_picked :
  assert property (@(posedge clk) disable iff (!rst_n) (pick_grant & waiting) == '0);

  // cover points
  c_writer_takes_ram :
  cover property (@(posedge clk) disable iff (!rst_n) lost && !active_head);
  c_writer_takes_head_read :
  cover property (@(posedge clk) disable iff (!rst_n) lost && active_head);
  c_writer_takes_retry :
  cover property (@(posedge clk) disable iff (!rst_n) stall && lost);
  c_refused_successor :
  cover property (@(posedge clk) disable iff (!rst_n) s3_valid && succ_read && still_open);
  c_queue_waits :
  cover property (@(posedge clk) disable iff (!rst_n) waiting != '0);
  c_spill_walk_crossing :
  cover property (@(posedge clk) disable iff (!rst_n) s3_valid && visit_walk && crossing);
  c_spill_walk_end :
  cover property (@(posedge clk) disable iff (!rst_n) s3_valid && visit_walk && finish_now);
  c_crossing_with_data :
  cover property (@(posedge clk) disable iff (!rst_n) s3_valid && crossing && move);
  c_pair_full :
  cover property (@(posedge clk) disable iff (!rst_n) s3_valid && paired && size == 5'd16);
  c_pair_crossing :
  cover property (@(posedge clk) disable iff (!rst_n) s3_valid && paired && crossing);
  c_pair_to_cell_end :
  cover property (@(posedge clk) disable iff (!rst_n)
    s3_valid && paired && {2'd0, size} == current_count - current_pos && !finish_now);
  c_pair_end :
  cover property (@(posedge clk) disable iff (!rst_n) s3_valid && paired && finish_now);
  c_pair_head :
  cover property (@(posedge clk) disable iff (!rst_n) s5_valid && s5_head && head_chunk > 5'd8);
  c_pair_short_of_room :
  cover property (@(posedge clk) disable iff (!rst_n) s3_valid && move && pair_fits && !paired);
  // a visit held for the cell RAM with every earlier stage busy; s5 and the
  // held visit are never valid together
  c_every_stage_busy :
  cover property (@(posedge clk) disable iff (!rst_n) &stage_valid[4:0]);

endmodule

bind syw_tun_rx_engine syw_tun_rx_engine_check #(
    .N_LINKS(N_LINKS)
) u_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .init_done(init_done),
    .pick_any(pick_any),
    .pick_grant(pick_grant),
    .busy(busy_reg),
    .waiting(waiting_reg),
    .stage_valid({
      s5_valid_reg, retry_valid_reg, s4_valid_reg, s3_valid_reg, s2_valid_reg, s1_valid_reg
    }),
    .stage_queue({
      s5_queue, retry_item_reg[4:0], s4_item_reg[4:0], s3_queue_reg, s2_queue_reg, s1_queue_reg
    }),
    .queue_res(queue_res),
    .ctx_ren(ctx_ren),
    .ctx_raddr(ctx_raddr),
    .ctx_wen(ctx_wen_reg),
    .ctx_waddr(ctx_waddr_reg),
    .s3_valid(s3_valid_reg),
    .s3_queue(s3_queue_reg),
    .s3_head(s3_head_reg),
    .visit_state(visit_state),
    .visit_room(visit_room),
    .visit_walk(visit_walk),
    .visit_data(visit_data),
    .crossing(crossing),
    .move(move),
    .current_done(current_done),
    .current_pos(current_pos),
    .current_count(current_count),
    .chunk(chunk),
    .pair_fits(pair_fits),
    .paired(paired),
    .size(size),
    .finish_now(finish_now),
    .succ_read(succ_read),
    .still_open(still_open),
    .stored_src(stored_src),
    .stored_next(stored_next),
    .ctx_open(ctx_open),
    .ctx_res(ctx_res),
    .s5_valid(s5_valid_reg),
    .s5_head(s5_head),
    .s5_queue(s5_queue),
    .head_chunk(head_chunk),
    .stall(stall),
    .lost(lost),
    .active_head(active_head),
    .active_queue(active_queue),
    .active_move(active[I_MOVE]),
    .data_busy(data_busy),
    .data_read(data_read),
    .release_valid(release_valid),
    .s6_valid(s6_valid_reg),
    .desc_ren(desc_ren),
    .desc_raddr(desc_raddr)
);
