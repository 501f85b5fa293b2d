// Assertions for the tag pipeline.
module sfl_tag_pipe_chk
  import sfl_pkg::*;
(
    // checked fields only, the rest of each bundle is left unread
    // verilator lint_off UNUSEDSIGNAL
    input logic                           clk,
    input logic                           rst_n,
    input logic                           pipe_stall,
    input logic                           pipe_ingress_hold,
    input logic                           pipe_regs_commit_ack,
    input logic                           regs_pipe_commit_req,
    input logic                           pipe_busy_p1_p3,
    input pipe_op_t                       ingress_pipe_op_p0,
    input logic                           rsp_pipe_slot_available,
    input logic                           pipe_rsp_slot_reserve_p0,
    input logic                           pipe_rsp_slot_release_p3,
    input logic                           commit_fire_p3,
    input logic                           mesh_p3,
    input way_mask_t                      match_p3,
    input way_mask_t                      excluded_p3,
    input victim_result_t                 victim_pipe_result_p3,
    input req_outcome_t                   pipe_ingress_outcome_p3,
    input maint_outcome_t                 pipe_maint_outcome_p3,
    input mshr_cmd_t                      pipe_mshr_cmd_p3,
    input logic              [MshrBits:0] mshr_pipe_free_count,
    input wb_alloc_t                      pipe_wbb_alloc_p3,
    input wbb_free_t                      wbb_pipe_free,
    input data_cmd_t                      pipe_data_cmd_p3,
    input occupancy_update_t              pipe_part_update_p3,
    input sampler_access_t                pipe_sampler_access_p3,
    input err_event_t                     pipe_err_event,
    input logic                           tag_ram_wr_en_p3,
    input logic                           repl_ram_wr_en_p3
    // verilator lint_on UNUSEDSIGNAL
);

  // NOTHING CHANGES STATE WHILE STALLED
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_stall |-> !pipe_ingress_outcome_p3.valid && !pipe_maint_outcome_p3.valid &&
                   !pipe_mshr_cmd_p3.valid && !pipe_wbb_alloc_p3.valid &&
                   !pipe_data_cmd_p3.valid && !pipe_sampler_access_p3.valid &&
                   !pipe_rsp_slot_reserve_p0 && !pipe_rsp_slot_release_p3 &&
                   !pipe_err_event.valid && !tag_ram_wr_en_p3 && !repl_ram_wr_en_p3)
  else $error("sfl_tag_pipe: state change while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_stall |-> !pipe_part_update_p3.inc_valid && !pipe_part_update_p3.dec_valid &&
                   !pipe_part_update_p3.dec2_valid && !pipe_part_update_p3.miss_valid)
  else $error("sfl_tag_pipe: counter update while stalled");

  // OUTCOMES
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_fire_p3 |-> (pipe_ingress_outcome_p3.valid != pipe_maint_outcome_p3.valid))
  else $error("sfl_tag_pipe: P3 op without exactly one outcome");

  assert property (@(posedge clk) disable iff (!rst_n)
    !commit_fire_p3 |-> !pipe_ingress_outcome_p3.valid && !pipe_maint_outcome_p3.valid)
  else $error("sfl_tag_pipe: outcome without a P3 op");

  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_ingress_outcome_p3.valid && pipe_ingress_outcome_p3.outcome.retry |->
      !pipe_mshr_cmd_p3.valid && !pipe_wbb_alloc_p3.valid && !pipe_data_cmd_p3.valid &&
      !pipe_sampler_access_p3.valid && !pipe_part_update_p3.inc_valid &&
      !pipe_part_update_p3.dec_valid && !pipe_part_update_p3.miss_valid)
  else $error("sfl_tag_pipe: retried request changed state");

  // RESPONSE SLOTS
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_rsp_slot_reserve_p0 |-> rsp_pipe_slot_available && ingress_pipe_op_p0.valid &&
                                 !ingress_pipe_op_p0.is_maint)
  else $error("sfl_tag_pipe: slot reserved without a free slot or request");

  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_rsp_slot_release_p3 |-> mesh_p3 && commit_fire_p3 &&
                                 !(pipe_data_cmd_p3.valid && pipe_data_cmd_p3.respond))
  else $error("sfl_tag_pipe: slot released by a request that answers");

  // RESOURCES
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_mshr_cmd_p3.valid && pipe_mshr_cmd_p3.allocate |-> mshr_pipe_free_count != '0)
  else $error("sfl_tag_pipe: MSHR allocated with none free");

  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_wbb_alloc_p3.valid |-> wbb_pipe_free.wb_free != '0 && wbb_pipe_free.tracker_free != '0)
  else $error("sfl_tag_pipe: write-back reserved with none free");

  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_wbb_alloc_p3.valid |-> pipe_data_cmd_p3.valid && pipe_data_cmd_p3.to_writeback &&
                                pipe_data_cmd_p3.wb_index == pipe_wbb_alloc_p3.wb_index)
  else $error("sfl_tag_pipe: write-back entry without its data command");

  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_data_cmd_p3.valid && pipe_data_cmd_p3.to_writeback |-> pipe_wbb_alloc_p3.valid)
  else $error("sfl_tag_pipe: data to a write-back entry that was not reserved");

  // ALLOCATION
  // The commit takes the victim's state by the one-hot and its line by the way index.
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_fire_p3 && victim_pipe_result_p3.found |->
      victim_pipe_result_p3.way_onehot == way_mask_t'(1) << victim_pipe_result_p3.way)
  else $error("sfl_tag_pipe: victim one-hot and way index differ");

  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_mshr_cmd_p3.valid && pipe_mshr_cmd_p3.allocate && !pipe_mshr_cmd_p3.bypass |->
      !excluded_p3[pipe_mshr_cmd_p3.way])
  else $error("sfl_tag_pipe: miss installed in an excluded way");

  assert property (@(posedge clk) disable iff (!rst_n) commit_fire_p3 && mesh_p3 |-> $onehot0(
      match_p3
  ))
  else $error("sfl_tag_pipe: line found in two ways");

  // COMMIT DRAIN
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_regs_commit_ack |-> regs_pipe_commit_req && !pipe_busy_p1_p3)
  else $error("sfl_tag_pipe: commit acknowledged with ops in P1 to P3");

  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_regs_commit_ack |=> !pipe_regs_commit_ack)
  else $error("sfl_tag_pipe: commit acknowledge longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) pipe_ingress_hold |-> regs_pipe_commit_req)
  else $error("sfl_tag_pipe: hold without a commit request");

endmodule

bind sfl_tag_pipe sfl_tag_pipe_chk u_sfl_tag_pipe_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .pipe_stall              (pipe_stall),
    .pipe_ingress_hold       (pipe_ingress_hold),
    .pipe_regs_commit_ack    (pipe_regs_commit_ack),
    .regs_pipe_commit_req    (regs_pipe_commit_req),
    .pipe_busy_p1_p3         (pipe_busy_p1_p3),
    .ingress_pipe_op_p0      (ingress_pipe_op_p0),
    .rsp_pipe_slot_available (rsp_pipe_slot_available),
    .pipe_rsp_slot_reserve_p0(pipe_rsp_slot_reserve_p0),
    .pipe_rsp_slot_release_p3(pipe_rsp_slot_release_p3),
    .commit_fire_p3          (commit_fire_p3),
    .mesh_p3                 (stage_p3_q.base.base.op.valid && !stage_p3_q.base.base.op.is_maint),
    .match_p3                (stage_p3_q.base.match),
    .excluded_p3             (~stage_p3_q.base.checked | stage_p3_q.base.mshr.reserved_ways),
    .victim_pipe_result_p3   (victim_pipe_result_p3),
    .pipe_ingress_outcome_p3 (pipe_ingress_outcome_p3),
    .pipe_maint_outcome_p3   (pipe_maint_outcome_p3),
    .pipe_mshr_cmd_p3        (pipe_mshr_cmd_p3),
    .mshr_pipe_free_count    (mshr_pipe_free_count),
    .pipe_wbb_alloc_p3       (pipe_wbb_alloc_p3),
    .wbb_pipe_free           (wbb_pipe_free),
    .pipe_data_cmd_p3        (pipe_data_cmd_p3),
    .pipe_part_update_p3     (pipe_part_update_p3),
    .pipe_sampler_access_p3  (pipe_sampler_access_p3),
    .pipe_err_event          (pipe_err_event),
    .tag_ram_wr_en_p3        (tag_ram_wr_en_p3),
    .repl_ram_wr_en_p3       (repl_ram_wr_en_p3)
);
