`include "syw_defs.vh"

module syw_top #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // codec receive characters, link l-1 is port l
    input  wire [            N_LINKS-1:0] s_link_valid,
    input  wire [`SYW_CHAR_W*N_LINKS-1:0] s_link_data,
    output wire [            N_LINKS-1:0] s_link_ready,

    // codec transmit characters
    output wire [            N_LINKS-1:0] m_link_valid,
    output wire [`SYW_CHAR_W*N_LINKS-1:0] m_link_data,
    input  wire [            N_LINKS-1:0] m_link_ready,

    // codec status
    input wire [N_LINKS-1:0] link_running,
    input wire [N_LINKS-1:0] link_error,

    // codec time-codes
    input  wire [                N_LINKS-1:0] tc_rx_tick,
    input  wire [`SYW_TC_VALUE_W*N_LINKS-1:0] tc_rx_value,
    input  wire [`SYW_TC_FLAGS_W*N_LINKS-1:0] tc_rx_flags,
    output wire [                N_LINKS-1:0] tc_tx_tick,
    output wire [`SYW_TC_VALUE_W*N_LINKS-1:0] tc_tx_value,
    output wire [`SYW_TC_FLAGS_W*N_LINKS-1:0] tc_tx_flags,

    // local node transmit stream 0
    input  wire [31:0] s_ln0_axis_tdata,
    input  wire [ 3:0] s_ln0_axis_tkeep,
    input  wire        s_ln0_axis_tvalid,
    output wire        s_ln0_axis_tready,
    input  wire        s_ln0_axis_tlast,
    input  wire        s_ln0_axis_tuser,

    // local node transmit stream 1
    input  wire [31:0] s_ln1_axis_tdata,
    input  wire [ 3:0] s_ln1_axis_tkeep,
    input  wire        s_ln1_axis_tvalid,
    output wire        s_ln1_axis_tready,
    input  wire        s_ln1_axis_tlast,
    input  wire        s_ln1_axis_tuser,

    // local node transmit stream 2
    input  wire [31:0] s_ln2_axis_tdata,
    input  wire [ 3:0] s_ln2_axis_tkeep,
    input  wire        s_ln2_axis_tvalid,
    output wire        s_ln2_axis_tready,
    input  wire        s_ln2_axis_tlast,
    input  wire        s_ln2_axis_tuser,

    // local node transmit stream 3
    input  wire [31:0] s_ln3_axis_tdata,
    input  wire [ 3:0] s_ln3_axis_tkeep,
    input  wire        s_ln3_axis_tvalid,
    output wire        s_ln3_axis_tready,
    input  wire        s_ln3_axis_tlast,
    input  wire        s_ln3_axis_tuser,

    // local node receive stream 0
    output wire [31:0] m_ln0_axis_tdata,
    output wire [ 3:0] m_ln0_axis_tkeep,
    output wire        m_ln0_axis_tvalid,
    input  wire        m_ln0_axis_tready,
    output wire        m_ln0_axis_tlast,
    output wire        m_ln0_axis_tuser,

    // local node receive stream 1
    output wire [31:0] m_ln1_axis_tdata,
    output wire [ 3:0] m_ln1_axis_tkeep,
    output wire        m_ln1_axis_tvalid,
    input  wire        m_ln1_axis_tready,
    output wire        m_ln1_axis_tlast,
    output wire        m_ln1_axis_tuser,

    // local node receive stream 2
    output wire [31:0] m_ln2_axis_tdata,
    output wire [ 3:0] m_ln2_axis_tkeep,
    output wire        m_ln2_axis_tvalid,
    input  wire        m_ln2_axis_tready,
    output wire        m_ln2_axis_tlast,
    output wire        m_ln2_axis_tuser,

    // local node receive stream 3
    output wire [31:0] m_ln3_axis_tdata,
    output wire [ 3:0] m_ln3_axis_tkeep,
    output wire        m_ln3_axis_tvalid,
    input  wire        m_ln3_axis_tready,
    output wire        m_ln3_axis_tlast,
    output wire        m_ln3_axis_tuser,
    // MAC transmit frames
    output wire [63:0] m_mac_axis_tdata,
    output wire [ 7:0] m_mac_axis_tkeep,
    output wire        m_mac_axis_tvalid,
    input  wire        m_mac_axis_tready,
    output wire        m_mac_axis_tlast,
    output wire        m_mac_axis_tuser,

    // MAC receive frames
    input  wire [63:0] s_mac_axis_tdata,
    input  wire [ 7:0] s_mac_axis_tkeep,
    input  wire        s_mac_axis_tvalid,
    output wire        s_mac_axis_tready,
    input  wire        s_mac_axis_tlast,
    input  wire        s_mac_axis_tuser,

    // configuration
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
    output wire        irq
);

  localparam N_PORTS = N_LINKS + 2;
  localparam N_LOUT = N_LINKS + 1;
  localparam ROW_W = N_LINKS + 4;
  localparam RT_W = N_LINKS + 5;
  localparam CW = `SYW_CHAR_W;
  localparam N_GROUPS = `SYW_CLASS_GROUPS(N_LINKS);
  localparam CLASS_W = `SYW_CLASSES * N_LINKS;

  // controls
  wire                                      cfg_sched_en;
  wire                                      cfg_master;
  wire                                      cfg_backbone;
  wire                                      cfg_share_prio;
  wire                                      cfg_tunnel_en;
  wire [               `SYW_TC_FLAGS_W-1:0] cfg_tc_flags;
  wire [                    `SYW_DTS_W-1:0] cfg_dts;
  wire                                      cfg_dts_write;
  wire [                    `SYW_CTS_W-1:0] cfg_cts;
  wire [                    `SYW_CTS_W-1:0] cfg_k;
  wire [                    `SYW_TOL_W-1:0] cfg_tol;
  wire [             2*`SYW_LN_STREAMS-1:0] cfg_ln_prio;
  wire [               N_PORTS*N_PORTS-1:0] cfg_allowed;
  wire [            `SYW_HOL_W*N_PORTS-1:0] cfg_hol_timeout;
  wire [                       N_LINKS-1:0] cfg_guard_en;
  wire [                       N_LINKS-1:0] cfg_fail_open;
  wire [   `SYW_BUCKET_DEPTH_W*N_LINKS-1:0] cfg_bucket_depth;
  wire [`SYW_BUCKET_INTERVAL_W*N_LINKS-1:0] cfg_bucket_interval;
  wire [        `SYW_MAX_LEN_W*N_LINKS-1:0] cfg_max_len;
  wire [        `SYW_OVERRUN_W*N_LINKS-1:0] cfg_overrun;
  wire [                       N_PORTS-1:0] cfg_tc_rx_en;
  wire [                       N_PORTS-1:0] cfg_tc_tx_en;
  wire [               `SYW_MAC_ADDR_W-1:0] cfg_mac_local;
  wire [               `SYW_MAC_ADDR_W-1:0] cfg_mac_remote;
  wire                                      cfg_vlan_en;
  wire [                              15:0] cfg_vlan_tci;
  wire [                              15:0] cfg_ethertype;
  wire [              `SYW_FRAME_LEN_W-1:0] cfg_max_frame;
  wire [                  `SYW_FLUSH_W-1:0] cfg_flush_timeout;
  wire [         `SYW_QLIMIT_W*N_PORTS-1:0] cfg_queue_limit;
  wire [                       N_LINKS-1:0] cfg_per_protocol;
  wire [                       N_LINKS-1:0] cfg_la_two;
  wire [                              15:0] cfg_sync_ethertype;
  wire [               `SYW_MAC_ADDR_W-1:0] cfg_sync_group;
  wire [            `SYW_SYNC_DOMAIN_W-1:0] cfg_sync_domain;
  wire [              `SYW_SYNC_CORR_W-1:0] cfg_permanence;
  wire [              `SYW_SYNC_RATE_W-1:0] cfg_clock_rate;

  // table windows
  wire                                      rt_req;
  wire                                      rt_write;
  wire [                   `SYW_ADDR_W-1:0] rt_addr;
  wire [                          RT_W-1:0] rt_wdata;
  wire [                          RT_W-1:0] rt_rdata;
  wire                                      rt_ack;
  wire                                      sch_read;
  wire                                      sch_write;
  wire [                   `SYW_SLOT_W-1:0] sch_row;
  wire [                         ROW_W-1:0] sch_wdata;
  wire [                         ROW_W-1:0] sch_wmask;
  wire [                         ROW_W-1:0] sch_rdata;
  wire [                      N_GROUPS-1:0] sch_class_sel;
  wire [                       CLASS_W-1:0] sch_class_wdata;
  wire [                       CLASS_W-1:0] sch_class_rdata;

  // table protection
  wire                                      rt_err;
  wire                                      rt_ready;
  wire                                      sch_err;
  wire                                      sch_ready;
  wire                                      active_bank;
  wire                                      rt_scrub_step;
  wire                                      rt_scrub_busy;
  wire                                      rt_scrub_wrap;
  wire                                      sch_scrub_step;
  wire                                      sch_scrub_busy;
  wire                                      sch_scrub_wrap;
  wire                                      rt_inj_arm;
  wire                                      sch_inj_arm;
  wire                                      inj_double;
  wire [                               1:0] inj_copy;
  wire [                `SYW_ECC_BIT_W-1:0] inj_bit_a;
  wire [                `SYW_ECC_BIT_W-1:0] inj_bit_b;
  wire                                      rt_inj_taken;
  wire                                      sch_inj_taken;
  wire [                               3:0] rt_ecc_corrected;
  wire [                               3:0] rt_ecc_uncorrectable;
  wire [                              31:0] rt_ecc_index;
  wire [            4*`SYW_ECC_FOUND_W-1:0] rt_ecc_found;
  wire [                               1:0] sch_ecc_corrected;
  wire [                               1:0] sch_ecc_uncorrectable;
  wire [                 2*`SYW_SLOT_W-1:0] sch_ecc_row;
  wire [            2*`SYW_SCH_FIELD_W-1:0] sch_ecc_field;
  wire [            2*`SYW_ECC_FOUND_W-1:0] sch_ecc_found;
  wire                                      swap_req;
  wire                                      swap_pending;
  wire                                      pid_write;
  wire [                   `SYW_ADDR_W-1:0] pid_addr;
  wire [                    `SYW_PID_W-1:0] pid_wdata;
  wire [                    `SYW_PID_W-1:0] pid_rdata;
  wire                                      gmap_write;
  wire [                   `SYW_ADDR_W-1:0] gmap_addr;
  wire [                   `SYW_GMAP_W-1:0] gmap_wdata;
  wire [                   `SYW_GMAP_W-1:0] gmap_rdata;

  // guard protocol lookups, link l in slice l-1
  wire [                       N_LINKS-1:0] cls_req;
  wire [           `SYW_ADDR_W*N_LINKS-1:0] cls_pid;
  wire [                       N_LINKS-1:0] cls_ack;
  wire [           `SYW_GMAP_W*N_LINKS-1:0] cls_result;

  // published schedule
  wire                                      synced;
  wire                                      synced_ahead;
  wire [                   `SYW_SLOT_W-1:0] slot_index;
  wire [                         ROW_W-1:0] row_cur;
  wire [                         ROW_W-1:0] row_next;
  wire [                       CLASS_W-1:0] row_cur_class;
  wire [                       CLASS_W-1:0] row_next_class;
  wire                                      closing;
  wire                                      slot_start;
  wire                                      epoch_start;
  wire [                    `SYW_DTS_W-1:0] dts_current;
  wire                                      early_flag;
  wire                                      late_flag;

  // time-codes
  wire                                      slot_tc_seq;
  wire                                      slot_tc_jump;
  wire                                      tun_tc_tx_valid;
  wire [               `SYW_TC_VALUE_W-1:0] tun_tc_tx_value;
  wire [               `SYW_TC_FLAGS_W-1:0] tun_tc_tx_flags;
  wire                                      tun_tc_rx_valid;
  wire [               `SYW_TC_VALUE_W-1:0] tun_tc_rx_value;
  wire [               `SYW_TC_FLAGS_W-1:0] tun_tc_rx_flags;
  wire [               `SYW_TC_VALUE_W-1:0] time_value;
  wire [               `SYW_TC_FLAGS_W-1:0] time_flags;

  // backbone marks
  wire                                      mark_valid;
  wire [            `SYW_SYNC_NUMBER_W-1:0] mark_number;
  wire [               `SYW_TC_FLAGS_W-1:0] mark_flags;
  wire [            `SYW_SYNC_NUMBER_W-1:0] sync_last;

  // route lookups, source p in slice p-1
  wire [                       N_PORTS-1:0] lk_valid;
  wire [           `SYW_ADDR_W*N_PORTS-1:0] lk_addr;
  wire [                       N_PORTS-1:0] lk_ready;
  wire [                       N_PORTS-1:0] rs_valid;
  wire [               N_PORTS*N_PORTS-1:0] rs_mask;
  wire [                       N_PORTS-1:0] rs_delete;
  wire [                       N_PORTS-1:0] rs_multi;
  wire [      `SYW_LK_STATUS_W*N_PORTS-1:0] rs_status;

  // crossbar regular inputs, input p in slice p-1
  wire [                       N_PORTS-1:0] in_req_valid;
  wire [               N_PORTS*N_PORTS-1:0] in_req_mask;
  wire [                       N_PORTS-1:0] in_req_multi;
  wire [                       N_PORTS-1:0] in_grant;
  wire [                       N_PORTS-1:0] in_valid;
  wire [                    CW*N_PORTS-1:0] in_data;
  wire [                       N_PORTS-1:0] in_ready;

  // tunnel direct lanes and transmit lanes
  wire [                        N_LOUT-1:0] dir_req_valid;
  wire [                        N_LOUT-1:0] dir_grant;
  wire [                        N_LOUT-1:0] dir_valid;
  wire [                     CW*N_LOUT-1:0] dir_data;
  wire [                        N_LOUT-1:0] dir_ready;
  wire [                        N_LOUT-1:0] lane_valid;
  wire [                     CW*N_LOUT-1:0] lane_data;
  wire [                        N_LOUT-1:0] lane_ready;
  wire                                      tunnel_running;
  wire [                              15:0] tun_tx_sequence;
  wire [                              15:0] tun_rx_sequence;
  wire                                      tun_session_write;
  wire [                              15:0] tun_session_value;
  wire [                              15:0] tun_tx_session;
  wire [                              15:0] tun_rx_session;
  wire [                 `SYW_TUN_CELL_W:0] tun_free_cells;

  // crossbar outputs 1 to N_LINKS+1
  wire [                        N_LOUT-1:0] out_valid;
  wire [                     CW*N_LOUT-1:0] out_data;
  wire [                        N_LOUT-1:0] out_ready;
  wire [                        N_LOUT-1:0] out_running;

  // local node and port N_LINKS+1
  wire                                      ln_offer_valid;
  wire [                            CW-1:0] ln_offer_data;
  wire                                      ln_offer_ready;
  wire                                      ln_start_ok;

  // events
  wire [           `SYW_EV_IN_W*N_LOUT-1:0] evt_in;
  wire [       `SYW_EV_GUARD_W*N_LINKS-1:0] evt_guard;
  wire [         `SYW_EV_OUT_W*N_PORTS-1:0] evt_out;
  wire [                  `SYW_EV_TC_W-1:0] evt_tc;
  wire [                `SYW_EV_SLOT_W-1:0] evt_slot;
  wire [                  `SYW_EV_LN_W-1:0] evt_ln;
  wire [                  `SYW_EV_TX_W-1:0] evt_tx;
  wire [                  `SYW_EV_RX_W-1:0] evt_rx;
  wire [                `SYW_EV_SYNC_W-1:0] evt_sync;

  assign out_running = {1'b1, link_running};

  // link ports
  genvar p;
  generate
    for (p = 1; p <= N_LINKS; p = p + 1) begin : g_link
      wire                      lead_valid;
      wire [`SYW_VERDICT_W-1:0] lead_verdict;
      wire                      lead_pp;
      wire                      char_valid;
      wire [            CW-1:0] char_data;
      wire                      char_close;
      wire                      input_hold;
      wire                      res_valid;
      wire [`SYW_VERDICT_W-1:0] res_verdict;
      wire [    `SYW_WIN_W-1:0] res_win;
      wire                      res_pop;
      wire [  `SYW_WINDOWS-1:0] start_window;
      wire [    `SYW_WIN_W-1:0] pkt_win;
      wire                      cut;
      wire                      pkt_grant;
      wire                      pkt_char;
      wire                      pkt_cut;
      wire                      pkt_end;

      syw_port_in #(
          .N_LINKS(N_LINKS),
          .PORT(p),
          .HAS_FIFO(1)
      ) u_port_in (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(s_link_valid[p-1]),
          .s_data(s_link_data[CW*(p-1)+:CW]),
          .s_ready(s_link_ready[p-1]),
          .link_running(link_running[p-1]),
          .link_error(link_error[p-1]),
          .lead_valid(lead_valid),
          .lead_verdict(lead_verdict),
          .lead_pp(lead_pp),
          .char_valid(char_valid),
          .char_data(char_data),
          .char_close(char_close),
          .input_hold(input_hold),
          .res_valid(res_valid),
          .res_verdict(res_verdict),
          .res_win(res_win),
          .res_pop(res_pop),
          .start_window(start_window),
          .cut(cut),
          .pkt_grant(pkt_grant),
          .pkt_win(pkt_win),
          .pkt_char(pkt_char),
          .pkt_cut(pkt_cut),
          .pkt_end(pkt_end),
          .lookup_valid(lk_valid[p-1]),
          .lookup_addr(lk_addr[`SYW_ADDR_W*(p-1)+:`SYW_ADDR_W]),
          .lookup_ready(lk_ready[p-1]),
          .resp_valid(rs_valid[p-1]),
          .resp_mask(rs_mask[N_PORTS*(p-1)+:N_PORTS]),
          .resp_delete(rs_delete[p-1]),
          .resp_multi(rs_multi[p-1]),
          .resp_status(rs_status[`SYW_LK_STATUS_W*(p-1)+:`SYW_LK_STATUS_W]),
          .req_valid(in_req_valid[p-1]),
          .req_mask(in_req_mask[N_PORTS*(p-1)+:N_PORTS]),
          .req_multi(in_req_multi[p-1]),
          .grant(in_grant[p-1]),
          .m_valid(in_valid[p-1]),
          .m_data(in_data[CW*(p-1)+:CW]),
          .m_ready(in_ready[p-1]),
          .cfg_allowed(cfg_allowed[N_PORTS*(p-1)+:N_PORTS]),
          .cfg_hol_timeout(cfg_hol_timeout[`SYW_HOL_W*(p-1)+:`SYW_HOL_W]),
          .evt(evt_in[`SYW_EV_IN_W*(p-1)+:`SYW_EV_IN_W])
      );

      syw_guard #(
          .N_LINKS(N_LINKS),
          .PORT(p)
      ) u_guard (
          .clk(clk),
          .rst_n(rst_n),
          .cfg_sched_en(cfg_sched_en),
          .cfg_guard_en(cfg_guard_en[p-1]),
          .cfg_fail_open(cfg_fail_open[p-1]),
          .cfg_bucket_depth(cfg_bucket_depth[`SYW_BUCKET_DEPTH_W*(p-1)+:`SYW_BUCKET_DEPTH_W]),
          .cfg_bucket_interval(cfg_bucket_interval[`SYW_BUCKET_INTERVAL_W*(p-1)+:`SYW_BUCKET_INTERVAL_W]),
          .cfg_max_len(cfg_max_len[`SYW_MAX_LEN_W*(p-1)+:`SYW_MAX_LEN_W]),
          .cfg_overrun(cfg_overrun[`SYW_OVERRUN_W*(p-1)+:`SYW_OVERRUN_W]),
          .cfg_per_protocol(cfg_per_protocol[p-1]),
          .cfg_la_two(cfg_la_two[p-1]),
          .synced(synced),
          .row_allow(row_cur[p-1]),
          .row_class(row_cur_class[`SYW_CLASSES*(p-1)+:`SYW_CLASSES]),
          .synced_ahead(synced_ahead),
          .next_allow(row_next[p-1]),
          .next_class(row_next_class[`SYW_CLASSES*(p-1)+:`SYW_CLASSES]),
          .lead_valid(lead_valid),
          .lead_verdict(lead_verdict),
          .lead_pp(lead_pp),
          .char_valid(char_valid),
          .char_data(char_data),
          .char_close(char_close),
          .input_hold(input_hold),
          .res_valid(res_valid),
          .res_verdict(res_verdict),
          .res_win(res_win),
          .res_pop(res_pop),
          .start_window(start_window),
          .cut(cut),
          .pkt_grant(pkt_grant),
          .pkt_win(pkt_win),
          .pkt_char(pkt_char),
          .pkt_cut(pkt_cut),
          .pkt_end(pkt_end),
          .lk_req(cls_req[p-1]),
          .lk_pid(cls_pid[`SYW_ADDR_W*(p-1)+:`SYW_ADDR_W]),
          .lk_ack(cls_ack[p-1]),
          .lk_result(cls_result[`SYW_GMAP_W*(p-1)+:`SYW_GMAP_W]),
          .evt(evt_guard[`SYW_EV_GUARD_W*(p-1)+:`SYW_EV_GUARD_W])
      );

      assign m_link_valid[p-1] = out_valid[p-1];
      assign m_link_data[CW*(p-1)+:CW] = out_data[CW*(p-1)+:CW];
      assign out_ready[p-1] = m_link_ready[p-1];
    end
  endgenerate

  // local node port, no input FIFO and no guard
  wire                  ln_lead_valid;
  wire                  ln_char_valid;
  wire [        CW-1:0] ln_char_data;
  wire                  ln_char_close;
  wire                  ln_res_pop;
  wire [`SYW_WIN_W-1:0] ln_pkt_win;
  wire                  ln_pkt_grant;
  wire                  ln_pkt_char;
  wire                  ln_pkt_cut;
  wire                  ln_pkt_end;

  syw_port_in #(
      .N_LINKS(N_LINKS),
      .PORT(N_LOUT),
      .HAS_FIFO(0)
  ) u_port_in_ln (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(ln_offer_valid),
      .s_data(ln_offer_data),
      .s_ready(ln_offer_ready),
      .link_running(1'b1),
      .link_error(1'b0),
      .lead_valid(ln_lead_valid),
      .lead_verdict(`SYW_VERDICT_PASS),
      .lead_pp(1'b0),
      .char_valid(ln_char_valid),
      .char_data(ln_char_data),
      .char_close(ln_char_close),
      .input_hold(1'b0),
      .res_valid(1'b0),
      .res_verdict(`SYW_VERDICT_PASS),
      .res_win(`SYW_WIN_PORT),
      .res_pop(ln_res_pop),
      .start_window({`SYW_WINDOWS{ln_start_ok}}),
      .cut(1'b0),
      .pkt_grant(ln_pkt_grant),
      .pkt_win(ln_pkt_win),
      .pkt_char(ln_pkt_char),
      .pkt_cut(ln_pkt_cut),
      .pkt_end(ln_pkt_end),
      .lookup_valid(lk_valid[N_LOUT-1]),
      .lookup_addr(lk_addr[`SYW_ADDR_W*(N_LOUT-1)+:`SYW_ADDR_W]),
      .lookup_ready(lk_ready[N_LOUT-1]),
      .resp_valid(rs_valid[N_LOUT-1]),
      .resp_mask(rs_mask[N_PORTS*(N_LOUT-1)+:N_PORTS]),
      .resp_delete(rs_delete[N_LOUT-1]),
      .resp_multi(rs_multi[N_LOUT-1]),
      .resp_status(rs_status[`SYW_LK_STATUS_W*(N_LOUT-1)+:`SYW_LK_STATUS_W]),
      .req_valid(in_req_valid[N_LOUT-1]),
      .req_mask(in_req_mask[N_PORTS*(N_LOUT-1)+:N_PORTS]),
      .req_multi(in_req_multi[N_LOUT-1]),
      .grant(in_grant[N_LOUT-1]),
      .m_valid(in_valid[N_LOUT-1]),
      .m_data(in_data[CW*(N_LOUT-1)+:CW]),
      .m_ready(in_ready[N_LOUT-1]),
      .cfg_allowed(cfg_allowed[N_PORTS*(N_LOUT-1)+:N_PORTS]),
      .cfg_hol_timeout(cfg_hol_timeout[`SYW_HOL_W*(N_LOUT-1)+:`SYW_HOL_W]),
      .evt(evt_in[`SYW_EV_IN_W*(N_LOUT-1)+:`SYW_EV_IN_W])
  );

  syw_lnode #(
      .N_LINKS(N_LINKS)
  ) u_lnode (
      .clk(clk),
      .rst_n(rst_n),
      .s_tx_tdata({s_ln3_axis_tdata, s_ln2_axis_tdata, s_ln1_axis_tdata, s_ln0_axis_tdata}),
      .s_tx_tkeep({s_ln3_axis_tkeep, s_ln2_axis_tkeep, s_ln1_axis_tkeep, s_ln0_axis_tkeep}),
      .s_tx_tvalid({s_ln3_axis_tvalid, s_ln2_axis_tvalid, s_ln1_axis_tvalid, s_ln0_axis_tvalid}),
      .s_tx_tready({s_ln3_axis_tready, s_ln2_axis_tready, s_ln1_axis_tready, s_ln0_axis_tready}),
      .s_tx_tlast({s_ln3_axis_tlast, s_ln2_axis_tlast, s_ln1_axis_tlast, s_ln0_axis_tlast}),
      .s_tx_tuser({s_ln3_axis_tuser, s_ln2_axis_tuser, s_ln1_axis_tuser, s_ln0_axis_tuser}),
      .m_offer_valid(ln_offer_valid),
      .m_offer_data(ln_offer_data),
      .m_offer_ready(ln_offer_ready),
      .start_ok(ln_start_ok),
      .offer_grant(ln_pkt_grant),
      .s_out_valid(out_valid[N_LOUT-1]),
      .s_out_data(out_data[CW*(N_LOUT-1)+:CW]),
      .s_out_ready(out_ready[N_LOUT-1]),
      .m_rx_tdata({m_ln3_axis_tdata, m_ln2_axis_tdata, m_ln1_axis_tdata, m_ln0_axis_tdata}),
      .m_rx_tkeep({m_ln3_axis_tkeep, m_ln2_axis_tkeep, m_ln1_axis_tkeep, m_ln0_axis_tkeep}),
      .m_rx_tvalid({m_ln3_axis_tvalid, m_ln2_axis_tvalid, m_ln1_axis_tvalid, m_ln0_axis_tvalid}),
      .m_rx_tready({m_ln3_axis_tready, m_ln2_axis_tready, m_ln1_axis_tready, m_ln0_axis_tready}),
      .m_rx_tlast({m_ln3_axis_tlast, m_ln2_axis_tlast, m_ln1_axis_tlast, m_ln0_axis_tlast}),
      .m_rx_tuser({m_ln3_axis_tuser, m_ln2_axis_tuser, m_ln1_axis_tuser, m_ln0_axis_tuser}),
      .cfg_sched_en(cfg_sched_en),
      .cfg_share_prio(cfg_share_prio),
      .cfg_prio(cfg_ln_prio),
      .synced_ahead(synced_ahead),
      .row_allow(row_cur[N_LOUT-1]),
      .next_allow(row_next[N_LOUT-1]),
      .closing(closing),
      .proto_cur(row_cur[ROW_W-1-:`SYW_PID_W]),
      .proto_next(row_next[ROW_W-1-:`SYW_PID_W]),
      .pid_write(pid_write),
      .pid_addr(pid_addr),
      .pid_wdata(pid_wdata),
      .pid_rdata(pid_rdata),
      .evt(evt_ln)
  );

  syw_route #(
      .N_LINKS(N_LINKS)
  ) u_route (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_valid(lk_valid),
      .lookup_addr(lk_addr),
      .lookup_ready(lk_ready),
      .resp_valid(rs_valid),
      .resp_mask(rs_mask),
      .resp_delete(rs_delete),
      .resp_multi(rs_multi),
      .resp_status(rs_status),
      .cfg_allowed(cfg_allowed),
      .port_running({tunnel_running, out_running}),
      .tbl_req(rt_req),
      .tbl_write(rt_write),
      .tbl_addr(rt_addr),
      .tbl_wdata(rt_wdata),
      .tbl_rdata(rt_rdata),
      .tbl_ack(rt_ack),
      .tbl_err(rt_err),
      .tbl_ready(rt_ready),
      .scrub_step(rt_scrub_step),
      .scrub_busy(rt_scrub_busy),
      .scrub_wrap(rt_scrub_wrap),
      .inj_arm(rt_inj_arm),
      .inj_double(inj_double),
      .inj_copy(inj_copy),
      .inj_bit_a(inj_bit_a),
      .inj_bit_b(inj_bit_b),
      .inj_taken(rt_inj_taken),
      .ecc_corrected(rt_ecc_corrected),
      .ecc_uncorrectable(rt_ecc_uncorrectable),
      .ecc_index(rt_ecc_index),
      .ecc_found(rt_ecc_found)
  );

  syw_xbar #(
      .N_LINKS(N_LINKS)
  ) u_xbar (
      .clk(clk),
      .rst_n(rst_n),
      .in_req_valid(in_req_valid),
      .in_req_mask(in_req_mask),
      .in_req_multi(in_req_multi),
      .in_grant(in_grant),
      .s_in_valid(in_valid),
      .s_in_data(in_data),
      .s_in_ready(in_ready),
      .dir_req_valid(dir_req_valid),
      .dir_grant(dir_grant),
      .s_dir_valid(dir_valid),
      .s_dir_data(dir_data),
      .s_dir_ready(dir_ready),
      .m_out_valid(out_valid),
      .m_out_data(out_data),
      .m_out_ready(out_ready),
      .out_running(out_running),
      .m_lane_valid(lane_valid),
      .m_lane_data(lane_data),
      .m_lane_ready(lane_ready),
      .tunnel_running(tunnel_running),
      .evt(evt_out)
  );

  syw_tcode #(
      .N_LINKS(N_LINKS)
  ) u_tcode (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_master(cfg_master),
      .cfg_backbone(cfg_backbone),
      .cfg_flags(cfg_tc_flags),
      .cfg_rx_en(cfg_tc_rx_en),
      .cfg_tx_en(cfg_tc_tx_en),
      .tc_rx_tick(tc_rx_tick),
      .tc_rx_value(tc_rx_value),
      .tc_rx_flags(tc_rx_flags),
      .tc_tx_tick(tc_tx_tick),
      .tc_tx_value(tc_tx_value),
      .tc_tx_flags(tc_tx_flags),
      .tun_rx_valid(tun_tc_rx_valid),
      .tun_rx_value(tun_tc_rx_value),
      .tun_rx_flags(tun_tc_rx_flags),
      .tun_tx_valid(tun_tc_tx_valid),
      .tun_tx_value(tun_tc_tx_value),
      .tun_tx_flags(tun_tc_tx_flags),
      .mark_valid(mark_valid),
      .mark_number(mark_number),
      .mark_flags(mark_flags),
      .slot_tc_seq(slot_tc_seq),
      .slot_tc_jump(slot_tc_jump),
      .epoch_start(epoch_start),
      .time_value(time_value),
      .time_flags(time_flags),
      .sync_last(sync_last),
      .evt(evt_tc)
  );

  syw_slot #(
      .N_LINKS(N_LINKS)
  ) u_slot (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_master(cfg_master),
      .cfg_backbone(cfg_backbone),
      .cfg_dts(cfg_dts),
      .cfg_dts_write(cfg_dts_write),
      .cfg_cts(cfg_cts),
      .cfg_k(cfg_k),
      .cfg_tol(cfg_tol),
      .tc_seq(slot_tc_seq),
      .tc_jump(slot_tc_jump),
      .sch_read(sch_read),
      .sch_write(sch_write),
      .sch_row(sch_row),
      .sch_wdata(sch_wdata),
      .sch_wmask(sch_wmask),
      .sch_rdata(sch_rdata),
      .sch_class_sel(sch_class_sel),
      .sch_class_wdata(sch_class_wdata),
      .sch_class_rdata(sch_class_rdata),
      .sch_err(sch_err),
      .sch_ready(sch_ready),
      .active_bank(active_bank),
      .scrub_step(sch_scrub_step),
      .scrub_busy(sch_scrub_busy),
      .scrub_wrap(sch_scrub_wrap),
      .inj_arm(sch_inj_arm),
      .inj_double(inj_double),
      .inj_bit_a(inj_bit_a),
      .inj_bit_b(inj_bit_b),
      .inj_taken(sch_inj_taken),
      .ecc_corrected(sch_ecc_corrected),
      .ecc_uncorrectable(sch_ecc_uncorrectable),
      .ecc_row(sch_ecc_row),
      .ecc_field(sch_ecc_field),
      .ecc_found(sch_ecc_found),
      .swap_req(swap_req),
      .swap_pending(swap_pending),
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
      .dts_current(dts_current),
      .early_flag(early_flag),
      .late_flag(late_flag),
      .evt(evt_slot)
  );

  syw_classifier #(
      .N_LINKS(N_LINKS)
  ) u_classifier (
      .clk(clk),
      .rst_n(rst_n),
      .map_write(gmap_write),
      .map_addr(gmap_addr),
      .map_wdata(gmap_wdata),
      .map_rdata(gmap_rdata),
      .lk_req(cls_req),
      .lk_pid(cls_pid),
      .lk_ack(cls_ack),
      .lk_result(cls_result)
  );

  syw_tun_tx #(
      .N_LINKS(N_LINKS)
  ) u_tun_tx (
      .clk(clk),
      .rst_n(rst_n),
      .s_lane_valid(lane_valid),
      .s_lane_data(lane_data),
      .s_lane_ready(lane_ready),
      .tc_valid(tun_tc_tx_valid),
      .tc_value(tun_tc_tx_value),
      .tc_flags(tun_tc_tx_flags),
      .m_mac_tdata(m_mac_axis_tdata),
      .m_mac_tkeep(m_mac_axis_tkeep),
      .m_mac_tvalid(m_mac_axis_tvalid),
      .m_mac_tready(m_mac_axis_tready),
      .m_mac_tlast(m_mac_axis_tlast),
      .m_mac_tuser(m_mac_axis_tuser),
      .cfg_tunnel_en(cfg_tunnel_en),
      .cfg_mac_local(cfg_mac_local),
      .cfg_mac_remote(cfg_mac_remote),
      .cfg_vlan_en(cfg_vlan_en),
      .cfg_vlan_tci(cfg_vlan_tci),
      .cfg_ethertype(cfg_ethertype),
      .cfg_max_frame(cfg_max_frame),
      .cfg_flush_timeout(cfg_flush_timeout),
      .session_write(tun_session_write),
      .session_value(tun_session_value),
      .tx_session(tun_tx_session),
      .tunnel_running(tunnel_running),
      .tx_sequence(tun_tx_sequence),
      .evt(evt_tx)
  );

  syw_tun_rx #(
      .N_LINKS(N_LINKS)
  ) u_tun_rx (
      .clk(clk),
      .rst_n(rst_n),
      .s_mac_tdata(s_mac_axis_tdata),
      .s_mac_tkeep(s_mac_axis_tkeep),
      .s_mac_tvalid(s_mac_axis_tvalid),
      .s_mac_tready(s_mac_axis_tready),
      .s_mac_tlast(s_mac_axis_tlast),
      .s_mac_tuser(s_mac_axis_tuser),
      .cfg_tunnel_en(cfg_tunnel_en),
      .cfg_mac_local(cfg_mac_local),
      .cfg_vlan_en(cfg_vlan_en),
      .cfg_vlan_vid(cfg_vlan_tci[`SYW_VID_W-1:0]),
      .cfg_ethertype(cfg_ethertype),
      .cfg_sync_ethertype(cfg_sync_ethertype),
      .cfg_queue_limit(cfg_queue_limit),
      .cfg_hol_timeout(cfg_hol_timeout[`SYW_HOL_W*(N_PORTS-1)+:`SYW_HOL_W]),
      .cfg_allowed(cfg_allowed[N_PORTS*(N_PORTS-1)+:N_PORTS]),
      .lookup_valid(lk_valid[N_PORTS-1]),
      .lookup_addr(lk_addr[`SYW_ADDR_W*(N_PORTS-1)+:`SYW_ADDR_W]),
      .lookup_ready(lk_ready[N_PORTS-1]),
      .resp_valid(rs_valid[N_PORTS-1]),
      .resp_mask(rs_mask[N_PORTS*(N_PORTS-1)+:N_PORTS]),
      .resp_delete(rs_delete[N_PORTS-1]),
      .resp_multi(rs_multi[N_PORTS-1]),
      .resp_status(rs_status[`SYW_LK_STATUS_W*(N_PORTS-1)+:`SYW_LK_STATUS_W]),
      .dir_req_valid(dir_req_valid),
      .dir_grant(dir_grant),
      .m_dir_valid(dir_valid),
      .m_dir_data(dir_data),
      .m_dir_ready(dir_ready),
      .out_running(out_running),
      .req_valid(in_req_valid[N_PORTS-1]),
      .req_mask(in_req_mask[N_PORTS*(N_PORTS-1)+:N_PORTS]),
      .req_multi(in_req_multi[N_PORTS-1]),
      .grant(in_grant[N_PORTS-1]),
      .m_in_valid(in_valid[N_PORTS-1]),
      .m_in_data(in_data[CW*(N_PORTS-1)+:CW]),
      .m_in_ready(in_ready[N_PORTS-1]),
      .tc_valid(tun_tc_rx_valid),
      .tc_value(tun_tc_rx_value),
      .tc_flags(tun_tc_rx_flags),
      .free_cells(tun_free_cells),
      .rx_sequence(tun_rx_sequence),
      .rx_session(tun_rx_session),
      .evt(evt_rx)
  );

  syw_tun_sync u_tun_sync (
      .clk(clk),
      .rst_n(rst_n),
      .mac_rx_tdata(s_mac_axis_tdata),
      .mac_rx_tkeep(s_mac_axis_tkeep),
      .mac_rx_tvalid(s_mac_axis_tvalid),
      .mac_rx_tready(s_mac_axis_tready),
      .mac_rx_tlast(s_mac_axis_tlast),
      .mac_rx_tuser(s_mac_axis_tuser),
      .cfg_backbone(cfg_backbone),
      .cfg_mac_local(cfg_mac_local),
      .cfg_vlan_en(cfg_vlan_en),
      .cfg_vlan_vid(cfg_vlan_tci[`SYW_VID_W-1:0]),
      .cfg_sync_ethertype(cfg_sync_ethertype),
      .cfg_sync_group(cfg_sync_group),
      .cfg_sync_domain(cfg_sync_domain),
      .cfg_permanence(cfg_permanence),
      .cfg_clock_rate(cfg_clock_rate),
      .mark_valid(mark_valid),
      .mark_number(mark_number),
      .mark_flags(mark_flags),
      .evt(evt_sync)
  );

  syw_csr #(
      .N_LINKS(N_LINKS)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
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
      .cfg_allowed(cfg_allowed),
      .cfg_hol_timeout(cfg_hol_timeout),
      .cfg_guard_en(cfg_guard_en),
      .cfg_fail_open(cfg_fail_open),
      .cfg_bucket_depth(cfg_bucket_depth),
      .cfg_bucket_interval(cfg_bucket_interval),
      .cfg_max_len(cfg_max_len),
      .cfg_overrun(cfg_overrun),
      .cfg_tc_rx_en(cfg_tc_rx_en),
      .cfg_tc_tx_en(cfg_tc_tx_en),
      .cfg_mac_local(cfg_mac_local),
      .cfg_mac_remote(cfg_mac_remote),
      .cfg_vlan_en(cfg_vlan_en),
      .cfg_vlan_tci(cfg_vlan_tci),
      .cfg_ethertype(cfg_ethertype),
      .cfg_max_frame(cfg_max_frame),
      .cfg_flush_timeout(cfg_flush_timeout),
      .cfg_queue_limit(cfg_queue_limit),
      .cfg_per_protocol(cfg_per_protocol),
      .cfg_la_two(cfg_la_two),
      .tun_session_write(tun_session_write),
      .tun_session_value(tun_session_value),
      .cfg_sync_ethertype(cfg_sync_ethertype),
      .cfg_sync_group(cfg_sync_group),
      .cfg_sync_domain(cfg_sync_domain),
      .cfg_permanence(cfg_permanence),
      .cfg_clock_rate(cfg_clock_rate),
      .rt_req(rt_req),
      .rt_write(rt_write),
      .rt_addr(rt_addr),
      .rt_wdata(rt_wdata),
      .rt_rdata(rt_rdata),
      .rt_ack(rt_ack),
      .rt_err(rt_err),
      .rt_ready(rt_ready),
      .sch_read(sch_read),
      .sch_write(sch_write),
      .sch_row(sch_row),
      .sch_wdata(sch_wdata),
      .sch_wmask(sch_wmask),
      .sch_rdata(sch_rdata),
      .sch_class_sel(sch_class_sel),
      .sch_class_wdata(sch_class_wdata),
      .sch_class_rdata(sch_class_rdata),
      .sch_err(sch_err),
      .sch_ready(sch_ready),
      .swap_req(swap_req),
      .swap_pending(swap_pending),
      .active_bank(active_bank),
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
      .sch_ecc_found(sch_ecc_found),
      .pid_write(pid_write),
      .pid_addr(pid_addr),
      .pid_wdata(pid_wdata),
      .pid_rdata(pid_rdata),
      .gmap_write(gmap_write),
      .gmap_addr(gmap_addr),
      .gmap_wdata(gmap_wdata),
      .gmap_rdata(gmap_rdata),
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
      .tun_free_cells(tun_free_cells),
      .tun_tx_sequence(tun_tx_sequence),
      .tun_rx_sequence(tun_rx_sequence),
      .tun_tx_session(tun_tx_session),
      .tun_rx_session(tun_rx_session),
      .sync_last(sync_last),
      .evt_in(evt_in),
      .evt_guard(evt_guard),
      .evt_out(evt_out),
      .evt_tc(evt_tc),
      .evt_slot(evt_slot),
      .evt_ln(evt_ln),
      .evt_tx(evt_tx),
      .evt_rx(evt_rx),
      .evt_sync(evt_sync)
  );

endmodule
