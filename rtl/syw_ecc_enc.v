`include "syw_defs.vh"

// SECDED encoder of the table stores: code word {overall parity, Hamming
// check bits, data}; the all-zero data word encodes to the all-zero word
module syw_ecc_enc #(
    parameter DATA_W = 8
) (
    input  wire [                             DATA_W-1:0] data,
    output wire [DATA_W+`SYW_ECC_CHECK_W(DATA_W)-1:0] code
);

  localparam HAM_W = `SYW_ECC_CHECK_W(DATA_W) - 1;

  `include "syw_ecc_cover.vh"

  wire [HAM_W-1:0] check;

  genvar j;
  generate
    for (j = 0; j < HAM_W; j = j + 1) begin : g_check
      localparam [DATA_W-1:0] COVER = ecc_cover(j);
      assign check[j] = ^(data & COVER);
    end
  endgenerate

  assign code = {^{check, data}, check, data};

endmodule
