`include "syw_defs.vh"

module syw_guard #(
    parameter N_LINKS = 24,
    parameter PORT = 1
) (
    input wire clk,
    input wire rst_n,

    // controls
    input wire                              cfg_sched_en,
    input wire                              cfg_guard_en,
    input wire                              cfg_fail_open,
    input wire [   `SYW_BUCKET_DEPTH_W-1:0] cfg_bucket_depth,
    input wire [`SYW_BUCKET_INTERVAL_W-1:0] cfg_bucket_interval,
    input wire [        `SYW_MAX_LEN_W-1:0] cfg_max_len,
    input wire [        `SYW_OVERRUN_W-1:0] cfg_overrun,

    // published schedule, this port's bits, now and two cycles ahead
    input wire synced,
    input wire row_allow,
    input wire synced_ahead,
    input wire next_allow,

    // port_in hooks
    input  wire                      lead_valid,
    output wire [`SYW_VERDICT_W-1:0] lead_verdict,
    output wire                      start_ok,
    output wire                      cut,
    input  wire                      pkt_grant,
    input  wire                      pkt_char,
    input  wire                      pkt_cut,
    input  wire                      pkt_end,

    output wire [`SYW_EV_GUARD_W-1:0] evt
);

  localparam DEPTH_W = `SYW_BUCKET_DEPTH_W;
  localparam INTERVAL_W = `SYW_BUCKET_INTERVAL_W;
  localparam LEN_W = `SYW_MAX_LEN_W;
  localparam OVR_W = `SYW_OVERRUN_W;

  reg sched_en_d1_reg;
  reg sched_en_d2_reg;
  reg guard_en_d1_reg;
  reg guard_en_d2_reg;
  reg fail_open_d1_reg;
  reg fail_open_d2_reg;
  reg guard_en_reg;
  reg start_ok_reg;
  reg [DEPTH_W-1:0] tokens_reg;
  reg [DEPTH_W-1:0] tokens_next;
  reg [INTERVAL_W-1:0] interval_reg;
  reg [INTERVAL_W-1:0] interval_next;
  reg in_pkt_reg;
  reg [LEN_W-1:0] len_reg;
  reg [LEN_W-1:0] len_next;
  reg [OVR_W-1:0] closed_reg;
  reg [OVR_W-1:0] closed_next;
  reg cut_reg;
  reg cut_next;
  reg cut_len_reg;
  reg cut_len_next;
  reg [`SYW_EV_GUARD_W-1:0] evt_reg;
  reg [`SYW_EV_GUARD_W-1:0] evt_next;

  // mode in force, two cycles after the csr, so that a start window formed
  // from the csr value judges its grant by the mode in force at the grant
  wire guard_on = guard_en_d2_reg;
  wire fail_open = fail_open_d2_reg;
  wire slot_rules = guard_en_d2_reg & sched_en_d2_reg;
  wire turned_on = guard_on & ~guard_en_reg;

  // slot check
  wire slot_fail = slot_rules & synced & ~row_allow;
  wire unsync_fail = slot_rules & ~synced & ~fail_open;

  // leaky bucket, full after reset and whenever the guard is turned on
  wire bucket_on = guard_on & (cfg_bucket_interval != {INTERVAL_W{1'b0}});
  wire [DEPTH_W-1:0] tokens =
      (turned_on | (tokens_reg > cfg_bucket_depth)) ? cfg_bucket_depth : tokens_reg;
  wire token_fail = bucket_on & (tokens == {DEPTH_W{1'b0}});
  wire [INTERVAL_W-1:0] interval_count = turned_on ? {INTERVAL_W{1'b0}} : interval_reg;
  wire [INTERVAL_W-1:0] interval_step = interval_count + 1'b1;
  wire gain = bucket_on & (interval_step >= cfg_bucket_interval);
  wire take = lead_valid & bucket_on & ~slot_fail & ~unsync_fail & ~token_fail;

  reg [`SYW_VERDICT_W-1:0] verdict;

  always @* begin
    if (slot_fail) verdict = `SYW_VERDICT_SLOT;
    else if (unsync_fail) verdict = `SYW_VERDICT_UNSYNC;
    else if (token_fail) verdict = `SYW_VERDICT_TOKEN;
    else verdict = `SYW_VERDICT_PASS;
  end

  always @* begin
    if (!bucket_on) begin
      tokens_next   = cfg_bucket_depth;
      interval_next = {INTERVAL_W{1'b0}};
    end else begin
      interval_next = gain ? {INTERVAL_W{1'b0}} : interval_step;
      tokens_next   = tokens - {{(DEPTH_W - 1) {1'b0}}, take};
      if (gain && tokens_next != cfg_bucket_depth) tokens_next = tokens_next + 1'b1;
    end
  end

  // start window of a grant two cycles ahead, registered for the decision
  // cycle, and the window of the overrun rule
  wire window_ahead = ~(cfg_guard_en & cfg_sched_en) | (synced_ahead ? next_allow : cfg_fail_open);

  // packet in flight, length and closed-window count
  wire in_pkt_next = pkt_grant | (in_pkt_reg & ~pkt_end);
  wire len_cut = guard_on & (cfg_max_len != {LEN_W{1'b0}}) & in_pkt_reg & (len_reg >= cfg_max_len);
  wire overrun_cut = slot_rules & (cfg_overrun != {OVR_W{1'b0}}) & in_pkt_reg & (closed_reg >= cfg_overrun);

  always @* begin
    if (pkt_grant) len_next = {{(LEN_W - 1) {1'b0}}, pkt_char};
    else if (in_pkt_reg & pkt_char & (len_reg != {LEN_W{1'b1}})) len_next = len_reg + 1'b1;
    else len_next = len_reg;

    if (in_pkt_next & ~start_ok_reg)
      closed_next = (closed_reg != {OVR_W{1'b1}}) ? closed_reg + 1'b1 : closed_reg;
    else closed_next = {OVR_W{1'b0}};

    cut_next = cut_reg;
    cut_len_next = cut_len_reg;
    if (pkt_end | pkt_grant) begin
      cut_next = 1'b0;
    end else if (~cut_reg & (len_cut | overrun_cut)) begin
      cut_next = 1'b1;
      cut_len_next = len_cut;
    end
  end

  // events, discards at the verdict and cuts when the EEP leaves
  wire cut_by_len = cut_reg ? cut_len_reg : len_cut;

  always @* begin
    evt_next = {`SYW_EV_GUARD_W{1'b0}};
    evt_next[`SYW_EV_GUARD_SLOT] = lead_valid & (verdict == `SYW_VERDICT_SLOT);
    evt_next[`SYW_EV_GUARD_UNSYNC] = lead_valid & (verdict == `SYW_VERDICT_UNSYNC);
    evt_next[`SYW_EV_GUARD_TOKEN] = lead_valid & (verdict == `SYW_VERDICT_TOKEN);
    evt_next[`SYW_EV_GUARD_LENGTH] = pkt_cut & cut_by_len;
    evt_next[`SYW_EV_GUARD_OVERRUN] = pkt_cut & ~cut_by_len;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sched_en_d1_reg <= 1'b0;
      sched_en_d2_reg <= 1'b0;
      guard_en_d1_reg <= 1'b0;
      guard_en_d2_reg <= 1'b0;
      fail_open_d1_reg <= 1'b0;
      fail_open_d2_reg <= 1'b0;
      guard_en_reg <= 1'b0;
      start_ok_reg <= 1'b1;
      tokens_reg <= {DEPTH_W{1'b0}};
      interval_reg <= {INTERVAL_W{1'b0}};
      in_pkt_reg <= 1'b0;
      len_reg <= {LEN_W{1'b0}};
      closed_reg <= {OVR_W{1'b0}};
      cut_reg <= 1'b0;
      cut_len_reg <= 1'b0;
      evt_reg <= {`SYW_EV_GUARD_W{1'b0}};
    end else begin
      sched_en_d1_reg <= cfg_sched_en;
      sched_en_d2_reg <= sched_en_d1_reg;
      guard_en_d1_reg <= cfg_guard_en;
      guard_en_d2_reg <= guard_en_d1_reg;
      fail_open_d1_reg <= cfg_fail_open;
      fail_open_d2_reg <= fail_open_d1_reg;
      guard_en_reg <= guard_on;
      start_ok_reg <= window_ahead;
      tokens_reg <= tokens_next;
      interval_reg <= interval_next;
      in_pkt_reg <= in_pkt_next;
      len_reg <= len_next;
      closed_reg <= closed_next;
      cut_reg <= cut_next;
      cut_len_reg <= cut_len_next;
      evt_reg <= evt_next;
    end
  end

  assign lead_verdict = verdict;
  assign start_ok = start_ok_reg;
  assign cut = cut_reg | len_cut | overrun_cut;
  assign evt = evt_reg;

endmodule
