// P6 encode and P7 word of the data array.
module sfl_data_write
  import sfl_pkg::*;
  import sfl_data_pkg::*;
(
    input logic clk,

    // P6 LINE
    input logic  read_write_valid_p6,
    input line_t read_write_line_p6,

    // P7 WORD
    output data_word_t write_way_word_p7
);

  data_word_t word_p7_q;
  data_word_t word_p6;

  // P6 ENCODE
  sfl_data_line_enc u_enc (
      .data  (read_write_line_p6.data),
      .poison(read_write_line_p6.poison),
      .word  (word_p6)
  );

  // P7 WORD
  // The set and way of the P7 write are registered in the access part.
  always_ff @(posedge clk) begin
    if (read_write_valid_p6) word_p7_q <= word_p6;
  end

  assign write_way_word_p7 = word_p7_q;

endmodule
