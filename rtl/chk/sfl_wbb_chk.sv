// Entry-lifetime and handshake assertions for sfl_wbb.

module sfl_wbb_chk
  import sfl_pkg::*;
(
    // Some fields of the port structs are not checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic                                 pipe_stall,
    input lookup_t                              pipe_wbb_lookup_p0,
    input tracker_lookup_t                      wbb_pipe_lookup_p1,
    input wbb_free_t                            wbb_pipe_free,
    input wb_alloc_t                            pipe_wbb_alloc_p3,
    input wb_data_t                             data_wbb_data_p6,
    input logic                                 wbb_axi_write_req_valid,
    input axi_write_req_t                       wbb_axi_write_req,
    input logic                                 axi_wbb_write_req_ready,
    input logic                                 axi_wbb_write_rsp_valid,
    input axi_write_rsp_t                       axi_wbb_write_rsp,
    input logic            [TrackerEntries-1:0] wbb_tracker_busy,
    input logic            [TrackerEntries-1:0] wbb_tracker_freed,
    input logic                                 wbb_any_free,

    // INTERNAL STATE
    input logic           [     WbEntries-1:0] wb_busy,
    input tracker_index_t [     WbEntries-1:0] wb_tracker,
    input line_addr_t     [TrackerEntries-1:0] tracker_addr,
    input lookup_t                             lookup_p1,
    input logic           [TrackerEntries-1:0] lookup_match,
    input logic                                send_valid,
    input wb_index_t                           send_wb_index,
    input logic                                send_launch,
    input wb_index_t                           send_head_wb_index,
    input logic                                write_p6_valid,
    input wb_index_t                           write_p6_wb_index
    /* verilator lint_on UNUSEDSIGNAL */
);

  function automatic int unsigned zeros_wb(logic [WbEntries-1:0] vector);
    int unsigned count;
    count = 0;
    for (int i = 0; i < WbEntries; i++) count += vector[i] ? 0 : 1;
    return count;
  endfunction

  function automatic int unsigned zeros_tracker(logic [TrackerEntries-1:0] vector);
    int unsigned count;
    count = 0;
    for (int j = 0; j < TrackerEntries; j++) count += vector[j] ? 0 : 1;
    return count;
  endfunction

  function automatic logic lowest_zero_wb(logic [WbEntries-1:0] vector, wb_index_t index);
    logic lower_busy;
    lower_busy = 1'b1;
    for (int i = 0; i < WbEntries; i++) begin
      if (i < int'(index)) lower_busy &= vector[i];
    end
    return lower_busy && !vector[index];
  endfunction

  function automatic logic lowest_zero_tracker(logic [TrackerEntries-1:0] vector,
                                               tracker_index_t index);
    logic lower_busy;
    lower_busy = 1'b1;
    for (int j = 0; j < TrackerEntries; j++) begin
      if (j < int'(index)) lower_busy &= vector[j];
    end
    return lower_busy && !vector[index];
  endfunction

  // SHADOW STATE
  // Data taken at P6 and data in the RAM per write-back entry, and AW plus W done per tracker
  // entry. The line, strobe and poison taken at P6 are kept to check the W beat.
  logic [WbEntries-1:0] wb_filled;
  logic [WbEntries-1:0] wb_written;
  logic [TrackerEntries-1:0] tracker_issued;
  line_data_t [WbEntries-1:0] wb_data;
  byte_en_t [WbEntries-1:0] wb_strobe;
  poison_t [WbEntries-1:0] wb_poison;
  logic send_done;

  assign send_done = wbb_axi_write_req_valid && axi_wbb_write_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_filled      <= '0;
      wb_written     <= '0;
      tracker_issued <= '0;
    end else begin
      if (data_wbb_data_p6.valid) wb_filled[data_wbb_data_p6.wb_index] <= 1'b1;
      if (write_p6_valid) wb_written[write_p6_wb_index] <= 1'b1;
      if (send_done) begin
        wb_filled[send_wb_index] <= 1'b0;
        wb_written[send_wb_index] <= 1'b0;
        tracker_issued[wbb_axi_write_req.tag] <= 1'b1;
      end
      if (axi_wbb_write_rsp_valid) tracker_issued[axi_wbb_write_rsp.tag] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (data_wbb_data_p6.valid) begin
      wb_data[data_wbb_data_p6.wb_index]   <= data_wbb_data_p6.data;
      wb_strobe[data_wbb_data_p6.wb_index] <= data_wbb_data_p6.byte_en;
      wb_poison[data_wbb_data_p6.wb_index] <= data_wbb_data_p6.poison;
    end
  end

  logic alloc_line_live;

  always_comb begin
    alloc_line_live = 1'b0;
    for (int j = 0; j < TrackerEntries; j++) begin
      alloc_line_live |= wbb_tracker_busy[j] && tracker_addr[j] == pipe_wbb_alloc_p3.addr;
    end
  end

  // ALLOCATION AT P3
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_wbb_alloc_p3.valid |-> wbb_pipe_free.wb_free != '0 && wbb_pipe_free.tracker_free != '0)
  else $error("sfl_wbb: allocation without a free entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_wbb_alloc_p3.valid |-> pipe_wbb_alloc_p3.wb_index == wbb_pipe_free.wb_index &&
      pipe_wbb_alloc_p3.tracker == wbb_pipe_free.tracker_index)
  else $error("sfl_wbb: allocation not at the offered indices");

  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_wbb_alloc_p3.valid |-> !wb_busy[pipe_wbb_alloc_p3.wb_index] &&
      !wbb_tracker_busy[pipe_wbb_alloc_p3.tracker])
  else $error("sfl_wbb: allocation of a busy entry");

  assert property (@(posedge clk) disable iff (!rst_n) pipe_wbb_alloc_p3.valid |-> !alloc_line_live)
  else $error("sfl_wbb: second write of a line while the first waits for B");

  // DATA AT P6
  assert property (@(posedge clk) disable iff (!rst_n)
      data_wbb_data_p6.valid |-> wb_busy[data_wbb_data_p6.wb_index] &&
      !wb_filled[data_wbb_data_p6.wb_index])
  else $error("sfl_wbb: data for an entry not waiting for data");

  // RAM WRITE AT P6
  assert property (@(posedge clk) disable iff (!rst_n)
      data_wbb_data_p6.valid |-> write_p6_valid &&
      write_p6_wb_index == data_wbb_data_p6.wb_index)
  else $error("sfl_wbb: P6 data not written to the RAM in its cycle");

  assert property (@(posedge clk) disable iff (!rst_n) write_p6_valid |-> data_wbb_data_p6.valid)
  else $error("sfl_wbb: RAM write without P6 data");

  assert property (@(posedge clk) disable iff (!rst_n)
      write_p6_valid |-> wb_busy[write_p6_wb_index] && !wb_written[write_p6_wb_index])
  else $error("sfl_wbb: RAM write for an entry not waiting for it");

  // The W beat reads the RAM only after the write of its entry, never in the same cycle.
  assert property (@(posedge clk) disable iff (!rst_n)
      send_launch |-> wb_written[send_head_wb_index] &&
      !(write_p6_valid && write_p6_wb_index == send_head_wb_index))
  else $error("sfl_wbb: W beat read of an entry before its data reached the RAM");

  // SEND
  assert property (@(posedge clk) disable iff (!rst_n)
      wbb_axi_write_req_valid && !axi_wbb_write_req_ready |=>
      wbb_axi_write_req_valid && $stable(
      wbb_axi_write_req
  ))
  else $error("sfl_wbb: write request dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      send_valid |-> wb_busy[send_wb_index] && wb_filled[send_wb_index] &&
      wb_written[send_wb_index] && wb_tracker[send_wb_index] == wbb_axi_write_req.tag &&
      wbb_tracker_busy[wbb_axi_write_req.tag] && !tracker_issued[wbb_axi_write_req.tag] &&
      tracker_addr[wbb_axi_write_req.tag] == wbb_axi_write_req.addr)
  else $error("sfl_wbb: write request does not match its entries");

  assert property (@(posedge clk) disable iff (!rst_n)
      send_valid |-> wbb_axi_write_req.data == wb_data[send_wb_index] &&
      wbb_axi_write_req.strobe == wb_strobe[send_wb_index] &&
      wbb_axi_write_req.poison == wb_poison[send_wb_index])
  else $error("sfl_wbb: W beat does not carry the data taken at P6");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_wbb_write_rsp_valid |-> wbb_tracker_busy[axi_wbb_write_rsp.tag] &&
      tracker_issued[axi_wbb_write_rsp.tag])
  else $error("sfl_wbb: B return for a tracker entry not written");

  // ENTRY INVARIANTS
  assert property (@(posedge clk) disable iff (!rst_n) (wb_filled & ~wb_busy) == '0)
  else $error("sfl_wbb: data in a free entry");

  assert property (@(posedge clk) disable iff (!rst_n) (wb_written & ~wb_filled) == '0)
  else $error("sfl_wbb: RAM written for an entry without P6 data");

  assert property (@(posedge clk) disable iff (!rst_n) (tracker_issued & ~wbb_tracker_busy) == '0)
  else $error("sfl_wbb: issued tracker entry not live");

  for (genvar i = 0; i < WbEntries; i++) begin : g_wb
    assert property (@(posedge clk) disable iff (!rst_n)
        wb_busy[i] |-> wbb_tracker_busy[wb_tracker[i]] && !tracker_issued[wb_tracker[i]])
    else $error("sfl_wbb: write-back entry %0d without its tracker entry", i);
  end

  for (genvar j = 0; j < TrackerEntries; j++) begin : g_tracker
    assert property (@(posedge clk) disable iff (!rst_n)
        wbb_tracker_freed[j] |-> !wbb_tracker_busy[j])
    else $error("sfl_wbb: tracker entry %0d freed but live", j);

    assert property (@(posedge clk) disable iff (!rst_n) wbb_tracker_busy[j] && !$past(
        wbb_tracker_busy[j]
    ) |-> $past(
        pipe_wbb_alloc_p3.valid
    ))
    else $error("sfl_wbb: tracker entry %0d became live without an allocation", j);

    assert property (@(posedge clk) disable iff (!rst_n) !wbb_tracker_busy[j] && $past(
        wbb_tracker_busy[j]
    ) |-> wbb_tracker_freed[j])
    else $error("sfl_wbb: tracker entry %0d left without a freed pulse", j);
  end

  // FREE COUNTS
  assert property (@(posedge clk) disable iff (!rst_n) 32'(wbb_pipe_free.wb_free) == zeros_wb(
      wb_busy
  ) && 32'(wbb_pipe_free.tracker_free) == zeros_tracker(
      wbb_tracker_busy
  ))
  else $error("sfl_wbb: free count disagrees with the entries");

  assert property (@(posedge clk) disable iff (!rst_n)
      wbb_pipe_free.wb_free != '0 |-> lowest_zero_wb(
      wb_busy, wbb_pipe_free.wb_index
  ))
  else $error("sfl_wbb: offered write-back entry is not the lowest free");

  assert property (@(posedge clk) disable iff (!rst_n)
      wbb_pipe_free.tracker_free != '0 |->
      lowest_zero_tracker(
      wbb_tracker_busy, wbb_pipe_free.tracker_index
  ))
  else $error("sfl_wbb: offered tracker entry is not the lowest free");

  assert property (@(posedge clk) disable iff (!rst_n)
      wbb_any_free == (wbb_pipe_free.wb_free != '0 && wbb_pipe_free.tracker_free != '0))
  else $error("sfl_wbb: any-free level disagrees with the counts");

  wb_ready_t ready_expect;
  int        wb_count;
  int        tracker_count;

  assign wb_count = int'(wbb_pipe_free.wb_free);
  assign tracker_count = int'(wbb_pipe_free.tracker_free);

  always_comb begin
    ready_expect.any = wb_count >= 1 && tracker_count >= 1;
    ready_expect.reserve = wb_count >= 2 && tracker_count >= 2;
    ready_expect.keep = wb_count >= MaintWbKeep + 1 && tracker_count >= MaintTrackerKeep + 1;
    ready_expect.keep_reserve = wb_count >= MaintWbKeep + 2 &&
        tracker_count >= MaintTrackerKeep + 2;
  end

  assert property (@(posedge clk) disable iff (!rst_n) wbb_pipe_free.ready == ready_expect)
  else $error("sfl_wbb: ready flags disagree with the counts");

  // LOOKUP
  assert property (@(posedge clk) disable iff (!rst_n) !pipe_stall |=> lookup_p1 == $past(
      pipe_wbb_lookup_p0
  ))
  else $error("sfl_wbb: P1 lookup copy did not load");

  assert property (@(posedge clk) disable iff (!rst_n) pipe_stall |=> $stable(lookup_p1))
  else $error("sfl_wbb: P1 lookup copy moved in a stall");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lookup_match))
  else $error("sfl_wbb: line in two tracker entries");

  assert property (@(posedge clk) disable iff (!rst_n)
      wbb_pipe_lookup_p1.hit |-> lookup_p1.valid &&
      wbb_tracker_busy[wbb_pipe_lookup_p1.index] &&
      tracker_addr[wbb_pipe_lookup_p1.index] == lookup_p1.addr)
  else $error("sfl_wbb: lookup hit on a wrong entry");

endmodule

bind sfl_wbb sfl_wbb_chk u_sfl_wbb_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .pipe_stall             (pipe_stall),
    .pipe_wbb_lookup_p0     (pipe_wbb_lookup_p0),
    .wbb_pipe_lookup_p1     (wbb_pipe_lookup_p1),
    .wbb_pipe_free          (wbb_pipe_free),
    .pipe_wbb_alloc_p3      (pipe_wbb_alloc_p3),
    .data_wbb_data_p6       (data_wbb_data_p6),
    .wbb_axi_write_req_valid(wbb_axi_write_req_valid),
    .wbb_axi_write_req      (wbb_axi_write_req),
    .axi_wbb_write_req_ready(axi_wbb_write_req_ready),
    .axi_wbb_write_rsp_valid(axi_wbb_write_rsp_valid),
    .axi_wbb_write_rsp      (axi_wbb_write_rsp),
    .wbb_tracker_busy       (wbb_tracker_busy),
    .wbb_tracker_freed      (wbb_tracker_freed),
    .wbb_any_free           (wbb_any_free),
    .wb_busy                (wb_busy),
    .wb_tracker             (wb_tracker),
    .tracker_addr           (tracker_addr_q),
    .lookup_p1              (lookup_p1_q),
    .lookup_match           (lookup_match),
    .send_valid             (send_q.valid),
    .send_wb_index          (send_q.wb_index),
    .send_launch            (send_launch),
    .send_head_wb_index     (send_head.wb_index),
    .write_p6_valid         (fill),
    .write_p6_wb_index      (write_p6.wb_index)
);
