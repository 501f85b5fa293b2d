// Random and directed test of the ingress arbiter against a model of the mesh, pipe and fill engine.
module tb_sfl_ingress;
  import sfl_pkg::*;

  localparam int unsigned Seed = 32'h5f1e_0001;
  localparam int unsigned InitOps = 40;
  localparam int unsigned RandomCycles = 24000;
  localparam int unsigned HogCycles = 4000;
  localparam int unsigned DrainLimit = 20000;
  localparam int unsigned PoolSets = 6;
  localparam int unsigned PoolTags = 3;

  // DUT PORTS
  logic clk;
  logic rst_n;
  logic mesh_req_valid;
  logic [OpcodeBits-1:0] mesh_req_opcode;
  logic [LineAddrBits-1:0] mesh_req_addr;
  logic [TxnIdBits-1:0] mesh_req_txn_id;
  logic [PartBits-1:0] mesh_req_partition;
  logic mesh_req_prefetch;
  logic [SignatureBits-1:0] mesh_req_signature;
  logic slice_req_credit;
  logic mesh_wdata_valid;
  logic [TxnIdBits-1:0] mesh_wdata_txn_id;
  logic [LineBits-1:0] mesh_wdata_data;
  logic [LineBytes-1:0] mesh_wdata_byte_en;
  logic [Granules-1:0] mesh_wdata_poison;
  logic slice_wdata_credit;
  logic maint_ingress_init_done;
  logic maint_ingress_op_valid;
  maint_op_t maint_ingress_op;
  logic ingress_maint_op_taken;
  logic pipe_ingress_hold;
  logic pipe_stall;
  pipe_op_t ingress_pipe_op_p0;
  req_outcome_t pipe_ingress_outcome_p3;
  wake_t wake;
  wdb_ref_t data_ingress_wdb_read_p4;
  wdb_ref_t data_ingress_wdb_free_p5;
  wdb_ref_t mshr_ingress_wdb_read;
  logic ingress_mshr_wdb_grant;
  wdb_ref_t mshr_ingress_wdb_free;
  wdb_data_t ingress_wdb_rdata;
  logic ingress_pipe_stall_req;
  err_event_t ingress_err_event;
  err_event_t ingress_req_err_event;
  starve_hold_t ingress_pipe_starve;
  bit expect_req_err;
  int seen_err_req;

  sfl_ingress u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mesh_req_valid          (mesh_req_valid),
      .mesh_req_opcode         (mesh_req_opcode),
      .mesh_req_addr           (mesh_req_addr),
      .mesh_req_txn_id         (mesh_req_txn_id),
      .mesh_req_partition      (mesh_req_partition),
      .mesh_req_prefetch       (mesh_req_prefetch),
      .mesh_req_signature      (mesh_req_signature),
      .slice_req_credit        (slice_req_credit),
      .mesh_wdata_valid        (mesh_wdata_valid),
      .mesh_wdata_txn_id       (mesh_wdata_txn_id),
      .mesh_wdata_data         (mesh_wdata_data),
      .mesh_wdata_byte_en      (mesh_wdata_byte_en),
      .mesh_wdata_poison       (mesh_wdata_poison),
      .slice_wdata_credit      (slice_wdata_credit),
      .maint_ingress_init_done (maint_ingress_init_done),
      .maint_ingress_op_valid  (maint_ingress_op_valid),
      .maint_ingress_op        (maint_ingress_op),
      .ingress_maint_op_taken  (ingress_maint_op_taken),
      .pipe_ingress_hold       (pipe_ingress_hold),
      .pipe_stall              (pipe_stall),
      .ingress_pipe_op_p0      (ingress_pipe_op_p0),
      .pipe_ingress_outcome_p3 (pipe_ingress_outcome_p3),
      .wake                    (wake),
      .ingress_pipe_starve     (ingress_pipe_starve),
      .data_ingress_wdb_read_p4(data_ingress_wdb_read_p4),
      .data_ingress_wdb_free_p5(data_ingress_wdb_free_p5),
      .mshr_ingress_wdb_read   (mshr_ingress_wdb_read),
      .ingress_mshr_wdb_grant  (ingress_mshr_wdb_grant),
      .mshr_ingress_wdb_free   (mshr_ingress_wdb_free),
      .ingress_wdb_rdata       (ingress_wdb_rdata),
      .ingress_pipe_stall_req  (ingress_pipe_stall_req),
      .ingress_err_event       (ingress_err_event),
      .ingress_req_err_event   (ingress_req_err_event)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // MODEL STATE
  typedef struct {
    mesh_req_t  req;         // as sent, wdb_index unknown
    logic       is_write;
    logic       data_known;
    wdb_data_t  data;
    logic       done;
    longint     done_cycle;
    int         issues;
    logic       waiting;
    wait_kind_e wait_kind;
    int         wait_index;
    logic       woken;
    logic       lack_mshr;   // retried for lack of an MSHR
    logic       lack_wb;     // retried for lack of a write-back and tracker entry
    longint     lack_mshr_cycle;  // P3 cycle of the first such retry
    longint     lack_wb_cycle;
    longint     accept_cycle;
    int         entry;       // table entry from the lowest-free rule
  } model_req_t;

  typedef struct {
    logic valid;
    logic is_maint;
    int   seq;
    set_t set;
  } stage_t;

  typedef struct {
    int        seq;
    int        wdb;
    wdb_data_t data;
    longint    ready_at;
  } fill_job_t;

  typedef struct {
    longint at;
    int     kind;
    int     index;
  } event_t;

  model_req_t requests[int];
  int txn_to_seq[int];
  int line_order[line_addr_t][$];
  int flit_queue[$];  // write requests waiting for their flit, in order
  int entry_seq[ReqEntries];
  int entry_owner[ReqEntries];  // last request accepted into each table entry
  stage_t stage[4];  // 0 is the DUT's P0 output
  stage_t p3_last;  // request whose outcome came last cycle, still in flight in the table
  fill_job_t fill_jobs[$];
  event_t events[$];
  bit waiting_set[int];
  int mshr_frees[$];
  longint mshr_free_at[$];

  longint cycle;
  int errors;
  int checks;
  int next_seq;
  int next_txn;
  int req_credits;
  int wdata_credits;
  int req_credit_pulses;
  int wdata_credit_pulses;
  int accepted;
  int completed;
  int retries;
  int same_cycle_wakes;
  int maint_taken_count;
  int maint_share_slots;
  int fill_grants;
  int fill_stalls;
  int max_fill_wait;
  int expected_err_wdata;
  int expected_err_id;
  int seen_err_wdata;
  int seen_err_id;
  int pending_err_kind;  // -1 none
  int set_conflicts_seen;

  logic inject_no_credit;
  longint slot_count;
  int low_water;
  int hold_checks;
  int ahead_checks;
  logic maint_drop;
  logic traffic_on;
  logic hog_mode;
  logic maint_on;
  int hold_left;
  int maint_sets_left;
  int maint_init_next;
  logic last_slot_maint;
  int maint_age;
  int fill_wait;
  logic fill_active;

  // P4 and P5 of the data path
  logic p4_valid;
  int p4_wdb;
  int p4_seq;
  logic p5_valid;
  int p5_wdb;
  logic read_pending;
  int read_seq;
  logic read_check;

  line_addr_t pool_lines[PoolSets*PoolTags];

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, message);
  endtask

  function automatic set_t maint_set(maint_op_t op);
    return (op.kind == MOP_ADDR) ? line_set(op.addr) : op.set;
  endfunction

  function automatic line_addr_t pick_line();
    if ($urandom_range(0, 19) == 0) return line_addr_t'({$urandom, $urandom});
    return pool_lines[$urandom_range(0, PoolSets*PoolTags-1)];
  endfunction

  function automatic logic event_fires(wait_kind_e kind, int index);
    case (kind)
      WAIT_MSHR:     return wake.mshr_freed[index];
      WAIT_TRACKER:  return wake.tracker_freed[index];
      WAIT_ANY_MSHR: return wake.any_mshr_free;
      WAIT_ANY_WB:   return wake.any_wb_free;
      WAIT_HIT_SLOT: return wake.hit_slot_freed;
      default:       return 1'b1;
    endcase
  endfunction

  // INPUT DEFAULTS
  task automatic clear_inputs();
    mesh_req_valid = 1'b0;
    mesh_req_opcode = '0;
    mesh_req_addr = '0;
    mesh_req_txn_id = '0;
    mesh_req_partition = '0;
    mesh_req_prefetch = 1'b0;
    mesh_req_signature = '0;
    mesh_wdata_valid = 1'b0;
    mesh_wdata_txn_id = '0;
    mesh_wdata_data = '0;
    mesh_wdata_byte_en = '0;
    mesh_wdata_poison = '0;
    pipe_ingress_outcome_p3 = '0;
    wake = '0;
    data_ingress_wdb_read_p4 = '0;
    data_ingress_wdb_free_p5 = '0;
    mshr_ingress_wdb_read = '0;
    mshr_ingress_wdb_free = '0;
  endtask

  // TABLE ENTRIES
  // A request takes the lowest free entry. An entry frees two cycles after the P3 that completes
  // its request, once the table has applied the outcome.
  function automatic int free_entry();
    for (int i = 0; i < ReqEntries; i++) begin
      int owner;
      owner = entry_owner[i];
      if (owner < 0 || (requests[owner].done && requests[owner].done_cycle <= cycle - 2)) return i;
    end
    return -1;
  endfunction

  // MESH REQUEST
  task automatic send_request(input logic allow_write);
    model_req_t m;
    int seq;
    int roll;
    roll = $urandom_range(0, 99);
    m.req = '0;
    m.data = '0;
    m.data_known = 1'b0;
    m.done = 1'b0;
    m.done_cycle = 0;
    m.issues = 0;
    m.waiting = 1'b0;
    m.wait_index = 0;
    m.woken = 1'b0;
    if (roll < 40 || !allow_write) m.req.opcode = OP_READ;
    else if (roll < 60) m.req.opcode = OP_WRITE_FULL;
    else if (roll < 80) m.req.opcode = OP_WRITE_PARTIAL;
    else if (roll < 92) m.req.opcode = OP_STASH;
    else m.req.opcode = 3'($urandom_range(4, 7));
    m.req.addr = pick_line();
    m.req.txn_id = txn_id_t'(next_txn);
    next_txn = (next_txn + 1) % 4096;
    m.req.partition = part_t'($urandom);
    m.req.prefetch = 1'($urandom);
    m.req.signature = signature_t'($urandom);
    m.is_write = m.req.opcode inside {OP_WRITE_FULL, OP_WRITE_PARTIAL, OP_STASH};
    m.req.has_data = m.is_write;
    m.wait_kind = WAIT_NONE;
    m.lack_mshr = 1'b0;
    m.lack_wb = 1'b0;
    m.lack_mshr_cycle = 0;
    m.lack_wb_cycle = 0;
    m.accept_cycle = cycle;
    m.entry = free_entry();

    mesh_req_valid = 1'b1;
    mesh_req_opcode = m.req.opcode;
    mesh_req_addr = m.req.addr;
    mesh_req_txn_id = m.req.txn_id;
    mesh_req_partition = m.req.partition;
    mesh_req_prefetch = m.req.prefetch;
    mesh_req_signature = m.req.signature;

    if (m.req.opcode != OP_READ) m.req.prefetch = 1'b0;
    seq = next_seq++;
    if (m.entry < 0) fail("request accepted with every table entry live");
    else entry_owner[m.entry] = seq;
    if (txn_to_seq.exists(int'(m.req.txn_id))) fail("transaction ID reused while live");
    txn_to_seq[int'(m.req.txn_id)] = seq;
    requests[seq] = m;
    line_order[m.req.addr].push_back(seq);
    if (m.is_write) flit_queue.push_back(seq);
    req_credits--;
    accepted++;
  endtask

  // MESH WRITE DATA
  task automatic send_flit(input logic wrong_id);
    int seq;
    wdb_data_t d;
    seq = flit_queue.pop_front();
    d.data = {16{$urandom}};
    for (int w = 0; w < 16; w++) d.data[w*32+:32] = $urandom;
    d.byte_en = {$urandom, $urandom};
    d.poison = Granules'($urandom_range(0, 3) == 0 ? $urandom : 0);
    mesh_wdata_valid = 1'b1;
    mesh_wdata_txn_id = wrong_id ? requests[seq].req.txn_id ^ 12'h800 : requests[seq].req.txn_id;
    mesh_wdata_data = d.data;
    mesh_wdata_byte_en = d.byte_en;
    mesh_wdata_poison = d.poison;
    if (requests[seq].req.opcode != OP_WRITE_PARTIAL) d.byte_en = '1;
    requests[seq].data = d;
    requests[seq].data_known = 1'b1;
    wdata_credits--;
    if (wrong_id) begin
      expected_err_id++;
      pending_err_kind = int'(ERR_MESH_ID);
    end
  endtask

  task automatic send_orphan_flit(input logic with_credit);
    mesh_wdata_valid = 1'b1;
    mesh_wdata_txn_id = 12'hfff;
    mesh_wdata_data = '1;
    mesh_wdata_byte_en = '1;
    if (with_credit) wdata_credits--;
    expected_err_wdata++;
    pending_err_kind = int'(ERR_MESH_WDATA);
  endtask

  // CHECK ONE REGISTERED OBSERVATION PER CYCLE
  task automatic observe_registered();
    // credits: a pulse in cycle t may be spent from t+1
    if (slice_req_credit) begin
      req_credit_pulses++;
      if (!maint_ingress_init_done) fail("request credit before init done");
    end
    if (slice_wdata_credit) begin
      wdata_credit_pulses++;
      if (!maint_ingress_init_done) fail("write-data credit before init done");
    end

    // errors from the previous cycle
    if (ingress_err_event.valid) begin
      checks++;
      if (pending_err_kind < 0) fail("unexpected error event");
      else if (int'(ingress_err_event.kind) != pending_err_kind) fail("wrong error kind");
      if (ingress_err_event.kind == ERR_MESH_WDATA) seen_err_wdata++;
      if (ingress_err_event.kind == ERR_MESH_ID) seen_err_id++;
    end else if (pending_err_kind >= 0) begin
      fail("expected error event missing");
    end
    pending_err_kind = -1;

    // request without a credit, from the previous cycle
    if (ingress_req_err_event.valid) begin
      checks++;
      if (!expect_req_err) fail("unexpected request-credit error");
      else if (ingress_req_err_event.kind != ERR_MESH_REQ_CREDIT) fail("wrong request error kind");
      else if (ingress_req_err_event.id != 12'hfff) fail("wrong request error transaction ID");
      seen_err_req++;
    end else if (expect_req_err) begin
      fail("request-credit error missing");
    end
    expect_req_err = 1'b0;

    // write-data buffer read from the previous cycle
    if (read_pending && read_check) begin
      checks++;
      if (ingress_wdb_rdata !== requests[read_seq].data) begin
        fail($sformatf("write data mismatch for request %0d", read_seq));
      end
    end
    read_pending = 1'b0;
  endtask

  // RETRY OUTCOME
  task automatic make_outcome(input int seq, input int entry);
    model_req_t m;
    logic retry;
    m = requests[seq];
    retry = (m.issues < 6) && ($urandom_range(0, 99) < 30);
    pipe_ingress_outcome_p3.valid = 1'b1;
    pipe_ingress_outcome_p3.entry = req_index_t'(entry);
    pipe_ingress_outcome_p3.outcome.valid = 1'b1;
    pipe_ingress_outcome_p3.outcome.retry = retry;
    if (retry) begin
      event_t e;
      wait_kind_e kind;
      int index;
      kind = wait_kind_e'($urandom_range(0, 5));
      index = $urandom_range(0, 31);
      pipe_ingress_outcome_p3.outcome.wait_kind = kind;
      pipe_ingress_outcome_p3.outcome.wait_index = 6'(index);
      e.at = cycle + (($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 8));
      e.kind = int'(kind);
      e.index = index;
      events.push_back(e);
      requests[seq].waiting = 1'b1;
      requests[seq].woken = 1'b0;
      requests[seq].wait_kind = kind;
      requests[seq].wait_index = index;
      if (kind == WAIT_ANY_MSHR && !m.lack_mshr) begin
        requests[seq].lack_mshr = 1'b1;
        requests[seq].lack_mshr_cycle = cycle;
      end
      if (kind == WAIT_ANY_WB && !m.lack_wb) begin
        requests[seq].lack_wb = 1'b1;
        requests[seq].lack_wb_cycle = cycle;
      end
      waiting_set[seq] = 1'b1;
      retries++;
    end
  endtask

  // DRIVE WAKE EVENTS FOR THIS CYCLE
  task automatic drive_wake();
    wake.any_mshr_free = ($urandom_range(0, 9) < 2);
    wake.any_wb_free   = ($urandom_range(0, 9) < 2);
    // Unrelated pulses use indices no wait names, so a missed wake-up leaves its entry stuck.
    if ($urandom_range(0, 9) == 0) wake.mshr_freed[$urandom_range(32, 63)] = 1'b1;
    if ($urandom_range(0, 9) == 0) wake.tracker_freed[$urandom_range(32, 63)] = 1'b1;
    for (int i = events.size() - 1; i >= 0; i--) begin
      if (events[i].at <= cycle) begin
        case (wait_kind_e'(events[i].kind))
          WAIT_MSHR:     wake.mshr_freed[events[i].index] = 1'b1;
          WAIT_TRACKER:  wake.tracker_freed[events[i].index] = 1'b1;
          WAIT_ANY_MSHR: wake.any_mshr_free = 1'b1;
          WAIT_ANY_WB:   wake.any_wb_free = 1'b1;
          WAIT_HIT_SLOT: wake.hit_slot_freed = 1'b1;
          default:       ;
        endcase
        events.delete(i);
      end
    end
  endtask

  // ISSUE CHECKS WHEN AN OPERATION LEAVES P0
  task automatic check_issue(input pipe_op_t op, output int seq);
    model_req_t m;
    int txn;
    seq = -1;
    txn = int'(op.req.txn_id);
    checks++;
    if (!txn_to_seq.exists(txn)) begin
      fail($sformatf("issued request with unknown ID %0d", txn));
      return;
    end
    seq = txn_to_seq[txn];
    m   = requests[seq];
    if (op.req.opcode != m.req.opcode || op.req.addr != m.req.addr
        || op.req.partition != m.req.partition || op.req.prefetch != m.req.prefetch
        || op.req.signature != m.req.signature || op.req.has_data != m.req.has_data) begin
      fail($sformatf("issued contents differ for request %0d", seq));
    end
    if (m.is_write && !m.data_known) fail($sformatf("write %0d issued before its flit", seq));
    if (line_order[m.req.addr].size() == 0 || line_order[m.req.addr][0] != seq) begin
      fail($sformatf("request %0d issued ahead of an older request to its line", seq));
    end
    if (m.waiting && !m.woken) fail($sformatf("request %0d issued before its wake-up event", seq));
    if (entry_seq[op.entry] == -1) begin
      if (m.issues != 0) fail("reissue from another entry");
      if (int'(op.entry) != m.entry) begin
        fail($sformatf("request %0d issued from entry %0d, accepted into %0d", seq, op.entry,
                       m.entry));
      end
      for (int i = 0; i < ReqEntries; i++) begin
        if (entry_seq[i] == seq) fail("request held in two entries");
      end
      entry_seq[op.entry] = seq;
    end else if (entry_seq[op.entry] != seq) begin
      fail($sformatf(
           "entry %0d holds request %0d, issued as %0d", op.entry, entry_seq[op.entry], seq));
    end
    if (m.is_write) requests[seq].req.wdb_index = op.req.wdb_index;
    requests[seq].issues++;
    requests[seq].waiting = 1'b0;
    waiting_set.delete(seq);
  endtask

  // STARVATION HOLDS
  // Each class is held for the oldest live request that retried for lack of it, and its ahead
  // mask has the entry of every live request accepted before the holder (of every live request
  // when there is no holder). The table shows an acceptance one cycle later and the outcome of P3
  // two cycles later, once applied from its outcome register.
  function automatic logic table_live(input int seq);
    return requests[seq].accept_cycle <= cycle - 1
        && !(requests[seq].done && requests[seq].done_cycle <= cycle - 2);
  endfunction

  function automatic logic table_marked(input int seq, input logic wb);
    if (wb) return requests[seq].lack_wb && requests[seq].lack_wb_cycle <= cycle - 2;
    return requests[seq].lack_mshr && requests[seq].lack_mshr_cycle <= cycle - 2;
  endfunction

  function automatic starve_resv_t expected_resv(input logic wb);
    starve_resv_t resv;
    int holder;
    resv = '0;
    holder = -1;
    for (int s = low_water; s < next_seq; s++) begin
      if (table_live(s) && table_marked(s, wb)) begin
        holder = s;
        break;
      end
    end
    if (holder >= 0) begin
      resv.valid = 1'b1;
      resv.entry = req_index_t'(requests[holder].entry);
    end
    for (int s = low_water; s < next_seq; s++) begin
      if (table_live(s) && (holder < 0 || s < holder)) resv.ahead[requests[s].entry] = 1'b1;
    end
    return resv;
  endfunction

  task automatic check_holds();
    starve_hold_t expect_hold;
    logic [ReqEntries-1:0] live;
    while (low_water < next_seq && requests[low_water].done
           && requests[low_water].done_cycle <= cycle - 2) begin
      low_water++;
    end
    expect_hold.mshr = expected_resv(1'b0);
    expect_hold.wb = expected_resv(1'b1);
    live = '0;
    for (int s = low_water; s < next_seq; s++) if (table_live(s)) live[requests[s].entry] = 1'b1;

    checks++;
    if (ingress_pipe_starve != expect_hold) begin
      fail($sformatf("holds %0b/%0d/%h and %0b/%0d/%h, expected %0b/%0d/%h and %0b/%0d/%h",
                     ingress_pipe_starve.mshr.valid, ingress_pipe_starve.mshr.entry,
                     ingress_pipe_starve.mshr.ahead, ingress_pipe_starve.wb.valid,
                     ingress_pipe_starve.wb.entry, ingress_pipe_starve.wb.ahead,
                     expect_hold.mshr.valid, expect_hold.mshr.entry, expect_hold.mshr.ahead,
                     expect_hold.wb.valid, expect_hold.wb.entry, expect_hold.wb.ahead));
    end

    // coverage of the cases
    if (expect_hold.mshr.valid && expect_hold.wb.valid
        && expect_hold.mshr.entry != expect_hold.wb.entry) begin
      hold_checks++;
    end
    if (expect_hold.mshr.valid && expect_hold.mshr.ahead != '0
        && (expect_hold.mshr.ahead | (ReqEntries'(1) << expect_hold.mshr.entry)) != live) begin
      ahead_checks++;
    end
    if (expect_hold.wb.valid && expect_hold.wb.ahead != '0
        && (expect_hold.wb.ahead | (ReqEntries'(1) << expect_hold.wb.entry)) != live) begin
      ahead_checks++;
    end
  endtask

  // ONE CYCLE
  task automatic step();
    int   p3_seq;
    logic slot;
    logic p3_done_write;
    int   p3_wdb;
    logic blocked;
    logic maint_eligible;
    int   tb_table_in_flight;

    @(negedge clk);
    cycle++;
    observe_registered();
    clear_inputs();

    // pipe stall and hold
    pipe_stall = ingress_pipe_stall_req || ($urandom_range(0, 99) < 8);
    if (hold_left > 0) begin
      hold_left--;
      pipe_ingress_hold = 1'b1;
    end else begin
      pipe_ingress_hold = 1'b0;
      if ($urandom_range(0, 199) == 0) hold_left = $urandom_range(1, 4);
    end

    // P0 operation from the DUT
    stage[0].valid = ingress_pipe_op_p0.valid;
    stage[0].is_maint = ingress_pipe_op_p0.is_maint;
    stage[0].seq = -1;
    stage[0].set = ingress_pipe_op_p0.is_maint ? maint_set(ingress_pipe_op_p0.maint) :
        line_set(ingress_pipe_op_p0.req.addr);

    // set interlock from pick to P3
    for (int a = 0; a < 4; a++) begin
      for (int b = a + 1; b < 4; b++) begin
        if (stage[a].valid && stage[b].valid && stage[a].set == stage[b].set) begin
          fail($sformatf("set %0h in stages P%0d and P%0d", stage[a].set, a, b));
        end
      end
    end

    // P3 outcome
    p3_seq = -1;
    p3_done_write = 1'b0;
    p3_wdb = 0;
    if (!pipe_stall && stage[3].valid && !stage[3].is_maint && stage[3].seq >= 0) begin
      p3_seq = stage[3].seq;
      make_outcome(p3_seq, -1);
      for (int i = 0; i < ReqEntries; i++) begin
        if (entry_seq[i] == p3_seq) pipe_ingress_outcome_p3.entry = req_index_t'(i);
      end
    end
    drive_wake();

    // requests waiting for events see this cycle's wake inputs, the retry cycle included
    foreach (waiting_set[s]) begin
      if (requests[s].waiting && !requests[s].woken && event_fires(
              requests[s].wait_kind, requests[s].wait_index
          )) begin
        requests[s].woken = 1'b1;
      end
    end
    if (p3_seq >= 0 && pipe_ingress_outcome_p3.outcome.retry && requests[p3_seq].woken) begin
      same_cycle_wakes++;
    end

    // data path P4 read and P5 free
    fill_active = fill_jobs.size() != 0 && fill_jobs[0].ready_at <= cycle;
    if (p5_valid) begin
      data_ingress_wdb_free_p5.valid = 1'b1;
      data_ingress_wdb_free_p5.index = wdb_index_t'(p5_wdb);
    end
    // The data array asks for the port whenever P4 holds a write, stalled or not
    if (p4_valid) begin
      data_ingress_wdb_read_p4.valid = 1'b1;
      data_ingress_wdb_read_p4.index = wdb_index_t'(p4_wdb);
    end else if (hog_mode && fill_active) begin
      data_ingress_wdb_read_p4.valid = 1'b1;
      data_ingress_wdb_read_p4.index = wdb_index_t'(fill_jobs[0].wdb);
    end

    // fill engine
    if (fill_active) begin
      mshr_ingress_wdb_read.valid = 1'b1;
      mshr_ingress_wdb_read.index = wdb_index_t'(fill_jobs[0].wdb);
    end
    if (mshr_frees.size() != 0 && mshr_free_at[0] <= cycle) begin
      mshr_ingress_wdb_free.valid = 1'b1;
      mshr_ingress_wdb_free.index = wdb_index_t'(mshr_frees.pop_front());
      void'(mshr_free_at.pop_front());
    end

    // maintenance presentation
    if (maint_drop) maint_ingress_op_valid = 1'b0;
    maint_drop = 1'b0;
    if (!maint_ingress_op_valid) begin
      maint_age = 0;
      if (maint_init_next < InitOps) begin
        maint_ingress_op_valid = 1'b1;
        maint_ingress_op = '0;
        maint_ingress_op.kind = MOP_INIT;
        // the second half repeats sets close together to meet the interlock
        maint_ingress_op.set = set_t'((maint_init_next < InitOps / 2) ? maint_init_next
                                      : maint_init_next % 3);
        maint_init_next++;
      end else if (maint_on && $urandom_range(0, 99) < 40) begin
        line_addr_t line;
        line = pick_line();
        maint_ingress_op_valid = 1'b1;
        maint_ingress_op = '0;
        maint_ingress_op.kind = maint_kind_e'($urandom_range(1, 4));
        maint_ingress_op.addr = line;
        maint_ingress_op.set = line_set(pick_line());
        maint_ingress_op.way = way_t'($urandom);
        maint_ingress_op.clean = 1'b1;
      end
    end

    // directed: a flit and a request sent without credits
    if (inject_no_credit) begin
      inject_no_credit = 1'b0;
      send_orphan_flit(1'b0);
      mesh_req_valid  = 1'b1;
      mesh_req_txn_id = 12'hfff;
      mesh_req_addr   = pool_lines[0];
      expect_req_err  = req_credits == 0;
    end

    // mesh request and write data within credits
    if (traffic_on && req_credits > 0 && $urandom_range(0, 99) < 55) send_request(1'b1);
    if (wdata_credits > 0 && flit_queue.size() != 0 && $urandom_range(0, 99) < 60) begin
      send_flit(traffic_on && $urandom_range(0, 199) == 0);
    end else if (traffic_on && wdata_credits > 0 && flit_queue.size() == 0 && $urandom_range(
            0, 999
        ) == 0) begin
      send_orphan_flit(1'b1);
    end

    #1;

    // comb outputs of this cycle
    slot = !pipe_stall && !pipe_ingress_hold;
    if (ingress_mshr_wdb_grant) begin
      fill_job_t job;
      if (!fill_active) fail("fill grant without a request");
      job = fill_jobs.pop_front();
      read_pending = 1'b1;
      read_seq = job.seq;
      read_check = 1'b1;
      fill_grants++;
      if (fill_wait > max_fill_wait) max_fill_wait = fill_wait;
      if (fill_wait > int'(StarveCycles))
        fail($sformatf("fill engine waited %0d cycles", fill_wait));
      fill_wait = 0;
      mshr_frees.push_back(job.wdb);
      mshr_free_at.push_back(cycle + $urandom_range(1, 6));
    end else if (fill_active) begin
      fill_wait++;
    end
    if (ingress_pipe_stall_req) fill_stalls++;
    if (data_ingress_wdb_read_p4.valid && p4_valid && !pipe_stall) begin
      read_pending = 1'b1;
      read_seq = p4_seq;
      read_check = 1'b1;
    end

    // maintenance share: an eligible operation never waits two slots in a row
    blocked = 1'b0;
    tb_table_in_flight = 0;
    for (int k = 0; k < 4; k++) begin
      if (stage[k].valid && stage[k].set == maint_set(maint_ingress_op)) blocked = 1'b1;
      if (stage[k].valid && !stage[k].is_maint) tb_table_in_flight++;
    end
    if (p3_last.valid && p3_last.set == maint_set(maint_ingress_op)) blocked = 1'b1;
    if (p3_last.valid) tb_table_in_flight++;
    maint_eligible = maint_ingress_op_valid && maint_age >= 1 && !blocked;
    if (slot && maint_eligible) begin
      maint_share_slots++;
      if (!ingress_maint_op_taken && !last_slot_maint) fail("maintenance lost a slot it was owed");
    end
    if (ingress_maint_op_taken) begin
      checks++;
      if (!slot) fail("maintenance taken outside a slot");
      if (maint_age < 1 && tb_table_in_flight != 0) begin
        fail("maintenance taken in its first cycle beside a request in flight");
      end
      if (blocked) fail("maintenance taken against a set in flight");
      maint_taken_count++;
    end
    if (slot) last_slot_maint = ingress_maint_op_taken;
    if (slot) slot_count++;

    // advance the pipe model
    if (!pipe_stall) begin
      if (p3_seq >= 0) begin
        if (!pipe_ingress_outcome_p3.outcome.retry) begin
          model_req_t m;
          m = requests[p3_seq];
          checks++;
          if (m.done) fail("request freed twice");
          requests[p3_seq].done = 1'b1;
          requests[p3_seq].done_cycle = cycle;
          completed++;
          if (line_order[m.req.addr][0] != p3_seq) fail("done out of line order");
          void'(line_order[m.req.addr].pop_front());
          txn_to_seq.delete(int'(m.req.txn_id));
          for (int i = 0; i < ReqEntries; i++) if (entry_seq[i] == p3_seq) entry_seq[i] = -1;
          if (m.is_write) begin
            if ($urandom_range(0, 99) < 35) begin
              fill_job_t job;
              job.seq = p3_seq;
              job.wdb = int'(m.req.wdb_index);
              job.data = m.data;
              job.ready_at = cycle + $urandom_range(2, 40);
              fill_jobs.push_back(job);
            end else begin
              p3_done_write = 1'b1;
              p3_wdb = int'(m.req.wdb_index);
            end
          end
        end
      end

      // P4 to P5, P3 to P4
      p5_valid = p4_valid;
      p5_wdb   = p4_wdb;
      p4_valid = p3_done_write;
      p4_wdb   = p3_wdb;
      p4_seq   = p3_seq;

      if (stage[0].valid && !stage[0].is_maint) check_issue(ingress_pipe_op_p0, stage[0].seq);
      p3_last = stage[3];
      p3_last.valid = stage[3].valid && !stage[3].is_maint;
      for (int k = 3; k > 0; k--) stage[k] = stage[k-1];
    end else begin
      p5_valid = 1'b0;
      p3_last.valid = 1'b0;
    end

    check_holds();
    if (maint_ingress_op_valid && !ingress_maint_op_taken) maint_age++;
    maint_drop = ingress_maint_op_taken;
    if (slice_req_credit) req_credits++;
    if (slice_wdata_credit) wdata_credits++;
  endtask

  // FLOW
  initial begin
    int unused;
    int unsigned seed_value;
    longint sweep_start;
    seed_value = Seed;
    if ($value$plusargs("seed=%d", seed_value)) $display("tb_sfl_ingress: seed %0d", seed_value);
    unused = $urandom(seed_value);
    errors = 0;
    checks = 0;
    cycle = 0;
    next_seq = 0;
    next_txn = 0;
    pending_err_kind = -1;
    for (int i = 0; i < ReqEntries; i++) begin
      entry_seq[i] = -1;
      entry_owner[i] = -1;
    end
    for (int k = 0; k < 4; k++) stage[k] = '{valid: 1'b0, is_maint: 1'b0, seq: -1, set: '0};
    p3_last = '{valid: 1'b0, is_maint: 1'b0, seq: -1, set: '0};
    for (int s = 0; s < int'(PoolSets); s++) begin
      for (int t = 0; t < int'(PoolTags); t++) begin
        pool_lines[s*PoolTags+t] = line_from_tag(tag_t'(t * 37 + 5), set_t'(s * 3));
      end
    end
    traffic_on = 1'b0;
    inject_no_credit = 1'b0;
    maint_drop = 1'b0;
    slot_count = 0;
    low_water = 0;
    hold_checks = 0;
    ahead_checks = 0;
    hog_mode = 1'b0;
    maint_on = 1'b0;
    hold_left = 0;
    maint_init_next = InitOps;
    last_slot_maint = 1'b0;
    maint_age = 0;
    fill_wait = 0;
    fill_active = 1'b0;
    p4_valid = 1'b0;
    p5_valid = 1'b0;
    read_pending = 1'b0;
    maint_ingress_init_done = 1'b0;
    maint_ingress_op_valid = 1'b0;
    maint_ingress_op = '0;
    pipe_stall = 1'b0;
    pipe_ingress_hold = 1'b0;
    clear_inputs();

    // RESET WITH ACTIVE INPUTS
    rst_n = 1'b0;
    mesh_req_valid = 1'b1;
    mesh_wdata_valid = 1'b1;
    maint_ingress_op_valid = 1'b1;
    mshr_ingress_wdb_read.valid = 1'b1;
    repeat (5) begin
      @(negedge clk);
      checks++;
      if (slice_req_credit || slice_wdata_credit || ingress_pipe_op_p0.valid
          || ingress_maint_op_taken || ingress_mshr_wdb_grant || ingress_err_event.valid) begin
        fail("transfer during reset");
      end
    end
    @(negedge clk);
    maint_ingress_op_valid = 1'b0;
    clear_inputs();
    @(negedge clk);
    rst_n = 1'b1;

    // INITIALIZATION SWEEP
    // A flit sent before any credit is out of credit, and a request then is dropped.
    maint_init_next = 0;
    step();
    step();
    inject_no_credit = 1'b1;
    sweep_start = slot_count;
    while (maint_init_next <= InitOps / 2) step();
    checks++;
    if (slot_count - sweep_start > InitOps / 2 + 2) begin
      fail($sformatf(
           "initialization sweep of %0d ops took %0d cycles", InitOps / 2, cycle - sweep_start));
    end
    while (maint_init_next < InitOps || maint_ingress_op_valid) step();
    repeat (10) step();
    checks++;
    if (req_credit_pulses != 0 || wdata_credit_pulses != 0) fail("credits before init done");
    maint_ingress_init_done = 1'b1;
    repeat (40) step();
    checks++;
    if (req_credit_pulses != ReqEntries || wdata_credit_pulses != WdbEntries) begin
      fail($sformatf("initial credits %0d and %0d", req_credit_pulses, wdata_credit_pulses));
    end

    // RANDOM TRAFFIC
    traffic_on = 1'b1;
    maint_on   = 1'b1;
    repeat (RandomCycles) step();

    // FILL ENGINE AGAINST A BUSY DATA PATH
    hog_mode = 1'b1;
    repeat (HogCycles) step();
    hog_mode   = 1'b0;

    // DRAIN
    traffic_on = 1'b0;
    maint_on   = 1'b0;
    begin
      int limit;
      limit = 0;
      while ((completed != accepted || fill_jobs.size() != 0 || mshr_frees.size() != 0
          || p4_valid || p5_valid || maint_ingress_op_valid) && limit < DrainLimit) begin
        step();
        limit++;
      end
      if (limit == DrainLimit) fail($sformatf("drain stuck: %0d of %0d done", completed, accepted));
    end
    repeat (60) step();

    checks++;
    if (req_credits != ReqEntries) fail($sformatf("mesh holds %0d request credits", req_credits));
    if (wdata_credits != WdbEntries) begin
      fail($sformatf("mesh holds %0d write-data credits", wdata_credits));
    end
    if (seen_err_wdata != expected_err_wdata || seen_err_id != expected_err_id) begin
      fail("error event count differs");
    end
    if (flit_queue.size() != 0) fail("flits never sent");
    if (same_cycle_wakes == 0 || retries == 0 || fill_stalls == 0 || maint_share_slots == 0
        || expected_err_id == 0 || expected_err_wdata < 2 || hold_checks == 0
        || ahead_checks == 0 || seen_err_req == 0) begin
      fail("a case was not exercised");
    end

    $display("tb_sfl_ingress: %0d requests, %0d retries (%0d woken in the outcome cycle)",
             accepted, retries, same_cycle_wakes);
    $display(
        "tb_sfl_ingress: %0d maintenance ops, %0d fill grants, %0d stall requests, max wait %0d",
        maint_taken_count, fill_grants, fill_stalls, max_fill_wait);
    $display("tb_sfl_ingress: %0d mesh errors expected and seen",
             expected_err_wdata + expected_err_id);
    $display("tb_sfl_ingress: %0d cycles of two holders, %0d holds with younger live entries",
             hold_checks, ahead_checks);
    if (errors == 0) begin
      $display("PASS tb_sfl_ingress (%0d checks)", checks);
      $finish;
    end else begin
      $display("FAIL tb_sfl_ingress (%0d errors, %0d checks)", errors, checks);
      $fatal(1);
    end
  end

endmodule
