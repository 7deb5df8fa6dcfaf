// simulation models of the ASAP7 platform macros, pins as in their LEF views;
// rd_out and rdata_out hold the last word read

module fakeram7_64x21 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [20:0] wd_in,
    output reg  [20:0] rd_out
);
  reg [20:0] mem[0:63];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    else if (ce_in) rd_out <= mem[addr_in];
  end
endmodule

module fakeram7_64x25 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [24:0] wd_in,
    output reg  [24:0] rd_out
);
  reg [24:0] mem[0:63];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    else if (ce_in) rd_out <= mem[addr_in];
  end
endmodule

module fakeram7_64x28 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [27:0] wd_in,
    output reg  [27:0] rd_out
);
  reg [27:0] mem[0:63];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    else if (ce_in) rd_out <= mem[addr_in];
  end
endmodule

module fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  5:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);
  reg [255:0] mem[0:63];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    else if (ce_in) rd_out <= mem[addr_in];
  end
endmodule

module fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output reg  [63:0] rd_out
);
  reg [63:0] mem[0:127];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    else if (ce_in) rd_out <= mem[addr_in];
  end
endmodule

module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output reg  [31:0] rd_out
);
  reg [31:0] mem[0:255];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    else if (ce_in) rd_out <= mem[addr_in];
  end
endmodule

module fakeram7_256x34 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [33:0] wd_in,
    output reg  [33:0] rd_out
);
  reg [33:0] mem[0:255];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    else if (ce_in) rd_out <= mem[addr_in];
  end
endmodule

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);
  reg [255:0] mem[0:255];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    else if (ce_in) rd_out <= mem[addr_in];
  end
endmodule

module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);
  reg [38:0] mem[0:2047];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    else if (ce_in) rd_out <= mem[addr_in];
  end
endmodule

module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output reg  [45:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);
  reg [45:0] mem[0:31];
  always @(posedge rclk) if (ren_in) rdata_out <= mem[raddr_in];
  always @(posedge wclk)
    if (wen_in)
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
endmodule

module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);
  reg [63:0] mem[0:63];
  always @(posedge rclk) if (ren_in) rdata_out <= mem[raddr_in];
  always @(posedge wclk)
    if (wen_in)
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
endmodule

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);
  reg [63:0] mem[0:127];
  always @(posedge rclk) if (ren_in) rdata_out <= mem[raddr_in];
  always @(posedge wclk)
    if (wen_in)
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
endmodule
