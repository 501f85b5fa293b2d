// Partition controller test: quota boundaries and random update streams against a model.
module tb_sfl_partition_ctrl;
  import sfl_pkg::*;

  localparam int unsigned RandomCycles = 60000;
  localparam int LineCount = Sets * Ways;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  occupancy_update_t update;
  partition_flags_t part_flags;
  occupancy_t [Partitions-1:0] occupancy;
  logic [Partitions-1:0][MissCountBits-1:0] misses;
  logic [Partitions-1:0][SelectorBits-1:0] selectors;

  // MODEL STATE
  int model_occupancy[Partitions];
  longint model_misses[Partitions];
  bit     pending_miss[Partitions];  // the counter adds a miss one cycle after its update
  int model_selector[Partitions];
  cfg_t next_cfg;  // configuration taken at the next negative edge

  int errors;
  int checks;
  int flag_checks;
  int boundary_hits;
  int saturation_hits;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  sfl_partition_ctrl u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .pipe_part_update_p3(update),
      .part_flags         (part_flags),
      .part_regs_occupancy(occupancy),
      .part_regs_misses   (misses),
      .part_regs_selectors(selectors)
  );

  // MODEL
  function automatic int forwarded_occupancy(int p);
    int count;
    count = model_occupancy[p];
    if (update.inc_valid && int'(update.inc_part) == p) count++;
    if (update.dec_valid && int'(update.dec_part) == p) count--;
    if (update.dec2_valid && int'(update.dec2_part) == p) count--;
    return (count < 0) ? 0 : count;
  endfunction

  function automatic int next_selector(int p);
    int   selector;
    logic dueling;
    selector = model_selector[p];
    dueling  = cfg.policy_mode == 2'd0 || cfg.policy_mode == 2'd3;
    if (dueling && update.miss_valid) begin
      if (update.leader_learned[p] && selector < 1023) selector++;
      else if (update.leader_srrip[p] && selector > 0) selector--;
    end
    return selector;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 12) $display("FAIL partition_ctrl at %0t: %s", $time, what);
  endtask

  task automatic check_counters();
    for (int p = 0; p < int'(Partitions); p++) begin
      checks++;
      if (int'(occupancy[p]) != model_occupancy[p]) begin
        fail($sformatf("occupancy %0d is %0d, expected %0d", p, occupancy[p], model_occupancy[p]));
      end
      if (misses[p] != MissCountBits'(model_misses[p])) begin
        fail($sformatf("misses %0d is %0d, expected %0d", p, misses[p], model_misses[p]));
      end
      if (int'(selectors[p]) != model_selector[p]) begin
        fail($sformatf("selector %0d is %0d, expected %0d", p, selectors[p], model_selector[p]));
      end
    end
  endtask

  // Step of the update for one partition, as an index into the compares
  function automatic int update_step(int p);
    int step;
    step = int'(QuotaStepZero);
    if (update.inc_valid && int'(update.inc_part) == p) step++;
    if (update.dec_valid && int'(update.dec_part) == p) step--;
    if (update.dec2_valid && int'(update.dec2_part) == p) step--;
    return step;
  endfunction

  // Every registered compare against the registered count moved by its step, and the compare
  // the update selects against the count after it
  task automatic check_flags();
    for (int p = 0; p < int'(Partitions); p++) begin
      int count;
      int step;
      for (step = 0; step < int'(QuotaSteps); step++) begin
        count = model_occupancy[p] + step - int'(QuotaStepZero);
        if (count < 0) count = 0;
        flag_checks++;
        if (part_flags.over_max[p][step] != (count > int'(cfg.quota_max[p]))
            || part_flags.at_or_over_max[p][step] != (count >= int'(cfg.quota_max[p]))
            || part_flags.at_or_under_min[p][step] != (count <= int'(cfg.quota_min[p]))) begin
          fail($sformatf(
               "quota compares %0d step %0d: %b%b%b for count %0d, min %0d, max %0d",
               p,
               step,
               part_flags.over_max[p][step],
               part_flags.at_or_over_max[p][step],
               part_flags.at_or_under_min[p][step],
               count,
               cfg.quota_min[p],
               cfg.quota_max[p]
               ));
        end
      end
      count = forwarded_occupancy(p);
      step  = update_step(p);
      if (part_flags.over_max[p][step] != (count > int'(cfg.quota_max[p]))
          || part_flags.at_or_over_max[p][step] != (count >= int'(cfg.quota_max[p]))
          || part_flags.at_or_under_min[p][step] != (count <= int'(cfg.quota_min[p]))) begin
        fail($sformatf("quota flags %0d after the update differ for count %0d", p, count));
      end
      if (part_flags.learned[p] != (model_selector[p] < 512)) begin
        fail($sformatf("learned flag %0d with selector %0d", p, model_selector[p]));
      end
      if (count == int'(cfg.quota_max[p]) || count == int'(cfg.quota_min[p])) boundary_hits++;
    end
  endtask

  task automatic apply_model();
    for (int p = 0; p < int'(Partitions); p++) begin
      int raw;
      raw = model_occupancy[p];
      if (update.inc_valid && int'(update.inc_part) == p) raw++;
      if (update.dec_valid && int'(update.dec_part) == p) raw--;
      if (update.dec2_valid && int'(update.dec2_part) == p) raw--;
      if (raw < 0) saturation_hits++;
      model_selector[p]  = next_selector(p);
      model_occupancy[p] = forwarded_occupancy(p);
      if (pending_miss[p]) model_misses[p] = (model_misses[p] + 1) & 64'hFFFF_FFFF;
      pending_miss[p] = update.miss_valid && int'(update.miss_part) == p;
    end
  endtask

  // One cycle: check the registered counters, present the update, check the forwarded flags
  // unless the quotas changed in this cycle, then let the edge apply it.
  task automatic step(occupancy_update_t next_update);
    logic quotas_changed;
    @(negedge clk);
    check_counters();
    quotas_changed = next_cfg.quota_min != cfg.quota_min || next_cfg.quota_max != cfg.quota_max;
    cfg = next_cfg;
    update = next_update;
    #1;
    if (!quotas_changed) check_flags();
    apply_model();
  endtask

  task automatic set_quota(int p, int minimum, int maximum);
    next_cfg.quota_min[p] = occupancy_t'(minimum);
    next_cfg.quota_max[p] = occupancy_t'(maximum);
  endtask

  function automatic occupancy_update_t inc_only(int p);
    occupancy_update_t u;
    u = '0;
    u.inc_valid = 1'b1;
    u.inc_part = part_t'(p);
    return u;
  endfunction

  function automatic occupancy_update_t move(int from, int to);
    occupancy_update_t u;
    u = inc_only(to);
    u.dec_valid = 1'b1;
    u.dec_part = part_t'(from);
    u.miss_valid = 1'b1;
    u.miss_part = part_t'(to);
    return u;
  endfunction

  // Flags seen in the cycle of an update, through the compare its step selects, worked out by
  // hand.
  task automatic expect_flags(string name, int p, logic over, logic at_or_over, logic under);
    int step;
    step = update_step(p);
    checks++;
    if (part_flags.over_max[p][step] != over || part_flags.at_or_over_max[p][step] != at_or_over
        || part_flags.at_or_under_min[p][step] != under) begin
      fail($sformatf(
           "%s: flags %b%b%b, expected %b%b%b",
           name,
           part_flags.over_max[p][step],
           part_flags.at_or_over_max[p][step],
           part_flags.at_or_under_min[p][step],
           over,
           at_or_over,
           under
           ));
    end
  endtask

  // DIRECTED BOUNDARIES
  task automatic run_directed();
    occupancy_update_t u;

    // Partition 3 filled to its minimum plus one.
    set_quota(3, 4, 8);
    step('0);
    for (int n = 0; n < 5; n++) step(inc_only(3));
    step('0);

    // Back-to-back evictions of partition 3 lines by partition 1: the first update already
    // shows partition 3 at its minimum, the second below it.
    step(move(3, 1));
    expect_flags("first eviction at min + 1", 3, 1'b0, 1'b0, 1'b1);
    step(move(3, 1));
    expect_flags("second eviction", 3, 1'b0, 1'b0, 1'b1);
    step('0);
    expect_flags("after evictions", 3, 1'b0, 1'b0, 1'b1);

    // Partition 1, holding two lines, grows to its maximum with back-to-back installs.
    set_quota(1, 0, 3);
    step('0);
    step(inc_only(1));
    expect_flags("install to max", 1, 1'b0, 1'b1, 1'b0);
    step(inc_only(1));
    expect_flags("install past max", 1, 1'b1, 1'b1, 1'b0);
    step(move(1, 2));
    expect_flags("eviction back to max", 1, 1'b0, 1'b1, 1'b0);

    // Same partition on increment and decrement: no net change.
    step(move(2, 2));
    step(move(1, 1));
    expect_flags("own victim", 1, 1'b0, 1'b1, 1'b0);

    // Two drops from a partition holding one line, and from an empty one: saturate at zero.
    u = '0;
    u.dec_valid = 1'b1;
    u.dec_part = 4'd7;
    u.dec2_valid = 1'b1;
    u.dec2_part = 4'd7;
    step(inc_only(7));
    step(u);
    expect_flags("double drop at one", 7, 1'b0, 1'b0, 1'b1);
    step(u);
    step(u);
    u.inc_valid = 1'b1;
    u.inc_part  = 4'd7;
    step(u);
    step('0);

    // Maximum of zero: an empty partition is at its maximum.
    set_quota(9, 0, 0);
    step('0);
    step('0);
    expect_flags("max zero", 9, 1'b0, 1'b1, 1'b1);
    u = '0;
    u.dec_valid = 1'b1;
    u.dec_part = 4'd9;
    step(u);
    expect_flags("max zero, drop at zero", 9, 1'b0, 1'b1, 1'b1);
    step(inc_only(9));
    expect_flags("max zero, install", 9, 1'b1, 1'b1, 1'b0);
    step('0);

    // Dueling selector steps from the midpoint in both directions, on a miss of another partition.
    u = '0;
    u.miss_valid = 1'b1;
    u.miss_part = 4'd7;
    u.leader_srrip[5] = 1'b1;
    step(u);
    checks++;
    if (part_flags.learned[5]) fail("selector 512 is learned in the cycle of its update");
    step('0);
    checks++;
    if (!part_flags.learned[5]) fail("selector 511 is not learned");
    u.miss_part = 4'd5;
    u.leader_srrip[5] = 1'b0;
    u.leader_learned[5] = 1'b1;
    step(u);
    checks++;
    if (!part_flags.learned[5]) fail("selector 511 is not learned in the cycle of its update");
    step('0);
    checks++;
    if (part_flags.learned[5]) fail("selector 512 is learned");

    // Saturation at both ends.
    for (int n = 0; n < 520; n++) step(u);
    u.leader_learned[5] = 1'b0;
    u.leader_srrip[5]   = 1'b1;
    for (int n = 0; n < 1030; n++) step(u);

    // Forced policies leave the selector alone, misses still count.
    next_cfg.policy_mode = PolicySrrip;
    step(u);
    step(u);
    next_cfg.policy_mode = PolicyLearned;
    step(u);
    next_cfg.policy_mode = 2'd3;
    step(u);
    next_cfg.policy_mode = PolicyDuel;
    step('0);
  endtask

  // RANDOM STREAMS
  function automatic int focus_part();
    return ($urandom_range(0, 3) == 0) ? $urandom_range(0, 15) : $urandom_range(0, 2);
  endfunction

  function automatic occupancy_update_t random_update();
    occupancy_update_t u;
    int total;
    int pick;
    total = 0;
    for (int p = 0; p < int'(Partitions); p++) total += model_occupancy[p];
    u = '0;
    u.inc_valid = $urandom_range(0, 9) < 6 && total < LineCount;
    u.inc_part = part_t'(focus_part());
    u.dec_valid = $urandom_range(0, 9) < 5;
    u.dec_part = part_t'(focus_part());
    u.dec2_valid = $urandom_range(0, 15) == 0;
    u.dec2_part = part_t'(focus_part());
    u.miss_valid = $urandom_range(0, 1) != 0;
    u.miss_part = part_t'(focus_part());
    for (int p = 0; p < int'(Partitions); p++) begin
      pick = $urandom_range(0, 3);
      case (pick)
        0: u.leader_learned[p] = 1'b1;
        1: u.leader_srrip[p] = 1'b1;
        default: ;
      endcase
    end
    return u;
  endfunction

  // New quotas around the current counts, so the compares sit on their edges.
  task automatic random_quotas();
    for (int p = 0; p < int'(Partitions); p++) begin
      int minimum;
      int maximum;
      minimum = model_occupancy[p] + $urandom_range(0, 6) - 3;
      maximum = model_occupancy[p] + $urandom_range(0, 6) - 3;
      if ($urandom_range(0, 9) == 0) maximum = 65535;
      if ($urandom_range(0, 9) == 0) maximum = 0;
      if ($urandom_range(0, 9) == 0) minimum = 0;
      set_quota(p, (minimum < 0) ? 0 : minimum, (maximum < 0) ? 0 : maximum);
    end
    if ($urandom_range(0, 3) == 0) next_cfg.policy_mode = 2'($urandom_range(0, 3));
  endtask

  task automatic run_random();
    for (int unsigned n = 0; n < RandomCycles; n++) begin
      if ($urandom_range(0, 40) == 0) random_quotas();
      if ($urandom_range(0, 5) == 0) step('0);
      else step(random_update());
    end
    step('0);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    flag_checks = 0;
    boundary_hits = 0;
    saturation_hits = 0;
    cfg = '0;
    for (int p = 0; p < int'(Partitions); p++) begin
      cfg.way_mask[p] = '1;
      cfg.quota_min[p] = '0;
      cfg.quota_max[p] = '1;
      cfg.part_group[p] = group_t'(p % 4);
      model_occupancy[p] = 0;
      model_misses[p] = 0;
      pending_miss[p] = 0;
      model_selector[p] = 512;
    end
    cfg.stash_partition = 4'd15;
    cfg.policy_mode = PolicyDuel;
    cfg.bypass_enable = 1'b1;
    next_cfg = cfg;
    update = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_directed();
    run_random();

    $display("partition_ctrl: %0d flag checks, %0d on a quota edge, %0d saturating drops",
             flag_checks, boundary_hits, saturation_hits);
    if (boundary_hits == 0 || saturation_hits == 0) begin
      errors++;
      $display("FAIL partition_ctrl: stimulus never reached a quota edge or a saturating drop");
    end
    if (errors == 0 && checks > 0 && flag_checks > 0) begin
      $display("PASS tb_sfl_partition_ctrl: %0d checks", checks + flag_checks);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_sfl_partition_ctrl: %0d errors in %0d checks", errors,
             checks + flag_checks);
    end
  end

endmodule
