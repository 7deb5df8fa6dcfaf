`include "syw_defs.vh"

module syw_xbar_out #(
    parameter NR = 4
) (
    input wire clk,
    input wire rst_n,

    // ownership
    input  wire [NR-1:0] grant,
    output wire [NR-1:0] owner,
    output wire          idle,
    output wire          can_take,

    // characters from the requesters, accept when the owner transfers one
    input wire                      accept,
    input wire [`SYW_CHAR_W*NR-1:0] s_data,

    // port side
    input  wire                   running,
    input  wire                   eep_load,
    output wire                   m_valid,
    output wire [`SYW_CHAR_W-1:0] m_data,
    input  wire                   m_ready,
    output wire                   evt_drain
);

  localparam CW = `SYW_CHAR_W;

  reg  [NR-1:0] owner_reg;
  reg  [NR-1:0] owner_next;
  reg           mux_valid_reg;
  reg           mux_valid_next;
  reg  [CW-1:0] mux_data_reg;
  reg  [CW-1:0] mux_data_next;
  reg           head_valid_reg;
  reg           head_valid_next;
  reg  [CW-1:0] head_data_reg;
  reg  [CW-1:0] head_data_next;
  reg           tail_valid_reg;
  reg           tail_valid_next;
  reg  [CW-1:0] tail_data_reg;
  reg  [CW-1:0] tail_data_next;
  reg           drain_reg;
  reg           drain_next;
  reg           quiet_reg;
  reg           quiet_next;
  reg           evt_drain_reg;
  reg           evt_drain_next;

  // owner select
  wire [CW-1:0] select_data;
  genvar bit_index;
  genvar r;
  generate
    for (bit_index = 0; bit_index < CW; bit_index = bit_index + 1) begin : g_select
      wire [NR-1:0] column;
      for (r = 0; r < NR; r = r + 1) begin : g_column
        assign column[r] = s_data[CW*r+bit_index];
      end
      assign select_data[bit_index] = |(owner_reg & column);
    end
  endgenerate

  wire accept_end = accept && select_data[CW-1];

  // stage moves
  wire pop = head_valid_reg && (drain_reg || m_ready);
  wire push = mux_valid_reg && !(head_valid_reg && tail_valid_reg && !pop);

  always @* begin
    owner_next = owner_reg;
    if (|grant) begin
      owner_next = grant;
    end else if (accept_end) begin
      owner_next = {NR{1'b0}};
    end

    mux_valid_next  = accept || (mux_valid_reg && !push);
    mux_data_next   = accept ? select_data : mux_data_reg;

    head_valid_next = head_valid_reg;
    head_data_next  = head_data_reg;
    tail_valid_next = tail_valid_reg;
    tail_data_next  = tail_data_reg;
    if (pop) begin
      if (tail_valid_reg) begin
        head_data_next  = tail_data_reg;
        tail_valid_next = push;
        tail_data_next  = mux_data_reg;
      end else begin
        head_valid_next = push;
        head_data_next  = mux_data_reg;
      end
    end else if (push) begin
      if (head_valid_reg) begin
        tail_valid_next = 1'b1;
        tail_data_next  = mux_data_reg;
      end else begin
        head_valid_next = 1'b1;
        head_data_next  = mux_data_reg;
      end
    end

    // the owed reset EEP goes out silently, so it is never counted as drained
    quiet_next = quiet_reg && !pop;
    if (eep_load) begin
      head_valid_next = 1'b1;
      head_data_next  = `SYW_CHAR_EEP;
      quiet_next      = 1'b1;
    end

    drain_next = !running ||
        (drain_reg && ((|owner_reg) || mux_valid_reg || head_valid_reg || tail_valid_reg));
    evt_drain_next = pop && drain_reg && head_data_reg[CW-1] && !quiet_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owner_reg      <= {NR{1'b0}};
      mux_valid_reg  <= 1'b0;
      head_valid_reg <= 1'b0;
      tail_valid_reg <= 1'b0;
      drain_reg      <= 1'b0;
      quiet_reg      <= 1'b0;
      evt_drain_reg  <= 1'b0;
    end else begin
      owner_reg      <= owner_next;
      mux_valid_reg  <= mux_valid_next;
      head_valid_reg <= head_valid_next;
      tail_valid_reg <= tail_valid_next;
      drain_reg      <= drain_next;
      quiet_reg      <= quiet_next;
      evt_drain_reg  <= evt_drain_next;
    end
  end

  always @(posedge clk) begin
    mux_data_reg  <= mux_data_next;
    head_data_reg <= head_data_next;
    tail_data_reg <= tail_data_next;
  end

  assign owner = owner_reg;
  assign idle = !(|owner_reg) && !drain_reg;
  assign can_take = !(mux_valid_reg && head_valid_reg && tail_valid_reg);
  assign m_valid = head_valid_reg && !drain_reg;
  assign m_data = head_data_reg;
  assign evt_drain = evt_drain_reg;

endmodule
