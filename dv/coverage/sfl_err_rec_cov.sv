// Cover points of the error record and the interrupt.
module sfl_err_rec_cov
  import sfl_pkg::*;
(
    // cover points watch whole port structs and read only some fields
    // verilator lint_off UNUSEDSIGNAL
    input logic                         clk,
    input logic                         rst_n,
    input err_event_t  [ErrSources-1:0] err_events,
    input err_status_t                  err_regs_status,
    input logic                         slice_irq
    // verilator lint_on UNUSEDSIGNAL
);

  logic [ErrSources-1:0] source_valid;

  always_comb begin
    for (int unsigned s = 0; s < ErrSources; s++) source_valid[s] = err_events[s].valid;
  end

  cov_err_same_cycle_sources :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(source_valid) >= 2);

  cov_err_record_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(err_regs_status.record.overflow));

  cov_err_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(slice_irq));

endmodule

bind sfl_err_rec sfl_err_rec_cov u_sfl_err_rec_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .err_events     (err_events),
    .err_regs_status(err_regs_status),
    .slice_irq      (slice_irq)
);
