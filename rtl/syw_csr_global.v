`include "syw_defs.vh"

module syw_csr_global #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // register access, word index paddr[7:2]
    input  wire        write,
    input  wire [ 5:0] word,
    input  wire [31:0] pwdata,
    output reg  [31:0] read_data,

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
    output wire                         swap_req,
    input  wire                         swap_pending,

    // tunnel
    output wire [ `SYW_MAC_ADDR_W-1:0] cfg_mac_local,
    output wire [ `SYW_MAC_ADDR_W-1:0] cfg_mac_remote,
    output wire                        cfg_vlan_en,
    output wire [                15:0] cfg_vlan_tci,
    output wire [                15:0] cfg_ethertype,
    output wire [`SYW_FRAME_LEN_W-1:0] cfg_max_frame,
    output wire [    `SYW_FLUSH_W-1:0] cfg_flush_timeout,

    // backbone time
    output wire [                  15:0] cfg_sync_ethertype,
    output wire [   `SYW_MAC_ADDR_W-1:0] cfg_sync_group,
    output wire [`SYW_SYNC_DOMAIN_W-1:0] cfg_sync_domain,
    output wire [  `SYW_SYNC_CORR_W-1:0] cfg_permanence,
    output wire [  `SYW_SYNC_RATE_W-1:0] cfg_clock_rate,

    // status
    input  wire [           N_LINKS-1:0] link_running,
    input  wire                          synced,
    input  wire [       `SYW_SLOT_W-1:0] slot_index,
    input  wire [        `SYW_DTS_W-1:0] dts_current,
    input  wire                          early_flag,
    input  wire                          late_flag,
    input  wire                          epoch_start,
    input  wire [   `SYW_TC_VALUE_W-1:0] time_value,
    input  wire [   `SYW_TC_FLAGS_W-1:0] time_flags,
    input  wire                          tunnel_running,
    input  wire                          active_bank,
    input  wire                          tables_ready,
    input  wire [     `SYW_TUN_CELL_W:0] tun_free_cells,
    input  wire [                  15:0] tun_tx_sequence,
    input  wire [                  15:0] tun_rx_sequence,
    input  wire [                  15:0] tun_tx_session,
    input  wire [                  15:0] tun_rx_session,
    output wire                          tun_session_write,
    output wire [                  15:0] tun_session_value,
    input  wire [`SYW_SYNC_NUMBER_W-1:0] sync_last,

    // interrupts
    input  wire [ `SYW_EV_IN_W*(N_LINKS+1)-1:0] evt_in,
    input  wire [  `SYW_EV_GUARD_W*N_LINKS-1:0] evt_guard,
    input  wire [`SYW_EV_OUT_W*(N_LINKS+2)-1:0] evt_out,
    input  wire [             `SYW_EV_TC_W-1:0] evt_tc,
    input  wire [           `SYW_EV_SLOT_W-1:0] evt_slot,
    input  wire [             `SYW_EV_LN_W-1:0] evt_ln,
    input  wire [             `SYW_EV_TX_W-1:0] evt_tx,
    input  wire [             `SYW_EV_RX_W-1:0] evt_rx,
    input  wire [           `SYW_EV_SYNC_W-1:0] evt_sync,
    input  wire                                 ecc_corrected,
    input  wire                                 ecc_uncorrectable,
    output wire                                 irq
);

  localparam NP = N_LINKS + 2;
  localparam N_LOUT = N_LINKS + 1;
  localparam [4:0] PARAM_LINKS = N_LINKS[4:0];
  localparam [4:0] PARAM_PORTS = NP[4:0];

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
  localparam [5:0] W_SYNC_ETHERTYPE = 6'd48;
  localparam [5:0] W_SYNC_GROUP_LO = 6'd49;
  localparam [5:0] W_SYNC_GROUP_HI = 6'd50;
  localparam [5:0] W_SYNC_DOMAIN = 6'd51;
  localparam [5:0] W_PERMANENCE = 6'd52;
  localparam [5:0] W_CLOCK_RATE = 6'd53;
  localparam [5:0] W_SYNC_LAST = 6'd54;
  localparam IRQ_W = 20;

  // CTRL fields
  localparam CTRL_W = 7;
  localparam CTRL_SCHED_EN = 0;
  localparam CTRL_MASTER = 1;
  localparam CTRL_SHARE_PRIO = 2;
  localparam CTRL_TUNNEL_EN = 3;
  localparam CTRL_TC_FLAGS = 4;
  localparam CTRL_BACKBONE = 6;

  // reset values and limits
  localparam [23:0] ID_CODE = 24'h53_5957;
  localparam [3:0] VERSION_MAJOR = 4'd1;
  localparam [3:0] VERSION_MINOR = 4'd0;
  localparam [31:0] ID_VALUE = {ID_CODE, VERSION_MAJOR, VERSION_MINOR};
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
  localparam [15:0] SYNC_ETHERTYPE_RESET = 16'h88B6;
  localparam [`SYW_MAC_ADDR_W-1:0] SYNC_GROUP_RESET = 48'h0300_0000_0000;
  localparam [`SYW_SYNC_DOMAIN_W-1:0] SYNC_DOMAIN_RESET = 8'd0;
  localparam [`SYW_SYNC_CORR_W-1:0] PERMANENCE_RESET = 32'h2710_0000;
  localparam [`SYW_SYNC_RATE_W-1:0] CLOCK_RATE_RESET = 26'h06C_CCCD;

  integer i;

  reg [CTRL_W-1:0] ctrl_reg;
  reg [CTRL_W-1:0] ctrl_next;

  // BACKBONE overrides MASTER. The mode is decoded ahead of its own flop so
  // that cfg_master, which fans out to the time-code unit and the slot
  // engine, leaves straight from a register.
  reg master_mode_reg;

  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_status_next;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg [IRQ_W-1:0] irq_enable_next;
  reg swap_req_reg;
  reg swap_req_next;
  reg swap_pending_reg;
  reg session_write_reg;
  reg session_write_next;
  reg [15:0] session_value_reg;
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
  reg [15:0] sync_ethertype_reg;
  reg [15:0] sync_ethertype_next;
  reg [`SYW_MAC_ADDR_W-1:0] sync_group_reg;
  reg [`SYW_MAC_ADDR_W-1:0] sync_group_next;
  reg [`SYW_SYNC_DOMAIN_W-1:0] sync_domain_reg;
  reg [`SYW_SYNC_DOMAIN_W-1:0] sync_domain_next;
  reg [`SYW_SYNC_CORR_W-1:0] permanence_reg;
  reg [`SYW_SYNC_CORR_W-1:0] permanence_next;
  reg [`SYW_SYNC_RATE_W-1:0] clock_rate_reg;
  reg [`SYW_SYNC_RATE_W-1:0] clock_rate_next;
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
  reg [IRQ_W-1:0] irq_event;
  reg [N_LOUT-1:0] in_spill;
  reg [N_LOUT-1:0] in_eep;
  reg [N_LINKS-1:0] guard_drop;
  reg [N_LINKS-1:0] guard_cut;
  reg [NP-1:0] out_drain;

  always @* begin
    for (i = 0; i < N_LOUT; i = i + 1) begin
      in_spill[i] = |evt_in[`SYW_EV_IN_W*i+:`SYW_EV_IN_SPILL_WINDOW+1]
                  || evt_in[`SYW_EV_IN_W*i+`SYW_EV_IN_SPILL_TABLE];
      in_eep[i] = evt_in[`SYW_EV_IN_W*i+`SYW_EV_IN_EEP_LINK];
    end
    for (i = 0; i < N_LINKS; i = i + 1) begin
      guard_drop[i] = evt_guard[`SYW_EV_GUARD_W*i+`SYW_EV_GUARD_SLOT]
                    | evt_guard[`SYW_EV_GUARD_W*i+`SYW_EV_GUARD_UNSYNC]
                    | evt_guard[`SYW_EV_GUARD_W*i+`SYW_EV_GUARD_TOKEN]
                    | evt_guard[`SYW_EV_GUARD_W*i+`SYW_EV_GUARD_CLASS]
                    | evt_guard[`SYW_EV_GUARD_W*i+`SYW_EV_GUARD_UNCLASSIFIED];
      guard_cut[i] = evt_guard[`SYW_EV_GUARD_W*i+`SYW_EV_GUARD_LENGTH]
                   | evt_guard[`SYW_EV_GUARD_W*i+`SYW_EV_GUARD_OVERRUN];
    end
    for (i = 0; i < NP; i = i + 1) begin
      out_drain[i] = |evt_out[`SYW_EV_OUT_W*i+:`SYW_EV_OUT_W];
    end

    irq_event = {IRQ_W{1'b0}};
    irq_event[0] = |in_spill || evt_tx[`SYW_EV_TX_SPILL] || evt_rx[`SYW_EV_RX_SPILL]
                 || evt_rx[`SYW_EV_RX_TIMEOUT] || evt_rx[`SYW_EV_RX_SPILL_TABLE];
    irq_event[1] = |in_eep;
    irq_event[2] = |guard_drop;
    irq_event[3] = |guard_cut;
    irq_event[4] = |out_drain;
    irq_event[5] = evt_tc[`SYW_EV_TC_OUT_OF_SEQ] || evt_tc[`SYW_EV_TC_MARK_OUT_OF_SEQ];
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
    irq_event[16] = ecc_corrected;
    irq_event[17] = ecc_uncorrectable;
    irq_event[18] = evt_sync[`SYW_EV_SYNC_LATE];
    irq_event[19] = evt_sync[`SYW_EV_SYNC_OVERLAP];
  end

  always @* begin
    ctrl_next = ctrl_reg;
    irq_status_next = irq_status_reg;
    irq_enable_next = irq_enable_reg;
    swap_req_next = 1'b0;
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
    sync_ethertype_next = sync_ethertype_reg;
    sync_group_next = sync_group_reg;
    sync_domain_next = sync_domain_reg;
    permanence_next = permanence_reg;
    clock_rate_next = clock_rate_reg;
    session_write_next = 1'b0;

    if (write) begin
      case (word)
        W_CTRL: ctrl_next = pwdata[CTRL_W-1:0];
        W_IRQ_STATUS: irq_status_next = irq_status_reg & ~pwdata[IRQ_W-1:0];
        W_IRQ_ENABLE: irq_enable_next = pwdata[IRQ_W-1:0];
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
        W_SYNC_ETHERTYPE: sync_ethertype_next = pwdata[15:0];
        W_SYNC_GROUP_LO: sync_group_next[31:0] = pwdata;
        W_SYNC_GROUP_HI: sync_group_next[47:32] = pwdata[15:0];
        W_SYNC_DOMAIN: sync_domain_next = pwdata[`SYW_SYNC_DOMAIN_W-1:0];
        W_PERMANENCE: permanence_next = pwdata[`SYW_SYNC_CORR_W-1:0];
        W_CLOCK_RATE: clock_rate_next = pwdata[`SYW_SYNC_RATE_W-1:0];
        default: ;
      endcase
    end

    // an event in the clear cycle keeps its bit set
    irq_status_next = irq_status_next | irq_event;
    irq_next = |(irq_status_next & irq_enable_next);
  end

  // read data
  always @* begin
    read_data = 32'd0;
    case (word)
      W_ID: read_data = ID_VALUE;
      W_PARAMS: begin
        read_data[4:0]  = PARAM_LINKS;
        read_data[12:8] = PARAM_PORTS;
      end
      W_CTRL: read_data[CTRL_W-1:0] = ctrl_reg;
      W_STATUS: begin
        read_data[0] = synced;
        read_data[1] = tunnel_running;
        read_data[2] = swap_pending;
        read_data[3] = early_flag;
        read_data[4] = late_flag;
        read_data[5] = active_bank;
        read_data[6] = tables_ready;
        read_data[13:8] = slot_index;
        read_data[21:16] = time_value;
        read_data[23:22] = time_flags;
      end
      W_LINK_STATUS: read_data[N_LINKS-1:0] = link_running;
      W_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_reg;
      W_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable_reg;
      W_SWAP: read_data[0] = swap_pending;
      W_DTS_INT: read_data[25:0] = dts_reg[`SYW_DTS_W-1:`SYW_DTS_FRAC_W];
      W_DTS_FRAC: read_data[`SYW_DTS_FRAC_W-1:0] = dts_frac_reg;
      W_CTS: read_data[`SYW_CTS_W-1:0] = cts_reg;
      W_K: read_data[`SYW_CTS_W-1:0] = k_reg;
      W_TOL: read_data[`SYW_TOL_W-1:0] = tol_reg;
      W_DTS_CUR_INT: read_data[25:0] = dts_current[`SYW_DTS_W-1:`SYW_DTS_FRAC_W];
      W_DTS_CUR_FRAC: read_data[`SYW_DTS_FRAC_W-1:0] = dts_current[`SYW_DTS_FRAC_W-1:0];
      W_LN_PRIO: read_data[2*`SYW_LN_STREAMS-1:0] = ln_prio_reg;
      W_MAC_LOCAL_LO: read_data = mac_local_reg[31:0];
      W_MAC_LOCAL_HI: read_data[15:0] = mac_local_reg[47:32];
      W_MAC_REMOTE_LO: read_data = mac_remote_reg[31:0];
      W_MAC_REMOTE_HI: read_data[15:0] = mac_remote_reg[47:32];
      W_VLAN: begin
        read_data[15:0] = vlan_tci_reg;
        read_data[16]   = vlan_en_reg;
      end
      W_ETHERTYPE: read_data[15:0] = ethertype_reg;
      W_MAX_FRAME: read_data[`SYW_FRAME_LEN_W-1:0] = max_frame_reg;
      W_FLUSH: read_data[`SYW_FLUSH_W-1:0] = flush_reg;
      W_TUN_FREE: read_data[`SYW_TUN_CELL_W:0] = tun_free_cells;
      W_TUN_SEQ: read_data = {tun_rx_sequence, tun_tx_sequence};
      W_TUN_SESSION: read_data = {tun_rx_session, tun_tx_session};
      W_SYNC_ETHERTYPE: read_data[15:0] = sync_ethertype_reg;
      W_SYNC_GROUP_LO: read_data = sync_group_reg[31:0];
      W_SYNC_GROUP_HI: read_data[15:0] = sync_group_reg[47:32];
      W_SYNC_DOMAIN: read_data[`SYW_SYNC_DOMAIN_W-1:0] = sync_domain_reg;
      W_PERMANENCE: read_data[`SYW_SYNC_CORR_W-1:0] = permanence_reg;
      W_CLOCK_RATE: read_data[`SYW_SYNC_RATE_W-1:0] = clock_rate_reg;
      W_SYNC_LAST: read_data[`SYW_SYNC_NUMBER_W-1:0] = sync_last;
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg <= {CTRL_W{1'b0}};
      master_mode_reg <= 1'b0;
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      swap_req_reg <= 1'b0;
      swap_pending_reg <= 1'b0;
      session_write_reg <= 1'b0;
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
      sync_ethertype_reg <= SYNC_ETHERTYPE_RESET;
      sync_group_reg <= SYNC_GROUP_RESET;
      sync_domain_reg <= SYNC_DOMAIN_RESET;
      permanence_reg <= PERMANENCE_RESET;
      clock_rate_reg <= CLOCK_RATE_RESET;
      irq_reg <= 1'b0;
    end else begin
      ctrl_reg <= ctrl_next;
      master_mode_reg <= ctrl_next[CTRL_MASTER] && !ctrl_next[CTRL_BACKBONE];
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      swap_req_reg <= swap_req_next;
      swap_pending_reg <= swap_pending;
      session_write_reg <= session_write_next;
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
      sync_ethertype_reg <= sync_ethertype_next;
      sync_group_reg <= sync_group_next;
      sync_domain_reg <= sync_domain_next;
      permanence_reg <= permanence_next;
      clock_rate_reg <= clock_rate_next;
      irq_reg <= irq_next;
    end
  end

  always @(posedge clk) begin
    if (session_write_next) begin
      session_value_reg <= pwdata[15:0];
    end
  end

  // outputs
  assign irq = irq_reg;
  assign cfg_sched_en = ctrl_reg[CTRL_SCHED_EN];
  assign cfg_master = master_mode_reg;
  assign cfg_backbone = ctrl_reg[CTRL_BACKBONE];
  assign cfg_share_prio = ctrl_reg[CTRL_SHARE_PRIO];
  assign cfg_tunnel_en = ctrl_reg[CTRL_TUNNEL_EN];
  assign cfg_tc_flags = ctrl_reg[CTRL_TC_FLAGS+:`SYW_TC_FLAGS_W];
  assign cfg_dts = dts_reg;
  assign cfg_dts_write = dts_write_reg;
  assign cfg_cts = cts_reg;
  assign cfg_k = k_reg;
  assign cfg_tol = tol_reg;
  assign cfg_ln_prio = ln_prio_reg;
  assign swap_req = swap_req_reg;
  assign cfg_mac_local = mac_local_reg;
  assign cfg_mac_remote = mac_remote_reg;
  assign cfg_vlan_en = vlan_en_reg;
  assign cfg_vlan_tci = vlan_tci_reg;
  assign cfg_ethertype = ethertype_reg;
  assign cfg_max_frame = max_frame_reg;
  assign cfg_flush_timeout = flush_reg;
  assign cfg_sync_ethertype = sync_ethertype_reg;
  assign cfg_sync_group = sync_group_reg;
  assign cfg_sync_domain = sync_domain_reg;
  assign cfg_permanence = permanence_reg;
  assign cfg_clock_rate = clock_rate_reg;
  assign tun_session_write = session_write_reg;
  assign tun_session_value = session_value_reg;

endmodule
