// Mesh side of the ingress: request acceptance, write-data pairing, credits and mesh errors.
module sfl_ingress_mesh
  import sfl_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           maint_ingress_init_done,
    // MESH REQUEST
    input  logic                           mesh_req_valid,
    input  logic       [   OpcodeBits-1:0] mesh_req_opcode,
    input  logic       [ LineAddrBits-1:0] mesh_req_addr,
    input  logic       [    TxnIdBits-1:0] mesh_req_txn_id,
    input  logic       [     PartBits-1:0] mesh_req_partition,
    input  logic                           mesh_req_prefetch,
    input  logic       [SignatureBits-1:0] mesh_req_signature,
    output logic                           slice_req_credit,
    // MESH WRITE DATA
    input  logic                           mesh_wdata_valid,
    input  logic       [    TxnIdBits-1:0] mesh_wdata_txn_id,
    input  logic       [     LineBits-1:0] mesh_wdata_data,
    input  logic       [    LineBytes-1:0] mesh_wdata_byte_en,
    input  logic       [     Granules-1:0] mesh_wdata_poison,
    output logic                           slice_wdata_credit,
    // REQUEST TABLE
    input  logic                           table_ingress_space,
    input  req_index_t                     table_ingress_accept_index,
    input  logic                           table_credit_free,
    output logic                           mesh_table_accept,
    output mesh_req_t                      mesh_table_req,
    output set_t                           mesh_lock_accept_set,
    output logic                           mesh_table_accept_data,      // its flit pairs this cycle
    output logic                           mesh_table_pair,
    output req_index_t                     mesh_table_pair_entry,
    // WRITE-DATA BUFFER
    input  logic                           wdb_ingress_space,
    input  wdb_index_t                     wdb_ingress_store_index,
    input  logic       [              1:0] wdb_credit_free_count,
    output logic                           mesh_wdb_store,
    output wdb_data_t                      mesh_wdb_store_data,
    // ERRORS
    output err_event_t                     ingress_err_event,
    output err_event_t                     ingress_req_err_event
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

  // requests
  logic                             req_spend_valid;
  logic                             req_accept;
  logic                             req_is_write;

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
  logic                             pending_pop;
  logic                             pending_empty;
  // verilator lint_off UNUSEDSIGNAL
  logic                             pending_full;  // for the checker
  logic           [$clog2(N+1)-1:0] pending_count;
  // verilator lint_on UNUSEDSIGNAL
  logic           [            1:0] wdata_free_count;

  // errors
  err_event_t                       err_d;
  err_event_t                       err_q;
  logic                             err_en;
  err_event_t                       req_err_d;
  err_event_t                       req_err_q;

  // REQUEST ACCEPTANCE
  // A request sent without a credit finds no entry reserved for it and is dropped.
  assign req_accept = mesh_req_valid && req_spend_valid && table_ingress_space;
  assign req_is_write = (mesh_req_opcode == OP_WRITE_FULL) || (mesh_req_opcode == OP_WRITE_PARTIAL)
      || (mesh_req_opcode == OP_STASH);

  always_comb begin
    mesh_table_req = '0;
    mesh_table_req.opcode = mesh_req_opcode;
    mesh_table_req.addr = mesh_req_addr;
    mesh_table_req.txn_id = mesh_req_txn_id;
    mesh_table_req.partition = mesh_req_partition;
    mesh_table_req.prefetch = mesh_req_prefetch && (mesh_req_opcode == OP_READ);
    mesh_table_req.signature = mesh_req_signature;
    mesh_table_req.has_data = req_is_write;
    mesh_table_req.wdb_index = flit_bypass ? wdb_ingress_store_index : '0;
  end

  assign mesh_table_accept = req_accept;
  assign mesh_lock_accept_set = line_set(mesh_req_addr);

  // WRITE-DATA PAIRING
  // The k-th flit belongs to the k-th write request. With no write waiting in the queue the
  // flit may pair with a write accepted in the same cycle.
  assign pending_new.entry = table_ingress_accept_index;
  assign pending_new.txn_id = mesh_req_txn_id;
  assign pending_new.addr = mesh_req_addr;
  assign pending_new.full_line = mesh_req_opcode != OP_WRITE_PARTIAL;

  assign flit_in_credit = mesh_wdata_valid && wdata_spend_valid;
  assign flit_bypass = flit_in_credit && wdb_ingress_space && pending_empty && req_accept
      && req_is_write;
  assign flit_pair = flit_in_credit && wdb_ingress_space
      && (!pending_empty || (req_accept && req_is_write));
  assign flit_orphan = flit_in_credit && !flit_pair;
  assign pair_target = pending_empty ? pending_new : pending_head;
  assign flit_id_error = flit_pair && (mesh_wdata_txn_id != pair_target.txn_id);
  assign pending_pop = flit_pair && !pending_empty;
  assign pending_push = req_accept && req_is_write && !flit_bypass;

  sfl_fifo #(
      .DEPTH(N),
      .WIDTH(PendingBits)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pending_push),
      .push_data(pending_new),
      .pop      (pending_pop),
      .pop_data (pending_head),
      .full     (pending_full),
      .empty    (pending_empty),
      .count    (pending_count)
  );

  always_comb begin
    mesh_wdb_store_data.data = mesh_wdata_data;
    mesh_wdb_store_data.byte_en = pair_target.full_line ? '1 : mesh_wdata_byte_en;
    mesh_wdb_store_data.poison = mesh_wdata_poison;
  end

  assign mesh_table_accept_data = flit_bypass;
  assign mesh_table_pair = pending_pop;
  assign mesh_table_pair_entry = pending_head.entry;
  assign mesh_wdb_store = flit_pair;

  // CREDITS
  // An orphan flit spent a credit and stores nothing, so its credit goes straight back.
  assign wdata_free_count = wdb_credit_free_count + 2'(flit_orphan);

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

  assign err_en = err_d.valid || err_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_q <= '0;
    else if (err_en) err_q <= err_d;
  end

  assign ingress_err_event = err_q;

  // a request sent without a credit is dropped and recorded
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

endmodule
