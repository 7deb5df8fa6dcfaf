module syw_rr_arb #(
    parameter N = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant
);

  // bit k of the result is the or of x[k-1:0], built as a log-depth prefix
  function [N-1:0] any_below;
    input [N-1:0] x;
    reg [N-1:0] acc;
    integer step;
    begin
      acc = x << 1;
      for (step = 1; step < N; step = step * 2) acc = acc | (acc << step);
      any_below = acc;
    end
  endfunction

  // priority mask, set above the last winner
  reg  [N-1:0] mask_reg;
  wire [N-1:0] mask_next;

  wire [N-1:0] req_masked = req & mask_reg;
  wire [N-1:0] first_masked = req_masked & ~any_below(req_masked);
  wire [N-1:0] first_plain = req & ~any_below(req);

  assign grant = (|req_masked) ? first_masked : first_plain;
  assign mask_next = (advance && (|grant)) ? any_below(grant) : mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else begin
      mask_reg <= mask_next;
    end
  end

endmodule
