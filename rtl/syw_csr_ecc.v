`include "syw_defs.vh"

module syw_csr_ecc (
    input wire clk,
    input wire rst_n,

    // register access, word index paddr[7:2]
    input  wire        write,
    input  wire [ 5:0] word,
    input  wire [21:0] pwdata,
    output reg  [31:0] read_data,

    // scrub pacer
    input  wire rt_ready,
    input  wire sch_ready,
    output wire rt_scrub_step,
    input  wire rt_scrub_busy,
    input  wire rt_scrub_wrap,
    output wire sch_scrub_step,
    input  wire sch_scrub_busy,
    input  wire sch_scrub_wrap,

    // error injection
    output wire                      rt_inj_arm,
    output wire                      sch_inj_arm,
    output wire                      inj_double,
    output wire [               1:0] inj_copy,
    output wire [`SYW_ECC_BIT_W-1:0] inj_bit_a,
    output wire [`SYW_ECC_BIT_W-1:0] inj_bit_b,
    input  wire                      rt_inj_taken,
    input  wire                      sch_inj_taken,

    // errors found
    input wire [                     3:0] rt_ecc_corrected,
    input wire [                     3:0] rt_ecc_uncorrectable,
    input wire [                    31:0] rt_ecc_index,
    input wire [                     7:0] rt_ecc_found,
    input wire [                     1:0] sch_ecc_corrected,
    input wire [                     1:0] sch_ecc_uncorrectable,
    input wire [                    11:0] sch_ecc_row,
    input wire [  2*`SYW_SCH_FIELD_W-1:0] sch_ecc_field,
    input wire [                     3:0] sch_ecc_found
);

  localparam [5:0] W_SCRUB = 6'd24;
  localparam [5:0] W_SCRUB_PASS = 6'd25;
  localparam [5:0] W_ECC_LOG = 6'd26;
  localparam [5:0] W_ECC_INJECT = 6'd27;

  localparam LOG_W = 19;
  localparam WORD_W = `SYW_SCH_FIELD_W;
  localparam SOURCES = 6;

  integer i;

  // scrub pacer

  reg  [`SYW_SCRUB_W-1:0] interval_reg;
  reg  [`SYW_SCRUB_W-1:0] elapsed_reg;
  reg                     schedule_phase_reg;
  reg                     step_reg;
  reg  [            31:0] pass_reg;

  // The step output is registered, so the choice is made a cycle early. A
  // unit is busy only after a step, so a unit idle now and not stepped now
  // is still idle when the step arrives.
  wire                    target_busy = schedule_phase_reg ? sch_scrub_busy : rt_scrub_busy;
  wire                    target_ready = schedule_phase_reg ? sch_ready : rt_ready;
  wire                    wrapping = rt_scrub_wrap || sch_scrub_wrap;
  wire [  `SYW_SCRUB_W:0] elapsed_after = {1'b0, elapsed_reg} + 1'b1;
  wire                    due = interval_reg != {`SYW_SCRUB_W{1'b0}}
                             && elapsed_after >= {1'b0, interval_reg};
  wire                    step_next = due && target_ready && !target_busy && !step_reg && !wrapping;

  always @(posedge clk) begin
    if (!rst_n) begin
      interval_reg <= {`SYW_SCRUB_W{1'b0}};
      elapsed_reg <= {`SYW_SCRUB_W{1'b1}};
      schedule_phase_reg <= 1'b0;
      step_reg <= 1'b0;
      pass_reg <= 32'd0;
    end else begin
      if (write && word == W_SCRUB) begin
        interval_reg <= pwdata[`SYW_SCRUB_W-1:0];
      end

      step_reg <= step_next;
      if (step_reg) begin
        elapsed_reg <= {{(`SYW_SCRUB_W - 1) {1'b0}}, 1'b1};
      end else if (elapsed_reg != {`SYW_SCRUB_W{1'b1}}) begin
        elapsed_reg <= elapsed_reg + 1'b1;
      end

      if (!schedule_phase_reg && rt_scrub_wrap) begin
        schedule_phase_reg <= 1'b1;
      end
      if (schedule_phase_reg && sch_scrub_wrap) begin
        schedule_phase_reg <= 1'b0;
        pass_reg <= pass_reg + 32'd1;
      end
    end
  end

  assign rt_scrub_step  = step_reg && !schedule_phase_reg;
  assign sch_scrub_step = step_reg && schedule_phase_reg;

  // error injection

  reg [21:0] inject_reg;
  wire inject_store = inject_reg[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      inject_reg <= 22'd0;
    end else if (write && word == W_ECC_INJECT) begin
      inject_reg <= {pwdata[21:16], 2'b00, pwdata[13:8], 2'b00, pwdata[5:4], 1'b0, pwdata[2:0]};
    end else if ((rt_inj_taken && !inject_store) || (sch_inj_taken && inject_store)) begin
      inject_reg[0] <= 1'b0;
    end
  end

  assign rt_inj_arm = inject_reg[0] && !inject_store;
  assign sch_inj_arm = inject_reg[0] && inject_store;
  assign inj_double = inject_reg[1];
  assign inj_copy = inject_reg[5:4];
  assign inj_bit_a = inject_reg[13:8];
  assign inj_bit_b = inject_reg[21:16];

  // error log

  // candidate entries in log priority order: routing copies 0 to 3, then
  // schedule banks 0 and 1
  reg [LOG_W*SOURCES-1:0] entries;
  reg [SOURCES-1:0] found;
  reg [SOURCES-1:0] found_bad;
  reg [WORD_W-1:0] schedule_word;

  always @* begin
    entries = {LOG_W * SOURCES{1'b0}};
    schedule_word = {WORD_W{1'b0}};
    for (i = 0; i < 4; i = i + 1) begin
      found[i] = rt_ecc_corrected[i] || rt_ecc_uncorrectable[i];
      found_bad[i] = rt_ecc_uncorrectable[i];
      entries[LOG_W*i+:LOG_W] = {{WORD_W{1'b0}}, rt_ecc_index[8*i+:8], rt_ecc_found[2*i+:2],
                                 1'b0, i[1:0], `SYW_ECC_STORE_ROUTE, rt_ecc_uncorrectable[i],
                                 1'b1};
    end
    for (i = 0; i < 2; i = i + 1) begin
      found[4+i] = sch_ecc_corrected[i] || sch_ecc_uncorrectable[i];
      found_bad[4+i] = sch_ecc_uncorrectable[i];
      schedule_word = sch_ecc_field[WORD_W*i+:WORD_W];
      entries[LOG_W*(4+i)+:LOG_W] = {schedule_word, 2'b00, sch_ecc_row[6*i+:6],
                                     sch_ecc_found[2*i+:2], schedule_word == `SYW_SCH_FIELD_PROTO,
                                     1'b0, i[0], `SYW_ECC_STORE_SCHED, sch_ecc_uncorrectable[i],
                                     1'b1};
    end
  end

  reg [LOG_W-1:0] first_any;
  reg [LOG_W-1:0] first_bad;

  always @* begin
    first_any = {LOG_W{1'b0}};
    first_bad = {LOG_W{1'b0}};
    for (i = SOURCES - 1; i >= 0; i = i - 1) begin
      if (found[i]) first_any = entries[LOG_W*i+:LOG_W];
      if (found_bad[i]) first_bad = entries[LOG_W*i+:LOG_W];
    end
  end

  reg [LOG_W-1:0] log_reg;
  reg [LOG_W-1:0] log_kept;
  reg [LOG_W-1:0] log_next;

  // Errors of one cycle are taken in priority order, so an uncorrectable
  // error replaces a corrected one found in the same cycle. An error in the
  // clear cycle is logged after the clear.
  always @* begin
    log_kept = log_reg;
    if (write && word == W_ECC_LOG && pwdata[0]) begin
      log_kept = {LOG_W{1'b0}};
    end
    log_next = log_kept;
    if (!log_kept[0] && |found) begin
      log_next = |found_bad ? first_bad : first_any;
    end else if (log_kept[0] && !log_kept[1] && |found_bad) begin
      log_next = first_bad;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      log_reg <= {LOG_W{1'b0}};
    end else begin
      log_reg <= log_next;
    end
  end

  // read data
  always @* begin
    read_data = 32'd0;
    case (word)
      W_SCRUB: read_data[`SYW_SCRUB_W-1:0] = interval_reg;
      W_SCRUB_PASS: read_data = pass_reg;
      W_ECC_LOG: read_data[LOG_W-1:0] = log_reg;
      W_ECC_INJECT: read_data[21:0] = inject_reg;
      default: ;
    endcase
  end

endmodule
