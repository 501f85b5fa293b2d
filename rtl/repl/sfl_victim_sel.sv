// Victim choice: eligibility classes in P2, ranking and bypass in P3.
module sfl_victim_sel
  import sfl_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              pipe_stall,
    input  cfg_t              cfg,
    input  partition_flags_t  part_flags,
    input  occupancy_update_t pipe_part_update_p3,
    input  victim_req_t       pipe_victim_req_p2,
    output victim_result_t    victim_pipe_result_p3
);

  localparam int unsigned Pairs = Ways * (Ways - 1) / 2;
  localparam int unsigned KeyBits = EtrBits + 1;
  localparam rrpv_t RrpvMax = '1;

  typedef logic [KeyBits-1:0] rank_key_t;
  typedef logic [EtrBits-1:0] etr_magnitude_t;

  typedef struct packed {
    logic             valid;
    logic             srrip;
    logic             may_bypass;
    way_mask_t        invalid;      // eligible invalid ways
    way_mask_t        preferred;    // eligible lines outside their owner's mask or quota
    way_mask_t        rest;         // remaining eligible lines
    logic [Pairs-1:0] ranks_above;  // per pair i < j: way i ranks at or above way j
    way_mask_t        value_above;  // bypass value above the line's |ETR|
    rrpv_t [Ways-1:0] rrpv;
  } stage_t;

  // Position of the pair (low, high), low < high, in the upper triangle of the rank matrix.
  function automatic int unsigned pair_index(int unsigned low, int unsigned high);
    int unsigned base;
    base = 0;
    for (int unsigned row = 0; row < low; row++) base += Ways - 1 - row;
    return base + high - low - 1;
  endfunction

  victim_req_t    req_p2;
  quota_step_t    requester_step_p2;
  quota_step_t    owner_step_p2         [Ways];
  logic           requester_full_p2;
  way_mask_t      requester_mask_p2;
  way_mask_t      owner_in_mask_p2;
  way_mask_t      owner_over_max_p2;
  way_mask_t      owner_at_min_p2;
  way_mask_t      owner_is_requester_p2;
  way_mask_t      protected_p2;
  way_mask_t      open_p2;
  way_mask_t      eligible_p2;
  etr_magnitude_t etr_magnitude_p2      [Ways];
  rank_key_t      rank_key_p2           [Ways];

  stage_t         stage_d;
  stage_t         stage_q;
  logic           stage_en;

  way_mask_t      resident_p3;
  logic           invalid_any_p3;
  logic           preferred_any_p3;
  logic           rest_any_p3;
  way_mask_t      invalid_pick_p3;
  way_mask_t      preferred_pick_p3;
  way_mask_t      rest_pick_p3;
  way_mask_t      pick_p3;
  way_t           pick_way_p3;
  rrpv_t          pick_rrpv_p3;
  logic           found_p3;
  logic           victim_valid_p3;
  logic           predicted_bypass_p3;

  assign req_p2 = pipe_victim_req_p2;

  // STEP OF THE P3 UPDATE PER PARTITION
  // The quota flags must include the change the P3 operation commits in this cycle, so two
  // back-to-back misses cannot both take the last line above a minimum. The partition controller
  // sends its compares for every step from registers, and each owner's step is decoded here from
  // the update. The path from the P3 decision thus runs into this stage register alone, and not
  // on through the partition controller.
  function automatic quota_step_t step_of(part_t part);
    return quota_step(
        pipe_part_update_p3.inc_valid && pipe_part_update_p3.inc_part == part,
        pipe_part_update_p3.dec_valid && pipe_part_update_p3.dec_part == part,
        pipe_part_update_p3.dec2_valid && pipe_part_update_p3.dec2_part == part
    );
  endfunction

  // PARTITION VIEW PER WAY
  always_comb begin
    requester_step_p2 = step_of(req_p2.requester);
    requester_full_p2 = |(requester_step_p2 & part_flags.at_or_over_max[req_p2.requester]);
    requester_mask_p2 = cfg.way_mask[req_p2.requester];
    for (int unsigned w = 0; w < Ways; w++) begin
      owner_step_p2[w]         = step_of(req_p2.owner[w]);
      owner_in_mask_p2[w]      = cfg.way_mask[req_p2.owner[w]][w];
      owner_over_max_p2[w]     = |(owner_step_p2[w] & part_flags.over_max[req_p2.owner[w]]);
      owner_at_min_p2[w]       = |(owner_step_p2[w] & part_flags.at_or_under_min[req_p2.owner[w]]);
      owner_is_requester_p2[w] = req_p2.owner[w] == req_p2.requester;
    end
  end

  // ELIGIBILITY
  // Minimum-quota protection holds only inside the owner's current mask, and a requester at its
  // maximum may take only its own valid lines.
  assign protected_p2 = req_p2.way_valid & ~owner_is_requester_p2 & owner_at_min_p2
      & owner_in_mask_p2;

  assign open_p2 = requester_full_p2 ? (req_p2.way_valid & owner_is_requester_p2)
      : ((requester_mask_p2 | (req_p2.way_valid & owner_over_max_p2)) & ~protected_p2);

  assign eligible_p2 = req_p2.valid ? (open_p2 & ~req_p2.excluded) : '0;

  // RANK KEYS
  // SRRIP ranks by RRPV alone. Learned ranks by |ETR| and then a negative sign, so -8 is on top.
  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      etr_magnitude_p2[w] = req_p2.repl[w].etr[EtrBits-1] ? etr_magnitude_t'(-req_p2.repl[w].etr)
          : etr_magnitude_t'(req_p2.repl[w].etr);
      rank_key_p2[w] = req_p2.learned ? {etr_magnitude_p2[w], req_p2.repl[w].etr[EtrBits-1]}
          : rank_key_t'(req_p2.repl[w].rrpv);
    end
  end

  // STAGE P2 TO P3
  always_comb begin
    stage_d.valid      = req_p2.valid;
    stage_d.srrip      = !req_p2.learned;
    stage_d.may_bypass = req_p2.may_bypass;
    stage_d.invalid    = eligible_p2 & ~req_p2.way_valid;
    stage_d.preferred  = eligible_p2 & req_p2.way_valid & (~owner_in_mask_p2 | owner_over_max_p2);
    stage_d.rest       = eligible_p2 & req_p2.way_valid & owner_in_mask_p2 & ~owner_over_max_p2;
    for (int unsigned i = 0; i < Ways; i++) begin
      for (int unsigned j = i + 1; j < Ways; j++) begin
        stage_d.ranks_above[pair_index(i, j)] = rank_key_p2[i] >= rank_key_p2[j];
      end
      stage_d.value_above[i] = req_p2.bypass_value > etr_magnitude_p2[i];
      stage_d.rrpv[i]        = req_p2.repl[i].rrpv;
    end
  end

  assign stage_en = !pipe_stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_q <= '0;
    else if (stage_en) stage_q <= stage_d;
  end

  // CLASS PICKS
  // Each class is ranked in parallel through the registered pair matrix, then the first
  // non-empty class wins.
  assign invalid_any_p3   = |stage_q.invalid;
  assign preferred_any_p3 = |stage_q.preferred;
  assign rest_any_p3      = |stage_q.rest;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      invalid_pick_p3[w]   = stage_q.invalid[w];
      preferred_pick_p3[w] = stage_q.preferred[w];
      rest_pick_p3[w]      = stage_q.rest[w];
      for (int unsigned j = 0; j < Ways; j++) begin
        if (j < w) begin
          invalid_pick_p3[w] = invalid_pick_p3[w] & !stage_q.invalid[j];
          preferred_pick_p3[w] = preferred_pick_p3[w]
              & (!stage_q.preferred[j] | !stage_q.ranks_above[pair_index(j, w)]);
          rest_pick_p3[w] = rest_pick_p3[w] &
              (!stage_q.rest[j] | !stage_q.ranks_above[pair_index(j, w)]);
        end else if (j > w) begin
          preferred_pick_p3[w] = preferred_pick_p3[w]
              & (!stage_q.preferred[j] | stage_q.ranks_above[pair_index(w, j)]);
          rest_pick_p3[w] = rest_pick_p3[w] &
              (!stage_q.rest[j] | stage_q.ranks_above[pair_index(w, j)]);
        end
      end
    end
  end

  assign pick_p3 = invalid_any_p3 ? invalid_pick_p3
      : (preferred_any_p3 ? preferred_pick_p3 : rest_pick_p3);

  always_comb begin
    pick_way_p3  = '0;
    pick_rrpv_p3 = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      pick_way_p3  = pick_way_p3 | (pick_p3[w] ? way_t'(w) : '0);
      pick_rrpv_p3 = pick_rrpv_p3 | (pick_p3[w] ? stage_q.rrpv[w] : '0);
    end
  end

  // RESULT
  // Predicted bypass needs every eligible resident below the bypass value, so a set of lines
  // overdue at -8 is refilled rather than bypassed.
  assign resident_p3 = stage_q.preferred | stage_q.rest;
  assign found_p3 = invalid_any_p3 | preferred_any_p3 | rest_any_p3;
  assign victim_valid_p3 = found_p3 & !invalid_any_p3;
  assign predicted_bypass_p3 = stage_q.may_bypass & !invalid_any_p3
      & ((resident_p3 & ~stage_q.value_above) == '0);

  always_comb begin
    victim_pipe_result_p3.found = found_p3;
    victim_pipe_result_p3.way = pick_way_p3;
    victim_pipe_result_p3.way_onehot = pick_p3;
    victim_pipe_result_p3.victim_valid = victim_valid_p3;
    victim_pipe_result_p3.bypass = stage_q.valid & (!found_p3 | predicted_bypass_p3);
    victim_pipe_result_p3.srrip_age    = (stage_q.srrip && victim_valid_p3)
        ? RrpvMax - pick_rrpv_p3 : '0;
  end

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^{
    cfg.quota_min,
    cfg.quota_max,
    cfg.part_group,
    cfg.stash_partition,
    cfg.stash_override,
    cfg.policy_mode,
    cfg.bypass_enable,
    part_flags.learned,
    pipe_part_update_p3.miss_valid,
    pipe_part_update_p3.miss_part,
    pipe_part_update_p3.leader_learned,
    pipe_part_update_p3.leader_srrip
  };

endmodule
