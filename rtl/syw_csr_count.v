`include "syw_defs.vh"

module syw_csr_count #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // clear by a write, index paddr[8:2]
    input wire       port_clear,
    input wire       global_clear,
    input wire [6:0] index,

    // events
    input wire [ `SYW_EV_IN_W*(N_LINKS+1)-1:0] evt_in,
    input wire [  `SYW_EV_GUARD_W*N_LINKS-1:0] evt_guard,
    input wire [`SYW_EV_OUT_W*(N_LINKS+2)-1:0] evt_out,
    input wire [             `SYW_EV_TC_W-1:0] evt_tc,
    input wire [           `SYW_EV_SLOT_W-1:0] evt_slot,
    input wire [             `SYW_EV_LN_W-1:0] evt_ln,
    input wire [             `SYW_EV_TX_W-1:0] evt_tx,
    input wire [             `SYW_EV_RX_W-1:0] evt_rx,

    // value before this cycle's increment
    output wire [31:0] port_rdata,
    output wire [31:0] global_rdata
);

  localparam NP = N_LINKS + 2;
  localparam N_LOUT = N_LINKS + 1;
  localparam CNT_W = 32;
  localparam INC_W = 6;
  localparam N_PORT_COUNTS = 4 * NP;
  localparam N_GLOBAL_COUNTS = 35;

  integer i;
  genvar g;

  function [INC_W-1:0] ones;
    input [31:0] bits;
    integer b;
    begin
      ones = {INC_W{1'b0}};
      for (b = 0; b < 32; b = b + 1) begin
        ones = ones + {{(INC_W - 1) {1'b0}}, bits[b]};
      end
    end
  endfunction

  wire [INC_W*N_PORT_COUNTS-1:0] port_increment;
  wire [INC_W*N_GLOBAL_COUNTS-1:0] global_increment;
  wire [CNT_W*128-1:0] port_value;
  wire [CNT_W*64-1:0] global_value;

  // per-port increments: spill, EEP, guard, drain
  generate
    for (g = 0; g < NP; g = g + 1) begin : g_port_increment
      if (g < N_LOUT) begin : g_input
        assign port_increment[INC_W*(4*g)+:INC_W] = ones(
            {26'd0, evt_in[`SYW_EV_IN_W*g+:`SYW_EV_IN_SPILL_WINDOW+1]}
        );
        assign port_increment[INC_W*(4*g+1)+:INC_W] = ones(
            {31'd0, evt_in[`SYW_EV_IN_W*g+`SYW_EV_IN_EEP_LINK]}
        );
      end else begin : g_tunnel
        assign port_increment[INC_W*(4*g)+:INC_W] = ones(
            {29'd0, evt_rx[`SYW_EV_RX_SPILL], evt_rx[`SYW_EV_RX_TIMEOUT], evt_tx[`SYW_EV_TX_SPILL]}
        );
        assign port_increment[INC_W*(4*g+1)+:INC_W] = ones({31'd0, evt_rx[`SYW_EV_RX_EEP_END]});
      end
      if (g < N_LINKS) begin : g_guard
        assign port_increment[INC_W*(4*g+2)+:INC_W] = ones(
            {27'd0, evt_guard[`SYW_EV_GUARD_W*g+:`SYW_EV_GUARD_W]}
        );
      end else begin : g_no_guard
        assign port_increment[INC_W*(4*g+2)+:INC_W] = {INC_W{1'b0}};
      end
      assign port_increment[INC_W*(4*g+3)+:INC_W] = ones(
          {30'd0, evt_out[`SYW_EV_OUT_W*g+:`SYW_EV_OUT_W]}
      );
    end
  endgenerate

  // global increments, summed over the ports
  reg [32*`SYW_EV_IN_W-1:0] in_columns;
  reg [32*`SYW_EV_GUARD_W-1:0] guard_columns;
  reg [32*`SYW_EV_OUT_W-1:0] out_columns;
  integer e;

  always @* begin
    in_columns = {32 * `SYW_EV_IN_W{1'b0}};
    guard_columns = {32 * `SYW_EV_GUARD_W{1'b0}};
    out_columns = {32 * `SYW_EV_OUT_W{1'b0}};
    for (i = 0; i < N_LOUT; i = i + 1) begin
      for (e = 0; e < `SYW_EV_IN_W; e = e + 1) begin
        in_columns[32*e+i] = evt_in[`SYW_EV_IN_W*i+e];
      end
    end
    for (i = 0; i < N_LINKS; i = i + 1) begin
      for (e = 0; e < `SYW_EV_GUARD_W; e = e + 1) begin
        guard_columns[32*e+i] = evt_guard[`SYW_EV_GUARD_W*i+e];
      end
    end
    for (i = 0; i < NP; i = i + 1) begin
      for (e = 0; e < `SYW_EV_OUT_W; e = e + 1) begin
        out_columns[32*e+i] = evt_out[`SYW_EV_OUT_W*i+e];
      end
    end
  end

  wire [N_GLOBAL_COUNTS-1:0] single_events = {evt_rx, evt_tx, evt_ln, evt_slot, evt_tc, {14{1'b0}}};

  generate
    for (g = 0; g < N_GLOBAL_COUNTS; g = g + 1) begin : g_global_increment
      if (g < 7) begin : g_input
        assign global_increment[INC_W*g+:INC_W] = ones(in_columns[32*g+:32]);
      end else if (g < 12) begin : g_guard
        assign global_increment[INC_W*g+:INC_W] = ones(guard_columns[32*(g-7)+:32]);
      end else if (g < 14) begin : g_output
        assign global_increment[INC_W*g+:INC_W] = ones(out_columns[32*(g-12)+:32]);
      end else begin : g_single
        assign global_increment[INC_W*g+:INC_W] = {{(INC_W - 1) {1'b0}}, single_events[g]};
      end
    end
  endgenerate

  // a write clears, and the increment of that cycle counts after the clear. The
  // clear selects after the adder to keep the address decode off the carry path.

  generate
    for (g = 0; g < 128; g = g + 1) begin : g_port_count
      if (g < N_PORT_COUNTS && (g % 4 != 2 || g < 4 * N_LINKS)) begin : g_count
        reg  [CNT_W-1:0] count_reg;
        wire             clear = port_clear && index == g;
        wire [CNT_W-1:0] increment = {{(CNT_W - INC_W) {1'b0}}, port_increment[INC_W*g+:INC_W]};
        wire [CNT_W-1:0] count_next = clear ? increment : count_reg + increment;
        always @(posedge clk) begin
          if (!rst_n) begin
            count_reg <= {CNT_W{1'b0}};
          end else begin
            count_reg <= count_next;
          end
        end
        assign port_value[CNT_W*g+:CNT_W] = count_reg;
      end else begin : g_none
        assign port_value[CNT_W*g+:CNT_W] = {CNT_W{1'b0}};
      end
    end

    for (g = 0; g < 64; g = g + 1) begin : g_global_count
      if (g < N_GLOBAL_COUNTS) begin : g_count
        reg  [CNT_W-1:0] count_reg;
        wire             clear = global_clear && index[5:0] == g;
        wire [CNT_W-1:0] increment = {{(CNT_W - INC_W) {1'b0}}, global_increment[INC_W*g+:INC_W]};
        wire [CNT_W-1:0] count_next = clear ? increment : count_reg + increment;
        always @(posedge clk) begin
          if (!rst_n) begin
            count_reg <= {CNT_W{1'b0}};
          end else begin
            count_reg <= count_next;
          end
        end
        assign global_value[CNT_W*g+:CNT_W] = count_reg;
      end else begin : g_none
        assign global_value[CNT_W*g+:CNT_W] = {CNT_W{1'b0}};
      end
    end
  endgenerate

  assign port_rdata   = port_value[CNT_W*index+:CNT_W];
  assign global_rdata = global_value[CNT_W*index[5:0]+:CNT_W];

endmodule
