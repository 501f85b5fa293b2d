// Stand-in for the age matrix in formal runs: the oldest vector is any subset of the requests that the harness drives.
module sfl_age_matrix #(
    parameter int unsigned N = 8,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    // the stand-in keeps no order, so allocation and free are ignored
    // verilator lint_off UNUSEDSIGNAL
    input  logic               clk,
    input  logic               rst_n,
    input  logic               alloc,
    input  logic [INDEX_W-1:0] alloc_index,
    input  logic [      N-1:0] free,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [      N-1:0] request,
    output logic [      N-1:0] oldest,
    output logic [      N-1:0] valid
);

  // The harness drives the word through a hierarchical assignment, because an undriven net is not
  // a reliable free value. Several requests can be picked at once, which the table must tolerate.
  wire [N-1:0] free_word;

  assign oldest = free_word & request;
  assign valid  = '1;

endmodule
