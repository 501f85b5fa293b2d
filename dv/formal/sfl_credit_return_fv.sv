// Formal harness of sfl_credit_return: the mesh spends at will, entries free only spent credits.
module sfl_credit_return_fv #(
    parameter  int unsigned CREDITS = 4,
    parameter  int unsigned FREES   = 1,
    localparam int unsigned FREE_W  = $clog2(FREES + 1),
    localparam int unsigned COUNT_W = $clog2(CREDITS + 1)
) (
    input logic              clk,
    input logic              init_done,
    input logic              spend,
    input logic [FREE_W-1:0] free_count
);

  logic             rst_n;
  logic             start_q = 1'b1;
  logic             spend_valid;
  logic             credit_pulse;
  logic             init_q;
  logic [COUNT_W:0] spent_q;

  // RESET IN THE FIRST CYCLE
  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  sfl_credit_return #(
      .CREDITS(CREDITS),
      .FREES  (FREES)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done),
      .free_count  (free_count),
      .spend       (spend),
      .spend_valid (spend_valid),
      .credit_pulse(credit_pulse)
  );

  // ENVIRONMENT
  // Initialization ends once, and a free gives back a credit spent earlier or in this cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q  <= 1'b0;
      spent_q <= '0;
    end else begin
      init_q  <= init_done;
      spent_q <= spent_q + (COUNT_W + 1)'(spend && spend_valid) - (COUNT_W + 1)'(free_count);
    end
  end

  always_comb assume (!init_q || init_done);
  always_comb assume (32'(free_count) <= FREES);
  always_comb assume ((COUNT_W + 1)'(free_count) <= spent_q + (COUNT_W + 1)'(spend && spend_valid));

endmodule
