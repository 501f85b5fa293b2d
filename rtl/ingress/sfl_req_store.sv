// Request store: the accepted requests of the request table, their line compare and the P0 read of the granted request.
module sfl_req_store
  import sfl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pipe_stall,
    input logic pipe_ingress_hold,
    // ACCEPTANCE
    input logic ingress_store_accept,
    input mesh_req_t ingress_store_req,
    input req_index_t table_store_accept_index,
    output logic [ReqEntries-1:0] store_table_line_hit,  // of the request accepted the cycle before
    // WRITE-DATA PAIRING
    input logic ingress_store_pair,
    input req_index_t ingress_store_pair_entry,
    input wdb_index_t ingress_store_pair_wdb,
    // ISSUE
    input logic [ReqEntries-1:0] table_store_pick,  // before the stall and hold
    output mesh_req_t store_issue_req_p0
);

  localparam int unsigned N = ReqEntries;

  mesh_req_t         req_q                                                   [N];
  logic      [N-1:0] line_hit;
  logic      [N-1:0] line_hit_q;
  logic      [N-1:0] accept_onehot;
  logic      [N-1:0] pair_onehot;
  logic      [N-1:0] read_q;  // one-hot copy of the grant register's request
  logic      [N-1:0] read_d;
  logic              read_en;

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

    assign line_hit[i] = req_q[i].addr == ingress_store_req.addr;
  end

  // LINE MATCHES
  // The compare is registered here, after the slice port and the mesh side, so the table builds
  // the new entry's line order from a flop in the cycle after the acceptance.
  always_ff @(posedge clk) begin
    if (ingress_store_accept) line_hit_q <= line_hit;
  end

  assign store_table_line_hit = line_hit_q;

  // GRANTED ENTRY
  // The store loads the table's pick with the grant register's enable, so the P0 read starts from
  // a register of its own and does not cross from the issue slot.
  assign read_d = pipe_ingress_hold ? '0 : table_store_pick;

  assign read_en = !pipe_stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_q <= '0;
    else if (read_en) read_q <= read_d;
  end

  // P0 READ
  always_comb begin
    store_issue_req_p0 = '0;
    for (int i = 0; i < N; i++) begin
      if (read_q[i]) store_issue_req_p0 |= req_q[i];
    end
  end

endmodule
