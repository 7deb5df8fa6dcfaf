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
    output wire                   tbl_ack,
    output wire                   tbl_err,
    output wire                   tbl_ready,

    // scrubber steps
    input  wire scrub_step,
    output wire scrub_busy,
    output wire scrub_wrap,

    // error injection into the next window write
    input  wire                      inj_arm,
    input  wire                      inj_double,
    input  wire [               1:0] inj_copy,
    input  wire [`SYW_ECC_BIT_W-1:0] inj_bit_a,
    input  wire [`SYW_ECC_BIT_W-1:0] inj_bit_b,
    output wire                      inj_taken,

    // errors found, per copy
    output wire [                   3:0] ecc_corrected,
    output wire [                   3:0] ecc_uncorrectable,
    output wire [     4*`SYW_ADDR_W-1:0] ecc_index,
    output wire [4*`SYW_ECC_FOUND_W-1:0] ecc_found
);

  localparam N_PORTS = N_LINKS + 2;
  localparam AW = `SYW_ADDR_W;
  localparam SW = `SYW_LK_STATUS_W;
  localparam FW = `SYW_ECC_FOUND_W;
  localparam BW = `SYW_ECC_BIT_W;
  localparam ENTRIES = `SYW_RT_ENTRIES;
  localparam COPIES = `SYW_RT_COPIES;
  localparam PER_COPY = `SYW_RT_LINKS_PER_COPY;
  localparam DATA_W = N_PORTS + 3;
  localparam CODE_W = DATA_W + `SYW_ECC_CHECK_W(DATA_W);
  localparam DELETE_BIT = N_PORTS;
  localparam MULTI_BIT = N_PORTS + 1;
  localparam VALID_BIT = N_PORTS + 2;
  localparam [AW-1:0] FIRST_LOGICAL = `SYW_ADDR_LOGICAL_FIRST;
  localparam [AW-1:0] LAST_INDEX = ENTRIES - 1;

  // lookup sources of each copy, zero for a copy without links
  function integer copy_count;
    input integer copy;
    integer links_left;
    begin
      links_left = N_LINKS - PER_COPY * copy;
      if (copy == COPIES - 1) copy_count = 2;
      else if (links_left >= PER_COPY) copy_count = PER_COPY;
      else if (links_left > 0) copy_count = links_left;
      else copy_count = 0;
    end
  endfunction

  localparam [1:0] AFTER_COPY_0 = copy_count(1) > 0 ? 2'd1 : copy_count(2) > 0 ? 2'd2 : 2'd3;
  localparam [1:0] AFTER_COPY_1 = copy_count(2) > 0 ? 2'd2 : 2'd3;

  localparam [1:0] SCRUB_IDLE = 2'd0;
  localparam [1:0] SCRUB_READ = 2'd1;
  localparam [1:0] SCRUB_DECODE = 2'd2;
  localparam [1:0] SCRUB_WRITE = 2'd3;

  // initialization sweep
  reg tbl_ready_reg;
  reg [AW-1:0] sweep_index_reg;
  wire sweeping = !tbl_ready_reg;

  assign tbl_ready = tbl_ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_ready_reg <= 1'b0;
      sweep_index_reg <= {AW{1'b0}};
    end else if (sweeping) begin
      sweep_index_reg <= sweep_index_reg + 1'b1;
      if (sweep_index_reg == LAST_INDEX) begin
        tbl_ready_reg <= 1'b1;
      end
    end
  end

  // table window
  reg tbl_read_reg;

  wire [AW-1:0] tbl_index = tbl_addr - FIRST_LOGICAL;
  wire tbl_write_now = tbl_req && tbl_write && !tbl_read_reg && tbl_ready_reg;
  wire tbl_read_now = tbl_req && !tbl_write && !tbl_read_reg && tbl_ready_reg;
  wire [DATA_W-1:0] copy3_data;
  wire copy3_uncorrectable;

  assign tbl_ack   = tbl_write_now || tbl_read_reg;
  assign tbl_err   = tbl_read_reg && copy3_uncorrectable;
  assign tbl_rdata = copy3_uncorrectable ? {DATA_W{1'b0}} : copy3_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_read_reg <= 1'b0;
    end else begin
      tbl_read_reg <= tbl_read_now;
    end
  end

  // window code word and the injected flips
  wire [CODE_W-1:0] window_code;
  reg  [CODE_W-1:0] inject_flips;
  integer flip_bit;

  syw_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_window_enc (
      .data(tbl_wdata),
      .code(window_code)
  );

  always @* begin
    for (flip_bit = 0; flip_bit < CODE_W; flip_bit = flip_bit + 1) begin
      inject_flips[flip_bit] = (inj_bit_a == flip_bit[BW-1:0]) ^
          (inj_double && inj_bit_b == flip_bit[BW-1:0]);
    end
  end

  assign inj_taken = tbl_write_now && inj_arm;

  // scrubber
  reg [1:0] scrub_state_reg;
  reg [1:0] scrub_copy_reg;
  reg [AW-1:0] scrub_index_reg;
  reg [DATA_W-1:0] scrub_data_reg;
  reg scrub_wrap_reg;
  reg [1:0] scrub_copy_next;
  wire [COPIES-1:0] copy_take;
  wire [COPIES-1:0] copy_corrected;
  wire [DATA_W*COPIES-1:0] copy_data;
  wire [CODE_W-1:0] scrub_code;

  wire scrub_free = !tbl_write_now && !tbl_read_now && !copy_take[scrub_copy_reg];
  wire scrub_read = scrub_state_reg == SCRUB_READ && scrub_free;
  wire scrub_write = scrub_state_reg == SCRUB_WRITE && scrub_free;
  wire scrub_overwritten = tbl_write_now && tbl_index == scrub_index_reg;
  wire scrub_repair = scrub_state_reg == SCRUB_DECODE && copy_corrected[scrub_copy_reg];
  wire scrub_dropped = (scrub_repair || scrub_state_reg == SCRUB_WRITE) && scrub_overwritten;
  wire scrub_done = (scrub_state_reg == SCRUB_DECODE && (!scrub_repair || scrub_overwritten)) ||
      (scrub_state_reg == SCRUB_WRITE && (scrub_overwritten || scrub_free));
  wire scrub_last = scrub_copy_reg == 2'd3 && scrub_index_reg == LAST_INDEX;

  assign scrub_busy = scrub_state_reg != SCRUB_IDLE;
  assign scrub_wrap = scrub_wrap_reg;

  syw_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_scrub_enc (
      .data(scrub_data_reg),
      .code(scrub_code)
  );

  always @* begin
    case (scrub_copy_reg)
      2'd0: scrub_copy_next = AFTER_COPY_0;
      2'd1: scrub_copy_next = AFTER_COPY_1;
      2'd2: scrub_copy_next = 2'd3;
      default: scrub_copy_next = 2'd0;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_state_reg <= SCRUB_IDLE;
      scrub_copy_reg <= 2'd0;
      scrub_index_reg <= {AW{1'b0}};
      scrub_data_reg <= {DATA_W{1'b0}};
      scrub_wrap_reg <= 1'b0;
    end else begin
      scrub_wrap_reg <= scrub_done && scrub_last;
      case (scrub_state_reg)
        SCRUB_IDLE: begin
          if (scrub_step && tbl_ready_reg) begin
            scrub_state_reg <= SCRUB_READ;
          end
        end
        SCRUB_READ: begin
          if (scrub_read) begin
            scrub_state_reg <= SCRUB_DECODE;
          end
        end
        SCRUB_DECODE: begin
          scrub_data_reg <= copy_data[DATA_W*scrub_copy_reg+:DATA_W];
          if (scrub_repair && !scrub_overwritten) begin
            scrub_state_reg <= SCRUB_WRITE;
          end
        end
        default: ;
      endcase
      if (scrub_done) begin
        scrub_state_reg <= SCRUB_IDLE;
        if (scrub_index_reg == LAST_INDEX) begin
          scrub_index_reg <= {AW{1'b0}};
          scrub_copy_reg  <= scrub_copy_next;
        end else begin
          scrub_index_reg <= scrub_index_reg + 1'b1;
        end
      end
    end
  end

  // address of the sweep, window and scrubber accesses
  wire [AW-1:0] side_addr = sweeping ? sweep_index_reg :
      (tbl_write_now || tbl_read_now) ? tbl_index : scrub_index_reg;

  // RAM accesses, seen by the route checker
  wire [COPIES-1:0] copy_ram_read;
  wire [COPIES-1:0] copy_ram_write;
  wire [AW*COPIES-1:0] copy_ram_addr;

  // table copies, each serving its own group of sources
  genvar c;
  genvar k;
  generate
    for (c = 0; c < COPIES; c = c + 1) begin : g_copy
      localparam FIRST = (c < COPIES - 1) ? PER_COPY * c : N_LINKS;
      localparam COUNT = copy_count(c);
      localparam IS_READER = c == COPIES - 1;

      if (COUNT > 0) begin : g_used
        wire    [  COUNT-1:0] request;
        wire    [  COUNT-1:0] pick;
        wire                  take;
        reg     [     AW-1:0] pick_addr;
        reg     [N_PORTS-1:0] pick_allowed;

        reg                   lookup_reg;
        reg                   early_reg;
        reg                   use_read_reg;
        reg                   scrub_read_reg;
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

        reg                   ecc_corrected_reg;
        reg                   ecc_uncorrectable_reg;
        reg     [     AW-1:0] ecc_index_reg;
        reg     [     FW-1:0] ecc_found_reg;

        wire                  ram_ce;
        wire                  ram_we;
        wire    [     AW-1:0] ram_addr;
        wire    [ CODE_W-1:0] ram_wdata;
        wire    [ CODE_W-1:0] ram_rdata;
        integer               addr_source;
        integer               allowed_source;

        // arbitration, a table access takes the cycle
        wire                  table_owns = tbl_write_now || (IS_READER && tbl_read_now);
        assign request = lookup_valid[FIRST+:COUNT] & {COUNT{!table_owns}};
        assign take = |request;
        assign lookup_ready[FIRST+:COUNT] = pick;
        assign copy_take[c] = take;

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

        // lookups during the sweep are answered without a read
        wire use_read = take && tbl_ready_reg;
        wire scrub_here = scrub_copy_reg == c;
        wire scrub_write_here = scrub_write && scrub_here;
        wire [CODE_W-1:0] inject_here = (inj_arm && inj_copy == c) ? inject_flips : {CODE_W{1'b0}};

        assign ram_ce = use_read || table_owns || sweeping || (scrub_free && scrub_here &&
            (scrub_state_reg == SCRUB_READ || scrub_state_reg == SCRUB_WRITE));
        assign ram_we = sweeping || tbl_write_now || scrub_write_here;
        assign ram_addr = use_read ? pick_addr - FIRST_LOGICAL : side_addr;
        assign ram_wdata = sweeping ? {CODE_W{1'b0}} :
            tbl_write_now ? window_code ^ inject_here : scrub_code;

        assign copy_ram_read[c] = ram_ce && !ram_we;
        assign copy_ram_write[c] = ram_ce && ram_we;
        assign copy_ram_addr[AW*c+:AW] = ram_addr;

        syw_ram_1rw #(
            .WORDS (ENTRIES),
            .WIDTH (CODE_W),
            .ADDR_W(AW)
        ) u_table (
            .clk(clk),
            .ce(ram_ce),
            .we(ram_we),
            .addr(ram_addr),
            .wdata(ram_wdata),
            .rdata(ram_rdata)
        );

        // word read in the previous cycle
        wire [DATA_W-1:0] entry;
        wire entry_corrected;
        wire entry_uncorrectable;

        syw_ecc_dec #(
            .DATA_W(DATA_W)
        ) u_dec (
            .code(ram_rdata),
            .data(entry),
            .corrected(entry_corrected),
            .uncorrectable(entry_uncorrectable)
        );

        assign copy_data[DATA_W*c+:DATA_W] = entry;
        assign copy_corrected[c] = entry_corrected;

        // lookup result
        wire [N_PORTS-1:0] entry_mask = entry[N_PORTS-1:0];
        wire entry_valid = entry[VALID_BIT];
        wire entry_multi = entry[MULTI_BIT];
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
          if (early_reg) begin
            resp_mask_next   = {N_PORTS{1'b0}};
            resp_status_next = `SYW_LK_UNMAPPED;
          end else if (entry_uncorrectable) begin
            resp_mask_next   = {N_PORTS{1'b0}};
            resp_status_next = `SYW_LK_TABLE;
          end else if (unmapped) begin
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

        // errors found by the read of the previous cycle
        wire found_read = use_read_reg || scrub_read_reg || (IS_READER && tbl_read_reg);

        always @(posedge clk) begin
          if (!rst_n) begin
            lookup_reg <= 1'b0;
            early_reg <= 1'b0;
            use_read_reg <= 1'b0;
            scrub_read_reg <= 1'b0;
            pick_reg <= {COUNT{1'b0}};
            index_reg <= {AW{1'b0}};
            resp_valid_reg <= {COUNT{1'b0}};
            resp_mask_reg <= {N_PORTS{1'b0}};
            resp_delete_reg <= 1'b0;
            resp_multi_reg <= 1'b0;
            resp_status_reg <= `SYW_LK_OK;
            ecc_corrected_reg <= 1'b0;
            ecc_uncorrectable_reg <= 1'b0;
            ecc_index_reg <= {AW{1'b0}};
            ecc_found_reg <= `SYW_ECC_FOUND_USE;
          end else begin
            lookup_reg <= take;
            early_reg <= take && sweeping;
            use_read_reg <= use_read;
            scrub_read_reg <= scrub_read && scrub_here;
            pick_reg <= pick;
            index_reg <= ram_addr;
            resp_valid_reg <= resp_valid_next;
            resp_mask_reg <= resp_mask_next;
            resp_delete_reg <= entry[DELETE_BIT];
            resp_multi_reg <= entry_multi;
            // a cycle without a response reports OK, not the unknown RAM word
            resp_status_reg <= |resp_valid_next ? resp_status_next : `SYW_LK_OK;
            ecc_corrected_reg <= found_read && entry_corrected;
            ecc_uncorrectable_reg <= found_read && entry_uncorrectable;
            if (found_read) begin
              ecc_index_reg <= index_reg + FIRST_LOGICAL;
              ecc_found_reg <= scrub_read_reg ? `SYW_ECC_FOUND_SCRUB :
                  use_read_reg ? `SYW_ECC_FOUND_USE : `SYW_ECC_FOUND_WINDOW;
            end
          end
        end

        for (k = 0; k < COUNT; k = k + 1) begin : g_source
          assign resp_valid[FIRST+k] = resp_valid_reg[k];
          assign resp_mask[N_PORTS*(FIRST+k)+:N_PORTS] = resp_mask_reg;
          assign resp_delete[FIRST+k] = resp_delete_reg;
          assign resp_multi[FIRST+k] = resp_multi_reg;
          assign resp_status[SW*(FIRST+k)+:SW] = resp_status_reg;
        end

        assign ecc_corrected[c] = ecc_corrected_reg;
        assign ecc_uncorrectable[c] = ecc_uncorrectable_reg;
        assign ecc_index[AW*c+:AW] = ecc_index_reg;
        assign ecc_found[FW*c+:FW] = ecc_found_reg;

        if (IS_READER) begin : g_reader
          assign copy3_data = entry;
          assign copy3_uncorrectable = entry_uncorrectable;
        end
      end else begin : g_missing
        assign copy_take[c] = 1'b0;
        assign copy_corrected[c] = 1'b0;
        assign copy_data[DATA_W*c+:DATA_W] = {DATA_W{1'b0}};
        assign copy_ram_read[c] = 1'b0;
        assign copy_ram_write[c] = 1'b0;
        assign copy_ram_addr[AW*c+:AW] = {AW{1'b0}};
        assign ecc_corrected[c] = 1'b0;
        assign ecc_uncorrectable[c] = 1'b0;
        assign ecc_index[AW*c+:AW] = {AW{1'b0}};
        assign ecc_found[FW*c+:FW] = {FW{1'b0}};
      end
    end
  endgenerate

endmodule
