// Simulation model of the ASAP7 fakeram_256x64 single-port macro.
module fakeram_256x64 (
    output logic [63:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [63:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  logic [63:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
  end

  always_ff @(posedge clk) begin
    if (ce_in) rd_out <= mem[addr_in];
  end

  // RANDOM START
  initial begin
    for (int unsigned i = 0; i < 256; i++) begin
      for (int unsigned b = 0; b < 64; b += 32) mem[i][b+:32] = $urandom;
    end
  end

endmodule
