// Random allocation and free on one sfl_age_matrix against a timestamp model.
module tb_sfl_age_matrix_case #(
    parameter int unsigned N      = 8,
    parameter int unsigned CYCLES = 5000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic rst_n;
  logic alloc;
  logic [INDEX_W-1:0] alloc_index;
  logic [N-1:0] free;
  logic [N-1:0] request;
  logic [N-1:0] oldest;
  logic [N-1:0] valid;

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

  // Each live entry carries the cycle number of its allocation.
  longint unsigned model_stamp[N];
  logic [N-1:0] model_valid;

  function automatic logic [N-1:0] model_oldest(logic [N-1:0] requests);
    logic [N-1:0] pick;
    longint unsigned best;
    pick = '0;
    best = '1;
    for (int unsigned i = 0; i < N; i++) begin
      if (requests[i] && model_valid[i] && model_stamp[i] < best) begin
        best = model_stamp[i];
        pick = N'(1) << i;
      end
    end
    return pick;
  endfunction

  task automatic compare(input string what, input logic ok);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 10) begin
        $display("FAIL age_matrix N=%0d: %s (request %b oldest %b valid %b model %b)", N, what,
                 request, oldest, valid, model_valid);
      end
    end
  endtask

  initial begin
    int unsigned free_rate;
    logic [N-1:0] candidates;
    done = 1'b0;
    errors = 0;
    checks = 0;
    alloc = 1'b0;
    alloc_index = '0;
    free = '0;
    request = '0;
    model_valid = '0;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 300 == 0) free_rate = $urandom % 6;

      // RESET UNDER TRAFFIC
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        alloc = 1'b0;
        free = '0;
        model_valid = '0;
        @(negedge clk);
        rst_n = 1'b1;
      end

      // STIMULUS
      for (int unsigned i = 0; i < N; i++) begin
        free[i] = model_valid[i] && ($urandom % 16 < free_rate);
        request[i] = ($urandom % 2) != 0;
      end
      candidates = ~model_valid | free;
      alloc = (candidates != '0) && ($urandom % 4 != 0);
      if (alloc) begin
        do alloc_index = INDEX_W'($urandom % N); while (!candidates[alloc_index]);
      end
      #1;
      compare("valid", valid == model_valid);
      compare("oldest", oldest == model_oldest(request));

      // MODEL
      model_valid &= ~free;
      if (alloc) begin
        model_valid[alloc_index] = 1'b1;
        model_stamp[alloc_index] = 64'(cycle);
      end
    end
    @(negedge clk);
    alloc = 1'b0;
    free  = '0;
    done  = 1'b1;
  end

endmodule
