`include "syw_defs.vh"

module syw_classifier #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // guard protocol map window
    input  wire                   map_write,
    input  wire [`SYW_ADDR_W-1:0] map_addr,
    input  wire [`SYW_GMAP_W-1:0] map_wdata,
    output wire [`SYW_GMAP_W-1:0] map_rdata,

    // identifier lookups, link l in slice l-1
    input  wire [            N_LINKS-1:0] lk_req,
    input  wire [`SYW_ADDR_W*N_LINKS-1:0] lk_pid,
    output wire [            N_LINKS-1:0] lk_ack,
    output wire [`SYW_GMAP_W*N_LINKS-1:0] lk_result
);

  localparam AW = `SYW_ADDR_W;
  localparam MW = `SYW_GMAP_W;
  localparam ENTRIES = 1 << AW;
  localparam GROUP = `SYW_CLASS_GROUP;
  localparam GROUPS = `SYW_CLASS_GROUPS(N_LINKS);

  reg [MW-1:0] map_reg[0:ENTRIES-1];

  assign map_rdata = map_reg[map_addr];

  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < ENTRIES; i = i + 1) map_reg[i] <= {MW{1'b0}};
    end else if (map_write) begin
      map_reg[map_addr] <= map_wdata;
    end
  end

  // one read port per group of six links
  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      localparam FIRST = GROUP * g;
      localparam SIZE = (N_LINKS - FIRST < GROUP) ? N_LINKS - FIRST : GROUP;

      reg  [SIZE-1:0] ack_reg;
      reg  [  MW-1:0] result_reg;
      reg  [  AW-1:0] pid;
      wire [SIZE-1:0] take;

      // a link's request stays up in its ack cycle, so it sits out that cycle
      wire [SIZE-1:0] waiting = lk_req[FIRST+:SIZE] & ~ack_reg;

      syw_rr_arb #(
          .N(SIZE)
      ) u_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req(waiting),
          .advance(1'b1),
          .grant(take)
      );

      integer k;
      always @* begin
        pid = {AW{1'b0}};
        for (k = 0; k < SIZE; k = k + 1) pid = pid | ({AW{take[k]}} & lk_pid[AW*(FIRST+k)+:AW]);
      end

      // a map write in the same cycle lands after this read
      always @(posedge clk) begin
        if (!rst_n) begin
          ack_reg <= {SIZE{1'b0}};
        end else begin
          ack_reg <= take;
        end
      end

      always @(posedge clk) begin
        if (|take) begin
          result_reg <= map_reg[pid];
        end
      end

      assign lk_ack[FIRST+:SIZE] = ack_reg;
      assign lk_result[MW*FIRST+:MW*SIZE] = {SIZE{result_reg}};
    end
  endgenerate

endmodule
