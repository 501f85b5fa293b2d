// Formal harness of the request table's pick (sfl_req_pick): a table of a few entries with free readiness and the lock's slot share.
module sfl_ingress_issue_fv
  import sfl_pkg::*;
#(
    parameter int unsigned Entries = 4  // entries of the table in use
) (
    input logic                        clk,
    input logic                        pipe_stall,
    input logic                        pipe_ingress_hold,
    input logic                        accept,
    input req_index_t                  accept_index,
    input logic       [ReqEntries-1:0] ready_free,
    input logic                        outcome_valid,
    input req_index_t                  outcome_index,
    input logic                        outcome_retry,
    input logic                        maint_ready,
    input logic                        maint_first
);

  typedef struct packed {
    logic [ReqEntries-1:0] live;       // accepted, outcome not yet done
    logic [ReqEntries-1:0] in_flight;  // picked, no outcome yet
  } table_t;

  logic                    rst_n;
  logic                    start_q = 1'b1;
  table_t                  table_q;
  logic   [ReqEntries-1:0] table_issue_ready;
  logic   [ReqEntries-1:0] table_issue_free;
  logic   [ReqEntries-1:0] table_issue_pick;
  logic   [ReqEntries-1:0] pick;
  logic   [ReqEntries-1:0] pick_taken;
  logic                    pick_enable;
  logic                    table_any;
  logic                    last_maint_q;
  logic                    lock_table_maint_wins;
  logic   [ReqEntries-1:0] outcome_onehot;
  logic   [ReqEntries-1:0] in_use;
  logic                    ingress_maint_op_taken;

  // RESET IN THE FIRST CYCLE
  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  // REQUEST TABLE
  // An entry is ready only while live and not in flight. Readiness is otherwise free, which
  // covers same-line order, the set interlock and retry waits.
  assign in_use = ReqEntries'((64'(1) << Entries) - 1);
  assign outcome_onehot = outcome_valid ? (ReqEntries'(1) << outcome_index) : '0;
  assign table_issue_free = outcome_retry ? '0 : outcome_onehot;
  assign table_issue_ready = ready_free & table_q.live & ~table_q.in_flight;
  assign pick_enable = !pipe_stall && !pipe_ingress_hold;
  assign pick = pick_enable ? table_issue_pick : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
    end else begin
      table_q.live <= (table_q.live & ~table_issue_free) |
          (accept ? (ReqEntries'(1) << accept_index) : '0);
      table_q.in_flight <= (table_q.in_flight & ~outcome_onehot) | pick;
    end
  end

  always_comb assume (!accept || (in_use[accept_index] && !table_q.live[accept_index]));
  always_comb assume (!outcome_valid || table_q.in_flight[outcome_index]);
  always_comb assume (!(maint_ready && maint_first));

  // SLOT SHARE
  // The rule of sfl_maint_lock: a held operation wins unless it took the previous slot and a
  // request is ready, and a first-cycle operation goes only into a slot no request wants. The
  // table forms the win from the lock's registers, modelled here as one free held operation.
  assign table_any = table_issue_ready != '0;
  assign lock_table_maint_wins = maint_ready && !last_maint_q;
  assign ingress_maint_op_taken = pick_enable &&
      ((maint_ready && (!table_any || !last_maint_q)) || (maint_first && !table_any));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_maint_q <= 1'b0;
    else if (pick_enable) last_maint_q <= ingress_maint_op_taken;
  end

  // AGE ORDER
  // Induction helpers: the age matrix and the checker's record hold the live entries, in a strict
  // order among the entries in use (irreflexive, antisymmetric and transitive), and the checker's
  // arrival model of the watched entry agrees with the matrix.
  logic       [ReqEntries-1:0] watch_older;
  req_index_t                  watch;

  assign watch = u_dut.u_sfl_ingress_issue_progress_chk.watch_q;

  always_comb begin
    for (int i = 0; i < ReqEntries; i++) begin
      watch_older[i] = table_q.live[i] && i != int'(watch) &&
          u_dut.u_ready_age.state_q.older[i][watch];
    end
  end

  always_comb if (rst_n) assert (u_dut.u_ready_age.state_q.valid == table_q.live);
  always_comb if (rst_n) assert (u_dut.u_sfl_ingress_issue_progress_chk.live_q == table_q.live);
  always_comb if (rst_n) assert ((table_q.live & ~in_use) == '0);
  always_comb
    if (rst_n)
      assert (!u_dut.u_sfl_ingress_issue_progress_chk.slot_q.maint_over_ready || last_maint_q);
  always_comb if (rst_n) assert ((table_q.in_flight & ~table_q.live) == '0);
  always_comb
    if (rst_n && table_q.live[watch])
      assert (watch_older == u_dut.u_sfl_ingress_issue_progress_chk.older_q);
  logic order_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int i = 0; i < Entries; i++) begin
      if (table_q.live[i] && u_dut.u_ready_age.state_q.older[i][i]) order_ok = 1'b0;
      for (int j = 0; j < Entries; j++) begin
        if (i != j && table_q.live[i] && table_q.live[j] &&
            u_dut.u_ready_age.state_q.older[i][j] == u_dut.u_ready_age.state_q.older[j][i])
          order_ok = 1'b0;
        for (int k = 0; k < Entries; k++) begin
          if (table_q.live[i] && table_q.live[j] && table_q.live[k] &&
              u_dut.u_ready_age.state_q.older[i][j] && u_dut.u_ready_age.state_q.older[j][k] &&
              !u_dut.u_ready_age.state_q.older[i][k])
            order_ok = 1'b0;
        end
      end
    end
  end

  always_comb if (rst_n) assert (order_ok);

  sfl_req_pick u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .pipe_stall       (pipe_stall),
      .pipe_ingress_hold(pipe_ingress_hold),
      .alloc            (accept),
      .alloc_index      (accept_index),
      .free             (table_issue_free),
      .ready            (table_issue_ready),
      .maint_wins       (lock_table_maint_wins),
      .pick             (table_issue_pick),
      .pick_taken       (pick_taken)
  );

endmodule
