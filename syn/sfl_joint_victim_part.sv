// Layout top of the victim selector and partition controller together, flow collateral and not product RTL.
module sfl_joint_victim_part
  import sfl_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  pipe_stall,
    input  cfg_t                                                  cfg,
    input  victim_req_t                                           pipe_victim_req_p2,
    output victim_result_t                                        victim_pipe_result_p3,
    input  occupancy_update_t                                     pipe_part_update_p3,
    output partition_flags_t                                      part_flags,
    output occupancy_t        [Partitions-1:0]                    part_regs_occupancy,
    output logic              [Partitions-1:0][MissCountBits-1:0] part_regs_misses,
    output logic              [Partitions-1:0][ SelectorBits-1:0] part_regs_selectors
);

  // VICTIM SELECTOR
  sfl_victim_sel u_victim_sel (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pipe_stall           (pipe_stall),
      .cfg                  (cfg),
      .part_flags           (part_flags),
      .pipe_part_update_p3  (pipe_part_update_p3),
      .pipe_victim_req_p2   (pipe_victim_req_p2),
      .victim_pipe_result_p3(victim_pipe_result_p3)
  );

  // PARTITION CONTROLLER
  sfl_partition_ctrl u_partition_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .pipe_part_update_p3(pipe_part_update_p3),
      .part_flags         (part_flags),
      .part_regs_occupancy(part_regs_occupancy),
      .part_regs_misses   (part_regs_misses),
      .part_regs_selectors(part_regs_selectors)
  );

endmodule
