// Maintenance engine: initialization sweep, cache and predictor commands, scrubber and sampler rotation.
module sfl_maint
  import sfl_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // The predictor reset value is not used here.
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_live_t                           cfg_live,
    // verilator lint_on UNUSEDSIGNAL
    input  maint_cmd_t                          regs_maint_cmd,
    output maint_status_t                       maint_status,
    // ISSUE SLOT
    output logic                                maint_ingress_op_valid,
    output maint_op_t                           maint_ingress_op,
    input  logic                                ingress_maint_op_taken,
    input  maint_outcome_t                      pipe_maint_outcome_p3,
    // WRITE TRACKER
    input  logic           [TrackerEntries-1:0] wbb_tracker_busy,
    input  logic           [TrackerEntries-1:0] wbb_tracker_freed,
    input  logic           [TrackerEntries-1:0] wbb_tracker_error,
    // PREDICTOR AND SAMPLER
    output pred_flush_t                         maint_pred_flush,
    input  logic                                pred_maint_flush_done,
    input  logic                                pred_init_done,
    input  logic                                sampler_init_done,
    output logic                                maint_sampler_rotate,
    output logic                                maint_ingress_init_done
);

  localparam set_t LastSet = '1;
  localparam way_t LastWay = '1;

  typedef enum logic [2:0] {
    PhaseInit,  // MOP_INIT over every set, then the predictor and sampler sweeps
    PhaseIdle,
    PhaseWalk,  // command operations until every one has finished
    PhaseDrain  // wait for each tracker entry live at the walk end to be freed
  } phase_e;

  typedef enum logic {
    PredIdle,
    PredFlush
  } pred_phase_e;

  typedef struct packed {
    phase_e      phase;
    maint_kind_e kind;
    logic        clean;
    logic        invalidate;
    logic        every_way;          // whole-slice command over every enabled way
    logic        disable_way;        // flush-and-disable
    logic        active;             // operations left to generate
    line_addr_t  addr;
    set_t        set;
    way_t        way;
    logic        pred_init_seen;
    logic        sampler_init_seen;
  } cache_t;

  typedef struct packed {
    pred_phase_e phase;
    pred_flush_t flush;
    logic        rotate;
  } pred_t;

  typedef struct packed {
    logic pending;
    set_t set;
    way_t way;
  } scrub_t;

  function automatic logic command_legal(maint_cmd_e code);
    return code inside {MCMD_CLEAN_ADDR, MCMD_INVAL_ADDR, MCMD_CLEAN_INVAL_ADDR,
                       MCMD_CLEAN_SET_WAY, MCMD_INVAL_SET_WAY, MCMD_CLEAN_INVAL_SET_WAY,
                       MCMD_CLEAN_ALL, MCMD_INVAL_ALL, MCMD_CLEAN_INVAL_ALL, MCMD_WAY_DISABLE,
                       MCMD_WAY_ENABLE, MCMD_PRED_FLUSH, MCMD_SAMPLER_ROTATE};
  endfunction

  function automatic logic command_pred(maint_cmd_e code);
    return code == MCMD_PRED_FLUSH || code == MCMD_SAMPLER_ROTATE;
  endfunction

  maint_status_t                      status_q;
  maint_status_t                      status_d;
  logic                               status_en;
  cache_t                             cache_q;
  cache_t                             cache_d;
  logic                               cache_en;
  pred_t                              pred_q;
  pred_t                              pred_d;
  logic                               pred_en;
  scrub_t                             scrub_q;
  scrub_t                             scrub_d;
  logic                               scrub_en;
  logic          [TrackerEntries-1:0] pending_q;
  logic          [TrackerEntries-1:0] pending_d;
  logic                               pending_en;

  // COMMAND ACCEPTANCE
  // A command of a busy class, one before the sweep ends and a reserved code are refused.
  maint_cmd_e                         cmd;
  logic                               cmd_pred;
  logic                               cmd_refuse;
  logic                               accept_cache;
  logic                               accept_pred;

  assign cmd = regs_maint_cmd.cmd;
  assign cmd_pred = command_pred(cmd);
  assign cmd_refuse = regs_maint_cmd.valid && (!status_q.init_done || !command_legal(
      cmd
  ) || (cmd_pred ? status_q.pred_busy : status_q.busy));
  assign accept_cache = regs_maint_cmd.valid && !cmd_refuse && !cmd_pred;
  assign accept_pred = regs_maint_cmd.valid && !cmd_refuse && cmd_pred;

  // CACHE COMMAND DECODE
  typedef struct packed {
    logic        no_effect;    // completes at once
    maint_kind_e kind;
    logic        clean;
    logic        invalidate;
    logic        every_way;
    logic        disable_way;
    logic        enable_way;
  } cache_cmd_t;

  cache_cmd_t cache_cmd;

  always_comb begin
    logic way_off;
    way_off   = status_q.disabled[regs_maint_cmd.way];
    cache_cmd = '{kind: MOP_ADDR, default: '0};
    case (cmd)
      MCMD_CLEAN_ADDR, MCMD_INVAL_ADDR, MCMD_CLEAN_INVAL_ADDR: begin
        cache_cmd.kind = MOP_ADDR;
        cache_cmd.clean = cmd != MCMD_INVAL_ADDR;
        cache_cmd.invalidate = cmd != MCMD_CLEAN_ADDR;
      end
      MCMD_CLEAN_SET_WAY, MCMD_INVAL_SET_WAY, MCMD_CLEAN_INVAL_SET_WAY: begin
        cache_cmd.kind = MOP_SET_WAY;
        cache_cmd.clean = cmd != MCMD_INVAL_SET_WAY;
        cache_cmd.invalidate = cmd != MCMD_CLEAN_SET_WAY;
        cache_cmd.no_effect = way_off;
      end
      MCMD_CLEAN_ALL, MCMD_INVAL_ALL, MCMD_CLEAN_INVAL_ALL: begin
        cache_cmd.kind = MOP_SET_WAY;
        cache_cmd.clean = cmd != MCMD_INVAL_ALL;
        cache_cmd.invalidate = cmd != MCMD_CLEAN_ALL;
        cache_cmd.every_way = 1'b1;
      end
      MCMD_WAY_DISABLE: begin
        cache_cmd.kind = MOP_WALK;
        cache_cmd.clean = 1'b1;
        cache_cmd.invalidate = 1'b1;
        cache_cmd.disable_way = !way_off;
        cache_cmd.no_effect = way_off;
      end
      MCMD_WAY_ENABLE: begin
        cache_cmd.enable_way = 1'b1;
        cache_cmd.no_effect  = 1'b1;
      end
      default: cache_cmd.no_effect = 1'b1;
    endcase
  end

  // OPERATION GENERATOR
  logic      walk_valid;
  maint_op_t walk_op;
  logic      walk_take;
  logic      walk_skip;
  logic      walk_idle;
  logic      walk_single;
  logic      walk_end;

  assign walk_skip = cache_q.phase == PhaseWalk && cache_q.active && cache_q.every_way &&
      status_q.disabled[cache_q.way];
  assign walk_valid = (cache_q.phase == PhaseInit || cache_q.phase == PhaseWalk) &&
      cache_q.active && !walk_skip;
  assign walk_single = cache_q.kind == MOP_ADDR ||
      (cache_q.kind == MOP_SET_WAY && !cache_q.every_way);

  always_comb begin
    walk_op = '0;
    walk_op.kind = cache_q.kind;
    walk_op.clean = cache_q.clean;
    walk_op.invalidate = cache_q.invalidate;
    walk_op.addr = cache_q.addr;
    walk_op.set = (cache_q.kind == MOP_ADDR) ? line_set(cache_q.addr) : cache_q.set;
    walk_op.way = cache_q.way;
  end

  // The walk ends when nothing is left to generate and every operation has finished.
  assign walk_end = !cache_q.active && walk_idle;

  // CACHE CLASS
  logic cache_finish;

  always_comb begin
    cache_d = cache_q;
    cache_finish = 1'b0;
    cache_d.pred_init_seen = cache_q.pred_init_seen || pred_init_done;
    cache_d.sampler_init_seen = cache_q.sampler_init_seen || sampler_init_done;

    // Sets run in the inner loop, so consecutive operations never meet in one set.
    if (walk_take || walk_skip) begin
      if (walk_single) begin
        cache_d.active = 1'b0;
      end else if (walk_skip || cache_q.set == LastSet) begin
        cache_d.set = '0;
        if (cache_q.every_way) begin
          cache_d.way = cache_q.way + 1'b1;
          cache_d.active = cache_q.way != LastWay;
        end else begin
          cache_d.active = 1'b0;
        end
      end else begin
        cache_d.set = cache_q.set + 1'b1;
      end
    end

    case (cache_q.phase)
      PhaseInit: begin
        if (walk_end && cache_q.pred_init_seen && cache_q.sampler_init_seen) begin
          cache_d.phase = PhaseIdle;
        end
      end
      PhaseIdle: begin
        if (accept_cache && !cache_cmd.no_effect) begin
          cache_d.phase = PhaseWalk;
          cache_d.kind = cache_cmd.kind;
          cache_d.clean = cache_cmd.clean;
          cache_d.invalidate = cache_cmd.invalidate;
          cache_d.every_way = cache_cmd.every_way;
          cache_d.disable_way = cache_cmd.disable_way;
          cache_d.active = 1'b1;
          cache_d.addr = regs_maint_cmd.addr;
          cache_d.set = (cache_cmd.kind == MOP_SET_WAY && !cache_cmd.every_way) ?
              regs_maint_cmd.set : '0;
          cache_d.way = cache_cmd.every_way ? '0 : regs_maint_cmd.way;
        end
      end
      PhaseWalk: begin
        if (walk_end) begin
          if (cache_q.clean) cache_d.phase = PhaseDrain;
          else cache_finish = 1'b1;
        end
      end
      PhaseDrain: begin
        if (pending_q == '0) cache_finish = 1'b1;
      end
      default: cache_d.phase = PhaseIdle;
    endcase
    if (cache_finish) cache_d.phase = PhaseIdle;
  end

  assign cache_en = cache_q.phase != PhaseIdle || accept_cache;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_q <= '{phase: PhaseInit, kind: MOP_INIT, active: 1'b1, default: '0};
    end else if (cache_en) begin
      cache_q <= cache_d;
    end
  end

  // CLEAN SNAPSHOT
  // Every tracker entry live when the walk ends must see its B response first, traffic's
  // included. The busy vector of that cycle already holds the entry of the last outcome.
  logic snapshot;

  assign snapshot = cache_q.phase == PhaseWalk && walk_end && cache_q.clean;

  always_comb begin
    pending_d = pending_q & ~wbb_tracker_freed;
    if (snapshot) pending_d = wbb_tracker_busy & ~wbb_tracker_freed;
  end

  assign pending_en = snapshot || pending_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending_q <= '0;
    else if (pending_en) pending_q <= pending_d;
  end

  // PREDICTOR CLASS
  logic pred_finish;
  logic rotate_fire;

  always_comb begin
    pred_d = pred_q;
    pred_finish = 1'b0;
    pred_d.flush = '0;
    pred_d.rotate = rotate_fire;
    case (pred_q.phase)
      PredIdle: begin
        if (accept_pred && cmd == MCMD_PRED_FLUSH) begin
          pred_d.phase = PredFlush;
          pred_d.flush = '{valid: 1'b1, group: regs_maint_cmd.group};
        end
        if (accept_pred && cmd == MCMD_SAMPLER_ROTATE) begin
          pred_d.rotate = 1'b1;
          pred_finish   = 1'b1;
        end
      end
      PredFlush: begin
        if (pred_maint_flush_done) begin
          pred_d.phase = PredIdle;
          pred_finish  = 1'b1;
        end
      end
      default: pred_d.phase = PredIdle;
    endcase
  end

  assign pred_en = pred_q.phase != PredIdle || accept_pred || rotate_fire || pred_q.flush.valid ||
      pred_q.rotate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pred_q <= '{phase: PredIdle, default: '0};
    else if (pred_en) pred_q <= pred_d;
  end

  assign maint_pred_flush = pred_q.flush;
  assign maint_sampler_rotate = pred_q.rotate;

  // STATUS
  logic init_finish;

  assign init_finish = cache_q.phase == PhaseInit && walk_end && cache_q.pred_init_seen &&
      cache_q.sampler_init_seen;

  // A clean waits for its own write-backs and, after the walk, for every
  // write-back then in flight, so any error response while it runs counts.
  logic clean_wb_error;

  assign clean_wb_error = status_q.busy && cache_q.clean &&
      (wbb_tracker_freed & wbb_tracker_error) != '0;

  always_comb begin
    status_d = status_q;
    if (init_finish) status_d.init_done = 1'b1;

    if (regs_maint_cmd.clear_done) status_d.done = 1'b0;
    if (regs_maint_cmd.clear_pred_done) status_d.pred_done = 1'b0;
    if (regs_maint_cmd.clear_refused) status_d.refused = 1'b0;

    if (cmd_refuse) status_d.refused = 1'b1;

    if (accept_cache) begin
      status_d.done = cache_cmd.no_effect;
      status_d.busy = !cache_cmd.no_effect;
      if (cache_cmd.disable_way) status_d.disabling[regs_maint_cmd.way] = 1'b1;
      if (cache_cmd.enable_way) status_d.disabled[regs_maint_cmd.way] = 1'b0;
    end
    if (cache_finish) begin
      status_d.busy = 1'b0;
      status_d.done = 1'b1;
      if (cache_q.disable_way) begin
        status_d.disabled[cache_q.way]  = 1'b1;
        status_d.disabling[cache_q.way] = 1'b0;
      end
    end

    if (accept_pred) begin
      status_d.pred_done = 1'b0;
      status_d.pred_busy = cmd == MCMD_PRED_FLUSH;
    end
    if (pred_finish) begin
      status_d.pred_busy = 1'b0;
      status_d.pred_done = 1'b1;
    end

    // write-back errors while a clean runs
    if (accept_cache || regs_maint_cmd.clear_wb_error) status_d.wb_error = 1'b0;
    if (clean_wb_error) status_d.wb_error = 1'b1;

    // sampler key, advanced by every rotation
    if (maint_sampler_rotate) status_d.sampler_key = status_q.sampler_key + 1'b1;
  end

  assign status_en = init_finish || regs_maint_cmd.valid || regs_maint_cmd.clear_done ||
      regs_maint_cmd.clear_pred_done || regs_maint_cmd.clear_refused ||
      regs_maint_cmd.clear_wb_error || cache_finish || pred_finish || maint_sampler_rotate ||
      clean_wb_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) status_q <= '0;
    else if (status_en) status_q <= status_d;
  end

  assign maint_status = status_q;
  assign maint_ingress_init_done = status_q.init_done;

  // SCRUBBER
  logic      scrub_fire;
  logic      scrub_take;
  maint_op_t scrub_op;

  sfl_maint_timer u_scrub_timer (
      .clk     (clk),
      .rst_n   (rst_n),
      .interval(cfg_live.scrub_interval),
      .fire    (scrub_fire)
  );

  always_comb begin
    scrub_op = '0;
    scrub_op.kind = MOP_SCRUB;
    scrub_op.set = scrub_q.set;
    scrub_op.way = scrub_q.way;
  end

  // An interval that ends while the previous scrub still waits is merged into it.
  always_comb begin
    scrub_d = scrub_q;
    if (scrub_take) begin
      scrub_d.pending = 1'b0;
      scrub_d.set = scrub_q.set + 1'b1;
      if (scrub_q.set == LastSet) scrub_d.way = scrub_q.way + 1'b1;
    end
    if (scrub_fire && status_q.init_done) scrub_d.pending = 1'b1;
  end

  assign scrub_en = scrub_take || scrub_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scrub_q <= '0;
    else if (scrub_en) scrub_q <= scrub_d;
  end

  // SAMPLER ROTATION TIMER
  sfl_maint_timer u_rotate_timer (
      .clk     (clk),
      .rst_n   (rst_n),
      .interval(cfg_live.sampler_interval),
      .fire    (rotate_fire)
  );

  // ISSUE SLOT
  sfl_maint_issue u_issue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .walk_issue_valid      (walk_valid),
      .walk_issue_op         (walk_op),
      .issue_walk_take       (walk_take),
      .scrub_issue_valid     (scrub_q.pending),
      .scrub_issue_op        (scrub_op),
      .issue_scrub_take      (scrub_take),
      .issue_walk_idle       (walk_idle),
      .maint_ingress_op_valid(maint_ingress_op_valid),
      .maint_ingress_op      (maint_ingress_op),
      .ingress_maint_op_taken(ingress_maint_op_taken),
      .pipe_maint_outcome_p3 (pipe_maint_outcome_p3),
      .wbb_tracker_freed     (wbb_tracker_freed)
  );

endmodule
