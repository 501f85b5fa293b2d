// Partition occupancy, miss and dueling counters with the registered quota compares.
module sfl_partition_ctrl
  import sfl_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  cfg_t                                                  cfg,
    input  occupancy_update_t                                     pipe_part_update_p3,
    output partition_flags_t                                      part_flags,
    output occupancy_t        [Partitions-1:0]                    part_regs_occupancy,
    output logic              [Partitions-1:0][MissCountBits-1:0] part_regs_misses,
    output logic              [Partitions-1:0][ SelectorBits-1:0] part_regs_selectors
);

  localparam int unsigned Steps = QuotaSteps;
  localparam int unsigned StepZero = QuotaStepZero;
  // offsets -4 to +2 cover a step taken now and any step taken next
  localparam int unsigned Offsets = 2 * Steps - 1;
  localparam int unsigned OffsetZero = 2 * StepZero;
  localparam int unsigned DiffBits = OccupancyBits + 2;

  typedef logic [MissCountBits-1:0] miss_count_t;
  typedef logic [SelectorBits-1:0] selector_t;
  typedef logic signed [DiffBits-1:0] diff_t;

  localparam selector_t SelectorReset = selector_t'(1) << (SelectorBits - 1);
  localparam selector_t SelectorMax = '1;

  typedef struct packed {
    occupancy_t  occupancy;
    miss_count_t misses;
    selector_t   selector;
  } counters_t;

  // quota compares of the counts one step away, index 0 is occupancy - 2
  typedef struct packed {
    logic [Steps-1:0] over_max;
    logic [Steps-1:0] at_or_over_max;
    logic [Steps-1:0] at_or_under_min;
  } quota_compare_t;

  // empty partitions under the default quotas
  localparam quota_compare_t CompareReset = '{
      over_max: '0,
      at_or_over_max: '0,
      at_or_under_min: 4'b0111
  };

  counters_t      [Partitions-1:0]              counters_q;
  counters_t      [Partitions-1:0]              counters_d;
  logic           [Partitions-1:0]              counters_en;
  quota_compare_t [Partitions-1:0]              compare_q;
  quota_compare_t [Partitions-1:0]              compare_d;
  logic                                         compare_en;

  logic           [Partitions-1:0][  Steps-1:0] step_p3;
  logic           [Partitions-1:0]              miss_p3;
  logic           [Partitions-1:0]              selector_up_p3;
  logic           [Partitions-1:0]              selector_down_p3;
  logic           [Partitions-1:0]              below_zero_p3;
  logic                                         duel_active;
  logic                                         leader_miss;

  diff_t          [Partitions-1:0]              over_max_diff;
  diff_t          [Partitions-1:0]              over_min_diff;
  logic           [Partitions-1:0][Offsets-1:0] offset_over_max;
  logic           [Partitions-1:0][Offsets-1:0] offset_at_or_over_max;
  logic           [Partitions-1:0][Offsets-1:0] offset_at_or_under_min;
  quota_compare_t [Partitions-1:0]              one_compare;

  // forced policies leave the selectors alone
  assign duel_active = cfg.policy_mode != PolicySrrip && cfg.policy_mode != PolicyLearned;

  // a miss of any partition moves the selectors of the partitions its set leads for
  assign leader_miss = pipe_part_update_p3.miss_valid && duel_active;

  // UPDATE DECODE
  always_comb begin
    for (int unsigned p = 0; p < Partitions; p++) begin
      logic inc;
      logic dec;
      logic dec2;
      inc = pipe_part_update_p3.inc_valid && pipe_part_update_p3.inc_part == part_t'(p);
      dec = pipe_part_update_p3.dec_valid && pipe_part_update_p3.dec_part == part_t'(p);
      dec2 = pipe_part_update_p3.dec2_valid && pipe_part_update_p3.dec2_part == part_t'(p);
      step_p3[p] = quota_step(inc, dec, dec2);
      miss_p3[p] = pipe_part_update_p3.miss_valid && pipe_part_update_p3.miss_part == part_t'(p);
      selector_up_p3[p] = leader_miss && pipe_part_update_p3.leader_learned[p]
          && counters_q[p].selector != SelectorMax;
      selector_down_p3[p] = leader_miss && !pipe_part_update_p3.leader_learned[p]
          && pipe_part_update_p3.leader_srrip[p] && counters_q[p].selector != '0;
      below_zero_p3[p] = (counters_q[p].occupancy == '0 && (step_p3[p][0] || step_p3[p][1]))
          || (counters_q[p].occupancy == occupancy_t'(1) && step_p3[p][0]);
    end
  end

  // MISSES A CYCLE LATE
  // The 32-bit miss counters add the P3 miss one cycle later, which keeps
  // their carry chain off the commit path. Software sees a miss a cycle late.
  logic [Partitions-1:0] miss_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) miss_q <= '0;
    else if (miss_p3 != '0 || miss_q != '0) miss_q <= miss_p3;
  end

  // COUNTERS
  // Decrements saturate at zero. Increments cannot wrap because a partition never owns more
  // lines than the slice holds.
  always_comb begin
    for (int unsigned p = 0; p < Partitions; p++) begin
      occupancy_t occupancy;
      occupancy = counters_q[p].occupancy;
      counters_d[p].occupancy = ({OccupancyBits{step_p3[p][0]}}
          & ((occupancy < occupancy_t'(2)) ? '0 : occupancy - occupancy_t'(2)))
          | ({OccupancyBits{step_p3[p][1]}}
          & ((occupancy == '0) ? '0 : occupancy - occupancy_t'(1)))
          | ({OccupancyBits{step_p3[p][2]}} & occupancy)
          | ({OccupancyBits{step_p3[p][3]}} & (occupancy + occupancy_t'(1)));
      counters_d[p].misses = counters_q[p].misses + miss_count_t'(miss_q[p]);
      counters_d[p].selector = selector_up_p3[p] ? counters_q[p].selector + 1'b1
          : (selector_down_p3[p] ? counters_q[p].selector - 1'b1 : counters_q[p].selector);
      counters_en[p] = !step_p3[p][StepZero] || miss_q[p] || selector_up_p3[p] || selector_down_p3[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < Partitions; p++) begin
        counters_q[p] <= '{occupancy: '0, misses: '0, selector: SelectorReset};
      end
    end else begin
      for (int unsigned p = 0; p < Partitions; p++) begin
        if (counters_en[p]) counters_q[p] <= counters_d[p];
      end
    end
  end

  // QUOTA COMPARES FOR THE NEXT CYCLE
  // Offset j compares occupancy + j through the differences to the quotas, so the adders see
  // only registered counts and configuration. A negative count stands for zero, which changes
  // only "at or over max" and only when the maximum is zero.
  always_comb begin
    for (int unsigned p = 0; p < Partitions; p++) begin
      over_max_diff[p] = diff_t'(counters_q[p].occupancy) - diff_t'(cfg.quota_max[p]);
      over_min_diff[p] = diff_t'(counters_q[p].occupancy) - diff_t'(cfg.quota_min[p]);
      for (int offset = 0; offset < int'(Offsets); offset++) begin
        diff_t shift;
        shift = diff_t'(int'(OffsetZero) - offset);
        offset_over_max[p][offset] = over_max_diff[p] > shift;
        offset_at_or_over_max[p][offset] = over_max_diff[p] >= shift || cfg.quota_max[p] == '0;
        offset_at_or_under_min[p][offset] = over_min_diff[p] <= shift;
      end
      one_compare[p].over_max = {Steps{cfg.quota_max[p] == '0}};
      one_compare[p].at_or_over_max = {Steps{cfg.quota_max[p] <= occupancy_t'(1)}};
      one_compare[p].at_or_under_min = {Steps{cfg.quota_min[p] != '0}};
    end
  end

  // After a step that would take the count below zero, the count is zero, so the entry one above
  // it compares the constant 1 rather than the offset.
  always_comb begin
    for (int unsigned p = 0; p < Partitions; p++) begin
      compare_d[p] = '0;
      for (int unsigned next = 0; next < Steps; next++) begin
        for (int unsigned step = 0; step < Steps; step++) begin
          compare_d[p].over_max[next] |= step_p3[p][step] && offset_over_max[p][step+next];
          compare_d[p].at_or_over_max[next] |= step_p3[p][step]
              && offset_at_or_over_max[p][step+next];
          compare_d[p].at_or_under_min[next] |= step_p3[p][step]
              && offset_at_or_under_min[p][step+next];
        end
      end
      if (below_zero_p3[p]) begin
        compare_d[p].over_max[Steps-1] = one_compare[p].over_max[Steps-1];
        compare_d[p].at_or_over_max[Steps-1] = one_compare[p].at_or_over_max[Steps-1];
        compare_d[p].at_or_under_min[Steps-1] = one_compare[p].at_or_under_min[Steps-1];
      end
    end
  end

  // A commit may change the quotas in any cycle, so the compares reload every cycle.
  assign compare_en = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) compare_q <= {Partitions{CompareReset}};
    else if (compare_en) compare_q <= compare_d;
  end

  // REGISTERED COMPARES
  // The compares leave the unit from registers. The victim selector selects each owner's compare
  // by the step the P3 update of the same cycle gives that owner, so its P2 eligibility sees
  // the update without a path through this unit. The compares use the quotas of the previous
  // cycle, which is safe because the commit drain leaves P2 empty in the first cycle of a new
  // configuration. The learned flags come straight from the selectors and miss the update of this
  // cycle. Only a victim choice with more than one request in flight can differ, and the miss
  // decision of P3 then stays off the path into the P2 rank keys.
  always_comb begin
    for (int unsigned p = 0; p < Partitions; p++) begin
      part_flags.over_max[p] = compare_q[p].over_max;
      part_flags.at_or_over_max[p] = compare_q[p].at_or_over_max;
      part_flags.at_or_under_min[p] = compare_q[p].at_or_under_min;
      part_flags.learned[p] = !counters_q[p].selector[SelectorBits-1];
    end
  end

  // REGISTER VIEW
  always_comb begin
    for (int unsigned p = 0; p < Partitions; p++) begin
      part_regs_occupancy[p] = counters_q[p].occupancy;
      part_regs_misses[p]    = counters_q[p].misses;
      part_regs_selectors[p] = counters_q[p].selector;
    end
  end

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^{
    cfg.way_mask,
    cfg.part_group,
    cfg.stash_partition,
    cfg.stash_override,
    cfg.bypass_enable
  };

endmodule
