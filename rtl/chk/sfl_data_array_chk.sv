// Stall, held-write, bank and fill-port assertions for sfl_data_array.
module sfl_data_array_chk
  import sfl_pkg::*;
#(
    parameter int unsigned SubBanks = 1,
    parameter int unsigned SubBankSetBits = SetBits
) (
    // Some fields of the port structs are not checked.
    // verilator lint_off UNUSEDSIGNAL
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      pipe_stall,
    input data_cmd_t                                 pipe_data_cmd_p3,
    input logic                                      data_pipe_stall_req,
    input wdb_ref_t                                  data_ingress_wdb_read_p4,
    input wdb_ref_t                                  data_ingress_wdb_free_p5,
    input logic                                      data_rsp_push_valid_p6,
    input rsp_t                                      data_rsp_push_p6,
    input wb_data_t                                  data_wbb_data_p6,
    input fill_write_t                               mshr_data_fill,
    input logic                                      data_mshr_fill_ready,
    input err_event_t                                data_err_event,
    input data_cmd_t                                 stage_p4_q,
    input data_cmd_t                                 stage_p5_q,
    input logic        [Granules-1:0][WayGroups-1:0] group_select_p5,
    input logic                                      stage_p7_write,
    input set_t                                      stage_p7_set,
    input way_t                                      stage_p7_way,
    input logic        [    Ways-1:0][ SubBanks-1:0] read_hit_p4,
    input logic        [    Ways-1:0][ SubBanks-1:0] write_hit_p7,
    input logic        [    Ways-1:0][ SubBanks-1:0] write_hit_held,
    input logic        [    Ways-1:0][ SubBanks-1:0] fill_hit,
    input logic                                      hold_p7,
    input logic                                      held_write,
    input logic                                      fill_starve,
    input set_t                                      held_set,
    input way_t                                      held_way
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned FillWaitLimit = StarveCycles + 5;

  // P3 COMMAND
  assert property (@(posedge clk) disable iff (!rst_n) pipe_data_cmd_p3.valid |-> !pipe_stall)
  else $error("sfl_data_array: P3 command presented in a stall cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pipe_data_cmd_p3.valid))
  else $error("sfl_data_array: unknown P3 command valid");

  // P4 HOLD
  assert property (@(posedge clk) disable iff (!rst_n) pipe_stall |=> $stable(stage_p4_q))
  else $error("sfl_data_array: P4 moved during a stall");

  assert property (@(posedge clk) disable iff (!rst_n)
                   data_ingress_wdb_read_p4.valid |-> stage_p4_q.valid && stage_p4_q.use_wdb)
  else $error("sfl_data_array: write-data buffer read without a P4 write");

  // BANKS
  for (genvar w = 0; w < Ways; w++) begin : g_way
    for (genvar b = 0; b < SubBanks; b++) begin : g_sub_bank
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {read_hit_p4[w][b], write_hit_p7[w][b], write_hit_held[w][b], fill_hit[w][b]}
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

  // STALL REQUEST AND HELD WRITE
  logic [31:0] sub_bank_p4;
  logic [31:0] sub_bank_p7;
  logic [31:0] sub_bank_held;
  logic        same_bank_p4_p7;
  logic        same_bank_held_p7;
  logic        read_p4;

  assign sub_bank_p4 = 32'(stage_p4_q.set) >> SubBankSetBits;
  assign sub_bank_p7 = 32'(stage_p7_set) >> SubBankSetBits;
  assign sub_bank_held = 32'(held_set) >> SubBankSetBits;
  assign same_bank_p4_p7 = stage_p4_q.way == stage_p7_way && sub_bank_p4 == sub_bank_p7;
  assign same_bank_held_p7 = held_way == stage_p7_way && sub_bank_held == sub_bank_p7;
  assign read_p4 = read_hit_p4 != '0;

  assert property (@(posedge clk) disable iff (!rst_n)
                   read_p4 == (stage_p4_q.valid && stage_p4_q.read_line && !pipe_stall))
  else $error("sfl_data_array: P4 read differs from its command and the stall");

  assert property (@(posedge clk) disable iff (!rst_n)
                   hold_p7 == (stage_p7_write && ((read_p4 && same_bank_p4_p7) ||
                                                  (held_write && same_bank_held_p7))))
  else $error("sfl_data_array: P7 write held without a read or held write of its bank");

  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_p7_write |-> hold_p7 || write_hit_p7 != '0)
  else $error("sfl_data_array: P7 write neither written nor held");

  assert property (@(posedge clk) disable iff (!rst_n) hold_p7 |=> held_write && held_set == $past(
      stage_p7_set
  ) && held_way == $past(
      stage_p7_way
  ))
  else $error("sfl_data_array: held write is not the P7 write of the previous cycle");

  assert property (@(posedge clk) disable iff (!rst_n) held_write |-> write_hit_held != '0)
  else $error("sfl_data_array: held write not written in its cycle");

  assert property (@(posedge clk) disable iff (!rst_n) held_write |-> pipe_stall)
  else $error("sfl_data_array: held write without a stall");

  // The read would see the line before the held write.
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(read_p4 && stage_p7_write && stage_p4_q.set == stage_p7_set &&
                     stage_p4_q.way == stage_p7_way))
  else $error("sfl_data_array: P4 read of the line P7 writes");

  assert property (@(posedge clk) disable iff (!rst_n)
                   data_pipe_stall_req == (held_write || fill_starve))
  else $error("sfl_data_array: stall request differs from the held write and the fill stall");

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

  // P5 SELECTS
  // Each way group loads its own P5 selects from P4, and they must equal the selects of the
  // read part's P5 stage in every cycle. The groups are reached by name through the unit that
  // binds this checker, because a bind connection cannot loop over an instance array.
  logic [31:0] sub_bank_p5;

  assign sub_bank_p5 = 32'(stage_p5_q.set) >> SubBankSetBits;

  assert property (@(posedge clk) disable iff (!rst_n)
                   group_select_p5 == {Granules{sfl_data_pkg::group_select_of(
      stage_p5_q.way
  )}})
  else $error("sfl_data_array: P5 group select differs from the P5 way");

  for (genvar g = 0; g < WayGroups; g++) begin : g_group_select
    assert property (@(posedge clk) disable iff (!rst_n)
                     sfl_data_array.g_group[g].valid_p5_q == stage_p5_q.valid)
    else $error("sfl_data_array: way group %0d P5 valid differs from the read part's", g);

    assert property (@(posedge clk) disable iff (!rst_n)
                     sfl_data_array.g_group[g].way_select_p5_q ==
                     {Granules{sfl_data_pkg::group_way_select_of(
        stage_p5_q.way
    )}})
    else $error("sfl_data_array: way group %0d P5 way select differs from the P5 way", g);

    assert property (@(posedge clk) disable iff (!rst_n)
                     sfl_data_array.g_group[g].sub_bank_select_p5_q ==
                     {sfl_data_pkg::GroupWays{SubBanks'(1) << sub_bank_p5}})
    else $error("sfl_data_array: way group %0d P5 sub-bank select differs from the P5 set", g);
  end

  // OUTPUT VALIDS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        data_rsp_push_valid_p6,
        data_wbb_data_p6.valid,
        data_ingress_wdb_free_p5.valid,
        data_err_event.valid
      }
  ))
  else $error("sfl_data_array: unknown output valid");

  // P6 RESPONSE
  assert property (@(posedge clk) disable iff (!rst_n) data_rsp_push_valid_p6 == $past(
      stage_p5_q.valid && stage_p5_q.respond
  ))
  else $error("sfl_data_array: P6 response push is not the P5 response of the previous cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
                   data_rsp_push_valid_p6 |-> data_rsp_push_p6.header == $past(
      stage_p5_q.rsp
  ))
  else $error("sfl_data_array: P6 response header is not the P5 header");

  // P6 WRITE-BACK DATA
  assert property (@(posedge clk) disable iff (!rst_n) data_wbb_data_p6.valid == $past(
      stage_p5_q.valid && stage_p5_q.to_writeback
  ))
  else $error("sfl_data_array: P6 write-back data is not the P5 write-back of the previous cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
                   data_wbb_data_p6.valid |-> data_wbb_data_p6.wb_index == $past(
      stage_p5_q.wb_index
  ))
  else $error("sfl_data_array: P6 write-back index is not the P5 index");

endmodule

bind sfl_data_array sfl_data_array_chk #(
    .SubBanks      (sfl_data_pkg::SubBanks),
    .SubBankSetBits(sfl_data_pkg::SubBankSetBits)
) u_sfl_data_array_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .pipe_stall              (pipe_stall),
    .pipe_data_cmd_p3        (pipe_data_cmd_p3),
    .data_pipe_stall_req     (data_pipe_stall_req),
    .data_ingress_wdb_read_p4(data_ingress_wdb_read_p4),
    .data_ingress_wdb_free_p5(data_ingress_wdb_free_p5),
    .data_rsp_push_valid_p6  (data_rsp_push_valid_p6),
    .data_rsp_push_p6        (data_rsp_push_p6),
    .data_wbb_data_p6        (data_wbb_data_p6),
    .mshr_data_fill          (mshr_data_fill),
    .data_mshr_fill_ready    (data_mshr_fill_ready),
    .data_err_event          (data_err_event),
    .stage_p4_q              (access_read_cmd_p4),
    .stage_p5_q              (u_read.stage_p5_q),
    .group_select_p5         (u_read.group_select_p5_q),
    .stage_p7_write          (u_access.stage_p7_q.write),
    .stage_p7_set            (u_access.stage_p7_q.set),
    .stage_p7_way            (u_access.stage_p7_q.way),
    .read_hit_p4             (u_access.read_hit_p4),
    .write_hit_p7            (u_access.write_hit_p7),
    .write_hit_held          (u_access.write_hit_held),
    .fill_hit                (u_access.fill_hit),
    .hold_p7                 (u_access.hold_p7),
    .held_write              (u_access.held_q.write),
    .fill_starve             (u_access.fill_q.starve),
    .held_set                (u_access.held_q.set),
    .held_way                (u_access.held_q.way)
);
