// Included inside the body of a RAM wrapper, once per module, so it has no
// include guard. The wrapper defines WORDS, WIDTH, MACRO_COUNT and the
// functions macro_words, macro_width and macro_area over its macro list.

function integer ceil_div;
  input integer numerator;
  input integer denominator;
  begin
    ceil_div = (numerator + denominator - 1) / denominator;
  end
endfunction

// placed area of a tiling with macro index
function integer tiling_area;
  input integer index;
  begin
    tiling_area = ceil_div(WORDS, macro_words(index)) * ceil_div(WIDTH, macro_width(index)) *
        macro_area(index);
  end
endfunction

// cheapest tiling, the lower index on a tie
function integer best_macro;
  input integer unused;
  integer index;
  begin
    best_macro = 0;
    for (index = 1; index < MACRO_COUNT; index = index + 1) begin
      if (tiling_area(index) < tiling_area(best_macro)) begin
        best_macro = index;
      end
    end
  end
endfunction
