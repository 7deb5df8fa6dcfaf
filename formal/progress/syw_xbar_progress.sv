`include "syw_defs.vh"

module syw_xbar_progress #(
    parameter int MAX_CHARS = 3,
    parameter int TRAFFIC   = 0
) (
    input logic clk,

    input logic [ 3:0] in_req_valid,
    input logic [15:0] in_req_mask,
    input logic [ 3:0] in_req_multi,
    input logic [35:0] s_in_data,
    input logic [ 2:0] dir_req_valid,
    input logic [26:0] s_dir_data
);

  localparam int N_LINKS = 2;
  localparam int NI = N_LINKS + 2;
  localparam int NO = N_LINKS + 1;
  localparam int NR = N_LINKS + 3;
  localparam int NM = N_LINKS + 2;
  localparam int CW = 9;

  // traffic mixes: every kind with every request bounded, no distribution
  // request, every kind with only the distribution requests bounded
  localparam int TRAFFIC_ALL = 0;
  localparam int TRAFFIC_POSTED = 1;
  localparam int TRAFFIC_DIST_BOUND = 2;

  // A reservation waits at most HOLD_MAX cycles for its members. A free
  // output that a reservation holds is offered again at most OUT_HELD cycles
  // later, so two offer stages of an output are at most OFFER_GAP apart.
  // Every offer moves the output's priority past the offered requester, and
  // a request waits for at most NR - 1 offers to others.
  localparam int HOLD_MAX = 2 * MAX_CHARS + 1;
  localparam int OUT_HELD = TRAFFIC == TRAFFIC_POSTED ? 0 : HOLD_MAX + MAX_CHARS + 1;
  localparam int OFFER_GAP = MAX_CHARS + 2 + OUT_HELD;
  localparam int POSTED_LIMIT = (NR - 1) * OFFER_GAP + OUT_HELD + 2;
  localparam int DIST_PERIOD = HOLD_MAX + 2;
  localparam int DIST_LIMIT = NI * DIST_PERIOD - 1;
  localparam int WAIT_W = $clog2((POSTED_LIMIT > DIST_LIMIT ? POSTED_LIMIT : DIST_LIMIT) + 2);
  localparam logic [WAIT_W-1:0] WAIT_MAX = WAIT_W'(POSTED_LIMIT + 1);

  logic        rst_n;
  logic [ 3:0] in_grant;
  logic [ 3:0] s_in_ready;
  logic [ 2:0] dir_grant;
  logic [ 2:0] s_dir_ready;
  logic [ 2:0] m_out_valid;
  logic [26:0] m_out_data;
  logic [ 2:0] m_lane_valid;
  logic [26:0] m_lane_data;
  logic [ 7:0] evt;

  // outputs, lanes and the tunnel run and are ready, every source always
  // has its next character
  syw_xbar #(
      .N_LINKS(N_LINKS)
  ) u_xbar (
      .clk(clk),
      .rst_n(rst_n),
      .in_req_valid(in_req_valid),
      .in_req_mask(in_req_mask),
      .in_req_multi(in_req_multi),
      .in_grant(in_grant),
      .s_in_valid({NI{1'b1}}),
      .s_in_data(s_in_data),
      .s_in_ready(s_in_ready),
      .dir_req_valid(dir_req_valid),
      .dir_grant(dir_grant),
      .s_dir_valid({NO{1'b1}}),
      .s_dir_data(s_dir_data),
      .s_dir_ready(s_dir_ready),
      .m_out_valid(m_out_valid),
      .m_out_data(m_out_data),
      .m_out_ready({NO{1'b1}}),
      .out_running({NO{1'b1}}),
      .m_lane_valid(m_lane_valid),
      .m_lane_data(m_lane_data),
      .m_lane_ready({NO{1'b1}}),
      .tunnel_running(1'b1),
      .evt(evt)
  );

  // reset in the first cycle only
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  // request history and packets in flight per source
  logic [NI-1:0] req_prev;
  logic [NI*NM-1:0] mask_prev;
  logic [NI-1:0] multi_prev;
  logic [NI-1:0] grant_prev;
  logic [NI-1:0] sending;
  logic [NO-1:0] dir_prev;
  logic [NO-1:0] dir_grant_prev;
  logic [NO-1:0] dir_sending;
  logic [NI-1:0][1:0] sent;
  logic [NO-1:0][1:0] dir_sent;
  logic [NI-1:0][WAIT_W-1:0] wait_count;
  logic [NO-1:0][WAIT_W-1:0] dir_wait_count;

  wire [NI-1:0] in_xfer = s_in_ready;
  wire [NO-1:0] dir_xfer = s_dir_ready;

  always_ff @(posedge clk) begin
    req_prev <= in_req_valid;
    mask_prev <= in_req_mask;
    multi_prev <= in_req_multi;
    grant_prev <= in_grant;
    dir_prev <= dir_req_valid;
    dir_grant_prev <= dir_grant;
    for (int i = 0; i < NI; i++) begin
      if (!rst_n || (in_xfer[i] && s_in_data[CW*i+CW-1])) begin
        sending[i] <= 1'b0;
        sent[i] <= 2'd0;
      end else begin
        if (in_grant[i]) sending[i] <= 1'b1;
        if (in_xfer[i]) sent[i] <= sent[i] + 2'd1;
      end
      if (!rst_n || !in_req_valid[i] || in_grant[i]) wait_count[i] <= '0;
      else if (wait_count[i] != WAIT_MAX) wait_count[i] <= wait_count[i] + 1'b1;
    end
    for (int o = 0; o < NO; o++) begin
      if (!rst_n || (dir_xfer[o] && s_dir_data[CW*o+CW-1])) begin
        dir_sending[o] <= 1'b0;
        dir_sent[o] <= 2'd0;
      end else begin
        if (dir_grant[o]) dir_sending[o] <= 1'b1;
        if (dir_xfer[o]) dir_sent[o] <= dir_sent[o] + 2'd1;
      end
      if (!rst_n || !dir_req_valid[o] || dir_grant[o]) dir_wait_count[o] <= '0;
      else if (dir_wait_count[o] != WAIT_MAX) dir_wait_count[o] <= dir_wait_count[o] + 1'b1;
    end
  end

  // sources: a request is raised only between packets, held with its mask
  // until the grant pulse and dropped after it, a packet has at most
  // MAX_CHARS characters, every request names at least one output
  for (genvar i = 0; i < NI; i++) begin : g_source
    wire [NM-1:0] mask = in_req_mask[NM*i+:NM];
    always_comb begin
      if (rst_n) begin
        if (in_req_valid[i]) begin
          assume (!sending[i]);
          if (TRAFFIC == TRAFFIC_POSTED) assume (!in_req_multi[i]);
          assume (|mask[NO-1:0] || (i < NO && mask[NM-1] && !in_req_multi[i]));
        end
        if (!init && req_prev[i] && !grant_prev[i]) begin
          assume (in_req_valid[i]);
          assume (mask == mask_prev[NM*i+:NM] && in_req_multi[i] == multi_prev[i]);
        end
        if (!init && grant_prev[i]) assume (!in_req_valid[i]);
        if (sent[i] == MAX_CHARS - 1) assume (s_in_data[CW*i+CW-1]);
      end
    end
  end
  for (genvar o = 0; o < NO; o++) begin : g_direct
    always_comb begin
      if (rst_n) begin
        if (dir_req_valid[o]) assume (!dir_sending[o]);
        if (!init && dir_prev[o] && !dir_grant_prev[o]) assume (dir_req_valid[o]);
        if (!init && dir_grant_prev[o]) assume (!dir_req_valid[o]);
        if (dir_sent[o] == MAX_CHARS - 1) assume (s_dir_data[CW*o+CW-1]);
      end
    end
  end

  // design state for the ranking
  wire [NO-1:0] open_now = u_xbar.out_open;
  wire [NO*NR-1:0] offer_now = u_xbar.offer_reg;
  wire [NO*NR-1:0] prio_now = u_xbar.prio_reg;
  wire [NO*NR-1:0] owner_now = u_xbar.owner;
  wire [NO-1:0] turn_now = u_xbar.turn_reg;
  wire [NI-1:0] busy_now = u_xbar.busy_reg;
  wire [NI-1:0] offered_now = u_xbar.in_offered;
  wire resv_valid = u_xbar.resv_valid_reg;
  wire [NM-1:0] resv_mask = u_xbar.resv_mask_reg;
  wire [NI-1:0] resv_input = u_xbar.resv_input_reg;
  wire [NI-1:0] resv_prio = u_xbar.u_resv_arb.mask_reg;

  // requesters served before r in a rotation that starts at the lowest set bit
  function automatic logic [7:0] ahead(input logic [NR-1:0] first, input int width, input int r);
    logic [7:0] count;
    count = '0;
    for (int k = 0; k < width; k++) begin
      if (first[r] && k < r && first[k]) count = count + 8'd1;
      if (!first[r] && first[k]) count = count + 8'd1;
    end
    if (!first[r]) count = count + 8'(r);
    return count;
  endfunction

  // priority set above a one-hot winner
  function automatic logic [NR-1:0] above(input logic [NR-1:0] winner);
    logic [NR-1:0] mask;
    mask = '0;
    for (int k = 0; k < NR; k++) if (winner[k]) mask = '1 << (k + 1);
    return mask;
  endfunction

  // reservation age and cycles since each output was open
  logic [4:0] resv_age;
  logic [NO-1:0][4:0] since_open;
  always_ff @(posedge clk) begin
    if (!rst_n || !resv_valid) resv_age <= '0;
    else if (resv_age != 5'd31) resv_age <= resv_age + 5'd1;
    for (int o = 0; o < NO; o++) begin
      if (!rst_n || open_now[o]) since_open[o] <= '0;
      else if (since_open[o] != 5'd31) since_open[o] <= since_open[o] + 5'd1;
    end
  end

  // cycles until an output is ready for a reservation
  logic [NO-1:0][7:0] member_left;
  logic [7:0] member_most;
  logic [7:0] fire_left;
  always_comb begin
    member_most = '0;
    fire_left   = '0;
    for (int o = 0; o < NO; o++) begin
      if (member_left[o] > member_most) member_most = member_left[o];
      if (resv_mask[o] && member_left[o] > fire_left) fire_left = member_left[o];
    end
  end

  // The bounds are proved by k-induction. Every waiting request carries a
  // ranking, its wait so far plus an upper bound of the cycles still to come,
  // which never exceeds the limit. The invariants below make it inductive.
  for (genvar o = 0; o < NO; o++) begin : g_rank
    wire [NR-1:0] own = owner_now[NR*o+:NR];
    wire [NR-1:0] offer = offer_now[NR*o+:NR];
    wire [NR-1:0] prio = prio_now[NR*o+:NR];
    wire owned = |own;
    wire pending = |offer;
    wire dist_owned = owned && turn_now[o];
    wire [NR-1:0] first = pending ? above(offer) : prio;
    logic [7:0] chars;
    logic [7:0] open_left;

    always_comb begin
      chars = '0;
      for (int k = 0; k < NI; k++) if (own[k]) chars = 8'(sent[k]);
      if (own[NR-1]) chars = 8'(dir_sent[o]);

      if (dist_owned) member_left[o] = 8'(2 * MAX_CHARS + 2) - chars;
      else if (owned) member_left[o] = 8'(MAX_CHARS) - chars;
      else if (pending) member_left[o] = 8'(MAX_CHARS + 1);
      else if (turn_now[o]) member_left[o] = 8'(MAX_CHARS + 2);
      else member_left[o] = '0;

      if (open_now[o]) open_left = '0;
      else if (pending) open_left = 8'(MAX_CHARS + 1 + OUT_HELD);
      else if (dist_owned) open_left = 8'(MAX_CHARS) - chars;
      else if (owned) open_left = 8'(MAX_CHARS + OUT_HELD) - chars;
      else open_left = fire_left + 8'(MAX_CHARS + 1);
    end

    always_comb begin
      if (rst_n) begin
        // one owner, one offer, priority above the last offer
        a_owner_one : assert ((own & (own - 1'b1)) == 0);
        a_offer_one : assert ((offer & (offer - 1'b1)) == 0 && !(pending && owned));
        a_prio_suffix : assert ((NR'(prio << 1) & ~prio) == 0);
        a_posted_prio : assert (!owned || turn_now[o] || prio == above(own));
        a_turn_idle : assert (!turn_now[o] || !pending);
        a_dir_owner : assert (own[NR-1] == (dir_sending[o] || dir_grant[o]));

        // outputs never stall
        a_out_flow :
        assert (!u_xbar.g_out[o].u_out.tail_valid_reg && !u_xbar.g_out[o].u_out.drain_reg);
        a_lane_flow : assert (!u_xbar.g_lane[o].u_lane.tail_valid_reg);

        // a distribution packet in its first cycle was the last reservation
        if (dist_owned && chars == 0) begin
          a_dist_first : assert (!resv_valid && resv_prio == NI'(above(own)));
        end

        // reservation and offer stage timing
        if (resv_valid && resv_mask[o])
          a_member_ready : assert (8'(resv_age) + member_left[o] <= 8'(HOLD_MAX));
        a_offer_gap : assert (8'(since_open[o]) + open_left <= 8'(OFFER_GAP - 1));
      end
    end

    // ranking of the unicast, group-adaptive and direct lane requests
    for (genvar i = 0; i < NI; i++) begin : g_input
      wire waiting = in_req_valid[i] && !busy_now[i] && !in_req_multi[i] && in_req_mask[NM*i+o] && !offered_now[i];
      wire [7:0] rank = 8'(wait_count[i]) + open_left + ahead(first, NR, i) * 8'(OFFER_GAP) + 8'd2;
      always_comb begin
        if (rst_n) begin
          a_owner_busy : assert (!own[i] || busy_now[i]);
          if (waiting) a_input_rank : assert (rank <= 8'(POSTED_LIMIT));
        end
      end
    end
    wire dir_waiting = dir_req_valid[o] && !own[NR-1] && !offer[NR-1];
    wire [7:0] dir_rank = 8'(dir_wait_count[o]) + open_left + ahead(
        first, NR, NR - 1
    ) * 8'(OFFER_GAP) + 8'd2;
    always_comb begin
      if (rst_n) begin
        if (dir_waiting) a_dir_rank : assert (dir_rank <= 8'(POSTED_LIMIT));
        if (dir_req_valid[o] && offer[NR-1])
          a_dir_offered : assert (8'(dir_wait_count[o]) < 8'(POSTED_LIMIT));
      end
    end
  end

  // ranking of the distribution requests
  for (genvar i = 0; i < NI; i++) begin : g_dist_rank
    wire dist_waiting = in_req_valid[i] && in_req_multi[i] && !busy_now[i];
    wire [7:0] turns = ahead(NR'(resv_prio), NI, i);
    logic [7:0] dist_left;
    always_comb begin
      if (resv_valid && resv_input[i]) dist_left = fire_left + 8'd1;
      else if (resv_valid) dist_left = fire_left + (turns + 8'd1) * 8'(DIST_PERIOD) + 8'd1;
      else if (member_most > 8'(MAX_CHARS + 2))
        dist_left = member_most + turns * 8'(DIST_PERIOD) + 8'd1;
      else dist_left = 8'(MAX_CHARS + 2) + turns * 8'(DIST_PERIOD) + 8'd1;

      if (rst_n) begin
        a_busy_sending : assert (busy_now[i] == (sending[i] || in_grant[i]));
        a_sent_short : assert (sent[i] < 2'(MAX_CHARS));
        a_req_idle : assert (!in_req_valid[i] || !busy_now[i] || in_grant[i]);
        if (in_req_valid[i] && offered_now[i] && !busy_now[i]) begin
          a_input_offered : assert (8'(wait_count[i]) < 8'(POSTED_LIMIT));
        end
        if (dist_waiting) a_dist_rank : assert (8'(wait_count[i]) + dist_left <= 8'(DIST_LIMIT));
      end
    end
  end
  for (genvar o = 0; o < NO; o++) begin : g_dir_sent
    always_comb if (rst_n) a_dir_sent_short : assert (dir_sent[o] < 2'(MAX_CHARS));
  end
  always_comb begin
    if (rst_n) begin
      a_resv_one :
      assert ((resv_input & (resv_input - 1'b1)) == 0 && (!resv_valid || resv_input != 0));
      a_resv_live : assert (!resv_valid || u_xbar.resv_live);
      a_resv_prio : assert (!resv_valid || resv_prio == NI'(above(NR'(resv_input))));
      a_resv_prio_suffix : assert ((NI'(resv_prio << 1) & ~resv_prio) == 0);
    end
  end

  // every request is granted within the limit of its kind
  for (genvar i = 0; i < NI; i++) begin : g_bound
    wire exempt = TRAFFIC == TRAFFIC_DIST_BOUND && !multi_prev[i];
    wire [WAIT_W-1:0] limit = multi_prev[i] ? WAIT_W'(DIST_LIMIT) : WAIT_W'(POSTED_LIMIT);
    a_granted_in_bound :
    assert property (@(posedge clk) !rst_n || exempt || wait_count[i] <= limit);
  end
  for (genvar o = 0; o < NO; o++) begin : g_dir_bound
    a_dir_granted_in_bound :
    assert property (@(posedge clk) !rst_n || TRAFFIC == TRAFFIC_DIST_BOUND || dir_wait_count[o] <= WAIT_W'(POSTED_LIMIT));
  end

endmodule
