`include "syw_defs.vh"

module syw_slot_check #(
    parameter int N_LINKS = 24,
    localparam int ROW_W = N_LINKS + 4,
    localparam int CLASS_ROW_W = `SYW_CLASSES * N_LINKS,
    localparam int GROUPS = `SYW_CLASS_GROUPS(N_LINKS),
    localparam int FIELDS = 2 + GROUPS,
    localparam int MASK_CODE_W = N_LINKS + 1 + `SYW_ECC_CHECK_W(N_LINKS + 1),
    localparam int PROTO_CODE_W = 3 + `SYW_ECC_CHECK_W(3),
    localparam int CLASS_CODE_W = `SYW_CLASS_WORD_W + `SYW_ECC_CHECK_W(`SYW_CLASS_WORD_W),
    localparam int BANK_W = MASK_CODE_W + PROTO_CODE_W + GROUPS * CLASS_CODE_W
) (
    input logic                   clk,
    input logic                   design_rst_n,
    input logic                   int_synced,
    input logic                   int_slot_start,
    input logic                   int_epoch_start,
    input logic [            5:0] int_slot,
    input logic [      ROW_W-1:0] int_row,
    input logic [CLASS_ROW_W-1:0] int_row_class,
    input logic [     BANK_W-1:0] use_code,
    input logic                   use_bank,
    input logic                   active_bank,
    input logic [            5:0] ahead_row,
    input logic                   ahead_busy,
    input logic                   synced,
    input logic                   synced_ahead,
    input logic [            5:0] slot_index,
    input logic [      ROW_W-1:0] row_cur,
    input logic [      ROW_W-1:0] row_next,
    input logic [CLASS_ROW_W-1:0] row_cur_class,
    input logic [CLASS_ROW_W-1:0] row_next_class,
    input logic                   closing,
    input logic                   slot_start,
    input logic                   epoch_start,

    // table protection
    input logic              sch_read,
    input logic              sch_write,
    input logic [       5:0] sch_row,
    input logic [ ROW_W-1:0] sch_wmask,
    input logic [GROUPS-1:0] sch_class_sel,
    input logic              sch_ready,
    input logic              ram_ren,
    input logic              ram_wen,
    input logic              window_write,
    input logic              prefetch_read,
    input logic              scrub_read,
    input logic              scrub_write,
    input logic              scrub_hit,
    input logic              scrub_repair,
    input logic [       1:0] scrub_state,
    input logic              scrub_bank,
    input logic [       5:0] scrub_row,
    input logic [       2:0] scrub_field,
    input logic              scrub_step,
    input logic              scrub_busy,
    input logic              scrub_wrap,
    input logic [       1:0] ecc_corrected,
    input logic [       1:0] ecc_uncorrectable,
    input logic [      11:0] ecc_row,
    input logic [       5:0] ecc_field,
    input logic [       3:0] ecc_found,
    input logic [       1:0] event_lost,
    input logic [       1:0] event_delayed
);

  `include "syw_check_reset.svh"

  // three cycles of history after reset
  logic [1:0] past_count;
  always_ff @(posedge clk) begin
    if (!rst_n) past_count <= 2'd0;
    else if (past_count != 2'd3) past_count <= past_count + 2'd1;
  end
  wire past1 = past_count != 2'd0;
  wire past2 = past_count >= 2'd2;
  wire past3 = past_count == 2'd3;

  // published timeline
  a_pub_synced :
  assert property (@(posedge clk) disable iff (!rst_n) past3 |-> synced == $past(int_synced, 3));
  a_pub_slot :
  assert property (@(posedge clk) disable iff (!rst_n) past3 |-> slot_index == $past(int_slot, 3));
  a_pub_row :
  assert property (@(posedge clk) disable iff (!rst_n) past3 |-> row_cur == $past(int_row, 3));
  a_pub_slot_start :
  assert property (@(posedge clk) disable iff (!rst_n) past3 |-> slot_start == $past(
      int_slot_start, 3
  ));
  a_pub_epoch_start :
  assert property (@(posedge clk) disable iff (!rst_n) past3 |-> epoch_start == $past(
      int_epoch_start, 3
  ));

  // lookahead from flops
  a_closing :
  assert property (@(posedge clk) disable iff (!rst_n) past2 |-> closing == ($past(
      int_slot_start
  ) || $past(
      int_slot_start, 2
  )));
  a_row_next :
  assert property (@(posedge clk) disable iff (!rst_n) past1 |-> row_next == $past(int_row));
  a_synced_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) past1 |-> synced_ahead == $past(int_synced));
  a_epoch_slot_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    int_epoch_start |-> int_slot_start && int_slot == 6'd0);

  // banks swap only at an internal epoch start
  a_swap_at_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) past1 && active_bank != $past(
      active_bank
  ) |-> $past(
      int_epoch_start
  ));


  // cover points
  // The time-code cases are read from the timer's own decode, so their names
  // follow syw_slot_timer.
  c_code_at_expiry :
  cover property (@(posedge clk) disable iff (!rst_n) u_timer.code_ontime);
  c_code_early :
  cover property (@(posedge clk) disable iff (!rst_n) u_timer.code_early);
  c_code_late :
  cover property (@(posedge clk) disable iff (!rst_n) u_timer.code_late);
  c_code_irrelevant :
  cover property (@(posedge clk) disable iff (!rst_n) u_timer.code_irrelevant);
  c_code_third_irrelevant :
  cover property (@(posedge clk) disable iff (!rst_n) u_timer.code_third);
  c_code_resync :
  cover property (@(posedge clk) disable iff (!rst_n) u_timer.code_resync);
  c_range_reject :
  cover property (@(posedge clk) disable iff (!rst_n) u_timer.reject);

  // the range decided at the code agrees with the value the divider computes
  logic started_ok;
  always_ff @(posedge clk) begin
    if (!rst_n) started_ok <= 1'b0;
    else if (u_timer.div_go) started_ok <= u_timer.range_ok;
  end
  wire [41:0] quotient = {2'b00, u_div.quotient};
  wire [41:0] base = {8'd0, u_timer.div_base_reg};
  wire [41:0] computed = u_timer.div_kind_reg == 2'd2 ? quotient :
      u_timer.div_kind_reg == 2'd1 ? base - quotient : base + quotient;
  wire computed_ok = !computed[41] && computed >= 42'(`SYW_DTS_CALC_MIN) &&
      computed <= 42'(`SYW_DTS_CALC_MAX);
  a_range_at_code :
  assert property (@(posedge clk) disable iff (!rst_n) u_div.done_reg |-> computed_ok == started_ok);

  // so the value that lands later is in range, and a code that would divide
  // while a value is pending is rejected
  a_value_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_timer.result_valid |-> u_timer.cand_reg <= 42'(`SYW_DTS_CALC_MAX) &&
      u_timer.cand_reg >= 42'(`SYW_DTS_CALC_MIN));
  a_pending_value_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_timer.divide_now && u_timer.div_live_reg |-> !u_timer.range_ok);

  // codes handled while the divider runs
  wire dividing = u_div.busy_reg || u_div.done_reg || u_timer.cand_valid_reg;
  wire pending = u_timer.div_live_reg;
  wire resync_kind = u_timer.div_kind_reg == 2'd2;
  c_div_irrelevant :
  cover property (@(posedge clk) disable iff (!rst_n)
    pending && resync_kind && u_timer.code_irrelevant && !u_timer.code_third);
  c_div_third :
  cover property (@(posedge clk) disable iff (!rst_n) pending && u_timer.code_third);
  c_div_resync_after_loss :
  cover property (@(posedge clk) disable iff (!rst_n) pending && u_timer.code_resync);
  c_div_resync_after_reject :
  cover property (@(posedge clk) disable iff (!rst_n)
    dividing && !pending && resync_kind && u_timer.code_resync);
  c_div_code_after_correction :
  cover property (@(posedge clk) disable iff (!rst_n)
    dividing && !resync_kind && u_timer.code && u_timer.in_run);
  c_div_resync_after_rejected_correction :
  cover property (@(posedge clk) disable iff (!rst_n)
    dividing && !pending && !resync_kind && u_timer.code_resync);
  c_div_jump_restart :
  cover property (@(posedge clk) disable iff (!rst_n) dividing && u_timer.jump_restart);
  c_div_jump_synced :
  cover property (@(posedge clk) disable iff (!rst_n)
    pending && u_timer.tc_jump && !u_timer.tc_seq && u_timer.in_run);
  c_value_with_epoch_code :
  cover property (@(posedge clk) disable iff (!rst_n) u_timer.result_valid && u_timer.code_epoch);
  c_value_with_code :
  cover property (@(posedge clk) disable iff (!rst_n) u_timer.result_valid && u_timer.code);
  c_value_after_written_dts :
  cover property (@(posedge clk) disable iff (!rst_n)
    pending && u_timer.epoch_now && u_timer.dts_pend_reg && !u_timer.divide_now);
  // entering backbone mode leaves the engine unsynchronized, whatever arrives
  a_backbone_entry_unsynced :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_timer.backbone_entry |-> !int_synced && !u_timer.code_epoch);
  c_backbone_entry_synced :
  cover property (@(posedge clk) disable iff (!rst_n) u_timer.backbone_entry && u_timer.synced_reg);
  c_backbone_entry_from_master :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_timer.backbone_entry && u_timer.state_reg == 2'd3);
  c_backbone_first_code :
  cover property (@(posedge clk) disable iff (!rst_n) u_timer.code_first && u_timer.cfg_backbone);
  c_swap_last_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_bank.swap_req && int_synced && int_slot == u_timer.cts_last_reg);
  c_swap_epoch_start :
  cover property (@(posedge clk) disable iff (!rst_n) u_bank.swap_req && int_epoch_start);
  // the row for a slot start is read ahead and has landed by then
  a_row_ahead_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    int_slot_start && !int_epoch_start |-> ahead_row == int_slot && !ahead_busy);

  // initialization sweep: one row a cycle from reset, no read before its end
  logic [6:0] sweep_count;
  always_ff @(posedge clk) begin
    if (!rst_n) sweep_count <= 7'd0;
    else if (sweep_count != 7'd64) sweep_count <= sweep_count + 7'd1;
  end

  a_sweep_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sch_ready == (sweep_count == 7'd64));
  a_sweep_writes :
  assert property (@(posedge clk) disable iff (!rst_n) !sch_ready |-> ram_wen && !ram_ren);
  a_window_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) window_write |-> sch_ready && sch_write);

  // scrub handshake
  a_scrub_step_idle :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_step |-> !scrub_busy && sch_ready);
  a_scrub_step_busy :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_step |=> scrub_busy);
  a_scrub_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_wrap |-> !scrub_busy && past1 && $past(
      scrub_busy
  ) && $past(
      scrub_bank && scrub_row == 6'd63 && scrub_field == 3'(FIELDS - 1)
  ));
  a_scrub_field_range :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_field < 3'(FIELDS));
  a_scrub_read_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_read |-> !prefetch_read && !ram_wen && !sch_write);

  // no write-back over a later window write of the same word
  logic scrub_open;
  logic scrub_read_bank;
  logic [5:0] scrub_read_row;
  logic [2:0] scrub_read_field;
  logic scrub_overwritten;
  wire [FIELDS-1:0] window_fields = {
    sch_class_sel, |sch_wmask[ROW_W-1:ROW_W-3], |sch_wmask[ROW_W-4:0]
  };
  wire        window_hits = sch_write && sch_ready && sch_row == scrub_read_row &&
      !active_bank == scrub_read_bank && |(window_fields & (FIELDS'(1) << scrub_read_field));
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_open <= 1'b0;
      scrub_read_bank <= 1'b0;
      scrub_read_row <= 6'd0;
      scrub_read_field <= 3'd0;
      scrub_overwritten <= 1'b0;
    end else if (scrub_read) begin
      scrub_open <= 1'b1;
      scrub_read_bank <= scrub_bank;
      scrub_read_row <= scrub_row;
      scrub_read_field <= scrub_field;
      scrub_overwritten <= 1'b0;
    end else if (scrub_open && window_hits) begin
      scrub_overwritten <= 1'b1;
    end
  end

  a_no_stale_write_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_write |-> scrub_open && !scrub_overwritten && !window_hits);

  // one event per bank per cycle, none lost
  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_event_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(ecc_corrected[b] && ecc_uncorrectable[b]));
    a_event_kept :
    assert property (@(posedge clk) disable iff (!rst_n) !event_lost[b]);
    a_use_at_start :
    assert property (@(posedge clk) disable iff (!rst_n)
      (ecc_corrected[b] || ecc_uncorrectable[b]) && ecc_found[2*b+:2] == 2'd0 && !event_delayed[b]
      |-> int_slot_start || int_epoch_start);
    c_event_delayed :
    cover property (@(posedge clk) disable iff (!rst_n) event_delayed[b]);
    c_row_zero_uncorrectable :
    cover property (@(posedge clk) disable iff (!rst_n)
      int_epoch_start && ecc_uncorrectable[b] && ecc_found[2*b+:2] == 2'd0 &&
      ecc_row[6*b+:6] == 6'd0);
    c_row_use_corrected :
    cover property (@(posedge clk) disable iff (!rst_n)
      int_slot_start && ecc_corrected[b] && ecc_found[2*b+:2] == 2'd0);
  end

  c_scrub_write_back_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
    scrub_hit && (scrub_state == 2'd3 || (scrub_state == 2'd2 && scrub_repair)));
  c_scrub_repair_held_row :
  cover property (@(posedge clk) disable iff (!rst_n)
    scrub_write && (scrub_row == 6'd0 || scrub_row == ahead_row));

  // the row entering the timeline, decoded here from its code words
  logic [FIELDS-1:0] word_corrected;
  logic [FIELDS-1:0] word_bad;
  logic [N_LINKS:0] held_mask;
  logic [2:0] held_proto;

  syw_ecc_dec #(
      .DATA_W(N_LINKS + 1)
  ) u_mask_dec (
      .code(use_code[MASK_CODE_W-1:0]),
      .data(held_mask),
      .corrected(word_corrected[0]),
      .uncorrectable(word_bad[0])
  );

  syw_ecc_dec #(
      .DATA_W(3)
  ) u_proto_dec (
      .code(use_code[MASK_CODE_W+:PROTO_CODE_W]),
      .data(held_proto),
      .corrected(word_corrected[1]),
      .uncorrectable(word_bad[1])
  );

  for (genvar g = 0; g < GROUPS; g++) begin : g_class_word
    localparam int LSB = MASK_CODE_W + PROTO_CODE_W + CLASS_CODE_W * g;
    localparam int FIRST = `SYW_CLASS_GROUP * g;
    localparam int LINKS = N_LINKS - FIRST < `SYW_CLASS_GROUP ? N_LINKS - FIRST : `SYW_CLASS_GROUP;
    wire [`SYW_CLASS_WORD_W-1:0] data;

    syw_ecc_dec #(
        .DATA_W(`SYW_CLASS_WORD_W)
    ) u_dec (
        .code(use_code[LSB+:CLASS_CODE_W]),
        .data(data),
        .corrected(word_corrected[2+g]),
        .uncorrectable(word_bad[2+g])
    );

    wire [4*LINKS-1:0] row_bits = int_row_class[4*FIRST+:4*LINKS];

    // a bad class word zeroes its own links' classes only, and a bad mask
    // or protocol field zeroes the whole row
    a_class_word_used :
    assert property (@(posedge clk) disable iff (!rst_n)
      !word_bad[0] && !word_bad[1] && !word_bad[2+g] |-> row_bits == data[4*LINKS-1:0]);
    a_class_word_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
      word_bad[0] || word_bad[1] || word_bad[2+g] |-> row_bits == '0);

    if (LINKS < `SYW_CLASS_GROUP) begin : g_spare
      a_spare_links_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
        !word_bad[2+g] |-> data[`SYW_CLASS_WORD_W-1:4*LINKS] == '0);
    end
  end

  wire row_use = int_slot_start || int_epoch_start;
  wire [GROUPS-1:0] class_bad = word_bad[FIELDS-1:2];

  c_class_word_uncorrectable_at_use :
  cover property (@(posedge clk) disable iff (!rst_n)
    row_use && |class_bad && !word_bad[0] && !word_bad[1]);
  c_class_word_corrected_at_use :
  cover property (@(posedge clk) disable iff (!rst_n)
    row_use && |word_corrected[FIELDS-1:2] && word_bad == '0);

  a_row_beside_class_words :
  assert property (@(posedge clk) disable iff (!rst_n)
    int_row == (word_bad[0] || word_bad[1] ? '0 : {held_proto, held_mask}));

  // the row-use event names the first word of its kind
  function automatic logic [3:0] first_error(input logic [FIELDS-1:0] corrected,
                                             input logic [FIELDS-1:0] bad);
    for (int f = 0; f < FIELDS; f++) if (bad[f]) return {1'b1, 3'(f)};
    for (int f = 0; f < FIELDS; f++) if (corrected[f]) return {1'b0, 3'(f)};
    return 4'd0;
  endfunction

  wire [3:0] use_error = first_error(word_corrected, word_bad);
  wire use_reported = row_use && (|word_bad || |word_corrected);

  a_use_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    use_reported |-> (use_error[3] ? ecc_uncorrectable[use_bank] : ecc_corrected[use_bank]) &&
      ecc_found[2*use_bank+:2] == `SYW_ECC_FOUND_USE &&
      ecc_field[3*use_bank+:3] == use_error[2:0] &&
      ecc_row[6*use_bank+:6] == (int_epoch_start ? 6'd0 : int_slot));
  for (genvar b = 0; b < 2; b++) begin : g_field_range
    a_event_field :
    assert property (@(posedge clk) disable iff (!rst_n)
      ecc_corrected[b] || ecc_uncorrectable[b] |-> ecc_field[3*b+:3] < 3'(FIELDS));
  end

  // published class masks
  a_pub_class :
  assert property (@(posedge clk) disable iff (!rst_n) past3 |-> row_cur_class == $past(
      int_row_class, 3
  ));
  a_class_next :
  assert property (@(posedge clk) disable iff (!rst_n) past1 |-> row_next_class == $past(
      int_row_class
  ));

  // class words at the window and the scrubber
  c_class_word_write :
  cover property (@(posedge clk) disable iff (!rst_n) window_write && |sch_class_sel);
  c_class_word_read :
  cover property (@(posedge clk) disable iff (!rst_n) sch_read && sch_ready && |sch_class_sel);
  c_class_scrub_repair :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_write && scrub_field >= 3'd2);

endmodule

bind syw_slot syw_slot_check #(
    .N_LINKS(N_LINKS)
) u_slot_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .int_synced(int_synced),
    .int_slot_start(int_slot_start),
    .int_epoch_start(int_epoch_start),
    .int_slot(int_slot),
    .int_row(int_row),
    .int_row_class(int_row_class),
    .use_code(u_bank.use_code),
    .use_bank(u_bank.use_bank),
    .active_bank(active_bank),
    .ahead_row(u_bank.ahead_row_reg),
    .ahead_busy(u_bank.ahead_busy_reg),
    .synced(synced),
    .synced_ahead(synced_ahead),
    .slot_index(slot_index),
    .row_cur(row_cur),
    .row_next(row_next),
    .row_cur_class(row_cur_class),
    .row_next_class(row_next_class),
    .closing(closing),
    .slot_start(slot_start),
    .epoch_start(epoch_start),
    .sch_read(sch_read),
    .sch_write(sch_write),
    .sch_row(sch_row),
    .sch_wmask(sch_wmask),
    .sch_class_sel(sch_class_sel),
    .sch_ready(sch_ready),
    .ram_ren(u_bank.u_ram.ren),
    .ram_wen(u_bank.ram_wen),
    .window_write(u_bank.window_write),
    .prefetch_read(u_bank.prefetch_read),
    .scrub_read(u_bank.scrub_read),
    .scrub_write(u_bank.scrub_write),
    .scrub_hit(u_bank.scrub_hit),
    .scrub_repair(u_bank.scrub_repair),
    .scrub_state(u_bank.scrub_state_reg),
    .scrub_bank(u_bank.scrub_bank_reg),
    .scrub_row(u_bank.scrub_row_reg),
    .scrub_field(u_bank.scrub_field_reg),
    .scrub_step(scrub_step),
    .scrub_busy(scrub_busy),
    .scrub_wrap(scrub_wrap),
    .ecc_corrected(ecc_corrected),
    .ecc_uncorrectable(ecc_uncorrectable),
    .ecc_row(ecc_row),
    .ecc_field(ecc_field),
    .ecc_found(ecc_found),
    .event_lost({u_bank.g_event[1].lost, u_bank.g_event[0].lost}),
    .event_delayed({
      u_bank.g_event[1].first_valid_reg && !u_bank.g_event[1].use_valid,
      u_bank.g_event[0].first_valid_reg && !u_bank.g_event[0].use_valid
    })
);
