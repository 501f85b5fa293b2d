// X-start simulation model of the ASAP7 fakeregfile_128x64 one-read one-write macro.
module fakeregfile_128x64 (
    output logic [63:0] rdata_out,
    input  logic [63:0] wdata_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wmask_in,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic        wclk,
    input  logic        rclk
);

  logic [63:0] mem[128];

  // A read of the address being written returns the old word.
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      for (int unsigned b = 0; b < 64; b++) begin
        if (wmask_in[b]) mem[waddr_in][b] <= wdata_in[b];
      end
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
