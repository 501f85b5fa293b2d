// P6 encode and P7 write stage of the data array.
module sfl_data_write
  import sfl_pkg::*;
  import sfl_data_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // P6 LINE
    input bank_write_t read_write_stage_p6,
    input line_t       read_write_line_p6,

    // P7 WRITE
    output bank_write_t write_access_stage_p7,
    output data_word_t  write_way_word_p7
);

  bank_write_t stage_p7_q;
  data_word_t  word_p7_q;
  data_word_t  word_p6;

  // P6 ENCODE
  sfl_data_line_enc u_enc (
      .data  (read_write_line_p6.data),
      .poison(read_write_line_p6.poison),
      .word  (word_p6)
  );

  // P7 STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_p7_q <= '0;
    else if (read_write_stage_p6.write || stage_p7_q.write) stage_p7_q <= read_write_stage_p6;
  end

  always_ff @(posedge clk) begin
    if (read_write_stage_p6.write) word_p7_q <= word_p6;
  end

  assign write_access_stage_p7 = stage_p7_q;
  assign write_way_word_p7 = word_p7_q;

endmodule
