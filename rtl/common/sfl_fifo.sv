// Flop-based first-word-fall-through FIFO.
module sfl_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] pop_data,
    output logic               full,
    output logic               empty,
    output logic [COUNT_W-1:0] count
);

  // Larger queues belong in sfl_ram_1r1w.
  localparam int unsigned FLOP_LIMIT = 4096;
  if (DEPTH * WIDTH > FLOP_LIMIT) begin : g_too_large
    $error("sfl_fifo holds at most 4096 bits of flops");
  end

  typedef struct packed {
    logic [PTR_W-1:0]   head;
    logic [PTR_W-1:0]   tail;
    logic [COUNT_W-1:0] count;
  } state_t;

  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  state_t state_q;
  state_t state_d;
  logic [DEPTH-1:0][WIDTH-1:0] entry_q;

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    if (push) state_d.tail = (state_q.tail == LAST) ? '0 : state_q.tail + 1'b1;
    if (pop) state_d.head = (state_q.head == LAST) ? '0 : state_q.head + 1'b1;
    if (push && !pop) state_d.count = state_q.count + 1'b1;
    else if (pop && !push) state_d.count = state_q.count - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= '0;
    else if (push || pop) state_q <= state_d;
  end

  // ENTRIES
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    always_ff @(posedge clk) begin
      if (push && state_q.tail == PTR_W'(i)) entry_q[i] <= push_data;
    end
  end

  // OUTPUTS
  assign pop_data = entry_q[state_q.head];
  assign count = state_q.count;
  assign full = state_q.count == COUNT_W'(DEPTH);
  assign empty = state_q.count == '0;

endmodule
