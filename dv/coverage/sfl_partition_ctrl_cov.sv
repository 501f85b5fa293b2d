// Cover points of quota boundaries reached through the forwarded update.
module sfl_partition_ctrl_cov
  import sfl_pkg::*;
(
    // cover points watch whole port structs and read only some fields
    // verilator lint_off UNUSEDSIGNAL
    input logic                                                 clk,
    input logic                                                 rst_n,
    input occupancy_update_t                                    pipe_part_update_p3,
    input partition_flags_t                                     part_flags,
    input occupancy_t        [Partitions-1:0]                   part_regs_occupancy,
    input logic              [Partitions-1:0][SelectorBits-1:0] part_regs_selectors
    // verilator lint_on UNUSEDSIGNAL
);

  quota_step_t [Partitions-1:0] step;
  logic        [Partitions-1:0] min_forwarded;
  logic        [Partitions-1:0] max_forwarded;
  logic                         selector_floor;
  logic                         selector_ceiling;

  // FLAGS WITH AND WITHOUT THE UPDATE
  always_comb begin
    for (int unsigned p = 0; p < Partitions; p++) begin
      step[p] = quota_step(pipe_part_update_p3.inc_valid && pipe_part_update_p3.inc_part == part_t'(p),
                           pipe_part_update_p3.dec_valid && pipe_part_update_p3.dec_part == part_t'(p),
                           pipe_part_update_p3.dec2_valid
                           && pipe_part_update_p3.dec2_part == part_t'(p));
      min_forwarded[p] = |(step[p] & part_flags.at_or_under_min[p]);
      max_forwarded[p] = |(step[p] & part_flags.at_or_over_max[p]);
    end
  end

  always_comb begin
    selector_floor   = 1'b0;
    selector_ceiling = 1'b0;
    for (int unsigned p = 0; p < Partitions; p++) begin
      if (part_regs_selectors[p] == '0) selector_floor = 1'b1;
      if (part_regs_selectors[p] == '1) selector_ceiling = 1'b1;
    end
  end

  // The flag turns in the cycle of the update, so P2 saw the forwarded value
  cov_part_min_by_forward :
  cover property (@(posedge clk) disable iff (!rst_n)
                  pipe_part_update_p3.dec_valid
                  && min_forwarded[pipe_part_update_p3.dec_part]
                  && !part_flags.at_or_under_min[pipe_part_update_p3.dec_part][QuotaStepZero]);

  cov_part_max_by_forward :
  cover property (@(posedge clk) disable iff (!rst_n)
                  pipe_part_update_p3.inc_valid
                  && max_forwarded[pipe_part_update_p3.inc_part]
                  && !part_flags.at_or_over_max[pipe_part_update_p3.inc_part][QuotaStepZero]);

  cov_part_dec_dec2_same :
  cover property (@(posedge clk) disable iff (!rst_n)
                  pipe_part_update_p3.dec_valid && pipe_part_update_p3.dec2_valid
                  && pipe_part_update_p3.dec_part == pipe_part_update_p3.dec2_part);

  cov_part_dec_at_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
                  pipe_part_update_p3.dec2_valid
                  && part_regs_occupancy[pipe_part_update_p3.dec2_part] == '0);

  cov_part_selector_floor :
  cover property (@(posedge clk) disable iff (!rst_n) selector_floor);

  cov_part_selector_ceiling :
  cover property (@(posedge clk) disable iff (!rst_n) selector_ceiling);

endmodule

bind sfl_partition_ctrl sfl_partition_ctrl_cov u_sfl_partition_ctrl_cov (
    .clk                (clk),
    .rst_n              (rst_n),
    .pipe_part_update_p3(pipe_part_update_p3),
    .part_flags         (part_flags),
    .part_regs_occupancy(part_regs_occupancy),
    .part_regs_selectors(part_regs_selectors)
);
