// Slot, queue and credit assertions for sfl_stash_rsp.
module sfl_stash_rsp_chk
  import sfl_pkg::*;
#(
    parameter int unsigned SLOT_W       = 5,
    parameter int unsigned HIT_COUNT_W  = 5,
    parameter int unsigned FILL_COUNT_W = 4,
    parameter int unsigned CREDIT_W     = 8
) (
    // Some fields of the port structs are not checked.
    // verilator lint_off UNUSEDSIGNAL
    input logic                          clk,
    input logic                          rst_n,
    input logic                          pipe_stall,
    input logic       [  OpcodeBits-1:0] pipe_rsp_opcode_p0,
    input part_t                         pipe_rsp_partition_p0,
    input logic       [  OpcodeBits-1:0] override_opcode_p1,
    input part_t                         override_partition_p1,
    input logic                          pipe_rsp_slot_reserve_p0,
    input logic                          pipe_rsp_slot_release_p3,
    input logic                          release_p4,
    input logic                          rsp_pipe_slot_available,
    input logic                          data_rsp_push_valid_p6,
    input logic                          mshr_rsp_fill_push_valid,
    input logic                          rsp_mshr_fill_freed,
    input logic                          slice_rsp_valid,
    input logic                          mesh_rsp_credit,
    input err_event_t                    rsp_err_event,
    input logic       [      SLOT_W-1:0] slot_used,
    input logic       [ HIT_COUNT_W-1:0] hit_count,
    input logic       [FILL_COUNT_W-1:0] fill_count,
    input logic                          hit_full,
    input logic                          fill_full,
    input logic                          hit_pop,
    input logic                          fill_pop,
    input logic       [    CREDIT_W-1:0] credit_unspent
    // verilator lint_on UNUSEDSIGNAL
);

  // STASH OVERRIDE
  assert property (@(posedge clk) disable iff (!rst_n) !pipe_stall |=> override_opcode_p1 == $past(
      pipe_rsp_opcode_p0
  ) && override_partition_p1 == $past(
      pipe_rsp_partition_p0
  ))
  else $error("sfl_stash_rsp: P1 request copy did not load");

  assert property (@(posedge clk) disable iff (!rst_n) pipe_stall |=> $stable(
      override_opcode_p1
  ) && $stable(
      override_partition_p1
  ))
  else $error("sfl_stash_rsp: P1 request copy moved in a stall");

  // SLOTS
  assert property (@(posedge clk) disable iff (!rst_n)
                   pipe_rsp_slot_reserve_p0 |-> rsp_pipe_slot_available)
  else $error("sfl_stash_rsp: slot reserved while none is available");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(slot_used) <= HitRspEntries)
  else $error("sfl_stash_rsp: more slots used than entries");

  // A release still counts as used in the cycle it is registered.
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(slot_used) >= 32'(pipe_rsp_slot_release_p3) + 32'(release_p4) + 32'(hit_pop))
  else $error("sfl_stash_rsp: slot released that was never reserved");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(hit_count) <= 32'(slot_used))
  else $error("sfl_stash_rsp: hit queue holds more than its reserved slots");

  // QUEUES
  assert property (@(posedge clk) disable iff (!rst_n) data_rsp_push_valid_p6 |-> !hit_full)
  else $error("sfl_stash_rsp: push into a full hit-response queue");

  assert property (@(posedge clk) disable iff (!rst_n) mshr_rsp_fill_push_valid |-> !fill_full)
  else $error("sfl_stash_rsp: push into a full fill-response queue");

  assert property (@(posedge clk) disable iff (!rst_n) !(hit_pop && fill_pop))
  else $error("sfl_stash_rsp: two queues popped in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) rsp_mshr_fill_freed == fill_pop)
  else $error("sfl_stash_rsp: fill entry freed without a pop");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(fill_count) <= FillRspEntries)
  else $error("sfl_stash_rsp: fill queue count above depth");

  // CREDITS
  assert property (@(posedge clk) disable iff (!rst_n) slice_rsp_valid |-> credit_unspent != '0)
  else $error("sfl_stash_rsp: response sent without a credit");

  assert property (@(posedge clk) disable iff (!rst_n)
                   mesh_rsp_credit && &credit_unspent && !slice_rsp_valid |=>
                   rsp_err_event.valid && rsp_err_event.kind == ERR_MESH_RSP_CREDIT)
  else $error("sfl_stash_rsp: credit beyond the limit not recorded");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {slice_rsp_valid, rsp_mshr_fill_freed, rsp_pipe_slot_available}
  ))
  else $error("sfl_stash_rsp: unknown control output");

endmodule

bind sfl_stash_rsp sfl_stash_rsp_chk #(
    .SLOT_W      (SlotBits),
    .HIT_COUNT_W (HitCountBits),
    .FILL_COUNT_W(FillCountBits),
    .CREDIT_W    (CreditBits)
) u_sfl_stash_rsp_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .pipe_stall              (pipe_stall),
    .pipe_rsp_opcode_p0      (pipe_rsp_opcode_p0),
    .pipe_rsp_partition_p0   (pipe_rsp_partition_p0),
    .override_opcode_p1      (override_p1_q.opcode),
    .override_partition_p1   (override_p1_q.partition),
    .pipe_rsp_slot_reserve_p0(pipe_rsp_slot_reserve_p0),
    .pipe_rsp_slot_release_p3(pipe_rsp_slot_release_p3),
    .release_p4              (release_p4_q),
    .rsp_pipe_slot_available (rsp_pipe_slot_available),
    .data_rsp_push_valid_p6  (data_rsp_push_valid_p6),
    .mshr_rsp_fill_push_valid(mshr_rsp_fill_push_valid),
    .rsp_mshr_fill_freed     (rsp_mshr_fill_freed),
    .slice_rsp_valid         (slice_rsp_valid),
    .mesh_rsp_credit         (mesh_rsp_credit),
    .rsp_err_event           (rsp_err_event),
    .slot_used               (slot_q.used),
    .hit_count               (hit_count),
    .fill_count              (fill_count),
    .hit_full                (hit_full),
    .fill_full               (fill_full),
    .hit_pop                 (hit_pop),
    .fill_pop                (fill_pop),
    .credit_unspent          (port_q.unspent)
);
