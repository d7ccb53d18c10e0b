// SECDED code layout
// A module that includes this file declares the parameter DATA_W.

// Return the codeword position of a data bit, skipping powers of two
function automatic integer secded_position;
  input integer data_index;
  integer position;
  integer count;
  begin
    position = 2;
    count = -1;
    while (count < data_index) begin
      position = position + 1;
      if ((position & (position - 1)) != 0) count = count + 1;
    end
    secded_position = position;
  end
endfunction

// Return the data bits covered by one Hamming check bit
function automatic [DATA_W-1:0] secded_mask;
  input integer check_index;
  integer data_index;
  begin
    secded_mask = {DATA_W{1'b0}};
    for (data_index = 0; data_index < DATA_W; data_index = data_index + 1) begin
      secded_mask[data_index] = ((secded_position(data_index) >> check_index) & 1) == 1;
    end
  end
endfunction
