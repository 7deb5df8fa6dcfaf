`include "syw_defs.vh"

module syw_xbar_progress #(
    parameter int BOUND = 16,
    parameter int MAX_CHARS = 3,
    parameter int TRAFFIC = 0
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
  localparam int NM = N_LINKS + 2;
  localparam int CW = 9;
  localparam int WAIT_W = $clog2(BOUND + 1);

  // traffic mixes: every kind with every request bounded, no distribution
  // request, every kind with only the distribution requests bounded
  localparam int TRAFFIC_ALL = 0;
  localparam int TRAFFIC_POSTED = 1;
  localparam int TRAFFIC_DIST_BOUND = 2;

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
      else if (wait_count[i] != BOUND[WAIT_W-1:0]) wait_count[i] <= wait_count[i] + 1'b1;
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
      else if (dir_wait_count[o] != BOUND[WAIT_W-1:0]) dir_wait_count[o] <= dir_wait_count[o] + 1'b1;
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

  // every held request is granted within BOUND cycles
  for (genvar i = 0; i < NI; i++) begin : g_bound
    wire exempt = TRAFFIC == TRAFFIC_DIST_BOUND && !multi_prev[i];
    a_granted_in_bound :
    assert property (@(posedge clk) !rst_n || exempt || wait_count[i] < BOUND);
  end
  for (genvar o = 0; o < NO; o++) begin : g_dir_bound
    a_dir_granted_in_bound :
    assert property (@(posedge clk) !rst_n || TRAFFIC == TRAFFIC_DIST_BOUND || dir_wait_count[o] < BOUND);
  end

endmodule
