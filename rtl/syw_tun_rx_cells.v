`include "syw_defs.vh"

module syw_tun_rx_cells #(
    parameter CELLS  = 1024,
    parameter CELL_W = 10,

    // cell numbers to a list word, and its log2
    parameter LANES  = 4,
    parameter LANE_W = 2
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

  localparam PREFETCH = 4;
  localparam LIST_WORDS = CELLS / LANES;
  localparam LIST_ADDR_W = CELL_W - LANE_W;
  localparam LIST_W = LANES * CELL_W;

  // Free cells form a list in positions read_pos to write_pos - 1, kept modulo
  // twice the cell count. Before the write position first wraps, a position
  // below CELLS names its own cell and is not read from the ram, so the list
  // needs no fill after reset.
  reg [CELL_W:0] read_pos_reg;
  reg [CELL_W:0] frame_pos_reg;
  reg [CELL_W:0] write_pos_reg;
  reg write_lapped_reg;
  reg [CELL_W:0] free_total_reg;

  reg fetch_valid_reg;
  reg fetch_named_reg;
  reg [CELL_W-1:0] fetch_cell_reg;

  reg [CELL_W-1:0] prefetch_reg[0:PREFETCH-1];
  reg [1:0] prefetch_rd_reg;
  reg [1:0] prefetch_wr_reg;
  reg [2:0] prefetch_count_reg;

  wire [CELL_W:0] listed = write_pos_reg - read_pos_reg;
  wire [2:0] outstanding = prefetch_count_reg + {2'b00, fetch_valid_reg};
  wire fetch_named = !write_lapped_reg && !read_pos_reg[CELL_W];

  // A register file macro does not define a read of the word it writes in
  // the same cycle, so a fetch from the word that a release writes waits.
  wire word_clash = release_valid && !fetch_named &&
      read_pos_reg[CELL_W-1:LANE_W] == write_pos_reg[CELL_W-1:LANE_W];
  wire fetch = listed != {(CELL_W + 1) {1'b0}} && outstanding < 3'd3 && !rollback && !word_clash;
  wire push = fetch_valid_reg && !rollback;

  // list words
  wire [LIST_W-1:0] list_rdata;
  wire [LIST_W-1:0] list_wmask;
  wire [LANE_W-1:0] write_lane = write_pos_reg[LANE_W-1:0];
  wire [LANE_W-1:0] fetch_lane = fetch_cell_reg[LANE_W-1:0];
  wire [CELL_W-1:0] fetch_word_cell = list_rdata[CELL_W*fetch_lane+:CELL_W];
  wire [CELL_W-1:0] push_cell = fetch_named_reg ? fetch_cell_reg : fetch_word_cell;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign list_wmask[CELL_W*lane+:CELL_W] = {CELL_W{write_lane == lane}};
    end
  endgenerate

  syw_ram_1r1w #(
      .WORDS (LIST_WORDS),
      .WIDTH (LIST_W),
      .ADDR_W(LIST_ADDR_W)
  ) u_list_ram (
      .clk  (clk),
      .ren  (fetch && !fetch_named),
      .raddr(read_pos_reg[CELL_W-1:LANE_W]),
      .rdata(list_rdata),
      .wen  (release_valid),
      .waddr(write_pos_reg[CELL_W-1:LANE_W]),
      .wdata({LANES{release_cell}}),
      .wmask(list_wmask)
  );

  // prefetch queue
  assign take_cell0 = prefetch_reg[prefetch_rd_reg];
  assign take_cell1 = prefetch_reg[prefetch_rd_reg+2'd1];
  assign take_avail = prefetch_count_reg;
  assign free_total = free_total_reg;

  // cells fetched but not taken go back to the list at a commit
  wire [2:0] untaken = outstanding - {1'b0, take_count};

  // The count is held in a register to keep the position adders off the
  // writer's path to the cell ram. It follows the releases and takes, and a
  // rollback sets it to what the list holds once the prefetch queue is empty.
  wire [CELL_W:0] released = {{CELL_W{1'b0}}, release_valid};
  wire [CELL_W:0] taken = {{(CELL_W - 1) {1'b0}}, take_count};

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pos_reg <= {(CELL_W + 1) {1'b0}};
      frame_pos_reg <= {(CELL_W + 1) {1'b0}};
      write_pos_reg <= CELLS[CELL_W:0];
      write_lapped_reg <= 1'b0;
      free_total_reg <= CELLS[CELL_W:0];
      fetch_valid_reg <= 1'b0;
      prefetch_rd_reg <= 2'd0;
      prefetch_wr_reg <= 2'd0;
      prefetch_count_reg <= 3'd0;
    end else begin
      if (release_valid) begin
        write_pos_reg <= write_pos_reg + 1'b1;
        if (write_pos_reg == {(CELL_W + 1) {1'b1}}) begin
          write_lapped_reg <= 1'b1;
        end
      end

      if (rollback) begin
        read_pos_reg <= frame_pos_reg;
        free_total_reg <= write_pos_reg - frame_pos_reg + released;
        prefetch_rd_reg <= 2'd0;
        prefetch_wr_reg <= 2'd0;
        prefetch_count_reg <= 3'd0;
      end else begin
        read_pos_reg <= read_pos_reg + {{CELL_W{1'b0}}, fetch};
        free_total_reg <= free_total_reg + released - taken;
        prefetch_rd_reg <= prefetch_rd_reg + take_count;
        prefetch_wr_reg <= prefetch_wr_reg + {1'b0, push};
        prefetch_count_reg <= prefetch_count_reg + {2'b00, push} - {1'b0, take_count};
      end
      if (commit) begin
        frame_pos_reg <= read_pos_reg - {{(CELL_W - 2) {1'b0}}, untaken};
      end

      fetch_valid_reg <= fetch;
    end
  end

  always @(posedge clk) begin
    fetch_named_reg <= fetch_named;
    fetch_cell_reg  <= read_pos_reg[CELL_W-1:0];
    if (push) begin
      prefetch_reg[prefetch_wr_reg] <= push_cell;
    end
  end

endmodule
