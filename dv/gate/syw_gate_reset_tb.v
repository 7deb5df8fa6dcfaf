`timescale 1ns / 1ps
`include "syw_defs.vh"

module syw_gate_reset_tb;

  parameter N_LINKS = 4;
  localparam CW = `SYW_CHAR_W;
  localparam RESET_CYCLES = 8;
  localparam WATCH_CYCLES = 200;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.176 clk = ~clk;

  wire [N_LINKS-1:0] s_link_ready;
  wire [N_LINKS-1:0] m_link_valid;
  wire [CW*N_LINKS-1:0] m_link_data;
  wire [N_LINKS-1:0] tc_tx_tick;
  wire [`SYW_TC_VALUE_W*N_LINKS-1:0] tc_tx_value;
  wire [`SYW_TC_FLAGS_W*N_LINKS-1:0] tc_tx_flags;
  wire [3:0] s_ln_axis_tready;
  wire [31:0] m_ln0_axis_tdata;
  wire [31:0] m_ln1_axis_tdata;
  wire [31:0] m_ln2_axis_tdata;
  wire [31:0] m_ln3_axis_tdata;
  wire [3:0] m_ln0_axis_tkeep;
  wire [3:0] m_ln1_axis_tkeep;
  wire [3:0] m_ln2_axis_tkeep;
  wire [3:0] m_ln3_axis_tkeep;
  wire [3:0] m_ln_axis_tvalid;
  wire [3:0] m_ln_axis_tlast;
  wire [3:0] m_ln_axis_tuser;
  wire [63:0] m_mac_axis_tdata;
  wire [7:0] m_mac_axis_tkeep;
  wire m_mac_axis_tvalid;
  wire m_mac_axis_tlast;
  wire m_mac_axis_tuser;
  wire s_mac_axis_tready;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq;

  // idle neighbours: links running, every sink ready, nothing offered
  syw_top u_top (
      .clk(clk),
      .rst_n(rst_n),
      .s_link_valid({N_LINKS{1'b0}}),
      .s_link_data({CW * N_LINKS{1'b0}}),
      .s_link_ready(s_link_ready),
      .m_link_valid(m_link_valid),
      .m_link_data(m_link_data),
      .m_link_ready({N_LINKS{1'b1}}),
      .link_running({N_LINKS{1'b1}}),
      .link_error({N_LINKS{1'b0}}),
      .tc_rx_tick({N_LINKS{1'b0}}),
      .tc_rx_value({`SYW_TC_VALUE_W * N_LINKS{1'b0}}),
      .tc_rx_flags({`SYW_TC_FLAGS_W * N_LINKS{1'b0}}),
      .tc_tx_tick(tc_tx_tick),
      .tc_tx_value(tc_tx_value),
      .tc_tx_flags(tc_tx_flags),
      .s_ln0_axis_tdata(32'd0),
      .s_ln0_axis_tkeep(4'd0),
      .s_ln0_axis_tvalid(1'b0),
      .s_ln0_axis_tready(s_ln_axis_tready[0]),
      .s_ln0_axis_tlast(1'b0),
      .s_ln0_axis_tuser(1'b0),
      .s_ln1_axis_tdata(32'd0),
      .s_ln1_axis_tkeep(4'd0),
      .s_ln1_axis_tvalid(1'b0),
      .s_ln1_axis_tready(s_ln_axis_tready[1]),
      .s_ln1_axis_tlast(1'b0),
      .s_ln1_axis_tuser(1'b0),
      .s_ln2_axis_tdata(32'd0),
      .s_ln2_axis_tkeep(4'd0),
      .s_ln2_axis_tvalid(1'b0),
      .s_ln2_axis_tready(s_ln_axis_tready[2]),
      .s_ln2_axis_tlast(1'b0),
      .s_ln2_axis_tuser(1'b0),
      .s_ln3_axis_tdata(32'd0),
      .s_ln3_axis_tkeep(4'd0),
      .s_ln3_axis_tvalid(1'b0),
      .s_ln3_axis_tready(s_ln_axis_tready[3]),
      .s_ln3_axis_tlast(1'b0),
      .s_ln3_axis_tuser(1'b0),
      .m_ln0_axis_tdata(m_ln0_axis_tdata),
      .m_ln0_axis_tkeep(m_ln0_axis_tkeep),
      .m_ln0_axis_tvalid(m_ln_axis_tvalid[0]),
      .m_ln0_axis_tready(1'b1),
      .m_ln0_axis_tlast(m_ln_axis_tlast[0]),
      .m_ln0_axis_tuser(m_ln_axis_tuser[0]),
      .m_ln1_axis_tdata(m_ln1_axis_tdata),
      .m_ln1_axis_tkeep(m_ln1_axis_tkeep),
      .m_ln1_axis_tvalid(m_ln_axis_tvalid[1]),
      .m_ln1_axis_tready(1'b1),
      .m_ln1_axis_tlast(m_ln_axis_tlast[1]),
      .m_ln1_axis_tuser(m_ln_axis_tuser[1]),
      .m_ln2_axis_tdata(m_ln2_axis_tdata),
      .m_ln2_axis_tkeep(m_ln2_axis_tkeep),
      .m_ln2_axis_tvalid(m_ln_axis_tvalid[2]),
      .m_ln2_axis_tready(1'b1),
      .m_ln2_axis_tlast(m_ln_axis_tlast[2]),
      .m_ln2_axis_tuser(m_ln_axis_tuser[2]),
      .m_ln3_axis_tdata(m_ln3_axis_tdata),
      .m_ln3_axis_tkeep(m_ln3_axis_tkeep),
      .m_ln3_axis_tvalid(m_ln_axis_tvalid[3]),
      .m_ln3_axis_tready(1'b1),
      .m_ln3_axis_tlast(m_ln_axis_tlast[3]),
      .m_ln3_axis_tuser(m_ln_axis_tuser[3]),
      .m_mac_axis_tdata(m_mac_axis_tdata),
      .m_mac_axis_tkeep(m_mac_axis_tkeep),
      .m_mac_axis_tvalid(m_mac_axis_tvalid),
      .m_mac_axis_tready(1'b1),
      .m_mac_axis_tlast(m_mac_axis_tlast),
      .m_mac_axis_tuser(m_mac_axis_tuser),
      .s_mac_axis_tdata(64'd0),
      .s_mac_axis_tkeep(8'd0),
      .s_mac_axis_tvalid(1'b0),
      .s_mac_axis_tready(s_mac_axis_tready),
      .s_mac_axis_tlast(1'b0),
      .s_mac_axis_tuser(1'b0),
      .s_apb_psel(1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite(1'b0),
      .s_apb_paddr(16'd0),
      .s_apb_pwdata(32'd0),
      .s_apb_pstrb(4'd0),
      .s_apb_pprot(3'd0),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq)
  );

  integer errors = 0;
  integer cycle;
  integer watched_ports = 0;
  integer watched_bits = 0;

  task check;
    input [255:0] name;
    input [63:0] value;
    input [31:0] width;
    integer index;
    begin
      if (cycle == 1) begin
        $display("watching %0s, width %0d", name, width);
        watched_ports = watched_ports + 1;
        watched_bits  = watched_bits + width;
      end
      for (index = 0; index < width; index = index + 1) begin
        if (value[index] !== 1'b0 && value[index] !== 1'b1) begin
          if (errors < 50) $display("cycle %0d: %0s[%0d] is %b", cycle, name, index, value[index]);
          errors = errors + 1;
        end
      end
    end
  endtask

  // control outputs of the netlist, listed from its port declarations
  `include "syw_gate_watch.vh"

  // The RTL run dumps its registers for reset_flops.py, which lists the flops
  // of the netlist to compare at each value of flop_point.
  localparam FLOP_NAME = 200;
  reg [1:0] flop_point = 2'd0;
  integer flop_differences = 0;
  integer flop_unknown = 0;
`ifdef SYW_GATE_START
  localparam RANDOM_START = 1;
`else
  localparam RANDOM_START = 0;
`endif

  // reset_flops.py judges the flops from the lines printed here, in all runs
  task flop_check;
    input [8*FLOP_NAME-1:0] name;
    input actual;
    input expected;
    begin
      if (!RANDOM_START && actual !== 1'b0 && actual !== 1'b1) begin
        $display("cycle %0d: flop %0s unknown after reset from unknown state", cycle, name);
        flop_unknown = flop_unknown + 1;
      end else if (actual !== expected) begin
        $display("cycle %0d: flop %0s is %b, RTL %b", cycle, name, actual, expected);
        flop_differences = flop_differences + 1;
      end
    end
  endtask

  // Synthesis re-encoded the register, so its value is compared between
  // the runs by reset_flops.py rather than with the RTL.
  task flop_report;
    input [8*FLOP_NAME-1:0] name;
    input actual;
    $display("cycle %0d: flop %0s (re-encoded) is %b", cycle, name, actual);
  endtask

`ifdef SYW_GATE_RTL
  defparam u_top.N_LINKS = N_LINKS;

  initial begin
    $dumpfile(`SYW_GATE_RTL);
    $dumpvars(0, u_top);
    $dumpvars(0, flop_point);
  end

  localparam FLOP_CHECKS = 0;
  localparam FLOP_REPORTS = 0;
  localparam [8*7-1:0] MODEL = "RTL";

  task check_flops;
    begin
    end
  endtask
`else
  `include "syw_gate_flops.vh"
  localparam [8*7-1:0] MODEL = "netlist";
`endif

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #0.2 rst_n = 1'b1;
    for (cycle = 1; cycle <= WATCH_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #1.0;
      watch;
      if (cycle == 1 || cycle == WATCH_CYCLES) begin
        flop_point = flop_point + 2'd1;
        check_flops;
      end
    end
    if (watched_ports == 0 || watched_ports != WATCH_PORTS)
      $display("FAIL: %0d control outputs watched, %0d listed", watched_ports, WATCH_PORTS);
    else if (errors != 0) $display("FAIL: %0d unknown control output bits", errors);
    else
      $display(
          "PASS: %0s from %0s state, %0d control outputs (%0d bits) known in each of %0d cycles after reset, flop checks %0d, unknown %0d, different %0d, reported %0d",
          MODEL,
          RANDOM_START ? "random" : "unknown",
          watched_ports,
          watched_bits,
          WATCH_CYCLES,
          FLOP_CHECKS,
          flop_unknown,
          flop_differences,
          FLOP_REPORTS
      );
    $finish;
  end

endmodule
