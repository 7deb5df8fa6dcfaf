`include "syw_defs.vh"

module syw_route_check #(
    parameter int N_LINKS = 24
) (
    input logic                                   clk,
    input logic                                   design_rst_n,
    input logic [                    N_LINKS+1:0] lookup_valid,
    input logic [    `SYW_ADDR_W*(N_LINKS+2)-1:0] lookup_addr,
    input logic [                    N_LINKS+1:0] lookup_ready,
    input logic [                    N_LINKS+1:0] resp_valid,
    input logic                                   tbl_req,
    input logic                                   tbl_write,
    input logic [                `SYW_ADDR_W-1:0] tbl_addr,
    input logic [                    N_LINKS+4:0] tbl_rdata,
    input logic                                   tbl_ack,
    input logic                                   tbl_err,
    input logic                                   tbl_ready,
    input logic                                   scrub_step,
    input logic                                   scrub_busy,
    input logic                                   scrub_wrap,
    input logic                                   inj_taken,
    input logic [                            3:0] ecc_corrected,
    input logic [                            3:0] ecc_uncorrectable,
    input logic [              4*`SYW_ADDR_W-1:0] ecc_index,
    input logic [         4*`SYW_ECC_FOUND_W-1:0] ecc_found,
    input logic [                            3:0] copy_ram_read,
    input logic [                            3:0] copy_ram_write,
    input logic [              4*`SYW_ADDR_W-1:0] copy_ram_addr,
    input logic                                   scrub_read,
    input logic                                   scrub_write,
    input logic                                   scrub_dropped,
    input logic [                            1:0] scrub_copy,
    input logic [                `SYW_ADDR_W-1:0] scrub_index
);

  `include "syw_check_reset.svh"

  localparam int N_PORTS = N_LINKS + 2;
  localparam int AW = `SYW_ADDR_W;
  localparam int FW = `SYW_ECC_FOUND_W;
  localparam int PER_COPY = `SYW_RT_LINKS_PER_COPY;
  localparam int COPIES = `SYW_RT_COPIES;
  localparam int ENTRIES = `SYW_RT_ENTRIES;

  function automatic int copy_of(input int source);
    return source < N_LINKS ? source / PER_COPY : COPIES - 1;
  endfunction

  function automatic bit copy_exists(input int copy);
    return copy == COPIES - 1 || N_LINKS > PER_COPY * copy;
  endfunction

  logic [1:0] past_depth;
  always_ff @(posedge clk) begin
    if (!rst_n) past_depth <= 2'd0;
    else if (past_depth != 2'd2) past_depth <= past_depth + 2'd1;
  end

  wire [N_PORTS-1:0] accepted = lookup_valid & lookup_ready;
  wire [AW-1:0] tbl_index = tbl_addr - AW'(`SYW_ADDR_LOGICAL_FIRST);
  wire window_write = tbl_req && tbl_write && tbl_ack;

  // cycles since reset, for the sweep
  logic [AW:0] since_reset;
  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != (AW + 1)'(ENTRIES)) since_reset <= since_reset + 1'b1;
  end

  // word read by the running scrub step and window writes to it since
  logic step_read;
  logic [1:0] read_copy;
  logic [AW-1:0] read_index;
  logic read_overwritten;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_read <= 1'b0;
      read_copy <= '0;
      read_index <= '0;
      read_overwritten <= 1'b0;
    end else begin
      if (scrub_step) step_read <= 1'b0;
      if (scrub_read) begin
        step_read <= 1'b1;
        read_copy <= scrub_copy;
        read_index <= scrub_index;
        read_overwritten <= 1'b0;
      end else if (window_write && tbl_index == read_index) begin
        read_overwritten <= 1'b1;
      end
    end
  end

  // lookups and window
  a_table_ack :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ack |-> tbl_req);
  a_table_ack_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ack |-> tbl_ready);
  a_table_err :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbl_err |-> tbl_ack && !tbl_write && tbl_rdata == '0);

  // sweep
  a_ready_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbl_ready == (since_reset == (AW + 1)'(ENTRIES)));
  a_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ready |=> tbl_ready);

  // scrubber handshake
  a_step_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_step |-> !scrub_busy && tbl_ready);
  a_step_starts :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_step |=> scrub_busy);
  a_busy_from_step :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(scrub_busy) |-> $past(scrub_step));
  a_read_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_read |-> scrub_busy && !step_read);
  a_step_reads :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(scrub_busy) |-> step_read);
  a_wrap_at_fall :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_wrap |-> $fell(scrub_busy));
  a_wrap_last_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_wrap |-> read_copy == 2'd3 && read_index == AW'(ENTRIES - 1));
  a_free_of_writes :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_read || scrub_write |-> !window_write);
  a_free_of_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_read || scrub_write |=> !(tbl_ack && !tbl_write));

  // write-back of the word read, never over a newer window write
  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_write |-> step_read && scrub_busy);
  a_write_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_write |-> !read_overwritten);
  a_write_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_write |-> copy_ram_write[read_copy] && copy_ram_addr[AW*read_copy+:AW] == read_index);

  // injection
  a_inject_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) inj_taken |-> window_write);

  genvar s;
  genvar c;
  generate
    for (s = 0; s < N_PORTS; s = s + 1) begin : g_source
      a_ready_valid :
      assert property (@(posedge clk) disable iff (!rst_n) lookup_ready[s] |-> lookup_valid[s]);
      a_lookup_held :
      assert property (@(posedge clk) disable iff (!rst_n)
        lookup_valid[s] && !lookup_ready[s] |=> lookup_valid[s] && $stable(
          lookup_addr[AW*s+:AW]
      ));
      a_response_timing :
      assert property (@(posedge clk) disable iff (!rst_n)
        past_depth == 2'd2 |-> resp_valid[s] == $past(
          accepted[s], 2
      ));
    end

    for (c = 0; c < COPIES; c = c + 1) begin : g_copy
      logic [N_PORTS-1:0] members;
      always_comb begin
        for (int n = 0; n < N_PORTS; n++) members[n] = copy_of(n) == c;
      end
      wire [FW-1:0] found = ecc_found[FW*c+:FW];

      a_one_per_copy :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(accepted & members));
      a_one_kind :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(ecc_corrected[c] && ecc_uncorrectable[c]));
      a_found_code :
      assert property (@(posedge clk) disable iff (!rst_n)
        ecc_corrected[c] || ecc_uncorrectable[c] |-> found != 2'd3);
      a_index_logical :
      assert property (@(posedge clk) disable iff (!rst_n)
        ecc_corrected[c] || ecc_uncorrectable[c] |-> ecc_index[AW*c+:AW] >= AW'(`SYW_ADDR_LOGICAL_FIRST));
      a_no_read_in_sweep :
      assert property (@(posedge clk) disable iff (!rst_n) copy_ram_read[c] |-> tbl_ready);

      if (copy_exists(c)) begin : g_exists
        a_sweep_writes :
        assert property (@(posedge clk) disable iff (!rst_n)
          !tbl_ready |-> copy_ram_write[c] && copy_ram_addr[AW*c+:AW] == since_reset[AW-1:0]);
        if (c != COPIES - 1) begin : g_link_copy
          a_window_event :
          assert property (@(posedge clk) disable iff (!rst_n)
            ecc_corrected[c] || ecc_uncorrectable[c] |-> found != `SYW_ECC_FOUND_WINDOW);
        end

        c_lookup_corrected :
        cover property (@(posedge clk) disable iff (!rst_n)
          ecc_corrected[c] && found == `SYW_ECC_FOUND_USE);
        c_lookup_uncorrectable :
        cover property (@(posedge clk) disable iff (!rst_n)
          ecc_uncorrectable[c] && found == `SYW_ECC_FOUND_USE);
        c_scrub_corrected :
        cover property (@(posedge clk) disable iff (!rst_n)
          ecc_corrected[c] && found == `SYW_ECC_FOUND_SCRUB);
      end else begin : g_missing
        a_missing_quiet :
        assert property (@(posedge clk) disable iff (!rst_n)
          !ecc_corrected[c] && !ecc_uncorrectable[c] && !copy_ram_read[c] && !copy_ram_write[c]);
      end
    end
  endgenerate

  // cover points
  c_write_back_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_dropped);
  c_write_back_made :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_write);
  c_lookup_in_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) |accepted && !tbl_ready);
  c_window_waits_for_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) tbl_req && !tbl_ready);
  c_window_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) tbl_err);
  c_scrub_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_wrap);

endmodule

bind syw_route syw_route_check #(
    .N_LINKS(N_LINKS)
) u_route_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .lookup_valid(lookup_valid),
    .lookup_addr(lookup_addr),
    .lookup_ready(lookup_ready),
    .resp_valid(resp_valid),
    .tbl_req(tbl_req),
    .tbl_write(tbl_write),
    .tbl_addr(tbl_addr),
    .tbl_rdata(tbl_rdata),
    .tbl_ack(tbl_ack),
    .tbl_err(tbl_err),
    .tbl_ready(tbl_ready),
    .scrub_step(scrub_step),
    .scrub_busy(scrub_busy),
    .scrub_wrap(scrub_wrap),
    .inj_taken(inj_taken),
    .ecc_corrected(ecc_corrected),
    .ecc_uncorrectable(ecc_uncorrectable),
    .ecc_index(ecc_index),
    .ecc_found(ecc_found),
    .copy_ram_read(copy_ram_read),
    .copy_ram_write(copy_ram_write),
    .copy_ram_addr(copy_ram_addr),
    .scrub_read(scrub_read),
    .scrub_write(scrub_write),
    .scrub_dropped(scrub_dropped),
    .scrub_copy(scrub_copy_reg),
    .scrub_index(scrub_index_reg)
);
