// Cover points of the tag pipeline decisions at P2 and P3.
module sfl_tag_pipe_cov
  import sfl_pkg::*;
  import sfl_tag_pipe_pkg::*;
(
    // cover points watch whole port structs and read only some fields
    // verilator lint_off UNUSEDSIGNAL
    input logic              clk,
    input logic              rst_n,
    input logic              pipe_stall,
    input logic              commit_fire_p3,
    input pipe_op_t          op_p3,
    input logic              write_p3,
    input way_mask_t         match_p3,
    input logic              mshr_hit_p3,
    input repl_row_t         repl_p3,
    input way_mask_t         ue_p2,
    input way_mask_t         ce_p2,
    input victim_req_t       pipe_victim_req_p2,
    input starve_hold_t      starve,
    input starve_retry_t     starve_retry,
    input logic              pipe_regs_commit_ack,
    input req_outcome_t      pipe_ingress_outcome_p3,
    input maint_outcome_t    pipe_maint_outcome_p3,
    input mshr_cmd_t         pipe_mshr_cmd_p3,
    input wb_alloc_t         pipe_wbb_alloc_p3,
    input data_cmd_t         pipe_data_cmd_p3,
    input occupancy_update_t pipe_part_update_p3
    // verilator lint_on UNUSEDSIGNAL
);

  logic mesh_commit_p3;
  logic etr_floor_p3;

  assign mesh_commit_p3 = commit_fire_p3 && !op_p3.is_maint;

  always_comb begin
    etr_floor_p3 = 1'b0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (repl_p3.way[w].etr == etr_t'(-8)) etr_floor_p3 = 1'b1;
    end
  end

  // ERRORS DURING LOOKUP AND VICTIM SEARCH
  cov_tag_ue_victim_search :
  cover property (@(posedge clk) disable iff (!rst_n)
                  !pipe_stall && pipe_victim_req_p2.valid && ue_p2 != '0);

  cov_tag_ce_on_hit :
  cover property (@(posedge clk) disable iff (!rst_n)
                  !pipe_stall && (ce_p2 & ~ue_p2) != '0 && pipe_victim_req_p2.valid == 1'b0);

  // OUTCOMES
  cov_pipe_write_hit :
  cover property (@(posedge clk) disable iff (!rst_n)
                  mesh_commit_p3 && write_p3 && match_p3 != '0 && !mshr_hit_p3);

  cov_pipe_mshr_join :
  cover property (@(posedge clk) disable iff (!rst_n)
                  pipe_mshr_cmd_p3.valid && !pipe_mshr_cmd_p3.allocate);

  cov_pipe_bypass_alloc :
  cover property (@(posedge clk) disable iff (!rst_n)
                  pipe_mshr_cmd_p3.valid && pipe_mshr_cmd_p3.allocate && pipe_mshr_cmd_p3.bypass);

  cov_pipe_write_through :
  cover property (@(posedge clk) disable iff (!rst_n)
                  pipe_data_cmd_p3.valid && pipe_data_cmd_p3.write_through);

  cov_pipe_dirty_victim :
  cover property (@(posedge clk) disable iff (!rst_n)
                  pipe_wbb_alloc_p3.valid && !pipe_wbb_alloc_p3.for_maint
                  && !pipe_data_cmd_p3.write_through);

  cov_pipe_tag_ue_dec2 :
  cover property (@(posedge clk) disable iff (!rst_n) pipe_part_update_p3.dec2_valid);

  cov_pipe_etr_decay_floor :
  cover property (@(posedge clk) disable iff (!rst_n)
                  mesh_commit_p3 && repl_p3.access_count == '1 && etr_floor_p3);

  // RETRIES AND THE STARVATION RULE
  cov_pipe_retry_hit_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
                  pipe_ingress_outcome_p3.valid && pipe_ingress_outcome_p3.outcome.retry
                  && pipe_ingress_outcome_p3.outcome.wait_kind == WAIT_HIT_SLOT);

  cov_pipe_retry_tracker :
  cover property (@(posedge clk) disable iff (!rst_n)
                  pipe_ingress_outcome_p3.valid && pipe_ingress_outcome_p3.outcome.retry
                  && pipe_ingress_outcome_p3.outcome.wait_kind == WAIT_TRACKER);

  // the held entry takes the entry kept for it
  cov_pipe_starve_mshr :
  cover property (@(posedge clk) disable iff (!rst_n)
                  commit_fire_p3 && pipe_mshr_cmd_p3.valid && pipe_mshr_cmd_p3.allocate
                  && !op_p3.is_maint && starve.mshr.valid && op_p3.entry == starve.mshr.entry);

  cov_pipe_starve_wb :
  cover property (@(posedge clk) disable iff (!rst_n)
                  commit_fire_p3 && pipe_wbb_alloc_p3.valid && !op_p3.is_maint
                  && starve.wb.valid && op_p3.entry == starve.wb.entry);

  // an op commits while the entry that retried for lack of the class in the cycle before keeps it
  cov_pipe_starve_retry_mshr :
  cover property (@(posedge clk) disable iff (!rst_n)
                  commit_fire_p3 && starve_retry.mshr
                  && (starve_retry.entry_onehot & starve.mshr.ahead) != '0);

  cov_pipe_starve_retry_wb :
  cover property (@(posedge clk) disable iff (!rst_n)
                  commit_fire_p3 && starve_retry.wb
                  && (starve_retry.entry_onehot & starve.wb.ahead) != '0);

  cov_pipe_maint_retry :
  cover property (@(posedge clk) disable iff (!rst_n)
                  pipe_maint_outcome_p3.valid && pipe_maint_outcome_p3.outcome.retry);

  // COMMIT DRAIN
  cov_pipe_commit_ack :
  cover property (@(posedge clk) disable iff (!rst_n) pipe_regs_commit_ack);

endmodule

bind sfl_tag_pipe sfl_tag_pipe_cov u_sfl_tag_pipe_cov (
    .clk(clk),
    .rst_n(rst_n),
    .pipe_stall(pipe_stall),
    .commit_fire_p3(commit_fire_p3),
    .op_p3(stage_p3_q.base.base.op),
    .write_p3               (stage_p3_q.base.base.kind.write_full
                             || stage_p3_q.base.base.kind.write_partial
                             || stage_p3_q.base.base.kind.stash),
    .match_p3(stage_p3_q.base.match),
    .mshr_hit_p3(stage_p3_q.base.mshr.hit),
    .repl_p3(stage_p3_q.base.repl),
    .ue_p2(stage_p2_q.ue),
    .ce_p2(stage_p2_q.ce),
    .pipe_victim_req_p2(pipe_victim_req_p2),
    .starve(ingress_pipe_starve),
    .starve_retry(starve_retry_q),
    .pipe_regs_commit_ack(pipe_regs_commit_ack),
    .pipe_ingress_outcome_p3(pipe_ingress_outcome_p3),
    .pipe_maint_outcome_p3(pipe_maint_outcome_p3),
    .pipe_mshr_cmd_p3(pipe_mshr_cmd_p3),
    .pipe_wbb_alloc_p3(pipe_wbb_alloc_p3),
    .pipe_data_cmd_p3(pipe_data_cmd_p3),
    .pipe_part_update_p3(pipe_part_update_p3)
);
