// Round-robin arbiter test over several widths.
module tb_sfl_rr_arb;

  localparam int unsigned CASES = 4;

  logic clk;
  logic [CASES-1:0] done;
  int errors[CASES];
  int checks[CASES];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_sfl_rr_arb_case #(
      .N(1)
  ) u_case_1 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  tb_sfl_rr_arb_case #(
      .N(3)
  ) u_case_3 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  tb_sfl_rr_arb_case #(
      .N(4)
  ) u_case_4 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  tb_sfl_rr_arb_case #(
      .N(16)
  ) u_case_16 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  initial begin
    int total_errors;
    int total_checks;
    wait (done == '1);
    total_errors = 0;
    total_checks = 0;
    for (int i = 0; i < CASES; i++) begin
      total_errors += errors[i];
      total_checks += checks[i];
    end
    if (total_errors == 0 && total_checks > 0) begin
      $display("PASS tb_sfl_rr_arb: %0d checks", total_checks);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_sfl_rr_arb: %0d errors in %0d checks", total_errors, total_checks);
    end
  end

endmodule
