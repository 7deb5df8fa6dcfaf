`include "syw_defs.vh"

module syw_port_in_formal (
    input logic clk,

    input logic       s_valid,
    input logic [8:0] s_data,
    input logic       link_running,
    input logic       link_error,
    input logic [2:0] lead_verdict,
    input logic       lead_pp,
    input logic [5:0] start_window,
    input logic       input_hold,
    input logic       res_valid,
    input logic [2:0] res_verdict,
    input logic [2:0] res_win,
    input logic       cut,
    input logic       lookup_ready,
    input logic       resp_valid,
    input logic [3:0] resp_mask,
    input logic       resp_delete,
    input logic       resp_multi,
    input logic [`SYW_LK_STATUS_W-1:0] resp_status,
    input logic       grant,
    input logic       m_ready,
    input logic [3:0] cfg_allowed,
    input logic [1:0] cfg_hol_timeout,
    input logic       watch,
    input logic       watch_second
);

  localparam int N_LINKS = 2;
  localparam int CW = 9;
  localparam int VW = 3;
  localparam int ENTRY_W = 2 + VW + CW;
  localparam int COUNT_W = 4;
  localparam logic [ENTRY_W-1:0] EEP_ENTRY = {2'b00, 3'd0, 9'h101};
  localparam logic [2:0] WIN_PORT = 3'd4;

  logic rst_n;
  logic s_ready;
  logic lead_valid;
  logic pkt_grant;
  logic pkt_char;
  logic pkt_cut;
  logic pkt_end;
  logic lookup_valid;
  logic [7:0] lookup_addr;
  logic req_valid;
  logic [3:0] req_mask;
  logic req_multi;
  logic m_valid;
  logic [CW-1:0] m_data;
  logic [`SYW_EV_IN_W-1:0] evt;
  logic char_valid;
  logic [CW-1:0] char_data;
  logic char_close;
  logic res_pop;
  logic [2:0] pkt_win;

  syw_port_in #(
      .N_LINKS(N_LINKS),
      .PORT(1),
      .HAS_FIFO(1),
      .FIFO_DEPTH_LOG2(2)
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_valid),
      .s_data(s_data),
      .s_ready(s_ready),
      .link_running(link_running),
      .link_error(link_error),
      .lead_valid(lead_valid),
      .lead_verdict(lead_verdict),
      .start_window(start_window),
      .cut(cut),
      .pkt_grant(pkt_grant),
      .pkt_char(pkt_char),
      .pkt_cut(pkt_cut),
      .pkt_end(pkt_end),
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
      .lookup_valid(lookup_valid),
      .lookup_addr(lookup_addr),
      .lookup_ready(lookup_ready),
      .resp_valid(resp_valid),
      .resp_mask(resp_mask),
      .resp_delete(resp_delete),
      .resp_multi(resp_multi),
      .resp_status(resp_status),
      .req_valid(req_valid),
      .req_mask(req_mask),
      .req_multi(req_multi),
      .grant(grant),
      .m_valid(m_valid),
      .m_data(m_data),
      .m_ready(m_ready),
      .cfg_allowed(cfg_allowed),
      .cfg_hol_timeout({14'd0, cfg_hol_timeout}),
      .evt(evt)
  );

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  // crossbar: a grant answers the request of the previous cycle. guard: a
  // cut is raised only inside a granted packet, and a result names a window
  logic req_prev;
  logic owned;
  always_ff @(posedge clk) begin
    req_prev <= rst_n && req_valid;
    if (!rst_n || pkt_end) owned <= 1'b0;
    else if (pkt_grant) owned <= 1'b1;
  end
  always_comb begin
    if (grant) assume (req_prev);
    if (cut) assume (owned);
    assume (res_win < 3'd6);
  end

  // expected fifo stream, framed from the codec side as the specification
  // states it: reset discard, empty packets dropped, EEP on an error pulse
  // or in the cycle the link stops, either of which also ends the discard
  wire accepted = s_valid && s_ready;
  wire marker = s_data[CW-1];
  logic first_cycle;
  logic discarding;
  logic open_packet;
  logic was_running;
  wire stopping = was_running && !link_running;
  wire discard_now = (first_cycle ? link_running : discarding && !stopping) && !link_error;
  wire close_now = open_packet && (link_error || stopping);
  wire open_now = open_packet && !close_now;
  wire keep_now = accepted && !discard_now && (open_now || !marker);
  wire [ENTRY_W-1:0] char_entry = {!open_now, !open_now && lead_pp, open_now ? 3'd0 : lead_verdict, s_data};
  wire [1:0] generated = {1'b0, close_now} + {1'b0, keep_now};

  logic [COUNT_W-1:0] gen_count;
  logic [COUNT_W-1:0] write_count;
  logic [COUNT_W-1:0] read_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_cycle <= 1'b1;
      discarding  <= 1'b0;
      open_packet <= 1'b0;
      was_running <= 1'b0;
      gen_count   <= '0;
    end else begin
      first_cycle <= 1'b0;
      discarding  <= discard_now && !(accepted && marker);
      open_packet <= keep_now ? !marker : open_now;
      was_running <= link_running;
      gen_count   <= gen_count + generated;
    end
  end

  // fifo traffic inside the port
  wire fifo_push = u_port.g_fifo.u_fifo.push;
  wire fifo_pop = u_port.g_fifo.u_fifo.pop;
  wire [ENTRY_W-1:0] push_entry = u_port.g_fifo.fifo_s_data;
  wire [ENTRY_W-1:0] head_entry = u_port.g_fifo.fifo_m_data;
  wire head_lead = head_entry[ENTRY_W-1];
  wire head_pp = head_entry[ENTRY_W-2];
  wire head_marker = head_entry[CW-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_count <= '0;
      read_count  <= '0;
    end else begin
      write_count <= write_count + fifo_push;
      read_count  <= read_count + fifo_pop;
    end
  end

  wire watch_at_head;

  // one watched entry of the expected stream, chosen freely
  logic armed;
  logic written;
  logic gone;
  logic [COUNT_W-1:0] watch_index;
  logic [ENTRY_W-1:0] watch_entry;
  wire take_first = watch && !watch_second && generated != 2'd0;
  wire take_second = watch && watch_second && generated == 2'd2;
  wire arm_now = !armed && (take_first || take_second);

  // the entry may be written in the cycle it is chosen
  wire watching = armed || arm_now;
  wire [COUNT_W-1:0] index_now = armed ? watch_index : gen_count + take_second;
  wire [ENTRY_W-1:0] entry_now = armed ? watch_entry : (take_second || !close_now ? char_entry : EEP_ENTRY);
  wire write_now = watching && !written && fifo_push && write_count == index_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
      written <= 1'b0;
      gone <= 1'b0;
      watch_index <= '0;
      watch_entry <= '0;
    end else begin
      armed <= watching;
      watch_index <= index_now;
      watch_entry <= entry_now;
      if (write_now) written <= 1'b1;
      if (watch_at_head) gone <= 1'b1;
    end
  end

  // the packet at the fifo head: granted, cut
  logic head_granted;
  logic head_cut;
  always_ff @(posedge clk) begin
    if (!rst_n || (fifo_pop && head_marker)) begin
      head_granted <= 1'b0;
      head_cut <= 1'b0;
    end else begin
      if (pkt_grant) head_granted <= 1'b1;
      if (pkt_cut) head_cut <= 1'b1;
    end
  end
  wire granted_now = head_granted || pkt_grant;
  wire sent = m_valid && m_ready;
  wire deleted = fifo_pop && !sent && u_port.header_now && u_port.delete_reg;

  // the verdict field counts only on a leading character
  function automatic logic same_entry(input logic [ENTRY_W-1:0] seen, input logic [ENTRY_W-1:0] expected);
    same_entry = seen[ENTRY_W-1:ENTRY_W-2] == expected[ENTRY_W-1:ENTRY_W-2] && seen[CW-1:0] == expected[CW-1:0] &&
        (!expected[ENTRY_W-1] || seen[CW+:VW] == expected[CW+:VW]);
  endfunction

  // written stream: the expected stream, in order, nothing added
  a_write_order :
  assert property (@(posedge clk) !rst_n || !write_now || same_entry(push_entry, entry_now));
  a_write_bound :
  assert property (@(posedge clk) !rst_n || gen_count - write_count == u_port.g_fifo.held_valid_reg + u_port.g_fifo.eep_pending_reg);

  // read stream: the written stream, in order
  assign watch_at_head = armed && written && !gone && fifo_pop && read_count == watch_index;
  a_read_order :
  assert property (@(posedge clk) !rst_n || !watch_at_head || same_entry(head_entry, watch_entry));

  // fate of the watched entry when it leaves the fifo
  wire must_send = granted_now && !head_cut && !(watch_entry[ENTRY_W-1] && u_port.delete_reg);
  a_sent_whole :
  assert property (@(posedge clk) !rst_n || !watch_at_head || !must_send || (sent && m_data == watch_entry[CW-1:0]));
  a_dropped_whole :
  assert property (@(posedge clk) !rst_n || !watch_at_head || must_send || !sent);
  a_header_deleted :
  assert property (@(posedge clk) !rst_n || !watch_at_head || !granted_now || !watch_entry[ENTRY_W-1] || !u_port.delete_reg || deleted);

  // output framing: characters only inside a grant, one end marker each
  logic out_open;
  always_ff @(posedge clk) begin
    if (!rst_n || (sent && m_data[CW-1])) out_open <= 1'b0;
    else if (pkt_grant) out_open <= 1'b1;
  end
  a_out_in_packet :
  assert property (@(posedge clk) !rst_n || !m_valid || out_open || pkt_grant);
  a_grant_after_end :
  assert property (@(posedge clk) !rst_n || !pkt_grant || !out_open);
  a_out_data_from_head :
  assert property (@(posedge clk) !rst_n || !sent || pkt_cut || (fifo_pop && m_data == head_entry[CW-1:0]));

  // guard stream: the expected stream as it is framed, and no character taken
  // while the guard holds the input
  a_char_stream :
  assert property (@(posedge clk) !rst_n || (char_valid == keep_now && char_close == close_now &&
      (!char_valid || char_data == s_data)));
  a_hold :
  assert property (@(posedge clk) !rst_n || !input_hold || !s_ready);

  // result of the stamped packet at the fifo head, taken once with res_pop
  logic result_taken;
  logic result_pass;
  logic [2:0] result_win;
  wire fifo_valid = u_port.g_fifo.fifo_m_valid;
  wire head_packet = fifo_valid && head_lead;
  wire head_stamped = head_packet && head_pp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_taken <= 1'b0;
      result_pass  <= 1'b0;
      result_win   <= WIN_PORT;
    end else if (fifo_pop && head_lead) begin
      result_taken <= 1'b0;
    end else if (res_pop) begin
      result_taken <= 1'b1;
      result_pass  <= res_verdict == 3'd0;
      result_win   <= res_win;
    end
  end

  wire [2:0] selected = head_pp ? result_win : WIN_PORT;

  a_result_once :
  assert property (@(posedge clk) !rst_n || !res_pop || (res_valid && head_stamped && !result_taken));
  a_result_first :
  assert property (@(posedge clk) !rst_n || !head_stamped || !(lookup_valid || req_valid || pkt_grant) ||
      (result_taken && result_pass));
  a_result_waits :
  assert property (@(posedge clk) !rst_n || !head_stamped || result_taken || res_valid || !fifo_pop);

  // a discarded stamped packet is dropped without a spill event of the port
  logic discarded;
  always_ff @(posedge clk) discarded <= rst_n && res_pop && res_verdict != 3'd0;
  a_discard_silent :
  assert property (@(posedge clk) !rst_n || !discarded ||
      (evt[`SYW_EV_IN_SPILL_WINDOW:0] == '0 && !evt[`SYW_EV_IN_SPILL_TABLE]));

  // a released-mode leading character leaves the idle state at once
  logic released_idle;
  always_ff @(posedge clk) released_idle <= rst_n && u_port.idle_state && head_packet && !head_pp;
  a_released_no_wait :
  assert property (@(posedge clk) !rst_n || !released_idle || !u_port.idle_state);

  // the port requests only while the window of its select is open, and
  // names that select with the grant
  a_request_window :
  assert property (@(posedge clk) !rst_n || !req_valid || (head_packet && start_window[selected]));
  a_grant_select :
  assert property (@(posedge clk) !rst_n || !pkt_grant || pkt_win == selected);

  // a waiting request is spilled exactly when the window of its select closes
  logic window_check;
  logic window_closed;
  always_ff @(posedge clk) begin
    window_check  <= rst_n && u_port.request_state && !grant;
    window_closed <= !start_window[selected];
  end
  a_window_spill :
  assert property (@(posedge clk) !rst_n || !window_check || evt[`SYW_EV_IN_SPILL_WINDOW] == window_closed);

endmodule
