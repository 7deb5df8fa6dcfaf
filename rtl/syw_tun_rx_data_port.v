`include "syw_defs.vh"

module syw_tun_rx_data_port #(
    parameter N = 26
) (
    input wire clk,
    input wire rst_n,

    // fetch requests of the readers
    input  wire [                    N-1:0] fetch_req,
    input  wire [(`SYW_TUN_CELL_W+1)*N-1:0] fetch_word,
    input  wire [                  2*N-1:0] fetch_lane,
    input  wire [                    N-1:0] fetch_offset,
    input  wire [                  4*N-1:0] fetch_count,
    input  wire [                  4*N-1:0] fetch_tail,
    output wire [                    N-1:0] fetch_grant,

    // cell ram, the writer has it in every cycle it writes
    input  wire                     write_busy,
    output wire                     read_en,
    output wire [`SYW_TUN_CELL_W:0] read_addr,
    input  wire [            255:0] read_data,

    // fill bus to the byte rings
    output reg [N-1:0] fill,
    output reg [ 63:0] fill_data,
    output reg [ 15:0] fill_enable
);

  localparam CW = `SYW_TUN_CELL_W;
  localparam SLOT_W = 5 + CW + 1 + 2 + 1 + 4 + 4;

  wire [4:0] pick_index;
  wire pick_any;

  // Two read slots in order. The writer only holds the slot at the head, so
  // its write enable reaches the ram enable and the slot count but not the
  // pick, the grants or the slot registers.
  reg [SLOT_W-1:0] slot_reg[0:1];
  reg slot_wr_reg;
  reg slot_rd_reg;
  reg [1:0] slot_count_reg;

  reg out_valid_reg;
  reg [15:0] out_reg;

  reg fill_valid_reg;
  reg [4:0] fill_queue_reg;

  wire [SLOT_W-1:0] slot_head = slot_reg[slot_rd_reg];
  wire issue = slot_count_reg != 2'd0 && !write_busy;
  wire load = slot_count_reg != 2'd2;

  syw_tun_rx_pick #(
      .N(N)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(fetch_req),
      .enable(load),
      .grant(fetch_grant),
      .index(pick_index),
      .any(pick_any)
  );

  wire [SLOT_W-1:0] pick_slot = {
    pick_index,
    fetch_word[(CW+1)*pick_index+:CW+1],
    fetch_lane[2*pick_index+:2],
    fetch_offset[pick_index],
    fetch_count[4*pick_index+:4],
    fetch_tail[4*pick_index+:4]
  };

  assign read_en   = issue;
  assign read_addr = slot_head[SLOT_W-6-:CW+1];

  // chunk to ring position: drop a deleted address byte, rotate to the tail
  wire [4:0] out_queue = out_reg[15:11];
  wire [1:0] out_lane = out_reg[10:9];
  wire out_offset = out_reg[8];
  wire [3:0] out_count = out_reg[7:4];
  wire [3:0] out_tail = out_reg[3:0];
  wire [63:0] lane_data = read_data[64*out_lane+:64];
  wire [63:0] shifted = out_offset ? {8'd0, lane_data[63:8]} : lane_data;
  wire [127:0] rotated = {64'd0, shifted} << (8 * out_tail[2:0]);
  wire [15:0] count_mask = (16'd1 << out_count) - 16'd1;
  wire [31:0] enable_rotated = {16'd0, count_mask} << out_tail;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_wr_reg <= 1'b0;
      slot_rd_reg <= 1'b0;
      slot_count_reg <= 2'd0;
      out_valid_reg <= 1'b0;
      fill_valid_reg <= 1'b0;
    end else begin
      slot_wr_reg <= slot_wr_reg ^ pick_any;
      slot_rd_reg <= slot_rd_reg ^ issue;
      slot_count_reg <= slot_count_reg + {1'b0, pick_any} - {1'b0, issue};
      out_valid_reg <= issue;
      fill_valid_reg <= out_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (pick_any) begin
      slot_reg[slot_wr_reg] <= pick_slot;
    end
    out_reg <= {slot_head[SLOT_W-1-:5], slot_head[10:0]};
    if (out_valid_reg) begin
      fill_queue_reg <= out_queue;
      fill_data <= rotated[63:0] | rotated[127:64];
      fill_enable <= enable_rotated[15:0] | enable_rotated[31:16];
    end
  end

  integer q;
  always @(*) begin
    for (q = 0; q < N; q = q + 1) begin
      fill[q] = fill_valid_reg && fill_queue_reg == q[4:0];
    end
  end

endmodule
