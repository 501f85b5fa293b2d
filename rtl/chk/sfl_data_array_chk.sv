// Stall, bank and fill-port assertions for sfl_data_array.
module sfl_data_array_chk
  import sfl_pkg::*;
#(
    parameter int unsigned SubBanks = 1,
    parameter int unsigned SubBankSetBits = SetBits
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 pipe_stall,
    input data_cmd_t                            pipe_data_cmd_p3,
    input logic                                 data_pipe_stall_req,
    input wdb_ref_t                             data_ingress_wdb_read_p4,
    input wdb_ref_t                             data_ingress_wdb_free_p5,
    input logic                                 data_rsp_push_valid_p5,
    input wb_data_t                             data_wbb_data_p5,
    input fill_write_t                          mshr_data_fill,
    input logic                                 data_mshr_fill_ready,
    input err_event_t                           data_err_event,
    input data_cmd_t                            stage_p4_q,
    input logic                                 stage_p7_write,
    input logic                                 fill_starve,
    input set_t                                 stage_p7_set,
    input way_t                                 stage_p7_way,
    input logic        [Ways-1:0][SubBanks-1:0] read_hit_p4,
    input logic        [Ways-1:0][SubBanks-1:0] write_hit_p7,
    input logic        [Ways-1:0][SubBanks-1:0] fill_hit,
    input logic                                 conflict_p4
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
  for (genvar w = 0; w < Ways; w++) begin : g_way
    for (genvar b = 0; b < SubBanks; b++) begin : g_sub_bank
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {read_hit_p4[w][b], write_hit_p7[w][b], fill_hit[w][b]}
      ))
      else $error("sfl_data_array: two users of way %0d sub-bank %0d", w, b);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_hit_p4))
  else $error("sfl_data_array: P4 read of two banks");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_hit_p7))
  else $error("sfl_data_array: P7 write of two banks");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fill_hit))
  else $error("sfl_data_array: fill write of two banks");

  // STALL REQUEST
  logic [31:0] sub_bank_p4;
  logic [31:0] sub_bank_p7;
  logic        same_bank_p4_p7;

  assign sub_bank_p4 = 32'(stage_p4_q.set) >> SubBankSetBits;
  assign sub_bank_p7 = 32'(stage_p7_set) >> SubBankSetBits;
  assign same_bank_p4_p7 = stage_p4_q.way == stage_p7_way && sub_bank_p4 == sub_bank_p7;

  assert property (@(posedge clk) disable iff (!rst_n)
                   conflict_p4 == (stage_p4_q.valid && stage_p4_q.read_line && stage_p7_write &&
                                   same_bank_p4_p7))
  else $error("sfl_data_array: bank conflict differs from the P4 and P7 banks");

  assert property (@(posedge clk) disable iff (!rst_n)
                   data_pipe_stall_req == (conflict_p4 || fill_starve))
  else $error("sfl_data_array: stall request without a conflict or a starved fill");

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

bind sfl_data_array sfl_data_array_chk #(
    .SubBanks      (SubBanks),
    .SubBankSetBits(SubBankSetBits)
) u_sfl_data_array_chk (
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
    .stage_p7_write          (stage_p7_q.write),
    .fill_starve             (fill_q.starve),
    .stage_p7_set            (stage_p7_q.set),
    .stage_p7_way            (stage_p7_q.way),
    .read_hit_p4             (read_hit_p4),
    .write_hit_p7            (write_hit_p7),
    .fill_hit                (fill_hit),
    .conflict_p4             (conflict_p4)
);
