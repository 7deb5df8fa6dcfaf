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
    output wire                         cfg_backbone,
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
    output wire [                       N_LINKS-1:0] cfg_per_protocol,
    output wire [                       N_LINKS-1:0] cfg_la_two,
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

    // backbone time
    output wire [                  15:0] cfg_sync_ethertype,
    output wire [   `SYW_MAC_ADDR_W-1:0] cfg_sync_group,
    output wire [`SYW_SYNC_DOMAIN_W-1:0] cfg_sync_domain,
    output wire [  `SYW_SYNC_CORR_W-1:0] cfg_permanence,
    output wire [  `SYW_SYNC_RATE_W-1:0] cfg_clock_rate,

    // routing table window
    output wire                   rt_req,
    output wire                   rt_write,
    output wire [`SYW_ADDR_W-1:0] rt_addr,
    output wire [    N_LINKS+4:0] rt_wdata,
    input  wire [    N_LINKS+4:0] rt_rdata,
    input  wire                   rt_ack,
    input  wire                   rt_err,
    input  wire                   rt_ready,

    // schedule shadow bank window
    output wire                   sch_read,
    output wire                   sch_write,
    output wire [`SYW_SLOT_W-1:0] sch_row,
    output wire [    N_LINKS+3:0] sch_wdata,
    output wire [    N_LINKS+3:0] sch_wmask,
    input  wire [    N_LINKS+3:0] sch_rdata,
    input  wire                   sch_err,
    input  wire                   sch_ready,
    output wire                   swap_req,
    input  wire                   swap_pending,
    input  wire                   active_bank,

    // schedule class mask words
    output wire [`SYW_CLASS_GROUPS(N_LINKS)-1:0] sch_class_sel,
    output wire [                 4*N_LINKS-1:0] sch_class_wdata,
    input  wire [                 4*N_LINKS-1:0] sch_class_rdata,

    // table protection
    output wire                          rt_scrub_step,
    input  wire                          rt_scrub_busy,
    input  wire                          rt_scrub_wrap,
    output wire                          sch_scrub_step,
    input  wire                          sch_scrub_busy,
    input  wire                          sch_scrub_wrap,
    output wire                          rt_inj_arm,
    output wire                          sch_inj_arm,
    output wire                          inj_double,
    output wire [                   1:0] inj_copy,
    output wire [    `SYW_ECC_BIT_W-1:0] inj_bit_a,
    output wire [    `SYW_ECC_BIT_W-1:0] inj_bit_b,
    input  wire                          rt_inj_taken,
    input  wire                          sch_inj_taken,
    input  wire [                   3:0] rt_ecc_corrected,
    input  wire [                   3:0] rt_ecc_uncorrectable,
    input  wire [                  31:0] rt_ecc_index,
    input  wire [                   7:0] rt_ecc_found,
    input  wire [                   1:0] sch_ecc_corrected,
    input  wire [                   1:0] sch_ecc_uncorrectable,
    input  wire [                  11:0] sch_ecc_row,
    input  wire [2*`SYW_SCH_FIELD_W-1:0] sch_ecc_field,
    input  wire [                   3:0] sch_ecc_found,

    // protocol map window
    output wire                   pid_write,
    output wire [`SYW_ADDR_W-1:0] pid_addr,
    output wire [ `SYW_PID_W-1:0] pid_wdata,
    input  wire [ `SYW_PID_W-1:0] pid_rdata,

    // guard protocol map window
    output wire                   gmap_write,
    output wire [`SYW_ADDR_W-1:0] gmap_addr,
    output wire [`SYW_GMAP_W-1:0] gmap_wdata,
    input  wire [`SYW_GMAP_W-1:0] gmap_rdata,

    // status
    input wire [           N_LINKS-1:0] link_running,
    input wire                          synced,
    input wire [       `SYW_SLOT_W-1:0] slot_index,
    input wire [        `SYW_DTS_W-1:0] dts_current,
    input wire                          early_flag,
    input wire                          late_flag,
    input wire                          epoch_start,
    input wire [   `SYW_TC_VALUE_W-1:0] time_value,
    input wire [   `SYW_TC_FLAGS_W-1:0] time_flags,
    input wire                          tunnel_running,
    input wire [     `SYW_TUN_CELL_W:0] tun_free_cells,
    input wire [                  15:0] tun_tx_sequence,
    input wire [                  15:0] tun_rx_sequence,
    input wire [                  15:0] tun_tx_session,
    input wire [                  15:0] tun_rx_session,
    input wire [`SYW_SYNC_NUMBER_W-1:0] sync_last,

    // events
    input wire [ `SYW_EV_IN_W*(N_LINKS+1)-1:0] evt_in,
    input wire [  `SYW_EV_GUARD_W*N_LINKS-1:0] evt_guard,
    input wire [`SYW_EV_OUT_W*(N_LINKS+2)-1:0] evt_out,
    input wire [             `SYW_EV_TC_W-1:0] evt_tc,
    input wire [           `SYW_EV_SLOT_W-1:0] evt_slot,
    input wire [             `SYW_EV_LN_W-1:0] evt_ln,
    input wire [             `SYW_EV_TX_W-1:0] evt_tx,
    input wire [             `SYW_EV_RX_W-1:0] evt_rx,
    input wire [           `SYW_EV_SYNC_W-1:0] evt_sync
);

  localparam NP = N_LINKS + 2;
  localparam N_LOUT = N_LINKS + 1;
  localparam ROW_W = N_LINKS + 4;
  localparam GROUPS = `SYW_CLASS_GROUPS(N_LINKS);
  localparam [2:0] CLASS_WORDS = GROUPS[2:0];
  localparam CLASS_W = 4 * N_LINKS;
  localparam CLASS_WORD_W = `SYW_CLASS_WORD_W;
  localparam CLASS_DATA_W = CLASS_W < CLASS_WORD_W ? CLASS_W : CLASS_WORD_W;

  // first and last words of the global register groups, index paddr[7:2]
  localparam [5:0] W_SWAP = 6'd7;
  localparam [5:0] W_DTS_INT = 6'd16;
  localparam [5:0] W_ECC_INJECT = 6'd27;
  localparam [5:0] W_MAC_LOCAL_LO = 6'd32;
  localparam [5:0] W_TUN_SESSION = 6'd42;
  localparam [5:0] W_SYNC_ETHERTYPE = 6'd48;
  localparam [5:0] W_SYNC_LAST = 6'd54;

  // last port block offset, index paddr[4:2]
  localparam [2:0] OFF_QUEUE_LIMIT = 3'd6;

  // address groups
  localparam [15:0] PORT_BASE = 16'h0400;
  localparam [15:0] PORT_COUNT_BASE = 16'h0800;
  localparam [15:0] GLOBAL_COUNT_BASE = 16'h0A00;
  localparam [15:0] ROUTE_BASE = 16'h1000;
  localparam [15:0] PROTOCOL_COUNT_BASE = 16'h0C00;
  localparam [15:0] SCHEDULE_BASE = 16'h2000;
  localparam [15:0] CLASS_BASE = 16'h2400;
  localparam [15:0] MAP_BASE = 16'h3000;
  localparam [15:0] GUARD_MAP_BASE = 16'h3400;
  localparam N_PORT_COUNTS = 4 * NP;
  localparam N_GLOBAL_COUNTS = 59;
  localparam N_PROTOCOL_COUNTS = 2 * N_LINKS;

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
  reg decode_protocol_count;
  reg decode_route;
  reg decode_schedule;
  reg decode_class;
  reg decode_map;
  reg decode_guard_map;

  always @* begin
    decode_misc = 1'b0;
    decode_port = 1'b0;
    decode_port_count = 1'b0;
    decode_global_count = 1'b0;
    decode_protocol_count = 1'b0;
    decode_route = 1'b0;
    decode_schedule = 1'b0;
    decode_class = 1'b0;
    decode_map = 1'b0;
    decode_guard_map = 1'b0;
    if (aligned) begin
      if (paddr[15:8] == 8'h00) begin
        decode_misc = paddr[7:2] <= W_SWAP || (paddr[7:2] >= W_DTS_INT && paddr[7:2] <= W_ECC_INJECT)
            || (paddr[7:2] >= W_MAC_LOCAL_LO && paddr[7:2] <= W_TUN_SESSION)
            || (paddr[7:2] >= W_SYNC_ETHERTYPE && paddr[7:2] <= W_SYNC_LAST);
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
      if (paddr[15:8] == PROTOCOL_COUNT_BASE[15:8]) begin
        decode_protocol_count = paddr[7:2] < N_PROTOCOL_COUNTS;
      end
      if (paddr[15:10] == ROUTE_BASE[15:10]) begin
        decode_route = paddr[9:2] >= `SYW_ADDR_LOGICAL_FIRST;
      end
      if (paddr[15:9] == SCHEDULE_BASE[15:9]) begin
        decode_schedule = 1'b1;
      end
      if (paddr[15:10] == CLASS_BASE[15:10]) begin
        decode_class = {1'b0, paddr[3:2]} < CLASS_WORDS;
      end
      if (paddr[15:10] == MAP_BASE[15:10]) begin
        decode_map = 1'b1;
      end
      if (paddr[15:10] == GUARD_MAP_BASE[15:10]) begin
        decode_guard_map = 1'b1;
      end
    end
  end

  reg         sel_misc_reg;
  reg         sel_port_reg;
  reg         sel_port_count_reg;
  reg         sel_global_count_reg;
  reg         sel_protocol_count_reg;
  reg         sel_route_reg;
  reg         sel_schedule_reg;
  reg         sel_class_reg;
  reg         sel_map_reg;
  reg         sel_guard_map_reg;
  reg         sel_bad_reg;
  reg  [ 7:0] index_reg;
  reg         sel_misc_next;
  reg         sel_port_next;
  reg         sel_port_count_next;
  reg         sel_global_count_next;
  reg         sel_protocol_count_next;
  reg         sel_route_next;
  reg         sel_schedule_next;
  reg         sel_class_next;
  reg         sel_map_next;
  reg         sel_guard_map_next;
  reg         sel_bad_next;
  reg  [ 7:0] index_next;

  // table windows complete one cycle after their data is captured, counter
  // reads two cycles after their first access cycle
  reg         first_access_reg;
  reg         window_done_reg;
  reg         window_done_next;
  reg  [31:0] window_data_reg;
  reg  [31:0] window_data_next;
  reg         window_err_reg;
  reg         window_err_next;
  reg         rt_req_reg;
  reg         rt_req_next;

  wire        sel_table = sel_schedule_reg || sel_class_reg;
  wire        sel_any_map = sel_map_reg || sel_guard_map_reg;
  wire        sel_window = sel_route_reg || sel_table || sel_any_map;
  wire        sel_count = sel_port_count_reg || sel_global_count_reg || sel_protocol_count_reg;

  // routing and schedule windows wait for the initialization sweeps
  wire        tables_ready = rt_ready && sch_ready;
  wire        schedule_start = access && sel_table && tables_ready && !window_done_reg;
  wire        count_read = sel_count && !s_apb_pwrite;
  wire        count_done;
  wire        ready = rst_n && (!sel_window || window_done_reg) && (!count_read || count_done);
  wire        complete = access && ready;
  wire        write = complete && s_apb_pwrite;

  always @* begin
    sel_misc_next = sel_misc_reg;
    sel_port_next = sel_port_reg;
    sel_port_count_next = sel_port_count_reg;
    sel_global_count_next = sel_global_count_reg;
    sel_protocol_count_next = sel_protocol_count_reg;
    sel_route_next = sel_route_reg;
    sel_schedule_next = sel_schedule_reg;
    sel_class_next = sel_class_reg;
    sel_map_next = sel_map_reg;
    sel_guard_map_next = sel_guard_map_reg;
    sel_bad_next = sel_bad_reg;
    index_next = index_reg;
    if (setup) begin
      sel_misc_next = decode_misc;
      sel_port_next = decode_port;
      sel_port_count_next = decode_port_count;
      sel_global_count_next = decode_global_count;
      sel_protocol_count_next = decode_protocol_count;
      sel_route_next = decode_route;
      sel_schedule_next = decode_schedule;
      sel_class_next = decode_class;
      sel_map_next = decode_map;
      sel_guard_map_next = decode_guard_map;
      sel_bad_next = !(decode_misc || decode_port || decode_port_count || decode_global_count
                       || decode_protocol_count || decode_route || decode_schedule
                       || decode_class || decode_map || decode_guard_map);
      index_next = paddr[9:2];
    end
  end

  // table windows

  wire [`SYW_ADDR_W-1:0] table_index = index_reg[7:0];
  wire [`SYW_SLOT_W-1:0] row_index = index_reg[6:1];
  wire                   proto_field = index_reg[0];
  wire [`SYW_SLOT_W-1:0] class_row = index_reg[7:2];
  wire [            1:0] class_word = index_reg[1:0];

  always @* begin
    rt_req_next = rt_req_reg;
    window_done_next = window_done_reg;
    window_data_next = window_data_reg;
    window_err_next = window_err_reg;

    if (setup) begin
      rt_req_next = decode_route;
      window_done_next = 1'b0;
      window_err_next = 1'b0;
    end else if (complete) begin
      window_done_next = 1'b0;
    end else if (rt_req && rt_ack) begin
      rt_req_next = 1'b0;
      window_done_next = 1'b1;
      window_data_next = 32'd0;
      window_err_next = rt_err && !s_apb_pwrite;
      if (!rt_err) begin
        window_data_next[NP-1:0] = rt_rdata[NP-1:0];
        window_data_next[28] = rt_rdata[NP];
        window_data_next[29] = rt_rdata[NP+1];
        window_data_next[31] = rt_rdata[NP+2];
      end
    end else if (schedule_start || (access && sel_any_map)) begin
      window_done_next = 1'b1;
      if (sel_map_reg) begin
        window_data_next = 32'd0;
        window_data_next[`SYW_PID_W-1:0] = pid_rdata;
      end
      if (sel_guard_map_reg) begin
        window_data_next = 32'd0;
        window_data_next[`SYW_GMAP_W-1:0] = gmap_rdata;
      end
    end
  end

  // schedule rows are read in the first access cycle and the RAM output is
  // taken in the next, field writes go through the bit mask
  reg [31:0] schedule_read;
  reg [CLASS_WORD_W*GROUPS-1:0] class_padded;
  reg [CLASS_WORD_W-1:0] class_read;
  reg [GROUPS-1:0] class_select;

  wire schedule_err = sel_table && !s_apb_pwrite && sch_err;

  // class mask word g of the row, bits of links above N_LINKS zero
  always @* begin
    class_padded = {CLASS_WORD_W * GROUPS{1'b0}};
    class_padded[CLASS_W-1:0] = sch_class_rdata;
    class_read = {CLASS_WORD_W{1'b0}};
    for (i = 0; i < GROUPS; i = i + 1) begin
      class_select[i] = sel_class_reg && class_word == i[1:0];
      class_read = class_read
                 | ({CLASS_WORD_W{class_select[i]}} & class_padded[CLASS_WORD_W*i+:CLASS_WORD_W]);
    end
  end

  always @* begin
    schedule_read = 32'd0;
    if (schedule_err) begin
      schedule_read = 32'd0;
    end else if (sel_class_reg) begin
      schedule_read[CLASS_WORD_W-1:0] = class_read;
    end else if (proto_field) begin
      schedule_read[`SYW_PID_W-1:0] = sch_rdata[ROW_W-1-:`SYW_PID_W];
    end else begin
      schedule_read[N_LOUT-1:0] = sch_rdata[N_LOUT-1:0];
    end
  end

  assign rt_req   = rt_req_reg && tables_ready;
  assign rt_write = s_apb_pwrite;
  assign rt_addr  = table_index;
  assign rt_wdata = {pwdata[31], pwdata[29], pwdata[28], pwdata[NP-1:0]};

  // Schedule writes leave from registers, one cycle after the access
  // completes, because the write strobe fans out to every bit of the bank
  // RAM's write mask behind the code and the bank select.
  reg sch_write_reg;
  reg [`SYW_SLOT_W-1:0] sch_row_reg;
  reg [ROW_W-1:0] sch_wdata_reg;
  reg [ROW_W-1:0] sch_wmask_reg;
  reg [GROUPS-1:0] sch_class_sel_reg;
  reg [CLASS_DATA_W-1:0] class_wdata_reg;

  // field of a mask or protocol access, none for a class mask word
  wire [ROW_W-1:0] field_mask = sel_class_reg ? {ROW_W{1'b0}}
                              : proto_field ? {{`SYW_PID_W{1'b1}}, {N_LOUT{1'b0}}}
                                            : {{`SYW_PID_W{1'b0}}, {N_LOUT{1'b1}}};

  always @(posedge clk) begin
    if (!rst_n) begin
      sch_write_reg <= 1'b0;
    end else begin
      sch_write_reg <= write && sel_table;
    end
    if (write && sel_table) begin
      sch_row_reg <= sel_class_reg ? class_row : row_index;
      sch_wdata_reg <= proto_field ? {pwdata[`SYW_PID_W-1:0], {N_LOUT{1'b0}}}
                                   : {{`SYW_PID_W{1'b0}}, pwdata[N_LOUT-1:0]};
      sch_wmask_reg <= field_mask;
      sch_class_sel_reg <= class_select;
      class_wdata_reg <= pwdata[CLASS_DATA_W-1:0];
    end
  end

  // Every class mask word of sch_class_wdata carries the written word, and
  // sch_class_sel names the one that is stored. This saves a shifter.
  reg [CLASS_W-1:0] class_wide;

  always @* begin
    for (i = 0; i < CLASS_W; i = i + 1) begin
      class_wide[i] = class_wdata_reg[i%CLASS_WORD_W];
    end
  end

  assign sch_read = schedule_start && !s_apb_pwrite;
  assign sch_write = sch_write_reg;
  assign sch_row = sch_write_reg ? sch_row_reg : sel_class_reg ? class_row : row_index;
  assign sch_wdata = sch_wdata_reg;
  assign sch_wmask = sch_write_reg ? sch_wmask_reg : field_mask;
  assign sch_class_sel = sch_write_reg ? sch_class_sel_reg : class_select;
  assign sch_class_wdata = class_wide;

  assign pid_write = write && sel_map_reg;
  assign pid_addr = table_index;
  assign pid_wdata = pwdata[`SYW_PID_W-1:0];

  assign gmap_write = write && sel_guard_map_reg;
  assign gmap_addr = table_index;
  assign gmap_wdata = pwdata[`SYW_GMAP_W-1:0];

  // global and tunnel registers
  wire [31:0] misc_read;

  syw_csr_global #(
      .N_LINKS(N_LINKS)
  ) u_global (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && sel_misc_reg),
      .word(index_reg[5:0]),
      .pwdata(pwdata),
      .read_data(misc_read),
      .cfg_sched_en(cfg_sched_en),
      .cfg_master(cfg_master),
      .cfg_backbone(cfg_backbone),
      .cfg_share_prio(cfg_share_prio),
      .cfg_tunnel_en(cfg_tunnel_en),
      .cfg_tc_flags(cfg_tc_flags),
      .cfg_dts(cfg_dts),
      .cfg_dts_write(cfg_dts_write),
      .cfg_cts(cfg_cts),
      .cfg_k(cfg_k),
      .cfg_tol(cfg_tol),
      .cfg_ln_prio(cfg_ln_prio),
      .swap_req(swap_req),
      .swap_pending(swap_pending),
      .cfg_mac_local(cfg_mac_local),
      .cfg_mac_remote(cfg_mac_remote),
      .cfg_vlan_en(cfg_vlan_en),
      .cfg_vlan_tci(cfg_vlan_tci),
      .cfg_ethertype(cfg_ethertype),
      .cfg_max_frame(cfg_max_frame),
      .cfg_flush_timeout(cfg_flush_timeout),
      .cfg_sync_ethertype(cfg_sync_ethertype),
      .cfg_sync_group(cfg_sync_group),
      .cfg_sync_domain(cfg_sync_domain),
      .cfg_permanence(cfg_permanence),
      .cfg_clock_rate(cfg_clock_rate),
      .link_running(link_running),
      .synced(synced),
      .slot_index(slot_index),
      .dts_current(dts_current),
      .early_flag(early_flag),
      .late_flag(late_flag),
      .epoch_start(epoch_start),
      .time_value(time_value),
      .time_flags(time_flags),
      .tunnel_running(tunnel_running),
      .active_bank(active_bank),
      .tables_ready(tables_ready),
      .tun_free_cells(tun_free_cells),
      .tun_tx_sequence(tun_tx_sequence),
      .tun_rx_sequence(tun_rx_sequence),
      .tun_tx_session(tun_tx_session),
      .tun_rx_session(tun_rx_session),
      .tun_session_write(tun_session_write),
      .tun_session_value(tun_session_value),
      .sync_last(sync_last),
      .evt_in(evt_in),
      .evt_guard(evt_guard),
      .evt_out(evt_out),
      .evt_tc(evt_tc),
      .evt_slot(evt_slot),
      .evt_ln(evt_ln),
      .evt_tx(evt_tx),
      .evt_rx(evt_rx),
      .evt_sync(evt_sync),
      .ecc_corrected(|{rt_ecc_corrected, sch_ecc_corrected}),
      .ecc_uncorrectable(|{rt_ecc_uncorrectable, sch_ecc_uncorrectable}),
      .irq(irq)
  );

  // scrub pacer, error log and injection
  wire [31:0] ecc_read;

  syw_csr_ecc u_ecc (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && sel_misc_reg),
      .word(index_reg[5:0]),
      .pwdata(pwdata[21:0]),
      .read_data(ecc_read),
      .rt_ready(rt_ready),
      .sch_ready(sch_ready),
      .rt_scrub_step(rt_scrub_step),
      .rt_scrub_busy(rt_scrub_busy),
      .rt_scrub_wrap(rt_scrub_wrap),
      .sch_scrub_step(sch_scrub_step),
      .sch_scrub_busy(sch_scrub_busy),
      .sch_scrub_wrap(sch_scrub_wrap),
      .rt_inj_arm(rt_inj_arm),
      .sch_inj_arm(sch_inj_arm),
      .inj_double(inj_double),
      .inj_copy(inj_copy),
      .inj_bit_a(inj_bit_a),
      .inj_bit_b(inj_bit_b),
      .rt_inj_taken(rt_inj_taken),
      .sch_inj_taken(sch_inj_taken),
      .rt_ecc_corrected(rt_ecc_corrected),
      .rt_ecc_uncorrectable(rt_ecc_uncorrectable),
      .rt_ecc_index(rt_ecc_index),
      .rt_ecc_found(rt_ecc_found),
      .sch_ecc_corrected(sch_ecc_corrected),
      .sch_ecc_uncorrectable(sch_ecc_uncorrectable),
      .sch_ecc_row(sch_ecc_row),
      .sch_ecc_field(sch_ecc_field),
      .sch_ecc_found(sch_ecc_found)
  );

  // per-port registers
  wire [31:0] port_read;

  syw_csr_port #(
      .N_LINKS(N_LINKS)
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && sel_port_reg),
      .index(index_reg),
      .pwdata(pwdata),
      .read_data(port_read),
      .cfg_allowed(cfg_allowed),
      .cfg_hol_timeout(cfg_hol_timeout),
      .cfg_guard_en(cfg_guard_en),
      .cfg_fail_open(cfg_fail_open),
      .cfg_per_protocol(cfg_per_protocol),
      .cfg_la_two(cfg_la_two),
      .cfg_bucket_depth(cfg_bucket_depth),
      .cfg_bucket_interval(cfg_bucket_interval),
      .cfg_max_len(cfg_max_len),
      .cfg_overrun(cfg_overrun),
      .cfg_tc_rx_en(cfg_tc_rx_en),
      .cfg_tc_tx_en(cfg_tc_tx_en),
      .cfg_queue_limit(cfg_queue_limit)
  );

  // counters
  wire [31:0] count_read_data;

  syw_csr_count #(
      .N_LINKS(N_LINKS)
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .request(access && first_access_reg && sel_count),
      .request_write(s_apb_pwrite),
      .request_global(sel_global_count_reg),
      .request_protocol(sel_protocol_count_reg),
      .request_index(index_reg[6:0]),
      .evt_in(evt_in),
      .evt_guard(evt_guard),
      .evt_out(evt_out),
      .evt_tc(evt_tc),
      .evt_slot(evt_slot),
      .evt_ln(evt_ln),
      .evt_tx(evt_tx),
      .evt_rx(evt_rx),
      .evt_sync(evt_sync),
      .rt_ecc_corrected(rt_ecc_corrected),
      .rt_ecc_uncorrectable(rt_ecc_uncorrectable),
      .sch_ecc_corrected(sch_ecc_corrected),
      .sch_ecc_uncorrectable(sch_ecc_uncorrectable),
      .read_data(count_read_data),
      .read_done(count_done)
  );

  // read data
  assign s_apb_prdata = ({32{sel_misc_reg}} & (misc_read | ecc_read))
                      | ({32{sel_port_reg}} & port_read)
                      | ({32{sel_count}} & count_read_data)
                      | ({32{sel_table}} & schedule_read)
                      | ({32{sel_route_reg || sel_any_map}} & window_data_reg);
  assign s_apb_pready = ready;
  assign s_apb_pslverr = access && (sel_bad_reg || (ready && ((sel_route_reg && window_err_reg)
                                                                || schedule_err)));

  // registers

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_misc_reg <= 1'b0;
      sel_port_reg <= 1'b0;
      sel_port_count_reg <= 1'b0;
      sel_global_count_reg <= 1'b0;
      sel_protocol_count_reg <= 1'b0;
      sel_route_reg <= 1'b0;
      sel_schedule_reg <= 1'b0;
      sel_class_reg <= 1'b0;
      sel_map_reg <= 1'b0;
      sel_guard_map_reg <= 1'b0;
      sel_bad_reg <= 1'b0;
      index_reg <= 8'd0;
      first_access_reg <= 1'b0;
      window_done_reg <= 1'b0;
      window_data_reg <= 32'd0;
      window_err_reg <= 1'b0;
      rt_req_reg <= 1'b0;
    end else begin
      sel_misc_reg <= sel_misc_next;
      sel_port_reg <= sel_port_next;
      sel_port_count_reg <= sel_port_count_next;
      sel_global_count_reg <= sel_global_count_next;
      sel_protocol_count_reg <= sel_protocol_count_next;
      sel_route_reg <= sel_route_next;
      sel_schedule_reg <= sel_schedule_next;
      sel_class_reg <= sel_class_next;
      sel_map_reg <= sel_map_next;
      sel_guard_map_reg <= sel_guard_map_next;
      sel_bad_reg <= sel_bad_next;
      index_reg <= index_next;
      first_access_reg <= setup;
      window_done_reg <= window_done_next;
      window_data_reg <= window_data_next;
      window_err_reg <= window_err_next;
      rt_req_reg <= rt_req_next;
    end
  end

endmodule
