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

  // an all-zero word has all-zero check bits
  localparam tag_code_t ZeroCode = '0;

  way_mask_t way_drop;
  way_mask_t way_write;
  tag_row_t  code_kept;

  // KEPT AND CORRECTED WORDS
  for (genvar w = 0; w < Ways; w++) begin : g_encode
    sfl_secded_enc #(
        .DATA_W(TagWordBits)
    ) u_enc (
        .data  (tag_word_p3[w]),
        .poison(1'b0),
        .check (code_kept[w].check)
    );

    assign code_kept[w].word = tag_word_p3[w];
  end

  // WAY SELECT
  // operation word first, then the dropped way, then the corrected word
  always_comb begin
    way_drop = tag_repair_p3.drop_valid ? (way_mask_t'(1) << tag_repair_p3.drop_way) : '0;
    for (int w = 0; w < Ways; w++) begin
      way_write[w] = tag_init_p3 || tag_repair_p3.correct[w] || way_drop[w] ||
                     tag_write_p3.way_onehot[w];

      if (tag_init_p3 || (way_drop[w] && !tag_write_p3.way_onehot[w])) begin
        tag_ram_wr_data[w] = ZeroCode;
      end else if (tag_write_p3.way_onehot[w]) begin
        tag_ram_wr_data[w] = tag_write_p3.code;
      end else begin
        tag_ram_wr_data[w] = code_kept[w];
      end

      tag_ram_wr_mask[w*TagCodeBits+:TagCodeBits] = {TagCodeBits{way_write[w]}};
    end
  end

  // A miss that retries selects no way, and then the RAM is not enabled at all.
  assign tag_ram_wr_en = way_write != '0;

endmodule
