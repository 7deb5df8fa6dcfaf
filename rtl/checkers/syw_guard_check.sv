`include "syw_defs.vh"

module syw_guard_check #(
    parameter int DEPTH_W = 8
) (
    input logic               clk,
    input logic               design_rst_n,
    input logic               cfg_sched_en,
    input logic               cfg_guard_en,
    input logic               cfg_fail_open,
    input logic [DEPTH_W-1:0] cfg_bucket_depth,
    input logic               synced,
    input logic               row_allow,
    input logic               synced_ahead,
    input logic               next_allow,
    input logic               sched_en,
    input logic               guard_en,
    input logic               fail_open,
    input logic               start_ok,
    input logic               lead_valid,
    input logic [        1:0] lead_verdict,
    input logic               pkt_grant,
    input logic               cut,
    input logic               in_pkt,
    input logic [DEPTH_W-1:0] tokens
);

  `include "syw_check_reset.svh"

  logic past_valid;
  always_ff @(posedge clk) past_valid <= rst_n;

  // guard invariant in every cycle, judged by the mode in force at the grant
  a_grant_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_grant && sched_en && guard_en |-> (synced ? row_allow : fail_open));

  // the registered window is the one of the cycle after it
  a_window_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> start_ok == $past(
      !(cfg_guard_en && cfg_sched_en) || (synced_ahead ? next_allow : cfg_fail_open)
  ));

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
    lead_valid && !guard_en |-> lead_verdict == 2'd0);

  // properties proved in formal/guard
  // the proof assumes the schedule contract and a grant that answers an open
  // window, so both are conditions here, which keeps free unit stimulus legal
  logic [1:0] formal_history;
  logic [1:0] formal_ahead_d1;
  logic [1:0] formal_ahead_d2;
  logic [2:0] formal_mode_d1;
  logic [2:0] formal_mode_d2;
  logic       formal_window_d1;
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
    formal_ahead_d1 <= {synced_ahead, next_allow};
    formal_ahead_d2 <= formal_ahead_d1;
    formal_window_d1 <= start_ok;
  end
  wire formal_contract = formal_history == 2'd2 && {synced, row_allow} == formal_ahead_d2 && formal_window_d1;
  wire formal_rules = formal_mode_d2[2] && formal_mode_d2[1];

  a_formal_grant_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_grant && formal_contract && formal_rules |-> (synced ? row_allow : formal_mode_d2[0]));

endmodule

bind syw_guard syw_guard_check #(
    .DEPTH_W(`SYW_BUCKET_DEPTH_W)
) u_guard_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .cfg_sched_en(cfg_sched_en),
    .cfg_guard_en(cfg_guard_en),
    .cfg_fail_open(cfg_fail_open),
    .cfg_bucket_depth(cfg_bucket_depth),
    .synced(synced),
    .row_allow(row_allow),
    .synced_ahead(synced_ahead),
    .next_allow(next_allow),
    .sched_en(sched_en_d2_reg),
    .guard_en(guard_en_d2_reg),
    .fail_open(fail_open_d2_reg),
    .start_ok(start_ok),
    .lead_valid(lead_valid),
    .lead_verdict(lead_verdict),
    .pkt_grant(pkt_grant),
    .cut(cut),
    .in_pkt(in_pkt_reg),
    .tokens(tokens_reg)
);
