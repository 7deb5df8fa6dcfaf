`include "syw_defs.vh"

module syw_tun_rx_engine #(
    parameter N_LINKS = 24,
    parameter DESC_W  = 62
) (
    input wire clk,
    input wire rst_n,

    // committed state
    input wire                                   init_done,
    input wire                                   commit,
    input wire [`SYW_TUN_CELL_W*(N_LINKS+2)-1:0] queue_res,
    input wire [                      N_LINKS:0] ctx_open,
    input wire [`SYW_TUN_CELL_W*(N_LINKS+1)-1:0] ctx_res,

    // lane status
    input wire [3*(N_LINKS+2)-1:0] lane_state,
    input wire [      N_LINKS+1:0] lane_head_ready,
    input wire [      N_LINKS+1:0] lane_hungry,
    input wire [6*(N_LINKS+2)-1:0] lane_room,
    input wire [5*(N_LINKS+2)-1:0] lane_tail,

    // descriptor ram read
    output wire                       desc_ren,
    output wire [`SYW_TUN_CELL_W-1:0] desc_raddr,
    input  wire [         DESC_W-1:0] desc_rdata,

    // cell ram read, the writer has the ram in every cycle it writes
    input  wire                     data_busy,
    output wire                     data_read,
    output wire [`SYW_TUN_CELL_W:0] data_raddr,
    input  wire [            255:0] data_rdata,

    // cells left behind
    output wire                       release_valid,
    output wire [`SYW_TUN_CELL_W-1:0] release_cell,
    output wire [                4:0] release_queue,

    // lane commands
    output reg  [N_LINKS+1:0] head_load,
    output wire [N_LINKS+1:0] head_mask,
    output wire               head_multi,
    output reg  [N_LINKS+1:0] fill,
    output wire [        4:0] fill_count,
    output wire [      127:0] fill_data,
    output wire [       31:0] fill_enable,
    output reg  [N_LINKS+1:0] finish,
    output wire               finish_eep
);

  localparam N_Q = N_LINKS + 2;
  localparam CW = `SYW_TUN_CELL_W;
  localparam [4:0] FIRST_FAST = N_LINKS[4:0];

  localparam [2:0] L_REQ = `SYW_LANE_REQ;
  localparam [2:0] L_LAST = `SYW_LANE_LAST;
  localparam [2:0] L_SEND = `SYW_LANE_SEND;
  localparam [2:0] L_DISCARD = `SYW_LANE_DISCARD;

  // context word fields
  localparam C_CELL = 0;
  localparam C_COUNT = C_CELL + CW;
  localparam C_POS = C_COUNT + 7;
  localparam C_END = C_POS + 7;
  localparam C_EEP = C_END + 1;
  localparam C_NEXT = C_EEP + 1;
  localparam C_NEXT_PKT = C_NEXT + CW;
  localparam C_SRC = C_NEXT_PKT + CW;
  localparam C_SUCC_VALID = C_SRC + 5;
  localparam C_SUCC_COUNT = C_SUCC_VALID + 1;
  localparam C_SUCC_END = C_SUCC_COUNT + 7;
  localparam C_SUCC_EEP = C_SUCC_END + 1;
  localparam C_SUCC_NEXT = C_SUCC_EEP + 1;
  localparam CTX_W = C_SUCC_NEXT + CW;

  // visit item fields, from the decision to the lane command
  localparam I_QUEUE = 0;
  localparam I_HEAD = I_QUEUE + 5;
  localparam I_DESC = I_HEAD + 1;
  localparam I_DESC_CELL = I_DESC + 1;
  localparam I_MOVE = I_DESC_CELL + CW;
  localparam I_HEAD_PAIR = I_MOVE + 1;
  localparam I_WORD = I_HEAD_PAIR + 1;
  localparam I_LANE = I_WORD + CW + 1;
  localparam I_OFFSET = I_LANE + 2;
  localparam I_SIZE = I_OFFSET + 1;
  localparam I_TAIL = I_SIZE + 5;
  localparam I_RELEASE = I_TAIL + 5;
  localparam I_RELEASE_CELL = I_RELEASE + 1;
  localparam I_FINISH = I_RELEASE_CELL + CW;
  localparam I_CTX = I_FINISH + 1;
  localparam ITEM_W = I_CTX + CTX_W;

  // descriptor fields
  wire [6:0] d_count = desc_rdata[6:0];
  wire d_end = desc_rdata[7];
  wire d_eep = desc_rdata[8];
  wire d_skip = desc_rdata[9];
  wire [CW-1:0] d_next = desc_rdata[19:10];
  wire [CW-1:0] d_next_pkt = desc_rdata[29:20];
  wire [4:0] d_src = desc_rdata[34:30];
  wire d_multi = desc_rdata[35];
  wire [N_Q-1:0] d_mask = desc_rdata[36+:N_Q];

  // per-queue flops
  reg started_reg;
  reg [N_Q-1:0] busy_reg;
  reg [N_Q-1:0] waiting_reg;
  reg [CW*N_Q-1:0] head_cell_reg;

  // a lost cell ram read holds every stage before the ram until it is read
  reg retry_valid_reg;
  wire stall = retry_valid_reg;

  // pick
  reg [N_Q-1:0] eligible;
  wire [N_Q-1:0] fast_queues = {2'b11, {N_LINKS{1'b0}}};
  wire [N_Q-1:0] fast_eligible = eligible & fast_queues;
  wire [N_Q-1:0] pick_request = fast_eligible != {N_Q{1'b0}} ? fast_eligible : eligible;
  wire [N_Q-1:0] pick_grant;
  wire [4:0] pick_index;
  wire pick_any;

  // A queue is free again in the cycle its lane takes the visit's command.
  // The lane counts a fill in that cycle as taken, but a head or an end is
  // seen only a cycle later, so those queues wait one more cycle. A queue
  // whose successor was refused waits for the next commit.
  integer q;
  always @(*) begin
    for (q = 0; q < N_Q; q = q + 1) begin
      eligible[q] = started_reg && !busy_reg[q] && !head_load[q] && !finish[q] && (
          lane_head_ready[q] && head_cell_reg[CW*q+:CW] != queue_res[CW*q+:CW] ||
          !waiting_reg[q] && (lane_state[3*q+:3] == L_DISCARD || lane_hungry[q]));
    end
  end

  syw_tun_rx_pick #(
      .N(N_Q)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(pick_request),
      .enable(!stall),
      .grant(pick_grant),
      .index(pick_index),
      .any(pick_any)
  );

  wire pick_head = lane_head_ready[pick_index];

  // stage registers, numbered by the cycle after the pick
  reg s1_valid_reg;
  reg [4:0] s1_queue_reg;
  reg s1_head_reg;
  reg s2_valid_reg;
  reg [4:0] s2_queue_reg;
  reg s2_head_reg;
  reg s3_valid_reg;
  reg [4:0] s3_queue_reg;
  reg s3_head_reg;
  reg [CTX_W-1:0] s3_ctx_reg;

  // The context is read only for a queue whose lane has left idle, and the
  // head visit that took it out of idle wrote the word. The register file
  // output does not hold, so while the stages are held the word of the
  // second stage is read again.
  wire ctx_ren = stall ? s2_valid_reg && !s2_head_reg : s1_valid_reg && !s1_head_reg;
  wire [4:0] ctx_raddr = stall ? s2_queue_reg : s1_queue_reg;
  wire [CTX_W-1:0] ctx_rdata;
  reg ctx_wen_reg;
  reg [4:0] ctx_waddr_reg;
  reg [CTX_W-1:0] ctx_wdata_reg;

  syw_ram_1r1w #(
      .WORDS(32),
      .WIDTH(CTX_W),
      .ADDR_W(5),
      .FLOP_LIMIT(0)
  ) u_ctx_ram (
      .clk  (clk),
      .ren  (ctx_ren),
      .raddr(ctx_raddr),
      .rdata(ctx_rdata),
      .wen  (ctx_wen_reg),
      .waddr(ctx_waddr_reg),
      .wdata(ctx_wdata_reg),
      .wmask({CTX_W{1'b1}})
  );

  // decision on the registered context
  wire [CW-1:0] stored_cell = s3_ctx_reg[C_CELL+:CW];
  wire [6:0] stored_count = s3_ctx_reg[C_COUNT+:7];
  wire [6:0] stored_pos = s3_ctx_reg[C_POS+:7];
  wire stored_end = s3_ctx_reg[C_END];
  wire stored_eep = s3_ctx_reg[C_EEP];
  wire [CW-1:0] stored_next = s3_ctx_reg[C_NEXT+:CW];
  wire [CW-1:0] stored_next_pkt = s3_ctx_reg[C_NEXT_PKT+:CW];
  wire [4:0] stored_src = s3_ctx_reg[C_SRC+:5];
  wire stored_succ_valid = s3_ctx_reg[C_SUCC_VALID];
  wire [6:0] stored_succ_count = s3_ctx_reg[C_SUCC_COUNT+:7];
  wire stored_succ_end = s3_ctx_reg[C_SUCC_END];
  wire stored_succ_eep = s3_ctx_reg[C_SUCC_EEP];
  wire [CW-1:0] stored_succ_next = s3_ctx_reg[C_SUCC_NEXT+:CW];

  wire visit_fast = s3_queue_reg >= FIRST_FAST;
  wire [2:0] visit_state = lane_state[3*s3_queue_reg+:3];
  wire [5:0] visit_room = lane_room[6*s3_queue_reg+:6];
  wire [4:0] visit_tail = lane_tail[5*s3_queue_reg+:5];
  wire visit_walk = !s3_head_reg && visit_state == L_DISCARD;
  wire visit_data = !s3_head_reg && (visit_state == L_REQ || visit_state == L_LAST || visit_state == L_SEND);

  // a finished cell with its successor in is left first
  wire crossing = (visit_walk || visit_data && stored_pos >= stored_count) && !stored_end && stored_succ_valid;
  wire [CW-1:0] current_cell = crossing ? stored_next : stored_cell;
  wire [6:0] current_count = crossing ? stored_succ_count : stored_count;
  wire [6:0] current_pos = crossing ? 7'd0 : stored_pos;
  wire current_end = crossing ? stored_succ_end : stored_end;
  wire current_eep = crossing ? stored_succ_eep : stored_eep;
  wire [CW-1:0] current_next = crossing ? stored_succ_next : stored_next;
  wire current_succ_valid = !crossing && stored_succ_valid;
  wire current_done = current_pos >= current_count;

  // chunk up to the next chunk boundary or the end of the cell
  wire [3:0] chunk_left = 4'd8 - {1'b0, current_pos[2:0]};
  wire [6:0] cell_left = current_count - current_pos;
  wire chunk_to_end = cell_left <= {3'd0, chunk_left};
  wire [3:0] chunk = chunk_to_end ? cell_left[3:0] : chunk_left;
  wire move = visit_data && !current_done && visit_room >= {2'd0, chunk};

  // Queues 25 and 26 drain a byte a cycle, so their visit also takes the
  // next chunk of the same cell word when the lane has room for both.
  wire pair_to_end = cell_left <= 7'd16;
  wire [4:0] pair = pair_to_end ? cell_left[4:0] : 5'd16;
  wire pair_fits = visit_fast && current_pos[4:3] != 2'd3 && current_pos[2:0] == 3'd0 && !chunk_to_end;
  wire paired = move && pair_fits && visit_room >= {1'b0, pair};
  wire [4:0] size = paired ? pair : {1'b0, chunk};
  wire last_chunk = move && (paired ? pair_to_end : chunk_to_end);
  wire [6:0] pos_after_chunk = current_pos + {3'd0, chunk};
  wire [6:0] pos_after_pair = current_pos + {2'd0, pair};

  // the end goes with the last byte, or on its own when the cell has no more
  wire finish_now = !crossing && current_end && (visit_walk || visit_data && (current_done || last_chunk));
  wire succ_read = (visit_walk || visit_data) && !current_end && !current_succ_valid;
  wire [CW-1:0] read_cell = s3_head_reg ? head_cell_reg[CW*s3_queue_reg+:CW] : current_next;

  // a checked read is refused while its cell is still an open packet's reserve
  wire [4:0] src_index = stored_src - 5'd1;
  wire still_open = ctx_open[src_index] && ctx_res[CW*src_index+:CW] == read_cell;
  wire refused = succ_read && still_open;
  wire stuck = refused && !move && (visit_walk || current_done);

  wire [CTX_W-1:0] current_ctx;
  assign current_ctx[C_CELL+:CW] = s3_head_reg ? read_cell : current_cell;
  assign current_ctx[C_COUNT+:7] = current_count;
  assign current_ctx[C_POS+:7] = !move ? current_pos : paired ? pos_after_pair : pos_after_chunk;
  assign current_ctx[C_END] = current_end;
  assign current_ctx[C_EEP] = current_eep;
  assign current_ctx[C_NEXT+:CW] = current_next;
  assign current_ctx[C_NEXT_PKT+:CW] = stored_next_pkt;
  assign current_ctx[C_SRC+:5] = stored_src;
  assign current_ctx[C_SUCC_VALID] = current_succ_valid;
  assign current_ctx[C_SUCC_COUNT+:7] = stored_succ_count;
  assign current_ctx[C_SUCC_END] = stored_succ_end;
  assign current_ctx[C_SUCC_EEP] = stored_succ_eep;
  assign current_ctx[C_SUCC_NEXT+:CW] = stored_succ_next;

  // a head visit reads the first word of its cell with the descriptor
  wire [ITEM_W-1:0] decided;
  assign decided[I_QUEUE+:5] = s3_queue_reg;
  assign decided[I_HEAD] = s3_head_reg;
  assign decided[I_DESC] = s3_head_reg || succ_read && !still_open;
  assign decided[I_DESC_CELL+:CW] = read_cell;
  assign decided[I_MOVE] = s3_head_reg ? visit_room >= 6'd8 : move;
  assign decided[I_HEAD_PAIR] = s3_head_reg && visit_fast && visit_room >= 6'd16;
  assign decided[I_WORD+:CW+1] = s3_head_reg ? {read_cell, 1'b0} : {current_cell, current_pos[5]};
  assign decided[I_LANE+:2] = s3_head_reg ? 2'd0 : current_pos[4:3];
  assign decided[I_OFFSET] = !s3_head_reg && current_pos[0];
  assign decided[I_SIZE+:5] = move ? size : 5'd0;
  assign decided[I_TAIL+:5] = visit_tail;
  assign decided[I_RELEASE] = crossing || finish_now;
  assign decided[I_RELEASE_CELL+:CW] = stored_cell;
  assign decided[I_FINISH] = finish_now;
  assign decided[I_CTX+:CTX_W] = current_ctx;

  // ram stage, with one item waiting when the writer took the cell ram
  reg s4_valid_reg;
  reg [ITEM_W-1:0] s4_item_reg;
  reg [ITEM_W-1:0] retry_item_reg;

  wire active_valid = stall || s4_valid_reg;
  wire [ITEM_W-1:0] active = stall ? retry_item_reg : s4_item_reg;
  wire [4:0] active_queue = active[I_QUEUE+:5];
  wire active_head = active[I_HEAD];
  wire lost = active_valid && active[I_MOVE] && data_busy;
  wire issue = active_valid && !lost;

  // The descriptor read has no side effect, so it is not held back with a
  // lost cell read, which keeps the writer's enable off the descriptor RAM.
  assign desc_ren   = active_valid && active[I_DESC];
  assign desc_raddr = active[I_DESC_CELL+:CW];
  assign data_read  = issue && active[I_MOVE];
  assign data_raddr = active[I_WORD+:CW+1];

  // Ring enables and rotation of a data visit are formed here from flops, so
  // the word from the RAM passes only the word window and the rotation.
  wire [4:0] active_size = active[I_SIZE+:5];
  wire [4:0] active_tail = active[I_TAIL+:5];
  wire [31:0] size_mask = {16'd0, 16'hffff >> (5'd16 - active_size)};
  wire [31:0] size_enable_1 = active_tail[0] ? {size_mask[30:0], size_mask[31]} : size_mask;
  wire [31:0] size_enable_2 = active_tail[1] ? {size_enable_1[29:0], size_enable_1[31:30]} : size_enable_1;
  wire [31:0] size_enable_3 = active_tail[2] ? {size_enable_2[27:0], size_enable_2[31:28]} : size_enable_2;
  wire [31:0] size_enable_4 = active_tail[3] ? {size_enable_3[23:0], size_enable_3[31:24]} : size_enable_3;
  wire [31:0] size_enable = active_tail[4] ? {size_enable_4[15:0], size_enable_4[31:16]} : size_enable_4;
  wire [3:0] active_rotate = active_tail[3:0] - {3'd0, active[I_OFFSET]};

  // result stage
  reg s5_valid_reg;
  reg [ITEM_W-1:0] s5_item_reg;

  wire [4:0] s5_queue = s5_item_reg[I_QUEUE+:5];
  wire s5_head = s5_item_reg[I_HEAD];
  wire s5_desc = s5_item_reg[I_DESC];
  wire s5_move = s5_item_reg[I_MOVE];
  wire [1:0] s5_lane = s5_item_reg[I_LANE+:2];
  wire [4:0] s5_tail = s5_item_reg[I_TAIL+:5];
  wire [CTX_W-1:0] s5_ctx = s5_item_reg[I_CTX+:CTX_W];
  reg [31:0] s5_enable_reg;
  reg [3:0] s5_rotate_reg;

  // first chunks of a head cell, after a deleted address byte
  wire head_pair = s5_item_reg[I_HEAD_PAIR];
  wire [3:0] head_room = 4'd8 - {3'd0, d_skip};
  wire [4:0] head_pair_room = 5'd16 - {4'd0, d_skip};
  wire [4:0] head_limit = head_pair ? head_pair_room : {1'b0, head_room};
  wire [6:0] head_left = d_count - {6'd0, d_skip};
  wire [4:0] head_fit = head_left < {2'd0, head_limit} ? head_left[4:0] : head_limit;
  wire [4:0] head_chunk = s5_head && s5_move ? head_fit : 5'd0;
  wire head_finish = s5_head && d_end && head_left == {2'd0, head_chunk};

  wire [4:0] fill_size = s5_head ? head_chunk : s5_item_reg[I_SIZE+:5];
  wire result_finish = s5_item_reg[I_FINISH] || head_finish;

  // new context
  reg [CTX_W-1:0] result_ctx;
  always @(*) begin
    result_ctx = s5_ctx;
    if (s5_head) begin
      result_ctx[C_COUNT+:7] = d_count;
      result_ctx[C_POS+:7] = {6'd0, d_skip} + {2'd0, head_chunk};
      result_ctx[C_END] = d_end;
      result_ctx[C_EEP] = d_eep;
      result_ctx[C_NEXT+:CW] = d_next;
      result_ctx[C_NEXT_PKT+:CW] = d_next_pkt;
      result_ctx[C_SRC+:5] = d_src;
      result_ctx[C_SUCC_VALID] = 1'b0;
    end else if (s5_desc) begin
      result_ctx[C_SUCC_VALID] = 1'b1;
      result_ctx[C_SUCC_COUNT+:7] = d_count;
      result_ctx[C_SUCC_END] = d_end;
      result_ctx[C_SUCC_EEP] = d_eep;
      result_ctx[C_SUCC_NEXT+:CW] = d_next;
    end
  end

  // Chunks from the word, rotated to the lane tail. Rotating one byte less
  // drops a deleted address byte, which the enables leave out. The window of
  // part 3 wraps to part 0, which is never enabled.
  wire [511:0] word_twice = {data_rdata, data_rdata};
  wire [127:0] window = word_twice[64*s5_lane+:128];
  wire [3:0] rotate = s5_rotate_reg - {3'd0, s5_head && d_skip};
  wire [127:0] rotated_1 = rotate[0] ? {window[119:0], window[127:120]} : window;
  wire [127:0] rotated_2 = rotate[1] ? {rotated_1[111:0], rotated_1[127:112]} : rotated_1;
  wire [127:0] rotated_4 = rotate[2] ? {rotated_2[95:0], rotated_2[127:96]} : rotated_2;
  wire [127:0] rotated = rotate[3] ? {rotated_4[63:0], rotated_4[127:64]} : rotated_4;

  // The head's enables compare each byte with the descriptor's count in
  // parallel, because the descriptor arrives late in the cycle.
  reg [15:0] head_bytes;
  integer b;
  always @(*) begin
    for (b = 0; b < 16; b = b + 1) begin
      head_bytes[b] = s5_head && s5_move && head_limit > b[4:0] &&
          (d_skip ? d_count > b[6:0] + 7'd1 : d_count > b[6:0]);
    end
  end
  wire [31:0] unrotated = {16'd0, head_bytes};
  wire [31:0] enable_1 = s5_tail[0] ? {unrotated[30:0], unrotated[31]} : unrotated;
  wire [31:0] enable_2 = s5_tail[1] ? {enable_1[29:0], enable_1[31:30]} : enable_1;
  wire [31:0] enable_3 = s5_tail[2] ? {enable_2[27:0], enable_2[31:28]} : enable_2;
  wire [31:0] enable_4 = s5_tail[3] ? {enable_3[23:0], enable_3[31:24]} : enable_3;
  wire [31:0] head_enable = s5_tail[4] ? {enable_4[15:0], enable_4[31:16]} : enable_4;

  // lane stage
  reg s6_valid_reg;
  reg [4:0] s6_queue_reg;
  reg s6_head_reg;
  reg s6_fill_reg;
  reg s6_finish_reg;
  reg s6_finish_eep_reg;
  reg s6_release_reg;
  reg [CW-1:0] s6_release_cell_reg;
  reg [4:0] s6_chunk_reg;
  reg [127:0] s6_data_reg;
  reg [31:0] s6_enable_reg;
  reg s6_multi_reg;
  reg [N_Q-1:0] s6_mask_reg;

  assign release_valid = s6_valid_reg && s6_release_reg;
  assign release_cell = s6_release_cell_reg;
  assign release_queue = s6_queue_reg;
  assign head_mask = s6_mask_reg;
  assign head_multi = s6_multi_reg;
  assign fill_count = s6_chunk_reg;
  assign fill_data = s6_data_reg;
  assign fill_enable = s6_enable_reg;
  assign finish_eep = s6_finish_eep_reg;

  always @(*) begin
    for (q = 0; q < N_Q; q = q + 1) begin
      head_load[q] = s6_valid_reg && s6_head_reg && s6_queue_reg == q[4:0];
      fill[q] = s6_valid_reg && s6_fill_reg && s6_queue_reg == q[4:0];
      finish[q] = s6_valid_reg && s6_finish_reg && s6_queue_reg == q[4:0];
    end
  end

  // control
  wire s3_capture = s3_valid_reg && !stall;
  wire [N_Q-1:0] s3_queue_bit = {{(N_Q - 1) {1'b0}}, 1'b1} << s3_queue_reg;
  wire [N_Q-1:0] s5_queue_bit = {{(N_Q - 1) {1'b0}}, 1'b1} << s5_queue;

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= 1'b0;
      busy_reg <= {N_Q{1'b0}};
      waiting_reg <= {N_Q{1'b0}};
      retry_valid_reg <= 1'b0;
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
      s5_valid_reg <= 1'b0;
      s6_valid_reg <= 1'b0;
      ctx_wen_reg <= 1'b0;
    end else begin
      started_reg <= started_reg || init_done;
      busy_reg <= (busy_reg | pick_grant) & ~(s5_valid_reg ? s5_queue_bit : {N_Q{1'b0}});

      // a refusal seen in the cycle of a commit may already be out of date
      if (commit) begin
        waiting_reg <= {N_Q{1'b0}};
      end else if (s3_capture && stuck) begin
        waiting_reg <= waiting_reg | s3_queue_bit;
      end

      retry_valid_reg <= lost;
      if (!stall) begin
        s1_valid_reg <= pick_any;
        s2_valid_reg <= s1_valid_reg;
        s3_valid_reg <= s2_valid_reg;
        s4_valid_reg <= s3_valid_reg;
      end
      s5_valid_reg <= issue;
      s6_valid_reg <= s5_valid_reg;
      ctx_wen_reg  <= s5_valid_reg && !result_finish;
    end
  end

  // head cells, loaded from the queue reserves once the state has them
  always @(posedge clk) begin
    for (q = 0; q < N_Q; q = q + 1) begin
      if (!started_reg && init_done) begin
        head_cell_reg[CW*q+:CW] <= queue_res[CW*q+:CW];
      end else if (s5_valid_reg && result_finish && s5_queue == q[4:0]) begin
        head_cell_reg[CW*q+:CW] <= s5_head ? d_next_pkt : s5_ctx[C_NEXT_PKT+:CW];
      end
    end
  end

  // data path
  always @(posedge clk) begin
    if (!stall) begin
      s1_queue_reg <= pick_index;
      s1_head_reg  <= pick_head;
      s2_queue_reg <= s1_queue_reg;
      s2_head_reg  <= s1_head_reg;
      s3_queue_reg <= s2_queue_reg;
      s3_head_reg  <= s2_head_reg;
      if (s2_valid_reg && !s2_head_reg) begin
        s3_ctx_reg <= ctx_rdata;
      end
      s4_item_reg <= decided;

      // copied in every cycle so that the writer's enable reaches only the valid bit
      retry_item_reg <= s4_item_reg;
    end

    s5_item_reg <= active;
    s5_enable_reg <= size_enable;
    s5_rotate_reg <= active_rotate;

    s6_queue_reg <= s5_queue;
    s6_head_reg <= s5_head;
    s6_fill_reg <= s5_move && fill_size != 5'd0;
    s6_finish_reg <= result_finish;
    s6_finish_eep_reg <= s5_head ? d_eep : s5_ctx[C_EEP];
    s6_release_reg <= s5_item_reg[I_RELEASE] || head_finish;
    s6_release_cell_reg <= s5_head ? s5_ctx[C_CELL+:CW] : s5_item_reg[I_RELEASE_CELL+:CW];
    s6_chunk_reg <= fill_size;
    s6_data_reg <= rotated;
    s6_enable_reg <= head_enable | s5_enable_reg;
    s6_multi_reg <= d_multi;
    s6_mask_reg <= d_mask;

    ctx_waddr_reg <= s5_queue;
    ctx_wdata_reg <= result_ctx;
  end

endmodule
