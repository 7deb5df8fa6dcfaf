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
    input  wire [        4:0] s_route_queue,
    input  wire               s_route_delete,
    input  wire               s_route_multi,
    input  wire [N_LINKS+1:0] s_route_mask,
    output wire               s_route_ready,

    input wire [`SYW_QLIMIT_W*(N_LINKS+2)-1:0] cfg_queue_limit,

    // cells
    input  wire [`SYW_TUN_CELL_W-1:0] take_cell0,
    input  wire [`SYW_TUN_CELL_W-1:0] take_cell1,
    input  wire [                2:0] take_avail,
    output reg  [                1:0] take_count,
    output wire                       cells_commit,
    output wire                       cells_rollback,
    input  wire [  `SYW_TUN_CELL_W:0] free_total,

    // cell freed by the reader of a queue
    input wire       release_valid,
    input wire [4:0] release_queue,

    // cell data and descriptors
    output reg                       data_we,
    output reg [  `SYW_TUN_CELL_W:0] data_waddr,
    output reg [              255:0] data_wdata,
    output reg                       desc_we,
    output reg [`SYW_TUN_CELL_W-1:0] desc_waddr,
    output reg [         DESC_W-1:0] desc_wdata,

    // committed state for the readers
    output wire                                   init_done,
    output wire [                      N_LINKS:0] ctx_open,
    output wire [`SYW_TUN_CELL_W*(N_LINKS+1)-1:0] ctx_res,
    output wire [`SYW_TUN_CELL_W*(N_LINKS+2)-1:0] queue_res,

    output wire                       tc_valid,
    output wire [`SYW_TC_VALUE_W-1:0] tc_value,
    output wire [`SYW_TC_FLAGS_W-1:0] tc_flags,
    output wire [               15:0] rx_sequence,

    output wire ev_frame,
    output wire ev_bad,
    output wire ev_gap,
    output wire ev_orphan,
    output wire ev_queue_drop,
    output wire ev_no_cell,
    output wire ev_eep_end,
    output wire ev_spill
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

  localparam [1:0] CTX_IDLE = 2'd0;
  localparam [1:0] CTX_OPEN = 2'd1;
  localparam [1:0] CTX_DROP = 2'd2;

  localparam [1:0] W_INIT = 2'd0;
  localparam [1:0] W_RUN = 2'd1;
  localparam [1:0] W_SWEEP = 2'd2;

  localparam [1:0] REC_NONE = 2'd0;
  localparam [1:0] REC_ROUTE = 2'd1;
  localparam [1:0] REC_STORE = 2'd2;
  localparam [1:0] REC_SKIP = 2'd3;

  localparam EV_PEND_W = 8;
  localparam EV_OUT_W = 12;
  localparam N_EV = 6;
  localparam EV_GAP = 0;
  localparam EV_ORPHAN = 1;
  localparam EV_QDROP = 2;
  localparam EV_NOCELL = 3;
  localparam EV_EEP = 4;
  localparam EV_SPILL = 5;

  // contexts and queues, working and committed
  reg [1:0] ctx_state_w_reg[0:N_SRC-1];
  reg [1:0] ctx_state_c_reg[0:N_SRC-1];
  reg [CW-1:0] ctx_res_w_reg[0:N_SRC-1];
  reg [CW-1:0] ctx_res_c_reg[0:N_SRC-1];
  reg [4:0] ctx_queue_w_reg[0:N_SRC-1];
  reg [4:0] ctx_queue_c_reg[0:N_SRC-1];
  reg [CW-1:0] q_res_w_reg[0:N_Q-1];
  reg [CW-1:0] q_res_c_reg[0:N_Q-1];
  reg [LW-1:0] q_count_w_reg[0:N_Q-1];
  reg [LW-1:0] q_count_c_reg[0:N_Q-1];

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [4:0] index_reg;
  reg [4:0] index_next;
  reg sweep_off_reg;
  reg sweep_off_next;
  reg init_done_reg;
  reg init_done_next;

  reg seq_valid_w_reg;
  reg seq_valid_w_next;
  reg seq_valid_c_reg;
  reg [15:0] expected_w_reg;
  reg [15:0] expected_w_next;
  reg [15:0] expected_c_reg;

  reg tc_w_reg;
  reg tc_w_next;
  reg [7:0] tc_code_w_reg;
  reg [7:0] tc_code_w_next;
  reg tc_out_reg;
  reg [7:0] tc_out_code_reg;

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

  reg [EV_PEND_W-1:0] pend_reg[0:N_EV-1];
  reg [EV_OUT_W-1:0] owed_reg[0:N_EV-1];
  reg [N_EV-1:0] pend_inc;
  reg [N_EV-1:0] ev_out;

  // single-entry updates, applied after bulk commit or rollback
  reg ctx_we;
  reg [4:0] ctx_widx;
  reg [1:0] ctx_wstate;
  reg [CW-1:0] ctx_wres;
  reg [4:0] ctx_wqueue;
  reg q_res_we;
  reg [4:0] q_widx;
  reg [CW-1:0] q_wres;
  reg q_add_we;
  reg [4:0] q_add_idx;
  reg [2:0] q_add;
  reg init_we;

  reg consume;
  reg commit;
  reg rollback;
  reg frame_event;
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

  wire [1:0] src_state = ctx_state_w_reg[hdr_idx];
  wire [CW-1:0] src_res = ctx_res_w_reg[hdr_idx];
  wire [4:0] src_queue = ctx_queue_w_reg[hdr_idx];
  wire [4:0] src_qidx = src_queue - 5'd1;

  // route of a first segment
  wire [7:0] address = s_item_data[7:0];
  wire logical = address >= `SYW_ADDR_LOGICAL_FIRST;
  wire path_spill = address == 8'd0 || address > N_LINKS + 1;
  wire route_spill = logical ? s_route_spill : path_spill;
  wire [4:0] route_queue = logical ? s_route_queue : address[4:0];
  wire [4:0] route_qidx = route_queue - 5'd1;
  wire route_skip = logical ? s_route_delete : 1'b1;
  wire route_multi = logical && s_route_multi;
  wire [N_Q-1:0] route_mask = logical ? s_route_mask : ({{(N_Q - 1) {1'b0}}, 1'b1} << route_qidx);

  wire [LW-1:0] limit_route = cfg_queue_limit[LW*route_qidx+:LW];
  wire [LW-1:0] limit_src = cfg_queue_limit[LW*src_qidx+:LW];
  wire [3:0] need_first = {1'b0, rec_cells_reg} + {3'd0, !rec_last_reg};
  wire [3:0] need_next = {1'b0, hdr_cells} - 4'd1 + {3'd0, !hdr_last};
  wire            full_route = {1'b0, q_count_w_reg[route_qidx]} + {{(LW - 3) {1'b0}}, need_first} > {1'b0, limit_route};
  wire            full_src = {1'b0, q_count_w_reg[src_qidx]} + {{(LW - 3) {1'b0}}, need_next} > {1'b0, limit_src};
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
  assign cells_commit = commit || init_we && index_reg == N_Q - 1;
  assign cells_rollback = rollback;
  assign init_done = init_done_reg;
  assign tc_valid = tc_out_reg;
  assign tc_value = tc_out_code_reg[5:0];
  assign tc_flags = tc_out_code_reg[7:6];
  assign rx_sequence = expected_c_reg;
  assign ev_frame = frame_event;
  assign ev_bad = rollback;
  assign ev_gap = ev_out[EV_GAP];
  assign ev_orphan = ev_out[EV_ORPHAN];
  assign ev_queue_drop = ev_out[EV_QDROP];
  assign ev_no_cell = ev_out[EV_NOCELL];
  assign ev_eep_end = ev_out[EV_EEP];
  assign ev_spill = ev_out[EV_SPILL];

  genvar gi;
  generate
    for (gi = 0; gi < N_SRC; gi = gi + 1) begin : g_ctx_out
      assign ctx_open[gi] = ctx_state_c_reg[gi] == CTX_OPEN;
      assign ctx_res[CW*gi+:CW] = ctx_res_c_reg[gi];
    end
    for (gi = 0; gi < N_Q; gi = gi + 1) begin : g_queue_out
      assign queue_res[CW*gi+:CW] = q_res_c_reg[gi];
    end
  endgenerate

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
      if (rec_unit_reg[2:0] == 3'd7 || rec_units_reg == 7'd1) begin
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

  integer i;
  always @(*) begin
    state_next = state_reg;
    index_next = index_reg;
    sweep_off_next = sweep_off_reg;
    init_done_next = init_done_reg;
    seq_valid_w_next = seq_valid_w_reg;
    expected_w_next = expected_w_reg;
    tc_w_next = tc_w_reg;
    tc_code_w_next = tc_code_w_reg;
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
    init_we = 1'b0;
    pend_inc = {N_EV{1'b0}};
    consume = 1'b0;
    commit = 1'b0;
    rollback = 1'b0;
    frame_event = 1'b0;
    route_pop = 1'b0;

    case (state_reg)
      W_INIT: begin
        // every queue keeps one cell in reserve for its next packet
        if (take_avail != 3'd0) begin
          take_count = 2'd1;
          init_we = 1'b1;
          index_next = index_reg + 5'd1;
          if (index_reg == N_Q - 1) begin
            index_next = 5'd0;
            init_done_next = 1'b1;
            state_next = W_RUN;
          end
        end
      end

      W_SWEEP: begin
        // close every open packet with an EEP in its reserved cell
        if (ctx_state_w_reg[index_reg] == CTX_OPEN) begin
          desc_we = 1'b1;
          desc_waddr = ctx_res_w_reg[index_reg];
          desc_wdata = descriptor(7'd0, 1'b1, 1'b1, 1'b0, {CW{1'b0}}, {CW{1'b0}}, index_reg + 5'd1,
                                  1'b0, {N_Q{1'b0}});
          pend_inc[EV_EEP] = 1'b1;
        end
        ctx_we = 1'b1;
        ctx_widx = index_reg;
        ctx_wstate = CTX_IDLE;
        index_next = index_reg + 5'd1;
        if (index_reg == N_SRC - 1) begin
          index_next = 5'd0;
          state_next = W_RUN;
          commit = sweep_off_reg;
        end
      end

      default: begin
        if (s_item_valid) begin
          consume = 1'b1;
          case (s_item_kind)
            ITEM_FRAME: begin
              seq_valid_w_next = 1'b1;
              expected_w_next  = s_item_data[15:0] + 16'd1;
              if (seq_valid_w_reg && s_item_data[15:0] != expected_w_reg) begin
                pend_inc[EV_GAP] = 1'b1;
                sweep_off_next = 1'b0;
                state_next = W_SWEEP;
              end
            end

            ITEM_RECORD: begin
              rec_units_next = 7'd0;
              rec_mode_next  = REC_NONE;
              if (header[31:30] == `SYW_REC_TCODE) begin
                tc_w_next = 1'b1;
                tc_code_w_next = header[7:0];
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
                      if (route_spill) begin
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
                      rec_cell_next = q_res_w_reg[route_qidx];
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
              commit = 1'b1;
              frame_event = 1'b1;
            end

            ITEM_ROLLBACK: begin
              rollback = 1'b1;
              rec_mode_next = REC_NONE;
            end

            ITEM_OFF: begin
              sweep_off_next = 1'b1;
              seq_valid_w_next = 1'b0;
              state_next = W_SWEEP;
            end

            default: begin
            end
          endcase

          if (!consume) begin
            // a stalled item changes nothing
            state_next = state_reg;
            seq_valid_w_next = seq_valid_w_reg;
            expected_w_next = expected_w_reg;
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
            data_we = 1'b0;
            desc_we = 1'b0;
            ctx_we = 1'b0;
            q_res_we = 1'b0;
            q_add_we = 1'b0;
            pend_inc = {N_EV{1'b0}};
            route_pop = 1'b0;
          end
        end
      end
    endcase

    if (commit || rollback) begin
      tc_w_next = 1'b0;
    end
    if (rollback) begin
      seq_valid_w_next = seq_valid_c_reg;
      expected_w_next  = expected_c_reg;
    end
  end

  // events held per frame and paid out one a cycle after the commit
  always @(*) begin
    for (i = 0; i < N_EV; i = i + 1) begin
      ev_out[i] = owed_reg[i] != {EV_OUT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < N_EV; i = i + 1) begin
        pend_reg[i] <= {EV_PEND_W{1'b0}};
        owed_reg[i] <= {EV_OUT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < N_EV; i = i + 1) begin
        if (commit) begin
          pend_reg[i] <= {EV_PEND_W{1'b0}};
          owed_reg[i] <= owed_reg[i] - {{(EV_OUT_W - 1) {1'b0}}, ev_out[i]} +
              {{(EV_OUT_W - EV_PEND_W) {1'b0}}, pend_reg[i]} + {{(EV_OUT_W - 1) {1'b0}}, pend_inc[i]};
        end else begin
          owed_reg[i] <= owed_reg[i] - {{(EV_OUT_W - 1) {1'b0}}, ev_out[i]};
          if (rollback) begin
            pend_reg[i] <= {EV_PEND_W{1'b0}};
          end else begin
            pend_reg[i] <= pend_reg[i] + {{(EV_PEND_W - 1) {1'b0}}, pend_inc[i]};
          end
        end
      end
    end
  end

  // contexts and queues
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < N_SRC; i = i + 1) begin
        ctx_state_w_reg[i] <= CTX_IDLE;
        ctx_state_c_reg[i] <= CTX_IDLE;
        ctx_res_w_reg[i]   <= {CW{1'b0}};
        ctx_res_c_reg[i]   <= {CW{1'b0}};
        ctx_queue_w_reg[i] <= 5'd0;
        ctx_queue_c_reg[i] <= 5'd0;
      end
      for (i = 0; i < N_Q; i = i + 1) begin
        q_res_w_reg[i]   <= {CW{1'b0}};
        q_res_c_reg[i]   <= {CW{1'b0}};
        q_count_w_reg[i] <= {LW{1'b0}};
        q_count_c_reg[i] <= {LW{1'b0}};
      end
    end else begin
      for (i = 0; i < N_SRC; i = i + 1) begin
        if (rollback) begin
          ctx_state_w_reg[i] <= ctx_state_c_reg[i];
          ctx_res_w_reg[i]   <= ctx_res_c_reg[i];
          ctx_queue_w_reg[i] <= ctx_queue_c_reg[i];
        end else if (ctx_we && ctx_widx == i) begin
          ctx_state_w_reg[i] <= ctx_wstate;
          ctx_res_w_reg[i]   <= ctx_wres;
          ctx_queue_w_reg[i] <= ctx_wqueue;
        end
        if (commit) begin
          // the sweep's last entry is written in its commit cycle
          if (ctx_we && ctx_widx == i) begin
            ctx_state_c_reg[i] <= ctx_wstate;
            ctx_res_c_reg[i]   <= ctx_wres;
            ctx_queue_c_reg[i] <= ctx_wqueue;
          end else begin
            ctx_state_c_reg[i] <= ctx_state_w_reg[i];
            ctx_res_c_reg[i]   <= ctx_res_w_reg[i];
            ctx_queue_c_reg[i] <= ctx_queue_w_reg[i];
          end
        end
      end
      for (i = 0; i < N_Q; i = i + 1) begin
        if (init_we && index_reg == i) begin
          q_res_w_reg[i]   <= take_cell0;
          q_res_c_reg[i]   <= take_cell0;
          q_count_w_reg[i] <= {{(LW - 1) {1'b0}}, 1'b1};
          q_count_c_reg[i] <= {{(LW - 1) {1'b0}}, 1'b1};
        end else begin
          if (rollback) begin
            q_res_w_reg[i] <= q_res_c_reg[i];
          end else if (q_res_we && q_widx == i) begin
            q_res_w_reg[i] <= q_wres;
          end
          if (commit) begin
            q_res_c_reg[i] <= q_res_w_reg[i];
          end

          if (rollback) begin
            q_count_w_reg[i] <= q_count_c_reg[i] - {{(LW - 1) {1'b0}}, release_valid && release_queue == i};
          end else begin
            q_count_w_reg[i] <= q_count_w_reg[i] + {{(LW - 3) {1'b0}}, (q_add_we && q_add_idx == i) ? q_add : 3'd0} -
                {{(LW - 1) {1'b0}}, release_valid && release_queue == i};
          end
          if (commit) begin
            q_count_c_reg[i] <= q_count_w_reg[i] - {{(LW - 1) {1'b0}}, release_valid && release_queue == i};
          end else begin
            q_count_c_reg[i] <= q_count_c_reg[i] - {{(LW - 1) {1'b0}}, release_valid && release_queue == i};
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= W_INIT;
      index_reg <= 5'd0;
      sweep_off_reg <= 1'b0;
      init_done_reg <= 1'b0;
      seq_valid_w_reg <= 1'b0;
      seq_valid_c_reg <= 1'b0;
      expected_w_reg <= 16'd0;
      expected_c_reg <= 16'd0;
      tc_w_reg <= 1'b0;
      tc_code_w_reg <= 8'd0;
      tc_out_reg <= 1'b0;
      tc_out_code_reg <= 8'd0;
      rec_mode_reg <= REC_NONE;
      rec_units_reg <= 7'd0;
    end else begin
      state_reg <= state_next;
      index_reg <= index_next;
      sweep_off_reg <= sweep_off_next;
      init_done_reg <= init_done_next;
      seq_valid_w_reg <= seq_valid_w_next;
      expected_w_reg <= expected_w_next;
      if (commit) begin
        seq_valid_c_reg <= seq_valid_w_next;
        expected_c_reg  <= expected_w_next;
      end
      tc_w_reg <= tc_w_next;
      tc_code_w_reg <= tc_code_w_next;
      tc_out_reg <= commit && tc_w_reg;
      if (commit && tc_w_reg) begin
        tc_out_code_reg <= tc_code_w_reg;
      end
      rec_mode_reg  <= rec_mode_next;
      rec_units_reg <= rec_units_next;
    end
  end

  always @(posedge clk) begin
    rec_src_reg <= rec_src_next;
    rec_last_reg <= rec_last_next;
    rec_eep_reg <= rec_eep_next;
    rec_unit_reg <= rec_unit_next;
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
