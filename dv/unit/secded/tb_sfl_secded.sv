// SECDED codec test over every width the slice uses.
module tb_sfl_secded;

  localparam int unsigned CASES = 4;

  logic [CASES-1:0] done;
  int errors[CASES];
  int checks[CASES];

  tb_sfl_secded_width #(
      .DATA_W          (64),
      .EXPECTED_CHECK_W(8)
  ) u_width_64 (
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  tb_sfl_secded_width #(
      .DATA_W          (39),
      .EXPECTED_CHECK_W(7)
  ) u_width_39 (
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  tb_sfl_secded_width #(
      .DATA_W          (42),
      .EXPECTED_CHECK_W(7)
  ) u_width_42 (
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  tb_sfl_secded_width #(
      .DATA_W          (7),
      .EXPECTED_CHECK_W(5)
  ) u_width_7 (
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
      $display("PASS tb_sfl_secded: %0d checks", total_checks);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_sfl_secded: %0d errors in %0d checks", total_errors, total_checks);
    end
  end

endmodule
