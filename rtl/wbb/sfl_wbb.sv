// Write-back buffer and write tracker.

module sfl_wbb
  import sfl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TAG PIPELINE
    input  logic            pipe_stall,
    input  lookup_t         pipe_wbb_lookup_p0,
    output tracker_lookup_t wbb_pipe_lookup_p1,
    output wbb_free_t       wbb_pipe_free,
    input  wb_alloc_t       pipe_wbb_alloc_p3,

    // DATA PATH
    input wb_data_t data_wbb_data_p6,

    // AXI MASTER
    output logic           wbb_axi_write_req_valid,
    output axi_write_req_t wbb_axi_write_req,
    input  logic           axi_wbb_write_req_ready,
    input  logic           axi_wbb_write_rsp_valid,
    input  axi_write_rsp_t axi_wbb_write_rsp,

    // TRACKER STATUS
    output logic [TrackerEntries-1:0] wbb_tracker_busy,
    output logic [TrackerEntries-1:0] wbb_tracker_freed,
    output logic [TrackerEntries-1:0] wbb_tracker_error,
    output logic                      wbb_any_free
);

  localparam int unsigned WbDataBits = LineBits + LineBytes + Granules;
  localparam int unsigned SendBits = WbBits + TrackerBits;
  localparam int unsigned SendCountBits = $clog2(WbEntries + 1);

  typedef logic [WbEntries-1:0] wb_vector_t;
  typedef logic [TrackerEntries-1:0] tracker_vector_t;

  typedef struct packed {
    logic           busy;     // reserved at P3, until AW and W are done
    tracker_index_t tracker;
  } wb_entry_t;

  typedef struct packed {
    tracker_vector_t live;   // reserved at P3, until B
    tracker_vector_t freed;  // one-cycle pulse after B
    tracker_vector_t error;  // with freed, the B response was an error
  } tracker_state_t;

  typedef struct packed {
    wb_index_t      wb_index;
    tracker_index_t tracker;
  } send_ref_t;

  typedef struct packed {
    logic           valid;
    wb_index_t      wb_index;
    tracker_index_t tracker;
    line_addr_t     addr;
  } send_slot_t;

  typedef struct packed {
    line_data_t data;
    byte_en_t   strobe;
    poison_t    poison;
  } wb_word_t;

  typedef struct packed {
    wb_index_t wb_index;
    wb_word_t  word;
  } wb_write_t;

  localparam wbb_free_t FreeReset = '{
      ready: '1,
      wb_free: (WbBits + 1)'(WbEntries),
      tracker_free: (TrackerBits + 1)'(TrackerEntries),
      wb_index: '0,
      tracker_index: '0
  };

  function automatic wb_index_t lowest_wb(wb_vector_t free);
    wb_index_t index;
    index = '0;
    for (int i = WbEntries - 1; i >= 0; i--) begin
      if (free[i]) index = wb_index_t'(i);
    end
    return index;
  endfunction

  function automatic wb_ready_t ready_of(logic [WbBits:0] wb_free,
                                         logic [TrackerBits:0] tracker_free);
    wb_ready_t ready;
    ready.any = wb_free != '0 && tracker_free != '0;
    ready.reserve = wb_free > (WbBits + 1)'(1) && tracker_free > (TrackerBits + 1)'(1);
    ready.keep = wb_free > (WbBits + 1)'(MaintWbKeep) &&
        tracker_free > (TrackerBits + 1)'(MaintTrackerKeep);
    ready.keep_reserve = wb_free > (WbBits + 1)'(MaintWbKeep + 1) &&
        tracker_free > (TrackerBits + 1)'(MaintTrackerKeep + 1);
    return ready;
  endfunction

  function automatic tracker_index_t lowest_tracker(tracker_vector_t free);
    tracker_index_t index;
    index = '0;
    for (int i = TrackerEntries - 1; i >= 0; i--) begin
      if (free[i]) index = tracker_index_t'(i);
    end
    return index;
  endfunction

  // EVENTS OF THIS CYCLE
  wb_write_t write_p6;
  wb_entry_t [WbEntries-1:0] wb_q;
  wb_vector_t wb_busy;
  tracker_index_t [WbEntries-1:0] wb_tracker;
  tracker_state_t tracker_q;
  line_addr_t [TrackerEntries-1:0] tracker_addr_q;
  send_slot_t send_q;
  logic alloc;
  logic fill;
  logic send_done;
  logic write_rsp;

  assign alloc = pipe_wbb_alloc_p3.valid;
  assign fill = data_wbb_data_p6.valid;
  assign send_done = send_q.valid && axi_wbb_write_req_ready;
  assign write_rsp = axi_wbb_write_rsp_valid;

  // WRITE-BACK ENTRIES
  for (genvar i = 0; i < WbEntries; i++) begin : g_wb
    logic      alloc_here;
    logic      done_here;
    wb_entry_t entry_d;

    assign alloc_here = alloc && pipe_wbb_alloc_p3.wb_index == wb_index_t'(i);
    assign done_here  = send_done && send_q.wb_index == wb_index_t'(i);

    always_comb begin
      entry_d = wb_q[i];
      if (alloc_here) begin
        entry_d.busy    = 1'b1;
        entry_d.tracker = pipe_wbb_alloc_p3.tracker;
      end
      if (done_here) entry_d.busy = 1'b0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) wb_q[i] <= '0;
      else if (alloc_here || done_here) wb_q[i] <= entry_d;
    end

    assign wb_busy[i] = wb_q[i].busy;
    assign wb_tracker[i] = wb_q[i].tracker;
  end

  // TRACKER ENTRIES
  tracker_vector_t tracker_alloc;
  tracker_vector_t tracker_release;
  tracker_state_t tracker_d;
  logic tracker_en;

  always_comb begin
    tracker_alloc = '0;
    tracker_release = '0;
    tracker_alloc[pipe_wbb_alloc_p3.tracker] = alloc;
    tracker_release[axi_wbb_write_rsp.tag] = write_rsp;
    tracker_d.live = (tracker_q.live | tracker_alloc) & ~tracker_release;
    tracker_d.freed = tracker_release;
    tracker_d.error = axi_wbb_write_rsp.error ? tracker_release : '0;
  end

  assign tracker_en = alloc || write_rsp || tracker_q.freed != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tracker_q <= '0;
    else if (tracker_en) tracker_q <= tracker_d;
  end

  for (genvar j = 0; j < TrackerEntries; j++) begin : g_tracker_addr
    always_ff @(posedge clk) begin
      if (tracker_alloc[j]) tracker_addr_q[j] <= pipe_wbb_alloc_p3.addr;
    end
  end

  // TRACKER LOOKUP AT P1
  // The lookup is loaded here from P0 with the tag pipeline's own P1 enable, so the 64-entry
  // compare starts at a flop of this unit and only the answer crosses back in P1.
  lookup_t         lookup_p1_q;
  tracker_vector_t lookup_match;
  tracker_index_t  lookup_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lookup_p1_q <= '0;
    else if (!pipe_stall) lookup_p1_q <= pipe_wbb_lookup_p0;
  end

  always_comb begin
    lookup_index = '0;
    for (int j = 0; j < TrackerEntries; j++) begin
      lookup_match[j] = tracker_q.live[j] && tracker_addr_q[j] == lookup_p1_q.addr;
      lookup_index |= lookup_match[j] ? tracker_index_t'(j) : '0;
    end
  end

  assign wbb_pipe_lookup_p1.hit   = lookup_p1_q.valid && (lookup_match != '0);
  assign wbb_pipe_lookup_p1.index = lookup_index;

  // FREE COUNTS AND LOWEST FREE ENTRIES
  // P3 always takes the offered lowest index, so both candidates for the next
  // one are built ahead of the late allocate strobe. The same holds for the
  // counts and their compares, which are registered here so that the P3
  // decision selects a flag instead of comparing counts.
  wbb_free_t free_q;
  wbb_free_t free_d;
  logic free_en;
  wb_vector_t wb_free_now;
  tracker_vector_t tracker_free_now;
  logic [WbBits:0] wb_free_kept;
  logic [WbBits:0] wb_free_taken;
  logic [TrackerBits:0] tracker_free_kept;
  logic [TrackerBits:0] tracker_free_taken;

  always_comb begin
    for (int i = 0; i < WbEntries; i++) begin
      wb_free_now[i] = !wb_busy[i] || (send_done && send_q.wb_index == wb_index_t'(i));
    end
  end

  assign tracker_free_now = ~tracker_q.live | tracker_release;

  assign wb_free_kept = free_q.wb_free + (WbBits + 1)'(send_done);
  assign wb_free_taken = wb_free_kept - (WbBits + 1)'(1);
  assign tracker_free_kept = free_q.tracker_free + (TrackerBits + 1)'(write_rsp);
  assign tracker_free_taken = tracker_free_kept - (TrackerBits + 1)'(1);

  always_comb begin
    if (alloc) begin
      free_d.wb_free = wb_free_taken;
      free_d.tracker_free = tracker_free_taken;
      free_d.ready = ready_of(wb_free_taken, tracker_free_taken);
      free_d.wb_index = lowest_wb(wb_free_now & ~(wb_vector_t'(1) << free_q.wb_index));
      free_d.tracker_index =
          lowest_tracker(tracker_free_now & ~(tracker_vector_t'(1) << free_q.tracker_index));
    end else begin
      free_d.wb_free = wb_free_kept;
      free_d.tracker_free = tracker_free_kept;
      free_d.ready = ready_of(wb_free_kept, tracker_free_kept);
      free_d.wb_index = lowest_wb(wb_free_now);
      free_d.tracker_index = lowest_tracker(tracker_free_now);
    end
  end

  assign free_en = alloc || send_done || write_rsp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_q <= FreeReset;
    else if (free_en) free_q <= free_d;
  end

  assign wbb_pipe_free = free_q;
  assign wbb_any_free  = free_q.ready.any;

  // P6 WRITE
  // The data array registers the write data in P6, because the data RAM macros lie at the die
  // edges, too far for a P5 input. The send queue takes the entry in the RAM write cycle, so a W
  // beat never reads the RAM ahead of its data.
  assign write_p6.wb_index    = data_wbb_data_p6.wb_index;
  assign write_p6.word.data   = data_wbb_data_p6.data;
  assign write_p6.word.strobe = data_wbb_data_p6.byte_en;
  assign write_p6.word.poison = data_wbb_data_p6.poison;

  // DATA RAM
  wb_word_t wb_rdata;
  send_ref_t send_head;
  logic send_launch;

  sfl_ram_1r1w #(
      .DEPTH(WbEntries),
      .WIDTH(WbDataBits)
  ) u_data (
      .clk    (clk),
      .rd_en  (send_launch),
      .rd_addr(send_head.wb_index),
      .rd_data(wb_rdata),
      .wr_en  (fill),
      .wr_addr(write_p6.wb_index),
      .wr_mask({WbDataBits{1'b1}}),
      .wr_data(write_p6.word)
  );

  // SEND ORDER
  // Entries leave in the order their data arrived.
  send_ref_t send_push_data;
  logic [SendBits-1:0] send_pop_data;
  logic send_queue_full;
  logic send_queue_empty;
  logic [SendCountBits-1:0] send_queue_count;

  assign send_push_data.wb_index = write_p6.wb_index;
  assign send_push_data.tracker = wb_tracker[write_p6.wb_index];
  assign send_head = send_ref_t'(send_pop_data);

  sfl_fifo #(
      .DEPTH(WbEntries),
      .WIDTH(SendBits)
  ) u_send_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fill),
      .push_data(send_push_data),
      .pop      (send_launch),
      .pop_data (send_pop_data),
      .full     (send_queue_full),
      .empty    (send_queue_empty),
      .count    (send_queue_count)
  );

  // SEND SLOT
  // The RAM read register holds the data while the request waits for ready.
  send_slot_t send_d;
  logic send_take;

  assign send_take   = !send_q.valid || axi_wbb_write_req_ready;
  assign send_launch = send_take && !send_queue_empty;

  always_comb begin
    send_d = '0;
    if (send_launch) begin
      send_d.valid    = 1'b1;
      send_d.wb_index = send_head.wb_index;
      send_d.tracker  = send_head.tracker;
      send_d.addr     = tracker_addr_q[send_head.tracker];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) send_q <= '0;
    else if (send_take) send_q <= send_d;
  end

  assign wbb_axi_write_req_valid = send_q.valid;
  assign wbb_axi_write_req.tag = send_q.tracker;
  assign wbb_axi_write_req.addr = send_q.addr;
  assign wbb_axi_write_req.data = wb_rdata.data;
  assign wbb_axi_write_req.strobe = wb_rdata.strobe;
  assign wbb_axi_write_req.poison = wb_rdata.poison;

  // TRACKER STATUS
  assign wbb_tracker_busy = tracker_q.live;
  assign wbb_tracker_freed = tracker_q.freed;
  assign wbb_tracker_error = tracker_q.error;

  // UNUSED
  logic unused_inputs;
  assign unused_inputs = ^{
      lookup_p1_q.set,
      pipe_wbb_alloc_p3.for_maint,
      send_queue_full,
      send_queue_count
  };

endmodule
