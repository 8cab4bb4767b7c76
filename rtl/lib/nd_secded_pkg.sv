// Extended Hamming code positions shared by the SECDED encoder and decoder.
package nd_secded_pkg;

  function automatic int unsigned parity_bits(int unsigned data_w);
    int unsigned bits = 1;
    while ((1 << bits) < data_w + bits + 1) begin
      bits++;
    end
    return bits;
  endfunction

  // codeword position (1-based, never a power of two) of data bit i
  function automatic int unsigned data_pos(int unsigned i);
    int unsigned pos = 0;
    int unsigned seen = 0;
    for (pos = 3; seen <= i; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        if (seen == i) begin
          return pos;
        end
        seen++;
      end
    end
    return pos;
  endfunction

endpackage
