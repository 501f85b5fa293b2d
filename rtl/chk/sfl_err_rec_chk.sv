// Record, counter and interrupt assertions for sfl_err_rec.

module sfl_err_rec_chk
  import sfl_pkg::*;
(
    // Some fields of the port structs are not checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                         clk,
    input logic                         rst_n,
    input err_event_t  [ErrSources-1:0] err_events,
    input err_status_t                  err_regs_status,
    input err_ctrl_t                    regs_err_ctrl,
    input logic                         slice_irq
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Kinds that arrived, two cycles back
  logic [ErrKinds-1:0] kinds_in;
  logic [ErrKinds-1:0] kinds_q1;
  logic [ErrKinds-1:0] kinds_q2;

  always_comb begin
    kinds_in = '0;
    for (int i = 0; i < ErrSources; i++) begin
      if (err_events[i].valid && int'(err_events[i].kind) < ErrKinds) begin
        kinds_in[err_events[i].kind] = 1'b1;
      end
    end
    kinds_in[0] = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kinds_q1 <= '0;
      kinds_q2 <= '0;
    end else begin
      kinds_q1 <= kinds_in;
      kinds_q2 <= kinds_q1;
    end
  end

  // The input register adds one cycle, so an event shows in the status two cycles on.
  assert property (@(posedge clk) disable iff (!rst_n)
      (err_regs_status.status & kinds_q2) == kinds_q2)
  else $error("sfl_err_rec: event kind missing from the status two cycles later");

  assert property (@(posedge clk) disable iff (!rst_n) !err_regs_status.status[0])
  else $error("sfl_err_rec: status bit 0 set");

  assert property (@(posedge clk) disable iff (!rst_n)
      err_regs_status.record.overflow |-> err_regs_status.record.valid)
  else $error("sfl_err_rec: overflow without a record");

  assert property (@(posedge clk) disable iff (!rst_n)
      err_regs_status.record.valid && !regs_err_ctrl.record_clear |=>
      err_regs_status.record.valid && $stable(
      err_regs_status.record.kind
  ) && $stable(
      err_regs_status.record.addr
  ) && $stable(
      err_regs_status.record.id
  ))
  else $error("sfl_err_rec: record changed while full");

  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      regs_err_ctrl.tag_ce_clear
  ) || err_regs_status.tag_ce_count >= $past(
      err_regs_status.tag_ce_count
  )) && ($past(
      regs_err_ctrl.data_ce_clear
  ) || err_regs_status.data_ce_count >= $past(
      err_regs_status.data_ce_count
  )))
  else $error("sfl_err_rec: correctable-error counter went down without a clear");

  assert property (@(posedge clk) disable iff (!rst_n)
      slice_irq == ((err_regs_status.status & $past(
      regs_err_ctrl.irq_enable
  )) != '0))
  else $error("sfl_err_rec: interrupt disagrees with status and enable");

endmodule

bind sfl_err_rec sfl_err_rec_chk u_sfl_err_rec_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .err_events     (err_events),
    .err_regs_status(err_regs_status),
    .regs_err_ctrl  (regs_err_ctrl),
    .slice_irq      (slice_irq)
);
