// Formal harness of sfl_age_matrix: allocations of free entries, frees of live entries.
module sfl_age_matrix_fv #(
    parameter  int unsigned N       = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic               clk,
    input logic               alloc,
    input logic [INDEX_W-1:0] alloc_index,
    input logic [      N-1:0] free,
    input logic [      N-1:0] request
);

  logic         rst_n;
  logic         start_q = 1'b1;
  logic [N-1:0] oldest;
  logic [N-1:0] valid;

  // RESET IN THE FIRST CYCLE
  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  sfl_age_matrix #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc      (alloc),
      .alloc_index(alloc_index),
      .free       (free),
      .request    (request),
      .oldest     (oldest),
      .valid      (valid)
  );

  // ENVIRONMENT
  always_comb assume (!alloc || 32'(alloc_index) < N);
  always_comb assume (!alloc || !valid[alloc_index] || free[alloc_index]);
  always_comb assume ((free & ~valid) == '0);

endmodule
