// Replacement-state row update for one committed access.
module sfl_repl_update
  import sfl_pkg::*;
  import sfl_tag_pipe_pkg::*;
(
    input  repl_row_t      repl_old_p3,
    input  way_mask_t      way_valid_p3,  // valid after ECC, before this access
    input  repl_op_t       repl_op_p3,
    input  pred_row_data_t pred_row_p3,
    output repl_row_t      repl_new_p3
);

  localparam rrpv_t RrpvInsert = rrpv_t'(2);
  localparam rrpv_t RrpvHit = rrpv_t'(0);
  localparam rrpv_t RrpvInit = rrpv_t'(3);
  localparam etr_t EtrFloor = etr_t'(-8);

  // SRRIP aging saturates at the distant value
  function automatic rrpv_t rrpv_age(rrpv_t rrpv, rrpv_t age);
    logic [RrpvBits:0] sum;
    sum = {1'b0, rrpv} + {1'b0, age};
    return sum[RrpvBits] ? '1 : sum[RrpvBits-1:0];
  endfunction

  logic access;
  logic age_etr;
  etr_t etr_hit;
  etr_t etr_insert;

  assign access = repl_op_p3.valid && !repl_op_p3.init && (repl_op_p3.kind != REPL_NONE);
  assign age_etr = access && (repl_old_p3.access_count == '1);
  assign etr_hit = reuse_to_etr(pred_row_p3.hit_reuse);
  assign etr_insert = reuse_to_etr(pred_row_p3.miss_reuse);

  always_comb begin
    repl_new_p3 = repl_old_p3;

    if (repl_op_p3.valid && repl_op_p3.init) begin
      repl_new_p3.access_count = '0;
      for (int w = 0; w < Ways; w++) begin
        repl_new_p3.way[w].etr  = '0;
        repl_new_p3.way[w].rrpv = RrpvInit;
      end
    end else if (access) begin
      repl_new_p3.access_count = repl_old_p3.access_count + 1'b1;

      for (int w = 0; w < Ways; w++) begin
        // AGING OF VALID LINES
        if (way_valid_p3[w] && age_etr && repl_old_p3.way[w].etr != EtrFloor) begin
          repl_new_p3.way[w].etr = repl_old_p3.way[w].etr - etr_t'(1);
        end
        if (way_valid_p3[w] && repl_op_p3.kind == REPL_INSTALL) begin
          repl_new_p3.way[w].rrpv = rrpv_age(repl_old_p3.way[w].rrpv, repl_op_p3.srrip_age);
        end

        // ACCESSED LINE
        if (repl_op_p3.way_onehot[w] && repl_op_p3.kind == REPL_HIT) begin
          repl_new_p3.way[w].rrpv = RrpvHit;
          repl_new_p3.way[w].etr  = etr_hit;
        end else if (repl_op_p3.way_onehot[w] && repl_op_p3.kind == REPL_INSTALL) begin
          repl_new_p3.way[w].rrpv = RrpvInsert;
          repl_new_p3.way[w].etr  = etr_insert;
        end
      end
    end
  end

endmodule
