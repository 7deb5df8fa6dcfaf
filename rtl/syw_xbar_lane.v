`include "syw_defs.vh"

module syw_xbar_lane (
    input wire clk,
    input wire rst_n,

    input  wire                   push,
    input  wire [`SYW_CHAR_W-1:0] push_data,
    output wire                   can_take,

    output wire                   m_valid,
    output wire [`SYW_CHAR_W-1:0] m_data,
    input  wire                   m_ready
);

  localparam CW = `SYW_CHAR_W;

  reg           head_valid_reg;
  reg           head_valid_next;
  reg  [CW-1:0] head_data_reg;
  reg  [CW-1:0] head_data_next;
  reg           tail_valid_reg;
  reg           tail_valid_next;
  reg  [CW-1:0] tail_data_reg;
  reg  [CW-1:0] tail_data_next;

  wire          pop = head_valid_reg && m_ready;

  always @* begin
    head_valid_next = head_valid_reg;
    head_data_next  = head_data_reg;
    tail_valid_next = tail_valid_reg;
    tail_data_next  = tail_data_reg;
    if (pop) begin
      if (tail_valid_reg) begin
        head_data_next  = tail_data_reg;
        tail_valid_next = push;
        tail_data_next  = push_data;
      end else begin
        head_valid_next = push;
        head_data_next  = push_data;
      end
    end else if (push) begin
      if (head_valid_reg) begin
        tail_valid_next = 1'b1;
        tail_data_next  = push_data;
      end else begin
        head_valid_next = 1'b1;
        head_data_next  = push_data;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
      tail_valid_reg <= 1'b0;
    end else begin
      head_valid_reg <= head_valid_next;
      tail_valid_reg <= tail_valid_next;
    end
  end

  always @(posedge clk) begin
    head_data_reg <= head_data_next;
    tail_data_reg <= tail_data_next;
  end

  assign can_take = !(head_valid_reg && tail_valid_reg);
  assign m_valid  = head_valid_reg;
  assign m_data   = head_data_reg;

endmodule
