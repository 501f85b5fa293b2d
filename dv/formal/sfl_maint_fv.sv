// Formal harness of sfl_maint: commands, outcomes and tracker events are free.
module sfl_maint_fv
  import sfl_pkg::*;
(
    input logic                                clk,
    input cfg_live_t                           cfg_live,
    input maint_cmd_t                          regs_maint_cmd,
    input logic                                ingress_maint_op_taken,
    input maint_outcome_t                      pipe_maint_outcome_p3,
    input logic           [TrackerEntries-1:0] wbb_tracker_busy,
    input logic           [TrackerEntries-1:0] wbb_tracker_freed,
    input logic           [TrackerEntries-1:0] wbb_tracker_error,
    input logic                                pred_maint_flush_done,
    input logic                                pred_init_done,
    input logic                                sampler_init_done
);

  logic          rst_n;
  logic          start_q = 1'b1;
  maint_status_t maint_status;
  logic          maint_ingress_op_valid;
  maint_op_t     maint_ingress_op;
  pred_flush_t   maint_pred_flush;
  logic          maint_sampler_rotate;
  logic          maint_ingress_init_done;

  // RESET IN THE FIRST CYCLE
  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  // The drain rules hold for any tracker events, so none is constrained.
  sfl_maint u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_live               (cfg_live),
      .regs_maint_cmd         (regs_maint_cmd),
      .maint_status           (maint_status),
      .maint_ingress_op_valid (maint_ingress_op_valid),
      .maint_ingress_op       (maint_ingress_op),
      .ingress_maint_op_taken (ingress_maint_op_taken),
      .pipe_maint_outcome_p3  (pipe_maint_outcome_p3),
      .wbb_tracker_busy       (wbb_tracker_busy),
      .wbb_tracker_freed      (wbb_tracker_freed),
      .wbb_tracker_error      (wbb_tracker_error),
      .maint_pred_flush       (maint_pred_flush),
      .pred_maint_flush_done  (pred_maint_flush_done),
      .pred_init_done         (pred_init_done),
      .sampler_init_done      (sampler_init_done),
      .maint_sampler_rotate   (maint_sampler_rotate),
      .maint_ingress_init_done(maint_ingress_init_done)
  );

endmodule
