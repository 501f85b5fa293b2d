// Entry lifetime of sfl_wbb: allocation of free entries only, one send per entry, B frees its entry.
// The checker watches whole port structs and reads only some fields.
// verilator lint_off UNUSEDSIGNAL
module sfl_wbb_life_chk
  import sfl_pkg::*;
#(
    localparam int unsigned SendBits = WbBits + TrackerBits
) (
    input logic                                clk,
    input logic                                rst_n,
    input wbb_free_t                           wbb_pipe_free,
    input wb_alloc_t                           pipe_wbb_alloc_p3,
    input logic                                write_p6_valid,
    input wb_index_t                           write_p6_wb_index,
    input logic                                wbb_axi_write_req_valid,
    input axi_write_req_t                      wbb_axi_write_req,
    input logic                                axi_wbb_write_req_ready,
    input logic                                axi_wbb_write_rsp_valid,
    input axi_write_rsp_t                      axi_wbb_write_rsp,
    input logic           [TrackerEntries-1:0] wbb_tracker_busy,
    input logic           [TrackerEntries-1:0] wbb_tracker_freed,
    input logic           [     WbEntries-1:0] wb_busy,
    input tracker_index_t [     WbEntries-1:0] wb_tracker,
    input wb_index_t                           send_wb_index,
    input logic                                send_launch,
    input wb_index_t                           queue_head,
    input wb_index_t                           queue_tail,
    input logic           [        WbBits:0]   queue_count,
    input logic           [     WbEntries-1:0][SendBits-1:0] queue_entries
);

  typedef logic [WbEntries-1:0] wb_vector_t;
  typedef logic [TrackerEntries-1:0] tracker_vector_t;

  typedef struct packed {
    wb_index_t      wb_index;
    tracker_index_t tracker;
  } queue_ref_t;

  typedef struct packed {
    wb_vector_t      filled;  // data in the RAM, AW and W not yet done
    tracker_vector_t live;    // reserved, B not yet seen
    tracker_vector_t sent;    // AW and W done, B not yet seen
    tracker_vector_t freed;   // B seen last cycle
  } shadow_t;

  shadow_t                         shadow_q;
  shadow_t                         shadow_d;
  logic                            shadow_en;
  logic                            send_done;
  wb_vector_t                      fill_onehot;
  wb_vector_t                      send_wb_onehot;
  wb_vector_t                      wb_alloc_onehot;
  wb_vector_t                      launch_onehot;
  wb_vector_t                      slot_onehot;
  wb_vector_t                      queued;
  logic                            queue_full;
  tracker_vector_t                 alloc_onehot;
  tracker_vector_t                 send_onehot;
  tracker_vector_t                 b_onehot;
  logic            [     WbBits:0] wb_zeros;
  logic            [TrackerBits:0] tracker_zeros;
  logic            [     WbBits:0] queued_count;
  logic            [     WbBits:0] wb_tree_count;
  logic            [TrackerBits:0] tracker_tree_count;
  logic            [     WbBits:0] queued_tree_count;
  logic                            wb_tree_ok;
  logic                            tracker_tree_ok;
  logic                            queued_tree_ok;
  logic                            send_ok;
  queue_ref_t                      head_ref;

  assign send_done = wbb_axi_write_req_valid && axi_wbb_write_req_ready;
  assign head_ref  = queue_ref_t'(queue_entries[queue_head]);

  always_comb begin
    fill_onehot = '0;
    send_wb_onehot = '0;
    wb_alloc_onehot = '0;
    launch_onehot = '0;
    slot_onehot = '0;
    alloc_onehot = '0;
    send_onehot = '0;
    b_onehot = '0;
    fill_onehot[write_p6_wb_index] = write_p6_valid;
    send_wb_onehot[send_wb_index] = send_done;
    wb_alloc_onehot[pipe_wbb_alloc_p3.wb_index] = pipe_wbb_alloc_p3.valid;
    launch_onehot[head_ref.wb_index] = send_launch;
    slot_onehot[send_wb_index] = wbb_axi_write_req_valid;
    alloc_onehot[pipe_wbb_alloc_p3.tracker] = pipe_wbb_alloc_p3.valid;
    send_onehot[wbb_axi_write_req.tag] = send_done;
    b_onehot[axi_wbb_write_rsp.tag] = axi_wbb_write_rsp_valid;
  end

  // SHADOW ENTRIES
  always_comb begin
    shadow_d.filled = (shadow_q.filled | fill_onehot) & ~send_wb_onehot;
    shadow_d.live   = (shadow_q.live | alloc_onehot) & ~b_onehot;
    shadow_d.sent   = (shadow_q.sent | send_onehot) & ~b_onehot;
    shadow_d.freed  = b_onehot;
  end

  assign shadow_en = write_p6_valid || send_done || pipe_wbb_alloc_p3.valid ||
      axi_wbb_write_rsp_valid || shadow_q.freed != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shadow_q <= '0;
    else if (shadow_en) shadow_q <= shadow_d;
  end

  // QUEUE SLOTS AND TRACKER OWNERS
  // Each filled entry records the send queue slot its data took, and each tracker entry the
  // write-back entry it was reserved with, so the queue and the tracker map back one to one.
  wb_index_t [TrackerEntries-1:0] owner_q;
  wb_index_t [     WbEntries-1:0] queue_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q      <= '0;
      queue_slot_q <= '0;
    end else begin
      if (pipe_wbb_alloc_p3.valid) owner_q[pipe_wbb_alloc_p3.tracker] <= pipe_wbb_alloc_p3.wb_index;
      if (write_p6_valid) queue_slot_q[write_p6_wb_index] <= queue_tail;
    end
  end

  assign queued = shadow_q.filled & ~slot_onehot;
  assign queue_full = queue_count == (WbBits + 1)'(WbEntries);

  // READY FLAGS
  wb_ready_t ready_expect;

  always_comb begin
    ready_expect.any = wbb_pipe_free.wb_free >= (WbBits + 1)'(1) &&
        wbb_pipe_free.tracker_free >= (TrackerBits + 1)'(1);
    ready_expect.reserve = wbb_pipe_free.wb_free >= (WbBits + 1)'(2) &&
        wbb_pipe_free.tracker_free >= (TrackerBits + 1)'(2);
    ready_expect.keep = wbb_pipe_free.wb_free >= (WbBits + 1)'(MaintWbKeep + 1) &&
        wbb_pipe_free.tracker_free >= (TrackerBits + 1)'(MaintTrackerKeep + 1);
    ready_expect.keep_reserve = wbb_pipe_free.wb_free >= (WbBits + 1)'(MaintWbKeep + 2) &&
        wbb_pipe_free.tracker_free >= (TrackerBits + 1)'(MaintTrackerKeep + 2);
  end

  // COUNT TREES
  sfl_count_tree #(
      .N        (WbEntries),
      .RESET_SET(1'b1)
  ) u_wb_idle_tree (
      .clk     (clk),
      .rst_n   (rst_n),
      .leaves  (~wb_busy),
      .rise    (send_wb_onehot),
      .fall    (wb_alloc_onehot),
      .count   (wb_tree_count),
      .sum     (wb_zeros),
      .nodes_ok(wb_tree_ok)
  );

  sfl_count_tree #(
      .N        (TrackerEntries),
      .RESET_SET(1'b1)
  ) u_tracker_idle_tree (
      .clk     (clk),
      .rst_n   (rst_n),
      .leaves  (~wbb_tracker_busy),
      .rise    (b_onehot),
      .fall    (alloc_onehot),
      .count   (tracker_tree_count),
      .sum     (tracker_zeros),
      .nodes_ok(tracker_tree_ok)
  );

  sfl_count_tree #(
      .N        (WbEntries),
      .RESET_SET(1'b0)
  ) u_queued_tree (
      .clk     (clk),
      .rst_n   (rst_n),
      .leaves  (queued),
      .rise    (fill_onehot),
      .fall    (launch_onehot),
      .count   (queued_tree_count),
      .sum     (queued_count),
      .nodes_ok(queued_tree_ok)
  );

  // ENTRY INVARIANTS
  // A filled entry is busy, and a queued one sits in the queue window at its recorded slot. Every
  // slot of the window holds a queued entry that recorded it. A busy entry owns a live tracker
  // entry that has not been sent and names it back.
  wb_vector_t entry_queue_ok;
  wb_vector_t entry_owner_ok;
  wb_vector_t slot_ok;
  logic       send_entry_ok;
  logic       send_tracker_ok;

  always_comb begin
    for (int i = 0; i < WbEntries; i++) begin
      queue_ref_t slot_ref;
      wb_index_t  offset;
      slot_ref = queue_ref_t'(queue_entries[queue_slot_q[i]]);
      offset = queue_slot_q[i] - queue_head;
      entry_queue_ok[i] = (!shadow_q.filled[i] || wb_busy[i]) &&
          (!queued[i] || ((WbBits + 1)'(offset) < queue_count &&
                          slot_ref.wb_index == wb_index_t'(i) && slot_ref.tracker == wb_tracker[i]));
      entry_owner_ok[i] = !wb_busy[i] ||
          (shadow_q.live[wb_tracker[i]] && !shadow_q.sent[wb_tracker[i]] &&
           owner_q[wb_tracker[i]] == wb_index_t'(i));
    end
    for (int s = 0; s < WbEntries; s++) begin
      queue_ref_t slot_ref;
      wb_index_t  offset;
      slot_ref = queue_ref_t'(queue_entries[s]);
      offset = wb_index_t'(s) - queue_head;
      slot_ok[s] = (WbBits + 1)'(offset) >= queue_count ||
          (queued[slot_ref.wb_index] && queue_slot_q[slot_ref.wb_index] == wb_index_t'(s));
    end
  end

  // A request leaves only for a filled entry, under its own tracker entry, once.
  assign send_entry_ok = wb_busy[send_wb_index] && shadow_q.filled[send_wb_index] &&
      wb_tracker[send_wb_index] == wbb_axi_write_req.tag;
  assign send_tracker_ok = shadow_q.live[wbb_axi_write_req.tag] &&
      !shadow_q.sent[wbb_axi_write_req.tag];
  assign send_ok = send_entry_ok && send_tracker_ok;

`ifdef SFL_FORMAL
  // The proof runs as six tasks, each a 1-induction. The offer, queue, entries and slots tasks each
  // assume the rules of the other three in the previous cycle only, which keeps the argument an
  // induction over time. The tracker task assumes their rules, and the count task those of all
  // five. Every task but the count task allocates while an entry of each kind is idle, which the
  // count task shows to be the same as both free counts being non-zero. Counts and busy bits are
  // registers, so an allocation cannot change whether they agree in its own cycle. The count task
  // also shows each ready flag to be the compare of both counts against its floor.
  logic offer_ok;
  logic queue_ok;
  logic entries_ok;
  logic slots_ok;
  logic earlier_ok;
  logic earlier_ok_q;

  assign offer_ok = (!pipe_wbb_alloc_p3.valid || !wb_busy[pipe_wbb_alloc_p3.wb_index]) &&
      (wb_busy == '1 || !wb_busy[wbb_pipe_free.wb_index]);
  assign queue_ok = queued_tree_ok && queue_count == queued_tree_count &&
      queue_count == queued_count && queue_tail == queue_head + wb_index_t'(queue_count) &&
      (!queue_full || queued == '1);
  assign entries_ok = (!wbb_axi_write_req_valid || send_entry_ok) && entry_queue_ok == '1;
  assign slots_ok = slot_ok == '1;

`ifdef SFL_FORMAL_OFFER
  assign earlier_ok = queue_ok && entries_ok && slots_ok;
`elsif SFL_FORMAL_QUEUE
  assign earlier_ok = offer_ok && entries_ok && slots_ok;
`elsif SFL_FORMAL_ENTRIES
  assign earlier_ok = offer_ok && queue_ok && slots_ok;
`else
  assign earlier_ok = offer_ok && queue_ok && entries_ok;
`endif

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) earlier_ok_q <= 1'b1;
    else earlier_ok_q <= earlier_ok;
  end

`ifdef SFL_FORMAL_OFFER
  always_comb if (rst_n) assume (earlier_ok_q);
  always_comb if (rst_n) assert (!pipe_wbb_alloc_p3.valid || !wb_busy[pipe_wbb_alloc_p3.wb_index]);
  always_comb if (rst_n) assert (wb_busy == '1 || !wb_busy[wbb_pipe_free.wb_index]);
`elsif SFL_FORMAL_QUEUE
  always_comb if (rst_n) assume (earlier_ok_q);
  always_comb if (rst_n) assert (queued_tree_ok && queue_count == queued_tree_count);
  always_comb if (rst_n) assert (queue_count == queued_count);
  always_comb if (rst_n) assert (queue_tail == queue_head + wb_index_t'(queue_count));
  always_comb if (rst_n) assert (!queue_full || queued == '1);
`elsif SFL_FORMAL_ENTRIES
  always_comb if (rst_n) assume (earlier_ok_q);
  always_comb if (rst_n) assert (!wbb_axi_write_req_valid || send_entry_ok);
  always_comb if (rst_n) assert (entry_queue_ok == '1);
`elsif SFL_FORMAL_TRACKER
  always_comb
    if (rst_n) assert (!pipe_wbb_alloc_p3.valid || !wbb_tracker_busy[pipe_wbb_alloc_p3.tracker]);
  always_comb if (rst_n) assert (wbb_tracker_busy == shadow_q.live);
  always_comb if (rst_n) assert (wbb_tracker_freed == shadow_q.freed);
  always_comb if (rst_n) assert (!wbb_axi_write_req_valid || send_tracker_ok);
  always_comb
    if (rst_n) assert (wbb_tracker_busy == '1 || !wbb_tracker_busy[wbb_pipe_free.tracker_index]);
  always_comb if (rst_n) assert ((shadow_q.sent & ~shadow_q.live) == '0);
  always_comb if (rst_n) assert (entry_owner_ok == '1);
  always_comb if (rst_n) assume (offer_ok && queue_ok && entries_ok && slots_ok);
`elsif SFL_FORMAL_COUNT
  always_comb if (rst_n) assert (wbb_pipe_free.wb_free == wb_zeros);
  always_comb if (rst_n) assert (wbb_pipe_free.tracker_free == tracker_zeros);
  always_comb if (rst_n) assert (wb_tree_ok && wbb_pipe_free.wb_free == wb_tree_count);
  always_comb if (rst_n) assert (tracker_tree_ok && wbb_pipe_free.tracker_free == tracker_tree_count);
  always_comb if (rst_n) assert (wbb_pipe_free.ready == ready_expect);
  always_comb if (rst_n) assume (offer_ok && queue_ok && entries_ok && slots_ok);
  always_comb
    if (rst_n) assume (!pipe_wbb_alloc_p3.valid || !wbb_tracker_busy[pipe_wbb_alloc_p3.tracker]);
  always_comb if (rst_n) assume ((shadow_q.sent & ~shadow_q.live) == '0);
  always_comb if (rst_n) assume (wbb_tracker_busy == shadow_q.live);
`else
  always_comb if (rst_n) assume (earlier_ok_q);
  always_comb if (rst_n) assert (slot_ok == '1);
`endif
`else
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_wbb_alloc_p3.valid |-> !wb_busy[pipe_wbb_alloc_p3.wb_index] &&
      !wbb_tracker_busy[pipe_wbb_alloc_p3.tracker])
  else $error("sfl_wbb: entry allocated twice while live");

  assert property (@(posedge clk) disable iff (!rst_n)
      wbb_pipe_free.wb_free == wb_zeros && wbb_pipe_free.tracker_free == tracker_zeros)
  else $error("sfl_wbb: free counts differ from the entries");

  assert property (@(posedge clk) disable iff (!rst_n)
      wbb_tracker_busy == shadow_q.live && wbb_tracker_freed == shadow_q.freed)
  else $error("sfl_wbb: B did not free exactly its tracker entry");

  assert property (@(posedge clk) disable iff (!rst_n) wbb_axi_write_req_valid |-> send_ok)
  else $error("sfl_wbb: write request without data, under another tracker entry or repeated");

  assert property (@(posedge clk) disable iff (!rst_n)
      wb_tree_ok && tracker_tree_ok && queued_tree_ok &&
      wbb_pipe_free.wb_free == wb_tree_count && wbb_pipe_free.tracker_free == tracker_tree_count &&
      queue_count == queued_tree_count && queue_count == queued_count)
  else $error("sfl_wbb: count trees differ from the entries or the send queue");

  assert property (@(posedge clk) disable iff (!rst_n)
      queue_tail == queue_head + wb_index_t'(queue_count) && (!queue_full || queued == '1))
  else $error("sfl_wbb: send queue tail or count differs from the queued entries");

  assert property (@(posedge clk) disable iff (!rst_n)
      (wb_busy == '1 || !wb_busy[wbb_pipe_free.wb_index]) &&
      (wbb_tracker_busy == '1 || !wbb_tracker_busy[wbb_pipe_free.tracker_index]))
  else $error("sfl_wbb: offered entry is busy while another is free");

  assert property (@(posedge clk) disable iff (!rst_n) (shadow_q.sent & ~shadow_q.live) == '0)
  else $error("sfl_wbb: tracker entry sent after its B");

  assert property (@(posedge clk) disable iff (!rst_n) entry_queue_ok == '1 && entry_owner_ok == '1)
  else $error("sfl_wbb: entry without its own tracker entry or queue slot");

  assert property (@(posedge clk) disable iff (!rst_n) slot_ok == '1)
  else $error("sfl_wbb: send queue slot holds an entry that is not queued there");
`endif

endmodule
// verilator lint_on UNUSEDSIGNAL

bind sfl_wbb sfl_wbb_life_chk u_sfl_wbb_life_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .wbb_pipe_free          (wbb_pipe_free),
    .pipe_wbb_alloc_p3      (pipe_wbb_alloc_p3),
    .write_p6_valid         (fill),
    .write_p6_wb_index      (write_p6.wb_index),
    .wbb_axi_write_req_valid(wbb_axi_write_req_valid),
    .wbb_axi_write_req      (wbb_axi_write_req),
    .axi_wbb_write_req_ready(axi_wbb_write_req_ready),
    .axi_wbb_write_rsp_valid(axi_wbb_write_rsp_valid),
    .axi_wbb_write_rsp      (axi_wbb_write_rsp),
    .wbb_tracker_busy       (wbb_tracker_busy),
    .wbb_tracker_freed      (wbb_tracker_freed),
    .wb_busy                (wb_busy),
    .wb_tracker             (wb_tracker),
    .send_wb_index          (send_q.wb_index),
    .send_launch            (send_launch),
    .queue_head             (u_send_queue.state_q.head),
    .queue_tail             (u_send_queue.state_q.tail),
    .queue_count            (send_queue_count),
    .queue_entries          (u_send_queue.entry_q)
);
