// Code geometry shared by the SECDED encoder and decoder.
package sfl_secded_pkg;

  // Hamming check bits, excluding the overall parity bit. One spare syndrome
  // above the last codeword position is always kept, because the poison
  // encoding needs a syndrome that no single or double error can produce.
  function automatic int unsigned hamming_width(int unsigned data_w);
    int unsigned width;
    width = 1;
    for (int unsigned w = 31; w >= 1; w--) begin
      if ((64'd1 << w) >= 64'(data_w) + 64'(w) + 64'd2) width = w;
    end
    return width;
  endfunction

  // Hamming bits plus the overall parity bit
  function automatic int unsigned check_width(int unsigned data_w);
    return hamming_width(data_w) + 1;
  endfunction

  // Codeword position of a data bit: positions count from 1 and powers of
  // two are taken by the Hamming check bits.
  function automatic int unsigned data_position(int unsigned index);
    int unsigned position;
    int unsigned count;
    position = 0;
    count = 0;
    for (int unsigned candidate = 3; candidate < 2 * index + 8; candidate++) begin
      if ((candidate & (candidate - 1)) != 0) begin
        if (count == index && position == 0) position = candidate;
        count++;
      end
    end
    return position;
  endfunction

  // Poison: every Hamming bit inverted, and the overall parity bit inverted
  // when that count is even, so the syndrome is all ones with odd parity.
  function automatic logic [31:0] poison_pattern(int unsigned data_w);
    int unsigned hamming;
    logic [31:0] pattern;
    hamming = hamming_width(data_w);
    pattern = (32'd1 << hamming) - 32'd1;
    if (hamming % 2 == 0) pattern[hamming] = 1'b1;
    return pattern;
  endfunction

endpackage
