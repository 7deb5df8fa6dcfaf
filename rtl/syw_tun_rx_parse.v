`include "syw_defs.vh"

module syw_tun_rx_parse #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    input  wire [`SYW_MAC_DATA_W-1:0] s_mac_tdata,
    input  wire [`SYW_MAC_KEEP_W-1:0] s_mac_tkeep,
    input  wire                       s_mac_tvalid,
    output wire                       s_mac_tready,
    input  wire                       s_mac_tlast,
    input  wire                       s_mac_tuser,

    input wire                       cfg_tunnel_en,
    input wire [`SYW_MAC_ADDR_W-1:0] cfg_mac_local,
    input wire                       cfg_vlan_en,
    input wire [     `SYW_VID_W-1:0] cfg_vlan_vid,
    input wire [               15:0] cfg_ethertype,
    input wire [               15:0] cfg_sync_ethertype,

    output wire                        lookup_valid,
    output wire [     `SYW_ADDR_W-1:0] lookup_addr,
    input  wire                        lookup_ready,
    input  wire                        resp_valid,
    input  wire [         N_LINKS+1:0] resp_mask,
    input  wire                        resp_delete,
    input  wire                        resp_multi,
    input  wire [`SYW_LK_STATUS_W-1:0] resp_status,

    // items for the writer
    output wire        m_item_valid,
    output wire [ 2:0] m_item_kind,
    output wire [31:0] m_item_data,
    input  wire        m_item_ready,

    // routes of logical addresses, in order of the lookups
    output wire               m_route_valid,
    output wire               m_route_spill,
    output wire               m_route_table,
    output wire [        4:0] m_route_queue,
    output wire               m_route_delete,
    output wire               m_route_multi,
    output wire [N_LINKS+1:0] m_route_mask,
    input  wire               m_route_ready,

    output wire ignored
);

  localparam [2:0] ITEM_FRAME = 3'd0;
  localparam [2:0] ITEM_RECORD = 3'd1;
  localparam [2:0] ITEM_DATA = 3'd2;
  localparam [2:0] ITEM_COMMIT = 3'd3;
  localparam [2:0] ITEM_ROLLBACK = 3'd4;
  localparam [2:0] ITEM_OFF = 3'd5;
  localparam [2:0] ITEM_RESTART = 3'd6;

  localparam N_PORTS = N_LINKS + 2;
  localparam ROUTE_W = 1 + 1 + 5 + 1 + 1 + N_PORTS;
  localparam BEAT_W = 1 + 1 + `SYW_MAC_KEEP_W + `SYW_MAC_DATA_W;
  localparam ITEM_W = 3 + 32;

  localparam [3:0] P_ETH = 4'd0;
  localparam [3:0] P_THDR0 = 4'd1;
  localparam [3:0] P_THDR1 = 4'd2;
  localparam [3:0] P_REC = 4'd3;
  localparam [3:0] P_DATA = 4'd4;
  localparam [3:0] P_PAD = 4'd5;
  localparam [3:0] P_SKIP = 4'd6;
  localparam [3:0] P_END = 4'd7;

  localparam [15:0] VLAN_TPID = 16'h8100;

  // input register
  // The MAC beat is registered before the FIFO RAM, because the macro's write
  // pins need more hold time than a port driven from outside can give.
  reg mac_valid_reg;
  reg [`SYW_MAC_DATA_W-1:0] mac_data_reg;
  reg [`SYW_MAC_KEEP_W-1:0] mac_keep_reg;
  reg mac_last_reg;
  reg mac_user_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mac_valid_reg <= 1'b0;
    end else begin
      mac_valid_reg <= s_mac_tvalid;
    end
    mac_data_reg <= s_mac_tdata;
    mac_keep_reg <= s_mac_tkeep;
    mac_last_reg <= s_mac_tlast;
    mac_user_reg <= s_mac_tuser;
  end

  // input fifo
  reg [6:0] in_count_reg;
  reg [5:0] in_wr_reg;
  reg [5:0] in_rd_reg;
  reg overflow_reg;
  wire in_take = mac_valid_reg;
  wire in_room = in_count_reg < 7'd64;
  wire in_write = in_take && in_room && (!overflow_reg || mac_last_reg);
  wire [BEAT_W-1:0] in_wdata = {
    mac_user_reg || overflow_reg, mac_last_reg, mac_keep_reg, mac_data_reg
  };
  wire [BEAT_W-1:0] in_rdata;
  wire in_read;

  assign s_mac_tready = rst_n;

  syw_ram_1r1w #(
      .WORDS (64),
      .WIDTH (BEAT_W),
      .ADDR_W(6)
  ) u_fifo_ram (
      .clk  (clk),
      .ren  (in_read),
      .raddr(in_rd_reg),
      .rdata(in_rdata),
      .wen  (in_write),
      .waddr(in_wr_reg),
      .wdata(in_wdata),
      .wmask({BEAT_W{1'b1}})
  );

  // two beat slots, so a beat is read while the previous one is split
  reg                        beat_valid_reg;
  reg                        next_valid_reg;
  reg                        beat_loading_reg;
  reg                        beat_first_reg;
  reg                        beat_phase_reg;
  reg  [               15:0] carry_bytes_reg;
  reg  [`SYW_MAC_DATA_W-1:0] beat_data_reg;
  reg  [`SYW_MAC_KEEP_W-1:0] beat_keep_reg;
  reg                        beat_last_reg;
  reg                        beat_bad_reg;
  reg  [         BEAT_W-1:0] next_beat_reg;

  // unit offered by the splitter
  wire                       unit_valid = beat_valid_reg;
  reg  [               31:0] unit_data;
  reg                        unit_present;
  reg                        unit_end;
  wire                       unit_first = beat_first_reg;
  wire                       unit_take;

  always @(*) begin
    if (beat_first_reg || beat_phase_reg) begin
      unit_data = beat_data_reg[47:16];
      unit_present = !beat_last_reg || beat_keep_reg[5];
      unit_end = beat_last_reg;
    end else begin
      unit_data = {beat_data_reg[15:0], carry_bytes_reg};
      unit_present = !beat_last_reg || beat_keep_reg[1];
      unit_end = 1'b0;
    end
  end

  wire beat_done = unit_take && (beat_first_reg || beat_phase_reg);
  wire [1:0] slots_used = {1'b0, beat_valid_reg} + {1'b0, next_valid_reg} + {1'b0, beat_loading_reg};
  assign in_read = (in_count_reg != 7'd0) && (slots_used - {1'b0, beat_done} < 2'd2);

  wire              load_now = beat_loading_reg || next_valid_reg;
  wire [BEAT_W-1:0] load_beat = next_valid_reg ? next_beat_reg : in_rdata;
  wire              load_current = load_now && (!beat_valid_reg || beat_done);

  always @(posedge clk) begin
    if (!rst_n) begin
      in_count_reg <= 7'd0;
      in_wr_reg <= 6'd0;
      in_rd_reg <= 6'd0;
      overflow_reg <= 1'b0;
      beat_valid_reg <= 1'b0;
      next_valid_reg <= 1'b0;
      beat_loading_reg <= 1'b0;
      beat_first_reg <= 1'b1;
      beat_phase_reg <= 1'b0;
      beat_last_reg <= 1'b0;
    end else begin
      in_count_reg <= in_count_reg + {6'd0, in_write} - {6'd0, in_read};
      if (in_write) begin
        in_wr_reg <= in_wr_reg + 6'd1;
      end
      if (in_read) begin
        in_rd_reg <= in_rd_reg + 6'd1;
      end
      if (in_take && !in_room) begin
        overflow_reg <= 1'b1;
      end else if (in_write && mac_last_reg) begin
        overflow_reg <= 1'b0;
      end

      beat_loading_reg <= in_read;
      if (load_current) begin
        beat_valid_reg <= 1'b1;
        beat_phase_reg <= 1'b0;
        beat_last_reg  <= load_beat[BEAT_W-2];
      end else if (beat_done) begin
        beat_valid_reg <= 1'b0;
      end else if (unit_take) begin
        beat_phase_reg <= 1'b1;
      end
      if (beat_done) begin
        beat_first_reg <= beat_last_reg;
      end
      if (beat_loading_reg && !load_current) begin
        next_valid_reg <= 1'b1;
      end else if (next_valid_reg && load_current) begin
        next_valid_reg <= beat_loading_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (load_current) begin
      beat_data_reg <= load_beat[`SYW_MAC_DATA_W-1:0];
      beat_keep_reg <= load_beat[`SYW_MAC_DATA_W+:`SYW_MAC_KEEP_W];
      beat_bad_reg  <= load_beat[BEAT_W-1];
    end
    if (beat_loading_reg && (next_valid_reg || !load_current)) begin
      next_beat_reg <= in_rdata;
    end
    if (beat_done) begin
      carry_bytes_reg <= beat_data_reg[63:48];
    end
  end

  // item queue
  localparam ITEMS = 8;
  reg [ITEM_W-1:0] item_reg[0:ITEMS-1];
  reg [2:0] item_rd_reg;
  reg [2:0] item_wr_reg;
  reg [3:0] item_count_reg;
  reg item_push;
  reg [2:0] item_kind;
  reg [31:0] item_data;
  wire item_pop = m_item_valid && m_item_ready;
  wire item_room = item_count_reg < ITEMS;

  // head entry
  // The entry at the read pointer is held in a register loaded with the next
  // cycle's head, so the writer starts at a flop and not at the read mux.
  reg [ITEM_W-1:0] item_head_reg;
  wire [2:0] item_rd_after = item_rd_reg + 3'd1;
  wire [ITEM_W-1:0] item_pushed = {item_kind, item_data};
  wire [ITEM_W-1:0] item_head_keep =
      (item_push && item_wr_reg == item_rd_reg) ? item_pushed : item_head_reg;
  wire [ITEM_W-1:0] item_head_advance =
      (item_push && item_wr_reg == item_rd_after) ? item_pushed : item_reg[item_rd_after];
  wire [ITEM_W-1:0] item_head_first =
      (item_push && item_wr_reg == 3'd0) ? item_pushed : item_reg[0];

  assign m_item_valid = item_count_reg != 4'd0;
  assign m_item_kind  = item_head_reg[ITEM_W-1:32];
  assign m_item_data  = item_head_reg[31:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      item_rd_reg <= 3'd0;
      item_wr_reg <= 3'd0;
      item_count_reg <= 4'd0;
    end else begin
      item_rd_reg <= item_rd_reg + {2'd0, item_pop};
      item_wr_reg <= item_wr_reg + {2'd0, item_push};
      item_count_reg <= item_count_reg + {3'd0, item_push} - {3'd0, item_pop};
    end
  end

  always @(posedge clk) begin
    if (item_push) begin
      item_reg[item_wr_reg] <= item_pushed;
    end
    if (!rst_n) begin
      item_head_reg <= item_head_first;
    end else if (item_pop) begin
      item_head_reg <= item_head_advance;
    end else begin
      item_head_reg <= item_head_keep;
    end
  end

  // route queue, filled two cycles after each accepted lookup
  localparam ROUTES = 4;
  reg [ROUTE_W-1:0] route_reg[0:ROUTES-1];
  reg [1:0] route_rd_reg;
  reg [1:0] route_wr_reg;
  reg [2:0] route_count_reg;
  reg [1:0] route_pending_reg;
  wire route_pop = m_route_valid && m_route_ready;
  wire lookup_take = lookup_valid && lookup_ready;
  wire route_room = route_count_reg + {1'b0, route_pending_reg} < ROUTES;

  wire [N_PORTS-1:0] resp_others = resp_mask & (resp_mask - 1'b1);
  reg [4:0] resp_port;
  reg [4:0] port_number;
  integer i;
  always @(*) begin
    resp_port   = 5'd0;
    port_number = N_PORTS[4:0];
    for (i = N_PORTS - 1; i >= 0; i = i - 1) begin
      if (resp_mask[i]) begin
        resp_port = port_number;
      end
      port_number = port_number - 5'd1;
    end
  end
  wire       resp_spill = (resp_status != `SYW_LK_OK) || (resp_mask == {N_PORTS{1'b0}}) || resp_mask[N_PORTS-1];
  wire       resp_table = resp_status == `SYW_LK_TABLE;
  wire [4:0] resp_queue = (resp_multi || resp_others != {N_PORTS{1'b0}}) ? N_PORTS[4:0] : resp_port;

  // head entry, held like the item queue's
  reg [ROUTE_W-1:0] route_head_reg;
  wire [1:0] route_rd_after = route_rd_reg + 2'd1;
  wire [ROUTE_W-1:0] route_pushed = {resp_table, resp_spill, resp_queue, resp_delete, resp_multi, resp_mask};
  wire [ROUTE_W-1:0] route_head_keep =
      (resp_valid && route_wr_reg == route_rd_reg) ? route_pushed : route_head_reg;
  wire [ROUTE_W-1:0] route_head_advance =
      (resp_valid && route_wr_reg == route_rd_after) ? route_pushed : route_reg[route_rd_after];
  wire [ROUTE_W-1:0] route_head_first =
      (resp_valid && route_wr_reg == 2'd0) ? route_pushed : route_reg[0];

  assign m_route_valid = route_count_reg != 3'd0;
  assign {m_route_table, m_route_spill, m_route_queue, m_route_delete, m_route_multi, m_route_mask} = route_head_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      route_rd_reg <= 2'd0;
      route_wr_reg <= 2'd0;
      route_count_reg <= 3'd0;
      route_pending_reg <= 2'd0;
    end else begin
      route_rd_reg <= route_rd_reg + {1'b0, route_pop};
      route_wr_reg <= route_wr_reg + {1'b0, resp_valid};
      route_count_reg <= route_count_reg + {2'd0, resp_valid} - {2'd0, route_pop};
      route_pending_reg <= route_pending_reg + {1'b0, lookup_take} - {1'b0, resp_valid};
    end
  end

  always @(posedge clk) begin
    if (resp_valid) begin
      route_reg[route_wr_reg] <= route_pushed;
    end
    if (!rst_n) begin
      route_head_reg <= route_head_first;
    end else if (route_pop) begin
      route_head_reg <= route_head_advance;
    end else begin
      route_head_reg <= route_head_keep;
    end
  end

  // parser
  reg  [ 3:0] state_reg;
  reg  [ 3:0] state_next;
  reg  [ 1:0] eth_pos_reg;
  reg  [ 1:0] eth_pos_next;
  reg         ignore_reg;
  reg         ignore_next;
  reg         sync_reg;
  reg         sync_next;
  reg         malformed_reg;
  reg         malformed_next;
  reg         bad_reg;
  reg         bad_next;
  reg  [15:0] records_reg;
  reg  [15:0] records_next;
  reg  [ 6:0] units_reg;
  reg  [ 6:0] units_next;
  reg         first_unit_reg;
  reg         first_unit_next;
  reg         first_segment_reg;
  reg         first_segment_next;
  reg  [15:0] sequence_reg;
  reg  [15:0] sequence_next;
  reg         restart_reg;
  reg         restart_next;
  reg         tcode_seen_reg;
  reg         tcode_seen_next;
  reg         tunnel_en_reg;
  reg         off_pending_reg;
  reg         off_pending_next;
  reg         ignored_reg;
  reg         ignored_next;
  reg         take;

  // registers that judge the frame, taken with its first unit
  reg                  frame_vlan_en_reg;
  reg [`SYW_VID_W-1:0] frame_vlan_vid_reg;
  reg [          15:0] frame_ethertype_reg;
  reg [          15:0] frame_sync_ethertype_reg;

  wire [ 7:0] b0 = unit_data[7:0];
  wire [ 7:0] b1 = unit_data[15:8];
  wire [ 7:0] b2 = unit_data[23:16];
  wire [ 7:0] b3 = unit_data[31:24];
  wire [31:0] header = {b0, b1, b2, b3};
  wire [10:0] rec_len = header[10:0];
  wire [ 4:0] rec_src = header[29:25];
  wire [ 6:0] rec_units = rec_len[8:2] + {6'd0, rec_len[1:0] != 2'b00};
  wire        rec_src_ok = (rec_src != 5'd0) && (rec_src <= N_LINKS + 1);
  wire [47:0] dst = {beat_data_reg[7:0], beat_data_reg[15:8], b0, b1, b2, b3};
  wire [15:0] type_field = {b2, b3};
  wire        vlan_ok = {b0[3:0], b1} == frame_vlan_vid_reg && type_field == frame_ethertype_reg;
  wire        type_ok = type_field == frame_ethertype_reg && type_field != VLAN_TPID;
  wire        type_sync = unit_present && type_field == frame_sync_ethertype_reg;

  assign lookup_addr = b0;
  assign lookup_valid = unit_valid && state_reg == P_DATA && first_unit_reg && first_segment_reg &&
      unit_present && b0 >= `SYW_ADDR_LOGICAL_FIRST && route_room && item_room;
  assign unit_take = take;
  assign ignored = ignored_reg;

  always @(*) begin
    state_next = state_reg;
    eth_pos_next = eth_pos_reg;
    ignore_next = ignore_reg;
    sync_next = sync_reg;
    malformed_next = malformed_reg;
    bad_next = bad_reg;
    records_next = records_reg;
    units_next = units_reg;
    first_unit_next = first_unit_reg;
    first_segment_next = first_segment_reg;
    sequence_next = sequence_reg;
    restart_next = restart_reg;
    tcode_seen_next = tcode_seen_reg;
    off_pending_next = off_pending_reg || (tunnel_en_reg && !cfg_tunnel_en);
    ignored_next = 1'b0;
    take = 1'b0;
    item_push = 1'b0;
    item_kind = ITEM_DATA;
    item_data = unit_data;

    if (state_reg == P_END) begin
      // verdict one cycle after the frame's last unit, a sync frame uncounted
      if (ignore_reg) begin
        ignored_next = !sync_reg;
        state_next   = P_ETH;
      end else if (item_room) begin
        item_push  = 1'b1;
        item_kind  = (bad_reg || malformed_reg) ? ITEM_ROLLBACK : ITEM_COMMIT;
        item_data  = 32'd0;
        state_next = P_ETH;
      end
    end else if (state_reg == P_ETH && eth_pos_reg == 2'd0 && unit_first && off_pending_reg) begin
      // tunnel turned off: every packet is closed between two frames
      if (item_room) begin
        item_push = 1'b1;
        item_kind = ITEM_OFF;
        item_data = 32'd0;
        off_pending_next = 1'b0;
      end
    end else if (unit_valid && item_room) begin
      take = 1'b1;
      case (state_reg)
        P_ETH: begin
          eth_pos_next = eth_pos_reg + 2'd1;
          case (eth_pos_reg)
            2'd0: begin
              ignore_next = !cfg_tunnel_en || dst != cfg_mac_local;
              sync_next = 1'b0;
              malformed_next = 1'b0;
              bad_next = 1'b0;
              tcode_seen_next = 1'b0;
            end
            2'd2: begin
              // A tagged frame is read up to byte 17 even when tags are off,
              // because a sync frame can sit behind any tag.
              if (type_sync) begin
                ignore_next = 1'b1;
                sync_next   = 1'b1;
                state_next  = P_SKIP;
              end else if (type_field == VLAN_TPID) begin
                ignore_next = ignore_reg || !frame_vlan_en_reg;
              end else if (frame_vlan_en_reg) begin
                ignore_next = 1'b1;
                state_next  = P_SKIP;
              end else if (ignore_reg || !type_ok) begin
                ignore_next = 1'b1;
                state_next  = P_SKIP;
              end else begin
                state_next = P_THDR0;
              end
            end
            2'd3: begin
              if (type_sync) begin
                ignore_next = 1'b1;
                sync_next   = 1'b1;
                state_next  = P_SKIP;
              end else if (ignore_reg || !vlan_ok) begin
                ignore_next = 1'b1;
                state_next  = P_SKIP;
              end else begin
                state_next = P_THDR0;
              end
            end
            default: begin
            end
          endcase
        end
        P_THDR0: begin
          if (!unit_present || b0 != `SYW_TUN_VERSION) begin
            malformed_next = 1'b1;
            state_next = P_SKIP;
          end else begin
            restart_next = b1[0];
            sequence_next = {b2, b3};
            state_next = P_THDR1;
          end
        end
        P_THDR1: begin
          records_next = {b0, b1};
          if (!unit_present) begin
            malformed_next = 1'b1;
            state_next = P_SKIP;
          end else begin
            // session number and sequence number
            item_push  = 1'b1;
            item_kind  = restart_reg ? ITEM_RESTART : ITEM_FRAME;
            item_data  = {b2, b3, sequence_reg};
            state_next = {b0, b1} == 16'd0 ? P_PAD : P_REC;
          end
        end
        P_REC: begin
          if (!unit_present) begin
            malformed_next = 1'b1;
            state_next = P_SKIP;
          end else if (header[31:30] == `SYW_REC_TCODE && tcode_seen_reg) begin
            // a frame carries at most one time-code record
            malformed_next = 1'b1;
            state_next = P_SKIP;
          end else if (header[31:30] == `SYW_REC_TCODE) begin
            tcode_seen_next = 1'b1;
            item_push = 1'b1;
            item_kind = ITEM_RECORD;
            item_data = header;
            records_next = records_reg - 16'd1;
            state_next = records_reg == 16'd1 ? P_PAD : P_REC;
          end else if (header[31:30] == `SYW_REC_DATA && rec_src_ok && rec_len <= 11'd256) begin
            item_push = 1'b1;
            item_kind = ITEM_RECORD;
            item_data = header;
            records_next = records_reg - 16'd1;
            units_next = rec_units;
            first_unit_next = 1'b1;
            first_segment_next = header[24];
            if (rec_units != 7'd0) begin
              state_next = P_DATA;
            end else begin
              state_next = records_reg == 16'd1 ? P_PAD : P_REC;
            end
          end else begin
            malformed_next = 1'b1;
            state_next = P_SKIP;
          end
        end
        P_DATA: begin
          if (!unit_present) begin
            malformed_next = 1'b1;
            state_next = P_SKIP;
          end else if (first_unit_reg && first_segment_reg && b0 >= `SYW_ADDR_LOGICAL_FIRST &&
                       !(route_room && lookup_ready)) begin
            take = 1'b0;
          end else begin
            item_push = 1'b1;
            item_kind = ITEM_DATA;
            item_data = unit_data;
            first_unit_next = 1'b0;
            units_next = units_reg - 7'd1;
            if (units_reg == 7'd1) begin
              state_next = records_reg == 16'd0 ? P_PAD : P_REC;
            end
          end
        end
        default: begin
        end
      endcase

      if (take && unit_end) begin
        // a frame that ends before its filter is decided is ignored
        bad_next = beat_bad_reg;
        if (state_next == P_ETH) begin
          ignore_next = 1'b1;
        end else if (state_next != P_PAD) begin
          malformed_next = 1'b1;
        end
        state_next   = P_END;
        eth_pos_next = 2'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= P_ETH;
      eth_pos_reg <= 2'd0;
      ignore_reg <= 1'b0;
      sync_reg <= 1'b0;
      malformed_reg <= 1'b0;
      bad_reg <= 1'b0;
      records_reg <= 16'd0;
      units_reg <= 7'd0;
      first_unit_reg <= 1'b0;
      first_segment_reg <= 1'b0;
      sequence_reg <= 16'd0;
      restart_reg <= 1'b0;
      tcode_seen_reg <= 1'b0;
      tunnel_en_reg <= 1'b0;
      off_pending_reg <= 1'b0;
      ignored_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      eth_pos_reg <= eth_pos_next;
      ignore_reg <= ignore_next;
      sync_reg <= sync_next;
      malformed_reg <= malformed_next;
      bad_reg <= bad_next;
      records_reg <= records_next;
      units_reg <= units_next;
      first_unit_reg <= first_unit_next;
      first_segment_reg <= first_segment_next;
      sequence_reg <= sequence_next;
      restart_reg <= restart_next;
      tcode_seen_reg <= tcode_seen_next;
      tunnel_en_reg <= cfg_tunnel_en;
      off_pending_reg <= off_pending_next;
      ignored_reg <= ignored_next;
    end
  end

  // The registers are loaded in every cycle that waits for a first unit, so
  // they keep the values of the cycle that takes it. TUNNEL_EN and MAC_LOCAL
  // are judged in that cycle and need no copy.
  always @(posedge clk) begin
    if (state_reg == P_ETH && eth_pos_reg == 2'd0) begin
      frame_vlan_en_reg <= cfg_vlan_en;
      frame_vlan_vid_reg <= cfg_vlan_vid;
      frame_ethertype_reg <= cfg_ethertype;
      frame_sync_ethertype_reg <= cfg_sync_ethertype;
    end
  end

endmodule
