// Policy choice and victim request of the operation in P2.
module sfl_tag_resolve
  import sfl_pkg::*;
  import sfl_tag_pipe_pkg::*;
(
    // Stage records, the predictor row, the configuration and the partition
    // flags arrive whole, and this unit reads its own fields.
    // verilator lint_off UNUSEDSIGNAL
    input  stage_p2_t                         stage_p2,
    input  pred_row_data_t                    pred_row_p2,
    input  cfg_t                              cfg,
    input  logic                              pred_srrip_force,
    input  partition_flags_t                  part_flags,
    // verilator lint_on UNUSEDSIGNAL
    output logic                              resolve_learned_p2,
    output logic             [Partitions-1:0] resolve_leader_learned_p2,
    output logic             [Partitions-1:0] resolve_leader_srrip_p2,
    output victim_req_t                       pipe_victim_req_p2
);

  // the P1 record is taken whole and only some fields are read
  // verilator lint_off UNUSEDSIGNAL
  stage_p1_t base;
  // verilator lint_on UNUSEDSIGNAL
  logic      mesh_known;
  logic      learned_leader;
  logic      srrip_leader;
  way_mask_t way_valid;

  assign base = stage_p2.base;
  assign mesh_known = base.op.valid && !base.op.is_maint && !base.kind.unknown;

  // POLICY CHOICE
  assign learned_leader = is_learned_leader(base.set, stage_p2.part);
  assign srrip_leader = is_srrip_leader(base.set, stage_p2.part);

  always_comb begin
    if (pred_srrip_force) begin
      resolve_learned_p2 = 1'b0;
    end else begin
      case (cfg.policy_mode)
        PolicySrrip:   resolve_learned_p2 = 1'b0;
        PolicyLearned: resolve_learned_p2 = 1'b1;
        default: begin
          if (learned_leader) resolve_learned_p2 = 1'b1;
          else if (srrip_leader) resolve_learned_p2 = 1'b0;
          else resolve_learned_p2 = part_flags.learned[stage_p2.part];
        end
      endcase
    end
  end

  // LEADERS FOR THE SELECTORS
  // A miss of any partition counts for every partition the set leads for, because a policy
  // choice shows mostly in the misses it causes to the others. The selectors stand still while
  // the predictor ECC force holds SRRIP.
  always_comb begin
    for (int unsigned p = 0; p < Partitions; p++) begin
      resolve_leader_learned_p2[p] = is_learned_leader(base.set, part_t'(p)) && !pred_srrip_force;
      resolve_leader_srrip_p2[p]   = is_srrip_leader(base.set, part_t'(p)) && !pred_srrip_force;
    end
  end

  // VICTIM REQUEST
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      way_valid[w] = stage_p2.checked[w] && !stage_p2.ue[w] && stage_p2.word[w].valid;
    end
  end

  always_comb begin
    pipe_victim_req_p2 = '0;
    pipe_victim_req_p2.valid = mesh_known && !stage_p2.mshr.hit && (stage_p2.match == '0);
    pipe_victim_req_p2.requester = stage_p2.part;
    pipe_victim_req_p2.learned = resolve_learned_p2;
    pipe_victim_req_p2.may_bypass = base.kind.read && resolve_learned_p2 && cfg.bypass_enable;
    pipe_victim_req_p2.bypass_value = reuse_to_bypass_value(pred_row_p2.miss_reuse);
    pipe_victim_req_p2.way_valid = way_valid;
    for (int w = 0; w < Ways; w++) begin
      pipe_victim_req_p2.owner[w] = stage_p2.word[w].partition;
    end
    pipe_victim_req_p2.repl = stage_p2.repl.way;
    pipe_victim_req_p2.excluded = ~stage_p2.checked | stage_p2.disabling |
                                  stage_p2.mshr.reserved_ways;
  end

endmodule
