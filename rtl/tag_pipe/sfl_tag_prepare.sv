// P2 half of the commit: way state and the op's own tag word, ready before the victim.
module sfl_tag_prepare
  import sfl_pkg::*;
  import sfl_tag_pipe_pkg::*;
(
    // The stage record arrives whole, and this unit reads its own fields.
    // verilator lint_off UNUSEDSIGNAL
    input  stage_p2_t    stage_p2,
    // verilator lint_on UNUSEDSIGNAL
    output commit_prep_t prepare_commit_p2
);

  // the stage records are taken whole and only some fields are read
  // verilator lint_off UNUSEDSIGNAL
  stage_p1_t s1;
  pipe_op_t  op;
  req_kind_t kind;
  // verilator lint_on UNUSEDSIGNAL
  logic      is_write;
  logic      hit;

  assign s1 = stage_p2.base;
  assign op = s1.op;
  assign kind = s1.kind;
  assign is_write = kind.write_full || kind.write_partial || kind.stash;
  assign hit = stage_p2.match != '0;

  // WAY STATE
  way_mask_t way_valid;
  way_mask_t way_dirty;
  way_mask_t hit_onehot;
  way_t      hit_way;
  tag_word_t hit_word;
  way_t      maint_way;
  tag_word_t maint_word;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      way_valid[w] = stage_p2.checked[w] && !stage_p2.ue[w] && stage_p2.word[w].valid;
      way_dirty[w] = way_valid[w] && stage_p2.word[w].dirty;
    end
  end

  // COUNTED LINES
  // An uncorrectable way above the lowest is left for a later op, but a miss may still take it
  // as an invalid victim. Its raw owner is then decremented with the install, or nothing
  // would ever decrement it. The lowest one is decremented by the repair instead.
  way_mask_t way_counted;

  always_comb begin
    logic lower_ue;
    lower_ue = 1'b0;
    for (int w = 0; w < Ways; w++) begin
      way_counted[w] = stage_p2.checked[w] && stage_p2.word[w].valid &&
                       !(stage_p2.ue[w] && !lower_ue);
      lower_ue = lower_ue || stage_p2.ue[w];
    end
  end

  // lowest matching way as an AND-OR select, not a priority mux chain
  always_comb begin
    logic lower_match;
    lower_match = 1'b0;
    hit_way = '0;
    hit_word = '0;
    for (int w = 0; w < Ways; w++) begin
      hit_onehot[w] = stage_p2.match[w] && !lower_match;
      lower_match = lower_match || stage_p2.match[w];
      hit_way = hit_way | (hit_onehot[w] ? way_t'(w) : '0);
      hit_word = hit_word | (hit_onehot[w] ? stage_p2.word[w] : '0);
    end
  end

  assign maint_way  = (op.maint.kind == MOP_ADDR) ? hit_way : op.maint.way;
  assign maint_word = (op.maint.kind == MOP_ADDR) ? hit_word : stage_p2.word[op.maint.way];

  // NEW WORD
  // The branch that writes a tag is known here, so only the way waits for P3.
  tag_word_t  install_word;
  tag_word_t  op_word;
  tag_check_t op_check;

  always_comb begin
    install_word = '0;
    install_word.tag = s1.tag;
    install_word.valid = 1'b1;
    install_word.dirty = is_write;
    install_word.partition = stage_p2.part;
    install_word.prefetched = kind.read && op.req.prefetch;
    install_word.reused = 1'b0;
  end

  always_comb begin
    op_word = install_word;
    if (op.is_maint) begin
      op_word = '0;
      if (!op.maint.invalidate) begin
        op_word = maint_word;
        op_word.dirty = 1'b0;
      end
    end else if (stage_p2.mshr.hit) begin
      op_word = hit_word;
      op_word.dirty = 1'b1;
    end else if (hit) begin
      op_word = hit_word;
      op_word.reused = 1'b1;
      if (!kind.read) op_word.dirty = 1'b1;
    end
  end

  sfl_secded_enc #(
      .DATA_W(TagWordBits)
  ) u_op_enc (
      .data  (op_word),
      .poison(1'b0),
      .check (op_check)
  );

  // TAG ERRORS
  // The repaired way and the error record are picked here, so that the counter update and the
  // error event of P3 leave from registers.
  tag_err_prep_t err;

  always_comb begin
    err = '0;
    err.ue_any = stage_p2.ue != '0;
    err.ue_more = (stage_p2.ue & (stage_p2.ue - 1'b1)) != '0;
    err.ue_way = lowest_way(stage_p2.ue);
    err.ue_word = stage_p2.word[err.ue_way];
    err.ce_any = stage_p2.ce != '0;
    err.ce_way = lowest_way(stage_p2.ce);
    err.ce_tag = stage_p2.word[err.ce_way].tag;
    for (int w = 0; w < Ways; w++) err.ce_count += ce_count_t'(stage_p2.ce[w]);
  end

  // RESULT
  always_comb begin
    prepare_commit_p2.way_valid = way_valid;
    prepare_commit_p2.way_dirty = way_dirty;
    prepare_commit_p2.way_counted = way_counted;
    prepare_commit_p2.hit = hit;
    prepare_commit_p2.hit_way = hit_way;
    prepare_commit_p2.hit_onehot = hit_onehot;
    prepare_commit_p2.maint_way = maint_way;
    prepare_commit_p2.maint_onehot = way_mask_t'(1) << maint_way;
    prepare_commit_p2.hit_write = hit && (!kind.read || !hit_word.reused);
    prepare_commit_p2.join_write = hit && is_write;
    prepare_commit_p2.op_code.word = op_word;
    prepare_commit_p2.op_code.check = op_check;
    prepare_commit_p2.err = err;
  end

endmodule
