// Issue slot: the grant register, loaded from the table's pick or the maintenance operation and read out at P0.
module sfl_ingress_issue
  import sfl_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       pipe_stall,
    input  logic                       pipe_ingress_hold,
    // REQUEST TABLE
    input  logic      [ReqEntries-1:0] table_issue_pick,        // before the stall and hold
    // MAINTENANCE
    input  logic                       lock_issue_maint_taken,
    input  maint_op_t                  maint_ingress_op,
    // P0
    input  mesh_req_t                  store_issue_req_p0,
    output pipe_op_t                   ingress_pipe_op_p0
);

  localparam int unsigned N = ReqEntries;

  typedef struct packed {
    logic       valid;
    logic       is_maint;
    req_index_t entry;
    maint_op_t  maint;     // loaded on every advance, used when is_maint
  } grant_t;

  grant_t     grant_q;
  grant_t     grant_d;
  logic       grant_en;
  logic       pick_enable;
  logic       pick_valid;
  req_index_t pick_index;

  // PICK
  // The table's pick comes without the stall and the hold, which arrive late and are applied here.
  assign pick_enable = !pipe_stall && !pipe_ingress_hold;
  assign pick_valid  = pick_enable && (table_issue_pick != '0);

  always_comb begin
    pick_index = '0;
    for (int i = 0; i < N; i++) begin
      if (table_issue_pick[i]) pick_index |= req_index_t'(i);
    end
  end

  // GRANT REGISTER
  always_comb begin
    grant_d = '0;
    grant_d.maint = maint_ingress_op;
    if (lock_issue_maint_taken) begin
      grant_d.valid = 1'b1;
      grant_d.is_maint = 1'b1;
    end else if (pick_valid) begin
      grant_d.valid = 1'b1;
      grant_d.entry = pick_index;
    end
  end

  assign grant_en = !pipe_stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grant_q <= '0;
    else if (grant_en) grant_q <= grant_d;
  end

  // P0
  // The store reads the granted request from its own copy of the grant, and its read only passes
  // through here to the unit's port.
  always_comb begin
    ingress_pipe_op_p0 = '0;
    ingress_pipe_op_p0.valid = grant_q.valid;
    ingress_pipe_op_p0.is_maint = grant_q.is_maint;
    ingress_pipe_op_p0.req = store_issue_req_p0;
    if (grant_q.is_maint) begin
      ingress_pipe_op_p0.maint = grant_q.maint;
    end else begin
      ingress_pipe_op_p0.entry = grant_q.entry;
    end
  end

endmodule
