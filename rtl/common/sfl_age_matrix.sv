// Age matrix that picks the oldest requesting entry.
module sfl_age_matrix #(
    parameter int unsigned N = 8,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               alloc,        // entry alloc_index becomes the youngest
    input  logic [INDEX_W-1:0] alloc_index,
    input  logic [      N-1:0] free,
    input  logic [      N-1:0] request,
    output logic [      N-1:0] oldest,
    output logic [      N-1:0] valid
);

  // An entry freed and allocated in the same cycle stays valid as the youngest.

  typedef struct packed {
    logic [N-1:0]        valid;
    logic [N-1:0][N-1:0] older;  // older[i][j]: entry i is older than entry j
  } state_t;

  state_t state_q;
  state_t state_d;
  logic [N-1:0] alloc_onehot;
  logic [N-1:0] request_valid;

  always_comb begin
    alloc_onehot = '0;
    alloc_onehot[alloc_index] = alloc;
  end

  // NEXT STATE
  always_comb begin
    state_d.valid = (state_q.valid & ~free) | alloc_onehot;
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned j = 0; j < N; j++) begin
        if (alloc_onehot[i]) state_d.older[i][j] = 1'b0;
        else if (alloc_onehot[j]) state_d.older[i][j] = 1'b1;
        else state_d.older[i][j] = state_q.older[i][j];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= '0;
    else if (alloc || free != '0) state_q <= state_d;
  end

  // OLDEST
  assign request_valid = request & state_q.valid;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      logic blocked;
      blocked = 1'b0;
      for (int unsigned j = 0; j < N; j++) begin
        blocked = blocked | (request_valid[j] & state_q.older[j][i]);
      end
      oldest[i] = request_valid[i] & !blocked;
    end
  end

  assign valid = state_q.valid;

endmodule
