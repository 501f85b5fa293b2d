// Formal harness of sfl_req_table and its store: free traffic, picks of ready entries and outcomes of picked ones.
module sfl_req_table_fv
  import sfl_pkg::*;
(
    input logic                          clk,
    input logic                          maint_ingress_init_done,
    input logic                          pipe_stall,
    input logic                          pipe_ingress_hold,
    input logic                          ingress_table_accept,
    input mesh_req_t                     ingress_table_req,
    input logic                          ingress_table_accept_data,
    input logic                          ingress_table_pair,
    input req_index_t                    ingress_table_pair_entry,
    input wdb_index_t                    ingress_table_pair_wdb,
    input logic         [ReqEntries-1:0] pick_free,                  // the age order's answer
    input logic                          lock_table_maint_wins,
    input logic         [ReqEntries-1:0] lock_table_maint_match,
    input logic         [ReqEntries-1:0] lock_table_block,
    input req_outcome_t                  pipe_ingress_outcome_p3,
    input wake_t                         wake
);

  logic                          rst_n;
  logic                          start_q = 1'b1;
  logic                          table_ingress_space;
  req_index_t                    table_ingress_accept_index;
  logic         [ReqEntries-1:0] table_issue_pick;
  logic         [ReqEntries-1:0] table_lock_ready;
  logic         [ReqEntries-1:0] table_lock_picked;
  logic         [ReqEntries-1:0] pick;  // the pick after the stall and hold
  logic         [ReqEntries-1:0] table_issue_valid;
  logic         [ReqEntries-1:0] table_lock_in_flight;
  set_t         [ReqEntries-1:0] table_lock_set;
  logic         [ReqEntries-1:0] store_table_line_hit;
  mesh_req_t                     store_issue_req_p0;
  logic                          table_credit_free;
  starve_hold_t                  table_pipe_starve;
  logic         [ReqEntries-1:0] picked_q;  // picked, no outcome yet
  logic         [ReqEntries-1:0] flight_q;  // picked, outcome not yet applied
  logic         [ReqEntries-1:0] outcome_onehot;
  logic         [ReqEntries-1:0] outcome_last_q;
  logic         [ReqEntries-1:0] store_addr_ok;

  // RESET IN THE FIRST CYCLE
  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  sfl_req_table u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .maint_ingress_init_done   (maint_ingress_init_done),
      .pipe_stall                (pipe_stall),
      .pipe_ingress_hold         (pipe_ingress_hold),
      .ingress_table_accept      (ingress_table_accept),
      .ingress_table_req         (ingress_table_req),
      .ingress_table_accept_data (ingress_table_accept_data),
      .table_ingress_space       (table_ingress_space),
      .table_ingress_accept_index(table_ingress_accept_index),
      .store_table_line_hit      (store_table_line_hit),
      .ingress_table_pair        (ingress_table_pair),
      .ingress_table_pair_entry  (ingress_table_pair_entry),
      .lock_table_maint_wins     (lock_table_maint_wins),
      .lock_table_maint_match    (lock_table_maint_match),
      .lock_table_block          (lock_table_block),
      .table_issue_pick          (table_issue_pick),
      .table_lock_ready          (table_lock_ready),
      .table_lock_picked         (table_lock_picked),
      .table_issue_valid         (table_issue_valid),
      .table_lock_in_flight      (table_lock_in_flight),
      .table_lock_set            (table_lock_set),
      .pipe_ingress_outcome_p3   (pipe_ingress_outcome_p3),
      .wake                      (wake),
      .table_credit_free         (table_credit_free),
      .table_pipe_starve         (table_pipe_starve)
  );

  sfl_req_store u_store (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pipe_stall              (pipe_stall),
      .pipe_ingress_hold       (pipe_ingress_hold),
      .ingress_store_accept    (ingress_table_accept),
      .ingress_store_req       (ingress_table_req),
      .table_store_accept_index(table_ingress_accept_index),
      .store_table_line_hit    (store_table_line_hit),
      .ingress_store_pair      (ingress_table_pair),
      .ingress_store_pair_entry(ingress_table_pair_entry),
      .ingress_store_pair_wdb  (ingress_table_pair_wdb),
      .table_store_pick        (table_issue_pick),
      .store_issue_req_p0      (store_issue_req_p0)
  );

  // ISSUE AND OUTCOME
  // The age order is cut, and the pick is any set of the ready entries, so the table is proved
  // for picks of several entries in one cycle as well. The table takes an entry out of flight in
  // the cycle after its outcome.
  assign u_dut.u_pick.u_ready_age.free_word = pick_free;
  assign pick = (pipe_stall || pipe_ingress_hold) ? '0 : table_issue_pick;
  assign outcome_onehot = pipe_ingress_outcome_p3.valid ?
      (ReqEntries'(1) << pipe_ingress_outcome_p3.entry) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked_q <= '0;
      flight_q <= '0;
      outcome_last_q <= '0;
    end else begin
      picked_q <= (picked_q & ~outcome_onehot) | pick;
      flight_q <= (flight_q & ~outcome_last_q) | pick;
      outcome_last_q <= outcome_onehot;
    end
  end

  always_comb assume (!ingress_table_accept || table_ingress_space);
  always_comb assume (!pipe_ingress_outcome_p3.valid || picked_q[pipe_ingress_outcome_p3.entry]);

  // The record of picks is the table's own in-flight vector, and the table's outcome register
  // agrees with the checker's while it holds an outcome.
  always_comb if (rst_n) assert (flight_q == u_dut.u_sfl_req_table_wait_chk.view_q.in_flight);
  always_comb if (rst_n) assert ((picked_q | outcome_last_q) == flight_q);
  always_comb if (rst_n) assert ((picked_q & outcome_last_q) == '0);
  always_comb
    if (rst_n)
      assert (u_dut.outcome_q.result.valid == u_dut.u_sfl_req_table_wait_chk.late_q.result.valid &&
              (!u_dut.outcome_q.result.valid ||
               (u_dut.outcome_q.result == u_dut.u_sfl_req_table_wait_chk.late_q.result &&
                u_dut.outcome_q.seen == u_dut.u_sfl_req_table_wait_chk.late_q.seen)));
  always_comb
    if (rst_n)
      assert (outcome_last_q == (u_dut.outcome_q.result.valid ?
                                          (ReqEntries'(1) << u_dut.outcome_q.result.entry) : '0));
  always_comb if (rst_n) assert ((u_dut.picked_q & ~picked_q) == '0);
  always_comb if (rst_n) assert ((u_dut.picked_q & outcome_last_q) == '0);

  // STORED LINES
  // The store's line of every live entry is the checker's, which makes its line order inductive.
  always_comb begin
    for (int i = 0; i < ReqEntries; i++) begin
      store_addr_ok[i] = !table_issue_valid[i] ||
          u_store.req_q[i].addr == u_dut.u_sfl_req_table_wait_chk.addr_q[i];
    end
  end

  always_comb if (rst_n) assert (store_addr_ok == '1);

endmodule
