// Shadow population count of a bit vector, kept as a heap of counters that move with the bits.
module sfl_count_tree #(
    parameter  int unsigned N         = 64,            // leaves, a power of two
    parameter  bit          RESET_SET = 1'b1,          // every leaf is set after reset
    localparam int unsigned COUNT_W   = $clog2(N + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] leaves,
    input  logic [      N-1:0] rise,     // leaf set in the next cycle
    input  logic [      N-1:0] fall,     // leaf cleared in the next cycle
    output logic [COUNT_W-1:0] count,    // root counter
    output logic [COUNT_W-1:0] sum,      // set leaves, summed in the same tree
    output logic               nodes_ok
);

  typedef logic [COUNT_W-1:0] count_t;

  // HEAP
  // Node n sits over nodes 2n and 2n+1, and leaf i is node N+i. A counter equals the sum of its
  // two children and never exceeds its leaf count, a rule that each step keeps one node at a time.
  logic   [2*N-1:1] node_rise;
  logic   [2*N-1:1] node_fall;
  count_t [2*N-1:1] node_value;
  count_t [2*N-1:1] node_sum;
  count_t [  N-1:1] node_q;
  logic   [  N-1:1] node_ok;

  for (genvar i = 0; i < N; i++) begin : g_leaf
    assign node_rise[N+i]  = rise[i];
    assign node_fall[N+i]  = fall[i];
    assign node_value[N+i] = count_t'(leaves[i]);
    assign node_sum[N+i]   = count_t'(leaves[i]);
  end

  for (genvar n = N - 1; n >= 1; n--) begin : g_node
    localparam int unsigned Level = $clog2(n + 1) - 1;
    localparam count_t Size = count_t'(N >> Level);

    assign node_rise[n] = node_rise[2*n] || node_rise[2*n+1];
    assign node_fall[n] = node_fall[2*n] || node_fall[2*n+1];
    assign node_value[n] = node_q[n];
    assign node_sum[n] = node_sum[2*n] + node_sum[2*n+1];
    assign node_ok[n] = node_q[n] == node_value[2*n] + node_value[2*n+1] && node_q[n] <= Size;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) node_q[n] <= RESET_SET ? Size : '0;
      else if (node_rise[n] || node_fall[n])
        node_q[n] <= node_q[n] + count_t'(node_rise[n]) - count_t'(node_fall[n]);
    end
  end

  assign count    = node_q[1];
  assign sum      = node_sum[1];
  assign nodes_ok = node_ok == '1;

endmodule
