// RAM wrapper test over flop and macro-sized shapes.
module tb_sfl_ram;

  localparam int unsigned CASES = 9;

  logic clk;
  logic [CASES-1:0] done;
  int errors[CASES];
  int checks[CASES];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // SINGLE PORT
  tb_sfl_ram_1p_case #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_1p_small (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  tb_sfl_ram_1p_case #(
      .DEPTH                (600),
      .WIDTH                (300),
      .EXPECTED_TILES       (6),
      .EXPECTED_NARROW_TILES(3)
  ) u_1p_tiled (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  tb_sfl_ram_1p_case #(
      .DEPTH                (64),
      .WIDTH                (576),
      .EXPECTED_TILES       (3),
      .EXPECTED_NARROW_TILES(1)
  ) u_1p_shallow (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  tb_sfl_ram_1p_case #(
      .DEPTH                (300),
      .WIDTH                (512),
      .EXPECTED_TILES       (4),
      .EXPECTED_NARROW_TILES(0)
  ) u_1p_whole_columns (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6]),
      .checks(checks[6])
  );

  tb_sfl_ram_1p_case #(
      .DEPTH                (260),
      .WIDTH                (400),
      .EXPECTED_TILES       (4),
      .EXPECTED_NARROW_TILES(0)
  ) u_1p_wide_remainder (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7]),
      .checks(checks[7])
  );

  tb_sfl_ram_1p_case #(
      .DEPTH                (512),
      .WIDTH                (40),
      .EXPECTED_TILES       (2),
      .EXPECTED_NARROW_TILES(2)
  ) u_1p_narrow_only (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8]),
      .checks(checks[8])
  );

  // ONE READ ONE WRITE
  tb_sfl_ram_1r1w_case #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_1r1w_small (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  tb_sfl_ram_1r1w_case #(
      .DEPTH         (300),
      .WIDTH         (100),
      .EXPECTED_TILES(6)
  ) u_1r1w_tiled (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  tb_sfl_ram_1r1w_case #(
      .DEPTH         (16),
      .WIDTH         (736),
      .EXPECTED_TILES(12)
  ) u_1r1w_wide (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5]),
      .checks(checks[5])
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
      $display("PASS tb_sfl_ram: %0d checks", total_checks);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_sfl_ram: %0d errors in %0d checks", total_errors, total_checks);
    end
  end

endmodule
