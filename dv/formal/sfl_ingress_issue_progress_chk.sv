// Bound on the wait of a ready request-table entry for the issue slot, at the table's pick.
module sfl_ingress_issue_progress_chk
  import sfl_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        pipe_stall,
    input logic                        pipe_ingress_hold,
    input logic                        ingress_table_accept,
    input req_index_t                  table_ingress_accept_index,
    input logic       [ReqEntries-1:0] table_issue_ready,
    input logic       [ReqEntries-1:0] table_issue_free,
    input logic       [ReqEntries-1:0] table_issue_pick_raw,        // before the stall and hold
    input logic                        maint_wins
);

  localparam int unsigned N = ReqEntries;

  // Each slot goes to maintenance or to the oldest ready entry, and the ready entries are never
  // passed over in two slots in a row. An entry older than the waiting one is picked at most once
  // in a window, so the wait is below twice the number of older entries plus two. An enabled slot
  // with an entry ready and no pick counts as a maintenance slot.
  localparam int unsigned WaitBits = $clog2(2 * N + 1);

  typedef struct packed {
    logic [WaitBits-1:0] count;   // pick-enabled cycles ready and not picked
    logic [WaitBits-1:0] limit;   // twice the older entries plus two, when the window opened
    logic [N-1:0]        picked;  // entries picked in the window
  } window_t;

  typedef struct packed {
    logic valid;
    logic maint_over_ready;  // last enabled slot passed over the ready entries
  } slot_t;

  logic          pick_enable;
  logic          table_any;
  logic          slot_maint;
  logic  [N-1:0] issue_table_pick;
  logic  [N-1:0] live_q;  // accepted and not yet done
  slot_t         slot_q;

  assign pick_enable = !pipe_stall && !pipe_ingress_hold;
  assign issue_table_pick = pick_enable ? table_issue_pick_raw : '0;
  assign table_any = table_issue_ready != '0;
  assign slot_maint = table_issue_pick_raw == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (pick_enable) begin
      slot_q.valid <= 1'b1;
      slot_q.maint_over_ready <= slot_maint && table_any;
    end
  end

  // ENTRIES IN THE TABLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      live_q <= (live_q & ~table_issue_free) |
          (ingress_table_accept ? (N'(1) << table_ingress_accept_index) : '0);
    end
  end

  // WAIT OF ONE ENTRY
  // The window restarts when the entry leaves the ready set, is picked, or an entry picked in the
  // window comes back ready (a retry that is ready at once). A freed entry leaves the window, so a
  // younger request in its place is not taken for a retry.
  function automatic window_t window_next(window_t window, logic ready, logic picked,
                                          logic [N-1:0] older_now);
    window_t next;
    next = window;
    if (!ready || picked || (window.picked & table_issue_ready) != '0) begin
      next = '0;
    end else if (pick_enable) begin
      if (window.count == '0) next.limit = WaitBits'(2 * ($countones(older_now) + 1));
      if (32'(window.count) < 2 * N) next.count = window.count + 1'b1;
      next.picked = (window.picked | issue_table_pick) & ~table_issue_free;
    end
    return next;
  endfunction

`ifdef SFL_FORMAL
  // One entry, fixed at the start and otherwise free, stands for every entry. The proof tracks the
  // entries that arrived before it and the picks of its window, so that the bound is inductive.
  typedef struct packed {
    logic [N-1:0] older_start;  // entries older than the watched one when the window opened
    logic [N-1:0] picked_ever;  // picked in the window, freed or not
    logic         last_maint;   // the last enabled slot of the window went to maintenance
  } proof_t;

  req_index_t         watch_q;
  window_t            window_q;
  window_t            window_d;
  logic       [N-1:0] older_q;
  proof_t             proof_q;
  logic       [N-1:0] watch_onehot;

  always_ff @(posedge clk) watch_q <= watch_q;

  assign watch_onehot = N'(1) << watch_q;
  assign window_d = window_next(
      window_q, table_issue_ready[watch_q], issue_table_pick[watch_q], older_q
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
      older_q  <= '0;
      proof_q  <= '0;
    end else begin
      window_q <= window_d;
      if (ingress_table_accept && table_ingress_accept_index == watch_q) begin
        older_q <= live_q & ~table_issue_free & ~watch_onehot;
      end else begin
        older_q <= older_q & ~table_issue_free;
      end
      if (window_d.count == '0) begin
        proof_q <= '0;
      end else if (pick_enable) begin
        if (window_q.count == '0) proof_q.older_start <= older_q;
        proof_q.picked_ever <= proof_q.picked_ever | issue_table_pick;
        proof_q.last_maint  <= slot_maint;
      end
    end
  end

  always_comb if (rst_n) assert (window_q.count == '0 || window_q.count < window_q.limit);
  always_comb
    if (rst_n && slot_q.valid)
      assert (!(pick_enable && table_any && slot_q.maint_over_ready && slot_maint));
  always_comb if (rst_n) assert (!(table_any && slot_maint) || maint_wins);

  // induction helpers
  always_comb if (rst_n && window_q.count == '0) assert (window_q == '0 && proof_q == '0);
  always_comb
    if (rst_n && window_q.count != '0)
      assert (window_q.limit == WaitBits'(2 * ($countones(proof_q.older_start) + 1)));
  always_comb
    if (rst_n && window_q.count != '0) assert ((proof_q.picked_ever & ~proof_q.older_start) == '0);
  always_comb
    if (rst_n && window_q.count != '0)
      assert (32'(window_q.count) <= 2 * $countones(proof_q.picked_ever) + 32'(proof_q.last_maint));
  always_comb
    if (rst_n && window_q.count != '0) assert (!proof_q.last_maint || slot_q.maint_over_ready);
  always_comb
    if (rst_n && window_q.count != '0) assert ((window_q.picked & ~proof_q.picked_ever) == '0);
  always_comb
    if (rst_n && window_q.count != '0)
      assert ((proof_q.picked_ever & older_q & ~window_q.picked) == '0);
  always_comb if (rst_n) assert ((older_q & ~live_q) == '0);
  always_comb if (rst_n && window_q.count != '0) assert ((older_q & ~proof_q.older_start) == '0);
`else
  window_t [N-1:0]        window_q;
  logic    [N-1:0][N-1:0] older_q;  // older_q[i]: entries that arrived before entry i

  for (genvar i = 0; i < N; i++) begin : g_window
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_q[i] <= '0;
        older_q[i]  <= '0;
      end else begin
        window_q[i] <= window_next(
            window_q[i], table_issue_ready[i], issue_table_pick[i], older_q[i]
        );
        if (ingress_table_accept && table_ingress_accept_index == req_index_t'(i)) begin
          older_q[i] <= live_q & ~table_issue_free & ~(N'(1) << i);
        end else begin
          older_q[i] <= older_q[i] & ~table_issue_free;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        window_q[i].count == '0 || window_q[i].count < window_q[i].limit)
    else $error("sfl_req_pick: entry %0d ready for %0d slots without a pick", i, window_q[i].count);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      slot_q.valid && slot_q.maint_over_ready && pick_enable && table_any |-> !slot_maint)
  else $error("sfl_req_pick: maintenance took two slots in a row over a ready entry");

  assert property (@(posedge clk) disable iff (!rst_n) table_any && slot_maint |-> maint_wins)
  else $error("sfl_req_pick: ready entries passed over while no maintenance operation wins");
`endif

endmodule

bind sfl_req_pick sfl_ingress_issue_progress_chk u_sfl_ingress_issue_progress_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .pipe_stall                (pipe_stall),
    .pipe_ingress_hold         (pipe_ingress_hold),
    .ingress_table_accept      (alloc),
    .table_ingress_accept_index(alloc_index),
    .table_issue_ready         (ready),
    .table_issue_free          (free),
    .table_issue_pick_raw      (pick),
    .maint_wins                (maint_wins)
);
