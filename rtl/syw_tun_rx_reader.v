`include "syw_defs.vh"

module syw_tun_rx_reader #(
    parameter N_LINKS = 24,
    parameter DESC_W  = 62
) (
    input wire clk,
    input wire rst_n,

    input wire                                   init_done,
    input wire [            `SYW_TUN_CELL_W-1:0] queue_res,
    input wire [                      N_LINKS:0] ctx_open,
    input wire [`SYW_TUN_CELL_W*(N_LINKS+1)-1:0] ctx_res,

    // descriptor read, with the cell left behind freed in the same grant
    output reg                        desc_req,
    output reg                        desc_read,
    output reg  [`SYW_TUN_CELL_W-1:0] desc_cell,
    output reg                        desc_free,
    output wire [`SYW_TUN_CELL_W-1:0] free_cell,
    input  wire                       desc_grant,
    input  wire [         DESC_W-1:0] desc_rdata,

    // cell data, 32 bytes a read
    output reg                      data_req,
    output wire [`SYW_TUN_CELL_W:0] data_addr,
    input  wire                     data_grant,
    input  wire [            255:0] data_rdata,

    // output request and characters
    output wire                   out_req,
    output wire [    N_LINKS+1:0] out_mask,
    output wire                   out_multi,
    input  wire                   out_grant,
    output wire                   m_valid,
    output wire [`SYW_CHAR_W-1:0] m_data,
    input  wire                   m_ready,

    input wire                  hol_tick,
    input wire [`SYW_HOL_W-1:0] cfg_hol_timeout,

    output wire ev_timeout
);

  localparam N_Q = N_LINKS + 2;
  localparam CW = `SYW_TUN_CELL_W;

  localparam [2:0] R_INIT = 3'd0;
  localparam [2:0] R_HEAD = 3'd1;
  localparam [2:0] R_HEAD_DESC = 3'd2;
  localparam [2:0] R_REQ = 3'd3;
  localparam [2:0] R_LAST = 3'd4;
  localparam [2:0] R_SEND = 3'd5;
  localparam [2:0] R_CELL_DESC = 3'd6;
  localparam [2:0] R_FREE = 3'd7;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [CW-1:0] cell_reg;
  reg [CW-1:0] cell_next;
  reg [CW-1:0] next_pkt_reg;
  reg [CW-1:0] next_pkt_next;
  reg [CW-1:0] next_cell_reg;
  reg [CW-1:0] next_cell_next;
  reg [6:0] count_reg;
  reg [6:0] count_next;
  reg end_reg;
  reg end_next;
  reg eep_reg;
  reg eep_next;
  reg [4:0] src_reg;
  reg [4:0] src_next;
  reg multi_reg;
  reg multi_next;
  reg [N_Q-1:0] mask_reg;
  reg [N_Q-1:0] mask_next;
  reg [6:0] pos_reg;
  reg [6:0] pos_next;
  reg discard_reg;
  reg discard_next;
  reg [`SYW_HOL_W-1:0] hol_reg;
  reg [`SYW_HOL_W-1:0] hol_next;
  reg word_valid_reg;
  reg word_valid_next;
  reg word_half_reg;
  reg word_half_next;
  reg word_loading_reg;
  reg word_loading_next;
  reg [255:0] word_reg;
  reg timeout;

  wire [6:0] d_count = desc_rdata[6:0];
  wire d_end = desc_rdata[7];
  wire d_eep = desc_rdata[8];
  wire d_skip = desc_rdata[9];
  wire [CW-1:0] d_next = desc_rdata[19:10];
  wire [CW-1:0] d_next_pkt = desc_rdata[29:20];
  wire [4:0] d_src = desc_rdata[34:30];
  wire d_multi = desc_rdata[35];
  wire [N_Q-1:0] d_mask = desc_rdata[36+:N_Q];

  wire [4:0] src_idx = src_reg - 5'd1;
  wire next_open = ctx_open[src_idx] && ctx_res[CW*src_idx+:CW] == next_cell_reg;
  wire in_data = pos_reg < count_reg;
  wire byte_ready = word_valid_reg && word_half_reg == pos_reg[5];
  wire [7:0] byte_value = word_reg[8*pos_reg[4:0]+:8];
  wire sending = state_reg == R_SEND;
  wire show = sending && !discard_reg && (in_data ? byte_ready : end_reg);
  wire moved = sending && (in_data ? byte_ready : end_reg) && (discard_reg || m_ready);

  assign m_valid = show;
  assign m_data = in_data ? {1'b0, byte_value} : (eep_reg ? `SYW_CHAR_EEP : `SYW_CHAR_EOP);
  assign out_req = state_reg == R_REQ;
  assign out_mask = mask_reg;
  assign out_multi = multi_reg;
  assign data_addr = {cell_reg, pos_reg[5]};
  assign free_cell = cell_reg;
  assign ev_timeout = timeout;

  always @(*) begin
    state_next = state_reg;
    cell_next = cell_reg;
    next_pkt_next = next_pkt_reg;
    next_cell_next = next_cell_reg;
    count_next = count_reg;
    end_next = end_reg;
    eep_next = eep_reg;
    src_next = src_reg;
    multi_next = multi_reg;
    mask_next = mask_reg;
    pos_next = pos_reg;
    discard_next = discard_reg;
    hol_next = hol_reg;
    word_valid_next = word_valid_reg;
    word_half_next = word_half_reg;
    word_loading_next = 1'b0;
    desc_req = 1'b0;
    desc_read = 1'b0;
    desc_cell = cell_reg;
    desc_free = 1'b0;
    data_req = 1'b0;
    timeout = 1'b0;

    if (word_loading_reg) begin
      word_valid_next = 1'b1;
      word_half_next  = pos_reg[5];
    end

    case (state_reg)
      R_INIT: begin
        if (init_done) begin
          cell_next  = queue_res;
          state_next = R_HEAD;
        end
      end

      R_HEAD: begin
        // the head is usable once the queue has reserved another cell
        if (cell_reg != queue_res) begin
          desc_req  = 1'b1;
          desc_read = 1'b1;
          if (desc_grant) begin
            state_next = R_HEAD_DESC;
          end
        end
      end

      R_HEAD_DESC: begin
        count_next = d_count;
        end_next = d_end;
        eep_next = d_eep;
        next_cell_next = d_next;
        next_pkt_next = d_next_pkt;
        src_next = d_src;
        multi_next = d_multi;
        mask_next = d_mask;
        pos_next = {6'd0, d_skip};
        word_valid_next = 1'b0;
        discard_next = 1'b0;
        hol_next = {`SYW_HOL_W{1'b0}};
        state_next = R_REQ;
      end

      R_REQ: begin
        if (out_grant) begin
          state_next = R_SEND;
        end else if (hol_tick && cfg_hol_timeout != {`SYW_HOL_W{1'b0}}) begin
          hol_next = hol_reg + 1'b1;
          if (hol_next == cfg_hol_timeout) begin
            state_next = R_LAST;
          end
        end
      end

      R_LAST: begin
        // a grant for the request of the previous cycle still wins
        if (out_grant) begin
          state_next = R_SEND;
        end else begin
          timeout = 1'b1;
          discard_next = 1'b1;
          state_next = R_SEND;
        end
      end

      R_SEND: begin
        if (in_data) begin
          if (moved) begin
            pos_next = pos_reg + 7'd1;
            if (pos_reg[4:0] == 5'd31) begin
              word_valid_next = 1'b0;
            end
          end else if (!byte_ready && !word_loading_reg) begin
            data_req = 1'b1;
            if (data_grant) begin
              word_loading_next = 1'b1;
            end
          end
        end else if (end_reg) begin
          if (moved) begin
            state_next = R_FREE;
          end
        end else if (!next_open) begin
          // leave the cell only for a successor that is committed
          desc_req  = 1'b1;
          desc_read = 1'b1;
          desc_cell = next_cell_reg;
          desc_free = 1'b1;
          if (desc_grant) begin
            cell_next  = next_cell_reg;
            state_next = R_CELL_DESC;
          end
        end
      end

      R_CELL_DESC: begin
        count_next = d_count;
        end_next = d_end;
        eep_next = d_eep;
        next_cell_next = d_next;
        pos_next = 7'd0;
        word_valid_next = 1'b0;
        state_next = R_SEND;
      end

      default: begin
        desc_req  = 1'b1;
        desc_free = 1'b1;
        if (desc_grant) begin
          cell_next  = next_pkt_reg;
          state_next = R_HEAD;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= R_INIT;
      word_valid_reg <= 1'b0;
      word_loading_reg <= 1'b0;
      discard_reg <= 1'b0;
      hol_reg <= {`SYW_HOL_W{1'b0}};
      mask_reg <= {N_Q{1'b0}};
      multi_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      word_valid_reg <= word_valid_next;
      word_loading_reg <= word_loading_next;
      discard_reg <= discard_next;
      hol_reg <= hol_next;
      mask_reg <= mask_next;
      multi_reg <= multi_next;
    end
  end

  always @(posedge clk) begin
    cell_reg <= cell_next;
    next_pkt_reg <= next_pkt_next;
    next_cell_reg <= next_cell_next;
    count_reg <= count_next;
    end_reg <= end_next;
    eep_reg <= eep_next;
    src_reg <= src_next;
    pos_reg <= pos_next;
    word_half_reg <= word_half_next;
    if (word_loading_reg) begin
      word_reg <= data_rdata;
    end
  end

endmodule
