// Credit conservation of sfl_credit_return against a count of the credits the mesh has spent.
module sfl_credit_return_chk #(
    parameter int unsigned CREDITS = 32,
    parameter int unsigned COUNT_W = 6,
    parameter int unsigned FREE_W  = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               init_done,
    input logic [ FREE_W-1:0] free_count,
    input logic               spend,
    input logic               spend_valid,
    input logic               credit_pulse,
    input logic [COUNT_W-1:0] pending,
    input logic [COUNT_W-1:0] held
);

  localparam int unsigned SumBits = COUNT_W + 2;

  typedef struct packed {logic [COUNT_W:0] spent;} use_t;

  use_t               use_q;
  use_t               use_d;
  logic               use_en;
  logic               spend_taken;
  logic [SumBits-1:0] total;

  // CREDITS IN THE MESH'S HANDS
  // Spent and not yet freed: an entry is in use, or a dropped flit waits for its credit.
  assign spend_taken = spend && spend_valid;
  assign use_d.spent = use_q.spent + (COUNT_W + 1)'(spend_taken) - (COUNT_W + 1)'(free_count);
  assign use_en = spend_taken || free_count != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) use_q <= '0;
    else if (use_en) use_q <= use_d;
  end

  assign total = SumBits'(pending) + SumBits'(held) + SumBits'(credit_pulse) + SumBits'(use_q.spent);

`ifdef SFL_FORMAL
  always_comb if (rst_n) assert (32'(total) == CREDITS);
  always_comb if (rst_n) assert (init_done || !credit_pulse);
`else
  assert property (@(posedge clk) disable iff (!rst_n) 32'(total) == CREDITS)
  else $error("sfl_credit_return: credits created or lost");

  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !credit_pulse)
  else $error("sfl_credit_return: credit returned before initialization ended");
`endif

endmodule

bind sfl_credit_return sfl_credit_return_chk #(
    .CREDITS(CREDITS),
    .COUNT_W(COUNT_W),
    .FREE_W (FREE_W)
) u_sfl_credit_return_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .init_done   (init_done),
    .free_count  (free_count),
    .spend       (spend),
    .spend_valid (spend_valid),
    .credit_pulse(credit_pulse),
    .pending     (state_q.pending),
    .held        (state_q.held)
);
