// Victim choice: eligibility, one order over the ways and a one-hot pick in P2, registered for P3.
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
    logic             found;
    logic             victim_valid;
    logic             bypass;
    way_mask_t        eligible;
    logic [Pairs-1:0] ahead;         // per pair i < j: way i is taken ahead of way j
    rrpv_t [Ways-1:0] age;           // SRRIP aging if the way is taken
  } order_t;

  // Position of the pair (low, high), low < high, in the upper triangle of the order matrix.
  function automatic int unsigned pair_index(int unsigned low, int unsigned high);
    int unsigned base;
    base = 0;
    for (int unsigned row = 0; row < low; row++) base += Ways - 1 - row;
    return base + high - low - 1;
  endfunction

  victim_req_t                req_p2;
  quota_step_t                requester_step_p2;
  quota_step_t                owner_step_p2         [Ways];
  logic                       requester_full_p2;
  way_mask_t                  requester_mask_p2;
  way_mask_t                  owner_in_mask_p2;
  way_mask_t                  owner_over_max_p2;
  way_mask_t                  owner_at_min_p2;
  way_mask_t                  owner_is_requester_p2;
  way_mask_t                  protected_p2;
  way_mask_t                  open_p2;
  way_mask_t                  eligible_p2;
  way_mask_t                  invalid_p2;
  way_mask_t                  preferred_p2;
  way_mask_t                  rest_p2;
  way_mask_t                  resident_p2;
  logic                       invalid_any_p2;
  logic                       found_p2;
  logic                       predicted_bypass_p2;
  etr_magnitude_t             etr_magnitude_p2      [Ways];
  rank_key_t                  rank_key_p2           [Ways];
  logic           [Pairs-1:0] ranks_above_p2;

  // P3 REGISTER
  typedef struct packed {
    logic             found;
    logic             victim_valid;
    logic             bypass;
    way_mask_t        pick;
    rrpv_t [Ways-1:0] age;
  } result_stage_t;

  order_t        order_p2;
  way_mask_t     pick_p2;

  result_stage_t result_d;
  result_stage_t result_q;
  logic          result_en;
  way_t          pick_way_p3;
  rrpv_t         pick_age_p3;

  assign req_p2 = pipe_victim_req_p2;

  // STEP OF THE P3 UPDATE PER PARTITION
  // The quota flags must include the change the P3 operation commits in this cycle, so two
  // back-to-back misses cannot both take the last line above a minimum. The partition controller
  // sends its compares for every step from registers, and each owner's step is decoded here from
  // the update. The path from the P3 decision thus runs into the result register alone, and not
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

  // CLASSES
  // Invalid ways go first, then lines outside their owner's mask or quota, then the rest.
  assign invalid_p2 = eligible_p2 & ~req_p2.way_valid;
  assign preferred_p2 = eligible_p2 & req_p2.way_valid & (~owner_in_mask_p2 | owner_over_max_p2);
  assign rest_p2 = eligible_p2 & req_p2.way_valid & owner_in_mask_p2 & ~owner_over_max_p2;
  assign resident_p2 = preferred_p2 | rest_p2;

  // RANK KEYS
  // SRRIP ranks by RRPV alone. Learned ranks by |ETR| and then a negative sign, so -8 is on top.
  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      etr_magnitude_p2[w] = req_p2.repl[w].etr[EtrBits-1] ? etr_magnitude_t'(-req_p2.repl[w].etr)
          : etr_magnitude_t'(req_p2.repl[w].etr);
      rank_key_p2[w] = req_p2.learned ? {etr_magnitude_p2[w], req_p2.repl[w].etr[EtrBits-1]}
          : rank_key_t'(req_p2.repl[w].rrpv);
    end
    for (int unsigned i = 0; i < Ways; i++) begin
      for (int unsigned j = i + 1; j < Ways; j++) begin
        ranks_above_p2[pair_index(i, j)] = rank_key_p2[i] >= rank_key_p2[j];
      end
    end
  end

  // RESULT FLAGS
  // Predicted bypass needs every eligible resident below the bypass value, so a set of lines
  // overdue at -8 is refilled rather than bypassed.
  always_comb begin
    invalid_any_p2 = |invalid_p2;
    found_p2 = |eligible_p2;
    predicted_bypass_p2 = req_p2.may_bypass && !invalid_any_p2;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (resident_p2[w] && !(req_p2.bypass_value > etr_magnitude_p2[w])) begin
        predicted_bypass_p2 = 1'b0;
      end
    end
  end

  // ORDER
  // The classes and ranks are folded here into one order over all 16 ways: class first, then
  // rank, then the lower way. Ineligible ways come last, so the pick only looks for the way
  // that comes before every other.
  always_comb begin
    order_p2.found        = found_p2;
    order_p2.victim_valid = found_p2 && !invalid_any_p2;
    order_p2.bypass       = req_p2.valid && (!found_p2 || predicted_bypass_p2);
    order_p2.eligible     = eligible_p2;
    for (int unsigned i = 0; i < Ways; i++) begin
      for (int unsigned j = i + 1; j < Ways; j++) begin
        if (invalid_p2[i] || invalid_p2[j]) begin
          order_p2.ahead[pair_index(i, j)] = invalid_p2[i];
        end else if (preferred_p2[i] || preferred_p2[j]) begin
          order_p2.ahead[pair_index(i, j)] = !preferred_p2[j] ||
              (preferred_p2[i] && ranks_above_p2[pair_index(i, j)]);
        end else if (rest_p2[i] || rest_p2[j]) begin
          order_p2.ahead[pair_index(i, j)] = !rest_p2[j] ||
              (rest_p2[i] && ranks_above_p2[pair_index(i, j)]);
        end else begin
          order_p2.ahead[pair_index(i, j)] = 1'b1;
        end
      end
      // an invalid way and every way outside SRRIP age nothing
      order_p2.age[i] = (!req_p2.learned && req_p2.way_valid[i]) ? RrpvMax - req_p2.repl[i].rrpv
          : '0;
    end
  end

  // PICK
  // The victim is the eligible way that comes before every other way.
  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      pick_p2[w] = order_p2.eligible[w];
      for (int unsigned j = 0; j < Ways; j++) begin
        if (j < w) pick_p2[w] = pick_p2[w] & !order_p2.ahead[pair_index(j, w)];
        else if (j > w) pick_p2[w] = pick_p2[w] & order_p2.ahead[pair_index(w, j)];
      end
    end
  end

  // STAGE P2 TO P3
  // The one-hot pick and the flags leave from this register, so the tag pipeline's commit
  // starts from a flop. The way index and the SRRIP aging are read later in P3, so they are
  // formed after the register to keep them off the path from the quota flags.
  always_comb begin
    result_d.found        = order_p2.found;
    result_d.victim_valid = order_p2.victim_valid;
    result_d.bypass       = order_p2.bypass;
    result_d.pick         = pick_p2;
    result_d.age          = order_p2.age;
  end

  assign result_en = !pipe_stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) result_q <= '0;
    else if (result_en) result_q <= result_d;
  end

  // WAY AND AGE OF THE PICK
  always_comb begin
    pick_way_p3 = '0;
    pick_age_p3 = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      pick_way_p3 = pick_way_p3 | (result_q.pick[w] ? way_t'(w) : '0);
      pick_age_p3 = pick_age_p3 | (result_q.pick[w] ? result_q.age[w] : '0);
    end
  end

  // RESULT
  always_comb begin
    victim_pipe_result_p3.found        = result_q.found;
    victim_pipe_result_p3.way          = pick_way_p3;
    victim_pipe_result_p3.way_onehot   = result_q.pick;
    victim_pipe_result_p3.victim_valid = result_q.victim_valid;
    victim_pipe_result_p3.bypass       = result_q.bypass;
    victim_pipe_result_p3.srrip_age    = pick_age_p3;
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
