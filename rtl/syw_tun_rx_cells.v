`include "syw_defs.vh"

module syw_tun_rx_cells #(
    parameter CELLS  = 1024,
    parameter CELL_W = 10
) (
    input wire clk,
    input wire rst_n,

    // free cells for the writer, up to two taken a cycle
    output wire [CELL_W-1:0] take_cell0,
    output wire [CELL_W-1:0] take_cell1,
    output wire [       2:0] take_avail,
    input  wire [       1:0] take_count,

    // frame end
    input wire commit,
    input wire rollback,

    // cell freed by a reader
    input wire              release_valid,
    input wire [CELL_W-1:0] release_cell,

    output wire [CELL_W:0] free_total
);

  localparam GROUP_W = 32;
  localparam GROUPS = CELLS / GROUP_W;
  localparam GROUP_IDX_W = CELL_W - 5;
  localparam PREFETCH = 4;

  reg     [      CELLS-1:0] free_map_reg;
  reg     [      CELLS-1:0] free_map_next;
  reg     [      CELLS-1:0] frame_mask_reg;
  reg     [      CELLS-1:0] frame_mask_next;
  reg     [       CELL_W:0] map_count_reg;
  reg     [       CELL_W:0] map_count_next;
  reg     [       CELL_W:0] frame_count_reg;
  reg     [       CELL_W:0] frame_count_next;

  reg                       pick_valid_reg;
  reg     [GROUP_IDX_W-1:0] pick_group_reg;
  reg                       pick_valid_next;
  reg     [GROUP_IDX_W-1:0] pick_group_next;

  reg     [     CELL_W-1:0] prefetch_reg       [0:PREFETCH-1];
  reg     [            1:0] prefetch_rd_reg;
  reg     [            1:0] prefetch_wr_reg;
  reg     [            2:0] prefetch_count_reg;

  // first group with a free cell
  reg     [     GROUPS-1:0] group_any;
  reg                       group_found;
  reg     [GROUP_IDX_W-1:0] group_first;
  integer                   g;
  always @(*) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_any[g] = |free_map_reg[g*GROUP_W+:GROUP_W];
    end
    group_found = 1'b0;
    group_first = {GROUP_IDX_W{1'b0}};
    for (g = GROUPS - 1; g >= 0; g = g - 1) begin
      if (group_any[g]) begin
        group_found = 1'b1;
        group_first = g[GROUP_IDX_W-1:0];
      end
    end
  end

  // first free cell of the registered group, read from the current map
  wire    [GROUP_W-1:0] group_word = free_map_reg[pick_group_reg*GROUP_W+:GROUP_W];
  reg                   bit_found;
  reg     [        4:0] bit_first;
  integer               b;
  always @(*) begin
    bit_found = 1'b0;
    bit_first = 5'd0;
    for (b = GROUP_W - 1; b >= 0; b = b - 1) begin
      if (group_word[b]) begin
        bit_found = 1'b1;
        bit_first = b[4:0];
      end
    end
  end

  wire              push = pick_valid_reg && bit_found;
  wire [CELL_W-1:0] push_cell = {pick_group_reg, bit_first};

  // prefetch queue
  assign take_cell0 = prefetch_reg[prefetch_rd_reg];
  assign take_cell1 = prefetch_reg[prefetch_rd_reg+2'd1];
  assign take_avail = prefetch_count_reg;
  assign free_total = map_count_reg + {{(CELL_W - 2) {1'b0}}, prefetch_count_reg};

  wire [2:0] prefetch_count_next = prefetch_count_reg + {2'b00, push} - {1'b0, take_count};

  always @(*) begin
    pick_valid_next = group_found && (prefetch_count_reg + {2'b00, pick_valid_reg} < 3'd3);
    pick_group_next = group_first;
  end

  always @(*) begin
    free_map_next = free_map_reg;
    frame_mask_next = frame_mask_reg;
    map_count_next = map_count_reg;
    frame_count_next = frame_count_reg;

    if (push) begin
      free_map_next[push_cell] = 1'b0;
      map_count_next = map_count_next - 1'b1;
    end

    if (take_count != 2'd0) begin
      frame_mask_next[take_cell0] = 1'b1;
    end
    if (take_count == 2'd2) begin
      frame_mask_next[take_cell1] = 1'b1;
    end
    frame_count_next = frame_count_next + {{(CELL_W - 1) {1'b0}}, take_count};

    if (release_valid) begin
      free_map_next[release_cell] = 1'b1;
      map_count_next = map_count_next + 1'b1;
    end

    // a rolled-back frame returns every cell it took
    if (rollback) begin
      free_map_next  = free_map_next | frame_mask_reg;
      map_count_next = map_count_next + frame_count_reg;
    end
    if (commit || rollback) begin
      frame_mask_next  = {CELLS{1'b0}};
      frame_count_next = {(CELL_W + 1) {1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_map_reg <= {CELLS{1'b1}};
      frame_mask_reg <= {CELLS{1'b0}};
      map_count_reg <= CELLS[CELL_W:0];
      frame_count_reg <= {(CELL_W + 1) {1'b0}};
      pick_valid_reg <= 1'b0;
      pick_group_reg <= {GROUP_IDX_W{1'b0}};
      prefetch_rd_reg <= 2'd0;
      prefetch_wr_reg <= 2'd0;
      prefetch_count_reg <= 3'd0;
    end else begin
      free_map_reg <= free_map_next;
      frame_mask_reg <= frame_mask_next;
      map_count_reg <= map_count_next;
      frame_count_reg <= frame_count_next;
      pick_valid_reg <= pick_valid_next;
      pick_group_reg <= pick_group_next;
      prefetch_rd_reg <= prefetch_rd_reg + take_count;
      prefetch_wr_reg <= prefetch_wr_reg + {1'b0, push};
      prefetch_count_reg <= prefetch_count_next;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      prefetch_reg[prefetch_wr_reg] <= push_cell;
    end
  end

endmodule
