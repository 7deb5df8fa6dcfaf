`include "syw_defs.vh"

module syw_guard_formal (
    input logic clk,

    input logic        cfg_sched_en,
    input logic        cfg_guard_en,
    input logic        cfg_fail_open,
    input logic        cfg_per_protocol,
    input logic        cfg_la_two,
    input logic [ 7:0] cfg_bucket_depth,
    input logic [15:0] cfg_bucket_interval,
    input logic [15:0] cfg_max_len,
    input logic [15:0] cfg_overrun,
    input logic        synced,
    input logic        row_allow,
    input logic [ 3:0] row_class,
    input logic        synced_ahead,
    input logic        next_allow,
    input logic [ 3:0] next_class,
    input logic        requesting,
    input logic [ 2:0] select,
    input logic        grant,
    input logic        pkt_char,
    input logic        pkt_cut,
    input logic        pkt_end,

    // codec, fifo head and classifier
    input logic       codec_valid,
    input logic       codec_marker,
    input logic [7:0] codec_data,
    input logic       link_close,
    input logic       head_take,
    input logic       head_drain,
    input logic       lk_ack,
    input logic [2:0] lk_result
);

  logic       rst_n;
  logic [2:0] lead_verdict;
  logic       lead_pp;
  logic [5:0] start_window;
  logic       cut;
  logic [6:0] evt;
  logic       pkt_grant;
  logic [2:0] pkt_win;
  logic       lead_valid;
  logic       char_valid;
  logic       char_close;
  logic       input_hold;
  logic       res_valid;
  logic [2:0] res_verdict;
  logic [2:0] res_win;
  logic       res_pop;
  logic       lk_req;
  logic [7:0] lk_pid;

  syw_guard #(
      .N_LINKS(2),
      .PORT(1)
  ) u_guard (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_sched_en(cfg_sched_en),
      .cfg_guard_en(cfg_guard_en),
      .cfg_fail_open(cfg_fail_open),
      .cfg_per_protocol(cfg_per_protocol),
      .cfg_la_two(cfg_la_two),
      .cfg_bucket_depth(cfg_bucket_depth),
      .cfg_bucket_interval(cfg_bucket_interval),
      .cfg_max_len(cfg_max_len),
      .cfg_overrun(cfg_overrun),
      .synced(synced),
      .row_allow(row_allow),
      .row_class(row_class),
      .synced_ahead(synced_ahead),
      .next_allow(next_allow),
      .next_class(next_class),
      .lead_valid(lead_valid),
      .lead_verdict(lead_verdict),
      .lead_pp(lead_pp),
      .start_window(start_window),
      .cut(cut),
      .pkt_grant(pkt_grant),
      .pkt_win(pkt_win),
      .pkt_char(pkt_char),
      .pkt_cut(pkt_cut),
      .pkt_end(pkt_end),
      .char_valid(char_valid),
      .char_data({codec_marker, codec_data}),
      .char_close(char_close),
      .input_hold(input_hold),
      .res_valid(res_valid),
      .res_verdict(res_verdict),
      .res_win(res_win),
      .res_pop(res_pop),
      .lk_req(lk_req),
      .lk_pid(lk_pid),
      .lk_ack(lk_ack),
      .lk_result(lk_result),
      .evt(evt)
  );

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  // schedule contract: the lookahead is what is published two cycles later
  logic [5:0] ahead_d1;
  logic [5:0] ahead_d2;
  logic [1:0] ahead_count;
  always_ff @(posedge clk) begin
    ahead_d1 <= {synced_ahead, next_allow, next_class};
    ahead_d2 <= ahead_d1;
    if (!rst_n) ahead_count <= 2'd0;
    else if (ahead_count != 2'd2) ahead_count <= ahead_count + 2'd1;
  end
  always_comb begin
    if (rst_n && ahead_count == 2'd2) assume ({synced, row_allow, row_class} == ahead_d2);
  end

  // port: a request stands while the port waits and the window of its select
  // is open, a grant answers the request of the cycle before it
  logic request_prev;
  logic [2:0] select_prev;
  always_comb assume (select < 3'd6);
  always_ff @(posedge clk) begin
    request_prev <= rst_n && requesting && start_window[select];
    select_prev  <= select;
  end
  assign pkt_grant = grant && request_prev;
  assign pkt_win   = select_prev;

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

  // per-protocol guard invariant by window select
  a_grant_in_class :
  assert property (@(posedge clk) !rst_n || !pkt_grant || !rules || pkt_win >= 3'd4 ||
      (synced ? row_allow && row_class[pkt_win[1:0]] : fail_open));
  a_grant_unclassified :
  assert property (@(posedge clk) !rst_n || !pkt_grant || pkt_win != 3'd5 || !rules);

  // input port, as syw_port_in frames the codec stream into its 8-entry
  // fifo, with the held character and the pending EEP behind the fifo. Bit i
  // of the fifo vectors is entry i, entry 0 the head.
  logic [3:0] fifo_count;
  logic [7:0] fifo_lead;
  logic [7:0] fifo_pp;
  logic       held_valid;
  logic       held_lead;
  logic       held_pp;
  logic       eep_pending;
  logic       in_packet;
  logic       last_pp;
  logic       head_waited;

  wire        fifo_ready = fifo_count != 4'd8;
  wire        accept = codec_valid && fifo_ready && !eep_pending && !held_valid && !input_hold;
  assign char_close = in_packet && link_close;
  wire open_before = in_packet && !char_close;
  assign char_valid = accept && (open_before || !codec_marker);
  assign lead_valid = char_valid && !open_before;
  wire char_pp = lead_valid && lead_pp;

  // a stamped leading character at the head takes its result at once or in
  // the cycle after, as the port does in its idle state. It leaves the fifo
  // with the result, earlier than in the port, which only frees room sooner.
  wire head_pp = fifo_count != 4'd0 && fifo_pp[0];
  assign res_pop = head_pp && res_valid && (head_take || head_waited);
  wire  pop = fifo_count != 4'd0 && (head_pp ? res_pop : head_drain);

  logic write;
  logic write_lead;
  logic write_pp;
  logic held_valid_next;
  logic held_lead_next;
  logic held_pp_next;
  logic eep_pending_next;
  always_comb begin
    write = char_valid;
    write_lead = lead_valid;
    write_pp = char_pp;
    held_valid_next = held_valid;
    held_lead_next = held_lead;
    held_pp_next = held_pp;
    eep_pending_next = eep_pending;
    if (held_valid) begin
      write = 1'b1;
      write_lead = held_lead;
      write_pp = held_pp;
      held_valid_next = !fifo_ready;
      eep_pending_next = eep_pending || char_close;
    end else if (eep_pending || char_close) begin
      write = 1'b1;
      write_lead = 1'b0;
      write_pp = 1'b0;
      eep_pending_next = !fifo_ready;
      if (char_valid) begin
        held_valid_next = 1'b1;
        held_lead_next = lead_valid;
        held_pp_next = char_pp;
      end
    end
  end

  wire       written = write && fifo_ready;
  wire [3:0] write_at = fifo_count - {3'd0, pop};
  wire [7:0] lead_left = pop ? fifo_lead >> 1 : fifo_lead;
  wire [7:0] pp_left = pop ? fifo_pp >> 1 : fifo_pp;
  wire [7:0] write_bit = written ? 8'd1 << write_at : 8'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_count <= 4'd0;
      fifo_lead <= 8'd0;
      fifo_pp <= 8'd0;
      held_valid <= 1'b0;
      held_lead <= 1'b0;
      held_pp <= 1'b0;
      eep_pending <= 1'b0;
      in_packet <= 1'b0;
      last_pp <= 1'b0;
      head_waited <= 1'b0;
    end else begin
      fifo_count <= fifo_count + {3'd0, written} - {3'd0, pop};
      fifo_lead <= (lead_left & ~write_bit) | (write_lead ? write_bit : 8'd0);
      fifo_pp <= (pp_left & ~write_bit) | (write_pp ? write_bit : 8'd0);
      held_valid <= held_valid_next;
      held_lead <= held_lead_next;
      held_pp <= held_pp_next;
      eep_pending <= eep_pending_next;
      in_packet <= char_valid ? !codec_marker : open_before;
      if (lead_valid) last_pp <= lead_pp;
      head_waited <= head_pp && res_valid && !res_pop;
    end
  end

  // classifier: an acknowledge answers a request
  always_comb assume (!lk_ack || lk_req);

  // result queue bound
  wire [2:0] queue_count = u_guard.queue_count_reg;
  a_queue_bound :
  assert property (@(posedge clk) !rst_n || queue_count <= 3'd4);
  a_queue_room :
  assert property (@(posedge clk) !rst_n || !u_guard.push || res_pop || queue_count != 3'd4);

  // lemmas for the induction: the characters stored in order (fifo, held
  // character, pending EEP), no two leading characters next to each other,
  // and one stamped leading character stored for every result in the queue
  // or on its way
  wire [9:0] fifo_mask = (10'd1 << fifo_count) - 10'd1;
  wire [9:0] stored_lead = {2'd0, fifo_lead} | (held_valid && held_lead ? 10'd1 << fifo_count : 10'd0);
  wire [9:0] stored_pp = {2'd0, fifo_pp} | (held_valid && held_pp ? 10'd1 << fifo_count : 10'd0);

  function automatic [3:0] ones(input [9:0] bits);
    ones = 4'd0;
    for (int i = 0; i < 10; i++) ones = ones + {3'd0, bits[i]};
  endfunction

  wire [3:0] in_flight = {1'b0, queue_count} + {3'd0, u_guard.track_reg} + {3'd0, u_guard.look_reg}
      + {3'd0, u_guard.park_reg};

  wire fifo_tail_lead = fifo_count != 4'd0 && fifo_lead[fifo_count-4'd1];
  wire tail_lead = !eep_pending && (held_valid ? held_lead : fifo_tail_lead);

  a_tail_lead_open :
  assert property (@(posedge clk) !rst_n || !tail_lead || in_packet);
  a_fifo_count :
  assert property (@(posedge clk) !rst_n || fifo_count <= 4'd8);
  a_fifo_tags :
  assert property (@(posedge clk) !rst_n || ((fifo_lead | fifo_pp) & ~fifo_mask[7:0]) == 8'd0);
  a_pp_is_lead :
  assert property (@(posedge clk) !rst_n || ((fifo_pp & ~fifo_lead) == 8'd0 && (!held_pp || held_lead)));
  a_leads_apart :
  assert property (@(posedge clk) !rst_n || (stored_lead & (stored_lead >> 1)) == 10'd0);
  a_accounting :
  assert property (@(posedge clk) !rst_n || ones(stored_pp) == in_flight);
  a_track_open :
  assert property (@(posedge clk) !rst_n || !u_guard.track_reg || (in_packet && last_pp));
  a_one_parked :
  assert property (@(posedge clk) !rst_n || !(u_guard.park_reg && u_guard.look_reg && u_guard.track_reg));
  a_hold :
  assert property (@(posedge clk) !rst_n ||
      input_hold == (u_guard.look_reg && (u_guard.track_reg || u_guard.park_reg)));

endmodule
