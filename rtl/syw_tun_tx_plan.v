`include "syw_defs.vh"

module syw_tun_tx_plan #(
    parameter SOURCES = 25,
    parameter FRAMES  = 4
) (
    input wire clk,
    input wire rst_n,

    input wire running,
    input wire start,
    input wire clear,

    // session number
    input  wire        session_write,
    input  wire [15:0] session_value,
    output wire [15:0] session,

    // lane state
    input  wire [9*SOURCES-1:0] write_pos,
    input  wire [9*SOURCES-1:0] committed,
    input  wire [  SOURCES-1:0] end_valid,
    input  wire [9*SOURCES-1:0] end_pos,
    input  wire [  SOURCES-1:0] end_eep,
    output reg  [  SOURCES-1:0] end_pop,
    input  wire [  SOURCES-1:0] flush_busy,
    input  wire [  SOURCES-1:0] staged,
    output reg                  flush,

    input wire                       tc_valid,
    input wire [`SYW_TC_VALUE_W-1:0] tc_value,
    input wire [`SYW_TC_FLAGS_W-1:0] tc_flags,

    // segments to the packer
    output wire                      m_seg_valid,
    output wire [`SYW_TUN_SEG_W-1:0] m_seg_data,
    input  wire                      m_seg_ready,

    input  wire frame_done,
    output reg  frame_start,
    output reg  frame_keep,

    input wire                        cfg_vlan_en,
    input wire [`SYW_FRAME_LEN_W-1:0] cfg_max_frame,
    input wire [    `SYW_FLUSH_W-1:0] cfg_flush_timeout,

    output wire        idle,
    output wire [15:0] frame_sequence
);

  localparam [1:0] SEG_DATA = 2'b01;
  localparam [1:0] SEG_TCODE = 2'b10;
  localparam [1:0] SEG_END = 2'b11;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_FLUSH = 3'd1;
  localparam [2:0] ST_SNAP = 3'd2;
  localparam [2:0] ST_SELECT = 3'd3;
  localparam [2:0] ST_MEASURE = 3'd4;
  localparam [2:0] ST_TAKE = 3'd5;
  localparam [2:0] ST_END = 3'd6;

  localparam FW = `SYW_FRAME_LEN_W;
  localparam AW = `SYW_FLUSH_W;
  localparam TOTAL_W = 14;
  localparam SRC_W = 5;
  localparam SEG_W = `SYW_TUN_SEG_W;

  reg [2:0] state_reg;
  reg [2:0] state_next;

  // per source builder state
  reg [9*SOURCES-1:0] read_pos_reg;
  reg [9*SOURCES-1:0] read_pos_next;
  reg [9*SOURCES-1:0] snap_reg;
  reg [9*SOURCES-1:0] snap_next;
  reg [SOURCES-1:0] open_reg;
  reg [SOURCES-1:0] open_next;
  reg [AW*SOURCES-1:0] age_reg;
  reg [AW*SOURCES-1:0] age_next;

  // frame in construction
  reg [FW-1:0] space_reg;
  reg [FW-1:0] space_next;
  reg [FW-1:0] room_reg;
  reg [FW-1:0] room_next;
  reg [FW-1:0] payload_cap_reg;
  reg [FW-1:0] payload_cap_next;
  reg [8:0] count_reg;
  reg [8:0] count_next;
  reg frame_vlan_reg;
  reg frame_vlan_next;
  reg [FW-1:0] frame_max_reg;
  reg [FW-1:0] frame_max_next;
  reg [15:0] sequence_reg;
  reg [15:0] sequence_next;
  reg restart_reg;
  reg restart_next;
  reg [15:0] session_reg;
  reg [15:0] session_next;
  reg [15:0] frame_session_reg;
  reg [15:0] frame_session_next;
  reg [AW-1:0] build_age_reg;
  reg [AW-1:0] build_age_next;
  reg [2:0] outstanding_reg;
  reg [2:0] outstanding_next;

  // chosen source and its measured segment
  reg [SRC_W-1:0] pick_reg;
  reg [SRC_W-1:0] pick_next;
  reg [8:0] dist_reg;
  reg [8:0] dist_next;
  reg [9:0] dist_record_reg;
  reg [9:0] dist_record_next;
  reg can_last_reg;
  reg can_last_next;
  reg eep_reg;
  reg eep_next;

  // waiting time-code
  reg tc_wait_reg;
  reg tc_wait_next;
  reg [`SYW_TC_VALUE_W-1:0] tc_value_reg;
  reg [`SYW_TC_VALUE_W-1:0] tc_value_next;
  reg [`SYW_TC_FLAGS_W-1:0] tc_flags_reg;
  reg [`SYW_TC_FLAGS_W-1:0] tc_flags_next;

  // triggers
  reg [TOTAL_W-1:0] total_reg;
  reg [TOTAL_W-1:0] total_next;
  reg [5:0] staged_sum_reg;
  reg [FW-1:0] fill_cap_reg;
  reg fill_reg;
  reg [SOURCES-1:0] half_reg;
  reg [SOURCES-1:0] old_reg;
  reg trigger_reg;

  reg seg_push;
  reg [SEG_W-1:0] seg_push_data;
  wire seg_can_push;
  wire [2:0] seg_count;

  syw_fifo #(
      .WIDTH(SEG_W),
      .DEPTH_LOG2(2)
  ) u_segments (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(seg_push),
      .s_data(seg_push_data),
      .s_ready(seg_can_push),
      .m_valid(m_seg_valid),
      .m_data(m_seg_data),
      .m_ready(m_seg_ready),
      .count(seg_count)
  );

  // eligible sources: snapshot data left, or an end marker at the read point
  reg [SOURCES-1:0] eligible;
  integer s;
  always @* begin
    for (s = 0; s < SOURCES; s = s + 1) begin
      eligible[s] = (snap_reg[9*s+:9] != read_pos_reg[9*s+:9]) ||
          (end_valid[s] && (end_pos[9*s+:9] == read_pos_reg[9*s+:9]));
    end
  end

  wire space_low = space_reg < 8;
  wire select_now = (state_reg == ST_SELECT) && !space_low && (|eligible) && seg_can_push;
  wire [SOURCES-1:0] grant;

  syw_rr_arb #(
      .N(SOURCES)
  ) u_round_robin (
      .clk(clk),
      .rst_n(rst_n),
      .req(eligible),
      .advance(select_now),
      .grant(grant)
  );

  reg [SRC_W-1:0] grant_index;
  always @* begin
    grant_index = {SRC_W{1'b0}};
    for (s = 0; s < SOURCES; s = s + 1) begin
      if (grant[s]) begin
        grant_index = grant_index | s[SRC_W-1:0];
      end
    end
  end


  // chosen source fields
  wire [8:0] pick_read = read_pos_reg[9*pick_reg+:9];
  wire [8:0] pick_snap = snap_reg[9*pick_reg+:9];
  wire [8:0] pick_end = end_pos[9*pick_reg+:9];
  wire pick_end_valid = end_valid[pick_reg];
  wire [8:0] to_end = pick_end - pick_read;
  wire [8:0] to_snap = pick_snap - pick_read;
  wire use_end = pick_end_valid && (to_end <= to_snap);

  wire [8:0] measured = use_end ? to_end : to_snap;

  // segment length limited by the room left, a short segment fills the frame
  wire room_short = {{(FW - 9) {1'b0}}, dist_reg} > room_reg;
  wire [8:0] take_len = room_short ? room_reg[8:0] : dist_reg;
  wire take_last = can_last_reg && !room_short;
  wire [FW-1:0] record_bytes = room_short ? space_reg : {{(FW - 10) {1'b0}}, dist_record_reg};
  wire [8:0] take_read_pos = pick_read + take_len;

  wire [FW-1:0] header_bytes = frame_vlan_reg ? 26 : 22;
  wire [FW-1:0] cap_for_frame = (frame_max_reg - header_bytes) & ~{{(FW - 2) {1'b0}}, 2'b11};
  wire [FW-1:0] cfg_header_bytes = cfg_vlan_en ? 26 : 22;

  always @* begin
    state_next = state_reg;
    read_pos_next = read_pos_reg;
    snap_next = snap_reg;
    open_next = open_reg;
    space_next = space_reg;
    room_next = room_reg;
    payload_cap_next = payload_cap_reg;
    count_next = count_reg;
    frame_vlan_next = frame_vlan_reg;
    frame_max_next = frame_max_reg;
    sequence_next = sequence_reg;
    restart_next = restart_reg;
    session_next = session_reg;
    frame_session_next = frame_session_reg;
    build_age_next = (build_age_reg == {AW{1'b1}}) ? build_age_reg : build_age_reg + 1'b1;
    outstanding_next = outstanding_reg;
    pick_next = pick_reg;
    dist_next = dist_reg;
    dist_record_next = dist_record_reg;
    can_last_next = can_last_reg;
    eep_next = eep_reg;
    tc_wait_next = tc_wait_reg;
    tc_value_next = tc_value_reg;
    tc_flags_next = tc_flags_reg;
    total_next = total_reg + {{(TOTAL_W - 6) {1'b0}}, staged_sum_reg};
    end_pop = {SOURCES{1'b0}};
    flush = 1'b0;
    frame_start = 1'b0;
    frame_keep = 1'b0;
    seg_push = 1'b0;
    seg_push_data = {SEG_W{1'b0}};

    // flush timers
    for (s = 0; s < SOURCES; s = s + 1) begin
      if ((write_pos[9*s+:9] == read_pos_reg[9*s+:9]) && !end_valid[s]) begin
        age_next[AW*s+:AW] = {AW{1'b0}};
      end else if (age_reg[AW*s+:AW] != {AW{1'b1}}) begin
        age_next[AW*s+:AW] = age_reg[AW*s+:AW] + 1'b1;
      end else begin
        age_next[AW*s+:AW] = age_reg[AW*s+:AW];
      end
    end

    if (frame_done) begin
      outstanding_next = outstanding_next - 1'b1;
    end

    case (state_reg)
      ST_IDLE: begin
        if (running && trigger_reg && (outstanding_reg != FRAMES)) begin
          flush = 1'b1;
          frame_start = 1'b1;
          outstanding_next = outstanding_next + 1'b1;
          frame_vlan_next = cfg_vlan_en;
          frame_max_next = cfg_max_frame;
          state_next = ST_FLUSH;
        end
      end
      ST_FLUSH: begin
        if (!(|flush_busy)) begin
          state_next = ST_SNAP;
        end
      end
      ST_SNAP: begin
        snap_next = committed;
        build_age_next = {AW{1'b0}};
        space_next = cap_for_frame;
        room_next = cap_for_frame - 4;
        payload_cap_next = cap_for_frame;
        count_next = 9'd0;
        if (seg_can_push) begin
          state_next = ST_SELECT;
          if (tc_wait_reg) begin
            seg_push = 1'b1;
            seg_push_data = {{(SEG_W - 40) {1'b0}}, SEG_TCODE, 30'd0, tc_flags_reg, tc_value_reg};
            tc_wait_next = 1'b0;
            space_next = cap_for_frame - 4;
            room_next = cap_for_frame - 8;
            count_next = 9'd1;
          end
        end
      end
      ST_SELECT: begin
        if (space_low || !(|eligible)) begin
          state_next = ST_END;
        end else if (seg_can_push) begin
          pick_next  = grant_index;
          state_next = ST_MEASURE;
        end
      end
      ST_MEASURE: begin
        dist_next = measured;
        dist_record_next = {1'b0, measured + 9'd7} & 10'h3fc;
        can_last_next = use_end;
        eep_next = end_eep[pick_reg];
        state_next = ST_TAKE;
      end
      ST_TAKE: begin
        seg_push = 1'b1;
        seg_push_data = {
          {(SEG_W - 40) {1'b0}},
          SEG_DATA,
          pick_reg,
          pick_read[7:0],
          take_len,
          !open_reg[pick_reg],
          take_last,
          take_last && eep_reg,
          13'd0
        };
        read_pos_next[9*pick_reg+:9] = take_read_pos;
        open_next[pick_reg] = !take_last;
        end_pop[pick_reg] = take_last;
        space_next = space_reg - record_bytes;
        room_next = room_reg - record_bytes;
        count_next = count_reg + 1'b1;
        total_next = total_next - {{(TOTAL_W - 9) {1'b0}}, take_len};
        // bytes left behind arrived after the snapshot
        if (take_read_pos == pick_snap) begin
          age_next[AW*pick_reg+:AW] = build_age_reg;
        end
        state_next = ST_SELECT;
      end
      ST_END: begin
        if (count_reg == 9'd0) begin
          outstanding_next = outstanding_next - 1'b1;
          state_next = ST_IDLE;
        end else if (seg_can_push) begin
          seg_push = 1'b1;
          frame_keep = 1'b1;
          seg_push_data = {
            frame_session_reg,
            SEG_END,
            restart_reg,
            count_reg,
            payload_cap_reg - space_reg,
            frame_vlan_reg,
            sequence_reg
          };
          sequence_next = sequence_reg + 1'b1;
          restart_next = 1'b0;
          state_next = ST_IDLE;
        end
      end
      default: state_next = ST_IDLE;
    endcase

    // a newer time-code replaces the waiting one
    if (tc_valid) begin
      tc_wait_next  = 1'b1;
      tc_value_next = tc_value;
      tc_flags_next = tc_flags;
    end
    if (!running) begin
      tc_wait_next = 1'b0;
    end

    // a write in the start cycle is the base of the new session
    if (session_write) begin
      session_next = session_value;
    end
    if (start) begin
      sequence_next = 16'd0;
      restart_next = 1'b1;
      session_next = session_next + 16'd1;
      frame_session_next = session_next;
    end

    if (clear) begin
      read_pos_next = {9 * SOURCES{1'b0}};
      snap_next = {9 * SOURCES{1'b0}};
      open_next = {SOURCES{1'b0}};
      age_next = {AW * SOURCES{1'b0}};
      total_next = {TOTAL_W{1'b0}};
    end
  end

  // staged byte count, one cycle late
  reg [5:0] staged_sum;
  always @* begin
    staged_sum = 6'd0;
    for (s = 0; s < SOURCES; s = s + 1) begin
      staged_sum = staged_sum + {5'd0, staged[s]};
    end
  end

  reg [SOURCES-1:0] half_next;
  reg [SOURCES-1:0] old_next;
  reg [8:0] staged_bytes;
  always @* begin
    for (s = 0; s < SOURCES; s = s + 1) begin
      staged_bytes = write_pos[9*s+:9] - read_pos_reg[9*s+:9];
      half_next[s] = staged_bytes > 9'd128;
      old_next[s]  = age_reg[AW*s+:AW] >= cfg_flush_timeout;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      read_pos_reg <= {9 * SOURCES{1'b0}};
      snap_reg <= {9 * SOURCES{1'b0}};
      open_reg <= {SOURCES{1'b0}};
      age_reg <= {AW * SOURCES{1'b0}};
      space_reg <= {FW{1'b0}};
      room_reg <= {FW{1'b0}};
      payload_cap_reg <= {FW{1'b0}};
      count_reg <= 9'd0;
      frame_vlan_reg <= 1'b0;
      frame_max_reg <= {FW{1'b0}};
      sequence_reg <= 16'd0;
      restart_reg <= 1'b1;
      session_reg <= 16'd0;
      frame_session_reg <= 16'd0;
      build_age_reg <= {AW{1'b0}};
      outstanding_reg <= 3'd0;
      pick_reg <= {SRC_W{1'b0}};
      dist_reg <= 9'd0;
      dist_record_reg <= 10'd0;
      can_last_reg <= 1'b0;
      eep_reg <= 1'b0;
      tc_wait_reg <= 1'b0;
      tc_value_reg <= {`SYW_TC_VALUE_W{1'b0}};
      tc_flags_reg <= {`SYW_TC_FLAGS_W{1'b0}};
      total_reg <= {TOTAL_W{1'b0}};
      staged_sum_reg <= 6'd0;
      fill_cap_reg <= {FW{1'b0}};
      fill_reg <= 1'b0;
      half_reg <= {SOURCES{1'b0}};
      old_reg <= {SOURCES{1'b0}};
      trigger_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      read_pos_reg <= read_pos_next;
      snap_reg <= snap_next;
      open_reg <= open_next;
      age_reg <= age_next;
      space_reg <= space_next;
      room_reg <= room_next;
      payload_cap_reg <= payload_cap_next;
      count_reg <= count_next;
      frame_vlan_reg <= frame_vlan_next;
      frame_max_reg <= frame_max_next;
      sequence_reg <= sequence_next;
      restart_reg <= restart_next;
      session_reg <= session_next;
      frame_session_reg <= frame_session_next;
      build_age_reg <= build_age_next;
      outstanding_reg <= outstanding_next;
      pick_reg <= pick_next;
      dist_reg <= dist_next;
      dist_record_reg <= dist_record_next;
      can_last_reg <= can_last_next;
      eep_reg <= eep_next;
      tc_wait_reg <= tc_wait_next;
      tc_value_reg <= tc_value_next;
      tc_flags_reg <= tc_flags_next;
      total_reg <= total_next;
      staged_sum_reg <= clear ? 6'd0 : staged_sum;
      fill_cap_reg <= (cfg_max_frame - cfg_header_bytes) & ~{{(FW - 2) {1'b0}}, 2'b11};
      fill_reg <= total_reg >= {{(TOTAL_W - FW) {1'b0}}, fill_cap_reg};
      half_reg <= half_next;
      old_reg <= old_next;
      trigger_reg <= fill_reg || (|half_reg) || (|old_reg) || tc_wait_reg;
    end
  end

  assign idle = (state_reg == ST_IDLE) && (seg_count == 3'd0);
  assign frame_sequence = sequence_reg;
  assign session = session_reg;

endmodule
