`timescale 1ns / 1ps
`include "syw_defs.vh"

module syw_gate_reset_tb;

  localparam N_LINKS = 4;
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

  task check;
    input [255:0] name;
    input [31:0] value;
    input [31:0] width;
    integer bit;
    begin
      for (bit = 0; bit < width; bit = bit + 1) begin
        if (value[bit] !== 1'b0 && value[bit] !== 1'b1) begin
          if (errors < 50) $display("cycle %0d: %0s[%0d] is %b", cycle, name, bit, value[bit]);
          errors = errors + 1;
        end
      end
    end
  endtask

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #0.2 rst_n = 1'b1;
    for (cycle = 1; cycle <= WATCH_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #1.0;
      check("s_link_ready", s_link_ready, N_LINKS);
      check("m_link_valid", m_link_valid, N_LINKS);
      check("tc_tx_tick", tc_tx_tick, N_LINKS);
      check("s_ln_axis_tready", s_ln_axis_tready, 4);
      check("m_ln_axis_tvalid", m_ln_axis_tvalid, 4);
      check("m_ln_axis_tlast", m_ln_axis_tlast, 4);
      check("m_mac_axis_tvalid", m_mac_axis_tvalid, 1);
      check("m_mac_axis_tlast", m_mac_axis_tlast, 1);
      check("s_mac_axis_tready", s_mac_axis_tready, 1);
      check("s_apb_pready", s_apb_pready, 1);
      check("s_apb_pslverr", s_apb_pslverr, 1);
      check("irq", irq, 1);
    end
    if (errors == 0) $display("PASS: every control output known for %0d cycles after reset", WATCH_CYCLES);
    else $display("FAIL: %0d unknown control output bits", errors);
    $finish;
  end

endmodule
