// Random traffic on one sfl_ram_1r1w against a reference array.
module tb_sfl_ram_1r1w_case #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 46,
    parameter int unsigned CYCLES = 4000,
    parameter int unsigned EXPECTED_TILES = 0
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_mask;
  logic [WIDTH-1:0] wr_data;

  sfl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_mask(wr_mask),
      .wr_data(wr_data)
  );

  // MACRO MAPPING
`ifdef SFL_ASAP7_MACROS
  if (EXPECTED_TILES != 0) begin : g_expect_macro
    initial begin
      if (u_dut.g_macro.ROWS * u_dut.g_macro.COLUMNS != EXPECTED_TILES) begin
        $display("FAIL ram_1r1w %0dx%0d: %0d tiles, want %0d", DEPTH, WIDTH,
                 u_dut.g_macro.ROWS * u_dut.g_macro.COLUMNS, EXPECTED_TILES);
        errors++;
      end
    end
  end
`endif

  // Bits never written are unknown to the model and are not compared.
  logic [WIDTH-1:0] model_data [DEPTH];
  logic [WIDTH-1:0] model_known[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned b = 0; b < WIDTH; b++) word[b] = 1'($urandom);
    return word;
  endfunction

  initial begin
    logic read_pending;
    logic [WIDTH-1:0] read_expected;
    logic [WIDTH-1:0] read_known;
    logic [WIDTH-1:0] or_of_reads;
    int unsigned collisions;
    done = 1'b0;
    errors = 0;
    checks = 0;
    collisions = 0;
    rd_en = 1'b0;
    rd_addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_mask = '0;
    wr_data = '0;
    for (int unsigned i = 0; i < DEPTH; i++) model_known[i] = '0;

    // RANDOM START
    or_of_reads = '0;
    for (int unsigned i = 0; i < DEPTH && i < 64; i++) begin
      @(negedge clk);
      rd_en   = 1'b1;
      rd_addr = ADDR_W'(i);
      @(negedge clk);
      rd_en = 1'b0;
      or_of_reads |= rd_data;
    end
    checks++;
    if (or_of_reads == '0) begin
      errors++;
      $display("FAIL ram_1r1w %0dx%0d: contents start at zero", DEPTH, WIDTH);
    end

    // RANDOM TRAFFIC
    read_pending = 1'b0;
    read_expected = '0;
    read_known = '0;
    // Inputs change before the previous read is checked, so the read data
    // must not depend on the current address.
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      logic check_now;
      logic [WIDTH-1:0] check_expected;
      logic [WIDTH-1:0] check_known;
      @(negedge clk);
      check_now = read_pending;
      check_expected = read_expected;
      check_known = read_known;
      rd_en = ($urandom % 4) != 0;
      rd_addr = ADDR_W'($urandom % DEPTH);
      wr_en = ($urandom % 2) != 0;
      wr_addr = ($urandom % 4 == 0) ? rd_addr : ADDR_W'($urandom % DEPTH);
      wr_mask = ($urandom % 2 == 0) ? '1 : random_word();
      wr_data = random_word();
      if (rd_en && wr_en && rd_addr == wr_addr) collisions++;
      #1;
      if (check_now) begin
        checks++;
        if (((rd_data ^ check_expected) & check_known) != '0) begin
          errors++;
          if (errors < 10) begin
            $display("FAIL ram_1r1w %0dx%0d: read %h want %h known %h", DEPTH, WIDTH, rd_data,
                     check_expected, check_known);
          end
        end
      end

      // A same-cycle write is not visible to the read.
      read_pending = rd_en;
      read_expected = model_data[rd_addr];
      read_known = model_known[rd_addr];
      if (wr_en) begin
        model_data[wr_addr] = (model_data[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        model_known[wr_addr] |= wr_mask;
      end
    end
    @(negedge clk);
    rd_en = 1'b0;
    wr_en = 1'b0;
    checks++;
    if (collisions == 0) begin
      errors++;
      $display("FAIL ram_1r1w %0dx%0d: no read-during-write collision was driven", DEPTH, WIDTH);
    end
    done = 1'b1;
  end

endmodule
