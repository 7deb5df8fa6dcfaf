`include "syw_defs.vh"

module syw_guard_check #(
    parameter int DEPTH_W = 8
) (
    input logic                      clk,
    input logic                      design_rst_n,
    input logic                      cfg_sched_en,
    input logic                      cfg_guard_en,
    input logic                      cfg_fail_open,
    input logic                      cfg_per_protocol,
    input logic [       DEPTH_W-1:0] cfg_bucket_depth,
    input logic                      synced,
    input logic                      row_allow,
    input logic [  `SYW_CLASSES-1:0] row_class,
    input logic                      synced_ahead,
    input logic                      next_allow,
    input logic [  `SYW_CLASSES-1:0] next_class,
    input logic                      sched_en,
    input logic                      guard_en,
    input logic                      fail_open,
    input logic [  `SYW_WINDOWS-1:0] start_window,
    input logic                      lead_valid,
    input logic [`SYW_VERDICT_W-1:0] lead_verdict,
    input logic                      lead_pp,
    input logic                      pkt_grant,
    input logic [    `SYW_WIN_W-1:0] pkt_win,
    input logic                      cut,
    input logic                      in_pkt,
    input logic [       DEPTH_W-1:0] tokens,

    // per-protocol
    input logic                      char_valid,
    input logic                      char_close,
    input logic                      input_hold,
    input logic                      res_valid,
    input logic                      res_pop,
    input logic                      lk_req,
    input logic [   `SYW_ADDR_W-1:0] lk_pid,
    input logic                      lk_ack,
    input logic [   `SYW_GMAP_W-1:0] lk_result,
    input logic                      track,
    input logic                      track_pid,
    input logic                      track_unclassified,
    input logic                      look,
    input logic                      park,
    input logic                      park_push,
    input logic                      push,
    input logic                      push_take,
    input logic [`SYW_VERDICT_W-1:0] push_verdict,
    input logic [    `SYW_WIN_W-1:0] push_win,
    input logic [               2:0] queue_count,
    input logic [               2:0] unsync_due,
    input logic [               2:0] token_due,
    input logic                      lead_unsync,
    input logic                      lead_token,
    input logic                      result_unsync,
    input logic                      result_token
);

  `include "syw_check_reset.svh"

  localparam int CLASSES = `SYW_CLASSES;
  localparam int CW = `SYW_CLASS_W;
  localparam logic [`SYW_WIN_W-1:0] WIN_PORT = `SYW_WIN_PORT;
  localparam logic [`SYW_WIN_W-1:0] WIN_NONE = `SYW_WIN_NONE;

  logic past_valid;
  always_ff @(posedge clk) past_valid <= rst_n;

  // guard invariant in every cycle, judged by the mode in force at the grant
  a_grant_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_grant && sched_en && guard_en |-> (synced ? row_allow : fail_open));

  // the per-protocol form, by the window select of the granted packet
  a_grant_in_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_grant && sched_en && guard_en && pkt_win < WIN_PORT |->
      (synced ? row_allow && row_class[pkt_win[CW-1:0]] : fail_open));
  a_grant_unclassified :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_grant && pkt_win == WIN_NONE |-> !(sched_en && guard_en));

  // the registered windows are those of the cycle after them
  a_window_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> start_window[WIN_PORT] == $past(
      !(cfg_guard_en && cfg_sched_en) || (synced_ahead ? next_allow : cfg_fail_open)
  ));
  a_window_none :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> start_window[WIN_NONE] == $past(
      !(cfg_guard_en && cfg_sched_en)
  ));

  genvar c;
  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : g_class
      // delayed by hand, because $past inside a generate loop reads one
      // value shared by every iteration in Verilator 5.052
      logic window_d1;
      always_ff @(posedge clk)
        window_d1 <= !(cfg_guard_en && cfg_sched_en)
            || (synced_ahead ? next_allow && next_class[c] : cfg_fail_open);

      a_window_class :
      assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> start_window[c] == window_d1);

      c_pass_class :
      cover property (@(posedge clk) disable iff (!rst_n)
        push && push_verdict == `SYW_VERDICT_PASS && push_win == c);
    end
  endgenerate

  // mode in force two cycles after the csr
  a_mode_delay :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      past_valid
  ) |-> {sched_en, guard_en, fail_open} == $past(
      {cfg_sched_en, cfg_guard_en, cfg_fail_open}, 2
  ));

  // bucket never holds more than its depth
  a_bucket_depth :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> tokens <= $past(
      cfg_bucket_depth
  ));

  a_cut_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> in_pkt);
  a_off_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
    lead_valid && !guard_en |-> lead_verdict == `SYW_VERDICT_PASS);

  // mode stamp: a per-protocol lead passes here and waits for its result
  a_stamp :
  assert property (@(posedge clk) disable iff (!rst_n) lead_pp == cfg_per_protocol);
  a_stamped_lead_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
    lead_valid && lead_pp |-> lead_verdict == `SYW_VERDICT_PASS);

  // character stream from the port
  a_lead_is_char :
  assert property (@(posedge clk) disable iff (!rst_n) lead_valid |-> char_valid);
  a_lead_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) lead_valid && track |-> char_close);
  a_no_char_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) char_valid |-> !input_hold);

  // exactly one result per stamped lead, never ahead of it
  logic [2:0] outstanding;
  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= 3'd0;
    else outstanding <= outstanding + 3'(lead_valid && lead_pp) - 3'(push);
  end

  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    outstanding == 3'(track) + 3'(look) + 3'(park));
  a_result_after_lead :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> outstanding != 3'd0);

  // one identifier and one parked result at a time
  a_pid_to_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) track_pid |-> !look);
  a_park_free :
  assert property (@(posedge clk) disable iff (!rst_n) track_unclassified |-> !park || park_push);

  // result queue
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 3'd4);
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) push && !res_pop |-> queue_count < 3'd4);
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) res_pop |-> res_valid);

  // hold only while a lookup is outstanding and a later stamped packet waits
  a_hold_rule :
  assert property (@(posedge clk) disable iff (!rst_n) input_hold == (look && (track || park)));
  a_hold_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) input_hold |-> lk_req);

  // classifier handshake
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    lk_req && !lk_ack |=> lk_req && lk_pid == $past(
      lk_pid
  ));
  a_req_released :
  assert property (@(posedge clk) disable iff (!rst_n) lk_req && lk_ack |=> !lk_req);
  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) lk_ack |-> lk_req);

  // results against the snapshot taken at each stamped lead, kept here in
  // packet order
  typedef struct packed {
    logic rules;
    logic synced;
    logic open;
    logic allow;
    logic [CLASSES-1:0] classes;
  } snapshot_t;

  snapshot_t snapshots[4];
  logic [1:0] snap_write;
  logic [1:0] snap_read;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_write <= 2'd0;
      snap_read  <= 2'd0;
    end else begin
      if (lead_valid && lead_pp) begin
        snapshots[snap_write] <= '{sched_en && guard_en, synced, fail_open, row_allow, row_class};
        snap_write <= snap_write + 2'd1;
      end
      if (push) snap_read <= snap_read + 2'd1;
    end
  end

  snapshot_t snap;
  assign snap = snapshots[snap_read];
  wire classified = lk_ack && lk_result[CW];
  wire [CW-1:0] class_found = lk_result[CW-1:0];
  wire checked = snap.rules && snap.synced;
  wire want_unsync = snap.rules && !snap.synced && !snap.open;
  wire want_unclassified = checked && !classified;
  wire want_class = checked && classified && !(snap.allow && snap.classes[class_found]);

  a_result_unsync :
  assert property (@(posedge clk) disable iff (!rst_n)
    push |-> (push_verdict == `SYW_VERDICT_UNSYNC) == want_unsync);
  a_result_unclassified :
  assert property (@(posedge clk) disable iff (!rst_n)
    push && !want_unsync |-> (push_verdict == `SYW_VERDICT_UNCLASSIFIED) == want_unclassified);
  a_result_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    push && !want_unsync && !want_unclassified |-> (push_verdict == `SYW_VERDICT_CLASS) == want_class);
  a_result_kinds :
  assert property (@(posedge clk) disable iff (!rst_n)
    push |-> push_verdict != `SYW_VERDICT_SLOT && push_verdict <= `SYW_VERDICT_UNCLASSIFIED);
  a_pass_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    push && push_verdict == `SYW_VERDICT_PASS |-> push_win == (classified ? {1'b0, class_found} : WIN_NONE));
  a_token_on_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_take |-> push && push_verdict == `SYW_VERDICT_PASS);

  // a discard shared with a released-mode lead is delayed, never lost
  a_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n) unsync_due <= 3'd4 && token_due <= 3'd4);

  // properties proved in formal/guard
  // the proof assumes the schedule contract and a grant that answers an open
  // window, so both are conditions here, which keeps free unit stimulus legal
  logic [1:0] formal_history;
  logic [CLASSES+1:0] formal_ahead_d1;
  logic [CLASSES+1:0] formal_ahead_d2;
  logic [2:0] formal_mode_d1;
  logic [2:0] formal_mode_d2;
  logic [`SYW_WINDOWS-1:0] formal_window_d1;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      formal_history <= 2'd0;
      formal_mode_d1 <= 3'd0;
      formal_mode_d2 <= 3'd0;
    end else begin
      if (formal_history != 2'd2) formal_history <= formal_history + 2'd1;
      formal_mode_d1 <= {cfg_sched_en, cfg_guard_en, cfg_fail_open};
      formal_mode_d2 <= formal_mode_d1;
    end
    formal_ahead_d1  <= {synced_ahead, next_allow, next_class};
    formal_ahead_d2  <= formal_ahead_d1;
    formal_window_d1 <= start_window;
  end
  wire formal_schedule = formal_history == 2'd2 && {synced, row_allow, row_class} == formal_ahead_d2;
  wire formal_contract = formal_schedule && formal_window_d1[WIN_PORT];
  wire formal_rules = formal_mode_d2[2] && formal_mode_d2[1];
  wire formal_answered = pkt_win < `SYW_WINDOWS && formal_window_d1[pkt_win];

  a_formal_grant_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_grant && formal_contract && formal_rules |-> (synced ? row_allow : formal_mode_d2[0]));
  a_formal_grant_in_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_grant && formal_schedule && formal_answered && formal_rules && pkt_win < WIN_PORT |->
      (synced ? row_allow && row_class[pkt_win[CW-1:0]] : formal_mode_d2[0]));
  a_formal_grant_unclassified :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_grant && formal_schedule && formal_answered && pkt_win == WIN_NONE |-> !formal_rules);

  // cover points
  c_result_pass :
  cover property (@(posedge clk) disable iff (!rst_n) push && push_verdict == `SYW_VERDICT_PASS);
  c_result_unsync :
  cover property (@(posedge clk) disable iff (!rst_n) push && push_verdict == `SYW_VERDICT_UNSYNC);
  c_result_unclassified :
  cover property (@(posedge clk) disable iff (!rst_n)
    push && push_verdict == `SYW_VERDICT_UNCLASSIFIED);
  c_result_class :
  cover property (@(posedge clk) disable iff (!rst_n) push && push_verdict == `SYW_VERDICT_CLASS);
  c_result_token :
  cover property (@(posedge clk) disable iff (!rst_n) push && push_verdict == `SYW_VERDICT_TOKEN);
  c_pass_unclassified :
  cover property (@(posedge clk) disable iff (!rst_n)
    push && push_verdict == `SYW_VERDICT_PASS && push_win == WIN_NONE);
  c_parked_behind_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) track_unclassified && look);
  c_input_hold :
  cover property (@(posedge clk) disable iff (!rst_n) input_hold);
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_count == 3'd4);
  c_shared_event :
  cover property (@(posedge clk) disable iff (!rst_n)
    (lead_unsync && result_unsync) || (lead_token && result_token));

endmodule

bind syw_guard syw_guard_check #(
    .DEPTH_W(`SYW_BUCKET_DEPTH_W)
) u_guard_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .cfg_sched_en(cfg_sched_en),
    .cfg_guard_en(cfg_guard_en),
    .cfg_fail_open(cfg_fail_open),
    .cfg_per_protocol(cfg_per_protocol),
    .cfg_bucket_depth(cfg_bucket_depth),
    .synced(synced),
    .row_allow(row_allow),
    .row_class(row_class),
    .synced_ahead(synced_ahead),
    .next_allow(next_allow),
    .next_class(next_class),
    .sched_en(sched_en_d2_reg),
    .guard_en(guard_en_d2_reg),
    .fail_open(fail_open_d2_reg),
    .start_window(start_window),
    .lead_valid(lead_valid),
    .lead_verdict(lead_verdict),
    .lead_pp(lead_pp),
    .pkt_grant(pkt_grant),
    .pkt_win(pkt_win),
    .cut(cut),
    .in_pkt(in_pkt_reg),
    .tokens(tokens_reg),
    .char_valid(char_valid),
    .char_close(char_close),
    .input_hold(input_hold),
    .res_valid(res_valid),
    .res_pop(res_pop),
    .lk_req(lk_req),
    .lk_pid(lk_pid),
    .lk_ack(lk_ack),
    .lk_result(lk_result),
    .track(track_reg),
    .track_pid(track_pid),
    .track_unclassified(track_unclassified),
    .look(look_reg),
    .park(park_reg),
    .park_push(park_push),
    .push(push),
    .push_take(push_take),
    .push_verdict(push_verdict),
    .push_win(push_win),
    .queue_count(queue_count_reg),
    .unsync_due(unsync_due),
    .token_due(token_due),
    .lead_unsync(lead_unsync),
    .lead_token(lead_token),
    .result_unsync(result_unsync),
    .result_token(result_token)
);
