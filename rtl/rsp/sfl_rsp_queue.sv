// Response queue in a one-read one-write RAM, read data one cycle after the pop.
module sfl_rsp_queue
  import sfl_pkg::*;
#(
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  rsp_t               push_data,
    input  logic               pop,
    output rsp_t               pop_data,   // entry popped in the previous cycle
    output logic [COUNT_W-1:0] count,
    output logic               empty,
    output logic               full
);

  localparam int unsigned RspBits = $bits(rsp_t);

  // pointers wrap by overflow
  if (DEPTH != (1 << PTR_W)) begin : g_depth_check
    $error("sfl_rsp_queue needs a power-of-two depth");
  end

  typedef struct packed {
    logic [PTR_W-1:0]   head;
    logic [PTR_W-1:0]   tail;
    logic [COUNT_W-1:0] count;
  } state_t;

  state_t state_q;
  state_t state_d;

  // POINTERS
  always_comb begin
    state_d = state_q;
    if (push) state_d.tail = state_q.tail + 1'b1;
    if (pop) state_d.head = state_q.head + 1'b1;
    if (push && !pop) state_d.count = state_q.count + 1'b1;
    else if (pop && !push) state_d.count = state_q.count - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= '0;
    else if (push || pop) state_q <= state_d;
  end

  assign count = state_q.count;
  assign empty = state_q.count == '0;
  assign full  = state_q.count == COUNT_W'(DEPTH);

  // INPUT REGISTER
  // The push is registered here and written a cycle later, because the macros' clock arrives well
  // after the registers' clock and an input cannot meet their setup and hold. The pointers still
  // move at the push, so a pop in the write cycle reads the old word and takes the bypass instead.
  logic             write_valid_q;
  logic [PTR_W-1:0] write_addr_q;
  rsp_t             write_data_q;
  logic             bypass;
  logic             bypass_q;
  rsp_t             bypass_data_q;
  rsp_t             ram_rd_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_valid_q <= 1'b0;
    else if (push || write_valid_q) write_valid_q <= push;
  end

  always_ff @(posedge clk) begin
    if (push) begin
      write_addr_q <= state_q.tail;
      write_data_q <= push_data;
    end
  end

  // STORAGE
  sfl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(RspBits)
  ) u_ram (
      .clk    (clk),
      .rd_en  (pop),
      .rd_addr(state_q.head),
      .rd_data(ram_rd_data),
      .wr_en  (write_valid_q),
      .wr_addr(write_addr_q),
      .wr_mask('1),
      .wr_data(write_data_q)
  );

  // WRITE-CYCLE BYPASS
  assign bypass = pop && write_valid_q && write_addr_q == state_q.head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bypass_q <= 1'b0;
    else if (pop) bypass_q <= bypass;
  end

  always_ff @(posedge clk) begin
    if (bypass) bypass_data_q <= write_data_q;
  end

  assign pop_data = bypass_q ? bypass_data_q : ram_rd_data;

endmodule
