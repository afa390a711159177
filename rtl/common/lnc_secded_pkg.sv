// SECDED code constants

package lnc_secded_pkg;

  // Count Hamming check bits plus the overall parity bit
  function automatic int secded_check_w(int data_w);
    int hamming_bits;
    hamming_bits = 1;
    while ((1 << hamming_bits) < data_w + hamming_bits + 1) begin
      hamming_bits++;
    end
    return hamming_bits + 1;
  endfunction

  // Find the code position of a data bit
  // Positions count from one, and every power of two is left to a check bit.
  function automatic int secded_data_position(int index);
    int position;
    int count;
    position = 0;
    count = -1;
    while (count < index) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        count++;
      end
    end
    return position;
  endfunction

endpackage
