// Single-port RAM wrapper with a one-cycle synchronous read.
module sfl_ram_1p #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Arrays above this size are tiled onto PDK macros in synthesis.
  localparam int unsigned FLOP_LIMIT = 4096;
`ifdef SFL_ASAP7_MACROS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif
  localparam bit USE_MACRO = MACROS_ENABLED && (DEPTH * WIDTH > FLOP_LIMIT);

  if (USE_MACRO) begin : g_macro

    // MACRO TILES
    // Columns of fakeram7_256x256 hold the word, and a remainder of up to 64 bits
    // goes on one fakeram_256x64 instead of a wide column, to waste fewer bits.
    localparam int unsigned MACRO_DEPTH = 256;
    localparam int unsigned MACRO_ADDR_W = 8;
    localparam int unsigned WIDE_W = 256;
    localparam int unsigned NARROW_W = 64;
    localparam int unsigned REMAINDER_W = WIDTH % WIDE_W;
    localparam int unsigned NARROW = (REMAINDER_W != 0 && REMAINDER_W <= NARROW_W) ? 1 : 0;
    localparam int unsigned WIDE_COLUMNS = (WIDTH - NARROW * REMAINDER_W + WIDE_W - 1) / WIDE_W;
    localparam int unsigned TILED_W = WIDE_COLUMNS * WIDE_W + NARROW * NARROW_W;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned TILES = ROWS * (WIDE_COLUMNS + NARROW);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_q;
    logic [TILED_W-1:0] wdata_padded;
    logic [ROWS-1:0][TILED_W-1:0] tile_rdata;

    assign macro_addr   = MACRO_ADDR_W'(addr);
    assign wdata_padded = TILED_W'(wdata);

    if (ROWS > 1) begin : g_row
      assign row = ROW_W'(addr >> MACRO_ADDR_W);
    end else begin : g_single_row
      assign row = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_tile_row
      for (genvar c = 0; c < WIDE_COLUMNS; c++) begin : g_tile_column
        fakeram7_256x256 u_tile (
            .rd_out (tile_rdata[r][c*WIDE_W+:WIDE_W]),
            .addr_in(macro_addr),
            .we_in  (en && we && row == ROW_W'(r)),
            .wd_in  (wdata_padded[c*WIDE_W+:WIDE_W]),
            .clk    (clk),
            .ce_in  (en && row == ROW_W'(r))
        );
      end

      if (NARROW != 0) begin : g_tile_narrow
        fakeram_256x64 u_tile (
            .rd_out (tile_rdata[r][WIDE_COLUMNS*WIDE_W+:NARROW_W]),
            .addr_in(macro_addr),
            .we_in  (en && we && row == ROW_W'(r)),
            .wd_in  (wdata_padded[WIDE_COLUMNS*WIDE_W+:NARROW_W]),
            .clk    (clk),
            .ce_in  (en && row == ROW_W'(r))
        );
      end
    end

    // READ ROW
    always_ff @(posedge clk) begin
      if (en) row_q <= row;
    end

    assign rdata = tile_rdata[row_q][WIDTH-1:0];

  end else begin : g_flop

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) mem[addr] <= wdata;
    end

    always_ff @(posedge clk) begin
      if (en) rdata <= mem[addr];
    end

`ifndef SYNTHESIS
    // RANDOM START
    initial begin
      logic [31:0] random;
      random = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        for (int unsigned b = 0; b < WIDTH; b++) begin
          if (b % 32 == 0) random = $urandom;
          mem[i][b] = random[b%32];
        end
      end
    end
`endif

  end

endmodule
