module syw_tun_rx_check #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire design_rst_n,
    input wire s_mac_tvalid,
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
    input wire [9:0] take_cell0,
    input wire [9:0] take_cell1,
    input wire [1:0] take_count,
    input wire cells_commit,
    input wire cells_rollback,
    input wire [10:0] free_total,
    input wire running,
    input wire item_ready,
    input wire item_valid,
    input wire item_push,
    input wire [3:0] item_count,
    input wire [34:0] item_head,
    input wire [34:0] item_stored,
    input wire route_valid,
    input wire route_spill,
    input wire [4:0] route_queue,
    input wire [2:0] route_count,
    input wire [1:0] route_pending,
    input wire resp_valid,
    input wire [N_LINKS+10:0] route_head,
    input wire [N_LINKS+10:0] route_stored,
    input wire ctx_we,
    input wire q_res_we,
    input wire q_add_we,
    input wire data_we,
    input wire release_valid,
    input wire [9:0] release_cell,
    input wire read_en,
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

  // Shadow of the free cells and of the open frame's cells, kept here
  // because the cell list does not hold a map.
  reg [1023:0] shadow_free_reg;
  reg [1023:0] shadow_frame_reg;
  reg [1023:0] shadow_free_next;
  reg [1023:0] shadow_frame_next;
  always @(*) begin
    shadow_free_next  = shadow_free_reg;
    shadow_frame_next = shadow_frame_reg;
    if (take_count != 2'd0) begin
      shadow_free_next[take_cell0]  = 1'b0;
      shadow_frame_next[take_cell0] = 1'b1;
    end
    if (take_count == 2'd2) begin
      shadow_free_next[take_cell1]  = 1'b0;
      shadow_frame_next[take_cell1] = 1'b1;
    end
    if (release_valid) begin
      shadow_free_next[release_cell] = 1'b1;
    end
    if (cells_rollback) begin
      shadow_free_next = shadow_free_next | shadow_frame_reg;
    end
    if (cells_commit || cells_rollback) begin
      shadow_frame_next = 1024'd0;
    end
  end
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_free_reg  <= {1024{1'b1}};
      shadow_frame_reg <= 1024'd0;
    end else begin
      shadow_free_reg  <= shadow_free_next;
      shadow_frame_reg <= shadow_frame_next;
    end
  end

  property take_free;
    @(posedge clk) disable iff (!rst_n)
      take_count != 2'd0 |-> shadow_free_reg[take_cell0] &&
        (take_count != 2'd2 || shadow_free_reg[take_cell1] && take_cell1 != take_cell0);
  endproperty
  a_take_free :
  assert property (take_free);

  property free_counted;
    @(posedge clk) disable iff (!rst_n) {21'd0, free_total} == $countones(
        shadow_free_reg
    );
  endproperty
  a_free_counted :
  assert property (free_counted);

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

  // parser's head registers against the queue entries they stand for
  // The entries are never reset, so the head is compared only while the queue
  // holds an entry. Otherwise a four-state simulator reads X on both sides.
  property item_head_matches;
    @(posedge clk) disable iff (!rst_n) item_valid |-> item_head == item_stored;
  endproperty
  a_item_head_matches :
  assert property (item_head_matches);

  property route_head_matches;
    @(posedge clk) disable iff (!rst_n) route_valid |-> route_head == route_stored;
  endproperty
  a_route_head_matches :
  assert property (route_head_matches);

  // parser queues are never pushed while full
  property item_push_room;
    @(posedge clk) disable iff (!rst_n) item_push |-> item_count < 4'd8;
  endproperty
  a_item_push_room :
  assert property (item_push_room);

  property route_push_room;
    @(posedge clk) disable iff (!rst_n) resp_valid |-> route_count < 3'd4;
  endproperty
  a_route_push_room :
  assert property (route_push_room);

  // A response pushes into the route queue whatever its count, so one that
  // no lookup asked for could overwrite the head entry.
  property resp_pending;
    @(posedge clk) disable iff (!rst_n) resp_valid |-> route_pending != 2'd0;
  endproperty
  a_resp_pending :
  assert property (resp_pending);

  // routes that are not spilled name queue 1 to N_LINKS + 2
  property route_queue_range;
    @(posedge clk) disable iff (!rst_n)
      route_valid && !route_spill |-> route_queue >= 5'd1 && route_queue <= 5'(N_LINKS + 2);
  endproperty
  a_route_queue_range :
  assert property (route_queue_range);

  // readers free only cells that are taken and committed
  property release_owned;
    @(posedge clk) disable iff (!rst_n)
      release_valid |-> !shadow_free_reg[release_cell] && !shadow_frame_reg[release_cell];
  endproperty
  a_release_owned :
  assert property (release_owned);

  // the writer never waits for a read
  property read_yields;
    @(posedge clk) disable iff (!rst_n) !data_we || !read_en;
  endproperty
  a_read_yields :
  assert property (read_yields);

  // The engine's visit budget assumes at most n/2 + 1 cell writes in any n
  // cycles: the level rises in a write cycle and falls in an idle one.
  reg [2:0] write_level_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      write_level_reg <= 3'd0;
    end else if (data_we) begin
      write_level_reg <= write_level_reg == 3'd7 ? 3'd7 : write_level_reg + 3'd1;
    end else if (write_level_reg != 3'd0) begin
      write_level_reg <= write_level_reg - 3'd1;
    end
  end

  property write_density;
    @(posedge clk) disable iff (!rst_n) write_level_reg <= 3'd2;
  endproperty
  a_write_density :
  assert property (write_density);

  // The engine's sizing counts on at most one cell write per MAC beat over
  // time, because a write takes a record header and a data unit, or eight
  // data units. The count of beats not yet matched by a write saturates far
  // above the input buffering.
  logic [10:0] beat_credit;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_credit <= '0;
    end else begin
      beat_credit <= beat_credit + 11'(s_mac_tvalid && s_mac_tready && beat_credit != '1) - 11'(data_we);
    end
  end

  a_write_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n) data_we |-> beat_credit != '0);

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

  // Only the lane of the routed queue keeps a route, and it must take it
  // from the descriptor that a first segment wrote into the queue's reserved
  // cell, never from one written for a later segment or by a sweep.
  localparam int N_Q = N_LINKS + 2;
  localparam [2:0] ITEM_DATA = 3'd2;
  localparam [1:0] REC_ROUTE = 2'd1;
  localparam [1:0] REC_STORE = 2'd2;

  logic [1023:0] head_written;
  wire head_write = u_write.running && u_write.s_item_kind == ITEM_DATA &&
      (u_write.rec_mode_reg == REC_ROUTE || u_write.rec_mode_reg == REC_STORE && u_write.rec_head_reg);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_written <= '0;
    end else if (u_write.desc_we) begin
      head_written[u_write.desc_waddr] <= head_write;
    end
  end

  // the route reaches the lane from the head read of a routed queue visit
  wire route_taken = u_engine.desc_ren && u_engine.active_head && u_engine.active_queue == 5'(N_Q - 1);
  wire [9:0] route_cell = u_engine.desc_raddr;

  a_route_from_head :
  assert property (@(posedge clk) disable iff (!rst_n) !route_taken || head_written[route_cell]);

  // Registers that judge a frame are those of the cycle in which the parser
  // takes its first unit. The header fields are collected here from the
  // parser's units and judged against those registers when the frame passes
  // the filter.
  localparam [3:0] P_ETH = 4'd0;
  localparam [3:0] P_THDR0 = 4'd1;
  localparam [15:0] VLAN_TPID = 16'h8100;

  wire header_take = u_parse.take && u_parse.state_reg == P_ETH;
  wire [15:0] unit_type = {u_parse.unit_data[23:16], u_parse.unit_data[31:24]};
  wire first_take = header_take && u_parse.eth_pos_reg == 2'd0;

  logic taken_valid;
  logic taken_tunnel_en;
  logic [47:0] taken_mac_local;
  logic taken_vlan_en;
  logic [11:0] taken_vlan_vid;
  logic [15:0] taken_ethertype;
  logic [15:0] taken_sync_ethertype;
  logic [47:0] seen_dst;
  logic [15:0] seen_type;
  logic [11:0] seen_vid;
  logic [15:0] seen_inner_type;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_valid <= 1'b0;
    end else if (first_take) begin
      taken_valid <= 1'b1;
      taken_tunnel_en <= u_parse.cfg_tunnel_en;
      taken_mac_local <= u_parse.cfg_mac_local;
      taken_vlan_en <= u_parse.cfg_vlan_en;
      taken_vlan_vid <= u_parse.cfg_vlan_vid;
      taken_ethertype <= u_parse.cfg_ethertype;
      taken_sync_ethertype <= u_parse.cfg_sync_ethertype;
      seen_dst <= u_parse.dst;
    end
    if (header_take && u_parse.eth_pos_reg == 2'd2) begin
      seen_type <= unit_type;
    end
    if (header_take && u_parse.eth_pos_reg == 2'd3) begin
      seen_vid <= {u_parse.unit_data[3:0], u_parse.unit_data[15:8]};
      seen_inner_type <= unit_type;
    end
  end

  logic header_was_eth;
  always_ff @(posedge clk) header_was_eth <= u_parse.state_reg == P_ETH;

  wire frame_tagged = seen_type == VLAN_TPID;
  wire filter_passed = u_parse.state_reg == P_THDR0 && header_was_eth;

  a_filter_taken_values :
  assert property (@(posedge clk) disable iff (!rst_n)
    filter_passed |-> taken_valid && taken_tunnel_en && seen_dst == taken_mac_local &&
      seen_type != taken_sync_ethertype &&
      (taken_vlan_en ? frame_tagged && seen_vid == taken_vlan_vid &&
         seen_inner_type == taken_ethertype && seen_inner_type != taken_sync_ethertype
       : !frame_tagged && seen_type == taken_ethertype));

  a_sync_taken_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    header_take && u_parse.sync_next && !u_parse.sync_reg |-> unit_type == taken_sync_ethertype);

  // every receive event a frame can carry is held without a wrap
  localparam int EV_FRAME_MAX = 65535 + N_LINKS + 1;
  for (genvar e = 0; e < 7; e++) begin : g_event_bound
    a_event_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(u_state.pend_reg[e]) <= EV_FRAME_MAX && 32'(u_state.owed_reg[e]) <= EV_FRAME_MAX);
  end

  // cover points
  // A cell counts as reused when it is taken a second time.
  logic [1023:0] cell_taken;
  logic [1023:0] cell_reused;
  logic [1023:0] cell_take;

  always_comb begin
    cell_take = '0;
    if (take_count != 2'd0) cell_take[take_cell0] = 1'b1;
    if (take_count == 2'd2) cell_take[take_cell1] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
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
  c_spill_table :
  cover property (@(posedge clk) disable iff (!rst_n) u_state.ev_spill_table);

  // a table-error spill is never counted as another spill too
  a_spill_table_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(u_write.pend_inc[6] && u_write.pend_inc[5]));
  c_setting_in_header :
  cover property (@(posedge clk) disable iff (!rst_n)
    header_take && u_parse.eth_pos_reg != 2'd0 &&
      {u_parse.cfg_vlan_en, u_parse.cfg_vlan_vid, u_parse.cfg_ethertype, u_parse.cfg_sync_ethertype} !=
      {taken_vlan_en, taken_vlan_vid, taken_ethertype, taken_sync_ethertype});
  c_every_cell_reused :
  cover property (@(posedge clk) disable iff (!rst_n) &cell_reused);
  // properties proved in formal/cells
  // the proof holds the queues and contexts as free users, and the shadow
  // maps above stand in for them here
  wire [10:0] formal_read_pos = u_cells.read_pos_reg;
  wire [10:0] formal_frame_pos = u_cells.frame_pos_reg;
  wire formal_fetching = u_cells.fetch_valid_reg;
  wire [9:0] formal_fetch_cell = u_cells.push_cell;
  wire [2:0] formal_prefetched = u_cells.prefetch_count_reg;
  wire [1:0] formal_read_ptr = u_cells.prefetch_rd_reg;
  wire [9:0] formal_slot0 = u_cells.prefetch_reg[formal_read_ptr];
  wire [9:0] formal_slot1 = u_cells.prefetch_reg[formal_read_ptr+2'd1];
  wire [9:0] formal_slot2 = u_cells.prefetch_reg[formal_read_ptr+2'd2];
  wire [10:0] formal_outstanding = {8'd0, formal_prefetched} + {10'd0, formal_fetching};
  wire [10:0] formal_listed = u_cells.write_pos_reg - formal_read_pos;

  // the registered free count against the positions it stands for
  a_formal_free_register :
  assert property (@(posedge clk) disable iff (!rst_n) free_total == formal_listed + formal_outstanding);

  a_formal_frame_region :
  assert property (@(posedge clk) disable iff (!rst_n)
    formal_read_pos - formal_frame_pos == 11'($countones(
      shadow_frame_reg
  )) + formal_outstanding);
  a_formal_prefetch_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (formal_prefetched < 3'd1 || shadow_free_reg[formal_slot0]) &&
    (formal_prefetched < 3'd2 || shadow_free_reg[formal_slot1]) &&
    (formal_prefetched < 3'd3 || shadow_free_reg[formal_slot2]) &&
    (!formal_fetching || shadow_free_reg[formal_fetch_cell]));
  a_formal_prefetch_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    (formal_prefetched < 3'd2 || formal_slot0 != formal_slot1) &&
    (formal_prefetched < 3'd3 || (formal_slot0 != formal_slot2 && formal_slot1 != formal_slot2)) &&
    (!formal_fetching || ((formal_prefetched < 3'd1 || formal_fetch_cell != formal_slot0) &&
        (formal_prefetched < 3'd2 || formal_fetch_cell != formal_slot1) &&
        (formal_prefetched < 3'd3 || formal_fetch_cell != formal_slot2))));
  a_formal_take_contract :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_count != 2'd3 && {1'b0, take_count} <= formal_prefetched && !(cells_rollback && take_count != 2'd0) &&
      !(cells_commit && cells_rollback));

endmodule

bind syw_tun_rx syw_tun_rx_check #(
    .N_LINKS(N_LINKS)
) u_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .s_mac_tvalid(s_mac_tvalid),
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
    .take_cell0(take_cell0),
    .take_cell1(take_cell1),
    .take_count(take_count),
    .cells_commit(cells_commit),
    .cells_rollback(cells_rollback),
    .free_total(free_cells),
    .running(u_state.running),
    .item_ready(u_write.s_item_ready),
    .item_valid(item_valid),
    .item_push(u_parse.item_push),
    .item_count(u_parse.item_count_reg),
    .item_head(u_parse.item_head_reg),
    .item_stored(u_parse.item_reg[u_parse.item_rd_reg]),
    .route_valid(route_valid),
    .route_spill(route_spill),
    .route_queue(route_queue),
    .route_count(u_parse.route_count_reg),
    .route_pending(u_parse.route_pending_reg),
    .resp_valid(resp_valid),
    .route_head(u_parse.route_head_reg),
    .route_stored(u_parse.route_reg[u_parse.route_rd_reg]),
    .ctx_we(u_write.ctx_we),
    .q_res_we(u_write.q_res_we),
    .q_add_we(u_write.q_add_we),
    .data_we(u_write.data_we),
    .release_valid(release_valid),
    .release_cell(release_cell),
    .read_en(u_engine.data_read),
    .frame_valid(u_write.frame_valid),
    .frame_commit(u_write.frame_commit),
    .frame_rollback(u_write.frame_rollback),
    .new_session(u_state.new_session),
    .tc_write(u_write.tc_write)
);
