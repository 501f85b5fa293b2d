// Protocol and occupancy assertions for sfl_fifo.
module sfl_fifo_chk #(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic               full,
    input logic               empty,
    input logic [COUNT_W-1:0] count
);

  // HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full && !pop))
  else $error("sfl_fifo: push while full");

  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
  else $error("sfl_fifo: pop while empty");

  // OCCUPANCY
  // The level is kept here from the pushes and pops alone, so the flags and the count are
  // checked against a count of the checker's own.
  logic [COUNT_W-1:0] level_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) level_q <= '0;
    else level_q <= level_q + COUNT_W'(push) - COUNT_W'(pop);
  end

  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH)
  else $error("sfl_fifo: count above depth");

  assert property (@(posedge clk) disable iff (!rst_n) count == level_q)
  else $error("sfl_fifo: count differs from the pushes less the pops");

  assert property (@(posedge clk) disable iff (!rst_n) full == (32'(level_q) == DEPTH))
  else $error("sfl_fifo: full flag disagrees with the pushes and pops");

  assert property (@(posedge clk) disable iff (!rst_n) empty == (level_q == '0))
  else $error("sfl_fifo: empty flag disagrees with the pushes and pops");

endmodule

bind sfl_fifo sfl_fifo_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_sfl_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .full (full),
    .empty(empty),
    .count(count)
);
