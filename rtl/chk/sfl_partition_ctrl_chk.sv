// Counter range and quota compare assertions for sfl_partition_ctrl.
module sfl_partition_ctrl_chk
  import sfl_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input occupancy_t        [Partitions-1:0]                    quota_min,
    input occupancy_t        [Partitions-1:0]                    quota_max,
    input logic              [           1:0]                    policy_mode,
    input occupancy_update_t                                     pipe_part_update_p3,
    input partition_flags_t                                      part_flags,
    input occupancy_t        [Partitions-1:0]                    part_regs_occupancy,
    input logic              [Partitions-1:0][MissCountBits-1:0] part_regs_misses,
    input logic              [Partitions-1:0][ SelectorBits-1:0] part_regs_selectors
);

  localparam int LineCount = Sets * Ways;

  typedef struct packed {
    logic                        armed;      // one cycle past reset, the compares are loaded
    occupancy_t [Partitions-1:0] quota_min;
    occupancy_t [Partitions-1:0] quota_max;
  } shadow_t;

  shadow_t shadow_q;
  logic    [Partitions-1:0][31:0] forwarded;
  logic    [Partitions-1:0][31:0] selector_next;
  logic    [Partitions-1:0] flags_ok;

  // Quotas as the registered compares saw them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shadow_q <= '0;
    else shadow_q <= '{armed: 1'b1, quota_min: quota_min, quota_max: quota_max};
  end

  // FORWARDED OCCUPANCY, ONE PARTITION AT A TIME
  always_comb begin
    for (int p = 0; p < int'(Partitions); p++) begin
      int count;
      int selector;
      count = int'(part_regs_occupancy[p]);
      if (pipe_part_update_p3.inc_valid && pipe_part_update_p3.inc_part == part_t'(p)) count++;
      if (pipe_part_update_p3.dec_valid && pipe_part_update_p3.dec_part == part_t'(p)) count--;
      if (pipe_part_update_p3.dec2_valid && pipe_part_update_p3.dec2_part == part_t'(p)) count--;
      forwarded[p] = (count < 0) ? 0 : count;
      selector = int'(part_regs_selectors[p]);
      if (pipe_part_update_p3.miss_valid && (policy_mode == PolicyDuel || policy_mode == 2'd3)) begin
        if (pipe_part_update_p3.leader_learned[p] && selector < 1023) selector++;
        if (pipe_part_update_p3.leader_srrip[p] && selector > 0) selector--;
      end
      selector_next[p] = selector;
      // the compare of each step against the registered count moved by it, zero at the least
      flags_ok[p] = 1'b1;
      for (int step = 0; step < int'(QuotaSteps); step++) begin
        int moved;
        moved = int'(part_regs_occupancy[p]) + step - int'(QuotaStepZero);
        if (moved < 0) moved = 0;
        if (part_flags.over_max[p][step] != (moved > int'(shadow_q.quota_max[p]))
            || part_flags.at_or_over_max[p][step] != (moved >= int'(shadow_q.quota_max[p]))
            || part_flags.at_or_under_min[p][step] != (moved <= int'(shadow_q.quota_min[p])))
          flags_ok[p] = 1'b0;
      end
    end
  end

  for (genvar p = 0; p < Partitions; p++) begin : g_part
    // OCCUPANCY
    assert property (@(posedge clk) disable iff (!rst_n) int'(part_regs_occupancy[p]) <= LineCount)
    else
      $error(
          "sfl_partition_ctrl: occupancy %0d of partition %0d above the line count",
          part_regs_occupancy[p],
          p
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        shadow_q.armed |=> 32'(part_regs_occupancy[p]) == $past(
        forwarded[p]
    ))
    else $error("sfl_partition_ctrl: occupancy of partition %0d wrapped or missed an update", p);

    // FLAGS
    assert property (@(posedge clk) disable iff (!rst_n) shadow_q.armed |-> flags_ok[p])
    else $error("sfl_partition_ctrl: quota compares of partition %0d differ from the count", p);

    // SELECTORS AND MISSES
    assert property (@(posedge clk) disable iff (!rst_n)
        shadow_q.armed |=> part_regs_selectors[p] == $past(
        part_regs_selectors[p]
    ) || part_regs_selectors[p] == $past(
        part_regs_selectors[p]
    ) + 1'b1 && $past(
        part_regs_selectors[p]
    ) != '1 || part_regs_selectors[p] == $past(
        part_regs_selectors[p]
    ) - 1'b1 && $past(
        part_regs_selectors[p]
    ) != '0)
    else $error("sfl_partition_ctrl: selector of partition %0d jumped or wrapped", p);

    assert property (@(posedge clk) disable iff (!rst_n) part_regs_misses[p] != $past(
        part_regs_misses[p]
    ) |-> part_regs_misses[p] == $past(
        part_regs_misses[p]
    ) + 1'b1 && $past(
        pipe_part_update_p3.miss_valid && pipe_part_update_p3.miss_part == part_t'(p), 2
    ))
    else $error("sfl_partition_ctrl: miss counter of partition %0d moved without a miss", p);

    assert property (@(posedge clk) disable iff (!rst_n)
        shadow_q.armed |=> 32'(part_regs_selectors[p]) == $past(
        selector_next[p]
    ))
    else $error("sfl_partition_ctrl: selector of partition %0d missed a leader miss", p);

    assert property (@(posedge clk) disable iff (!rst_n)
        part_flags.learned[p] == (part_regs_selectors[p] < SelectorBits'(512)))
    else $error("sfl_partition_ctrl: learned flag of partition %0d differs from its selector", p);
  end

  // UPDATE SHAPE
  assert property (@(posedge clk) disable iff (!rst_n)
      (pipe_part_update_p3.leader_learned & pipe_part_update_p3.leader_srrip) == '0)
  else $error("sfl_partition_ctrl: set leads both policies for one partition");

endmodule

bind sfl_partition_ctrl sfl_partition_ctrl_chk u_sfl_partition_ctrl_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .quota_min          (cfg.quota_min),
    .quota_max          (cfg.quota_max),
    .policy_mode        (cfg.policy_mode),
    .pipe_part_update_p3(pipe_part_update_p3),
    .part_flags         (part_flags),
    .part_regs_occupancy(part_regs_occupancy),
    .part_regs_misses   (part_regs_misses),
    .part_regs_selectors(part_regs_selectors)
);
