// Cover points of command refusal, walks, scrubbing and write-back errors.
module sfl_maint_cov
  import sfl_pkg::*;
(
    // cover points watch whole port structs and read only some fields
    // verilator lint_off UNUSEDSIGNAL
    input logic           clk,
    input logic           rst_n,
    input maint_cmd_t     regs_maint_cmd,
    input maint_status_t  maint_status,
    input logic           maint_ingress_op_valid,
    input maint_op_t      maint_ingress_op,
    input logic           ingress_maint_op_taken,
    input maint_outcome_t pipe_maint_outcome_p3
    // verilator lint_on UNUSEDSIGNAL
);

  cov_maint_refused_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
                  regs_maint_cmd.valid && maint_status.init_done && maint_status.busy
                  && regs_maint_cmd.cmd < MCMD_PRED_FLUSH);

  cov_maint_refused_before_init :
  cover property (@(posedge clk) disable iff (!rst_n)
                  regs_maint_cmd.valid && !maint_status.init_done);

  cov_maint_both_classes_busy :
  cover property (@(posedge clk) disable iff (!rst_n) maint_status.busy && maint_status.pred_busy);

  cov_maint_walk_retry :
  cover property (@(posedge clk) disable iff (!rst_n)
                  pipe_maint_outcome_p3.valid && pipe_maint_outcome_p3.outcome.retry
                  && maint_status.disabling != '0);

  cov_maint_way_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) (maint_status.disabled & ~$past(
      maint_status.disabled
  )) != '0);

  cov_maint_scrub_issued :
  cover property (@(posedge clk) disable iff (!rst_n)
                  maint_ingress_op_valid && ingress_maint_op_taken
                  && maint_ingress_op.kind == MOP_SCRUB);

  cov_maint_wb_error :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(maint_status.wb_error));

endmodule

bind sfl_maint sfl_maint_cov u_sfl_maint_cov (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .regs_maint_cmd        (regs_maint_cmd),
    .maint_status          (maint_status),
    .maint_ingress_op_valid(maint_ingress_op_valid),
    .maint_ingress_op      (maint_ingress_op),
    .ingress_maint_op_taken(ingress_maint_op_taken),
    .pipe_maint_outcome_p3 (pipe_maint_outcome_p3)
);
