// Address assertions for sfl_ram_1r1w.
module sfl_ram_1r1w_chk #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned ADDR_W = 6
) (
    input logic              clk,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr
);

  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr) && 32'(rd_addr) < DEPTH)
  else $error("sfl_ram_1r1w: bad read address");

  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr) && 32'(wr_addr) < DEPTH)
  else $error("sfl_ram_1r1w: bad write address");

endmodule

bind sfl_ram_1r1w sfl_ram_1r1w_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_sfl_ram_1r1w_chk (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);
