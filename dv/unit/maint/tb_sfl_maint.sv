// Maintenance engine against a model of the issue slot, the pipe outcomes, the write tracker
// and the predictor.
module tb_sfl_maint
  import sfl_pkg::*;
#(
    parameter int unsigned Seed = 1,
    parameter int unsigned Commands = 60,
    parameter int unsigned RetryPercent = 20
);

  // A retry whose B comes is taken again within this many cycles of it, far inside the retry
  // delay of 63 cycles.
  localparam int WakeLimit = 4;

  // DUT
  logic                                clk;
  logic                                rst_n;
  cfg_live_t                           cfg_live;
  maint_cmd_t                          regs_maint_cmd;
  maint_status_t                       maint_status;
  logic                                maint_ingress_op_valid;
  maint_op_t                           maint_ingress_op;
  logic                                ingress_maint_op_taken;
  maint_outcome_t                      pipe_maint_outcome_p3;
  logic           [TrackerEntries-1:0] wbb_tracker_busy;
  logic           [TrackerEntries-1:0] wbb_tracker_freed;
  logic           [TrackerEntries-1:0] wbb_tracker_error;
  pred_flush_t                         maint_pred_flush;
  logic                                pred_maint_flush_done;
  logic                                pred_init_done;
  logic                                sampler_init_done;
  logic                                maint_sampler_rotate;
  logic                                maint_ingress_init_done;

  sfl_maint u_maint (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_live               (cfg_live),
      .regs_maint_cmd         (regs_maint_cmd),
      .maint_status           (maint_status),
      .maint_ingress_op_valid (maint_ingress_op_valid),
      .maint_ingress_op       (maint_ingress_op),
      .ingress_maint_op_taken (ingress_maint_op_taken),
      .pipe_maint_outcome_p3  (pipe_maint_outcome_p3),
      .wbb_tracker_busy       (wbb_tracker_busy),
      .wbb_tracker_freed      (wbb_tracker_freed),
      .wbb_tracker_error      (wbb_tracker_error),
      .maint_pred_flush       (maint_pred_flush),
      .pred_maint_flush_done  (pred_maint_flush_done),
      .pred_init_done         (pred_init_done),
      .sampler_init_done      (sampler_init_done),
      .maint_sampler_rotate   (maint_sampler_rotate),
      .maint_ingress_init_done(maint_ingress_init_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;
  int checks;

  task automatic fail(string what);
    errors++;
    if (errors < 30) $display("ERROR %0t: %s", $time, what);
  endtask

  task automatic expect_true(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endtask

  // ENVIRONMENT STATE
  longint cycle;
  int take_percent;
  // operations between the slot and P3, in order
  maint_op_t flight_op[$];
  longint flight_time[$];
  int pipe_latency;
  // write tracker
  longint tracker_free_at[TrackerEntries];  // 0 when idle
  bit traffic_writes;
  // predictor and sampler
  longint pred_init_at;
  longint sampler_init_at;
  longint flush_done_at;

  // COMMAND MODEL
  int expected[maint_op_t];  // operations still to finish
  int outstanding;  // expected operations not yet finished
  bit cache_busy;  // accepted, completion not yet seen
  bit cache_clean;
  bit cache_noop;
  longint cache_accept_at;
  longint walk_end_at;  // last operation finished, -1 while running
  bit [TrackerEntries-1:0] required;  // entries that must be freed before done
  longint required_free_at;
  bit pred_busy;
  longint pred_accept_at;
  bit rotate_expected;
  int disabling_way;
  bit [Ways-1:0] disabled_model;
  bit init_seen;
  longint init_ready_at;

  // scrub model
  set_t scrub_set;
  way_t scrub_way;
  int scrub_ops;
  // rotation
  longint last_rotate_at;
  int rotate_count;
  int rotate_interval_checks;

  // directed retry wake-up
  int wake_delay;  // cycles from the retry outcome to the B it waits for, 0 when off
  wait_kind_e wake_kind;
  longint wake_event_at;  // the awaited B, -1 when no forced retry waits
  maint_op_t wake_key;
  int wake_checks;

  int count_retry;
  int count_refused;
  int count_done;
  int count_wb;

  function automatic maint_op_t op_key(maint_op_t op);
    maint_op_t key;
    key = op;
    if (op.kind != MOP_ADDR) key.addr = '0;
    else key.way = '0;
    return key;
  endfunction

  function automatic void expect_op(maint_op_t op);
    maint_op_t key;
    key = op_key(op);
    if (expected.exists(key)) expected[key]++;
    else expected[key] = 1;
    outstanding++;
  endfunction

  function automatic int free_tracker();
    for (int j = 0; j < TrackerEntries; j++) begin
      if (tracker_free_at[j] == 0) return j;
    end
    return -1;
  endfunction

  // COMMAND DRIVER
  maint_cmd_t cmd_drive;

  function automatic bit model_accepts(maint_cmd_e code);
    bit pred_class;
    pred_class = code == MCMD_PRED_FLUSH || code == MCMD_SAMPLER_ROTATE;
    if (!init_seen) return 0;
    if (!(int'(code) >= 1 && int'(code) <= 13)) return 0;
    return pred_class ? !pred_busy : !cache_busy;
  endfunction

  // Builds the model's obligations of an accepted command.
  function automatic void model_command(maint_cmd_t command);
    maint_op_t op;
    bit clean;
    bit inval;
    op = '0;
    cache_noop = 0;
    case (command.cmd)
      MCMD_CLEAN_ADDR, MCMD_INVAL_ADDR, MCMD_CLEAN_INVAL_ADDR: begin
        op.kind = MOP_ADDR;
        op.clean = command.cmd != MCMD_INVAL_ADDR;
        op.invalidate = command.cmd != MCMD_CLEAN_ADDR;
        op.addr = command.addr;
        op.set = line_set(command.addr);
        expect_op(op);
      end
      MCMD_CLEAN_SET_WAY, MCMD_INVAL_SET_WAY, MCMD_CLEAN_INVAL_SET_WAY: begin
        op.kind = MOP_SET_WAY;
        op.clean = command.cmd != MCMD_INVAL_SET_WAY;
        op.invalidate = command.cmd != MCMD_CLEAN_SET_WAY;
        op.set = command.set;
        op.way = command.way;
        if (disabled_model[command.way]) cache_noop = 1;
        else expect_op(op);
      end
      MCMD_CLEAN_ALL, MCMD_INVAL_ALL, MCMD_CLEAN_INVAL_ALL: begin
        clean = command.cmd != MCMD_INVAL_ALL;
        inval = command.cmd != MCMD_CLEAN_ALL;
        for (int w = 0; w < Ways; w++) begin
          if (disabled_model[w]) continue;
          for (int s = 0; s < Sets; s++) begin
            op = '0;
            op.kind = MOP_SET_WAY;
            op.clean = clean;
            op.invalidate = inval;
            op.set = set_t'(s);
            op.way = way_t'(w);
            expect_op(op);
          end
        end
      end
      MCMD_WAY_DISABLE: begin
        if (disabled_model[command.way]) begin
          cache_noop = 1;
        end else begin
          disabling_way = int'(command.way);
          for (int s = 0; s < Sets; s++) begin
            op = '0;
            op.kind = MOP_WALK;
            op.clean = 1'b1;
            op.invalidate = 1'b1;
            op.set = set_t'(s);
            op.way = command.way;
            expect_op(op);
          end
        end
      end
      default: cache_noop = 1;  // way enable
    endcase
    cache_clean = command.cmd inside {MCMD_CLEAN_ADDR, MCMD_CLEAN_INVAL_ADDR, MCMD_CLEAN_SET_WAY,
                                      MCMD_CLEAN_INVAL_SET_WAY, MCMD_CLEAN_ALL,
                                      MCMD_CLEAN_INVAL_ALL, MCMD_WAY_DISABLE};
    if (command.cmd == MCMD_WAY_ENABLE) disabled_model[command.way] = 1'b0;
  endfunction

  // ONE CYCLE OF THE ENVIRONMENT
  bit refused_last;  // the command of the previous cycle was refused

  task automatic env_cycle();
    maint_op_t op;
    bit        outcome_now;
    int        traffic_entry;

    // tracker B responses: the busy bit drops in the cycle the freed pulse is seen
    wbb_tracker_freed = '0;
    for (int j = 0; j < TrackerEntries; j++) begin
      if (tracker_free_at[j] != 0 && tracker_free_at[j] == cycle) begin
        wbb_tracker_freed[j] = 1'b1;
        tracker_free_at[j]   = 0;
      end
    end
    for (int j = 0; j < TrackerEntries; j++) wbb_tracker_busy[j] = tracker_free_at[j] != 0;
    wbb_tracker_error = wbb_tracker_freed & TrackerEntries'({$urandom, $urandom});

    // traffic write-backs
    traffic_entry = -1;
    if (traffic_writes && $urandom_range(9) == 0) begin
      traffic_entry = free_tracker();
      if (traffic_entry >= 0) tracker_free_at[traffic_entry] = cycle + 1 + $urandom_range(400);
    end

    // issue slot: random take of the presented operation
    ingress_maint_op_taken = maint_ingress_op_valid && $urandom_range(99) < take_percent;
    if (ingress_maint_op_taken) begin
      op = maint_ingress_op;
      flight_op.push_back(op);
      flight_time.push_back(cycle);
      if (op.kind == MOP_SCRUB) begin
        expect_true(maint_ingress_init_done, "scrub before init done");
        expect_true(op.set == scrub_set && op.way == scrub_way, $sformatf(
                    "scrub position %0d/%0d expected %0d/%0d", op.set, op.way, scrub_set, scrub_way
                    ));
        scrub_set = op.set + 1'b1;
        if (op.set == set_t'(Sets - 1)) scrub_way = op.way + 1'b1;
        scrub_ops++;
      end else begin
        maint_op_t key;
        key = op_key(op);
        checks++;
        if (wake_event_at >= 0 && key == wake_key) begin
          if (cycle > wake_event_at + WakeLimit) begin
            fail($sformatf("retried operation taken %0d cycles after its B", cycle - wake_event_at));
          end
          wake_event_at = -1;
          wake_checks++;
        end
        if (!expected.exists(key) || expected[key] == 0) begin
          fail($sformatf(
               "unexpected operation kind %0d set %0d way %0d clean %0d inval %0d",
               op.kind,
               op.set,
               op.way,
               op.clean,
               op.invalidate
               ));
        end else begin
          expected[key]--;
        end
      end
    end

    // P3 outcome in issue order after the pipe latency
    pipe_maint_outcome_p3 = '0;
    outcome_now = 0;
    if (flight_op.size() != 0 && cycle >= flight_time[0] + pipe_latency) begin
      if ($urandom_range(5) != 0) outcome_now = 1;
    end
    if (outcome_now) begin
      bit retry;
      int forced;  // tracker entry of a forced retry, -1 for none
      op = flight_op.pop_front();
      void'(flight_time.pop_front());
      retry = (op.kind inside {MOP_ADDR, MOP_SET_WAY, MOP_WALK}) &&
          $urandom_range(99) < RetryPercent;
      forced = -1;
      if (wake_delay != 0 && op.kind == MOP_ADDR) begin
        forced = free_tracker();
        if (forced >= 0) begin
          retry = 1;
          tracker_free_at[forced] = cycle + wake_delay;
          wake_event_at = cycle + wake_delay;
          wake_key = op_key(op);
          wake_delay = 0;
        end
      end
      pipe_maint_outcome_p3.valid = 1'b1;
      pipe_maint_outcome_p3.outcome.valid = 1'b1;
      if (!retry && op.clean && op.kind != MOP_SCRUB && op.kind != MOP_INIT && $urandom_range(
              1
          ) == 0) begin
        int j;
        j = free_tracker();
        if (j < 0) begin
          retry = 1;
          pipe_maint_outcome_p3.outcome.wait_kind = WAIT_ANY_WB;
        end else begin
          pipe_maint_outcome_p3.wrote_back = 1'b1;
          pipe_maint_outcome_p3.tracker = tracker_index_t'(j);
          tracker_free_at[j] = cycle + 2 + $urandom_range(300);
          count_wb++;
          if (walk_end_at < 0 && outstanding == 1) required[j] = 1'b1;
        end
      end
      if (retry) begin
        int pick;
        pick = $urandom_range(3);
        pipe_maint_outcome_p3.outcome.retry = 1'b1;
        if (forced >= 0) begin
          pipe_maint_outcome_p3.outcome.wait_kind  = wake_kind;
          pipe_maint_outcome_p3.outcome.wait_index = 6'(forced);
        end else if (pipe_maint_outcome_p3.outcome.wait_kind != WAIT_ANY_WB) begin
          case (pick)
            0: pipe_maint_outcome_p3.outcome.wait_kind = WAIT_MSHR;
            1: pipe_maint_outcome_p3.outcome.wait_kind = WAIT_ANY_MSHR;
            2: pipe_maint_outcome_p3.outcome.wait_kind = WAIT_ANY_WB;
            default: pipe_maint_outcome_p3.outcome.wait_kind = WAIT_TRACKER;
          endcase
          pipe_maint_outcome_p3.outcome.wait_index = 6'($urandom());
        end
        count_retry++;
        if (op.kind != MOP_SCRUB) expected[op_key(op)]++;
      end else if (op.kind != MOP_SCRUB) begin
        outstanding--;
        if (outstanding == 0 && (cache_busy || !init_seen)) begin
          walk_end_at = cycle;
          // live entries at the walk end, plus those the last outcome allocates
          for (int j = 0; j < TrackerEntries; j++) begin
            if (wbb_tracker_busy[j]) required[j] = 1'b1;
          end
          if (traffic_entry >= 0) required[traffic_entry] = 1'b1;
        end
      end
    end

    // predictor and sampler sweeps and flushes
    pred_init_done = cycle == pred_init_at;
    sampler_init_done = cycle == sampler_init_at;
    pred_maint_flush_done = flush_done_at != 0 && cycle == flush_done_at;

    // command pulse from the driver
    regs_maint_cmd = cmd_drive;
    cmd_drive = '0;
    refused_last = 0;
    if (regs_maint_cmd.valid) begin
      if (model_accepts(regs_maint_cmd.cmd)) begin
        if (regs_maint_cmd.cmd == MCMD_PRED_FLUSH) begin
          pred_busy = 1;
          pred_accept_at = cycle;
        end else if (regs_maint_cmd.cmd == MCMD_SAMPLER_ROTATE) begin
          rotate_expected = 1;
          pred_accept_at  = cycle;
        end else begin
          model_command(regs_maint_cmd);
          cache_busy = 1;
          cache_accept_at = cycle;
          walk_end_at = -1;
          required = '0;
          if (outstanding == 0) walk_end_at = cycle;
        end
      end else begin
        refused_last = 1;
        count_refused++;
      end
    end
  endtask

  // CHECKS ON THE REGISTERED OUTPUTS, ONE CYCLE AFTER THE INPUTS
  maint_cmd_t last_cmd;
  bit         last_cmd_valid;

  task automatic check_cycle();
    longint ready_at;

    // init done exactly when the sweep and both sweeps of the side units have ended
    if (!init_seen) begin
      if (walk_end_at >= 0 && pred_init_at < cycle && sampler_init_at < cycle) begin
        ready_at = walk_end_at;
        if (pred_init_at > ready_at) ready_at = pred_init_at;
        if (sampler_init_at > ready_at) ready_at = sampler_init_at;
        init_ready_at = ready_at;
      end
      if (maint_ingress_init_done) begin
        checks++;
        if (init_ready_at < 0) fail("init done before the sweep ended");
        else if (cycle > init_ready_at + 4) fail("init done late");
        expect_true(expected.size() == 0 || outstanding == 0, "sweep left operations");
        init_seen   = 1;
        walk_end_at = -1;
      end else if (init_ready_at >= 0 && cycle > init_ready_at + 4) begin
        fail("init done missing");
        init_ready_at = cycle;
      end
    end

    // refusal sets the sticky bit
    if (refused_last) expect_true(maint_status.refused, "refused bit not set");

    // cache command completion
    if (cache_busy) begin
      bit complete;
      longint allowed_at;
      complete = walk_end_at >= 0 && (required == '0 || !cache_clean);
      if (complete) begin
        allowed_at = walk_end_at;
        if (cache_clean && required_free_at > allowed_at) allowed_at = required_free_at;
        if (cache_noop) allowed_at = cache_accept_at;
      end
      if (maint_status.done) begin
        checks++;
        if (!complete) fail("done before the walk and the snapshot drained");
        else if (cycle > allowed_at + 6) fail($sformatf("done late by %0d", cycle - allowed_at));
        expect_true(!maint_status.busy, "busy with done");
        if (disabling_way >= 0) begin
          disabled_model[disabling_way] = 1'b1;
          disabling_way = -1;
        end
        cache_busy = 0;
        count_done++;
      end else begin
        if (complete && cycle > allowed_at + 6) begin
          fail($sformatf(
               "command never completed: end %0d allowed %0d phase %0d pending %h held %0d/%0d",
               walk_end_at,
               allowed_at,
               u_maint.cache_q.phase,
               u_maint.pending_q,
               u_maint.u_issue.count_q.held,
               u_maint.u_issue.count_q.held_walk
               ));
          cache_busy = 0;
        end
        if (cycle > cache_accept_at + 1) begin
          expect_true(cache_noop || maint_status.busy, "busy missing while a command runs");
        end
      end
    end

    // way status
    for (int w = 0; w < Ways; w++) begin
      checks++;
      if (maint_status.disabled[w] != disabled_model[w])
        fail($sformatf("disabled bit of way %0d", w));
      if (maint_status.disabling[w] != (disabling_way == w && cache_busy)) begin
        fail($sformatf("disabling bit of way %0d", w));
      end
    end

    // predictor class
    if (maint_pred_flush.valid) begin
      expect_true(pred_busy && cycle == pred_accept_at + 1, "flush pulse without a command");
      expect_true(maint_pred_flush.group == last_cmd.group, "flush group");
      flush_done_at = cycle + 5 + $urandom_range(300);
    end
    if (pred_busy) begin
      if (maint_status.pred_done) begin
        expect_true(flush_done_at != 0 && cycle == flush_done_at + 1, "predictor flush done time");
        pred_busy = 0;
        flush_done_at = 0;
      end else if (cycle > pred_accept_at + 1) begin
        expect_true(maint_status.pred_busy, "predictor busy missing");
      end
    end
    if (rotate_expected) begin
      expect_true(maint_sampler_rotate && maint_status.pred_done, "commanded rotation");
      rotate_expected = 0;
    end

    // rotation pacing
    if (maint_sampler_rotate) begin
      if (cfg_live.sampler_interval != 0 && last_rotate_at >= 0 && !(last_cmd_valid &&
          last_cmd.cmd == MCMD_SAMPLER_ROTATE)) begin
        expect_true(cycle - last_rotate_at == longint'(cfg_live.sampler_interval),
                    "rotation interval");
        rotate_interval_checks++;
      end
      if (!(last_cmd_valid && last_cmd.cmd == MCMD_SAMPLER_ROTATE)) last_rotate_at = cycle;
      rotate_count++;
    end
  endtask

  // CLOCK LOOP
  task automatic step();
    @(posedge clk);
    #1;
    cycle++;
    last_cmd_valid = regs_maint_cmd.valid;
    if (regs_maint_cmd.valid) last_cmd = regs_maint_cmd;
    check_cycle();
    env_cycle();
    // required entries leave as their B responses come
    for (int j = 0; j < TrackerEntries; j++) begin
      if (required[j] && wbb_tracker_freed[j]) begin
        required[j] = 1'b0;
        required_free_at = cycle;
      end
    end
  endtask

  task automatic send(maint_cmd_e code, logic [LineAddrBits-1:0] addr, set_t set, way_t way,
                      group_t group);
    cmd_drive = '0;
    cmd_drive.valid = 1'b1;
    cmd_drive.cmd = code;
    cmd_drive.addr = addr;
    cmd_drive.set = set;
    cmd_drive.way = way;
    cmd_drive.group = group;
    step();
  endtask

  task automatic wait_idle(int limit);
    int waited;
    waited = 0;
    while ((cache_busy || pred_busy || flight_op.size() != 0) && waited < limit) begin
      step();
      waited++;
    end
    if (waited >= limit) fail("time-out waiting for the engine");
    repeat (3) step();
  endtask

  task automatic clear_status();
    cmd_drive = '0;
    cmd_drive.clear_done = 1'b1;
    cmd_drive.clear_pred_done = 1'b1;
    cmd_drive.clear_refused = 1'b1;
    step();
    step();
    expect_true(!maint_status.done && !maint_status.pred_done && !maint_status.refused,
                "write-one-to-clear of the status bits");
  endtask

  function automatic maint_cmd_e random_cmd();
    int pick;
    pick = $urandom_range(99);
    if (pick < 4) return maint_cmd_e'(4'h0);
    if (pick < 7) return maint_cmd_e'(4'hE + $urandom_range(1));
    if (pick < 10) return maint_cmd_e'(4'(int'(MCMD_CLEAN_ALL) + $urandom_range(2)));
    if (pick < 20) return MCMD_WAY_DISABLE;
    if (pick < 28) return MCMD_WAY_ENABLE;
    if (pick < 34) return MCMD_PRED_FLUSH;
    if (pick < 38) return MCMD_SAMPLER_ROTATE;
    if (pick < 70) return maint_cmd_e'(1 + $urandom_range(2));
    return maint_cmd_e'(4 + $urandom_range(2));
  endfunction

  // RUN
  initial begin
    void'($urandom(Seed));
    errors = 0;
    checks = 0;
    cycle = 0;
    take_percent = 60;
    pipe_latency = 4;
    traffic_writes = 0;
    outstanding = 0;
    cache_busy = 0;
    cache_clean = 0;
    cache_noop = 0;
    walk_end_at = -1;
    required = '0;
    required_free_at = 0;
    pred_busy = 0;
    rotate_expected = 0;
    disabling_way = -1;
    disabled_model = '0;
    init_seen = 0;
    init_ready_at = -1;
    scrub_set = '0;
    scrub_way = '0;
    scrub_ops = 0;
    last_rotate_at = -1;
    rotate_count = 0;
    rotate_interval_checks = 0;
    wake_delay = 0;
    wake_kind = WAIT_TRACKER;
    wake_event_at = -1;
    wake_key = '0;
    wake_checks = 0;
    count_retry = 0;
    count_refused = 0;
    count_done = 0;
    count_wb = 0;
    flush_done_at = 0;
    refused_last = 0;
    cmd_drive = '0;
    for (int j = 0; j < TrackerEntries; j++) tracker_free_at[j] = 0;
    pred_init_at = 40 + $urandom_range(Sets * 3);
    sampler_init_at = 40 + $urandom_range(300);
    cfg_live = '{predictor_reset: 7'd32, sampler_interval: '0, scrub_interval: '0};
    regs_maint_cmd = '0;
    ingress_maint_op_taken = 0;
    pipe_maint_outcome_p3 = '0;
    wbb_tracker_busy = '0;
    wbb_tracker_freed = '0;
    pred_maint_flush_done = 0;
    pred_init_done = 0;
    sampler_init_done = 0;
    rst_n = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1;

    // INITIALIZATION SWEEP
    for (int s = 0; s < Sets; s++) begin
      maint_op_t op;
      op = '0;
      op.kind = MOP_INIT;
      op.set = set_t'(s);
      expect_op(op);
    end
    repeat (5) step();
    send(MCMD_CLEAN_ALL, '0, '0, '0, '0);
    while (!init_seen && cycle < 20 * Sets + 2000) step();
    expect_true(init_seen, "initialization sweep did not finish");
    expect_true(outstanding == 0, "sweep operations missing");
    expect_true(maint_status.refused, "command during the sweep not refused");
    clear_status();

    // RANDOM COMMANDS WITH TRAFFIC WRITE-BACKS
    traffic_writes = 1;
    for (int n = 0; n < int'(Commands); n++) begin
      maint_cmd_e code;
      code = random_cmd();
      take_percent = 30 + $urandom_range(70);
      send(code, LineAddrBits'({$urandom(), $urandom()}), set_t'($urandom()), way_t'($urandom_range(
           3)), group_t'($urandom()));
      // a second command soon after is refused unless it belongs to the other class
      if ($urandom_range(2) == 0) begin
        repeat ($urandom_range(3)) step();
        send(random_cmd(), LineAddrBits'({$urandom(), $urandom()}), set_t'($urandom()),
             way_t'($urandom_range(15)), group_t'($urandom()));
      end
      wait_idle(400000);
      if ($urandom_range(3) == 0) clear_status();
    end

    // RETRY WAKE-UP
    // An address operation retries on a tracker entry whose B comes 1 to 8 cycles after the
    // outcome, the first in the cycle after it. It must go again soon after that B and never
    // wait for the retry delay.
    traffic_writes = 0;
    take_percent = 100;
    for (int delay = 1; delay <= 8; delay++) begin
      wake_delay = delay;
      wake_kind = (delay % 2 == 1) ? WAIT_TRACKER : WAIT_ANY_WB;
      send(MCMD_INVAL_ADDR, LineAddrBits'({$urandom(), $urandom()}), '0, '0, '0);
      wait_idle(400000);
      expect_true(wake_delay == 0 && wake_event_at < 0, $sformatf(
                  "forced retry with a B after %0d cycles not taken again", delay));
    end

    // SCRUBBER BESIDE A WHOLE-SLICE CLEAN
    begin
      int count_before;
      int window;
      cfg_live.scrub_interval = 32'd9;
      take_percent = 100;
      repeat (40) step();
      count_before = scrub_ops;
      window = 0;
      send(MCMD_CLEAN_ALL, '0, '0, '0, '0);
      while (cache_busy && window < 400000) begin
        step();
        window++;
      end
      repeat (3) step();
      checks++;
      if (scrub_ops - count_before > window / 9 + 2 || scrub_ops - count_before < window / 9 - 2) begin
        fail($sformatf("scrub pacing: %0d scrubs in %0d cycles", scrub_ops - count_before, window));
      end
      cfg_live.scrub_interval = 32'd0;
      wait_idle(400000);
    end

    // SAMPLER ROTATION PACING
    begin
      int count_before;
      cfg_live.sampler_interval = 32'd13;
      last_rotate_at = -1;
      count_before = rotate_count;
      repeat (13 * 40) step();
      expect_true(rotate_count - count_before >= 38 && rotate_count - count_before <= 41, $sformatf(
                  "rotation count %0d", rotate_count - count_before));
      cfg_live.sampler_interval = 32'd0;
      repeat (30) step();
    end

    $display("maint: %0d checks, %0d commands done, %0d refused, %0d retries, %0d write-backs",
             checks, count_done, count_refused, count_retry, count_wb);
    $display("maint: %0d scrubs, %0d rotations, %0d rotation intervals, %0d retry wake-ups",
             scrub_ops, rotate_count, rotate_interval_checks, wake_checks);
    if (errors == 0 && count_done > int'(Commands) / 3 && count_refused > 3 && count_retry > 10 &&
        rotate_interval_checks > 30 && wake_checks == 8) begin
      $display("PASS tb_sfl_maint");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_sfl_maint: %0d errors", errors);
    end
  end

endmodule
