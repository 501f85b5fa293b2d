// Reset synchronizer with asynchronous assertion.
module sfl_rst_sync (
    input  logic clk,
    input  logic rst_n,      // asynchronous
    output logic rst_sync_n
);

  logic [1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_q <= '0;
    else stage_q <= {stage_q[0], 1'b1};
  end

  assign rst_sync_n = stage_q[1];

endmodule
