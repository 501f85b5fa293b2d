// End of a clean's drain in sfl_maint against the tracker entries it waits for.
module sfl_maint_drain_chk
  import sfl_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_walk,
    input logic                      in_drain,
    input logic                      in_idle,
    input logic                      busy,
    input logic [TrackerEntries-1:0] pending_q,
    input logic [TrackerEntries-1:0] wbb_tracker_busy,
    input logic [TrackerEntries-1:0] wbb_tracker_freed
);

  // AWAITED ENTRIES
  // Entries live in the last walk cycle, less those whose freed pulse has come since.
  logic [TrackerEntries-1:0] awaited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) awaited_q <= '0;
    else if (in_walk) awaited_q <= wbb_tracker_busy & ~wbb_tracker_freed;
    else awaited_q <= awaited_q & ~wbb_tracker_freed;
  end

`ifdef SFL_FORMAL
  typedef struct packed {
    logic valid;
    logic drain_done;  // in the drain with nothing left to wait for
    logic drain_wait;  // in the drain with an entry still awaited
  } past_t;

  past_t past_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_q <= '0;
    end else begin
      past_q.valid <= 1'b1;
      past_q.drain_done <= in_drain && awaited_q == '0;
      past_q.drain_wait <= in_drain && awaited_q != '0;
    end
  end

  always_comb if (rst_n) assert (!in_drain || pending_q == awaited_q);
  always_comb if (rst_n && past_q.valid) assert (!past_q.drain_done || (in_idle && !busy));
  always_comb if (rst_n && past_q.valid) assert (!past_q.drain_wait || in_drain);
`else
  assert property (@(posedge clk) disable iff (!rst_n) in_drain |-> pending_q == awaited_q)
  else $error("sfl_maint: drain waits for other tracker entries than the walk left live");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_drain && awaited_q == '0 |=> in_idle && !busy)
  else $error("sfl_maint: drain not finished a cycle after its last B");

  assert property (@(posedge clk) disable iff (!rst_n) in_drain && awaited_q != '0 |=> in_drain)
  else $error("sfl_maint: drain finished before its last B");
`endif

endmodule

bind sfl_maint sfl_maint_drain_chk u_sfl_maint_drain_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_walk          (cache_q.phase == PhaseWalk),
    .in_drain         (cache_q.phase == PhaseDrain),
    .in_idle          (cache_q.phase == PhaseIdle),
    .busy             (maint_status.busy),
    .pending_q        (pending_q),
    .wbb_tracker_busy (wbb_tracker_busy),
    .wbb_tracker_freed(wbb_tracker_freed)
);
