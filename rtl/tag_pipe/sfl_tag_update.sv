// Tag row write of P3: the operation's way, ECC repairs and the init sweep.
module sfl_tag_update
  import sfl_pkg::*;
  import sfl_tag_pipe_pkg::*;
(
    input  tag_words_t                     tag_word_p3,      // corrected words read at P1
    input  tag_op_write_t                  tag_write_p3,
    input  tag_repair_t                    tag_repair_p3,
    input  logic                           tag_init_p3,
    output logic                           tag_ram_wr_en,
    output logic          [TagRowBits-1:0] tag_ram_wr_mask,
    output tag_row_t                       tag_ram_wr_data
);

  way_mask_t  way_write;
  tag_words_t word_new;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      way_write[w] = tag_init_p3 || tag_repair_p3.correct[w] ||
                     (tag_repair_p3.drop_valid && tag_repair_p3.drop_way == way_t'(w)) ||
                     (tag_write_p3.valid && tag_write_p3.way == way_t'(w));

      // operation word first, then the dropped way, then the corrected word
      if (tag_init_p3) begin
        word_new[w] = '0;
      end else if (tag_write_p3.valid && tag_write_p3.way == way_t'(w)) begin
        word_new[w] = tag_write_p3.word;
      end else if (tag_repair_p3.drop_valid && tag_repair_p3.drop_way == way_t'(w)) begin
        word_new[w] = '0;
      end else begin
        word_new[w] = tag_word_p3[w];
      end
    end
  end

  // CHECK BITS
  for (genvar w = 0; w < Ways; w++) begin : g_encode
    sfl_secded_enc #(
        .DATA_W(TagWordBits)
    ) u_enc (
        .data  (word_new[w]),
        .poison(1'b0),
        .check (tag_ram_wr_data[w].check)
    );

    assign tag_ram_wr_data[w].word = word_new[w];
    assign tag_ram_wr_mask[w*TagCodeBits+:TagCodeBits] = {TagCodeBits{way_write[w]}};
  end

  assign tag_ram_wr_en = way_write != '0;

endmodule
