module syw_tun_rx_cells_formal #(
    parameter int CELLS  = 4,
    parameter int CELL_W = 2,
    parameter int LANES  = 2,
    parameter int LANE_W = 1
) (
    input logic clk,

    input logic [       1:0] take_count,
    input logic              commit,
    input logic              rollback,
    input logic              commit_queue,
    input logic              release_valid,
    input logic              release_queue,
    input logic [CELL_W-1:0] release_cell
);

  localparam int N_Q = 2;

  logic              rst_n;
  logic [CELL_W-1:0] take_cell0;
  logic [CELL_W-1:0] take_cell1;
  logic [       2:0] take_avail;
  logic [  CELL_W:0] free_total;

  syw_tun_rx_cells #(
      .CELLS (CELLS),
      .CELL_W(CELL_W),
      .LANES (LANES),
      .LANE_W(LANE_W)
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
      held <= '0;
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

  function automatic logic [CELL_W+1:0] count_ones(input logic [CELLS-1:0] bits);
    count_ones = '0;
    for (int c = 0; c < CELLS; c++) count_ones = count_ones + bits[c];
  endfunction

  // free list: a position not yet written since reset names its own cell,
  // and position k is lane k mod LANES of list word k / LANES
  wire [CELL_W:0] read_pos = u_cells.read_pos_reg;
  wire [CELL_W:0] write_pos = u_cells.write_pos_reg;
  wire [CELL_W:0] listed = write_pos - read_pos;
  wire lapped = u_cells.write_lapped_reg;
  logic [CELLS-1:0][CELL_W-1:0] list_entries;
  always_comb begin
    for (int k = 0; k < CELLS; k++) begin
      list_entries[k] = u_cells.u_list_ram.g_model.storage_reg[k>>LANE_W][CELL_W*(k&(LANES-1))+:CELL_W];
    end
  end

  function automatic logic [CELL_W-1:0] entry_at(input logic [CELL_W:0] position);
    entry_at = (!lapped && !position[CELL_W]) ? position[CELL_W-1:0] : list_entries[position[CELL_W-1:0]];
  endfunction

  // cells listed from start for count positions
  function automatic logic [CELLS-1:0] cells_in(input logic [CELL_W:0] start, input logic [CELL_W:0] count);
    cells_in = '0;
    for (int k = 0; k < CELLS; k++) begin
      if (k < count) cells_in[entry_at(start + k[CELL_W:0])] = 1'b1;
    end
  endfunction

  wire [CELL_W:0] frame_pos = u_cells.frame_pos_reg;
  wire [CELL_W+1:0] outstanding = (CELL_W + 2)'(u_cells.prefetch_count_reg) + (CELL_W + 2)'(u_cells.fetch_valid_reg);
  wire [CELLS-1:0] in_list = cells_in(read_pos, listed);
  wire [CELL_W:0] frame_taken = read_pos - frame_pos - outstanding[CELL_W:0];
  wire [CELLS-1:0] in_frame_region = cells_in(frame_pos, frame_taken);

  // fetched from the list, not yet in the prefetch queue
  logic [CELLS-1:0] in_flight;
  always_comb begin
    in_flight = '0;
    if (u_cells.fetch_valid_reg) in_flight[u_cells.push_cell] = 1'b1;
  end

  // prefetched cells, in queue order
  wire [1:0] read_ptr = u_cells.prefetch_rd_reg;
  wire [2:0] prefetched = u_cells.prefetch_count_reg;
  logic [CELLS-1:0] in_prefetch;
  logic [3:0][CELL_W-1:0] queued;
  always_comb begin
    in_prefetch = '0;
    for (int k = 0; k < 4; k++) begin
      queued[k] = u_cells.prefetch_reg[read_ptr+k[1:0]];
      if (k < prefetched) in_prefetch[queued[k]] = 1'b1;
    end
  end

  // every cell is in exactly one place
  for (genvar c = 0; c < CELLS; c++) begin : g_cell
    wire [5:0] places = {in_list[c], in_flight[c], in_prefetch[c], frame_cells[c], held[0][c], held[1][c]};
    a_one_place :
    assert property (@(posedge clk) !rst_n || (places != 0 && (places & (places - 1'b1)) == 0));
  end

  // and only once: the places add up to the cell count, as does free_total
  a_counted_once :
  assert property (@(posedge clk) !rst_n || {1'b0, listed} + outstanding + count_ones(frame_cells) +
      count_ones(held[0]) + count_ones(held[1]) == CELLS);
  a_frame_region :
  assert property (@(posedge clk) !rst_n || {1'b0, read_pos - frame_pos} == count_ones(frame_cells) + outstanding);

  // induction strengthening: a rollback rewinds over exactly the frame and
  // its prefetched cells, the fetch in flight is the entry just passed, and
  // the write position is behind reset naming until it laps
  a_region_cells :
  assert property (@(posedge clk) !rst_n || in_frame_region == frame_cells);
  for (genvar k = 0; k < 3; k++) begin : g_prefetch_entry
    a_prefetch_entry :
    assert property (@(posedge clk) !rst_n || k >= prefetched ||
        queued[k] == entry_at(read_pos - outstanding[CELL_W:0] + k[CELL_W:0]));
  end
  a_fetch_entry :
  assert property (@(posedge clk) !rst_n || !u_cells.fetch_valid_reg || u_cells.push_cell == entry_at(read_pos - 1'b1));
  a_unlapped :
  assert property (@(posedge clk) !rst_n || lapped || (write_pos[CELL_W] && read_pos <= write_pos && frame_pos <= read_pos));
  a_prefetch_pointers :
  assert property (@(posedge clk) !rst_n || u_cells.prefetch_wr_reg == read_ptr + prefetched[1:0]);
  a_prefetch_bound :
  assert property (@(posedge clk) !rst_n || outstanding <= (CELL_W + 2)'(3));
  a_free_total :
  assert property (@(posedge clk) !rst_n || {1'b0, free_total} == {1'b0, listed} + outstanding);
  a_no_word_clash :
  assert property (@(posedge clk) !rst_n || !(u_cells.u_list_ram.ren && u_cells.u_list_ram.wen &&
                                             u_cells.u_list_ram.raddr == u_cells.u_list_ram.waddr));

endmodule
