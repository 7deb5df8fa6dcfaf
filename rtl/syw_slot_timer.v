`include "syw_defs.vh"

module syw_slot_timer #(
    parameter TIME_W = 32,
    parameter FIX_W  = 40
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

    // time-codes
    input wire tc_seq,
    input wire tc_jump,

    // divider
    output wire                  div_start,
    output wire [     FIX_W-1:0] div_dividend,
    output wire [`SYW_CTS_W-1:0] div_divisor,
    input  wire                  div_done,
    input  wire [     FIX_W-1:0] div_quotient,

    // internal timeline
    output wire                   int_synced,
    output wire                   int_slot_start,
    output wire                   int_epoch_start,
    output wire [`SYW_SLOT_W-1:0] int_slot,

    // status and events
    output wire [    `SYW_DTS_W-1:0] dts_current,
    output wire                      early_flag,
    output wire                      late_flag,
    output wire [`SYW_EV_SLOT_W-1:0] evt
);

  localparam DTS_W = `SYW_DTS_W;
  localparam FRAC_W = `SYW_DTS_FRAC_W;
  localparam CTS_W = `SYW_CTS_W;
  localparam SLOT_W = `SYW_SLOT_W;
  localparam MUL_W = DTS_W + CTS_W;
  localparam PROD_W = DTS_W + CTS_W;
  localparam CAND_W = FIX_W + 2;

  localparam [TIME_W-1:0] TIME_MAX = {TIME_W{1'b1}};
  localparam [DTS_W-1:0] DTS_RESET = 34'd1088000;
  localparam [CTS_W-1:0] CTS_MIN = 7'd2;
  localparam [CTS_W-1:0] CTS_MAX = 7'd64;
  localparam [CTS_W-1:0] KHALF_MIN = 7'd1;
  localparam [DTS_W-1:0] RESYNC_MIN = `SYW_DTS_CALC_MIN >> FRAC_W;
  localparam [DTS_W-1:0] RESYNC_LIM = `SYW_DTS_CALC_MAX + 1'b1;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam [1:0] ST_MASTER = 2'd3;

  localparam [1:0] DIV_LATE = 2'd0;
  localparam [1:0] DIV_EARLY = 2'd1;
  localparam [1:0] DIV_RESYNC = 2'd2;

  // state
  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg synced_reg;
  reg synced_next;
  reg master_reg;
  reg backbone_reg;
  reg [1:0] irr_run_reg;
  reg [1:0] irr_run_next;

  // timeline
  reg [TIME_W-1:0] t_reg;
  reg [TIME_W-1:0] t_next;
  reg [SLOT_W-1:0] slot_reg;
  reg [SLOT_W-1:0] slot_next;
  reg timer_start_reg;
  reg timer_epoch_reg;
  reg by_timer_reg;
  reg by_timer_next;
  reg ontime_reg;
  reg ontime_next;
  reg [FIX_W-1:0] bound_reg;
  reg [FIX_W-1:0] bound_next;
  reg bound_load;
  reg [TIME_W-1:0] bound_m1_reg;
  reg bound_ok_reg;

  // epoch configuration
  reg [DTS_W-1:0] dts_reg;
  reg [DTS_W-1:0] dts_next;
  reg dts_pend_reg;
  reg [CTS_W-1:0] cts_reg;
  reg [SLOT_W-1:0] cts_last_reg;
  reg [CTS_W-1:0] khalf_reg;
  reg [CTS_W-1:0] early_from_reg;

  // C_TS and K, two cycles after the ports
  reg [CTS_W-1:0] cts_d1_reg;
  reg [CTS_W-1:0] cts_d2_reg;
  reg [CTS_W-1:0] k_d1_reg;
  reg [CTS_W-1:0] k_d2_reg;

  // range bounds of a code that divides
  reg [DTS_W-1:0] lim_early_reg;
  reg [DTS_W-1:0] lim_late_reg;
  reg [PROD_W-1:0] prod_early_reg;
  reg [PROD_W-1:0] prod_late_reg;
  reg [PROD_W-1:0] prod_resync_reg;
  reg [16:0] resync_min_reg;
  reg [TIME_W-1:0] to_end_reg;
  reg [1:0] dts_loaded_reg;

  // epoch length
  reg mul_busy_reg;
  reg [MUL_W-1:0] mul_acc_reg;
  reg [MUL_W-1:0] mul_add_reg;
  reg [CTS_W-1:0] mul_bits_reg;
  reg [TIME_W-1:0] epoch_len_reg;

  // correction in flight
  reg div_live_reg;
  reg div_live_next;
  reg [1:0] div_kind_reg;
  reg [DTS_W-1:0] div_base_reg;
  reg cand_valid_reg;
  reg [CAND_W-1:0] cand_reg;

  // watchdogs and events
  reg wd_valid_reg;
  reg wd_early_reg;
  reg [TIME_W-1:0] wd_dt_reg;
  reg early_reg;
  reg early_next;
  reg late_reg;
  reg late_next;
  reg [`SYW_EV_SLOT_W-1:0] evt_reg;
  reg [`SYW_EV_SLOT_W-1:0] evt_next;

  // configured values made safe
  wire [DTS_W-1:0] dts_cfg;
  wire [CTS_W-1:0] cts_port;
  wire [CTS_W-1:0] cts_cfg;
  wire [CTS_W-1:0] k_limited;
  wire [CTS_W-2:0] khalf_raw;
  wire [CTS_W-1:0] khalf_cfg;

  assign dts_cfg = (cfg_dts < `SYW_DTS_CFG_MIN) ? `SYW_DTS_CFG_MIN :
      (cfg_dts > `SYW_DTS_CFG_MAX) ? `SYW_DTS_CFG_MAX : cfg_dts;
  assign cts_port = (cfg_cts < CTS_MIN) ? CTS_MIN : (cfg_cts > CTS_MAX) ? CTS_MAX : cfg_cts;
  assign cts_cfg = cts_d2_reg;
  assign k_limited = (k_d2_reg > cts_cfg) ? cts_cfg : k_d2_reg;
  assign khalf_raw = k_limited[CTS_W-1:1];
  assign khalf_cfg = (khalf_raw == 0) ? KHALF_MIN : {1'b0, khalf_raw};

  // mode changes
  // Entering backbone mode leaves the engine as leaving master mode does. A
  // code from the old mode that reaches the engine in that cycle is dropped.
  wire master_mode = cfg_master & ~cfg_backbone;
  wire backbone_entry = cfg_backbone & ~backbone_reg;
  wire master_entry = master_mode & ~master_reg;
  wire master_exit = (~master_mode & (state_reg == ST_MASTER)) | backbone_entry;
  wire code = tc_seq & ~master_mode & (state_reg != ST_MASTER) & ~backbone_entry;
  wire in_idle = state_reg == ST_IDLE;
  wire in_run = state_reg == ST_RUN;
  wire in_wait = state_reg == ST_WAIT;

  // time-code cases
  wire code_first = code & in_idle;
  wire code_resync = code & in_wait;
  wire code_ontime = code & in_run & timer_epoch_reg;
  wire early_slot = {1'b0, slot_reg} >= early_from_reg;
  wire code_early = code & in_run & ~timer_epoch_reg & early_slot;
  wire code_late = code & in_run & ~timer_epoch_reg & by_timer_reg & ({1'b0, slot_reg} < khalf_reg);
  wire code_irrelevant = code & in_run & ~code_ontime & ~code_early & ~code_late;
  wire code_third = code_irrelevant & (irr_run_reg == 2'd2);
  wire code_relevant = code_first | code_resync | code_ontime | code_early | code_late;
  wire jump_restart = tc_jump & ~tc_seq & ~master_mode & in_wait & ~backbone_entry;

  wire code_epoch = code_first | code_resync | code_early | code_late | code_third;
  wire force_epoch = code_epoch | master_entry;
  wire epoch_now = force_epoch | timer_epoch_reg;
  wire divide_now = code_resync | code_early | code_late;

  wire [TIME_W-1:0] early_dt = epoch_len_reg - t_reg;

  // range of the computed D_TS, decided in the code's own cycle
  // floor(dt x 256 / C_TS) <= L exactly when dt x 256 < (L + 1) x C_TS, and the lower limit of
  // a resynchronization is a whole number of cycles, so no quotient is needed. Every later code
  // then finds the engine in its final state, and the divider only delivers the value. The
  // products are registered, so only compares of flops remain here.
  // D_TS changes at an epoch start, when a value lands and while idle, and the products follow
  // it two cycles later. Only after a timer epoch start can a correction come sooner, a late
  // code at t = 1 or 2. If that start took a written D_TS, such a code is accepted, as every
  // late code at t <= 2 is with a configured D_TS, which lies 425,000 cycles below the limit.
  wire resync_ok = (t_reg >= {{(TIME_W - 17) {1'b0}}, resync_min_reg}) &
      ({1'b0, t_reg, {FRAC_W{1'b0}}} < prod_resync_reg);
  wire early_ok = {1'b0, to_end_reg, {FRAC_W{1'b0}}} < prod_early_reg;
  wire late_ok = (|dts_loaded_reg) | ({1'b0, t_reg, {FRAC_W{1'b0}}} < prod_late_reg);
  wire range_ok = in_wait ? resync_ok : early_slot ? early_ok : late_ok;

  wire reject = divide_now & ~range_ok;
  wire reject_correction = reject & ~code_resync;
  wire reject_third = reject_correction & (irr_run_reg == 2'd2);

  // value of an accepted code, a cycle after the divider
  // It lands 42 cycles after the code, in slot 0 of the epoch that the code started or with the
  // timer stopped, so only the first boundary has to move. An epoch start in between keeps it
  // unless that start took a written D_TS, which then stays in force.
  wire value_valid = cand_valid_reg & div_live_reg;
  wire result_valid = value_valid & ~master_entry & ~master_exit;
  wire [DTS_W-1:0] dts_base = value_valid ? cand_reg[DTS_W-1:0] : dts_reg;
  wire [DTS_W-1:0] dts_epoch = (code_first | master_entry | dts_pend_reg) ? dts_cfg : dts_base;

  // irrelevant run, a rejected correction counting in the run it would have ended
  reg [1:0] irr_code;

  always @* begin
    if (code_third | reject_third) irr_code = 2'd0;
    else if (code_irrelevant | reject_correction) irr_code = irr_run_reg + 2'd1;
    else if (code_relevant) irr_code = 2'd0;
    else irr_code = irr_run_reg;
  end

  // next state
  always @* begin
    state_next   = state_reg;
    irr_run_next = irr_code;

    if (master_entry) begin
      state_next   = ST_MASTER;
      irr_run_next = 2'd0;
    end else if (master_exit) begin
      state_next   = ST_IDLE;
      irr_run_next = 2'd0;
    end else if (code_first) begin
      state_next = ST_RUN;
    end else if (code_resync) begin
      state_next = range_ok ? ST_RUN : ST_WAIT;
    end else if (code_third | reject_third) begin
      state_next = ST_WAIT;
    end

    synced_next = (state_next == ST_MASTER) | (state_next == ST_RUN);
  end

  // slot timer
  // The compare value lags a load of the next boundary by one cycle, so no
  // boundary is taken in the two cycles after a load. Slots last at least
  // 1,014 cycles, which keeps this from ever hiding one.
  wire timer_on = ((state_reg == ST_RUN) | (state_reg == ST_MASTER)) & ~master_exit;
  wire hit = timer_on & ~force_epoch & bound_ok_reg & (t_reg == bound_m1_reg);
  wire hit_epoch = hit & (slot_reg >= cts_last_reg);

  always @* begin
    if (hit_epoch) t_next = {TIME_W{1'b0}};
    else if (epoch_now | jump_restart) t_next = {{(TIME_W - 1) {1'b0}}, 1'b1};
    else if (t_reg != TIME_MAX) t_next = t_reg + 1'b1;
    else t_next = t_reg;

    if (force_epoch) slot_next = {SLOT_W{1'b0}};
    else if (hit_epoch) slot_next = {SLOT_W{1'b0}};
    else if (hit) slot_next = slot_reg + 1'b1;
    else slot_next = slot_reg;

    by_timer_next = epoch_now ? (timer_epoch_reg & ~force_epoch) : by_timer_reg;
    ontime_next   = epoch_now ? code_ontime : ontime_reg;
  end

  // running D_TS and the next boundary
  always @* begin
    dts_next   = dts_reg;
    bound_next = bound_reg;
    bound_load = 1'b0;

    if (in_idle & ~code_first & ~master_entry) dts_next = dts_cfg;

    if (epoch_now) begin
      dts_next   = dts_epoch;
      bound_next = {{(FIX_W - DTS_W) {1'b0}}, dts_epoch};
      bound_load = 1'b1;
    end else if (result_valid) begin
      dts_next   = dts_base;
      bound_next = {{(FIX_W - DTS_W) {1'b0}}, dts_base};
      bound_load = 1'b1;
    end else if (timer_start_reg) begin
      bound_next = bound_reg + {{(FIX_W - DTS_W) {1'b0}}, dts_reg};
      bound_load = 1'b1;
    end
  end

  // divider request
  // Only an accepted code's value is kept. A code that would divide while a
  // value is pending is always rejected, because an accepted one needs dt of at
  // least 1,014 x C_TS cycles, so it leaves the divider alone.
  wire div_go = divide_now & ~div_live_reg;
  assign div_start = div_go;
  assign div_dividend = code_early ? {early_dt, {FRAC_W{1'b0}}} : {t_reg, {FRAC_W{1'b0}}};
  assign div_divisor = cts_cfg;

  always @* begin
    if (div_go & range_ok) div_live_next = 1'b1;
    else if (result_valid | master_entry | master_exit | (epoch_now & dts_pend_reg)) div_live_next = 1'b0;
    else div_live_next = div_live_reg;
  end

  // watchdog flags
  wire wd_over = wd_valid_reg & (wd_dt_reg > {{(TIME_W - `SYW_TOL_W) {1'b0}}, cfg_tol});
  wire window_missed = timer_start_reg & ~timer_epoch_reg & in_run & by_timer_reg &
      ~ontime_reg & ({1'b0, slot_reg} == khalf_reg) & ~master_exit;

  always @* begin
    early_next = early_reg;
    late_next  = late_reg;
    if (wd_valid_reg) begin
      early_next = wd_over & wd_early_reg;
      late_next  = wd_over & ~wd_early_reg;
    end else if (window_missed) begin
      early_next = 1'b0;
      late_next  = 1'b1;
    end
  end

  // events
  always @* begin
    evt_next = {`SYW_EV_SLOT_W{1'b0}};
    evt_next[`SYW_EV_SLOT_IRRELEVANT] = code_irrelevant | reject;
    evt_next[`SYW_EV_SLOT_SYNC_LOST] = synced_reg & ~synced_next;
    evt_next[`SYW_EV_SLOT_SYNC_GAINED] = ~synced_reg & synced_next;
    evt_next[`SYW_EV_SLOT_EARLY] = wd_over & wd_early_reg;
    evt_next[`SYW_EV_SLOT_LATE] = (wd_over & ~wd_early_reg) | (~wd_valid_reg & window_missed);
    evt_next[`SYW_EV_SLOT_RANGE] = reject;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      synced_reg <= 1'b0;
      master_reg <= 1'b0;
      backbone_reg <= 1'b0;
      irr_run_reg <= 2'd0;
      t_reg <= {TIME_W{1'b0}};
      slot_reg <= {SLOT_W{1'b0}};
      timer_start_reg <= 1'b0;
      timer_epoch_reg <= 1'b0;
      by_timer_reg <= 1'b0;
      ontime_reg <= 1'b0;
      bound_reg <= {FIX_W{1'b0}};
      bound_m1_reg <= {TIME_W{1'b0}};
      bound_ok_reg <= 1'b0;
      dts_reg <= DTS_RESET;
      dts_pend_reg <= 1'b0;
      cts_reg <= CTS_MIN;
      cts_last_reg <= 6'd1;
      khalf_reg <= 7'd1;
      early_from_reg <= 7'd1;
      cts_d1_reg <= CTS_MIN;
      cts_d2_reg <= CTS_MIN;
      k_d1_reg <= {CTS_W{1'b0}};
      k_d2_reg <= {CTS_W{1'b0}};
      lim_early_reg <= {DTS_W{1'b0}};
      lim_late_reg <= {DTS_W{1'b0}};
      prod_early_reg <= {PROD_W{1'b0}};
      prod_late_reg <= {PROD_W{1'b0}};
      prod_resync_reg <= {PROD_W{1'b0}};
      resync_min_reg <= 17'd0;
      to_end_reg <= {TIME_W{1'b0}};
      dts_loaded_reg <= 2'd0;
      div_live_reg <= 1'b0;
      div_kind_reg <= DIV_LATE;
      div_base_reg <= {DTS_W{1'b0}};
      cand_valid_reg <= 1'b0;
      cand_reg <= {CAND_W{1'b0}};
      wd_valid_reg <= 1'b0;
      wd_early_reg <= 1'b0;
      wd_dt_reg <= {TIME_W{1'b0}};
      early_reg <= 1'b0;
      late_reg <= 1'b0;
      evt_reg <= {`SYW_EV_SLOT_W{1'b0}};
    end else begin
      state_reg <= state_next;
      synced_reg <= synced_next;
      master_reg <= master_mode;
      backbone_reg <= cfg_backbone;
      irr_run_reg <= irr_run_next;
      t_reg <= t_next;
      slot_reg <= slot_next;
      timer_start_reg <= hit;
      timer_epoch_reg <= hit_epoch;
      by_timer_reg <= by_timer_next;
      ontime_reg <= ontime_next;
      bound_reg <= bound_next;
      bound_m1_reg <= bound_reg[FIX_W-1:FRAC_W] - 1'b1;
      bound_ok_reg <= ~bound_load;
      dts_reg <= dts_next;
      dts_pend_reg <= cfg_dts_write | (dts_pend_reg & ~epoch_now);
      if (epoch_now | in_idle) begin
        cts_reg <= cts_cfg;
        cts_last_reg <= cts_cfg[SLOT_W-1:0] - 1'b1;
        khalf_reg <= khalf_cfg;
        early_from_reg <= cts_cfg - khalf_cfg;
      end
      cts_d1_reg <= cts_port;
      cts_d2_reg <= cts_d1_reg;
      k_d1_reg <= cfg_k;
      k_d2_reg <= k_d1_reg;
      lim_early_reg <= dts_reg - `SYW_DTS_CALC_MIN + 1'b1;
      lim_late_reg <= `SYW_DTS_CALC_MAX - dts_reg + 1'b1;
      prod_early_reg <= lim_early_reg * cts_d1_reg;
      prod_late_reg <= lim_late_reg * cts_d1_reg;
      prod_resync_reg <= RESYNC_LIM * cts_d1_reg;
      resync_min_reg <= RESYNC_MIN[16:0] * cts_d1_reg;
      to_end_reg <= epoch_len_reg + ~t_reg;
      dts_loaded_reg <= {dts_loaded_reg[0], timer_epoch_reg & dts_pend_reg};
      div_live_reg <= div_live_next;
      if (div_go) begin
        div_kind_reg <= code_resync ? DIV_RESYNC : code_early ? DIV_EARLY : DIV_LATE;
        div_base_reg <= dts_reg;
      end
      cand_valid_reg <= div_done & div_live_next;
      if (div_done) begin
        case (div_kind_reg)
          DIV_RESYNC: cand_reg <= {2'b00, div_quotient};
          DIV_EARLY: cand_reg <= {{(CAND_W - DTS_W) {1'b0}}, div_base_reg} - {2'b00, div_quotient};
          default: cand_reg <= {{(CAND_W - DTS_W) {1'b0}}, div_base_reg} + {2'b00, div_quotient};
        endcase
      end
      wd_valid_reg <= code_ontime | code_early | code_late;
      wd_early_reg <= code_early;
      wd_dt_reg <= code_early ? early_dt : code_late ? t_reg : {TIME_W{1'b0}};
      early_reg <= early_next;
      late_reg <= late_next;
      evt_reg <= evt_next;
    end
  end

  // epoch length floor(C_TS x D_TS), shift and add, restarted whenever either changes
  wire mul_start = epoch_now | result_valid;
  wire [MUL_W-1:0] mul_sum = mul_acc_reg + (mul_bits_reg[0] ? mul_add_reg : {MUL_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      mul_busy_reg  <= 1'b0;
      mul_acc_reg   <= {MUL_W{1'b0}};
      mul_add_reg   <= {MUL_W{1'b0}};
      mul_bits_reg  <= {CTS_W{1'b0}};
      epoch_len_reg <= {TIME_W{1'b0}};
    end else if (mul_start) begin
      mul_busy_reg <= 1'b1;
      mul_acc_reg  <= {MUL_W{1'b0}};
      mul_add_reg  <= {{CTS_W{1'b0}}, dts_next};
      mul_bits_reg <= epoch_now ? cts_cfg : cts_reg;
    end else if (mul_busy_reg) begin
      mul_acc_reg  <= mul_sum;
      mul_add_reg  <= {mul_add_reg[MUL_W-2:0], 1'b0};
      mul_bits_reg <= {1'b0, mul_bits_reg[CTS_W-1:1]};
      if (mul_bits_reg[CTS_W-1:1] == {(CTS_W - 1) {1'b0}}) begin
        mul_busy_reg  <= 1'b0;
        epoch_len_reg <= mul_sum[FRAC_W+TIME_W-1:FRAC_W];
      end
    end
  end

  assign int_synced = synced_next;
  assign int_slot_start = timer_start_reg | force_epoch;
  assign int_epoch_start = timer_epoch_reg | force_epoch;
  assign int_slot = force_epoch ? {SLOT_W{1'b0}} : slot_reg;

  assign dts_current = dts_reg;
  assign early_flag = early_reg;
  assign late_flag = late_reg;
  assign evt = evt_reg;

endmodule
