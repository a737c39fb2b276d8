// Extended Hamming code layout shared by the SECDED encoder and decoder
package wf_secded_pkg;

  function automatic int unsigned hamming_bits(int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_w + r + 1) begin
      r++;
    end
    return r;
  endfunction

  function automatic int unsigned ecc_width(int unsigned data_w);
    return hamming_bits(data_w) + 1;
  endfunction

  // Codeword position of data bit j, skipping the power-of-two check positions
  function automatic int unsigned data_pos(int unsigned j);
    int unsigned pos;
    int unsigned seen;
    pos  = 2;
    seen = 0;
    while (1) begin
      pos++;
      if ((pos & (pos - 1)) != 0) begin
        if (seen == j) begin
          break;
        end
        seen++;
      end
    end
    return pos;
  endfunction

endpackage
