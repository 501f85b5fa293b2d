// APB4 and commit-handshake assertions for sfl_regs.

module sfl_regs_chk
  import sfl_pkg::*;
(
    // Some fields of the port structs are not checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic              clk,
    input logic              rst_n,
    input logic              apb_psel,
    input logic              apb_penable,
    input logic              apb_pwrite,
    input logic       [11:0] apb_paddr,
    input logic       [31:0] apb_prdata,
    input logic              apb_pready,
    input logic              apb_pslverr,
    input cfg_t              regs_cfg,
    input logic              regs_pipe_commit_req,
    input logic              pipe_regs_commit_ack,
    input maint_cmd_t        regs_maint_cmd
    /* verilator lint_on UNUSEDSIGNAL */
);

  // APB4
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !apb_penable |=> apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ))
  else $error("sfl_regs: APB setup phase not followed by its access phase");

  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> apb_pready)
  else $error("sfl_regs: access phase with a wait state");

  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable)
  else $error("sfl_regs: ready outside an access phase");

  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready)
  else $error("sfl_regs: ready held past the access phase");

  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready)
  else $error("sfl_regs: error outside an access phase");

  assert property (@(posedge clk) disable iff (!rst_n) !apb_pready |-> apb_prdata == '0)
  else $error("sfl_regs: read data outside an access phase");

  // COMMIT
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_pipe_commit_req && !pipe_regs_commit_ack |=> regs_pipe_commit_req)
  else $error("sfl_regs: commit request dropped before its acknowledge");

  assert property (@(posedge clk) disable iff (!rst_n) pipe_regs_commit_ack |-> regs_pipe_commit_req)
  else $error("sfl_regs: acknowledge without a commit request");

  assert property (@(posedge clk) disable iff (!rst_n) !pipe_regs_commit_ack |=> $stable(regs_cfg))
  else $error("sfl_regs: active configuration changed outside a commit");

  // MAINTENANCE COMMAND
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_maint_cmd.valid |-> apb_pready && apb_pwrite && !apb_pslverr)
  else $error("sfl_regs: command pulse outside a register write");

endmodule

bind sfl_regs sfl_regs_chk u_sfl_regs_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .apb_psel            (apb_psel),
    .apb_penable         (apb_penable),
    .apb_pwrite          (apb_pwrite),
    .apb_paddr           (apb_paddr),
    .apb_prdata          (apb_prdata),
    .apb_pready          (apb_pready),
    .apb_pslverr         (apb_pslverr),
    .regs_cfg            (regs_cfg),
    .regs_pipe_commit_req(regs_pipe_commit_req),
    .pipe_regs_commit_ack(pipe_regs_commit_ack),
    .regs_maint_cmd      (regs_maint_cmd)
);
