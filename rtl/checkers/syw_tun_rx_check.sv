module syw_tun_rx_check #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire design_rst_n,
    input wire s_mac_tready,
    input wire lookup_valid,
    input wire [7:0] lookup_addr,
    input wire lookup_ready,
    input wire [N_LINKS:0] m_dir_valid,
    input wire [9*(N_LINKS+1)-1:0] m_dir_data,
    input wire [N_LINKS:0] m_dir_ready,
    input wire m_in_valid,
    input wire [8:0] m_in_data,
    input wire m_in_ready,
    input wire [1023:0] free_map,
    input wire [1023:0] frame_mask,
    input wire [10:0] free_total,
    input wire running,
    input wire item_ready,
    input wire ctx_we,
    input wire q_res_we,
    input wire q_add_we,
    input wire frame_valid,
    input wire frame_commit,
    input wire frame_rollback,
    input wire new_session,
    input wire tc_write
);

  `include "syw_check_reset.svh"

  property ready_out_of_reset;
    @(posedge clk) rst_n |-> s_mac_tready;
  endproperty
  a_ready :
  assert property (ready_out_of_reset);

  property lookup_held;
    @(posedge clk) disable iff (!rst_n) lookup_valid && !lookup_ready |=> lookup_valid && $stable(
        lookup_addr
    );
  endproperty
  a_lookup_held :
  assert property (lookup_held);

  property in_held;
    @(posedge clk) disable iff (!rst_n) m_in_valid && !m_in_ready |=> m_in_valid && $stable(
        m_in_data
    );
  endproperty
  a_in_held :
  assert property (in_held);

  genvar l;
  generate
    for (l = 0; l <= N_LINKS; l = l + 1) begin : g_lane
      property lane_held;
        @(posedge clk) disable iff (!rst_n)
          m_dir_valid[l] && !m_dir_ready[l] |=> m_dir_valid[l] && $stable(
            m_dir_data[9*l+:9]
        );
      endproperty
      a_lane_held :
      assert property (lane_held);
    end
  endgenerate

  // a cell taken by the open frame is never free
  property cell_owned;
    @(posedge clk) disable iff (!rst_n) (free_map & frame_mask) == 1024'd0;
  endproperty
  a_cell_owned :
  assert property (cell_owned);

  property free_bounded;
    @(posedge clk) disable iff (!rst_n) free_total <= 11'd1024;
  endproperty
  a_free_bounded :
  assert property (free_bounded);

  // the writer is idle while the state initialises or sweeps
  property writer_idle;
    @(posedge clk) disable iff (!rst_n) !running |-> !item_ready && !ctx_we && !q_res_we && !q_add_we;
  endproperty
  a_writer_idle :
  assert property (writer_idle);


  // cover points
  // A cell counts as reused when the free map gives it out a second time.
  // The map is sampled a cycle late, so the first cycle after reset is skipped.
  logic [1023:0] free_map_q;
  logic [1023:0] cell_taken;
  logic [1023:0] cell_reused;
  logic          rst_n_q;
  wire  [1023:0] cell_take = free_map_q & ~free_map;

  always_ff @(posedge clk) begin
    free_map_q <= free_map;
    rst_n_q    <= rst_n;
    if (!rst_n || !rst_n_q) begin
      cell_taken  <= '0;
      cell_reused <= '0;
    end else begin
      cell_taken  <= cell_taken | cell_take;
      cell_reused <= cell_reused | (cell_taken & cell_take);
    end
  end

  wire segment_open = |u_state.ctx_open;

  c_lost_frame_mid_packet :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_state.frame_valid && u_state.gap && segment_open);
  c_bad_frame_mid_packet :
  cover property (@(posedge clk) disable iff (!rst_n) u_state.frame_rollback && segment_open);
  c_queue_full_drop :
  cover property (@(posedge clk) disable iff (!rst_n) u_state.ev_queue_drop);
  c_every_cell_reused :
  cover property (@(posedge clk) disable iff (!rst_n) &cell_reused);
  // at most one time-code record reaches the state unit per frame
  logic tc_held;
  always_ff @(posedge clk) begin
    if (!rst_n || frame_valid || frame_commit || frame_rollback) begin
      tc_held <= 1'b0;
    end else if (tc_write) begin
      tc_held <= 1'b1;
    end
  end

  property one_tcode;
    @(posedge clk) disable iff (!rst_n) tc_write |-> !tc_held;
  endproperty
  a_one_tcode :
  assert property (one_tcode);

  // a frame of a new session starts the sweep of every context
  property session_sweep;
    @(posedge clk) disable iff (!rst_n) frame_valid && new_session |=> !running;
  endproperty
  a_session_sweep :
  assert property (session_sweep);

endmodule

bind syw_tun_rx syw_tun_rx_check #(
    .N_LINKS(N_LINKS)
) u_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .s_mac_tready(s_mac_tready),
    .lookup_valid(lookup_valid),
    .lookup_addr(lookup_addr),
    .lookup_ready(lookup_ready),
    .m_dir_valid(m_dir_valid),
    .m_dir_data(m_dir_data),
    .m_dir_ready(m_dir_ready),
    .m_in_valid(m_in_valid),
    .m_in_data(m_in_data),
    .m_in_ready(m_in_ready),
    .free_map(u_cells.free_map_reg),
    .frame_mask(u_cells.frame_mask_reg),
    .free_total(free_cells),
    .running(u_state.running),
    .item_ready(u_write.s_item_ready),
    .ctx_we(u_write.ctx_we),
    .q_res_we(u_write.q_res_we),
    .q_add_we(u_write.q_add_we),
    .frame_valid(u_write.frame_valid),
    .frame_commit(u_write.frame_commit),
    .frame_rollback(u_write.frame_rollback),
    .new_session(u_state.new_session),
    .tc_write(u_write.tc_write)
);
