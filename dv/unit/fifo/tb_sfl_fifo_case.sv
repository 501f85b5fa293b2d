// Random push and pop on one sfl_fifo against a queue model.
module tb_sfl_fifo_case #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned CYCLES = 5000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic rst_n;
  logic push;
  logic [WIDTH-1:0] push_data;
  logic pop;
  logic [WIDTH-1:0] pop_data;
  logic full;
  logic empty;
  logic [COUNT_W-1:0] count;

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

  logic [WIDTH-1:0] model[$];

  task automatic compare(input string what, input logic ok);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 10) begin
        $display("FAIL fifo %0dx%0d: %s (model size %0d, count %0d)", DEPTH, WIDTH, what,
                 model.size(), count);
      end
    end
  endtask

  initial begin
    int unsigned push_rate;
    int unsigned pop_rate;
    done = 1'b0;
    errors = 0;
    checks = 0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // PHASES
      if (cycle % 500 == 0) begin
        push_rate = 1 + $urandom % 9;
        pop_rate  = 1 + $urandom % 9;
      end

      // RESET UNDER TRAFFIC
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        push  = 1'b0;
        pop   = 1'b0;
        model.delete();
        @(negedge clk);
        rst_n = 1'b1;
      end

      // FLAGS
      compare("count", 32'(count) == model.size());
      compare("full", full == (model.size() == DEPTH));
      compare("empty", empty == (model.size() == 0));

      // STIMULUS
      pop  = (model.size() != 0) && ($urandom % 10 < pop_rate);
      push = ((model.size() < DEPTH) || pop) && ($urandom % 10 < push_rate);
      for (int unsigned b = 0; b < WIDTH; b++) push_data[b] = 1'($urandom);
      #1;
      if (pop) compare("pop data", pop_data == model[0]);

      // MODEL
      if (pop) void'(model.pop_front());
      if (push) model.push_back(push_data);
    end
    @(negedge clk);
    push = 1'b0;
    pop  = 1'b0;
    done = 1'b1;
  end

endmodule
