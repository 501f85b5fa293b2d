// Ingress arbiter: mesh credits, request table, write-data buffer and the issue slot.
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

  // write request waiting for its flit
  typedef struct packed {
    req_index_t entry;
    txn_id_t    txn_id;
    line_addr_t addr;
    logic       full_line;  // every byte written whatever the flit's byte enables
  } pending_write_t;

  localparam int unsigned PendingBits = $bits(pending_write_t);

  // request table
  logic                             req_spend_valid;
  logic                             req_accept;
  logic                             req_is_write;
  mesh_req_t                        req_new;
  set_t                             req_new_set;
  logic                             table_space;
  req_index_t                       table_accept_index;
  logic                             table_pair;
  logic                             table_credit_free;
  logic           [          N-1:0] table_ready;
  logic           [          N-1:0] table_valid;
  logic           [          N-1:0] table_free;
  logic           [          N-1:0] table_in_flight;
  set_t           [          N-1:0] table_set;
  mesh_req_t                        table_read_req;
  logic           [          N-1:0] issue_pick;
  req_index_t                       issue_read_entry;
  logic                             lock_maint_ready;
  logic                             lock_maint_first;
  logic           [          N-1:0] lock_block;

  // write data
  logic                             wdata_spend_valid;
  logic                             flit_in_credit;
  logic                             flit_pair;
  logic                             flit_bypass;
  logic                             flit_orphan;
  logic                             flit_id_error;
  pending_write_t                   pending_new;
  pending_write_t                   pending_head;
  // verilator lint_off UNUSEDSIGNAL
  pending_write_t                   pair_target;  // entry field unused
  // verilator lint_on UNUSEDSIGNAL
  logic                             pending_push;
  logic                             pending_empty;
  // verilator lint_off UNUSEDSIGNAL
  logic                             pending_full;  // for the checker
  logic           [$clog2(N+1)-1:0] pending_count;
  logic           [ WdbEntries-1:0] wdb_busy;
  // verilator lint_on UNUSEDSIGNAL
  logic                             wdb_space;
  wdb_index_t                       wdb_store_index;
  wdb_data_t                        wdb_store_data;
  logic           [            1:0] wdb_free_count;
  logic           [            1:0] wdata_free_count;

  // errors
  err_event_t                       err_d;
  err_event_t                       err_q;
  logic                             err_en;

  // REQUEST ACCEPTANCE
  // A request sent without a credit finds no entry reserved for it and is dropped.
  assign req_accept = mesh_req_valid && req_spend_valid && table_space;
  assign req_is_write = (mesh_req_opcode == OP_WRITE_FULL) || (mesh_req_opcode == OP_WRITE_PARTIAL)
      || (mesh_req_opcode == OP_STASH);
  assign req_new_set = line_set(mesh_req_addr);

  always_comb begin
    req_new = '0;
    req_new.opcode = mesh_req_opcode;
    req_new.addr = mesh_req_addr;
    req_new.txn_id = mesh_req_txn_id;
    req_new.partition = mesh_req_partition;
    req_new.prefetch = mesh_req_prefetch && (mesh_req_opcode == OP_READ);
    req_new.signature = mesh_req_signature;
    req_new.has_data = req_is_write;
    req_new.wdb_index = flit_bypass ? wdb_store_index : '0;
  end

  // WRITE-DATA PAIRING
  // The k-th flit belongs to the k-th write request. With no write waiting in the queue the
  // flit may pair with a write accepted in the same cycle.
  assign pending_new.entry = table_accept_index;
  assign pending_new.txn_id = mesh_req_txn_id;
  assign pending_new.addr = mesh_req_addr;
  assign pending_new.full_line = mesh_req_opcode != OP_WRITE_PARTIAL;

  assign flit_in_credit = mesh_wdata_valid && wdata_spend_valid;
  assign flit_bypass = flit_in_credit && wdb_space && pending_empty && req_accept && req_is_write;
  assign flit_pair = flit_in_credit && wdb_space && (!pending_empty || (req_accept && req_is_write));
  assign flit_orphan = flit_in_credit && !flit_pair;
  assign pair_target = pending_empty ? pending_new : pending_head;
  assign flit_id_error = flit_pair && (mesh_wdata_txn_id != pair_target.txn_id);
  assign table_pair = flit_pair && !pending_empty;
  assign pending_push = req_accept && req_is_write && !flit_bypass;

  sfl_fifo #(
      .DEPTH(N),
      .WIDTH(PendingBits)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pending_push),
      .push_data(pending_new),
      .pop      (table_pair),
      .pop_data (pending_head),
      .full     (pending_full),
      .empty    (pending_empty),
      .count    (pending_count)
  );

  always_comb begin
    wdb_store_data.data = mesh_wdata_data;
    wdb_store_data.byte_en = pair_target.full_line ? '1 : mesh_wdata_byte_en;
    wdb_store_data.poison = mesh_wdata_poison;
  end

  // REQUEST TABLE
  sfl_req_table u_table (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .maint_ingress_init_done   (maint_ingress_init_done),
      .ingress_table_accept      (req_accept),
      .ingress_table_req         (req_new),
      .ingress_table_accept_data (flit_bypass),
      .table_ingress_space       (table_space),
      .table_ingress_accept_index(table_accept_index),
      .ingress_table_pair        (table_pair),
      .ingress_table_pair_entry  (pending_head.entry),
      .ingress_table_pair_wdb    (wdb_store_index),
      .issue_table_pick          (issue_pick),
      .lock_table_block          (lock_block),
      .table_issue_ready         (table_ready),
      .table_issue_valid         (table_valid),
      .table_issue_free          (table_free),
      .table_lock_in_flight      (table_in_flight),
      .table_lock_set            (table_set),
      .issue_table_read_entry    (issue_read_entry),
      .table_issue_read_req      (table_read_req),
      .pipe_ingress_outcome_p3   (pipe_ingress_outcome_p3),
      .wake                      (wake),
      .table_credit_free         (table_credit_free)
  );

  // MAINTENANCE SET INTERLOCK
  sfl_maint_lock u_lock (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .pipe_stall                (pipe_stall),
      .maint_ingress_op_valid    (maint_ingress_op_valid),
      .maint_ingress_op          (maint_ingress_op),
      .issue_lock_maint_pick     (ingress_maint_op_taken),
      .lock_issue_maint_ready    (lock_maint_ready),
      .lock_issue_maint_first    (lock_maint_first),
      .ingress_table_accept      (req_accept),
      .table_ingress_accept_index(table_accept_index),
      .ingress_lock_accept_set   (req_new_set),
      .issue_lock_pick           (issue_pick),
      .table_issue_valid         (table_valid),
      .table_lock_in_flight      (table_in_flight),
      .table_lock_set            (table_set),
      .lock_table_block          (lock_block)
  );

  // ISSUE SLOT
  sfl_ingress_issue u_issue (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .pipe_stall                (pipe_stall),
      .pipe_ingress_hold         (pipe_ingress_hold),
      .ingress_table_accept      (req_accept),
      .table_ingress_accept_index(table_accept_index),
      .table_issue_ready         (table_ready),
      .table_issue_valid         (table_valid),
      .table_issue_free          (table_free),
      .issue_table_pick          (issue_pick),
      .issue_table_read_entry    (issue_read_entry),
      .table_issue_read_req      (table_read_req),
      .lock_issue_maint_ready    (lock_maint_ready),
      .lock_issue_maint_first    (lock_maint_first),
      .maint_ingress_op          (maint_ingress_op),
      .ingress_maint_op_taken    (ingress_maint_op_taken),
      .ingress_pipe_op_p0        (ingress_pipe_op_p0)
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

  // CREDITS
  // An orphan flit spent a credit and stores nothing, so its credit goes straight back.
  assign wdata_free_count = wdb_free_count + 2'(flit_orphan);

  sfl_credit_return #(
      .CREDITS(N),
      .FREES  (1)
  ) u_req_credit (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (maint_ingress_init_done),
      .free_count  (table_credit_free),
      .spend       (mesh_req_valid),
      .spend_valid (req_spend_valid),
      .credit_pulse(slice_req_credit)
  );

  sfl_credit_return #(
      .CREDITS(WdbEntries),
      .FREES  (3)
  ) u_wdata_credit (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (maint_ingress_init_done),
      .free_count  (wdata_free_count),
      .spend       (mesh_wdata_valid),
      .spend_valid (wdata_spend_valid),
      .credit_pulse(slice_wdata_credit)
  );

  // ERRORS
  always_comb begin
    err_d = '0;
    if (mesh_wdata_valid && !flit_pair) begin
      err_d.valid = 1'b1;
      err_d.kind  = ERR_MESH_WDATA;
      err_d.id    = mesh_wdata_txn_id;
    end else if (flit_id_error) begin
      err_d.valid = 1'b1;
      err_d.kind  = ERR_MESH_ID;
      err_d.addr  = pair_target.addr;
      err_d.set   = err_index_t'(line_set(pair_target.addr));
      err_d.id    = mesh_wdata_txn_id;
    end
  end

  // a request sent without a credit is dropped and recorded
  err_event_t req_err_d;
  err_event_t req_err_q;

  always_comb begin
    req_err_d = '0;
    if (mesh_req_valid && !req_spend_valid) begin
      req_err_d.valid  = 1'b1;
      req_err_d.kind   = ERR_MESH_REQ_CREDIT;
      req_err_d.addr   = mesh_req_addr;
      req_err_d.id     = mesh_req_txn_id;
      req_err_d.detail = 8'(mesh_req_opcode);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_err_q <= '0;
    else if (req_err_d.valid || req_err_q.valid) req_err_q <= req_err_d;
  end

  assign ingress_req_err_event = req_err_q;

  assign err_en = err_d.valid || err_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_q <= '0;
    else if (err_en) err_q <= err_d;
  end

  assign ingress_err_event = err_q;

endmodule
