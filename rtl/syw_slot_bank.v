`include "syw_defs.vh"

module syw_slot_bank #(
    parameter ROW_W = 28
) (
    input wire clk,
    input wire rst_n,

    // shadow bank window
    input  wire                   sch_read,
    input  wire                   sch_write,
    input  wire [`SYW_SLOT_W-1:0] sch_row,
    input  wire [      ROW_W-1:0] sch_wdata,
    input  wire [      ROW_W-1:0] sch_wmask,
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
  localparam WORD_W = 2 * ROW_W;

  // a RAM word holds one row of both banks, bank 1 in the upper half
  reg               active_reg;
  reg               pending_reg;
  reg  [  ROWS-1:0] valid0_reg;
  reg  [  ROWS-1:0] valid1_reg;
  reg  [WORD_W-1:0] zero_word_reg;
  reg  [WORD_W-1:0] zero_word_next;
  reg  [SLOT_W-1:0] prefetch_slot_reg;
  reg  [SLOT_W-1:0] ahead_row_reg;
  reg  [WORD_W-1:0] ahead_word_reg;
  reg  [WORD_W-1:0] ahead_word_next;
  reg               ahead_busy_reg;
  reg               shadow_read_reg;
  reg  [SLOT_W-1:0] read_row_reg;

  wire [WORD_W-1:0] ram_rdata;

  // shadow writes; the first write to a row since reset clears its other field
  wire              shadow = !active_reg;
  wire              row_valid = shadow ? valid1_reg[sch_row] : valid0_reg[sch_row];
  wire [ ROW_W-1:0] half_mask = row_valid ? sch_wmask : {ROW_W{1'b1}};
  wire [ ROW_W-1:0] half_data = sch_wdata & sch_wmask;
  wire [WORD_W-1:0] write_mask = shadow ? {half_mask, {ROW_W{1'b0}}} : {{ROW_W{1'b0}}, half_mask};
  wire [WORD_W-1:0] write_data = {half_data, half_data};

  function [WORD_W-1:0] merged;
    input [WORD_W-1:0] old_word;
    begin
      merged = (old_word & ~write_mask) | (write_data & write_mask);
    end
  endfunction

  // prefetch reads wait for a cycle without an APB read or write, so that a
  // row is never read in the cycle it is written
  wire prefetch_read = prefetch_slot_reg != ahead_row_reg && !sch_read && !sch_write;

  // read data with rows never written since reset as zero
  wire [WORD_W-1:0] read_word = {
    valid1_reg[read_row_reg] ? ram_rdata[WORD_W-1:ROW_W] : {ROW_W{1'b0}},
    valid0_reg[read_row_reg] ? ram_rdata[ROW_W-1:0] : {ROW_W{1'b0}}
  };

  syw_ram_1r1w #(
      .WORDS(ROWS),
      .WIDTH(WORD_W),
      .ADDR_W(SLOT_W),
      .FLOP_LIMIT(0)
  ) u_ram (
      .clk  (clk),
      .ren  (sch_read || prefetch_read),
      .raddr(sch_read ? sch_row : prefetch_slot_reg),
      .rdata(ram_rdata),
      .wen  (sch_write),
      .waddr(sch_row),
      .wdata(write_data),
      .wmask(write_mask)
  );

  // held rows follow every write to them
  always @* begin
    zero_word_next  = zero_word_reg;
    ahead_word_next = ahead_busy_reg ? read_word : ahead_word_reg;
    if (sch_write && sch_row == {SLOT_W{1'b0}}) begin
      zero_word_next = merged(zero_word_reg);
    end
    if (sch_write && sch_row == ahead_row_reg) begin
      ahead_word_next = merged(ahead_word_next);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      pending_reg <= 1'b0;
      valid0_reg <= {ROWS{1'b0}};
      valid1_reg <= {ROWS{1'b0}};
      zero_word_reg <= {WORD_W{1'b0}};
      prefetch_slot_reg <= {SLOT_W{1'b0}};
      ahead_row_reg <= {SLOT_W{1'b0}};
      ahead_word_reg <= {WORD_W{1'b0}};
      ahead_busy_reg <= 1'b0;
      shadow_read_reg <= 1'b0;
      read_row_reg <= {SLOT_W{1'b0}};
    end else begin
      active_reg  <= active_reg ^ (epoch_start & pending_reg);
      pending_reg <= swap_req | (pending_reg & ~epoch_start);
      if (sch_write && shadow) begin
        valid1_reg[sch_row] <= 1'b1;
      end
      if (sch_write && !shadow) begin
        valid0_reg[sch_row] <= 1'b1;
      end
      zero_word_reg <= zero_word_next;
      ahead_word_reg <= ahead_word_next;
      prefetch_slot_reg <= prefetch_slot;
      if (prefetch_read) begin
        ahead_row_reg <= prefetch_slot_reg;
      end
      ahead_busy_reg <= prefetch_read;
      if (sch_read) begin
        shadow_read_reg <= shadow;
      end
      if (sch_read || prefetch_read) begin
        read_row_reg <= sch_read ? sch_row : prefetch_slot_reg;
      end
    end
  end

  // slot 0 comes from the bank that is active once a pending swap is done
  assign row_zero = (active_reg ^ pending_reg) ? zero_word_reg[WORD_W-1:ROW_W] : zero_word_reg[ROW_W-1:0];
  assign row_prefetch = active_reg ? ahead_word_reg[WORD_W-1:ROW_W] : ahead_word_reg[ROW_W-1:0];
  assign sch_rdata = shadow_read_reg ? read_word[WORD_W-1:ROW_W] : read_word[ROW_W-1:0];
  assign swap_pending = pending_reg;

endmodule
