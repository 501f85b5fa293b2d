// Random requests on one sfl_rr_arb against a pointer-search model.
module tb_sfl_rr_arb_case #(
    parameter int unsigned N      = 4,
    parameter int unsigned CYCLES = 5000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  logic rst_n;
  logic [N-1:0] request;
  logic update;
  logic [N-1:0] grant;

  sfl_rr_arb #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .update (update),
      .grant  (grant)
  );

  // Search from the requester after the last one granted.
  function automatic logic [N-1:0] model_grant(logic [N-1:0] requests, int unsigned last);
    for (int unsigned step = 1; step <= N; step++) begin
      int unsigned candidate;
      candidate = (last + step) % N;
      if (requests[candidate]) return N'(1) << candidate;
    end
    return '0;
  endfunction

  initial begin
    int unsigned last;
    int unsigned density;
    logic [N-1:0] expected;
    done = 1'b0;
    errors = 0;
    checks = 0;
    request = '0;
    update = 1'b0;
    last = N - 1;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 250 == 0) density = 1 + $urandom % 9;

      // RESET UNDER TRAFFIC
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        last  = N - 1;
        @(negedge clk);
        rst_n = 1'b1;
      end

      for (int unsigned i = 0; i < N; i++) request[i] = ($urandom % 10) < density;
      update = ($urandom % 4) != 0;
      #1;
      expected = model_grant(request, last);
      checks++;
      if (grant !== expected) begin
        errors++;
        if (errors < 10) begin
          $display("FAIL rr_arb N=%0d: request %b last %0d grant %b want %b", N, request, last,
                   grant, expected);
        end
      end
      if (update && expected != '0) last = $clog2(expected);
    end
    @(negedge clk);
    request = '0;
    done = 1'b1;
  end

endmodule
