// Cover points of the victim ranking and the bypass decision.
module sfl_victim_sel_cov
  import sfl_pkg::*;
(
    // cover points watch whole port structs and read only some fields
    // verilator lint_off UNUSEDSIGNAL
    input logic           clk,
    input logic           rst_n,
    input logic           pipe_stall,
    input victim_req_t    pipe_victim_req_p2,
    input victim_result_t victim_pipe_result_p3
    // verilator lint_on UNUSEDSIGNAL
);

  typedef struct packed {
    logic        valid;
    victim_req_t req;
  } shadow_t;

  shadow_t   shadow_q;
  shadow_t   shadow_d;
  logic      shadow_en;

  way_mask_t candidate_p3;
  way_mask_t neg8_p3;
  etr_t      victim_etr_p3;
  logic      sign_tie_p3;
  logic      learned_pick_p3;

  // P2 REQUEST HELD INTO P3
  assign shadow_en = !pipe_stall;

  always_comb begin
    shadow_d.valid = pipe_victim_req_p2.valid;
    shadow_d.req   = pipe_victim_req_p2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
    end else if (shadow_en) begin
      shadow_q <= shadow_d;
    end
  end

  // CANDIDATES AND TIES
  always_comb begin
    sign_tie_p3 = 1'b0;
    for (int unsigned w = 0; w < Ways; w++) begin
      candidate_p3[w] = shadow_q.req.way_valid[w] && !shadow_q.req.excluded[w];
      neg8_p3[w] = candidate_p3[w] && shadow_q.req.repl[w].etr == etr_t'(-8);
    end
    victim_etr_p3 = shadow_q.req.repl[victim_pipe_result_p3.way].etr;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (candidate_p3[w] && victim_etr_p3 < 0 && victim_etr_p3 != etr_t'(-8)
          && shadow_q.req.repl[w].etr == -victim_etr_p3) begin
        sign_tie_p3 = 1'b1;
      end
    end
  end

  assign learned_pick_p3 = shadow_q.valid && shadow_q.req.learned && victim_pipe_result_p3.found
      && victim_pipe_result_p3.victim_valid && !victim_pipe_result_p3.bypass;

  // COVER POINTS
  cov_victim_etr_neg8_tie :
  cover property (@(posedge clk) disable iff (!rst_n)
                  learned_pick_p3 && victim_etr_p3 == etr_t'(-8) && $countones(
      neg8_p3
  ) >= 2);

  cov_victim_etr_sign_tie :
  cover property (@(posedge clk) disable iff (!rst_n) learned_pick_p3 && sign_tie_p3);

  cov_victim_srrip_age3 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  shadow_q.valid && !shadow_q.req.learned && victim_pipe_result_p3.victim_valid
                  && victim_pipe_result_p3.srrip_age == rrpv_t'(3));

  cov_victim_bypass :
  cover property (@(posedge clk) disable iff (!rst_n)
                  shadow_q.valid && victim_pipe_result_p3.found && victim_pipe_result_p3.bypass);

  cov_victim_none_eligible :
  cover property (@(posedge clk) disable iff (!rst_n)
                  shadow_q.valid && !victim_pipe_result_p3.found);

  cov_victim_invalid_way :
  cover property (@(posedge clk) disable iff (!rst_n)
                  shadow_q.valid && victim_pipe_result_p3.found
                  && !victim_pipe_result_p3.victim_valid && candidate_p3 != '0);

endmodule

bind sfl_victim_sel sfl_victim_sel_cov u_sfl_victim_sel_cov (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pipe_stall           (pipe_stall),
    .pipe_victim_req_p2   (pipe_victim_req_p2),
    .victim_pipe_result_p3(victim_pipe_result_p3)
);
