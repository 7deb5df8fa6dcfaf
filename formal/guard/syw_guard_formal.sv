`include "syw_defs.vh"

module syw_guard_formal (
    input logic clk,

    input logic        cfg_sched_en,
    input logic        cfg_guard_en,
    input logic        cfg_fail_open,
    input logic [ 7:0] cfg_bucket_depth,
    input logic [15:0] cfg_bucket_interval,
    input logic [15:0] cfg_max_len,
    input logic [15:0] cfg_overrun,
    input logic        synced,
    input logic        row_allow,
    input logic        synced_ahead,
    input logic        next_allow,
    input logic        lead_valid,
    input logic        requesting,
    input logic        grant,
    input logic        pkt_char,
    input logic        pkt_cut,
    input logic        pkt_end
);

  logic       rst_n;
  logic [1:0] lead_verdict;
  logic       start_ok;
  logic       cut;
  logic [4:0] evt;
  logic       pkt_grant;

  syw_guard #(
      .N_LINKS(2),
      .PORT(1)
  ) u_guard (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_sched_en(cfg_sched_en),
      .cfg_guard_en(cfg_guard_en),
      .cfg_fail_open(cfg_fail_open),
      .cfg_bucket_depth(cfg_bucket_depth),
      .cfg_bucket_interval(cfg_bucket_interval),
      .cfg_max_len(cfg_max_len),
      .cfg_overrun(cfg_overrun),
      .synced(synced),
      .row_allow(row_allow),
      .synced_ahead(synced_ahead),
      .next_allow(next_allow),
      .lead_valid(lead_valid),
      .lead_verdict(lead_verdict),
      .start_ok(start_ok),
      .cut(cut),
      .pkt_grant(pkt_grant),
      .pkt_char(pkt_char),
      .pkt_cut(pkt_cut),
      .pkt_end(pkt_end),
      .evt(evt)
  );

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  // schedule contract: the lookahead is what is published two cycles later
  logic [1:0] ahead_d1;
  logic [1:0] ahead_d2;
  logic [1:0] ahead_count;
  always_ff @(posedge clk) begin
    ahead_d1 <= {synced_ahead, next_allow};
    ahead_d2 <= ahead_d1;
    if (!rst_n) ahead_count <= 2'd0;
    else if (ahead_count != 2'd2) ahead_count <= ahead_count + 2'd1;
  end
  always_comb begin
    if (rst_n && ahead_count == 2'd2) assume ({synced, row_allow} == ahead_d2);
  end

  // port: a request stands while the port waits and the window is open, a
  // grant answers the request of the cycle before it
  logic request_prev;
  always_ff @(posedge clk) request_prev <= rst_n && requesting && start_ok;
  assign pkt_grant = grant && request_prev;

  // mode in force: the csr value of two cycles earlier, off after reset
  logic [2:0] mode_d1;
  logic [2:0] mode_d2;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_d1 <= 3'd0;
      mode_d2 <= 3'd0;
    end else begin
      mode_d1 <= {cfg_sched_en, cfg_guard_en, cfg_fail_open};
      mode_d2 <= mode_d1;
    end
  end
  wire rules = mode_d2[2] && mode_d2[1];
  wire fail_open = mode_d2[0];

  // guard invariant at the grant cycle
  a_grant_in_slot :
  assert property (@(posedge clk) !rst_n || !pkt_grant || !rules || (synced ? row_allow : fail_open));

endmodule
