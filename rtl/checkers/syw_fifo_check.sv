module syw_fifo_check #(
    parameter int WIDTH = 9,
    parameter int DEPTH_LOG2 = 3
) (
    input logic                clk,
    input logic                design_rst_n,
    input logic                s_valid,
    input logic                s_ready,
    input logic                m_valid,
    input logic                m_ready,
    input logic [DEPTH_LOG2:0] count
);

  `include "syw_check_reset.svh"

  localparam logic [DEPTH_LOG2:0] DEPTH = 1 << DEPTH_LOG2;

  logic past_valid;
  always_ff @(posedge clk) past_valid <= rst_n;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // overflow and underflow
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);
  a_full_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) count == DEPTH |-> !s_ready);
  a_empty_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) count == 0 |-> !m_valid);
  a_count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> count == $past(
      count
  ) + {{DEPTH_LOG2{1'b0}}, $past(
      push
  )} - {{DEPTH_LOG2{1'b0}}, $past(
      pop
  )});

endmodule

bind syw_fifo syw_fifo_check #(
    .WIDTH(WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_fifo_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .count(count)
);
