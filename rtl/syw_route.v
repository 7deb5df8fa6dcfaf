`include "syw_defs.vh"

module syw_route #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // lookups, source p at bit p-1, the tunnel receiver is source N_LINKS+2
    input  wire [                     N_LINKS+1:0] lookup_valid,
    input  wire [     `SYW_ADDR_W*(N_LINKS+2)-1:0] lookup_addr,
    output wire [                     N_LINKS+1:0] lookup_ready,
    output wire [                     N_LINKS+1:0] resp_valid,
    output wire [     (N_LINKS+2)*(N_LINKS+2)-1:0] resp_mask,
    output wire [                     N_LINKS+1:0] resp_delete,
    output wire [                     N_LINKS+1:0] resp_multi,
    output wire [`SYW_LK_STATUS_W*(N_LINKS+2)-1:0] resp_status,

    // per-source allowed destinations and output running status
    input wire [(N_LINKS+2)*(N_LINKS+2)-1:0] cfg_allowed,
    input wire [                N_LINKS+1:0] port_running,

    // table window: mask, delete, multi, valid from bit 0 up
    input  wire                   tbl_req,
    input  wire                   tbl_write,
    input  wire [`SYW_ADDR_W-1:0] tbl_addr,
    input  wire [    N_LINKS+4:0] tbl_wdata,
    output wire [    N_LINKS+4:0] tbl_rdata,
    output wire                   tbl_ack
);

  localparam N_PORTS = N_LINKS + 2;
  localparam AW = `SYW_ADDR_W;
  localparam SW = `SYW_LK_STATUS_W;
  localparam ENTRIES = `SYW_RT_ENTRIES;
  localparam COPIES = `SYW_RT_COPIES;
  localparam PER_COPY = `SYW_RT_LINKS_PER_COPY;
  localparam ENTRY_W = N_PORTS + 2;
  localparam DELETE_BIT = N_PORTS;
  localparam MULTI_BIT = N_PORTS + 1;
  localparam VALID_BIT = N_PORTS + 2;
  localparam [AW-1:0] FIRST_LOGICAL = `SYW_ADDR_LOGICAL_FIRST;

  // table window
  reg tbl_read_reg;
  reg [AW-1:0] tbl_index_reg;
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] valid_next;

  wire [AW-1:0] tbl_index = tbl_addr - FIRST_LOGICAL;
  wire tbl_in_range = tbl_addr >= FIRST_LOGICAL;
  wire tbl_write_now = tbl_req && tbl_write && !tbl_read_reg;
  wire tbl_read_now = tbl_req && !tbl_write && !tbl_read_reg;
  wire [ENTRY_W-1:0] copy3_rdata;

  assign tbl_ack   = tbl_write_now || tbl_read_reg;
  assign tbl_rdata = {valid_reg[tbl_index_reg], copy3_rdata};

  always @* begin
    valid_next = valid_reg;
    if (tbl_write_now && tbl_in_range) begin
      valid_next[tbl_index] = tbl_wdata[VALID_BIT];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_read_reg <= 1'b0;
      tbl_index_reg <= {AW{1'b0}};
      valid_reg <= {ENTRIES{1'b0}};
    end else begin
      tbl_read_reg <= tbl_read_now;
      if (tbl_read_now) begin
        tbl_index_reg <= tbl_index;
      end
      valid_reg <= valid_next;
    end
  end

  // table copies, each serving its own group of sources
  genvar c;
  genvar k;
  generate
    for (c = 0; c < COPIES; c = c + 1) begin : g_copy
      localparam FIRST = (c < COPIES - 1) ? PER_COPY * c : N_LINKS;
      localparam LINKS_LEFT = N_LINKS - PER_COPY * c;
      localparam COUNT = (c == COPIES - 1) ? 2 :
          (LINKS_LEFT >= PER_COPY) ? PER_COPY : (LINKS_LEFT > 0) ? LINKS_LEFT : 0;
      localparam IS_READER = c == COPIES - 1;

      if (COUNT > 0) begin : g_used
        wire    [  COUNT-1:0] request;
        wire    [  COUNT-1:0] pick;
        wire                  take;
        reg     [     AW-1:0] pick_addr;
        reg     [N_PORTS-1:0] pick_allowed;

        reg                   lookup_reg;
        reg     [  COUNT-1:0] pick_reg;
        reg     [     AW-1:0] index_reg;
        reg     [  COUNT-1:0] resp_valid_reg;
        reg     [  COUNT-1:0] resp_valid_next;
        reg     [N_PORTS-1:0] resp_mask_reg;
        reg     [N_PORTS-1:0] resp_mask_next;
        reg                   resp_delete_reg;
        reg                   resp_multi_reg;
        reg     [     SW-1:0] resp_status_reg;
        reg     [     SW-1:0] resp_status_next;

        wire                  ram_ce;
        wire    [     AW-1:0] ram_addr;
        wire    [ENTRY_W-1:0] ram_rdata;
        integer               addr_source;
        integer               allowed_source;

        // arbitration, a table access takes the cycle
        wire                  table_owns = tbl_write_now || (IS_READER && tbl_read_now);
        assign request = lookup_valid[FIRST+:COUNT] & {COUNT{!table_owns}};
        assign take = |request;
        assign lookup_ready[FIRST+:COUNT] = pick;

        syw_rr_arb #(
            .N(COUNT)
        ) u_arb (
            .clk(clk),
            .rst_n(rst_n),
            .req(request),
            .advance(take),
            .grant(pick)
        );

        always @* begin
          pick_addr = {AW{1'b0}};
          for (addr_source = 0; addr_source < COUNT; addr_source = addr_source + 1) begin
            pick_addr = pick_addr | ({AW{pick[addr_source]}} & lookup_addr[AW*(FIRST+addr_source)+:AW]);
          end
        end

        assign ram_ce   = take || tbl_write_now || (IS_READER && tbl_read_now);
        assign ram_addr = table_owns ? tbl_index : pick_addr - FIRST_LOGICAL;

        syw_ram_1rw #(
            .WORDS (ENTRIES),
            .WIDTH (ENTRY_W),
            .ADDR_W(AW)
        ) u_table (
            .clk(clk),
            .ce(ram_ce),
            .we(tbl_write_now),
            .addr(ram_addr),
            .wdata(tbl_wdata[ENTRY_W-1:0]),
            .rdata(ram_rdata)
        );

        // result of the lookup read in the previous cycle
        wire [N_PORTS-1:0] entry_mask = ram_rdata[N_PORTS-1:0];
        wire entry_valid = valid_reg[index_reg];
        wire entry_multi = ram_rdata[MULTI_BIT];
        wire [N_PORTS-1:0] running = entry_mask & port_running;
        wire unmapped = !entry_valid || entry_mask == {N_PORTS{1'b0}};
        wire denied = |(entry_mask & ~pick_allowed);
        wire several = |(entry_mask & (entry_mask - 1'b1));

        always @* begin
          pick_allowed = {N_PORTS{1'b0}};
          for (
              allowed_source = 0; allowed_source < COUNT; allowed_source = allowed_source + 1
          ) begin
            pick_allowed = pick_allowed | ({N_PORTS{pick_reg[allowed_source]}} & cfg_allowed[N_PORTS*(FIRST+allowed_source)+:N_PORTS]);
          end
        end

        always @* begin
          resp_valid_next  = lookup_reg ? pick_reg : {COUNT{1'b0}};
          resp_mask_next   = entry_mask;
          resp_status_next = `SYW_LK_OK;
          if (unmapped) begin
            resp_status_next = `SYW_LK_UNMAPPED;
          end else if (denied) begin
            resp_status_next = `SYW_LK_DENIED;
          end else if (!entry_multi && several) begin
            resp_mask_next = running;
            if (running == {N_PORTS{1'b0}}) begin
              resp_status_next = `SYW_LK_NO_MEMBER;
            end
          end
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            lookup_reg <= 1'b0;
            pick_reg <= {COUNT{1'b0}};
            index_reg <= {AW{1'b0}};
            resp_valid_reg <= {COUNT{1'b0}};
            resp_mask_reg <= {N_PORTS{1'b0}};
            resp_delete_reg <= 1'b0;
            resp_multi_reg <= 1'b0;
            resp_status_reg <= `SYW_LK_OK;
          end else begin
            lookup_reg <= take;
            pick_reg <= pick;
            index_reg <= ram_addr;
            resp_valid_reg <= resp_valid_next;
            resp_mask_reg <= resp_mask_next;
            resp_delete_reg <= ram_rdata[DELETE_BIT];
            resp_multi_reg <= entry_multi;
            resp_status_reg <= resp_status_next;
          end
        end

        for (k = 0; k < COUNT; k = k + 1) begin : g_source
          assign resp_valid[FIRST+k] = resp_valid_reg[k];
          assign resp_mask[N_PORTS*(FIRST+k)+:N_PORTS] = resp_mask_reg;
          assign resp_delete[FIRST+k] = resp_delete_reg;
          assign resp_multi[FIRST+k] = resp_multi_reg;
          assign resp_status[SW*(FIRST+k)+:SW] = resp_status_reg;
        end

        if (IS_READER) begin : g_reader
          assign copy3_rdata = ram_rdata;
        end
      end
    end
  endgenerate

endmodule
