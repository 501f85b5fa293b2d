// Cover points of the request table, write-data buffer and mesh errors.
module sfl_ingress_cov
  import sfl_pkg::*;
(
    // cover points watch whole port structs and read only some fields
    // verilator lint_off UNUSEDSIGNAL
    input logic       clk,
    input logic       rst_n,
    input logic       mesh_req_valid,
    input logic       mesh_wdata_valid,
    input logic       maint_ingress_op_valid,
    input logic       ingress_maint_op_taken,
    input pipe_op_t   ingress_pipe_op_p0,
    input logic       pipe_ingress_hold,
    input logic       pipe_stall,
    input logic       ingress_pipe_stall_req,
    input err_event_t ingress_err_event,
    input err_event_t ingress_req_err_event
    // verilator lint_on UNUSEDSIGNAL
);

  cov_ingress_fill_port_stall :
  cover property (@(posedge clk) disable iff (!rst_n) ingress_pipe_stall_req);

  cov_ingress_req_and_wdata :
  cover property (@(posedge clk) disable iff (!rst_n) mesh_req_valid && mesh_wdata_valid);

  cov_ingress_maint_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
                  maint_ingress_op_valid && !ingress_maint_op_taken && ingress_pipe_op_p0.valid
                  && !ingress_pipe_op_p0.is_maint);

  // registered grant during a stall
  cov_ingress_maint_grant_stall :
  cover property (@(posedge clk) disable iff (!rst_n) $past(ingress_maint_op_taken) && pipe_stall);

  // grant right after a stall
  cov_ingress_maint_grant_after_stall :
  cover property (@(posedge clk) disable iff (!rst_n) ingress_maint_op_taken && $past(pipe_stall));

  cov_ingress_hold :
  cover property (@(posedge clk) disable iff (!rst_n) pipe_ingress_hold && mesh_req_valid);

  cov_ingress_wdata_orphan :
  cover property (@(posedge clk) disable iff (!rst_n)
                  ingress_err_event.valid && ingress_err_event.kind == ERR_MESH_WDATA);

  cov_ingress_wdata_id :
  cover property (@(posedge clk) disable iff (!rst_n)
                  ingress_err_event.valid && ingress_err_event.kind == ERR_MESH_ID);

  cov_ingress_req_credit :
  cover property (@(posedge clk) disable iff (!rst_n)
                  ingress_req_err_event.valid && ingress_req_err_event.kind == ERR_MESH_REQ_CREDIT);

endmodule

bind sfl_ingress sfl_ingress_cov u_sfl_ingress_cov (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .mesh_req_valid        (mesh_req_valid),
    .mesh_wdata_valid      (mesh_wdata_valid),
    .maint_ingress_op_valid(maint_ingress_op_valid),
    .ingress_maint_op_taken(ingress_maint_op_taken),
    .ingress_pipe_op_p0    (ingress_pipe_op_p0),
    .pipe_ingress_hold     (pipe_ingress_hold),
    .pipe_stall            (pipe_stall),
    .ingress_pipe_stall_req(ingress_pipe_stall_req),
    .ingress_err_event     (ingress_err_event),
    .ingress_req_err_event (ingress_req_err_event)
);
