// Configuration commit drain: stop issue, wait for P1 to P3 to empty, acknowledge.
module sfl_commit_drain (
    input  logic clk,
    input  logic rst_n,
    input  logic regs_pipe_commit_req,
    input  logic pipe_busy_p1_p3,       // P1, P2 or P3 holds an op
    output logic pipe_ingress_hold,
    output logic pipe_regs_commit_ack
);

  typedef struct packed {
    logic acked;  // acknowledge sent last cycle
  } drain_t;

  drain_t drain_q;
  drain_t drain_d;
  logic   drain_en;
  logic   request;

  // The acknowledge is combinational on registered inputs, so that no op can
  // slip into P1 between the empty check and the swap of the configuration.
  // An op waiting in P0 enters P1 after the swap and sees the new epoch only.
  assign request = regs_pipe_commit_req && !drain_q.acked;
  assign pipe_ingress_hold = request && pipe_busy_p1_p3;
  assign pipe_regs_commit_ack = request && !pipe_busy_p1_p3;

  assign drain_d.acked = pipe_regs_commit_ack;
  assign drain_en = pipe_regs_commit_ack || drain_q.acked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else if (drain_en) begin
      drain_q <= drain_d;
    end
  end

endmodule
