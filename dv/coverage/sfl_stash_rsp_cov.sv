// Cover points of the response queues and response credits.
module sfl_stash_rsp_cov
  import sfl_pkg::*;
(
    // cover points watch whole port structs and read only some fields
    // verilator lint_off UNUSEDSIGNAL
    input logic                        clk,
    input logic                        rst_n,
    input cfg_t                        cfg,
    input logic       [OpcodeBits-1:0] pipe_rsp_opcode_p1,
    input logic                        rsp_pipe_slot_available,
    input logic                        pipe_rsp_slot_reserve_p0,
    input logic                        pipe_rsp_slot_release_p3,
    input logic                        data_rsp_push_valid_p6,
    input logic                        mshr_rsp_fill_push_valid,
    input logic                        slice_rsp_valid,
    input logic                        mesh_rsp_credit,
    input err_event_t                  rsp_err_event
    // verilator lint_on UNUSEDSIGNAL
);

  cov_rsp_stash_override :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cfg.stash_override && pipe_rsp_opcode_p1 == OP_STASH);

  cov_rsp_slots_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) !rsp_pipe_slot_available);

  cov_rsp_reserve_and_release :
  cover property (@(posedge clk) disable iff (!rst_n)
                  pipe_rsp_slot_reserve_p0 && pipe_rsp_slot_release_p3);

  cov_rsp_hit_and_fill_push :
  cover property (@(posedge clk) disable iff (!rst_n)
                  data_rsp_push_valid_p6 && mshr_rsp_fill_push_valid);

  cov_rsp_send_and_credit :
  cover property (@(posedge clk) disable iff (!rst_n) slice_rsp_valid && mesh_rsp_credit);

  cov_rsp_credit_overflow :
  cover property (@(posedge clk) disable iff (!rst_n)
                  rsp_err_event.valid && rsp_err_event.kind == ERR_MESH_RSP_CREDIT);

endmodule

bind sfl_stash_rsp sfl_stash_rsp_cov u_sfl_stash_rsp_cov (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .cfg                     (cfg),
    .pipe_rsp_opcode_p1      (override_p1_q.opcode),
    .rsp_pipe_slot_available (rsp_pipe_slot_available),
    .pipe_rsp_slot_reserve_p0(pipe_rsp_slot_reserve_p0),
    .pipe_rsp_slot_release_p3(pipe_rsp_slot_release_p3),
    .data_rsp_push_valid_p6  (data_rsp_push_valid_p6),
    .mshr_rsp_fill_push_valid(mshr_rsp_fill_push_valid),
    .slice_rsp_valid         (slice_rsp_valid),
    .mesh_rsp_credit         (mesh_rsp_credit),
    .rsp_err_event           (rsp_err_event)
);
