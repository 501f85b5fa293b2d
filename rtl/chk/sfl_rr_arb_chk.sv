// Grant assertions for sfl_rr_arb.
module sfl_rr_arb_chk #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         update,
    input logic [N-1:0] grant
);

  // GRANT SHAPE
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("sfl_rr_arb: grant not one-hot");

  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("sfl_rr_arb: grant without request");

  assert property (@(posedge clk) disable iff (!rst_n) (request != '0) == (grant != '0))
  else $error("sfl_rr_arb: request left without grant");

  // FAIRNESS
  // A requester granted and updated is not granted again next cycle while
  // another requester is waiting.
  for (genvar i = 0; i < N; i++) begin : g_fair
    assert property (@(posedge clk) disable iff (!rst_n)
        (update && grant[i]) ##1 ((request & ~(N'(1) << i)) != '0) |-> !grant[i])
    else $error("sfl_rr_arb: requester %0d granted twice in a row", i);
  end

endmodule

bind sfl_rr_arb sfl_rr_arb_chk #(
    .N(N)
) u_sfl_rr_arb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .update (update),
    .grant  (grant)
);
