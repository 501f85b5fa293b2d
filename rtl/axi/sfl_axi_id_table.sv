// Pool of AXI IDs for one channel with the request fields kept per ID.
module sfl_axi_id_table
  import sfl_pkg::*;
#(
    parameter int unsigned AxiIdBits = AxiIdBitsDefault,
    parameter int unsigned EntryBits = MshrBits + LineAddrBits
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATION
    input  logic                 master_ids_allocate,
    input  logic [EntryBits-1:0] master_ids_entry,
    output logic                 ids_master_next_any,
    output logic [AxiIdBits-1:0] ids_master_next_id,

    // ADDRESS PHASE
    input logic                 master_ids_issue,
    input logic [AxiIdBits-1:0] master_ids_issue_id,

    // RESPONSE LOOKUP
    input  logic                 master_ids_return,
    input  logic [AxiIdBits-1:0] master_ids_return_id,
    output logic                 ids_master_in_flight,
    output logic [EntryBits-1:0] ids_master_entry
);

  localparam int unsigned Ids = 1 << AxiIdBits;

  typedef logic [AxiIdBits-1:0] axi_id_t;
  typedef logic [Ids-1:0] id_vector_t;

  typedef struct packed {
    logic    any;
    axi_id_t id;
  } id_pick_t;

  typedef struct packed {
    id_vector_t busy;    // allocated to a request
    id_vector_t issued;  // address phase done, a response is expected
    id_pick_t   next;    // lowest free ID
  } id_pool_t;

  function automatic id_pick_t lowest_id(id_vector_t free);
    id_pick_t pick;
    pick = '0;
    for (int i = Ids - 1; i >= 0; i--) begin
      if (free[i]) begin
        pick.any = 1'b1;
        pick.id  = axi_id_t'(i);
      end
    end
    return pick;
  endfunction

  function automatic id_vector_t id_onehot(logic enable, axi_id_t id);
    id_vector_t vector;
    vector = '0;
    vector[id] = enable;
    return vector;
  endfunction

  // ID POOL
  id_pool_t   pool_q;
  id_pool_t   pool_d;
  logic       pool_en;
  id_vector_t clear_ids;
  id_vector_t free_ids;

  assign ids_master_in_flight = pool_q.issued[master_ids_return_id];
  assign clear_ids = id_onehot(master_ids_return && ids_master_in_flight, master_ids_return_id);
  assign free_ids = ~pool_q.busy | clear_ids;

  always_comb begin
    pool_d.busy = (pool_q.busy | id_onehot(master_ids_allocate, pool_q.next.id)) & ~clear_ids;
    pool_d.issued = (pool_q.issued | id_onehot(master_ids_issue, master_ids_issue_id)) & ~clear_ids;
    pool_d.next = master_ids_allocate ? lowest_id(free_ids & ~id_onehot(1'b1, pool_q.next.id)) :
        lowest_id(free_ids);
  end

  assign pool_en = master_ids_allocate || master_ids_issue || master_ids_return || !pool_q.next.any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pool_q <= '0;
    else if (pool_en) pool_q <= pool_d;
  end

  assign ids_master_next_any = pool_q.next.any;
  assign ids_master_next_id  = pool_q.next.id;

  // ENTRY TABLE
  sfl_ram_1r1w #(
      .DEPTH(Ids),
      .WIDTH(EntryBits)
  ) u_table (
      .clk    (clk),
      .rd_en  (master_ids_return),
      .rd_addr(master_ids_return_id),
      .rd_data(ids_master_entry),
      .wr_en  (master_ids_allocate),
      .wr_addr(pool_q.next.id),
      .wr_mask({EntryBits{1'b1}}),
      .wr_data(master_ids_entry)
  );

endmodule
