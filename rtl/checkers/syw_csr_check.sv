`include "syw_defs.vh"

module syw_csr_check #(
    parameter N_LINKS = 24,
    parameter COUNTS  = 2 * (2 * (N_LINKS + 2) + 30 + N_LINKS)
) (
    input wire        clk,
    input wire        design_rst_n,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [15:0] paddr,
    input wire [31:0] pwdata,
    input wire        pready,
    input wire        pslverr,
    input wire [31:0] prdata,
    input wire        rt_req,
    input wire        rt_ack,
    input wire        sch_write,
    input wire        pid_write,
    input wire        gmap_write,
    input wire        swap_req,
    input wire        cfg_dts_write,
    input wire        cfg_master,
    input wire        cfg_backbone,
    input wire        irq,
    input wire [19:0] irq_status,
    input wire [19:0] irq_enable,

    // table protection
    input wire        rt_ready,
    input wire        sch_ready,
    input wire        rt_err,
    input wire        sch_err,
    input wire        rt_scrub_step,
    input wire        rt_scrub_busy,
    input wire        rt_scrub_wrap,
    input wire        sch_scrub_step,
    input wire        sch_scrub_busy,
    input wire        sch_scrub_wrap,
    input wire        scrub_due,
    input wire        schedule_phase,
    input wire [31:0] scrub_pass,
    input wire [18:0] ecc_log,
    input wire        ecc_uncorrectable,
    input wire        ecc_found,
    input wire        inject_arm,
    input wire        inject_store,
    input wire        rt_inj_taken,
    input wire        sch_inj_taken,

    // counter pipeline
    input wire              count_request,
    input wire [       6:0] count_word,
    input wire [COUNTS-1:0] count_wrap,

    // schedule window
    input wire                                  sch_read,
    input wire [               `SYW_SLOT_W-1:0] sch_row,
    input wire [                   N_LINKS+3:0] sch_wmask,
    input wire [`SYW_CLASS_GROUPS(N_LINKS)-1:0] sch_class_sel,
    input wire [                 4*N_LINKS-1:0] sch_class_wdata,
    input wire [                 4*N_LINKS-1:0] sch_class_rdata
);

  `include "syw_check_reset.svh"
  localparam NP = N_LINKS + 2;
  localparam GROUPS = `SYW_CLASS_GROUPS(N_LINKS);
  localparam WORD_W = `SYW_CLASS_WORD_W;
  localparam GLOBAL_COUNTS = 59;
  localparam COUNT_WORDS = 2 * NP + (GLOBAL_COUNTS + 1) / 2 + N_LINKS;
  localparam DRAIN_GAP = 2 * COUNT_WORDS;

  wire setup = psel && !penable;
  wire access = psel && penable;
  wire aligned = paddr[1:0] == 2'b00;
  wire route_window = paddr[15:10] == 6'b000100 && paddr[9:2] >= 8'd32;
  wire schedule_window = paddr[15:9] == 7'b0010000;
  wire class_window = paddr[15:10] == 6'b001001;
  wire class_mapped = class_window && 32'(paddr[3:2]) < GROUPS;
  wire map_window = paddr[15:10] == 6'b001100;
  wire guard_map_window = paddr[15:10] == 6'b001101;
  wire port_count = paddr[15:9] == 7'b0000100 && {25'd0, paddr[8:2]} < 4 * NP;
  wire global_count = paddr[15:8] == 8'h0A && 32'(paddr[7:2]) < GLOBAL_COUNTS;
  wire protocol_count = paddr[15:8] == 8'h0C && 32'(paddr[7:2]) < 2 * N_LINKS;
  wire count_read = aligned && !pwrite && (port_count || global_count || protocol_count);
  wire window = aligned && (route_window || schedule_window || class_mapped || map_window
                            || guard_map_window);
  wire table_window = aligned && (route_window || schedule_window || class_mapped);
  wire tables_ready = rt_ready && sch_ready;
  wire read_done = access && pready && !pwrite;

  // bus master
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) access && !$past(access) |-> $past(setup));

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> access);

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !pready |=> $stable(paddr) && $stable(pwrite) && $stable(pwdata));

  // slave
  a_no_ready_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !design_rst_n |-> !pready);

  a_registers_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && $past(setup) && !window && !count_read |-> pready);

  // counter reads complete two cycles after the first access cycle
  logic setup_before;
  logic first_before;
  wire  first_access = access && setup_before;
  wire  second_access = access && first_before;

  always_ff @(posedge clk) begin
    setup_before <= setup;
    first_before <= first_access;
  end

  a_count_read_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_read && (first_access || second_access) |-> !pready);

  a_count_read_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_read && access && $past(second_access) |-> pready);

  a_window_waits :
  assert property (@(posedge clk) disable iff (!rst_n) access && $past(setup) && window |-> !pready);

  a_error_on_completion :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access && pready);

  a_window_write_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) access && window && pwrite |-> !pslverr);

  a_map_no_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && aligned && (map_window || guard_map_window) |-> !pslverr);

  // class mask words of groups that do not exist are not mapped
  a_class_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && aligned && class_window && !class_mapped |-> pready && pslverr);

  // a table window read with an error completes with pslverr and reads zero
  a_route_error_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rt_req && rt_ack && rt_err && !pwrite |=> pslverr && prdata == 32'd0);

  a_schedule_error_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_read |=> (sch_err == pslverr) && (!sch_err || prdata == 32'd0));

  // table windows wait for the initialization sweeps
  a_window_waits_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && table_window && !tables_ready |-> !pready);

  a_table_request_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (rt_req || sch_read) |-> tables_ready);

  // routing table request held to its acknowledge
  a_table_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) rt_req && !rt_ack |=> rt_req);

  a_table_request_ends :
  assert property (@(posedge clk) disable iff (!rst_n) rt_req && rt_ack |=> !rt_req);

  a_table_request_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) rt_req |-> access);

  // single-cycle pulses
  a_sch_write_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sch_write |=> !sch_write);

  a_pid_write_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pid_write |=> !pid_write);

  a_guard_map_write_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) gmap_write |=> !gmap_write);

  a_guard_map_write_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      gmap_write |-> access && pready && pwrite && aligned && guard_map_window);

  a_swap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req |=> !swap_req);

  a_dts_write_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_dts_write |=> !cfg_dts_write);

  // Counter drain: a request takes the pipeline in one cycle and never in two
  // in a row, so every word is drained within DRAIN_GAP cycles and no
  // pre-counter wraps.
  a_count_request_single :
  assert property (@(posedge clk) disable iff (!rst_n) count_request |=> !count_request);

  a_count_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) count_wrap == '0);

  logic [7:0] drain_age[COUNT_WORDS];
  logic       drain_late;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < COUNT_WORDS; w++) drain_age[w] <= 8'd0;
    end else begin
      for (int w = 0; w < COUNT_WORDS; w++) begin
        drain_age[w] <= 32'(count_word) == w ? 8'd0 : drain_age[w] + 8'd1;
      end
    end
  end

  always_comb begin
    drain_late = 1'b0;
    for (int w = 0; w < COUNT_WORDS; w++) drain_late |= 32'(drain_age[w]) >= DRAIN_GAP;
  end

  a_count_drain_gap :
  assert property (@(posedge clk) disable iff (!rst_n) !drain_late);

  // a schedule row is read once an access, the cycle before completion
  a_sch_read_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_read |-> access && !pwrite && !pready ##1 access && pready);

  // a schedule access names exactly one word: the allowed mask, the protocol
  // field or one class mask word
  wire mask_named = |sch_wmask[N_LINKS:0];
  wire proto_named = |sch_wmask[N_LINKS+3:N_LINKS+1];

  a_schedule_one_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_read || sch_write |-> $countones({mask_named, proto_named, sch_class_sel}) == 1);

  // the class mask word named, with the bits of links above N_LINKS zero
  logic [WORD_W*GROUPS-1:0] class_wdata_wide;
  logic [WORD_W*GROUPS-1:0] class_rdata_wide;
  logic [WORD_W*GROUPS-1:0] class_links_wide;
  logic [WORD_W-1:0] class_wdata_word;
  logic [WORD_W-1:0] class_links_word;
  logic [WORD_W-1:0] class_rdata_word;

  always_comb begin
    class_wdata_wide = '0;
    class_rdata_wide = '0;
    class_links_wide = '0;
    class_wdata_wide[4*N_LINKS-1:0] = sch_class_wdata;
    class_rdata_wide[4*N_LINKS-1:0] = sch_class_rdata;
    class_links_wide[4*N_LINKS-1:0] = '1;
    class_wdata_word = '0;
    class_links_word = '0;
    class_rdata_word = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (sch_class_sel[g]) begin
        class_wdata_word = class_wdata_wide[WORD_W*g+:WORD_W];
        class_links_word = class_links_wide[WORD_W*g+:WORD_W];
      end
      if (32'(paddr[3:2]) == g) class_rdata_word = class_rdata_wide[WORD_W*g+:WORD_W];
    end
  end

  a_class_write_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_write && |sch_class_sel |->
          class_wdata_word == ($past(pwdata[WORD_W-1:0]) & class_links_word)
          && 32'(sch_class_sel) == 32'd1 << $past(paddr[3:2]));

  a_schedule_write_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_write |-> sch_row == ($past(class_window) ? $past(paddr[9:4]) : $past(paddr[8:3])));

  a_class_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_read && class_mapped |=> pslverr || prdata == {{(32 - WORD_W) {1'b0}}, class_rdata_word});

  // scrub pacer: steps are single pulses to an idle, initialized unit of
  // the current phase
  a_rt_step_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rt_scrub_step |-> !rt_scrub_busy && rt_ready && !schedule_phase);

  a_sch_step_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_scrub_step |-> !sch_scrub_busy && sch_ready && schedule_phase);

  a_step_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rt_scrub_step || sch_scrub_step) |=> !(rt_scrub_step || sch_scrub_step));

  a_route_phase_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      !schedule_phase && rt_scrub_wrap |=> schedule_phase);

  a_pass_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_pass != $past(scrub_pass) |-> scrub_pass == $past(scrub_pass) + 32'd1
          && $past(schedule_phase && sch_scrub_wrap));

  // error log: held until cleared, except that an uncorrectable error
  // replaces a corrected one
  wire log_clear = access && pready && pwrite && paddr == 16'h0068 && pwdata[0];
  wire log_upgrade = ecc_log[0] && !ecc_log[1] && ecc_uncorrectable;

  // FIELD marks the protocol field among the schedule words, and a routing
  // entry names no word
  a_log_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      ecc_log[0] |-> ecc_log[5] == (ecc_log[2] && ecc_log[18:16] == `SYW_SCH_FIELD_PROTO)
          && (ecc_log[2] || ecc_log[18:16] == '0));

  a_log_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ecc_log[0] && !log_clear && !log_upgrade |=> $stable(ecc_log));

  a_log_upgrade :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_upgrade && !log_clear |=> ecc_log[0] && ecc_log[1]);

  a_log_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!ecc_log[0] || log_clear) && ecc_found |=> ecc_log[0]);

  // injection ARM falls only when the armed store takes the error
  wire inject_write = access && pready && pwrite && paddr == 16'h006C;

  a_arm_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_arm && !inject_write && !(inject_store ? sch_inj_taken : rt_inj_taken) |=> inject_arm);

  a_arm_taken_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_arm && !inject_write && (inject_store ? sch_inj_taken : rt_inj_taken) |=> !inject_arm);

  // interrupt output
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  // backbone mode overrides MASTER, so at most one time mode output is high
  a_time_mode_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(cfg_master && cfg_backbone));


  // cover points
  // A setup phase sampled at the reset release edge or at the edge after it
  // falls in the first cycle after reset.
  logic rst_n_q;
  logic rst_n_qq;
  always_ff @(posedge clk) begin
    rst_n_q  <= rst_n;
    rst_n_qq <= rst_n_q;
  end

  c_access_first_cycle :
  cover property (@(posedge clk) rst_n && !rst_n_qq && psel && !penable);

  c_log_replaced :
  cover property (@(posedge clk) disable iff (!rst_n) log_upgrade && !log_clear);

  c_route_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr && route_window && aligned);

  c_schedule_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr && schedule_window && aligned);

  c_pacer_waits_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      scrub_due && (schedule_phase ? sch_scrub_busy : rt_scrub_busy));

  c_pass_counted :
  cover property (@(posedge clk) disable iff (!rst_n) schedule_phase && sch_scrub_wrap);

  c_window_waits_ready :
  cover property (@(posedge clk) disable iff (!rst_n) access && table_window && !tables_ready);

  c_class_window_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      access && pready && pwrite && aligned && class_mapped);

  c_class_window_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_done && aligned && class_mapped && !pslverr);

  c_guard_map_write :
  cover property (@(posedge clk) disable iff (!rst_n) gmap_write);

  c_guard_map_read :
  cover property (@(posedge clk) disable iff (!rst_n) read_done && aligned && guard_map_window);

  c_class_count_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_done && aligned && protocol_count && !paddr[2]);

  c_unclassified_count_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_done && aligned && protocol_count && paddr[2]);

  c_class_total_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_done && paddr == 16'h0A00 + 16'd4 * 16'd49);

  c_unclassified_total_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_done && paddr == 16'h0A00 + 16'd4 * 16'd50);

endmodule

bind syw_csr syw_csr_check #(
    .N_LINKS(N_LINKS)
) u_csr_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .psel(s_apb_psel),
    .penable(s_apb_penable),
    .pwrite(s_apb_pwrite),
    .paddr(s_apb_paddr),
    .pwdata(s_apb_pwdata),
    .pready(s_apb_pready),
    .pslverr(s_apb_pslverr),
    .prdata(s_apb_prdata),
    .rt_req(rt_req),
    .rt_ack(rt_ack),
    .sch_write(sch_write),
    .pid_write(pid_write),
    .gmap_write(gmap_write),
    .swap_req(swap_req),
    .cfg_dts_write(cfg_dts_write),
    .cfg_master(cfg_master),
    .cfg_backbone(cfg_backbone),
    .irq(irq),
    .irq_status(u_global.irq_status_reg),
    .irq_enable(u_global.irq_enable_reg),
    .count_request(u_count.request),
    .count_word(7'(u_count.selected_word)),
    .count_wrap(u_count.pending_wrap),
    .sch_read(sch_read),
    .sch_row(sch_row),
    .sch_wmask(sch_wmask),
    .sch_class_sel(sch_class_sel),
    .sch_class_wdata(sch_class_wdata),
    .sch_class_rdata(sch_class_rdata),
    .rt_ready(rt_ready),
    .sch_ready(sch_ready),
    .rt_err(rt_err),
    .sch_err(sch_err),
    .rt_scrub_step(rt_scrub_step),
    .rt_scrub_busy(rt_scrub_busy),
    .rt_scrub_wrap(rt_scrub_wrap),
    .sch_scrub_step(sch_scrub_step),
    .sch_scrub_busy(sch_scrub_busy),
    .sch_scrub_wrap(sch_scrub_wrap),
    .scrub_due(u_ecc.due),
    .schedule_phase(u_ecc.schedule_phase_reg),
    .scrub_pass(u_ecc.pass_reg),
    .ecc_log(u_ecc.log_reg),
    .ecc_uncorrectable(|{rt_ecc_uncorrectable, sch_ecc_uncorrectable}),
    .ecc_found(|{rt_ecc_corrected, rt_ecc_uncorrectable, sch_ecc_corrected, sch_ecc_uncorrectable}),
    .inject_arm(u_ecc.inject_reg[0]),
    .inject_store(u_ecc.inject_reg[2]),
    .rt_inj_taken(rt_inj_taken),
    .sch_inj_taken(sch_inj_taken)
);
