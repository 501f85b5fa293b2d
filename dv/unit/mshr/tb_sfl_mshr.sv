// MSHR file and fill engine test against a reference model of targets, fills and frees.
module tb_sfl_mshr;

  import sfl_pkg::*;
  import sfl_mshr_pkg::*;

  // TEST LENGTH AND RATES
  localparam int unsigned Seed = 32'h5f1_0a11;
  localparam int RandomCycles = 120000;
  localparam int DrainLimit = 20000;
  localparam int TableSize = 32;
  localparam int HotLines = 40;
  localparam int HotSets = 8;
  localparam int RateFills = 32;
  localparam int ReadFifoDepth = 4;

  localparam int KindRead = 0;
  localparam int KindPartial = 1;
  localparam int KindFull = 2;

  localparam int WdbFree = 0;
  localparam int WdbOwned = 1;  // request in the table
  localparam int WdbJoined = 2;  // write target waiting for its read
  localparam int WdbRead = 3;  // read by the engine, waiting for its free

  localparam int FillRandom = 0;
  localparam int FillAlways = 1;
  localparam int FillNever = 2;
  localparam int FillAtCycle = 3;

  // DUT PORTS
  logic                       clk;
  logic                       rst_n;
  mshr_lookup_req_t           pipe_mshr_lookup_p1;
  mshr_lookup_t               mshr_pipe_lookup_p1;
  mshr_check_t                pipe_mshr_check_p2;
  logic                       mshr_pipe_join_ok_p3;
  mshr_cmd_t                  pipe_mshr_cmd_p3;
  mshr_index_t                mshr_pipe_free_index;
  logic          [MshrBits:0] mshr_pipe_free_count;
  logic                       mshr_axi_read_req_valid;
  axi_read_req_t              mshr_axi_read_req;
  logic                       axi_mshr_read_req_ready;
  logic                       axi_mshr_read_rsp_valid;
  axi_read_rsp_t              axi_mshr_read_rsp;
  logic                       mshr_axi_read_rsp_ready;
  logic                       axi_mshr_accept_valid;
  mshr_index_t                axi_mshr_accept_tag;
  wdb_ref_t                   mshr_ingress_wdb_read;
  logic                       ingress_mshr_wdb_grant;
  wdb_data_t                  ingress_wdb_rdata;
  wdb_ref_t                   mshr_ingress_wdb_free;
  fill_write_t                mshr_data_fill;
  logic                       data_mshr_fill_ready;
  logic                       mshr_rsp_fill_push_valid;
  rsp_t                       mshr_rsp_fill_push;
  logic                       rsp_mshr_fill_freed;
  logic          [ Mshrs-1:0] mshr_freed;
  logic                       mshr_any_free;

  sfl_mshr u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pipe_mshr_lookup_p1     (pipe_mshr_lookup_p1),
      .mshr_pipe_lookup_p1     (mshr_pipe_lookup_p1),
      .pipe_mshr_check_p2      (pipe_mshr_check_p2),
      .mshr_pipe_join_ok_p3    (mshr_pipe_join_ok_p3),
      .pipe_mshr_cmd_p3        (pipe_mshr_cmd_p3),
      .mshr_pipe_free_index    (mshr_pipe_free_index),
      .mshr_pipe_free_count    (mshr_pipe_free_count),
      .mshr_axi_read_req_valid (mshr_axi_read_req_valid),
      .mshr_axi_read_req       (mshr_axi_read_req),
      .axi_mshr_read_req_ready (axi_mshr_read_req_ready),
      .axi_mshr_read_rsp_valid (axi_mshr_read_rsp_valid),
      .axi_mshr_read_rsp       (axi_mshr_read_rsp),
      .mshr_axi_read_rsp_ready (mshr_axi_read_rsp_ready),
      .axi_mshr_accept_valid   (axi_mshr_accept_valid),
      .axi_mshr_accept_tag     (axi_mshr_accept_tag),
      .mshr_ingress_wdb_read   (mshr_ingress_wdb_read),
      .ingress_mshr_wdb_grant  (ingress_mshr_wdb_grant),
      .ingress_wdb_rdata       (ingress_wdb_rdata),
      .mshr_ingress_wdb_free   (mshr_ingress_wdb_free),
      .mshr_data_fill          (mshr_data_fill),
      .data_mshr_fill_ready    (data_mshr_fill_ready),
      .mshr_rsp_fill_push_valid(mshr_rsp_fill_push_valid),
      .mshr_rsp_fill_push      (mshr_rsp_fill_push),
      .rsp_mshr_fill_freed     (rsp_mshr_fill_freed),
      .mshr_freed              (mshr_freed),
      .mshr_any_free           (mshr_any_free)
  );

  // CLOCK
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // RANDOM NUMBERS
  longint unsigned rng_state;

  function automatic longint unsigned mix64(longint unsigned value);
    longint unsigned x;
    x = value + 64'h9e3779b97f4a7c15;
    x = (x ^ (x >> 30)) * 64'hbf58476d1ce4e5b9;
    x = (x ^ (x >> 27)) * 64'h94d049bb133111eb;
    return x ^ (x >> 31);
  endfunction

  function automatic int unsigned rnd32();
    rng_state = mix64(rng_state);
    return rng_state[31:0];
  endfunction

  function automatic int rnd(int limit);
    return int'(rnd32() % unsigned'(limit));
  endfunction

  function automatic bit chance(int percent);
    return rnd(100) < percent;
  endfunction

  function automatic line_data_t rnd_line();
    line_data_t line;
    for (int w = 0; w < LineBits / 32; w++) line[32*w+:32] = rnd32();
    return line;
  endfunction

  // MEMORY SEEN THROUGH AXI
  function automatic line_data_t memory_data(line_addr_t addr);
    line_data_t line;
    for (int w = 0; w < LineBits / 64; w++) line[64*w+:64] = mix64({22'(w), addr});
    return line;
  endfunction

  function automatic poison_t memory_poison(line_addr_t addr);
    longint unsigned h;
    h = mix64({addr, 22'h2a5});
    return (h[5:0] == '0) ? poison_t'(h[15:8]) : '0;
  endfunction

  // REFERENCE MERGE, written from the poison rules of the interface
  function automatic fill_line_t model_merge(fill_line_t line, wdb_data_t write);
    fill_line_t result;
    int enabled;
    result = line;
    for (int b = 0; b < LineBytes; b++) begin
      if (write.byte_en[b]) result.data[8*b+:8] = write.data[8*b+:8];
    end
    for (int g = 0; g < Granules; g++) begin
      enabled = $countones(write.byte_en[8*g+:8]);
      if (enabled == 8) result.poison[g] = write.poison[g];
      else if (enabled != 0 && write.poison[g]) result.poison[g] = 1'b1;
    end
    return result;
  endfunction

  // MODEL STATE
  typedef struct {
    bit         live;
    bit         closed;          // its R beat has been pushed into the R FIFO
    longint     closed_at;       // cycle of that push
    bit         ar_seen;
    bit         returned;        // R beat popped
    bit         filled;
    bit         error;
    bit         bypass;
    line_addr_t addr;
    set_t       set;
    way_t       way;
    int         targets;
    int         reads;
    int         writes;
    int         reads_answered;
    int         writes_freed;
    fill_line_t line;            // memory line merged with every write joined so far
    longint     head_at;         // first cycle of its R beat at the head of the R FIFO
  } model_mshr_t;

  typedef struct {
    bit         valid;
    bit         in_flight;
    int         txn;
    int         kind;
    line_addr_t addr;
    int         wdb;
    longint     age;
    longint     ready_at;
  } model_req_t;

  typedef struct {
    bit valid;
    int slot;
    bit hit;
    int index;
  } model_op_t;

  model_mshr_t mshr                                                    [     Mshrs];
  model_req_t  req                                                     [ TableSize];
  model_op_t   stage_p1;
  model_op_t   stage_p2;
  model_op_t   stage_p3;
  wdb_data_t   wdb_mem                                                 [WdbEntries];
  int          wdb_state                                               [WdbEntries];
  int          wdb_owner                                               [WdbEntries];
  line_addr_t  hot_line                                                [  HotLines];

  // expected read responses by transaction ID
  line_data_t  expect_data                                             [int];
  poison_t     expect_poison                                           [int];
  bit          expect_error                                            [int];
  int          expect_mshr                                             [int];

  // AXI read model: beats due from memory, then the R FIFO in front of the engine
  int          axi_tag_q                                               [         $];
  longint      axi_due_q                                               [         $];
  int          axi_fifo_q                                              [         $];
  bit          axi_presenting;
  int          axi_present_tag;
  bit          axi_auto;
  bit          axi_burst;
  int          axi_force_tag;
  longint      axi_force_at;
  int          axi_ready_percent;

  // environment knobs
  bit          gen_enable;
  bit          force_error;
  int          bypass_percent;
  int          issue_percent;
  int          fill_mode;
  longint      fill_at;
  int          grant_percent;
  int          credit_percent;
  int          fill_queue_count;
  bit          wdb_served_q;
  int          wdb_served_index_q;

  // bookkeeping
  int unsigned seed_arg;
  longint      cycle;
  longint      age_counter;
  int          next_txn;
  int          errors;
  int          checks;
  bit          probe_valid;
  int          probe_index;
  bit          probe_write;
  mshr_check_t check_p3;  // the check driven in the previous cycle, now in P3
  bit          probe_valid_p3;
  int          probe_index_p3;
  bit          predicted_join;
  int          dr1_probe_slot;
  int          dr1_result;  // 0 not seen, 1 join refused, 2 join taken
  int          dr2_offset;
  int          dr2_slot;
  int          dr2_result;
  longint      fill_accept_cycle                                       [         $];
  bit          rate_watch;
  int          latency_index;
  longint      latency_fill;
  longint      latency_freed;

  // coverage counters
  int          cov_joins;
  int          cov_join_refused;
  int          cov_claim_refused;
  int          cov_push_refused;
  int          cov_completion_probe;
  int          cov_full_mshr;
  int          cov_error_mixed;
  int          cov_bypass_fills;
  int          cov_fills;
  int          cov_responses;
  int          cov_wdb_hold;
  int          cov_no_free;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("[%0t] ERROR cycle %0d: %s", $time, cycle, message);
  endtask

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endtask

  // REQUESTS
  function automatic int free_req_slot();
    for (int i = 0; i < TableSize; i++) if (!req[i].valid) return i;
    return -1;
  endfunction

  function automatic int free_wdb();
    for (int i = 0; i < WdbEntries; i++) if (wdb_state[i] == WdbFree) return i;
    return -1;
  endfunction

  function automatic wdb_data_t rnd_write(int kind);
    wdb_data_t write;
    write.data   = rnd_line();
    write.poison = chance(20) ? poison_t'(rnd32()) : '0;
    if (kind == KindFull) begin
      write.byte_en = '1;
    end else begin
      for (int g = 0; g < Granules; g++) begin
        case (rnd(
            4
        ))
          0: write.byte_en[8*g+:8] = '0;
          1: write.byte_en[8*g+:8] = '1;
          default: write.byte_en[8*g+:8] = 8'(rnd32());
        endcase
      end
    end
    return write;
  endfunction

  // Adds a request to the table; returns its slot or -1.
  function automatic int add_request(int kind, line_addr_t addr);
    int slot;
    int entry;
    slot = free_req_slot();
    if (slot < 0) return -1;
    entry = -1;
    if (kind != KindRead) begin
      entry = free_wdb();
      if (entry < 0) return -1;
      wdb_state[entry] = WdbOwned;
      wdb_mem[entry]   = rnd_write(kind);
    end
    req[slot].valid = 1'b1;
    req[slot].in_flight = 1'b0;
    req[slot].txn = next_txn;
    req[slot].kind = kind;
    req[slot].addr = addr;
    req[slot].wdb = entry;
    req[slot].age = age_counter;
    req[slot].ready_at = cycle;
    next_txn = (next_txn + 1) % (1 << TxnIdBits);
    age_counter++;
    return slot;
  endfunction

  function automatic line_addr_t pick_line();
    line_addr_t addr;
    if (chance(70)) return hot_line[rnd(HotLines)];
    addr = line_addr_t'({rnd32(), rnd32()});
    return addr;
  endfunction

  task automatic generate_request();
    int kind;
    int slot;
    int roll;
    roll = rnd(100);
    kind = (roll < 60) ? KindRead : (roll < 85) ? KindPartial : KindFull;
    slot = add_request(kind, pick_line());
    if (slot < 0) return;
  endtask

  function automatic bit table_empty();
    for (int i = 0; i < TableSize; i++) if (req[i].valid) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int live_count();
    int count;
    count = 0;
    for (int i = 0; i < Mshrs; i++) if (mshr[i].live) count++;
    return count;
  endfunction

  // Oldest request ready to issue: not in flight, no older same-line request, set interlock.
  function automatic int pick_request();
    int best;
    bit blocked;
    best = -1;
    for (int i = 0; i < TableSize; i++) begin
      if (!req[i].valid || req[i].in_flight || req[i].ready_at > cycle) continue;
      blocked = 1'b0;
      for (int j = 0; j < TableSize; j++) begin
        if (j != i && req[j].valid && req[j].addr == req[i].addr && req[j].age < req[i].age)
          blocked = 1'b1;
      end
      if (stage_p1.valid && line_set(req[stage_p1.slot].addr) == line_set(req[i].addr))
        blocked = 1'b1;
      if (stage_p2.valid && line_set(req[stage_p2.slot].addr) == line_set(req[i].addr))
        blocked = 1'b1;
      if (blocked) continue;
      if (best < 0 || req[i].age < req[best].age) best = i;
    end
    return best;
  endfunction

  // MODEL LOOKUPS
  function automatic int model_find(line_addr_t addr);
    for (int i = 0; i < Mshrs; i++) if (mshr[i].live && mshr[i].addr == addr) return i;
    return -1;
  endfunction

  function automatic way_mask_t model_reserved(set_t set);
    way_mask_t ways;
    ways = '0;
    for (int i = 0; i < Mshrs; i++) begin
      if (mshr[i].live && !mshr[i].bypass && mshr[i].set == set) ways[mshr[i].way] = 1'b1;
    end
    return ways;
  endfunction

  function automatic int model_reserving(set_t set, way_t way);
    for (int i = 0; i < Mshrs; i++) begin
      if (mshr[i].live && !mshr[i].bypass && mshr[i].set == set && mshr[i].way == way) return i;
    end
    return -1;
  endfunction

  // set and way probes, made in cycles with no request lookup
  logic probe_by_way;
  set_t probe_set;
  way_t probe_way;
  int   cov_by_way_hits = 0;

  // An entry takes no join from the cycle after its R beat is pushed into the R FIFO.
  function automatic bit model_join_ok(int index, line_addr_t addr, bit is_write);
    if (!mshr[index].live || mshr[index].closed) return 1'b0;
    if (mshr[index].addr != addr) return 1'b0;
    if (mshr[index].targets >= MshrTargets) return 1'b0;
    if (mshr[index].bypass && is_write) return 1'b0;
    return 1'b1;
  endfunction

  // Records one target into the model; a read's response is fixed here.
  task automatic model_add_target(int index, int slot);
    if (req[slot].kind == KindRead) begin
      expect_data[req[slot].txn]   = mshr[index].line.data;
      expect_poison[req[slot].txn] = mshr[index].line.poison;
      expect_error[req[slot].txn]  = mshr[index].error;
      expect_mshr[req[slot].txn]   = index;
      mshr[index].reads++;
    end else begin
      mshr[index].line = model_merge(mshr[index].line, wdb_mem[req[slot].wdb]);
      wdb_state[req[slot].wdb] = WdbJoined;
      wdb_owner[req[slot].wdb] = index;
      mshr[index].writes++;
    end
    mshr[index].targets++;
  endtask

  // AXI BEAT CONTENTS
  function automatic axi_read_rsp_t axi_beat(int tag);
    axi_read_rsp_t beat;
    beat.tag   = MshrBits'(tag);
    beat.error = mshr[tag].error;
    if (mshr[tag].error) begin
      beat.data   = ~memory_data(mshr[tag].addr);
      beat.poison = poison_t'(rnd32());
    end else begin
      beat.data   = memory_data(mshr[tag].addr);
      beat.poison = memory_poison(mshr[tag].addr);
    end
    return beat;
  endfunction

  // DRIVE: inputs that depend only on model state
  task automatic drive_inputs();
    int pick;
    int due;
    // P1 lookup
    pipe_mshr_lookup_p1 = '0;
    probe_by_way = 1'b0;
    if (stage_p1.valid) begin
      pipe_mshr_lookup_p1.valid = 1'b1;
      pipe_mshr_lookup_p1.addr  = req[stage_p1.slot].addr;
      pipe_mshr_lookup_p1.set   = line_set(req[stage_p1.slot].addr);
    end else if (chance(50)) begin
      // a reserved way half of the time, any set and way otherwise
      probe_by_way = 1'b1;
      probe_set = set_t'(rnd32());
      probe_way = way_t'(rnd32());
      pick = rnd(Mshrs);
      if (chance(50) && mshr[pick].live && !mshr[pick].bypass) begin
        probe_set = mshr[pick].set;
        probe_way = mshr[pick].way;
      end
      pipe_mshr_lookup_p1.valid  = 1'b1;
      pipe_mshr_lookup_p1.by_way = 1'b1;
      pipe_mshr_lookup_p1.way    = probe_way;
      pipe_mshr_lookup_p1.set    = probe_set;
      pipe_mshr_lookup_p1.addr   = line_addr_t'({rnd32(), rnd32()});
    end

    // R FIFO head, held until taken. A beat pushed in this cycle is not at the head before the
    // next one.
    axi_presenting = axi_fifo_q.size() != 0;
    if (axi_presenting) begin
      axi_present_tag   = axi_fifo_q[0];
      axi_mshr_read_rsp = axi_beat(axi_present_tag);
    end
    axi_mshr_read_rsp_valid = axi_presenting;

    // R beat from memory pushed into the FIFO
    axi_mshr_accept_valid = 1'b0;
    axi_mshr_accept_tag = '0;
    if (axi_fifo_q.size() < ReadFifoDepth && axi_tag_q.size() != 0) begin
      pick = -1;
      if (axi_force_tag >= 0 && axi_force_at == cycle) begin
        for (int i = 0; i < axi_tag_q.size(); i++) if (axi_tag_q[i] == axi_force_tag) pick = i;
        axi_force_tag = -1;
      end else if (axi_burst) begin
        pick = 0;
      end else if (axi_auto && chance(70)) begin
        due = 0;
        for (int i = 0; i < axi_tag_q.size(); i++) if (axi_due_q[i] <= cycle) due++;
        if (due != 0) begin
          due = rnd(due);
          for (int i = 0; i < axi_tag_q.size(); i++) begin
            if (axi_due_q[i] <= cycle) begin
              if (due == 0 && pick < 0) pick = i;
              due--;
            end
          end
        end
      end
      if (pick >= 0) begin
        axi_mshr_accept_valid = 1'b1;
        axi_mshr_accept_tag = MshrBits'(axi_tag_q[pick]);
        axi_tag_q.delete(pick);
        axi_due_q.delete(pick);
      end
    end
    axi_mshr_read_req_ready = chance(axi_ready_percent);

    // P3 join check of the check driven a cycle earlier
    predicted_join = check_p3.valid &&
        model_join_ok(int'(check_p3.index), check_p3.addr, check_p3.is_write);

    // write-data buffer port
    ingress_mshr_wdb_grant = chance(grant_percent);
    if (wdb_served_q) ingress_wdb_rdata = wdb_mem[wdb_served_index_q];
    else
      ingress_wdb_rdata = '{data: rnd_line(), byte_en: {rnd32(), rnd32()}, poison: 8'(rnd32())};

    // data-array fill port
    case (fill_mode)
      FillAlways: data_mshr_fill_ready = 1'b1;
      FillNever: data_mshr_fill_ready = 1'b0;
      FillAtCycle: data_mshr_fill_ready = cycle == fill_at;
      default: data_mshr_fill_ready = chance(60);
    endcase

    // fill-response queue drains
    rsp_mshr_fill_freed = fill_queue_count != 0 && chance(credit_percent);
    pipe_mshr_cmd_p3 = '0;

    // P2 check, or a probe when P2 holds no hit. The pipe never stalls here.
    probe_valid = 1'b0;
    pipe_mshr_check_p2 = '0;
    pipe_mshr_check_p2.advance = 1'b1;
    pipe_mshr_check_p2.valid = 1'b1;
    if (stage_p2.valid && stage_p2.hit) begin
      pipe_mshr_check_p2.index = MshrBits'(stage_p2.index);
      pipe_mshr_check_p2.addr = req[stage_p2.slot].addr;
      pipe_mshr_check_p2.is_write = req[stage_p2.slot].kind != KindRead;
    end else begin
      // the entry whose fill is written now, so freed in the probe's P3 cycle, first, else a
      // closed entry or any entry
      probe_index = rnd(Mshrs);
      if (chance(50)) begin
        for (int i = 0; i < Mshrs; i++) if (mshr[i].live && mshr[i].closed) probe_index = i;
      end
      if (mshr_data_fill.valid && data_mshr_fill_ready) begin
        for (int i = 0; i < Mshrs; i++) begin
          if (mshr[i].live && !mshr[i].bypass && mshr[i].set == mshr_data_fill.set &&
              mshr[i].way == mshr_data_fill.way)
            probe_index = i;
        end
      end
      probe_valid = 1'b1;
      probe_write = chance(30);
      pipe_mshr_check_p2.index = MshrBits'(probe_index);
      pipe_mshr_check_p2.addr = chance(80) ? mshr[probe_index].addr : pick_line();
      pipe_mshr_check_p2.is_write = probe_write;
      // the set interlock keeps the line of a P2 check out of P3
      if (stage_p3.valid && pipe_mshr_check_p2.addr == req[stage_p3.slot].addr) begin
        pipe_mshr_check_p2.addr[0] = !pipe_mshr_check_p2.addr[0];
      end
    end
  endtask

  // DECIDE: the P3 command, honouring the join check
  bit decided_join;
  bit decided_alloc;
  bit decided_retry;
  bit decided_done;

  task automatic decide_p3();
    int slot;
    way_mask_t taken;
    int way_pick;
    int free_ways;
    decided_join = 1'b0;
    decided_alloc = 1'b0;
    decided_retry = 1'b0;
    decided_done = 1'b0;
    pipe_mshr_cmd_p3 = '0;
    if (!stage_p3.valid) return;
    slot = stage_p3.slot;
    pipe_mshr_cmd_p3.addr = req[slot].addr;
    pipe_mshr_cmd_p3.set = line_set(req[slot].addr);
    pipe_mshr_cmd_p3.target.is_write = req[slot].kind != KindRead;
    pipe_mshr_cmd_p3.target.txn_id = TxnIdBits'(req[slot].txn);
    pipe_mshr_cmd_p3.target.wdb_index = (req[slot].wdb >= 0) ? WdbBits'(req[slot].wdb) : '0;
    if (stage_p3.hit) begin
      if (mshr_pipe_join_ok_p3) begin
        pipe_mshr_cmd_p3.valid = 1'b1;
        pipe_mshr_cmd_p3.allocate = 1'b0;
        pipe_mshr_cmd_p3.index = MshrBits'(stage_p3.index);
        decided_join = 1'b1;
      end else begin
        decided_retry = 1'b1;
      end
    end else if (req[slot].kind == KindFull) begin
      // a full-line write miss needs no fetch
      decided_done = 1'b1;
    end else if (mshr_pipe_free_count == '0) begin
      decided_retry = 1'b1;
      cov_no_free++;
    end else begin
      pipe_mshr_cmd_p3.bypass = req[slot].kind == KindRead && chance(bypass_percent);
      taken = model_reserved(pipe_mshr_cmd_p3.set);
      free_ways = Ways - $countones(taken);
      if (!pipe_mshr_cmd_p3.bypass && free_ways == 0) begin
        decided_retry = 1'b1;
      end else begin
        way_pick = rnd(Ways);
        while (!pipe_mshr_cmd_p3.bypass && taken[way_pick]) way_pick = (way_pick + 1) % Ways;
        pipe_mshr_cmd_p3.way = WayBits'(way_pick);
        pipe_mshr_cmd_p3.valid = 1'b1;
        pipe_mshr_cmd_p3.allocate = 1'b1;
        pipe_mshr_cmd_p3.index = mshr_pipe_free_index;
        decided_alloc = 1'b1;
      end
    end
  endtask

  // SAMPLE: checks of this cycle, then model updates for the edge
  task automatic sample ();
    int slot;
    int index;
    int txn;
    int found;
    int new_slot;
    model_op_t picked;
    way_mask_t expected_ways;

    // lookup
    if (stage_p1.valid) begin
      index = model_find(req[stage_p1.slot].addr);
      expected_ways = model_reserved(line_set(req[stage_p1.slot].addr));
      check(mshr_pipe_lookup_p1.hit == (index >= 0), "lookup hit differs from the model");
      if (index >= 0) check(int'(mshr_pipe_lookup_p1.index) == index, "lookup index differs");
      check(mshr_pipe_lookup_p1.reserved_ways == expected_ways, "reserved ways differ");
      stage_p1.hit   = index >= 0;
      stage_p1.index = index;
    end else if (probe_by_way) begin
      index = model_reserving(probe_set, probe_way);
      check(mshr_pipe_lookup_p1.hit == (index >= 0), "way lookup hit differs from the model");
      if (index >= 0) check(int'(mshr_pipe_lookup_p1.index) == index, "way lookup index differs");
      check(mshr_pipe_lookup_p1.reserved_ways == model_reserved(probe_set),
            "reserved ways of a way lookup differ");
      if (index >= 0) cov_by_way_hits++;
    end else begin
      check(!mshr_pipe_lookup_p1.hit, "lookup hit without a lookup");
    end

    // join check and probes
    check(mshr_pipe_join_ok_p3 == predicted_join, $sformatf(
          "join check index %0d gave %0d, model %0d",
          check_p3.index,
          mshr_pipe_join_ok_p3,
          predicted_join
          ));
    if (probe_valid_p3 && mshr_freed[probe_index_p3]) begin
      cov_completion_probe++;
      check(!mshr_pipe_join_ok_p3, "DR-1: join accepted in the cycle of the fill completion");
    end
    if (axi_mshr_read_rsp_valid && check_p3.valid && check_p3.index == axi_mshr_read_rsp.tag &&
        mshr[axi_present_tag].live && mshr[axi_present_tag].addr == check_p3.addr &&
        mshr[axi_present_tag].targets < MshrTargets &&
        !(mshr[axi_present_tag].bypass && check_p3.is_write)) begin
      cov_claim_refused++;
      check(!mshr_pipe_join_ok_p3, "DR-2: join accepted in the claim cycle");
    end
    if (check_p3.valid && mshr[check_p3.index].live && mshr[check_p3.index].closed &&
        mshr[check_p3.index].closed_at == cycle - 1 && mshr[check_p3.index].addr == check_p3.addr &&
        mshr[check_p3.index].targets < MshrTargets &&
        !(mshr[check_p3.index].bypass && check_p3.is_write)) begin
      cov_push_refused++;
      check(!mshr_pipe_join_ok_p3, "join accepted the cycle after the R beat's push");
    end

    // directed probes
    if (stage_p3.valid && stage_p3.slot == dr1_probe_slot) begin
      dr1_result = mshr_pipe_join_ok_p3 ? 2 : 1;
      dr1_probe_slot = -1;
    end
    if (stage_p3.valid && stage_p3.slot == dr2_slot) begin
      dr2_result = mshr_pipe_join_ok_p3 ? 2 : 1;
      dr2_slot   = -1;
    end

    // free list
    check(int'(mshr_pipe_free_count) == Mshrs - live_count(), "free count differs");
    check(mshr_any_free == (live_count() < Mshrs), "any-free level differs");
    if (mshr_pipe_free_count != '0) begin
      check(!mshr[mshr_pipe_free_index].live, "free index names a live entry");
    end

    // P3 outcome
    if (stage_p3.valid) begin
      slot = stage_p3.slot;
      if (decided_join) begin
        model_add_target(stage_p3.index, slot);
        if (mshr[stage_p3.index].targets == MshrTargets) cov_full_mshr++;
        cov_joins++;
        req[slot].valid = 1'b0;
      end else if (decided_alloc) begin
        index = int'(mshr_pipe_free_index);
        mshr[index] = '{default: 0};
        mshr[index].live = 1'b1;
        mshr[index].error = force_error || chance(6);
        force_error = 1'b0;
        mshr[index].bypass = pipe_mshr_cmd_p3.bypass;
        mshr[index].addr = req[slot].addr;
        mshr[index].set = pipe_mshr_cmd_p3.set;
        mshr[index].way = pipe_mshr_cmd_p3.way;
        mshr[index].line.data = mshr[index].error ? ~memory_data(req[slot].addr) :
            memory_data(req[slot].addr);
        mshr[index].line.poison = mshr[index].error ? '1 : memory_poison(req[slot].addr);
        model_add_target(index, slot);
        req[slot].valid = 1'b0;
      end else if (decided_done) begin
        wdb_state[req[slot].wdb] = WdbFree;
        req[slot].valid = 1'b0;
      end else begin
        if (stage_p3.hit) cov_join_refused++;
        req[slot].in_flight = 1'b0;
        req[slot].ready_at  = cycle + 1 + longint'(rnd(6));
      end
    end

    if (axi_mshr_read_rsp_valid && mshr[axi_present_tag].head_at == 0) begin
      mshr[axi_present_tag].head_at = cycle;
    end

    // R FIFO pop, then push, which closes its entry
    if (axi_mshr_read_rsp_valid && mshr_axi_read_rsp_ready) begin
      check(mshr[axi_present_tag].live && !mshr[axi_present_tag].returned,
            "R beat taken for an entry not fetching");
      mshr[axi_present_tag].returned = 1'b1;
      void'(axi_fifo_q.pop_front());
    end
    if (axi_mshr_accept_valid) begin
      index = int'(axi_mshr_accept_tag);
      mshr[index].closed = 1'b1;
      mshr[index].closed_at = cycle;
      axi_fifo_q.push_back(index);
    end
    axi_presenting = axi_fifo_q.size() != 0;

    // AR
    if (mshr_axi_read_req_valid && axi_mshr_read_req_ready) begin
      index = int'(mshr_axi_read_req.tag);
      check(mshr[index].live && !mshr[index].ar_seen && mshr[index].addr == mshr_axi_read_req.addr,
            "AXI read request not matching an allocation");
      mshr[index].ar_seen = 1'b1;
      axi_tag_q.push_back(index);
      axi_due_q.push_back(cycle + 2 + longint'(rnd(90)));
    end

    // write-data buffer reads and frees
    wdb_served_q = 1'b0;
    if (mshr_ingress_wdb_read.valid && ingress_mshr_wdb_grant) begin
      index = int'(mshr_ingress_wdb_read.index);
      check(wdb_state[index] == WdbJoined && mshr[wdb_owner[index]].returned,
            "write-data read of an entry not waiting for its merge");
      wdb_state[index] = WdbRead;
      wdb_served_q = 1'b1;
      wdb_served_index_q = index;
    end
    if (mshr_ingress_wdb_read.valid && !ingress_mshr_wdb_grant) cov_wdb_hold++;
    if (mshr_ingress_wdb_free.valid) begin
      index = int'(mshr_ingress_wdb_free.index);
      check(wdb_state[index] == WdbRead, "write-data free of an entry not read");
      wdb_state[index] = WdbFree;
      mshr[wdb_owner[index]].writes_freed++;
    end

    // fill responses
    if (mshr_rsp_fill_push_valid) begin
      txn = int'(mshr_rsp_fill_push.header.txn_id);
      cov_responses++;
      if (!expect_data.exists(txn)) begin
        fail($sformatf("unexpected fill response txn %0d", txn));
      end else begin
        check(mshr_rsp_fill_push.header.opcode == RSP_READ_DATA, "fill response opcode");
        check(mshr_rsp_fill_push.data == expect_data[txn], $sformatf(
              "fill response data txn %0d", txn));
        check(mshr_rsp_fill_push.poison == expect_poison[txn], $sformatf(
              "fill response poison txn %0d: %h expected %h",
              txn,
              mshr_rsp_fill_push.poison,
              expect_poison[txn]
              ));
        check((mshr_rsp_fill_push.header.status == STATUS_ERROR) == expect_error[txn],
              "fill response status");
        mshr[expect_mshr[txn]].reads_answered++;
        expect_data.delete(txn);
        expect_poison.delete(txn);
        expect_error.delete(txn);
        expect_mshr.delete(txn);
      end
    end
    fill_queue_count += int'(mshr_rsp_fill_push_valid) - int'(rsp_mshr_fill_freed);
    check(fill_queue_count <= FillRspEntries, "fill-response queue overflow");

    // line install
    if (mshr_data_fill.valid && data_mshr_fill_ready) begin
      found = -1;
      for (int i = 0; i < Mshrs; i++) begin
        if (mshr[i].live && !mshr[i].bypass && mshr[i].set == mshr_data_fill.set &&
            mshr[i].way == mshr_data_fill.way)
          found = i;
      end
      if (found < 0) begin
        fail("fill write for a set and way no entry reserved");
      end else begin
        check(mshr[found].returned && !mshr[found].filled, "fill write before the R beat or twice");
        check(mshr_data_fill.data == mshr[found].line.data, "installed line data");
        check(mshr_data_fill.poison == mshr[found].line.poison, "installed line poison");
        mshr[found].filled = 1'b1;
        if (found == latency_index) latency_fill = cycle - mshr[found].head_at;
        cov_fills++;
        if (mshr[found].error && mshr[found].reads != 0 && mshr[found].writes != 0)
          cov_error_mixed++;
      end
      fill_accept_cycle.push_back(cycle);
    end

    // frees
    for (int i = 0; i < Mshrs; i++) begin
      if (mshr_freed[i]) begin
        check(mshr[i].live && mshr[i].returned && (mshr[i].bypass || mshr[i].filled), $sformatf(
              "entry %0d freed before its fill", i));
        check(mshr[i].reads_answered == mshr[i].reads, "entry freed with reads unanswered");
        check(mshr[i].writes_freed == mshr[i].writes, "entry freed with write data held");
        if (mshr[i].bypass) cov_bypass_fills++;
        if (i == latency_index) latency_freed = cycle - mshr[i].head_at;
        mshr[i].live = 1'b0;
      end
    end

    // pipe advance and next pick
    if (gen_enable && chance(50)) generate_request();
    picked = '{valid: 1'b0, slot: -1, hit: 1'b0, index: -1};
    if (chance(issue_percent)) begin
      new_slot = pick_request();
      if (new_slot >= 0) begin
        picked.valid = 1'b1;
        picked.slot = new_slot;
        req[new_slot].in_flight = 1'b1;
      end
    end
    stage_p3 = stage_p2;
    stage_p2 = stage_p1;
    stage_p1 = picked;
    check_p3 = pipe_mshr_check_p2;
    probe_valid_p3 = probe_valid;
    probe_index_p3 = probe_index;
  endtask

  // CYCLE LOOP
  initial begin
    seed_arg = Seed;
    if ($value$plusargs("seed=%d", seed_arg)) $display("seed %0d", seed_arg);
    rng_state = 64'(seed_arg);
    errors = 0;
    checks = 0;
    cycle = 0;
    age_counter = 0;
    next_txn = 0;
    gen_enable = 1'b0;
    force_error = 1'b0;
    issue_percent = 85;
    fill_mode = FillRandom;
    grant_percent = 50;
    credit_percent = 60;
    axi_auto = 1'b1;
    axi_burst = 1'b0;
    axi_force_tag = -1;
    axi_ready_percent = 70;
    axi_presenting = 1'b0;
    axi_mshr_accept_valid = 1'b0;
    axi_mshr_accept_tag = '0;
    fill_queue_count = 0;
    wdb_served_q = 1'b0;
    dr1_probe_slot = -1;
    dr2_slot = -1;
    rate_watch = 1'b0;
    latency_index = -1;
    for (int i = 0; i < Mshrs; i++) mshr[i] = '{default: 0};
    for (int i = 0; i < TableSize; i++) req[i] = '{default: 0};
    for (int i = 0; i < WdbEntries; i++) wdb_state[i] = WdbFree;
    for (int i = 0; i < HotLines; i++) begin
      hot_line[i] = line_from_tag(tag_t'({rnd32(), rnd32()}), set_t'(rnd(HotSets) * 97));
    end
    stage_p1 = '{valid: 1'b0, slot: -1, hit: 1'b0, index: -1};
    stage_p2 = stage_p1;
    stage_p3 = stage_p1;
    pipe_mshr_lookup_p1 = '0;
    pipe_mshr_check_p2 = '0;
    check_p3 = '0;
    probe_valid_p3 = 1'b0;
    probe_index_p3 = 0;
    pipe_mshr_cmd_p3 = '0;
    axi_mshr_read_req_ready = 1'b0;
    axi_mshr_read_rsp_valid = 1'b0;
    axi_mshr_read_rsp = '0;
    ingress_mshr_wdb_grant = 1'b0;
    ingress_wdb_rdata = '0;
    data_mshr_fill_ready = 1'b0;
    rsp_mshr_fill_freed = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    forever begin
      @(posedge clk);
      cycle++;
      #1 drive_inputs();
      #2 decide_p3();
      #2 sample ();
    end
  end

  // DIRECTED SEQUENCES AND PHASES
  task automatic next_cycle();
    @(posedge clk);
    #8;
  endtask

  task automatic wait_quiet(string phase);
    int waited;
    waited = 0;
    while (!(table_empty() && live_count() == 0 && axi_tag_q.size() == 0 && !axi_presenting &&
             !stage_p1.valid && !stage_p2.valid && !stage_p3.valid && fill_queue_count == 0)) begin
      next_cycle();
      waited++;
      if (waited > DrainLimit) begin
        fail($sformatf(
             "%s: no drain after %0d cycles (live %0d, table empty %0d)",
             phase,
             DrainLimit,
             live_count(),
             table_empty()
             ));
        return;
      end
    end
  endtask

  task automatic set_friendly();
    fill_mode = FillAlways;
    grant_percent = 100;
    credit_percent = 100;
    axi_ready_percent = 100;
    issue_percent = 100;
    bypass_percent = 0;
  endtask

  task automatic set_random();
    fill_mode = FillRandom;
    grant_percent = 50;
    credit_percent = 60;
    axi_ready_percent = 70;
    issue_percent = 85;
    bypass_percent = 12;
    axi_auto = 1'b1;
    axi_burst = 1'b0;
  endtask

  function automatic line_addr_t line_in_set(int set);
    return line_from_tag(tag_t'({rnd32(), rnd32()}), set_t'(set));
  endfunction

  // DR-2: sweep the join P3 cycle against the cycle the R beat is pushed into the R FIFO. The
  // join is taken when its P3 is no later than the push cycle, and the beat reaches the engine
  // after it.
  task automatic directed_claim_sweep();
    line_addr_t line;
    int slot;
    int index;
    for (int offset = -3; offset <= 3; offset++) begin
      for (int write = 0; write < 2; write++) begin
        wait_quiet("claim sweep");
        set_friendly();
        axi_auto = 1'b0;
        line = line_in_set(300 + offset + 3);
        slot = add_request((write != 0) ? KindPartial : KindRead, line);
        repeat (8) next_cycle();
        index = model_find(line);
        check(index >= 0 && mshr[index].ar_seen, "claim sweep: allocation missing");
        slot = add_request((write != 0) ? KindPartial : KindRead, line);
        // added now, picked next cycle, P1 one cycle later, P3 two after that
        dr2_slot = slot;
        dr2_result = 0;
        axi_force_tag = index;
        axi_force_at = cycle + 4 + longint'(offset);
        repeat (8) next_cycle();
        check(dr2_result != 0, "claim sweep: the join never reached P3");
        if (offset < 0)
          check(dr2_result == 1, $sformatf(
                "DR-2: join %0d cycles after the push was accepted", -offset));
        else
          check(dr2_result == 2, $sformatf(
                "claim sweep: join %0d cycles before the push refused", offset));
        axi_auto = 1'b1;
        dr2_slot = -1;
      end
    end
    axi_auto = 1'b1;
  endtask

  // DR-1: entry freed and reallocated between a request's P1 and P3
  task automatic directed_realloc();
    line_addr_t line_x;
    line_addr_t line_z;
    int slot;
    longint start;
    wait_quiet("realloc");
    set_friendly();
    axi_auto = 1'b0;
    fill_mode = FillNever;
    line_x = line_in_set(500);
    line_z = line_in_set(700);
    slot = add_request(KindRead, line_x);
    repeat (8) next_cycle();
    check(model_find(line_x) == 0, "realloc: first allocation did not take entry 0");
    axi_force_tag = 0;
    axi_force_at  = cycle + 1;
    repeat (10) next_cycle();
    check(mshr_data_fill.valid && mshr[0].returned, "realloc: fill write not waiting");
    // Z reaches P1 in cycle start + 2 while its fill is written, X one cycle later
    start = cycle;
    slot = add_request(KindRead, line_z);
    fill_mode = FillAtCycle;
    fill_at = start + 2;
    next_cycle();
    slot = add_request(KindPartial, line_x);
    dr1_probe_slot = slot;
    dr1_result = 0;
    repeat (8) next_cycle();
    check(model_find(line_z) == 0, "realloc: the second miss did not reuse entry 0");
    check(dr1_result == 1, $sformatf(
          "DR-1: stale join on a reallocated entry (result %0d)", dr1_result));
    fill_mode = FillAlways;
    axi_auto  = 1'b1;
  endtask

  // One single-read-target fill per cycle
  task automatic directed_rate();
    longint first;
    int consecutive;
    wait_quiet("rate");
    set_friendly();
    axi_auto = 1'b0;
    for (int i = 0; i < RateFills; i++) begin
      void'(add_request(KindRead, line_in_set(1000 + 3 * i)));
    end
    while (axi_tag_q.size() < RateFills) begin
      next_cycle();
    end
    fill_accept_cycle.delete();
    axi_burst = 1'b1;
    while (fill_accept_cycle.size() < RateFills) begin
      next_cycle();
    end
    axi_burst = 1'b0;
    axi_auto = 1'b1;
    first = fill_accept_cycle[0];
    consecutive = 1;
    for (int i = 1; i < RateFills; i++) begin
      if (fill_accept_cycle[i] == fill_accept_cycle[i-1] + 1) consecutive++;
    end
    check(consecutive == RateFills, $sformatf(
          "fill rate: %0d of %0d fills on consecutive cycles", consecutive, RateFills));
    $display("fill rate: %0d fills in %0d cycles", RateFills,
             fill_accept_cycle[RateFills-1] - first + 1);
  endtask

  // Fill latency of a lone miss with every port ready, from the stages of the fill engine: the
  // line is written in F4 and the freed pulse comes in F5, counted from F0, the first cycle of
  // the R beat at the head.
  task automatic directed_latency();
    string kind_name[2] = '{"read target", "write target"};
    line_addr_t line;
    int index;
    for (int kind = KindRead; kind <= KindPartial; kind++) begin
      wait_quiet("latency");
      set_friendly();
      axi_auto = 1'b0;
      line = line_in_set(1700 + kind);
      void'(add_request(kind, line));
      repeat (8) next_cycle();
      index = model_find(line);
      check(index >= 0 && mshr[index].ar_seen, "latency: allocation missing");
      latency_index = index;
      latency_fill = -1;
      latency_freed = -1;
      axi_force_tag = index;
      axi_force_at = cycle + 1;
      repeat (12) next_cycle();
      check(latency_fill == 4, $sformatf(
            "fill latency: line written %0d cycles after F0, the stages give 4", latency_fill));
      check(latency_freed == 5, $sformatf(
            "fill latency: entry freed %0d cycles after F0, the stages give 5", latency_freed));
      $display("fill latency, %s: written in F0 + %0d, freed in F0 + %0d", kind_name[kind],
               latency_fill, latency_freed);
      latency_index = -1;
      axi_auto = 1'b1;
    end
  endtask

  // AXI error with mixed targets, the first a partial write
  task automatic directed_error();
    line_addr_t line;
    int index;
    int kinds[6] = '{KindPartial, KindRead, KindFull, KindRead, KindPartial, KindRead};
    wait_quiet("error");
    set_friendly();
    axi_auto = 1'b0;
    force_error = 1'b1;
    line = line_in_set(1500);
    for (int i = 0; i < 6; i++) void'(add_request(kinds[i], line));
    repeat (40) next_cycle();
    index = model_find(line);
    check(index >= 0 && mshr[index].targets == 6 && mshr[index].error,
          "error test: targets did not all join");
    axi_auto = 1'b1;
    wait_quiet("error end");
    check(cov_error_mixed > 0, "error test: no mixed-target error fill");
  endtask

  initial begin
    wait (rst_n);
    next_cycle();

    $display("phase directed_claim_sweep at cycle %0d", cycle);
    directed_claim_sweep();
    $display("phase directed_realloc at cycle %0d", cycle);
    directed_realloc();
    $display("phase directed_rate at cycle %0d", cycle);
    directed_rate();
    $display("phase directed_latency at cycle %0d", cycle);
    directed_latency();
    $display("phase directed_error at cycle %0d", cycle);
    directed_error();

    wait_quiet("random start");
    set_random();
    gen_enable = 1'b1;
    repeat (RandomCycles / 2) next_cycle();
    // a stretch of heavy backpressure everywhere
    fill_mode = FillRandom;
    grant_percent = 15;
    credit_percent = 20;
    axi_ready_percent = 30;
    repeat (RandomCycles / 4) next_cycle();
    set_random();
    repeat (RandomCycles / 4) next_cycle();
    gen_enable = 1'b0;
    wait_quiet("final drain");
    // the last free pulse reaches the free count at the next edge
    next_cycle();

    // END CHECKS
    check(expect_data.size() == 0, $sformatf("%0d read responses never came", expect_data.size()));
    for (int i = 0; i < WdbEntries; i++) check(wdb_state[i] == WdbFree, "write-data entry leaked");
    check(mshr_pipe_free_count == (MshrBits + 1)'(Mshrs), "entries still busy at the end");
    check(cov_completion_probe > 0, "coverage: no probe in a fill-completion cycle");
    check(cov_claim_refused > 0, "coverage: no join refused in a claim cycle");
    check(cov_push_refused > 0, "coverage: no join refused the cycle after a push");
    check(cov_full_mshr > 0, "coverage: no entry reached 8 targets");
    check(cov_error_mixed > 0, "coverage: no AXI error fill with mixed targets");
    check(cov_bypass_fills > 0, "coverage: no bypass fill");
    check(cov_no_free > 0, "coverage: entries never ran out");
    check(cov_wdb_hold > 0, "coverage: write-data read never waited");
    check(cov_by_way_hits > 0, "coverage: no way lookup found its MSHR");
    $display("joins %0d, refused %0d, claim-cycle refusals %0d, push refusals %0d", cov_joins,
             cov_join_refused, cov_claim_refused, cov_push_refused);
    $display("completion probes %0d", cov_completion_probe);
    $display("fills %0d, bypass %0d, error with mixed targets %0d, full entries %0d, responses %0d",
             cov_fills, cov_bypass_fills, cov_error_mixed, cov_full_mshr, cov_responses);
    $display("seed %0d, cycles %0d, checks %0d, errors %0d", seed_arg, cycle, checks, errors);
    if (errors == 0) begin
      $display("PASS tb_sfl_mshr");
      $finish;
    end else begin
      $display("FAIL tb_sfl_mshr");
      $fatal(1, "tb_sfl_mshr failed");
    end
  end

  // TIMEOUT
  initial begin
    #(64'd10 * 64'(RandomCycles + 200000));
    $display("FAIL tb_sfl_mshr: timeout");
    $fatal(1, "timeout");
  end

endmodule
