// Shared by the SECDED encoder and decoder, included inside the module body.
// Data bit i sits at Hamming position ecc_position(i): the i-th position from
// 3 up that is not a power of two. Check bit j covers the positions with bit
// j set; ecc_cover(j) is its mask over the data bits.

function integer ecc_position;
  input integer index;
  integer position;
  integer count;
  begin
    ecc_position = 0;
    count = 0;
    for (position = 3; position < 128; position = position + 1) begin
      if ((position & (position - 1)) != 0) begin
        if (count == index) begin
          ecc_position = position;
        end
        count = count + 1;
      end
    end
  end
endfunction

function [DATA_W-1:0] ecc_cover;
  input integer check_bit;
  integer index;
  begin
    ecc_cover = {DATA_W{1'b0}};
    for (index = 0; index < DATA_W; index = index + 1) begin
      ecc_cover[index] = ((ecc_position(index) >> check_bit) & 1) == 1;
    end
  end
endfunction
