`include "syw_defs.vh"

module syw_slot #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // controls
    input wire                  cfg_master,
    input wire                  cfg_backbone,
    input wire [`SYW_DTS_W-1:0] cfg_dts,
    input wire                  cfg_dts_write,
    input wire [`SYW_CTS_W-1:0] cfg_cts,
    input wire [`SYW_CTS_W-1:0] cfg_k,
    input wire [`SYW_TOL_W-1:0] cfg_tol,

    // time-codes from syw_tcode
    input wire tc_seq,
    input wire tc_jump,

    // shadow bank window
    input  wire                                  sch_read,
    input  wire                                  sch_write,
    input  wire [               `SYW_SLOT_W-1:0] sch_row,
    input  wire [                   N_LINKS+3:0] sch_wdata,
    input  wire [                   N_LINKS+3:0] sch_wmask,
    output wire [                   N_LINKS+3:0] sch_rdata,
    input  wire [`SYW_CLASS_GROUPS(N_LINKS)-1:0] sch_class_sel,
    input  wire [                 4*N_LINKS-1:0] sch_class_wdata,
    output wire [                 4*N_LINKS-1:0] sch_class_rdata,
    output wire                                  sch_err,
    output wire                                  sch_ready,
    input  wire                                  swap_req,
    output wire                                  swap_pending,
    output wire                                  active_bank,

    // table protection
    input  wire                          scrub_step,
    output wire                          scrub_busy,
    output wire                          scrub_wrap,
    input  wire                          inj_arm,
    input  wire                          inj_double,
    input  wire [    `SYW_ECC_BIT_W-1:0] inj_bit_a,
    input  wire [    `SYW_ECC_BIT_W-1:0] inj_bit_b,
    output wire                          inj_taken,
    output wire [                   1:0] ecc_corrected,
    output wire [                   1:0] ecc_uncorrectable,
    output wire [     2*`SYW_SLOT_W-1:0] ecc_row,
    output wire [2*`SYW_SCH_FIELD_W-1:0] ecc_field,
    output wire [2*`SYW_ECC_FOUND_W-1:0] ecc_found,

    // published schedule
    output wire                   synced,
    output wire                   synced_ahead,
    output wire [`SYW_SLOT_W-1:0] slot_index,
    output wire [    N_LINKS+3:0] row_cur,
    output wire [    N_LINKS+3:0] row_next,
    output wire [  4*N_LINKS-1:0] row_cur_class,
    output wire [  4*N_LINKS-1:0] row_next_class,
    output wire                   closing,
    output wire                   slot_start,
    output wire                   epoch_start,

    // status and events
    output wire [    `SYW_DTS_W-1:0] dts_current,
    output wire                      early_flag,
    output wire                      late_flag,
    output wire [`SYW_EV_SLOT_W-1:0] evt
);

  localparam ROW_W = N_LINKS + 4;
  localparam CLASS_ROW_W = `SYW_CLASSES * N_LINKS;
  localparam SLOT_W = `SYW_SLOT_W;
  localparam TIME_W = 32;
  localparam FIX_W = TIME_W + `SYW_DTS_FRAC_W;

  wire                   int_synced;
  wire                   int_slot_start;
  wire                   int_epoch_start;
  wire [     SLOT_W-1:0] int_slot;
  wire [      ROW_W-1:0] int_row;
  wire [CLASS_ROW_W-1:0] int_row_class;

  wire                   div_start;
  wire [      FIX_W-1:0] div_dividend;
  wire [ `SYW_CTS_W-1:0] div_divisor;
  wire                   div_done;
  wire [      FIX_W-1:0] div_quotient;

  syw_slot_timer #(
      .TIME_W(TIME_W),
      .FIX_W (FIX_W)
  ) u_timer (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_master(cfg_master),
      .cfg_backbone(cfg_backbone),
      .cfg_dts(cfg_dts),
      .cfg_dts_write(cfg_dts_write),
      .cfg_cts(cfg_cts),
      .cfg_k(cfg_k),
      .cfg_tol(cfg_tol),
      .tc_seq(tc_seq),
      .tc_jump(tc_jump),
      .div_start(div_start),
      .div_dividend(div_dividend),
      .div_divisor(div_divisor),
      .div_done(div_done),
      .div_quotient(div_quotient),
      .int_synced(int_synced),
      .int_slot_start(int_slot_start),
      .int_epoch_start(int_epoch_start),
      .int_slot(int_slot),
      .dts_current(dts_current),
      .early_flag(early_flag),
      .late_flag(late_flag),
      .evt(evt)
  );

  syw_slot_div #(
      .NUM_W(FIX_W),
      .DEN_W(`SYW_CTS_W)
  ) u_div (
      .clk(clk),
      .rst_n(rst_n),
      .start(div_start),
      .dividend(div_dividend),
      .divisor(div_divisor),
      .done(div_done),
      .quotient(div_quotient)
  );

  syw_slot_bank #(
      .N_LINKS(N_LINKS)
  ) u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .sch_read(sch_read),
      .sch_write(sch_write),
      .sch_row(sch_row),
      .sch_wdata(sch_wdata),
      .sch_wmask(sch_wmask),
      .sch_rdata(sch_rdata),
      .sch_class_sel(sch_class_sel),
      .sch_class_wdata(sch_class_wdata),
      .sch_class_rdata(sch_class_rdata),
      .sch_err(sch_err),
      .sch_ready(sch_ready),
      .swap_req(swap_req),
      .swap_pending(swap_pending),
      .active_bank(active_bank),
      .scrub_step(scrub_step),
      .scrub_busy(scrub_busy),
      .scrub_wrap(scrub_wrap),
      .inj_arm(inj_arm),
      .inj_double(inj_double),
      .inj_bit_a(inj_bit_a),
      .inj_bit_b(inj_bit_b),
      .inj_taken(inj_taken),
      .ecc_corrected(ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .ecc_row(ecc_row),
      .ecc_field(ecc_field),
      .ecc_found(ecc_found),
      .slot_start(int_slot_start),
      .epoch_start(int_epoch_start),
      .slot(int_slot),
      .row(int_row),
      .row_class(int_row_class)
  );

  // published three cycles later
  reg                   synced_d1_reg;
  reg                   synced_d2_reg;
  reg                   synced_d3_reg;
  reg [     SLOT_W-1:0] slot_d1_reg;
  reg [     SLOT_W-1:0] slot_d2_reg;
  reg [     SLOT_W-1:0] slot_d3_reg;
  reg [      ROW_W-1:0] row_d1_reg;
  reg [      ROW_W-1:0] row_d2_reg;
  reg [      ROW_W-1:0] row_d3_reg;
  reg [CLASS_ROW_W-1:0] class_d1_reg;
  reg [CLASS_ROW_W-1:0] class_d2_reg;
  reg [CLASS_ROW_W-1:0] class_d3_reg;
  reg                   slot_start_d1_reg;
  reg                   slot_start_d2_reg;
  reg                   slot_start_d3_reg;
  reg                   epoch_start_d1_reg;
  reg                   epoch_start_d2_reg;
  reg                   epoch_start_d3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      synced_d1_reg <= 1'b0;
      synced_d2_reg <= 1'b0;
      synced_d3_reg <= 1'b0;
      slot_d1_reg <= {SLOT_W{1'b0}};
      slot_d2_reg <= {SLOT_W{1'b0}};
      slot_d3_reg <= {SLOT_W{1'b0}};
      row_d1_reg <= {ROW_W{1'b0}};
      row_d2_reg <= {ROW_W{1'b0}};
      row_d3_reg <= {ROW_W{1'b0}};
      class_d1_reg <= {CLASS_ROW_W{1'b0}};
      class_d2_reg <= {CLASS_ROW_W{1'b0}};
      class_d3_reg <= {CLASS_ROW_W{1'b0}};
      slot_start_d1_reg <= 1'b0;
      slot_start_d2_reg <= 1'b0;
      slot_start_d3_reg <= 1'b0;
      epoch_start_d1_reg <= 1'b0;
      epoch_start_d2_reg <= 1'b0;
      epoch_start_d3_reg <= 1'b0;
    end else begin
      synced_d1_reg <= int_synced;
      synced_d2_reg <= synced_d1_reg;
      synced_d3_reg <= synced_d2_reg;
      slot_d1_reg <= int_slot;
      slot_d2_reg <= slot_d1_reg;
      slot_d3_reg <= slot_d2_reg;
      row_d1_reg <= int_row;
      row_d2_reg <= row_d1_reg;
      row_d3_reg <= row_d2_reg;
      class_d1_reg <= int_row_class;
      class_d2_reg <= class_d1_reg;
      class_d3_reg <= class_d2_reg;
      slot_start_d1_reg <= int_slot_start;
      slot_start_d2_reg <= slot_start_d1_reg;
      slot_start_d3_reg <= slot_start_d2_reg;
      epoch_start_d1_reg <= int_epoch_start;
      epoch_start_d2_reg <= epoch_start_d1_reg;
      epoch_start_d3_reg <= epoch_start_d2_reg;
    end
  end

  assign synced = synced_d3_reg;
  assign slot_index = slot_d3_reg;
  assign row_cur = row_d3_reg;
  assign row_cur_class = class_d3_reg;
  assign slot_start = slot_start_d3_reg;
  assign epoch_start = epoch_start_d3_reg;

  // lookahead, all from flops: a published start one or two cycles away, and
  // the row and sync state published two cycles later
  assign closing = slot_start_d1_reg | slot_start_d2_reg;
  assign row_next = row_d1_reg;
  assign row_next_class = class_d1_reg;
  assign synced_ahead = synced_d1_reg;

endmodule
