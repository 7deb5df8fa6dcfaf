`include "syw_defs.vh"

module syw_xbar #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // regular inputs 1 to N_LINKS+2, input N_LINKS+2 is the tunnel's queue
    input  wire [                N_LINKS+1:0] in_req_valid,
    input  wire [(N_LINKS+2)*(N_LINKS+2)-1:0] in_req_mask,
    input  wire [                N_LINKS+1:0] in_req_multi,
    output wire [                N_LINKS+1:0] in_grant,
    input  wire [                N_LINKS+1:0] s_in_valid,
    input  wire [`SYW_CHAR_W*(N_LINKS+2)-1:0] s_in_data,
    output wire [                N_LINKS+1:0] s_in_ready,

    // tunnel direct lanes, one per output 1 to N_LINKS+1
    input  wire [                  N_LINKS:0] dir_req_valid,
    output wire [                  N_LINKS:0] dir_grant,
    input  wire [                  N_LINKS:0] s_dir_valid,
    input  wire [`SYW_CHAR_W*(N_LINKS+1)-1:0] s_dir_data,
    output wire [                  N_LINKS:0] s_dir_ready,

    // outputs 1 to N_LINKS+1
    output wire [                  N_LINKS:0] m_out_valid,
    output wire [`SYW_CHAR_W*(N_LINKS+1)-1:0] m_out_data,
    input  wire [                  N_LINKS:0] m_out_ready,
    input  wire [                  N_LINKS:0] out_running,

    // output N_LINKS+2: one lane per input 1 to N_LINKS+1 into the tunnel transmitter
    output wire [                  N_LINKS:0] m_lane_valid,
    output wire [`SYW_CHAR_W*(N_LINKS+1)-1:0] m_lane_data,
    input  wire [                  N_LINKS:0] m_lane_ready,
    input  wire                               tunnel_running,

    // events per output 1 to N_LINKS+2
    output wire [`SYW_EV_OUT_W*(N_LINKS+2)-1:0] evt
);

  // NI regular inputs, NO character outputs, NR requesters per output
  // (the regular inputs, then the output's direct lane), NM mask bits
  localparam NI = N_LINKS + 2;
  localparam NO = N_LINKS + 1;
  localparam NR = N_LINKS + 3;
  localparam NM = N_LINKS + 2;
  localparam LANE = NM - 1;
  localparam CW = `SYW_CHAR_W;
  localparam EW = `SYW_EV_OUT_W;

  genvar g;
  genvar h;
  integer i;

  // bit k of the result is the or of x[k-1:0]
  function [NR-1:0] any_below;
    input [NR-1:0] x;
    reg [NR-1:0] acc;
    integer step;
    begin
      acc = x << 1;
      for (step = 1; step < NR; step = step * 2) acc = acc | (acc << step);
      any_below = acc;
    end
  endfunction

  // registered state
  reg  [   NI-1:0] busy_reg;
  reg  [   NI-1:0] busy_next;
  reg  [   NI-1:0] grant_reg;
  reg  [   NI-1:0] grant_next;
  reg  [   NO-1:0] dir_grant_reg;
  reg  [   NO-1:0] dir_grant_next;
  reg  [   NO-1:0] lane_own_reg;
  reg  [   NO-1:0] lane_own_next;
  reg              resv_valid_reg;
  reg              resv_valid_next;
  reg  [   NI-1:0] resv_input_reg;
  reg  [   NI-1:0] resv_input_next;
  reg  [   NM-1:0] resv_mask_reg;
  reg  [   NM-1:0] resv_mask_next;
  reg  [   NM-1:0] removed_reg;
  reg  [   NM-1:0] removed_next;
  reg  [   NO-1:0] turn_reg;
  reg  [   NO-1:0] turn_next;
  reg              first_reg;
  reg  [NO*NR-1:0] offer_reg;
  reg  [NO*NR-1:0] prio_reg;

  // output unit views
  wire [NO*NR-1:0] owner;
  wire [   NO-1:0] out_idle;
  wire [   NO-1:0] out_can_take;
  wire [   NO-1:0] lane_can_take;
  wire [   NO-1:0] evt_drain;
  wire [   NO-1:0] out_accept;
  wire [   NO-1:0] offer_pending;
  wire [   NI-1:0] in_offered;
  wire [NO*NR-1:0] prio_next;

  // masks with the lane bit of the tunnel queue cleared, which has no lane
  wire [NI*NM-1:0] req_mask;
  generate
    for (g = 0; g < NI; g = g + 1) begin : g_mask
      if (g == NI - 1) begin : g_queue
        // the tunnel queue has no lane, so its port 26 bit is dropped
        /* verilator lint_off UNUSEDSIGNAL */
        wire unused_lane_bit = in_req_mask[NM*g+LANE];
        /* verilator lint_on UNUSEDSIGNAL */
        assign req_mask[NM*g+:NM] = {1'b0, in_req_mask[NM*g+:NM-1]};
      end else begin : g_link
        assign req_mask[NM*g+:NM] = in_req_mask[NM*g+:NM];
      end
    end
  endgenerate

  wire [NI-1:0] req_open = in_req_valid & ~busy_reg;
  wire [NI-1:0] req_post = req_open & ~in_req_multi;
  wire [NI-1:0] req_dist = req_open & in_req_multi;
  wire [NM-1:0] port_running = {tunnel_running, out_running};

  // inputs owning their tunnel lane
  wire [NI-1:0] lane_owned = {1'b0, lane_own_reg};
  wire [NI-1:0] lane_ready = {1'b1, lane_can_take};

  // input ready: every owned output and lane can take the character, and a
  // busy input that owns nothing is read and discarded
  wire [NI-1:0] in_ready;
  generate
    for (h = 0; h < NI; h = h + 1) begin : g_ready
      wire [NO-1:0] owned;
      for (g = 0; g < NO; g = g + 1) begin : g_owned
        assign owned[g] = owner[NR*g+h];
      end
      assign in_ready[h] = busy_reg[h] && (!lane_owned[h] || lane_ready[h]) && (&(~owned | out_can_take));
    end
  endgenerate

  assign s_in_ready = in_ready;

  wire [NI-1:0] in_xfer = s_in_valid & in_ready;
  wire [NI-1:0] in_end;
  generate
    for (h = 0; h < NI; h = h + 1) begin : g_end
      assign in_end[h] = in_xfer[h] && s_in_data[CW*h+CW-1];
    end
  endgenerate

  // distribution reservation, one at a time
  wire [NI-1:0] resv_pick;
  wire          resv_open = !resv_valid_reg;

  syw_rr_arb #(
      .N(NI)
  ) u_resv_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(req_dist & {NI{resv_open}}),
      .advance(resv_open),
      .grant(resv_pick)
  );

  wire [NM-1:0] pick_mask;
  wire [NM-1:0] live_mask;
  generate
    for (g = 0; g < NM; g = g + 1) begin : g_resv_mask
      wire [NI-1:0] column;
      for (h = 0; h < NI; h = h + 1) begin : g_column
        assign column[h] = req_mask[NM*h+g];
      end
      assign pick_mask[g] = |(resv_pick & column);
      assign live_mask[g] = |(resv_input_reg & column);
    end
  endgenerate

  // a reservation lapses when its request changes or drops
  wire resv_live = resv_valid_reg && (|(resv_input_reg & req_dist)) && (live_mask == resv_mask_reg);

  // held members are idle, and a member whose port stopped is removed
  wire [NM-1:0] member_ready = ~resv_mask_reg | ~port_running | {1'b1, out_idle & ~offer_pending & ~turn_reg};
  wire resv_fire = resv_live && (&member_ready);
  wire [NM-1:0] dist_take = {NM{resv_fire}} & resv_mask_reg & port_running;

  // Arbitration takes two cycles. Each open output offers itself to one
  // requester (offer stage), and in the next cycle every input keeps one of
  // its offers if its request still stands (keep stage). The grant pulse
  // follows the keep stage, so the request that decides a grant carries the
  // start window of the grant cycle.
  //
  // An output taken by a distribution grant owes the offer stage its next
  // free cycle (turn_reg). Until that cycle has passed, a reservation does
  // not hold it, to avoid distribution packets taking it back to back while
  // a unicast, group-adaptive or direct lane request waits.
  wire [NO-1:0] reserved = {NO{resv_valid_reg}} & resv_mask_reg[NO-1:0] & ~turn_reg;
  wire [NO-1:0] out_open = out_idle & out_running & ~reserved & ~offer_pending;
  wire [NO*NR-1:0] offer_next;
  wire [NO*NR-1:0] final_grant;
  wire [NI*NM-1:0] offer;
  wire [NI*NM-1:0] keep;

  generate
    for (g = 0; g < NO; g = g + 1) begin : g_pending
      assign offer_pending[g] = |offer_reg[NR*g+:NR];
    end
    for (h = 0; h < NI; h = h + 1) begin : g_offered
      wire [NO-1:0] column;
      for (g = 0; g < NO; g = g + 1) begin : g_column
        assign column[g] = offer_reg[NR*g+h];
      end
      assign in_offered[h] = |column;
    end
  endgenerate

  // offer stage, round-robin per output with the priority set above the last
  // kept requester
  generate
    for (g = 0; g < NO; g = g + 1) begin : g_arb
      wire [NR-1:0] arb_req;
      for (h = 0; h < NI; h = h + 1) begin : g_req
        assign arb_req[h] = out_open[g] && req_post[h] && !in_offered[h] && req_mask[NM*h+g];
      end
      assign arb_req[NR-1] = out_open[g] && dir_req_valid[g];

      wire [NR-1:0] prio = prio_reg[NR*g+:NR];
      wire [NR-1:0] req_high = arb_req & prio;
      wire [NR-1:0] pick_high = req_high & ~any_below(req_high);
      wire [NR-1:0] pick_low = arb_req & ~any_below(arb_req);
      assign offer_next[NR*g+:NR] = (|req_high) ? pick_high : pick_low;

      // keep stage: an offer counts while its request stands in this cycle
      wire [NR-1:0] offered = offer_reg[NR*g+:NR];
      for (h = 0; h < NI; h = h + 1) begin : g_final
        assign final_grant[NR*g+h] = offered[h] && keep[NM*h+g];
      end
      assign final_grant[NR*g+NR-1] = offered[NR-1] && dir_req_valid[g] && out_running[g];

      // every offer moves the priority, kept or not, so group-adaptive inputs
      // that keep other outputs cannot take every offer of this one
      assign prio_next[NR*g+:NR] = (|offered) ? any_below(offered) : prio;
    end
  endgenerate

  // several offers to one input: its rotating priority keeps one
  generate
    for (h = 0; h < NI; h = h + 1) begin : g_keep
      for (g = 0; g < NO; g = g + 1) begin : g_offer
        assign offer[NM*h+g] = offer_reg[NR*g+h] && req_post[h] && req_mask[NM*h+g] && out_running[g];
      end
      if (h < NO) begin : g_has_lane
        assign offer[NM*h+LANE] = req_post[h] && req_mask[NM*h+LANE] && tunnel_running;
      end else begin : g_no_lane
        assign offer[NM*h+LANE] = 1'b0;
      end

      syw_rr_arb #(
          .N(NM)
      ) u_keep (
          .clk(clk),
          .rst_n(rst_n),
          .req(offer[NM*h+:NM]),
          .advance(1'b1),
          .grant(keep[NM*h+:NM])
      );
    end
  endgenerate

  // grants and ownership
  always @* begin
    for (i = 0; i < NI; i = i + 1) begin
      grant_next[i] = (|keep[NM*i+:NM]) || (resv_fire && resv_input_reg[i]);
      busy_next[i]  = grant_next[i] || (busy_reg[i] && !in_end[i]);
    end
    for (i = 0; i < NO; i = i + 1) begin
      dir_grant_next[i] = final_grant[NR*i+NR-1];
      lane_own_next[i] = keep[NM*i+LANE] || (resv_fire && resv_input_reg[i] && dist_take[LANE]) ||
          (lane_own_reg[i] && !in_end[i]);
    end

    resv_valid_next = resv_valid_reg;
    resv_input_next = resv_input_reg;
    resv_mask_next  = resv_mask_reg;
    if (resv_open) begin
      resv_valid_next = |resv_pick;
      resv_input_next = resv_pick;
      resv_mask_next  = pick_mask;
    end else if (!resv_live || resv_fire) begin
      resv_valid_next = 1'b0;
    end

    removed_next = {NM{resv_fire}} & resv_mask_reg & ~port_running;
    turn_next = dist_take[NO-1:0] | (turn_reg & ~out_open);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg       <= {NI{1'b0}};
      grant_reg      <= {NI{1'b0}};
      dir_grant_reg  <= {NO{1'b0}};
      lane_own_reg   <= {NO{1'b0}};
      resv_valid_reg <= 1'b0;
      resv_input_reg <= {NI{1'b0}};
      resv_mask_reg  <= {NM{1'b0}};
      removed_reg    <= {NM{1'b0}};
      first_reg      <= 1'b1;
      offer_reg      <= {NO * NR{1'b0}};
      prio_reg       <= {NO * NR{1'b1}};
      turn_reg       <= {NO{1'b0}};
    end else begin
      busy_reg       <= busy_next;
      grant_reg      <= grant_next;
      dir_grant_reg  <= dir_grant_next;
      lane_own_reg   <= lane_own_next;
      resv_valid_reg <= resv_valid_next;
      resv_input_reg <= resv_input_next;
      resv_mask_reg  <= resv_mask_next;
      removed_reg    <= removed_next;
      first_reg      <= 1'b0;
      offer_reg      <= offer_next;
      prio_reg       <= prio_next;
      turn_reg       <= turn_next;
    end
  end

  assign in_grant  = grant_reg;
  assign dir_grant = dir_grant_reg;

  // output units
  generate
    for (g = 0; g < NO; g = g + 1) begin : g_out
      wire [NR-1:0] take_grant = final_grant[NR*g+:NR] |
          ({{(NR - NI) {1'b0}}, {NI{dist_take[g]}} & resv_input_reg});
      wire dir_ready = owner[NR*g+NR-1] && out_can_take[g];
      wire [NR-1:0] xfer = {s_dir_valid[g] && dir_ready, in_xfer};

      assign s_dir_ready[g] = dir_ready;
      assign out_accept[g]  = |(owner[NR*g+:NR] & xfer);

      syw_xbar_out #(
          .NR(NR)
      ) u_out (
          .clk(clk),
          .rst_n(rst_n),
          .grant(take_grant),
          .owner(owner[NR*g+:NR]),
          .idle(out_idle[g]),
          .can_take(out_can_take[g]),
          .accept(out_accept[g]),
          .s_data({s_dir_data[CW*g+:CW], s_in_data}),
          .running(out_running[g]),
          .eep_load(first_reg && out_running[g] && (g < N_LINKS)),
          .m_valid(m_out_valid[g]),
          .m_data(m_out_data[CW*g+:CW]),
          .m_ready(m_out_ready[g]),
          .evt_drain(evt_drain[g])
      );

      assign evt[EW*g+`SYW_EV_OUT_DRAIN] = evt_drain[g];
      assign evt[EW*g+`SYW_EV_OUT_MCAST_REMOVED] = removed_reg[g];
    end
  endgenerate

  assign evt[EW*LANE+`SYW_EV_OUT_DRAIN] = 1'b0;
  assign evt[EW*LANE+`SYW_EV_OUT_MCAST_REMOVED] = removed_reg[LANE];

  // tunnel lanes
  generate
    for (g = 0; g < NO; g = g + 1) begin : g_lane
      syw_xbar_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .push(in_xfer[g] && lane_own_reg[g]),
          .push_data(s_in_data[CW*g+:CW]),
          .can_take(lane_can_take[g]),
          .m_valid(m_lane_valid[g]),
          .m_data(m_lane_data[CW*g+:CW]),
          .m_ready(m_lane_ready[g])
      );
    end
  endgenerate

endmodule
