module syw_csr_check #(
    parameter N_LINKS = 24
) (
    input wire        clk,
    input wire        design_rst_n,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [15:0] paddr,
    input wire [31:0] pwdata,
    input wire        pready,
    input wire        pslverr,
    input wire        rt_req,
    input wire        rt_ack,
    input wire        sch_write,
    input wire        pid_write,
    input wire        swap_req,
    input wire        cfg_dts_write,
    input wire        irq,
    input wire [15:0] irq_status,
    input wire [15:0] irq_enable
);

  `include "syw_check_reset.svh"

  wire setup = psel && !penable;
  wire access = psel && penable;
  wire aligned = paddr[1:0] == 2'b00;
  wire route_window = paddr[15:10] == 6'b000100 && paddr[9:2] >= 8'd32;
  wire schedule_window = paddr[15:9] == 7'b0010000;
  wire map_window = paddr[15:10] == 6'b001100;
  wire window = aligned && (route_window || schedule_window || map_window);

  // bus master
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) access && !$past(access) |-> $past(setup));

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> access);

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !pready |=> $stable(paddr) && $stable(pwrite) && $stable(pwdata));

  // slave
  a_no_ready_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !design_rst_n |-> !pready);

  a_registers_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) access && $past(setup) && !window |-> pready);

  a_window_waits :
  assert property (@(posedge clk) disable iff (!rst_n) access && $past(setup) && window |-> !pready);

  a_error_on_completion :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access && pready);

  a_window_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) access && window |-> !pslverr);

  // routing table request held to its acknowledge
  a_table_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) rt_req && !rt_ack |=> rt_req);

  a_table_request_ends :
  assert property (@(posedge clk) disable iff (!rst_n) rt_req && rt_ack |=> !rt_req);

  a_table_request_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) rt_req |-> access);

  // single-cycle pulses
  a_sch_write_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sch_write |=> !sch_write);

  a_pid_write_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pid_write |=> !pid_write);

  a_swap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req |=> !swap_req);

  a_dts_write_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_dts_write |=> !cfg_dts_write);

  // interrupt output
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));


  // cover points
  // A setup phase sampled at the reset release edge or at the edge after it
  // falls in the first cycle after reset.
  logic rst_n_q;
  logic rst_n_qq;
  always_ff @(posedge clk) begin
    rst_n_q  <= rst_n;
    rst_n_qq <= rst_n_q;
  end

  c_access_first_cycle :
  cover property (@(posedge clk) rst_n && !rst_n_qq && psel && !penable);

endmodule

bind syw_csr syw_csr_check #(
    .N_LINKS(N_LINKS)
) u_csr_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .psel(s_apb_psel),
    .penable(s_apb_penable),
    .pwrite(s_apb_pwrite),
    .paddr(s_apb_paddr),
    .pwdata(s_apb_pwdata),
    .pready(s_apb_pready),
    .pslverr(s_apb_pslverr),
    .rt_req(rt_req),
    .rt_ack(rt_ack),
    .sch_write(sch_write),
    .pid_write(pid_write),
    .swap_req(swap_req),
    .cfg_dts_write(cfg_dts_write),
    .irq(irq),
    .irq_status(irq_status_reg),
    .irq_enable(irq_enable_reg)
);
