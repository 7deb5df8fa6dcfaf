`include "syw_defs.vh"

module syw_tun_tx_mac (
    input wire clk,
    input wire rst_n,

    input wire                       desc_valid,
    input wire [`SYW_TUN_DESC_W-1:0] desc_data,

    // frame buffer read port
    output wire        buffer_ren,
    output wire [ 7:0] buffer_raddr,
    input  wire [63:0] buffer_rdata,
    output wire [ 8:0] buffer_read_pos,

    output wire [`SYW_MAC_DATA_W-1:0] m_mac_tdata,
    output wire [`SYW_MAC_KEEP_W-1:0] m_mac_tkeep,
    output wire                       m_mac_tvalid,
    input  wire                       m_mac_tready,
    output wire                       m_mac_tlast,
    output wire                       m_mac_tuser,

    // header fields taken when the builder starts a frame, kept once it has records
    input wire                       frame_start,
    input wire                       frame_keep,
    input wire [`SYW_MAC_ADDR_W-1:0] cfg_mac_local,
    input wire [`SYW_MAC_ADDR_W-1:0] cfg_mac_remote,
    input wire [               15:0] cfg_vlan_tci,
    input wire [               15:0] cfg_ethertype,

    output wire frame_done
);

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_PREP = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;

  localparam [1:0] SRC_HEADER = 2'd0;
  localparam [1:0] SRC_BUFFER = 2'd1;
  localparam [1:0] SRC_ZERO = 2'd2;

  localparam FW = `SYW_FRAME_LEN_W;
  localparam [FW-1:0] MIN_FRAME = 60;
  localparam BEAT_W = 64 + 8 + 1;
  localparam DESC_W = `SYW_TUN_DESC_W;
  localparam SETTINGS_W = 48 + 48 + 16 + 16;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg abort_reg;

  // frame being sent
  reg [8:0] count_reg;
  reg [8:0] count_next;
  reg [FW-1:0] payload_len_reg;
  reg [FW-1:0] payload_len_next;
  reg vlan_reg;
  reg vlan_next;
  reg [15:0] seq_reg;
  reg [15:0] seq_next;
  reg restart_reg;
  reg restart_next;
  reg [15:0] session_reg;
  reg [15:0] session_next;

  // one entry a frame from its start to its header, at most four frames
  // are outstanding in the builder
  reg [SETTINGS_W-1:0] settings_reg[0:3];
  reg [1:0] settings_write_reg;
  reg [1:0] settings_read_reg;
  wire [SETTINGS_W-1:0] settings = settings_reg[settings_read_reg];
  wire [47:0] dst = settings[127:80];
  wire [47:0] src = settings[79:32];
  wire [15:0] tci = settings[31:16];
  wire [15:0] ethertype = settings[15:0];

  reg [255:0] head_reg;
  reg [255:0] head_next;
  reg [7:0] last_slot_reg;
  reg [7:0] last_slot_next;
  reg [7:0] payload_words_reg;
  reg [7:0] payload_words_next;
  reg [7:0] keep_last_reg;
  reg [7:0] keep_last_next;
  reg [7:0] slot_reg;
  reg [7:0] slot_next;
  reg [8:0] read_pos_reg;
  reg [8:0] read_pos_next;

  // beat pipeline
  reg s1_valid_reg;
  reg s1_valid_next;
  reg [1:0] s1_source_reg;
  reg [1:0] s1_source_next;
  reg [63:0] s1_word_reg;
  reg [63:0] s1_word_next;
  reg s1_push_reg;
  reg s1_push_next;
  reg s1_last_reg;
  reg s1_last_next;
  reg [7:0] s1_keep_reg;
  reg [7:0] s1_keep_next;
  reg s1_vlan_reg;
  reg s1_vlan_next;

  reg s2_valid_reg;
  reg [63:0] s2_word_reg;
  reg s2_push_reg;
  reg s2_last_reg;
  reg [7:0] s2_keep_reg;
  reg s2_vlan_reg;
  reg [63:16] prev_reg;

  wire desc_out_valid;
  wire [DESC_W-1:0] desc_out;
  reg desc_pop;
  wire desc_can_push;
  wire [2:0] desc_count;

  syw_fifo #(
      .WIDTH(DESC_W),
      .DEPTH_LOG2(2)
  ) u_frames (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(desc_valid),
      .s_data(desc_data),
      .s_ready(desc_can_push),
      .m_valid(desc_out_valid),
      .m_data(desc_out),
      .m_ready(desc_pop),
      .count(desc_count)
  );

  wire beat_push = s2_valid_reg && s2_push_reg;
  wire [BEAT_W-1:0] beat_in;
  wire beat_out_valid;
  wire [BEAT_W-1:0] beat_out;
  wire beat_can_push;
  wire [2:0] beat_count;

  syw_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH_LOG2(2)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(beat_push),
      .s_data(beat_in),
      .s_ready(beat_can_push),
      .m_valid(beat_out_valid),
      .m_data(beat_out),
      .m_ready(m_mac_tready && !abort_reg),
      .count(beat_count)
  );

  // header bytes in wire order, then placed so the payload starts on a word
  wire [FW-1:0] header_len = vlan_reg ? 26 : 22;
  wire [FW-1:0] raw_len = header_len + payload_len_reg;
  wire [FW-1:0] frame_len = (raw_len < MIN_FRAME) ? MIN_FRAME : raw_len;
  wire [FW-1:0] frame_last = frame_len - 1'b1;
  wire [FW-1:0] payload_round = payload_len_reg + 7;
  wire [207:0] tagged_header = {
    dst,
    src,
    16'h8100,
    tci,
    ethertype,
    `SYW_TUN_VERSION,
    7'd0,
    restart_reg,
    seq_reg,
    7'd0,
    count_reg,
    session_reg
  };
  wire [175:0] plain_header = {
    dst,
    src,
    ethertype,
    `SYW_TUN_VERSION,
    7'd0,
    restart_reg,
    seq_reg,
    7'd0,
    count_reg,
    session_reg
  };

  integer b;
  always @* begin
    head_next = 256'd0;
    if (vlan_reg) begin
      for (b = 0; b < 26; b = b + 1) begin
        head_next[8*(b+6)+:8] = tagged_header[8*(25-b)+:8];
      end
    end else begin
      for (b = 0; b < 22; b = b + 1) begin
        head_next[8*(b+2)+:8] = plain_header[8*(21-b)+:8];
      end
    end
  end

  wire [7:0] header_words = vlan_reg ? 8'd4 : 8'd3;
  wire in_header = slot_reg < header_words;
  wire [7:0] payload_index = slot_reg - header_words;
  wire from_buffer = !in_header && (payload_index < payload_words_reg);
  wire [2:0] committed_beats = beat_count + {2'd0, s1_valid_reg && s1_push_reg} +
      {2'd0, s2_valid_reg && s2_push_reg};
  wire issue = (state_reg == ST_RUN) && (committed_beats < 3'd4);

  assign buffer_ren = issue && from_buffer;
  assign buffer_raddr = read_pos_reg[7:0];
  assign buffer_read_pos = read_pos_reg;

  always @* begin
    state_next = state_reg;
    count_next = count_reg;
    payload_len_next = payload_len_reg;
    vlan_next = vlan_reg;
    seq_next = seq_reg;
    restart_next = restart_reg;
    session_next = session_reg;
    last_slot_next = last_slot_reg;
    payload_words_next = payload_words_reg;
    keep_last_next = keep_last_reg;
    slot_next = slot_reg;
    read_pos_next = read_pos_reg;
    desc_pop = 1'b0;
    s1_valid_next = 1'b0;
    s1_source_next = s1_source_reg;
    s1_word_next = s1_word_reg;
    s1_push_next = s1_push_reg;
    s1_last_next = s1_last_reg;
    s1_keep_next = s1_keep_reg;
    s1_vlan_next = s1_vlan_reg;

    case (state_reg)
      ST_IDLE: begin
        if (desc_out_valid && !abort_reg) begin
          desc_pop = 1'b1;
          count_next = desc_out[36:28];
          payload_len_next = desc_out[27:17];
          vlan_next = desc_out[16];
          seq_next = desc_out[15:0];
          restart_next = desc_out[37];
          session_next = desc_out[DESC_W-1:38];
          state_next = ST_PREP;
        end
      end
      ST_PREP: begin
        last_slot_next = frame_last[FW-1:3] + 1'b1;
        payload_words_next = payload_round[10:3];
        keep_last_next = (8'd2 << frame_last[2:0]) - 1'b1;
        slot_next = 8'd0;
        state_next = ST_RUN;
      end
      ST_RUN: begin
        if (issue) begin
          s1_valid_next = 1'b1;
          s1_source_next = in_header ? SRC_HEADER : (from_buffer ? SRC_BUFFER : SRC_ZERO);
          s1_word_next = head_reg[{slot_reg[1:0], 6'd0}+:64];
          s1_push_next = slot_reg != 8'd0;
          s1_last_next = slot_reg == last_slot_reg;
          s1_keep_next = (slot_reg == last_slot_reg) ? keep_last_reg : 8'hff;
          s1_vlan_next = vlan_reg;
          slot_next = slot_reg + 1'b1;
          if (from_buffer) begin
            read_pos_next = read_pos_reg + 1'b1;
          end
          if (slot_reg == last_slot_reg) begin
            state_next = ST_IDLE;
          end
        end
      end
      default: state_next = ST_IDLE;
    endcase
  end

  // two fixed byte offsets: 6 without the tag, 2 with it
  wire [63:0] beat_data = s2_vlan_reg ? {s2_word_reg[47:0], prev_reg[63:48]} :
      {s2_word_reg[15:0], prev_reg[63:16]};
  assign beat_in = {s2_last_reg, s2_keep_reg, beat_data};

  reg [63:0] s1_selected;
  always @* begin
    case (s1_source_reg)
      SRC_HEADER: s1_selected = s1_word_reg;
      SRC_BUFFER: s1_selected = buffer_rdata;
      default: s1_selected = 64'd0;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      abort_reg <= 1'b1;
      slot_reg <= 8'd0;
      read_pos_reg <= 9'd0;
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      settings_write_reg <= 2'd0;
      settings_read_reg <= 2'd0;
    end else begin
      state_reg <= state_next;
      if (m_mac_tready) begin
        abort_reg <= 1'b0;
      end
      slot_reg <= slot_next;
      read_pos_reg <= read_pos_next;
      s1_valid_reg <= s1_valid_next;
      s2_valid_reg <= s1_valid_reg;
      if (frame_keep) begin
        settings_write_reg <= settings_write_reg + 1'b1;
      end
      if (state_reg == ST_PREP) begin
        settings_read_reg <= settings_read_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    count_reg <= count_next;
    payload_len_reg <= payload_len_next;
    vlan_reg <= vlan_next;
    seq_reg <= seq_next;
    restart_reg <= restart_next;
    session_reg <= session_next;
    if (frame_start) begin
      settings_reg[settings_write_reg] <= {cfg_mac_remote, cfg_mac_local, cfg_vlan_tci, cfg_ethertype};
    end
    head_reg <= (state_reg == ST_PREP) ? head_next : head_reg;
    last_slot_reg <= last_slot_next;
    payload_words_reg <= payload_words_next;
    keep_last_reg <= keep_last_next;
    s1_source_reg <= s1_source_next;
    s1_word_reg <= s1_word_next;
    s1_push_reg <= s1_push_next;
    s1_last_reg <= s1_last_next;
    s1_keep_reg <= s1_keep_next;
    s1_vlan_reg <= s1_vlan_next;
    s2_word_reg <= s1_selected;
    s2_push_reg <= s1_push_reg;
    s2_last_reg <= s1_last_reg;
    s2_keep_reg <= s1_keep_reg;
    s2_vlan_reg <= s1_vlan_reg;
    if (s2_valid_reg) begin
      prev_reg <= s2_word_reg[63:16];
    end
  end

  assign m_mac_tvalid = rst_n && (abort_reg || beat_out_valid);
  assign m_mac_tdata  = abort_reg ? 64'd0 : beat_out[63:0];
  assign m_mac_tkeep  = abort_reg ? 8'h01 : beat_out[71:64];
  assign m_mac_tlast  = abort_reg || (beat_out_valid && beat_out[72]);
  assign m_mac_tuser  = abort_reg;
  assign frame_done   = !abort_reg && beat_out_valid && m_mac_tready && beat_out[72];

endmodule
