`include "syw_defs.vh"

// SECDED decoder of the table stores. A single flipped bit is corrected in
// data; two flipped bits, or a syndrome that names no bit of the word, flag
// the word as uncorrectable, and data is then not to be used.
module syw_ecc_dec #(
    parameter DATA_W = 8
) (
    input  wire [DATA_W+`SYW_ECC_CHECK_W(DATA_W)-1:0] code,
    output wire [                             DATA_W-1:0] data,
    output wire                                           corrected,
    output wire                                           uncorrectable
);

  localparam HAM_W = `SYW_ECC_CHECK_W(DATA_W) - 1;
  localparam integer LAST_INT = DATA_W + HAM_W;
  localparam [HAM_W-1:0] LAST_POSITION = LAST_INT[HAM_W-1:0];

  `include "syw_ecc_cover.vh"

  wire [HAM_W-1:0] syndrome;
  wire             parity_bad = ^code;
  wire             syndrome_zero = syndrome == {HAM_W{1'b0}};
  wire             syndrome_outside = syndrome > LAST_POSITION;

  genvar j;
  genvar i;
  generate
    for (j = 0; j < HAM_W; j = j + 1) begin : g_syndrome
      localparam [DATA_W-1:0] COVER = ecc_cover(j);
      assign syndrome[j] = code[DATA_W+j] ^ ^(code[DATA_W-1:0] & COVER);
    end
    for (i = 0; i < DATA_W; i = i + 1) begin : g_data
      localparam integer POSITION_INT = ecc_position(i);
      localparam [HAM_W-1:0] POSITION = POSITION_INT[HAM_W-1:0];
      assign data[i] = code[i] ^ (parity_bad && syndrome == POSITION);
    end
  endgenerate

  // an odd number of flips with a syndrome inside the word is one flip; an
  // even number with a nonzero syndrome is two
  assign corrected = parity_bad && !syndrome_outside;
  assign uncorrectable = (!parity_bad && !syndrome_zero) || (parity_bad && syndrome_outside);

endmodule
