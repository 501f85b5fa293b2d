// Oldest pick of sfl_age_matrix against a rank model of arrival order.
module sfl_age_matrix_rank_chk #(
    parameter int unsigned N       = 8,
    parameter int unsigned INDEX_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               alloc,
    input logic [INDEX_W-1:0] alloc_index,
    input logic [      N-1:0] free,
    input logic [      N-1:0] request,
    input logic [      N-1:0] oldest
);

  typedef logic [INDEX_W:0] rank_t;

  typedef struct packed {
    logic [N-1:0]  live;
    rank_t [N-1:0] rank;  // live entries that arrived earlier
  } order_t;

  order_t         order_q;
  order_t         order_d;
  logic           order_en;
  logic   [N-1:0] stay;
  logic   [N-1:0] alloc_onehot;
  logic   [N-1:0] too_young;

  // RANK MODEL
  always_comb begin
    alloc_onehot = '0;
    alloc_onehot[alloc_index] = alloc;
    stay = order_q.live & ~free;
  end

  always_comb begin
    rank_t survivors;
    order_d   = order_q;
    survivors = '0;
    for (int i = 0; i < N; i++) begin
      if (stay[i]) begin
        survivors += 1'b1;
        for (int j = 0; j < N; j++) begin
          if (order_q.live[j] && free[j] && order_q.rank[j] < order_q.rank[i]) begin
            order_d.rank[i] -= 1'b1;
          end
        end
      end
    end
    order_d.live = stay | alloc_onehot;
    if (alloc) order_d.rank[alloc_index] = survivors - rank_t'(stay[alloc_index]);
  end

  assign order_en = alloc || free != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) order_q <= '0;
    else if (order_en) order_q <= order_d;
  end

  // A pick is too young when a live request arrived before it.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      too_young[i] = 1'b0;
      for (int j = 0; j < N; j++) begin
        if (request[j] && order_q.live[j] && order_q.rank[j] < order_q.rank[i]) too_young[i] = 1'b1;
      end
    end
  end

`ifdef SFL_FORMAL
  always_comb if (rst_n) assert ((oldest & too_young) == '0);
  always_comb if (rst_n) assert ((oldest & ~(request & order_q.live)) == '0);
  always_comb if (rst_n) assert (((request & order_q.live) == '0) || (oldest != '0));
`else
  assert property (@(posedge clk) disable iff (!rst_n) (oldest & too_young) == '0)
  else $error("sfl_age_matrix: pick passed over an older request");

  assert property (@(posedge clk) disable iff (!rst_n) (oldest & ~(request & order_q.live)) == '0)
  else $error("sfl_age_matrix: pick of an entry that is not a live request");

  assert property (@(posedge clk) disable iff (!rst_n)
      (request & order_q.live) != '0 |-> oldest != '0)
  else $error("sfl_age_matrix: live request left without a pick");
`endif

endmodule

bind sfl_age_matrix sfl_age_matrix_rank_chk #(
    .N      (N),
    .INDEX_W(INDEX_W)
) u_sfl_age_matrix_rank_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc      (alloc),
    .alloc_index(alloc_index),
    .free       (free),
    .request    (request),
    .oldest     (oldest)
);
