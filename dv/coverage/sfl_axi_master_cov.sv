// Cover points of AXI error responses, stray beats and ID exhaustion.
module sfl_axi_master_cov
  import sfl_pkg::*;
(
    // cover points watch whole port structs and read only some fields
    // verilator lint_off UNUSEDSIGNAL
    input logic       clk,
    input logic       rst_n,
    input logic       mshr_axi_read_req_valid,
    input logic       axi_mshr_read_req_ready,
    input logic       axi_rvalid,
    input logic       axi_rready,
    input err_event_t axi_read_err_event,
    input err_event_t axi_write_err_event
    // verilator lint_on UNUSEDSIGNAL
);

  cov_axi_read_error :
  cover property (@(posedge clk) disable iff (!rst_n)
                  axi_read_err_event.valid && axi_read_err_event.kind == ERR_AXI_READ);

  cov_axi_write_error :
  cover property (@(posedge clk) disable iff (!rst_n)
                  axi_write_err_event.valid && axi_write_err_event.kind == ERR_AXI_WRITE);

  cov_axi_stray_r :
  cover property (@(posedge clk) disable iff (!rst_n)
                  axi_read_err_event.valid && axi_read_err_event.kind == ERR_AXI_STRAY);

  cov_axi_stray_b :
  cover property (@(posedge clk) disable iff (!rst_n)
                  axi_write_err_event.valid && axi_write_err_event.kind == ERR_AXI_STRAY);

  cov_axi_read_req_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
                  mshr_axi_read_req_valid && !axi_mshr_read_req_ready);

  cov_axi_rready_low :
  cover property (@(posedge clk) disable iff (!rst_n) axi_rvalid && !axi_rready);

endmodule

bind sfl_axi_master sfl_axi_master_cov u_sfl_axi_master_cov (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .mshr_axi_read_req_valid(mshr_axi_read_req_valid),
    .axi_mshr_read_req_ready(axi_mshr_read_req_ready),
    .axi_rvalid             (axi_rvalid),
    .axi_rready             (axi_rready),
    .axi_read_err_event     (axi_read_err_event),
    .axi_write_err_event    (axi_write_err_event)
);
