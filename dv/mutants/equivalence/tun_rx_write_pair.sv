`include "syw_defs.vh"

// writer and state of the tunnel receiver, with the unmutated or the mutated
// writer
module tun_rx_write_side #(
    parameter N_LINKS = 4,
    parameter GATE = 0
) (
    input logic clk,
    input logic rst_n,

    input  logic        s_item_valid,
    input  logic [ 2:0] s_item_kind,
    input  logic [31:0] s_item_data,
    output logic        s_item_ready,

    input  logic               s_route_valid,
    input  logic               s_route_spill,
    input  logic               s_route_table,
    input  logic [        4:0] s_route_queue,
    input  logic               s_route_delete,
    input  logic               s_route_multi,
    input  logic [N_LINKS+1:0] s_route_mask,
    output logic               s_route_ready,

    input logic [`SYW_QLIMIT_W*(N_LINKS+2)-1:0] cfg_queue_limit,
    input logic [                  N_LINKS+1:0] cfg_allowed,

    input  logic [`SYW_TUN_CELL_W-1:0] take_cell0,
    input  logic [`SYW_TUN_CELL_W-1:0] take_cell1,
    input  logic [                2:0] take_avail,
    input  logic [  `SYW_TUN_CELL_W:0] free_total,
    input  logic                       release_valid,
    input  logic [                4:0] release_queue,
    output logic [                1:0] take_count,
    output logic                       cells_rollback,
    output logic                       cells_commit,

    output logic                                    data_we,
    output logic [               `SYW_TUN_CELL_W:0] data_waddr,
    output logic [                           255:0] data_wdata,
    output logic                                    desc_we,
    output logic [             `SYW_TUN_CELL_W-1:0] desc_waddr,
    output logic [N_LINKS+18+2*`SYW_TUN_CELL_W-1:0] desc_wdata,

    output logic                                   init_done,
    output logic [                      N_LINKS:0] ctx_open,
    output logic [`SYW_TUN_CELL_W*(N_LINKS+1)-1:0] ctx_res,
    output logic [`SYW_TUN_CELL_W*(N_LINKS+2)-1:0] queue_res,
    output logic                                   tc_valid,
    output logic [            `SYW_TC_VALUE_W-1:0] tc_value,
    output logic [            `SYW_TC_FLAGS_W-1:0] tc_flags,
    output logic [                           15:0] rx_sequence,
    output logic [                           15:0] rx_session,
    output logic [                            8:0] events
);

  localparam N_SRC = N_LINKS + 1;
  localparam N_Q = N_LINKS + 2;
  localparam CW = `SYW_TUN_CELL_W;

  logic                         frame_valid;
  logic [                 15:0] frame_sequence;
  logic [                 15:0] frame_session;
  logic                         frame_restart;
  logic                         frame_off;
  logic                         frame_commit;
  logic                         frame_rollback;
  logic                         tc_write;
  logic [                  7:0] tc_code;
  logic [                  6:0] pend_inc;
  logic                         ctx_we;
  logic [                  4:0] ctx_widx;
  logic [                  1:0] ctx_wstate;
  logic [               CW-1:0] ctx_wres;
  logic [                  4:0] ctx_wqueue;
  logic                         q_res_we;
  logic [                  4:0] q_widx;
  logic [               CW-1:0] q_wres;
  logic                         q_add_we;
  logic [                  4:0] q_add_idx;
  logic [                  2:0] q_add;
  logic                         init_take;
  logic                         running;
  logic                         sweep_close;
  logic [               CW-1:0] sweep_cell;
  logic [                  4:0] sweep_source;
  logic [          2*N_SRC-1:0] ctx_state_w;
  logic [         CW*N_SRC-1:0] ctx_res_w;
  logic [          5*N_SRC-1:0] ctx_queue_w;
  logic [           CW*N_Q-1:0] q_res_w;
  logic [`SYW_QLIMIT_W*N_Q-1:0] q_count_w;

  if (GATE) begin : g_write
    syw_tun_rx_write_gate #(
        .N_LINKS(N_LINKS),
        .DESC_W (16 + 2 * CW + N_Q)
    ) u_write (
        .*
    );
  end else begin : g_write
    syw_tun_rx_write #(
        .N_LINKS(N_LINKS),
        .DESC_W (16 + 2 * CW + N_Q)
    ) u_write (
        .*
    );
  end

  syw_tun_rx_state #(
      .N_LINKS(N_LINKS)
  ) u_state (
      .ev_frame(events[0]),
      .ev_bad(events[1]),
      .ev_gap(events[2]),
      .ev_orphan(events[3]),
      .ev_queue_drop(events[4]),
      .ev_no_cell(events[5]),
      .ev_eep_end(events[6]),
      .ev_spill(events[7]),
      .ev_spill_table(events[8]),
      .*
  );

endmodule

// both sides from the same inputs, their outputs gold first, and whether
// they agree on every output and register that no mutant here touches
module tun_rx_write_pair #(
    parameter  N_LINKS = 4,
    localparam N_SRC   = N_LINKS + 1,
    localparam N_Q     = N_LINKS + 2,
    localparam CW      = `SYW_TUN_CELL_W,
    localparam WRITE_W = 16 + 2 * CW + N_Q
) (
    input logic clk,
    input logic rst_n,

    input logic        s_item_valid,
    input logic [ 2:0] s_item_kind,
    input logic [31:0] s_item_data,

    input logic               s_route_valid,
    input logic               s_route_spill,
    input logic               s_route_table,
    input logic [        4:0] s_route_queue,
    input logic               s_route_delete,
    input logic               s_route_multi,
    input logic [N_LINKS+1:0] s_route_mask,

    input logic [`SYW_QLIMIT_W*(N_LINKS+2)-1:0] cfg_queue_limit,
    input logic [                  N_LINKS+1:0] cfg_allowed,

    input logic [`SYW_TUN_CELL_W-1:0] take_cell0,
    input logic [`SYW_TUN_CELL_W-1:0] take_cell1,
    input logic [                2:0] take_avail,
    input logic [  `SYW_TUN_CELL_W:0] free_total,
    input logic                       release_valid,
    input logic [                4:0] release_queue,

    output logic [1:0] s_item_ready,
    output logic [1:0] s_route_ready,
    output logic [1:0][1:0] take_count,
    output logic [1:0] cells_rollback,
    output logic [1:0] cells_commit,
    output logic [1:0] data_we,
    output logic [1:0][CW:0] data_waddr,
    output logic [1:0][255:0] data_wdata,
    output logic [1:0] desc_we,
    output logic [1:0][CW-1:0] desc_waddr,
    output logic [1:0][WRITE_W-1:0] desc_wdata,
    output logic [1:0] init_done,
    output logic [1:0][N_SRC-1:0] ctx_open,
    output logic [1:0][CW*N_SRC-1:0] ctx_res,
    output logic [1:0][CW*N_Q-1:0] queue_res,
    output logic [1:0] tc_valid,
    output logic [1:0][`SYW_TC_VALUE_W-1:0] tc_value,
    output logic [1:0][`SYW_TC_FLAGS_W-1:0] tc_flags,
    output logic [1:0][15:0] rx_sequence,
    output logic [1:0][15:0] rx_session,
    output logic [1:0][8:0] events,

    output logic outputs_alike,
    output logic registers_alike
);

  for (genvar s = 0; s < 2; s++) begin : g_side
    tun_rx_write_side #(
        .N_LINKS(N_LINKS),
        .GATE(s)
    ) u_side (
        .clk(clk),
        .rst_n(rst_n),
        .s_item_valid(s_item_valid),
        .s_item_kind(s_item_kind),
        .s_item_data(s_item_data),
        .s_item_ready(s_item_ready[s]),
        .s_route_valid(s_route_valid),
        .s_route_spill(s_route_spill),
        .s_route_table(s_route_table),
        .s_route_queue(s_route_queue),
        .s_route_delete(s_route_delete),
        .s_route_multi(s_route_multi),
        .s_route_mask(s_route_mask),
        .s_route_ready(s_route_ready[s]),
        .cfg_queue_limit(cfg_queue_limit),
        .cfg_allowed(cfg_allowed),
        .take_cell0(take_cell0),
        .take_cell1(take_cell1),
        .take_avail(take_avail),
        .free_total(free_total),
        .release_valid(release_valid),
        .release_queue(release_queue),
        .take_count(take_count[s]),
        .cells_rollback(cells_rollback[s]),
        .cells_commit(cells_commit[s]),
        .data_we(data_we[s]),
        .data_waddr(data_waddr[s]),
        .data_wdata(data_wdata[s]),
        .desc_we(desc_we[s]),
        .desc_waddr(desc_waddr[s]),
        .desc_wdata(desc_wdata[s]),
        .init_done(init_done[s]),
        .ctx_open(ctx_open[s]),
        .ctx_res(ctx_res[s]),
        .queue_res(queue_res[s]),
        .tc_valid(tc_valid[s]),
        .tc_value(tc_value[s]),
        .tc_flags(tc_flags[s]),
        .rx_sequence(rx_sequence[s]),
        .rx_session(rx_session[s]),
        .events(events[s])
    );
  end

  assign outputs_alike =
      s_item_ready[0] == s_item_ready[1] &&
      s_route_ready[0] == s_route_ready[1] &&
      take_count[0] == take_count[1] &&
      cells_rollback[0] == cells_rollback[1] &&
      cells_commit[0] == cells_commit[1] &&
      data_we[0] == data_we[1] &&
      data_waddr[0] == data_waddr[1] &&
      data_wdata[0] == data_wdata[1] &&
      desc_we[0] == desc_we[1] &&
      desc_waddr[0] == desc_waddr[1] &&
      init_done[0] == init_done[1] &&
      ctx_open[0] == ctx_open[1] &&
      queue_res[0] == queue_res[1] &&
      tc_valid[0] == tc_valid[1] &&
      tc_value[0] == tc_value[1] &&
      tc_flags[0] == tc_flags[1] &&
      rx_sequence[0] == rx_sequence[1] &&
      rx_session[0] == rx_session[1] &&
      events[0] == events[1];

  // registers of both sides, all but the route mask of the record and the
  // reserved cells of the contexts
  // verilog_format: off
`define GOLD(name) g_side[0].u_side.name
`define GATE(name) g_side[1].u_side.name
`define SAME(name) (`GOLD(name) == `GATE(name))

  wire write_alike =
      `SAME(g_write.u_write.rec_mode_reg) &&
      `SAME(g_write.u_write.rec_src_reg) &&
      `SAME(g_write.u_write.rec_last_reg) &&
      `SAME(g_write.u_write.rec_eep_reg) &&
      `SAME(g_write.u_write.rec_units_reg) &&
      `SAME(g_write.u_write.rec_unit_reg) &&
      `SAME(g_write.u_write.rec_bytes_reg) &&
      `SAME(g_write.u_write.rec_cells_reg) &&
      `SAME(g_write.u_write.rec_cell_reg) &&
      `SAME(g_write.u_write.rec_res_reg) &&
      `SAME(g_write.u_write.rec_next_pkt_reg) &&
      `SAME(g_write.u_write.rec_head_reg) &&
      `SAME(g_write.u_write.rec_skip_reg) &&
      `SAME(g_write.u_write.rec_queue_reg) &&
      `SAME(g_write.u_write.rec_multi_reg) &&
      `SAME(g_write.u_write.word_reg);

  wire control_alike =
      `SAME(u_state.state_reg) &&
      `SAME(u_state.index_reg) &&
      `SAME(u_state.sweep_off_reg) &&
      `SAME(u_state.init_done_reg) &&
      `SAME(u_state.seq_valid_w_reg) &&
      `SAME(u_state.seq_valid_c_reg) &&
      `SAME(u_state.expected_w_reg) &&
      `SAME(u_state.expected_c_reg) &&
      `SAME(u_state.session_w_reg) &&
      `SAME(u_state.session_c_reg) &&
      `SAME(u_state.tc_w_reg) &&
      `SAME(u_state.tc_code_w_reg) &&
      `SAME(u_state.tc_out_reg) &&
      `SAME(u_state.tc_out_code_reg);

  logic entries_alike;
  always_comb begin
    entries_alike = 1'b1;
    for (int e = 0; e < 7; e++) begin
      entries_alike &= `SAME(u_state.pend_reg[e]) && `SAME(u_state.owed_reg[e]);
    end
    for (int i = 0; i < N_SRC; i++) begin
      entries_alike &= `SAME(u_state.ctx_state_w_reg[i]) && `SAME(u_state.ctx_state_c_reg[i]) &&
          `SAME(u_state.ctx_queue_w_reg[i]) && `SAME(u_state.ctx_queue_c_reg[i]);
    end
    for (int q = 0; q < N_Q; q++) begin
      entries_alike &= `SAME(u_state.q_res_w_reg[q]) && `SAME(u_state.q_res_c_reg[q]) &&
          `SAME(u_state.q_count_w_reg[q]) && `SAME(u_state.q_count_c_reg[q]);
    end
  end

  // the state's entry index stays within the entries it walks, which the
  // reads of the sweep rely on
  wire [1:0] walk = `GOLD(u_state.state_reg);
  wire [4:0] index = `GOLD(u_state.index_reg);
  wire index_bound = walk == 2'd0 ? index < N_Q : walk == 2'd2 ? index < N_SRC : walk == 2'd1 && index == 5'd0;

  assign registers_alike = write_alike && control_alike && entries_alike && index_bound;
  // verilog_format: on

  `undef GOLD
  `undef GATE
  `undef SAME

endmodule
