// Stall, bank and fill-port assertions for sfl_data_array.
module sfl_data_array_chk
  import sfl_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input logic                   clk,
    input logic                   rst_n,
    input logic                   pipe_stall,
    input data_cmd_t              pipe_data_cmd_p3,
    input logic                   data_pipe_stall_req,
    input wdb_ref_t               data_ingress_wdb_read_p4,
    input wdb_ref_t               data_ingress_wdb_free_p5,
    input logic                   data_rsp_push_valid_p5,
    input wb_data_t               data_wbb_data_p5,
    input fill_write_t            mshr_data_fill,
    input logic                   data_mshr_fill_ready,
    input err_event_t             data_err_event,
    input data_cmd_t              stage_p4_q,
    input logic        [Ways-1:0] read_hit_p4,
    input logic        [Ways-1:0] write_hit_p7,
    input logic        [Ways-1:0] fill_hit,
    input logic                   conflict_p4
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned FillWaitLimit = StarveCycles + 4;

  // P3 COMMAND
  assert property (@(posedge clk) disable iff (!rst_n) pipe_data_cmd_p3.valid |-> !pipe_stall)
  else $error("sfl_data_array: P3 command presented in a stall cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pipe_data_cmd_p3.valid))
  else $error("sfl_data_array: unknown P3 command valid");

  // P4 HOLD
  assert property (@(posedge clk) disable iff (!rst_n) pipe_stall |=> $stable(stage_p4_q))
  else $error("sfl_data_array: P4 moved during a stall");

  assert property (@(posedge clk) disable iff (!rst_n)
                   data_ingress_wdb_read_p4.valid |-> !pipe_stall && stage_p4_q.use_wdb)
  else $error("sfl_data_array: write-data buffer read in a stall cycle");

  // BANKS
  for (genvar w = 0; w < Ways; w++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {read_hit_p4[w], write_hit_p7[w], fill_hit[w]}
    ))
    else $error("sfl_data_array: two users of way bank %0d", w);
  end

  assert property (@(posedge clk) disable iff (!rst_n) conflict_p4 |-> data_pipe_stall_req)
  else $error("sfl_data_array: bank conflict without a stall request");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(data_pipe_stall_req))
  else $error("sfl_data_array: unknown stall request");

  // FILL PORT
  logic [$clog2(FillWaitLimit+1)-1:0] fill_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_wait_q <= '0;
    else if (mshr_data_fill.valid && !data_mshr_fill_ready) fill_wait_q <= fill_wait_q + 1'b1;
    else fill_wait_q <= '0;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   data_mshr_fill_ready |-> mshr_data_fill.valid)
  else $error("sfl_data_array: fill ready without a fill");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(fill_wait_q) < FillWaitLimit)
  else $error("sfl_data_array: fill waited beyond its bound");

  assert property (@(posedge clk) disable iff (!rst_n)
                   mshr_data_fill.valid && !data_mshr_fill_ready |=> mshr_data_fill.valid)
  else $error("sfl_data_array: fill withdrawn before it was written");

  // P5 OUTPUTS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        data_rsp_push_valid_p5,
        data_wbb_data_p5.valid,
        data_ingress_wdb_free_p5.valid,
        data_err_event.valid
      }
  ))
  else $error("sfl_data_array: unknown P5 valid");

endmodule

bind sfl_data_array sfl_data_array_chk u_sfl_data_array_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .pipe_stall              (pipe_stall),
    .pipe_data_cmd_p3        (pipe_data_cmd_p3),
    .data_pipe_stall_req     (data_pipe_stall_req),
    .data_ingress_wdb_read_p4(data_ingress_wdb_read_p4),
    .data_ingress_wdb_free_p5(data_ingress_wdb_free_p5),
    .data_rsp_push_valid_p5  (data_rsp_push_valid_p5),
    .data_wbb_data_p5        (data_wbb_data_p5),
    .mshr_data_fill          (mshr_data_fill),
    .data_mshr_fill_ready    (data_mshr_fill_ready),
    .data_err_event          (data_err_event),
    .stage_p4_q              (stage_p4_q),
    .read_hit_p4             (read_hit_p4),
    .write_hit_p7            (write_hit_p7),
    .fill_hit                (fill_hit),
    .conflict_p4             (conflict_p4)
);
