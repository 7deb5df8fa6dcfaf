`include "syw_defs.vh"

module syw_csr_count #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // APB access in its first access cycle, index paddr[8:2]
    input wire       request,
    input wire       request_write,
    input wire       request_global,
    input wire       request_protocol,
    input wire [6:0] request_index,

    // events
    input wire [ `SYW_EV_IN_W*(N_LINKS+1)-1:0] evt_in,
    input wire [  `SYW_EV_GUARD_W*N_LINKS-1:0] evt_guard,
    input wire [`SYW_EV_OUT_W*(N_LINKS+2)-1:0] evt_out,
    input wire [             `SYW_EV_TC_W-1:0] evt_tc,
    input wire [           `SYW_EV_SLOT_W-1:0] evt_slot,
    input wire [             `SYW_EV_LN_W-1:0] evt_ln,
    input wire [             `SYW_EV_TX_W-1:0] evt_tx,
    input wire [             `SYW_EV_RX_W-1:0] evt_rx,
    input wire [           `SYW_EV_SYNC_W-1:0] evt_sync,
    input wire [                          3:0] rt_ecc_corrected,
    input wire [                          3:0] rt_ecc_uncorrectable,
    input wire [                          1:0] sch_ecc_corrected,
    input wire [                          1:0] sch_ecc_uncorrectable,

    // count before the request cycle, two cycles after the request
    output wire [31:0] read_data,
    output wire        read_done
);

  localparam NP = N_LINKS + 2;
  localparam N_LOUT = N_LINKS + 1;
  localparam CNT_W = 32;
  localparam INC_W = 6;
  localparam N_PORT_COUNTS = 4 * NP;
  localparam N_GLOBAL_COUNTS = 59;
  localparam SPILL_REASONS = `SYW_EV_IN_SPILL_WINDOW + 1;
  localparam INPUT_SPILLS = SPILL_REASONS + 1;
  localparam TUNNEL_SPILLS = 4;

  // global counters summed over the ports besides 0 to 13
  localparam G_SPILL_TABLE = 35;
  localparam G_GUARD_CLASS = 49;
  localparam G_SYNC_VALID = 51;

  // two counters a word: port counters, global counters, then the CLASS and
  // UNCLASSIFIED counters of each link in a word of their own
  localparam PORT_WORDS = N_PORT_COUNTS / 2;
  localparam GLOBAL_WORDS = (N_GLOBAL_COUNTS + 1) / 2;
  localparam GLOBAL_BASE = N_PORT_COUNTS;
  localparam PROTOCOL_BASE = 2 * (PORT_WORDS + GLOBAL_WORDS);
  localparam WORDS = PORT_WORDS + GLOBAL_WORDS + N_LINKS;
  localparam N_COUNTS = 2 * WORDS;

  // A word is drained at least every DRAIN_GAP cycles, because an APB access
  // takes the pipeline in one cycle at most and never in two cycles in a row.
  localparam DRAIN_GAP = 2 * WORDS;

  integer i;
  genvar g;

  function integer log2_ceil;
    input integer value;
    integer bits;
    begin
      log2_ceil = 0;
      for (bits = value - 1; bits > 0; bits = bits >> 1) begin
        log2_ceil = log2_ceil + 1;
      end
    end
  endfunction

  // largest increment of a counter in one cycle
  function integer rate;
    input integer counter;
    integer port;
    integer global_index;
    begin
      port = counter >> 2;
      global_index = counter - GLOBAL_BASE;
      if (counter < N_PORT_COUNTS) begin
        case (counter & 3)
          0: rate = port < N_LOUT ? INPUT_SPILLS : TUNNEL_SPILLS;
          1: rate = 1;
          2: rate = port < N_LINKS ? `SYW_EV_GUARD_W : 0;
          default: rate = `SYW_EV_OUT_W;
        endcase
      end else if (counter >= PROTOCOL_BASE) begin
        rate = 1;
      end else if (global_index < 7) begin
        rate = N_LOUT;
      end else if (global_index < 12) begin
        rate = N_LINKS;
      end else if (global_index < 14) begin
        rate = NP;
      end else if (global_index == G_SPILL_TABLE) begin
        rate = N_LOUT;
      end else if (global_index < G_GUARD_CLASS) begin
        rate = 1;
      end else if (global_index < G_SYNC_VALID) begin
        rate = N_LINKS;
      end else if (global_index < N_GLOBAL_COUNTS) begin
        rate = 1;
      end else begin
        rate = 0;
      end
    end
  endfunction

  function integer pending_width;
    input integer counter;
    begin
      pending_width = log2_ceil(rate(counter) * DRAIN_GAP + 1);
    end
  endfunction

  localparam MAX_RATE = NP > INPUT_SPILLS ? NP : INPUT_SPILLS;
  localparam AMOUNT_W = log2_ceil(MAX_RATE * DRAIN_GAP + 1);
  localparam WORD_W = log2_ceil(WORDS);
  localparam COUNT_W = WORD_W + 1;

  function [INC_W-1:0] ones;
    input [31:0] bits;
    integer b;
    begin
      ones = {INC_W{1'b0}};
      for (b = 0; b < 32; b = b + 1) begin
        ones = ones + {{(INC_W - 1) {1'b0}}, bits[b]};
      end
    end
  endfunction

  wire [INC_W*N_COUNTS-1:0] increment;

  // per-port increments: spill, EEP, guard, drain
  generate
    for (g = 0; g < NP; g = g + 1) begin : g_port_increment
      if (g < N_LOUT) begin : g_input
        assign increment[INC_W*(4*g)+:INC_W] = ones(
            {{(32 - INPUT_SPILLS) {1'b0}}, evt_in[`SYW_EV_IN_W*g+`SYW_EV_IN_SPILL_TABLE],
             evt_in[`SYW_EV_IN_W*g+:SPILL_REASONS]}
        );
        assign increment[INC_W*(4*g+1)+:INC_W] = ones(
            {31'd0, evt_in[`SYW_EV_IN_W*g+`SYW_EV_IN_EEP_LINK]}
        );
      end else begin : g_tunnel
        assign increment[INC_W*(4*g)+:INC_W] = ones(
            {28'd0, evt_rx[`SYW_EV_RX_SPILL_TABLE], evt_rx[`SYW_EV_RX_SPILL],
             evt_rx[`SYW_EV_RX_TIMEOUT], evt_tx[`SYW_EV_TX_SPILL]}
        );
        assign increment[INC_W*(4*g+1)+:INC_W] = ones({31'd0, evt_rx[`SYW_EV_RX_EEP_END]});
      end
      if (g < N_LINKS) begin : g_guard
        assign increment[INC_W*(4*g+2)+:INC_W] = ones(
            {{(32 - `SYW_EV_GUARD_W) {1'b0}}, evt_guard[`SYW_EV_GUARD_W*g+:`SYW_EV_GUARD_W]}
        );
      end else begin : g_no_guard
        assign increment[INC_W*(4*g+2)+:INC_W] = {INC_W{1'b0}};
      end
      assign increment[INC_W*(4*g+3)+:INC_W] = ones(
          {30'd0, evt_out[`SYW_EV_OUT_W*g+:`SYW_EV_OUT_W]}
      );
    end
  endgenerate

  // global increments, summed over the ports
  reg [32*`SYW_EV_IN_W-1:0] in_columns;
  reg [32*`SYW_EV_GUARD_W-1:0] guard_columns;
  reg [32*`SYW_EV_OUT_W-1:0] out_columns;
  integer e;

  always @* begin
    in_columns = {32 * `SYW_EV_IN_W{1'b0}};
    guard_columns = {32 * `SYW_EV_GUARD_W{1'b0}};
    out_columns = {32 * `SYW_EV_OUT_W{1'b0}};
    for (i = 0; i < N_LOUT; i = i + 1) begin
      for (e = 0; e < `SYW_EV_IN_W; e = e + 1) begin
        in_columns[32*e+i] = evt_in[`SYW_EV_IN_W*i+e];
      end
    end
    for (i = 0; i < N_LINKS; i = i + 1) begin
      for (e = 0; e < `SYW_EV_GUARD_W; e = e + 1) begin
        guard_columns[32*e+i] = evt_guard[`SYW_EV_GUARD_W*i+e];
      end
    end
    for (i = 0; i < NP; i = i + 1) begin
      for (e = 0; e < `SYW_EV_OUT_W; e = e + 1) begin
        out_columns[32*e+i] = evt_out[`SYW_EV_OUT_W*i+e];
      end
    end
  end

  // one event a cycle each, at their counter numbers
  wire [N_GLOBAL_COUNTS-1:0] single_events = {
    evt_tc[`SYW_EV_TC_MARK_OUT_OF_SEQ],
    evt_tc[`SYW_EV_TC_MARK_DUPLICATE],
    evt_sync,
    2'b00,
    sch_ecc_uncorrectable,
    sch_ecc_corrected,
    rt_ecc_uncorrectable,
    rt_ecc_corrected,
    evt_rx[`SYW_EV_RX_SPILL_TABLE],
    1'b0,
    evt_rx[`SYW_EV_RX_TIMEOUT:0],
    evt_tx,
    evt_ln,
    evt_slot,
    evt_tc[`SYW_EV_TC_MASTER_IGNORED],
    evt_tc[`SYW_EV_TC_OUT_OF_SEQ],
    {14{1'b0}}
  };

  generate
    for (g = 0; g < 2 * GLOBAL_WORDS; g = g + 1) begin : g_global_increment
      if (g < 7) begin : g_input
        assign increment[INC_W*(GLOBAL_BASE+g)+:INC_W] = ones(in_columns[32*g+:32]);
      end else if (g < 12) begin : g_guard
        assign increment[INC_W*(GLOBAL_BASE+g)+:INC_W] = ones(guard_columns[32*(g-7)+:32]);
      end else if (g < 14) begin : g_output
        assign increment[INC_W*(GLOBAL_BASE+g)+:INC_W] = ones(out_columns[32*(g-12)+:32]);
      end else if (g == G_SPILL_TABLE) begin : g_spill_table
        assign increment[INC_W*(GLOBAL_BASE+g)+:INC_W] = ones(
            in_columns[32*`SYW_EV_IN_SPILL_TABLE+:32]
        );
      end else if (g >= G_GUARD_CLASS && g < G_SYNC_VALID) begin : g_guard_protocol
        assign increment[INC_W*(GLOBAL_BASE+g)+:INC_W] = ones(
            guard_columns[32*(g-G_GUARD_CLASS+`SYW_EV_GUARD_CLASS)+:32]
        );
      end else if (g < N_GLOBAL_COUNTS) begin : g_single
        assign increment[INC_W*(GLOBAL_BASE+g)+:INC_W] = {{(INC_W - 1) {1'b0}}, single_events[g]};
      end else begin : g_none
        assign increment[INC_W*(GLOBAL_BASE+g)+:INC_W] = {INC_W{1'b0}};
      end
    end
  endgenerate

  // per-protocol discards of each link
  generate
    for (g = 0; g < N_LINKS; g = g + 1) begin : g_protocol_increment
      assign increment[INC_W*(PROTOCOL_BASE+2*g)+:INC_W] = {
        {(INC_W - 1) {1'b0}}, evt_guard[`SYW_EV_GUARD_W*g+`SYW_EV_GUARD_CLASS]
      };
      assign increment[INC_W*(PROTOCOL_BASE+2*g+1)+:INC_W] = {
        {(INC_W - 1) {1'b0}}, evt_guard[`SYW_EV_GUARD_W*g+`SYW_EV_GUARD_UNCLASSIFIED]
      };
    end
  endgenerate

  // drain choice: the APB request, else the next word in turn
  reg [WORD_W-1:0] drain_word_reg;
  reg [WORD_W-1:0] drain_word_next;

  wire [7:0] request_base = request_protocol ? PROTOCOL_BASE[7:0]
                          : request_global ? GLOBAL_BASE[7:0] : 8'd0;
  wire [7:0] request_offset = request_global || request_protocol ? {2'b00, request_index[5:0]}
                                                                 : {1'b0, request_index};
  wire [7:0] request_wide = request_base + request_offset;
  wire [COUNT_W-1:0] request_count = request_wide[COUNT_W-1:0];
  wire [WORD_W-1:0] request_word = request_count[COUNT_W-1:1];
  wire [WORD_W-1:0] selected_word = request ? request_word : drain_word_reg;
  wire drain_last = drain_word_reg == WORDS[WORD_W-1:0] - 1'b1;

  always @* begin
    drain_word_next = drain_word_reg;
    if (!request || request_word == drain_word_reg) begin
      drain_word_next = drain_last ? {WORD_W{1'b0}} : drain_word_reg + 1'b1;
    end
  end

  // pending events of each counter; a drained counter keeps only the
  // increment of its drain cycle
  wire [AMOUNT_W*N_COUNTS-1:0] amount;
  wire [         N_COUNTS-1:0] pending_wrap;

  generate
    for (g = 0; g < N_COUNTS; g = g + 1) begin : g_pending
      if (rate(g) > 0) begin : g_count
        localparam PENDING_W = pending_width(g);
        localparam [WORD_W-1:0] WORD_INDEX = g[WORD_W:1];

        reg [PENDING_W-1:0] pending_reg;
        wire [  PENDING_W:0] pending_sum = {1'b0, pending_reg} + {{(PENDING_W + 1 - INC_W) {1'b0}}, increment[INC_W*g+:INC_W]};
        wire drain = selected_word == WORD_INDEX;

        always @(posedge clk) begin
          if (!rst_n) begin
            pending_reg <= {PENDING_W{1'b0}};
          end else if (drain) begin
            pending_reg <= {{(PENDING_W - INC_W) {1'b0}}, increment[INC_W*g+:INC_W]};
          end else begin
            pending_reg <= pending_sum[PENDING_W-1:0];
          end
        end

        assign amount[AMOUNT_W*g+:AMOUNT_W] = {{(AMOUNT_W - PENDING_W) {1'b0}}, pending_reg};
        assign pending_wrap[g] = pending_sum[PENDING_W];
      end else begin : g_none
        assign amount[AMOUNT_W*g+:AMOUNT_W] = {AMOUNT_W{1'b0}};
        assign pending_wrap[g] = 1'b0;
      end
    end
  endgenerate

  // read-modify-write: read in the drain cycle, add and write in the next
  reg [WORDS-1:0] word_valid_reg;
  reg update_valid_reg;
  reg [WORD_W-1:0] update_word_reg;
  reg [AMOUNT_W-1:0] update_amount0_reg;
  reg [AMOUNT_W-1:0] update_amount1_reg;
  reg [1:0] update_clear_reg;
  reg update_read_reg;
  reg update_half_reg;
  reg update_base_valid_reg;
  reg last_valid_reg;
  reg [WORD_W-1:0] last_word_reg;
  reg [2*CNT_W-1:0] last_data_reg;
  reg [CNT_W-1:0] read_data_reg;
  reg read_done_reg;

  wire [2*CNT_W-1:0] ram_rdata;

  // the word written in the previous cycle was read before that write
  wire forward = last_valid_reg && last_word_reg == update_word_reg;
  wire [     2*CNT_W-1:0] base = forward ? last_data_reg
                                : update_base_valid_reg ? ram_rdata : {2 * CNT_W{1'b0}};
  wire [       CNT_W-1:0] sum0 = update_clear_reg[0] ? {CNT_W{1'b0}}
                                : base[CNT_W-1:0] + {{(CNT_W - AMOUNT_W) {1'b0}}, update_amount0_reg};
  wire [       CNT_W-1:0] sum1 = update_clear_reg[1] ? {CNT_W{1'b0}}
                                : base[2*CNT_W-1:CNT_W] + {{(CNT_W - AMOUNT_W) {1'b0}}, update_amount1_reg};
  wire [2*CNT_W-1:0] ram_wdata = {sum1, sum0};

  wire [2*AMOUNT_W*WORDS-1:0] word_amount = amount;
  wire [2*AMOUNT_W-1:0] selected_amount = word_amount[2*AMOUNT_W*selected_word+:2*AMOUNT_W];

  syw_ram_1r1w #(
      .WORDS (WORDS),
      .WIDTH (2 * CNT_W),
      .ADDR_W(WORD_W)
  ) u_ram (
      .clk  (clk),
      .ren  (1'b1),
      .raddr(selected_word),
      .rdata(ram_rdata),
      .wen  (update_valid_reg),
      .waddr(update_word_reg),
      .wdata(ram_wdata),
      .wmask({2 * CNT_W{1'b1}})
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_word_reg <= {WORD_W{1'b0}};
      word_valid_reg <= {WORDS{1'b0}};
      update_valid_reg <= 1'b0;
      update_word_reg <= {WORD_W{1'b0}};
      update_amount0_reg <= {AMOUNT_W{1'b0}};
      update_amount1_reg <= {AMOUNT_W{1'b0}};
      update_clear_reg <= 2'b00;
      update_read_reg <= 1'b0;
      update_half_reg <= 1'b0;
      update_base_valid_reg <= 1'b0;
      last_valid_reg <= 1'b0;
      last_word_reg <= {WORD_W{1'b0}};
      last_data_reg <= {2 * CNT_W{1'b0}};
      read_data_reg <= {CNT_W{1'b0}};
      read_done_reg <= 1'b0;
    end else begin
      drain_word_reg <= drain_word_next;
      update_valid_reg <= 1'b1;
      update_word_reg <= selected_word;
      update_amount0_reg <= selected_amount[AMOUNT_W-1:0];
      update_amount1_reg <= selected_amount[2*AMOUNT_W-1:AMOUNT_W];
      update_clear_reg[0] <= request && request_write && !request_count[0];
      update_clear_reg[1] <= request && request_write && request_count[0];
      update_read_reg <= request && !request_write;
      update_half_reg <= request_count[0];
      update_base_valid_reg <= word_valid_reg[selected_word];
      if (update_valid_reg) begin
        word_valid_reg[update_word_reg] <= 1'b1;
      end
      last_valid_reg <= update_valid_reg;
      last_word_reg  <= update_word_reg;
      last_data_reg  <= ram_wdata;
      if (update_read_reg) begin
        read_data_reg <= update_half_reg ? sum1 : sum0;
      end
      read_done_reg <= update_read_reg;
    end
  end

  assign read_data = read_data_reg;
  assign read_done = read_done_reg;

endmodule
