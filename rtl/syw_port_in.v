`include "syw_defs.vh"

module syw_port_in #(
    parameter N_LINKS = 24,
    parameter PORT = 1,
    parameter HAS_FIFO = 1,
    parameter FIFO_DEPTH_LOG2 = 3
) (
    input wire clk,
    input wire rst_n,

    // characters from the codec, or the local node's offer on port N_LINKS+1
    input  wire                   s_valid,
    input  wire [`SYW_CHAR_W-1:0] s_data,
    output wire                   s_ready,
    input  wire                   link_running,
    input  wire                   link_error,

    // guard
    output wire                      lead_valid,
    input  wire [`SYW_VERDICT_W-1:0] lead_verdict,
    input  wire [  `SYW_WINDOWS-1:0] start_window,
    input  wire                      cut,
    output wire                      pkt_grant,
    output wire                      pkt_char,
    output wire                      pkt_cut,
    output wire                      pkt_end,

    // per-protocol guard hooks
    output wire                      char_valid,
    output wire [   `SYW_CHAR_W-1:0] char_data,
    output wire                      char_close,
    input  wire                      lead_pp,
    input  wire                      input_hold,
    input  wire                      res_valid,
    input  wire [`SYW_VERDICT_W-1:0] res_verdict,
    input  wire [    `SYW_WIN_W-1:0] res_win,
    output wire                      res_pop,
    output wire [    `SYW_WIN_W-1:0] pkt_win,

    // route lookup
    output wire                        lookup_valid,
    output wire [     `SYW_ADDR_W-1:0] lookup_addr,
    input  wire                        lookup_ready,
    input  wire                        resp_valid,
    input  wire [         N_LINKS+1:0] resp_mask,
    input  wire                        resp_delete,
    input  wire                        resp_multi,
    input  wire [`SYW_LK_STATUS_W-1:0] resp_status,

    // crossbar request and characters
    output wire                   req_valid,
    output wire [    N_LINKS+1:0] req_mask,
    output wire                   req_multi,
    input  wire                   grant,
    output wire                   m_valid,
    output wire [`SYW_CHAR_W-1:0] m_data,
    input  wire                   m_ready,

    // controls and events
    input  wire [     N_LINKS+1:0] cfg_allowed,
    input  wire [  `SYW_HOL_W-1:0] cfg_hol_timeout,
    output wire [`SYW_EV_IN_W-1:0] evt
);

  localparam N_PORTS = N_LINKS + 2;
  localparam CW = `SYW_CHAR_W;
  localparam VW = `SYW_VERDICT_W;
  localparam AW = `SYW_ADDR_W;
  localparam [AW-1:0] LAST_PATH = N_PORTS[AW-1:0];
  localparam WW = `SYW_WIN_W;
  localparam HOL_W = `SYW_HOL_W;
  localparam PRESCALE_W = `SYW_HOL_UNIT_LOG2;
  localparam ENTRY_W = 2 + VW + CW;
  localparam LEAD_BIT = ENTRY_W - 1;
  localparam PP_BIT = ENTRY_W - 2;
  localparam MARKER = CW - 1;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOOKUP = 3'd1;
  localparam [2:0] ST_RESPONSE = 3'd2;
  localparam [2:0] ST_REQUEST = 3'd3;
  localparam [2:0] ST_SEND = 3'd4;
  localparam [2:0] ST_CUT = 3'd5;
  localparam [2:0] ST_DROP = 3'd6;
  localparam [2:0] ST_ABORT = 3'd7;

  // input head: fifo on link ports, the held offer on the local node port
  wire          head_valid;
  wire [CW-1:0] head_data;
  wire          head_lead;
  wire          head_pp;
  wire [VW-1:0] head_verdict;
  wire          offer_present;
  reg           head_pop;
  wire          eep_event;

  generate
    if (HAS_FIFO) begin : g_fifo
      localparam [ENTRY_W-1:0] EEP_ENTRY = {2'b00, `SYW_VERDICT_PASS, `SYW_CHAR_EEP};

      reg in_packet_reg;
      reg in_packet_next;
      reg eep_pending_reg;
      reg eep_pending_next;
      reg held_valid_reg;
      reg held_valid_next;
      reg [ENTRY_W-1:0] held_entry_reg;
      reg [ENTRY_W-1:0] held_entry_next;
      reg running_reg;
      reg discard_reg;
      reg discard_next;
      reg eep_write;

      reg fifo_s_valid;
      reg [ENTRY_W-1:0] fifo_s_data;
      wire fifo_s_ready;
      wire fifo_m_valid;
      wire [ENTRY_W-1:0] fifo_m_data;
      wire [FIFO_DEPTH_LOG2:0] fifo_count;

      wire accept = s_valid && s_ready;
      wire is_marker = s_data[MARKER];

      // discard_reg resets high for the first cycle after reset and stays
      // high only while the link runs, so a low link_running here is the
      // stop. the stop or an error pulse ends the discard ahead of the
      // character accepted in that cycle.
      wire discard_active = discard_reg && link_running && !link_error;

      // an error pulse or the cycle in which the link stops closes the open
      // packet ahead of a character accepted in that cycle, which waits in the
      // held register while the EEP is written. the stop is an edge, so a
      // packet started while the link does not run stays open.
      wire stop_now = running_reg && !link_running;
      wire close_now = in_packet_reg && (link_error || stop_now);
      wire open_before = in_packet_reg && !close_now;
      wire keep_char = accept && !discard_active && (open_before || !is_marker);
      wire lead_now = keep_char && !open_before;
      wire [ENTRY_W-1:0] char_entry = {!open_before, lead_now && lead_pp, lead_verdict, s_data};

      assign s_ready = rst_n && fifo_s_ready && !eep_pending_reg && !held_valid_reg && !input_hold;
      assign lead_valid = lead_now;
      assign eep_event = eep_write;
      assign char_valid = keep_char;
      assign char_data = s_data;
      assign char_close = close_now;

      // packet tracking and fifo writes
      always @* begin
        in_packet_next = keep_char ? !is_marker : open_before;
        eep_pending_next = eep_pending_reg;
        held_valid_next = held_valid_reg;
        held_entry_next = held_entry_reg;
        eep_write = 1'b0;
        fifo_s_valid = keep_char;
        fifo_s_data = char_entry;

        if (held_valid_reg) begin
          fifo_s_valid = 1'b1;
          fifo_s_data = held_entry_reg;
          held_valid_next = !fifo_s_ready;
          eep_pending_next = eep_pending_reg || close_now;
        end else if (eep_pending_reg || close_now) begin
          fifo_s_valid = 1'b1;
          fifo_s_data = EEP_ENTRY;
          eep_write = fifo_s_ready;
          eep_pending_next = !fifo_s_ready;
          if (keep_char) begin
            held_valid_next = 1'b1;
            held_entry_next = char_entry;
          end
        end

        discard_next = discard_active && !(accept && is_marker);
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          in_packet_reg <= 1'b0;
          eep_pending_reg <= 1'b0;
          held_valid_reg <= 1'b0;
          held_entry_reg <= {ENTRY_W{1'b0}};
          running_reg <= 1'b0;
          discard_reg <= 1'b1;
        end else begin
          in_packet_reg <= in_packet_next;
          eep_pending_reg <= eep_pending_next;
          held_valid_reg <= held_valid_next;
          held_entry_reg <= held_entry_next;
          running_reg <= link_running;
          discard_reg <= discard_next;
        end
      end

      syw_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH_LOG2(FIFO_DEPTH_LOG2)
      ) u_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(fifo_s_valid),
          .s_data(fifo_s_data),
          .s_ready(fifo_s_ready),
          .m_valid(fifo_m_valid),
          .m_data(fifo_m_data),
          .m_ready(head_pop),
          .count(fifo_count)
      );

      assign head_valid = fifo_m_valid;
      assign head_lead = fifo_m_data[LEAD_BIT];
      assign head_pp = fifo_m_data[PP_BIT];
      assign head_verdict = fifo_m_data[CW+:VW];
      assign head_data = fifo_m_data[CW-1:0];
      assign offer_present = 1'b1;
    end else begin : g_offer
      assign s_ready = head_pop;
      assign lead_valid = 1'b0;
      assign eep_event = 1'b0;
      assign char_valid = 1'b0;
      assign char_data = {CW{1'b0}};
      assign char_close = 1'b0;
      assign head_valid = s_valid;
      assign head_lead = 1'b1;
      assign head_pp = 1'b0;
      assign head_verdict = `SYW_VERDICT_PASS;
      assign head_data = s_data;
      assign offer_present = s_valid;

      // the local node port has no guard, so the stamp and the hold are not read
      wire unused_guard_inputs = lead_pp | input_hold;
    end
  endgenerate

  // address decode at the head
  wire [AW-1:0] head_addr = head_data[AW-1:0];
  wire addr_logical = head_addr >= `SYW_ADDR_LOGICAL_FIRST;
  wire addr_path = head_addr != 0 && head_addr <= LAST_PATH;
  wire [N_PORTS-1:0] path_mask;
  wire path_denied = |(path_mask & ~cfg_allowed);

  genvar i;
  generate
    for (i = 0; i < N_PORTS; i = i + 1) begin : g_path
      assign path_mask[i] = head_addr == i + 1;
    end
  endgenerate

  reg  [             2:0] state_reg;
  reg  [             2:0] state_next;
  reg  [          WW-1:0] window_reg;
  reg  [          WW-1:0] window_next;
  reg  [          AW-1:0] lookup_addr_reg;
  reg  [          AW-1:0] lookup_addr_next;
  reg                     abandon_reg;
  reg                     abandon_next;
  reg  [     N_PORTS-1:0] req_mask_reg;
  reg  [     N_PORTS-1:0] req_mask_next;
  reg                     req_multi_reg;
  reg                     req_multi_next;
  reg                     delete_reg;
  reg                     delete_next;
  reg                     header_reg;
  reg                     header_next;
  reg                     cut_seen_reg;
  reg                     cut_seen_next;
  reg                     hold_reg;
  reg  [  PRESCALE_W-1:0] prescale_reg;
  reg  [       HOL_W-1:0] hol_count_reg;
  reg  [       HOL_W-1:0] hol_count_next;
  reg                     hol_running_reg;
  reg                     hol_running_next;
  reg                     hol_expired_reg;
  reg                     hol_expired_next;
  reg  [`SYW_EV_IN_W-1:0] evt_reg;
  reg  [`SYW_EV_IN_W-1:0] evt_next;

  reg                     out_valid;
  reg  [          CW-1:0] out_data;
  reg                     out_cut;

  wire                    idle_state = state_reg == ST_IDLE;
  wire                    request_state = state_reg == ST_REQUEST;
  wire [     (1<<WW)-1:0] window_padded = {{((1 << WW) - `SYW_WINDOWS) {1'b0}}, start_window};
  wire                    window_open = window_padded[window_reg];
  wire                    granted = request_state && grant;
  wire                    active = granted || state_reg == ST_SEND;
  wire                    header_now = request_state || header_reg;
  // a cut waits while a presented character is stalled, so m_data stays stable
  wire                    cut_now = (cut || (cut_seen_reg && !request_state)) && !hold_reg;
  wire                    marker_next = head_valid && head_data[MARKER];

  // a stamped leading character is judged by the guard's result, which
  // arrives after its identifier, so it waits at the head until then
  wire                    head_packet = head_valid && head_lead && !head_data[MARKER];
  wire                    head_waits = head_pp && !res_valid;
  wire [          VW-1:0] verdict = head_pp ? res_verdict : head_verdict;

  assign res_pop = idle_state && head_packet && head_pp && res_valid;
  assign pkt_win = window_reg;

  // a timed-out or closed-window request is withdrawn in the cycle it is
  // spilled, so no grant can follow it
  assign req_valid = request_state && window_open && offer_present && !hol_expired_reg;
  assign req_mask = req_mask_reg;
  assign req_multi = req_multi_reg;

  assign lookup_valid = state_reg == ST_LOOKUP;
  assign lookup_addr = lookup_addr_reg;

  assign pkt_grant = granted;
  assign m_valid = out_valid;
  assign m_data = out_data;
  assign pkt_char = out_valid && m_ready && !out_data[MARKER];
  assign pkt_end = out_valid && m_ready && out_data[MARKER];
  assign pkt_cut = out_valid && m_ready && out_cut;
  assign evt = evt_reg;

  // packet sequence
  always @* begin
    state_next = state_reg;
    window_next = window_reg;
    lookup_addr_next = lookup_addr_reg;
    abandon_next = abandon_reg;
    req_mask_next = req_mask_reg;
    req_multi_next = req_multi_reg;
    delete_next = delete_reg;
    header_next = 1'b0;
    cut_seen_next = 1'b0;
    evt_next = {`SYW_EV_IN_W{1'b0}};
    evt_next[`SYW_EV_IN_EEP_LINK] = eep_event;
    head_pop = 1'b0;
    out_valid = 1'b0;
    out_data = head_data;
    out_cut = 1'b0;

    case (state_reg)
      ST_IDLE: begin
        abandon_next = 1'b0;
        window_next  = head_pp ? res_win : `SYW_WIN_PORT;
        if (head_valid) begin
          if (!head_packet) begin
            head_pop = 1'b1;
          end else if (head_waits) begin
            state_next = ST_IDLE;
          end else if (verdict != `SYW_VERDICT_PASS) begin
            head_pop   = 1'b1;
            state_next = ST_DROP;
          end else if (addr_logical) begin
            lookup_addr_next = head_addr;
            state_next = ST_LOOKUP;
          end else if (!addr_path) begin
            head_pop = 1'b1;
            evt_next[`SYW_EV_IN_SPILL_ADDR] = 1'b1;
            state_next = ST_DROP;
          end else if (path_denied) begin
            head_pop = 1'b1;
            evt_next[`SYW_EV_IN_SPILL_DENIED] = 1'b1;
            state_next = ST_DROP;
          end else begin
            req_mask_next = path_mask;
            req_multi_next = 1'b0;
            delete_next = 1'b1;
            state_next = ST_REQUEST;
          end
        end
      end

      // the lookup stays presented until taken even when the offer goes away
      ST_LOOKUP: begin
        abandon_next = abandon_reg || !offer_present;
        if (lookup_ready) begin
          state_next = abandon_next ? ST_IDLE : ST_RESPONSE;
        end
      end

      ST_RESPONSE: begin
        if (!offer_present) begin
          state_next = ST_IDLE;
        end else if (resp_valid) begin
          req_mask_next = resp_mask;
          req_multi_next = resp_multi;
          delete_next = resp_delete;
          case (resp_status)
            `SYW_LK_OK: state_next = ST_REQUEST;
            `SYW_LK_UNMAPPED: evt_next[`SYW_EV_IN_SPILL_UNMAPPED] = 1'b1;
            `SYW_LK_DENIED: evt_next[`SYW_EV_IN_SPILL_DENIED] = 1'b1;
            `SYW_LK_TABLE: evt_next[`SYW_EV_IN_SPILL_TABLE] = 1'b1;
            default: evt_next[`SYW_EV_IN_SPILL_NO_MEMBER] = 1'b1;
          endcase
          if (resp_status != `SYW_LK_OK) begin
            head_pop   = 1'b1;
            state_next = ST_DROP;
          end
        end
      end

      ST_REQUEST: begin
        if (grant) begin
          state_next = ST_SEND;
        end else if (!offer_present) begin
          state_next = ST_IDLE;
        end else if (HAS_FIFO && !window_open) begin
          head_pop = 1'b1;
          evt_next[`SYW_EV_IN_SPILL_WINDOW] = 1'b1;
          state_next = ST_DROP;
        end else if (hol_expired_reg) begin
          head_pop = 1'b1;
          evt_next[`SYW_EV_IN_SPILL_TIMEOUT] = 1'b1;
          state_next = ST_DROP;
        end
      end

      ST_CUT: begin
        out_valid = 1'b1;
        out_data  = `SYW_CHAR_EEP;
        out_cut   = 1'b1;
        if (m_ready) begin
          state_next = ST_DROP;
        end
      end

      ST_DROP: begin
        head_pop = head_valid;
        if (marker_next) begin
          state_next = ST_IDLE;
        end
      end

      ST_ABORT: begin
        out_valid = 1'b1;
        out_data  = `SYW_CHAR_EEP;
        if (m_ready) begin
          state_next = ST_IDLE;
        end
      end

      default: begin
      end
    endcase

    // granted packet, from the grant cycle on
    if (active) begin
      state_next = ST_SEND;
      header_next = header_now;
      cut_seen_next = cut || (cut_seen_reg && !request_state);
      if (header_now && !offer_present) begin
        // the local node withdrew its offer as the grant arrived: close the
        // granted outputs with a lone EEP, which the far end drops as empty
        state_next = ST_ABORT;
      end else if (cut_now && !marker_next) begin
        out_valid = 1'b1;
        out_data = `SYW_CHAR_EEP;
        out_cut = 1'b1;
        state_next = m_ready ? ST_DROP : ST_CUT;
      end else if (header_now && delete_reg) begin
        head_pop = head_valid;
        header_next = !head_valid;
      end else begin
        out_valid = head_valid;
        if (head_valid && m_ready) begin
          head_pop = 1'b1;
          header_next = 1'b0;
          if (head_data[MARKER]) begin
            state_next = ST_IDLE;
          end
        end
      end
    end
  end

  // head-of-line timer, counted in ticks of a free-running prescaler
  wire hol_tick = &prescale_reg;
  wire hol_counting = (hol_running_reg || req_valid) && state_next == ST_REQUEST;

  always @* begin
    hol_running_next = hol_counting;
    hol_count_next   = {HOL_W{1'b0}};
    if (hol_counting) begin
      hol_count_next = hol_count_reg;
      if (hol_tick && !(&hol_count_reg)) begin
        hol_count_next = hol_count_reg + 1'b1;
      end
    end
    hol_expired_next = hol_counting && cfg_hol_timeout != 0 && hol_count_next >= cfg_hol_timeout;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      window_reg <= `SYW_WIN_PORT;
      abandon_reg <= 1'b0;
      header_reg <= 1'b0;
      cut_seen_reg <= 1'b0;
      hold_reg <= 1'b0;
      prescale_reg <= {PRESCALE_W{1'b0}};
      hol_count_reg <= {HOL_W{1'b0}};
      hol_running_reg <= 1'b0;
      hol_expired_reg <= 1'b0;
      evt_reg <= {`SYW_EV_IN_W{1'b0}};
      lookup_addr_reg <= {AW{1'b0}};
      req_mask_reg <= {N_PORTS{1'b0}};
      req_multi_reg <= 1'b0;
      delete_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      window_reg <= window_next;
      abandon_reg <= abandon_next;
      header_reg <= header_next;
      cut_seen_reg <= cut_seen_next;
      hold_reg <= out_valid && !m_ready;
      prescale_reg <= prescale_reg + 1'b1;
      hol_count_reg <= hol_count_next;
      hol_running_reg <= hol_running_next;
      hol_expired_reg <= hol_expired_next;
      evt_reg <= evt_next;
      lookup_addr_reg <= lookup_addr_next;
      req_mask_reg <= req_mask_next;
      req_multi_reg <= req_multi_next;
      delete_reg <= delete_next;
    end
  end

endmodule
