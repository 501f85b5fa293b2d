// Issue slot: oldest-ready pick, maintenance share and the registered grant read out at P0.
module sfl_ingress_issue
  import sfl_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        pipe_stall,
    input  logic                        pipe_ingress_hold,
    // REQUEST TABLE
    input  logic                        ingress_table_accept,
    input  req_index_t                  table_ingress_accept_index,
    input  logic       [ReqEntries-1:0] table_issue_ready,
    input  logic       [ReqEntries-1:0] table_issue_valid,
    input  logic       [ReqEntries-1:0] table_issue_free,
    output logic       [ReqEntries-1:0] issue_table_pick,
    output req_index_t                  issue_table_read_entry,
    input  mesh_req_t                   table_issue_read_req,
    // MAINTENANCE
    input  logic                        lock_issue_maint_ready,
    input  logic                        lock_issue_maint_first,
    input  maint_op_t                   maint_ingress_op,
    output logic                        ingress_maint_op_taken,
    // P0
    output pipe_op_t                    ingress_pipe_op_p0
);

  localparam int unsigned N = ReqEntries;

  typedef struct packed {
    logic       valid;
    logic       is_maint;
    req_index_t entry;
    logic       oldest;
    maint_op_t  maint;
  } grant_t;

  typedef struct packed {
    grant_t grant;       // the P0 register
    logic   last_maint;  // the previous slot went to maintenance
  } state_t;

  state_t             state_q;
  state_t             state_d;
  logic               state_en;
  logic               pick_enable;
  logic               table_any;
  logic               take_maint;
  logic               take_held;
  logic               take_first;
  logic       [N-1:0] ready_oldest;
  logic       [N-1:0] table_oldest;
  logic       [N-1:0] pick_onehot;
  // verilator lint_off UNUSEDSIGNAL
  logic       [N-1:0] ready_live;  // for the checker
  logic       [N-1:0] table_live;
  // verilator lint_on UNUSEDSIGNAL
  req_index_t         pick_index;

  // AGE ORDER
  // Two copies of the age order: one picks among ready entries, the other flags the oldest entry
  // in the table for the starvation rule of the pipe.
  sfl_age_matrix #(
      .N(N)
  ) u_ready_age (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc      (ingress_table_accept),
      .alloc_index(table_ingress_accept_index),
      .free       (table_issue_free),
      .request    (table_issue_ready),
      .oldest     (ready_oldest),
      .valid      (ready_live)
  );

  sfl_age_matrix #(
      .N(N)
  ) u_table_age (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc      (ingress_table_accept),
      .alloc_index(table_ingress_accept_index),
      .free       (table_issue_free),
      .request    (table_issue_valid),
      .oldest     (table_oldest),
      .valid      (table_live)
  );

  // PICK
  // Maintenance wins unless it took the previous slot and a request is ready. An operation in its
  // first cycle goes only into a slot no request wants, so the pick does not wait for its compare.
  assign pick_enable = !pipe_stall && !pipe_ingress_hold;
  assign table_any   = table_issue_ready != '0;
  assign take_held   = lock_issue_maint_ready && (!table_any || !state_q.last_maint);
  assign take_first  = lock_issue_maint_first && !table_any;
  assign take_maint  = pick_enable && (take_held || take_first);
  assign pick_onehot = (pick_enable && !take_held) ? ready_oldest : '0;

  always_comb begin
    pick_index = '0;
    for (int i = 0; i < N; i++) begin
      if (ready_oldest[i]) pick_index |= req_index_t'(i);
    end
  end

  // GRANT REGISTER
  always_comb begin
    state_d = state_q;
    state_d.grant = '0;
    if (take_maint) begin
      state_d.grant.valid = 1'b1;
      state_d.grant.is_maint = 1'b1;
      state_d.grant.maint = maint_ingress_op;
    end else if (pick_onehot != '0) begin
      state_d.grant.valid  = 1'b1;
      state_d.grant.entry  = pick_index;
      state_d.grant.oldest = (pick_onehot & table_oldest) != '0;
    end
    if (pick_enable) state_d.last_maint = take_maint;
  end

  assign state_en = !pipe_stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= '0;
    else if (state_en) state_q <= state_d;
  end

  // P0 READ OF THE PICKED ENTRY
  assign issue_table_read_entry = state_q.grant.entry;

  always_comb begin
    ingress_pipe_op_p0 = '0;
    ingress_pipe_op_p0.valid = state_q.grant.valid;
    ingress_pipe_op_p0.is_maint = state_q.grant.is_maint;
    if (state_q.grant.is_maint) begin
      ingress_pipe_op_p0.maint = state_q.grant.maint;
    end else begin
      ingress_pipe_op_p0.entry  = state_q.grant.entry;
      ingress_pipe_op_p0.oldest = state_q.grant.oldest;
      if (state_q.grant.valid) ingress_pipe_op_p0.req = table_issue_read_req;
    end
  end

  assign issue_table_pick = pick_onehot;
  assign ingress_maint_op_taken = take_maint;

endmodule
