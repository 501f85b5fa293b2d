// Reuse-distance predictor with a lookup copy and a training copy.
module sfl_predictor
  import sfl_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    // Only the reset value is used. The intervals are the maintenance engine's.
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_live_t      cfg_live,
    // verilator lint_on UNUSEDSIGNAL
    input  pred_lookup_t   pipe_pred_lookup_p1,
    output pred_row_data_t pred_pipe_row_p2,
    input  train_t         sampler_pred_train,
    output logic           pred_sampler_train_ready,
    input  pred_flush_t    maint_pred_flush,
    output logic           pred_maint_flush_done,
    output logic           pred_init_done,
    output logic           pred_srrip_force,
    input  logic           regs_pred_force_clear,
    output err_event_t     pred_err_event
);

  localparam int unsigned CodeBits = ReuseBits + PredCheckBits;
  localparam int unsigned RowCodeBits = 2 * CodeBits;
  localparam int unsigned SweepBits = PredRowBits - GroupBits;
  localparam int unsigned StepShift = 4;

  typedef logic [PredCheckBits-1:0] pred_check_t;
  typedef logic [SweepBits-1:0] sweep_t;
  typedef logic [RowCodeBits-1:0] row_bits_t;

  typedef struct packed {
    reuse_t      reuse;
    pred_check_t check;
  } pred_code_t;

  typedef struct packed {
    pred_code_t miss;
    pred_code_t hit;
  } pred_code_row_t;

  typedef enum logic [1:0] {
    ModeInit  = 2'd0,
    ModeIdle  = 2'd1,
    ModeFlush = 2'd2
  } mode_e;

  typedef struct packed {
    mode_e     mode;
    pred_row_t sweep_row;      // next row the init or flush sweep writes
    group_t    flush_group;
    logic      pending_valid;  // flush asked for while a sweep ran
    group_t    pending_group;
    logic      init_done;
    logic      flush_done;
  } ctrl_t;

  typedef struct packed {
    logic      valid;
    logic      use_reset;  // row under a sweep, answer with the reset value
    pred_row_t row;
  } lookup_stage_t;

  typedef struct packed {
    logic           valid;
    logic           drop;   // a flush of this group ran since the read
    pred_row_t      row;
    logic           hit;
    reuse_t sample;
  } train_read_t;

  typedef struct packed {
    logic      valid;
    logic      drop;
    pred_row_t row;
    logic      hit;
    reuse_t    value;
  } train_write_t;

  typedef struct packed {
    logic      valid;
    pred_row_t row;
    logic      hit;
    reuse_t    value;
  } train_done_t;

  typedef struct packed {
    logic        valid;
    pred_index_t index;
  } err_t;

  typedef struct packed {
    logic      valid;
    pred_row_t addr;
    row_bits_t mask;
    row_bits_t data;
  } ram_write_t;

  function automatic pred_index_t entry_index(pred_row_t row, logic hit);
    return {row[PredRowBits-1:SweepBits], hit, row[SweepBits-1:0]};
  endfunction

  ctrl_t          ctrl_q;
  ctrl_t          ctrl_d;
  logic           ctrl_en;
  logic           sweep_write;
  logic           sweep_last;
  logic           flush_start;
  logic           flush_request_valid;
  group_t         flush_request_group;

  lookup_stage_t  lookup_p2_q;
  lookup_stage_t  lookup_p1_d;
  logic           lookup_en;
  pred_code_row_t lookup_code_p2;
  reuse_t         lookup_miss_fixed_p2;
  reuse_t         lookup_hit_fixed_p2;
  logic           lookup_miss_ce_p2;
  logic           lookup_miss_ue_p2;
  logic           lookup_miss_poison_p2;
  logic           lookup_hit_ce_p2;
  logic           lookup_hit_ue_p2;
  logic           lookup_hit_poison_p2;
  logic           lookup_miss_err_p2;
  logic           lookup_hit_err_p2;
  logic           lookup_err_p2;

  logic           train_accept_t0;
  train_read_t    train_t0_d;
  train_read_t    train_t1_q;
  logic           train_t1_en;
  pred_code_row_t train_code_t1;
  reuse_t         train_miss_fixed_t1;
  reuse_t         train_hit_fixed_t1;
  logic           train_miss_ce_t1;
  logic           train_miss_ue_t1;
  logic           train_miss_poison_t1;
  logic           train_hit_ce_t1;
  logic           train_hit_ue_t1;
  logic           train_hit_poison_t1;
  logic           train_miss_err_t1;
  logic           train_hit_err_t1;
  logic           train_err_t1;
  logic           train_sel_ue_t1;
  reuse_t         train_sel_fixed_t1;
  logic           train_forward_t2_t1;
  logic           train_forward_t3_t1;
  reuse_t         train_base_t1;
  logic           train_up_t1;
  logic           train_down_t1;
  reuse_t         train_distance_t1;
  reuse_t         train_shifted_t1;
  reuse_t         train_step_t1;
  reuse_t         train_next_t1;
  train_write_t   train_t1_d;
  train_write_t   train_t2_q;
  logic           train_t2_en;
  logic           train_write_t2;
  pred_check_t    train_check_t2;
  train_done_t    train_t2_d;
  train_done_t    train_t3_q;
  logic           train_t3_en;

  pred_check_t    reset_check;
  pred_code_t     reset_code;
  ram_write_t     ram_write;

  err_t           err_d;
  err_t           err_q;
  logic           err_en;
  logic           force_q;
  logic           force_en;

  // SWEEP CONTROL
  // A training write in T2 takes the shared write port first, and the sweep waits that cycle.
  assign flush_request_valid = ctrl_q.pending_valid || maint_pred_flush.valid;
  assign flush_request_group = ctrl_q.pending_valid ? ctrl_q.pending_group : maint_pred_flush.group;
  assign sweep_write = (ctrl_q.mode != ModeIdle) && !train_write_t2;
  assign sweep_last = (ctrl_q.mode == ModeInit) ? (ctrl_q.sweep_row == '1)
      : (ctrl_q.sweep_row[SweepBits-1:0] == '1);
  assign flush_start = flush_request_valid && ((ctrl_q.mode == ModeIdle)
      || (sweep_write && sweep_last));

  always_comb begin
    ctrl_d = ctrl_q;
    ctrl_d.flush_done = 1'b0;

    if (maint_pred_flush.valid && ctrl_q.mode != ModeIdle) begin
      ctrl_d.pending_valid = 1'b1;
      ctrl_d.pending_group = maint_pred_flush.group;
    end

    if (sweep_write) begin
      ctrl_d.sweep_row = ctrl_q.sweep_row + 1'b1;
      if (sweep_last) begin
        ctrl_d.mode = ModeIdle;
        if (ctrl_q.mode == ModeInit) ctrl_d.init_done = 1'b1;
        else ctrl_d.flush_done = 1'b1;
      end
    end

    if (flush_start) begin
      ctrl_d.mode = ModeFlush;
      ctrl_d.flush_group = flush_request_group;
      ctrl_d.sweep_row = {flush_request_group, sweep_t'(0)};
      ctrl_d.pending_valid = 1'b0;
    end
  end

  assign ctrl_en = (ctrl_q.mode != ModeIdle) || maint_pred_flush.valid || ctrl_q.flush_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '{mode: ModeInit, default: '0};
    end else if (ctrl_en) begin
      ctrl_q <= ctrl_d;
    end
  end

  assign pred_init_done = ctrl_q.init_done;
  assign pred_maint_flush_done = ctrl_q.flush_done;
  assign pred_sampler_train_ready = ctrl_q.mode == ModeIdle;

  // RESET VALUE CODE
  sfl_secded_enc #(
      .DATA_W(ReuseBits)
  ) u_reset_enc (
      .data  (cfg_live.predictor_reset),
      .poison(1'b0),
      .check (reset_check)
  );

  assign reset_code = '{reuse: cfg_live.predictor_reset, check: reset_check};

  // LOOKUP P1
  always_comb begin
    lookup_p1_d.valid = pipe_pred_lookup_p1.valid;
    lookup_p1_d.row = pipe_pred_lookup_p1.row;
    lookup_p1_d.use_reset = (ctrl_q.mode == ModeInit) || (ctrl_q.mode == ModeFlush
        && pipe_pred_lookup_p1.row[PredRowBits-1-:GroupBits] == ctrl_q.flush_group);
  end

  assign lookup_en = pipe_pred_lookup_p1.valid || lookup_p2_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_p2_q <= '0;
    end else if (lookup_en) begin
      lookup_p2_q <= lookup_p1_d;
    end
  end

  sfl_ram_1r1w #(
      .DEPTH(PredRows),
      .WIDTH(RowCodeBits)
  ) u_lookup_ram (
      .clk    (clk),
      .rd_en  (pipe_pred_lookup_p1.valid),
      .rd_addr(pipe_pred_lookup_p1.row),
      .rd_data(lookup_code_p2),
      .wr_en  (ram_write.valid),
      .wr_addr(ram_write.addr),
      .wr_mask(ram_write.mask),
      .wr_data(ram_write.data)
  );

  // LOOKUP P2
  sfl_secded_dec #(
      .DATA_W(ReuseBits)
  ) u_lookup_miss_dec (
      .data         (lookup_code_p2.miss.reuse),
      .check        (lookup_code_p2.miss.check),
      .data_fixed   (lookup_miss_fixed_p2),
      .corrected    (lookup_miss_ce_p2),
      .uncorrectable(lookup_miss_ue_p2),
      .poisoned     (lookup_miss_poison_p2)
  );

  sfl_secded_dec #(
      .DATA_W(ReuseBits)
  ) u_lookup_hit_dec (
      .data         (lookup_code_p2.hit.reuse),
      .check        (lookup_code_p2.hit.check),
      .data_fixed   (lookup_hit_fixed_p2),
      .corrected    (lookup_hit_ce_p2),
      .uncorrectable(lookup_hit_ue_p2),
      .poisoned     (lookup_hit_poison_p2)
  );

  always_comb begin
    pred_pipe_row_p2.miss_reuse = lookup_miss_fixed_p2;
    pred_pipe_row_p2.hit_reuse  = lookup_hit_fixed_p2;
    if (lookup_p2_q.use_reset || lookup_miss_ue_p2 || lookup_miss_poison_p2) begin
      pred_pipe_row_p2.miss_reuse = cfg_live.predictor_reset;
    end
    if (lookup_p2_q.use_reset || lookup_hit_ue_p2 || lookup_hit_poison_p2) begin
      pred_pipe_row_p2.hit_reuse = cfg_live.predictor_reset;
    end
  end

  assign lookup_miss_err_p2 = lookup_miss_ce_p2 || lookup_miss_ue_p2 || lookup_miss_poison_p2;
  assign lookup_hit_err_p2 = lookup_hit_ce_p2 || lookup_hit_ue_p2 || lookup_hit_poison_p2;
  assign lookup_err_p2 = lookup_p2_q.valid && !lookup_p2_q.use_reset
      && (lookup_miss_err_p2 || lookup_hit_err_p2);

  // TRAINING T0, READ
  assign train_accept_t0 = sampler_pred_train.valid && pred_sampler_train_ready;

  always_comb begin
    train_t0_d.valid = train_accept_t0;
    train_t0_d.row = {
      sampler_pred_train.index[PredIndexBits-1-:GroupBits], sampler_pred_train.index[SweepBits-1:0]
    };
    train_t0_d.hit = sampler_pred_train.index[SweepBits];
    train_t0_d.sample = sampler_pred_train.sample;
    train_t0_d.drop = maint_pred_flush.valid && maint_pred_flush.group == sampler_pred_train.index[PredIndexBits-1-:GroupBits];
  end

  assign train_t1_en = train_accept_t0 || train_t1_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_t1_q <= '0;
    end else if (train_t1_en) begin
      train_t1_q <= train_t0_d;
    end
  end

  sfl_ram_1r1w #(
      .DEPTH(PredRows),
      .WIDTH(RowCodeBits)
  ) u_train_ram (
      .clk    (clk),
      .rd_en  (train_accept_t0),
      .rd_addr(train_t0_d.row),
      .rd_data(train_code_t1),
      .wr_en  (ram_write.valid),
      .wr_addr(ram_write.addr),
      .wr_mask(ram_write.mask),
      .wr_data(ram_write.data)
  );

  // TRAINING T1, STEP
  sfl_secded_dec #(
      .DATA_W(ReuseBits)
  ) u_train_miss_dec (
      .data         (train_code_t1.miss.reuse),
      .check        (train_code_t1.miss.check),
      .data_fixed   (train_miss_fixed_t1),
      .corrected    (train_miss_ce_t1),
      .uncorrectable(train_miss_ue_t1),
      .poisoned     (train_miss_poison_t1)
  );

  sfl_secded_dec #(
      .DATA_W(ReuseBits)
  ) u_train_hit_dec (
      .data         (train_code_t1.hit.reuse),
      .check        (train_code_t1.hit.check),
      .data_fixed   (train_hit_fixed_t1),
      .corrected    (train_hit_ce_t1),
      .uncorrectable(train_hit_ue_t1),
      .poisoned     (train_hit_poison_t1)
  );

  assign train_miss_err_t1 = train_miss_ce_t1 || train_miss_ue_t1 || train_miss_poison_t1;
  assign train_hit_err_t1 = train_hit_ce_t1 || train_hit_ue_t1 || train_hit_poison_t1;
  assign train_err_t1 = train_t1_q.valid && (train_miss_err_t1 || train_hit_err_t1);

  assign train_sel_ue_t1 = train_t1_q.hit ? (train_hit_ue_t1 || train_hit_poison_t1)
      : (train_miss_ue_t1 || train_miss_poison_t1);
  assign train_sel_fixed_t1 = train_t1_q.hit ? train_hit_fixed_t1 : train_miss_fixed_t1;

  // The RAM returns the old word for a read in the cycle of a write, so the two updates
  // written after this read was issued are forwarded.
  assign train_forward_t2_t1 = train_t2_q.valid && !train_t2_q.drop
      && train_t2_q.row == train_t1_q.row && train_t2_q.hit == train_t1_q.hit;
  assign train_forward_t3_t1 = train_t3_q.valid && train_t3_q.row == train_t1_q.row
      && train_t3_q.hit == train_t1_q.hit;

  always_comb begin
    if (train_forward_t2_t1) train_base_t1 = train_t2_q.value;
    else if (train_forward_t3_t1) train_base_t1 = train_t3_q.value;
    else if (train_sel_ue_t1) train_base_t1 = cfg_live.predictor_reset;
    else train_base_t1 = train_sel_fixed_t1;
  end

  // The step never exceeds the distance, so the result stays between the old value and the
  // sample and needs no clamp at 0 or 127.
  assign train_up_t1 = train_t1_q.sample > train_base_t1;
  assign train_down_t1 = train_t1_q.sample < train_base_t1;
  assign train_distance_t1 = train_up_t1 ? (train_t1_q.sample - train_base_t1)
      : (train_base_t1 - train_t1_q.sample);
  assign train_shifted_t1 = train_distance_t1 >> StepShift;
  assign train_step_t1 = (train_shifted_t1 == '0) ? reuse_t'(1) : train_shifted_t1;

  always_comb begin
    if (train_up_t1) train_next_t1 = train_base_t1 + train_step_t1;
    else if (train_down_t1) train_next_t1 = train_base_t1 - train_step_t1;
    else train_next_t1 = train_base_t1;
  end

  always_comb begin
    train_t1_d.valid = train_t1_q.valid;
    train_t1_d.drop = train_t1_q.drop || (maint_pred_flush.valid
        && maint_pred_flush.group == train_t1_q.row[PredRowBits-1-:GroupBits]);
    train_t1_d.row = train_t1_q.row;
    train_t1_d.hit = train_t1_q.hit;
    train_t1_d.value = train_next_t1;
  end

  assign train_t2_en = train_t1_q.valid || train_t2_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_t2_q <= '0;
    end else if (train_t2_en) begin
      train_t2_q <= train_t1_d;
    end
  end

  // TRAINING T2, WRITE BOTH COPIES
  assign train_write_t2 = train_t2_q.valid && !train_t2_q.drop;

  sfl_secded_enc #(
      .DATA_W(ReuseBits)
  ) u_train_enc (
      .data  (train_t2_q.value),
      .poison(1'b0),
      .check (train_check_t2)
  );

  always_comb begin
    pred_code_t train_code;
    train_code = '{reuse: train_t2_q.value, check: train_check_t2};
    ram_write.valid = train_write_t2 || sweep_write;
    if (train_write_t2) begin
      ram_write.addr = train_t2_q.row;
      ram_write.data = {train_code, train_code};
      ram_write.mask = train_t2_q.hit ? row_bits_t'({{CodeBits{1'b0}}, {CodeBits{1'b1}}})
          : row_bits_t'({{CodeBits{1'b1}}, {CodeBits{1'b0}}});
    end else begin
      ram_write.addr = ctrl_q.sweep_row;
      ram_write.data = {reset_code, reset_code};
      ram_write.mask = '1;
    end
  end

  // last update written, for the read issued in its write cycle
  always_comb begin
    train_t2_d.valid = train_write_t2;
    train_t2_d.row   = train_t2_q.row;
    train_t2_d.hit   = train_t2_q.hit;
    train_t2_d.value = train_t2_q.value;
  end

  assign train_t3_en = train_write_t2 || train_t3_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_t3_q <= '0;
    end else if (train_t3_en) begin
      train_t3_q <= train_t2_d;
    end
  end

  // ERRORS
  // A lookup error wins over a training error in the same cycle, and both set the force.
  always_comb begin
    err_d.valid = lookup_err_p2 || train_err_t1;
    if (lookup_err_p2) begin
      err_d.index = entry_index(lookup_p2_q.row, !lookup_miss_err_p2);
    end else begin
      err_d.index = entry_index(train_t1_q.row, !train_miss_err_t1);
    end
  end

  assign err_en = err_d.valid || err_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else if (err_en) begin
      err_q <= err_d;
    end
  end

  assign force_en = err_d.valid || regs_pred_force_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_q <= 1'b0;
    end else if (force_en) begin
      force_q <= err_d.valid;
    end
  end

  assign pred_srrip_force = force_q;

  always_comb begin
    pred_err_event = '0;
    pred_err_event.valid = err_q.valid;
    pred_err_event.kind = err_q.valid ? ERR_PRED_ECC : ERR_NONE;
    pred_err_event.set = err_index_t'(err_q.index);
  end

endmodule
