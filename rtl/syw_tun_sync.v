`include "syw_defs.vh"

module syw_tun_sync #(
    parameter TIME_W = `SYW_SYNC_TIME_W
) (
    input wire clk,
    input wire rst_n,

    input wire [`SYW_MAC_DATA_W-1:0] mac_rx_tdata,
    input wire [`SYW_MAC_KEEP_W-1:0] mac_rx_tkeep,
    input wire                       mac_rx_tvalid,
    input wire                       mac_rx_tready,
    input wire                       mac_rx_tlast,
    input wire                       mac_rx_tuser,

    input wire                          cfg_backbone,
    input wire [   `SYW_MAC_ADDR_W-1:0] cfg_mac_local,
    input wire                          cfg_vlan_en,
    input wire [        `SYW_VID_W-1:0] cfg_vlan_vid,
    input wire [                  15:0] cfg_sync_ethertype,
    input wire [   `SYW_MAC_ADDR_W-1:0] cfg_sync_group,
    input wire [`SYW_SYNC_DOMAIN_W-1:0] cfg_sync_domain,
    input wire [  `SYW_SYNC_CORR_W-1:0] cfg_permanence,
    input wire [  `SYW_SYNC_RATE_W-1:0] cfg_clock_rate,

    output wire                          mark_valid,
    output wire [`SYW_SYNC_NUMBER_W-1:0] mark_number,
    output wire [   `SYW_TC_FLAGS_W-1:0] mark_flags,

    output wire [`SYW_EV_SYNC_W-1:0] evt
);

  localparam NUMBER_W = `SYW_SYNC_NUMBER_W;
  localparam FLAGS_W = `SYW_TC_FLAGS_W;
  localparam CORR_W = `SYW_SYNC_CORR_W;
  localparam RATE_W = `SYW_SYNC_RATE_W;
  localparam SPAN_W = $clog2(`SYW_SYNC_MAX_SPAN);
  localparam COUNT_W = 4;
  localparam BYTES_W = COUNT_W + 4;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [15:0] VLAN_TPID = 16'h8100;
  localparam [BYTES_W-1:0] UNTAGGED_HEADER = 14;
  localparam [BYTES_W-1:0] TAGGED_HEADER = 18;
  localparam [BYTES_W-1:0] MIN_BYTES = `SYW_SYNC_MIN_BYTES;
  localparam [BYTES_W-1:0] MAX_BYTES = `SYW_SYNC_MAX_BYTES;

  // number, flags and verdict of a frame, carried down the pipeline
  localparam MARK_W = 1 + FLAGS_W + NUMBER_W;
  // stamp and span, carried up to the due stage
  localparam WHEN_W = TIME_W + SPAN_W;

  // The 32 x 26 product is taken as four 16 x 13 partial products, summed in
  // pairs, then whole. The rounding half is added with the low pair.
  localparam DIFF_HALF_W = CORR_W / 2;
  localparam RATE_HALF_W = RATE_W / 2;
  localparam PART_W = DIFF_HALF_W + RATE_HALF_W;
  localparam PAIR_W = PART_W + RATE_HALF_W + 1;
  localparam SHIFT_W = CORR_W + `SYW_SYNC_RATE_FRAC_W - `SYW_SYNC_CORR_FRAC_W;
  localparam [PAIR_W-1:0] ROUND_HALF = {{PAIR_W - 1{1'b0}}, 1'b1} << (SHIFT_W - 1);
  localparam SUM_W = PAIR_W;
  localparam OFFSET_W = SUM_W - (SHIFT_W - DIFF_HALF_W);

  // the due stage is the sixth, the rest of the delay is held
  localparam HOLD_STAGES = `SYW_SYNC_DUE_DELAY - 6;
  localparam HOLD_W = 1 + TIME_W + MARK_W;

  // cycle counter
  reg  [TIME_W-1:0] time_reg;
  wire [TIME_W-1:0] time_next = time_reg + {{TIME_W - 1{1'b0}}, 1'b1};

  always @(posedge clk) begin
    if (!rst_n) begin
      time_reg <= {TIME_W{1'b0}};
    end else begin
      time_reg <= time_next;
    end
  end

  // beats of the current frame
  wire beat_take = mac_rx_tvalid && mac_rx_tready;
  wire last_take = beat_take && mac_rx_tlast;

  reg [COUNT_W-1:0] beat_count_reg;
  reg [SPAN_W-1:0] span_reg;
  reg span_over_reg;
  wire beat_first = beat_count_reg == {COUNT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_count_reg <= {COUNT_W{1'b0}};
      span_reg <= {SPAN_W{1'b0}};
      span_over_reg <= 1'b0;
    end else begin
      if (last_take) begin
        beat_count_reg <= {COUNT_W{1'b0}};
      end else if (beat_take && beat_count_reg != COUNT_MAX) begin
        beat_count_reg <= beat_count_reg + {{COUNT_W - 1{1'b0}}, 1'b1};
      end

      if (beat_take && beat_first) begin
        span_reg <= {{SPAN_W - 1{1'b0}}, 1'b1};
        span_over_reg <= 1'b0;
      end else if (!beat_first) begin
        span_reg <= span_reg + {{SPAN_W - 1{1'b0}}, 1'b1};
        if (&span_reg) begin
          span_over_reg <= 1'b1;
        end
      end
    end
  end

  // header capture
  reg [TIME_W-1:0] stamp_reg;
  reg [`SYW_MAC_ADDR_W-1:0] dest_reg;
  reg [31:0] bytes12_reg;
  reg [63:0] bytes16_reg;
  reg [47:0] bytes24_reg;

  always @(posedge clk) begin
    if (beat_take) begin
      case (beat_count_reg)
        4'd0: begin
          stamp_reg <= time_reg;
          dest_reg <= {
            mac_rx_tdata[7:0],
            mac_rx_tdata[15:8],
            mac_rx_tdata[23:16],
            mac_rx_tdata[31:24],
            mac_rx_tdata[39:32],
            mac_rx_tdata[47:40]
          };
        end
        4'd1: bytes12_reg <= mac_rx_tdata[63:32];
        4'd2: bytes16_reg <= mac_rx_tdata;
        4'd3: bytes24_reg <= mac_rx_tdata[47:0];
        default: begin
        end
      endcase
    end
  end

  // frame bytes with the last beat, byte n at [8n+7:8n] of its window
  wire [31:0] bytes12 = beat_count_reg == 4'd1 ? mac_rx_tdata[63:32] : bytes12_reg;
  wire [63:0] bytes16 = beat_count_reg == 4'd2 ? mac_rx_tdata : bytes16_reg;
  wire [47:0] bytes24 = bytes24_reg;
  wire [7:0] byte14 = bytes12[23:16];
  wire [7:0] byte15 = bytes12[31:24];
  wire [15:0] type12 = {bytes12[7:0], bytes12[15:8]};
  wire [15:0] type16 = {bytes16[7:0], bytes16[15:8]};

  // the tail beat holds the bytes below its highest kept one
  reg [3:0] tail_bytes;
  integer k;
  always @(*) begin
    tail_bytes = 4'd0;
    for (k = 0; k < `SYW_MAC_KEEP_W; k = k + 1) begin
      if (mac_rx_tkeep[k]) begin
        tail_bytes = k[3:0] + 4'd1;
      end
    end
  end
  wire [BYTES_W-1:0] frame_bytes = {1'b0, beat_count_reg, 3'b000} + {{BYTES_W - 4{1'b0}}, tail_bytes};

  // sync frame, untagged first as in the tunnel filter
  wire sync12 = frame_bytes >= UNTAGGED_HEADER && type12 == cfg_sync_ethertype;
  wire vlan_tagged = !sync12 && frame_bytes >= UNTAGGED_HEADER && type12 == VLAN_TPID;
  wire sync16 = vlan_tagged && frame_bytes >= TAGGED_HEADER && type16 == cfg_sync_ethertype;
  wire sync_frame = sync12 || sync16;

  // payload fields
  wire [7:0] version = vlan_tagged ? bytes16[23:16] : byte14;
  wire [7:0] domain = vlan_tagged ? bytes16[31:24] : byte15;
  wire [FLAGS_W-1:0] flags = vlan_tagged ? bytes16[32+:FLAGS_W] : bytes16[FLAGS_W-1:0];
  wire [NUMBER_W-1:0] number = vlan_tagged ?
      {bytes16[55:48], bytes16[63:56], bytes24[7:0], bytes24[15:8]} :
      {bytes16[23:16], bytes16[31:24], bytes16[39:32], bytes16[47:40]};
  wire [CORR_W-1:0] correction = vlan_tagged ?
      {bytes24[23:16], bytes24[31:24], bytes24[39:32], bytes24[47:40]} :
      {bytes16[55:48], bytes16[63:56], bytes24[7:0], bytes24[15:8]};

  // validity
  wire dest_ok = dest_reg == cfg_mac_local || dest_reg == cfg_sync_group;
  wire tag_ok = cfg_vlan_en ? sync16 && {byte14[3:0], byte15} == cfg_vlan_vid : sync12;
  wire length_ok = frame_bytes >= MIN_BYTES && frame_bytes <= MAX_BYTES;
  wire fields_ok = version == `SYW_SYNC_VERSION && domain == cfg_sync_domain;
  wire frame_ok = dest_ok && tag_ok && !mac_rx_tuser && length_ok && !span_over_reg && fields_ok;

  // hand-over at the last beat
  reg frame_valid_reg;
  reg [MARK_W-1:0] frame_mark_reg;
  reg [WHEN_W-1:0] frame_when_reg;
  reg [CORR_W-1:0] frame_correction_reg;
  reg [CORR_W-1:0] frame_permanence_reg;
  reg [RATE_W-1:0] frame_rate_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_valid_reg <= 1'b0;
    end else begin
      frame_valid_reg <= last_take && sync_frame;
    end
    if (last_take) begin
      frame_mark_reg <= {frame_ok, flags, number};
      frame_when_reg <= {stamp_reg, span_reg};
      frame_correction_reg <= correction;
      frame_permanence_reg <= cfg_permanence;
      frame_rate_reg <= cfg_clock_rate;
    end
  end

  // difference to the common instant
  reg diff_valid_reg;
  reg [MARK_W-1:0] diff_mark_reg;
  reg [WHEN_W-1:0] diff_when_reg;
  reg diff_late_reg;
  reg [CORR_W-1:0] diff_reg;
  reg [RATE_W-1:0] diff_rate_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      diff_valid_reg <= 1'b0;
    end else begin
      diff_valid_reg <= frame_valid_reg;
    end
    if (frame_valid_reg) begin
      diff_mark_reg <= frame_mark_reg;
      diff_when_reg <= frame_when_reg;
      diff_late_reg <= frame_correction_reg >= frame_permanence_reg;
      diff_reg <= frame_permanence_reg - frame_correction_reg;
      diff_rate_reg <= frame_rate_reg;
    end
  end

  // partial products
  wire [DIFF_HALF_W-1:0] diff_low = diff_reg[DIFF_HALF_W-1:0];
  wire [DIFF_HALF_W-1:0] diff_high = diff_reg[CORR_W-1:DIFF_HALF_W];
  wire [RATE_HALF_W-1:0] rate_low = diff_rate_reg[RATE_HALF_W-1:0];
  wire [RATE_HALF_W-1:0] rate_high = diff_rate_reg[RATE_W-1:RATE_HALF_W];

  reg part_valid_reg;
  reg [MARK_W-1:0] part_mark_reg;
  reg [WHEN_W-1:0] part_when_reg;
  reg part_late_reg;
  reg [PART_W-1:0] part_low_low_reg;
  reg [PART_W-1:0] part_low_high_reg;
  reg [PART_W-1:0] part_high_low_reg;
  reg [PART_W-1:0] part_high_high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      part_valid_reg <= 1'b0;
    end else begin
      part_valid_reg <= diff_valid_reg;
    end
    if (diff_valid_reg) begin
      part_mark_reg <= diff_mark_reg;
      part_when_reg <= diff_when_reg;
      part_late_reg <= diff_late_reg;
      part_low_low_reg <= diff_low * rate_low;
      part_low_high_reg <= diff_low * rate_high;
      part_high_low_reg <= diff_high * rate_low;
      part_high_high_reg <= diff_high * rate_high;
    end
  end

  // pair sums, weights 1 and 2^16
  reg pair_valid_reg;
  reg [MARK_W-1:0] pair_mark_reg;
  reg [WHEN_W-1:0] pair_when_reg;
  reg pair_late_reg;
  reg [PAIR_W-1:0] pair_low_reg;
  reg [PAIR_W-1:0] pair_high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_valid_reg <= 1'b0;
    end else begin
      pair_valid_reg <= part_valid_reg;
    end
    if (part_valid_reg) begin
      pair_mark_reg <= part_mark_reg;
      pair_when_reg <= part_when_reg;
      pair_late_reg <= part_late_reg;
      pair_low_reg <= {{PAIR_W - PART_W{1'b0}}, part_low_low_reg} +
          ({{PAIR_W - PART_W{1'b0}}, part_low_high_reg} << RATE_HALF_W) + ROUND_HALF;
      pair_high_reg <= {{PAIR_W - PART_W{1'b0}}, part_high_low_reg} +
          ({{PAIR_W - PART_W{1'b0}}, part_high_high_reg} << RATE_HALF_W);
    end
  end

  // rounded offset in cycles
  // The low 16 bits of the low pair meet only zeros, so they give no carry
  // and are left out of the sum.
  wire [SUM_W-1:0] sum = {{DIFF_HALF_W{1'b0}}, pair_low_reg[PAIR_W-1:DIFF_HALF_W]} + pair_high_reg;
  wire unused_sum_low = |{pair_low_reg[DIFF_HALF_W-1:0], sum[SHIFT_W-DIFF_HALF_W-1:0]};

  reg offset_valid_reg;
  reg [MARK_W-1:0] offset_mark_reg;
  reg [WHEN_W-1:0] offset_when_reg;
  reg offset_late_reg;
  reg [OFFSET_W-1:0] offset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      offset_valid_reg <= 1'b0;
    end else begin
      offset_valid_reg <= pair_valid_reg;
    end
    if (pair_valid_reg) begin
      offset_mark_reg <= pair_mark_reg;
      offset_when_reg <= pair_when_reg;
      offset_late_reg <= pair_late_reg;
      offset_reg <= sum[SUM_W-1:SHIFT_W-DIFF_HALF_W];
    end
  end

  // due cycle and the late rule
  // The due is late when it is not after the known cycle, that is when the
  // offset is at most the span plus the delay. No counter value enters this
  // comparison, so the wrap of the counter cannot change it.
  wire [TIME_W-1:0] offset_stamp = offset_when_reg[WHEN_W-1:SPAN_W];
  wire [SPAN_W-1:0] offset_span = offset_when_reg[SPAN_W-1:0];
  wire [OFFSET_W-1:0] late_limit = {{OFFSET_W - SPAN_W{1'b0}}, offset_span} + `SYW_SYNC_DUE_DELAY;
  wire [TIME_W+OFFSET_W-1:0] offset_wide = {{TIME_W{1'b0}}, offset_reg};
  wire [TIME_W-1:0] due = offset_stamp + offset_wide[TIME_W-1:0];
  wire unused_offset_high = |offset_wide[TIME_W+OFFSET_W-1:TIME_W];

  reg due_valid_reg;
  reg [HOLD_W-1:0] due_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      due_valid_reg <= 1'b0;
    end else begin
      due_valid_reg <= offset_valid_reg;
    end
    if (offset_valid_reg) begin
      due_hold_reg <= {offset_late_reg || offset_reg <= late_limit, due, offset_mark_reg};
    end
  end

  // hold up to the known cycle
  reg [HOLD_STAGES-1:0] hold_valid_reg;
  reg [HOLD_STAGES*HOLD_W-1:0] hold_reg;
  wire [HOLD_STAGES:0] chain_valid = {hold_valid_reg, due_valid_reg};
  wire [(HOLD_STAGES+1)*HOLD_W-1:0] chain = {hold_reg, due_hold_reg};
  integer h;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= {HOLD_STAGES{1'b0}};
    end else begin
      hold_valid_reg <= chain_valid[HOLD_STAGES-1:0];
    end
    for (h = 0; h < HOLD_STAGES; h = h + 1) begin
      if (chain_valid[h]) begin
        hold_reg[h*HOLD_W+:HOLD_W] <= chain[h*HOLD_W+:HOLD_W];
      end
    end
  end

  wire [HOLD_W-1:0] known = chain[HOLD_STAGES*HOLD_W+:HOLD_W];
  wire known_valid = chain_valid[HOLD_STAGES];
  wire known_late = known[HOLD_W-1];
  wire [TIME_W-1:0] known_due = known[MARK_W+:TIME_W];
  wire known_ok = known[MARK_W-1];
  wire [FLAGS_W-1:0] known_flags = known[NUMBER_W+:FLAGS_W];
  wire [NUMBER_W-1:0] known_number = known[NUMBER_W-1:0];

  // verdict in the known cycle
  // A mark in its due cycle still waits, so a frame known then is a
  // duplicate or an overlap.
  reg wait_valid_reg;
  reg fire_reg;
  reg [TIME_W-1:0] wait_due_reg;
  reg [NUMBER_W-1:0] wait_number_reg;
  reg [FLAGS_W-1:0] wait_flags_reg;

  wire judged = known_valid && known_ok && cfg_backbone;
  wire late = judged && known_late;
  wire duplicate = judged && !known_late && wait_valid_reg && wait_number_reg == known_number;
  wire overlap = judged && !known_late && wait_valid_reg && wait_number_reg != known_number;
  wire accept = judged && !known_late && !wait_valid_reg;
  wire mode_drop = wait_valid_reg && !cfg_backbone;

  // waiting mark
  // The due is matched to the counter modulo 2^TIME_W. A waiting due lies at
  // most 2^18 cycles after the known cycle, so at TIME_W = 20 it is met first
  // in its own due cycle.
  wire fire_next = cfg_backbone &&
      ((wait_valid_reg && !fire_reg && wait_due_reg == time_next) ||
       (accept && known_due == time_next));

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_valid_reg <= 1'b0;
      fire_reg <= 1'b0;
    end else begin
      if (!cfg_backbone) begin
        wait_valid_reg <= 1'b0;
      end else if (accept) begin
        wait_valid_reg <= 1'b1;
      end else if (fire_reg) begin
        wait_valid_reg <= 1'b0;
      end
      fire_reg <= fire_next;
    end
    if (accept) begin
      wait_due_reg <= known_due;
      wait_number_reg <= known_number;
      wait_flags_reg <= known_flags;
    end
  end

  assign mark_valid = fire_reg && cfg_backbone;
  assign mark_number = wait_number_reg;
  assign mark_flags = wait_flags_reg;

  // events
  assign evt[`SYW_EV_SYNC_VALID] = known_valid && known_ok;
  assign evt[`SYW_EV_SYNC_REJECTED] = known_valid && !known_ok;
  assign evt[`SYW_EV_SYNC_LATE] = late;
  assign evt[`SYW_EV_SYNC_DUPLICATE] = duplicate;
  assign evt[`SYW_EV_SYNC_OVERLAP] = overlap;
  assign evt[`SYW_EV_SYNC_MODE_DROP] = mode_drop;

endmodule
