// Issue-slot handshake, status and queue assertions for sfl_maint.

module sfl_maint_chk
  import sfl_pkg::*;
(
    // Some fields of the port structs are not checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                 clk,
    input logic                 rst_n,
    input maint_status_t        maint_status,
    input logic                 maint_ingress_op_valid,
    input maint_op_t            maint_ingress_op,
    input logic                 ingress_maint_op_taken,
    input maint_outcome_t       pipe_maint_outcome_p3,
    input pred_flush_t          maint_pred_flush,
    input logic                 maint_sampler_rotate,
    input logic                 maint_ingress_init_done,
    input logic                 flight_push,
    input maint_op_t            flight_push_op,
    input logic                 flight_full,
    input logic                 flight_empty,
    input logic           [3:0] held
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ISSUE SLOT
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_maint_op_taken |-> maint_ingress_op_valid)
  else $error("sfl_maint: operation taken while none presented");

  assert property (@(posedge clk) disable iff (!rst_n)
      maint_ingress_op_valid && !ingress_maint_op_taken |=>
      maint_ingress_op_valid && $stable(
      maint_ingress_op
  ))
  else $error("sfl_maint: presented operation changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      maint_ingress_op_valid && !maint_ingress_init_done |-> maint_ingress_op.kind == MOP_INIT)
  else $error("sfl_maint: operation other than MOP_INIT during the sweep");

  assert property (@(posedge clk) disable iff (!rst_n)
      maint_ingress_op_valid && maint_ingress_init_done |-> maint_ingress_op.kind != MOP_INIT)
  else $error("sfl_maint: MOP_INIT after the sweep");

  // REGISTERED GRANT
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_maint_op_taken |=> flight_push && flight_push_op == $past(
      maint_ingress_op
  ))
  else $error("sfl_maint: in-flight queue did not record the operation taken");

  // QUEUES
  assert property (@(posedge clk) disable iff (!rst_n) flight_push |-> !flight_full)
  else $error("sfl_maint: in-flight queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) pipe_maint_outcome_p3.valid |-> !flight_empty)
  else $error("sfl_maint: outcome with no operation in flight");

  assert property (@(posedge clk) disable iff (!rst_n) held <= 4'd8)
  else $error("sfl_maint: more operations held than slots");

  // STATUS
  assert property (@(posedge clk) disable iff (!rst_n) maint_ingress_init_done |=> maint_ingress_init_done)
  else $error("sfl_maint: init done fell");

  assert property (@(posedge clk) disable iff (!rst_n) maint_ingress_init_done == maint_status.init_done)
  else $error("sfl_maint: init done level and status disagree");

  assert property (@(posedge clk) disable iff (!rst_n) !(maint_status.busy && maint_status.done))
  else $error("sfl_maint: cache class busy and done together");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(maint_status.pred_busy && maint_status.pred_done))
  else $error("sfl_maint: predictor class busy and done together");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(maint_status.disabling))
  else $error("sfl_maint: more than one way being disabled");

  assert property (@(posedge clk) disable iff (!rst_n)
      (maint_status.disabling & maint_status.disabled) == '0)
  else $error("sfl_maint: way both disabled and being disabled");

  assert property (@(posedge clk) disable iff (!rst_n)
      maint_status.disabling != '0 |-> maint_status.busy)
  else $error("sfl_maint: way being disabled with no command running");

  // PULSES
  assert property (@(posedge clk) disable iff (!rst_n) maint_pred_flush.valid |=> !maint_pred_flush.valid)
  else $error("sfl_maint: predictor flush longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      maint_pred_flush.valid |-> maint_status.pred_busy)
  else $error("sfl_maint: predictor flush with the class idle");

endmodule

bind sfl_maint sfl_maint_chk u_sfl_maint_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .maint_status           (maint_status),
    .maint_ingress_op_valid (maint_ingress_op_valid),
    .maint_ingress_op       (maint_ingress_op),
    .ingress_maint_op_taken (ingress_maint_op_taken),
    .pipe_maint_outcome_p3  (pipe_maint_outcome_p3),
    .maint_pred_flush       (maint_pred_flush),
    .maint_sampler_rotate   (maint_sampler_rotate),
    .maint_ingress_init_done(maint_ingress_init_done),
    .flight_push            (u_issue.grant_q),
    .flight_push_op         (u_issue.present_q.head.item.op),
    .flight_full            (u_issue.flight_full),
    .flight_empty           (u_issue.flight_empty),
    .held                   (u_issue.held_total)
);
