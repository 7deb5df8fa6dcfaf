`include "syw_defs.vh"

module syw_tun_rx_write #(
    parameter N_LINKS = 24,
    parameter DESC_W  = 62
) (
    input wire clk,
    input wire rst_n,

    input  wire        s_item_valid,
    input  wire [ 2:0] s_item_kind,
    input  wire [31:0] s_item_data,
    output wire        s_item_ready,

    input  wire               s_route_valid,
    input  wire               s_route_spill,
    input  wire               s_route_table,
    input  wire [        4:0] s_route_queue,
    input  wire               s_route_delete,
    input  wire               s_route_multi,
    input  wire [N_LINKS+1:0] s_route_mask,
    output wire               s_route_ready,

    input wire [`SYW_QLIMIT_W*(N_LINKS+2)-1:0] cfg_queue_limit,
    input wire [                  N_LINKS+1:0] cfg_allowed,

    // cells
    input  wire [`SYW_TUN_CELL_W-1:0] take_cell0,
    input  wire [`SYW_TUN_CELL_W-1:0] take_cell1,
    input  wire [                2:0] take_avail,
    output reg  [                1:0] take_count,
    output wire                       cells_rollback,
    input  wire [  `SYW_TUN_CELL_W:0] free_total,

    // cell data and descriptors
    output reg                       data_we,
    output reg [  `SYW_TUN_CELL_W:0] data_waddr,
    output reg [              255:0] data_wdata,
    output reg                       desc_we,
    output reg [`SYW_TUN_CELL_W-1:0] desc_waddr,
    output reg [         DESC_W-1:0] desc_wdata,

    // frame items and single-entry updates for the state
    output reg         frame_valid,
    output wire [15:0] frame_sequence,
    output wire [15:0] frame_session,
    output wire        frame_restart,
    output reg         frame_off,
    output reg         frame_commit,
    output reg         frame_rollback,
    output reg         tc_write,
    output wire [ 7:0] tc_code,
    output reg  [ 6:0] pend_inc,

    output reg                       ctx_we,
    output reg [                4:0] ctx_widx,
    output reg [                1:0] ctx_wstate,
    output reg [`SYW_TUN_CELL_W-1:0] ctx_wres,
    output reg [                4:0] ctx_wqueue,
    output reg                       q_res_we,
    output reg [                4:0] q_widx,
    output reg [`SYW_TUN_CELL_W-1:0] q_wres,
    output reg                       q_add_we,
    output reg [                4:0] q_add_idx,
    output reg [                2:0] q_add,

    input wire                       init_take,
    input wire                       running,
    input wire                       sweep_close,
    input wire [`SYW_TUN_CELL_W-1:0] sweep_cell,
    input wire [                4:0] sweep_source,

    // working state
    input wire [              2*(N_LINKS+1)-1:0] ctx_state_w,
    input wire [`SYW_TUN_CELL_W*(N_LINKS+1)-1:0] ctx_res_w,
    input wire [              5*(N_LINKS+1)-1:0] ctx_queue_w,
    input wire [`SYW_TUN_CELL_W*(N_LINKS+2)-1:0] q_res_w,
    input wire [  `SYW_QLIMIT_W*(N_LINKS+2)-1:0] q_count_w
);

  localparam N_SRC = N_LINKS + 1;
  localparam N_Q = N_LINKS + 2;
  localparam CW = `SYW_TUN_CELL_W;
  localparam LW = `SYW_QLIMIT_W;

  localparam [2:0] ITEM_FRAME = 3'd0;
  localparam [2:0] ITEM_RECORD = 3'd1;
  localparam [2:0] ITEM_DATA = 3'd2;
  localparam [2:0] ITEM_COMMIT = 3'd3;
  localparam [2:0] ITEM_ROLLBACK = 3'd4;
  localparam [2:0] ITEM_OFF = 3'd5;
  localparam [2:0] ITEM_RESTART = 3'd6;

  localparam [1:0] CTX_IDLE = 2'd0;
  localparam [1:0] CTX_OPEN = 2'd1;
  localparam [1:0] CTX_DROP = 2'd2;

  localparam [1:0] REC_NONE = 2'd0;
  localparam [1:0] REC_ROUTE = 2'd1;
  localparam [1:0] REC_STORE = 2'd2;
  localparam [1:0] REC_SKIP = 2'd3;

  localparam N_EV = 7;
  localparam EV_ORPHAN = 1;
  localparam EV_QDROP = 2;
  localparam EV_NOCELL = 3;
  localparam EV_EEP = 4;
  localparam EV_SPILL = 5;
  localparam EV_SPILL_TABLE = 6;

  // record in progress
  reg [1:0] rec_mode_reg;
  reg [1:0] rec_mode_next;
  reg [4:0] rec_src_reg;
  reg [4:0] rec_src_next;
  reg rec_last_reg;
  reg rec_last_next;
  reg rec_eep_reg;
  reg rec_eep_next;
  reg [6:0] rec_units_reg;
  reg [6:0] rec_units_next;
  reg [5:0] rec_unit_reg;
  reg [5:0] rec_unit_next;
  reg [8:0] rec_bytes_reg;
  reg [8:0] rec_bytes_next;
  reg [2:0] rec_cells_reg;
  reg [2:0] rec_cells_next;
  reg [CW-1:0] rec_cell_reg;
  reg [CW-1:0] rec_cell_next;
  reg [CW-1:0] rec_res_reg;
  reg [CW-1:0] rec_res_next;
  reg [CW-1:0] rec_next_pkt_reg;
  reg [CW-1:0] rec_next_pkt_next;
  reg rec_head_reg;
  reg rec_head_next;
  reg rec_skip_reg;
  reg rec_skip_next;
  reg [4:0] rec_queue_reg;
  reg [4:0] rec_queue_next;
  reg rec_multi_reg;
  reg rec_multi_next;
  reg [N_Q-1:0] rec_mask_reg;
  reg [N_Q-1:0] rec_mask_next;
  reg [223:0] word_reg;
  reg [223:0] word_next;

  reg consume;
  reg route_pop;

  // item fields
  wire [31:0] header = s_item_data;
  wire [4:0] hdr_src = header[29:25];
  wire [4:0] hdr_idx = hdr_src - 5'd1;
  wire hdr_first = header[24];
  wire hdr_last = header[23];
  wire hdr_eep = header[22];
  wire [8:0] hdr_len = header[8:0];
  wire [6:0] hdr_units = hdr_len[8:2] + {6'd0, hdr_len[1:0] != 2'b00};
  wire [2:0] hdr_cells = hdr_len[8:6] + {2'd0, hdr_len[5:0] != 6'd0};

  wire [1:0] src_state = ctx_state_w[2*hdr_idx+:2];
  wire [CW-1:0] src_res = ctx_res_w[CW*hdr_idx+:CW];
  wire [4:0] src_queue = ctx_queue_w[5*hdr_idx+:5];
  wire [4:0] src_qidx = src_queue - 5'd1;

  // route of a first segment
  wire [7:0] address = s_item_data[7:0];
  wire logical = address >= `SYW_ADDR_LOGICAL_FIRST;
  wire [4:0] route_queue = logical ? s_route_queue : address[4:0];
  wire [4:0] route_qidx = route_queue - 5'd1;
  wire [N_Q-1:0] path_mask = {{(N_Q - 1) {1'b0}}, 1'b1} << route_qidx;
  wire path_spill = address == 8'd0 || address > N_SRC[7:0] || (path_mask & cfg_allowed) == {N_Q{1'b0}};
  wire route_spill = logical ? s_route_spill : path_spill;
  wire route_skip = logical ? s_route_delete : 1'b1;
  wire route_multi = logical && s_route_multi;
  wire [N_Q-1:0] route_mask = logical ? s_route_mask : path_mask;

  wire [LW-1:0] limit_src = cfg_queue_limit[LW*src_qidx+:LW];
  wire [3:0] need_first = {1'b0, rec_cells_reg} + {3'd0, !rec_last_reg};
  wire [3:0] need_next = {1'b0, hdr_cells} - 4'd1 + {3'd0, !hdr_last};

  // The limit is checked for every queue and the result picked by the route,
  // so the route decode does not wait on the count mux and the adder.
  wire [N_Q-1:0] full_queue;
  genvar g;
  generate
    for (g = 0; g < N_Q; g = g + 1) begin : g_full
      assign full_queue[g] = {1'b0, q_count_w[LW*g+:LW]} + {{(LW - 3) {1'b0}}, need_first} >
          {1'b0, cfg_queue_limit[LW*g+:LW]};
    end
  endgenerate

  wire full_route = full_queue[route_qidx];

  wire [LW-1:0] count_src = q_count_w[LW*src_qidx+:LW];
  wire full_src = {1'b0, count_src} + {{(LW - 3) {1'b0}}, need_next} > {1'b0, limit_src};
  wire short_route = free_total < {{(CW - 3) {1'b0}}, need_first};
  wire short_src = free_total < {{(CW - 3) {1'b0}}, need_next};

  // descriptor fields
  function [DESC_W-1:0] descriptor;
    input [6:0] count;
    input end_flag;
    input eep;
    input skip;
    input [CW-1:0] next;
    input [CW-1:0] next_pkt;
    input [4:0] src;
    input multi;
    input [N_Q-1:0] mask;
    begin
      descriptor = {mask, multi, src, next_pkt, next, skip, eep, end_flag, count};
    end
  endfunction

  wire [255:0] word_full = {s_item_data, word_reg};

  assign s_item_ready = consume;
  assign s_route_ready = route_pop;
  assign cells_rollback = frame_rollback;
  assign frame_sequence = s_item_data[15:0];
  assign frame_session = s_item_data[31:16];
  assign frame_restart = s_item_kind == ITEM_RESTART;
  assign tc_code = header[7:0];

  // store one unit of a record that is kept
  task store_unit;
    begin
      rec_unit_next = rec_unit_reg + 6'd1;
      rec_units_next = rec_units_reg - 7'd1;
      word_next = word_full[223:0];
      if (rec_unit_reg[2:0] == 3'd0) begin
        word_next = {192'd0, s_item_data};
      end else begin
        word_next[32*rec_unit_reg[2:0]+:32] = s_item_data;
      end
      if (rec_units_reg == 7'd1 || rec_unit_reg[2:0] == 3'd7 && (!rec_unit_reg[3] || take_avail != 3'd0)) begin
        data_we = 1'b1;
        data_waddr = {rec_cell_next, rec_unit_reg[3]};
        data_wdata = word_full;
        data_wdata[32*rec_unit_reg[2:0]+:32] = s_item_data;
      end
      if (rec_units_reg == 7'd1) begin
        desc_we = 1'b1;
        desc_waddr = rec_cell_next;
        desc_wdata = descriptor(
            rec_bytes_next[6:0],
            rec_last_next,
            rec_last_next && rec_eep_next,
            rec_skip_next && rec_head_next,
            rec_res_next,
            rec_next_pkt_next,
            rec_src_next,
            rec_multi_next,
            rec_mask_next
        );
        ctx_we = 1'b1;
        ctx_widx = rec_src_next - 5'd1;
        ctx_wstate = rec_last_next ? CTX_IDLE : CTX_OPEN;
        ctx_wres = rec_res_next;
        ctx_wqueue = rec_queue_next;
        rec_mode_next = REC_NONE;
      end else if (rec_unit_reg[3:0] == 4'd15) begin
        // the cell is full and the record goes on in a new cell
        if (take_avail == 3'd0) begin
          consume = 1'b0;
        end else begin
          take_count = take_count + 2'd1;
          desc_we = 1'b1;
          desc_waddr = rec_cell_next;
          desc_wdata = descriptor(
              7'd64,
              1'b0,
              1'b0,
              rec_skip_next && rec_head_next,
              take_cell0,
              rec_next_pkt_next,
              rec_src_next,
              rec_multi_next,
              rec_mask_next
          );
          rec_cell_next = take_cell0;
          rec_head_next = 1'b0;
          rec_bytes_next = rec_bytes_next - 9'd64;
        end
      end
    end
  endtask

  always @(*) begin
    rec_mode_next = rec_mode_reg;
    rec_src_next = rec_src_reg;
    rec_last_next = rec_last_reg;
    rec_eep_next = rec_eep_reg;
    rec_units_next = rec_units_reg;
    rec_unit_next = rec_unit_reg;
    rec_bytes_next = rec_bytes_reg;
    rec_cells_next = rec_cells_reg;
    rec_cell_next = rec_cell_reg;
    rec_res_next = rec_res_reg;
    rec_next_pkt_next = rec_next_pkt_reg;
    rec_head_next = rec_head_reg;
    rec_skip_next = rec_skip_reg;
    rec_queue_next = rec_queue_reg;
    rec_multi_next = rec_multi_reg;
    rec_mask_next = rec_mask_reg;
    word_next = word_reg;
    take_count = 2'd0;
    data_we = 1'b0;
    data_waddr = {(CW + 1) {1'b0}};
    data_wdata = 256'd0;
    desc_we = 1'b0;
    desc_waddr = {CW{1'b0}};
    desc_wdata = {DESC_W{1'b0}};
    ctx_we = 1'b0;
    ctx_widx = 5'd0;
    ctx_wstate = CTX_IDLE;
    ctx_wres = {CW{1'b0}};
    ctx_wqueue = 5'd0;
    q_res_we = 1'b0;
    q_widx = 5'd0;
    q_wres = {CW{1'b0}};
    q_add_we = 1'b0;
    q_add_idx = 5'd0;
    q_add = 3'd0;
    pend_inc = {N_EV{1'b0}};
    consume = 1'b0;
    frame_valid = 1'b0;
    frame_off = 1'b0;
    frame_commit = 1'b0;
    frame_rollback = 1'b0;
    tc_write = 1'b0;
    route_pop = 1'b0;

    if (!running) begin
      take_count = {1'b0, init_take};
      if (sweep_close) begin
        // the sweep closes an open packet with an EEP in its reserved cell
        desc_we = 1'b1;
        desc_waddr = sweep_cell;
        desc_wdata = descriptor(7'd0, 1'b1, 1'b1, 1'b0, {CW{1'b0}}, {CW{1'b0}}, sweep_source, 1'b0,
                                {N_Q{1'b0}});
      end
    end else begin
      if (s_item_valid) begin
        consume = 1'b1;
        case (s_item_kind)
          ITEM_FRAME, ITEM_RESTART: begin
            frame_valid = 1'b1;
          end

          ITEM_RECORD: begin
            rec_units_next = 7'd0;
            rec_mode_next  = REC_NONE;
            if (header[31:30] == `SYW_REC_TCODE) begin
              tc_write = 1'b1;
            end else begin
              rec_src_next   = hdr_src;
              rec_last_next  = hdr_last;
              rec_eep_next   = hdr_eep;
              rec_units_next = hdr_units;
              rec_unit_next  = 6'd0;
              rec_bytes_next = hdr_len;
              rec_cells_next = hdr_cells;
              rec_mode_next  = hdr_units == 7'd0 ? REC_NONE : REC_SKIP;
              if (hdr_first) begin
                // a first segment ends the open packet of its source
                if (src_state == CTX_OPEN) begin
                  desc_we = 1'b1;
                  desc_waddr = src_res;
                  desc_wdata = descriptor(7'd0, 1'b1, 1'b1, 1'b0, {CW{1'b0}}, {CW{1'b0}}, hdr_src,
                                          1'b0, {N_Q{1'b0}});
                  pend_inc[EV_EEP] = 1'b1;
                end
                ctx_we = 1'b1;
                ctx_widx = hdr_idx;
                ctx_wstate = CTX_IDLE;
                if (hdr_units != 7'd0) begin
                  rec_mode_next = REC_ROUTE;
                end
              end else begin
                case (src_state)
                  CTX_OPEN: begin
                    if (hdr_units == 7'd0) begin
                      if (hdr_last) begin
                        desc_we = 1'b1;
                        desc_waddr = src_res;
                        desc_wdata = descriptor(
                          7'd0,
                          1'b1,
                          hdr_eep,
                          1'b0,
                          {CW{1'b0}},
                          {CW{1'b0}},
                          hdr_src,
                          1'b0,
                          {N_Q{1'b0}}
                        );
                        ctx_we = 1'b1;
                        ctx_widx = hdr_idx;
                        ctx_wstate = CTX_IDLE;
                      end
                    end else if (full_src || short_src) begin
                      // a later segment that does not fit ends its packet
                      desc_we = 1'b1;
                      desc_waddr = src_res;
                      desc_wdata = descriptor(7'd0, 1'b1, 1'b1, 1'b0, {CW{1'b0}}, {CW{1'b0}},
                                              hdr_src, 1'b0, {N_Q{1'b0}});
                      pend_inc[EV_EEP] = 1'b1;
                      ctx_we = 1'b1;
                      ctx_widx = hdr_idx;
                      ctx_wstate = hdr_last ? CTX_IDLE : CTX_DROP;
                    end else if (!hdr_last && take_avail == 3'd0) begin
                      consume = 1'b0;
                    end else begin
                      rec_mode_next = REC_STORE;
                      rec_cell_next = src_res;
                      rec_head_next = 1'b0;
                      rec_skip_next = 1'b0;
                      rec_queue_next = src_queue;
                      rec_multi_next = 1'b0;
                      rec_mask_next = {N_Q{1'b0}};
                      rec_res_next = take_cell0;
                      take_count = hdr_last ? 2'd0 : 2'd1;
                      q_add_we = 1'b1;
                      q_add_idx = src_qidx;
                      q_add = need_next[2:0];
                    end
                  end
                  CTX_DROP: begin
                    if (hdr_last) begin
                      ctx_we = 1'b1;
                      ctx_widx = hdr_idx;
                      ctx_wstate = CTX_IDLE;
                    end
                  end
                  default: begin
                    pend_inc[EV_ORPHAN] = 1'b1;
                  end
                endcase
              end
            end
          end

          ITEM_DATA: begin
            case (rec_mode_reg)
              REC_ROUTE: begin
                if (logical && !s_route_valid) begin
                  consume = 1'b0;
                end else begin
                  route_pop = logical;
                  rec_mode_next = REC_SKIP;
                  if (route_spill || full_route || short_route) begin
                    if (route_spill && logical && s_route_table) begin
                      pend_inc[EV_SPILL_TABLE] = 1'b1;
                    end else if (route_spill) begin
                      pend_inc[EV_SPILL] = 1'b1;
                    end else if (full_route) begin
                      pend_inc[EV_QDROP] = 1'b1;
                    end else begin
                      pend_inc[EV_NOCELL] = 1'b1;
                    end
                    ctx_we = 1'b1;
                    ctx_widx = rec_src_reg - 5'd1;
                    ctx_wstate = rec_last_reg ? CTX_IDLE : CTX_DROP;
                    rec_units_next = rec_units_reg - 7'd1;
                    if (rec_units_reg == 7'd1) begin
                      rec_mode_next = REC_NONE;
                    end
                  end else if (take_avail < {2'd0, !rec_last_reg} + 3'd1) begin
                    consume   = 1'b0;
                    route_pop = 1'b0;
                  end else begin
                    // the queue's reserved cell becomes the head, a new one is reserved
                    take_count = rec_last_reg ? 2'd1 : 2'd2;
                    q_res_we = 1'b1;
                    q_widx = route_qidx;
                    q_wres = take_cell0;
                    q_add_we = 1'b1;
                    q_add_idx = route_qidx;
                    q_add = need_first[2:0];
                    rec_mode_next = REC_STORE;
                    rec_cell_next = q_res_w[CW*route_qidx+:CW];
                    rec_next_pkt_next = take_cell0;
                    rec_res_next = take_cell1;
                    rec_head_next = 1'b1;
                    rec_skip_next = route_skip;
                    rec_queue_next = route_queue;
                    rec_multi_next = route_multi;
                    rec_mask_next = route_mask;
                    store_unit;
                  end
                end
              end
              REC_STORE: begin
                store_unit;
              end
              default: begin
                rec_units_next = rec_units_reg - 7'd1;
                if (rec_units_reg == 7'd1) begin
                  rec_mode_next = REC_NONE;
                end
              end
            endcase
          end

          ITEM_COMMIT: begin
            frame_commit = 1'b1;
          end

          ITEM_ROLLBACK: begin
            frame_rollback = 1'b1;
            rec_mode_next  = REC_NONE;
          end

          ITEM_OFF: begin
            frame_off = 1'b1;
          end

          default: begin
          end
        endcase

        if (!consume) begin
          // a stalled item changes nothing
          rec_mode_next = rec_mode_reg;
          rec_units_next = rec_units_reg;
          rec_unit_next = rec_unit_reg;
          rec_src_next = rec_src_reg;
          rec_last_next = rec_last_reg;
          rec_eep_next = rec_eep_reg;
          rec_bytes_next = rec_bytes_reg;
          rec_cells_next = rec_cells_reg;
          rec_cell_next = rec_cell_reg;
          rec_res_next = rec_res_reg;
          rec_next_pkt_next = rec_next_pkt_reg;
          rec_head_next = rec_head_reg;
          rec_skip_next = rec_skip_reg;
          rec_queue_next = rec_queue_reg;
          rec_multi_next = rec_multi_reg;
          rec_mask_next = rec_mask_reg;
          word_next = word_reg;
          take_count = 2'd0;
          // The cell write is left out, store_unit does not raise it for an
          // item that stalls. This keeps the record decode off the ram address.
          desc_we = 1'b0;
          ctx_we = 1'b0;
          q_res_we = 1'b0;
          q_add_we = 1'b0;
          pend_inc = {N_EV{1'b0}};
          route_pop = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_mode_reg  <= REC_NONE;
      rec_units_reg <= 7'd0;
      rec_unit_reg  <= 6'd0;
    end else begin
      rec_mode_reg  <= rec_mode_next;
      rec_units_reg <= rec_units_next;
      rec_unit_reg  <= rec_unit_next;
    end
  end

  always @(posedge clk) begin
    rec_src_reg <= rec_src_next;
    rec_last_reg <= rec_last_next;
    rec_eep_reg <= rec_eep_next;
    rec_bytes_reg <= rec_bytes_next;
    rec_cells_reg <= rec_cells_next;
    rec_cell_reg <= rec_cell_next;
    rec_res_reg <= rec_res_next;
    rec_next_pkt_reg <= rec_next_pkt_next;
    rec_head_reg <= rec_head_next;
    rec_skip_reg <= rec_skip_next;
    rec_queue_reg <= rec_queue_next;
    rec_multi_reg <= rec_multi_next;
    rec_mask_reg <= rec_mask_next;
    word_reg <= word_next;
  end

endmodule
