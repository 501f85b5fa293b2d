// Predictor test: init sweep, training steps, forwarding, flush, ECC and random traffic.
module tb_sfl_predictor;
  import sfl_pkg::*;

  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned Window = 4;  // cycles an old value may still be read after a change
  localparam int unsigned Forever = 32'h7fff_ffff;
  localparam int unsigned CodeBits = ReuseBits + PredCheckBits;
  localparam int unsigned HistoryDepth = 16;

  typedef struct {
    int value;
    int expiry;
  } old_value_t;

  logic           clk;
  logic           rst_n;
  cfg_live_t      cfg_live;
  pred_lookup_t   lookup;
  pred_row_data_t row_p2;
  train_t         train;
  logic           train_ready;
  pred_flush_t    flush;
  logic           flush_done;
  logic           init_done;
  logic           srrip_force;
  logic           force_clear;
  err_event_t     err_event;

  int             errors;
  int             checks;
  int             cycle;
  int             model                                                       [PredEntries];
  old_value_t     history                                                     [PredEntries] [$];
  logic           flush_open;
  group_t         flush_group;
  int             flushes_done;
  int             err_count;
  pred_index_t    err_last_index;
  logic           expect_errors;
  logic           lookup_prev_valid;
  pred_row_t      lookup_prev_row;
  int             lookup_prev_cycle;
  int             trains_accepted;
  int             trains_dropped;
  int             lookups_checked;
  logic           train_ready_seen;  // the update of the last cycle was taken

  always @(posedge clk) train_ready_seen <= train.valid && train_ready;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  sfl_predictor u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_live                (cfg_live),
      .pipe_pred_lookup_p1     (lookup),
      .pred_pipe_row_p2        (row_p2),
      .sampler_pred_train      (train),
      .pred_sampler_train_ready(train_ready),
      .maint_pred_flush        (flush),
      .pred_maint_flush_done   (flush_done),
      .pred_init_done          (init_done),
      .pred_srrip_force        (srrip_force),
      .regs_pred_force_clear   (force_clear),
      .pred_err_event          (err_event)
  );

  // MODEL
  function automatic int train_step(int value, int sample);
    int difference;
    int step;
    difference = sample - value;
    if (difference == 0) return value;
    step = ((difference > 0) ? difference : -difference) / 16;
    if (step < 1) step = 1;
    return (difference > 0) ? value + step : value - step;
  endfunction

  function automatic pred_index_t index_of(pred_row_t row, logic hit);
    return {row[PredRowBits-1-:GroupBits], hit, row[PredFoldBits-1:0]};
  endfunction

  function automatic pred_row_t row_of(pred_index_t index);
    return {index[PredIndexBits-1-:GroupBits], index[PredFoldBits-1:0]};
  endfunction

  function automatic group_t group_of(pred_index_t index);
    return index[PredIndexBits-1-:GroupBits];
  endfunction

  task automatic check(logic ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic void set_value(int index, int value, int expiry);
    if (model[index] != value) begin
      history[index].push_back('{value: model[index], expiry: expiry});
      if (history[index].size() > HistoryDepth) void'(history[index].pop_front());
    end
    model[index] = value;
  endfunction

  function automatic logic value_ok(int index, int value, int at);
    if (value == model[index]) return 1'b1;
    foreach (history[index][k]) begin
      if (history[index][k].value == value && history[index][k].expiry >= at) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic model_reset(int value);
    for (int i = 0; i < int'(PredEntries); i++) begin
      model[i] = value;
      history[i].delete();
    end
  endtask

  // MONITOR
  // The lookup of cycle c is checked in cycle c + 1, before the updates taken in c + 1.
  always @(negedge clk) begin
    if (rst_n) begin
      if (lookup_prev_valid && init_done) begin
        pred_index_t miss_index;
        pred_index_t hit_index;
        miss_index = index_of(lookup_prev_row, 1'b0);
        hit_index  = index_of(lookup_prev_row, 1'b1);
        lookups_checked++;
        check(value_ok(int'(miss_index), int'(row_p2.miss_reuse), lookup_prev_cycle), $sformatf(
              "lookup of entry %0d gave %0d, model %0d",
              miss_index,
              row_p2.miss_reuse,
              model[miss_index]
              ));
        check(
            value_ok(int'(hit_index), int'(row_p2.hit_reuse), lookup_prev_cycle), $sformatf(
            "lookup of entry %0d gave %0d, model %0d", hit_index, row_p2.hit_reuse, model[hit_index]
            ));
      end
      lookup_prev_valid = lookup.valid && init_done;
      lookup_prev_row   = lookup.row;
      lookup_prev_cycle = cycle;

      if (flush_done) begin
        check(flush_open, "flush done without a flush");
        for (int i = 0; i < int'(PredEntries); i++) begin
          if (group_of(pred_index_t'(i)) == flush_group) begin
            foreach (history[i][k]) begin
              if (history[i][k].expiry == Forever) history[i][k].expiry = cycle + Window;
            end
          end
        end
        flush_open = 1'b0;
        flushes_done++;
      end

      if (flush.valid) begin
        check(!flush_open, "test sent a flush while one runs");
        flush_open  = 1'b1;
        flush_group = flush.group;
        for (int i = 0; i < int'(PredEntries); i++) begin
          if (group_of(pred_index_t'(i)) == flush.group) begin
            set_value(i, int'(cfg_live.predictor_reset), Forever);
          end
        end
      end

      if (train.valid && train_ready) begin
        trains_accepted++;
        if (flush_open && group_of(train.index) == flush_group) begin
          trains_dropped++;
        end else begin
          set_value(int'(train.index), train_step(model[train.index], int'(train.sample)),
                    cycle + Window);
        end
      end

      if (err_event.valid) begin
        err_count++;
        err_last_index = pred_index_t'(err_event.set);
        check(err_event.kind == ERR_PRED_ECC, "error event of the wrong kind");
        check(expect_errors, $sformatf("unexpected error event for entry %0d", err_event.set));
      end

      check(!(train.valid && !init_done && train_ready), "training taken before init done");
      cycle++;
    end
  end

  // DRIVERS
  task automatic idle(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      lookup = '0;
      train = '0;
      flush = '0;
      force_clear = 1'b0;
    end
  endtask

  task automatic send_train(pred_index_t index, reuse_t sample);
    @(posedge clk);
    #1;
    lookup = '0;
    flush  = '0;
    train  = '{valid: 1'b1, index: index, sample : sample};
    while (!train_ready) begin
      @(posedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    train = '0;
  endtask

  task automatic send_lookup(pred_row_t row);
    @(posedge clk);
    #1;
    train  = '0;
    flush  = '0;
    lookup = '{valid: 1'b1, row: row};
    @(posedge clk);
    #1;
    lookup = '0;
  endtask

  task automatic send_flush(group_t group);
    @(posedge clk);
    #1;
    flush = '{valid: 1'b1, group: group};
    @(posedge clk);
    #1;
    flush = '0;
  endtask

  task automatic wait_flush_done();
    int start;
    start = flushes_done;
    while (flushes_done == start) idle(1);
    idle(2);
  endtask

  task automatic sweep_lookups();
    for (int r = 0; r < int'(PredRows); r++) begin
      @(posedge clk);
      #1;
      lookup = '{valid: 1'b1, row: pred_row_t'(r)};
    end
    idle(3);
  endtask

  task automatic do_reset(reuse_t reset_value);
    rst_n = 1'b0;
    lookup = '0;
    train = '0;
    flush = '0;
    force_clear = 1'b0;
    cfg_live = '0;
    cfg_live.predictor_reset = reset_value;
    lookup_prev_valid = 1'b0;
    flush_open = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset(int'(reset_value));
  endtask

  // CASES
  task automatic case_init(reuse_t reset_value);
    int cycles;
    do_reset(reset_value);
    cycles = 0;
    while (!init_done) begin
      @(posedge clk);
      #1;
      // lookups during the sweep may return anything but must not raise errors
      lookup = '{valid: ($urandom_range(0, 3) == 0), row: pred_row_t'($urandom)};
      check(!train_ready || init_done, "ready during the init sweep");
      cycles++;
    end
    lookup = '0;
    check(cycles >= int'(PredRows) && cycles < int'(PredRows) + 8, $sformatf(
          "init sweep took %0d cycles", cycles));
    idle(2);
    sweep_lookups();
    check(!srrip_force, "SRRIP force after init");
  endtask

  task automatic case_steps();
    // saturation at 127 and 0, and no step when equal
    pred_index_t index;
    index = pred_index_t'(11'h155);
    for (int k = 0; k < 80; k++) send_train(index, 7'd127);
    idle(6);
    send_lookup(row_of(index));
    idle(2);
    check(model[index] == 127, $sformatf("entry did not saturate at 127: %0d", model[index]));
    send_train(index, 7'd127);
    for (int k = 0; k < 80; k++) send_train(index, 7'd0);
    idle(6);
    check(model[index] == 0, $sformatf("entry did not saturate at 0: %0d", model[index]));
    send_lookup(row_of(index));
    // one step from each side of a few values
    for (int value = 0; value < 128; value += 9) begin
      for (int sample = 0; sample < 128; sample += 13) begin
        pred_index_t probe;
        probe = pred_index_t'($urandom);
        send_train(probe, reuse_t'(sample));
        idle(4);
        send_lookup(row_of(probe));
      end
    end
    idle(4);
  endtask

  task automatic case_forwarding();
    // back-to-back updates of one entry, of both entries of one row, and interleaved rows
    pred_index_t a;
    pred_index_t b;
    pred_index_t c;
    a = 11'h2a7;
    b = a ^ 11'h100;
    c = 11'h0c3;
    @(posedge clk);
    #1;
    for (int k = 0; k < 24; k++) begin
      pred_index_t pick;
      case (k % 6)
        0, 1, 2: pick = a;
        3: pick = b;
        4: pick = a;
        default: pick = c;
      endcase
      train = '{valid: 1'b1, index: pick, sample : reuse_t'((k * 37) % 128)};
      @(posedge clk);
      #1;
    end
    train = '0;
    idle(5);
    send_lookup(row_of(a));
    send_lookup(row_of(c));
    idle(2);
  endtask

  task automatic case_flush(int offset, logic first_row);
    // a training of the flushed group in flight is dropped, another group's is kept
    pred_index_t victim;
    pred_index_t keeper;
    group_t group;
    group  = group_t'($urandom);
    // the sweep writes the first row of the group while the update is still in flight
    victim = {group, 1'b1, first_row ? 8'd0 : 8'($urandom)};
    keeper = {group + 2'd1, 1'b0, 8'($urandom)};
    for (int k = 0; k < 6; k++) send_train(victim, 7'd100);
    idle(6);
    @(posedge clk);
    #1;
    train = '{valid: 1'b1, index: victim, sample : 7'd0};
    if (offset == 0) flush = '{valid: 1'b1, group: group};
    for (int k = 1; k <= 3; k++) begin
      @(posedge clk);
      #1;
      train = (k == 1) ? '{valid: 1'b1, index: keeper, sample : 7'd120} : '0;
      flush = (k == offset) ? '{valid: 1'b1, group: group} : '0;
    end
    @(posedge clk);
    #1;
    train = '0;
    flush = '0;
    wait_flush_done();
    check(model[victim] == int'(cfg_live.predictor_reset), "model kept a flushed entry");
    send_lookup(row_of(victim));
    send_lookup(row_of(keeper));
    idle(2);
  endtask

  task automatic flip_bits(logic lookup_copy, pred_index_t index, int first_bit, int second_bit);
    pred_row_t row;
    int base;
    row  = row_of(index);
    base = index[PredFoldBits] ? 0 : CodeBits;
    @(posedge clk);
    #1;
    if (lookup_copy) begin
      u_dut.u_lookup_ram.g_flop.mem[row][base+first_bit] <=
          !u_dut.u_lookup_ram.g_flop.mem[row][base+first_bit];
    end else begin
      u_dut.u_train_ram.g_flop.mem[row][base+first_bit] <=
          !u_dut.u_train_ram.g_flop.mem[row][base+first_bit];
    end
    if (second_bit >= 0) begin
      @(posedge clk);
      #1;
      if (lookup_copy) begin
        u_dut.u_lookup_ram.g_flop.mem[row][base+second_bit] <=
            !u_dut.u_lookup_ram.g_flop.mem[row][base+second_bit];
      end else begin
        u_dut.u_train_ram.g_flop.mem[row][base+second_bit] <=
            !u_dut.u_train_ram.g_flop.mem[row][base+second_bit];
      end
    end
    idle(1);
  endtask

  task automatic expect_one_error(pred_index_t index, int count_before, string what);
    check(err_count == count_before + 1, $sformatf(
          "%s: %0d error events, expected 1", what, err_count - count_before));
    check(err_last_index == index, $sformatf(
          "%s: error names entry %0d, expected %0d", what, err_last_index, index));
    check(srrip_force, $sformatf("%s: SRRIP force not set", what));
  endtask

  task automatic clear_force();
    @(posedge clk);
    #1;
    force_clear = 1'b1;
    @(posedge clk);
    #1;
    force_clear = 1'b0;
    idle(1);
    check(!srrip_force, "SRRIP force did not clear");
  endtask

  task automatic case_ecc();
    pred_index_t index;
    pred_row_t row;
    int err_start;
    int reset_value;
    reset_value = int'(cfg_live.predictor_reset);
    expect_errors = 1'b1;

    // single bit in the lookup copy: corrected value, error, force
    index = 11'h1f0;
    row = row_of(index);
    send_train(index, 7'd90);
    idle(6);
    err_start = err_count;
    flip_bits(1'b1, index, 3, -1);
    send_lookup(row);
    idle(3);
    expect_one_error(index, err_start, "single-bit lookup error");
    clear_force();

    // two bits in the other entry of the lookup copy: reset value for that entry
    index = index ^ 11'h100;
    send_train(index, 7'd5);
    idle(6);
    err_start = err_count;
    flip_bits(1'b1, index, 1, 8);
    // the lookup copy keeps the bad word, so the corrupted entry now reads as the reset value
    set_value(int'(index), reset_value, 0);
    send_lookup(row);
    idle(3);
    expect_one_error(index, err_start, "double-bit lookup error");
    clear_force();

    // single bit in the training copy: the update starts from the corrected value
    index = 11'h4c2;
    row   = row_of(index);
    send_train(index, 7'd80);
    idle(6);
    err_start = err_count;
    flip_bits(1'b0, index, 6, -1);
    send_train(index, 7'd10);
    idle(6);
    expect_one_error(index, err_start, "single-bit training error");
    send_lookup(row);
    clear_force();

    // two bits in the training copy: the update starts from the reset value
    index = 11'h6c2;
    row   = row_of(index);
    send_train(index, 7'd120);
    send_train(index, 7'd120);
    idle(6);
    err_start = err_count;
    flip_bits(1'b0, index, 0, 11);
    model[index] = reset_value;
    send_train(index, 7'd120);
    idle(6);
    expect_one_error(index, err_start, "double-bit training error");
    send_lookup(row);
    idle(3);
    check(err_count == err_start + 1, "repaired entry still reports an error");
    clear_force();

    // the set wins over a clear in the same cycle
    index = 11'h013;
    row   = row_of(index);
    flip_bits(1'b1, index, 2, -1);
    @(posedge clk);
    #1;
    lookup = '{valid: 1'b1, row: row};
    @(posedge clk);
    #1;
    lookup = '0;
    force_clear = 1'b1;
    @(posedge clk);
    #1;
    force_clear = 1'b0;
    idle(1);
    check(srrip_force, "clear in the error cycle won over the set");
    clear_force();

    // repair the corrupted lookup rows with a flush of every group
    for (int g = 0; g < 4; g++) begin
      send_flush(group_t'(g));
      wait_flush_done();
    end
    expect_errors = 1'b0;
  endtask

  task automatic case_random(int cycles);
    pred_index_t pool[16];
    int next_flush;
    foreach (pool[k]) pool[k] = pred_index_t'($urandom);
    next_flush = 4000;
    for (int k = 0; k < cycles; k++) begin
      @(posedge clk);
      #1;
      if (!train.valid || train_ready_seen) begin
        if ($urandom_range(0, 99) < 60) begin
          train = '{
              valid: 1'b1,
              index:
              (
              $urandom_range(0, 3) == 0
              ) ?
              pred_index_t'($urandom)
              :
              pool[$urandom_range(0, 15)],
              sample : reuse_t'($urandom)
          };
        end else begin
          train = '0;
        end
      end
      lookup = '{
          valid: ($urandom_range(0, 99) < 70),
          row:
          (
          $urandom_range(0, 1) == 0
          ) ?
          pred_row_t'($urandom)
          : {
          pool[$urandom_range(0, 15)][PredIndexBits-1-:GroupBits]
          ,
          pool[$urandom_range(0, 15)][PredFoldBits-1:0]
          }
      };
      flush = '0;
      if (k == next_flush && !flush_open) begin
        flush = '{valid: 1'b1, group: group_t'($urandom)};
        next_flush = k + 2500 + $urandom_range(0, 2000);
      end
    end
    train  = '0;
    lookup = '0;
    flush  = '0;
    while (flush_open) idle(1);
    idle(6);
  endtask

  // SEQUENCE
  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    err_count = 0;
    flushes_done = 0;
    expect_errors = 1'b0;
    trains_accepted = 0;
    trains_dropped = 0;
    lookups_checked = 0;

    case_init(7'd32);
    $display("init done, cycle %0d, %0d errors", cycle, errors);
    case_steps();
    $display("steps done, cycle %0d, %0d errors", cycle, errors);
    case_forwarding();
    $display("forwarding done, cycle %0d, %0d errors", cycle, errors);
    for (int offset = 0; offset < 4; offset++) begin
      case_flush(offset, 1'b1);
      case_flush(offset, 1'b0);
    end
    $display("flush done, cycle %0d, %0d errors", cycle, errors);
    case_ecc();
    $display("ecc done, cycle %0d, %0d errors", cycle, errors);
    case_random(RandomCycles);
    sweep_lookups();
    $display("random done, cycle %0d, %0d errors", cycle, errors);

    // a second reset with another reset value; the RAMs keep their old contents
    case_init(7'd45);
    case_forwarding();
    case_random(RandomCycles / 3);
    sweep_lookups();

    check(trains_dropped > 0, "no training was dropped by a flush");
    $display("tb_sfl_predictor: %0d checks, %0d lookups, %0d trainings (%0d dropped), %0d flushes",
             checks, lookups_checked, trains_accepted, trains_dropped, flushes_done);
    if (errors == 0) begin
      $display("PASS tb_sfl_predictor");
      $finish;
    end else begin
      $display("FAIL tb_sfl_predictor: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    #50_000_000;
    $display("FAIL tb_sfl_predictor: timeout");
    $fatal(1);
  end

endmodule
