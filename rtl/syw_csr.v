`include "syw_defs.vh"

module syw_csr #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // APB
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [15:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq,

    // global modes and slot parameters
    output wire                         cfg_sched_en,
    output wire                         cfg_master,
    output wire                         cfg_share_prio,
    output wire                         cfg_tunnel_en,
    output wire [  `SYW_TC_FLAGS_W-1:0] cfg_tc_flags,
    output wire [       `SYW_DTS_W-1:0] cfg_dts,
    output wire                         cfg_dts_write,
    output wire [       `SYW_CTS_W-1:0] cfg_cts,
    output wire [       `SYW_CTS_W-1:0] cfg_k,
    output wire [       `SYW_TOL_W-1:0] cfg_tol,
    output wire [2*`SYW_LN_STREAMS-1:0] cfg_ln_prio,

    // per-port controls, port p in slice p-1
    output wire [       (N_LINKS+2)*(N_LINKS+2)-1:0] cfg_allowed,
    output wire [        `SYW_HOL_W*(N_LINKS+2)-1:0] cfg_hol_timeout,
    output wire [                       N_LINKS-1:0] cfg_guard_en,
    output wire [                       N_LINKS-1:0] cfg_fail_open,
    output wire [   `SYW_BUCKET_DEPTH_W*N_LINKS-1:0] cfg_bucket_depth,
    output wire [`SYW_BUCKET_INTERVAL_W*N_LINKS-1:0] cfg_bucket_interval,
    output wire [        `SYW_MAX_LEN_W*N_LINKS-1:0] cfg_max_len,
    output wire [        `SYW_OVERRUN_W*N_LINKS-1:0] cfg_overrun,
    output wire [                       N_LINKS+1:0] cfg_tc_rx_en,
    output wire [                       N_LINKS+1:0] cfg_tc_tx_en,

    // tunnel
    output wire [          `SYW_MAC_ADDR_W-1:0] cfg_mac_local,
    output wire [          `SYW_MAC_ADDR_W-1:0] cfg_mac_remote,
    output wire                                 cfg_vlan_en,
    output wire [                         15:0] cfg_vlan_tci,
    output wire [                         15:0] cfg_ethertype,
    output wire [         `SYW_FRAME_LEN_W-1:0] cfg_max_frame,
    output wire [             `SYW_FLUSH_W-1:0] cfg_flush_timeout,
    output wire [`SYW_QLIMIT_W*(N_LINKS+2)-1:0] cfg_queue_limit,
    output wire                                 tun_session_write,
    output wire [                         15:0] tun_session_value,

    // routing table window
    output wire                   rt_req,
    output wire                   rt_write,
    output wire [`SYW_ADDR_W-1:0] rt_addr,
    output wire [    N_LINKS+4:0] rt_wdata,
    input  wire [    N_LINKS+4:0] rt_rdata,
    input  wire                   rt_ack,

    // schedule shadow bank window
    output wire                   sch_write,
    output wire [`SYW_SLOT_W-1:0] sch_row,
    output wire [    N_LINKS+3:0] sch_wdata,
    input  wire [    N_LINKS+3:0] sch_rdata,
    output wire                   swap_req,
    input  wire                   swap_pending,

    // protocol map window
    output wire                   pid_write,
    output wire [`SYW_ADDR_W-1:0] pid_addr,
    output wire [ `SYW_PID_W-1:0] pid_wdata,
    input  wire [ `SYW_PID_W-1:0] pid_rdata,

    // status
    input wire [        N_LINKS-1:0] link_running,
    input wire                       synced,
    input wire [    `SYW_SLOT_W-1:0] slot_index,
    input wire [     `SYW_DTS_W-1:0] dts_current,
    input wire                       early_flag,
    input wire                       late_flag,
    input wire                       epoch_start,
    input wire [`SYW_TC_VALUE_W-1:0] time_value,
    input wire [`SYW_TC_FLAGS_W-1:0] time_flags,
    input wire                       tunnel_running,
    input wire [  `SYW_TUN_CELL_W:0] tun_free_cells,
    input wire [               15:0] tun_tx_sequence,
    input wire [               15:0] tun_rx_sequence,
    input wire [               15:0] tun_tx_session,
    input wire [               15:0] tun_rx_session,

    // events
    input wire [ `SYW_EV_IN_W*(N_LINKS+1)-1:0] evt_in,
    input wire [  `SYW_EV_GUARD_W*N_LINKS-1:0] evt_guard,
    input wire [`SYW_EV_OUT_W*(N_LINKS+2)-1:0] evt_out,
    input wire [             `SYW_EV_TC_W-1:0] evt_tc,
    input wire [           `SYW_EV_SLOT_W-1:0] evt_slot,
    input wire [             `SYW_EV_LN_W-1:0] evt_ln,
    input wire [             `SYW_EV_TX_W-1:0] evt_tx,
    input wire [             `SYW_EV_RX_W-1:0] evt_rx
);

  localparam NP = N_LINKS + 2;
  localparam N_LOUT = N_LINKS + 1;
  localparam ROW_W = N_LINKS + 4;
  localparam [4:0] PARAM_LINKS = N_LINKS[4:0];
  localparam [4:0] PARAM_PORTS = NP[4:0];

  // ports with guard fields and with time-code enables, bit p-1 for port p
  localparam [NP-1:0] LINK_PORTS = {2'b00, {N_LINKS{1'b1}}};
  localparam [NP-1:0] TC_PORTS = {2'b10, {N_LINKS{1'b1}}};

  // register words below 0x100, index paddr[7:2]
  localparam [5:0] W_ID = 6'd0;
  localparam [5:0] W_PARAMS = 6'd1;
  localparam [5:0] W_CTRL = 6'd2;
  localparam [5:0] W_STATUS = 6'd3;
  localparam [5:0] W_LINK_STATUS = 6'd4;
  localparam [5:0] W_IRQ_STATUS = 6'd5;
  localparam [5:0] W_IRQ_ENABLE = 6'd6;
  localparam [5:0] W_SWAP = 6'd7;
  localparam [5:0] W_DTS_INT = 6'd16;
  localparam [5:0] W_DTS_FRAC = 6'd17;
  localparam [5:0] W_CTS = 6'd18;
  localparam [5:0] W_K = 6'd19;
  localparam [5:0] W_TOL = 6'd20;
  localparam [5:0] W_DTS_CUR_INT = 6'd21;
  localparam [5:0] W_DTS_CUR_FRAC = 6'd22;
  localparam [5:0] W_LN_PRIO = 6'd23;
  localparam [5:0] W_MAC_LOCAL_LO = 6'd32;
  localparam [5:0] W_MAC_LOCAL_HI = 6'd33;
  localparam [5:0] W_MAC_REMOTE_LO = 6'd34;
  localparam [5:0] W_MAC_REMOTE_HI = 6'd35;
  localparam [5:0] W_VLAN = 6'd36;
  localparam [5:0] W_ETHERTYPE = 6'd37;
  localparam [5:0] W_MAX_FRAME = 6'd38;
  localparam [5:0] W_FLUSH = 6'd39;
  localparam [5:0] W_TUN_FREE = 6'd40;
  localparam [5:0] W_TUN_SEQ = 6'd41;
  localparam [5:0] W_TUN_SESSION = 6'd42;

  // port block offsets, index paddr[4:2]
  localparam [2:0] OFF_CTRL = 3'd0;
  localparam [2:0] OFF_ALLOWED = 3'd1;
  localparam [2:0] OFF_HOL = 3'd2;
  localparam [2:0] OFF_BUCKET = 3'd3;
  localparam [2:0] OFF_MAX_LEN = 3'd4;
  localparam [2:0] OFF_OVERRUN = 3'd5;
  localparam [2:0] OFF_QUEUE_LIMIT = 3'd6;

  // address groups
  localparam [15:0] PORT_BASE = 16'h0400;
  localparam [15:0] PORT_COUNT_BASE = 16'h0800;
  localparam [15:0] GLOBAL_COUNT_BASE = 16'h0A00;
  localparam [15:0] ROUTE_BASE = 16'h1000;
  localparam [15:0] SCHEDULE_BASE = 16'h2000;
  localparam [15:0] MAP_BASE = 16'h3000;
  localparam N_PORT_COUNTS = 4 * NP;
  localparam N_GLOBAL_COUNTS = 35;

  // reset values and limits
  localparam [31:0] ID_VALUE = 32'h5359_5701;
  localparam [`SYW_DTS_W-1:0] DTS_RESET = 34'd4250 << `SYW_DTS_FRAC_W;
  localparam [`SYW_CTS_W-1:0] CTS_RESET = 7'd16;
  localparam [`SYW_CTS_W-1:0] CTS_MIN = 7'd2;
  localparam [`SYW_CTS_W-1:0] CTS_MAX = 7'd64;
  localparam [`SYW_CTS_W-1:0] K_RESET = 7'd2;
  localparam [`SYW_TOL_W-1:0] TOL_RESET = 16'd16;
  localparam [`SYW_MAC_ADDR_W-1:0] MAC_LOCAL_RESET = 48'h0200_0000_0001;
  localparam [`SYW_MAC_ADDR_W-1:0] MAC_REMOTE_RESET = 48'h0200_0000_0002;
  localparam [15:0] ETHERTYPE_RESET = 16'h88B5;
  localparam [`SYW_FRAME_LEN_W-1:0] MAX_FRAME_RESET = 11'd1514;
  localparam [`SYW_FRAME_LEN_W-1:0] MAX_FRAME_MIN = 11'd64;
  localparam [`SYW_FRAME_LEN_W-1:0] MAX_FRAME_MAX = 11'd1518;
  localparam [`SYW_FLUSH_W-1:0] FLUSH_RESET = 16'd1024;
  localparam [`SYW_FLUSH_W-1:0] FLUSH_MIN = 16'd256;
  localparam [`SYW_FLUSH_W-1:0] FLUSH_MAX = 16'd2600;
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

  // address decode in the setup phase

  wire [15:0] paddr = s_apb_paddr;
  wire [31:0] pwdata = s_apb_pwdata;
  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;
  wire aligned = paddr[1:0] == 2'b00;

  reg decode_misc;
  reg decode_port;
  reg decode_port_count;
  reg decode_global_count;
  reg decode_route;
  reg decode_schedule;
  reg decode_map;

  always @* begin
    decode_misc = 1'b0;
    decode_port = 1'b0;
    decode_port_count = 1'b0;
    decode_global_count = 1'b0;
    decode_route = 1'b0;
    decode_schedule = 1'b0;
    decode_map = 1'b0;
    if (aligned) begin
      if (paddr[15:8] == 8'h00) begin
        decode_misc = paddr[7:2] <= W_SWAP || (paddr[7:2] >= W_DTS_INT && paddr[7:2] <= W_LN_PRIO)
            || (paddr[7:2] >= W_MAC_LOCAL_LO && paddr[7:2] <= W_TUN_SESSION);
      end
      if (paddr[15:10] == PORT_BASE[15:10]) begin
        decode_port = paddr[9:5] < NP && paddr[4:2] <= OFF_QUEUE_LIMIT;
      end
      if (paddr[15:9] == PORT_COUNT_BASE[15:9]) begin
        decode_port_count = paddr[8:2] < N_PORT_COUNTS;
      end
      if (paddr[15:8] == GLOBAL_COUNT_BASE[15:8]) begin
        decode_global_count = paddr[7:2] < N_GLOBAL_COUNTS;
      end
      if (paddr[15:10] == ROUTE_BASE[15:10]) begin
        decode_route = paddr[9:2] >= `SYW_ADDR_LOGICAL_FIRST;
      end
      if (paddr[15:9] == SCHEDULE_BASE[15:9]) begin
        decode_schedule = 1'b1;
      end
      if (paddr[15:10] == MAP_BASE[15:10]) begin
        decode_map = 1'b1;
      end
    end
  end

  reg         sel_misc_reg;
  reg         sel_port_reg;
  reg         sel_port_count_reg;
  reg         sel_global_count_reg;
  reg         sel_route_reg;
  reg         sel_schedule_reg;
  reg         sel_map_reg;
  reg         sel_bad_reg;
  reg  [ 7:0] index_reg;
  reg         sel_misc_next;
  reg         sel_port_next;
  reg         sel_port_count_next;
  reg         sel_global_count_next;
  reg         sel_route_next;
  reg         sel_schedule_next;
  reg         sel_map_next;
  reg         sel_bad_next;
  reg  [ 7:0] index_next;

  // table windows complete one cycle after their data is captured
  reg         window_done_reg;
  reg         window_done_next;
  reg  [31:0] window_data_reg;
  reg  [31:0] window_data_next;
  reg         rt_req_reg;
  reg         rt_req_next;

  wire        sel_window = sel_route_reg || sel_schedule_reg || sel_map_reg;
  wire        ready = rst_n && (!sel_window || window_done_reg);
  wire        complete = access && ready;
  wire        write = complete && s_apb_pwrite;

  always @* begin
    sel_misc_next = sel_misc_reg;
    sel_port_next = sel_port_reg;
    sel_port_count_next = sel_port_count_reg;
    sel_global_count_next = sel_global_count_reg;
    sel_route_next = sel_route_reg;
    sel_schedule_next = sel_schedule_reg;
    sel_map_next = sel_map_reg;
    sel_bad_next = sel_bad_reg;
    index_next = index_reg;
    if (setup) begin
      sel_misc_next = decode_misc;
      sel_port_next = decode_port;
      sel_port_count_next = decode_port_count;
      sel_global_count_next = decode_global_count;
      sel_route_next = decode_route;
      sel_schedule_next = decode_schedule;
      sel_map_next = decode_map;
      sel_bad_next = !(decode_misc || decode_port || decode_port_count || decode_global_count || decode_route || decode_schedule || decode_map);
      index_next = paddr[9:2];
    end
  end

  // table windows

  wire [`SYW_ADDR_W-1:0] table_index = index_reg[7:0];
  wire [`SYW_SLOT_W-1:0] row_index = index_reg[6:1];
  wire                   proto_field = index_reg[0];

  always @* begin
    rt_req_next = rt_req_reg;
    window_done_next = window_done_reg;
    window_data_next = window_data_reg;

    if (setup) begin
      rt_req_next = decode_route;
      window_done_next = 1'b0;
    end else if (complete) begin
      window_done_next = 1'b0;
    end else if (rt_req_reg && rt_ack) begin
      rt_req_next = 1'b0;
      window_done_next = 1'b1;
      window_data_next = 32'd0;
      window_data_next[NP-1:0] = rt_rdata[NP-1:0];
      window_data_next[28] = rt_rdata[NP];
      window_data_next[29] = rt_rdata[NP+1];
      window_data_next[31] = rt_rdata[NP+2];
    end else if (access && (sel_schedule_reg || sel_map_reg)) begin
      window_done_next = 1'b1;
      window_data_next = 32'd0;
      if (sel_map_reg) begin
        window_data_next[`SYW_PID_W-1:0] = pid_rdata;
      end else if (proto_field) begin
        window_data_next[`SYW_PID_W-1:0] = sch_rdata[ROW_W-1-:`SYW_PID_W];
      end else begin
        window_data_next[N_LOUT-1:0] = sch_rdata[N_LOUT-1:0];
      end
    end
  end

  assign rt_req = rt_req_reg;
  assign rt_write = s_apb_pwrite;
  assign rt_addr = table_index;
  assign rt_wdata = {pwdata[31], pwdata[29], pwdata[28], pwdata[NP-1:0]};

  // a field write merges into the row read in the same cycle
  assign sch_write = write && sel_schedule_reg;
  assign sch_row = row_index;
  assign sch_wdata = proto_field ? {pwdata[`SYW_PID_W-1:0], sch_rdata[N_LOUT-1:0]}
                                 : {sch_rdata[ROW_W-1-:`SYW_PID_W], pwdata[N_LOUT-1:0]};

  assign pid_write = write && sel_map_reg;
  assign pid_addr = table_index;
  assign pid_wdata = pwdata[`SYW_PID_W-1:0];

  // global and tunnel registers

  wire [5:0] word = index_reg[5:0];
  wire misc_write = write && sel_misc_reg;

  reg [5:0] ctrl_reg;
  reg [5:0] ctrl_next;
  reg [15:0] irq_status_reg;
  reg [15:0] irq_status_next;
  reg [15:0] irq_enable_reg;
  reg [15:0] irq_enable_next;
  reg swap_req_reg;
  reg swap_req_next;
  reg swap_pending_reg;
  reg dts_write_reg;
  reg dts_write_next;
  reg [`SYW_DTS_W-1:0] dts_reg;
  reg [`SYW_DTS_W-1:0] dts_next;
  reg [`SYW_DTS_FRAC_W-1:0] dts_frac_reg;
  reg [`SYW_DTS_FRAC_W-1:0] dts_frac_next;
  reg [`SYW_CTS_W-1:0] cts_reg;
  reg [`SYW_CTS_W-1:0] cts_next;
  reg [`SYW_CTS_W-1:0] k_reg;
  reg [`SYW_CTS_W-1:0] k_next;
  reg [`SYW_TOL_W-1:0] tol_reg;
  reg [`SYW_TOL_W-1:0] tol_next;
  reg [2*`SYW_LN_STREAMS-1:0] ln_prio_reg;
  reg [2*`SYW_LN_STREAMS-1:0] ln_prio_next;
  reg [`SYW_MAC_ADDR_W-1:0] mac_local_reg;
  reg [`SYW_MAC_ADDR_W-1:0] mac_local_next;
  reg [`SYW_MAC_ADDR_W-1:0] mac_remote_reg;
  reg [`SYW_MAC_ADDR_W-1:0] mac_remote_next;
  reg vlan_en_reg;
  reg vlan_en_next;
  reg [15:0] vlan_tci_reg;
  reg [15:0] vlan_tci_next;
  reg [15:0] ethertype_reg;
  reg [15:0] ethertype_next;
  reg [`SYW_FRAME_LEN_W-1:0] max_frame_reg;
  reg [`SYW_FRAME_LEN_W-1:0] max_frame_next;
  reg [`SYW_FLUSH_W-1:0] flush_reg;
  reg [`SYW_FLUSH_W-1:0] flush_next;
  reg session_write_reg;
  reg session_write_next;
  reg [15:0] session_value_reg;
  reg irq_reg;
  reg irq_next;

  // clamping
  wire [`SYW_DTS_W-1:0] dts_raw = {pwdata[25:0], dts_frac_reg};
  wire dts_low = dts_raw < `SYW_DTS_CFG_MIN;
  wire dts_high = dts_raw > `SYW_DTS_CFG_MAX;
  wire [`SYW_DTS_W-1:0] dts_clamped = dts_low ? `SYW_DTS_CFG_MIN : dts_high ? `SYW_DTS_CFG_MAX : dts_raw;
  wire [`SYW_CTS_W-1:0] cts_raw = pwdata[`SYW_CTS_W-1:0];
  wire [`SYW_CTS_W-1:0] cts_clamped = cts_raw < CTS_MIN ? CTS_MIN
                                    : cts_raw > CTS_MAX ? CTS_MAX : cts_raw;
  wire [`SYW_CTS_W-1:0] cts_even = {cts_clamped[`SYW_CTS_W-1:1], 1'b0};
  wire [`SYW_CTS_W-1:0] k_raw = {pwdata[`SYW_CTS_W-1:1], 1'b0};
  wire [`SYW_CTS_W-1:0] k_limit = {cts_reg[`SYW_CTS_W-1:1], 1'b0};
  wire [`SYW_CTS_W-1:0] k_clamped = k_raw < K_RESET ? K_RESET : k_raw > k_limit ? k_limit : k_raw;
  wire [`SYW_FRAME_LEN_W-1:0] max_frame_raw = pwdata[`SYW_FRAME_LEN_W-1:0];
  wire [`SYW_FLUSH_W-1:0] flush_raw = pwdata[`SYW_FLUSH_W-1:0];

  // interrupt events
  reg [15:0] irq_event;
  reg [N_LOUT-1:0] in_spill;
  reg [N_LOUT-1:0] in_eep;
  reg [N_LINKS-1:0] guard_drop;
  reg [N_LINKS-1:0] guard_cut;
  reg [NP-1:0] out_drain;

  always @* begin
    for (i = 0; i < N_LOUT; i = i + 1) begin
      in_spill[i] = |evt_in[`SYW_EV_IN_W*i+:`SYW_EV_IN_SPILL_WINDOW+1];
      in_eep[i]   = evt_in[`SYW_EV_IN_W*i+`SYW_EV_IN_EEP_LINK];
    end
    for (i = 0; i < N_LINKS; i = i + 1) begin
      guard_drop[i] = evt_guard[`SYW_EV_GUARD_W*i+`SYW_EV_GUARD_SLOT]
                    | evt_guard[`SYW_EV_GUARD_W*i+`SYW_EV_GUARD_UNSYNC]
                    | evt_guard[`SYW_EV_GUARD_W*i+`SYW_EV_GUARD_TOKEN];
      guard_cut[i] = evt_guard[`SYW_EV_GUARD_W*i+`SYW_EV_GUARD_LENGTH]
                   | evt_guard[`SYW_EV_GUARD_W*i+`SYW_EV_GUARD_OVERRUN];
    end
    for (i = 0; i < NP; i = i + 1) begin
      out_drain[i] = |evt_out[`SYW_EV_OUT_W*i+:`SYW_EV_OUT_W];
    end

    irq_event = 16'd0;
    irq_event[0] = |in_spill || evt_tx[`SYW_EV_TX_SPILL] || evt_rx[`SYW_EV_RX_SPILL]
                 || evt_rx[`SYW_EV_RX_TIMEOUT];
    irq_event[1] = |in_eep;
    irq_event[2] = |guard_drop;
    irq_event[3] = |guard_cut;
    irq_event[4] = |out_drain;
    irq_event[5] = evt_tc[`SYW_EV_TC_OUT_OF_SEQ];
    irq_event[6] = evt_slot[`SYW_EV_SLOT_SYNC_LOST];
    irq_event[7] = evt_slot[`SYW_EV_SLOT_SYNC_GAINED];
    irq_event[8] = evt_slot[`SYW_EV_SLOT_EARLY] || evt_slot[`SYW_EV_SLOT_LATE];
    irq_event[9] = evt_slot[`SYW_EV_SLOT_RANGE];
    irq_event[10] = evt_ln[`SYW_EV_LN_PID_DROP];
    irq_event[11] = evt_rx[`SYW_EV_RX_BAD] || evt_rx[`SYW_EV_RX_IGNORED];
    irq_event[12] = evt_rx[`SYW_EV_RX_GAP];
    irq_event[13] = evt_rx[`SYW_EV_RX_QUEUE_DROP] || evt_rx[`SYW_EV_RX_NO_CELL]
                  || evt_rx[`SYW_EV_RX_ORPHAN] || evt_rx[`SYW_EV_RX_EEP_END];
    irq_event[14] = swap_pending_reg && !swap_pending;
    irq_event[15] = epoch_start;
  end

  always @* begin
    ctrl_next = ctrl_reg;
    irq_status_next = irq_status_reg;
    irq_enable_next = irq_enable_reg;
    swap_req_next = 1'b0;
    session_write_next = 1'b0;
    dts_write_next = 1'b0;
    dts_next = dts_reg;
    dts_frac_next = dts_frac_reg;
    cts_next = cts_reg;
    k_next = k_reg;
    tol_next = tol_reg;
    ln_prio_next = ln_prio_reg;
    mac_local_next = mac_local_reg;
    mac_remote_next = mac_remote_reg;
    vlan_en_next = vlan_en_reg;
    vlan_tci_next = vlan_tci_reg;
    ethertype_next = ethertype_reg;
    max_frame_next = max_frame_reg;
    flush_next = flush_reg;

    if (misc_write) begin
      case (word)
        W_CTRL: ctrl_next = pwdata[5:0];
        W_IRQ_STATUS: irq_status_next = irq_status_reg & ~pwdata[15:0];
        W_IRQ_ENABLE: irq_enable_next = pwdata[15:0];
        W_SWAP: swap_req_next = pwdata[0];
        W_TUN_SESSION: session_write_next = 1'b1;
        W_DTS_INT: begin
          dts_next = dts_clamped;
          dts_frac_next = dts_clamped[`SYW_DTS_FRAC_W-1:0];
          dts_write_next = 1'b1;
        end
        W_DTS_FRAC: dts_frac_next = pwdata[`SYW_DTS_FRAC_W-1:0];
        W_CTS: begin
          cts_next = cts_clamped;
          if (k_reg > cts_even) begin
            k_next = cts_even;
          end
        end
        W_K: k_next = k_clamped;
        W_TOL: tol_next = pwdata[`SYW_TOL_W-1:0];
        W_LN_PRIO: ln_prio_next = pwdata[2*`SYW_LN_STREAMS-1:0];
        W_MAC_LOCAL_LO: mac_local_next[31:0] = pwdata;
        W_MAC_LOCAL_HI: mac_local_next[47:32] = pwdata[15:0];
        W_MAC_REMOTE_LO: mac_remote_next[31:0] = pwdata;
        W_MAC_REMOTE_HI: mac_remote_next[47:32] = pwdata[15:0];
        W_VLAN: begin
          vlan_tci_next = pwdata[15:0];
          vlan_en_next  = pwdata[16];
        end
        W_ETHERTYPE: ethertype_next = pwdata[15:0];
        W_MAX_FRAME: begin
          max_frame_next = max_frame_raw < MAX_FRAME_MIN ? MAX_FRAME_MIN
                         : max_frame_raw > MAX_FRAME_MAX ? MAX_FRAME_MAX : max_frame_raw;
        end
        W_FLUSH: begin
          flush_next = flush_raw < FLUSH_MIN ? FLUSH_MIN
                     : flush_raw > FLUSH_MAX ? FLUSH_MAX : flush_raw;
        end
        default: ;
      endcase
    end

    // an event in the clear cycle keeps its bit set
    irq_status_next = irq_status_next | irq_event;
    irq_next = |(irq_status_next & irq_enable_next);
  end

  // per-port registers

  wire [4:0] port_index = index_reg[7:3];
  wire [2:0] port_offset = index_reg[2:0];
  wire port_write = write && sel_port_reg;

  reg [NP-1:0] guard_en_reg;
  reg [NP-1:0] guard_en_next;
  reg [NP-1:0] fail_open_reg;
  reg [NP-1:0] fail_open_next;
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
      if (port_write && port_index == i[4:0]) begin
        case (port_offset)
          OFF_CTRL: begin
            if (LINK_PORTS[i]) begin
              guard_en_next[i]  = pwdata[0];
              fail_open_next[i] = pwdata[1];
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

  // counters
  wire [31:0] port_count_read;
  wire [31:0] global_count_read;

  syw_csr_count #(
      .N_LINKS(N_LINKS)
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .port_clear(write && sel_port_count_reg),
      .global_clear(write && sel_global_count_reg),
      .index(index_reg[6:0]),
      .evt_in(evt_in),
      .evt_guard(evt_guard),
      .evt_out(evt_out),
      .evt_tc(evt_tc),
      .evt_slot(evt_slot),
      .evt_ln(evt_ln),
      .evt_tx(evt_tx),
      .evt_rx(evt_rx),
      .port_rdata(port_count_read),
      .global_rdata(global_count_read)
  );

  // read data

  reg [31:0] misc_read;
  reg [31:0] port_read;

  always @* begin
    misc_read = 32'd0;
    case (word)
      W_ID: misc_read = ID_VALUE;
      W_PARAMS: begin
        misc_read[4:0]  = PARAM_LINKS;
        misc_read[12:8] = PARAM_PORTS;
      end
      W_CTRL: misc_read[5:0] = ctrl_reg;
      W_STATUS: begin
        misc_read[0] = synced;
        misc_read[1] = tunnel_running;
        misc_read[2] = swap_pending;
        misc_read[3] = early_flag;
        misc_read[4] = late_flag;
        misc_read[13:8] = slot_index;
        misc_read[21:16] = time_value;
        misc_read[23:22] = time_flags;
      end
      W_LINK_STATUS: misc_read[N_LINKS-1:0] = link_running;
      W_IRQ_STATUS: misc_read[15:0] = irq_status_reg;
      W_IRQ_ENABLE: misc_read[15:0] = irq_enable_reg;
      W_SWAP: misc_read[0] = swap_pending;
      W_DTS_INT: misc_read[25:0] = dts_reg[`SYW_DTS_W-1:`SYW_DTS_FRAC_W];
      W_DTS_FRAC: misc_read[`SYW_DTS_FRAC_W-1:0] = dts_frac_reg;
      W_CTS: misc_read[`SYW_CTS_W-1:0] = cts_reg;
      W_K: misc_read[`SYW_CTS_W-1:0] = k_reg;
      W_TOL: misc_read[`SYW_TOL_W-1:0] = tol_reg;
      W_DTS_CUR_INT: misc_read[25:0] = dts_current[`SYW_DTS_W-1:`SYW_DTS_FRAC_W];
      W_DTS_CUR_FRAC: misc_read[`SYW_DTS_FRAC_W-1:0] = dts_current[`SYW_DTS_FRAC_W-1:0];
      W_LN_PRIO: misc_read[2*`SYW_LN_STREAMS-1:0] = ln_prio_reg;
      W_MAC_LOCAL_LO: misc_read = mac_local_reg[31:0];
      W_MAC_LOCAL_HI: misc_read[15:0] = mac_local_reg[47:32];
      W_MAC_REMOTE_LO: misc_read = mac_remote_reg[31:0];
      W_MAC_REMOTE_HI: misc_read[15:0] = mac_remote_reg[47:32];
      W_VLAN: begin
        misc_read[15:0] = vlan_tci_reg;
        misc_read[16]   = vlan_en_reg;
      end
      W_ETHERTYPE: misc_read[15:0] = ethertype_reg;
      W_MAX_FRAME: misc_read[`SYW_FRAME_LEN_W-1:0] = max_frame_reg;
      W_FLUSH: misc_read[`SYW_FLUSH_W-1:0] = flush_reg;
      W_TUN_FREE: misc_read[`SYW_TUN_CELL_W:0] = tun_free_cells;
      W_TUN_SEQ: misc_read = {tun_rx_sequence, tun_tx_sequence};
      W_TUN_SESSION: misc_read = {tun_rx_session, tun_tx_session};
      default: ;
    endcase
  end

  always @* begin
    port_read = 32'd0;
    case (port_offset)
      OFF_CTRL: begin
        port_read[0] = guard_en_reg[port_index];
        port_read[1] = fail_open_reg[port_index];
        port_read[2] = tc_rx_en_reg[port_index];
        port_read[3] = tc_tx_en_reg[port_index];
      end
      OFF_ALLOWED: port_read[NP-1:0] = allowed_reg[NP*port_index+:NP];
      OFF_HOL: port_read[HOL_W-1:0] = hol_reg[HOL_W*port_index+:HOL_W];
      OFF_BUCKET: begin
        port_read[DEPTH_W-1:0] = depth_reg[DEPTH_W*port_index+:DEPTH_W];
        port_read[16+:INTERVAL_W] = interval_reg[INTERVAL_W*port_index+:INTERVAL_W];
      end
      OFF_MAX_LEN: port_read[MAX_LEN_W-1:0] = max_len_reg[MAX_LEN_W*port_index+:MAX_LEN_W];
      OFF_OVERRUN: port_read[OVERRUN_W-1:0] = overrun_reg[OVERRUN_W*port_index+:OVERRUN_W];
      OFF_QUEUE_LIMIT:
      port_read[QUEUE_LIMIT_W-1:0] = queue_limit_reg[QUEUE_LIMIT_W*port_index+:QUEUE_LIMIT_W];
      default: ;
    endcase
  end

  assign s_apb_prdata = ({32{sel_misc_reg}} & misc_read)
                      | ({32{sel_port_reg}} & port_read)
                      | ({32{sel_port_count_reg}} & port_count_read)
                      | ({32{sel_global_count_reg}} & global_count_read)
                      | ({32{sel_window}} & window_data_reg);
  assign s_apb_pready = ready;
  assign s_apb_pslverr = access && sel_bad_reg;

  // registers

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_misc_reg <= 1'b0;
      sel_port_reg <= 1'b0;
      sel_port_count_reg <= 1'b0;
      sel_global_count_reg <= 1'b0;
      sel_route_reg <= 1'b0;
      sel_schedule_reg <= 1'b0;
      sel_map_reg <= 1'b0;
      sel_bad_reg <= 1'b0;
      index_reg <= 8'd0;
      window_done_reg <= 1'b0;
      window_data_reg <= 32'd0;
      rt_req_reg <= 1'b0;
      ctrl_reg <= 6'd0;
      irq_status_reg <= 16'd0;
      irq_enable_reg <= 16'd0;
      swap_req_reg <= 1'b0;
      session_write_reg <= 1'b0;
      swap_pending_reg <= 1'b0;
      dts_write_reg <= 1'b0;
      dts_reg <= DTS_RESET;
      dts_frac_reg <= {`SYW_DTS_FRAC_W{1'b0}};
      cts_reg <= CTS_RESET;
      k_reg <= K_RESET;
      tol_reg <= TOL_RESET;
      ln_prio_reg <= {2 * `SYW_LN_STREAMS{1'b0}};
      mac_local_reg <= MAC_LOCAL_RESET;
      mac_remote_reg <= MAC_REMOTE_RESET;
      vlan_en_reg <= 1'b0;
      vlan_tci_reg <= 16'd0;
      ethertype_reg <= ETHERTYPE_RESET;
      max_frame_reg <= MAX_FRAME_RESET;
      flush_reg <= FLUSH_RESET;
      irq_reg <= 1'b0;
      guard_en_reg <= {NP{1'b0}};
      fail_open_reg <= {NP{1'b0}};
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
      sel_misc_reg <= sel_misc_next;
      sel_port_reg <= sel_port_next;
      sel_port_count_reg <= sel_port_count_next;
      sel_global_count_reg <= sel_global_count_next;
      sel_route_reg <= sel_route_next;
      sel_schedule_reg <= sel_schedule_next;
      sel_map_reg <= sel_map_next;
      sel_bad_reg <= sel_bad_next;
      index_reg <= index_next;
      window_done_reg <= window_done_next;
      window_data_reg <= window_data_next;
      rt_req_reg <= rt_req_next;
      ctrl_reg <= ctrl_next;
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      swap_req_reg <= swap_req_next;
      session_write_reg <= session_write_next;
      swap_pending_reg <= swap_pending;
      dts_write_reg <= dts_write_next;
      dts_reg <= dts_next;
      dts_frac_reg <= dts_frac_next;
      cts_reg <= cts_next;
      k_reg <= k_next;
      tol_reg <= tol_next;
      ln_prio_reg <= ln_prio_next;
      mac_local_reg <= mac_local_next;
      mac_remote_reg <= mac_remote_next;
      vlan_en_reg <= vlan_en_next;
      vlan_tci_reg <= vlan_tci_next;
      ethertype_reg <= ethertype_next;
      max_frame_reg <= max_frame_next;
      flush_reg <= flush_next;
      irq_reg <= irq_next;
      guard_en_reg <= guard_en_next;
      fail_open_reg <= fail_open_next;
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

  always @(posedge clk) begin
    if (session_write_next) begin
      session_value_reg <= pwdata[15:0];
    end
  end

  // outputs

  assign irq = irq_reg;
  assign cfg_sched_en = ctrl_reg[0];
  assign cfg_master = ctrl_reg[1];
  assign cfg_share_prio = ctrl_reg[2];
  assign cfg_tunnel_en = ctrl_reg[3];
  assign cfg_tc_flags = ctrl_reg[5:4];
  assign cfg_dts = dts_reg;
  assign cfg_dts_write = dts_write_reg;
  assign cfg_cts = cts_reg;
  assign cfg_k = k_reg;
  assign cfg_tol = tol_reg;
  assign cfg_ln_prio = ln_prio_reg;
  assign swap_req = swap_req_reg;
  assign tun_session_write = session_write_reg;
  assign tun_session_value = session_value_reg;

  assign cfg_allowed = allowed_reg;
  assign cfg_hol_timeout = hol_reg;
  assign cfg_guard_en = guard_en_reg[N_LINKS-1:0];
  assign cfg_fail_open = fail_open_reg[N_LINKS-1:0];
  assign cfg_bucket_depth = depth_reg[DEPTH_W*N_LINKS-1:0];
  assign cfg_bucket_interval = interval_reg[INTERVAL_W*N_LINKS-1:0];
  assign cfg_max_len = max_len_reg[MAX_LEN_W*N_LINKS-1:0];
  assign cfg_overrun = overrun_reg[OVERRUN_W*N_LINKS-1:0];
  assign cfg_tc_rx_en = tc_rx_en_reg;
  assign cfg_tc_tx_en = tc_tx_en_reg;

  assign cfg_mac_local = mac_local_reg;
  assign cfg_mac_remote = mac_remote_reg;
  assign cfg_vlan_en = vlan_en_reg;
  assign cfg_vlan_tci = vlan_tci_reg;
  assign cfg_ethertype = ethertype_reg;
  assign cfg_max_frame = max_frame_reg;
  assign cfg_flush_timeout = flush_reg;
  assign cfg_queue_limit = queue_limit_reg;

endmodule
