// Extended Hamming SECDED encoder with a poison option.
module sfl_secded_enc #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = sfl_secded_pkg::check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] data,
    input  logic               poison,
    output logic [CHECK_W-1:0] check
);

  localparam int unsigned HAMMING_W = CHECK_W - 1;
  localparam logic [CHECK_W-1:0] POISON = CHECK_W'(sfl_secded_pkg::poison_pattern(DATA_W));

  function automatic logic [DATA_W-1:0] cover_mask(int unsigned check_index);
    logic [DATA_W-1:0] mask;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      mask[i] = ((sfl_secded_pkg::data_position(i) >> check_index) & 1) != 0;
    end
    return mask;
  endfunction

  logic [HAMMING_W-1:0] hamming;
  logic [  CHECK_W-1:0] check_good;

  // HAMMING BITS
  for (genvar b = 0; b < HAMMING_W; b++) begin : g_hamming
    localparam logic [DATA_W-1:0] COVER = cover_mask(b);
    assign hamming[b] = ^(data & COVER);
  end

  // OVERALL PARITY
  assign check_good = {^{data, hamming}, hamming};

  assign check = poison ? check_good ^ POISON : check_good;

endmodule
