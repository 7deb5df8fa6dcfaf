`include "syw_defs.vh"

module syw_slot_bank #(
    parameter N_LINKS = 24
) (
    input wire clk,
    input wire rst_n,

    // shadow bank window
    input  wire                                  sch_read,
    input  wire                                  sch_write,
    input  wire [               `SYW_SLOT_W-1:0] sch_row,
    input  wire [                   N_LINKS+3:0] sch_wdata,
    input  wire [                   N_LINKS+3:0] sch_wmask,
    output wire [                   N_LINKS+3:0] sch_rdata,
    input  wire [`SYW_CLASS_GROUPS(N_LINKS)-1:0] sch_class_sel,
    input  wire [                 4*N_LINKS-1:0] sch_class_wdata,
    output wire [                 4*N_LINKS-1:0] sch_class_rdata,
    output wire                                  sch_err,
    output wire                                  sch_ready,
    input  wire                                  swap_req,
    output wire                                  swap_pending,
    output wire                                  active_bank,

    // scrubber and error injection
    input  wire                      scrub_step,
    output wire                      scrub_busy,
    output wire                      scrub_wrap,
    input  wire                      inj_arm,
    input  wire                      inj_double,
    input  wire [`SYW_ECC_BIT_W-1:0] inj_bit_a,
    input  wire [`SYW_ECC_BIT_W-1:0] inj_bit_b,
    output wire                      inj_taken,

    // errors found, per bank
    output wire [                   1:0] ecc_corrected,
    output wire [                   1:0] ecc_uncorrectable,
    output wire [     2*`SYW_SLOT_W-1:0] ecc_row,
    output wire [2*`SYW_SCH_FIELD_W-1:0] ecc_field,
    output wire [2*`SYW_ECC_FOUND_W-1:0] ecc_found,

    // rows for the timeline
    input  wire                   slot_start,
    input  wire                   epoch_start,
    input  wire [`SYW_SLOT_W-1:0] slot,
    output wire [    N_LINKS+3:0] row,
    output wire [  4*N_LINKS-1:0] row_class
);

  localparam ROWS = `SYW_SLOT_ROWS;
  localparam SLOT_W = `SYW_SLOT_W;
  localparam ROW_W = N_LINKS + 4;
  localparam MASK_W = N_LINKS + 1;
  localparam PROTO_W = 3;
  localparam GROUPS = `SYW_CLASS_GROUPS(N_LINKS);
  localparam GROUP_LINKS = `SYW_CLASS_GROUP;
  localparam CLASS_W = `SYW_CLASSES;
  localparam CLASS_DATA_W = `SYW_CLASS_WORD_W;
  localparam FIELDS = 2 + GROUPS;
  localparam FIELD_W = `SYW_SCH_FIELD_W;
  localparam MASK_CODE_W = MASK_W + `SYW_ECC_CHECK_W(MASK_W);
  localparam PROTO_CODE_W = PROTO_W + `SYW_ECC_CHECK_W(PROTO_W);
  localparam CLASS_CODE_W = CLASS_DATA_W + `SYW_ECC_CHECK_W(CLASS_DATA_W);
  localparam CLASS_LSB = MASK_CODE_W + PROTO_CODE_W;
  localparam BANK_W = CLASS_LSB + GROUPS * CLASS_CODE_W;
  localparam WORD_W = 2 * BANK_W;
  localparam FLIP_W = MASK_CODE_W > CLASS_CODE_W ? MASK_CODE_W : CLASS_CODE_W;
  localparam FOUND_W = `SYW_ECC_FOUND_W;
  localparam EVENT_W = 1 + FIELD_W + FOUND_W + SLOT_W;
  localparam integer LAST_FIELD_INT = FIELDS - 1;
  localparam [FIELD_W-1:0] LAST_FIELD = LAST_FIELD_INT[FIELD_W-1:0];

  reg active_reg;
  reg pending_reg;
  reg ready_reg;
  reg [SLOT_W-1:0] sweep_row_reg;
  reg [WORD_W-1:0] zero_word_reg;
  reg [WORD_W-1:0] zero_word_next;
  reg [SLOT_W-1:0] prefetch_slot_reg;
  reg [SLOT_W-1:0] ahead_row_reg;
  reg [WORD_W-1:0] ahead_word_reg;
  reg [WORD_W-1:0] ahead_word_next;
  reg ahead_busy_reg;
  reg [BANK_W-1:0] row_hold_reg;

  wire [WORD_W-1:0] ram_rdata;
  wire shadow = !active_reg;

  // window accesses before the sweep has finished are ignored
  wire window_read = sch_read && ready_reg;
  wire window_write = sch_write && ready_reg;
  wire write_mask_field = |sch_wmask[MASK_W-1:0];
  wire write_proto_field = |sch_wmask[ROW_W-1:MASK_W];
  wire [FIELDS-1:0] window_fields = {sch_class_sel, write_proto_field, write_mask_field};

  // class masks by word, zero above N_LINKS
  wire [GROUPS*CLASS_DATA_W-1:0] window_class_data;

  genvar l;
  generate
    for (l = 0; l < GROUPS * GROUP_LINKS; l = l + 1) begin : g_window_link
      if (l < N_LINKS) begin : g_link
        assign window_class_data[CLASS_W*l+:CLASS_W] = sch_class_wdata[CLASS_W*l+:CLASS_W];
      end else begin : g_spare
        assign window_class_data[CLASS_W*l+:CLASS_W] = {CLASS_W{1'b0}};
      end
    end
  endgenerate

  // window write code words, with the armed error in every word written
  wire [MASK_CODE_W-1:0] window_mask_code;
  wire [PROTO_CODE_W-1:0] window_proto_code;
  wire [GROUPS*CLASS_CODE_W-1:0] window_class_code;
  wire [FLIP_W-1:0] inject_flip = ({{FLIP_W - 1{1'b0}}, 1'b1} << inj_bit_a) ^
      ({{FLIP_W - 1{1'b0}}, inj_double} << inj_bit_b);
  wire [FLIP_W-1:0] flip_word = inj_arm ? inject_flip : {FLIP_W{1'b0}};
  wire [BANK_W-1:0] window_flip;
  wire [BANK_W-1:0] window_bits;
  wire [BANK_W-1:0] window_code = {window_class_code, window_proto_code, window_mask_code} ^
      window_flip;

  syw_ecc_enc #(
      .DATA_W(MASK_W)
  ) u_window_mask_enc (
      .data(sch_wdata[MASK_W-1:0]),
      .code(window_mask_code)
  );

  syw_ecc_enc #(
      .DATA_W(PROTO_W)
  ) u_window_proto_enc (
      .data(sch_wdata[ROW_W-1:MASK_W]),
      .code(window_proto_code)
  );

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_window_class
      syw_ecc_enc #(
          .DATA_W(CLASS_DATA_W)
      ) u_enc (
          .data(window_class_data[CLASS_DATA_W*g+:CLASS_DATA_W]),
          .code(window_class_code[CLASS_CODE_W*g+:CLASS_CODE_W])
      );
    end
  endgenerate

  // scrubber state
  localparam [1:0] SCRUB_IDLE = 2'd0;
  localparam [1:0] SCRUB_WAIT = 2'd1;
  localparam [1:0] SCRUB_DECODE = 2'd2;
  localparam [1:0] SCRUB_WRITE = 2'd3;

  reg [1:0] scrub_state_reg;
  reg scrub_bank_reg;
  reg [SLOT_W-1:0] scrub_row_reg;
  reg [FIELD_W-1:0] scrub_field_reg;
  reg scrub_wrap_reg;
  reg [BANK_W-1:0] scrub_code_reg;
  wire [FIELDS-1:0] scrub_select = {{FIELDS - 1{1'b0}}, 1'b1} << scrub_field_reg;
  wire scrub_last = scrub_bank_reg && &scrub_row_reg && scrub_field_reg == LAST_FIELD;
  wire [BANK_W-1:0] scrub_bits;
  wire                 scrub_hit = window_write && sch_row == scrub_row_reg &&
      shadow == scrub_bank_reg && |(window_fields & scrub_select);
  wire scrub_repair;
  wire scrub_write = scrub_state_reg == SCRUB_WRITE && !window_write && !window_read;

  // A RAM word holds one row of both banks, bank 1 in the upper half. A
  // bank's row is its code words from bit 0 up: allowed mask, protocol field
  // and class mask words 0 to GROUPS-1, numbered as in ECC_LOG.WORD.
  genvar i;
  generate
    for (i = 0; i < BANK_W; i = i + 1) begin : g_bank_bit
      localparam integer FIELD = i < MASK_CODE_W ? 0 : i < CLASS_LSB ? 1 :
          2 + (i - CLASS_LSB) / CLASS_CODE_W;
      localparam integer OFFSET = i < MASK_CODE_W ? i : i < CLASS_LSB ? i - MASK_CODE_W :
          (i - CLASS_LSB) % CLASS_CODE_W;
      assign window_bits[i] = window_fields[FIELD];
      assign window_flip[i] = window_fields[FIELD] && flip_word[OFFSET];
      assign scrub_bits[i]  = scrub_select[FIELD];
    end
  endgenerate

  // write port: sweep, window write, scrub write-back
  wire ram_wen = !ready_reg || window_write || scrub_write;
  wire [SLOT_W-1:0] ram_waddr = !ready_reg ? sweep_row_reg : window_write ? sch_row : scrub_row_reg;
  wire [    BANK_W-1:0] bank_wdata = !ready_reg ? {BANK_W{1'b0}} : window_write ? window_code :
      scrub_code_reg;
  wire [    BANK_W-1:0] bank_wmask = !ready_reg ? {BANK_W{1'b1}} : window_write ? window_bits :
      scrub_bits;
  wire write_bank = window_write ? shadow : scrub_bank_reg;
  wire [WORD_W-1:0] ram_wdata = {bank_wdata, bank_wdata};
  wire [    WORD_W-1:0] ram_wmask = !ready_reg ? {WORD_W{1'b1}} :
      write_bank ? {bank_wmask, {BANK_W{1'b0}}} : {{BANK_W{1'b0}}, bank_wmask};

  function [WORD_W-1:0] merged;
    input [WORD_W-1:0] old_word;
    begin
      merged = (old_word & ~ram_wmask) | (ram_wdata & ram_wmask);
    end
  endfunction

  // read port: window read, then row fetch, then scrubber
  // Row fetches and scrub reads wait for a cycle without a RAM write, because
  // a read of the word written in the same cycle returns the old word.
  wire prefetch_read = ready_reg && prefetch_slot_reg != ahead_row_reg && !window_read && !ram_wen;
  wire scrub_read = scrub_state_reg == SCRUB_WAIT && !window_read && !prefetch_read && !ram_wen &&
      !sch_write;

  reg window_read_reg;
  reg scrub_read_reg;
  reg read_bank_reg;
  reg [SLOT_W-1:0] read_row_reg;
  reg [FIELDS-1:0] read_fields_reg;

  syw_ram_1r1w #(
      .WORDS (ROWS),
      .WIDTH (WORD_W),
      .ADDR_W(SLOT_W)
  ) u_ram (
      .clk  (clk),
      .ren  (window_read || prefetch_read || scrub_read),
      .raddr(window_read ? sch_row : prefetch_read ? prefetch_slot_reg : scrub_row_reg),
      .rdata(ram_rdata),
      .wen  (ram_wen),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .wmask(ram_wmask)
  );

  // read decode, for the window and the scrubber
  wire [BANK_W-1:0] read_code = read_bank_reg ? ram_rdata[WORD_W-1:BANK_W] : ram_rdata[BANK_W-1:0];
  wire [MASK_W-1:0] read_mask;
  wire [PROTO_W-1:0] read_proto;
  wire [GROUPS*CLASS_DATA_W-1:0] read_class;
  wire [FIELDS-1:0] read_corrected;
  wire [FIELDS-1:0] read_uncorrectable;
  wire [MASK_CODE_W-1:0] repair_mask_code;
  wire [PROTO_CODE_W-1:0] repair_proto_code;
  wire [CLASS_CODE_W-1:0] repair_class_code;
  reg [CLASS_DATA_W-1:0] repair_class_data;

  syw_ecc_dec #(
      .DATA_W(MASK_W)
  ) u_read_mask_dec (
      .code(read_code[MASK_CODE_W-1:0]),
      .data(read_mask),
      .corrected(read_corrected[0]),
      .uncorrectable(read_uncorrectable[0])
  );

  syw_ecc_dec #(
      .DATA_W(PROTO_W)
  ) u_read_proto_dec (
      .code(read_code[CLASS_LSB-1:MASK_CODE_W]),
      .data(read_proto),
      .corrected(read_corrected[1]),
      .uncorrectable(read_uncorrectable[1])
  );

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_read_class
      syw_ecc_dec #(
          .DATA_W(CLASS_DATA_W)
      ) u_dec (
          .code(read_code[CLASS_LSB+CLASS_CODE_W*g+:CLASS_CODE_W]),
          .data(read_class[CLASS_DATA_W*g+:CLASS_DATA_W]),
          .corrected(read_corrected[2+g]),
          .uncorrectable(read_uncorrectable[2+g])
      );
    end
  endgenerate

  // only the scrubbed class word is written back, so one encoder serves all
  integer group;
  always @* begin
    repair_class_data = {CLASS_DATA_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      if (scrub_select[2+group]) begin
        repair_class_data = read_class[CLASS_DATA_W*group+:CLASS_DATA_W];
      end
    end
  end

  syw_ecc_enc #(
      .DATA_W(MASK_W)
  ) u_repair_mask_enc (
      .data(read_mask),
      .code(repair_mask_code)
  );

  syw_ecc_enc #(
      .DATA_W(PROTO_W)
  ) u_repair_proto_enc (
      .data(read_proto),
      .code(repair_proto_code)
  );

  syw_ecc_enc #(
      .DATA_W(CLASS_DATA_W)
  ) u_repair_class_enc (
      .data(repair_class_data),
      .code(repair_class_code)
  );

  assign sch_rdata = {
    read_uncorrectable[1] ? {PROTO_W{1'b0}} : read_proto,
    read_uncorrectable[0] ? {MASK_W{1'b0}} : read_mask
  };
  assign sch_err = window_read_reg && |(read_fields_reg & read_uncorrectable);

  // class words read only where named, and zero when uncorrectable
  generate
    for (l = 0; l < N_LINKS; l = l + 1) begin : g_read_link
      localparam integer WORD = l / GROUP_LINKS;
      wire shown = read_fields_reg[2+WORD] && !read_uncorrectable[2+WORD];
      assign sch_class_rdata[CLASS_W*l+:CLASS_W] = shown ? read_class[CLASS_W*l+:CLASS_W] :
          {CLASS_W{1'b0}};
    end
  endgenerate

  // the scrubbed word decides the write-back
  assign scrub_repair = |(read_corrected & scrub_select);

  // row use, decoded where the row enters the timeline
  wire zero_bank = active_reg ^ pending_reg;
  wire [BANK_W-1:0] zero_code = zero_bank ? zero_word_reg[WORD_W-1:BANK_W] :
      zero_word_reg[BANK_W-1:0];
  wire [BANK_W-1:0] ahead_code = active_reg ? ahead_word_reg[WORD_W-1:BANK_W] :
      ahead_word_reg[BANK_W-1:0];
  wire [BANK_W-1:0] use_code = epoch_start ? zero_code : slot_start ? ahead_code : row_hold_reg;
  wire [MASK_W-1:0] use_mask;
  wire [PROTO_W-1:0] use_proto;
  wire [GROUPS*CLASS_DATA_W-1:0] use_class;
  wire [FIELDS-1:0] unused_use_corrected;
  wire [FIELDS-1:0] use_uncorrectable;

  syw_ecc_dec #(
      .DATA_W(MASK_W)
  ) u_use_mask_dec (
      .code(use_code[MASK_CODE_W-1:0]),
      .data(use_mask),
      .corrected(unused_use_corrected[0]),
      .uncorrectable(use_uncorrectable[0])
  );

  syw_ecc_dec #(
      .DATA_W(PROTO_W)
  ) u_use_proto_dec (
      .code(use_code[CLASS_LSB-1:MASK_CODE_W]),
      .data(use_proto),
      .corrected(unused_use_corrected[1]),
      .uncorrectable(use_uncorrectable[1])
  );

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_use_class
      syw_ecc_dec #(
          .DATA_W(CLASS_DATA_W)
      ) u_dec (
          .code(use_code[CLASS_LSB+CLASS_CODE_W*g+:CLASS_CODE_W]),
          .data(use_class[CLASS_DATA_W*g+:CLASS_DATA_W]),
          .corrected(unused_use_corrected[2+g]),
          .uncorrectable(use_uncorrectable[2+g])
      );
    end
  endgenerate

  // A bad mask or protocol field closes the slot. A bad class word closes
  // only the classes of its own links.
  wire row_closed = |use_uncorrectable[1:0];

  assign row = row_closed ? {ROW_W{1'b0}} : {use_proto, use_mask};

  generate
    for (l = 0; l < N_LINKS; l = l + 1) begin : g_use_link
      localparam integer WORD = l / GROUP_LINKS;
      wire closed = row_closed || use_uncorrectable[2+WORD];
      assign row_class[CLASS_W*l+:CLASS_W] = closed ? {CLASS_W{1'b0}} :
          use_class[CLASS_W*l+:CLASS_W];
    end
    if (GROUPS * GROUP_LINKS > N_LINKS) begin : g_spare_links
      wire unused_spare_classes = |use_class[GROUPS*CLASS_DATA_W-1:CLASS_W*N_LINKS];
    end
  endgenerate

  // error of the words read, as {found, uncorrectable, word}: the first
  // uncorrectable word named, else the first corrected one
  function [FIELD_W+1:0] error_of;
    input [FIELDS-1:0] fields;
    input [FIELDS-1:0] corrected;
    input [FIELDS-1:0] uncorrectable;
    reg [FIELDS-1:0] bad;
    reg [FIELDS-1:0] fixed;
    integer index;
    begin
      bad = fields & uncorrectable;
      fixed = fields & corrected;
      error_of = {FIELD_W + 2{1'b0}};
      for (index = FIELDS - 1; index >= 0; index = index - 1) begin
        if (fixed[index] && !(|bad)) begin
          error_of = {2'b10, index[FIELD_W-1:0]};
        end
      end
      for (index = FIELDS - 1; index >= 0; index = index - 1) begin
        if (bad[index]) begin
          error_of = {2'b11, index[FIELD_W-1:0]};
        end
      end
    end
  endfunction

  // Row-use events come from a status decode of the two held rows that a
  // start can take, so that a start decided late in the cycle (a time-code or
  // a master mode write) only selects a finished result.
  wire [2*BANK_W-1:0] start_code = {ahead_code, zero_code};
  wire [2*FIELDS-1:0] start_corrected;
  wire [2*FIELDS-1:0] start_uncorrectable;
  genvar c;
  genvar f;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_start
      for (f = 0; f < FIELDS; f = f + 1) begin : g_word
        localparam integer DATA_W = f == 0 ? MASK_W : f == 1 ? PROTO_W : CLASS_DATA_W;
        localparam integer CODE_W = DATA_W + `SYW_ECC_CHECK_W(DATA_W);
        localparam integer LSB = f == 0 ? 0 : f == 1 ? MASK_CODE_W :
            CLASS_LSB + CLASS_CODE_W * (f - 2);
        wire [DATA_W-1:0] unused_data;

        syw_ecc_dec #(
            .DATA_W(DATA_W)
        ) u_dec (
            .code(start_code[BANK_W*c+LSB+:CODE_W]),
            .data(unused_data),
            .corrected(start_corrected[FIELDS*c+f]),
            .uncorrectable(start_uncorrectable[FIELDS*c+f])
        );
      end
    end
  endgenerate

  wire [FIELD_W+1:0] zero_error = error_of(
      {FIELDS{1'b1}}, start_corrected[FIELDS-1:0], start_uncorrectable[FIELDS-1:0]
  );
  wire [FIELD_W+1:0] ahead_error = error_of(
      {FIELDS{1'b1}}, start_corrected[2*FIELDS-1:FIELDS], start_uncorrectable[2*FIELDS-1:FIELDS]
  );
  wire [FIELD_W+1:0] use_error = epoch_start ? zero_error : ahead_error;
  wire [FIELD_W+1:0] read_error = error_of(read_fields_reg, read_corrected, read_uncorrectable);
  wire use_event = (slot_start || epoch_start) && use_error[FIELD_W+1];
  wire use_bank = epoch_start ? zero_bank : active_reg;
  wire [SLOT_W-1:0] use_row = epoch_start ? {SLOT_W{1'b0}} : slot;
  wire read_event = (window_read_reg || scrub_read_reg) && read_error[FIELD_W+1];
  wire [FOUND_W-1:0] read_found = window_read_reg ? `SYW_ECC_FOUND_WINDOW : `SYW_ECC_FOUND_SCRUB;

  // A read's event that meets a row use on its bank waits in a queue of two
  // and goes out in the next cycle without a row use.
  wire [EVENT_W-1:0] use_record = {use_error[FIELD_W:0], `SYW_ECC_FOUND_USE, use_row};
  wire [EVENT_W-1:0] read_record = {read_error[FIELD_W:0], read_found, read_row_reg};

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_event
      reg               use_valid;
      reg               read_valid;
      reg               first_valid_reg;
      reg               second_valid_reg;
      reg [EVENT_W-1:0] first_reg;
      reg [EVENT_W-1:0] second_reg;
      reg               first_valid_next;
      reg               second_valid_next;
      reg [EVENT_W-1:0] first_next;
      reg [EVENT_W-1:0] second_next;
      reg [EVENT_W-1:0] out_record;
      reg               out_valid;
      reg               lost;

      always @* begin
        use_valid = use_event && use_bank == b;
        read_valid = read_event && read_bank_reg == b;
        first_valid_next = first_valid_reg;
        second_valid_next = second_valid_reg;
        first_next = first_reg;
        second_next = second_reg;
        lost = 1'b0;
        out_valid = 1'b1;
        out_record = use_record;
        if (!use_valid) begin
          out_valid  = first_valid_reg || read_valid;
          out_record = first_valid_reg ? first_reg : read_record;
          if (first_valid_reg) begin
            first_valid_next = second_valid_reg || read_valid;
            first_next = second_valid_reg ? second_reg : read_record;
            second_valid_next = second_valid_reg && read_valid;
            second_next = read_record;
          end
        end else if (read_valid) begin
          if (!first_valid_reg) begin
            first_valid_next = 1'b1;
            first_next = read_record;
          end else if (!second_valid_reg) begin
            second_valid_next = 1'b1;
            second_next = read_record;
          end else begin
            lost = 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          first_valid_reg <= 1'b0;
          second_valid_reg <= 1'b0;
          first_reg <= {EVENT_W{1'b0}};
          second_reg <= {EVENT_W{1'b0}};
        end else begin
          first_valid_reg <= first_valid_next;
          second_valid_reg <= second_valid_next;
          first_reg <= first_next;
          second_reg <= second_next;
        end
      end

      assign ecc_corrected[b] = out_valid && !out_record[EVENT_W-1];
      assign ecc_uncorrectable[b] = out_valid && out_record[EVENT_W-1];
      assign ecc_field[FIELD_W*b+:FIELD_W] = out_record[SLOT_W+FOUND_W+:FIELD_W];
      assign ecc_found[FOUND_W*b+:FOUND_W] = out_record[SLOT_W+:FOUND_W];
      assign ecc_row[SLOT_W*b+:SLOT_W] = out_record[SLOT_W-1:0];
    end
  endgenerate

  // held rows follow every write to them
  always @* begin
    zero_word_next  = zero_word_reg;
    ahead_word_next = ahead_busy_reg ? ram_rdata : ahead_word_reg;
    if (ram_wen && ram_waddr == {SLOT_W{1'b0}}) begin
      zero_word_next = merged(zero_word_reg);
    end
    if (ram_wen && ram_waddr == ahead_row_reg) begin
      ahead_word_next = merged(ahead_word_next);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      pending_reg <= 1'b0;
      ready_reg <= 1'b0;
      sweep_row_reg <= {SLOT_W{1'b0}};
      zero_word_reg <= {WORD_W{1'b0}};
      prefetch_slot_reg <= {SLOT_W{1'b0}};
      ahead_row_reg <= {SLOT_W{1'b0}};
      ahead_word_reg <= {WORD_W{1'b0}};
      ahead_busy_reg <= 1'b0;
      row_hold_reg <= {BANK_W{1'b0}};
      window_read_reg <= 1'b0;
      scrub_read_reg <= 1'b0;
      read_bank_reg <= 1'b0;
      read_row_reg <= {SLOT_W{1'b0}};
      read_fields_reg <= {FIELDS{1'b0}};
    end else begin
      active_reg  <= active_reg ^ (epoch_start & pending_reg);
      pending_reg <= swap_req | (pending_reg & ~epoch_start);

      // sweep
      if (!ready_reg) begin
        sweep_row_reg <= sweep_row_reg + 1'b1;
        ready_reg <= &sweep_row_reg;
      end

      zero_word_reg <= zero_word_next;
      ahead_word_reg <= ahead_word_next;
      prefetch_slot_reg <= slot + 1'b1;
      if (prefetch_read) begin
        ahead_row_reg <= prefetch_slot_reg;
      end
      ahead_busy_reg <= prefetch_read;
      row_hold_reg <= use_code;

      // what the next cycle decodes
      window_read_reg <= window_read;
      scrub_read_reg <= scrub_read;
      if (window_read) begin
        read_bank_reg <= shadow;
        read_row_reg <= sch_row;
        read_fields_reg <= window_fields;
      end else if (scrub_read) begin
        read_bank_reg <= scrub_bank_reg;
        read_row_reg <= scrub_row_reg;
        read_fields_reg <= scrub_select;
      end
    end
  end

  // scrubber
  wire scrub_done = (scrub_state_reg == SCRUB_DECODE && (!scrub_repair || scrub_hit)) ||
      (scrub_state_reg == SCRUB_WRITE && (scrub_write || scrub_hit));

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_state_reg <= SCRUB_IDLE;
      scrub_bank_reg  <= 1'b0;
      scrub_row_reg   <= {SLOT_W{1'b0}};
      scrub_field_reg <= {FIELD_W{1'b0}};
      scrub_wrap_reg  <= 1'b0;
      scrub_code_reg  <= {BANK_W{1'b0}};
    end else begin
      scrub_wrap_reg <= scrub_done && scrub_last;
      if (scrub_done) begin
        if (scrub_field_reg == LAST_FIELD) begin
          scrub_field_reg <= {FIELD_W{1'b0}};
          {scrub_bank_reg, scrub_row_reg} <= {scrub_bank_reg, scrub_row_reg} + 1'b1;
        end else begin
          scrub_field_reg <= scrub_field_reg + 1'b1;
        end
      end
      case (scrub_state_reg)
        SCRUB_IDLE: begin
          if (scrub_step && ready_reg) begin
            scrub_state_reg <= SCRUB_WAIT;
          end
        end
        SCRUB_WAIT: begin
          if (scrub_read) begin
            scrub_state_reg <= SCRUB_DECODE;
          end
        end
        SCRUB_DECODE: begin
          scrub_state_reg <= scrub_done ? SCRUB_IDLE : SCRUB_WRITE;
          // every class word gets the one repaired code, and the write mask
          // keeps the scrubbed word only
          scrub_code_reg  <= {{GROUPS{repair_class_code}}, repair_proto_code, repair_mask_code};
        end
        default: begin
          if (scrub_done) begin
            scrub_state_reg <= SCRUB_IDLE;
          end
        end
      endcase
    end
  end

  assign scrub_busy = scrub_state_reg != SCRUB_IDLE;
  assign scrub_wrap = scrub_wrap_reg;
  assign inj_taken = window_write && inj_arm;
  assign sch_ready = ready_reg;
  assign swap_pending = pending_reg;
  assign active_bank = active_reg;

endmodule
