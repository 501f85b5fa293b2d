// Eligibility, class order and ranking assertions for sfl_victim_sel.
module sfl_victim_sel_chk
  import sfl_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               pipe_stall,
    input way_mask_t         [Partitions-1:0] way_mask,
    input quota_step_t       [Partitions-1:0] over_max,
    input quota_step_t       [Partitions-1:0] at_or_over_max,
    input quota_step_t       [Partitions-1:0] at_or_under_min,
    // only the occupancy fields of the update are read
    // verilator lint_off UNUSEDSIGNAL
    input occupancy_update_t                  pipe_part_update_p3,
    // verilator lint_on UNUSEDSIGNAL
    input victim_req_t                        pipe_victim_req_p2,
    input victim_result_t                     victim_pipe_result_p3,
    input way_mask_t                          invalid_p2,
    input way_mask_t                          preferred_p2,
    input way_mask_t                          rest_p2
);

  localparam rrpv_t RrpvMax = '1;

  typedef struct packed {
    logic        valid;
    victim_req_t req;
    way_mask_t   eligible;
    way_mask_t   preferred;
  } shadow_t;

  logic      [Partitions-1:0] fwd_over_max;
  logic      [Partitions-1:0] fwd_at_or_over_max;
  logic      [Partitions-1:0] fwd_at_or_under_min;
  way_mask_t                  eligible_ref_p2;
  way_mask_t                  preferred_ref_p2;
  shadow_t                    shadow_d;
  shadow_t                    shadow_q;
  logic                       shadow_en;

  logic                       bypass_ref_p3;
  logic                       victim_eligible_p3;
  logic                       class_order_ok_p3;
  logic                       rank_ok_p3;
  way_t                       victim_way_p3;
  int                         victim_class_p3;

  function automatic int etr_magnitude(etr_t etr);
    return (etr < 0) ? -int'(etr) : int'(etr);
  endfunction

  // FLAGS WITH THE P3 UPDATE, ONE PARTITION AT A TIME
  always_comb begin
    for (int p = 0; p < int'(Partitions); p++) begin
      int step;
      step = int'(QuotaStepZero);
      if (pipe_part_update_p3.inc_valid && pipe_part_update_p3.inc_part == part_t'(p)) step++;
      if (pipe_part_update_p3.dec_valid && pipe_part_update_p3.dec_part == part_t'(p)) step--;
      if (pipe_part_update_p3.dec2_valid && pipe_part_update_p3.dec2_part == part_t'(p)) step--;
      fwd_over_max[p] = over_max[p][step];
      fwd_at_or_over_max[p] = at_or_over_max[p][step];
      fwd_at_or_under_min[p] = at_or_under_min[p][step];
    end
  end

  // ELIGIBILITY, RULE BY RULE
  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      part_t owner;
      part_t requester;
      logic  valid;
      logic  in_owner_mask;
      owner = pipe_victim_req_p2.owner[w];
      requester = pipe_victim_req_p2.requester;
      valid = pipe_victim_req_p2.way_valid[w];
      in_owner_mask = way_mask[owner][w];
      if (!pipe_victim_req_p2.valid || pipe_victim_req_p2.excluded[w]) begin
        eligible_ref_p2[w] = 1'b0;
      end else if (fwd_at_or_over_max[requester]) begin
        eligible_ref_p2[w] = valid && owner == requester;
      end else if (valid && owner != requester && fwd_at_or_under_min[owner] && in_owner_mask) begin
        eligible_ref_p2[w] = 1'b0;
      end else begin
        eligible_ref_p2[w] = way_mask[requester][w] || (valid && fwd_over_max[owner]);
      end
      preferred_ref_p2[w] = eligible_ref_p2[w] && valid && (!in_owner_mask || fwd_over_max[owner]);
    end
  end

  // P3 SHADOW
  assign shadow_d.valid = pipe_victim_req_p2.valid;
  assign shadow_d.req = pipe_victim_req_p2;
  assign shadow_d.eligible = eligible_ref_p2;
  assign shadow_d.preferred = preferred_ref_p2;
  assign shadow_en = !pipe_stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shadow_q <= '0;
    else if (shadow_en) shadow_q <= shadow_d;
  end

  // VICTIM PROPERTIES
  assign victim_way_p3 = victim_pipe_result_p3.way;

  always_comb begin
    way_mask_t invalid_eligible;
    way_mask_t class_ways;
    way_mask_t lower_ways;
    invalid_eligible   = shadow_q.eligible & ~shadow_q.req.way_valid;
    victim_eligible_p3 = shadow_q.eligible[victim_way_p3];
    if (invalid_eligible[victim_way_p3]) victim_class_p3 = 1;
    else if (shadow_q.preferred[victim_way_p3]) victim_class_p3 = 2;
    else victim_class_p3 = 3;
    lower_ways = (way_mask_t'(1) << victim_way_p3) - 1'b1;
    class_order_ok_p3 = (victim_class_p3 == 1) ? ((invalid_eligible & lower_ways) == '0)
        : (victim_class_p3 == 2) ? (invalid_eligible == '0)
        : (invalid_eligible == '0 && shadow_q.preferred == '0);
    case (victim_class_p3)
      1: class_ways = '0;
      2: class_ways = shadow_q.preferred;
      default: class_ways = shadow_q.eligible & shadow_q.req.way_valid & ~shadow_q.preferred;
    endcase
    rank_ok_p3 = 1'b1;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (class_ways[w] && w != 32'(victim_way_p3)) begin
        if (!shadow_q.req.learned) begin
          if (shadow_q.req.repl[w].rrpv > shadow_q.req.repl[victim_way_p3].rrpv) rank_ok_p3 = 1'b0;
          if (shadow_q.req.repl[w].rrpv == shadow_q.req.repl[victim_way_p3].rrpv
              && w < 32'(victim_way_p3))
            rank_ok_p3 = 1'b0;
        end else begin
          int mag_w;
          int mag_v;
          mag_w = etr_magnitude(shadow_q.req.repl[w].etr);
          mag_v = etr_magnitude(shadow_q.req.repl[victim_way_p3].etr);
          if (mag_w > mag_v) rank_ok_p3 = 1'b0;
          if (mag_w == mag_v && shadow_q.req.repl[w].etr < 0
              && shadow_q.req.repl[victim_way_p3].etr >= 0)
            rank_ok_p3 = 1'b0;
          if (shadow_q.req.repl[w].etr == shadow_q.req.repl[victim_way_p3].etr
              && w < 32'(victim_way_p3))
            rank_ok_p3 = 1'b0;
        end
      end
    end
  end

  // BYPASS RULE
  // Every eligible resident line must rank below the bypass value, and no eligible way may be
  // invalid.
  always_comb begin
    logic predicted;
    predicted = shadow_q.req.may_bypass;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (shadow_q.eligible[w] && !shadow_q.req.way_valid[w]) predicted = 1'b0;
      if (shadow_q.eligible[w] && shadow_q.req.way_valid[w] && etr_magnitude(
              shadow_q.req.repl[w].etr
          ) >= int'(shadow_q.req.bypass_value))
        predicted = 1'b0;
    end
    bypass_ref_p3 = shadow_q.valid && (shadow_q.eligible == '0 || predicted);
  end

  // P2 CLASSES
  assert property (@(posedge clk) disable iff (!rst_n)
      (invalid_p2 | preferred_p2 | rest_p2) == eligible_ref_p2)
  else $error("sfl_victim_sel: eligible ways differ from the eligibility rules");

  assert property (@(posedge clk) disable iff (!rst_n)
      invalid_p2 == (eligible_ref_p2 & ~pipe_victim_req_p2.way_valid)
      && preferred_p2 == preferred_ref_p2)
  else $error("sfl_victim_sel: class of an eligible way is wrong");

  assert property (@(posedge clk) disable iff (!rst_n)
      (invalid_p2 & preferred_p2) == '0 && (invalid_p2 & rest_p2) == '0
      && (preferred_p2 & rest_p2) == '0)
  else $error("sfl_victim_sel: a way sits in two classes");

  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_victim_req_p2.valid && pipe_victim_req_p2.may_bypass |-> pipe_victim_req_p2.learned)
  else $error("sfl_victim_sel: bypass allowed outside the learned policy");

  // P3 RESULT
  assert property (@(posedge clk) disable iff (!rst_n)
      victim_pipe_result_p3.found == (shadow_q.eligible != '0))
  else $error("sfl_victim_sel: found differs from the eligible set");

  assert property (@(posedge clk) disable iff (!rst_n)
      victim_pipe_result_p3.found |-> victim_eligible_p3 && class_order_ok_p3 && rank_ok_p3)
  else $error("sfl_victim_sel: victim is ineligible, from a later class or ranked below another");

  assert property (@(posedge clk) disable iff (!rst_n)
      victim_pipe_result_p3.found |-> !shadow_q.req.excluded[victim_way_p3])
  else $error("sfl_victim_sel: excluded way chosen");

  assert property (@(posedge clk) disable iff (!rst_n)
      victim_pipe_result_p3.way_onehot == (victim_pipe_result_p3.found
      ? (way_mask_t'(1) << victim_way_p3) : '0))
  else $error("sfl_victim_sel: one-hot victim disagrees with the way");

  assert property (@(posedge clk) disable iff (!rst_n)
      victim_pipe_result_p3.victim_valid == (victim_pipe_result_p3.found
      && shadow_q.req.way_valid[victim_way_p3]))
  else $error("sfl_victim_sel: victim_valid disagrees with the chosen way");

  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_q.valid && !victim_pipe_result_p3.found |-> victim_pipe_result_p3.bypass)
  else $error("sfl_victim_sel: no eligible way and no bypass");

  assert property (@(posedge clk) disable iff (!rst_n)
      victim_pipe_result_p3.found && victim_pipe_result_p3.bypass |->
      shadow_q.req.may_bypass && victim_pipe_result_p3.victim_valid)
  else $error("sfl_victim_sel: bypass with an eligible invalid way or without permission");

  assert property (@(posedge clk) disable iff (!rst_n)
      (shadow_q.req.learned || !victim_pipe_result_p3.victim_valid)
      |-> victim_pipe_result_p3.srrip_age == '0)
  else $error("sfl_victim_sel: SRRIP aging outside an SRRIP eviction");

  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_q.valid && !shadow_q.req.learned && victim_pipe_result_p3.victim_valid
      |-> victim_pipe_result_p3.srrip_age == RrpvMax - shadow_q.req.repl[victim_way_p3].rrpv)
  else $error("sfl_victim_sel: SRRIP aging differs from the victim's RRPV");

  assert property (@(posedge clk) disable iff (!rst_n)
      victim_pipe_result_p3.bypass == bypass_ref_p3)
  else $error("sfl_victim_sel: bypass differs from the bypass rule");

  assert property (@(posedge clk) disable iff (!rst_n)
      !shadow_q.valid |-> victim_pipe_result_p3 == '0)
  else $error("sfl_victim_sel: result without a request");

  // STALL
  assert property (@(posedge clk) disable iff (!rst_n) pipe_stall |=> $stable(
      victim_pipe_result_p3
  ))
  else $error("sfl_victim_sel: P3 result changed during a stall");

endmodule

bind sfl_victim_sel sfl_victim_sel_chk u_sfl_victim_sel_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pipe_stall           (pipe_stall),
    .way_mask             (cfg.way_mask),
    .over_max             (part_flags.over_max),
    .at_or_over_max       (part_flags.at_or_over_max),
    .at_or_under_min      (part_flags.at_or_under_min),
    .pipe_part_update_p3  (pipe_part_update_p3),
    .pipe_victim_req_p2   (pipe_victim_req_p2),
    .victim_pipe_result_p3(victim_pipe_result_p3),
    .invalid_p2           (invalid_p2),
    .preferred_p2         (preferred_p2),
    .rest_p2              (rest_p2)
);
