// Maintenance issue slot: presented operations, operations in flight and retries waiting to go again.
module sfl_maint_issue
  import sfl_pkg::*;
#(
    parameter  int unsigned Slots     = 8,
    localparam int unsigned CountBits = $clog2(Slots + 1),
    localparam int unsigned SlotBits  = $clog2(Slots)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // NEW OPERATIONS
    input  logic                                walk_issue_valid,
    input  maint_op_t                           walk_issue_op,
    output logic                                issue_walk_take,
    input  logic                                scrub_issue_valid,
    input  maint_op_t                           scrub_issue_op,
    output logic                                issue_scrub_take,
    output logic                                issue_walk_idle,         // no walk operation held
    // ISSUE SLOT
    output logic                                maint_ingress_op_valid,
    output maint_op_t                           maint_ingress_op,
    input  logic                                ingress_maint_op_taken,
    // Only the outcome and its wait event are used.
    // verilator lint_off UNUSEDSIGNAL
    input  maint_outcome_t                      pipe_maint_outcome_p3,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [TrackerEntries-1:0] wbb_tracker_freed
);

  localparam int unsigned DelayBits = 6;
  // A retry with no event the engine can see goes again after this many cycles.
  localparam logic [DelayBits-1:0] RetryDelay = '1;

  typedef struct packed {
    logic      scrub;
    maint_op_t op;
  } item_t;

  typedef struct packed {
    logic  valid;
    item_t item;
  } present_t;

  typedef struct packed {
    present_t next;  // presented in the cycle after a grant
    present_t head;
  } skid_t;

  typedef struct packed {
    logic                 valid;
    logic                 ready;
    item_t                item;
    wait_kind_e           wait_kind;
    tracker_index_t       wait_index;
    logic [DelayBits-1:0] timer;
  } retry_t;

  typedef struct packed {
    logic           valid;
    item_t          item;
    wait_kind_e     wait_kind;
    tracker_index_t wait_index;
  } capture_t;

  typedef struct packed {
    logic [CountBits-1:0] held;        // presented, in flight or waiting, less a captured retry
    logic [CountBits-1:0] held_walk;   // the same for walk operations only
    logic                 last_scrub;  // the previous new operation was a scrub
  } count_t;

  skid_t                present_q;
  skid_t                present_d;
  logic                 present_en;
  logic                 grant_q;
  logic                 grant_en;
  skid_t                kept;
  retry_t   [Slots-1:0] retry_q;
  retry_t   [Slots-1:0] retry_d;
  logic                 retry_en;
  capture_t             capture_q;
  capture_t             capture_d;
  logic                 capture_en;
  count_t               count_q;
  count_t               count_d;
  logic                 count_en;

  // REGISTERED GRANT
  // The grant is registered before the engine acts on it, because it settles late behind the
  // pipeline stall. The head then still holds the operation granted in the previous cycle.
  assign grant_en = ingress_maint_op_taken || grant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grant_q <= 1'b0;
    else if (grant_en) grant_q <= ingress_maint_op_taken;
  end

  // OPERATIONS IN FLIGHT
  // Outcomes come back in issue order, so the head of the queue is the operation answered.
  item_t                 flight_head;
  // Queue levels are read by the checker.
  // verilator lint_off UNUSEDSIGNAL
  logic                  flight_full;
  logic                  flight_empty;
  logic  [CountBits-1:0] flight_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                  outcome_valid;
  logic                  outcome_retry;

  assign outcome_valid = pipe_maint_outcome_p3.valid;
  assign outcome_retry = pipe_maint_outcome_p3.outcome.retry;

  sfl_fifo #(
      .DEPTH(Slots),
      .WIDTH($bits(item_t))
  ) u_flight (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (grant_q),
      .push_data(present_q.head.item),
      .pop      (outcome_valid),
      .pop_data (flight_head),
      .full     (flight_full),
      .empty    (flight_empty),
      .count    (flight_count)
  );

  // RETRY CAPTURE
  // The retry bit reaches the port late in the cycle, so a retried operation is registered
  // here with its wait event and enters the store a cycle later. Nothing else reads the bit.
  always_comb begin
    capture_d = '{
        valid: outcome_valid && outcome_retry,
        item: flight_head,
        wait_kind: pipe_maint_outcome_p3.outcome.wait_kind,
        wait_index: tracker_index_t'(pipe_maint_outcome_p3.outcome.wait_index)
    };
  end

  assign capture_en = outcome_valid || capture_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) capture_q <= '0;
    else if (capture_en) capture_q <= capture_d;
  end

  // RETRY WAKE-UP
  logic [Slots-1:0] retry_ready;
  logic [Slots-1:0] retry_free;
  logic             any_tracker_freed;
  logic             capture_wake;

  assign any_tracker_freed = wbb_tracker_freed != '0;

  // An event in the capture cycle readies the entry as it is stored, as it would have a
  // stored entry.
  assign capture_wake = (capture_q.wait_kind == WAIT_TRACKER &&
                         wbb_tracker_freed[capture_q.wait_index]) ||
      (capture_q.wait_kind == WAIT_ANY_WB && any_tracker_freed);

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      retry_ready[s] = retry_q[s].valid && retry_q[s].ready;
      retry_free[s]  = !retry_q[s].valid;
    end
  end

  // SELECTION OF THE NEXT PRESENTED OPERATION
  logic                 load;
  logic                 pick_retry;
  logic [ SlotBits-1:0] retry_pick;
  logic                 room_walk;
  logic                 room_scrub;
  logic                 take_walk;
  logic                 take_scrub;
  logic [ SlotBits-1:0] retry_alloc;
  logic [CountBits-1:0] held_total;

  always_comb begin
    retry_pick = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (retry_ready[s]) retry_pick = SlotBits'(s);
    end
    retry_alloc = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (retry_free[s]) retry_alloc = SlotBits'(s);
    end
  end

  // The granted head leaves, and one new operation fills a free entry.
  always_comb begin
    kept = present_q;
    if (grant_q) begin
      kept.head = present_q.next;
      kept.next = '0;
    end
  end

  assign load = !kept.next.valid;
  assign pick_retry = load && retry_ready != '0;
  // The last slot is kept for the scrubber, so waiting retries never hold back its pacing.
  assign held_total = count_q.held + CountBits'(capture_q.valid);
  assign room_walk = held_total < CountBits'(Slots - 1);
  assign room_scrub = held_total < CountBits'(Slots);

  // Walk and scrub alternate when both wait.
  always_comb begin
    take_walk  = 1'b0;
    take_scrub = 1'b0;
    if (load && !pick_retry) begin
      if (walk_issue_valid && room_walk && scrub_issue_valid) begin
        take_scrub = !count_q.last_scrub;
        take_walk  = count_q.last_scrub;
      end else begin
        take_scrub = scrub_issue_valid && room_scrub;
        take_walk  = walk_issue_valid && room_walk;
      end
    end
  end

  assign issue_walk_take  = take_walk;
  assign issue_scrub_take = take_scrub;

  // PRESENTED OPERATIONS
  // A presented operation stays unchanged until ingress takes it. The entry behind the head is
  // presented in the cycle after a grant, so the slot can take one operation every cycle.
  present_t fresh;

  always_comb begin
    fresh.valid = pick_retry || take_walk || take_scrub;
    fresh.item  = '0;
    if (pick_retry) fresh.item = retry_q[retry_pick].item;
    else if (take_walk) fresh.item = '{scrub: 1'b0, op: walk_issue_op};
    else if (take_scrub) fresh.item = '{scrub: 1'b1, op: scrub_issue_op};
  end

  always_comb begin
    present_d = kept;
    if (!kept.head.valid) present_d.head = fresh;
    else if (!kept.next.valid) present_d.next = fresh;
  end

  assign present_en = load || grant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) present_q <= '0;
    else if (present_en) present_q <= present_d;
  end

  assign maint_ingress_op_valid = grant_q ? present_q.next.valid : present_q.head.valid;
  assign maint_ingress_op = grant_q ? present_q.next.item.op : present_q.head.item.op;

  // RETRY STORE
  always_comb begin
    retry_d = retry_q;
    for (int s = 0; s < Slots; s++) begin
      if (retry_q[s].valid && !retry_q[s].ready) begin
        if (retry_q[s].timer != '0) retry_d[s].timer = retry_q[s].timer - 1'b1;
        if (retry_q[s].timer == '0 ||
            (retry_q[s].wait_kind == WAIT_TRACKER && wbb_tracker_freed[retry_q[s].wait_index]) ||
            (retry_q[s].wait_kind == WAIT_ANY_WB && any_tracker_freed)) begin
          retry_d[s].ready = 1'b1;
        end
      end
    end
    // A free slot's other fields are never read, so a pick clears only its valid bit.
    if (pick_retry) retry_d[retry_pick].valid = 1'b0;
    if (capture_q.valid) begin
      retry_d[retry_alloc] = '{
          valid: 1'b1,
          ready: capture_wake,
          item: capture_q.item,
          wait_kind: capture_q.wait_kind,
          wait_index: capture_q.wait_index,
          timer: RetryDelay
      };
    end
  end

  always_comb begin
    retry_en = capture_q.valid;
    for (int s = 0; s < Slots; s++) retry_en |= retry_q[s].valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) retry_q <= '0;
    else if (retry_en) retry_q <= retry_d;
  end

  // HELD COUNTS
  // Every answered operation leaves the counts at once, and a retried one is counted again
  // when it leaves the capture register.
  logic answer_walk;
  logic restore_walk;

  assign answer_walk  = outcome_valid && !flight_head.scrub;
  assign restore_walk = capture_q.valid && !capture_q.item.scrub;

  always_comb begin
    count_d = count_q;
    count_d.held = count_q.held + CountBits'(take_walk || take_scrub) -
        CountBits'(outcome_valid) + CountBits'(capture_q.valid);
    count_d.held_walk = count_q.held_walk + CountBits'(take_walk) - CountBits'(answer_walk) +
        CountBits'(restore_walk);
    if (take_walk || take_scrub) count_d.last_scrub = take_scrub;
  end

  assign count_en = take_walk || take_scrub || outcome_valid || capture_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else if (count_en) count_q <= count_d;
  end

  assign issue_walk_idle = count_q.held_walk == '0 && !restore_walk;

endmodule
