`include "syw_defs.vh"

module syw_slot_bank #(
    parameter ROW_W = 28
) (
    input wire clk,
    input wire rst_n,

    // shadow bank window
    input  wire                   sch_write,
    input  wire [`SYW_SLOT_W-1:0] sch_row,
    input  wire [      ROW_W-1:0] sch_wdata,
    output wire [      ROW_W-1:0] sch_rdata,
    input  wire                   swap_req,
    output wire                   swap_pending,

    // rows for the timeline
    input  wire                   epoch_start,
    input  wire [`SYW_SLOT_W-1:0] prefetch_slot,
    output wire [      ROW_W-1:0] row_zero,
    output wire [      ROW_W-1:0] row_prefetch
);

  localparam ROWS = `SYW_SLOT_ROWS;
  localparam SLOT_W = `SYW_SLOT_W;
  localparam BANK_W = ROWS * ROW_W;

  reg  [BANK_W-1:0] bank0_reg;
  reg  [BANK_W-1:0] bank0_next;
  reg  [BANK_W-1:0] bank1_reg;
  reg  [BANK_W-1:0] bank1_next;
  reg               active_reg;
  reg               pending_reg;
  reg  [SLOT_W-1:0] prefetch_slot_reg;
  reg  [ ROW_W-1:0] row_prefetch_reg;

  wire [BANK_W-1:0] active_bank = active_reg ? bank1_reg : bank0_reg;
  wire [BANK_W-1:0] shadow_bank = active_reg ? bank0_reg : bank1_reg;

  // shadow writes
  always @* begin
    bank0_next = bank0_reg;
    bank1_next = bank1_reg;
    if (sch_write) begin
      if (active_reg) bank0_next[sch_row*ROW_W+:ROW_W] = sch_wdata;
      else bank1_next[sch_row*ROW_W+:ROW_W] = sch_wdata;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bank0_reg <= {BANK_W{1'b0}};
      bank1_reg <= {BANK_W{1'b0}};
      active_reg <= 1'b0;
      pending_reg <= 1'b0;
      prefetch_slot_reg <= {SLOT_W{1'b0}};
      row_prefetch_reg <= {ROW_W{1'b0}};
    end else begin
      bank0_reg <= bank0_next;
      bank1_reg <= bank1_next;
      active_reg <= active_reg ^ (epoch_start & pending_reg);
      pending_reg <= swap_req | (pending_reg & ~epoch_start);
      prefetch_slot_reg <= prefetch_slot;
      row_prefetch_reg <= active_bank[prefetch_slot_reg*ROW_W+:ROW_W];
    end
  end

  // slot 0 comes from the bank that is active once a pending swap is done
  assign row_zero = pending_reg ? shadow_bank[ROW_W-1:0] : active_bank[ROW_W-1:0];
  assign row_prefetch = row_prefetch_reg;
  assign sch_rdata = shadow_bank[sch_row*ROW_W+:ROW_W];
  assign swap_pending = pending_reg;

endmodule
