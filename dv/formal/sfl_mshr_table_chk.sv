// Exclusive line ownership, free list and join rules of sfl_mshr_table.
// The checker watches whole port structs and reads only some fields.
// verilator lint_off UNUSEDSIGNAL
module sfl_mshr_table_chk
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input mshr_check_t              pipe_mshr_check_p2,
    input logic                     mshr_pipe_join_ok_p3,
    input logic                     join_check_ok,
    input mshr_index_t              join_check_index,
    input mshr_cmd_t                pipe_mshr_cmd_p3,
    input mshr_index_t              mshr_pipe_free_index,
    input logic        [MshrBits:0] mshr_pipe_free_count,
    input logic                     mshr_any_free,
    input mshr_event_t              fill_table_release_f5,
    input mshr_event_t              axi_table_head,
    input fill_head_t               table_fill_head_f1,
    input mshr_entry_t [ Mshrs-1:0] table_fill_entries
);

  typedef struct packed {
    logic        valid;
    mshr_index_t index;
  } release_t;

  typedef logic [MshrBits:0] count_t;

  release_t                release_q;
  release_t                head_q;
  mshr_entry_t             head_entry;
  logic                    head_fields_ok;
  logic        [Mshrs-1:0] live;
  logic                    lines_exclusive;
  logic                    targets_ok;
  count_t                  idle_count;
  mshr_entry_t             check_entry;
  mshr_check_t             check_p3_q;
  logic                    check_open_p3;

  for (genvar i = 0; i < Mshrs; i++) begin : g_live
    assign live[i] = table_fill_entries[i].state != MSHR_IDLE;
  end

  // PAIRWISE LINE COMPARE
  always_comb begin
    lines_exclusive = 1'b1;
    for (int i = 0; i < Mshrs; i++) begin
      for (int j = i + 1; j < Mshrs; j++) begin
        if (live[i] && live[j] && table_fill_entries[i].addr == table_fill_entries[j].addr) begin
          lines_exclusive = 1'b0;
        end
      end
    end
  end

  // TARGET COUNTS AND FREE LIST
  always_comb begin
    targets_ok = 1'b1;
    for (int i = 0; i < Mshrs; i++) begin
      if (32'(table_fill_entries[i].targets) > MshrTargets) targets_ok = 1'b0;
      if (table_fill_entries[i].reads > table_fill_entries[i].targets) targets_ok = 1'b0;
      if (live[i] && table_fill_entries[i].targets == '0) targets_ok = 1'b0;
    end
  end

  // the check of the operation in P3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_p3_q <= '0;
    else if (pipe_mshr_check_p2.advance) check_p3_q <= pipe_mshr_check_p2;
  end

  assign check_entry = table_fill_entries[check_p3_q.index];
  assign check_open_p3 = check_p3_q.valid && check_entry.state == MSHR_PENDING &&
      !check_entry.closed && check_entry.addr == check_p3_q.addr && 32'(check_entry.targets) < MshrTargets &&
      !(check_entry.bypass && check_p3_q.is_write);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_q <= '0;
    else if (fill_table_release_f5.valid || release_q.valid) release_q <= fill_table_release_f5;
  end

  // HEAD ENTRY HANDED TO THE FILL ENGINE
  // The fields registered for F1 are those of the entry at the head a cycle earlier. A head
  // entry is closed and fetching, so those fields have not moved since.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_q <= '0;
    else head_q <= axi_table_head;
  end

  assign head_entry = table_fill_entries[head_q.index];
  assign head_fields_ok = !head_q.valid ||
      (table_fill_head_f1.targets == head_entry.targets &&
       table_fill_head_f1.reads == head_entry.reads && table_fill_head_f1.bypass == head_entry.bypass &&
       table_fill_head_f1.set == head_entry.set && table_fill_head_f1.way == head_entry.way);

  // IDLE COUNT TREE
  // The shadow counters move with allocations and releases, so induction on the free count needs
  // no population count over the whole table.
  logic   [Mshrs-1:0] alloc_onehot;
  logic   [Mshrs-1:0] release_onehot;
  count_t             tree_count;
  logic               tree_ok;

  always_comb begin
    alloc_onehot = '0;
    release_onehot = '0;
    alloc_onehot[pipe_mshr_cmd_p3.index] = pipe_mshr_cmd_p3.valid && pipe_mshr_cmd_p3.allocate;
    release_onehot[fill_table_release_f5.index] = fill_table_release_f5.valid;
  end

  sfl_count_tree #(
      .N        (Mshrs),
      .RESET_SET(1'b1)
  ) u_idle_tree (
      .clk     (clk),
      .rst_n   (rst_n),
      .leaves  (~live),
      .rise    (release_onehot),
      .fall    (alloc_onehot),
      .count   (tree_count),
      .sum     (idle_count),
      .nodes_ok(tree_ok)
  );

`ifdef SFL_FORMAL
  // One pair of entries, fixed at the start and otherwise free, stands for every pair. The pair
  // and the per-entry rules are inductive on their own, which the full compare is not in practice.
  mshr_index_t pick_a_q;
  mshr_index_t pick_b_q;
  mshr_entry_t entry_a;
  mshr_entry_t entry_b;

  always_ff @(posedge clk) begin
    pick_a_q <= pick_a_q;
    pick_b_q <= pick_b_q;
  end

  assign entry_a = table_fill_entries[pick_a_q];
  assign entry_b = table_fill_entries[pick_b_q];

  // The count task leaves lines free, so the pair compare is left out of it.
`ifndef SFL_FORMAL_COUNT
  always_comb
    if (rst_n)
      assert (pick_a_q == pick_b_q || !live[pick_a_q] || !live[pick_b_q] ||
      entry_a.addr != entry_b.addr);
`endif
  always_comb
    if (rst_n)
      assert (32'(entry_a.targets) <= MshrTargets && entry_a.reads <= entry_a.targets &&
      (!live[pick_a_q] || entry_a.targets != '0));
  // The count compare runs as its own task, with lines left free.
`ifdef SFL_FORMAL_COUNT
  always_comb if (rst_n) assert (tree_ok);
  always_comb if (rst_n) assert (mshr_pipe_free_count == tree_count);
  always_comb if (rst_n) assert (mshr_pipe_free_count == idle_count);
`endif
  always_comb if (rst_n) assert (mshr_any_free == (live != '1));
  always_comb if (rst_n) assert (live == '1 || !live[mshr_pipe_free_index]);
  always_comb
    if (rst_n)
      assert (!mshr_pipe_join_ok_p3 ||
      (check_entry.state == MSHR_PENDING && !check_entry.closed &&
       check_entry.addr == check_p3_q.addr && 32'(check_entry.targets) < MshrTargets));
  // The registered check is the check made in P3.
  always_comb if (rst_n) assert (join_check_index == check_p3_q.index);
  always_comb if (rst_n) assert (mshr_pipe_join_ok_p3 == join_check_ok);
  always_comb if (rst_n) assert (mshr_pipe_join_ok_p3 == check_open_p3);
  // A join follows the check of the same entry and line in the same cycle.
  always_comb
    assume (!(pipe_mshr_cmd_p3.valid && !pipe_mshr_cmd_p3.allocate) ||
      (mshr_pipe_join_ok_p3 && check_p3_q.index == pipe_mshr_cmd_p3.index &&
       check_p3_q.addr == pipe_mshr_cmd_p3.addr &&
       check_p3_q.is_write == pipe_mshr_cmd_p3.target.is_write));
  always_comb
    if (rst_n) assert (!release_q.valid || table_fill_entries[release_q.index].state == MSHR_IDLE);
`ifndef SFL_FORMAL_COUNT
  always_comb if (rst_n) assert (head_fields_ok);
`endif
`else
  assert property (@(posedge clk) disable iff (!rst_n) lines_exclusive)
  else $error("sfl_mshr_table: two live entries hold one line");

  assert property (@(posedge clk) disable iff (!rst_n) targets_ok)
  else $error("sfl_mshr_table: target count out of range");

  assert property (@(posedge clk) disable iff (!rst_n) mshr_pipe_free_count == idle_count)
  else $error("sfl_mshr_table: free count differs from the idle entries");

  assert property (@(posedge clk) disable iff (!rst_n)
      tree_ok && mshr_pipe_free_count == tree_count)
  else $error("sfl_mshr_table: idle count tree differs from the entries");

  assert property (@(posedge clk) disable iff (!rst_n) mshr_any_free == (live != '1))
  else $error("sfl_mshr_table: any-free level differs from the idle entries");

  assert property (@(posedge clk) disable iff (!rst_n) live != '1 |-> !live[mshr_pipe_free_index])
  else $error("sfl_mshr_table: free index names a live entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_pipe_join_ok_p3 |-> check_entry.state == MSHR_PENDING && !check_entry.closed &&
      check_entry.addr == check_p3_q.addr && 32'(check_entry.targets) < MshrTargets)
  else $error("sfl_mshr_table: join offered to a full, claimed or closed entry");

  assert property (@(posedge clk) disable iff (!rst_n) mshr_pipe_join_ok_p3 == check_open_p3)
  else $error("sfl_mshr_table: registered join check differs from the check made in P3");

  assert property (@(posedge clk) disable iff (!rst_n)
      release_q.valid |-> table_fill_entries[release_q.index].state == MSHR_IDLE)
  else $error("sfl_mshr_table: released entry not idle");

  assert property (@(posedge clk) disable iff (!rst_n) head_fields_ok)
  else $error("sfl_mshr_table: head fields for F1 differ from the head entry of the cycle before");
`endif

endmodule
// verilator lint_on UNUSEDSIGNAL

bind sfl_mshr_table sfl_mshr_table_chk u_sfl_mshr_table_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pipe_mshr_check_p2   (pipe_mshr_check_p2),
    .mshr_pipe_join_ok_p3 (mshr_pipe_join_ok_p3),
    .join_check_ok        (join_check_q.ok),
    .join_check_index     (join_check_q.index),
    .pipe_mshr_cmd_p3     (pipe_mshr_cmd_p3),
    .mshr_pipe_free_index (mshr_pipe_free_index),
    .mshr_pipe_free_count (mshr_pipe_free_count),
    .mshr_any_free        (mshr_any_free),
    .fill_table_release_f5(fill_table_release_f5),
    .axi_table_head       (axi_table_head),
    .table_fill_head_f1   (table_fill_head_f1),
    .table_fill_entries   (entry_q)
);
