// Back-to-back misses through victim selection and the partition counters, checked against a
// model that commits one request at a time.
module tb_sfl_quota_pipe;
  import sfl_pkg::*;

  localparam int unsigned Operations = 30000;
  localparam int unsigned TestSets = 8;
  localparam int unsigned ActiveParts = 4;

  typedef struct {
    logic           valid;
    int             set;
    int             part;
    logic           miss;        // 1 miss with victim choice, 0 invalidate one line
    int             drop_way;    // invalidated way
    logic           learned;
    logic           may_bypass;
    victim_result_t expected;
  } op_t;

  logic clk;
  logic rst_n;
  logic pipe_stall;
  cfg_t cfg;
  occupancy_update_t update;
  partition_flags_t part_flags;
  victim_req_t victim_req;
  victim_result_t victim_result;
  occupancy_t [Partitions-1:0] occupancy;
  logic [Partitions-1:0][MissCountBits-1:0] misses;
  logic [Partitions-1:0][SelectorBits-1:0] selectors;

  // MODEL STATE
  logic line_valid[TestSets][Ways];
  int line_owner[TestSets][Ways];
  repl_way_t line_repl[TestSets][Ways];
  int model_occupancy[Partitions];

  op_t op_p2;
  op_t op_p3;

  int errors;
  int checks;
  int commits;
  int refused;
  int taken_from_other;
  int edge_cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  sfl_victim_sel u_victim_sel (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pipe_stall           (pipe_stall),
      .cfg                  (cfg),
      .part_flags           (part_flags),
      .pipe_part_update_p3  (update),
      .pipe_victim_req_p2   (victim_req),
      .victim_pipe_result_p3(victim_result)
  );

  sfl_partition_ctrl u_partition_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .pipe_part_update_p3(update),
      .part_flags         (part_flags),
      .part_regs_occupancy(occupancy),
      .part_regs_misses   (misses),
      .part_regs_selectors(selectors)
  );

  // SEQUENTIAL MODEL
  // Eligibility from the exact occupancy after every earlier commit.
  function automatic int magnitude(etr_t etr);
    return (etr < 0) ? -int'(etr) : int'(etr);
  endfunction

  function automatic victim_result_t model_choice(op_t op);
    victim_result_t choice;
    int cls[Ways];
    int best;
    int p;
    logic any_invalid;
    logic all_below;
    choice = '0;
    p = op.part;
    for (int w = 0; w < int'(Ways); w++) begin
      int   o;
      logic v;
      logic eligible;
      o = line_owner[op.set][w];
      v = line_valid[op.set][w];
      if (model_occupancy[p] >= int'(cfg.quota_max[p])) eligible = v && o == p;
      else if (v && o != p && model_occupancy[o] <= int'(cfg.quota_min[o]) && cfg.way_mask[o][w])
        eligible = 1'b0;
      else eligible = cfg.way_mask[p][w] || (v && model_occupancy[o] > int'(cfg.quota_max[o]));
      if (!eligible) cls[w] = 0;
      else if (!v) cls[w] = 1;
      else if (!cfg.way_mask[o][w] || model_occupancy[o] > int'(cfg.quota_max[o])) cls[w] = 2;
      else cls[w] = 3;
    end
    best = -1;
    for (int c = 1; c <= 3 && best < 0; c++) begin
      for (int w = 0; w < int'(Ways); w++) begin
        if (cls[w] == c) begin
          if (best < 0) best = w;
          else if (c != 1 && op.learned && (magnitude(
                  line_repl[op.set][w].etr
              ) > magnitude(
                  line_repl[op.set][best].etr
              ) || magnitude(
                  line_repl[op.set][w].etr
              ) == magnitude(
                  line_repl[op.set][best].etr
              ) && line_repl[op.set][w].etr < 0 && line_repl[op.set][best].etr >= 0))
            best = w;
          else if (c != 1 && !op.learned
                   && line_repl[op.set][w].rrpv > line_repl[op.set][best].rrpv)
            best = w;
        end
      end
    end
    if (best < 0) begin
      choice.bypass = 1'b1;
      return choice;
    end
    any_invalid = 1'b0;
    all_below   = 1'b1;
    for (int w = 0; w < int'(Ways); w++) begin
      if (cls[w] == 1) any_invalid = 1'b1;
      if (cls[w] >= 2 && magnitude(line_repl[op.set][w].etr) >= 4) all_below = 1'b0;
    end
    choice.found = 1'b1;
    choice.way = way_t'(best);
    choice.way_onehot = way_mask_t'(1) << best;
    choice.victim_valid = cls[best] != 1;
    choice.bypass = op.may_bypass && !any_invalid && all_below;
    if (!op.learned && cls[best] != 1) begin
      choice.srrip_age = rrpv_t'(3 - int'(line_repl[op.set][best].rrpv));
    end
    return choice;
  endfunction

  function automatic victim_req_t build_request(op_t op);
    victim_req_t r;
    r = '0;
    if (!op.valid || !op.miss) return r;
    r.valid = 1'b1;
    r.requester = part_t'(op.part);
    r.learned = op.learned;
    r.may_bypass = op.may_bypass;
    r.bypass_value = 4'd4;
    for (int w = 0; w < int'(Ways); w++) begin
      r.way_valid[w] = line_valid[op.set][w];
      r.owner[w] = part_t'(line_owner[op.set][w]);
      r.repl[w] = line_repl[op.set][w];
    end
    return r;
  endfunction

  // P3 commit of the model: line state and the counter update the pipe would send.
  function automatic occupancy_update_t commit(op_t op);
    occupancy_update_t u;
    u = '0;
    if (!op.valid) return u;
    if (!op.miss) begin
      if (line_valid[op.set][op.drop_way]) begin
        u.dec_valid = 1'b1;
        u.dec_part = part_t'(line_owner[op.set][op.drop_way]);
        line_valid[op.set][op.drop_way] = 1'b0;
        model_occupancy[line_owner[op.set][op.drop_way]]--;
      end
      return u;
    end
    u.miss_valid = 1'b1;
    u.miss_part  = part_t'(op.part);
    if (op.expected.found && !op.expected.bypass) begin
      int w;
      w = int'(op.expected.way);
      if (line_valid[op.set][w]) begin
        u.dec_valid = 1'b1;
        u.dec_part  = part_t'(line_owner[op.set][w]);
        model_occupancy[line_owner[op.set][w]]--;
        if (line_owner[op.set][w] != op.part) taken_from_other++;
      end
      u.inc_valid = 1'b1;
      u.inc_part  = part_t'(op.part);
      model_occupancy[op.part]++;
      line_valid[op.set][w] = 1'b1;
      line_owner[op.set][w] = op.part;
      line_repl[op.set][w].etr = etr_t'(int'($urandom_range(0, 15)) - 8);
      line_repl[op.set][w].rrpv = rrpv_t'($urandom_range(0, 3));
    end else begin
      refused++;
    end
    return u;
  endfunction

  function automatic op_t random_op(int avoid_set);
    op_t op;
    op.valid = $urandom_range(0, 7) != 0;
    op.set   = $urandom_range(0, TestSets - 1);
    if (op.set == avoid_set) op.set = (op.set + 1) % TestSets;
    op.part = $urandom_range(0, ActiveParts - 1);
    op.miss = $urandom_range(0, 4) != 0;
    op.drop_way = $urandom_range(0, Ways - 1);
    op.learned = $urandom_range(0, 1) != 0;
    op.may_bypass = op.learned && $urandom_range(0, 3) == 0;
    op.expected = '0;
    return op;
  endfunction

  // Quotas around the current counts and masks that sometimes swap, changed with the pipe empty
  // as the commit drain leaves it.
  task automatic random_config();
    int pick;
    for (int p = 0; p < int'(ActiveParts); p++) begin
      int minimum;
      int maximum;
      minimum = model_occupancy[p] + $urandom_range(0, 4) - 2;
      maximum = model_occupancy[p] + $urandom_range(0, 4) - 1;
      cfg.quota_min[p] = occupancy_t'((minimum < 0) ? 0 : minimum);
      cfg.quota_max[p] = ($urandom_range(0, 5) == 0) ? '1 : occupancy_t'(maximum);
    end
    pick = $urandom_range(0, 3);
    case (pick)
      0: begin
        way_mask_t swap;
        swap = cfg.way_mask[0];
        cfg.way_mask[0] = cfg.way_mask[1];
        cfg.way_mask[1] = swap;
      end
      1: for (int p = 0; p < int'(ActiveParts); p++) cfg.way_mask[p] = way_mask_t'($urandom);
      2: for (int p = 0; p < int'(ActiveParts); p++) cfg.way_mask[p] = '1;
      default: ;
    endcase
  endtask

  task automatic check_counters();
    for (int p = 0; p < int'(ActiveParts); p++) begin
      checks++;
      if (int'(occupancy[p]) != model_occupancy[p]) begin
        errors++;
        if (errors <= 10) begin
          $display("FAIL quota_pipe: occupancy %0d is %0d, expected %0d", p, occupancy[p],
                   model_occupancy[p]);
        end
      end
      if (model_occupancy[p] == int'(cfg.quota_max[p])
          || model_occupancy[p] == int'(cfg.quota_min[p]))
        edge_cycles++;
    end
  endtask

  // PIPE
  // The operation driven into P2 in a cycle advances at its end unless that cycle stalls. The
  // model takes its choice after the P3 commit of the same cycle, which the forwarded flags
  // must reflect.
  initial begin
    int   ops_issued;
    int   since_config;
    logic advanced;
    errors = 0;
    checks = 0;
    commits = 0;
    refused = 0;
    taken_from_other = 0;
    edge_cycles = 0;
    cfg = '0;
    for (int p = 0; p < int'(Partitions); p++) begin
      cfg.way_mask[p] = '1;
      cfg.quota_min[p] = '0;
      cfg.quota_max[p] = '1;
      model_occupancy[p] = 0;
    end
    for (int s = 0; s < int'(TestSets); s++) begin
      for (int w = 0; w < int'(Ways); w++) begin
        line_valid[s][w] = 1'b0;
        line_owner[s][w] = 0;
        line_repl[s][w]  = '0;
      end
    end
    op_p2.valid = 1'b0;
    op_p3.valid = 1'b0;
    pipe_stall = 1'b0;
    update = '0;
    victim_req = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    ops_issued = 0;
    since_config = 0;
    advanced = 1'b1;
    while (ops_issued < int'(Operations) || op_p2.valid || op_p3.valid) begin
      @(negedge clk);
      check_counters();

      // Next operation into P2, or a configuration change with P2 and P3 drained
      if (advanced) begin
        since_config++;
        op_p2.valid = 1'b0;
        if (since_config > 150 && !op_p3.valid) begin
          random_config();
          since_config = 0;
        end else if (since_config <= 150 && ops_issued < int'(Operations)) begin
          op_p2 = random_op(op_p3.valid ? op_p3.set : -1);
          if (op_p2.valid) ops_issued++;
        end
        victim_req = build_request(op_p2);
      end

      pipe_stall = $urandom_range(0, 4) == 0;
      advanced   = !pipe_stall;
      if (pipe_stall) begin
        update = '0;
        continue;
      end

      // P3 commit
      if (op_p3.valid && op_p3.miss) begin
        checks++;
        if (victim_result !== op_p3.expected) begin
          errors++;
          if (errors <= 10) begin
            $display("FAIL quota_pipe: set %0d part %0d got found %0b way %0d bypass %0b",
                     op_p3.set, op_p3.part, victim_result.found, victim_result.way,
                     victim_result.bypass);
            $display("  expected found %0b way %0d bypass %0b", op_p3.expected.found,
                     op_p3.expected.way, op_p3.expected.bypass);
          end
        end
      end
      update = commit(op_p3);
      if (op_p3.valid) commits++;

      // P2 choice after that commit
      if (op_p2.valid && op_p2.miss) op_p2.expected = model_choice(op_p2);
      op_p3 = op_p2;
      op_p2.valid = 1'b0;
    end
    @(negedge clk);
    check_counters();

    $display("quota_pipe: %0d commits, %0d lines taken from another partition, %0d refused",
             commits, taken_from_other, refused);
    $display("quota_pipe: %0d partition-cycles on a quota edge", edge_cycles);
    if (taken_from_other == 0 || refused == 0 || edge_cycles == 0) begin
      errors++;
      $display("FAIL quota_pipe: stimulus missed cross-partition evictions or quota edges");
    end
    if (errors == 0 && checks > 0) begin
      $display("PASS tb_sfl_quota_pipe: %0d checks", checks);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_sfl_quota_pipe: %0d errors in %0d checks", errors, checks);
    end
  end

endmodule
