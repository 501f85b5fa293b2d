// Cover points of the data path stalls, merges and ECC results.
module sfl_data_array_cov
  import sfl_pkg::*;
(
    // cover points watch whole port structs and read only some fields
    // verilator lint_off UNUSEDSIGNAL
    input logic        clk,
    input logic        rst_n,
    input logic        pipe_stall,
    input data_cmd_t   pipe_data_cmd_p3,
    input logic        data_pipe_stall_req,
    input fill_write_t mshr_data_fill,
    input logic        data_mshr_fill_ready,
    input err_event_t  data_err_event
    // verilator lint_on UNUSEDSIGNAL
);

  cov_data_stall_req :
  cover property (@(posedge clk) disable iff (!rst_n) data_pipe_stall_req);

  cov_data_fill_with_stall :
  cover property (@(posedge clk) disable iff (!rst_n)
                  mshr_data_fill.valid && data_mshr_fill_ready && pipe_stall);

  cov_data_partial_merge :
  cover property (@(posedge clk) disable iff (!rst_n)
                  !pipe_stall && pipe_data_cmd_p3.valid && pipe_data_cmd_p3.merge
                  && pipe_data_cmd_p3.read_line);

  cov_data_scrub :
  cover property (@(posedge clk) disable iff (!rst_n)
                  !pipe_stall && pipe_data_cmd_p3.valid && pipe_data_cmd_p3.scrub);

  cov_data_ce :
  cover property (@(posedge clk) disable iff (!rst_n)
                  data_err_event.valid && data_err_event.kind == ERR_DATA_CE);

  cov_data_ue :
  cover property (@(posedge clk) disable iff (!rst_n)
                  data_err_event.valid && data_err_event.kind == ERR_DATA_UE);

endmodule

bind sfl_data_array sfl_data_array_cov u_sfl_data_array_cov (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pipe_stall          (pipe_stall),
    .pipe_data_cmd_p3    (pipe_data_cmd_p3),
    .data_pipe_stall_req (data_pipe_stall_req),
    .mshr_data_fill      (mshr_data_fill),
    .data_mshr_fill_ready(data_mshr_fill_ready),
    .data_err_event      (data_err_event)
);
