`include "syw_defs.vh"

module syw_port_in_check #(
    parameter int N_LINKS  = 24,
    parameter int HAS_FIFO = 1
) (
    input logic                    clk,
    input logic                    design_rst_n,
    input logic                    s_valid,
    input logic [ `SYW_CHAR_W-1:0] s_data,
    input logic                    s_ready,
    input logic                    link_running,
    input logic                    link_error,
    input logic                    lead_valid,
    input logic                    pkt_grant,
    input logic                    pkt_end,
    input logic                    lookup_valid,
    input logic [ `SYW_ADDR_W-1:0] lookup_addr,
    input logic                    lookup_ready,
    input logic                    req_valid,
    input logic                    m_valid,
    input logic [ `SYW_CHAR_W-1:0] m_data,
    input logic                    m_ready,
    input logic [`SYW_EV_IN_W-1:0] evt
);

  `include "syw_check_reset.svh"

  localparam int MARKER = `SYW_CHAR_W - 1;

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

  // packet framing at the codec, where an error pulse or a stopped link
  // closes the open packet before the character accepted in that cycle
  logic first_cycle;
  logic discarding;
  logic open_packet;
  wire  accepted = s_valid && s_ready;
  wire  marker = s_data[MARKER];
  wire  discard_now = first_cycle ? link_running : discarding;
  wire  open_now = open_packet && !link_error && link_running;
  wire  starts_packet = accepted && !discard_now && !open_now && !marker;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_cycle <= 1'b1;
      discarding  <= 1'b0;
      open_packet <= 1'b0;
    end else begin
      first_cycle <= 1'b0;
      discarding  <= discard_now && link_running && !(accepted && marker);
      open_packet <= accepted && !discard_now ? open_now && !marker || starts_packet : open_now;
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
  end

  // one spill reason at a time
  a_one_spill :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(evt[`SYW_EV_IN_SPILL_WINDOW:0]));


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
  c_link_error_mid_packet :
  cover property (@(posedge clk) disable iff (!checking) HAS_FIFO != 0 && open_packet && link_error);
  c_link_stop_mid_packet :
  cover property (@(posedge clk) disable iff (!checking) HAS_FIFO != 0 && open_packet && !link_running);
  c_eep_link :
  cover property (@(posedge clk) disable iff (!checking) evt[`SYW_EV_IN_EEP_LINK]);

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
    .pkt_grant(pkt_grant),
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
