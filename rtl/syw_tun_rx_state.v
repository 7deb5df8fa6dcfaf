`include "syw_defs.vh"

module syw_tun_rx_state #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // frame items from the writer
    input wire        frame_valid,
    input wire [15:0] frame_sequence,
    input wire [15:0] frame_session,
    input wire        frame_restart,
    input wire        frame_off,
    input wire        frame_commit,
    input wire        frame_rollback,
    input wire        tc_write,
    input wire [ 7:0] tc_code,
    input wire [ 6:0] pend_inc,

    // single-entry updates from the writer
    input wire                       ctx_we,
    input wire [                4:0] ctx_widx,
    input wire [                1:0] ctx_wstate,
    input wire [`SYW_TUN_CELL_W-1:0] ctx_wres,
    input wire [                4:0] ctx_wqueue,
    input wire                       q_res_we,
    input wire [                4:0] q_widx,
    input wire [`SYW_TUN_CELL_W-1:0] q_wres,
    input wire                       q_add_we,
    input wire [                4:0] q_add_idx,
    input wire [                2:0] q_add,

    // cells
    input  wire [`SYW_TUN_CELL_W-1:0] take_cell0,
    input  wire [                2:0] take_avail,
    output wire                       init_take,
    output wire                       cells_commit,
    input  wire                       release_valid,
    input  wire [                4:0] release_queue,

    // sweep closing an open packet in its reserved cell
    output wire                       running,
    output wire                       sweep_close,
    output wire [`SYW_TUN_CELL_W-1:0] sweep_cell,
    output wire [                4:0] sweep_source,

    // working state
    output wire [              2*(N_LINKS+1)-1:0] ctx_state_w,
    output wire [`SYW_TUN_CELL_W*(N_LINKS+1)-1:0] ctx_res_w,
    output wire [              5*(N_LINKS+1)-1:0] ctx_queue_w,
    output wire [`SYW_TUN_CELL_W*(N_LINKS+2)-1:0] q_res_w,
    output wire [  `SYW_QLIMIT_W*(N_LINKS+2)-1:0] q_count_w,

    // committed state
    output wire                                   init_done,
    output wire [                      N_LINKS:0] ctx_open,
    output wire [`SYW_TUN_CELL_W*(N_LINKS+1)-1:0] ctx_res,
    output wire [`SYW_TUN_CELL_W*(N_LINKS+2)-1:0] queue_res,

    output wire                       tc_valid,
    output wire [`SYW_TC_VALUE_W-1:0] tc_value,
    output wire [`SYW_TC_FLAGS_W-1:0] tc_flags,
    output wire [               15:0] rx_sequence,
    output wire [               15:0] rx_session,

    output wire ev_frame,
    output wire ev_bad,
    output wire ev_gap,
    output wire ev_orphan,
    output wire ev_queue_drop,
    output wire ev_no_cell,
    output wire ev_eep_end,
    output wire ev_spill,
    output wire ev_spill_table
);

  localparam N_SRC = N_LINKS + 1;
  localparam N_Q = N_LINKS + 2;
  localparam CW = `SYW_TUN_CELL_W;
  localparam LW = `SYW_QLIMIT_W;

  localparam [1:0] CTX_IDLE = 2'd0;
  localparam [1:0] CTX_OPEN = 2'd1;

  localparam [1:0] W_INIT = 2'd0;
  localparam [1:0] W_RUN = 2'd1;
  localparam [1:0] W_SWEEP = 2'd2;

  // A frame carries at most 65535 records with one event of a kind each, and
  // its gap or session sweep adds an EEP for every context. owed_reg holds no
  // more than one frame's worth either: it gains at most one event a cycle
  // and kind after the previous commit, and pays one out a cycle.
  localparam EV_FRAME_MAX = 65535 + N_SRC;
  localparam EV_W = $clog2(EV_FRAME_MAX + 1);
  localparam N_EV = 7;
  localparam EV_GAP = 0;
  localparam EV_ORPHAN = 1;
  localparam EV_QDROP = 2;
  localparam EV_NOCELL = 3;
  localparam EV_EEP = 4;
  localparam EV_SPILL = 5;
  localparam EV_SPILL_TABLE = 6;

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
  reg [15:0] session_w_reg;
  reg [15:0] session_w_next;
  reg [15:0] session_c_reg;

  reg tc_w_reg;
  reg tc_w_next;
  reg [7:0] tc_code_w_reg;
  reg [7:0] tc_code_w_next;
  reg tc_out_reg;
  reg [7:0] tc_out_code_reg;

  reg [EV_W-1:0] pend_reg[0:N_EV-1];
  reg [EV_W-1:0] owed_reg[0:N_EV-1];
  reg [N_EV-1:0] pend_all;
  reg [N_EV-1:0] ev_out;

  // merged entry update: the sweep owns the port while it runs
  reg entry_we;
  reg [4:0] entry_idx;
  reg [1:0] entry_state;
  reg [CW-1:0] entry_res;
  reg [4:0] entry_queue;
  reg init_we;
  reg commit;
  reg sweep_eep;

  // a new session is expected to start at number zero
  wire new_session = seq_valid_w_reg && (frame_session != session_w_reg || frame_restart);
  wire same_expected = frame_sequence == expected_w_reg;
  wire gap = seq_valid_w_reg && (new_session ? frame_sequence != 16'd0 : !same_expected);

  assign running = state_reg == W_RUN;
  assign init_take = init_we;
  assign cells_commit = commit || init_we && index_reg == N_Q[4:0] - 5'd1;
  assign sweep_close = sweep_eep;
  assign sweep_cell = ctx_res_w_reg[index_reg];
  assign sweep_source = index_reg + 5'd1;
  assign init_done = init_done_reg;
  assign tc_valid = tc_out_reg;
  assign tc_value = tc_out_code_reg[5:0];
  assign tc_flags = tc_out_code_reg[7:6];
  assign rx_sequence = expected_c_reg;
  assign rx_session = session_c_reg;
  assign ev_frame = frame_commit;
  assign ev_bad = frame_rollback;
  assign ev_gap = ev_out[EV_GAP];
  assign ev_orphan = ev_out[EV_ORPHAN];
  assign ev_queue_drop = ev_out[EV_QDROP];
  assign ev_no_cell = ev_out[EV_NOCELL];
  assign ev_eep_end = ev_out[EV_EEP];
  assign ev_spill = ev_out[EV_SPILL];
  assign ev_spill_table = ev_out[EV_SPILL_TABLE];

  genvar gi;
  generate
    for (gi = 0; gi < N_SRC; gi = gi + 1) begin : g_ctx_out
      assign ctx_state_w[2*gi+:2] = ctx_state_w_reg[gi];
      assign ctx_res_w[CW*gi+:CW] = ctx_res_w_reg[gi];
      assign ctx_queue_w[5*gi+:5] = ctx_queue_w_reg[gi];
      assign ctx_open[gi] = ctx_state_c_reg[gi] == CTX_OPEN;
      assign ctx_res[CW*gi+:CW] = ctx_res_c_reg[gi];
    end
    for (gi = 0; gi < N_Q; gi = gi + 1) begin : g_queue_out
      assign q_res_w[CW*gi+:CW]   = q_res_w_reg[gi];
      assign q_count_w[LW*gi+:LW] = q_count_w_reg[gi];
      assign queue_res[CW*gi+:CW] = q_res_c_reg[gi];
    end
  endgenerate

  integer i;
  always @(*) begin
    state_next = state_reg;
    index_next = index_reg;
    sweep_off_next = sweep_off_reg;
    init_done_next = init_done_reg;
    seq_valid_w_next = seq_valid_w_reg;
    expected_w_next = expected_w_reg;
    session_w_next = session_w_reg;
    tc_w_next = tc_w_reg;
    tc_code_w_next = tc_code_w_reg;
    entry_we = ctx_we;
    entry_idx = ctx_widx;
    entry_state = ctx_wstate;
    entry_res = ctx_wres;
    entry_queue = ctx_wqueue;
    init_we = 1'b0;
    commit = frame_commit;
    sweep_eep = 1'b0;
    pend_all = pend_inc;

    case (state_reg)
      W_INIT: begin
        // every queue keeps one cell in reserve for its next packet
        if (take_avail != 3'd0) begin
          init_we = 1'b1;
          index_next = index_reg + 5'd1;
          if (index_reg == N_Q[4:0] - 5'd1) begin
            index_next = 5'd0;
            init_done_next = 1'b1;
            state_next = W_RUN;
          end
        end
      end

      W_SWEEP: begin
        // close every open packet with an EEP in its reserved cell
        sweep_eep = ctx_state_w_reg[index_reg] == CTX_OPEN;
        pend_all[EV_EEP] = sweep_eep;
        entry_we = 1'b1;
        entry_idx = index_reg;
        entry_state = CTX_IDLE;
        entry_res = {CW{1'b0}};
        entry_queue = 5'd0;
        index_next = index_reg + 5'd1;
        if (index_reg == N_SRC[4:0] - 5'd1) begin
          index_next = 5'd0;
          state_next = W_RUN;
          commit = sweep_off_reg;
        end
      end

      default: begin
        if (frame_valid) begin
          // a new session closes every packet like a gap, and counts a gap
          // only when frames of it are missing
          seq_valid_w_next = 1'b1;
          expected_w_next  = frame_sequence + 16'd1;
          session_w_next   = frame_session;
          pend_all[EV_GAP] = gap;
          if (gap || new_session) begin
            sweep_off_next = 1'b0;
            state_next = W_SWEEP;
          end
        end
        if (frame_off) begin
          sweep_off_next = 1'b1;
          seq_valid_w_next = 1'b0;
          state_next = W_SWEEP;
        end
        if (tc_write) begin
          tc_w_next = 1'b1;
          tc_code_w_next = tc_code;
        end
      end
    endcase

    if (commit || frame_rollback) begin
      tc_w_next = 1'b0;
    end
    if (frame_rollback) begin
      seq_valid_w_next = seq_valid_c_reg;
      expected_w_next  = expected_c_reg;
      session_w_next   = session_c_reg;
    end
  end

  // events held per frame and paid out one a cycle after the commit
  // The sums are formed from flops alone, and the commit and the event of
  // the cycle, which arrive late from the parser's item head through the
  // writer, only select among them.
  reg [EV_W-1:0] owed_paid[0:N_EV-1];
  reg [EV_W-1:0] owed_moved[0:N_EV-1];
  reg [EV_W-1:0] owed_moved_one[0:N_EV-1];
  reg [EV_W-1:0] pend_one[0:N_EV-1];

  always @(*) begin
    for (i = 0; i < N_EV; i = i + 1) begin
      ev_out[i] = owed_reg[i] != {EV_W{1'b0}};
      owed_paid[i] = owed_reg[i] - {{(EV_W - 1) {1'b0}}, ev_out[i]};
      owed_moved[i] = owed_paid[i] + pend_reg[i];
      owed_moved_one[i] = owed_moved[i] + {{(EV_W - 1) {1'b0}}, 1'b1};
      pend_one[i] = pend_reg[i] + {{(EV_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < N_EV; i = i + 1) begin
        pend_reg[i] <= {EV_W{1'b0}};
        owed_reg[i] <= {EV_W{1'b0}};
      end
    end else begin
      for (i = 0; i < N_EV; i = i + 1) begin
        if (commit) begin
          pend_reg[i] <= {EV_W{1'b0}};
          owed_reg[i] <= pend_all[i] ? owed_moved_one[i] : owed_moved[i];
        end else begin
          owed_reg[i] <= owed_paid[i];
          if (frame_rollback) begin
            pend_reg[i] <= {EV_W{1'b0}};
          end else if (pend_all[i]) begin
            pend_reg[i] <= pend_one[i];
          end
        end
      end
    end
  end

  // queue counts with the cells the writer adds
  // The writer's count arrives late, so it is added to the low three bits
  // alone and the carry selects between the upper bits and their successor,
  // both formed from flops.
  reg [LW-1:0] q_count_base[0:N_Q-1];
  reg [LW-4:0] q_count_upper_next[0:N_Q-1];
  reg [3:0] q_count_low[0:N_Q-1];
  reg [LW-1:0] q_count_added[0:N_Q-1];

  always @(*) begin
    for (i = 0; i < N_Q; i = i + 1) begin
      q_count_base[i] = q_count_w_reg[i] - {{(LW - 1) {1'b0}}, release_valid && release_queue == i[4:0]};
      q_count_upper_next[i] = q_count_base[i][LW-1:3] + {{(LW - 4) {1'b0}}, 1'b1};
      q_count_low[i] = {1'b0, q_count_base[i][2:0]} + {1'b0, (q_add_we && q_add_idx == i[4:0]) ? q_add : 3'd0};
      q_count_added[i] = {q_count_low[i][3] ? q_count_upper_next[i] : q_count_base[i][LW-1:3], q_count_low[i][2:0]};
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
        if (frame_rollback) begin
          ctx_state_w_reg[i] <= ctx_state_c_reg[i];
          ctx_res_w_reg[i]   <= ctx_res_c_reg[i];
          ctx_queue_w_reg[i] <= ctx_queue_c_reg[i];
        end else if (entry_we && entry_idx == i[4:0]) begin
          ctx_state_w_reg[i] <= entry_state;
          ctx_res_w_reg[i]   <= entry_res;
          ctx_queue_w_reg[i] <= entry_queue;
        end
        if (commit) begin
          // the sweep's last entry is written in its commit cycle
          if (entry_we && entry_idx == i[4:0]) begin
            ctx_state_c_reg[i] <= entry_state;
            ctx_res_c_reg[i]   <= entry_res;
            ctx_queue_c_reg[i] <= entry_queue;
          end else begin
            ctx_state_c_reg[i] <= ctx_state_w_reg[i];
            ctx_res_c_reg[i]   <= ctx_res_w_reg[i];
            ctx_queue_c_reg[i] <= ctx_queue_w_reg[i];
          end
        end
      end
      for (i = 0; i < N_Q; i = i + 1) begin
        if (init_we && index_reg == i[4:0]) begin
          q_res_w_reg[i]   <= take_cell0;
          q_res_c_reg[i]   <= take_cell0;
          q_count_w_reg[i] <= {{(LW - 1) {1'b0}}, 1'b1};
          q_count_c_reg[i] <= {{(LW - 1) {1'b0}}, 1'b1};
        end else begin
          if (frame_rollback) begin
            q_res_w_reg[i] <= q_res_c_reg[i];
          end else if (q_res_we && q_widx == i[4:0]) begin
            q_res_w_reg[i] <= q_wres;
          end
          if (commit) begin
            q_res_c_reg[i] <= q_res_w_reg[i];
          end

          if (frame_rollback) begin
            q_count_w_reg[i] <= q_count_c_reg[i] - {{(LW - 1) {1'b0}}, release_valid && release_queue == i[4:0]};
          end else begin
            q_count_w_reg[i] <= q_count_added[i];
          end
          if (commit) begin
            q_count_c_reg[i] <= q_count_w_reg[i] - {{(LW - 1) {1'b0}}, release_valid && release_queue == i[4:0]};
          end else begin
            q_count_c_reg[i] <= q_count_c_reg[i] - {{(LW - 1) {1'b0}}, release_valid && release_queue == i[4:0]};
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
      session_w_reg <= 16'd0;
      session_c_reg <= 16'd0;
      tc_w_reg <= 1'b0;
      tc_code_w_reg <= 8'd0;
      tc_out_reg <= 1'b0;
      tc_out_code_reg <= 8'd0;
    end else begin
      state_reg <= state_next;
      index_reg <= index_next;
      sweep_off_reg <= sweep_off_next;
      init_done_reg <= init_done_next;
      seq_valid_w_reg <= seq_valid_w_next;
      expected_w_reg <= expected_w_next;
      session_w_reg <= session_w_next;
      if (commit) begin
        seq_valid_c_reg <= seq_valid_w_next;
        expected_c_reg  <= expected_w_next;
        session_c_reg   <= session_w_next;
      end
      tc_w_reg <= tc_w_next;
      tc_code_w_reg <= tc_code_w_next;
      tc_out_reg <= commit && tc_w_reg;
      if (commit && tc_w_reg) begin
        tc_out_code_reg <= tc_code_w_reg;
      end
    end
  end

endmodule
