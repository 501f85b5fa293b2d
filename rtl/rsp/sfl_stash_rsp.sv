// Stash partition override, hit and fill response queues and the mesh response port.
module sfl_stash_rsp
  import sfl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    // Only the stash partition and its override are used.
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    // STASH OVERRIDE AT P1
    input  logic                   pipe_stall,
    input  logic  [OpcodeBits-1:0] pipe_rsp_opcode_p0,
    input  part_t                  pipe_rsp_partition_p0,
    output part_t                  rsp_pipe_partition_p1,

    // HIT-RESPONSE SLOTS
    input  logic pipe_rsp_slot_reserve_p0,
    input  logic pipe_rsp_slot_release_p3,
    output logic rsp_pipe_slot_available,
    output logic rsp_hit_slot_freed,

    // QUEUE PUSHES
    input  logic data_rsp_push_valid_p6,
    input  rsp_t data_rsp_push_p6,
    input  logic mshr_rsp_fill_push_valid,
    input  rsp_t mshr_rsp_fill_push,
    output logic rsp_mshr_fill_freed,

    // MESH RESPONSE PORT
    output logic                 slice_rsp_valid,
    output logic                 slice_rsp_opcode,
    output logic [TxnIdBits-1:0] slice_rsp_txn_id,
    output logic [ LineBits-1:0] slice_rsp_data,
    output logic [ Granules-1:0] slice_rsp_poison,
    output logic                 slice_rsp_status,
    input  logic                 mesh_rsp_credit,

    // ERRORS
    output err_event_t rsp_err_event
);

  localparam int unsigned CreditBits = 8;
  localparam int unsigned SlotBits = $clog2(HitRspEntries + 1);
  localparam int unsigned HitCountBits = $clog2(HitRspEntries + 1);
  localparam int unsigned FillCountBits = $clog2(FillRspEntries + 1);
  localparam logic [CreditBits-1:0] CreditMax = '1;

  localparam int unsigned QueueHit = 0;
  localparam int unsigned QueueFill = 1;
  localparam int unsigned Queues = 2;

  typedef struct packed {
    logic [SlotBits-1:0] used;   // reserved at P0 or holding a response
    logic                freed;  // released at P4 or popped in the previous cycle
  } slot_state_t;

  typedef struct packed {
    logic [CreditBits-1:0] unspent;    // granted and not yet used on the port
    logic                  read;       // a popped entry is being read out of its queue
    logic                  from_fill;
    logic                  send;       // response on the port this cycle
  } port_state_t;

  typedef struct packed {
    logic [OpcodeBits-1:0] opcode;
    part_t                 partition;
  } override_req_t;

  // STASH OVERRIDE
  // The request is loaded here from P0 with the tag pipeline's P1 enable, so only the chosen
  // partition crosses back in P1.
  override_req_t override_p1_q;
  override_req_t override_p1_d;

  assign override_p1_d.opcode = pipe_rsp_opcode_p0;
  assign override_p1_d.partition = pipe_rsp_partition_p0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) override_p1_q <= '0;
    else if (!pipe_stall) override_p1_q <= override_p1_d;
  end

  assign rsp_pipe_partition_p1 =
      (override_p1_q.opcode == OP_STASH && cfg.stash_override) ? cfg.stash_partition
                                                               : override_p1_q.partition;

  // QUEUES
  logic                     hit_pop;
  logic                     fill_pop;
  rsp_t                     hit_rdata;
  rsp_t                     fill_rdata;
  logic                     hit_empty;
  logic                     fill_empty;
  // verilator lint_off UNUSEDSIGNAL
  logic [ HitCountBits-1:0] hit_count;  // for the checker
  logic [FillCountBits-1:0] fill_count;
  logic                     hit_full;
  logic                     fill_full;
  // verilator lint_on UNUSEDSIGNAL

  sfl_rsp_queue #(
      .DEPTH(HitRspEntries)
  ) u_hit_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (data_rsp_push_valid_p6),
      .push_data(data_rsp_push_p6),
      .pop      (hit_pop),
      .pop_data (hit_rdata),
      .count    (hit_count),
      .empty    (hit_empty),
      .full     (hit_full)
  );

  sfl_rsp_queue #(
      .DEPTH(FillRspEntries)
  ) u_fill_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mshr_rsp_fill_push_valid),
      .push_data(mshr_rsp_fill_push),
      .pop      (fill_pop),
      .pop_data (fill_rdata),
      .count    (fill_count),
      .empty    (fill_empty),
      .full     (fill_full)
  );

  // HIT-RESPONSE SLOTS
  // The P3 release settles late in the cycle, so it is registered first and frees its slot a
  // cycle later. A slot then looks taken for one more cycle, which only delays a reservation.
  logic        release_p4_q;
  logic        release_p4_en;
  slot_state_t slot_q;
  slot_state_t slot_d;

  assign release_p4_en = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_p4_q <= 1'b0;
    else if (release_p4_en) release_p4_q <= pipe_rsp_slot_release_p3;
  end

  always_comb begin
    slot_d = slot_q;
    case ({
      pipe_rsp_slot_reserve_p0, release_p4_q, hit_pop
    })
      3'b100: slot_d.used = slot_q.used + 1'b1;
      3'b010, 3'b001, 3'b111: slot_d.used = slot_q.used - 1'b1;
      3'b011: slot_d.used = slot_q.used - SlotBits'(2);
      default: slot_d.used = slot_q.used;
    endcase
    slot_d.freed = release_p4_q || hit_pop;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_q <= '0;
    else if (pipe_rsp_slot_reserve_p0 || slot_d.freed || slot_q.freed) slot_q <= slot_d;
  end

  // The freed pulse leaves a cycle late, so the release does not run on into the request
  // table's wake-up logic. A retried entry sleeps from the cycle after its outcome and still
  // sees it.
  assign rsp_pipe_slot_available = slot_q.used != SlotBits'(HitRspEntries);
  assign rsp_hit_slot_freed = slot_q.freed;

  // PORT ARBITRATION
  // A credit is taken when an entry is popped. The two responses that can be
  // between the pop and the port are subtracted from the unspent count.
  port_state_t port_q;
  port_state_t port_d;
  logic [Queues-1:0] queue_request;
  logic [Queues-1:0] queue_grant;
  logic [CreditBits-1:0] credit_committed;
  logic credit_ok;
  logic pop;
  logic credit_drop;

  assign queue_request[QueueHit] = !hit_empty;
  assign queue_request[QueueFill] = !fill_empty;
  assign credit_committed = CreditBits'(port_q.read) + CreditBits'(port_q.send);
  assign credit_ok = port_q.unspent > credit_committed;
  assign pop = credit_ok && queue_request != '0;

  sfl_rr_arb #(
      .N(Queues)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(queue_request),
      .update (pop),
      .grant  (queue_grant)
  );

  assign hit_pop = pop && queue_grant[QueueHit];
  assign fill_pop = pop && queue_grant[QueueFill];
  assign rsp_mshr_fill_freed = fill_pop;

  // CREDITS
  assign credit_drop = mesh_rsp_credit && port_q.unspent == CreditMax && !port_q.send;

  always_comb begin
    port_d.read = pop;
    port_d.from_fill = fill_pop;
    port_d.send = port_q.read;
    port_d.unspent = port_q.unspent;
    if (mesh_rsp_credit && !port_q.send && !credit_drop) port_d.unspent = port_q.unspent + 1'b1;
    else if (!mesh_rsp_credit && port_q.send) port_d.unspent = port_q.unspent - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_q <= '0;
    else if (pop || port_q.read || port_q.send || mesh_rsp_credit) port_q <= port_d;
  end

  // PORT OUTPUT
  rsp_t out_q;

  always_ff @(posedge clk) begin
    if (port_q.read) out_q <= port_q.from_fill ? fill_rdata : hit_rdata;
  end

  assign slice_rsp_valid  = port_q.send;
  assign slice_rsp_opcode = out_q.header.opcode;
  assign slice_rsp_txn_id = out_q.header.txn_id;
  assign slice_rsp_data   = out_q.data;
  assign slice_rsp_poison = out_q.poison;
  assign slice_rsp_status = out_q.header.status;

  // CREDIT ERROR
  err_event_t err_event_q;
  err_event_t err_event_d;

  always_comb begin
    err_event_d       = '0;
    err_event_d.valid = credit_drop;
    err_event_d.kind  = credit_drop ? ERR_MESH_RSP_CREDIT : ERR_NONE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_event_q <= '0;
    else if (credit_drop || err_event_q.valid) err_event_q <= err_event_d;
  end

  assign rsp_err_event = err_event_q;

endmodule
