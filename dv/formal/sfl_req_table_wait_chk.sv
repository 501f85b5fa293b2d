// Retry sleep and readiness of request-table entries against shadow records.
// The checker watches whole port structs and reads only some fields.
// verilator lint_off UNUSEDSIGNAL
module sfl_req_table_wait_chk
  import sfl_pkg::*;
#(
    parameter int unsigned TableEntryBits = 13,  // the table's entry width, checked below
    parameter int unsigned TableSlotBits  = 8    // the width of a slot of its age order
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              maint_ingress_init_done,
    input logic                                              ingress_table_accept,
    input mesh_req_t                                         ingress_table_req,
    input logic                                              ingress_table_accept_data,
    input req_index_t                                        table_ingress_accept_index,
    input logic         [ReqEntries-1:0]                     store_table_line_hit,
    input logic         [ReqEntries-1:0]                     table_fresh,
    input logic                                              ingress_table_pair,
    input req_index_t                                        ingress_table_pair_entry,
    input logic         [ReqEntries-1:0]                     table_pick_taken,
    input logic         [ReqEntries-1:0]                     table_picked,
    input logic         [ReqEntries-1:0]                     lock_table_block,
    input logic         [ReqEntries-1:0]                     table_ready,
    input logic         [ReqEntries-1:0]                     table_issue_valid,
    input logic         [ReqEntries-1:0]                     table_lock_in_flight,
    input set_t         [ReqEntries-1:0]                     table_lock_set,
    input req_outcome_t                                      pipe_ingress_outcome_p3,
    input wake_t                                             wake,
    input logic         [ReqEntries-1:0][TableEntryBits-1:0] table_entries,
    input logic         [ReqEntries-1:0][    ReqEntries-1:0] table_line_dep,
    input logic         [ReqEntries-1:0][    ReqEntries-1:0] table_same_set,
    input logic         [ReqEntries-1:0][ TableSlotBits-1:0] table_age,
    input starve_hold_t                                      table_pipe_starve
);

  localparam int unsigned N = ReqEntries;

  typedef struct packed {
    logic       asleep;      // retried, named event not yet seen
    wait_kind_e wait_kind;
    logic [5:0] wait_index;
    logic       has_data;    // no write of the entry waits for its flit
  } wait_t;

  // Same layout as an entry of the table
  typedef struct packed {
    logic       valid;
    logic       in_flight;
    logic       data_ready;
    logic       waiting;
    wait_kind_e wait_kind;
    logic [5:0] wait_index;
  } table_entry_t;

  if ($bits(table_entry_t) != TableEntryBits) begin : g_layout_check
    $error("sfl_req_table_wait_chk: table entry layout differs from the checker's");
  end

  // Same layout as a slot of the table's age order
  typedef struct packed {
    logic       valid;
    req_index_t entry;
    logic       lack_mshr;
    logic       lack_wb;
  } table_slot_t;

  if ($bits(table_slot_t) != TableSlotBits) begin : g_slot_check
    $error("sfl_req_table_wait_chk: age slot layout differs from the checker's");
  end

  typedef struct packed {
    logic         init_done;
    logic [N-1:0] in_flight;
  } view_t;

  // The table applies an outcome one cycle after P3 and counts the wait events of both cycles.
  typedef struct packed {
    req_outcome_t result;
    logic         seen;    // wait event in the P3 cycle
  } late_outcome_t;

  wait_t [N-1:0] wait_q;
  wait_t [N-1:0] wait_d;
  logic [N-1:0][N-1:0] older_q;  // older_q[i][j]: entry j held the line of entry i when i arrived
  logic [N-1:0][N-1:0] older_d;
  line_addr_t [N-1:0] addr_q;
  logic [N-1:0] fresh_q;  // accepted in the previous cycle
  view_t view_q;
  late_outcome_t late_q;
  req_outcome_t outcome;
  logic [N-1:0] accept_onehot;
  logic [N-1:0] outcome_onehot;
  logic [N-1:0] done_onehot;
  logic [N-1:0] pair_onehot;
  logic [N-1:0] set_busy;
  logic [N-1:0] expect_ready;
  logic [N-1:0] lack_mshr_q;  // retried for lack of an MSHR, not yet done
  logic [N-1:0] lack_wb_q;
  logic [N-1:0] lack_mshr_d;
  logic [N-1:0] lack_wb_d;

  function automatic logic event_seen(wait_kind_e kind, logic [5:0] index, wake_t events);
    unique case (kind)
      WAIT_MSHR:     return events.mshr_freed[index];
      WAIT_TRACKER:  return events.tracker_freed[index];
      WAIT_ANY_MSHR: return events.any_mshr_free;
      WAIT_ANY_WB:   return events.any_wb_free;
      WAIT_HIT_SLOT: return events.hit_slot_freed;
      default:       return 1'b1;
    endcase
  endfunction

  assign accept_onehot = ingress_table_accept ? (N'(1) << table_ingress_accept_index) : '0;
  assign outcome = late_q.result;
  assign outcome_onehot = outcome.valid ? (N'(1) << outcome.entry) : '0;
  assign done_onehot = outcome.outcome.retry ? '0 : outcome_onehot;
  assign pair_onehot = ingress_table_pair ? (N'(1) << ingress_table_pair_entry) : '0;

  // SHADOW WAITS
  always_comb begin
    lack_mshr_d = lack_mshr_q & ~done_onehot & ~accept_onehot;
    lack_wb_d   = lack_wb_q & ~done_onehot & ~accept_onehot;
    if (outcome.outcome.retry && outcome.outcome.wait_kind == WAIT_ANY_MSHR) begin
      lack_mshr_d |= outcome_onehot;
    end
    if (outcome.outcome.retry && outcome.outcome.wait_kind == WAIT_ANY_WB) begin
      lack_wb_d |= outcome_onehot;
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      wait_d[i] = wait_q[i];
      if (accept_onehot[i]) begin
        wait_d[i].asleep   = 1'b0;
        wait_d[i].has_data = !ingress_table_req.has_data || ingress_table_accept_data;
      end else begin
        if (pair_onehot[i]) wait_d[i].has_data = 1'b1;
        if (outcome_onehot[i] && outcome.outcome.retry) begin
          wait_d[i].asleep = !late_q.seen &&
              !event_seen(outcome.outcome.wait_kind, outcome.outcome.wait_index, wake);
          wait_d[i].wait_kind = outcome.outcome.wait_kind;
          wait_d[i].wait_index = outcome.outcome.wait_index;
        end else if (wait_q[i].asleep && event_seen(
                wait_q[i].wait_kind, wait_q[i].wait_index, wake
            )) begin
          wait_d[i].asleep = 1'b0;
        end
      end
      for (int j = 0; j < N; j++) begin
        if (accept_onehot[i]) begin
          older_d[i][j] = table_issue_valid[j] && !done_onehot[j] && addr_q[j] == ingress_table_req.addr;
        end else begin
          older_d[i][j] = older_q[i][j] && !done_onehot[j];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
      older_q <= '0;
      fresh_q <= '0;
      lack_mshr_q <= '0;
      lack_wb_q <= '0;
      view_q <= '0;
      late_q <= '0;
    end else begin
      wait_q <= wait_d;
      older_q <= older_d;
      fresh_q <= accept_onehot;
      lack_mshr_q <= lack_mshr_d;
      lack_wb_q <= lack_wb_d;
      view_q.init_done <= maint_ingress_init_done;
      view_q.in_flight <= table_lock_in_flight | table_pick_taken;
      late_q.result <= pipe_ingress_outcome_p3;
      late_q.seen <= event_seen(
          pipe_ingress_outcome_p3.outcome.wait_kind,
          pipe_ingress_outcome_p3.outcome.wait_index,
          wake
      );
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_addr
    always_ff @(posedge clk) begin
      if (accept_onehot[i]) addr_q[i] <= ingress_table_req.addr;
    end
  end

  // EXPECTED READY VECTOR
  // A new entry is not ready in the cycle after its acceptance.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      set_busy[i] = 1'b0;
      for (int j = 0; j < N; j++) begin
        if (j != i && view_q.in_flight[j] && table_issue_valid[j] &&
            table_lock_set[j] == table_lock_set[i])
          set_busy[i] = 1'b1;
      end
      expect_ready[i] = view_q.init_done && table_issue_valid[i] && !fresh_q[i] &&
          !view_q.in_flight[i] &&
          wait_q[i].has_data && !wait_q[i].asleep && older_q[i] == '0 && !set_busy[i] &&
          !lock_table_block[i];
    end
  end

  // TABLE AGAINST THE SHADOW
  // Each entry's sleep, write data and line order match the shadow, and its same-set row holds
  // exactly the other live entries of its set. These make the ready rule inductive. The table
  // enters a pick into its entry one cycle late, so the in-flight bit is read with the pick
  // register. It also writes a new entry's line order one cycle late, from the store's
  // registered compare, which until then holds that order over the entries still live.
  table_entry_t [N-1:0] entry;
  logic         [N-1:0] entry_wait_ok;
  logic         [N-1:0] entry_line_ok;
  logic         [N-1:0] entry_set_ok;
  logic         [N-1:0] in_flight;
  logic                 flight_ok;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      entry[i] = table_entry_t'(table_entries[i]);
      in_flight[i] = entry[i].in_flight || table_picked[i];
      entry_wait_ok[i] = entry[i].waiting == wait_q[i].asleep &&
          entry[i].data_ready == wait_q[i].has_data &&
          (!wait_q[i].asleep || (entry[i].wait_kind == wait_q[i].wait_kind &&
                                 entry[i].wait_index == wait_q[i].wait_index));
      if (fresh_q[i]) begin
        entry_line_ok[i] = table_line_dep[i] == '0 &&
            (store_table_line_hit & table_issue_valid & ~fresh_q) == older_q[i];
      end else begin
        entry_line_ok[i] = table_line_dep[i] == older_q[i];
      end
      entry_line_ok[i] &= (older_q[i] & ~table_issue_valid) == '0;
      entry_set_ok[i] = 1'b1;
      for (int j = 0; j < N; j++) begin
        if (table_same_set[i][j] != (j != i && table_issue_valid[i] && table_issue_valid[j] &&
                                     table_lock_set[i] == table_lock_set[j]))
          entry_set_ok[i] = 1'b0;
      end
    end
  end

  assign flight_ok = in_flight == view_q.in_flight && (in_flight & ~table_issue_valid) == '0 &&
      table_fresh == fresh_q &&
      (table_ready & ~(table_issue_valid & ~in_flight)) == '0;

`ifdef SFL_FORMAL
  // One entry, fixed at the start and otherwise free, stands for every entry.
  req_index_t watch_q;

  always_ff @(posedge clk) watch_q <= watch_q;

  always_comb if (rst_n) assert (table_ready[watch_q] == expect_ready[watch_q]);
  always_comb if (rst_n) assert (entry_wait_ok[watch_q]);
  always_comb if (rst_n) assert (entry_line_ok[watch_q]);
  always_comb if (rst_n) assert (entry_set_ok[watch_q]);
  always_comb if (rst_n) assert (flight_ok);
`else
  // STARVATION HOLDS
  // Each class is held for the live entry that retried for lack of it and came first, by a count
  // of acceptances kept here. Its ahead mask has every live entry accepted before the holder, or
  // every live entry when there is none.
  longint               accept_count;
  longint               accepted_at     [N];
  logic         [N-1:0] live_q;
  starve_hold_t         expect_starve;
  table_slot_t          slot            [N];
  logic         [N-1:0] table_lack_mshr;
  logic         [N-1:0] table_lack_wb;
  logic         [N-1:0] in_slots;
  logic                 slots_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_count <= 0;
    end else if (ingress_table_accept) begin
      accept_count <= accept_count + 1;
      accepted_at[table_ingress_accept_index] <= accept_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= '0;
    else live_q <= (live_q & ~done_onehot) | accept_onehot;
  end

  always_comb begin
    longint first_mshr;
    longint first_wb;
    expect_starve = '0;
    first_mshr = 0;
    first_wb = 0;
    for (int i = 0; i < N; i++) begin
      if (lack_mshr_q[i] && (!expect_starve.mshr.valid || accepted_at[i] < first_mshr)) begin
        expect_starve.mshr.valid = 1'b1;
        expect_starve.mshr.entry = req_index_t'(i);
        first_mshr = accepted_at[i];
      end
      if (lack_wb_q[i] && (!expect_starve.wb.valid || accepted_at[i] < first_wb)) begin
        expect_starve.wb.valid = 1'b1;
        expect_starve.wb.entry = req_index_t'(i);
        first_wb = accepted_at[i];
      end
    end
    for (int i = 0; i < N; i++) begin
      if (live_q[i] && (!expect_starve.mshr.valid || accepted_at[i] < first_mshr)) begin
        expect_starve.mshr.ahead[i] = 1'b1;
      end
      if (live_q[i] && (!expect_starve.wb.valid || accepted_at[i] < first_wb)) begin
        expect_starve.wb.ahead[i] = 1'b1;
      end
    end
  end

  // The slots hold every live entry once, in acceptance order and ahead of the free slots, and a
  // free slot carries no mark.
  always_comb begin
    table_lack_mshr = '0;
    table_lack_wb = '0;
    in_slots = '0;
    slots_ok = 1'b1;
    for (int k = 0; k < N; k++) begin
      slot[k] = table_slot_t'(table_age[k]);
      if (slot[k].valid) begin
        if (in_slots[slot[k].entry] || !table_issue_valid[slot[k].entry]) slots_ok = 1'b0;
        if (k > 0 && !slot[k-1].valid) slots_ok = 1'b0;
        if (k > 0 && accepted_at[slot[k-1].entry] > accepted_at[slot[k].entry]) slots_ok = 1'b0;
        in_slots[slot[k].entry] = 1'b1;
        if (slot[k].lack_mshr) table_lack_mshr[slot[k].entry] = 1'b1;
        if (slot[k].lack_wb) table_lack_wb[slot[k].entry] = 1'b1;
      end else if (slot[k].lack_mshr || slot[k].lack_wb) begin
        slots_ok = 1'b0;
      end
    end
    if (in_slots != table_issue_valid) slots_ok = 1'b0;
  end

  assert property (@(posedge clk) disable iff (!rst_n) slots_ok)
  else $error("sfl_req_table: age order differs from the live entries in acceptance order");

  assert property (@(posedge clk) disable iff (!rst_n)
      table_lack_mshr == lack_mshr_q && table_lack_wb == lack_wb_q)
  else $error("sfl_req_table: entries short of a class differ from the shadow");

  assert property (@(posedge clk) disable iff (!rst_n)
      (lack_mshr_q & ~table_issue_valid) == '0 && (lack_wb_q & ~table_issue_valid) == '0)
  else $error("sfl_req_table: entry short of a class that is not live");

  assert property (@(posedge clk) disable iff (!rst_n)
      table_pipe_starve.mshr.valid == expect_starve.mshr.valid
      && table_pipe_starve.mshr.entry == expect_starve.mshr.entry
      && table_pipe_starve.wb.valid == expect_starve.wb.valid
      && table_pipe_starve.wb.entry == expect_starve.wb.entry)
  else $error("sfl_req_table: starvation hold not on the first entry short of its class");

  assert property (@(posedge clk) disable iff (!rst_n)
      table_pipe_starve.mshr.ahead == expect_starve.mshr.ahead
      && table_pipe_starve.wb.ahead == expect_starve.wb.ahead)
  else $error("sfl_req_table: ahead mask differs from the live entries older than the holder");

  assert property (@(posedge clk) disable iff (!rst_n) (table_ready & ~expect_ready) == '0)
  else $error("sfl_req_table: entry ready while asleep, in flight or held by an order rule");

  assert property (@(posedge clk) disable iff (!rst_n) (expect_ready & ~table_ready) == '0)
  else $error("sfl_req_table: entry not ready although its event came and no order rule holds it");

  assert property (@(posedge clk) disable iff (!rst_n) entry_wait_ok == '1)
  else $error("sfl_req_table: entry sleep or write data differs from the shadow");

  assert property (@(posedge clk) disable iff (!rst_n) entry_line_ok == '1)
  else $error("sfl_req_table: same-line order differs from the shadow");

  assert property (@(posedge clk) disable iff (!rst_n) entry_set_ok == '1)
  else $error("sfl_req_table: same-set matrix differs from the live entries' sets");

  assert property (@(posedge clk) disable iff (!rst_n) flight_ok)
  else $error("sfl_req_table: in-flight or ready entry that is not live");
`endif

endmodule
// verilator lint_on UNUSEDSIGNAL

bind sfl_req_table sfl_req_table_wait_chk #(
    .TableEntryBits($bits(entry_t)),
    .TableSlotBits ($bits(age_slot_t))
) u_sfl_req_table_wait_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .maint_ingress_init_done   (maint_ingress_init_done),
    .ingress_table_accept      (ingress_table_accept),
    .ingress_table_req         (ingress_table_req),
    .ingress_table_accept_data (ingress_table_accept_data),
    .table_ingress_accept_index(table_ingress_accept_index),
    .store_table_line_hit      (store_table_line_hit),
    .table_fresh               (fresh_onehot),
    .ingress_table_pair        (ingress_table_pair),
    .ingress_table_pair_entry  (ingress_table_pair_entry),
    .table_pick_taken          (picked_d),
    .table_picked              (picked_q),
    .lock_table_block          (lock_table_block),
    .table_ready               (ready_pick),
    .table_issue_valid         (table_issue_valid),
    .table_lock_in_flight      (table_lock_in_flight),
    .table_lock_set            (table_lock_set),
    .pipe_ingress_outcome_p3   (pipe_ingress_outcome_p3),
    .wake                      (wake),
    .table_entries             (entry_q),
    .table_line_dep            (order_q.line_dep),
    .table_same_set            (order_q.same_set),
    .table_age                 (age_q),
    .table_pipe_starve         (table_pipe_starve)
);
