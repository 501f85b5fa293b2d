// Request store: the accepted requests of the request table, their line compare and the issue read port.
module sfl_req_store
  import sfl_pkg::*;
(
    input logic clk,
    // ACCEPTANCE
    input logic ingress_store_accept,
    input mesh_req_t ingress_store_req,
    input req_index_t table_store_accept_index,
    output logic [ReqEntries-1:0] store_table_line_hit,  // stored line equals the new request's
    // WRITE-DATA PAIRING
    input logic ingress_store_pair,
    input req_index_t ingress_store_pair_entry,
    input wdb_index_t ingress_store_pair_wdb,
    // ISSUE
    input req_index_t issue_store_read_entry,
    output mesh_req_t store_issue_read_req
);

  localparam int unsigned N = ReqEntries;

  mesh_req_t         req_q         [N];
  logic      [N-1:0] accept_onehot;
  logic      [N-1:0] pair_onehot;

  // DECODE
  assign accept_onehot = ingress_store_accept ? ({{(N-1){1'b0}}, 1'b1} << table_store_accept_index) : '0;
  assign pair_onehot = ingress_store_pair ? ({{(N-1){1'b0}}, 1'b1} << ingress_store_pair_entry) : '0;

  // CONTENTS
  for (genvar i = 0; i < N; i++) begin : g_entry
    always_ff @(posedge clk) begin
      if (accept_onehot[i]) begin
        req_q[i] <= ingress_store_req;
      end else if (pair_onehot[i]) begin
        req_q[i].wdb_index <= ingress_store_pair_wdb;
      end
    end

    assign store_table_line_hit[i] = req_q[i].addr == ingress_store_req.addr;
  end

  // ISSUE READ PORT
  assign store_issue_read_req = req_q[issue_store_read_entry];

endmodule
