// Cover points of sampler expiry, match, replacement and training backpressure.
module sfl_sampler_cov
  import sfl_pkg::*;
(
    // cover points watch whole port structs and read only some fields
    // verilator lint_off UNUSEDSIGNAL
    input logic   clk,
    input logic   rst_n,
    input logic   write_s2,
    input logic   expire_any_s2,
    input logic   match_any_s2,
    input logic   free_any_s2,
    input logic   train_lost,
    input logic   maint_sampler_rotate,
    input train_t sampler_pred_train,
    input logic   pred_sampler_train_ready
    // verilator lint_on UNUSEDSIGNAL
);

  cov_sampler_expiry :
  cover property (@(posedge clk) disable iff (!rst_n) write_s2 && expire_any_s2);

  cov_sampler_match :
  cover property (@(posedge clk) disable iff (!rst_n) write_s2 && match_any_s2);

  cov_sampler_replace_oldest :
  cover property (@(posedge clk) disable iff (!rst_n) write_s2 && !match_any_s2 && !free_any_s2);

  cov_sampler_expiry_and_match :
  cover property (@(posedge clk) disable iff (!rst_n) write_s2 && expire_any_s2 && match_any_s2);

  cov_sampler_train_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n)
                  sampler_pred_train.valid && !pred_sampler_train_ready);

  cov_sampler_train_lost :
  cover property (@(posedge clk) disable iff (!rst_n) train_lost);

  cov_sampler_rotate :
  cover property (@(posedge clk) disable iff (!rst_n) maint_sampler_rotate);

endmodule

bind sfl_sampler sfl_sampler_cov u_sfl_sampler_cov (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .write_s2                (write_s2),
    .expire_any_s2           (eval_s2_q.expire_any),
    .match_any_s2            (eval_s2_q.match_any),
    .free_any_s2             (eval_s2_q.free_any),
    .train_lost              (train_lost),
    .maint_sampler_rotate    (maint_sampler_rotate),
    .sampler_pred_train      (sampler_pred_train),
    .pred_sampler_train_ready(pred_sampler_train_ready)
);
