// Random traffic on one sfl_ram_1p against a reference array.
module tb_sfl_ram_1p_case #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned CYCLES = 4000,
    parameter int unsigned EXPECTED_TILES = 0,
    parameter int unsigned EXPECTED_NARROW_TILES = 0
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  sfl_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // MACRO MAPPING
`ifdef SFL_ASAP7_MACROS
  if (EXPECTED_TILES != 0) begin : g_expect_macro
    initial begin
      if (u_dut.g_macro.TILES != EXPECTED_TILES) begin
        $display("FAIL ram_1p %0dx%0d: %0d tiles, want %0d", DEPTH, WIDTH, u_dut.g_macro.TILES,
                 EXPECTED_TILES);
        errors++;
      end
      if (u_dut.g_macro.ROWS * u_dut.g_macro.NARROW != EXPECTED_NARROW_TILES) begin
        $display("FAIL ram_1p %0dx%0d: %0d narrow tiles, want %0d", DEPTH, WIDTH,
                 u_dut.g_macro.ROWS * u_dut.g_macro.NARROW, EXPECTED_NARROW_TILES);
        errors++;
      end
    end
  end
`endif

  logic [WIDTH-1:0] model_data[DEPTH];
  logic model_written[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned b = 0; b < WIDTH; b++) word[b] = 1'($urandom);
    return word;
  endfunction

  initial begin
    logic read_pending;
    logic [ADDR_W-1:0] read_addr;
    logic [WIDTH-1:0] or_of_reads;
    done = 1'b0;
    errors = 0;
    checks = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    for (int unsigned i = 0; i < DEPTH; i++) model_written[i] = 1'b0;

    // RANDOM START
    or_of_reads = '0;
    for (int unsigned i = 0; i < DEPTH && i < 64; i++) begin
      @(negedge clk);
      en   = 1'b1;
      we   = 1'b0;
      addr = ADDR_W'(i);
      @(negedge clk);
      en = 1'b0;
      or_of_reads |= rdata;
    end
    checks++;
    if (or_of_reads == '0) begin
      errors++;
      $display("FAIL ram_1p %0dx%0d: contents start at zero", DEPTH, WIDTH);
    end

    // RANDOM TRAFFIC
    read_pending = 1'b0;
    read_addr = '0;
    // Inputs change before the previous read is checked, so the read data
    // must not depend on the current address.
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      logic check_now;
      logic [ADDR_W-1:0] check_addr;
      @(negedge clk);
      check_now = read_pending && model_written[read_addr];
      check_addr = read_addr;
      en = ($urandom % 4) != 0;
      we = ($urandom % 2) != 0;
      addr = ADDR_W'($urandom % DEPTH);
      wdata = random_word();
      #1;
      if (check_now) begin
        checks++;
        if (rdata !== model_data[check_addr]) begin
          errors++;
          if (errors < 10) begin
            $display("FAIL ram_1p %0dx%0d: addr %0d read %h want %h", DEPTH, WIDTH, check_addr,
                     rdata, model_data[check_addr]);
          end
        end
      end
      read_pending = en && !we;
      read_addr = addr;
      if (en && we) begin
        model_data[addr] = wdata;
        model_written[addr] = 1'b1;
      end
    end
    @(negedge clk);
    en   = 1'b0;
    done = 1'b1;
  end

endmodule
