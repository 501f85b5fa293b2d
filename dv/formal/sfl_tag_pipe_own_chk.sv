// Line ownership at install and the starvation hold of sfl_tag_pipe.
// The checker watches whole stage records and reads only some fields.
// verilator lint_off UNUSEDSIGNAL
module sfl_tag_pipe_own_chk
  import sfl_pkg::*;
  import sfl_tag_pipe_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input stage_p1_t                  stage_p1,
    input stage_p2_t                  stage_p2,
    input stage_p3_t                  stage_p3,
    input logic                       commit_fire_p3,
    input tag_op_write_t              tag_write_p3,
    input way_mask_t                  way_valid_p3,
    input starve_hold_t               starve_state,
    input logic                       maint_busy,
    input req_outcome_t               pipe_ingress_outcome_p3,
    input mshr_cmd_t                  pipe_mshr_cmd_p3,
    input wb_alloc_t                  pipe_wbb_alloc_p3,
    input data_cmd_t                  pipe_data_cmd_p3,
    input logic          [MshrBits:0] mshr_pipe_free_count,
    input wbb_free_t                  wbb_pipe_free,
    input wake_t                      wake
);

  // INSTALL AT P3
  // A valid word written over a way that did not hold the same line valid.
  set_t       set_p3;
  logic       install_p3;
  line_addr_t install_line_p3;
  logic       fetch_p3;
  logic       write_through_p3;

  assign set_p3 = stage_p3.base.base.set;
  way_mask_t  same_line_p3;

  for (genvar w = 0; w < Ways; w++) begin : g_same
    assign same_line_p3[w] = way_valid_p3[w] &&
        stage_p3.base.word[w].tag == tag_write_p3.code.word.tag;
  end

  assign install_p3 = |tag_write_p3.way_onehot && tag_write_p3.code.word.valid &&
      !(|(tag_write_p3.way_onehot & same_line_p3));
  assign install_line_p3 = line_from_tag(tag_write_p3.code.word.tag, set_p3);
  assign fetch_p3 = pipe_mshr_cmd_p3.valid && pipe_mshr_cmd_p3.allocate;
  assign write_through_p3 = pipe_wbb_alloc_p3.valid && pipe_data_cmd_p3.write_through;

  // STARVATION HOLD
  logic                       mesh_p3;
  req_index_t                 entry_p3;
  logic                       mshr_holder_p3;
  logic                       wb_holder_p3;
  logic                       retry_any_mshr_p3;
  logic                       retry_any_wb_p3;
  logic       [     WbBits:0] wb_keep;
  logic       [TrackerBits:0] tracker_keep;

  assign mesh_p3 = stage_p3.base.base.op.valid && !stage_p3.base.base.op.is_maint;
  assign entry_p3 = stage_p3.base.base.op.entry;
  assign mshr_holder_p3 = mesh_p3 && entry_p3 == starve_state.mshr.entry;
  assign wb_holder_p3 = mesh_p3 && entry_p3 == starve_state.wb.entry;
  assign retry_any_mshr_p3 = pipe_ingress_outcome_p3.valid &&
      pipe_ingress_outcome_p3.outcome.retry &&
      pipe_ingress_outcome_p3.outcome.wait_kind == WAIT_ANY_MSHR;
  assign retry_any_wb_p3 = pipe_ingress_outcome_p3.valid &&
      pipe_ingress_outcome_p3.outcome.retry &&
      pipe_ingress_outcome_p3.outcome.wait_kind == WAIT_ANY_WB;
  assign wb_keep = maint_busy ? (WbBits + 1)'(MaintWbKeep) : '0;
  assign tracker_keep = maint_busy ? (TrackerBits + 1)'(MaintTrackerKeep) : '0;

  // An entry that retried for lack of a class in the cycle before is not in the hold yet. When
  // its ahead bit is set, it keeps one entry of the class from every op for a cycle.
  logic       retry_mshr_q;
  logic       retry_wb_q;
  req_index_t retry_entry_q;
  logic       kept_mshr;
  logic       kept_wb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_mshr_q  <= 1'b0;
      retry_wb_q    <= 1'b0;
      retry_entry_q <= '0;
    end else begin
      retry_mshr_q  <= retry_any_mshr_p3;
      retry_wb_q    <= retry_any_wb_p3;
      retry_entry_q <= pipe_ingress_outcome_p3.entry;
    end
  end

  assign kept_mshr = retry_mshr_q && starve_state.mshr.ahead[retry_entry_q];
  assign kept_wb = retry_wb_q && starve_state.wb.ahead[retry_entry_q];

`ifdef SFL_FORMAL
  // One line, fixed at the start and otherwise free, stands for every line. The vectors mark the
  // MSHRs and tracker entries that hold it, from the allocation by P3 to the cycle after the freed
  // pulse of the entry.

  // set and tag as P0 derived them from the op
  function automatic logic stage_consistent(stage_p1_t stage);
    line_addr_t addr;
    set_t       set;
    addr = stage.op.is_maint ? stage.op.maint.addr : stage.op.req.addr;
    set = (stage.op.is_maint && stage.op.maint.kind != MOP_ADDR) ? stage.op.maint.set :
        line_set(addr);
    return !stage.op.valid || (stage.set == set && stage.tag == line_tag(addr));
  endfunction

  way_mask_t match_odd_p2;
  way_mask_t match_odd_p3;

  for (genvar w = 0; w < Ways; w++) begin : g_match
    assign match_odd_p2[w] = stage_p2.match[w] &&
        !(stage_p2.checked[w] && !stage_p2.ue[w] && stage_p2.word[w].valid &&
          stage_p2.word[w].tag == stage_p2.base.tag);
    assign match_odd_p3[w] = stage_p3.base.match[w] &&
        !(stage_p3.base.checked[w] && !stage_p3.base.ue[w] && stage_p3.base.word[w].valid &&
          stage_p3.base.word[w].tag == stage_p3.base.base.tag);
  end

  // the P2 preparation rides with its stage record, so it is a function of that record
  commit_prep_t prep_expect_p3;

  sfl_tag_prepare u_prep_expect (
      .stage_p2         (stage_p3.base),
      .prepare_commit_p2(prep_expect_p3)
  );

  line_addr_t                      watch_q;
  logic       [         Mshrs-1:0] mshr_held_q;
  logic       [TrackerEntries-1:0] tracker_held_q;
  logic                            p1_watch;
  logic                            p2_watch;
  logic                            p3_watch;
  logic                            sets_distinct;

  always_ff @(posedge clk) watch_q <= watch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_held_q    <= '0;
      tracker_held_q <= '0;
    end else begin
      for (int i = 0; i < Mshrs; i++) begin
        if (fetch_p3 && pipe_mshr_cmd_p3.index == MshrBits'(i)) begin
          mshr_held_q[i] <= pipe_mshr_cmd_p3.addr == watch_q;
        end else if (wake.mshr_freed[i]) begin
          mshr_held_q[i] <= 1'b0;
        end
      end
      for (int j = 0; j < TrackerEntries; j++) begin
        if (pipe_wbb_alloc_p3.valid && pipe_wbb_alloc_p3.tracker == TrackerBits'(j)) begin
          tracker_held_q[j] <= pipe_wbb_alloc_p3.addr == watch_q;
        end else if (wake.tracker_freed[j]) begin
          tracker_held_q[j] <= 1'b0;
        end
      end
    end
  end

  // ops of the watched line that missed both CAMs at their P1 lookup
  assign p1_watch = stage_p1.op.valid && !stage_p1.op.is_maint && stage_p1.op.req.addr == watch_q;
  assign p2_watch = stage_p2.base.op.valid && !stage_p2.base.op.is_maint &&
      stage_p2.base.op.req.addr == watch_q;
  assign p3_watch = stage_p3.base.base.op.valid && !stage_p3.base.base.op.is_maint &&
      stage_p3.base.base.op.req.addr == watch_q;

  always_comb begin
    sets_distinct = 1'b1;
    if (stage_p1.op.valid && stage_p2.base.op.valid && stage_p1.set == stage_p2.base.set)
      sets_distinct = 1'b0;
    if (stage_p1.op.valid && stage_p3.base.base.op.valid && stage_p1.set == set_p3)
      sets_distinct = 1'b0;
    if (stage_p2.base.op.valid && stage_p3.base.base.op.valid && stage_p2.base.set == set_p3)
      sets_distinct = 1'b0;
  end

  // OWNERSHIP
  always_comb
    if (rst_n)
      assert (!(install_p3 && install_line_p3 == watch_q) ||
              (mshr_held_q == '0 && tracker_held_q == '0));
  always_comb
    if (rst_n)
      assert (!(fetch_p3 && pipe_mshr_cmd_p3.addr == watch_q) ||
              (mshr_held_q == '0 && tracker_held_q == '0));
  always_comb
    if (rst_n)
      assert (!(write_through_p3 && pipe_wbb_alloc_p3.addr == watch_q) ||
              (mshr_held_q == '0 && tracker_held_q == '0));

  // induction helpers: the interlock, the decoded request class, and a missed lookup stays true
  // until P3
  always_comb if (rst_n) assert (sets_distinct);
  always_comb if (rst_n) assert (!stage_p3.base.base.op.valid || stage_p3.prep == prep_expect_p3);
  always_comb if (rst_n) assert (stage_consistent(stage_p1));
  // a matching way is checked, free of uncorrectable errors, valid and holds the tag
  always_comb if (rst_n) assert (match_odd_p2 == '0 && match_odd_p3 == '0);
  always_comb if (rst_n) assert (stage_consistent(stage_p2.base));
  always_comb if (rst_n) assert (stage_consistent(stage_p3.base.base));
  always_comb
    if (rst_n)
      assert (stage_p1.kind == ((stage_p1.op.valid && !stage_p1.op.is_maint) ? decode_kind(
          stage_p1.op.req.opcode
      ) : '0));
  always_comb
    if (rst_n)
      assert (stage_p2.base.kind == ((stage_p2.base.op.valid && !stage_p2.base.op.is_maint) ?
                                     decode_kind(
          stage_p2.base.op.req.opcode
      ) : '0));
  always_comb
    if (rst_n)
      assert (stage_p3.base.base.kind ==
              ((stage_p3.base.base.op.valid && !stage_p3.base.base.op.is_maint) ?
               decode_kind(
          stage_p3.base.base.op.req.opcode
      ) : '0));
  always_comb
    if (rst_n)
      assert (!(p2_watch && !stage_p2.mshr.hit && !stage_p2.base.kind.unknown) ||
              mshr_held_q == '0);
  always_comb
    if (rst_n)
      assert (!(p2_watch && !stage_p2.tracker.hit && !stage_p2.base.kind.unknown) ||
              tracker_held_q == '0);
  always_comb
    if (rst_n)
      assert (!(p3_watch && !stage_p3.base.mshr.hit && !stage_p3.base.base.kind.unknown) ||
              mshr_held_q == '0);
  always_comb
    if (rst_n)
      assert (!(p3_watch && !stage_p3.base.tracker.hit && !stage_p3.base.base.kind.unknown) ||
              tracker_held_q == '0);

  // STARVATION HOLD
  always_comb
    if (rst_n)
      assert (!(fetch_p3 && ((starve_state.mshr.valid && !mshr_holder_p3) || kept_mshr)) ||
              mshr_pipe_free_count >= (MshrBits + 1)'(2));
  always_comb
    if (rst_n)
      assert (!(pipe_wbb_alloc_p3.valid && ((starve_state.wb.valid && !wb_holder_p3) || kept_wb))
              || (wbb_pipe_free.wb_free >= (WbBits + 1)'(2) &&
                  wbb_pipe_free.tracker_free >= (TrackerBits + 1)'(2)));
  always_comb
    if (rst_n)
      assert (!(retry_any_mshr_p3 && starve_state.mshr.valid && mshr_holder_p3 && !kept_mshr) ||
              mshr_pipe_free_count == '0);
  always_comb
    if (rst_n)
      assert (!(retry_any_wb_p3 && starve_state.wb.valid && wb_holder_p3 && !kept_wb) ||
              wbb_pipe_free.wb_free <= wb_keep || wbb_pipe_free.tracker_free <= tracker_keep);
  always_comb
    if (rst_n)
      assert (!(retry_any_mshr_p3 && kept_mshr) || mshr_pipe_free_count <= (MshrBits + 1)'(1));
  always_comb
    if (rst_n)
      assert (!(retry_any_wb_p3 && kept_wb) || wbb_pipe_free.wb_free <= wb_keep + 1'b1 ||
              wbb_pipe_free.tracker_free <= tracker_keep + 1'b1);
`else
  // Every line at once: the MSHRs and tracker entries by index, from allocation to the cycle
  // after the freed pulse.
  logic       [         Mshrs-1:0] mshr_live_q;
  line_addr_t [         Mshrs-1:0] mshr_line_q;
  logic       [TrackerEntries-1:0] tracker_live_q;
  line_addr_t [TrackerEntries-1:0] tracker_line_q;
  logic       [         Mshrs-1:0] mshr_holds_install;
  logic       [         Mshrs-1:0] mshr_holds_fetch;
  logic       [         Mshrs-1:0] mshr_holds_through;
  logic       [TrackerEntries-1:0] tracker_holds_install;
  logic       [TrackerEntries-1:0] tracker_holds_fetch;
  logic       [TrackerEntries-1:0] tracker_holds_through;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_live_q    <= '0;
      tracker_live_q <= '0;
    end else begin
      for (int i = 0; i < Mshrs; i++) begin
        if (fetch_p3 && pipe_mshr_cmd_p3.index == MshrBits'(i)) mshr_live_q[i] <= 1'b1;
        else if (wake.mshr_freed[i]) mshr_live_q[i] <= 1'b0;
      end
      for (int j = 0; j < TrackerEntries; j++) begin
        if (pipe_wbb_alloc_p3.valid && pipe_wbb_alloc_p3.tracker == TrackerBits'(j)) begin
          tracker_live_q[j] <= 1'b1;
        end else if (wake.tracker_freed[j]) begin
          tracker_live_q[j] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_p3) mshr_line_q[pipe_mshr_cmd_p3.index] <= pipe_mshr_cmd_p3.addr;
    if (pipe_wbb_alloc_p3.valid)
      tracker_line_q[pipe_wbb_alloc_p3.tracker] <= pipe_wbb_alloc_p3.addr;
  end

  for (genvar i = 0; i < Mshrs; i++) begin : g_mshr
    assign mshr_holds_install[i] = mshr_live_q[i] && mshr_line_q[i] == install_line_p3;
    assign mshr_holds_fetch[i]   = mshr_live_q[i] && mshr_line_q[i] == pipe_mshr_cmd_p3.addr;
    assign mshr_holds_through[i] = mshr_live_q[i] && mshr_line_q[i] == pipe_wbb_alloc_p3.addr;
  end

  for (genvar j = 0; j < TrackerEntries; j++) begin : g_tracker
    assign tracker_holds_install[j] = tracker_live_q[j] && tracker_line_q[j] == install_line_p3;
    assign tracker_holds_fetch[j] = tracker_live_q[j] && tracker_line_q[j] == pipe_mshr_cmd_p3.addr;
    assign tracker_holds_through[j] = tracker_live_q[j] &&
        tracker_line_q[j] == pipe_wbb_alloc_p3.addr;
  end

  // OWNERSHIP
  assert property (@(posedge clk) disable iff (!rst_n)
      install_p3 |-> mshr_holds_install == '0 && tracker_holds_install == '0)
  else $error("sfl_tag_pipe: line installed while an MSHR or tracker entry holds it");

  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_p3 |-> mshr_holds_fetch == '0 && tracker_holds_fetch == '0)
  else $error("sfl_tag_pipe: MSHR allocated for a line an MSHR or tracker entry holds");

  assert property (@(posedge clk) disable iff (!rst_n)
      write_through_p3 |-> mshr_holds_through == '0 && tracker_holds_through == '0)
  else $error("sfl_tag_pipe: write-through of a line an MSHR or tracker entry holds");

  // STARVATION HOLD
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_p3 && ((starve_state.mshr.valid && !mshr_holder_p3) || kept_mshr) |->
      mshr_pipe_free_count >= (MshrBits + 1)'(2))
  else $error("sfl_tag_pipe: last free MSHR taken past the held or retried entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_wbb_alloc_p3.valid && ((starve_state.wb.valid && !wb_holder_p3) || kept_wb) |->
      wbb_pipe_free.wb_free >= (WbBits + 1)'(2) &&
      wbb_pipe_free.tracker_free >= (TrackerBits + 1)'(2))
  else $error("sfl_tag_pipe: last free write-back entry taken past the held or retried entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      retry_any_mshr_p3 && starve_state.mshr.valid && mshr_holder_p3 && !kept_mshr |->
      mshr_pipe_free_count == '0)
  else $error("sfl_tag_pipe: held entry retried with an MSHR free");

  assert property (@(posedge clk) disable iff (!rst_n)
      retry_any_wb_p3 && starve_state.wb.valid && wb_holder_p3 && !kept_wb |->
      wbb_pipe_free.wb_free <= wb_keep || wbb_pipe_free.tracker_free <= tracker_keep)
  else $error("sfl_tag_pipe: held entry retried with a write-back entry free");

  assert property (@(posedge clk) disable iff (!rst_n)
      retry_any_mshr_p3 && kept_mshr |-> mshr_pipe_free_count <= (MshrBits + 1)'(1))
  else $error("sfl_tag_pipe: entry retried with two MSHRs free past a retried entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      retry_any_wb_p3 && kept_wb |->
      wbb_pipe_free.wb_free <= wb_keep + 1'b1 || wbb_pipe_free.tracker_free <= tracker_keep + 1'b1)
  else $error("sfl_tag_pipe: entry retried with two write-back entries free past a retried entry");
`endif

endmodule
// verilator lint_on UNUSEDSIGNAL

bind sfl_tag_pipe sfl_tag_pipe_own_chk u_sfl_tag_pipe_own_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .stage_p1               (stage_p1_q),
    .stage_p2               (stage_p2_q),
    .stage_p3               (stage_p3_q),
    .commit_fire_p3         (commit_fire_p3),
    .tag_write_p3           (tag_write_p3),
    .way_valid_p3           (way_valid_p3),
    .starve_state           (ingress_pipe_starve),
    .maint_busy             (maint_status.busy),
    .pipe_ingress_outcome_p3(pipe_ingress_outcome_p3),
    .pipe_mshr_cmd_p3       (pipe_mshr_cmd_p3),
    .pipe_wbb_alloc_p3      (pipe_wbb_alloc_p3),
    .pipe_data_cmd_p3       (pipe_data_cmd_p3),
    .mshr_pipe_free_count   (mshr_pipe_free_count),
    .wbb_pipe_free          (wbb_pipe_free),
    .wake                   (wake)
);
