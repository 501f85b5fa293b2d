// Word order of sfl_fifo against a shift-register model.
module sfl_fifo_order_chk #(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count
);

  typedef struct packed {logic [COUNT_W-1:0] count;} level_t;

  level_t                        level_q;
  level_t                        level_d;
  logic                          level_en;
  logic   [DEPTH-1:0][WIDTH-1:0] word_q;
  logic   [DEPTH-1:0][WIDTH-1:0] word_d;
  logic                          word_en;
  logic                          model_pop;
  logic                          model_push;

  // MODEL
  // Word 0 is the head. A push beyond the depth is left out of the model, so the sfl_fifo_chk
  // overflow assertion and the count compare below both fire on it.
  assign model_pop  = pop && level_q.count != '0;
  assign model_push = push && (32'(level_q.count) < DEPTH || model_pop);

  always_comb begin
    level_d = level_q;
    word_d  = word_q;
    if (model_pop) begin
      // the bound is zero for a one-entry FIFO
      // verilator lint_off UNSIGNED
      for (int k = 0; k < DEPTH - 1; k++) word_d[k] = word_q[k+1];
      // verilator lint_on UNSIGNED
      level_d.count = level_q.count - 1'b1;
    end
    if (model_push) begin
      word_d[level_d.count] = push_data;
      level_d.count = level_d.count + 1'b1;
    end
  end

  assign level_en = model_pop || model_push;
  assign word_en  = model_pop || model_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) level_q <= '0;
    else if (level_en) level_q <= level_d;
  end

  always_ff @(posedge clk) begin
    if (word_en) word_q <= word_d;
  end

  // ORDER AND COUNT
`ifdef SFL_FORMAL
  always_comb if (rst_n) assert (count == level_q.count);
  always_comb if (rst_n) assert (level_q.count == '0 || pop_data == word_q[0]);
`else
  assert property (@(posedge clk) disable iff (!rst_n) count == level_q.count)
  else $error("sfl_fifo: count differs from the model");

  assert property (@(posedge clk) disable iff (!rst_n) level_q.count != '0 |-> pop_data == word_q[0])
  else $error("sfl_fifo: head word lost, duplicated or out of order");
`endif

endmodule

bind sfl_fifo sfl_fifo_order_chk #(
    .DEPTH  (DEPTH),
    .WIDTH  (WIDTH),
    .COUNT_W(COUNT_W)
) u_sfl_fifo_order_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .pop_data (pop_data),
    .count    (count)
);
