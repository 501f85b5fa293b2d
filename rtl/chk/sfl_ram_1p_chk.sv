// Address assertions for sfl_ram_1p.
module sfl_ram_1p_chk #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned ADDR_W = 6
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);

  assert property (@(posedge clk) en |-> !$isunknown({we, addr}))
  else $error("sfl_ram_1p: unknown control");

  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH)
  else $error("sfl_ram_1p: address out of range");

endmodule

bind sfl_ram_1p sfl_ram_1p_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_sfl_ram_1p_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
