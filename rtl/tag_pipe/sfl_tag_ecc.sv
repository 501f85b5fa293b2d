// Tag word SECDED check and hit search over the sixteen ways of a set.
module sfl_tag_ecc
  import sfl_pkg::*;
  import sfl_tag_pipe_pkg::*;
(
    input  tag_row_t   tag_ram_row_p1,
    input  tag_t       req_tag_p1,
    input  way_mask_t  check_mask_p1,      // ways under check, disabled ways left out
    output tag_words_t ecc_fixed_word_p1,
    output way_mask_t  ecc_ce_p1,
    output way_mask_t  ecc_ue_p1,
    output way_mask_t  ecc_match_p1
);

  for (genvar w = 0; w < Ways; w++) begin : g_way
    tag_word_t fixed;
    logic      corrected;
    logic      uncorrectable;
    logic      poisoned;

    sfl_secded_dec #(
        .DATA_W(TagWordBits)
    ) u_dec (
        .data         (tag_ram_row_p1[w].word),
        .check        (tag_ram_row_p1[w].check),
        .data_fixed   (fixed),
        .corrected    (corrected),
        .uncorrectable(uncorrectable),
        .poisoned     (poisoned)
    );

    // a poisoned tag never gets written, so it reads as uncorrectable
    assign ecc_fixed_word_p1[w] = fixed;
    assign ecc_ce_p1[w] = check_mask_p1[w] && corrected && !poisoned;
    assign ecc_ue_p1[w] = check_mask_p1[w] && (uncorrectable || poisoned);

    // HIT SEARCH
    assign ecc_match_p1[w] = check_mask_p1[w] && !ecc_ue_p1[w] && fixed.valid &&
                             (fixed.tag == req_tag_p1);
  end

endmodule
