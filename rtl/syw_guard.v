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
    input wire                              cfg_per_protocol,
    input wire                              cfg_la_two,
    input wire [   `SYW_BUCKET_DEPTH_W-1:0] cfg_bucket_depth,
    input wire [`SYW_BUCKET_INTERVAL_W-1:0] cfg_bucket_interval,
    input wire [        `SYW_MAX_LEN_W-1:0] cfg_max_len,
    input wire [        `SYW_OVERRUN_W-1:0] cfg_overrun,

    // published schedule, this port's bits, now and two cycles ahead
    input wire                    synced,
    input wire                    row_allow,
    input wire [`SYW_CLASSES-1:0] row_class,
    input wire                    synced_ahead,
    input wire                    next_allow,
    input wire [`SYW_CLASSES-1:0] next_class,

    // port_in hooks
    input  wire                      lead_valid,
    output wire [`SYW_VERDICT_W-1:0] lead_verdict,
    output wire                      lead_pp,
    output wire [  `SYW_WINDOWS-1:0] start_window,
    output wire                      cut,
    input  wire                      pkt_grant,
    input  wire [    `SYW_WIN_W-1:0] pkt_win,
    input  wire                      pkt_char,
    input  wire                      pkt_cut,
    input  wire                      pkt_end,

    // accepted characters and per-protocol results
    input  wire                      char_valid,
    input  wire [   `SYW_CHAR_W-1:0] char_data,
    input  wire                      char_close,
    output wire                      input_hold,
    output wire                      res_valid,
    output wire [`SYW_VERDICT_W-1:0] res_verdict,
    output wire [    `SYW_WIN_W-1:0] res_win,
    input  wire                      res_pop,

    // classifier
    output wire                   lk_req,
    output wire [`SYW_ADDR_W-1:0] lk_pid,
    input  wire                   lk_ack,
    input  wire [`SYW_GMAP_W-1:0] lk_result,

    output wire [`SYW_EV_GUARD_W-1:0] evt
);

  localparam DEPTH_W = `SYW_BUCKET_DEPTH_W;
  localparam INTERVAL_W = `SYW_BUCKET_INTERVAL_W;
  localparam LEN_W = `SYW_MAX_LEN_W;
  localparam OVR_W = `SYW_OVERRUN_W;
  localparam VW = `SYW_VERDICT_W;
  localparam WW = `SYW_WIN_W;
  localparam CW = `SYW_CLASS_W;
  localparam CLASSES = `SYW_CLASSES;
  localparam WINDOWS = `SYW_WINDOWS;
  localparam AW = `SYW_ADDR_W;
  localparam POS_W = 3;
  localparam integer SEARCH_LAST = `SYW_PID_SEARCH - 1;
  localparam [POS_W-1:0] POS_LAST = SEARCH_LAST[POS_W-1:0];
  localparam QUEUE_LOG2 = 2;
  localparam QUEUE = 1 << QUEUE_LOG2;
  localparam RES_W = VW + WW;

  localparam [1:0] PHASE_PATH = 2'd0;
  localparam [1:0] PHASE_SECOND = 2'd1;
  localparam [1:0] PHASE_PID = 2'd2;

  reg sched_en_d1_reg;
  reg sched_en_d2_reg;
  reg guard_en_d1_reg;
  reg guard_en_d2_reg;
  reg fail_open_d1_reg;
  reg fail_open_d2_reg;
  reg guard_en_reg;
  reg [WINDOWS-1:0] window_reg;
  reg [WINDOWS-1:0] window_next;
  reg [DEPTH_W-1:0] tokens_reg;
  reg [DEPTH_W-1:0] tokens_next;
  reg [INTERVAL_W-1:0] interval_reg;
  reg [INTERVAL_W-1:0] interval_next;
  reg in_pkt_reg;
  reg [WW-1:0] flow_win_reg;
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
  reg [1:0] unsync_pending_reg;
  reg [1:0] unsync_pending_next;
  reg [1:0] token_pending_reg;
  reg [1:0] token_pending_next;

  // header tracker and its arrival snapshot
  reg track_reg;
  reg track_next;
  reg [1:0] track_phase_reg;
  reg [1:0] track_phase_next;
  reg [POS_W-1:0] track_pos_reg;
  reg [POS_W-1:0] track_pos_next;
  reg track_rules_reg;
  reg track_synced_reg;
  reg track_open_reg;
  reg track_allow_reg;
  reg [CLASSES-1:0] track_class_reg;
  reg track_la_two_reg;

  // lookup slot
  reg look_reg;
  reg look_next;
  reg [AW-1:0] look_pid_reg;
  reg look_rules_reg;
  reg look_synced_reg;
  reg look_open_reg;
  reg look_allow_reg;
  reg [CLASSES-1:0] look_class_reg;

  // packet resolved without a lookup
  reg park_reg;
  reg park_next;
  reg park_rules_reg;
  reg park_synced_reg;
  reg park_open_reg;

  reg hold_reg;

  // result queue
  reg [RES_W-1:0] queue_reg[0:QUEUE-1];
  reg [QUEUE_LOG2-1:0] queue_write_reg;
  reg [QUEUE_LOG2-1:0] queue_read_reg;
  reg [QUEUE_LOG2:0] queue_count_reg;

  // mode in force, two cycles after the csr, so that a start window formed
  // from the csr value judges its grant by the mode in force at the grant
  wire guard_on = guard_en_d2_reg;
  wire fail_open = fail_open_d2_reg;
  wire slot_rules = guard_en_d2_reg & sched_en_d2_reg;
  wire turned_on = guard_on & ~guard_en_reg;

  // leaky bucket, full after reset and whenever the guard is turned on
  wire bucket_on = guard_on & (cfg_bucket_interval != {INTERVAL_W{1'b0}});
  wire [DEPTH_W-1:0] tokens =
      (turned_on | (tokens_reg > cfg_bucket_depth)) ? cfg_bucket_depth : tokens_reg;
  wire tokens_empty = tokens == {DEPTH_W{1'b0}};
  wire tokens_one = tokens == {{(DEPTH_W - 1) {1'b0}}, 1'b1};
  wire [INTERVAL_W-1:0] interval_count = turned_on ? {INTERVAL_W{1'b0}} : interval_reg;
  wire [INTERVAL_W-1:0] interval_step = interval_count + 1'b1;
  wire gain = bucket_on & (interval_step >= cfg_bucket_interval);

  // per-protocol result, from the lookup at its ack or from the park
  wire look_done = look_reg & lk_ack;
  wire park_push = park_reg & ~look_reg;
  wire push = look_done | park_push;

  wire src_rules = look_done ? look_rules_reg : park_rules_reg;
  wire src_synced = look_done ? look_synced_reg : park_synced_reg;
  wire src_open = look_done ? look_open_reg : park_open_reg;
  wire [CW-1:0] src_class = lk_result[CW-1:0];
  wire src_classified = look_done & lk_result[CW];
  wire src_allowed = look_allow_reg & look_class_reg[src_class];

  wire push_unsync = src_rules & ~src_synced & ~src_open;
  wire push_unclassified = src_rules & src_synced & ~src_classified;
  wire push_class = src_rules & src_synced & src_classified & ~src_allowed;
  wire push_token = bucket_on & tokens_empty;
  wire push_take = push & bucket_on & ~push_unsync & ~push_unclassified & ~push_class & ~tokens_empty;

  reg [VW-1:0] push_verdict;
  always @* begin
    if (push_unsync) push_verdict = `SYW_VERDICT_UNSYNC;
    else if (push_unclassified) push_verdict = `SYW_VERDICT_UNCLASSIFIED;
    else if (push_class) push_verdict = `SYW_VERDICT_CLASS;
    else if (push_token) push_verdict = `SYW_VERDICT_TOKEN;
    else push_verdict = `SYW_VERDICT_PASS;
  end

  wire [WW-1:0] push_win = src_classified ? {{(WW - CW) {1'b0}}, src_class} : `SYW_WIN_NONE;

  // released-mode lead: slot check, then the tokens a push leaves
  wire released_lead = lead_valid & ~cfg_per_protocol;
  wire slot_fail = slot_rules & synced & ~row_allow;
  wire unsync_fail = slot_rules & ~synced & ~fail_open;
  wire token_fail = bucket_on & (tokens_empty | (push_take & tokens_one));
  wire take = released_lead & bucket_on & ~slot_fail & ~unsync_fail & ~token_fail;

  reg [VW-1:0] verdict;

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
      tokens_next   = tokens - {{(DEPTH_W - 1) {1'b0}}, take} - {{(DEPTH_W - 1) {1'b0}}, push_take};
      if (gain && tokens_next != cfg_bucket_depth) tokens_next = tokens_next + 1'b1;
    end
  end

  // header tracker
  wire pp_lead = lead_valid & cfg_per_protocol;
  wire track_close = track_reg & char_close;
  wire track_char = track_reg & ~char_close & char_valid;
  wire char_marker = char_data[`SYW_CHAR_W-1];
  wire char_logical = char_data[AW-1:0] >= `SYW_ADDR_LOGICAL_FIRST;
  wire track_pid = track_char & ~char_marker & (track_phase_reg == PHASE_PID);
  wire track_unclassified =
      track_close | (track_char & (char_marker | (~track_pid & (track_pos_reg == POS_LAST))));

  always @* begin
    track_next = track_reg;
    track_phase_next = track_phase_reg;
    track_pos_next = track_pos_reg;

    if (track_close) track_next = 1'b0;

    if (track_char) begin
      track_pos_next = track_pos_reg + 1'b1;
      if (track_pid || track_unclassified) track_next = 1'b0;
      else if (track_phase_reg == PHASE_SECOND) track_phase_next = PHASE_PID;
      else if (char_logical) track_phase_next = track_la_two_reg ? PHASE_SECOND : PHASE_PID;
    end

    if (pp_lead) begin
      track_next = 1'b1;
      track_pos_next = {{(POS_W - 1) {1'b0}}, 1'b1};
      if (!char_logical) track_phase_next = PHASE_PATH;
      else track_phase_next = cfg_la_two ? PHASE_SECOND : PHASE_PID;
    end
  end

  // lookup and park; an unclassified packet waits out the lookup ahead of it
  always @* begin
    look_next = look_reg;
    if (look_done) look_next = 1'b0;
    if (track_pid) look_next = 1'b1;

    park_next = park_reg;
    if (park_push) park_next = 1'b0;
    if (track_unclassified) park_next = 1'b1;
  end

  // result queue
  wire queue_pop = res_pop & (queue_count_reg != {(QUEUE_LOG2 + 1) {1'b0}});

  always @(posedge clk) begin
    if (push) begin
      queue_reg[queue_write_reg] <= {push_win, push_verdict};
    end
  end

  // start windows of a grant two cycles ahead, registered for the decision
  // cycle, and the windows of the overrun rule
  wire rules_ahead = cfg_guard_en & cfg_sched_en;

  integer c;
  always @* begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      window_next[c] = ~rules_ahead | (synced_ahead ? (next_allow & next_class[c]) : cfg_fail_open);
    end
    window_next[`SYW_WIN_PORT] = ~rules_ahead | (synced_ahead ? next_allow : cfg_fail_open);
    window_next[`SYW_WIN_NONE] = ~rules_ahead;
  end

  // packet in flight, length and closed-window count
  wire [WW-1:0] flow_win = pkt_grant ? pkt_win : flow_win_reg;
  wire [(1<<WW)-1:0] window_padded = {{((1 << WW) - WINDOWS) {1'b0}}, window_reg};
  wire flow_open = window_padded[flow_win];
  wire in_pkt_next = pkt_grant | (in_pkt_reg & ~pkt_end);
  wire len_cut = guard_on & (cfg_max_len != {LEN_W{1'b0}}) & in_pkt_reg & (len_reg >= cfg_max_len);
  wire overrun_cut = slot_rules & (cfg_overrun != {OVR_W{1'b0}}) & in_pkt_reg & (closed_reg >= cfg_overrun);

  always @* begin
    if (pkt_grant) len_next = {{(LEN_W - 1) {1'b0}}, pkt_char};
    else if (in_pkt_reg & pkt_char & (len_reg != {LEN_W{1'b1}})) len_next = len_reg + 1'b1;
    else len_next = len_reg;

    if (in_pkt_next & ~flow_open)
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

  // events: discards at the verdict or result, cuts when the EEP leaves.
  // A result and a released-mode lead can discard for the same reason in one
  // cycle, so the second event of a bit waits for a free cycle.
  wire cut_by_len = cut_reg ? cut_len_reg : len_cut;
  wire lead_unsync = released_lead & (verdict == `SYW_VERDICT_UNSYNC);
  wire lead_token = released_lead & (verdict == `SYW_VERDICT_TOKEN);
  wire result_unsync = push & (push_verdict == `SYW_VERDICT_UNSYNC);
  wire result_token = push & (push_verdict == `SYW_VERDICT_TOKEN);
  wire [2:0] unsync_due = unsync_pending_reg + lead_unsync + result_unsync;
  wire [2:0] token_due = token_pending_reg + lead_token + result_token;

  always @* begin
    unsync_pending_next = unsync_pending_reg;
    token_pending_next  = token_pending_reg;
    if (unsync_due != 3'd0) unsync_pending_next = unsync_due[1:0] - 1'b1;
    if (token_due != 3'd0) token_pending_next = token_due[1:0] - 1'b1;

    evt_next = {`SYW_EV_GUARD_W{1'b0}};
    evt_next[`SYW_EV_GUARD_SLOT] = released_lead & (verdict == `SYW_VERDICT_SLOT);
    evt_next[`SYW_EV_GUARD_UNSYNC] = unsync_due != 3'd0;
    evt_next[`SYW_EV_GUARD_TOKEN] = token_due != 3'd0;
    evt_next[`SYW_EV_GUARD_LENGTH] = pkt_cut & cut_by_len;
    evt_next[`SYW_EV_GUARD_OVERRUN] = pkt_cut & ~cut_by_len;
    evt_next[`SYW_EV_GUARD_CLASS] = push & (push_verdict == `SYW_VERDICT_CLASS);
    evt_next[`SYW_EV_GUARD_UNCLASSIFIED] = push & (push_verdict == `SYW_VERDICT_UNCLASSIFIED);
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
      window_reg <= {WINDOWS{1'b1}};
      tokens_reg <= {DEPTH_W{1'b0}};
      interval_reg <= {INTERVAL_W{1'b0}};
      in_pkt_reg <= 1'b0;
      flow_win_reg <= `SYW_WIN_PORT;
      len_reg <= {LEN_W{1'b0}};
      closed_reg <= {OVR_W{1'b0}};
      cut_reg <= 1'b0;
      cut_len_reg <= 1'b0;
      evt_reg <= {`SYW_EV_GUARD_W{1'b0}};
      unsync_pending_reg <= 2'd0;
      token_pending_reg <= 2'd0;
      track_reg <= 1'b0;
      track_phase_reg <= PHASE_PATH;
      track_pos_reg <= {POS_W{1'b0}};
      look_reg <= 1'b0;
      park_reg <= 1'b0;
      hold_reg <= 1'b0;
      queue_write_reg <= {QUEUE_LOG2{1'b0}};
      queue_read_reg <= {QUEUE_LOG2{1'b0}};
      queue_count_reg <= {(QUEUE_LOG2 + 1) {1'b0}};
    end else begin
      sched_en_d1_reg <= cfg_sched_en;
      sched_en_d2_reg <= sched_en_d1_reg;
      guard_en_d1_reg <= cfg_guard_en;
      guard_en_d2_reg <= guard_en_d1_reg;
      fail_open_d1_reg <= cfg_fail_open;
      fail_open_d2_reg <= fail_open_d1_reg;
      guard_en_reg <= guard_on;
      window_reg <= window_next;
      tokens_reg <= tokens_next;
      interval_reg <= interval_next;
      in_pkt_reg <= in_pkt_next;
      if (pkt_grant) flow_win_reg <= pkt_win;
      len_reg <= len_next;
      closed_reg <= closed_next;
      cut_reg <= cut_next;
      cut_len_reg <= cut_len_next;
      evt_reg <= evt_next;
      unsync_pending_reg <= unsync_pending_next;
      token_pending_reg <= token_pending_next;
      track_reg <= track_next;
      track_phase_reg <= track_phase_next;
      track_pos_reg <= track_pos_next;
      look_reg <= look_next;
      park_reg <= park_next;
      hold_reg <= look_next & (track_next | park_next);
      if (push) queue_write_reg <= queue_write_reg + 1'b1;
      if (queue_pop) queue_read_reg <= queue_read_reg + 1'b1;
      queue_count_reg <= queue_count_reg + push - queue_pop;
    end
  end

  // snapshots
  always @(posedge clk) begin
    if (pp_lead) begin
      track_rules_reg  <= slot_rules;
      track_synced_reg <= synced;
      track_open_reg   <= fail_open;
      track_allow_reg  <= row_allow;
      track_class_reg  <= row_class;
      track_la_two_reg <= cfg_la_two;
    end

    if (track_pid) begin
      look_pid_reg <= char_data[AW-1:0];
      look_rules_reg <= track_rules_reg;
      look_synced_reg <= track_synced_reg;
      look_open_reg <= track_open_reg;
      look_allow_reg <= track_allow_reg;
      look_class_reg <= track_class_reg;
    end

    if (track_unclassified) begin
      park_rules_reg  <= track_rules_reg;
      park_synced_reg <= track_synced_reg;
      park_open_reg   <= track_open_reg;
    end
  end

  assign lead_verdict = cfg_per_protocol ? `SYW_VERDICT_PASS : verdict;
  assign lead_pp = cfg_per_protocol;
  assign start_window = window_reg;
  assign cut = cut_reg | len_cut | overrun_cut;
  assign input_hold = hold_reg;
  assign res_valid = queue_count_reg != {(QUEUE_LOG2 + 1) {1'b0}};
  assign res_verdict = queue_reg[queue_read_reg][VW-1:0];
  assign res_win = queue_reg[queue_read_reg][RES_W-1:VW];
  assign lk_req = look_reg;
  assign lk_pid = look_pid_reg;
  assign evt = evt_reg;

endmodule
