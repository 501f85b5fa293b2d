// Request table: entry state, line and set order, retry waits, the oldest-ready pick and starvation holds.
module sfl_req_table
  import sfl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic maint_ingress_init_done,
    input logic pipe_stall,
    input logic pipe_ingress_hold,
    // ACCEPTANCE
    input logic ingress_table_accept,
    // Only the line address and has_data are used. The store keeps the request.
    // verilator lint_off UNUSEDSIGNAL
    input mesh_req_t ingress_table_req,
    // verilator lint_on UNUSEDSIGNAL
    input logic ingress_table_accept_data,  // its flit pairs this cycle
    output logic table_ingress_space,
    output req_index_t table_ingress_accept_index,
    input logic [ReqEntries-1:0] store_table_line_hit,  // registered, for the previous acceptance
    // WRITE-DATA PAIRING
    input logic ingress_table_pair,
    input req_index_t ingress_table_pair_entry,
    // ISSUE
    input logic lock_table_maint_wins,  // held operation wins, before the pick register's compare
    input logic [ReqEntries-1:0] lock_table_maint_match,  // entries of the held operation's set
    input logic [ReqEntries-1:0] lock_table_block,  // same set as a maintenance op in flight
    output logic [ReqEntries-1:0] table_issue_pick,  // before the stall and hold
    output logic [ReqEntries-1:0] table_lock_ready,  // before the lock's block
    output logic [ReqEntries-1:0] table_lock_picked,
    output logic [ReqEntries-1:0] table_issue_valid,
    output logic [ReqEntries-1:0] table_lock_in_flight,  // picks up to the previous cycle
    output set_t [ReqEntries-1:0] table_lock_set,
    // OUTCOME AND WAKE-UP
    input req_outcome_t pipe_ingress_outcome_p3,
    input wake_t wake,
    output logic table_credit_free,
    // STARVATION HOLDS
    output starve_hold_t table_pipe_starve
);

  localparam int unsigned N = ReqEntries;

  typedef struct packed {
    logic       valid;
    logic       in_flight;   // picked, outcome not yet back
    logic       data_ready;  // holds no write waiting for its flit
    logic       waiting;     // retried, event not yet seen
    wait_kind_e wait_kind;
    logic [5:0] wait_index;
  } entry_t;

  typedef struct packed {
    logic [N-1:0][N-1:0] line_dep;  // line_dep[i][j]: older entry j holds the line of entry i
    logic [N-1:0][N-1:0] same_set;  // symmetric, zero diagonal
  } order_t;

  typedef struct packed {
    req_outcome_t result;
    logic         seen;    // wait event came in the P3 cycle
  } outcome_reg_t;

  typedef struct packed {
    logic       valid;  // accepted last cycle, line order not yet written
    req_index_t entry;
  } fresh_t;

  typedef struct packed {
    logic       valid;
    req_index_t entry;
    logic       lack_mshr;  // retried for lack of an MSHR
    logic       lack_wb;    // retried for lack of a write-back and tracker entry
  } age_slot_t;

  outcome_reg_t         outcome_q;
  outcome_reg_t         outcome_d;
  logic                 outcome_en;
  entry_t       [N-1:0] entry_q;
  entry_t       [N-1:0] entry_keep;
  entry_t       [N-1:0] entry_d;
  logic         [N-1:0] entry_en;
  logic         [N-1:0] ready_q;
  logic         [N-1:0] ready_d;
  logic         [N-1:0] woken;
  order_t               order_q;
  order_t               order_keep;
  order_t               order_d;
  logic                 order_en;
  fresh_t               fresh_q;
  fresh_t               fresh_d;
  logic                 fresh_en;
  set_t                 set_q           [N];

  logic         [N-1:0] valid_q;
  logic         [N-1:0] in_flight_d;
  logic         [N-1:0] in_flight_held;
  logic         [N-1:0] in_flight_view;
  logic         [N-1:0] picked_q;
  logic         [N-1:0] picked_d;
  logic         [N-1:0] picked_set_busy;
  logic         [N-1:0] ready_free;
  logic         [N-1:0] ready_pick;
  logic                 maint_wins;
  logic         [N-1:0] accept_onehot;
  logic         [N-1:0] done_onehot;
  logic         [N-1:0] retry_onehot;
  logic         [N-1:0] pair_onehot;
  logic         [N-1:0] fresh_onehot;
  logic         [N-1:0] line_match;
  logic         [N-1:0] set_match;
  logic                 retry_woken;
  set_t                 accept_set;

  // WAKE-UP EVENTS
  function automatic logic wait_done(wait_kind_e kind, logic [5:0] index, wake_t events);
    case (kind)
      WAIT_MSHR:     return events.mshr_freed[index];
      WAIT_TRACKER:  return events.tracker_freed[index];
      WAIT_ANY_MSHR: return events.any_mshr_free;
      WAIT_ANY_WB:   return events.any_wb_free;
      WAIT_HIT_SLOT: return events.hit_slot_freed;
      default:       return 1'b1;
    endcase
  endfunction

  // OUTCOME REGISTER
  // The outcome settles late in P3, so it is applied one cycle later from this register. Its wait
  // event is looked up in both cycles, because the entry only starts to sleep after the second.
  always_comb begin
    outcome_d.result = pipe_ingress_outcome_p3;
    outcome_d.seen = wait_done(pipe_ingress_outcome_p3.outcome.wait_kind,
                               pipe_ingress_outcome_p3.outcome.wait_index, wake);
  end

  assign outcome_en = pipe_ingress_outcome_p3.valid || outcome_q.result.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outcome_q <= '0;
    else if (outcome_en) outcome_q <= outcome_d;
  end

  assign retry_woken = outcome_q.seen || wait_done(
      outcome_q.result.outcome.wait_kind, outcome_q.result.outcome.wait_index, wake
  );

  // DECODE
  for (genvar i = 0; i < N; i++) begin : g_valid
    assign valid_q[i] = entry_q[i].valid;
  end

  always_comb begin
    table_ingress_accept_index = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (!valid_q[i]) table_ingress_accept_index = req_index_t'(i);
    end
  end

  assign table_ingress_space = !(&valid_q);
  assign accept_onehot = ingress_table_accept ? ({{(N-1){1'b0}}, 1'b1} << table_ingress_accept_index) : '0;
  assign pair_onehot = ingress_table_pair ? ({{(N-1){1'b0}}, 1'b1} << ingress_table_pair_entry) : '0;
  assign done_onehot = (outcome_q.result.valid && !outcome_q.result.outcome.retry)
      ? ({{(N-1){1'b0}}, 1'b1} << outcome_q.result.entry) : '0;
  assign retry_onehot = (outcome_q.result.valid && outcome_q.result.outcome.retry)
      ? ({{(N-1){1'b0}}, 1'b1} << outcome_q.result.entry) : '0;
  assign fresh_onehot = fresh_q.valid ? ({{(N - 1) {1'b0}}, 1'b1} << fresh_q.entry) : '0;

  // NEW ENTRY OF LAST CYCLE
  // The store registers its line compare, so the new entry's line order is written one cycle
  // after its acceptance, and the entry is not ready until the cycle after that.
  assign fresh_d.valid = ingress_table_accept;
  assign fresh_d.entry = table_ingress_accept_index;
  assign fresh_en = ingress_table_accept || fresh_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fresh_q <= '0;
    else if (fresh_en) fresh_q <= fresh_d;
  end

  // ACCEPTANCE COMPARES
  // An entry live now was live in the acceptance cycle, apart from the new entry itself, and one
  // that left in that cycle is no longer live. Both cycles' departures are therefore excluded.
  assign accept_set = line_set(ingress_table_req.addr);

  always_comb begin
    for (int j = 0; j < N; j++) begin
      line_match[j] = valid_q[j] && !done_onehot[j] && !fresh_onehot[j] && store_table_line_hit[j];
      set_match[j]  = valid_q[j] && !done_onehot[j] && (set_q[j] == accept_set);
    end
  end

  // ORDER MATRICES
  // The ready vector is formed from the matrices before the acceptance. A new entry's column is
  // clear, so it changes no other entry's readiness.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (fresh_onehot[i]) order_keep.line_dep[i][j] = line_match[j];
        else order_keep.line_dep[i][j] = order_q.line_dep[i][j] && !done_onehot[j];
        order_keep.same_set[i][j] = order_q.same_set[i][j] && !done_onehot[j] && !done_onehot[i];
      end
    end
  end

  always_comb begin
    order_d = order_keep;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (accept_onehot[i]) begin
          order_d.line_dep[i][j] = 1'b0;
          order_d.same_set[i][j] = set_match[j];
        end else if (accept_onehot[j]) begin
          order_d.line_dep[i][j] = 1'b0;
          order_d.same_set[i][j] = set_match[i];
        end
      end
    end
  end

  // The acceptance is left off the enable, because it arrives late and would reach every flop of
  // both matrices. Without an acceptance, fresh entry or departure the matrices load their own
  // value, so an enable on free space loads the same state.
  assign order_en = table_ingress_space || fresh_q.valid || (done_onehot != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) order_q <= '0;
    else if (order_en) order_q <= order_d;
  end

  // ENTRY STATE
  // A pick enters the entry state one cycle late, from the pick register, because the pick
  // settles late behind the age order, the stall and the hold. The register joins the entry's
  // in-flight bit wherever the table uses it. An outcome is applied one cycle after P3, so the bit
  // is set by then.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      in_flight_held[i] = entry_q[i].in_flight && !done_onehot[i] && !retry_onehot[i];
      in_flight_view[i] = in_flight_held[i] || picked_q[i];
      in_flight_d[i] = in_flight_view[i];
      woken[i] = entry_q[i].waiting && wait_done(entry_q[i].wait_kind, entry_q[i].wait_index, wake);
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      logic set_busy;
      entry_keep[i] = entry_q[i];
      if (done_onehot[i]) entry_keep[i].valid = 1'b0;
      if (pair_onehot[i]) entry_keep[i].data_ready = 1'b1;
      entry_keep[i].in_flight = in_flight_d[i];

      // An event in the P3 cycle or the one after counts, so the entry never sleeps through it.
      if (retry_onehot[i]) begin
        entry_keep[i].waiting = !retry_woken;
        entry_keep[i].wait_kind = outcome_q.result.outcome.wait_kind;
        entry_keep[i].wait_index = outcome_q.result.outcome.wait_index;
      end else if (woken[i]) begin
        entry_keep[i].waiting = 1'b0;
      end

      entry_d[i] = entry_keep[i];
      if (accept_onehot[i]) begin
        entry_d[i].valid = 1'b1;
        entry_d[i].data_ready = !ingress_table_req.has_data || ingress_table_accept_data;
        entry_d[i].waiting = 1'b0;
        entry_d[i].wait_kind = WAIT_NONE;
        entry_d[i].wait_index = '0;
      end

      // READY VECTOR
      // The acceptance stays off this path. The new entry is not live before it, so it is not
      // ready in the next cycle.
      set_busy = |(order_keep.same_set[i] & in_flight_view);
      ready_d[i] = maint_ingress_init_done && entry_keep[i].valid && !in_flight_view[i]
          && entry_keep[i].data_ready && !entry_keep[i].waiting
          && (order_keep.line_dep[i] == '0) && !set_busy;
    end
  end

  // Readiness depends on other entries, so it is registered every cycle, apart from the entry
  // state. The previous cycle's pick, its set and the maintenance lock's block are applied behind
  // the register, which keeps the pick and the lock off the path into it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q  <= '0;
      picked_q <= '0;
    end else begin
      ready_q  <= ready_d;
      picked_q <= picked_d;
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) picked_set_busy[i] = |(order_q.same_set[i] & picked_q);
  end

  for (genvar i = 0; i < N; i++) begin : g_entry
    assign entry_en[i] = accept_onehot[i] || done_onehot[i] || retry_onehot[i] ||
                         pair_onehot[i] || picked_q[i] || woken[i];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) entry_q[i] <= '0;
      else if (entry_en[i]) entry_q[i] <= entry_d[i];
    end

    // SET OF EACH ENTRY
    always_ff @(posedge clk) begin
      if (accept_onehot[i]) set_q[i] <= accept_set;
    end

    assign ready_free[i] = ready_q[i] && !picked_q[i] && !picked_set_busy[i];
    assign table_lock_set[i] = set_q[i];
  end

  // AGE SLOTS
  age_slot_t    [N-1:0] age_q;
  age_slot_t    [N-1:0] age_keep;  // before the acceptance
  age_slot_t    [N-1:0] age_d;
  logic         [N-1:0] age_en;
  logic         [N-1:0] slot_match;
  logic         [N-1:0] slot_leave;
  logic         [N-1:0] slot_shift;
  logic         [  N:0] slot_free;
  logic         [N-1:0] slot_append;
  logic         [N-1:0] first_mshr;
  logic         [N-1:0] first_wb;
  logic         [N-1:0] ahead_mshr;
  logic         [N-1:0] ahead_wb;
  starve_hold_t         starve_q;
  starve_hold_t         starve_d;
  logic                 starve_en;

  // The live entries sit in acceptance order, oldest in slot 0. A leaving entry's slot is closed
  // up by moving every younger slot down one, and a new entry takes the first free slot.
  always_comb begin
    logic shift;
    shift = 1'b0;
    for (int k = 0; k < N; k++) begin
      slot_match[k] = age_q[k].valid && age_q[k].entry == outcome_q.result.entry;
      slot_leave[k] = slot_match[k] && done_onehot != '0;
      shift = shift || slot_leave[k];
      slot_shift[k] = shift;
    end
  end

  always_comb begin
    slot_free[0] = !age_q[0].valid;
    for (int k = 1; k < N; k++) slot_free[k] = age_q[k-1].valid && !age_q[k].valid;
    slot_free[N] = age_q[N-1].valid;
    slot_append  = '0;
    if (ingress_table_accept) slot_append = slot_shift[N-1] ? slot_free[N:1] : slot_free[N-1:0];
  end

  // STARVATION HOLDS
  // A slot is marked for a class when its entry retries for lack of that class, and the mark
  // leaves with the entry. Each class is held for its first marked slot, so the hold passes on
  // as soon as the holder commits, also to an entry that sleeps.
  always_comb begin
    for (int k = 0; k < N; k++) begin
      if (slot_shift[k]) age_keep[k] = (k == N - 1) ? '0 : age_q[k+1];
      else age_keep[k] = age_q[k];
      if (slot_match[k] && retry_onehot != '0) begin
        if (outcome_q.result.outcome.wait_kind == WAIT_ANY_MSHR) age_keep[k].lack_mshr = 1'b1;
        if (outcome_q.result.outcome.wait_kind == WAIT_ANY_WB) age_keep[k].lack_wb = 1'b1;
      end

      age_d[k] = age_keep[k];
      if (slot_append[k]) begin
        age_d[k] = '0;
        age_d[k].valid = 1'b1;
        age_d[k].entry = table_ingress_accept_index;
      end
    end
  end

  // The chains run over the slots before the acceptance. A new entry lands behind every live
  // entry with no mark, so it never changes a holder.
  always_comb begin
    logic seen_mshr;
    logic seen_wb;
    seen_mshr = 1'b0;
    seen_wb   = 1'b0;
    for (int k = 0; k < N; k++) begin
      first_mshr[k] = age_keep[k].lack_mshr && !seen_mshr;
      first_wb[k] = age_keep[k].lack_wb && !seen_wb;
      seen_mshr = seen_mshr || age_keep[k].lack_mshr;
      seen_wb = seen_wb || age_keep[k].lack_wb;
      ahead_mshr[k] = age_keep[k].valid && !seen_mshr;
      ahead_wb[k] = age_keep[k].valid && !seen_wb;
    end
  end

  // Each hold also carries, by entry, the live entries older than its holder, so that the tag
  // pipeline can keep an entry freed in the cycle after a retry for the retried entry when that
  // entry is older than the holder (Microarchitecture, Starvation rule). The new entry is the
  // youngest, so its bit is set beside the chains, and only for a class with no holder.
  always_comb begin
    starve_d = '0;
    starve_d.mshr.valid = first_mshr != '0;
    starve_d.wb.valid = first_wb != '0;
    for (int k = 0; k < N; k++) begin
      if (first_mshr[k]) starve_d.mshr.entry |= age_keep[k].entry;
      if (first_wb[k]) starve_d.wb.entry |= age_keep[k].entry;
      if (ahead_mshr[k]) starve_d.mshr.ahead[age_keep[k].entry] = 1'b1;
      if (ahead_wb[k]) starve_d.wb.ahead[age_keep[k].entry] = 1'b1;
    end
    if (!starve_d.mshr.valid) starve_d.mshr.ahead |= accept_onehot;
    if (!starve_d.wb.valid) starve_d.wb.ahead |= accept_onehot;
  end

  // Each slot has its own enable, so the acceptance reaches only the slot that it fills.
  for (genvar k = 0; k < N; k++) begin : g_age
    assign age_en[k] = outcome_q.result.valid || slot_append[k];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) age_q[k] <= '0;
      else if (age_en[k]) age_q[k] <= age_d[k];
    end
  end

  assign starve_en = ingress_table_accept || outcome_q.result.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) starve_q <= '0;
    else if (starve_en) starve_q <= starve_d;
  end

  // PICK
  // The pick and the pick register that it loads stay in this part, so the loop through the age
  // order never leaves it. The lock's inputs come from its registers: its block, whether a held
  // operation wins the slot, and that operation's set match, which is compared with the pick
  // register here. A new entry joins the age order from the fresh register, a cycle after its
  // acceptance and still a cycle before it can be ready.
  assign ready_pick = ready_free & ~lock_table_block;
  assign maint_wins = lock_table_maint_wins && ((lock_table_maint_match & picked_q) == '0);

  sfl_req_pick u_pick (
      .clk              (clk),
      .rst_n            (rst_n),
      .pipe_stall       (pipe_stall),
      .pipe_ingress_hold(pipe_ingress_hold),
      .alloc            (fresh_q.valid),
      .alloc_index      (fresh_q.entry),
      .free             (done_onehot),
      .ready            (ready_pick),
      .maint_wins       (maint_wins),
      .pick             (table_issue_pick),
      .pick_taken       (picked_d)
  );

  // OUTPUTS
  assign table_pipe_starve = starve_q;
  assign table_issue_valid = valid_q;
  assign table_lock_in_flight = in_flight_view;
  assign table_lock_ready = ready_free;
  assign table_lock_picked = picked_q;
  assign table_credit_free = done_onehot != '0;

endmodule
