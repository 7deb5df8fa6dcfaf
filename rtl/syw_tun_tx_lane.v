`include "syw_defs.vh"

module syw_tun_tx_lane #(
    parameter SOURCE = 0,
    parameter END_DEPTH_LOG2 = 2
) (
    input wire clk,
    input wire rst_n,

    input  wire                   s_valid,
    input  wire [`SYW_CHAR_W-1:0] s_data,
    output wire                   s_ready,

    input wire running,
    input wire stop,
    input wire clear,
    input wire flush,

    output wire        wr_req,
    input  wire        wr_grant,
    output wire [ 9:0] wr_addr,
    output wire [63:0] wr_data,
    output wire [ 7:0] wr_mask,

    input wire       release_valid,
    input wire [8:0] release_len,

    output wire       end_valid,
    output wire [8:0] end_pos,
    output wire       end_eep,
    input  wire       end_pop,

    output wire [8:0] write_pos,
    output wire [8:0] committed,
    output wire       flush_busy,
    output wire       staged,
    output wire [2:0] spill_count,
    output wire       cut
);

  localparam END_DEPTH = 1 << END_DEPTH_LOG2;
  localparam [4:0] REGION = SOURCE;

  // end entry: position, eep, packet had data
  localparam END_W = 11;

  reg [8:0] write_pos_reg;
  reg [8:0] write_pos_next;
  reg [8:0] committed_reg;
  reg [8:0] committed_next;
  reg [8:0] released_reg;
  reg [8:0] released_next;

  reg [63:0] gather_reg;
  reg [63:0] gather_next;
  reg [7:0] dirty_reg;
  reg [7:0] dirty_next;

  reg pend_valid_reg;
  reg pend_valid_next;
  reg [63:0] pend_data_reg;
  reg [63:0] pend_data_next;
  reg [7:0] pend_mask_reg;
  reg [7:0] pend_mask_next;
  reg [4:0] pend_word_reg;
  reg [4:0] pend_word_next;

  reg end_wait_reg;
  reg end_wait_next;
  reg end_wait_eep_reg;
  reg end_wait_eep_next;
  reg end_wait_data_reg;
  reg end_wait_data_next;

  reg [END_W-1:0] end_entry_reg[0:END_DEPTH-1];
  reg [END_DEPTH_LOG2-1:0] end_head_reg;
  reg [END_DEPTH_LOG2-1:0] end_head_next;
  reg [END_DEPTH_LOG2-1:0] end_tail_reg;
  reg [END_DEPTH_LOG2-1:0] end_tail_next;
  reg [END_DEPTH_LOG2:0] end_count_reg;
  reg [END_DEPTH_LOG2:0] end_count_next;

  reg in_packet_reg;
  reg in_packet_next;
  reg discard_reg;
  reg discard_next;
  reg lost_reg;
  reg lost_next;
  reg flush_busy_reg;
  reg flush_busy_next;
  reg cut_reg;

  reg end_push;
  reg [END_W-1:0] end_push_entry;

  wire [8:0] occupancy = write_pos_reg - released_reg;
  wire region_full = occupancy == 9'd256;
  wire end_full = end_count_reg == END_DEPTH;
  wire word_blocked = pend_valid_reg && (write_pos_reg[2:0] == 3'd7);
  wire unwritten = (dirty_reg != 8'd0) || pend_valid_reg;
  wire clean = !unwritten && !end_wait_reg;
  wire staging = running && !discard_reg;

  assign s_ready = rst_n && (!staging || (!end_wait_reg && !end_full && !region_full && !word_blocked));

  wire take = s_valid && s_ready;
  wire take_end = take && s_data[8];
  wire take_data = take && !s_data[8];

  // no grant is made while the tunnel is off, so a packet whose first data
  // character arrives then was cut with nothing staged and is counted here
  wire cut_now = take_data && !running && !discard_reg && !in_packet_reg;

  // write port, the completed word goes first
  assign wr_req  = pend_valid_reg || ((dirty_reg != 8'd0) && (flush_busy_reg || end_wait_reg));
  assign wr_addr = {REGION, pend_valid_reg ? pend_word_reg : write_pos_reg[7:3]};
  assign wr_data = pend_valid_reg ? pend_data_reg : gather_reg;
  assign wr_mask = pend_valid_reg ? pend_mask_reg : dirty_reg;

  wire pend_written = wr_grant && pend_valid_reg;
  wire gather_written = wr_grant && !pend_valid_reg;

  assign write_pos = write_pos_reg;
  assign committed = committed_reg;
  assign flush_busy = flush_busy_reg;
  assign staged = staging && take_data;

  wire [END_W-1:0] end_head_entry = end_entry_reg[end_head_reg];
  assign end_valid = end_count_reg != 0;
  assign end_pos   = end_head_entry[10:2];
  assign end_eep   = end_head_entry[1];

  // packets that lose data if the queue is dropped now
  // the ring offset is kept to its own width, so an entry past the wrap counts
  reg [2:0] spill_sum;
  reg [END_DEPTH_LOG2-1:0] entry_offset;
  integer e;
  always @* begin
    spill_sum = {2'b00, lost_reg} + {2'b00, end_wait_reg && end_wait_data_reg};
    for (e = 0; e < END_DEPTH; e = e + 1) begin
      entry_offset = e[END_DEPTH_LOG2-1:0] - end_head_reg;
      if (({1'b0, entry_offset} < end_count_reg) && end_entry_reg[e][0]) begin
        spill_sum = spill_sum + 3'd1;
      end
    end
  end
  assign spill_count = spill_sum;
  assign cut = cut_reg;

  reg [ 7:0] byte_bit;
  reg [63:0] gather_filled;

  always @* begin
    write_pos_next = write_pos_reg;
    committed_next = committed_reg;
    released_next = released_reg;
    gather_next = gather_reg;
    dirty_next = dirty_reg;
    pend_valid_next = pend_valid_reg;
    pend_data_next = pend_data_reg;
    pend_mask_next = pend_mask_reg;
    pend_word_next = pend_word_reg;
    end_wait_next = end_wait_reg;
    end_wait_eep_next = end_wait_eep_reg;
    end_wait_data_next = end_wait_data_reg;
    in_packet_next = in_packet_reg;
    discard_next = discard_reg;
    lost_next = lost_reg;
    flush_busy_next = flush_busy_reg;
    end_push = 1'b0;
    end_push_entry = {write_pos_reg, s_data[0], in_packet_reg};

    byte_bit = 8'd1 << write_pos_reg[2:0];
    gather_filled = gather_reg;
    gather_filled[{write_pos_reg[2:0], 3'b000}+:8] = s_data[7:0];

    // ram writes
    if (pend_written) begin
      pend_valid_next = 1'b0;
      committed_next  = {write_pos_reg[8:3], 3'b000};
    end
    if (gather_written) begin
      dirty_next = 8'd0;
      committed_next = write_pos_reg;
    end

    if (release_valid) begin
      released_next = released_reg + release_len;
    end

    // characters
    if (staging && take_data) begin
      write_pos_next = write_pos_reg + 9'd1;
      in_packet_next = 1'b1;
      if (write_pos_reg[2:0] == 3'd7) begin
        pend_valid_next = 1'b1;
        pend_data_next = gather_filled;
        pend_mask_next = dirty_next | byte_bit;
        pend_word_next = write_pos_reg[7:3];
        dirty_next = 8'd0;
      end else begin
        gather_next = gather_filled;
        dirty_next  = dirty_next | byte_bit;
      end
    end else if (staging && take_end) begin
      in_packet_next = 1'b0;
      if (unwritten) begin
        end_wait_next = 1'b1;
        end_wait_eep_next = s_data[0];
        end_wait_data_next = in_packet_reg;
      end else begin
        end_push = 1'b1;
      end
    end else if (take) begin
      discard_next = !s_data[8];
    end

    // end marker held until its bytes are written
    if (end_wait_reg && !unwritten) begin
      end_wait_next = 1'b0;
      end_push = 1'b1;
      end_push_entry = {write_pos_reg, end_wait_eep_reg, end_wait_data_reg};
    end

    // flush request from the builder
    if (gather_written || clean) begin
      flush_busy_next = 1'b0;
    end
    if (flush && !clean) begin
      flush_busy_next = 1'b1;
    end

    // a stop while a character is taken keeps the discard decision above, and
    // a packet still discarded from an earlier stop stays discarded, so it is
    // not counted again as cut
    if (stop) begin
      lost_next = in_packet_reg;
      if (!take) begin
        discard_next = discard_reg || in_packet_reg;
      end
      in_packet_next = 1'b0;
    end

    if (clear) begin
      write_pos_next = 9'd0;
      committed_next = 9'd0;
      released_next = 9'd0;
      dirty_next = 8'd0;
      pend_valid_next = 1'b0;
      end_wait_next = 1'b0;
      in_packet_next = 1'b0;
      lost_next = 1'b0;
      flush_busy_next = 1'b0;
      end_push = 1'b0;
    end
  end

  always @* begin
    end_head_next  = end_head_reg;
    end_tail_next  = end_tail_reg;
    end_count_next = end_count_reg;
    if (clear) begin
      end_head_next  = {END_DEPTH_LOG2{1'b0}};
      end_tail_next  = {END_DEPTH_LOG2{1'b0}};
      end_count_next = {(END_DEPTH_LOG2 + 1) {1'b0}};
    end else begin
      if (end_push) begin
        end_tail_next = end_tail_reg + 1'b1;
      end
      if (end_pop) begin
        end_head_next = end_head_reg + 1'b1;
      end
      if (end_push && !end_pop) begin
        end_count_next = end_count_reg + 1'b1;
      end else if (end_pop && !end_push) begin
        end_count_next = end_count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pos_reg <= 9'd0;
      committed_reg <= 9'd0;
      released_reg <= 9'd0;
      dirty_reg <= 8'd0;
      pend_valid_reg <= 1'b0;
      end_wait_reg <= 1'b0;
      end_wait_eep_reg <= 1'b0;
      end_wait_data_reg <= 1'b0;
      end_head_reg <= {END_DEPTH_LOG2{1'b0}};
      end_tail_reg <= {END_DEPTH_LOG2{1'b0}};
      end_count_reg <= {(END_DEPTH_LOG2 + 1) {1'b0}};
      in_packet_reg <= 1'b0;
      discard_reg <= 1'b0;
      lost_reg <= 1'b0;
      flush_busy_reg <= 1'b0;
      cut_reg <= 1'b0;
    end else begin
      write_pos_reg <= write_pos_next;
      committed_reg <= committed_next;
      released_reg <= released_next;
      dirty_reg <= dirty_next;
      pend_valid_reg <= pend_valid_next;
      end_wait_reg <= end_wait_next;
      end_wait_eep_reg <= end_wait_eep_next;
      end_wait_data_reg <= end_wait_data_next;
      end_head_reg <= end_head_next;
      end_tail_reg <= end_tail_next;
      end_count_reg <= end_count_next;
      in_packet_reg <= in_packet_next;
      discard_reg <= discard_next;
      lost_reg <= lost_next;
      flush_busy_reg <= flush_busy_next;
      cut_reg <= cut_now;
    end
  end

  // data path, only read under the valid and dirty bits
  always @(posedge clk) begin
    gather_reg <= gather_next;
    pend_data_reg <= pend_data_next;
    pend_mask_reg <= pend_mask_next;
    pend_word_reg <= pend_word_next;
    if (end_push) begin
      end_entry_reg[end_tail_reg] <= end_push_entry;
    end
  end

endmodule
