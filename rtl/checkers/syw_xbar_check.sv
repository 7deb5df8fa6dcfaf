module syw_xbar_check #(
    parameter int N_LINKS = 24
) (
    input logic clk,
    input logic design_rst_n,

    input logic [                N_LINKS+1:0] in_req_valid,
    input logic [(N_LINKS+2)*(N_LINKS+2)-1:0] in_req_mask,
    input logic [                N_LINKS+1:0] in_req_multi,
    input logic [                N_LINKS+1:0] in_grant,
    input logic [                N_LINKS+1:0] s_in_valid,
    input logic [          9*(N_LINKS+2)-1:0] s_in_data,
    input logic [                N_LINKS+1:0] s_in_ready,
    input logic [                  N_LINKS:0] dir_req_valid,
    input logic [                  N_LINKS:0] dir_grant,
    input logic [                  N_LINKS:0] s_dir_valid,
    input logic [          9*(N_LINKS+1)-1:0] s_dir_data,
    input logic [                  N_LINKS:0] s_dir_ready,
    input logic [                  N_LINKS:0] m_out_valid,
    input logic [          9*(N_LINKS+1)-1:0] m_out_data,
    input logic [                  N_LINKS:0] m_out_ready,
    input logic [                  N_LINKS:0] out_running,
    input logic [                  N_LINKS:0] m_lane_valid,
    input logic [          9*(N_LINKS+1)-1:0] m_lane_data,
    input logic [                  N_LINKS:0] m_lane_ready,

    input logic [(N_LINKS+1)*(N_LINKS+3)-1:0] owner,
    input logic [(N_LINKS+1)*(N_LINKS+3)-1:0] offer_reg,
    input logic [                N_LINKS+1:0] busy_reg,
    input logic [                  N_LINKS:0] out_idle,
    input logic [                  N_LINKS:0] lane_own_reg,
    input logic [                  N_LINKS:0] lane_can_take,
    input logic [                  N_LINKS:0] out_accept,
    input logic                               resv_fire,
    input logic [                N_LINKS+1:0] resv_input_reg,
    input logic [                N_LINKS+1:0] dist_take
);

  `include "syw_check_reset.svh"

  localparam int NI = N_LINKS + 2;
  localparam int NO = N_LINKS + 1;
  localparam int NR = N_LINKS + 3;
  localparam int NM = N_LINKS + 2;
  localparam int CW = 9;

  // Every check reads checker flops only: q is the cycle just ended and qq
  // the one before. Verilator samples design nets at a clock edge
  // inconsistently between the two sides of |=> and inside $past, so the
  // checks are written on these copies instead.
  logic [NI-1:0] in_req_valid_q, in_req_valid_qq;
  logic [NI-1:0] in_grant_q;
  logic [NI-1:0] s_in_valid_q, s_in_valid_qq;
  logic [NI-1:0] s_in_ready_q, s_in_ready_qq;
  logic [CW*NI-1:0] s_in_data_q, s_in_data_qq;
  logic [NO-1:0] dir_req_valid_q, dir_req_valid_qq;
  logic [NO-1:0] dir_grant_q;
  logic [NO-1:0] s_dir_valid_q, s_dir_valid_qq;
  logic [NO-1:0] s_dir_ready_q, s_dir_ready_qq;
  logic [CW*NO-1:0] s_dir_data_q, s_dir_data_qq;
  logic [NO-1:0] m_out_valid_q, m_out_valid_qq;
  logic [NO-1:0] m_out_ready_q, m_out_ready_qq;
  logic [CW*NO-1:0] m_out_data_q, m_out_data_qq;
  logic [NO-1:0] out_running_q, out_running_qq;
  logic [NO-1:0] m_lane_valid_q, m_lane_valid_qq;
  logic [NO-1:0] m_lane_ready_q, m_lane_ready_qq;
  logic [CW*NO-1:0] m_lane_data_q, m_lane_data_qq;
  logic [NO*NR-1:0] owner_q, owner_qq;
  logic [NO*NR-1:0] offer_q;
  logic [NI*NM-1:0] in_req_mask_q;
  logic [NI-1:0] in_req_multi_q;
  logic [NO-1:0] out_idle_q;
  logic [NI-1:0] busy_q, busy_qq;
  logic [NO-1:0] lane_own_q;
  logic [NO-1:0] lane_can_take_q;
  logic [NO-1:0] out_accept_q;
  logic [NI-1:0] resv_input_q, resv_input_qq;
  logic [NI-1:0] dist_take_q, dist_take_qq;
  logic rst_n_q, rst_n_qq;

  always_ff @(posedge clk) begin
    in_req_valid_q   <= in_req_valid;
    in_req_valid_qq  <= in_req_valid_q;
    in_grant_q       <= in_grant;
    s_in_valid_q     <= s_in_valid;
    s_in_valid_qq    <= s_in_valid_q;
    s_in_ready_q     <= s_in_ready;
    s_in_ready_qq    <= s_in_ready_q;
    s_in_data_q      <= s_in_data;
    s_in_data_qq     <= s_in_data_q;
    dir_req_valid_q  <= dir_req_valid;
    dir_req_valid_qq <= dir_req_valid_q;
    dir_grant_q      <= dir_grant;
    s_dir_valid_q    <= s_dir_valid;
    s_dir_valid_qq   <= s_dir_valid_q;
    s_dir_ready_q    <= s_dir_ready;
    s_dir_ready_qq   <= s_dir_ready_q;
    s_dir_data_q     <= s_dir_data;
    s_dir_data_qq    <= s_dir_data_q;
    m_out_valid_q    <= m_out_valid;
    m_out_valid_qq   <= m_out_valid_q;
    m_out_ready_q    <= m_out_ready;
    m_out_ready_qq   <= m_out_ready_q;
    m_out_data_q     <= m_out_data;
    m_out_data_qq    <= m_out_data_q;
    out_running_q    <= out_running;
    out_running_qq   <= out_running_q;
    m_lane_valid_q   <= m_lane_valid;
    m_lane_valid_qq  <= m_lane_valid_q;
    m_lane_ready_q   <= m_lane_ready;
    m_lane_ready_qq  <= m_lane_ready_q;
    m_lane_data_q    <= m_lane_data;
    m_lane_data_qq   <= m_lane_data_q;
    owner_q          <= owner;
    owner_qq         <= owner_q;
    offer_q          <= offer_reg;
    in_req_mask_q    <= in_req_mask;
    in_req_multi_q   <= in_req_multi;
    out_idle_q       <= out_idle;
    busy_q           <= busy_reg;
    busy_qq          <= busy_q;
    lane_own_q       <= lane_own_reg;
    lane_can_take_q  <= lane_can_take;
    out_accept_q     <= out_accept;
    resv_input_q     <= resv_input_reg & {NI{resv_fire}};
    resv_input_qq    <= resv_input_q;
    dist_take_q      <= dist_take;
    dist_take_qq     <= dist_take_q;
    rst_n_q          <= rst_n;
    rst_n_qq         <= rst_n_q;
  end

  wire checking = rst_n && rst_n_q && rst_n_qq;
  wire [NI-1:0] in_xfer_q = s_in_valid_q & s_in_ready_q;
  wire [NO-1:0] dir_xfer_q = s_dir_valid_q & s_dir_ready_q;
  wire [NO-1:0] dir_xfer_qq = s_dir_valid_qq & s_dir_ready_qq;
  wire [NI-1:0] in_xfer_qq = s_in_valid_qq & s_in_ready_qq;

  // outputs owned by each input
  logic [NO-1:0] owned_by_q[NI];
  always_comb begin
    for (int i = 0; i < NI; i++) begin
      for (int o = 0; o < NO; o++) begin
        owned_by_q[i][o] = owner_q[NR*o+i];
      end
    end
  end

  for (genvar i = 0; i < NI; i++) begin : g_in
    // stream rule and grants
    a_in_hold :
    assert property (@(posedge clk) disable iff (!checking)
      !(s_in_valid_qq[i] && !s_in_ready_qq[i]) ||
      (s_in_valid_q[i] && s_in_data_q[CW*i+:CW] == s_in_data_qq[CW*i+:CW]));
    a_in_xfer_granted :
    assert property (@(posedge clk) disable iff (!checking) !in_xfer_q[i] || busy_q[i]);
    a_grant_requested :
    assert property (@(posedge clk) disable iff (!checking)
      !in_grant_q[i] || (in_req_valid_qq[i] && !busy_qq[i]));

    // a distribution packet takes all its running members in one grant
    a_dist_whole :
    assert property (@(posedge clk) disable iff (!checking)
      !resv_input_qq[i] || owned_by_q[i] == dist_take_qq[NO-1:0]);
    if (i < NO) begin : g_lane
      a_dist_lane :
      assert property (@(posedge clk) disable iff (!checking)
        !resv_input_qq[i] || lane_own_q[i] == dist_take_qq[NI-1]);
      a_lane_atomic :
      assert property (@(posedge clk) disable iff (!checking)
        !(in_xfer_q[i] && lane_own_q[i]) || lane_can_take_q[i]);
    end
    for (genvar o = 0; o < NO; o++) begin : g_atomic
      a_owner_busy :
      assert property (@(posedge clk) disable iff (!checking) !owned_by_q[i][o] || busy_q[i]);
      a_all_take :
      assert property (@(posedge clk) disable iff (!checking) !(in_xfer_q[i] && owned_by_q[i][o]) || out_accept_q[o]);
    end
  end

  for (genvar o = 0; o < NO; o++) begin : g_out
    logic [NR-1:0] ends_qq;
    always_comb begin
      for (int r = 0; r < NI; r++) ends_qq[r] = s_in_data_qq[CW*r+CW-1];
      ends_qq[NR-1] = s_dir_data_qq[CW*o+CW-1];
    end
    wire [NR-1:0] owner_now = owner_q[NR*o+:NR];
    wire [NR-1:0] owner_before = owner_qq[NR*o+:NR];
    wire [NR-1:0] xfer_now = {dir_xfer_q[o], in_xfer_q};
    wire end_before = |(owner_before &{dir_xfer_qq[o], in_xfer_qq} & ends_qq);

    // stream rule, an output whose port stops may drop its character
    a_dir_hold :
    assert property (@(posedge clk) disable iff (!checking)
      !(s_dir_valid_qq[o] && !s_dir_ready_qq[o]) ||
      (s_dir_valid_q[o] && s_dir_data_q[CW*o+:CW] == s_dir_data_qq[CW*o+:CW]));
    a_out_hold :
    assert property (@(posedge clk) disable iff (!checking)
      !(m_out_valid_qq[o] && !m_out_ready_qq[o] && out_running_qq[o]) ||
      (m_out_valid_q[o] && m_out_data_q[CW*o+:CW] == m_out_data_qq[CW*o+:CW]));
    a_lane_hold :
    assert property (@(posedge clk) disable iff (!checking)
      !(m_lane_valid_qq[o] && !m_lane_ready_qq[o]) ||
      (m_lane_valid_q[o] && m_lane_data_q[CW*o+:CW] == m_lane_data_qq[CW*o+:CW]));

    // ownership
    a_one_owner :
    assert property (@(posedge clk) disable iff (!checking) $onehot0(owner_now));
    // an offer goes to one requester, from an output without owner
    a_offer_free :
    assert property (@(posedge clk) disable iff (!checking) $onehot0(
        offer_q[NR*o+:NR]
    ) && (!(|offer_q[NR*o+:NR]) || !(|owner_now)));
    a_owner_kept :
    assert property (@(posedge clk) disable iff (!checking)
      !((|owner_before) && !end_before) || owner_now == owner_before);
    a_owner_released :
    assert property (@(posedge clk) disable iff (!checking) !end_before || !(|owner_now));
    a_grant_running :
    assert property (@(posedge clk) disable iff (!checking)
      (|owner_before) || out_running_qq[o] || !(|owner_now));
    a_accept_owned :
    assert property (@(posedge clk) disable iff (!checking) !out_accept_q[o] || $onehot(
        owner_now & xfer_now
    ));
    a_dir_xfer_owned :
    assert property (@(posedge clk) disable iff (!checking) !dir_xfer_q[o] || owner_now[NR-1]);
    a_dir_grant_requested :
    assert property (@(posedge clk) disable iff (!checking)
      !dir_grant_q[o] || (dir_req_valid_qq[o] && !owner_before[NR-1]));
  end


  // cover points
  logic [NO-1:0] stopped_owned_q;
  logic [NI-1:0] multicast_stopped_q;
  always_comb begin
    for (int o = 0; o < NO; o++) begin
      stopped_owned_q[o] = |owner_q[NR*o+:NR] && !out_running_q[o];
    end
    for (int i = 0; i < NI; i++) begin
      multicast_stopped_q[i] = $countones(owned_by_q[i]) > 1 && |(owned_by_q[i] & ~out_running_q);
    end
  end

  c_output_stop_mid_packet :
  cover property (@(posedge clk) disable iff (!checking) |stopped_owned_q);
  c_multicast_disconnect :
  cover property (@(posedge clk) disable iff (!checking) |multicast_stopped_q);
  c_reset_mid_traffic :
  cover property (@(posedge clk) reset_seen && rst_n_q && !rst_n && |busy_q);
  // properties proved in formal/progress
  // the bounds hold at N_LINKS = 2 with every output, lane and the tunnel
  // running and ready, sources that never stall and packets of at most
  // three characters. The checks run only while all of that has held since
  // reset, so at other sizes and under backpressure they stay silent.
  localparam int FORMAL_BOUND_POSTED = 23;
  localparam int FORMAL_BOUND_MIXED = 78;
  localparam int FORMAL_BOUND_DIST = 36;
  localparam int FORMAL_CHARS = 3;

  wire [NI-1:0] formal_multi = syw_xbar.in_req_multi;
  wire formal_tunnel = syw_xbar.tunnel_running;
  logic [NI-1:0][1:0] formal_sent;
  logic [NO-1:0][1:0] formal_dir_sent;
  logic [NI-1:0] formal_sending;
  logic [NO-1:0] formal_dir_sending;
  logic [NI-1:0][6:0] formal_wait;
  logic [NO-1:0][6:0] formal_dir_wait;
  logic formal_dist_seen;
  logic formal_long;
  logic formal_held;

  always_comb begin
    formal_long = 1'b0;
    for (int i = 0; i < NI; i++) begin
      if (formal_sending[i] && !s_in_valid[i]) formal_long = 1'b1;
      if (s_in_valid[i] && s_in_ready[i] && formal_sent[i] == 2'(FORMAL_CHARS - 1) && !s_in_data[CW*i+CW-1])
        formal_long = 1'b1;
    end
    for (int o = 0; o < NO; o++) begin
      if (formal_dir_sending[o] && !s_dir_valid[o]) formal_long = 1'b1;
      if (s_dir_valid[o] && s_dir_ready[o] && formal_dir_sent[o] == 2'(FORMAL_CHARS - 1) &&
          !s_dir_data[CW*o+CW-1])
        formal_long = 1'b1;
    end
  end
  wire formal_env = N_LINKS == 2 && (&out_running) && (&m_out_ready) && (&m_lane_ready) && formal_tunnel &&
      !formal_long;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NI; i++) begin
      if (!rst_n || (s_in_valid[i] && s_in_ready[i] && s_in_data[CW*i+CW-1])) begin
        formal_sending[i] <= 1'b0;
        formal_sent[i] <= 2'd0;
      end else begin
        if (in_grant[i]) formal_sending[i] <= 1'b1;
        if (s_in_valid[i] && s_in_ready[i]) formal_sent[i] <= formal_sent[i] + 2'd1;
      end
      if (!rst_n || !in_req_valid[i] || in_grant[i]) formal_wait[i] <= 7'd0;
      else if (formal_wait[i] != 7'h7f) formal_wait[i] <= formal_wait[i] + 7'd1;
    end
    for (int o = 0; o < NO; o++) begin
      if (!rst_n || (s_dir_valid[o] && s_dir_ready[o] && s_dir_data[CW*o+CW-1])) begin
        formal_dir_sending[o] <= 1'b0;
        formal_dir_sent[o] <= 2'd0;
      end else begin
        if (dir_grant[o]) formal_dir_sending[o] <= 1'b1;
        if (s_dir_valid[o] && s_dir_ready[o]) formal_dir_sent[o] <= formal_dir_sent[o] + 2'd1;
      end
      if (!rst_n || !dir_req_valid[o] || dir_grant[o]) formal_dir_wait[o] <= 7'd0;
      else if (formal_dir_wait[o] != 7'h7f) formal_dir_wait[o] <= formal_dir_wait[o] + 7'd1;
    end
    if (!rst_n) formal_dist_seen <= 1'b0;
    else if (|(in_req_valid & formal_multi)) formal_dist_seen <= 1'b1;
    formal_held <= !rst_n || (formal_held && formal_env);
  end

  wire [6:0] formal_posted_bound = formal_dist_seen ? 7'(FORMAL_BOUND_MIXED) : 7'(FORMAL_BOUND_POSTED);

  for (genvar i = 0; i < NI; i++) begin : g_formal_progress
    a_formal_posted_bound :
    assert property (@(posedge clk) disable iff (!checking)
      !formal_held || !(in_req_valid[i] && !formal_multi[i]) || formal_wait[i] < formal_posted_bound);
    a_formal_dist_bound :
    assert property (@(posedge clk) disable iff (!checking)
      !formal_held || !(in_req_valid[i] && formal_multi[i]) || formal_wait[i] < 7'(FORMAL_BOUND_DIST));
  end
  for (genvar o = 0; o < NO; o++) begin : g_formal_direct
    a_formal_direct_bound :
    assert property (@(posedge clk) disable iff (!checking)
      !formal_held || formal_dir_wait[o] < formal_posted_bound);
  end

  // an output taken by a distribution grant owes the offer stage its next
  // free cycle, rebuilt here from the ports
  logic [NO-1:0] owed, owed_q;
  logic [NO-1:0] free_q, waiting_q;
  logic [NO-1:0] free_qq, waiting_qq;
  always_comb begin
    for (int o = 0; o < NO; o++) begin
      free_q[o] = out_idle_q[o] && out_running_q[o] && !(|offer_q[NR*o+:NR]);
      waiting_q[o] = dir_req_valid_q[o];
      for (int i = 0; i < NI; i++) begin
        logic offered_elsewhere;
        offered_elsewhere = 1'b0;
        for (int k = 0; k < NO; k++) offered_elsewhere |= offer_q[NR*k+i];
        waiting_q[o] |= in_req_valid_q[i] && !busy_q[i] && !in_req_multi_q[i] &&
            in_req_mask_q[NM*i+o] && !offered_elsewhere;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      owed <= '0;
    end else begin
      owed <= dist_take_q[NO-1:0] | (owed & ~free_q);
    end
    owed_q     <= owed;
    free_qq    <= free_q;
    waiting_qq <= waiting_q;
  end

  for (genvar o = 0; o < NO; o++) begin : g_turn
    a_turn_not_held :
    assert property (@(posedge clk) disable iff (!checking) !(owed[o] && dist_take_q[o]));
    a_turn_offered :
    assert property (@(posedge clk) disable iff (!checking)
      !(owed_q[o] && free_qq[o] && waiting_qq[o]) || (|offer_q[NR*o+:NR]));
  end

endmodule

bind syw_xbar syw_xbar_check #(
    .N_LINKS(N_LINKS)
) u_xbar_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .in_req_valid(in_req_valid),
    .in_req_mask(in_req_mask),
    .in_req_multi(in_req_multi),
    .in_grant(in_grant),
    .s_in_valid(s_in_valid),
    .s_in_data(s_in_data),
    .s_in_ready(s_in_ready),
    .dir_req_valid(dir_req_valid),
    .dir_grant(dir_grant),
    .s_dir_valid(s_dir_valid),
    .s_dir_data(s_dir_data),
    .s_dir_ready(s_dir_ready),
    .m_out_valid(m_out_valid),
    .m_out_data(m_out_data),
    .m_out_ready(m_out_ready),
    .out_running(out_running),
    .m_lane_valid(m_lane_valid),
    .m_lane_data(m_lane_data),
    .m_lane_ready(m_lane_ready),
    .owner(owner),
    .offer_reg(offer_reg),
    .busy_reg(busy_reg),
    .out_idle(out_idle),
    .lane_own_reg(lane_own_reg),
    .lane_can_take(lane_can_take),
    .out_accept(out_accept),
    .resv_fire(resv_fire),
    .resv_input_reg(resv_input_reg),
    .dist_take(dist_take)
);
