module syw_top_check #(
    parameter int N_LINKS = 24
) (
    input logic clk,
    input logic design_rst_n
);

  `include "syw_check_reset.svh"

  // cover points across units
  logic [N_LINKS-1:0] guarded_in_flight;
  for (genvar p = 1; p <= N_LINKS; p++) begin : g_port
    assign guarded_in_flight[p-1] = g_link[p].u_guard.in_pkt_reg &&
        g_link[p].u_guard.cfg_sched_en && g_link[p].u_guard.cfg_guard_en &&
        g_link[p].u_guard.synced;
  end

  c_third_code_guarded_packet :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_slot.u_timer.code_third && |guarded_in_flight);

endmodule

bind syw_top syw_top_check #(
    .N_LINKS(N_LINKS)
) u_top_check (
    .clk(clk),
    .design_rst_n(rst_n)
);
