// Included by the reset testbench that gls_prep.py writes for each unit netlist

  // The clock stays low for the first 20 ns, so the first check sees what the
  // asynchronous reset alone makes of an unknown start.
  initial begin
    clk = 1'b0;
    #20;
    forever #5 clk = ~clk;
  end

  // CHECKS
  // Every listed field must be known at every check, and at its reset value
  // from the first check to the first falling edge after the release.
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned checks = 0;
  logic checking = 1'b0;
  logic at_reset_value = 1'b1;

  task automatic check(input string name, input logic [1023:0] seen, input logic [1023:0] expected,
                       input int unsigned width);
    logic [1023:0] mask;
    mask = (1024'b1 << width) - 1;
    checks++;
    if ($isunknown(seen & mask) || (at_reset_value && ((seen ^ expected) & mask) != '0)) begin
      errors++;
      if (errors <= 20)
        $display("ERROR cycle %0d: %s is %0h, expected %0h", cycle, name, seen[63:0] & mask[63:0],
                 expected[63:0] & mask[63:0]);
    end
  endtask

  always @(negedge clk) begin
    cycle++;
    if (checking) check_all();
  end

  // SEQUENCE
  // rst_n is low from time zero, so no flop is clocked before the reset
  // reaches it.
  initial begin
    rst_n = 1'b0;
    #15 check_all();
    checking = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    #1 at_reset_value = 1'b0;
    repeat (RunCycles) @(posedge clk);
    @(negedge clk);
    $display("gls reset %0s: %0d checks of %0d control fields (%0d bits) in %0d cycles", Unit,
             checks, Fields, Bits, cycle);
    if (errors == 0 && checks > 0) $display("PASS gls_reset_%0s", Unit);
    else $display("FAIL gls_reset_%0s (%0d errors)", Unit, errors);
    $finish;
  end
