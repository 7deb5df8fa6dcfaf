`timescale 1ns / 1ps

module syw_gate_start;

  // forces drawn from one seed for every flop below `SYW_GATE_TOP
  `include "syw_gate_start.vh"

  // A flop cell latches D on the first rising edge, and D is computed from the
  // forced outputs, so holding the force across that edge gives every flop a
  // random state. Icarus has no random register initialization, and the cell
  // models start unknown.
  initial begin
    start_force;
    $display("random start: %0d flops, seed %0d", START_FLOPS, START_SEED);

    wait (`SYW_GATE_TOP.clk === 1'b0);
    @(posedge `SYW_GATE_TOP.clk);
    if (`SYW_GATE_TOP.rst_n !== 1'b0) begin
      $display("FAIL: rst_n is %b on the edge that latches the random start", `SYW_GATE_TOP.rst_n);
      $finish;
    end
    #0.1 start_release;
  end

endmodule
