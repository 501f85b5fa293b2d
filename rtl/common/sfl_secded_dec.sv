// Extended Hamming SECDED decoder with poison detection.
module sfl_secded_dec #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = sfl_secded_pkg::check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] data,
    input  logic [CHECK_W-1:0] check,
    output logic [ DATA_W-1:0] data_fixed,
    output logic               corrected,      // single error, data_fixed is good
    output logic               uncorrectable,  // double error, poison or worse
    output logic               poisoned        // exact poison encoding
);

  localparam int unsigned HAMMING_W = CHECK_W - 1;
  localparam int unsigned LAST_POSITION = DATA_W + HAMMING_W;

  function automatic logic [DATA_W-1:0] cover_mask(int unsigned check_index);
    logic [DATA_W-1:0] mask;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      mask[i] = ((sfl_secded_pkg::data_position(i) >> check_index) & 1) != 0;
    end
    return mask;
  endfunction

  logic [HAMMING_W-1:0] syndrome;
  logic                 parity_odd;
  logic                 syndrome_in_range;
  logic                 syndrome_zero;

  // SYNDROME
  for (genvar b = 0; b < HAMMING_W; b++) begin : g_syndrome
    localparam logic [DATA_W-1:0] COVER = cover_mask(b);
    assign syndrome[b] = ^(data & COVER) ^ check[b];
  end

  assign parity_odd = ^{data, check};
  assign syndrome_zero = syndrome == '0;
  assign syndrome_in_range = 32'(syndrome) <= LAST_POSITION;

  // CLASSIFY
  assign corrected = parity_odd && syndrome_in_range;
  assign uncorrectable = (!parity_odd && !syndrome_zero) || (parity_odd && !syndrome_in_range);
  assign poisoned = parity_odd && (syndrome == {HAMMING_W{1'b1}});

  // CORRECT
  for (genvar i = 0; i < DATA_W; i++) begin : g_correct
    localparam logic [HAMMING_W-1:0] POSITION = HAMMING_W'(sfl_secded_pkg::data_position(i));
    assign data_fixed[i] = data[i] ^ (corrected && syndrome == POSITION);
  end

endmodule
