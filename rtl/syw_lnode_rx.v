`include "syw_defs.vh"

module syw_lnode_rx (
    input wire clk,
    input wire rst_n,

    input  wire                   s_out_valid,
    input  wire [`SYW_CHAR_W-1:0] s_out_data,
    output wire                   s_out_ready,

    output reg  [`SYW_LN_DATA_W*`SYW_LN_STREAMS-1:0] m_rx_tdata,
    output reg  [`SYW_LN_KEEP_W*`SYW_LN_STREAMS-1:0] m_rx_tkeep,
    output reg  [               `SYW_LN_STREAMS-1:0] m_rx_tvalid,
    input  wire [               `SYW_LN_STREAMS-1:0] m_rx_tready,
    output reg  [               `SYW_LN_STREAMS-1:0] m_rx_tlast,
    output reg  [               `SYW_LN_STREAMS-1:0] m_rx_tuser,

    input  wire                   pid_write,
    input  wire [`SYW_ADDR_W-1:0] pid_addr,
    input  wire [ `SYW_PID_W-1:0] pid_wdata,
    output wire [ `SYW_PID_W-1:0] pid_rdata,

    output wire [`SYW_EV_LN_W-1:0] evt
);

  localparam STREAMS = `SYW_LN_STREAMS;
  localparam SEL_W = 2;
  localparam DATA_W = `SYW_LN_DATA_W;
  localparam KEEP_W = `SYW_LN_KEEP_W;
  localparam COUNT_W = 3;
  localparam ENTRIES = `SYW_PID_ENTRIES;
  localparam PID_W = `SYW_PID_W;
  localparam [PID_W-1:0] ENTRY_RESET = {1'b1, {(PID_W - 1) {1'b0}}};

  // character position in the packet: address, identifier, payload
  localparam [1:0] POS_ADDR = 2'd0;
  localparam [1:0] POS_PID = 2'd1;
  localparam [1:0] POS_BODY = 2'd2;

  reg [PID_W-1:0] map_reg[0:ENTRIES-1];
  reg [1:0] pos_reg;
  reg [1:0] pos_next;
  reg drop_reg;
  reg drop_next;
  reg [SEL_W-1:0] route_reg;
  reg [SEL_W-1:0] route_next;
  reg [DATA_W-1:0] pack_reg;
  reg [DATA_W-1:0] pack_next;
  reg [COUNT_W-1:0] pack_count_reg;
  reg [COUNT_W-1:0] pack_count_next;
  reg pack_end_reg;
  reg pack_end_next;
  reg pack_eep_reg;
  reg pack_eep_next;
  reg out_valid_reg;
  reg out_valid_next;
  reg [DATA_W-1:0] out_data_reg;
  reg [DATA_W-1:0] out_data_next;
  reg [KEEP_W-1:0] out_keep_reg;
  reg [KEEP_W-1:0] out_keep_next;
  reg out_last_reg;
  reg out_last_next;
  reg out_user_reg;
  reg out_user_next;
  reg [SEL_W-1:0] out_stream_reg;
  reg [SEL_W-1:0] out_stream_next;
  reg started_reg;
  reg [STREAMS-1:0] owed_reg;
  reg [STREAMS-1:0] owed_next;
  reg drop_event_reg;
  reg drop_event_next;

  // protocol map
  assign pid_rdata = map_reg[pid_addr];
  wire [PID_W-1:0] entry = map_reg[s_out_data[`SYW_ADDR_W-1:0]];

  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < ENTRIES; i = i + 1) map_reg[i] <= ENTRY_RESET;
    end else if (pid_write) begin
      map_reg[pid_addr] <= pid_wdata;
    end
  end

  // packing into beats
  wire pack_full = pack_count_reg == 3'd4;
  assign s_out_ready = !pack_end_reg && !(pack_full && out_valid_reg);
  wire accept = s_out_valid && s_out_ready;
  wire is_end = s_out_data[`SYW_CHAR_W-1];
  wire out_taken = out_valid_reg && started_reg && !owed_reg[out_stream_reg] &&
      m_rx_tready[out_stream_reg];
  wire out_free = !out_valid_reg || out_taken;

  reg [KEEP_W-1:0] pack_keep;
  always @* begin
    case (pack_count_reg)
      3'd1: pack_keep = 4'b0001;
      3'd2: pack_keep = 4'b0011;
      3'd3: pack_keep = 4'b0111;
      default: pack_keep = 4'b1111;
    endcase
  end

  reg move;
  reg move_last;
  reg move_eep;

  always @* begin
    pos_next = pos_reg;
    drop_next = drop_reg;
    route_next = route_reg;
    pack_next = pack_reg;
    pack_count_next = pack_count_reg;
    pack_end_next = pack_end_reg;
    pack_eep_next = pack_eep_reg;
    drop_event_next = 1'b0;
    move = 1'b0;
    move_last = 1'b0;
    move_eep = 1'b0;

    if (pack_end_reg && out_free) begin
      move = 1'b1;
      move_last = 1'b1;
      move_eep = pack_eep_reg;
      pack_count_next = 3'd0;
      pack_end_next = 1'b0;
    end

    if (accept) begin
      if (is_end) begin
        pos_next  = POS_ADDR;
        drop_next = 1'b0;
        if (drop_reg) begin
          pack_count_next = 3'd0;
        end else if (pos_reg != POS_BODY) begin
          // an end marker alone is an empty packet, dropped uncounted
          drop_event_next = pos_reg == POS_PID;
          pack_count_next = 3'd0;
        end else if (out_free) begin
          move = 1'b1;
          move_last = 1'b1;
          move_eep = s_out_data == `SYW_CHAR_EEP;
          pack_count_next = 3'd0;
        end else begin
          pack_end_next = 1'b1;
          pack_eep_next = s_out_data == `SYW_CHAR_EEP;
        end
      end else if (!drop_reg) begin
        if (pos_reg != POS_BODY) pos_next = pos_reg + 2'd1;
        if (pos_reg == POS_PID) begin
          route_next = entry[SEL_W-1:0];
          if (!entry[PID_W-1]) begin
            drop_next = 1'b1;
            drop_event_next = 1'b1;
          end
        end

        // the full beat leaves when the next data character proves it is not the last
        if (pack_full) move = 1'b1;
        if (pack_full || pack_count_reg == 3'd0) begin
          pack_next = {{(DATA_W - 8) {1'b0}}, s_out_data[7:0]};
          pack_count_next = 3'd1;
        end else begin
          pack_next[8*pack_count_reg[1:0]+:8] = s_out_data[7:0];
          pack_count_next = pack_count_reg + 3'd1;
        end
        if (pos_reg == POS_PID && !entry[PID_W-1]) pack_count_next = 3'd0;
      end
    end
  end

  // output beat and the reset beat owed on every stream
  always @* begin
    out_valid_next  = out_valid_reg && !out_taken;
    out_data_next   = out_data_reg;
    out_keep_next   = out_keep_reg;
    out_last_next   = out_last_reg;
    out_user_next   = out_user_reg;
    out_stream_next = out_stream_reg;
    if (move) begin
      out_valid_next  = 1'b1;
      out_data_next   = pack_reg;
      out_keep_next   = pack_keep;
      out_last_next   = move_last;
      out_user_next   = move_eep;
      out_stream_next = route_reg;
    end

    owed_next = started_reg ? owed_reg & ~m_rx_tready : {STREAMS{1'b1}};
  end

  integer s;
  always @* begin
    for (s = 0; s < STREAMS; s = s + 1) begin
      m_rx_tvalid[s] = owed_reg[s] ||
          (out_valid_reg && started_reg && out_stream_reg == s[SEL_W-1:0]);
      m_rx_tdata[DATA_W*s+:DATA_W] = owed_reg[s] ? {DATA_W{1'b0}} : out_data_reg;
      m_rx_tkeep[KEEP_W*s+:KEEP_W] = owed_reg[s] ? 4'b0001 : out_keep_reg;
      m_rx_tlast[s] = owed_reg[s] || out_last_reg;
      m_rx_tuser[s] = owed_reg[s] || out_user_reg;
    end
  end

  assign evt[`SYW_EV_LN_PID_DROP] = drop_event_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pos_reg <= POS_ADDR;
      drop_reg <= 1'b0;
      route_reg <= {SEL_W{1'b0}};
      pack_count_reg <= 3'd0;
      pack_end_reg <= 1'b0;
      pack_eep_reg <= 1'b0;
      out_valid_reg <= 1'b0;
      out_keep_reg <= {KEEP_W{1'b0}};
      out_last_reg <= 1'b0;
      out_user_reg <= 1'b0;
      out_stream_reg <= {SEL_W{1'b0}};
      started_reg <= 1'b0;
      owed_reg <= {STREAMS{1'b0}};
      drop_event_reg <= 1'b0;
    end else begin
      pos_reg <= pos_next;
      drop_reg <= drop_next;
      route_reg <= route_next;
      pack_count_reg <= pack_count_next;
      pack_end_reg <= pack_end_next;
      pack_eep_reg <= pack_eep_next;
      out_valid_reg <= out_valid_next;
      out_keep_reg <= out_keep_next;
      out_last_reg <= out_last_next;
      out_user_reg <= out_user_next;
      out_stream_reg <= out_stream_next;
      started_reg <= 1'b1;
      owed_reg <= owed_next;
      drop_event_reg <= drop_event_next;
    end
  end

  always @(posedge clk) begin
    pack_reg <= pack_next;
    out_data_reg <= out_data_next;
  end

endmodule
