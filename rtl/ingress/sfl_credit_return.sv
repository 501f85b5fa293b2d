// Credit counter for one mesh channel: returns freed credits as pulses once initialization ends.
module sfl_credit_return #(
    parameter  int unsigned CREDITS = 32,
    parameter  int unsigned FREES   = 1,
    localparam int unsigned COUNT_W = $clog2(CREDITS + 1),
    localparam int unsigned FREE_W  = $clog2(FREES + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              init_done,
    input  logic [FREE_W-1:0] free_count,   // credits freed this cycle
    input  logic              spend,        // the mesh sent a flit on this channel
    output logic              spend_valid,  // the mesh held a credit for it
    output logic              credit_pulse
);

  typedef struct packed {
    logic [COUNT_W-1:0] pending;  // freed, not yet returned
    logic [COUNT_W-1:0] held;     // returned, not yet spent
    logic               pulse;
  } state_t;

  state_t state_q;
  state_t state_d;
  logic   state_en;
  logic   issue;

  assign issue = init_done && (state_q.pending != '0);
  assign spend_valid = state_q.held != '0;

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    state_d.pending = state_q.pending + COUNT_W'(free_count) - COUNT_W'(issue);
    state_d.held = state_q.held + COUNT_W'(state_q.pulse) - COUNT_W'(spend && spend_valid);
    state_d.pulse = issue;
  end

  assign state_en = issue || state_q.pulse || spend || (free_count != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q.pending <= COUNT_W'(CREDITS);
      state_q.held <= '0;
      state_q.pulse <= 1'b0;
    end else if (state_en) begin
      state_q <= state_d;
    end
  end

  assign credit_pulse = state_q.pulse;

endmodule
