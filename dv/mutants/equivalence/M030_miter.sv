`include "syw_defs.vh"

module m030_miter (
    input logic clk,

    input logic        s_item_valid,
    input logic [ 2:0] s_item_kind,
    input logic [31:0] s_item_data,

    input logic       s_route_valid,
    input logic       s_route_spill,
    input logic       s_route_table,
    input logic [4:0] s_route_queue,
    input logic       s_route_delete,
    input logic       s_route_multi,
    input logic [5:0] s_route_mask,

    input logic [65:0] cfg_queue_limit,
    input logic [ 5:0] cfg_allowed,

    input logic [ 9:0] take_cell0,
    input logic [ 9:0] take_cell1,
    input logic [ 2:0] take_avail,
    input logic [10:0] free_total,
    input logic        release_valid,
    input logic [ 4:0] release_queue
);

  localparam N_LINKS = 4;
  localparam N_SRC = N_LINKS + 1;
  localparam N_Q = N_LINKS + 2;
  localparam CW = `SYW_TUN_CELL_W;
  localparam [1:0] CTX_OPEN = 2'd1;

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  wire rst_n = !init;

  // outputs of both sides, gold first
  logic [1:0] s_item_ready;
  logic [1:0] s_route_ready;
  logic [1:0][1:0] take_count;
  logic [1:0] cells_rollback;
  logic [1:0] cells_commit;
  logic [1:0] data_we;
  logic [1:0][CW:0] data_waddr;
  logic [1:0][255:0] data_wdata;
  logic [1:0] desc_we;
  logic [1:0][CW-1:0] desc_waddr;
  logic [1:0][N_Q+35:0] desc_wdata;
  logic [1:0] init_done;
  logic [1:0][N_SRC-1:0] ctx_open;
  logic [1:0][CW*N_SRC-1:0] ctx_res;
  logic [1:0][CW*N_Q-1:0] queue_res;
  logic [1:0] tc_valid;
  logic [1:0][`SYW_TC_VALUE_W-1:0] tc_value;
  logic [1:0][`SYW_TC_FLAGS_W-1:0] tc_flags;
  logic [1:0][15:0] rx_sequence;
  logic [1:0][15:0] rx_session;
  logic [1:0][8:0] events;
  logic outputs_alike;
  logic registers_alike;

  tun_rx_write_pair #(.N_LINKS(N_LINKS)) u_pair (.*);

  // the rest of the receiver sees a context's reserved cell only while the
  // context is open
  logic [1:0][CW*N_SRC-1:0] open_res;
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < N_SRC; i++) begin
        open_res[s][CW*i+:CW] = ctx_open[s][i] ? ctx_res[s][CW*i+:CW] : '0;
      end
    end
  end

  wire outputs_equal = outputs_alike && desc_wdata[0] == desc_wdata[1] && open_res[0] == open_res[1];

  a_outputs_equal :
  assert property (@(posedge clk) !rst_n || outputs_equal);

  // induction strengthening: every register is equal on both sides except
  // the reserved cell of a context that is not open
  // verilog_format: off
`define GOLD(name) u_pair.g_side[0].u_side.name
`define GATE(name) u_pair.g_side[1].u_side.name
`define SAME(name) (`GOLD(name) == `GATE(name))

  logic res_equal;
  always_comb begin
    res_equal = 1'b1;
    for (int i = 0; i < N_SRC; i++) begin
      if (`GOLD(u_state.ctx_state_w_reg[i]) == CTX_OPEN) res_equal &= `SAME(u_state.ctx_res_w_reg[i]);
      if (`GOLD(u_state.ctx_state_c_reg[i]) == CTX_OPEN) res_equal &= `SAME(u_state.ctx_res_c_reg[i]);
    end
  end

  wire registers_equal = registers_alike && res_equal && `SAME(g_write.u_write.rec_mask_reg);
  // verilog_format: on

  // both sides start from the same state, so the writer's registers without
  // reset hold the same unknown value
  always_comb begin
    if (init) assume (registers_equal);
  end

  a_registers_equal :
  assert property (@(posedge clk) !rst_n || registers_equal);

  `undef GOLD
  `undef GATE
  `undef SAME

endmodule
