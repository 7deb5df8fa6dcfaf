`include "syw_defs.vh"

module syw_tun_rx_desc_port #(
    parameter N     = 26,
    parameter N_SRC = 25
) (
    input wire clk,
    input wire rst_n,

    // descriptor requests of the readers
    input  wire [                N-1:0] desc_req,
    input  wire [                N-1:0] desc_release,
    input  wire [`SYW_TUN_CELL_W*N-1:0] desc_release_cell,
    input  wire [                N-1:0] desc_read,
    input  wire [`SYW_TUN_CELL_W*N-1:0] desc_read_cell,
    input  wire [                N-1:0] desc_check,
    input  wire [              5*N-1:0] desc_src,
    output wire [                N-1:0] desc_grant,

    // committed reassembly contexts
    input wire [                N_SRC-1:0] ctx_open,
    input wire [`SYW_TUN_CELL_W*N_SRC-1:0] ctx_res,

    // descriptor ram read and cell release
    output wire                       ram_ren,
    output wire [`SYW_TUN_CELL_W-1:0] ram_raddr,
    output wire                       release_valid,
    output wire [`SYW_TUN_CELL_W-1:0] release_cell,
    output wire [                4:0] release_queue,

    // results, with the descriptor on the ram output
    output reg  [N-1:0] desc_done,
    output wire         desc_ok
);

  localparam CW = `SYW_TUN_CELL_W;

  wire [4:0] pick_index;
  wire pick_any;

  reg stage_valid_reg;
  reg [4:0] stage_queue_reg;
  reg stage_release_reg;
  reg [CW-1:0] stage_release_cell_reg;
  reg stage_read_reg;
  reg [CW-1:0] stage_read_cell_reg;
  reg stage_check_reg;
  reg [4:0] stage_src_reg;

  reg result_valid_reg;
  reg [4:0] result_queue_reg;
  reg result_ok_reg;

  syw_tun_rx_pick #(
      .N(N)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(desc_req),
      .enable(1'b1),
      .grant(desc_grant),
      .index(pick_index),
      .any(pick_any)
  );

  // a checked read is refused while its cell is still an open packet's reserve
  wire [4:0] src_index = stage_src_reg - 5'd1;
  wire still_open = ctx_open[src_index] && ctx_res[CW*src_index+:CW] == stage_read_cell_reg;
  wire committed = !stage_check_reg || !still_open;

  assign ram_ren = stage_valid_reg && stage_read_reg && committed;
  assign ram_raddr = stage_read_cell_reg;
  assign release_valid = stage_valid_reg && stage_release_reg;
  assign release_cell = stage_release_cell_reg;
  assign release_queue = stage_queue_reg;
  assign desc_ok = result_ok_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg  <= 1'b0;
      result_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg  <= pick_any;
      result_valid_reg <= stage_valid_reg && stage_read_reg;
    end
  end

  always @(posedge clk) begin
    if (pick_any) begin
      stage_queue_reg <= pick_index;
      stage_release_reg <= desc_release[pick_index];
      stage_release_cell_reg <= desc_release_cell[CW*pick_index+:CW];
      stage_read_reg <= desc_read[pick_index];
      stage_read_cell_reg <= desc_read_cell[CW*pick_index+:CW];
      stage_check_reg <= desc_check[pick_index];
      stage_src_reg <= desc_src[5*pick_index+:5];
    end
    result_queue_reg <= stage_queue_reg;
    result_ok_reg <= committed;
  end

  integer q;
  always @(*) begin
    for (q = 0; q < N; q = q + 1) begin
      desc_done[q] = result_valid_reg && result_queue_reg == q[4:0];
    end
  end

endmodule
