// Ordering assertions for sfl_age_matrix.
module sfl_age_matrix_chk #(
    parameter int unsigned N = 8,
    parameter int unsigned INDEX_W = 3
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      alloc,
    input logic [INDEX_W-1:0]        alloc_index,
    input logic [      N-1:0]        free,
    input logic [      N-1:0]        request,
    input logic [      N-1:0]        oldest,
    input logic [      N-1:0]        valid,
    input logic [      N-1:0][N-1:0] older
);

  logic order_total;

  // Every pair of live entries is ordered one way only.
  always_comb begin
    order_total = 1'b1;
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned j = 0; j < N; j++) begin
        if (i != j && valid[i] && valid[j] && older[i][j] == older[j][i]) order_total = 1'b0;
      end
    end
  end

  // ALLOCATION
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> 32'(alloc_index) < N)
  else $error("sfl_age_matrix: allocation index out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> !valid[alloc_index] || free[alloc_index])
  else $error("sfl_age_matrix: allocation of a live entry");

  assert property (@(posedge clk) disable iff (!rst_n) (free & ~valid) == '0)
  else $error("sfl_age_matrix: free of an idle entry");

  // PICK
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(oldest))
  else $error("sfl_age_matrix: oldest not one-hot");

  assert property (@(posedge clk) disable iff (!rst_n) (oldest & ~(request & valid)) == '0)
  else $error("sfl_age_matrix: oldest outside the live requests");

  assert property (@(posedge clk) disable iff (!rst_n) ((request & valid) != '0) == (oldest != '0))
  else $error("sfl_age_matrix: live request left without a pick");

  assert property (@(posedge clk) disable iff (!rst_n) order_total)
  else $error("sfl_age_matrix: age order not total");

endmodule

bind sfl_age_matrix sfl_age_matrix_chk #(
    .N      (N),
    .INDEX_W(INDEX_W)
) u_sfl_age_matrix_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc      (alloc),
    .alloc_index(alloc_index),
    .free       (free),
    .request    (request),
    .oldest     (oldest),
    .valid      (valid),
    .older      (state_q.older)
);
