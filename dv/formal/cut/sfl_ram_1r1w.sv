// Stand-in for the RAM wrapper in formal runs: every read returns a word the harness drives.
module sfl_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    // the stand-in ignores the write port and the read address
    // verilator lint_off UNUSEDSIGNAL
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_mask,
    input  logic [ WIDTH-1:0] wr_data
    // verilator lint_on UNUSEDSIGNAL
);

  // The proof holds for any contents, so the array is left out. The harness drives the word
  // through a hierarchical assignment, because an undriven net is not a reliable free value.
  wire [WIDTH-1:0] free_word;

  assign rd_data = free_word;

endmodule
