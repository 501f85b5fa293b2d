// AXI read request queue, one fetch per MSHR allocation in allocation order.
module sfl_mshr_read_queue
  import sfl_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    // Only the valid and allocate bits, the index and the line address are used.
    // verilator lint_off UNUSEDSIGNAL
    input  mshr_cmd_t     pipe_mshr_cmd_p3,
    // verilator lint_on UNUSEDSIGNAL
    output logic          mshr_axi_read_req_valid,
    output axi_read_req_t mshr_axi_read_req,
    input  logic          axi_mshr_read_req_ready
);

  localparam int unsigned ReadReqBits = $bits(axi_read_req_t);

  logic          cmd_allocate_p3;
  axi_read_req_t cmd_read_req_p3;
  logic          read_queue_pop;
  logic          read_queue_empty;

  assign cmd_allocate_p3 = pipe_mshr_cmd_p3.valid && pipe_mshr_cmd_p3.allocate;
  assign cmd_read_req_p3.tag = pipe_mshr_cmd_p3.index;
  assign cmd_read_req_p3.addr = pipe_mshr_cmd_p3.addr;
  assign read_queue_pop = mshr_axi_read_req_valid && axi_mshr_read_req_ready;

  // Fullness is never needed: at most one request per MSHR is queued.
  // verilator lint_off PINCONNECTEMPTY
  sfl_fifo #(
      .DEPTH(Mshrs),
      .WIDTH(ReadReqBits)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cmd_allocate_p3),
      .push_data(cmd_read_req_p3),
      .pop      (read_queue_pop),
      .pop_data (mshr_axi_read_req),
      .full     (),
      .empty    (read_queue_empty),
      .count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign mshr_axi_read_req_valid = !read_queue_empty;

endmodule
