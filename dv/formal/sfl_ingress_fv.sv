// Formal harness of sfl_ingress: free mesh traffic and maintenance ops, a pipe model from P0 to P3.
module sfl_ingress_fv
  import sfl_pkg::*;
(
    input logic                        clk,
    input logic                        mesh_req_valid,
    input logic       [OpcodeBits-1:0] mesh_req_opcode,
    input line_addr_t                  mesh_req_addr,
    input txn_id_t                     mesh_req_txn_id,
    input logic                        mesh_wdata_valid,
    input txn_id_t                     mesh_wdata_txn_id,
    input logic                        maint_ingress_init_done,
    input logic                        maint_ingress_op_valid,
    input maint_op_t                   maint_ingress_op,
    input logic                        pipe_ingress_hold,
    input logic                        pipe_stall,
    input logic                        outcome_retry,
    input wait_kind_e                  outcome_wait_kind,
    input logic       [           5:0] outcome_wait_index,
    input wake_t                       wake
);

  localparam int unsigned Stages = 4;  // P0 to P3
  localparam line_addr_t PoolMask = line_addr_t'(12'h803);

  typedef struct packed {
    logic       valid;
    logic       is_maint;
    req_index_t entry;
  } slot_t;

  typedef struct packed {
    logic      init_done;
    logic      op_waiting;  // presented last cycle and not taken
    maint_op_t op;
  } env_t;

  logic                      rst_n;
  logic                      start_q = 1'b1;
  logic                      slice_req_credit;
  logic                      slice_wdata_credit;
  logic                      ingress_maint_op_taken;
  pipe_op_t                  ingress_pipe_op_p0;
  req_outcome_t              pipe_ingress_outcome_p3;
  logic                      ingress_mshr_wdb_grant;
  wdb_data_t                 ingress_wdb_rdata;
  logic                      ingress_pipe_stall_req;
  err_event_t                ingress_err_event;
  err_event_t                ingress_req_err_event;
  starve_hold_t              ingress_pipe_starve;
  slot_t        [Stages-1:1] pipe_q;
  env_t                      env_q;

  // RESET IN THE FIRST CYCLE
  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  sfl_ingress u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mesh_req_valid          (mesh_req_valid),
      .mesh_req_opcode         (mesh_req_opcode),
      .mesh_req_addr           (mesh_req_addr),
      .mesh_req_txn_id         (mesh_req_txn_id),
      .mesh_req_partition      ('0),
      .mesh_req_prefetch       (1'b0),
      .mesh_req_signature      ('0),
      .slice_req_credit        (slice_req_credit),
      .mesh_wdata_valid        (mesh_wdata_valid),
      .mesh_wdata_txn_id       (mesh_wdata_txn_id),
      .mesh_wdata_data         ('0),
      .mesh_wdata_byte_en      ('1),
      .mesh_wdata_poison       ('0),
      .slice_wdata_credit      (slice_wdata_credit),
      .maint_ingress_init_done (maint_ingress_init_done),
      .maint_ingress_op_valid  (maint_ingress_op_valid),
      .maint_ingress_op        (maint_ingress_op),
      .ingress_maint_op_taken  (ingress_maint_op_taken),
      .pipe_ingress_hold       (pipe_ingress_hold),
      .pipe_stall              (pipe_stall),
      .ingress_pipe_op_p0      (ingress_pipe_op_p0),
      .pipe_ingress_outcome_p3 (pipe_ingress_outcome_p3),
      .wake                    (wake),
      .ingress_pipe_starve     (ingress_pipe_starve),
      .data_ingress_wdb_read_p4('0),
      .data_ingress_wdb_free_p5('0),
      .mshr_ingress_wdb_read   ('0),
      .ingress_mshr_wdb_grant  (ingress_mshr_wdb_grant),
      .mshr_ingress_wdb_free   ('0),
      .ingress_wdb_rdata       (ingress_wdb_rdata),
      .ingress_pipe_stall_req  (ingress_pipe_stall_req),
      .ingress_err_event       (ingress_err_event),
      .ingress_req_err_event   (ingress_req_err_event)
  );

  // PIPE MODEL FROM P1 TO P3
  // Every request reaching P3 with the stall low gets its outcome in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_q <= '0;
    end else if (!pipe_stall) begin
      pipe_q[1].valid    <= ingress_pipe_op_p0.valid;
      pipe_q[1].is_maint <= ingress_pipe_op_p0.is_maint;
      pipe_q[1].entry    <= ingress_pipe_op_p0.entry;
      pipe_q[2]          <= pipe_q[1];
      pipe_q[3]          <= pipe_q[2];
    end
  end

  always_comb begin
    pipe_ingress_outcome_p3 = '0;
    pipe_ingress_outcome_p3.valid = !pipe_stall && pipe_q[3].valid && !pipe_q[3].is_maint;
    pipe_ingress_outcome_p3.entry = pipe_q[3].entry;
    pipe_ingress_outcome_p3.outcome.valid = pipe_ingress_outcome_p3.valid;
    pipe_ingress_outcome_p3.outcome.retry = outcome_retry;
    pipe_ingress_outcome_p3.outcome.wait_kind = outcome_wait_kind;
    pipe_ingress_outcome_p3.outcome.wait_index = outcome_wait_index;
  end

  // MAINTENANCE ENGINE AND STALL RULES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_q <= '0;
    end else begin
      env_q.init_done  <= maint_ingress_init_done;
      env_q.op_waiting <= maint_ingress_op_valid && !ingress_maint_op_taken;
      env_q.op         <= maint_ingress_op;
    end
  end

  always_comb assume (!env_q.init_done || maint_ingress_init_done);
  always_comb assume (!env_q.op_waiting || maint_ingress_op_valid);
  always_comb assume (!env_q.op_waiting || maint_ingress_op == env_q.op);
  always_comb assume (!ingress_pipe_stall_req || pipe_stall);

  // ADDRESS POOL
  // Eight lines in four sets: line bits 0, 1 and 11, so that two lines share each set.
  always_comb assume ((mesh_req_addr & ~PoolMask) == '0);
  always_comb assume ((maint_ingress_op.addr & ~PoolMask) == '0);
  always_comb assume (maint_ingress_op.set[SetBits-1:2] == '0);

endmodule
