module syw_fifo #(
    parameter WIDTH = 9,
    parameter DEPTH_LOG2 = 3
) (
    input wire clk,
    input wire rst_n,

    input  wire             s_valid,
    input  wire [WIDTH-1:0] s_data,
    output wire             s_ready,

    output wire             m_valid,
    output wire [WIDTH-1:0] m_data,
    input  wire             m_ready,

    output wire [DEPTH_LOG2:0] count
);

  localparam DEPTH = 1 << DEPTH_LOG2;

  reg [WIDTH-1:0] storage_reg[0:DEPTH-1];
  reg [DEPTH_LOG2-1:0] write_ptr_reg;
  reg [DEPTH_LOG2-1:0] write_ptr_next;
  reg [DEPTH_LOG2-1:0] read_ptr_reg;
  reg [DEPTH_LOG2-1:0] read_ptr_next;
  reg [DEPTH_LOG2:0] count_reg;
  reg [DEPTH_LOG2:0] count_next;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  assign s_ready = count_reg != DEPTH;
  assign m_valid = count_reg != 0;
  assign m_data  = storage_reg[read_ptr_reg];
  assign count   = count_reg;

  always @* begin
    write_ptr_next = write_ptr_reg;
    read_ptr_next = read_ptr_reg;
    count_next = count_reg;

    if (push) begin
      write_ptr_next = write_ptr_reg + 1'b1;
    end

    if (pop) begin
      read_ptr_next = read_ptr_reg + 1'b1;
    end

    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {DEPTH_LOG2{1'b0}};
      read_ptr_reg <= {DEPTH_LOG2{1'b0}};
      count_reg <= {(DEPTH_LOG2 + 1) {1'b0}};
    end else begin
      write_ptr_reg <= write_ptr_next;
      read_ptr_reg <= read_ptr_next;
      count_reg <= count_next;
    end
  end

  // storage is not reset, only entries below the count are read
  always @(posedge clk) begin
    if (push) begin
      storage_reg[write_ptr_reg] <= s_data;
    end
  end

endmodule
