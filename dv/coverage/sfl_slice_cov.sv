// Cover points that need more than one unit: commits against reserved ways and disable walks.
module sfl_slice_cov
  import sfl_pkg::*;
(
    // cover points watch whole port structs and read only some fields
    // verilator lint_off UNUSEDSIGNAL
    input logic                      clk,
    input logic                      rst_n,
    input cfg_t                      regs_cfg,
    input logic                      pipe_regs_commit_ack,
    input mshr_cmd_t                 pipe_mshr_cmd_p3,
    input logic          [Mshrs-1:0] mshr_freed,
    input part_t                     part_p3,
    input maint_status_t             maint_status,
    input logic                      maint_ingress_op_valid,
    input maint_op_t                 maint_ingress_op,
    input logic                      commit_fire_p3,
    input pipe_op_t                  op_p3,
    input set_t                      set_p3,
    input logic                      write_p3,
    input way_mask_t                 match_p3,
    input logic                      mshr_hit_p3
    // verilator lint_on UNUSEDSIGNAL
);

  typedef struct packed {
    logic  valid;
    way_t  way;
    part_t part;
  } reservation_t;

  typedef struct packed {reservation_t [Mshrs-1:0] entry;} reservations_t;

  typedef struct packed {
    logic                       ack;
    way_mask_t [Partitions-1:0] way_mask;
  } commit_t;

  reservations_t reservations_q;
  reservations_t reservations_d;
  logic          reservations_en;
  commit_t       commit_q;
  commit_t       commit_d;
  logic          commit_en;
  logic          removed_reserved;
  logic          write_hit_p3;

  // WAYS RESERVED BY MSHRS
  assign reservations_en = pipe_mshr_cmd_p3.valid || mshr_freed != '0;

  always_comb begin
    reservations_d = reservations_q;
    for (int unsigned i = 0; i < Mshrs; i++) begin
      if (mshr_freed[i]) reservations_d.entry[i].valid = 1'b0;
    end
    if (pipe_mshr_cmd_p3.valid && pipe_mshr_cmd_p3.allocate && !pipe_mshr_cmd_p3.bypass) begin
      reservations_d.entry[pipe_mshr_cmd_p3.index].valid = 1'b1;
      reservations_d.entry[pipe_mshr_cmd_p3.index].way   = pipe_mshr_cmd_p3.way;
      reservations_d.entry[pipe_mshr_cmd_p3.index].part  = part_p3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reservations_q <= '0;
    end else if (reservations_en) begin
      reservations_q <= reservations_d;
    end
  end

  // MASKS BEFORE THE COMMIT
  // The active configuration changes the cycle after the acknowledge.
  assign commit_en = pipe_regs_commit_ack || commit_q.ack;

  always_comb begin
    commit_d.ack = pipe_regs_commit_ack;
    commit_d.way_mask = regs_cfg.way_mask;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= '0;
    end else if (commit_en) begin
      commit_q <= commit_d;
    end
  end

  always_comb begin
    removed_reserved = 1'b0;
    for (int unsigned i = 0; i < Mshrs; i++) begin
      if (reservations_q.entry[i].valid
          && commit_q.way_mask[reservations_q.entry[i].part][reservations_q.entry[i].way]
          && !regs_cfg.way_mask[reservations_q.entry[i].part][reservations_q.entry[i].way]) begin
        removed_reserved = 1'b1;
      end
    end
  end

  assign write_hit_p3 = commit_fire_p3 && !op_p3.is_maint && write_p3 && !mshr_hit_p3;

  // COVER POINTS
  cov_commit_removes_reserved_way :
  cover property (@(posedge clk) disable iff (!rst_n) commit_q.ack && removed_reserved);

  // The walk of the set waits on the set interlock behind the write
  cov_write_hit_on_walked_way :
  cover property (@(posedge clk) disable iff (!rst_n)
                  write_hit_p3 && (match_p3 & maint_status.disabling) != '0
                  && maint_ingress_op_valid && maint_ingress_op.kind == MOP_WALK
                  && maint_ingress_op.set == set_p3);

  cov_write_hit_on_disabling_way :
  cover property (@(posedge clk) disable iff (!rst_n)
                  write_hit_p3 && (match_p3 & maint_status.disabling) != '0);

endmodule

bind sfl_slice sfl_slice_cov u_sfl_slice_cov (
    .clk(clk),
    .rst_n(rst_sync_n),
    .regs_cfg(regs_cfg),
    .pipe_regs_commit_ack(pipe_regs_commit_ack),
    .pipe_mshr_cmd_p3(pipe_mshr_cmd_p3),
    .mshr_freed(mshr_freed),
    .part_p3(u_tag_pipe.stage_p3_q.base.part),
    .maint_status(maint_status),
    .maint_ingress_op_valid(maint_ingress_op_valid),
    .maint_ingress_op(maint_ingress_op),
    .commit_fire_p3(u_tag_pipe.commit_fire_p3),
    .op_p3(u_tag_pipe.stage_p3_q.base.base.op),
    .set_p3(u_tag_pipe.stage_p3_q.base.base.set),
    .write_p3              (u_tag_pipe.stage_p3_q.base.base.kind.write_full
                            || u_tag_pipe.stage_p3_q.base.base.kind.write_partial
                            || u_tag_pipe.stage_p3_q.base.base.kind.stash),
    .match_p3(u_tag_pipe.stage_p3_q.base.match),
    .mshr_hit_p3(u_tag_pipe.stage_p3_q.base.mshr.hit)
);
