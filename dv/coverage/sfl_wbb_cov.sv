// Cover points of write-back and tracker occupancy and write errors.
module sfl_wbb_cov
  import sfl_pkg::*;
(
    // cover points watch whole port structs and read only some fields
    // verilator lint_off UNUSEDSIGNAL
    input logic            clk,
    input logic            rst_n,
    input wbb_free_t       wbb_pipe_free,
    input tracker_lookup_t wbb_pipe_lookup_p1,
    input lookup_t         pipe_wbb_lookup_p1,
    input logic            wbb_axi_write_req_valid,
    input logic            axi_wbb_write_req_ready,
    input logic            axi_wbb_write_rsp_valid,
    input axi_write_rsp_t  axi_wbb_write_rsp
    // verilator lint_on UNUSEDSIGNAL
);

  cov_wbb_wb_full :
  cover property (@(posedge clk) disable iff (!rst_n) wbb_pipe_free.wb_free == '0);

  cov_wbb_tracker_full :
  cover property (@(posedge clk) disable iff (!rst_n) wbb_pipe_free.tracker_free == '0);

  cov_wbb_tracker_hit :
  cover property (@(posedge clk) disable iff (!rst_n)
                  pipe_wbb_lookup_p1.valid && wbb_pipe_lookup_p1.hit);

  cov_wbb_write_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
                  wbb_axi_write_req_valid && !axi_wbb_write_req_ready);

  cov_wbb_write_error :
  cover property (@(posedge clk) disable iff (!rst_n)
                  axi_wbb_write_rsp_valid && axi_wbb_write_rsp.error);

endmodule

bind sfl_wbb sfl_wbb_cov u_sfl_wbb_cov (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .wbb_pipe_free          (wbb_pipe_free),
    .wbb_pipe_lookup_p1     (wbb_pipe_lookup_p1),
    .pipe_wbb_lookup_p1     (lookup_p1_q),
    .wbb_axi_write_req_valid(wbb_axi_write_req_valid),
    .axi_wbb_write_req_ready(axi_wbb_write_req_ready),
    .axi_wbb_write_rsp_valid(axi_wbb_write_rsp_valid),
    .axi_wbb_write_rsp      (axi_wbb_write_rsp)
);
