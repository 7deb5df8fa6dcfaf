`include "syw_defs.vh"

module syw_port_in_check #(
    parameter int N_LINKS  = 24,
    parameter int HAS_FIFO = 1
) (
    input logic                      clk,
    input logic                      design_rst_n,
    input logic                      s_valid,
    input logic [   `SYW_CHAR_W-1:0] s_data,
    input logic                      s_ready,
    input logic                      link_running,
    input logic                      link_error,
    input logic                      lead_valid,
    input logic [  `SYW_WINDOWS-1:0] start_window,
    input logic                      pkt_grant,
    input logic                      char_valid,
    input logic [   `SYW_CHAR_W-1:0] char_data,
    input logic                      char_close,
    input logic                      lead_pp,
    input logic                      input_hold,
    input logic                      res_valid,
    input logic [`SYW_VERDICT_W-1:0] res_verdict,
    input logic [    `SYW_WIN_W-1:0] res_win,
    input logic                      res_pop,
    input logic [    `SYW_WIN_W-1:0] pkt_win,
    input logic                      pkt_end,
    input logic                      lookup_valid,
    input logic [   `SYW_ADDR_W-1:0] lookup_addr,
    input logic                      lookup_ready,
    input logic                      req_valid,
    input logic                      m_valid,
    input logic [   `SYW_CHAR_W-1:0] m_data,
    input logic                      m_ready,
    input logic [  `SYW_EV_IN_W-1:0] evt
);

  `include "syw_check_reset.svh"

  localparam int MARKER = `SYW_CHAR_W - 1;
  localparam logic [`SYW_EV_IN_W-1:0] SPILLS = ~(`SYW_EV_IN_W'(1) << `SYW_EV_IN_EEP_LINK);

  wire  checking = rst_n;

  // the local node offer may be withdrawn until its leading character is
  // taken, so its stream rules start after that
  logic offer_taken;
  always_ff @(posedge clk) begin
    if (!rst_n) offer_taken <= 1'b0;
    else if (s_valid && s_ready) offer_taken <= !s_data[MARKER];
  end

  logic owned;
  always_ff @(posedge clk) begin
    if (!rst_n) owned <= 1'b0;
    else if (pkt_end) owned <= 1'b0;
    else if (pkt_grant) owned <= 1'b1;
  end

  wire  stream_rules = HAS_FIFO != 0 || offer_taken;

  // packet framing at the codec, where an error pulse or the cycle in which
  // the link stops closes the open packet, or ends the reset discard, before
  // the character accepted in that cycle
  logic first_cycle;
  logic discarding;
  logic open_packet;
  logic was_running;
  logic stopped_start;
  wire  accepted = s_valid && s_ready;
  wire  marker = s_data[MARKER];
  wire  stopping = was_running && !link_running;
  wire  discard_now = (first_cycle ? link_running : discarding && !stopping) && !link_error;
  wire  open_now = open_packet && !link_error && !stopping;
  wire  starts_packet = accepted && !discard_now && !open_now && !marker;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_cycle <= 1'b1;
      discarding <= 1'b0;
      open_packet <= 1'b0;
      was_running <= 1'b0;
      stopped_start <= 1'b0;
    end else begin
      first_cycle <= 1'b0;
      discarding  <= discard_now && !(accepted && marker);
      open_packet <= accepted && !discard_now ? open_now && !marker || starts_packet : open_now;
      was_running <= link_running;
      if (starts_packet) stopped_start <= !link_running;
    end
  end

  // stream stability, a codec that reports an error or whose link stops
  // drops what it offered
  a_s_stable :
  assert property (@(posedge clk) disable iff (!checking)
    stream_rules && s_valid && !s_ready |=> !link_running || link_error || (s_valid && $stable(
      s_data
  )));
  a_m_stable :
  assert property (@(posedge clk) disable iff (!checking) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));
  a_lookup_held :
  assert property (@(posedge clk) disable iff (!checking)
    lookup_valid && !lookup_ready |=> lookup_valid && $stable(
      lookup_addr
  ));

  // characters only while the packet is owned, requests only before
  a_m_owned :
  assert property (@(posedge clk) disable iff (!checking) m_valid |-> owned || pkt_grant);
  a_req_unowned :
  assert property (@(posedge clk) disable iff (!checking) req_valid |-> !owned);
  a_lead_accepted :
  assert property (@(posedge clk) disable iff (!checking) lead_valid |-> s_valid && s_ready);
  if (HAS_FIFO != 0) begin : g_framing
    a_lead_framing :
    assert property (@(posedge clk) disable iff (!checking) lead_valid == starts_packet);
    a_char_framing :
    assert property (@(posedge clk) disable iff (!checking)
      char_valid == (accepted && !discard_now && (open_now || !marker)));
    a_char_close :
    assert property (@(posedge clk) disable iff (!checking)
      char_close == (open_packet && (link_error || stopping)));
    a_hold_no_ready :
    assert property (@(posedge clk) disable iff (!checking) input_hold |-> !s_ready);
  end else begin : g_no_guard
    // the local node port takes no stamp
    wire unused_stamp = lead_pp;
    a_no_guard_stream :
    assert property (@(posedge clk) disable iff (!checking) !char_valid && !char_close && !res_pop);
  end
  a_char_data :
  assert property (@(posedge clk) disable iff (!checking) char_valid |-> char_data == s_data);

  // per-protocol head: the port state is read upward, the rest from the ports
  wire head_packet = syw_port_in.head_packet;
  wire head_stamped = head_packet && syw_port_in.head_pp;
  wire idle = syw_port_in.idle_state;
  logic packet_stamped;
  logic packet_passed;
  logic [`SYW_WIN_W-1:0] packet_window;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_stamped <= 1'b0;
      packet_passed  <= 1'b0;
      packet_window  <= `SYW_WIN_PORT;
    end else if (idle) begin
      packet_stamped <= head_stamped;
      packet_passed  <= res_pop && res_verdict == `SYW_VERDICT_PASS;
      packet_window  <= head_stamped ? res_win : `SYW_WIN_PORT;
    end
  end

  a_res_pop_valid :
  assert property (@(posedge clk) disable iff (!checking) res_pop |-> res_valid);
  a_res_pop_head :
  assert property (@(posedge clk) disable iff (!checking) res_pop |-> idle && head_stamped);
  a_res_pop_taken :
  assert property (@(posedge clk) disable iff (!checking) idle && head_stamped && res_valid |-> res_pop);
  a_res_win_range :
  assert property (@(posedge clk) disable iff (!checking) res_pop |-> res_win < `SYW_WINDOWS);
  a_stamped_waits :
  assert property (@(posedge clk) disable iff (!checking) idle && head_stamped && !res_valid |=> idle);
  a_stamped_result_first :
  assert property (@(posedge clk) disable iff (!checking)
    !idle && packet_stamped && (lookup_valid || req_valid || pkt_grant) |-> packet_passed);
  a_stamped_discard_silent :
  assert property (@(posedge clk) disable iff (!checking)
    res_pop && res_verdict != `SYW_VERDICT_PASS |=> (evt & SPILLS) == '0);
  a_released_no_wait :
  assert property (@(posedge clk) disable iff (!checking)
    idle && head_packet && !syw_port_in.head_pp |-> !res_pop ##1 !idle);
  a_req_window :
  assert property (@(posedge clk) disable iff (!checking)
    req_valid |-> packet_window < `SYW_WINDOWS && start_window[packet_window]);
  a_pkt_win :
  assert property (@(posedge clk) disable iff (!checking) pkt_grant |-> pkt_win == packet_window);

  // one spill reason at a time
  a_one_spill :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(
      {evt[`SYW_EV_IN_SPILL_TABLE], evt[`SYW_EV_IN_SPILL_WINDOW:0]}
  ));


  // cover points
  c_spill_address :
  cover property (@(posedge clk) disable iff (!checking) evt[`SYW_EV_IN_SPILL_ADDR]);
  c_spill_unmapped :
  cover property (@(posedge clk) disable iff (!checking) evt[`SYW_EV_IN_SPILL_UNMAPPED]);
  c_spill_denied :
  cover property (@(posedge clk) disable iff (!checking) evt[`SYW_EV_IN_SPILL_DENIED]);
  c_spill_no_member :
  cover property (@(posedge clk) disable iff (!checking) evt[`SYW_EV_IN_SPILL_NO_MEMBER]);
  c_spill_timeout :
  cover property (@(posedge clk) disable iff (!checking) evt[`SYW_EV_IN_SPILL_TIMEOUT]);
  c_spill_window :
  cover property (@(posedge clk) disable iff (!checking) evt[`SYW_EV_IN_SPILL_WINDOW]);
  c_spill_table :
  cover property (@(posedge clk) disable iff (!checking) evt[`SYW_EV_IN_SPILL_TABLE]);
  c_link_error_mid_packet :
  cover property (@(posedge clk) disable iff (!checking) HAS_FIFO != 0 && open_packet && link_error);
  c_link_stop_mid_packet :
  cover property (@(posedge clk) disable iff (!checking) HAS_FIFO != 0 && open_packet && stopping);
  c_stopped_start_carried :
  cover property (@(posedge clk) disable iff (!checking)
    HAS_FIFO != 0 && stopped_start && open_now && accepted && marker);
  c_eep_link :
  cover property (@(posedge clk) disable iff (!checking) evt[`SYW_EV_IN_EEP_LINK]);
  c_pp_head_waiting :
  cover property (@(posedge clk) disable iff (!checking) idle && head_stamped && !res_valid);
  c_pp_discard :
  cover property (@(posedge clk) disable iff (!checking) res_pop && res_verdict != `SYW_VERDICT_PASS);
  c_pp_pass_class0 :
  cover property (@(posedge clk) disable iff (!checking) pkt_grant && packet_stamped && pkt_win == 3'd0);
  c_pp_pass_class1 :
  cover property (@(posedge clk) disable iff (!checking) pkt_grant && packet_stamped && pkt_win == 3'd1);
  c_pp_pass_class2 :
  cover property (@(posedge clk) disable iff (!checking) pkt_grant && packet_stamped && pkt_win == 3'd2);
  c_pp_pass_class3 :
  cover property (@(posedge clk) disable iff (!checking) pkt_grant && packet_stamped && pkt_win == 3'd3);
  c_pp_pass_unclassified :
  cover property (@(posedge clk) disable iff (!checking)
    pkt_grant && packet_stamped && pkt_win == `SYW_WIN_NONE);
  c_input_hold_stall :
  cover property (@(posedge clk) disable iff (!checking) HAS_FIFO != 0 && input_hold && s_valid);
  // properties proved in formal/port_in
  // the proof follows one freely chosen entry of the expected fifo stream.
  // here the next entry is watched as soon as the last one has left, and the
  // fifo hooks are reached upward because only link ports have a fifo.
  if (HAS_FIFO != 0) begin : g_formal
    localparam int ENTRY_W = 2 + `SYW_VERDICT_W + `SYW_CHAR_W;
    localparam logic [ENTRY_W-1:0] EEP_ENTRY = {2'b00, `SYW_VERDICT_PASS, `SYW_CHAR_EEP};

    wire fifo_push = g_fifo.u_fifo.push;
    wire fifo_pop = g_fifo.u_fifo.pop;
    wire [ENTRY_W-1:0] push_entry = g_fifo.fifo_s_data;
    wire [ENTRY_W-1:0] head_entry = g_fifo.fifo_m_data;
    wire [1:0] pending = {1'b0, g_fifo.held_valid_reg} + {1'b0, g_fifo.eep_pending_reg};
    wire header_deleting = syw_port_in.header_now && syw_port_in.delete_reg;
    wire [`SYW_VERDICT_W-1:0] verdict_in = syw_port_in.lead_verdict;
    wire cut_out = syw_port_in.pkt_cut;

    wire close_now = open_packet && (link_error || stopping);
    wire keep_now = accepted && !discard_now && (open_now || !marker);
    wire [ENTRY_W-1:0] char_entry = {!open_now, !open_now && lead_pp, verdict_in, s_data};
    wire [1:0] generated = {1'b0, close_now} + {1'b0, keep_now};

    logic [3:0] gen_count;
    logic [3:0] write_count;
    logic [3:0] read_count;
    logic armed;
    logic written;
    logic [3:0] watch_index;
    logic [ENTRY_W-1:0] watch_entry;
    logic head_granted;
    logic head_cut;
    logic out_open;

    wire arm_now = !armed && generated != 2'd0;
    wire watching = armed || arm_now;
    wire [3:0] index_now = armed ? watch_index : gen_count;
    wire [ENTRY_W-1:0] entry_now = armed ? watch_entry : (close_now ? EEP_ENTRY : char_entry);
    wire write_now = watching && !written && fifo_push && write_count == index_now;
    wire at_head = armed && written && fifo_pop && read_count == watch_index;
    wire sent = m_valid && m_ready;
    wire granted_now = head_granted || pkt_grant;
    wire must_send = granted_now && !head_cut && !(watch_entry[ENTRY_W-1] && syw_port_in.delete_reg);
    wire head_marker = head_entry[MARKER];

    function automatic logic same_entry(input logic [ENTRY_W-1:0] seen,
                                        input logic [ENTRY_W-1:0] expected);
      same_entry = seen[ENTRY_W-1:ENTRY_W-2] == expected[ENTRY_W-1:ENTRY_W-2] &&
          seen[MARKER:0] == expected[MARKER:0] &&
          (!expected[ENTRY_W-1] || seen[`SYW_CHAR_W+:`SYW_VERDICT_W] == expected[`SYW_CHAR_W+:`SYW_VERDICT_W]);
    endfunction

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        gen_count <= 4'd0;
        write_count <= 4'd0;
        read_count <= 4'd0;
        armed <= 1'b0;
        written <= 1'b0;
        watch_index <= 4'd0;
        watch_entry <= {ENTRY_W{1'b0}};
        head_granted <= 1'b0;
        head_cut <= 1'b0;
        out_open <= 1'b0;
      end else begin
        gen_count <= gen_count + {2'd0, generated};
        write_count <= write_count + {3'd0, fifo_push};
        read_count <= read_count + {3'd0, fifo_pop};
        armed <= watching && !at_head;
        written <= (written || write_now) && !at_head;
        watch_index <= index_now;
        watch_entry <= entry_now;
        if (fifo_pop && head_marker) begin
          head_granted <= 1'b0;
          head_cut <= 1'b0;
        end else begin
          head_granted <= granted_now;
          head_cut <= head_cut || cut_out;
        end
        out_open <= (out_open || pkt_grant) && !(sent && m_data[MARKER]);
      end
    end

    a_formal_write_bound :
    assert property (@(posedge clk) disable iff (!checking) gen_count - write_count == {2'd0, pending});
    a_formal_write_order :
    assert property (@(posedge clk) disable iff (!checking) !write_now || same_entry(
        push_entry, entry_now
    ));
    a_formal_read_order :
    assert property (@(posedge clk) disable iff (!checking) !at_head || same_entry(
        head_entry, watch_entry
    ));
    a_formal_sent_whole :
    assert property (@(posedge clk) disable iff (!checking)
      !at_head || !must_send || (sent && m_data == watch_entry[MARKER:0]));
    a_formal_dropped_whole :
    assert property (@(posedge clk) disable iff (!checking) !at_head || must_send || !sent);
    a_formal_header_deleted :
    assert property (@(posedge clk) disable iff (!checking)
      !at_head || !granted_now || !watch_entry[ENTRY_W-1] || !syw_port_in.delete_reg || (header_deleting && !sent));
    a_formal_out_in_packet :
    assert property (@(posedge clk) disable iff (!checking) !m_valid || out_open || pkt_grant);
    a_formal_grant_after_end :
    assert property (@(posedge clk) disable iff (!checking) !pkt_grant || !out_open);
    a_formal_out_from_head :
    assert property (@(posedge clk) disable iff (!checking)
      !sent || cut_out || (fifo_pop && m_data == head_entry[MARKER:0]));
  end

endmodule

bind syw_port_in syw_port_in_check #(
    .N_LINKS (N_LINKS),
    .HAS_FIFO(HAS_FIFO)
) u_port_in_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .s_valid(s_valid),
    .s_data(s_data),
    .s_ready(s_ready),
    .link_running(link_running),
    .link_error(link_error),
    .lead_valid(lead_valid),
    .start_window(start_window),
    .pkt_grant(pkt_grant),
    .char_valid(char_valid),
    .char_data(char_data),
    .char_close(char_close),
    .lead_pp(lead_pp),
    .input_hold(input_hold),
    .res_valid(res_valid),
    .res_verdict(res_verdict),
    .res_win(res_win),
    .res_pop(res_pop),
    .pkt_win(pkt_win),
    .pkt_end(pkt_end),
    .lookup_valid(lookup_valid),
    .lookup_addr(lookup_addr),
    .lookup_ready(lookup_ready),
    .req_valid(req_valid),
    .m_valid(m_valid),
    .m_data(m_data),
    .m_ready(m_ready),
    .evt(evt)
);
