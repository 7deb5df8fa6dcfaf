`include "syw_defs.vh"

module syw_tun_tx_pack (
    input wire clk,
    input wire rst_n,

    input  wire                      s_seg_valid,
    input  wire [`SYW_TUN_SEG_W-1:0] s_seg_data,
    output wire                      s_seg_ready,

    // staging ram read port
    output wire        stage_ren,
    output wire [ 9:0] stage_raddr,
    input  wire [63:0] stage_rdata,

    // frame buffer write port
    output wire        buffer_wen,
    output wire [ 7:0] buffer_waddr,
    output wire [63:0] buffer_wdata,
    input  wire [ 8:0] buffer_read_pos,

    output wire                       desc_valid,
    output wire [`SYW_TUN_DESC_W-1:0] desc_data,

    output wire       release_valid,
    output wire [4:0] release_source,
    output wire [8:0] release_len,

    output wire idle
);

  localparam [1:0] SEG_DATA = 2'b01;
  localparam [1:0] SEG_TCODE = 2'b10;
  localparam [1:0] SEG_END = 2'b11;

  localparam [1:0] KIND_HEADER = 2'd0;
  localparam [1:0] KIND_DATA = 2'd1;
  localparam [1:0] KIND_END = 2'd2;

  localparam DESC_W = `SYW_TUN_DESC_W;

  // words the buffer must keep free for fragments in flight
  localparam [8:0] BUFFER_LIMIT = 9'd252;

  // issue
  reg busy_reg;
  reg busy_next;
  reg [4:0] source_reg;
  reg [4:0] source_next;
  reg [7:0] pos_reg;
  reg [7:0] pos_next;
  reg [8:0] remain_reg;
  reg [8:0] remain_next;
  reg [8:0] len_reg;
  reg [8:0] len_next;

  reg release_valid_reg;
  reg release_valid_next;
  reg [4:0] release_source_reg;
  reg [4:0] release_source_next;
  reg [8:0] release_len_reg;
  reg [8:0] release_len_next;

  // fragment stage 1, ram data arrives
  reg s1_valid_reg;
  reg s1_valid_next;
  reg [1:0] s1_kind_reg;
  reg [1:0] s1_kind_next;
  reg [2:0] s1_offset_reg;
  reg [2:0] s1_offset_next;
  reg [3:0] s1_count_reg;
  reg [3:0] s1_count_next;
  reg [DESC_W-1:0] s1_carry_reg;
  reg [DESC_W-1:0] s1_carry_next;

  // fragment stage 2, left aligned bytes
  reg s2_valid_reg;
  reg [1:0] s2_kind_reg;
  reg [3:0] s2_count_reg;
  reg [63:0] s2_bytes_reg;
  reg [DESC_W-1:0] s2_desc_reg;

  // packer
  reg [63:0] acc_reg;
  reg [63:0] acc_next;
  reg [2:0] fill_reg;
  reg [2:0] fill_next;
  reg [8:0] write_pos_reg;
  reg [8:0] write_pos_next;
  reg wen_reg;
  reg wen_next;
  reg [7:0] waddr_reg;
  reg [7:0] waddr_next;
  reg [63:0] wdata_reg;
  reg [63:0] wdata_next;
  reg desc_valid_reg;
  reg desc_valid_next;
  reg [DESC_W-1:0] desc_reg;
  reg [DESC_W-1:0] desc_next;

  wire [8:0] buffer_used = write_pos_reg - buffer_read_pos;
  wire buffer_ok = buffer_used <= BUFFER_LIMIT;

  assign s_seg_ready = buffer_ok && !busy_reg;
  wire seg_take = s_seg_valid && s_seg_ready;

  wire [1:0] seg_type = s_seg_data[39:38];
  wire [4:0] seg_source = s_seg_data[37:33];
  wire [7:0] seg_start = s_seg_data[32:25];
  wire [8:0] seg_len = s_seg_data[24:16];
  wire seg_first = s_seg_data[15];
  wire seg_last = s_seg_data[14];
  wire seg_eep = s_seg_data[13];

  wire [31:0] data_header = {
    `SYW_REC_DATA, seg_source + 5'd1, seg_first, seg_last, seg_eep, 11'd0, 2'b00, seg_len
  };
  wire [31:0] tcode_header = {`SYW_REC_TCODE, 22'd0, s_seg_data[7:0]};

  // record headers go out most significant byte first
  function [39:0] wire_order;
    input [31:0] value;
    begin
      wire_order = {8'd0, value[7:0], value[15:8], value[23:16], value[31:24]};
    end
  endfunction

  wire [3:0] word_room = 4'd8 - {1'b0, pos_reg[2:0]};
  wire [3:0] data_count = (remain_reg < {5'd0, word_room}) ? remain_reg[3:0] : word_room;
  wire issue_data = busy_reg && buffer_ok;

  assign stage_ren   = issue_data;
  assign stage_raddr = {source_reg, pos_reg[7:3]};

  always @* begin
    busy_next = busy_reg;
    source_next = source_reg;
    pos_next = pos_reg;
    remain_next = remain_reg;
    len_next = len_reg;
    release_valid_next = 1'b0;
    release_source_next = release_source_reg;
    release_len_next = release_len_reg;
    s1_valid_next = 1'b0;
    s1_kind_next = s1_kind_reg;
    s1_offset_next = s1_offset_reg;
    s1_count_next = s1_count_reg;
    s1_carry_next = s1_carry_reg;

    if (issue_data) begin
      s1_valid_next = 1'b1;
      s1_kind_next = KIND_DATA;
      s1_offset_next = pos_reg[2:0];
      s1_count_next = data_count;
      pos_next = pos_reg + {4'd0, data_count};
      remain_next = remain_reg - {5'd0, data_count};
      if (remain_reg == {5'd0, data_count}) begin
        busy_next = 1'b0;
        release_valid_next = 1'b1;
        release_source_next = source_reg;
        release_len_next = len_reg;
      end
    end else if (seg_take) begin
      s1_valid_next = 1'b1;
      s1_count_next = 4'd4;
      case (seg_type)
        SEG_DATA: begin
          s1_kind_next = KIND_HEADER;
          s1_carry_next = {{(DESC_W - 40) {1'b0}}, wire_order(data_header)};
          busy_next = seg_len != 9'd0;
          source_next = seg_source;
          pos_next = seg_start;
          remain_next = seg_len;
          len_next = seg_len;
        end
        SEG_TCODE: begin
          s1_kind_next  = KIND_HEADER;
          s1_carry_next = {{(DESC_W - 40) {1'b0}}, wire_order(tcode_header)};
        end
        SEG_END: begin
          s1_kind_next  = KIND_END;
          s1_count_next = 4'd0;
          s1_carry_next = {s_seg_data[`SYW_TUN_SEG_W-1:40], s_seg_data[37:0]};
        end
        default: begin
          s1_valid_next = 1'b0;
        end
      endcase
    end
  end

  // left align the ram word and clear the bytes past the fragment
  reg [63:0] aligned;
  reg [63:0] count_mask;
  always @* begin
    count_mask = ~(64'hffff_ffff_ffff_ffff << {s1_count_reg, 3'b000});
    if (s1_count_reg[3]) begin
      count_mask = 64'hffff_ffff_ffff_ffff;
    end
    case (s1_kind_reg)
      KIND_DATA: aligned = (stage_rdata >> {s1_offset_reg, 3'b000}) & count_mask;
      KIND_HEADER: aligned = {24'd0, s1_carry_reg[39:0]};
      default: aligned = 64'd0;
    endcase
  end

  // packer: a record header starts on a 4-byte boundary, a frame ends on a
  // word boundary, and bytes above the fill level are always zero
  reg [  3:0] place;
  reg [  4:0] reach;
  reg [127:0] merged;
  always @* begin
    acc_next = acc_reg;
    fill_next = fill_reg;
    write_pos_next = write_pos_reg;
    wen_next = 1'b0;
    waddr_next = waddr_reg;
    wdata_next = wdata_reg;
    desc_valid_next = 1'b0;
    desc_next = desc_reg;

    case (s2_kind_reg)
      KIND_HEADER: place = {1'b0, fill_reg[2], 2'b00} + {1'b0, (fill_reg[1:0] != 2'b00), 2'b00};
      KIND_END: place = (fill_reg != 3'd0) ? 4'd8 : 4'd0;
      default: place = {1'b0, fill_reg};
    endcase
    reach  = {1'b0, place} + {1'b0, s2_count_reg};
    merged = {64'd0, acc_reg} | ({64'd0, s2_bytes_reg} << {place, 3'b000});

    if (s2_valid_reg) begin
      if (reach[4] || reach[3]) begin
        wen_next = 1'b1;
        waddr_next = write_pos_reg[7:0];
        wdata_next = merged[63:0];
        write_pos_next = write_pos_reg + 9'd1;
        acc_next = merged[127:64];
        fill_next = reach[2:0];
      end else begin
        acc_next  = merged[63:0];
        fill_next = reach[2:0];
      end
      if (s2_kind_reg == KIND_END) begin
        desc_valid_next = 1'b1;
        desc_next = s2_desc_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      source_reg <= 5'd0;
      pos_reg <= 8'd0;
      remain_reg <= 9'd0;
      len_reg <= 9'd0;
      release_valid_reg <= 1'b0;
      release_source_reg <= 5'd0;
      release_len_reg <= 9'd0;
      s1_valid_reg <= 1'b0;
      s1_kind_reg <= KIND_HEADER;
      s2_valid_reg <= 1'b0;
      s2_kind_reg <= KIND_HEADER;
      acc_reg <= 64'd0;
      fill_reg <= 3'd0;
      write_pos_reg <= 9'd0;
      wen_reg <= 1'b0;
      desc_valid_reg <= 1'b0;
    end else begin
      busy_reg <= busy_next;
      source_reg <= source_next;
      pos_reg <= pos_next;
      remain_reg <= remain_next;
      len_reg <= len_next;
      release_valid_reg <= release_valid_next;
      release_source_reg <= release_source_next;
      release_len_reg <= release_len_next;
      s1_valid_reg <= s1_valid_next;
      s1_kind_reg <= s1_kind_next;
      s2_valid_reg <= s1_valid_reg;
      s2_kind_reg <= s1_kind_reg;
      acc_reg <= acc_next;
      fill_reg <= fill_next;
      write_pos_reg <= write_pos_next;
      wen_reg <= wen_next;
      desc_valid_reg <= desc_valid_next;
    end
  end

  always @(posedge clk) begin
    s1_offset_reg <= s1_offset_next;
    s1_count_reg <= s1_count_next;
    s1_carry_reg <= s1_carry_next;
    s2_count_reg <= s1_count_reg;
    s2_bytes_reg <= aligned;
    s2_desc_reg <= s1_carry_reg;
    waddr_reg <= waddr_next;
    wdata_reg <= wdata_next;
    desc_reg <= desc_next;
  end

  assign buffer_wen = wen_reg;
  assign buffer_waddr = waddr_reg;
  assign buffer_wdata = wdata_reg;
  assign desc_valid = desc_valid_reg;
  assign desc_data = desc_reg;
  assign release_valid = release_valid_reg;
  assign release_source = release_source_reg;
  assign release_len = release_len_reg;
  assign idle = !busy_reg && !s1_valid_reg && !s2_valid_reg && !wen_reg && !desc_valid_reg;

endmodule
