// One-read one-write RAM wrapper with a per-bit write mask.
module sfl_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_mask,
    input  logic [ WIDTH-1:0] wr_data
);

  // A read of the address written in the same cycle returns the old word.

  // Arrays above this size are tiled onto PDK macros in synthesis.
  localparam int unsigned FLOP_LIMIT = 4096;
`ifdef SFL_ASAP7_MACROS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif
  localparam bit USE_MACRO = MACROS_ENABLED && (DEPTH * WIDTH > FLOP_LIMIT);

  if (USE_MACRO) begin : g_macro

    // FAKEREGFILE_128X64 TILES
    localparam int unsigned MACRO_DEPTH = 128;
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned MACRO_ADDR_W = 7;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] rd_row_q;
    logic [ROW_W-1:0] wr_row;
    logic [COLUMNS*MACRO_WIDTH-1:0] wr_data_padded;
    logic [COLUMNS*MACRO_WIDTH-1:0] wr_mask_padded;
    logic [ROWS-1:0][COLUMNS*MACRO_WIDTH-1:0] tile_rd_data;

    assign macro_rd_addr  = MACRO_ADDR_W'(rd_addr);
    assign macro_wr_addr  = MACRO_ADDR_W'(wr_addr);
    assign wr_data_padded = (COLUMNS * MACRO_WIDTH)'(wr_data);
    assign wr_mask_padded = (COLUMNS * MACRO_WIDTH)'(wr_mask);

    if (ROWS > 1) begin : g_row
      assign rd_row = ROW_W'(rd_addr >> MACRO_ADDR_W);
      assign wr_row = ROW_W'(wr_addr >> MACRO_ADDR_W);
    end else begin : g_single_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_tile_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_tile_column
        fakeregfile_128x64 u_tile (
            .rdata_out(tile_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wdata_in (wr_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .raddr_in (macro_rd_addr),
            .waddr_in (macro_wr_addr),
            .wmask_in (wr_mask_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (wr_en && wr_row == ROW_W'(r)),
            .ren_in   (rd_en && rd_row == ROW_W'(r)),
            .wclk     (clk),
            .rclk     (clk)
        );
      end
    end

    // READ ROW
    always_ff @(posedge clk) begin
      if (rd_en) rd_row_q <= rd_row;
    end

    assign rd_data = tile_rd_data[rd_row_q][WIDTH-1:0];

  end else begin : g_flop

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        for (int unsigned b = 0; b < WIDTH; b++) begin
          if (wr_mask[b]) mem[wr_addr][b] <= wr_data[b];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= mem[rd_addr];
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
