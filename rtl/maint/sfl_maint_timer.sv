// Free-running interval timer that pulses once every interval cycles, off at zero.
module sfl_maint_timer (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [31:0] interval,
    output logic        fire
);

  typedef struct packed {logic [31:0] remaining;} state_t;

  state_t state_q;
  state_t state_d;
  logic   state_en;
  logic   running;
  logic   reload;

  // A count of zero means stopped, so the first pulse comes a full interval after enabling.
  assign running = interval != '0;
  assign fire = running && state_q.remaining == 32'd1;
  assign reload = state_q.remaining <= 32'd1;

  always_comb begin
    state_d = state_q;
    if (!running) state_d.remaining = '0;
    else if (reload) state_d.remaining = interval;
    else state_d.remaining = state_q.remaining - 32'd1;
  end

  assign state_en = running || state_q.remaining != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= '0;
    else if (state_en) state_q <= state_d;
  end

endmodule
