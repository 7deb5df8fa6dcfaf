module syw_tun_rx_cells_formal #(
    parameter bit COUNTS = 1'b0
) (
    input logic clk,

    input logic [1:0] take_count,
    input logic       commit,
    input logic       rollback,
    input logic       commit_queue,
    input logic       release_valid,
    input logic       release_queue,
    input logic [5:0] release_cell
);

  localparam int CELLS = 64;
  localparam int CELL_W = 6;
  localparam int N_Q = 2;

  logic              rst_n;
  logic [CELL_W-1:0] take_cell0;
  logic [CELL_W-1:0] take_cell1;
  logic [       2:0] take_avail;
  logic [  CELL_W:0] free_total;

  syw_tun_rx_cells #(
      .CELLS (CELLS),
      .CELL_W(CELL_W)
  ) u_cells (
      .clk(clk),
      .rst_n(rst_n),
      .take_cell0(take_cell0),
      .take_cell1(take_cell1),
      .take_avail(take_avail),
      .take_count(take_count),
      .commit(commit),
      .rollback(rollback),
      .release_valid(release_valid),
      .release_cell(release_cell),
      .free_total(free_total)
  );

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  // users of the allocator: the writer takes prefetched cells into its
  // frame, a commit hands them to one queue or context, a reader releases
  // a cell its queue holds
  logic [CELLS-1:0] frame_cells;
  logic [N_Q-1:0][CELLS-1:0] held;
  logic [CELLS-1:0] taken_now;

  always_comb begin
    taken_now = '0;
    if (take_count != 2'd0) taken_now[take_cell0] = 1'b1;
    if (take_count == 2'd2) taken_now[take_cell1] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_cells <= '0;
      held[0] <= '0;
      held[1] <= '0;
    end else begin
      frame_cells <= (commit || rollback) ? '0 : frame_cells | taken_now;
      for (int q = 0; q < N_Q; q++) begin
        logic [CELLS-1:0] next;
        next = held[q];
        if (commit && commit_queue == q[0]) next = next | frame_cells | taken_now;
        if (release_valid && release_queue == q[0]) next[release_cell] = 1'b0;
        held[q] <= next;
      end
    end
  end

  // user contract: take at most two prefetched cells, one frame end at a
  // time, no take in a rollback cycle, release only a held cell
  always_comb begin
    if (rst_n) begin
      assume (take_count != 2'd3 && {1'b0, take_count} <= take_avail);
      assume (!(commit && rollback));
      assume (!(rollback && take_count != 2'd0));
      if (release_valid) assume (held[release_queue][release_cell]);
    end
  end

  function automatic logic [CELL_W:0] count_ones(input logic [CELLS-1:0] bits);
    count_ones = '0;
    for (int c = 0; c < CELLS; c++) count_ones = count_ones + bits[c];
  endfunction

  // prefetched cells, in queue order
  wire [1:0] read_ptr = u_cells.prefetch_rd_reg;
  wire [2:0] prefetched = u_cells.prefetch_count_reg;
  logic [CELLS-1:0] in_prefetch;
  logic [CELL_W-1:0] slot[4];
  always_comb begin
    in_prefetch = '0;
    for (int k = 0; k < 4; k++) begin
      slot[k] = u_cells.prefetch_reg[read_ptr+k[1:0]];
      if (k < prefetched) in_prefetch[slot[k]] = 1'b1;
    end
  end

  wire [CELLS-1:0] free_map = u_cells.free_map_reg;
  wire [CELLS-1:0] frame_mask = u_cells.frame_mask_reg;

  // every cell is in exactly one place
  for (genvar c = 0; c < CELLS; c++) begin : g_cell
    wire [4:0] places = {free_map[c], in_prefetch[c], frame_mask[c], held[0][c], held[1][c]};
    a_one_place :
    assert property (@(posedge clk) !rst_n || (places != 0 && (places & (places - 1'b1)) == 0));
    a_frame_tracked :
    assert property (@(posedge clk) !rst_n || frame_mask[c] == frame_cells[c]);
  end

  // prefetched entries are distinct
  for (genvar k = 0; k < 3; k++) begin : g_distinct
    for (genvar l = k + 1; l < 3; l++) begin : g_pair
      a_prefetch_distinct :
      assert property (@(posedge clk) !rst_n || l >= prefetched || slot[k] != slot[l]);
    end
  end

  // induction strengthening
  a_prefetch_pointers :
  assert property (@(posedge clk) !rst_n || u_cells.prefetch_wr_reg == read_ptr + prefetched[1:0]);
  a_prefetch_bound :
  assert property (@(posedge clk) !rst_n || {1'b0, prefetched} + {3'd0, u_cells.pick_valid_reg} <= 4'd3);

  // counts match the maps
  if (COUNTS) begin : g_counts
    a_map_count :
    assert property (@(posedge clk) !rst_n || u_cells.map_count_reg == count_ones(free_map));
    a_frame_count :
    assert property (@(posedge clk) !rst_n || u_cells.frame_count_reg == count_ones(frame_mask));
    a_free_total :
    assert property (@(posedge clk) !rst_n || free_total == count_ones(free_map) + prefetched);
  end

endmodule
