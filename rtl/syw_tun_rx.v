`include "syw_defs.vh"

module syw_tun_rx #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // frames from the MAC, tuser on the last beat marks a bad frame
    input  wire [`SYW_MAC_DATA_W-1:0] s_mac_tdata,
    input  wire [`SYW_MAC_KEEP_W-1:0] s_mac_tkeep,
    input  wire                       s_mac_tvalid,
    output wire                       s_mac_tready,
    input  wire                       s_mac_tlast,
    input  wire                       s_mac_tuser,

    // controls
    input wire                                 cfg_tunnel_en,
    input wire [          `SYW_MAC_ADDR_W-1:0] cfg_mac_local,
    input wire                                 cfg_vlan_en,
    input wire [               `SYW_VID_W-1:0] cfg_vlan_vid,
    input wire [                         15:0] cfg_ethertype,
    input wire [                         15:0] cfg_sync_ethertype,
    input wire [`SYW_QLIMIT_W*(N_LINKS+2)-1:0] cfg_queue_limit,
    input wire [               `SYW_HOL_W-1:0] cfg_hol_timeout,
    input wire [                  N_LINKS+1:0] cfg_allowed,

    // route lookup as source N_LINKS+2
    output wire                        lookup_valid,
    output wire [     `SYW_ADDR_W-1:0] lookup_addr,
    input  wire                        lookup_ready,
    input  wire                        resp_valid,
    input  wire [         N_LINKS+1:0] resp_mask,
    input  wire                        resp_delete,
    input  wire                        resp_multi,
    input  wire [`SYW_LK_STATUS_W-1:0] resp_status,

    // direct lanes to outputs 1 to N_LINKS+1
    output wire [                  N_LINKS:0] dir_req_valid,
    input  wire [                  N_LINKS:0] dir_grant,
    output wire [                  N_LINKS:0] m_dir_valid,
    output wire [`SYW_CHAR_W*(N_LINKS+1)-1:0] m_dir_data,
    input  wire [                  N_LINKS:0] m_dir_ready,
    input  wire [                  N_LINKS:0] out_running,

    // regular input N_LINKS+2 of the crossbar
    output wire                   req_valid,
    output wire [    N_LINKS+1:0] req_mask,
    output wire                   req_multi,
    input  wire                   grant,
    output wire                   m_in_valid,
    output wire [`SYW_CHAR_W-1:0] m_in_data,
    input  wire                   m_in_ready,

    // received time-codes
    output wire                       tc_valid,
    output wire [`SYW_TC_VALUE_W-1:0] tc_value,
    output wire [`SYW_TC_FLAGS_W-1:0] tc_flags,

    // status and events
    output wire [`SYW_TUN_CELL_W:0] free_cells,
    output wire [             15:0] rx_sequence,
    output wire [             15:0] rx_session,
    output wire [ `SYW_EV_RX_W-1:0] evt
);

  localparam N_SRC = N_LINKS + 1;
  localparam N_Q = N_LINKS + 2;
  localparam CW = `SYW_TUN_CELL_W;
  localparam DESC_W = 36 + N_Q;

  // parser to writer
  wire                         item_valid;
  wire [                  2:0] item_kind;
  wire [                 31:0] item_data;
  wire                         item_ready;
  wire                         route_valid;
  wire                         route_spill;
  wire                         route_table;
  wire [                  4:0] route_queue;
  wire                         route_delete;
  wire                         route_multi;
  wire [              N_Q-1:0] route_mask;
  wire                         route_ready;
  wire                         ev_ignored;

  // cells
  wire [               CW-1:0] take_cell0;
  wire [               CW-1:0] take_cell1;
  wire [                  2:0] take_avail;
  wire [                  1:0] take_count;
  wire                         cells_commit;
  wire                         cells_rollback;
  wire [                 CW:0] free_total;
  wire                         release_valid;
  wire [               CW-1:0] release_cell;
  wire [                  4:0] release_queue;

  // rams
  wire                         data_we;
  wire [                 CW:0] data_waddr;
  wire [                255:0] data_wdata;
  wire [                255:0] data_rdata;
  wire                         desc_we;
  wire [               CW-1:0] desc_waddr;
  wire [           DESC_W-1:0] desc_wdata;
  wire [           DESC_W-1:0] desc_rdata;

  // committed state
  wire                         init_done;
  wire [            N_SRC-1:0] ctx_open;
  wire [         CW*N_SRC-1:0] ctx_res;
  wire [           CW*N_Q-1:0] queue_res;

  // writer to state
  wire                         frame_valid;
  wire [                 15:0] frame_sequence;
  wire [                 15:0] frame_session;
  wire                         frame_restart;
  wire                         frame_off;
  wire                         frame_commit;
  wire                         frame_rollback;
  wire                         tc_write;
  wire [                  7:0] tc_code;
  wire [                  6:0] pend_inc;
  wire                         ctx_we;
  wire [                  4:0] ctx_widx;
  wire [                  1:0] ctx_wstate;
  wire [               CW-1:0] ctx_wres;
  wire [                  4:0] ctx_wqueue;
  wire                         q_res_we;
  wire [                  4:0] q_widx;
  wire [               CW-1:0] q_wres;
  wire                         q_add_we;
  wire [                  4:0] q_add_idx;
  wire [                  2:0] q_add;
  wire                         init_take;
  wire                         running;
  wire                         sweep_close;
  wire [               CW-1:0] sweep_cell;
  wire [                  4:0] sweep_source;
  wire [          2*N_SRC-1:0] ctx_state_w;
  wire [         CW*N_SRC-1:0] ctx_res_w;
  wire [          5*N_SRC-1:0] ctx_queue_w;
  wire [           CW*N_Q-1:0] q_res_w;
  wire [`SYW_QLIMIT_W*N_Q-1:0] q_count_w;

  wire                         ev_frame;
  wire                         ev_bad;
  wire                         ev_gap;
  wire                         ev_orphan;
  wire                         ev_queue_drop;
  wire                         ev_no_cell;
  wire                         ev_eep_end;
  wire                         ev_spill;
  wire                         ev_spill_table;

  syw_tun_rx_parse #(
      .N_LINKS(N_LINKS)
  ) u_parse (
      .clk(clk),
      .rst_n(rst_n),
      .s_mac_tdata(s_mac_tdata),
      .s_mac_tkeep(s_mac_tkeep),
      .s_mac_tvalid(s_mac_tvalid),
      .s_mac_tready(s_mac_tready),
      .s_mac_tlast(s_mac_tlast),
      .s_mac_tuser(s_mac_tuser),
      .cfg_tunnel_en(cfg_tunnel_en),
      .cfg_mac_local(cfg_mac_local),
      .cfg_vlan_en(cfg_vlan_en),
      .cfg_vlan_vid(cfg_vlan_vid),
      .cfg_ethertype(cfg_ethertype),
      .cfg_sync_ethertype(cfg_sync_ethertype),
      .lookup_valid(lookup_valid),
      .lookup_addr(lookup_addr),
      .lookup_ready(lookup_ready),
      .resp_valid(resp_valid),
      .resp_mask(resp_mask),
      .resp_delete(resp_delete),
      .resp_multi(resp_multi),
      .resp_status(resp_status),
      .m_item_valid(item_valid),
      .m_item_kind(item_kind),
      .m_item_data(item_data),
      .m_item_ready(item_ready),
      .m_route_valid(route_valid),
      .m_route_spill(route_spill),
      .m_route_table(route_table),
      .m_route_queue(route_queue),
      .m_route_delete(route_delete),
      .m_route_multi(route_multi),
      .m_route_mask(route_mask),
      .m_route_ready(route_ready),
      .ignored(ev_ignored)
  );

  syw_tun_rx_write #(
      .N_LINKS(N_LINKS),
      .DESC_W (DESC_W)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .s_item_valid(item_valid),
      .s_item_kind(item_kind),
      .s_item_data(item_data),
      .s_item_ready(item_ready),
      .s_route_valid(route_valid),
      .s_route_spill(route_spill),
      .s_route_table(route_table),
      .s_route_queue(route_queue),
      .s_route_delete(route_delete),
      .s_route_multi(route_multi),
      .s_route_mask(route_mask),
      .s_route_ready(route_ready),
      .cfg_queue_limit(cfg_queue_limit),
      .cfg_allowed(cfg_allowed),
      .take_cell0(take_cell0),
      .take_cell1(take_cell1),
      .take_avail(take_avail),
      .take_count(take_count),
      .cells_rollback(cells_rollback),
      .free_total(free_total),
      .data_we(data_we),
      .data_waddr(data_waddr),
      .data_wdata(data_wdata),
      .desc_we(desc_we),
      .desc_waddr(desc_waddr),
      .desc_wdata(desc_wdata),
      .frame_valid(frame_valid),
      .frame_sequence(frame_sequence),
      .frame_session(frame_session),
      .frame_restart(frame_restart),
      .frame_off(frame_off),
      .frame_commit(frame_commit),
      .frame_rollback(frame_rollback),
      .tc_write(tc_write),
      .tc_code(tc_code),
      .pend_inc(pend_inc),
      .ctx_we(ctx_we),
      .ctx_widx(ctx_widx),
      .ctx_wstate(ctx_wstate),
      .ctx_wres(ctx_wres),
      .ctx_wqueue(ctx_wqueue),
      .q_res_we(q_res_we),
      .q_widx(q_widx),
      .q_wres(q_wres),
      .q_add_we(q_add_we),
      .q_add_idx(q_add_idx),
      .q_add(q_add),
      .init_take(init_take),
      .running(running),
      .sweep_close(sweep_close),
      .sweep_cell(sweep_cell),
      .sweep_source(sweep_source),
      .ctx_state_w(ctx_state_w),
      .ctx_res_w(ctx_res_w),
      .ctx_queue_w(ctx_queue_w),
      .q_res_w(q_res_w),
      .q_count_w(q_count_w)
  );

  syw_tun_rx_state #(
      .N_LINKS(N_LINKS)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .frame_valid(frame_valid),
      .frame_sequence(frame_sequence),
      .frame_session(frame_session),
      .frame_restart(frame_restart),
      .frame_off(frame_off),
      .frame_commit(frame_commit),
      .frame_rollback(frame_rollback),
      .tc_write(tc_write),
      .tc_code(tc_code),
      .pend_inc(pend_inc),
      .ctx_we(ctx_we),
      .ctx_widx(ctx_widx),
      .ctx_wstate(ctx_wstate),
      .ctx_wres(ctx_wres),
      .ctx_wqueue(ctx_wqueue),
      .q_res_we(q_res_we),
      .q_widx(q_widx),
      .q_wres(q_wres),
      .q_add_we(q_add_we),
      .q_add_idx(q_add_idx),
      .q_add(q_add),
      .take_cell0(take_cell0),
      .take_avail(take_avail),
      .init_take(init_take),
      .cells_commit(cells_commit),
      .release_valid(release_valid),
      .release_queue(release_queue),
      .running(running),
      .sweep_close(sweep_close),
      .sweep_cell(sweep_cell),
      .sweep_source(sweep_source),
      .ctx_state_w(ctx_state_w),
      .ctx_res_w(ctx_res_w),
      .ctx_queue_w(ctx_queue_w),
      .q_res_w(q_res_w),
      .q_count_w(q_count_w),
      .init_done(init_done),
      .ctx_open(ctx_open),
      .ctx_res(ctx_res),
      .queue_res(queue_res),
      .tc_valid(tc_valid),
      .tc_value(tc_value),
      .tc_flags(tc_flags),
      .rx_sequence(rx_sequence),
      .rx_session(rx_session),
      .ev_frame(ev_frame),
      .ev_bad(ev_bad),
      .ev_gap(ev_gap),
      .ev_orphan(ev_orphan),
      .ev_queue_drop(ev_queue_drop),
      .ev_no_cell(ev_no_cell),
      .ev_eep_end(ev_eep_end),
      .ev_spill(ev_spill),
      .ev_spill_table(ev_spill_table)
  );

  syw_tun_rx_cells #(
      .CELLS (1 << CW),
      .CELL_W(CW)
  ) u_cells (
      .clk(clk),
      .rst_n(rst_n),
      .take_cell0(take_cell0),
      .take_cell1(take_cell1),
      .take_avail(take_avail),
      .take_count(take_count),
      .commit(cells_commit),
      .rollback(cells_rollback),
      .release_valid(release_valid),
      .release_cell(release_cell),
      .free_total(free_total)
  );

  assign free_cells = free_total;

  // one read engine serves every queue lane in turn
  localparam LINK_DEPTH = 16;
  localparam FAST_DEPTH = 32;

  wire [          3*N_Q-1:0] lane_state;
  wire [            N_Q-1:0] lane_head_ready;
  wire [            N_Q-1:0] lane_hungry;
  wire [          6*N_Q-1:0] lane_room;
  wire [          5*N_Q-1:0] lane_tail;
  wire [            N_Q-1:0] head_load;
  wire [            N_Q-1:0] head_mask;
  wire                       head_multi;
  wire [            N_Q-1:0] fill;
  wire [                4:0] fill_count;
  wire [              127:0] fill_data;
  wire [               31:0] fill_enable;
  wire [            N_Q-1:0] finish;
  wire                       finish_eep;
  wire                       desc_ren;
  wire [             CW-1:0] desc_raddr;
  wire                       data_read;
  wire [               CW:0] data_raddr;
  wire [            N_Q-1:0] out_req;
  wire [        N_Q*N_Q-1:0] out_mask;
  wire [            N_Q-1:0] out_multi;
  wire [            N_Q-1:0] out_grant;
  wire [            N_Q-1:0] lane_valid;
  wire [`SYW_CHAR_W*N_Q-1:0] lane_data;
  wire [            N_Q-1:0] lane_ready;
  wire [            N_Q-1:0] ev_timeout;

  syw_tun_rx_engine #(
      .N_LINKS(N_LINKS),
      .DESC_W (DESC_W)
  ) u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .commit(cells_commit),
      .queue_res(queue_res),
      .ctx_open(ctx_open),
      .ctx_res(ctx_res),
      .lane_state(lane_state),
      .lane_head_ready(lane_head_ready),
      .lane_hungry(lane_hungry),
      .lane_room(lane_room),
      .lane_tail(lane_tail),
      .desc_ren(desc_ren),
      .desc_raddr(desc_raddr),
      .desc_rdata(desc_rdata),
      .data_busy(data_we),
      .data_read(data_read),
      .data_raddr(data_raddr),
      .data_rdata(data_rdata),
      .release_valid(release_valid),
      .release_cell(release_cell),
      .release_queue(release_queue),
      .head_load(head_load),
      .head_mask(head_mask),
      .head_multi(head_multi),
      .fill(fill),
      .fill_count(fill_count),
      .fill_data(fill_data),
      .fill_enable(fill_enable),
      .finish(finish),
      .finish_eep(finish_eep)
  );

  syw_ram_1rw #(
      .WORDS (2 << CW),
      .WIDTH (256),
      .ADDR_W(CW + 1)
  ) u_data_ram (
      .clk(clk),
      .ce(data_we || data_read),
      .we(data_we),
      .addr(data_we ? data_waddr : data_raddr),
      .wdata(data_wdata),
      .rdata(data_rdata)
  );

  syw_ram_1r1w #(
      .WORDS (1 << CW),
      .WIDTH (DESC_W),
      .ADDR_W(CW)
  ) u_desc_ram (
      .clk  (clk),
      .ren  (desc_ren),
      .raddr(desc_raddr),
      .rdata(desc_rdata),
      .wen  (desc_we),
      .waddr(desc_waddr),
      .wdata(desc_wdata),
      .wmask({DESC_W{1'b1}})
  );

  // head-of-line timer steps
  // Every lane keeps the step count at which its timeout falls, taken from
  // one shared count and adder, in place of a counter of its own.
  reg [`SYW_HOL_UNIT_LOG2-1:0] hol_prescale_reg;
  reg [`SYW_HOL_W-1:0] hol_count_reg;
  wire hol_tick = hol_prescale_reg == {`SYW_HOL_UNIT_LOG2{1'b1}};
  wire [`SYW_HOL_W-1:0] hol_count_next = hol_count_reg + 1'b1;
  wire [`SYW_HOL_W-1:0] hol_deadline = hol_count_reg + cfg_hol_timeout;
  wire hol_enable = cfg_hol_timeout != {`SYW_HOL_W{1'b0}};
  always @(posedge clk) begin
    if (!rst_n) begin
      hol_prescale_reg <= {`SYW_HOL_UNIT_LOG2{1'b0}};
      hol_count_reg <= {`SYW_HOL_W{1'b0}};
    end else begin
      hol_prescale_reg <= hol_prescale_reg + 1'b1;
      if (hol_tick) begin
        hol_count_reg <= hol_count_next;
      end
    end
  end

  genvar q;
  generate
    for (q = 0; q < N_Q; q = q + 1) begin : g_lane
      syw_tun_rx_lane #(
          .N_LINKS(N_LINKS),
          .DEPTH  (q < N_LINKS ? LINK_DEPTH : FAST_DEPTH),
          .ROUTED (q == N_Q - 1)
      ) u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .head_load(head_load[q]),
          .head_mask(head_mask),
          .head_multi(head_multi),
          .fill(fill[q]),
          .fill_count(fill_count),
          .fill_data(fill_data),
          .fill_enable(fill_enable),
          .finish(finish[q]),
          .finish_eep(finish_eep),
          .state(lane_state[3*q+:3]),
          .head_ready(lane_head_ready[q]),
          .hungry(lane_hungry[q]),
          .room(lane_room[6*q+:6]),
          .tail(lane_tail[5*q+:5]),
          .out_req(out_req[q]),
          .out_mask(out_mask[N_Q*q+:N_Q]),
          .out_multi(out_multi[q]),
          .out_grant(out_grant[q]),
          .m_valid(lane_valid[q]),
          .m_data(lane_data[`SYW_CHAR_W*q+:`SYW_CHAR_W]),
          .m_ready(lane_ready[q]),
          .hol_tick(hol_tick),
          .hol_next(hol_count_next),
          .hol_deadline(hol_deadline),
          .hol_enable(hol_enable),
          .ev_timeout(ev_timeout[q])
      );
    end
  endgenerate

  // queues 1 to N_LINKS+1 are the direct lanes, the last queue is input N_LINKS+2
  assign dir_req_valid = out_req[N_Q-2:0];
  assign out_grant = {grant, dir_grant};
  assign m_dir_valid = lane_valid[N_Q-2:0];
  assign m_dir_data = lane_data[`SYW_CHAR_W*(N_Q-1)-1:0];
  assign lane_ready = {m_in_ready, m_dir_ready};
  assign req_valid = out_req[N_Q-1];
  assign req_mask = out_mask[N_Q*(N_Q-1)+:N_Q];
  assign req_multi = out_multi[N_Q-1];
  assign m_in_valid = lane_valid[N_Q-1];
  assign m_in_data = lane_data[`SYW_CHAR_W*(N_Q-1)+:`SYW_CHAR_W];

  // lane timeouts can coincide, they are paid out one a cycle
  reg [5:0] timeout_owed_reg;
  reg [5:0] timeout_count;
  integer k;
  always @(*) begin
    timeout_count = 6'd0;
    for (k = 0; k < N_Q; k = k + 1) begin
      timeout_count = timeout_count + {5'd0, ev_timeout[k]};
    end
  end
  wire timeout_event = timeout_owed_reg != 6'd0;
  always @(posedge clk) begin
    if (!rst_n) begin
      timeout_owed_reg <= 6'd0;
    end else begin
      timeout_owed_reg <= timeout_owed_reg + timeout_count - {5'd0, timeout_event};
    end
  end

  assign evt[`SYW_EV_RX_FRAME] = ev_frame;
  assign evt[`SYW_EV_RX_BAD] = ev_bad;
  assign evt[`SYW_EV_RX_IGNORED] = ev_ignored;
  assign evt[`SYW_EV_RX_GAP] = ev_gap;
  assign evt[`SYW_EV_RX_ORPHAN] = ev_orphan;
  assign evt[`SYW_EV_RX_QUEUE_DROP] = ev_queue_drop;
  assign evt[`SYW_EV_RX_NO_CELL] = ev_no_cell;
  assign evt[`SYW_EV_RX_EEP_END] = ev_eep_end;
  assign evt[`SYW_EV_RX_SPILL] = ev_spill;
  assign evt[`SYW_EV_RX_TIMEOUT] = timeout_event;
  assign evt[`SYW_EV_RX_SPILL_TABLE] = ev_spill_table;

endmodule
