`include "syw_defs.vh"

module syw_route_check #(
    parameter int N_LINKS = 24
) (
    input logic                               clk,
    input logic                               design_rst_n,
    input logic [                N_LINKS+1:0] lookup_valid,
    input logic [`SYW_ADDR_W*(N_LINKS+2)-1:0] lookup_addr,
    input logic [                N_LINKS+1:0] lookup_ready,
    input logic [                N_LINKS+1:0] resp_valid,
    input logic                               tbl_req,
    input logic                               tbl_ack
);

  `include "syw_check_reset.svh"

  localparam int N_PORTS = N_LINKS + 2;
  localparam int AW = `SYW_ADDR_W;
  localparam int PER_COPY = `SYW_RT_LINKS_PER_COPY;
  localparam int COPIES = `SYW_RT_COPIES;

  function automatic int copy_of(input int source);
    return source < N_LINKS ? source / PER_COPY : COPIES - 1;
  endfunction

  logic [1:0] past_depth;
  always_ff @(posedge clk) begin
    if (!rst_n) past_depth <= 2'd0;
    else if (past_depth != 2'd2) past_depth <= past_depth + 2'd1;
  end

  wire [N_PORTS-1:0] accepted = lookup_valid & lookup_ready;

  a_table_ack :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ack |-> tbl_req);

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
      a_one_per_copy :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(accepted & members));
    end
  endgenerate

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
    .tbl_ack(tbl_ack)
);
