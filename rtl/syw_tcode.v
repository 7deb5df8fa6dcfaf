`include "syw_defs.vh"

module syw_tcode #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // controls, bit p-1 for port p, the local node's bit is ignored
    input wire                       cfg_master,
    input wire                       cfg_backbone,
    input wire [`SYW_TC_FLAGS_W-1:0] cfg_flags,
    input wire [        N_LINKS+1:0] cfg_rx_en,
    input wire [        N_LINKS+1:0] cfg_tx_en,

    // link codecs
    input  wire [                N_LINKS-1:0] tc_rx_tick,
    input  wire [`SYW_TC_VALUE_W*N_LINKS-1:0] tc_rx_value,
    input  wire [`SYW_TC_FLAGS_W*N_LINKS-1:0] tc_rx_flags,
    output wire [                N_LINKS-1:0] tc_tx_tick,
    output wire [`SYW_TC_VALUE_W*N_LINKS-1:0] tc_tx_value,
    output wire [`SYW_TC_FLAGS_W*N_LINKS-1:0] tc_tx_flags,

    // tunnel, port N_LINKS+2
    input  wire                       tun_rx_valid,
    input  wire [`SYW_TC_VALUE_W-1:0] tun_rx_value,
    input  wire [`SYW_TC_FLAGS_W-1:0] tun_rx_flags,
    output wire                       tun_tx_valid,
    output wire [`SYW_TC_VALUE_W-1:0] tun_tx_value,
    output wire [`SYW_TC_FLAGS_W-1:0] tun_tx_flags,

    // marks from the sync receiver
    input wire                          mark_valid,
    input wire [`SYW_SYNC_NUMBER_W-1:0] mark_number,
    input wire [   `SYW_TC_FLAGS_W-1:0] mark_flags,

    // slot engine
    output wire slot_tc_seq,
    output wire slot_tc_jump,
    input  wire epoch_start,

    // status and events
    output wire [   `SYW_TC_VALUE_W-1:0] time_value,
    output wire [   `SYW_TC_FLAGS_W-1:0] time_flags,
    output wire [`SYW_SYNC_NUMBER_W-1:0] sync_last,
    output wire [      `SYW_EV_TC_W-1:0] evt
);

  localparam VW = `SYW_TC_VALUE_W;
  localparam FW = `SYW_TC_FLAGS_W;
  localparam CODE_W = VW + FW;
  localparam NW = `SYW_SYNC_NUMBER_W;

  // sources: links in bits 0 to N_LINKS-1, the tunnel on top
  localparam N_SRC = N_LINKS + 1;
  localparam TUN = N_LINKS;

  // received codes, gated by the receive enables
  wire [N_SRC-1:0] rx_tick;
  wire [CODE_W*N_SRC-1:0] rx_code;

  genvar l;
  generate
    for (l = 0; l < N_LINKS; l = l + 1) begin : g_rx
      assign rx_tick[l] = tc_rx_tick[l] & cfg_rx_en[l];
      assign rx_code[CODE_W*l+:CODE_W] = {tc_rx_flags[FW*l+:FW], tc_rx_value[VW*l+:VW]};
    end
  endgenerate

  assign rx_tick[TUN] = tun_rx_valid & cfg_rx_en[N_LINKS+1];
  assign rx_code[CODE_W*TUN+:CODE_W] = {tun_rx_flags, tun_rx_value};

  // time mode, backbone whatever cfg_master
  wire                       master_mode = cfg_master & ~cfg_backbone;
  wire                       mark_take = mark_valid & cfg_backbone;

  // pending codes
  reg     [       N_SRC-1:0] pending_reg;
  reg     [       N_SRC-1:0] pending_next;
  reg     [CODE_W*N_SRC-1:0] pending_code_reg;
  reg     [CODE_W*N_SRC-1:0] pending_code_next;

  // lowest pending source, the tunnel last
  reg     [       N_SRC-1:0] pick;
  reg     [      CODE_W-1:0] pick_code;
  reg                        found;
  integer                    i;

  always @* begin
    pick = {N_SRC{1'b0}};
    pick_code = {CODE_W{1'b0}};
    found = 1'b0;
    for (i = 0; i < N_SRC; i = i + 1) begin
      if (pending_reg[i] && !found) begin
        pick[i] = 1'b1;
        pick_code = pending_code_reg[CODE_W*i+:CODE_W];
        found = 1'b1;
      end
    end
  end

  // A mark holds the pick for its cycle, so a pending code waits one cycle
  // and is not lost. A new code replaces a pending one.
  wire take = found & ~mark_take;
  wire [N_SRC-1:0] taken = take ? pick : {N_SRC{1'b0}};

  always @* begin
    pending_next = (pending_reg & ~taken) | rx_tick;
    pending_code_next = pending_code_reg;
    for (i = 0; i < N_SRC; i = i + 1) begin
      if (rx_tick[i]) begin
        pending_code_next[CODE_W*i+:CODE_W] = rx_code[CODE_W*i+:CODE_W];
      end
    end
  end

  // forwarding rule
  reg  [     VW-1:0] time_reg;
  reg  [     VW-1:0] time_next;
  reg  [     FW-1:0] flags_reg;
  reg  [     FW-1:0] flags_next;
  reg  [N_LINKS-1:0] forward_tick_reg;
  reg  [N_LINKS-1:0] forward_tick_next;
  reg                forward_tunnel_reg;
  reg                forward_tunnel_next;
  reg  [ CODE_W-1:0] forward_code_reg;
  reg  [ CODE_W-1:0] forward_code_next;
  reg                seq_reg;
  reg                seq_next;
  reg                jump_reg;
  reg                jump_next;
  reg                ignored_reg;
  reg                ignored_next;
  reg                code_jump_reg;
  reg                code_jump_next;
  reg                mark_jump_reg;
  reg                mark_jump_next;
  reg                mark_duplicate_reg;
  reg                mark_duplicate_next;

  wire [     VW-1:0] pick_value = pick_code[VW-1:0];
  wire [     FW-1:0] pick_flags = pick_code[CODE_W-1:VW];
  wire [     VW-1:0] time_plus_one = time_reg + 1'b1;
  wire               in_sequence = pick_value == time_plus_one;
  wire               repeated = pick_value == time_reg;
  wire               slave_pick = take && !master_mode && !cfg_backbone;

  // the master sends in the cycle of the published epoch start
  wire               master_send = rst_n && master_mode && epoch_start;

  // mark rule on the last cycle number, zero from the cycle backbone mode is entered
  reg                backbone_reg;
  reg  [     NW-1:0] last_reg;
  reg  [     NW-1:0] last_next;

  wire               backbone_entry = cfg_backbone & ~backbone_reg;
  wire [     NW-1:0] last_base = backbone_entry ? {NW{1'b0}} : last_reg;
  wire [     NW-1:0] last_plus_one = last_base + 1'b1;
  wire               mark_epoch = mark_take && (mark_number == last_plus_one);
  wire               mark_repeat = mark_take && (mark_number == last_base);
  wire               mark_jump = mark_take && !mark_epoch && !mark_repeat;
  wire [ CODE_W-1:0] mark_code = {mark_flags, mark_number[VW-1:0]};

  always @* begin
    time_next = time_reg;
    flags_next = flags_reg;
    forward_tick_next = {N_LINKS{1'b0}};
    forward_tunnel_next = 1'b0;
    forward_code_next = forward_code_reg;
    seq_next = 1'b0;
    jump_next = 1'b0;
    code_jump_next = 1'b0;
    mark_jump_next = mark_jump;
    mark_duplicate_next = mark_repeat;
    ignored_next = take && (master_mode || cfg_backbone);
    last_next = last_base;

    if (master_send) begin
      time_next  = time_plus_one;
      flags_next = cfg_flags;
    end else if (slave_pick && !repeated) begin
      time_next  = pick_value;
      flags_next = pick_flags;
      if (in_sequence) begin
        forward_tick_next = cfg_tx_en[N_LINKS-1:0] & ~pick[N_LINKS-1:0];
        forward_tunnel_next = cfg_tx_en[N_LINKS+1] & ~pick[TUN];
        forward_code_next = pick_code;
        seq_next = 1'b1;
      end else begin
        jump_next = 1'b1;
        code_jump_next = 1'b1;
      end
    end else if (mark_epoch || mark_jump) begin
      time_next  = mark_number[VW-1:0];
      flags_next = mark_flags;
      last_next  = mark_number;
      if (mark_epoch) begin
        forward_tick_next = cfg_tx_en[N_LINKS-1:0];
        forward_tunnel_next = cfg_tx_en[N_LINKS+1];
        forward_code_next = mark_code;
        seq_next = 1'b1;
      end else begin
        jump_next = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {N_SRC{1'b0}};
      time_reg <= {VW{1'b0}};
      flags_reg <= {FW{1'b0}};
      forward_tick_reg <= {N_LINKS{1'b0}};
      forward_tunnel_reg <= 1'b0;
      forward_code_reg <= {CODE_W{1'b0}};
      seq_reg <= 1'b0;
      jump_reg <= 1'b0;
      ignored_reg <= 1'b0;
      code_jump_reg <= 1'b0;
      mark_jump_reg <= 1'b0;
      mark_duplicate_reg <= 1'b0;
      backbone_reg <= 1'b0;
      last_reg <= {NW{1'b0}};
    end else begin
      pending_reg <= pending_next;
      time_reg <= time_next;
      flags_reg <= flags_next;
      forward_tick_reg <= forward_tick_next;
      forward_tunnel_reg <= forward_tunnel_next;
      forward_code_reg <= forward_code_next;
      seq_reg <= seq_next;
      jump_reg <= jump_next;
      ignored_reg <= ignored_next;
      code_jump_reg <= code_jump_next;
      mark_jump_reg <= mark_jump_next;
      mark_duplicate_reg <= mark_duplicate_next;
      backbone_reg <= cfg_backbone;
      last_reg <= last_next;
    end
  end

  // pending code data needs no reset, its valid bit guards it
  always @(posedge clk) begin
    pending_code_reg <= pending_code_next;
  end

  // outputs
  // The master's code bypasses the forwarding registers to leave in the epoch
  // start cycle. Ticks are gated with rst_n to stay low before the first reset edge.
  wire [CODE_W-1:0] send_code = master_send ? {cfg_flags, time_plus_one} : forward_code_reg;

  assign tc_tx_tick = master_send ? cfg_tx_en[N_LINKS-1:0] : forward_tick_reg & {N_LINKS{rst_n}};

  generate
    for (l = 0; l < N_LINKS; l = l + 1) begin : g_tx
      assign tc_tx_value[VW*l+:VW] = send_code[VW-1:0];
      assign tc_tx_flags[FW*l+:FW] = send_code[CODE_W-1:VW];
    end
  endgenerate

  assign tun_tx_valid = master_send ? cfg_tx_en[N_LINKS+1] : forward_tunnel_reg && rst_n;
  assign tun_tx_value = send_code[VW-1:0];
  assign tun_tx_flags = send_code[CODE_W-1:VW];

  assign slot_tc_seq = seq_reg;
  assign slot_tc_jump = jump_reg;
  assign time_value = time_reg;
  assign time_flags = flags_reg;
  assign sync_last = last_reg;

  assign evt[`SYW_EV_TC_OUT_OF_SEQ] = code_jump_reg;
  assign evt[`SYW_EV_TC_MASTER_IGNORED] = ignored_reg;
  assign evt[`SYW_EV_TC_MARK_DUPLICATE] = mark_duplicate_reg;
  assign evt[`SYW_EV_TC_MARK_OUT_OF_SEQ] = mark_jump_reg;

endmodule
