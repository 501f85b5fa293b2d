// Victim selector test: directed corner cases and random requests against a model.
module tb_sfl_victim_sel;
  import sfl_pkg::*;

  localparam int unsigned RandomRequests = 40000;

  typedef struct {
    way_mask_t             mask[Partitions];
    logic [Partitions-1:0] over_max;
    logic [Partitions-1:0] at_or_over_max;
    logic [Partitions-1:0] at_or_under_min;
  } scene_t;

  logic clk;
  logic rst_n;
  logic pipe_stall;
  cfg_t cfg;
  partition_flags_t part_flags;
  occupancy_update_t update;
  victim_req_t req;
  victim_result_t result;

  int errors;
  int checks;
  int class_hits[4];
  int bypass_hits;
  int stall_cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  sfl_victim_sel u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pipe_stall           (pipe_stall),
      .cfg                  (cfg),
      .part_flags           (part_flags),
      .pipe_part_update_p3  (update),
      .pipe_victim_req_p2   (req),
      .victim_pipe_result_p3(result)
  );

  // MODEL
  // Eligibility and classes of a miss, rule by rule, then the policy ranking inside the first
  // class that holds a way.
  function automatic int magnitude(etr_t etr);
    return (etr < 0) ? -int'(etr) : int'(etr);
  endfunction

  function automatic logic ranks_before(victim_req_t r, int a, int b);
    if (!r.learned) return r.repl[a].rrpv > r.repl[b].rrpv;
    if (magnitude(r.repl[a].etr) != magnitude(r.repl[b].etr)) begin
      return magnitude(r.repl[a].etr) > magnitude(r.repl[b].etr);
    end
    return r.repl[a].etr < 0 && r.repl[b].etr >= 0;
  endfunction

  function automatic int way_class(victim_req_t r, scene_t s, int w);
    int   p;
    int   o;
    logic v;
    logic eligible;
    p = int'(r.requester);
    o = int'(r.owner[w]);
    v = r.way_valid[w];
    if (r.excluded[w]) eligible = 1'b0;
    else if (s.at_or_over_max[p]) eligible = v && o == p;
    else if (v && o != p && s.at_or_under_min[o] && s.mask[o][w]) eligible = 1'b0;
    else eligible = s.mask[p][w] || (v && s.over_max[o]);
    if (!eligible) return 0;
    if (!v) return 1;
    if (!s.mask[o][w] || s.over_max[o]) return 2;
    return 3;
  endfunction

  function automatic victim_result_t model(victim_req_t r, scene_t s);
    victim_result_t expect_result;
    int cls[Ways];
    int best;
    logic any_invalid;
    logic all_below;
    expect_result = '0;
    if (!r.valid) return expect_result;
    for (int w = 0; w < int'(Ways); w++) cls[w] = way_class(r, s, w);
    best = -1;
    for (int c = 1; c <= 3 && best < 0; c++) begin
      for (int w = 0; w < int'(Ways); w++) begin
        if (cls[w] == c) begin
          if (best < 0) best = w;
          else if (c != 1 && ranks_before(r, w, best)) best = w;
        end
      end
    end
    any_invalid = 1'b0;
    all_below   = 1'b1;
    for (int w = 0; w < int'(Ways); w++) begin
      if (cls[w] == 1) any_invalid = 1'b1;
      if (cls[w] >= 2 && !(int'(r.bypass_value) > magnitude(r.repl[w].etr))) all_below = 1'b0;
    end
    if (best < 0) begin
      expect_result.bypass = 1'b1;
      return expect_result;
    end
    expect_result.found = 1'b1;
    expect_result.way = way_t'(best);
    expect_result.way_onehot = way_mask_t'(1) << best;
    expect_result.victim_valid = cls[best] != 1;
    expect_result.bypass = r.may_bypass && !any_invalid && all_below;
    if (!r.learned && cls[best] != 1)
      expect_result.srrip_age = rrpv_t'(3 - int'(r.repl[best].rrpv));
    return expect_result;
  endfunction

  // STIMULUS HELPERS
  function automatic scene_t open_scene();
    scene_t s;
    for (int p = 0; p < int'(Partitions); p++) s.mask[p] = '1;
    s.over_max = '0;
    s.at_or_over_max = '0;
    s.at_or_under_min = '0;
    return s;
  endfunction

  function automatic victim_req_t full_set(part_t owner, logic learned);
    victim_req_t r;
    r = '0;
    r.valid = 1'b1;
    r.requester = owner;
    r.learned = learned;
    r.way_valid = '1;
    for (int w = 0; w < int'(Ways); w++) r.owner[w] = owner;
    return r;
  endfunction

  function automatic etr_t random_etr();
    int pick;
    pick = $urandom_range(0, 9);
    if (pick < 2) return etr_t'(-8);
    if (pick < 4) return etr_t'(7);
    if (pick < 6) return etr_t'(-7);
    return etr_t'($urandom_range(0, 15));
  endfunction

  function automatic part_t random_part();
    return ($urandom_range(0, 3) == 0) ? part_t'($urandom_range(0, 15)) :
        part_t'($urandom_range(0, 3));
  endfunction

  // Quota flags from small random counts, so equal counts and quotas are common.
  function automatic scene_t random_scene();
    scene_t s;
    logic   tidy;  // full masks and no maximum, so the ranked class is reached
    tidy = $urandom_range(0, 2) == 0;
    for (int p = 0; p < int'(Partitions); p++) begin
      int occupancy;
      int minimum;
      int maximum;
      int mask_kind;
      occupancy = $urandom_range(0, 6);
      minimum = $urandom_range(0, 6);
      maximum = (tidy || $urandom_range(0, 2) == 0) ? 65535 : $urandom_range(0, 8);
      s.over_max[p] = occupancy > maximum;
      s.at_or_over_max[p] = occupancy >= maximum;
      s.at_or_under_min[p] = occupancy <= minimum;
      mask_kind = tidy ? 0 : $urandom_range(0, 5);
      case (mask_kind)
        0, 1, 2: s.mask[p] = '1;
        3: s.mask[p] = way_mask_t'(16'h00FF) << (8 * $urandom_range(0, 1));
        default: s.mask[p] = way_mask_t'($urandom);
      endcase
    end
    return s;
  endfunction

  function automatic victim_req_t random_request();
    victim_req_t r;
    logic calm;  // small ETRs, so predicted bypass can fire
    int pick;
    calm = $urandom_range(0, 3) == 0;
    r.valid = $urandom_range(0, 15) != 0;
    r.requester = random_part();
    r.learned = $urandom_range(0, 1) != 0;
    r.may_bypass = r.learned && $urandom_range(0, 1) != 0;
    r.bypass_value = ($urandom_range(0, 1) != 0) ? 4'd8 : 4'($urandom_range(0, 8));
    pick = $urandom_range(0, 7);
    case (pick)
      0, 1, 2, 3: r.way_valid = '1;
      4: r.way_valid = '0;
      default: r.way_valid = way_mask_t'($urandom | $urandom | $urandom);
    endcase
    pick = $urandom_range(0, 5);
    case (pick)
      0: r.excluded = '1;
      1, 2: r.excluded = '0;
      default: r.excluded = way_mask_t'($urandom & $urandom & $urandom);
    endcase
    for (int w = 0; w < int'(Ways); w++) begin
      r.owner[w] = random_part();
      r.repl[w].etr = calm ? etr_t'(int'($urandom_range(0, 6)) - 3) : random_etr();
      r.repl[w].rrpv = rrpv_t'($urandom_range(0, 3));
    end
    return r;
  endfunction

  // The scene's flags are those after the P3 update of the same cycle. A random update is
  // driven beside the request, and the registered compares hold the scene's flag at each
  // partition's step of that update and random values at the other steps.
  task automatic drive(victim_req_t r, scene_t s, logic with_update);
    req = r;
    for (int p = 0; p < int'(Partitions); p++) cfg.way_mask[p] = s.mask[p];
    update = '0;
    if (with_update) begin
      update.inc_valid  = $urandom_range(0, 1) != 0;
      update.inc_part   = random_part();
      update.dec_valid  = $urandom_range(0, 1) != 0;
      update.dec_part   = random_part();
      update.dec2_valid = $urandom_range(0, 7) == 0;
      update.dec2_part  = random_part();
    end
    for (int p = 0; p < int'(Partitions); p++) begin
      int step;
      step = int'(QuotaStepZero);
      if (update.inc_valid && int'(update.inc_part) == p) step++;
      if (update.dec_valid && int'(update.dec_part) == p) step--;
      if (update.dec2_valid && int'(update.dec2_part) == p) step--;
      part_flags.over_max[p] = quota_step_t'($urandom);
      part_flags.at_or_over_max[p] = quota_step_t'($urandom);
      part_flags.at_or_under_min[p] = quota_step_t'($urandom);
      part_flags.over_max[p][step] = s.over_max[p];
      part_flags.at_or_over_max[p][step] = s.at_or_over_max[p];
      part_flags.at_or_under_min[p][step] = s.at_or_under_min[p];
    end
    part_flags.learned = 16'($urandom);
  endtask

  task automatic compare(string name, victim_result_t expect_result);
    checks++;
    if (result !== expect_result) begin
      errors++;
      if (errors <= 10) begin
        $display("FAIL victim_sel %s: got found %0b way %0d (%h) valid %0b bypass %0b age %0d",
                 name, result.found, result.way, result.way_onehot, result.victim_valid,
                 result.bypass, result.srrip_age);
        $display("  expected found %0b way %0d (%h) valid %0b bypass %0b age %0d",
                 expect_result.found, expect_result.way, expect_result.way_onehot,
                 expect_result.victim_valid, expect_result.bypass, expect_result.srrip_age);
      end
    end
  endtask

  // Drive one request without a stall, then check the P3 result against the model and, where
  // given, against the expectation worked out by hand.
  task automatic directed(string name, victim_req_t r, scene_t s, logic found, int way,
                          logic victim_valid, logic bypass, int age);
    victim_result_t by_hand;
    victim_result_t by_model;
    @(negedge clk);
    pipe_stall = 1'b0;
    drive(r, s, 1'b0);
    by_model = model(r, s);
    by_hand = '0;
    by_hand.found = found;
    by_hand.way = found ? way_t'(way) : '0;
    by_hand.way_onehot = found ? (way_mask_t'(1) << way) : '0;
    by_hand.victim_valid = victim_valid;
    by_hand.bypass = bypass;
    by_hand.srrip_age = rrpv_t'(age);
    checks++;
    if (by_model !== by_hand) begin
      errors++;
      $display("FAIL victim_sel %s: model and hand expectation differ", name);
    end
    @(negedge clk);
    compare(name, by_hand);
  endtask

  // DIRECTED CASES
  task automatic run_directed();
    victim_req_t r;
    scene_t s;

    // ETR saturated at -8 beats +7 and -7, lowest way on the tie, and value 8 does not bypass.
    s = open_scene();
    r = full_set(4'd0, 1'b1);
    r.repl[1].etr = 7;
    r.repl[3].etr = -8;
    r.repl[7].etr = -8;
    r.repl[10].etr = -7;
    r.may_bypass = 1'b1;
    r.bypass_value = 4'd8;
    directed("etr -8 tie", r, s, 1, 3, 1, 0, 0);

    // Equal magnitude goes to the negative ETR.
    r = full_set(4'd0, 1'b1);
    r.repl[2].etr = 5;
    r.repl[9].etr = -5;
    directed("etr sign tie", r, s, 1, 9, 1, 0, 0);

    // Every line overdue at -8: the lowest way, and never a bypass.
    r = full_set(4'd0, 1'b1);
    for (int w = 0; w < int'(Ways); w++) r.repl[w].etr = -8;
    r.may_bypass   = 1'b1;
    r.bypass_value = 4'd8;
    directed("all at -8", r, s, 1, 0, 1, 0, 0);

    // All ways invalid: the lowest way, even with bypass allowed.
    r = full_set(4'd0, 1'b1);
    r.way_valid = '0;
    r.may_bypass = 1'b1;
    r.bypass_value = 4'd8;
    directed("all invalid", r, s, 1, 0, 0, 0, 0);

    // All invalid with a partial mask: the lowest way of the mask.
    s.mask[0] = 16'hF0F0;
    r.may_bypass = 1'b0;
    directed("all invalid, masked", r, s, 1, 4, 0, 0, 0);

    // Invalid ways win over any valid ranking.
    s = open_scene();
    r = full_set(4'd0, 1'b0);
    r.way_valid[11] = 1'b0;
    r.repl[2].rrpv = 3;
    directed("invalid first", r, s, 1, 11, 0, 0, 0);

    // All ways excluded: nothing found, bypass.
    r = full_set(4'd0, 1'b0);
    r.excluded = '1;
    directed("all excluded", r, s, 0, 0, 0, 1, 0);

    // Excluded invalid ways are skipped, the valid victim ages the set.
    r = full_set(4'd0, 1'b0);
    r.way_valid = 16'hFF00;
    r.excluded = 16'h00FF;
    r.repl[12].rrpv = 1;
    directed("excluded invalid", r, s, 1, 12, 1, 0, 2);

    // Lines outside their owner's mask are preferred over a higher RRPV in the mask.
    s = open_scene();
    s.mask[2] = 16'h00FF;
    r = full_set(4'd1, 1'b0);
    for (int w = 8; w < 16; w++) r.owner[w] = 4'd2;
    r.repl[3].rrpv  = 3;
    r.repl[12].rrpv = 1;
    directed("preferred outside mask", r, s, 1, 12, 1, 0, 2);

    // A line of an owner over its maximum is preferred.
    s = open_scene();
    s.over_max[3] = 1'b1;
    s.at_or_over_max[3] = 1'b1;
    r = full_set(4'd1, 1'b0);
    r.owner[14] = 4'd3;
    for (int w = 0; w < 14; w++) r.repl[w].rrpv = 3;
    directed("preferred over max", r, s, 1, 14, 1, 0, 3);

    // Masks of 1 and 2 swapped while 2 sits at its minimum: 2's lines now outside its mask
    // lose their protection and are preferred.
    s = open_scene();
    s.mask[1] = 16'h00FF;
    s.mask[2] = 16'hFF00;
    s.at_or_under_min[2] = 1'b1;
    r = full_set(4'd1, 1'b0);
    for (int w = 0; w < 8; w++) begin
      r.owner[w] = 4'd2;
      r.repl[w].rrpv = 1;
    end
    for (int w = 8; w < 16; w++) r.repl[w].rrpv = 3;
    r.repl[5].rrpv = 2;
    directed("mask swap, min quota", r, s, 1, 5, 1, 0, 1);

    // Same owner at its minimum with its lines inside its mask: protected.
    s = open_scene();
    s.mask[2] = 16'hFF00;
    s.at_or_under_min[2] = 1'b1;
    r = full_set(4'd1, 1'b0);
    for (int w = 8; w < 16; w++) begin
      r.owner[w] = 4'd2;
      r.repl[w].rrpv = 3;
    end
    r.repl[6].rrpv = 2;
    directed("min quota protects", r, s, 1, 6, 1, 0, 1);

    // Protected everywhere: nothing found.
    r = full_set(4'd2, 1'b0);
    r.requester = 4'd1;
    s.mask[2] = '1;
    directed("all protected", r, s, 0, 0, 0, 1, 0);

    // Requester at its maximum takes only its own lines, never an invalid way.
    s = open_scene();
    s.at_or_over_max[1] = 1'b1;
    r = full_set(4'd1, 1'b0);
    r.way_valid = 16'hFFF0;
    for (int w = 4; w < 10; w++) begin
      r.owner[w] = 4'd2;
      r.repl[w].rrpv = 3;
    end
    for (int w = 10; w < 16; w++) r.repl[w].rrpv = 1;
    r.repl[13].rrpv = 2;
    directed("requester at max", r, s, 1, 13, 1, 0, 1);

    // Requester at its maximum without lines of its own: nothing found.
    for (int w = 10; w < 16; w++) r.owner[w] = 4'd5;
    directed("requester at max, none own", r, s, 0, 0, 0, 1, 0);

    // Requester at its maximum with its own lines outside its mask: preferred, still only own.
    s.mask[1] = 16'h00FF;
    s.over_max[1] = 1'b1;
    r = full_set(4'd1, 1'b1);
    r.owner[0] = 4'd2;
    r.repl[0].etr = -8;
    r.repl[9].etr = -6;
    r.repl[4].etr = 7;
    directed("requester over max", r, s, 1, 4, 1, 0, 0);

    // Predicted bypass: every eligible line below the value, the excluded way does not count.
    s = open_scene();
    r = full_set(4'd0, 1'b1);
    for (int w = 0; w < int'(Ways); w++) r.repl[w].etr = etr_t'(w % 5);
    r.repl[6].etr  = -4;
    r.repl[15].etr = -7;
    r.excluded[15] = 1'b1;
    r.may_bypass   = 1'b1;
    r.bypass_value = 4'd5;
    directed("bypass", r, s, 1, 6, 1, 1, 0);

    // One eligible line at the value: no bypass.
    r.repl[2].etr = -5;
    directed("bypass blocked", r, s, 1, 2, 1, 0, 0);

    // The same set under SRRIP: no aging when the largest RRPV is 3.
    r = full_set(4'd0, 1'b0);
    r.repl[8].rrpv = 3;
    r.repl[9].rrpv = 3;
    directed("srrip rrpv 3", r, s, 1, 8, 1, 0, 0);

    // SRRIP with every RRPV at 0 ages by 3.
    r = full_set(4'd0, 1'b0);
    directed("srrip age 3", r, s, 1, 0, 1, 0, 3);
  endtask

  // RANDOM REQUESTS WITH STALLS
  task automatic run_random();
    victim_result_t expected;
    victim_result_t next_expected;
    victim_req_t r;
    scene_t s;
    expected = result;
    for (int unsigned n = 0; n < RandomRequests; n++) begin
      @(negedge clk);
      compare("random", expected);
      pipe_stall = $urandom_range(0, 3) == 0;
      r = random_request();
      s = random_scene();
      drive(r, s, 1'b1);
      next_expected = model(r, s);
      if (!pipe_stall) begin
        expected = next_expected;
        if (r.valid) begin
          if (!next_expected.found) class_hits[0]++;
          else if (!next_expected.victim_valid) class_hits[1]++;
          else if (way_class(r, s, int'(next_expected.way)) == 2) class_hits[2]++;
          else class_hits[3]++;
          if (next_expected.found && next_expected.bypass) bypass_hits++;
        end
      end else begin
        stall_cycles++;
      end
    end
    @(negedge clk);
    compare("random", expected);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    bypass_hits = 0;
    stall_cycles = 0;
    for (int c = 0; c < 4; c++) class_hits[c] = 0;
    cfg = '0;
    part_flags = '0;
    update = '0;
    req = '0;
    pipe_stall = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_directed();
    run_random();

    $display("victim_sel: none %0d, invalid %0d, preferred %0d, ranked %0d, bypass %0d, stalls %0d",
             class_hits[0], class_hits[1], class_hits[2], class_hits[3], bypass_hits, stall_cycles);
    if (class_hits[0] == 0 || class_hits[1] == 0 || class_hits[2] == 0 || class_hits[3] == 0
        || bypass_hits == 0) begin
      errors++;
      $display("FAIL victim_sel: random stimulus missed a class or the bypass");
    end
    if (errors == 0 && checks > 0) begin
      $display("PASS tb_sfl_victim_sel: %0d checks", checks);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_sfl_victim_sel: %0d errors in %0d checks", errors, checks);
    end
  end

endmodule
