// Two-state models of the ASAP7 flops used by the unit netlists, for Verilator.
`timescale 1ns / 10ps

// The set input wins when both asynchronous inputs are low, as in the
// platform model's table.
module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);
  output reg QN;
  input D, RESETN, SETN, CLK;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end
endmodule

module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;

  always @(posedge CLK) Q <= D;
endmodule
