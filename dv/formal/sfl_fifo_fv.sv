// Formal harness of sfl_fifo: free pushes and pops within the handshake rules.
module sfl_fifo_fv #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 3,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop
);

  logic               rst_n;
  logic               start_q = 1'b1;
  logic [  WIDTH-1:0] pop_data;
  logic               full;
  logic               empty;
  logic [COUNT_W-1:0] count;

  // RESET IN THE FIRST CYCLE
  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  sfl_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .full     (full),
      .empty    (empty),
      .count    (count)
  );

  // ENVIRONMENT
  always_comb assume (!(push && full && !pop));
  always_comb assume (!(pop && empty));

endmodule
