`include "syw_defs.vh"

module syw_tun_rx_lane #(
    parameter N_LINKS = 24,
    parameter DEPTH   = 16,
    parameter ROUTED  = 0
) (
    input wire clk,
    input wire rst_n,

    // commands of the read engine
    input wire               head_load,
    input wire [N_LINKS+1:0] head_mask,
    input wire               head_multi,
    input wire               fill,
    input wire [        4:0] fill_count,
    input wire [      127:0] fill_data,
    input wire [       31:0] fill_enable,
    input wire               finish,
    input wire               finish_eep,

    // status for the engine
    output wire [2:0] state,
    output wire       head_ready,
    output wire       hungry,
    output wire [5:0] room,
    output wire [4:0] tail,

    // output request and characters
    output wire                   out_req,
    output wire [    N_LINKS+1:0] out_mask,
    output wire                   out_multi,
    input  wire                   out_grant,
    output wire                   m_valid,
    output wire [`SYW_CHAR_W-1:0] m_data,
    input  wire                   m_ready,

    // head-of-line timer: the tick count after this tick, and at the timeout
    input wire                  hol_tick,
    input wire [`SYW_HOL_W-1:0] hol_next,
    input wire [`SYW_HOL_W-1:0] hol_deadline,
    input wire                  hol_enable,

    output reg ev_timeout
);

  localparam N_Q = N_LINKS + 2;
  localparam POS_W = (DEPTH > 16) ? 5 : 4;

  localparam [2:0] L_IDLE = `SYW_LANE_IDLE;
  localparam [2:0] L_REQ = `SYW_LANE_REQ;
  localparam [2:0] L_LAST = `SYW_LANE_LAST;
  localparam [2:0] L_SEND = `SYW_LANE_SEND;
  localparam [2:0] L_DISCARD = `SYW_LANE_DISCARD;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg hol_on_reg;
  reg hol_on_next;
  reg [`SYW_HOL_W-1:0] deadline_reg;
  reg [`SYW_HOL_W-1:0] deadline_next;
  reg end_reg;
  reg end_next;
  reg eep_reg;
  reg eep_next;
  reg [POS_W-1:0] head_reg;
  reg [POS_W-1:0] head_next;
  reg [5:0] count_reg;
  reg [5:0] count_next;
  reg [8*DEPTH-1:0] ring_reg;

  // next packet, loaded behind the end of the one being sent
  reg ahead_reg;
  reg ahead_next;
  reg [5:0] ahead_count_reg;
  reg [5:0] ahead_count_next;
  reg ahead_end_reg;
  reg ahead_end_next;
  reg ahead_eep_reg;
  reg ahead_eep_next;

  // A head visit can bring the first chunk and the end with the head. Once
  // the packet being sent has its end, commands are for the next packet.
  wire sending = state_reg == L_SEND;
  wire loading = state_reg == L_REQ || state_reg == L_LAST || sending;
  wire to_ahead = ahead_reg || sending && end_reg && head_load;
  wire to_current = !to_ahead && (loading || state_reg == L_IDLE && head_load);
  wire filled = fill && (to_ahead || to_current);

  // A 16-byte ring never gets more than 8 bytes a fill, so the top bit of
  // the count is left out of its adders.
  wire [4:0] fill_bytes = DEPTH > 16 ? fill_count : {1'b0, fill_count[3:0]};
  wire [5:0] fill_added = filled ? {1'b0, fill_bytes} : 6'd0;

  // output
  wire show = sending && (count_reg != 6'd0 || end_reg);
  wire take_byte = show && m_ready && count_reg != 6'd0;
  wire take_end = show && m_ready && count_reg == 6'd0;
  wire [7:0] ring_byte = ring_reg[8*head_reg+:8];

  assign m_valid = show;
  assign m_data = count_reg != 6'd0 ? {1'b0, ring_byte} : (eep_reg ? `SYW_CHAR_EEP : `SYW_CHAR_EOP);
  assign out_req = state_reg == L_REQ;

  // status
  wire [5:0] held = count_reg + ahead_count_reg;
  wire [POS_W-1:0] tail_pos = head_reg + held[POS_W-1:0];
  wire open_packet = ahead_reg ? !ahead_end_reg : loading && !end_reg;

  assign state = state_reg;
  assign head_ready = (state_reg == L_IDLE || sending && end_reg) && !ahead_reg;
  assign room = DEPTH[5:0] - held;
  assign tail = {{(5 - POS_W) {1'b0}}, tail_pos};
  assign hungry = open_packet && {1'b0, room} >= {1'b0, fill_added} + 7'd8;

  always @(*) begin
    state_next = state_reg;
    hol_on_next = hol_on_reg;
    deadline_next = deadline_reg;
    end_next = end_reg;
    eep_next = eep_reg;
    head_next = head_reg;
    count_next = count_reg + (to_current ? fill_added : 6'd0) - {5'd0, take_byte};
    ahead_next = to_ahead;
    ahead_count_next = ahead_count_reg + (to_ahead ? fill_added : 6'd0);
    ahead_end_next = ahead_end_reg;
    ahead_eep_next = ahead_eep_reg;
    ev_timeout = 1'b0;

    if (take_byte) begin
      head_next = head_reg + 1'b1;
    end

    if (finish && to_current) begin
      end_next = 1'b1;
      eep_next = finish_eep;
    end
    if (finish && to_ahead) begin
      ahead_end_next = 1'b1;
      ahead_eep_next = finish_eep;
    end

    case (state_reg)
      L_IDLE: begin
        if (head_load) begin
          hol_on_next = hol_enable;
          deadline_next = hol_deadline;
          state_next = L_REQ;
        end
      end

      L_REQ: begin
        if (out_grant) begin
          state_next = L_SEND;
        end else if (hol_tick && hol_on_reg && hol_next == deadline_reg) begin
          state_next = L_LAST;
        end
      end

      L_LAST: begin
        // a grant for the request of the previous cycle still wins
        if (out_grant) begin
          state_next = L_SEND;
        end else begin
          // A spilled packet that the engine has already read to its end
          // has no cells left to walk, so the lane goes straight to idle.
          ev_timeout = 1'b1;
          count_next = 6'd0;
          state_next = (end_reg || finish) ? L_IDLE : L_DISCARD;
          end_next   = 1'b0;
        end
      end

      L_SEND: begin
        if (take_end) begin
          end_next   = 1'b0;
          state_next = L_IDLE;
          if (to_ahead) begin
            hol_on_next = hol_enable;
            deadline_next = hol_deadline;
            count_next = ahead_count_next;
            end_next = ahead_end_next;
            eep_next = ahead_eep_next;
            state_next = L_REQ;
            ahead_next = 1'b0;
            ahead_count_next = 6'd0;
            ahead_end_next = 1'b0;
          end
        end
      end

      default: begin
        if (finish) begin
          state_next = L_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= L_IDLE;
      hol_on_reg <= 1'b0;
      deadline_reg <= {`SYW_HOL_W{1'b0}};
      end_reg <= 1'b0;
      eep_reg <= 1'b0;
      head_reg <= {POS_W{1'b0}};
      count_reg <= 6'd0;
      ahead_reg <= 1'b0;
      ahead_count_reg <= 6'd0;
      ahead_end_reg <= 1'b0;
      ahead_eep_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      hol_on_reg <= hol_on_next;
      deadline_reg <= deadline_next;
      end_reg <= end_next;
      eep_reg <= eep_next;
      head_reg <= head_next;
      count_reg <= count_next;
      ahead_reg <= ahead_next;
      ahead_count_reg <= ahead_count_next;
      ahead_end_reg <= ahead_end_next;
      ahead_eep_reg <= ahead_eep_next;
    end
  end

  // ring bytes, byte b from fill byte b mod 16
  wire [DEPTH-1:0] ring_enable;
  generate
    if (DEPTH == 16) begin : g_fold
      assign ring_enable = fill_enable[15:0] | fill_enable[31:16];
    end else begin : g_whole
      assign ring_enable = fill_enable[DEPTH-1:0];
    end
  endgenerate

  integer b;
  always @(posedge clk) begin
    for (b = 0; b < DEPTH; b = b + 1) begin
      if (filled && ring_enable[b]) begin
        ring_reg[8*b+:8] <= fill_data[8*(b%16)+:8];
      end
    end
  end

  // only the lane of the routed queue keeps a route
  generate
    if (ROUTED) begin : g_route
      reg multi_reg;
      reg [N_Q-1:0] mask_reg;
      reg ahead_multi_reg;
      reg [N_Q-1:0] ahead_mask_reg;
      wire load_ahead = head_load && to_ahead;
      wire ahead_multi = load_ahead ? head_multi : ahead_multi_reg;
      wire [N_Q-1:0] ahead_mask = load_ahead ? head_mask : ahead_mask_reg;
      always @(posedge clk) begin
        if (!rst_n) begin
          multi_reg <= 1'b0;
          mask_reg <= {N_Q{1'b0}};
          ahead_multi_reg <= 1'b0;
          ahead_mask_reg <= {N_Q{1'b0}};
        end else begin
          if (state_reg == L_IDLE && head_load) begin
            multi_reg <= head_multi;
            mask_reg  <= head_mask;
          end else if (take_end && to_ahead) begin
            multi_reg <= ahead_multi;
            mask_reg  <= ahead_mask;
          end
          ahead_multi_reg <= ahead_multi;
          ahead_mask_reg  <= ahead_mask;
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
