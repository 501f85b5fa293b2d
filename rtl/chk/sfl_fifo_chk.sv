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
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH)
  else $error("sfl_fifo: count above depth");

  assert property (@(posedge clk) disable iff (!rst_n) full == (32'(count) == DEPTH))
  else $error("sfl_fifo: full flag disagrees with count");

  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == '0))
  else $error("sfl_fifo: empty flag disagrees with count");

  assert property (@(posedge clk) disable iff (!rst_n) (push && !pop) |=> count == $past(
      count
  ) + 1'b1)
  else $error("sfl_fifo: count missed a push");

  assert property (@(posedge clk) disable iff (!rst_n) (pop && !push) |=> count == $past(
      count
  ) - 1'b1)
  else $error("sfl_fifo: count missed a pop");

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
