`include "syw_defs.vh"

module syw_slot_div #(
    parameter NUM_W = 40,
    parameter DEN_W = 7
) (
    input wire clk,
    input wire rst_n,

    input  wire             start,
    input  wire [NUM_W-1:0] dividend,
    input  wire [DEN_W-1:0] divisor,
    output wire             done,
    output wire [NUM_W-1:0] quotient
);

  localparam CNT_W = 7;
  localparam [CNT_W-1:0] STEPS = NUM_W;

  reg              busy_reg;
  reg              busy_next;
  reg              done_reg;
  reg              done_next;
  reg  [CNT_W-1:0] step_reg;
  reg  [CNT_W-1:0] step_next;
  reg  [NUM_W-1:0] num_reg;
  reg  [NUM_W-1:0] num_next;
  reg  [DEN_W-1:0] den_reg;
  reg  [DEN_W-1:0] den_next;
  reg  [DEN_W-1:0] rem_reg;
  reg  [DEN_W-1:0] rem_next;

  // one quotient bit a cycle, shifted in where the dividend bit left
  wire [  DEN_W:0] trial = {rem_reg, num_reg[NUM_W-1]};
  wire             fits = trial >= {1'b0, den_reg};
  wire [DEN_W-1:0] trial_sub = trial[DEN_W-1:0] - den_reg;

  always @* begin
    busy_next = busy_reg;
    done_next = 1'b0;
    step_next = step_reg;
    num_next  = num_reg;
    den_next  = den_reg;
    rem_next  = rem_reg;

    if (start) begin
      busy_next = 1'b1;
      step_next = STEPS;
      num_next  = dividend;
      den_next  = divisor;
      rem_next  = {DEN_W{1'b0}};
    end else if (busy_reg) begin
      num_next  = {num_reg[NUM_W-2:0], fits};
      rem_next  = fits ? trial_sub : trial[DEN_W-1:0];
      step_next = step_reg - 1'b1;
      if (step_reg == 1) begin
        busy_next = 1'b0;
        done_next = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
      step_reg <= {CNT_W{1'b0}};
      num_reg  <= {NUM_W{1'b0}};
      den_reg  <= {DEN_W{1'b0}};
      rem_reg  <= {DEN_W{1'b0}};
    end else begin
      busy_reg <= busy_next;
      done_reg <= done_next;
      step_reg <= step_next;
      num_reg  <= num_next;
      den_reg  <= den_next;
      rem_reg  <= rem_next;
    end
  end

  assign done = done_reg;
  assign quotient = num_reg;

endmodule
