// Random test of the write-back buffer against a model of its entries.
module tb_sfl_wbb;
  import sfl_pkg::*;

  localparam int unsigned AllocsPerPhase = 4000;
  localparam int unsigned DirectedAllocs = 600;
  localparam int unsigned TimeoutCycles = 200000;
  localparam int unsigned WriteLatency = 3;  // P5 data to its write request, queue empty

  typedef struct {
    int     wb_index;
    longint due;
  } fill_due_t;

  typedef struct {
    int     tracker;
    longint ready_at;
  } b_due_t;

  typedef struct {
    longint     at;
    line_addr_t addr;
  } fill_log_t;

  typedef struct {
    line_addr_t addr;
    int         tracker;
    line_data_t data;
    byte_en_t   strobe;
    poison_t    poison;
  } wb_expect_t;

  logic clk;
  logic rst_n;

  logic pipe_stall;
  lookup_t pipe_wbb_lookup_p0;
  tracker_lookup_t wbb_pipe_lookup_p1;
  wbb_free_t wbb_pipe_free;
  wb_alloc_t pipe_wbb_alloc_p3;
  wb_data_t data_writeback_p5;
  wb_data_t data_wbb_data_p6;
  logic wbb_axi_write_req_valid;
  axi_write_req_t wbb_axi_write_req;
  logic axi_wbb_write_req_ready;
  logic axi_wbb_write_rsp_valid;
  axi_write_rsp_t axi_wbb_write_rsp;
  logic [TrackerEntries-1:0] wbb_tracker_busy;
  logic [TrackerEntries-1:0] wbb_tracker_freed;
  logic [TrackerEntries-1:0] wbb_tracker_error;
  logic wbb_any_free;

  sfl_wbb u_dut (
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
      .wbb_tracker_error      (wbb_tracker_error),
      .wbb_any_free           (wbb_any_free)
  );

  // CLOCK
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DATA ARRAY P6 REGISTER
  // The stimulus is the data array's P5 write-back data, and the unit takes it from the P6
  // register, which is modelled here as the data array builds it.
  logic     data_wbb_valid_p6_q;
  wb_data_t data_wbb_payload_p6_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) data_wbb_valid_p6_q <= 1'b0;
    else if (data_writeback_p5.valid || data_wbb_valid_p6_q) begin
      data_wbb_valid_p6_q <= data_writeback_p5.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (data_writeback_p5.valid) data_wbb_payload_p6_q <= data_writeback_p5;
  end

  always_comb begin
    data_wbb_data_p6 = data_wbb_payload_p6_q;
    data_wbb_data_p6.valid = data_wbb_valid_p6_q;
  end

  // MODEL STATE
  int errors;
  int checks;
  longint cycle;
  bit in_reset;

  bit wb_busy[WbEntries];
  bit wb_filled[WbEntries];
  wb_expect_t wb_expect[WbEntries];
  bit tracker_live[TrackerEntries];
  bit tracker_sent[TrackerEntries];
  line_addr_t tracker_addr[TrackerEntries];
  logic [TrackerEntries-1:0] freed_expect;
  logic [TrackerEntries-1:0] error_expect;
  fill_due_t fill_queue[$];
  int send_order[$];
  b_due_t b_queue[$];
  line_addr_t recent_free[$];
  longint last_fill_due;
  longint fill_cycle[WbEntries];
  fill_log_t fill_log[$];
  lookup_t lookup_p1;  // the lookup loaded at the last edge without a stall

  int allocs_left;
  int allocs;
  int fills;
  int sends;
  int frees;
  int lookup_hits;
  int full_cycles;
  int split_ready_cycles;  // some ready flags set and some clear
  longint last_phase_cycles;

  // weights in percent, changed per phase
  int alloc_pct;
  int fill_pct;
  int ready_pct;
  int max_b_latency;
  int max_fill_delay;
  int stall_pct;

  // directed trials: one entry or two in successive cycles, each filled at the
  // earliest P5, looked up and offered ready from a set number of cycles after it
  bit directed;
  int trial;
  int trial_allocs_left;
  int lookup_after;
  int ready_after;
  longint trial_fill;
  longint last_send;
  int directed_sends;
  int directed_lookups;
  int stalled_hits;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic line_data_t random_line();
    line_data_t line;
    for (int i = 0; i < LineBits / 32; i++) line[i*32+:32] = $urandom;
    return line;
  endfunction

  function automatic bit line_is_live(line_addr_t addr);
    for (int j = 0; j < TrackerEntries; j++) begin
      if (tracker_live[j] && tracker_addr[j] == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic line_addr_t fresh_line();
    line_addr_t addr;
    if (recent_free.size() > 0 && $urandom_range(0, 3) == 0) begin
      addr = recent_free[$urandom_range(0, recent_free.size()-1)];
      if (!line_is_live(addr)) return addr;
    end
    do begin
      addr = {$urandom, $urandom};
    end while (line_is_live(
        addr
    ));
    return addr;
  endfunction

  function automatic int count_free_wb();
    int count;
    count = 0;
    foreach (wb_busy[i]) count += wb_busy[i] ? 0 : 1;
    return count;
  endfunction

  function automatic int count_free_tracker();
    int count;
    count = 0;
    foreach (tracker_live[j]) count += tracker_live[j] ? 0 : 1;
    return count;
  endfunction

  function automatic int lowest_free_wb();
    foreach (wb_busy[i]) if (!wb_busy[i]) return i;
    return -1;
  endfunction

  function automatic int lowest_free_tracker();
    foreach (tracker_live[j]) if (!tracker_live[j]) return j;
    return -1;
  endfunction

  // STATE CHECKS AFTER AN EDGE
  function automatic void check_state();
    logic [TrackerEntries-1:0] live_vector;
    int wb_free;
    int tracker_free;
    checks++;
    foreach (tracker_live[j]) live_vector[j] = tracker_live[j];
    wb_free = count_free_wb();
    tracker_free = count_free_tracker();
    if (wbb_tracker_busy !== live_vector) fail("tracker busy vector mismatch");
    if (wbb_tracker_freed !== freed_expect) fail("tracker freed pulses mismatch");
    if (wbb_tracker_error !== error_expect) fail("tracker error pulses mismatch");
    if (int'(wbb_pipe_free.wb_free) != wb_free) fail("write-back free count mismatch");
    if (int'(wbb_pipe_free.tracker_free) != tracker_free) fail("tracker free count mismatch");
    if (wb_free > 0 && int'(wbb_pipe_free.wb_index) != lowest_free_wb())
      fail("offered write-back entry mismatch");
    if (tracker_free > 0 && int'(wbb_pipe_free.tracker_index) != lowest_free_tracker())
      fail("offered tracker entry mismatch");
    if (wbb_any_free !== (wb_free > 0 && tracker_free > 0)) fail("any-free level mismatch");
    if (wbb_pipe_free.ready.any !== (wb_free > 0 && tracker_free > 0))
      fail("ready flag above zero mismatch");
    if (wbb_pipe_free.ready.reserve !== (wb_free > 1 && tracker_free > 1))
      fail("ready flag above one mismatch");
    if (wbb_pipe_free.ready.keep !== (wb_free > MaintWbKeep && tracker_free > MaintTrackerKeep))
      fail("ready flag above the keep mismatch");
    if (wbb_pipe_free.ready.keep_reserve !==
        (wb_free > MaintWbKeep + 1 && tracker_free > MaintTrackerKeep + 1))
      fail("ready flag above the keep plus one mismatch");
    if (wb_free == 0 || tracker_free == 0) full_cycles++;
    if (wbb_pipe_free.ready != '0 && wbb_pipe_free.ready != '1) split_ready_cycles++;
  endfunction

  // DRIVE INPUTS FOR ONE CYCLE
  task automatic drive();
    int wb_index;
    int tracker;

    // allocation at P3 from the offered entries
    pipe_wbb_alloc_p3 = '0;
    if (allocs_left > 0 && $urandom_range(
            0, 99
        ) < alloc_pct && wbb_pipe_free.wb_free != '0 && wbb_pipe_free.tracker_free != '0) begin
      pipe_wbb_alloc_p3.valid = 1'b1;
      pipe_wbb_alloc_p3.for_maint = 1'($urandom);
      pipe_wbb_alloc_p3.wb_index = wbb_pipe_free.wb_index;
      pipe_wbb_alloc_p3.tracker = wbb_pipe_free.tracker_index;
      pipe_wbb_alloc_p3.addr = fresh_line();
    end

    // data at P5, in allocation order, at least two cycles after P3
    data_writeback_p5 = '0;
    if (fill_queue.size() > 0 && fill_queue[0].due <= cycle && $urandom_range(
            0, 99
        ) < fill_pct) begin
      wb_index = fill_queue[0].wb_index;
      data_writeback_p5.valid = 1'b1;
      data_writeback_p5.wb_index = wb_index_t'(wb_index);
      data_writeback_p5.data = random_line();
      data_writeback_p5.byte_en = ($urandom_range(0, 2) == 0) ? {$urandom, $urandom} : '1;
      data_writeback_p5.poison = poison_t'($urandom);
    end

    // lookup at P0, of a live line, a freed line or a new one, held in P1 by a stall
    pipe_stall = $urandom_range(0, 99) < stall_pct;
    pipe_wbb_lookup_p0 = '0;
    pipe_wbb_lookup_p0.valid = $urandom_range(0, 7) != 0;
    tracker = $urandom_range(0, TrackerEntries - 1);
    case ($urandom_range(
        0, 2
    ))
      0: pipe_wbb_lookup_p0.addr = tracker_addr[tracker];
      1:
      pipe_wbb_lookup_p0.addr = (recent_free.size() > 0) ?
          recent_free[$urandom_range(0, recent_free.size()-1)] : line_addr_t'($urandom);
      default: pipe_wbb_lookup_p0.addr = {$urandom, $urandom};
    endcase
    pipe_wbb_lookup_p0.set  = line_set(pipe_wbb_lookup_p0.addr);

    // AW and W done
    axi_wbb_write_req_ready = $urandom_range(0, 99) < ready_pct;

    drive_b();
  endtask

  // B RETURN, ONE PER CYCLE IN ANY ORDER
  task automatic drive_b();
    int chosen;
    axi_wbb_write_rsp = '0;
    axi_wbb_write_rsp_valid = 1'b0;
    chosen = -1;
    foreach (b_queue[k]) begin
      if (chosen < 0 && b_queue[k].ready_at <= cycle && $urandom_range(0, 3) != 0) chosen = k;
    end
    if (chosen >= 0) begin
      axi_wbb_write_rsp_valid = 1'b1;
      axi_wbb_write_rsp.tag   = tracker_index_t'(b_queue[chosen].tracker);
      axi_wbb_write_rsp.error = $urandom_range(0, 9) == 0;
      b_queue.delete(chosen);
    end
  endtask

  function automatic bit unit_idle();
    return fill_queue.size() == 0 && send_order.size() == 0 && count_free_wb() == WbEntries;
  endfunction

  // DRIVE ONE CYCLE OF A DIRECTED TRIAL
  // Entry 0 is reused by every trial, so a W beat that read the RAM before its
  // write would carry the previous trial's line.
  task automatic drive_directed();
    pipe_wbb_alloc_p3 = '0;
    if (trial_allocs_left == 0 && allocs_left > 0 && unit_idle()) begin
      trial++;
      trial_allocs_left = (trial / 6) % 2 == 1 && allocs_left > 1 ? 2 : 1;
      lookup_after = 1 + trial % 2;
      case ((trial / 2) % 3)
        0: ready_after = 1;
        1: ready_after = 2;
        default: ready_after = int'(WriteLatency) + 1;
      endcase
      trial_fill = -1;
      last_send  = -1;
    end
    if (trial_allocs_left > 0 && wbb_pipe_free.wb_free != '0 &&
        wbb_pipe_free.tracker_free != '0) begin
      pipe_wbb_alloc_p3.valid = 1'b1;
      pipe_wbb_alloc_p3.for_maint = 1'($urandom);
      pipe_wbb_alloc_p3.wb_index = wbb_pipe_free.wb_index;
      pipe_wbb_alloc_p3.tracker = wbb_pipe_free.tracker_index;
      pipe_wbb_alloc_p3.addr = fresh_line();
      trial_allocs_left--;
    end

    // data at the earliest P5
    data_writeback_p5 = '0;
    if (fill_queue.size() > 0 && fill_queue[0].due <= cycle) begin
      data_writeback_p5.valid = 1'b1;
      data_writeback_p5.wb_index = wb_index_t'(fill_queue[0].wb_index);
      data_writeback_p5.data = random_line();
      data_writeback_p5.byte_en = {$urandom, $urandom};
      data_writeback_p5.poison = poison_t'($urandom);
    end

    // P0 lookup of a line filled lookup_after - 1 cycles ago, so that it compares in P1
    // lookup_after cycles after its P5
    pipe_stall = 1'b0;
    pipe_wbb_lookup_p0 = '0;
    if (lookup_after == 1 && data_writeback_p5.valid) begin
      pipe_wbb_lookup_p0.valid = 1'b1;
      pipe_wbb_lookup_p0.addr  = wb_expect[data_writeback_p5.wb_index].addr;
      directed_lookups++;
    end
    foreach (fill_log[k]) begin
      if (fill_log[k].at + longint'(lookup_after) == cycle + 1) begin
        pipe_wbb_lookup_p0.valid = 1'b1;
        pipe_wbb_lookup_p0.addr  = fill_log[k].addr;
        directed_lookups++;
      end
    end
    pipe_wbb_lookup_p0.set = line_set(pipe_wbb_lookup_p0.addr);
    if (pipe_wbb_lookup_p0.valid && !line_is_live(pipe_wbb_lookup_p0.addr))
      fail("directed lookup of a line that is not live");

    axi_wbb_write_req_ready = trial_fill >= 0 && cycle >= trial_fill + longint'(ready_after);

    drive_b();
  endtask

  // CHECK OUTPUTS AND ADVANCE THE MODEL BY ONE EDGE
  task automatic sample ();
    bit hit;
    int index;

    // P1 lookup against the live entries before this edge
    hit   = 1'b0;
    index = 0;
    foreach (tracker_live[j]) begin
      if (tracker_live[j] && tracker_addr[j] == lookup_p1.addr) begin
        hit   = 1'b1;
        index = j;
      end
    end
    hit &= lookup_p1.valid;
    checks++;
    if (wbb_pipe_lookup_p1.hit !== hit) fail("lookup hit mismatch");
    if (hit && int'(wbb_pipe_lookup_p1.index) != index) fail("lookup index mismatch");
    if (hit) lookup_hits++;
    if (hit && pipe_stall) stalled_hits++;
    if (!pipe_stall) lookup_p1 = pipe_wbb_lookup_p0;

    // allocation takes the lowest free entries before this edge
    if (pipe_wbb_alloc_p3.valid) begin
      checks++;
      if (int'(pipe_wbb_alloc_p3.wb_index) != lowest_free_wb() ||
          int'(pipe_wbb_alloc_p3.tracker) != lowest_free_tracker())
        fail("allocation at an entry the model does not offer");
    end

    freed_expect = '0;
    error_expect = '0;

    // write request taken by the AXI master
    if (wbb_axi_write_req_valid && axi_wbb_write_req_ready) begin
      int wb_index;
      b_due_t b_due;
      checks++;
      if (send_order.size() == 0) begin
        fail("write request with no data written");
      end else begin
        wb_index = send_order.pop_front();
        if (int'(wbb_axi_write_req.tag) != wb_expect[wb_index].tracker)
          fail("write request tag is not the entry's tracker");
        if (wbb_axi_write_req.addr !== wb_expect[wb_index].addr)
          fail("write request address mismatch");
        if (wbb_axi_write_req.data !== wb_expect[wb_index].data)
          fail("write request data mismatch");
        if (wbb_axi_write_req.strobe !== wb_expect[wb_index].strobe)
          fail("write request strobe mismatch");
        if (wbb_axi_write_req.poison !== wb_expect[wb_index].poison)
          fail("write request poison mismatch");
        if (!wb_busy[wb_index] || !wb_filled[wb_index]) fail("write request from an empty entry");
        if (tracker_sent[wb_expect[wb_index].tracker]) fail("tracker entry sent twice");
        if (directed) begin
          longint expected;
          expected = fill_cycle[wb_index] + longint'(WriteLatency);
          if (last_send + 1 > expected) expected = last_send + 1;
          if (trial_fill + longint'(ready_after) > expected)
            expected = trial_fill + longint'(ready_after);
          if (cycle != expected)
            fail($sformatf(
                 "write request of entry %0d taken %0d cycles after P5, expected %0d",
                 wb_index,
                 cycle - fill_cycle[wb_index],
                 expected - fill_cycle[wb_index]
                 ));
          last_send = cycle;
          directed_sends++;
        end
        wb_busy[wb_index] = 1'b0;
        wb_filled[wb_index] = 1'b0;
        tracker_sent[wb_expect[wb_index].tracker] = 1'b1;
        b_due.tracker = wb_expect[wb_index].tracker;
        b_due.ready_at = cycle + longint'($urandom_range(1, max_b_latency));
        b_queue.push_back(b_due);
        sends++;
      end
    end

    // B return frees the tracker entry
    if (axi_wbb_write_rsp_valid) begin
      int tracker;
      tracker = int'(axi_wbb_write_rsp.tag);
      tracker_live[tracker] = 1'b0;
      tracker_sent[tracker] = 1'b0;
      freed_expect[tracker] = 1'b1;
      error_expect[tracker] = axi_wbb_write_rsp.error;
      recent_free.push_back(tracker_addr[tracker]);
      if (recent_free.size() > 16) void'(recent_free.pop_front());
      frees++;
    end

    // data at P5
    if (data_writeback_p5.valid) begin
      int wb_index;
      wb_index = int'(data_writeback_p5.wb_index);
      void'(fill_queue.pop_front());
      wb_filled[wb_index] = 1'b1;
      wb_expect[wb_index].data = data_writeback_p5.data;
      wb_expect[wb_index].strobe = data_writeback_p5.byte_en;
      wb_expect[wb_index].poison = data_writeback_p5.poison;
      send_order.push_back(wb_index);
      fill_cycle[wb_index] = cycle;
      fill_log.push_back('{at: cycle, addr: wb_expect[wb_index].addr});
      if (fill_log.size() > 4) void'(fill_log.pop_front());
      if (trial_fill < 0) trial_fill = cycle;
      fills++;
    end

    // allocation at P3
    if (pipe_wbb_alloc_p3.valid) begin
      int wb_index;
      int tracker;
      fill_due_t fill_due;
      wb_index = int'(pipe_wbb_alloc_p3.wb_index);
      tracker = int'(pipe_wbb_alloc_p3.tracker);
      wb_busy[wb_index] = 1'b1;
      wb_filled[wb_index] = 1'b0;
      wb_expect[wb_index].addr = pipe_wbb_alloc_p3.addr;
      wb_expect[wb_index].tracker = tracker;
      tracker_live[tracker] = 1'b1;
      tracker_addr[tracker] = pipe_wbb_alloc_p3.addr;
      fill_due.wb_index = wb_index;
      fill_due.due = cycle + 2 + longint'($urandom_range(0, max_fill_delay));
      if (fill_due.due < last_fill_due) fill_due.due = last_fill_due;
      last_fill_due = fill_due.due;
      fill_queue.push_back(fill_due);
      allocs_left--;
      allocs++;
    end
  endtask

  task automatic run_cycles(int count);
    repeat (count) begin
      @(negedge clk);
      cycle++;
      if (!in_reset) begin
        check_state();
        if (directed) drive_directed();
        else drive();
        #1;
        sample ();
      end
    end
  endtask

  function automatic bit drained();
    return allocs_left == 0 && fill_queue.size() == 0 && send_order.size() == 0 &&
        b_queue.size() == 0 && count_free_wb() == WbEntries &&
        count_free_tracker() == TrackerEntries;
  endfunction

  task automatic run_phase(string name, int count);
    longint start;
    allocs_left = count;
    start = cycle;
    while (!drained() && cycle - start < TimeoutCycles) run_cycles(1);
    run_cycles(4);
    if (!drained()) fail($sformatf("phase %s did not drain", name));
    last_phase_cycles = cycle - start;
    $display("phase %s: %0d cycles, %0d allocations, %0d sends, %0d frees", name, cycle - start,
             allocs, sends, frees);
  endtask

  function automatic void clear_model();
    foreach (wb_busy[i]) begin
      wb_busy[i]   = 1'b0;
      wb_filled[i] = 1'b0;
    end
    foreach (tracker_live[j]) begin
      tracker_live[j] = 1'b0;
      tracker_sent[j] = 1'b0;
    end
    freed_expect = '0;
    error_expect = '0;
    fill_queue.delete();
    fill_log.delete();
    send_order.delete();
    b_queue.delete();
    last_fill_due = 0;
    pipe_wbb_alloc_p3 = '0;
    data_writeback_p5 = '0;
    pipe_stall = 1'b0;
    pipe_wbb_lookup_p0 = '0;
    lookup_p1 = '0;
    axi_wbb_write_req_ready = 1'b0;
    axi_wbb_write_rsp_valid = 1'b0;
    axi_wbb_write_rsp = '0;
  endfunction

  // STIMULUS
  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    allocs = 0;
    fills = 0;
    sends = 0;
    frees = 0;
    lookup_hits = 0;
    full_cycles = 0;
    split_ready_cycles = 0;
    allocs_left = 0;
    directed = 1'b0;
    trial = 0;
    trial_allocs_left = 0;
    trial_fill = -1;
    last_send = -1;
    directed_sends = 0;
    directed_lookups = 0;
    stalled_hits = 0;
    stall_pct = 0;
    foreach (tracker_addr[j]) tracker_addr[j] = '0;
    clear_model();
    in_reset = 1'b1;
    // power-up: an edge on rst_n sets every flop before the first clock
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;

    // one write-back per cycle with a fast memory
    alloc_pct = 100;
    fill_pct = 100;
    ready_pct = 100;
    max_b_latency = 4;
    max_fill_delay = 0;
    run_phase("streaming", AllocsPerPhase);
    if (last_phase_cycles > longint'(AllocsPerPhase + AllocsPerPhase / 16 + 100))
      fail($sformatf("streaming took %0d cycles, below one write-back per cycle", last_phase_cycles
           ));

    // slow AW and W, long B latency: every entry fills up, P1 stalled now and then
    stall_pct = 25;
    alloc_pct = 80;
    fill_pct = 70;
    ready_pct = 15;
    max_b_latency = 300;
    max_fill_delay = 6;
    run_phase("full", AllocsPerPhase);

    // W beat and lookup one and two cycles after P5, one or two entries at a time
    stall_pct = 0;
    max_b_latency = 4;
    max_fill_delay = 0;
    directed = 1'b1;
    run_phase("next cycle", DirectedAllocs);
    directed = 1'b0;
    if (directed_sends != int'(DirectedAllocs) || directed_lookups != int'(DirectedAllocs))
      fail($sformatf(
           "directed trials made %0d sends and %0d lookups of %0d allocations",
           directed_sends,
           directed_lookups,
           DirectedAllocs
           ));

    // mixed rates
    stall_pct = 25;
    alloc_pct = 40;
    fill_pct = 50;
    ready_pct = 50;
    max_b_latency = 120;
    max_fill_delay = 3;
    run_phase("mixed", AllocsPerPhase);

    // reset in the middle of traffic
    allocs_left = AllocsPerPhase;
    run_cycles(200);
    @(negedge clk);
    in_reset = 1'b1;
    rst_n = 1'b0;
    clear_model();
    allocs_left = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    run_phase("after reset", AllocsPerPhase);

    if (errors == 0 && checks > 0 && lookup_hits > 0 && stalled_hits > 0 && full_cycles > 0 &&
        split_ready_cycles > 0) begin
      $display("%0d cycles with the ready flags split", split_ready_cycles);
      $display(
          "PASS tb_sfl_wbb: %0d checks, %0d write-backs, %0d lookup hits (%0d stalled), %0d full cycles",
          checks, sends, lookup_hits, stalled_hits, full_cycles);
      $finish;
    end else begin
      $fatal(1, {"FAIL tb_sfl_wbb: %0d errors in %0d checks (%0d hits, %0d stalled, ",
                 "%0d full cycles, %0d split ready)"}, errors, checks, lookup_hits, stalled_hits, full_cycles, split_ready_cycles);
    end
  end

endmodule
