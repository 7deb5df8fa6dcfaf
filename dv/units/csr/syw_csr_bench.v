`include "syw_defs.vh"

module syw_csr_bench #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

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

    output wire                   rt_req,
    output wire                   rt_write,
    output wire [`SYW_ADDR_W-1:0] rt_addr,
    output wire [    N_LINKS+4:0] rt_wdata,
    input  wire [    N_LINKS+4:0] rt_rdata,
    input  wire                   rt_ack,
    input  wire                   rt_err,
    input  wire                   rt_ready,
    input  wire                   sch_ready,
    input  wire                   sch_fault,
    input  wire                   active_bank,

    output wire                      rt_scrub_step,
    input  wire                      rt_scrub_busy,
    input  wire                      rt_scrub_wrap,
    output wire                      sch_scrub_step,
    input  wire                      sch_scrub_busy,
    input  wire                      sch_scrub_wrap,
    output wire                      rt_inj_arm,
    output wire                      sch_inj_arm,
    output wire                      inj_double,
    output wire [               1:0] inj_copy,
    output wire [`SYW_ECC_BIT_W-1:0] inj_bit_a,
    output wire [`SYW_ECC_BIT_W-1:0] inj_bit_b,
    input  wire                      rt_inj_taken,
    input  wire                      sch_inj_taken,
    input  wire [               3:0] rt_ecc_corrected,
    input  wire [               3:0] rt_ecc_uncorrectable,
    input  wire [              31:0] rt_ecc_index,
    input  wire [               7:0] rt_ecc_found,
    input  wire [               1:0] sch_ecc_corrected,
    input  wire [               1:0] sch_ecc_uncorrectable,
    input  wire [              11:0] sch_ecc_row,
    input  wire [               5:0] sch_ecc_field,
    input  wire [               3:0] sch_ecc_found,

    output wire sch_read,
    output wire sch_write,
    output wire pid_write,
    output wire gmap_write,
    output wire swap_req,
    output wire tun_session_write,
    output wire [15:0] tun_session_value,
    input wire swap_pending,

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
  localparam ROW_W = N_LINKS + 4;
  localparam GROUPS = `SYW_CLASS_GROUPS(N_LINKS);
  localparam CLASS_W = 4 * N_LINKS;

  wire                                         cfg_sched_en;
  wire                                         cfg_master;
  wire                                         cfg_backbone;
  wire                                         cfg_share_prio;
  wire                                         cfg_tunnel_en;
  wire    [               `SYW_TC_FLAGS_W-1:0] cfg_tc_flags;
  wire    [                    `SYW_DTS_W-1:0] cfg_dts;
  wire                                         cfg_dts_write;
  wire    [                    `SYW_CTS_W-1:0] cfg_cts;
  wire    [                    `SYW_CTS_W-1:0] cfg_k;
  wire    [                    `SYW_TOL_W-1:0] cfg_tol;
  wire    [             2*`SYW_LN_STREAMS-1:0] cfg_ln_prio;
  wire    [                         NP*NP-1:0] cfg_allowed;
  wire    [                 `SYW_HOL_W*NP-1:0] cfg_hol_timeout;
  wire    [                       N_LINKS-1:0] cfg_guard_en;
  wire    [                       N_LINKS-1:0] cfg_fail_open;
  wire    [                       N_LINKS-1:0] cfg_per_protocol;
  wire    [                       N_LINKS-1:0] cfg_la_two;
  wire    [   `SYW_BUCKET_DEPTH_W*N_LINKS-1:0] cfg_bucket_depth;
  wire    [`SYW_BUCKET_INTERVAL_W*N_LINKS-1:0] cfg_bucket_interval;
  wire    [        `SYW_MAX_LEN_W*N_LINKS-1:0] cfg_max_len;
  wire    [        `SYW_OVERRUN_W*N_LINKS-1:0] cfg_overrun;
  wire    [                            NP-1:0] cfg_tc_rx_en;
  wire    [                            NP-1:0] cfg_tc_tx_en;
  wire    [               `SYW_MAC_ADDR_W-1:0] cfg_mac_local;
  wire    [               `SYW_MAC_ADDR_W-1:0] cfg_mac_remote;
  wire                                         cfg_vlan_en;
  wire    [                              15:0] cfg_vlan_tci;
  wire    [                              15:0] cfg_ethertype;
  wire    [              `SYW_FRAME_LEN_W-1:0] cfg_max_frame;
  wire    [                  `SYW_FLUSH_W-1:0] cfg_flush_timeout;
  wire    [              `SYW_QLIMIT_W*NP-1:0] cfg_queue_limit;
  wire    [                              15:0] cfg_sync_ethertype;
  wire    [               `SYW_MAC_ADDR_W-1:0] cfg_sync_group;
  wire    [            `SYW_SYNC_DOMAIN_W-1:0] cfg_sync_domain;
  wire    [              `SYW_SYNC_CORR_W-1:0] cfg_permanence;
  wire    [              `SYW_SYNC_RATE_W-1:0] cfg_clock_rate;

  wire    [                   `SYW_SLOT_W-1:0] sch_row;
  wire    [                         ROW_W-1:0] sch_wdata;
  wire    [                         ROW_W-1:0] sch_wmask;
  reg     [                         ROW_W-1:0] sch_rdata;
  reg                                          sch_err;
  wire    [                   `SYW_ADDR_W-1:0] pid_addr;
  wire    [                    `SYW_PID_W-1:0] pid_wdata;
  wire    [                    `SYW_PID_W-1:0] pid_rdata;
  wire    [                        GROUPS-1:0] sch_class_sel;
  wire    [                       CLASS_W-1:0] sch_class_wdata;
  reg     [                       CLASS_W-1:0] sch_class_rdata;
  reg     [                       CLASS_W-1:0] class_wmask;
  wire    [                   `SYW_ADDR_W-1:0] gmap_addr;
  wire    [                   `SYW_GMAP_W-1:0] gmap_wdata;
  wire    [                   `SYW_GMAP_W-1:0] gmap_rdata;

  // shadow bank with masked writes and reads one cycle later, protocol maps
  // read in the same cycle; sch_fault marks the read as uncorrectable and
  // leaves the data in place, so a read of zero shows the CSR's own masking
  reg     [                         ROW_W-1:0] rows                [  0:`SYW_SLOT_ROWS-1];
  reg     [                       CLASS_W-1:0] class_rows          [  0:`SYW_SLOT_ROWS-1];
  reg     [                    `SYW_PID_W-1:0] map                 [0:`SYW_PID_ENTRIES-1];
  reg     [                   `SYW_GMAP_W-1:0] guard_map           [0:`SYW_PID_ENTRIES-1];
  integer                                      i;

  assign pid_rdata  = map[pid_addr];
  assign gmap_rdata = guard_map[gmap_addr];

  // class mask words named by sch_class_sel, six links each
  always @* begin
    for (i = 0; i < CLASS_W; i = i + 1) class_wmask[i] = sch_class_sel[i/(4*`SYW_CLASS_GROUP)];
  end

  // the guard map starts from a pattern so that reads show the map's data
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < `SYW_SLOT_ROWS; i = i + 1) rows[i] <= {ROW_W{1'b0}};
      for (i = 0; i < `SYW_SLOT_ROWS; i = i + 1) class_rows[i] <= {CLASS_W{1'b0}};
      for (i = 0; i < `SYW_PID_ENTRIES; i = i + 1) map[i] <= 3'b100;
      for (i = 0; i < `SYW_PID_ENTRIES; i = i + 1) guard_map[i] <= i[2:0];
      sch_rdata <= {ROW_W{1'b0}};
      sch_class_rdata <= {CLASS_W{1'b0}};
      sch_err <= 1'b0;
    end else begin
      sch_err <= sch_read && sch_fault;
      if (sch_write) begin
        rows[sch_row] <= (rows[sch_row] & ~sch_wmask) | (sch_wdata & sch_wmask);
        class_rows[sch_row] <= (class_rows[sch_row] & ~class_wmask)
                             | (sch_class_wdata & class_wmask);
      end
      if (pid_write) map[pid_addr] <= pid_wdata;
      if (gmap_write) guard_map[gmap_addr] <= gmap_wdata;
      sch_rdata <= sch_read ? rows[sch_row] : {ROW_W{1'b1}};
      sch_class_rdata <= sch_read ? class_rows[sch_row] : {CLASS_W{1'b1}};
    end
  end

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
      .cfg_per_protocol(cfg_per_protocol),
      .cfg_la_two(cfg_la_two),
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
