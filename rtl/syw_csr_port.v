`include "syw_defs.vh"

module syw_csr_port #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // register access, port block index paddr[9:2]
    input  wire        write,
    input  wire [ 7:0] index,
    input  wire [31:0] pwdata,
    output reg  [31:0] read_data,

    // per-port controls, port p in slice p-1
    output wire [       (N_LINKS+2)*(N_LINKS+2)-1:0] cfg_allowed,
    output wire [        `SYW_HOL_W*(N_LINKS+2)-1:0] cfg_hol_timeout,
    output wire [                       N_LINKS-1:0] cfg_guard_en,
    output wire [                       N_LINKS-1:0] cfg_fail_open,
    output wire [                       N_LINKS-1:0] cfg_per_protocol,
    output wire [                       N_LINKS-1:0] cfg_la_two,
    output wire [   `SYW_BUCKET_DEPTH_W*N_LINKS-1:0] cfg_bucket_depth,
    output wire [`SYW_BUCKET_INTERVAL_W*N_LINKS-1:0] cfg_bucket_interval,
    output wire [        `SYW_MAX_LEN_W*N_LINKS-1:0] cfg_max_len,
    output wire [        `SYW_OVERRUN_W*N_LINKS-1:0] cfg_overrun,
    output wire [                       N_LINKS+1:0] cfg_tc_rx_en,
    output wire [                       N_LINKS+1:0] cfg_tc_tx_en,
    output wire [     `SYW_QLIMIT_W*(N_LINKS+2)-1:0] cfg_queue_limit
);

  localparam NP = N_LINKS + 2;

  // ports with guard fields and with time-code enables, bit p-1 for port p
  localparam [NP-1:0] LINK_PORTS = {2'b00, {N_LINKS{1'b1}}};
  localparam [NP-1:0] TC_PORTS = {2'b10, {N_LINKS{1'b1}}};

  // port block offsets, index paddr[4:2]
  localparam [2:0] OFF_CTRL = 3'd0;
  localparam [2:0] OFF_ALLOWED = 3'd1;
  localparam [2:0] OFF_HOL = 3'd2;
  localparam [2:0] OFF_BUCKET = 3'd3;
  localparam [2:0] OFF_MAX_LEN = 3'd4;
  localparam [2:0] OFF_OVERRUN = 3'd5;
  localparam [2:0] OFF_QUEUE_LIMIT = 3'd6;

  // reset values
  localparam [`SYW_HOL_W-1:0] HOL_RESET = 16'd1024;
  localparam [`SYW_BUCKET_DEPTH_W-1:0] DEPTH_RESET = 8'd4;
  localparam [`SYW_QLIMIT_W-1:0] QUEUE_LIMIT_RESET = 11'd256;

  localparam HOL_W = `SYW_HOL_W;
  localparam DEPTH_W = `SYW_BUCKET_DEPTH_W;
  localparam INTERVAL_W = `SYW_BUCKET_INTERVAL_W;
  localparam MAX_LEN_W = `SYW_MAX_LEN_W;
  localparam OVERRUN_W = `SYW_OVERRUN_W;
  localparam QUEUE_LIMIT_W = `SYW_QLIMIT_W;

  integer i;

  wire [4:0] port_index = index[7:3];
  wire [2:0] port_offset = index[2:0];

  reg [NP-1:0] guard_en_reg;
  reg [NP-1:0] guard_en_next;
  reg [NP-1:0] fail_open_reg;
  reg [NP-1:0] fail_open_next;
  reg [NP-1:0] per_protocol_reg;
  reg [NP-1:0] per_protocol_next;
  reg [NP-1:0] la_two_reg;
  reg [NP-1:0] la_two_next;
  reg [NP-1:0] tc_rx_en_reg;
  reg [NP-1:0] tc_rx_en_next;
  reg [NP-1:0] tc_tx_en_reg;
  reg [NP-1:0] tc_tx_en_next;
  reg [NP*NP-1:0] allowed_reg;
  reg [NP*NP-1:0] allowed_next;
  reg [HOL_W*NP-1:0] hol_reg;
  reg [HOL_W*NP-1:0] hol_next;
  reg [DEPTH_W*NP-1:0] depth_reg;
  reg [DEPTH_W*NP-1:0] depth_next;
  reg [INTERVAL_W*NP-1:0] interval_reg;
  reg [INTERVAL_W*NP-1:0] interval_next;
  reg [MAX_LEN_W*NP-1:0] max_len_reg;
  reg [MAX_LEN_W*NP-1:0] max_len_next;
  reg [OVERRUN_W*NP-1:0] overrun_reg;
  reg [OVERRUN_W*NP-1:0] overrun_next;
  reg [QUEUE_LIMIT_W*NP-1:0] queue_limit_reg;
  reg [QUEUE_LIMIT_W*NP-1:0] queue_limit_next;

  // fields a port does not have are never written and stay zero
  always @* begin
    guard_en_next = guard_en_reg;
    fail_open_next = fail_open_reg;
    per_protocol_next = per_protocol_reg;
    la_two_next = la_two_reg;
    tc_rx_en_next = tc_rx_en_reg;
    tc_tx_en_next = tc_tx_en_reg;
    allowed_next = allowed_reg;
    hol_next = hol_reg;
    depth_next = depth_reg;
    interval_next = interval_reg;
    max_len_next = max_len_reg;
    overrun_next = overrun_reg;
    queue_limit_next = queue_limit_reg;

    for (i = 0; i < NP; i = i + 1) begin
      if (write && port_index == i[4:0]) begin
        case (port_offset)
          OFF_CTRL: begin
            if (LINK_PORTS[i]) begin
              guard_en_next[i] = pwdata[0];
              fail_open_next[i] = pwdata[1];
              per_protocol_next[i] = pwdata[4];
              la_two_next[i] = pwdata[5];
            end
            if (TC_PORTS[i]) begin
              tc_rx_en_next[i] = pwdata[2];
              tc_tx_en_next[i] = pwdata[3];
            end
          end
          OFF_ALLOWED: allowed_next[NP*i+:NP] = pwdata[NP-1:0];
          OFF_HOL: hol_next[HOL_W*i+:HOL_W] = pwdata[HOL_W-1:0];
          OFF_BUCKET: begin
            if (LINK_PORTS[i]) begin
              depth_next[DEPTH_W*i+:DEPTH_W] = pwdata[DEPTH_W-1:0];
              interval_next[INTERVAL_W*i+:INTERVAL_W] = pwdata[16+:INTERVAL_W];
            end
          end
          OFF_MAX_LEN: begin
            if (LINK_PORTS[i]) begin
              max_len_next[MAX_LEN_W*i+:MAX_LEN_W] = pwdata[MAX_LEN_W-1:0];
            end
          end
          OFF_OVERRUN: begin
            if (LINK_PORTS[i]) begin
              overrun_next[OVERRUN_W*i+:OVERRUN_W] = pwdata[OVERRUN_W-1:0];
            end
          end
          OFF_QUEUE_LIMIT:
          queue_limit_next[QUEUE_LIMIT_W*i+:QUEUE_LIMIT_W] = pwdata[QUEUE_LIMIT_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // read data
  always @* begin
    read_data = 32'd0;
    case (port_offset)
      OFF_CTRL: begin
        read_data[0] = guard_en_reg[port_index];
        read_data[1] = fail_open_reg[port_index];
        read_data[2] = tc_rx_en_reg[port_index];
        read_data[3] = tc_tx_en_reg[port_index];
        read_data[4] = per_protocol_reg[port_index];
        read_data[5] = la_two_reg[port_index];
      end
      OFF_ALLOWED: read_data[NP-1:0] = allowed_reg[NP*port_index+:NP];
      OFF_HOL: read_data[HOL_W-1:0] = hol_reg[HOL_W*port_index+:HOL_W];
      OFF_BUCKET: begin
        read_data[DEPTH_W-1:0] = depth_reg[DEPTH_W*port_index+:DEPTH_W];
        read_data[16+:INTERVAL_W] = interval_reg[INTERVAL_W*port_index+:INTERVAL_W];
      end
      OFF_MAX_LEN: read_data[MAX_LEN_W-1:0] = max_len_reg[MAX_LEN_W*port_index+:MAX_LEN_W];
      OFF_OVERRUN: read_data[OVERRUN_W-1:0] = overrun_reg[OVERRUN_W*port_index+:OVERRUN_W];
      OFF_QUEUE_LIMIT:
      read_data[QUEUE_LIMIT_W-1:0] = queue_limit_reg[QUEUE_LIMIT_W*port_index+:QUEUE_LIMIT_W];
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      guard_en_reg <= {NP{1'b0}};
      fail_open_reg <= {NP{1'b0}};
      per_protocol_reg <= {NP{1'b0}};
      la_two_reg <= {NP{1'b0}};
      tc_rx_en_reg <= TC_PORTS;
      tc_tx_en_reg <= TC_PORTS;
      allowed_reg <= {NP * NP{1'b1}};
      hol_reg <= {NP{HOL_RESET}};
      depth_reg <= {{2 * DEPTH_W{1'b0}}, {N_LINKS{DEPTH_RESET}}};
      interval_reg <= {INTERVAL_W * NP{1'b0}};
      max_len_reg <= {MAX_LEN_W * NP{1'b0}};
      overrun_reg <= {OVERRUN_W * NP{1'b0}};
      queue_limit_reg <= {NP{QUEUE_LIMIT_RESET}};
    end else begin
      guard_en_reg <= guard_en_next;
      fail_open_reg <= fail_open_next;
      per_protocol_reg <= per_protocol_next;
      la_two_reg <= la_two_next;
      tc_rx_en_reg <= tc_rx_en_next;
      tc_tx_en_reg <= tc_tx_en_next;
      allowed_reg <= allowed_next;
      hol_reg <= hol_next;
      depth_reg <= depth_next;
      interval_reg <= interval_next;
      max_len_reg <= max_len_next;
      overrun_reg <= overrun_next;
      queue_limit_reg <= queue_limit_next;
    end
  end

  // outputs
  assign cfg_allowed = allowed_reg;
  assign cfg_hol_timeout = hol_reg;
  assign cfg_guard_en = guard_en_reg[N_LINKS-1:0];
  assign cfg_fail_open = fail_open_reg[N_LINKS-1:0];
  assign cfg_per_protocol = per_protocol_reg[N_LINKS-1:0];
  assign cfg_la_two = la_two_reg[N_LINKS-1:0];
  assign cfg_bucket_depth = depth_reg[DEPTH_W*N_LINKS-1:0];
  assign cfg_bucket_interval = interval_reg[INTERVAL_W*N_LINKS-1:0];
  assign cfg_max_len = max_len_reg[MAX_LEN_W*N_LINKS-1:0];
  assign cfg_overrun = overrun_reg[OVERRUN_W*N_LINKS-1:0];
  assign cfg_tc_rx_en = tc_rx_en_reg;
  assign cfg_tc_tx_en = tc_tx_en_reg;
  assign cfg_queue_limit = queue_limit_reg;

endmodule
