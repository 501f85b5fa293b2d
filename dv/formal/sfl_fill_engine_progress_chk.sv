// Bound on the wait of the R beat at the head of sfl_fill_engine while its outputs are ready.
// The checker watches whole port structs and reads only some fields.
// verilator lint_off UNUSEDSIGNAL
module sfl_fill_engine_progress_chk
  import sfl_pkg::*;
#(
    parameter int unsigned WaitBound = 16
) (
    input logic        clk,
    input logic        rst_n,
    input logic        axi_mshr_read_rsp_valid,
    input logic        mshr_axi_read_rsp_ready,
    input logic        wdb_read_valid,
    input logic        ingress_mshr_wdb_grant,
    input fill_write_t mshr_data_fill,
    input logic        data_mshr_fill_ready,
    input logic        mshr_rsp_fill_push_valid,
    input logic        rsp_mshr_fill_freed
);

  localparam int unsigned PushCountBits = $clog2(FillRspEntries + 2);
  localparam int unsigned WaitBits = $clog2(WaitBound + 1);

  // A cycle is fair when every output the engine drives is taken: the data array accepts a fill,
  // a write-data read is granted, and the fill-response queue gives back a held slot.
  logic [PushCountBits-1:0] held_q;
  logic [     WaitBits-1:0] wait_q;
  logic                     fair;
  logic                     head_waits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= '0;
    else if (mshr_rsp_fill_push_valid || rsp_mshr_fill_freed) begin
      held_q <= held_q + PushCountBits'(mshr_rsp_fill_push_valid) -
          PushCountBits'(rsp_mshr_fill_freed);
    end
  end

  assign fair = (!mshr_data_fill.valid || data_mshr_fill_ready) &&
      (!wdb_read_valid || ingress_mshr_wdb_grant) &&
      (held_q == '0 || rsp_mshr_fill_freed);
  assign head_waits = axi_mshr_read_rsp_valid && !mshr_axi_read_rsp_ready;

  // fair cycles in a row with the head beat not popped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_q <= '0;
    else if (!(head_waits && fair)) wait_q <= '0;
    else if (32'(wait_q) < WaitBound) wait_q <= wait_q + 1'b1;
  end

`ifdef SFL_FORMAL
  always_comb if (rst_n) assert (32'(wait_q) < WaitBound);
`else
  assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q) < WaitBound)
  else $error("sfl_fill_engine: R beat at the head waited %0d ready cycles", WaitBound);
`endif

endmodule
// verilator lint_on UNUSEDSIGNAL

bind sfl_fill_engine sfl_fill_engine_progress_chk u_sfl_fill_engine_progress_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .axi_mshr_read_rsp_valid (axi_mshr_read_rsp_valid),
    .mshr_axi_read_rsp_ready (mshr_axi_read_rsp_ready),
    .wdb_read_valid          (slot_wdb_read_f2),
    .ingress_mshr_wdb_grant  (ingress_mshr_wdb_grant),
    .mshr_data_fill          (mshr_data_fill),
    .data_mshr_fill_ready    (data_mshr_fill_ready),
    .mshr_rsp_fill_push_valid(mshr_rsp_fill_push_valid),
    .rsp_mshr_fill_freed     (rsp_mshr_fill_freed)
);
