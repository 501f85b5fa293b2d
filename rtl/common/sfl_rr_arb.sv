// Round-robin arbiter with a one-hot grant.
module sfl_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] request,
    input  logic         update,   // grant taken, move the priority
    output logic [N-1:0] grant
);

  typedef struct packed {
    logic [N-1:0] mask;  // requesters ahead of the last grant
  } state_t;

  state_t state_q;
  state_t state_d;
  logic [N-1:0] request_masked;
  logic [N-1:0] grant_masked;
  logic [N-1:0] grant_unmasked;

  // PICK
  assign request_masked = request & state_q.mask;
  assign grant_masked = request_masked & (~request_masked + 1'b1);
  assign grant_unmasked = request & (~request + 1'b1);
  assign grant = (request_masked != '0) ? grant_masked : grant_unmasked;

  // NEXT PRIORITY
  assign state_d.mask = ~(grant | (grant - 1'b1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= '{mask: '1};
    else if (update && request != '0) state_q <= state_d;
  end

endmodule
