// Tag pipeline: P0 launch, P1 tag check, P2 resolve and P3 commit.
module sfl_tag_pipe
  import sfl_pkg::*;
  import sfl_tag_pipe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION AND STATUS
    input  cfg_t          cfg,
    input  logic          regs_pipe_commit_req,
    output logic          pipe_regs_commit_ack,
    // verilator lint_off UNUSEDSIGNAL
    input  maint_status_t maint_status,          // disabled, disabling and busy only
    // verilator lint_on UNUSEDSIGNAL
    input  logic          pred_srrip_force,

    // ISSUE SLOT AND OUTCOMES
    input  pipe_op_t       ingress_pipe_op_p0,
    output req_outcome_t   pipe_ingress_outcome_p3,
    output maint_outcome_t pipe_maint_outcome_p3,
    output logic           pipe_ingress_hold,
    input  starve_hold_t   ingress_pipe_starve,

    // STALL
    input  logic data_pipe_stall_req,
    input  logic ingress_pipe_stall_req,
    output logic pipe_stall,

    // RESPONSE UNIT
    output logic  [OpcodeBits-1:0] pipe_rsp_opcode_p0,
    output part_t                  pipe_rsp_partition_p0,
    input  part_t                  rsp_pipe_partition_p1,
    output logic                   pipe_rsp_slot_reserve_p0,
    output logic                   pipe_rsp_slot_release_p3,
    input  logic                   rsp_pipe_slot_available,

    // MSHRS
    output mshr_lookup_req_t              pipe_mshr_lookup_p1,
    input  mshr_lookup_t                  mshr_pipe_lookup_p1,
    output mshr_check_t                   pipe_mshr_check_p2,
    input  logic                          mshr_pipe_join_ok_p3,
    output mshr_cmd_t                     pipe_mshr_cmd_p3,
    input  mshr_index_t                   mshr_pipe_free_index,
    input  logic             [MshrBits:0] mshr_pipe_free_count,

    // WRITE-BACK BUFFER AND TRACKER
    output lookup_t         pipe_wbb_lookup_p0,
    input  tracker_lookup_t wbb_pipe_lookup_p1,
    input  wbb_free_t       wbb_pipe_free,
    output wb_alloc_t       pipe_wbb_alloc_p3,

    // DATA ARRAY
    output data_cmd_t pipe_data_cmd_p3,

    // VICTIM SELECTOR AND PARTITIONS
    output victim_req_t       pipe_victim_req_p2,
    input  victim_result_t    victim_pipe_result_p3,
    output occupancy_update_t pipe_part_update_p3,
    input  partition_flags_t  part_flags,

    // PREDICTOR AND SAMPLER
    output pred_lookup_t    pipe_pred_lookup_p1,
    input  pred_row_data_t  pred_pipe_row_p2,
    output sampler_access_t pipe_sampler_access_p3,

    // RETRY WAKE-UP EVENTS
    // verilator lint_off UNUSEDSIGNAL
    input wake_t wake,  // freed pulses only
    // verilator lint_on UNUSEDSIGNAL

    // ERRORS
    output err_event_t pipe_err_event
);

  // STALL
  logic pipe_advance;

  assign pipe_stall   = data_pipe_stall_req || ingress_pipe_stall_req;
  assign pipe_advance = !pipe_stall;

  // P0 LAUNCH
  pipe_op_t   op_p0;
  line_addr_t addr_p0;
  set_t       set_p0;
  logic       mesh_p0;
  stage_p1_t  stage_p1_d;
  stage_p1_t  stage_p1_q;

  assign op_p0 = ingress_pipe_op_p0;
  assign mesh_p0 = op_p0.valid && !op_p0.is_maint;
  assign addr_p0 = op_p0.is_maint ? op_p0.maint.addr : op_p0.req.addr;
  assign set_p0 = (op_p0.is_maint && op_p0.maint.kind != MOP_ADDR) ? op_p0.maint.set : line_set(
      addr_p0
  );

  assign pipe_rsp_slot_reserve_p0 = mesh_p0 && pipe_advance && rsp_pipe_slot_available;

  always_comb begin
    stage_p1_d = '0;
    stage_p1_d.op = op_p0;
    stage_p1_d.set = set_p0;
    stage_p1_d.tag = line_tag(addr_p0);
    stage_p1_d.kind = mesh_p0 ? decode_kind(op_p0.req.opcode) : '0;
    stage_p1_d.slot_ok = pipe_rsp_slot_reserve_p0;
  end

  // The write tracker and the response unit keep their own copies of the P1 lookups, loaded with
  // the same enable.
  assign pipe_rsp_opcode_p0 = op_p0.req.opcode;
  assign pipe_rsp_partition_p0 = op_p0.req.partition;

  always_comb begin
    pipe_wbb_lookup_p0 = '0;
    pipe_wbb_lookup_p0.valid = mesh_p0 && !stage_p1_d.kind.unknown;
    pipe_wbb_lookup_p0.addr = op_p0.req.addr;
    pipe_wbb_lookup_p0.set = set_p0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_p1_q <= '0;
    end else if (pipe_advance) begin
      stage_p1_q <= stage_p1_d;
    end
  end

  // TAG AND REPLACEMENT RAMS
  logic                       ram_rd_en_p0;
  tag_row_t                   tag_ram_rd_data_p1;
  logic                       tag_ram_wr_en_p3;
  logic      [TagRowBits-1:0] tag_ram_wr_mask_p3;
  tag_row_t                   tag_ram_wr_data_p3;
  repl_row_t                  repl_ram_rd_data_p1;
  logic                       repl_ram_wr_en_p3;
  repl_row_t                  repl_ram_wr_data_p3;
  set_t                       ram_wr_set_p3;

  assign ram_rd_en_p0 = op_p0.valid && pipe_advance;

  sfl_ram_1r1w #(
      .DEPTH(Sets),
      .WIDTH(TagRowBits)
  ) u_tag_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en_p0),
      .rd_addr(set_p0),
      .rd_data(tag_ram_rd_data_p1),
      .wr_en  (tag_ram_wr_en_p3),
      .wr_addr(ram_wr_set_p3),
      .wr_mask(tag_ram_wr_mask_p3),
      .wr_data(tag_ram_wr_data_p3)
  );

  sfl_ram_1r1w #(
      .DEPTH(Sets),
      .WIDTH(ReplRowBits)
  ) u_repl_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en_p0),
      .rd_addr(set_p0),
      .rd_data(repl_ram_rd_data_p1),
      .wr_en  (repl_ram_wr_en_p3),
      .wr_addr(ram_wr_set_p3),
      .wr_mask({ReplRowBits{1'b1}}),
      .wr_data(repl_ram_wr_data_p3)
  );

  // P1 TAG CHECK
  // the op is taken whole and only some fields are read
  // verilator lint_off UNUSEDSIGNAL
  pipe_op_t   op_p1;
  // verilator lint_on UNUSEDSIGNAL
  logic       mesh_known_p1;
  logic       maint_check_p1;
  way_mask_t  check_mask_p1;
  tag_words_t fixed_word_p1;
  way_mask_t  ce_p1;
  way_mask_t  ue_p1;
  way_mask_t  match_p1;
  part_t      part_p1;
  stage_p2_t  stage_p2_d;
  stage_p2_t  stage_p2_q;

  assign op_p1 = stage_p1_q.op;
  assign mesh_known_p1 = op_p1.valid && !op_p1.is_maint && !stage_p1_q.kind.unknown;
  assign maint_check_p1 = op_p1.valid && op_p1.is_maint && op_p1.maint.kind != MOP_INIT;
  assign check_mask_p1 = (mesh_known_p1 || maint_check_p1) ? ~maint_status.disabled : '0;

  sfl_tag_ecc u_tag_ecc (
      .tag_ram_row_p1   (tag_ram_rd_data_p1),
      .req_tag_p1       (stage_p1_q.tag),
      .check_mask_p1    (check_mask_p1),
      .ecc_fixed_word_p1(fixed_word_p1),
      .ecc_ce_p1        (ce_p1),
      .ecc_ue_p1        (ue_p1),
      .ecc_match_p1     (match_p1)
  );

  always_comb begin
    pipe_mshr_lookup_p1 = '0;
    pipe_mshr_lookup_p1.valid = mesh_known_p1 || maint_check_p1;
    pipe_mshr_lookup_p1.by_way = op_p1.is_maint && op_p1.maint.kind != MOP_ADDR;
    pipe_mshr_lookup_p1.way = op_p1.maint.way;
    pipe_mshr_lookup_p1.addr = op_p1.is_maint ? op_p1.maint.addr : op_p1.req.addr;
    pipe_mshr_lookup_p1.set = stage_p1_q.set;
  end

  // stash partition override in the response unit
  assign part_p1 = rsp_pipe_partition_p1;

  // predictor row, read only when the row moves into P2 with its op
  always_comb begin
    pipe_pred_lookup_p1 = '0;
    pipe_pred_lookup_p1.valid = mesh_known_p1 && pipe_advance;
    pipe_pred_lookup_p1.row = {
      cfg.part_group[part_p1], pred_fold(op_p1.req.signature, op_p1.req.prefetch)
    };
  end

  always_comb begin
    stage_p2_d = '0;
    stage_p2_d.base = stage_p1_q;
    stage_p2_d.part = part_p1;
    stage_p2_d.group = cfg.part_group[part_p1];
    stage_p2_d.checked = check_mask_p1;
    stage_p2_d.disabling = maint_status.disabling;
    stage_p2_d.word = fixed_word_p1;
    stage_p2_d.ce = ce_p1;
    stage_p2_d.ue = ue_p1;
    stage_p2_d.match = match_p1;
    if (pipe_mshr_lookup_p1.valid) stage_p2_d.mshr = mshr_pipe_lookup_p1;
    if (mesh_known_p1) stage_p2_d.tracker = wbb_pipe_lookup_p1;
    stage_p2_d.repl = repl_ram_rd_data_p1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_p2_q <= '0;
    end else if (pipe_advance) begin
      stage_p2_q <= stage_p2_d;
    end
  end

  // P2 RESOLVE
  typedef struct packed {
    logic           fresh;  // first cycle of the op in P2
    pred_row_data_t row;
  } pred_hold_t;

  pred_hold_t                      pred_hold_q;
  pred_hold_t                      pred_hold_d;
  pred_row_data_t                  pred_row_p2;
  logic                            learned_p2;
  logic           [Partitions-1:0] leader_learned_p2;
  logic           [Partitions-1:0] leader_srrip_p2;
  commit_prep_t                    prep_p2;
  stage_p3_t                       stage_p3_d;
  stage_p3_t                       stage_p3_q;

  // the predictor answers in the first P2 cycle only, so a stalled op keeps
  // its own copy of the row
  assign pred_row_p2 = pred_hold_q.fresh ? pred_pipe_row_p2 : pred_hold_q.row;
  assign pred_hold_d.fresh = pipe_advance;
  assign pred_hold_d.row = pred_row_p2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_hold_q <= '0;
    end else if (pred_hold_q.fresh || pipe_advance) begin
      pred_hold_q <= pred_hold_d;
    end
  end

  sfl_tag_resolve u_tag_resolve (
      .stage_p2                 (stage_p2_q),
      .pred_row_p2              (pred_row_p2),
      .cfg                      (cfg),
      .pred_srrip_force         (pred_srrip_force),
      .part_flags               (part_flags),
      .resolve_learned_p2       (learned_p2),
      .resolve_leader_learned_p2(leader_learned_p2),
      .resolve_leader_srrip_p2  (leader_srrip_p2),
      .pipe_victim_req_p2       (pipe_victim_req_p2)
  );

  sfl_tag_prepare u_tag_prepare (
      .stage_p2         (stage_p2_q),
      .prepare_commit_p2(prep_p2)
  );

  // MSHR JOIN CHECK
  // The MSHR file checks the entry of a P1 hit while the op is in P2 and keeps the result for P3.
  always_comb begin
    pipe_mshr_check_p2 = '0;
    pipe_mshr_check_p2.valid = stage_p2_q.base.op.valid && !stage_p2_q.base.op.is_maint &&
        stage_p2_q.mshr.hit;
    pipe_mshr_check_p2.advance = pipe_advance;
    pipe_mshr_check_p2.index = stage_p2_q.mshr.index;
    pipe_mshr_check_p2.addr = stage_p2_q.base.op.req.addr;
    pipe_mshr_check_p2.is_write = stage_p2_q.base.kind.write_full ||
        stage_p2_q.base.kind.write_partial || stage_p2_q.base.kind.stash;
  end

  always_comb begin
    stage_p3_d = '0;
    stage_p3_d.base = stage_p2_q;
    stage_p3_d.learned = learned_p2;
    stage_p3_d.leader_learned = leader_learned_p2;
    stage_p3_d.leader_srrip = leader_srrip_p2;
    stage_p3_d.pred = pred_row_p2;
    stage_p3_d.prep = prep_p2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_p3_q <= '0;
    end else if (pipe_advance) begin
      stage_p3_q <= stage_p3_d;
    end
  end

  // WAKE-UPS BETWEEN LOOKUP AND COMMIT
  // An MSHR or tracker entry matched at P1 can be freed before P3. Its pulse
  // then comes too early for the entry to see it, so the retry goes out
  // without a wait.
  freed_seen_t freed_p2_q;
  freed_seen_t freed_p2_d;
  freed_seen_t freed_p3_q;
  freed_seen_t freed_p3_d;
  freed_seen_t freed_seen_p3;

  always_comb begin
    if (pipe_advance) begin
      freed_p2_d.mshr = wake.mshr_freed[mshr_pipe_lookup_p1.index];
      freed_p2_d.tracker = wake.tracker_freed[wbb_pipe_lookup_p1.index];
      freed_p3_d.mshr = freed_p2_q.mshr || wake.mshr_freed[stage_p2_q.mshr.index];
      freed_p3_d.tracker = freed_p2_q.tracker || wake.tracker_freed[stage_p2_q.tracker.index];
    end else begin
      freed_p2_d.mshr = freed_p2_q.mshr || wake.mshr_freed[stage_p2_q.mshr.index];
      freed_p2_d.tracker = freed_p2_q.tracker || wake.tracker_freed[stage_p2_q.tracker.index];
      freed_p3_d.mshr = freed_p3_q.mshr || wake.mshr_freed[stage_p3_q.base.mshr.index];
      freed_p3_d.tracker = freed_p3_q.tracker || wake.tracker_freed[stage_p3_q.base.tracker.index];
    end
    freed_seen_p3.mshr = freed_p3_q.mshr || wake.mshr_freed[stage_p3_q.base.mshr.index];
    freed_seen_p3.tracker = freed_p3_q.tracker || wake.tracker_freed[stage_p3_q.base.tracker.index];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_p2_q <= '0;
      freed_p3_q <= '0;
    end else begin
      freed_p2_q <= freed_p2_d;
      freed_p3_q <= freed_p3_d;
    end
  end

  // RETRY FOR LACK OF A CLASS
  // The request table marks a retried entry from its outcome register, so its hold names the
  // entry two cycles after this P3. The retry is kept here for the cycle between, with its entry
  // one-hot, so that the commit finds its ahead bit through an AND-OR rather than a 32-way mux.
  starve_retry_t starve_retry_q;
  starve_retry_t starve_retry_d;
  logic          starve_retry_en;

  always_comb begin
    starve_retry_d.mshr = pipe_ingress_outcome_p3.valid && pipe_ingress_outcome_p3.outcome.retry &&
                          pipe_ingress_outcome_p3.outcome.wait_kind == WAIT_ANY_MSHR;
    starve_retry_d.wb = pipe_ingress_outcome_p3.valid && pipe_ingress_outcome_p3.outcome.retry &&
                        pipe_ingress_outcome_p3.outcome.wait_kind == WAIT_ANY_WB;
    starve_retry_d.entry_onehot = {{(ReqEntries - 1) {1'b0}}, 1'b1} << pipe_ingress_outcome_p3.entry;
  end

  assign starve_retry_en = starve_retry_d.mshr || starve_retry_d.wb ||
                           starve_retry_q.mshr || starve_retry_q.wb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) starve_retry_q <= '0;
    else if (starve_retry_en) starve_retry_q <= starve_retry_d;
  end

  // P3 COMMIT
  logic          commit_fire_p3;
  tag_op_write_t tag_write_p3;
  tag_repair_t   repair_p3;
  repl_op_t      repl_op_p3;
  way_mask_t     way_valid_p3;
  logic          init_p3;

  assign commit_fire_p3 = stage_p3_q.base.base.op.valid && pipe_advance;
  assign ram_wr_set_p3  = stage_p3_q.base.base.set;

  sfl_tag_commit u_tag_commit (
      .stage_p3                (stage_p3_q),
      .commit_fire_p3          (commit_fire_p3),
      .victim_pipe_result_p3   (victim_pipe_result_p3),
      .freed_seen_p3           (freed_seen_p3),
      .mshr_pipe_join_ok_p3    (mshr_pipe_join_ok_p3),
      .mshr_pipe_free_index    (mshr_pipe_free_index),
      .mshr_pipe_free_count    (mshr_pipe_free_count),
      .wbb_pipe_free           (wbb_pipe_free),
      .maint_busy_p3           (maint_status.busy),
      .slot_available_p3       (rsp_pipe_slot_available),
      .starve_state            (ingress_pipe_starve),
      .starve_retry            (starve_retry_q),
      .pipe_ingress_outcome_p3 (pipe_ingress_outcome_p3),
      .pipe_maint_outcome_p3   (pipe_maint_outcome_p3),
      .pipe_mshr_cmd_p3        (pipe_mshr_cmd_p3),
      .pipe_wbb_alloc_p3       (pipe_wbb_alloc_p3),
      .pipe_data_cmd_p3        (pipe_data_cmd_p3),
      .pipe_part_update_p3     (pipe_part_update_p3),
      .pipe_sampler_access_p3  (pipe_sampler_access_p3),
      .pipe_rsp_slot_release_p3(pipe_rsp_slot_release_p3),
      .pipe_err_event          (pipe_err_event),
      .commit_tag_write_p3     (tag_write_p3),
      .commit_repair_p3        (repair_p3),
      .commit_repl_op_p3       (repl_op_p3),
      .commit_way_valid_p3     (way_valid_p3),
      .commit_init_p3          (init_p3)
  );

  sfl_tag_update u_tag_update (
      .tag_word_p3    (stage_p3_q.base.word),
      .tag_write_p3   (tag_write_p3),
      .tag_repair_p3  (repair_p3),
      .tag_init_p3    (init_p3),
      .tag_ram_wr_en  (tag_ram_wr_en_p3),
      .tag_ram_wr_mask(tag_ram_wr_mask_p3),
      .tag_ram_wr_data(tag_ram_wr_data_p3)
  );

  sfl_repl_update u_repl_update (
      .repl_old_p3 (stage_p3_q.base.repl),
      .way_valid_p3(way_valid_p3),
      .repl_op_p3  (repl_op_p3),
      .pred_row_p3 (stage_p3_q.pred),
      .repl_new_p3 (repl_ram_wr_data_p3)
  );

  assign repl_ram_wr_en_p3 = repl_op_p3.valid;

  // COMMIT DRAIN
  logic pipe_busy_p1_p3;

  assign pipe_busy_p1_p3 = stage_p1_q.op.valid || stage_p2_q.base.op.valid ||
                           stage_p3_q.base.base.op.valid;

  sfl_commit_drain u_commit_drain (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_pipe_commit_req(regs_pipe_commit_req),
      .pipe_busy_p1_p3     (pipe_busy_p1_p3),
      .pipe_ingress_hold   (pipe_ingress_hold),
      .pipe_regs_commit_ack(pipe_regs_commit_ack)
  );

endmodule
