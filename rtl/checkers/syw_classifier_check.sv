`include "syw_defs.vh"

module syw_classifier_check #(
    parameter int N_LINKS = 24
) (
    input logic                           clk,
    input logic                           design_rst_n,
    input logic                           map_write,
    input logic [        `SYW_ADDR_W-1:0] map_addr,
    input logic [        `SYW_GMAP_W-1:0] map_wdata,
    input logic [        `SYW_GMAP_W-1:0] map_rdata,
    input logic [            N_LINKS-1:0] lk_req,
    input logic [`SYW_ADDR_W*N_LINKS-1:0] lk_pid,
    input logic [            N_LINKS-1:0] lk_ack,
    input logic [`SYW_GMAP_W*N_LINKS-1:0] lk_result
);

  `include "syw_check_reset.svh"

  localparam int AW = `SYW_ADDR_W;
  localparam int MW = `SYW_GMAP_W;
  localparam int GROUP = `SYW_CLASS_GROUP;
  localparam int GROUPS = `SYW_CLASS_GROUPS(N_LINKS);

  logic past_valid;
  always_ff @(posedge clk) past_valid <= rst_n;

  // reference map, written by the window alone
  logic [MW-1:0] map_model[256];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 256; i++) map_model[i] <= '0;
    end else if (map_write) begin
      map_model[map_addr] <= map_wdata;
    end
  end

  a_map_read :
  assert property (@(posedge clk) disable iff (!rst_n) map_rdata == map_model[map_addr]);

  genvar l;
  generate
    for (l = 0; l < N_LINKS; l = l + 1) begin : g_link
      // cycles the request has waited without being taken
      logic [3:0] waited;
      always_ff @(posedge clk) begin
        if (!rst_n || !lk_req[l] || lk_ack[l]) waited <= 4'd0;
        else if (waited != 4'hf) waited <= waited + 4'd1;
      end

      a_taken_in_time :
      assert property (@(posedge clk) disable iff (!rst_n) lk_req[l] && !lk_ack[l] |-> waited < 4'(GROUP));
      a_ack_requested :
      assert property (@(posedge clk) disable iff (!rst_n) lk_ack[l] |-> lk_req[l]);
      a_req_released :
      assert property (@(posedge clk) disable iff (!rst_n) lk_ack[l] |=> !lk_req[l]);
      // values are delayed by hand, because $past inside a generate loop
      // reads one value shared by every iteration in Verilator 5.052
      logic [AW-1:0] pid_d1;
      always_ff @(posedge clk) pid_d1 <= lk_pid[AW*l+:AW];

      a_req_held :
      assert property (@(posedge clk) disable iff (!rst_n)
        lk_req[l] && !lk_ack[l] |=> lk_req[l] && lk_pid[AW*l+:AW] == pid_d1);

      // the result is the entry of the take cycle, before a write in that cycle
      logic [MW-1:0] entry_d1;
      always_ff @(posedge clk) entry_d1 <= map_model[lk_pid[AW*l+:AW]];

      a_result :
      assert property (@(posedge clk) disable iff (!rst_n)
        past_valid && lk_ack[l] |-> lk_result[MW*l+:MW] == entry_d1);
    end

    for (l = 0; l < GROUPS; l = l + 1) begin : g_group
      localparam int FIRST = GROUP * l;
      localparam int SIZE = (N_LINKS - FIRST < GROUP) ? N_LINKS - FIRST : GROUP;

      wire [SIZE-1:0] waiting = lk_req[FIRST+:SIZE] & ~lk_ack[FIRST+:SIZE];

      a_ack_one_hot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lk_ack[FIRST+:SIZE]));

      if (SIZE == GROUP) begin : g_full
        c_group_contends :
        cover property (@(posedge clk) disable iff (!rst_n) &waiting);
      end
      c_take_at_write :
      cover property (@(posedge clk) disable iff (!rst_n) map_write && |waiting);
    end
  endgenerate

endmodule

bind syw_classifier syw_classifier_check #(
    .N_LINKS(N_LINKS)
) u_classifier_check (
    .clk(clk),
    .design_rst_n(rst_n),
    .map_write(map_write),
    .map_addr(map_addr),
    .map_wdata(map_wdata),
    .map_rdata(map_rdata),
    .lk_req(lk_req),
    .lk_pid(lk_pid),
    .lk_ack(lk_ack),
    .lk_result(lk_result)
);
