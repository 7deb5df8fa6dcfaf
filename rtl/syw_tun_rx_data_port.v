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

  wire [4:0] pick_index;
  wire pick_any;

  reg slot_valid_reg;
  reg [4:0] slot_queue_reg;
  reg [CW:0] slot_word_reg;
  reg [1:0] slot_lane_reg;
  reg slot_offset_reg;
  reg [3:0] slot_count_reg;
  reg [3:0] slot_tail_reg;

  reg out_valid_reg;
  reg [4:0] out_queue_reg;
  reg [1:0] out_lane_reg;
  reg out_offset_reg;
  reg [3:0] out_count_reg;
  reg [3:0] out_tail_reg;

  reg fill_valid_reg;
  reg [4:0] fill_queue_reg;

  wire issue = slot_valid_reg && !write_busy;
  wire load = !slot_valid_reg || issue;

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

  assign read_en   = issue;
  assign read_addr = slot_word_reg;

  // chunk to ring position: drop a deleted address byte, rotate to the tail
  wire [ 63:0] lane_data = read_data[64*out_lane_reg+:64];
  wire [ 63:0] shifted = out_offset_reg ? {8'd0, lane_data[63:8]} : lane_data;
  wire [127:0] rotated = {64'd0, shifted} << (8 * out_tail_reg[2:0]);
  wire [ 15:0] count_mask = (16'd1 << out_count_reg) - 16'd1;
  wire [ 31:0] enable_rotated = {16'd0, count_mask} << out_tail_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= 1'b0;
      out_valid_reg  <= 1'b0;
      fill_valid_reg <= 1'b0;
    end else begin
      if (load) begin
        slot_valid_reg <= pick_any;
      end
      out_valid_reg  <= issue;
      fill_valid_reg <= out_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (load && pick_any) begin
      slot_queue_reg  <= pick_index;
      slot_word_reg   <= fetch_word[(CW+1)*pick_index+:CW+1];
      slot_lane_reg   <= fetch_lane[2*pick_index+:2];
      slot_offset_reg <= fetch_offset[pick_index];
      slot_count_reg  <= fetch_count[4*pick_index+:4];
      slot_tail_reg   <= fetch_tail[4*pick_index+:4];
    end
    if (issue) begin
      out_queue_reg  <= slot_queue_reg;
      out_lane_reg   <= slot_lane_reg;
      out_offset_reg <= slot_offset_reg;
      out_count_reg  <= slot_count_reg;
      out_tail_reg   <= slot_tail_reg;
    end
    if (out_valid_reg) begin
      fill_queue_reg <= out_queue_reg;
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
