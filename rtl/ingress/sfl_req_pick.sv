// Oldest-ready pick of the request table.
module sfl_req_pick
  import sfl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pipe_stall,
    input logic pipe_ingress_hold,
    // AGE ORDER
    input logic alloc,
    input req_index_t alloc_index,
    input logic [ReqEntries-1:0] free,
    // PICK
    input logic [ReqEntries-1:0] ready,
    input logic maint_wins,  // a held maintenance operation takes the slot
    output logic [ReqEntries-1:0] pick,  // before the stall and hold
    output logic [ReqEntries-1:0] pick_taken  // for the pick register
);

  localparam int unsigned N = ReqEntries;

  logic [N-1:0] ready_oldest;
  // verilator lint_off UNUSEDSIGNAL
  logic [N-1:0] ready_live;  // for the checker
  // verilator lint_on UNUSEDSIGNAL

  // AGE ORDER
  sfl_age_matrix #(
      .N(N)
  ) u_ready_age (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc      (alloc),
      .alloc_index(alloc_index),
      .free       (free),
      .request    (ready),
      .oldest     (ready_oldest),
      .valid      (ready_live)
  );

  // PICK
  // The pick leaves for the issue slot and the store before the stall and the hold, which arrive
  // late, and each of them applies the two to its own register.
  assign pick = maint_wins ? '0 : ready_oldest;
  assign pick_taken = (pipe_stall || pipe_ingress_hold) ? '0 : pick;

endmodule
