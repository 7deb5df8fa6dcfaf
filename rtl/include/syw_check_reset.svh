// The design state is random until its first reset edge, so a checker keeps
// its own state in reset and checks nothing before that edge. Inside a
// checker rst_n is the design reset gated with that condition.
logic reset_seen;
initial reset_seen = 1'b0;
always @(posedge clk) begin
  if (!design_rst_n) reset_seen <= 1'b1;
end
wire rst_n = design_rst_n && reset_seen;
