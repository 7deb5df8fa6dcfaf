module syw_slot_check #(
    parameter int ROW_W = 28
) (
    input logic             clk,
    input logic             rst_n,
    input logic             int_synced,
    input logic             int_slot_start,
    input logic             int_epoch_start,
    input logic [      5:0] int_slot,
    input logic [ROW_W-1:0] int_row,
    input logic             active_bank,
    input logic             synced,
    input logic             synced_ahead,
    input logic [      5:0] slot_index,
    input logic [ROW_W-1:0] row_cur,
    input logic [ROW_W-1:0] row_next,
    input logic             closing,
    input logic             slot_start,
    input logic             epoch_start
);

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

endmodule

bind syw_slot syw_slot_check #(
    .ROW_W(N_LINKS + 4)
) u_slot_check (
    .clk(clk),
    .rst_n(rst_n),
    .int_synced(int_synced),
    .int_slot_start(int_slot_start),
    .int_epoch_start(int_epoch_start),
    .int_slot(int_slot),
    .int_row(int_row),
    .active_bank(u_bank.active_reg),
    .synced(synced),
    .synced_ahead(synced_ahead),
    .slot_index(slot_index),
    .row_cur(row_cur),
    .row_next(row_next),
    .closing(closing),
    .slot_start(slot_start),
    .epoch_start(epoch_start)
);
