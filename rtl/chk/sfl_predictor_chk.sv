// Handshake, sweep and training-step assertions for sfl_predictor.
module sfl_predictor_chk
  import sfl_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      train_valid,
    input logic      pred_sampler_train_ready,
    input logic      flush_valid,
    input logic      pred_maint_flush_done,
    input logic      pred_init_done,
    input logic      pred_srrip_force,
    input logic      regs_pred_force_clear,
    input logic      err_valid,
    input err_kind_e err_kind,
    input logic      flush_pending,
    input logic      sweep_idle,
    input logic      sweep_write,
    input logic      train_write,
    input logic      train_valid_t1,
    input reuse_t    train_sample_t1,
    input reuse_t    train_base_t1,
    input reuse_t    train_next_t1
);

  logic [1:0] flushes_open_q;

  // FLUSH BOOKKEEPING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushes_open_q <= '0;
    end else begin
      flushes_open_q <= flushes_open_q + 2'(flush_valid) - 2'(pred_maint_flush_done);
    end
  end

  // INIT AND FLUSH
  assert property (@(posedge clk) disable iff (!rst_n) pred_init_done |=> pred_init_done)
  else $error("sfl_predictor: init done fell");

  assert property (@(posedge clk) disable iff (!rst_n)
      !pred_init_done |-> !pred_sampler_train_ready)
  else $error("sfl_predictor: training taken before the init sweep ended");

  assert property (@(posedge clk) disable iff (!rst_n) !(flush_valid && flush_pending))
  else $error("sfl_predictor: flush request while another one waits");

  assert property (@(posedge clk) disable iff (!rst_n)
      pred_maint_flush_done |-> flushes_open_q != '0)
  else $error("sfl_predictor: flush done without a flush");

  assert property (@(posedge clk) disable iff (!rst_n)
      pred_maint_flush_done |=> !pred_maint_flush_done)
  else $error("sfl_predictor: flush done longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !(sweep_write && train_write))
  else $error("sfl_predictor: sweep and training share the write port");

  assert property (@(posedge clk) disable iff (!rst_n) sweep_write |-> !sweep_idle)
  else $error("sfl_predictor: sweep write while idle");

  // TRAINING STEP
  // The new value lies between the old one and the sample and moves by at least one.
  assert property (@(posedge clk) disable iff (!rst_n)
      train_valid_t1 && train_sample_t1 > train_base_t1 |->
      train_next_t1 > train_base_t1 && train_next_t1 <= train_sample_t1)
  else $error("sfl_predictor: upward step out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      train_valid_t1 && train_sample_t1 < train_base_t1 |->
      train_next_t1 < train_base_t1 && train_next_t1 >= train_sample_t1)
  else $error("sfl_predictor: downward step out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      train_valid_t1 && train_sample_t1 == train_base_t1 |-> train_next_t1 == train_base_t1)
  else $error("sfl_predictor: step without a difference");

  // ERRORS
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> err_kind == ERR_PRED_ECC)
  else $error("sfl_predictor: wrong error kind");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(pred_srrip_force) |-> err_valid)
  else $error("sfl_predictor: SRRIP force set without an error");

  assert property (@(posedge clk) disable iff (!rst_n) pred_srrip_force && !err_valid |-> $past(
      pred_srrip_force
  ))
  else $error("sfl_predictor: SRRIP force rose on its own");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      pred_srrip_force
  ) |-> $past(
      regs_pred_force_clear
  ))
  else $error("sfl_predictor: SRRIP force fell without a clear");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {train_valid, pred_sampler_train_ready, flush_valid}
  ))
  else $error("sfl_predictor: unknown control input");

endmodule

bind sfl_predictor sfl_predictor_chk u_sfl_predictor_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .train_valid             (sampler_pred_train.valid),
    .pred_sampler_train_ready(pred_sampler_train_ready),
    .flush_valid             (maint_pred_flush.valid),
    .pred_maint_flush_done   (pred_maint_flush_done),
    .pred_init_done          (pred_init_done),
    .pred_srrip_force        (pred_srrip_force),
    .regs_pred_force_clear   (regs_pred_force_clear),
    .err_valid               (pred_err_event.valid),
    .err_kind                (pred_err_event.kind),
    .flush_pending           (ctrl_q.pending_valid),
    .sweep_idle              (ctrl_q.mode == ModeIdle),
    .sweep_write             (sweep_write),
    .train_write             (train_write_t2),
    .train_valid_t1          (train_t1_q.valid),
    .train_sample_t1         (train_t1_q.sample),
    .train_base_t1           (train_base_t1),
    .train_next_t1           (train_next_t1)
);
