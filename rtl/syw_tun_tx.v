`include "syw_defs.vh"

module syw_tun_tx #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // lanes from inputs 1 to N_LINKS+1
    input  wire [                  N_LINKS:0] s_lane_valid,
    input  wire [`SYW_CHAR_W*(N_LINKS+1)-1:0] s_lane_data,
    output wire [                  N_LINKS:0] s_lane_ready,

    // time-code to send
    input wire                       tc_valid,
    input wire [`SYW_TC_VALUE_W-1:0] tc_value,
    input wire [`SYW_TC_FLAGS_W-1:0] tc_flags,

    // frames to the MAC
    output wire [`SYW_MAC_DATA_W-1:0] m_mac_tdata,
    output wire [`SYW_MAC_KEEP_W-1:0] m_mac_tkeep,
    output wire                       m_mac_tvalid,
    input  wire                       m_mac_tready,
    output wire                       m_mac_tlast,
    output wire                       m_mac_tuser,

    // controls
    input wire                        cfg_tunnel_en,
    input wire [ `SYW_MAC_ADDR_W-1:0] cfg_mac_local,
    input wire [ `SYW_MAC_ADDR_W-1:0] cfg_mac_remote,
    input wire                        cfg_vlan_en,
    input wire [                15:0] cfg_vlan_tci,
    input wire [                15:0] cfg_ethertype,
    input wire [`SYW_FRAME_LEN_W-1:0] cfg_max_frame,
    input wire [    `SYW_FLUSH_W-1:0] cfg_flush_timeout,

    // session number register
    input  wire        session_write,
    input  wire [15:0] session_value,
    output wire [15:0] tx_session,

    // status and events
    output wire                    tunnel_running,
    output wire [            15:0] tx_sequence,
    output wire [`SYW_EV_TX_W-1:0] evt
);

  localparam SOURCES = N_LINKS + 1;
  localparam CW = `SYW_CHAR_W;
  localparam integer LAST_SOURCE = SOURCES - 1;

  localparam [2:0] ST_OFF = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_STOP = 3'd2;
  localparam [2:0] ST_SWEEP_LOAD = 3'd3;
  localparam [2:0] ST_SWEEP_EMIT = 3'd4;
  localparam [2:0] ST_CLEAR = 3'd5;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg running_reg;
  reg running_next;
  reg stop_reg;
  reg stop_next;
  reg start_reg;
  reg start_next;
  reg clear_reg;
  reg clear_next;
  reg [4:0] sweep_source_reg;
  reg [4:0] sweep_source_next;
  reg [2:0] sweep_count_reg;
  reg [2:0] sweep_count_next;
  reg spill_reg;
  reg spill_next;
  reg [7:0] late_spills_reg;
  reg [7:0] late_spills_next;

  // lane signals
  wire [SOURCES-1:0] lane_wr_req;
  wire [SOURCES-1:0] lane_wr_grant;
  wire [10*SOURCES-1:0] lane_wr_addr;
  wire [64*SOURCES-1:0] lane_wr_data;
  wire [8*SOURCES-1:0] lane_wr_mask;
  wire [SOURCES-1:0] lane_end_valid;
  wire [9*SOURCES-1:0] lane_end_pos;
  wire [SOURCES-1:0] lane_end_eep;
  wire [SOURCES-1:0] lane_end_pop;
  wire [9*SOURCES-1:0] lane_write_pos;
  wire [9*SOURCES-1:0] lane_committed;
  wire [SOURCES-1:0] lane_flush_busy;
  wire [SOURCES-1:0] lane_staged;
  wire [3*SOURCES-1:0] lane_spill_count;
  wire [SOURCES-1:0] lane_cut;

  wire flush;
  wire release_valid;
  wire [4:0] release_source;
  wire [8:0] release_len;

  genvar i;
  generate
    for (i = 0; i < SOURCES; i = i + 1) begin : g_lane
      syw_tun_tx_lane #(
          .SOURCE(i)
      ) u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(s_lane_valid[i]),
          .s_data(s_lane_data[CW*i+:CW]),
          .s_ready(s_lane_ready[i]),
          .running(running_reg),
          .stop(stop_reg),
          .clear(clear_reg),
          .flush(flush),
          .wr_req(lane_wr_req[i]),
          .wr_grant(lane_wr_grant[i]),
          .wr_addr(lane_wr_addr[10*i+:10]),
          .wr_data(lane_wr_data[64*i+:64]),
          .wr_mask(lane_wr_mask[8*i+:8]),
          .release_valid(release_valid && (release_source == i)),
          .release_len(release_len),
          .end_valid(lane_end_valid[i]),
          .end_pos(lane_end_pos[9*i+:9]),
          .end_eep(lane_end_eep[i]),
          .end_pop(lane_end_pop[i]),
          .write_pos(lane_write_pos[9*i+:9]),
          .committed(lane_committed[9*i+:9]),
          .flush_busy(lane_flush_busy[i]),
          .staged(lane_staged[i]),
          .spill_count(lane_spill_count[3*i+:3]),
          .cut(lane_cut[i])
      );
    end
  endgenerate

  // staging ram write port, one lane a cycle
  syw_rr_arb #(
      .N(SOURCES)
  ) u_write_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(lane_wr_req),
      .advance(|lane_wr_req),
      .grant(lane_wr_grant)
  );

  reg [9:0] write_addr;
  reg [63:0] write_data;
  reg [7:0] write_mask;
  integer s;
  always @* begin
    write_addr = 10'd0;
    write_data = 64'd0;
    write_mask = 8'd0;
    for (s = 0; s < SOURCES; s = s + 1) begin
      if (lane_wr_grant[s]) begin
        write_addr = write_addr | lane_wr_addr[10*s+:10];
        write_data = write_data | lane_wr_data[64*s+:64];
        write_mask = write_mask | lane_wr_mask[8*s+:8];
      end
    end
  end

  reg stage_wen_reg;
  reg [9:0] stage_waddr_reg;
  reg [63:0] stage_wdata_reg;
  reg [63:0] stage_wmask_reg;
  reg [63:0] write_bits;
  integer k;
  always @* begin
    for (k = 0; k < 8; k = k + 1) begin
      write_bits[8*k+:8] = {8{write_mask[k]}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_wen_reg <= 1'b0;
    end else begin
      stage_wen_reg <= |lane_wr_req;
    end
  end

  always @(posedge clk) begin
    stage_waddr_reg <= write_addr;
    stage_wdata_reg <= write_data;
    stage_wmask_reg <= write_bits;
  end

  wire stage_ren;
  wire [9:0] stage_raddr;
  wire [63:0] stage_rdata;

  syw_ram_1r1w #(
      .WORDS (1024),
      .WIDTH (64),
      .ADDR_W(10)
  ) u_staging (
      .clk  (clk),
      .ren  (stage_ren),
      .raddr(stage_raddr),
      .rdata(stage_rdata),
      .wen  (stage_wen_reg),
      .waddr(stage_waddr_reg),
      .wdata(stage_wdata_reg),
      .wmask(stage_wmask_reg)
  );

  // frame builder
  wire seg_valid;
  wire [`SYW_TUN_SEG_W-1:0] seg_data;
  wire seg_ready;
  wire plan_idle;
  wire pack_idle;
  wire frame_done;
  wire frame_start;
  wire frame_keep;

  syw_tun_tx_plan #(
      .SOURCES(SOURCES)
  ) u_plan (
      .clk(clk),
      .rst_n(rst_n),
      .running(running_reg),
      .start(start_reg),
      .clear(clear_reg),
      .session_write(session_write),
      .session_value(session_value),
      .session(tx_session),
      .write_pos(lane_write_pos),
      .committed(lane_committed),
      .end_valid(lane_end_valid),
      .end_pos(lane_end_pos),
      .end_eep(lane_end_eep),
      .end_pop(lane_end_pop),
      .flush_busy(lane_flush_busy),
      .staged(lane_staged),
      .flush(flush),
      .tc_valid(tc_valid),
      .tc_value(tc_value),
      .tc_flags(tc_flags),
      .m_seg_valid(seg_valid),
      .m_seg_data(seg_data),
      .m_seg_ready(seg_ready),
      .frame_done(frame_done),
      .frame_start(frame_start),
      .frame_keep(frame_keep),
      .cfg_vlan_en(cfg_vlan_en),
      .cfg_max_frame(cfg_max_frame),
      .cfg_flush_timeout(cfg_flush_timeout),
      .idle(plan_idle),
      .frame_sequence(tx_sequence)
  );

  wire buffer_wen;
  wire [7:0] buffer_waddr;
  wire [63:0] buffer_wdata;
  wire buffer_ren;
  wire [7:0] buffer_raddr;
  wire [63:0] buffer_rdata;
  wire [8:0] buffer_read_pos;
  wire desc_valid;
  wire [`SYW_TUN_DESC_W-1:0] desc_data;

  syw_tun_tx_pack u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .s_seg_valid(seg_valid),
      .s_seg_data(seg_data),
      .s_seg_ready(seg_ready),
      .stage_ren(stage_ren),
      .stage_raddr(stage_raddr),
      .stage_rdata(stage_rdata),
      .buffer_wen(buffer_wen),
      .buffer_waddr(buffer_waddr),
      .buffer_wdata(buffer_wdata),
      .buffer_read_pos(buffer_read_pos),
      .desc_valid(desc_valid),
      .desc_data(desc_data),
      .release_valid(release_valid),
      .release_source(release_source),
      .release_len(release_len),
      .idle(pack_idle)
  );

  syw_ram_1r1w #(
      .WORDS (256),
      .WIDTH (64),
      .ADDR_W(8)
  ) u_frame_buffer (
      .clk  (clk),
      .ren  (buffer_ren),
      .raddr(buffer_raddr),
      .rdata(buffer_rdata),
      .wen  (buffer_wen),
      .waddr(buffer_waddr),
      .wdata(buffer_wdata),
      .wmask({64{1'b1}})
  );

  syw_tun_tx_mac u_mac (
      .clk(clk),
      .rst_n(rst_n),
      .desc_valid(desc_valid),
      .desc_data(desc_data),
      .buffer_ren(buffer_ren),
      .buffer_raddr(buffer_raddr),
      .buffer_rdata(buffer_rdata),
      .buffer_read_pos(buffer_read_pos),
      .m_mac_tdata(m_mac_tdata),
      .m_mac_tkeep(m_mac_tkeep),
      .m_mac_tvalid(m_mac_tvalid),
      .m_mac_tready(m_mac_tready),
      .m_mac_tlast(m_mac_tlast),
      .m_mac_tuser(m_mac_tuser),
      .frame_start(frame_start),
      .frame_keep(frame_keep),
      .cfg_mac_local(cfg_mac_local),
      .cfg_mac_remote(cfg_mac_remote),
      .cfg_vlan_tci(cfg_vlan_tci),
      .cfg_ethertype(cfg_ethertype),
      .frame_done(frame_done)
  );

  // tunnel on and off
  wire [2:0] sweep_spills = lane_spill_count[3*sweep_source_reg+:3];

  // packets cut before their first data character, counted between sweep pulses
  reg [4:0] cut_sum;
  integer c;
  always @* begin
    cut_sum = 5'd0;
    for (c = 0; c < SOURCES; c = c + 1) begin
      cut_sum = cut_sum + {4'd0, lane_cut[c]};
    end
  end

  always @* begin
    state_next = state_reg;
    running_next = running_reg;
    stop_next = 1'b0;
    start_next = 1'b0;
    clear_next = 1'b0;
    sweep_source_next = sweep_source_reg;
    sweep_count_next = sweep_count_reg;
    spill_next = 1'b0;

    case (state_reg)
      ST_OFF: begin
        if (cfg_tunnel_en) begin
          running_next = 1'b1;
          start_next   = 1'b1;
          state_next   = ST_RUN;
        end
      end
      ST_RUN: begin
        if (!cfg_tunnel_en) begin
          running_next = 1'b0;
          stop_next = 1'b1;
          state_next = ST_STOP;
        end
      end
      ST_STOP: begin
        if (!stop_reg && plan_idle && pack_idle) begin
          sweep_source_next = 5'd0;
          state_next = ST_SWEEP_LOAD;
        end
      end
      ST_SWEEP_LOAD: begin
        sweep_count_next = sweep_spills;
        state_next = ST_SWEEP_EMIT;
      end
      ST_SWEEP_EMIT: begin
        if (sweep_count_reg != 3'd0) begin
          spill_next = 1'b1;
          sweep_count_next = sweep_count_reg - 1'b1;
        end else if (sweep_source_reg == LAST_SOURCE[4:0]) begin
          clear_next = 1'b1;
          state_next = ST_CLEAR;
        end else begin
          sweep_source_next = sweep_source_reg + 1'b1;
          state_next = ST_SWEEP_LOAD;
        end
      end
      ST_CLEAR: begin
        state_next = ST_OFF;
      end
      default: state_next = ST_OFF;
    endcase

    late_spills_next = late_spills_reg + {3'd0, cut_sum};
    if (!spill_next && (late_spills_reg != 8'd0)) begin
      spill_next = 1'b1;
      late_spills_next = late_spills_next - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_OFF;
      running_reg <= 1'b0;
      stop_reg <= 1'b0;
      start_reg <= 1'b0;
      clear_reg <= 1'b0;
      sweep_source_reg <= 5'd0;
      sweep_count_reg <= 3'd0;
      spill_reg <= 1'b0;
      late_spills_reg <= 8'd0;
    end else begin
      state_reg <= state_next;
      running_reg <= running_next;
      stop_reg <= stop_next;
      start_reg <= start_next;
      clear_reg <= clear_next;
      sweep_source_reg <= sweep_source_next;
      sweep_count_reg <= sweep_count_next;
      spill_reg <= spill_next;
      late_spills_reg <= late_spills_next;
    end
  end

  assign tunnel_running = running_reg;
  assign evt[`SYW_EV_TX_FRAME] = frame_done;
  assign evt[`SYW_EV_TX_SPILL] = spill_reg;

endmodule
