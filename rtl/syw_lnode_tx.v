`include "syw_defs.vh"

module syw_lnode_tx (
    input wire clk,
    input wire rst_n,

    input  wire [`SYW_LN_DATA_W*`SYW_LN_STREAMS-1:0] s_tx_tdata,
    // bit 0 of tkeep is set on every beat, so only bits 3:1 are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`SYW_LN_KEEP_W*`SYW_LN_STREAMS-1:0] s_tx_tkeep,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               `SYW_LN_STREAMS-1:0] s_tx_tvalid,
    output reg  [               `SYW_LN_STREAMS-1:0] s_tx_tready,
    input  wire [               `SYW_LN_STREAMS-1:0] s_tx_tlast,
    input  wire [               `SYW_LN_STREAMS-1:0] s_tx_tuser,

    output wire                   m_offer_valid,
    output wire [`SYW_CHAR_W-1:0] m_offer_data,
    input  wire                   m_offer_ready,
    output wire                   start_ok,
    input  wire                   offer_grant,

    input wire                         cfg_sched_en,
    input wire                         cfg_share_prio,
    input wire [2*`SYW_LN_STREAMS-1:0] cfg_prio,
    input wire                         synced_ahead,
    input wire                         row_allow,
    input wire                         next_allow,
    input wire                         closing,
    input wire [       `SYW_PID_W-1:0] proto_cur,
    input wire [       `SYW_PID_W-1:0] proto_next
);

  localparam STREAMS = `SYW_LN_STREAMS;
  localparam SEL_W = 2;
  localparam DATA_W = `SYW_LN_DATA_W;
  localparam KEEP_W = `SYW_LN_KEEP_W;
  localparam COUNT_W = 3;
  localparam PRIO_W = 2;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_OFFER = 2'd1;
  localparam [1:0] ST_SEND = 2'd2;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [SEL_W-1:0] sel_reg;
  reg [SEL_W-1:0] sel_next;
  reg [DATA_W-1:0] word_reg;
  reg [DATA_W-1:0] word_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg [COUNT_W-1:0] index_reg;
  reg [COUNT_W-1:0] index_next;
  reg last_reg;
  reg last_next;
  reg user_reg;
  reg user_next;
  reg word_valid_reg;
  reg word_valid_next;
  reg start_ok_reg;
  reg start_ok_next;
  reg granted_reg;
  reg granted_next;
  reg [SEL_W-1:0] rr_reg;
  reg [SEL_W-1:0] rr_next;
  reg cand_valid_reg;
  reg cand_valid_next;
  reg [SEL_W-1:0] cand_reg;
  reg [SEL_W-1:0] cand_next;

  // beat fields and rank of every stream
  wire [DATA_W-1:0] beat_data[0:STREAMS-1];
  wire [COUNT_W-1:0] beat_count[0:STREAMS-1];
  wire [STREAMS*STREAMS-1:0] outranked;

  genvar g;
  genvar h;
  generate
    for (g = 0; g < STREAMS; g = g + 1) begin : g_beat
      wire [KEEP_W-1:1] keep = s_tx_tkeep[KEEP_W*g+1+:KEEP_W-1];
      assign beat_data[g] = s_tx_tdata[DATA_W*g+:DATA_W];
      assign beat_count[g] = !s_tx_tlast[g] || keep[3] ? 3'd4 :
          keep[2] ? 3'd3 : keep[1] ? 3'd2 : 3'd1;

      // bit h of slice g: stream h wins over stream g
      for (h = 0; h < STREAMS; h = h + 1) begin : g_rank
        wire [PRIO_W-1:0] prio_g = cfg_prio[PRIO_W*g+:PRIO_W];
        wire [PRIO_W-1:0] prio_h = cfg_prio[PRIO_W*h+:PRIO_W];
        assign outranked[STREAMS*g+h] = h != g && (prio_h > prio_g || (prio_h == prio_g && h < g));
      end
    end
  endgenerate

  // offer and packet characters
  wire send_byte = index_reg < count_reg;
  wire [7:0] word_byte = word_reg[8*index_reg[1:0]+:8];
  wire [`SYW_CHAR_W-1:0] end_char = user_reg ? `SYW_CHAR_EEP : `SYW_CHAR_EOP;

  assign m_offer_valid = (state_reg == ST_OFFER) ||
      ((state_reg == ST_SEND) && word_valid_reg && (send_byte || last_reg));
  assign m_offer_data = send_byte ? {1'b0, word_byte} : end_char;
  assign start_ok = start_ok_reg;

  wire take = m_offer_valid && m_offer_ready;
  wire word_done = take && (index_reg + 3'd1 == count_reg) && !last_reg;
  wire end_taken = take && (state_reg == ST_SEND) && !send_byte;

  // a stream whose beat is taken this cycle no longer counts as waiting
  wire [STREAMS-1:0] waiting = s_tx_tvalid & ~s_tx_tready;

  // start rule of every stream
  reg [STREAMS-1:0] eligible;
  reg [STREAMS-1:0] higher;
  reg [STREAMS-1:0] top;
  wire cur_valid = proto_cur[`SYW_PID_W-1];
  wire next_valid = proto_next[`SYW_PID_W-1];
  wire [SEL_W-1:0] cur_stream = proto_cur[SEL_W-1:0];
  wire [SEL_W-1:0] next_stream = proto_next[SEL_W-1:0];
  wire row_open = row_allow && (!closing || next_allow);

  generate
    for (g = 0; g < STREAMS; g = g + 1) begin : g_rule
      always @* begin
        higher[g] = |(s_tx_tvalid & outranked[STREAMS*g+:STREAMS]);
        if (!cfg_sched_en) eligible[g] = 1'b1;
        else if (!cfg_share_prio)
          eligible[g] = synced_ahead && cur_valid && cur_stream == g &&
              (!closing || (next_valid && next_stream == g));
        else eligible[g] = synced_ahead && row_open && !higher[g];
        top[g] = waiting[g] && !(|(waiting & outranked[STREAMS*g+:STREAMS]));
      end
    end
  endgenerate

  // candidate stream for the next offer
  reg rr_found;
  reg [SEL_W-1:0] rr_pick;
  reg [SEL_W-1:0] probe;
  integer k;

  always @* begin
    rr_found = 1'b0;
    rr_pick  = rr_reg;
    for (k = 0; k < STREAMS; k = k + 1) begin
      probe = rr_reg + k[SEL_W-1:0];
      if (!rr_found && waiting[probe]) begin
        rr_found = 1'b1;
        rr_pick  = probe;
      end
    end

    cand_valid_next = 1'b0;
    cand_next = cand_reg;
    if (!cfg_sched_en) begin
      cand_valid_next = rr_found;
      cand_next = rr_pick;
    end else if (!cfg_share_prio) begin
      cand_valid_next = cur_valid && waiting[cur_stream];
      cand_next = cur_stream;
    end else begin
      for (k = STREAMS - 1; k >= 0; k = k - 1) begin
        if (top[k]) begin
          cand_valid_next = 1'b1;
          cand_next = k[SEL_W-1:0];
        end
      end
    end
  end

  // offer, serializer and stream handshake
  wire cand_ready = cand_valid_reg && s_tx_tvalid[cand_reg];

  // port 25 requests only while start_ok is high and its grant follows one
  // cycle later, so an offer is withdrawn only after a cycle with start_ok low
  // and never once the grant has been seen
  wire moved_on = !cand_valid_reg || cand_reg != sel_reg;
  wire withdraw = !take && !start_ok_reg && !offer_grant && !granted_reg && moved_on;

  always @* begin
    state_next = state_reg;
    sel_next = sel_reg;
    word_next = word_reg;
    count_next = count_reg;
    index_next = index_reg;
    last_next = last_reg;
    user_next = user_reg;
    word_valid_next = word_valid_reg;
    rr_next = rr_reg;
    s_tx_tready = {STREAMS{1'b0}};

    case (state_reg)
      ST_IDLE: begin
        if (cand_ready) begin
          state_next = ST_OFFER;
          sel_next   = cand_reg;
        end
      end

      ST_OFFER: begin
        if (take) begin
          s_tx_tready[sel_reg] = 1'b1;
          state_next = ST_SEND;
          index_next = 3'd1;
          rr_next = sel_reg + 1'b1;
        end else if (withdraw) begin
          state_next = ST_IDLE;
        end
      end

      ST_SEND: begin
        if (take && send_byte) index_next = index_reg + 3'd1;
        if (!word_valid_reg || word_done) begin
          s_tx_tready[sel_reg] = 1'b1;
          word_valid_next = s_tx_tvalid[sel_reg];
          index_next = 3'd0;
        end
        if (end_taken) begin
          state_next = cand_ready ? ST_OFFER : ST_IDLE;
          sel_next   = cand_reg;
        end
      end

      default: state_next = ST_IDLE;
    endcase

    // the word is captured whenever the selected stream's beat is read
    if (state_next == ST_OFFER && state_reg != ST_OFFER) begin
      word_next = beat_data[sel_next];
      count_next = beat_count[sel_next];
      last_next = s_tx_tlast[sel_next];
      user_next = s_tx_tuser[sel_next];
      index_next = 3'd0;
      word_valid_next = 1'b1;
    end else if (state_reg == ST_SEND && s_tx_tready[sel_reg] && s_tx_tvalid[sel_reg]) begin
      word_next  = beat_data[sel_reg];
      count_next = beat_count[sel_reg];
      last_next  = s_tx_tlast[sel_reg];
      user_next  = s_tx_tuser[sel_reg];
    end

    // start_ok is formed two cycles before the grant it allows. The rows are
    // covered by the closing lookahead and sync by synced_ahead, and the mode
    // bits count for port 25 grants two cycles after they reach this rule.
    start_ok_next = eligible[sel_next];

    granted_next  = state_next == ST_OFFER && (granted_reg || offer_grant);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      sel_reg <= {SEL_W{1'b0}};
      count_reg <= 3'd0;
      index_reg <= 3'd0;
      last_reg <= 1'b0;
      user_reg <= 1'b0;
      word_valid_reg <= 1'b0;
      start_ok_reg <= 1'b0;
      granted_reg <= 1'b0;
      rr_reg <= {SEL_W{1'b0}};
      cand_valid_reg <= 1'b0;
      cand_reg <= {SEL_W{1'b0}};
    end else begin
      state_reg <= state_next;
      sel_reg <= sel_next;
      count_reg <= count_next;
      index_reg <= index_next;
      last_reg <= last_next;
      user_reg <= user_next;
      word_valid_reg <= word_valid_next;
      start_ok_reg <= start_ok_next;
      granted_reg <= granted_next;
      rr_reg <= rr_next;
      cand_valid_reg <= cand_valid_next;
      cand_reg <= cand_next;
    end
  end

  always @(posedge clk) begin
    word_reg <= word_next;
  end

endmodule
