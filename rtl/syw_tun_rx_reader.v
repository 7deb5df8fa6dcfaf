`include "syw_defs.vh"

module syw_tun_rx_reader #(
    parameter N_LINKS = 24,
    parameter DESC_W  = 62,
    parameter ROUTED  = 0
) (
    input wire clk,
    input wire rst_n,

    input wire                       init_done,
    input wire [`SYW_TUN_CELL_W-1:0] queue_res,

    // descriptor port: a release, a read, or both in one grant
    output reg                        desc_req,
    output reg                        desc_release,
    output reg  [`SYW_TUN_CELL_W-1:0] desc_release_cell,
    output reg                        desc_read,
    output reg  [`SYW_TUN_CELL_W-1:0] desc_read_cell,
    output reg                        desc_check,
    output wire [                4:0] desc_src,
    input  wire                       desc_grant,
    input  wire                       desc_done,
    input  wire                       desc_ok,
    input  wire [         DESC_W-1:0] desc_rdata,

    // data port: up to 8 bytes a fetch into the byte ring
    output reg                      fetch_req,
    output reg  [`SYW_TUN_CELL_W:0] fetch_word,
    output reg  [              1:0] fetch_lane,
    output reg                      fetch_offset,
    output reg  [              3:0] fetch_count,
    output reg  [              3:0] fetch_tail,
    input  wire                     fetch_grant,
    input  wire                     fill,
    input  wire [             63:0] fill_data,
    input  wire [             15:0] fill_enable,

    // output request and characters
    output wire                   out_req,
    output wire [    N_LINKS+1:0] out_mask,
    output wire                   out_multi,
    input  wire                   out_grant,
    output wire                   m_valid,
    output wire [`SYW_CHAR_W-1:0] m_data,
    input  wire                   m_ready,

    input wire                  hol_tick,
    input wire [`SYW_HOL_W-1:0] cfg_hol_timeout,

    output wire ev_timeout
);

  localparam N_Q = N_LINKS + 2;
  localparam CW = `SYW_TUN_CELL_W;
  localparam RING = 16;

  localparam [2:0] R_INIT = 3'd0;
  localparam [2:0] R_HEAD = 3'd1;
  localparam [2:0] R_REQ = 3'd2;
  localparam [2:0] R_LAST = 3'd3;
  localparam [2:0] R_SEND = 3'd4;

  // current cell
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [CW-1:0] cell_reg;
  reg [CW-1:0] cell_next;
  reg [6:0] count_reg;
  reg [6:0] count_next;
  reg end_reg;
  reg end_next;
  reg eep_reg;
  reg eep_next;
  reg [CW-1:0] next_cell_reg;
  reg [CW-1:0] next_cell_next;
  reg [CW-1:0] next_pkt_reg;
  reg [CW-1:0] next_pkt_next;
  reg [4:0] src_reg;
  reg [4:0] src_next;
  reg [6:0] pos_reg;
  reg [6:0] pos_next;
  reg discard_reg;
  reg discard_next;
  reg [`SYW_HOL_W-1:0] hol_reg;
  reg [`SYW_HOL_W-1:0] hol_next;

  // successor read ahead
  reg succ_valid_reg;
  reg succ_valid_next;
  reg [6:0] succ_count_reg;
  reg [6:0] succ_count_next;
  reg succ_end_reg;
  reg succ_end_next;
  reg succ_eep_reg;
  reg succ_eep_next;
  reg [CW-1:0] succ_next_reg;
  reg [CW-1:0] succ_next_next;

  // release and descriptor request
  reg release_pending_reg;
  reg release_pending_next;
  reg [CW-1:0] release_cell_reg;
  reg [CW-1:0] release_cell_next;
  reg desc_wait_reg;
  reg desc_wait_next;

  // byte ring and fetch pointer
  reg [8*RING-1:0] ring_reg;
  reg [3:0] ring_head_reg;
  reg [3:0] ring_head_next;
  reg [4:0] held_reg;
  reg [4:0] held_next;
  reg [3:0] fill_count_reg;
  reg fetch_wait_reg;
  reg fetch_wait_next;
  reg fetch_succ_reg;
  reg fetch_succ_next;
  reg [6:0] fetch_pos_reg;
  reg [6:0] fetch_pos_next;
  reg timeout;

  wire [6:0] d_count = desc_rdata[6:0];
  wire d_end = desc_rdata[7];
  wire d_eep = desc_rdata[8];
  wire d_skip = desc_rdata[9];
  wire [CW-1:0] d_next = desc_rdata[19:10];
  wire [CW-1:0] d_next_pkt = desc_rdata[29:20];
  wire [4:0] d_src = desc_rdata[34:30];
  wire d_multi = desc_rdata[35];
  wire [N_Q-1:0] d_mask = desc_rdata[36+:N_Q];

  // sending
  wire sending = state_reg == R_SEND;
  wire in_data = pos_reg < count_reg;
  wire fetch_idle = !fetch_wait_reg;
  wire show = sending && !discard_reg && (in_data ? held_reg != 5'd0 : end_reg && !release_pending_reg);
  wire taken = show && m_ready;
  wire take_byte = taken && in_data;
  wire [7:0] ring_byte = ring_reg[8*ring_head_reg+:8];

  assign m_valid = show;
  assign m_data = in_data ? {1'b0, ring_byte} : (eep_reg ? `SYW_CHAR_EEP : `SYW_CHAR_EOP);
  assign out_req = state_reg == R_REQ;
  assign desc_src = src_reg;
  assign ev_timeout = timeout;

  // next fetch: rest of this cell, then the successor once its descriptor is in
  wire fetch_cross = !fetch_succ_reg && fetch_pos_reg >= count_reg;
  wire target_succ = fetch_succ_reg || fetch_cross;
  wire [6:0] target_pos = fetch_cross ? 7'd0 : fetch_pos_reg;
  wire [6:0] target_limit = target_succ ? succ_count_reg : count_reg;
  wire [CW-1:0] target_cell = target_succ ? next_cell_reg : cell_reg;
  wire target_ready = (!target_succ || succ_valid_reg) && target_pos < target_limit;
  wire [6:0] target_left = target_limit - target_pos;
  wire [3:0] target_room = 4'd8 - {3'd0, target_pos[0]};
  wire [3:0] target_count = target_left < {3'd0, target_room} ? target_left[3:0] : target_room;
  wire fetch_active = (state_reg == R_REQ || state_reg == R_LAST || sending) && !discard_reg;
  wire fetch_start = fetch_active && fetch_idle && target_ready &&
      {1'b0, held_reg} + {2'd0, target_count} <= RING[5:0];

  // leave a finished cell for its successor, or a finished packet for the next
  wire cell_done = sending && !in_data && !end_reg && succ_valid_reg && !release_pending_reg &&
      (!discard_reg || fetch_idle);
  wire packet_done = sending && !in_data && end_reg && !release_pending_reg &&
      (discard_reg ? fetch_idle : m_ready);

  always @(*) begin
    state_next = state_reg;
    cell_next = cell_reg;
    count_next = count_reg;
    end_next = end_reg;
    eep_next = eep_reg;
    next_cell_next = next_cell_reg;
    next_pkt_next = next_pkt_reg;
    src_next = src_reg;
    pos_next = pos_reg;
    discard_next = discard_reg;
    hol_next = hol_reg;
    succ_valid_next = succ_valid_reg;
    succ_count_next = succ_count_reg;
    succ_end_next = succ_end_reg;
    succ_eep_next = succ_eep_reg;
    succ_next_next = succ_next_reg;
    release_pending_next = release_pending_reg;
    release_cell_next = release_cell_reg;
    ring_head_next = ring_head_reg;
    held_next = held_reg;
    fetch_succ_next = fetch_succ_reg;
    fetch_pos_next = fetch_pos_reg;
    timeout = 1'b0;

    if (desc_grant && desc_release) begin
      release_pending_next = 1'b0;
    end

    // ring
    if (take_byte) begin
      pos_next = pos_reg + 7'd1;
      ring_head_next = ring_head_reg + 4'd1;
    end
    held_next = held_reg - {4'd0, take_byte} + (fill ? {1'b0, fill_count_reg} : 5'd0);

    if (fetch_grant) begin
      fetch_succ_next = target_succ;
      fetch_pos_next  = target_pos + {3'd0, target_count};
    end

    // successor descriptor
    if (desc_done && desc_ok && state_reg != R_HEAD) begin
      succ_valid_next = 1'b1;
      succ_count_next = d_count;
      succ_end_next   = d_end;
      succ_eep_next   = d_eep;
      succ_next_next  = d_next;
    end

    case (state_reg)
      R_INIT: begin
        if (init_done) begin
          cell_next  = queue_res;
          state_next = R_HEAD;
        end
      end

      R_HEAD: begin
        if (desc_done) begin
          count_next = d_count;
          end_next = d_end;
          eep_next = d_eep;
          next_cell_next = d_next;
          next_pkt_next = d_next_pkt;
          src_next = d_src;
          pos_next = {6'd0, d_skip};
          fetch_pos_next = {6'd0, d_skip};
          fetch_succ_next = 1'b0;
          succ_valid_next = 1'b0;
          discard_next = 1'b0;
          hol_next = {`SYW_HOL_W{1'b0}};
          state_next = R_REQ;
        end
      end

      R_REQ: begin
        if (out_grant) begin
          state_next = R_SEND;
        end else if (hol_tick && cfg_hol_timeout != {`SYW_HOL_W{1'b0}}) begin
          hol_next = hol_reg + 1'b1;
          if (hol_next == cfg_hol_timeout) begin
            state_next = R_LAST;
          end
        end
      end

      R_LAST: begin
        // a grant for the request of the previous cycle still wins
        if (out_grant) begin
          state_next = R_SEND;
        end else begin
          timeout = 1'b1;
          discard_next = 1'b1;
          state_next = R_SEND;
        end
      end

      default: begin
        // a spilled packet drops its fetched bytes once no fetch is in flight
        if (discard_reg && fetch_idle && in_data) begin
          pos_next  = count_reg;
          held_next = 5'd0;
        end
        if (cell_done) begin
          release_pending_next = 1'b1;
          release_cell_next = cell_reg;
          cell_next = next_cell_reg;
          count_next = succ_count_reg;
          end_next = succ_end_reg;
          eep_next = succ_eep_reg;
          next_cell_next = succ_next_reg;
          pos_next = 7'd0;
          succ_valid_next = 1'b0;
          fetch_succ_next = 1'b0;
          if (!(fetch_grant ? target_succ : fetch_succ_reg)) begin
            fetch_pos_next = 7'd0;
          end
        end
        if (packet_done) begin
          release_pending_next = 1'b1;
          release_cell_next = cell_reg;
          cell_next = next_pkt_reg;
          held_next = 5'd0;
          state_next = R_HEAD;
        end
      end
    endcase
  end

  // descriptor requests, a pending release goes out on its own if nothing else is ready
  wire head_ready = state_reg == R_HEAD && cell_reg != queue_res;
  wire succ_wanted = (state_reg == R_REQ || state_reg == R_LAST || sending) && !end_reg &&
      !succ_valid_reg;

  always @(*) begin
    desc_req = !desc_wait_reg && (release_pending_reg || head_ready || succ_wanted);
    desc_release = release_pending_reg;
    desc_release_cell = release_cell_reg;
    desc_read = head_ready || succ_wanted;
    desc_read_cell = head_ready ? cell_reg : next_cell_reg;
    desc_check = !head_ready;

    desc_wait_next = desc_wait_reg;
    if (desc_grant) begin
      desc_wait_next = desc_read;
    end
    if (desc_done) begin
      desc_wait_next = 1'b0;
    end
  end

  // fetch requests
  always @(*) begin
    fetch_req = fetch_start;
    fetch_word = {target_cell, target_pos[5]};
    fetch_lane = target_pos[4:3];
    fetch_offset = target_pos[0];
    fetch_count = target_count;
    fetch_tail = ring_head_reg + held_reg[3:0];

    fetch_wait_next = fetch_wait_reg;
    if (fetch_grant) begin
      fetch_wait_next = 1'b1;
    end
    if (fill) begin
      fetch_wait_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= R_INIT;
      discard_reg <= 1'b0;
      hol_reg <= {`SYW_HOL_W{1'b0}};
      succ_valid_reg <= 1'b0;
      release_pending_reg <= 1'b0;
      desc_wait_reg <= 1'b0;
      held_reg <= 5'd0;
      ring_head_reg <= 4'd0;
      fetch_wait_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      discard_reg <= discard_next;
      hol_reg <= hol_next;
      succ_valid_reg <= succ_valid_next;
      release_pending_reg <= release_pending_next;
      desc_wait_reg <= desc_wait_next;
      held_reg <= held_next;
      ring_head_reg <= ring_head_next;
      fetch_wait_reg <= fetch_wait_next;
    end
  end

  always @(posedge clk) begin
    cell_reg <= cell_next;
    count_reg <= count_next;
    end_reg <= end_next;
    eep_reg <= eep_next;
    next_cell_reg <= next_cell_next;
    next_pkt_reg <= next_pkt_next;
    src_reg <= src_next;
    pos_reg <= pos_next;
    succ_count_reg <= succ_count_next;
    succ_end_reg <= succ_end_next;
    succ_eep_reg <= succ_eep_next;
    succ_next_reg <= succ_next_next;
    release_cell_reg <= release_cell_next;
    if (fetch_grant) begin
      fill_count_reg <= target_count;
    end
    fetch_succ_reg <= fetch_succ_next;
    fetch_pos_reg  <= fetch_pos_next;
  end

  // ring bytes written by the fill bus, byte b from chunk byte b mod 8
  integer b;
  always @(posedge clk) begin
    for (b = 0; b < RING; b = b + 1) begin
      if (fill && fill_enable[b]) begin
        ring_reg[8*b+:8] <= fill_data[8*(b&7)+:8];
      end
    end
  end

  // only the reader of input 26 keeps a route
  generate
    if (ROUTED) begin : g_route
      reg multi_reg;
      reg [N_Q-1:0] mask_reg;
      always @(posedge clk) begin
        if (!rst_n) begin
          multi_reg <= 1'b0;
          mask_reg  <= {N_Q{1'b0}};
        end else if (state_reg == R_HEAD && desc_done) begin
          multi_reg <= d_multi;
          mask_reg  <= d_mask;
        end
      end
      assign out_mask  = mask_reg;
      assign out_multi = multi_reg;
    end else begin : g_no_route
      assign out_mask  = {N_Q{1'b0}};
      assign out_multi = 1'b0;
    end
  endgenerate

endmodule
