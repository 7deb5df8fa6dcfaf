`include "syw_defs.vh"

module syw_ecc_formal #(
    parameter DATA_W = 29
) (
    input logic [                             DATA_W-1:0] data,
    input logic [                                    7:0] single_position,
    input logic [                                    7:0] first_position,
    input logic [                                    7:0] second_position,
    input logic [DATA_W+`SYW_ECC_CHECK_W(DATA_W)-1:0] received
);

  localparam CHECK_W = `SYW_ECC_CHECK_W(DATA_W);
  localparam CODE_W = DATA_W + CHECK_W;

  // code definition of the specification, written apart from the rtl
  function automatic integer spec_hamming_width(input integer data_width);
    integer width;
    width = 1;
    while ((1 << width) < data_width + width + 1) width = width + 1;
    return width;
  endfunction

  function automatic integer spec_position(input integer index);
    integer position;
    position = 2;
    for (integer count = 0; count <= index; count++) begin
      position = position + 1;
      if ((position & (position - 1)) == 0) position = position + 1;
    end
    return position;
  endfunction

  localparam HAMMING_W = spec_hamming_width(DATA_W);

  logic [HAMMING_W-1:0] expected_check;
  logic [   CODE_W-1:0] expected_code;

  always_comb begin
    expected_check = '0;
    for (int index = 0; index < DATA_W; index++) begin
      if (data[index]) expected_check ^= spec_position(index);
    end
  end

  assign expected_code = {^{expected_check, data}, expected_check, data};

  // decode of any received word by the same definition
  localparam LAST_POSITION = DATA_W + HAMMING_W;

  logic [HAMMING_W-1:0] received_check;
  logic [HAMMING_W-1:0] received_syndrome;
  logic                 received_odd;
  logic                 expected_corrected;
  logic                 expected_uncorrectable;
  logic [   DATA_W-1:0] expected_data;

  always_comb begin
    received_check = '0;
    for (int index = 0; index < DATA_W; index++) begin
      if (received[index]) received_check ^= spec_position(index);
    end
  end

  assign received_syndrome = received_check ^ received[DATA_W+:HAMMING_W];
  assign received_odd = ^received;
  assign expected_corrected = received_odd && received_syndrome <= LAST_POSITION;
  assign expected_uncorrectable = received_odd ? received_syndrome > LAST_POSITION : received_syndrome != '0;

  always_comb begin
    for (int index = 0; index < DATA_W; index++) begin
      expected_data[index] = received[index] ^ (expected_corrected && received_syndrome == spec_position(index));
    end
  end

  // encode, then flip none, one or two bits
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] single_flip;
  logic [CODE_W-1:0] double_flip;

  syw_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data),
      .code(code)
  );

  assign single_flip = CODE_W'(1) << single_position;
  assign double_flip = (CODE_W'(1) << first_position) | (CODE_W'(1) << second_position);

  logic [DATA_W-1:0] clean_data;
  logic              clean_corrected;
  logic              clean_uncorrectable;
  logic [DATA_W-1:0] single_data;
  logic              single_corrected;
  logic              single_uncorrectable;
  logic [DATA_W-1:0] double_data;
  logic              double_corrected;
  logic              double_uncorrectable;

  syw_ecc_dec #(
      .DATA_W(DATA_W)
  ) u_dec_clean (
      .code(code),
      .data(clean_data),
      .corrected(clean_corrected),
      .uncorrectable(clean_uncorrectable)
  );

  syw_ecc_dec #(
      .DATA_W(DATA_W)
  ) u_dec_single (
      .code(code ^ single_flip),
      .data(single_data),
      .corrected(single_corrected),
      .uncorrectable(single_uncorrectable)
  );

  syw_ecc_dec #(
      .DATA_W(DATA_W)
  ) u_dec_double (
      .code(code ^ double_flip),
      .data(double_data),
      .corrected(double_corrected),
      .uncorrectable(double_uncorrectable)
  );

  logic [DATA_W-1:0] any_data;
  logic              any_corrected;
  logic              any_uncorrectable;

  syw_ecc_dec #(
      .DATA_W(DATA_W)
  ) u_dec_any (
      .code(received),
      .data(any_data),
      .corrected(any_corrected),
      .uncorrectable(any_uncorrectable)
  );

  always_comb begin
    a_check_width : assert (CHECK_W == HAMMING_W + 1);
    a_code_word : assert (code == expected_code);
    if (data == '0) a_zero_word : assert (code == '0);

    a_clean : assert (clean_data == data && !clean_corrected && !clean_uncorrectable);

    if (single_position < CODE_W)
      a_single : assert (single_data == data && single_corrected && !single_uncorrectable);

    if (first_position < CODE_W && second_position < CODE_W && first_position != second_position)
      a_double : assert (double_uncorrectable && !double_corrected);

    a_any_flags : assert (any_corrected == expected_corrected && any_uncorrectable == expected_uncorrectable);
    if (!expected_uncorrectable) a_any_data : assert (any_data == expected_data);
  end

endmodule
