`include "syw_defs.vh"

module syw_xbar_formal (
    input logic clk,

    input logic [ 3:0] in_req_valid,
    input logic [15:0] in_req_mask,
    input logic [ 3:0] in_req_multi,
    input logic [ 3:0] s_in_valid,
    input logic [35:0] s_in_data,
    input logic [ 2:0] dir_req_valid,
    input logic [ 2:0] s_dir_valid,
    input logic [26:0] s_dir_data,
    input logic [ 2:0] m_out_ready,
    input logic [ 2:0] out_running,
    input logic [ 2:0] m_lane_ready,
    input logic        tunnel_running
);

  localparam int N_LINKS = 2;
  localparam int NI = N_LINKS + 2;
  localparam int NO = N_LINKS + 1;
  localparam int NR = N_LINKS + 3;
  localparam int CW = 9;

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

  syw_xbar #(
      .N_LINKS(N_LINKS)
  ) u_xbar (
      .clk(clk),
      .rst_n(rst_n),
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
      .tunnel_running(tunnel_running),
      .evt(evt)
  );

  // reset in the first cycle only
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  // design state under proof
  wire  [NO*NR-1:0] owner = u_xbar.owner;
  wire  [   NI-1:0] busy = u_xbar.busy_reg;
  wire  [   NO-1:0] lane_own = u_xbar.lane_own_reg;
  wire  [   NI-1:0] resv_input = u_xbar.resv_input_reg;
  wire  [   NI-1:0] in_xfer = s_in_valid & s_in_ready;
  wire  [   NO-1:0] dir_xfer = s_dir_valid & s_dir_ready;

  // previous cycle
  logic             checking;
  logic [NO*NR-1:0] owner_prev;
  logic [   NO-1:0] end_prev;
  logic [   NI-1:0] dist_req_prev;
  logic [NI*NI-1:0] members_prev;
  logic [   NI-1:0] s_in_valid_prev;
  logic [   NI-1:0] s_in_ready_prev;
  logic [CW*NI-1:0] s_in_data_prev;
  logic [   NO-1:0] s_dir_valid_prev;
  logic [   NO-1:0] s_dir_ready_prev;
  logic [CW*NO-1:0] s_dir_data_prev;
  logic [   NO-1:0] out_end;
  logic [   NI-1:0] req_prev;
  logic [   NO-1:0] dir_req_prev;

  always_comb begin
    for (int o = 0; o < NO; o++) begin
      out_end[o] = 1'b0;
      for (int i = 0; i < NI; i++) begin
        out_end[o] = out_end[o] || (owner[NR*o+i] && in_xfer[i] && s_in_data[CW*i+CW-1]);
      end
      out_end[o] = out_end[o] || (owner[NR*o+NR-1] && dir_xfer[o] && s_dir_data[CW*o+CW-1]);
    end
  end

  always_ff @(posedge clk) begin
    checking         <= rst_n;
    req_prev         <= in_req_valid;
    dir_req_prev     <= dir_req_valid;
    owner_prev       <= owner;
    end_prev         <= out_end;
    dist_req_prev    <= in_req_valid & in_req_multi;
    members_prev     <= in_req_mask & {NI{tunnel_running, out_running}};
    s_in_valid_prev  <= s_in_valid;
    s_in_ready_prev  <= s_in_ready;
    s_in_data_prev   <= s_in_data;
    s_dir_valid_prev <= s_dir_valid;
    s_dir_ready_prev <= s_dir_ready;
    s_dir_data_prev  <= s_dir_data;
  end

  // sources keep valid and data until the transfer
  for (genvar i = 0; i < NI; i++) begin : g_in_env
    always_comb begin
      if (checking && rst_n && s_in_valid_prev[i] && !s_in_ready_prev[i]) begin
        assume (s_in_valid[i] && s_in_data[CW*i+:CW] == s_in_data_prev[CW*i+:CW]);
      end
    end
  end
  for (genvar o = 0; o < NO; o++) begin : g_dir_env
    always_comb begin
      if (checking && rst_n && s_dir_valid_prev[o] && !s_dir_ready_prev[o]) begin
        assume (s_dir_valid[o] && s_dir_data[CW*o+:CW] == s_dir_data_prev[CW*o+:CW]);
      end
    end
  end

  // an output never has two owners, and keeps its owner until the end marker
  for (genvar o = 0; o < NO; o++) begin : g_owner
    wire [NR-1:0] owner_now = owner[NR*o+:NR];
    wire [NR-1:0] owner_then = owner_prev[NR*o+:NR];
    a_one_owner :
    assert property (@(posedge clk) !rst_n || (owner_now & (owner_now - 1'b1)) == 0);
    a_owner_kept :
    assert property (@(posedge clk) !rst_n || !checking || !(|owner_then) || end_prev[o] || owner_now == owner_then);
    // a pending offer is on an output without owner
    a_offer_idle :
    assert property (@(posedge clk) !rst_n || !(|u_xbar.offer_reg[NR*o+:NR]) || !(|owner_now));
    // a direct lane grant needs its request in the decision cycle
    a_dir_grant_requested :
    assert property (@(posedge clk) !rst_n || !checking || !dir_grant[o] || dir_req_prev[o]);
  end

  // a distribution packet starts only with all its running members granted
  // in the same cycle, and no input sends before its grant
  for (genvar i = 0; i < NI; i++) begin : g_dist
    logic [NO-1:0] owned;
    always_comb begin
      for (int o = 0; o < NO; o++) owned[o] = owner[NR*o+i];
    end
    wire dist_grant = checking && in_grant[i] && dist_req_prev[i];
    a_dist_whole :
    assert property (@(posedge clk) !rst_n || !dist_grant || owned == members_prev[NI*i+:NO]);
    // the decision cycle's request carries the start window of the grant cycle
    a_grant_requested :
    assert property (@(posedge clk) !rst_n || !checking || !in_grant[i] || req_prev[i]);
    a_xfer_granted :
    assert property (@(posedge clk) !rst_n || !in_xfer[i] || busy[i]);

    // induction strengthening
    a_owner_busy :
    assert property (@(posedge clk) !rst_n || !(|owned) || busy[i]);
    if (i < NO) begin : g_lane
      a_dist_lane :
      assert property (@(posedge clk) !rst_n || !dist_grant || lane_own[i] == members_prev[NI*i+NI-1]);
      a_lane_busy :
      assert property (@(posedge clk) !rst_n || !lane_own[i] || busy[i]);
    end
  end
  a_resv_onehot :
  assert property (@(posedge clk) !rst_n || (resv_input & (resv_input - 1'b1)) == 0);

endmodule
