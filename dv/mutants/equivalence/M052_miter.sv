`include "syw_defs.vh"

module m052_miter (
    input logic clk,
    input logic rst_n,

    input logic                              cfg_sched_en,
    input logic                              cfg_guard_en,
    input logic                              cfg_fail_open,
    input logic                              cfg_per_protocol,
    input logic                              cfg_la_two,
    input logic [   `SYW_BUCKET_DEPTH_W-1:0] cfg_bucket_depth,
    input logic [`SYW_BUCKET_INTERVAL_W-1:0] cfg_bucket_interval,
    input logic [        `SYW_MAX_LEN_W-1:0] cfg_max_len,
    input logic [        `SYW_OVERRUN_W-1:0] cfg_overrun,

    input logic                    synced,
    input logic                    row_allow,
    input logic [`SYW_CLASSES-1:0] row_class,
    input logic                    synced_ahead,
    input logic                    next_allow,
    input logic [`SYW_CLASSES-1:0] next_class,

    input logic                  lead_valid,
    input logic                  pkt_grant,
    input logic [`SYW_WIN_W-1:0] pkt_win,
    input logic                  pkt_char,
    input logic                  pkt_cut,
    input logic                  pkt_end,

    input logic                   char_valid,
    input logic [`SYW_CHAR_W-1:0] char_data,
    input logic                   char_close,
    input logic                   res_pop,

    input logic                   lk_ack,
    input logic [`SYW_GMAP_W-1:0] lk_result
);

  localparam N_LINKS = 24;
  localparam PORT = 1;
  localparam QUEUE = 4;

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  // outputs of both sides, gold first
  logic [1:0][`SYW_VERDICT_W-1:0] lead_verdict;
  logic [1:0] lead_pp;
  logic [1:0][`SYW_WINDOWS-1:0] start_window;
  logic [1:0] cut;
  logic [1:0] input_hold;
  logic [1:0] res_valid;
  logic [1:0][`SYW_VERDICT_W-1:0] res_verdict;
  logic [1:0][`SYW_WIN_W-1:0] res_win;
  logic [1:0] lk_req;
  logic [1:0][`SYW_ADDR_W-1:0] lk_pid;
  logic [1:0][`SYW_EV_GUARD_W-1:0] evt;

  syw_guard #(
      .N_LINKS(N_LINKS),
      .PORT(PORT)
  ) u_gold (
      .*,
      .lead_verdict(lead_verdict[0]),
      .lead_pp(lead_pp[0]),
      .start_window(start_window[0]),
      .cut(cut[0]),
      .input_hold(input_hold[0]),
      .res_valid(res_valid[0]),
      .res_verdict(res_verdict[0]),
      .res_win(res_win[0]),
      .lk_req(lk_req[0]),
      .lk_pid(lk_pid[0]),
      .evt(evt[0])
  );

  syw_guard_gate #(
      .N_LINKS(N_LINKS),
      .PORT(PORT)
  ) u_gate (
      .*,
      .lead_verdict(lead_verdict[1]),
      .lead_pp(lead_pp[1]),
      .start_window(start_window[1]),
      .cut(cut[1]),
      .input_hold(input_hold[1]),
      .res_valid(res_valid[1]),
      .res_verdict(res_verdict[1]),
      .res_win(res_win[1]),
      .lk_req(lk_req[1]),
      .lk_pid(lk_pid[1]),
      .evt(evt[1])
  );

  // reset first, as the checkers expect
  always_comb begin
    if (init) assume (!rst_n);
  end

  // the input port grants with the select it keeps for the packet
  // (a_pkt_win), which is SYW_WIN_PORT or a result window below SYW_WINDOWS
  // (a_res_win_range)
  always_comb begin
    if (rst_n && pkt_grant) assume (pkt_win < `SYW_WINDOWS);
  end

  wire outputs_equal =
      lead_verdict[0] == lead_verdict[1] &&
      lead_pp[0] == lead_pp[1] &&
      start_window[0] == start_window[1] &&
      cut[0] == cut[1] &&
      input_hold[0] == input_hold[1] &&
      res_valid[0] == res_valid[1] &&
      res_verdict[0] == res_verdict[1] &&
      res_win[0] == res_win[1] &&
      lk_req[0] == lk_req[1] &&
      lk_pid[0] == lk_pid[1] &&
      evt[0] == evt[1];

  a_outputs_equal :
  assert property (@(posedge clk) outputs_equal);

  // induction strengthening
  // verilog_format: off
`define SAME(name) (u_gold.name == u_gate.name)

  logic queue_equal;
  always_comb begin
    queue_equal = 1'b1;
    for (int i = 0; i < QUEUE; i++) queue_equal &= `SAME(queue_reg[i]);
  end

  wire registers_equal = queue_equal &&
      `SAME(sched_en_d1_reg) && `SAME(sched_en_d2_reg) &&
      `SAME(guard_en_d1_reg) && `SAME(guard_en_d2_reg) &&
      `SAME(fail_open_d1_reg) && `SAME(fail_open_d2_reg) &&
      `SAME(guard_en_reg) && `SAME(window_reg) &&
      `SAME(tokens_reg) && `SAME(interval_reg) &&
      `SAME(in_pkt_reg) && `SAME(flow_win_reg) && `SAME(len_reg) && `SAME(closed_reg) &&
      `SAME(cut_reg) && `SAME(cut_len_reg) && `SAME(evt_reg) &&
      `SAME(unsync_pending_reg) && `SAME(token_pending_reg) &&
      `SAME(track_reg) && `SAME(track_phase_reg) && `SAME(track_pos_reg) &&
      `SAME(track_rules_reg) && `SAME(track_synced_reg) && `SAME(track_open_reg) &&
      `SAME(track_allow_reg) && `SAME(track_class_reg) && `SAME(track_la_two_reg) &&
      `SAME(look_reg) && `SAME(look_pid_reg) && `SAME(look_rules_reg) && `SAME(look_synced_reg) &&
      `SAME(look_open_reg) && `SAME(look_allow_reg) && `SAME(look_class_reg) &&
      `SAME(park_reg) && `SAME(park_rules_reg) && `SAME(park_synced_reg) && `SAME(park_open_reg) &&
      `SAME(hold_reg) &&
      `SAME(queue_write_reg) && `SAME(queue_read_reg) && `SAME(queue_count_reg);
  // verilog_format: on

  // both sides start from the same state, so the registers without reset
  // hold the same unknown value
  always_comb begin
    if (init) assume (registers_equal);
  end

  a_registers_equal :
  assert property (@(posedge clk) registers_equal);

  // the stored select stays below SYW_WINDOWS after the first reset
  a_flow_win_range :
  assert property (@(posedge clk) init || u_gold.flow_win_reg < `SYW_WINDOWS);

  `undef SAME

endmodule
