// Ingress arbiter: mesh credits, request table and store, write-data buffer and the issue slot.
module sfl_ingress
  import sfl_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // MESH REQUEST
    input  logic                             mesh_req_valid,
    input  logic         [   OpcodeBits-1:0] mesh_req_opcode,
    input  logic         [ LineAddrBits-1:0] mesh_req_addr,
    input  logic         [    TxnIdBits-1:0] mesh_req_txn_id,
    input  logic         [     PartBits-1:0] mesh_req_partition,
    input  logic                             mesh_req_prefetch,
    input  logic         [SignatureBits-1:0] mesh_req_signature,
    output logic                             slice_req_credit,
    // MESH WRITE DATA
    input  logic                             mesh_wdata_valid,
    input  logic         [    TxnIdBits-1:0] mesh_wdata_txn_id,
    input  logic         [     LineBits-1:0] mesh_wdata_data,
    input  logic         [    LineBytes-1:0] mesh_wdata_byte_en,
    input  logic         [     Granules-1:0] mesh_wdata_poison,
    output logic                             slice_wdata_credit,
    // MAINTENANCE
    input  logic                             maint_ingress_init_done,
    input  logic                             maint_ingress_op_valid,
    input  maint_op_t                        maint_ingress_op,
    output logic                             ingress_maint_op_taken,
    // TAG PIPELINE
    input  logic                             pipe_ingress_hold,
    input  logic                             pipe_stall,
    output pipe_op_t                         ingress_pipe_op_p0,
    input  req_outcome_t                     pipe_ingress_outcome_p3,
    input  wake_t                            wake,
    output starve_hold_t                     ingress_pipe_starve,
    // WRITE-DATA BUFFER PORTS
    input  wdb_ref_t                         data_ingress_wdb_read_p4,
    input  wdb_ref_t                         data_ingress_wdb_free_p5,
    input  wdb_ref_t                         mshr_ingress_wdb_read,
    output logic                             ingress_mshr_wdb_grant,
    input  wdb_ref_t                         mshr_ingress_wdb_free,
    output wdb_data_t                        ingress_wdb_rdata,
    output logic                             ingress_pipe_stall_req,
    // ERRORS
    output err_event_t                       ingress_err_event,
    output err_event_t                       ingress_req_err_event
);

  localparam int unsigned N = ReqEntries;

  // request table
  logic                        req_accept;
  mesh_req_t                   req_new;
  set_t                        req_new_set;
  logic                        table_space;
  req_index_t                  table_accept_index;
  logic       [         N-1:0] store_line_hit;
  logic                        table_pair;
  req_index_t                  table_pair_entry;
  logic                        table_credit_free;
  logic       [         N-1:0] table_pick;
  logic       [         N-1:0] table_ready;
  logic       [         N-1:0] table_picked;
  logic       [         N-1:0] table_valid;
  logic       [         N-1:0] table_in_flight;
  set_t       [         N-1:0] table_set;
  mesh_req_t                   store_req_p0;
  logic                        lock_maint_wins;
  logic       [         N-1:0] lock_maint_match;
  logic       [         N-1:0] lock_block;

  // write data
  logic                        flit_bypass;
  logic                        flit_pair;
  logic                        wdb_space;
  wdb_index_t                  wdb_store_index;
  wdb_data_t                   wdb_store_data;
  logic       [           1:0] wdb_free_count;
  // verilator lint_off UNUSEDSIGNAL
  logic       [WdbEntries-1:0] wdb_busy;  // for the checker
  // verilator lint_on UNUSEDSIGNAL

  // MESH SIDE
  sfl_ingress_mesh u_mesh (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .maint_ingress_init_done   (maint_ingress_init_done),
      .mesh_req_valid            (mesh_req_valid),
      .mesh_req_opcode           (mesh_req_opcode),
      .mesh_req_addr             (mesh_req_addr),
      .mesh_req_txn_id           (mesh_req_txn_id),
      .mesh_req_partition        (mesh_req_partition),
      .mesh_req_prefetch         (mesh_req_prefetch),
      .mesh_req_signature        (mesh_req_signature),
      .slice_req_credit          (slice_req_credit),
      .mesh_wdata_valid          (mesh_wdata_valid),
      .mesh_wdata_txn_id         (mesh_wdata_txn_id),
      .mesh_wdata_data           (mesh_wdata_data),
      .mesh_wdata_byte_en        (mesh_wdata_byte_en),
      .mesh_wdata_poison         (mesh_wdata_poison),
      .slice_wdata_credit        (slice_wdata_credit),
      .table_ingress_space       (table_space),
      .table_ingress_accept_index(table_accept_index),
      .table_credit_free         (table_credit_free),
      .mesh_table_accept         (req_accept),
      .mesh_table_req            (req_new),
      .mesh_lock_accept_set      (req_new_set),
      .mesh_table_accept_data    (flit_bypass),
      .mesh_table_pair           (table_pair),
      .mesh_table_pair_entry     (table_pair_entry),
      .wdb_ingress_space         (wdb_space),
      .wdb_ingress_store_index   (wdb_store_index),
      .wdb_credit_free_count     (wdb_free_count),
      .mesh_wdb_store            (flit_pair),
      .mesh_wdb_store_data       (wdb_store_data),
      .ingress_err_event         (ingress_err_event),
      .ingress_req_err_event     (ingress_req_err_event)
  );

  // REQUEST TABLE
  sfl_req_table u_table (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .maint_ingress_init_done   (maint_ingress_init_done),
      .pipe_stall                (pipe_stall),
      .pipe_ingress_hold         (pipe_ingress_hold),
      .ingress_table_accept      (req_accept),
      .ingress_table_req         (req_new),
      .ingress_table_accept_data (flit_bypass),
      .table_ingress_space       (table_space),
      .table_ingress_accept_index(table_accept_index),
      .store_table_line_hit      (store_line_hit),
      .ingress_table_pair        (table_pair),
      .ingress_table_pair_entry  (table_pair_entry),
      .lock_table_maint_wins     (lock_maint_wins),
      .lock_table_maint_match    (lock_maint_match),
      .lock_table_block          (lock_block),
      .table_issue_pick          (table_pick),
      .table_lock_ready          (table_ready),
      .table_lock_picked         (table_picked),
      .table_issue_valid         (table_valid),
      .table_lock_in_flight      (table_in_flight),
      .table_lock_set            (table_set),
      .pipe_ingress_outcome_p3   (pipe_ingress_outcome_p3),
      .wake                      (wake),
      .table_credit_free         (table_credit_free),
      .table_pipe_starve         (ingress_pipe_starve)
  );

  // REQUEST STORE
  sfl_req_store u_store (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pipe_stall              (pipe_stall),
      .pipe_ingress_hold       (pipe_ingress_hold),
      .ingress_store_accept    (req_accept),
      .ingress_store_req       (req_new),
      .table_store_accept_index(table_accept_index),
      .store_table_line_hit    (store_line_hit),
      .ingress_store_pair      (table_pair),
      .ingress_store_pair_entry(table_pair_entry),
      .ingress_store_pair_wdb  (wdb_store_index),
      .table_store_pick        (table_pick),
      .store_issue_req_p0      (store_req_p0)
  );

  // MAINTENANCE SET INTERLOCK AND SLOT SHARE
  sfl_maint_lock u_lock (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .pipe_stall                (pipe_stall),
      .pipe_ingress_hold         (pipe_ingress_hold),
      .maint_ingress_op_valid    (maint_ingress_op_valid),
      .maint_ingress_op          (maint_ingress_op),
      .ingress_maint_op_taken    (ingress_maint_op_taken),
      .ingress_table_accept      (req_accept),
      .table_ingress_accept_index(table_accept_index),
      .ingress_lock_accept_set   (req_new_set),
      .table_lock_picked         (table_picked),
      .table_lock_ready          (table_ready),
      .table_issue_valid         (table_valid),
      .table_lock_in_flight      (table_in_flight),
      .table_lock_set            (table_set),
      .lock_table_block          (lock_block),
      .lock_table_maint_wins     (lock_maint_wins),
      .lock_table_maint_match    (lock_maint_match)
  );

  // ISSUE SLOT
  sfl_ingress_issue u_issue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pipe_stall            (pipe_stall),
      .pipe_ingress_hold     (pipe_ingress_hold),
      .table_issue_pick      (table_pick),
      .lock_issue_maint_taken(ingress_maint_op_taken),
      .maint_ingress_op      (maint_ingress_op),
      .store_issue_req_p0    (store_req_p0),
      .ingress_pipe_op_p0    (ingress_pipe_op_p0)
  );

  // WRITE-DATA BUFFER
  sfl_wdb u_wdb (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ingress_wdb_store       (flit_pair),
      .ingress_wdb_store_data  (wdb_store_data),
      .wdb_ingress_space       (wdb_space),
      .wdb_ingress_store_index (wdb_store_index),
      .data_ingress_wdb_read_p4(data_ingress_wdb_read_p4),
      .mshr_ingress_wdb_read   (mshr_ingress_wdb_read),
      .ingress_mshr_wdb_grant  (ingress_mshr_wdb_grant),
      .ingress_wdb_rdata       (ingress_wdb_rdata),
      .ingress_pipe_stall_req  (ingress_pipe_stall_req),
      .data_ingress_wdb_free_p5(data_ingress_wdb_free_p5),
      .mshr_ingress_wdb_free   (mshr_ingress_wdb_free),
      .wdb_credit_free_count   (wdb_free_count),
      .wdb_busy                (wdb_busy)
  );

endmodule
