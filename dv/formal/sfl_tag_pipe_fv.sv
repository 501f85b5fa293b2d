// Formal harness of sfl_tag_pipe with free RAM words, under the contracts of ingress, MSHRs and tracker.
module sfl_tag_pipe_fv
  import sfl_pkg::*;
(
    input logic                                                 clk,
    input cfg_t                                                 cfg,
    input logic                                                 regs_pipe_commit_req,
    input maint_status_t                                        maint_status,
    input logic                                                 pred_srrip_force,
    input pipe_op_t                                             ingress_pipe_op_p0,
    input starve_hold_t                                         ingress_pipe_starve,
    input logic                                                 data_pipe_stall_req,
    input logic                                                 ingress_pipe_stall_req,
    input part_t                                                rsp_pipe_partition_p1,
    input logic                                                 rsp_pipe_slot_available,
    input mshr_lookup_t                                         mshr_pipe_lookup_p1,
    input logic                                                 mshr_pipe_join_ok_p3,
    input mshr_index_t                                          mshr_pipe_free_index,
    input logic             [                       MshrBits:0] mshr_pipe_free_count,
    input tracker_lookup_t                                      wbb_pipe_lookup_p1,
    input wbb_free_t                                            wbb_pipe_free,
    input victim_result_t                                       victim_pipe_result_p3,
    input partition_flags_t                                     part_flags,
    input pred_row_data_t                                       pred_pipe_row_p2,
    input wake_t                                                wake_free,
    input logic                                                 tracker_b_valid,
    input tracker_index_t                                       tracker_b_index,
    input logic             [ sfl_tag_pipe_pkg::TagRowBits-1:0] tag_row_free,
    input logic             [sfl_tag_pipe_pkg::ReplRowBits-1:0] repl_row_free
);

  logic                                   rst_n;
  logic                                   start_q = 1'b1;
  logic                                   pipe_regs_commit_ack;
  req_outcome_t                           pipe_ingress_outcome_p3;
  maint_outcome_t                         pipe_maint_outcome_p3;
  logic                                   pipe_ingress_hold;
  logic                                   pipe_stall;
  logic              [    OpcodeBits-1:0] pipe_rsp_opcode_p0;
  part_t                                  pipe_rsp_partition_p0;
  logic                                   pipe_rsp_slot_reserve_p0;
  logic                                   pipe_rsp_slot_release_p3;
  mshr_lookup_req_t                       pipe_mshr_lookup_p1;
  mshr_check_t                            pipe_mshr_check_p2;
  mshr_cmd_t                              pipe_mshr_cmd_p3;
  lookup_t                                pipe_wbb_lookup_p0;
  wb_alloc_t                              pipe_wbb_alloc_p3;
  data_cmd_t                              pipe_data_cmd_p3;
  victim_req_t                            pipe_victim_req_p2;
  occupancy_update_t                      pipe_part_update_p3;
  pred_lookup_t                           pipe_pred_lookup_p1;
  sampler_access_t                        pipe_sampler_access_p3;
  err_event_t                             pipe_err_event;
  wake_t                                  wake;
  logic              [TrackerEntries-1:0] tracker_live_q;
  logic              [TrackerEntries-1:0] tracker_b_pulse_q;
  logic              [TrackerEntries-1:0] tracker_b_onehot;
  line_addr_t                             watch;
  logic              [         Mshrs-1:0] mshr_held;
  logic              [TrackerEntries-1:0] tracker_held;

  // RESET IN THE FIRST CYCLE
  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  sfl_tag_pipe u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .regs_pipe_commit_req    (regs_pipe_commit_req),
      .pipe_regs_commit_ack    (pipe_regs_commit_ack),
      .maint_status            (maint_status),
      .pred_srrip_force        (pred_srrip_force),
      .ingress_pipe_op_p0      (ingress_pipe_op_p0),
      .pipe_ingress_outcome_p3 (pipe_ingress_outcome_p3),
      .pipe_maint_outcome_p3   (pipe_maint_outcome_p3),
      .pipe_ingress_hold       (pipe_ingress_hold),
      .ingress_pipe_starve     (ingress_pipe_starve),
      .data_pipe_stall_req     (data_pipe_stall_req),
      .ingress_pipe_stall_req  (ingress_pipe_stall_req),
      .pipe_stall              (pipe_stall),
      .pipe_rsp_opcode_p0      (pipe_rsp_opcode_p0),
      .pipe_rsp_partition_p0   (pipe_rsp_partition_p0),
      .rsp_pipe_partition_p1   (rsp_pipe_partition_p1),
      .pipe_rsp_slot_reserve_p0(pipe_rsp_slot_reserve_p0),
      .pipe_rsp_slot_release_p3(pipe_rsp_slot_release_p3),
      .rsp_pipe_slot_available (rsp_pipe_slot_available),
      .pipe_mshr_lookup_p1     (pipe_mshr_lookup_p1),
      .mshr_pipe_lookup_p1     (mshr_pipe_lookup_p1),
      .pipe_mshr_check_p2      (pipe_mshr_check_p2),
      .mshr_pipe_join_ok_p3    (mshr_pipe_join_ok_p3),
      .pipe_mshr_cmd_p3        (pipe_mshr_cmd_p3),
      .mshr_pipe_free_index    (mshr_pipe_free_index),
      .mshr_pipe_free_count    (mshr_pipe_free_count),
      .pipe_wbb_lookup_p0      (pipe_wbb_lookup_p0),
      .wbb_pipe_lookup_p1      (wbb_pipe_lookup_p1),
      .wbb_pipe_free           (wbb_pipe_free),
      .pipe_wbb_alloc_p3       (pipe_wbb_alloc_p3),
      .pipe_data_cmd_p3        (pipe_data_cmd_p3),
      .pipe_victim_req_p2      (pipe_victim_req_p2),
      .victim_pipe_result_p3   (victim_pipe_result_p3),
      .pipe_part_update_p3     (pipe_part_update_p3),
      .part_flags              (part_flags),
      .pipe_pred_lookup_p1     (pipe_pred_lookup_p1),
      .pred_pipe_row_p2        (pred_pipe_row_p2),
      .pipe_sampler_access_p3  (pipe_sampler_access_p3),
      .wake                    (wake),
      .pipe_err_event          (pipe_err_event)
  );

  // TAG AND REPLACEMENT RAMS
  // Any word may be read, whatever was written.
  assign u_dut.u_tag_ram.free_word = tag_row_free;
  assign u_dut.u_repl_ram.free_word = repl_row_free;

  assign watch = u_dut.u_sfl_tag_pipe_own_chk.watch_q;
  assign mshr_held = u_dut.u_sfl_tag_pipe_own_chk.mshr_held_q;
  assign tracker_held = u_dut.u_sfl_tag_pipe_own_chk.tracker_held_q;

  // INGRESS
  // The set interlock: the op at P0 shares no set with an op in P1 to P3.
  always_comb
    assume (!ingress_pipe_op_p0.valid ||
      ((!u_dut.stage_p1_q.op.valid || u_dut.stage_p1_q.set != u_dut.set_p0) &&
       (!u_dut.stage_p2_q.base.op.valid || u_dut.stage_p2_q.base.set != u_dut.set_p0) &&
       (!u_dut.stage_p3_q.base.base.op.valid || u_dut.stage_p3_q.base.base.set != u_dut.set_p0)));

  // MSHR TABLE
  // A lookup of the watched line hits while an MSHR holds it. An MSHR holds its line until the
  // cycle after its freed pulse. A lookup by set and way is left free.
  always_comb
    assume (!(pipe_mshr_lookup_p1.valid && !pipe_mshr_lookup_p1.by_way &&
              pipe_mshr_lookup_p1.addr == watch && mshr_held != '0) || mshr_pipe_lookup_p1.hit);

  // WRITE TRACKER
  // A tracker entry holds its line until its B response, and the freed pulse comes a cycle after
  // the B. The entries that hold the watched line are modelled, the pulses of the others are free.
  assign tracker_b_onehot = tracker_b_valid ? (TrackerEntries'(1) << tracker_b_index) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_live_q    <= '0;
      tracker_b_pulse_q <= '0;
    end else begin
      for (int j = 0; j < TrackerEntries; j++) begin
        if (pipe_wbb_alloc_p3.valid && pipe_wbb_alloc_p3.tracker == TrackerBits'(j)) begin
          tracker_live_q[j] <= pipe_wbb_alloc_p3.addr == watch;
        end else if (tracker_b_onehot[j]) begin
          tracker_live_q[j] <= 1'b0;
        end
      end
      tracker_b_pulse_q <= tracker_b_onehot;
    end
  end

  always_comb begin
    wake = wake_free;
    wake.tracker_freed = (wake_free.tracker_freed & ~tracker_held) | tracker_b_pulse_q;
  end

  // The checker releases an entry at its freed pulse, a cycle after this model does at the B.
  always_comb
    if (rst_n)
      assert ((tracker_live_q & ~tracker_held) == '0 &&
              (tracker_held & ~(tracker_live_q | tracker_b_pulse_q)) == '0);

  always_comb
    assume (!(tracker_b_valid && pipe_wbb_alloc_p3.valid &&
      pipe_wbb_alloc_p3.tracker == tracker_b_index));
  // The free counts are left free, and the ready flags are their compares (wbb proof, count task).
  always_comb
    assume (wbb_pipe_free.ready.any == (wbb_pipe_free.wb_free >= (WbBits + 1)'(1) &&
                                        wbb_pipe_free.tracker_free >= (TrackerBits + 1)'(1)) &&
            wbb_pipe_free.ready.reserve == (wbb_pipe_free.wb_free >= (WbBits + 1)'(2) &&
                                            wbb_pipe_free.tracker_free >= (TrackerBits + 1)'(2)) &&
            wbb_pipe_free.ready.keep ==
            (wbb_pipe_free.wb_free >= (WbBits + 1)'(MaintWbKeep + 1) &&
             wbb_pipe_free.tracker_free >= (TrackerBits + 1)'(MaintTrackerKeep + 1)) &&
            wbb_pipe_free.ready.keep_reserve ==
            (wbb_pipe_free.wb_free >= (WbBits + 1)'(MaintWbKeep + 2) &&
             wbb_pipe_free.tracker_free >= (TrackerBits + 1)'(MaintTrackerKeep + 2)));

  // The tracker compares its own copy of the P1 op, which equals the op in P1.
  always_comb
    assume (!(u_dut.mesh_known_p1 && u_dut.op_p1.req.addr == watch && tracker_live_q != '0) ||
            wbb_pipe_lookup_p1.hit);

endmodule
