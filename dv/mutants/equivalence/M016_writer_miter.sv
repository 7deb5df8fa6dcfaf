`include "syw_defs.vh"

// both writers from the same inputs, every output equal except the route mask
// of a descriptor written outside a first segment's head cell
module m016_writer_miter #(
    parameter N_LINKS = 4
) (
    input logic clk,

    input logic        s_item_valid,
    input logic [ 2:0] s_item_kind,
    input logic [31:0] s_item_data,

    input logic               s_route_valid,
    input logic               s_route_spill,
    input logic               s_route_table,
    input logic [        4:0] s_route_queue,
    input logic               s_route_delete,
    input logic               s_route_multi,
    input logic [N_LINKS+1:0] s_route_mask,

    input logic [`SYW_QLIMIT_W*(N_LINKS+2)-1:0] cfg_queue_limit,
    input logic [                  N_LINKS+1:0] cfg_allowed,

    input logic [`SYW_TUN_CELL_W-1:0] take_cell0,
    input logic [`SYW_TUN_CELL_W-1:0] take_cell1,
    input logic [                2:0] take_avail,
    input logic [  `SYW_TUN_CELL_W:0] free_total,
    input logic                       release_valid,
    input logic [                4:0] release_queue
);

  localparam N_SRC = N_LINKS + 1;
  localparam N_Q = N_LINKS + 2;
  localparam CW = `SYW_TUN_CELL_W;
  localparam WRITE_W = 16 + 2 * CW + N_Q;
  localparam [2:0] ITEM_DATA = 3'd2;
  localparam [1:0] REC_ROUTE = 2'd1;
  localparam [1:0] REC_STORE = 2'd2;

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  wire rst_n = !init;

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
  logic [1:0][WRITE_W-1:0] desc_wdata;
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

  // verilog_format: off
`define GOLD(name) u_pair.g_side[0].u_side.name
`define GATE(name) u_pair.g_side[1].u_side.name
`define SAME(name) (`GOLD(name) == `GATE(name))

  // a first segment's write into its head cell, marked as a_route_from_head
  // marks it
  wire head_write = `GOLD(running) && s_item_kind == ITEM_DATA &&
      (`GOLD(g_write.u_write.rec_mode_reg) == REC_ROUTE ||
       `GOLD(g_write.u_write.rec_mode_reg) == REC_STORE && `GOLD(g_write.u_write.rec_head_reg));

  wire mask_equal = desc_wdata[0][WRITE_W-1-:N_Q] == desc_wdata[1][WRITE_W-1-:N_Q];

  wire outputs_equal = outputs_alike &&
      desc_wdata[0][WRITE_W-N_Q-1:0] == desc_wdata[1][WRITE_W-N_Q-1:0] &&
      (!desc_we[0] || !head_write || mask_equal) &&
      ctx_res[0] == ctx_res[1];

  a_outputs_equal :
  assert property (@(posedge clk) !rst_n || outputs_equal);

  // induction strengthening, every register equal except the mask of a
  // record that has left its head cell or is a later segment
  logic res_equal;
  always_comb begin
    res_equal = 1'b1;
    for (int i = 0; i < N_SRC; i++) begin
      res_equal &= `SAME(u_state.ctx_res_w_reg[i]) && `SAME(u_state.ctx_res_c_reg[i]);
    end
  end

  wire registers_equal = registers_alike && res_equal &&
      (!`GOLD(g_write.u_write.rec_head_reg) || `SAME(g_write.u_write.rec_mask_reg));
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
