// SECDED check matrix of the snoop filter entries

// Column of data bit INDEX: the odd-weight 7-bit vectors of weight 3, then 5,
// then 7, each group in ascending order. A single-bit data error gives this
// column as its syndrome, and a check bit error gives a weight-one syndrome.
function [6:0] gha_secded_column;
  input integer index;
  integer weight;
  integer value;
  integer bit_index;
  integer ones;
  integer found;
  begin
    gha_secded_column = 7'd0;
    found = 0;
    for (weight = 3; weight <= 7; weight = weight + 2) begin
      for (value = 1; value < 128; value = value + 1) begin
        ones = 0;
        for (bit_index = 0; bit_index < 7; bit_index = bit_index + 1) begin
          ones = ones + value[bit_index];
        end
        if (ones == weight) begin
          if (found == index) begin
            gha_secded_column = value[6:0];
          end
          found = found + 1;
        end
      end
    end
  end
endfunction
