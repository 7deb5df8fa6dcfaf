module syw_tun_rx_pick #(
    parameter N = 26
) (
    input wire clk,
    input wire rst_n,

    input  wire [N-1:0] req,
    input  wire         enable,
    output reg  [N-1:0] grant,
    output reg  [  4:0] index,
    output wire         any
);

  reg [4:0] next_reg;
  reg [N-1:0] upper;
  integer i;

  // round robin: the requester after the last winner comes first
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      upper[i] = req[i] && i >= next_reg;
    end
    index = 5'd0;
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (req[i]) begin
        index = i[4:0];
      end
    end
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (upper[i]) begin
        index = i[4:0];
      end
    end
    grant = {N{1'b0}};
    if (enable && req != {N{1'b0}}) begin
      grant[index] = 1'b1;
    end
  end

  assign any = enable && req != {N{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      next_reg <= 5'd0;
    end else if (any) begin
      next_reg <= (index == N - 1) ? 5'd0 : index + 5'd1;
    end
  end

endmodule
