// Cover points of predictor training, flush and ECC.
module sfl_predictor_cov
  import sfl_pkg::*;
(
    // cover points watch whole port structs and read only some fields
    // verilator lint_off UNUSEDSIGNAL
    input logic        clk,
    input logic        rst_n,
    input pred_flush_t maint_pred_flush,
    input logic        train_read_valid_t1,
    input logic        train_read_drop_t1,
    input group_t      train_read_group_t1,
    input logic        train_write_valid_t2,
    input logic        train_write_drop_t2,
    input reuse_t      train_write_value_t2,
    input logic        pred_srrip_force,
    input logic        pred_maint_flush_done
    // verilator lint_on UNUSEDSIGNAL
);

  // FLUSH AGAINST A TRAINING UPDATE
  cov_pred_flush_during_train :
  cover property (@(posedge clk) disable iff (!rst_n)
                  train_read_valid_t1 && !train_read_drop_t1 && maint_pred_flush.valid
                  && maint_pred_flush.group == train_read_group_t1);

  cov_pred_train_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) train_write_valid_t2 && train_write_drop_t2);

  // SATURATION
  cov_pred_train_at_max :
  cover property (@(posedge clk) disable iff (!rst_n)
                  train_write_valid_t2 && !train_write_drop_t2
                  && train_write_value_t2 == reuse_t'(ReuseNone));

  cov_pred_train_at_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
                  train_write_valid_t2 && !train_write_drop_t2 && train_write_value_t2 == '0);

  // ECC AND FLUSH COMPLETION
  cov_pred_srrip_force :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(pred_srrip_force));

  cov_pred_flush_done :
  cover property (@(posedge clk) disable iff (!rst_n) pred_maint_flush_done);

endmodule

bind sfl_predictor sfl_predictor_cov u_sfl_predictor_cov (
    .clk                  (clk),
    .rst_n                (rst_n),
    .maint_pred_flush     (maint_pred_flush),
    .train_read_valid_t1  (train_t1_q.valid),
    .train_read_drop_t1   (train_t1_q.drop),
    .train_read_group_t1  (train_t1_q.row[PredRowBits-1-:GroupBits]),
    .train_write_valid_t2 (train_t2_q.valid),
    .train_write_drop_t2  (train_t2_q.drop),
    .train_write_value_t2 (train_t2_q.value),
    .pred_srrip_force     (pred_srrip_force),
    .pred_maint_flush_done(pred_maint_flush_done)
);
