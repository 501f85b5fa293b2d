// Random and directed test of the tag pipeline against a reference model of the tag state.
module tb_sfl_tag_pipe
  import sfl_pkg::*;
#(
    parameter int UsableWbs = 5
);

  // TEST SIZE
  localparam int NumSets = 4;
  localparam int NumTags = 20;
  localparam int Cycles = 40000;
  localparam int UsableMshrs = 6;
  localparam int UsableTrackers = 10;
  localparam int HitSlots = 16;

  // SECDED layout of one way in the tag RAM row
  localparam int CodeBits = TagCodeBits;

  typedef enum int {
    ERR_FREE   = 0,
    ERR_CORR   = 1,
    ERR_UNCORR = 2
  } inject_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT SIGNALS
  cfg_t                                   cfg;
  logic                                   regs_pipe_commit_req;
  logic                                   pipe_regs_commit_ack;
  maint_status_t                          maint_status;
  logic                                   pred_srrip_force;
  pipe_op_t                               op_p0;
  req_outcome_t                           pipe_ingress_outcome_p3;
  maint_outcome_t                         pipe_maint_outcome_p3;
  logic                                   pipe_ingress_hold;
  logic                                   data_pipe_stall_req;
  logic                                   ingress_pipe_stall_req;
  logic                                   pipe_stall;
  logic              [    OpcodeBits-1:0] pipe_rsp_opcode_p0;
  part_t                                  pipe_rsp_partition_p0;
  part_t                                  rsp_pipe_partition_p1;
  logic                                   pipe_rsp_slot_reserve_p0;
  logic                                   pipe_rsp_slot_release_p3;
  logic                                   rsp_pipe_slot_available;
  mshr_lookup_req_t                       pipe_mshr_lookup_p1;
  mshr_lookup_t                           mshr_pipe_lookup_p1;
  mshr_check_t                            pipe_mshr_check_p2;
  mshr_check_t                            mshr_check_p3;
  logic                                   mshr_pipe_join_ok_p3;
  mshr_cmd_t                              pipe_mshr_cmd_p3;
  mshr_index_t                            mshr_pipe_free_index;
  logic              [        MshrBits:0] mshr_pipe_free_count;
  lookup_t                                pipe_wbb_lookup_p0;
  tracker_lookup_t                        wbb_pipe_lookup_p1;
  wbb_free_t                              wbb_pipe_free;
  wb_alloc_t                              pipe_wbb_alloc_p3;
  data_cmd_t                              pipe_data_cmd_p3;
  victim_req_t                            pipe_victim_req_p2;
  victim_result_t                         victim_pipe_result_p3;
  occupancy_update_t                      pipe_part_update_p3;
  partition_flags_t                       part_flags;
  pred_lookup_t                           pipe_pred_lookup_p1;
  pred_row_data_t                         pred_pipe_row_p2;
  sampler_access_t                        pipe_sampler_access_p3;
  err_event_t                             pipe_err_event;
  wake_t                                  wake_tb;
  starve_hold_t                           starve_tb;
  logic              [         Mshrs-1:0] mshr_free_plan;
  logic              [TrackerEntries-1:0] tracker_free_plan;

  // frees are planned one cycle ahead so that their pulses come with them
  always_comb begin
    wake_tb = '0;
    wake_tb.mshr_freed = mshr_free_plan;
    wake_tb.tracker_freed = tracker_free_plan;
  end

  sfl_tag_pipe dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .regs_pipe_commit_req    (regs_pipe_commit_req),
      .pipe_regs_commit_ack    (pipe_regs_commit_ack),
      .maint_status            (maint_status),
      .pred_srrip_force        (pred_srrip_force),
      .ingress_pipe_op_p0      (op_p0),
      .pipe_ingress_outcome_p3 (pipe_ingress_outcome_p3),
      .pipe_maint_outcome_p3   (pipe_maint_outcome_p3),
      .pipe_ingress_hold       (pipe_ingress_hold),
      .ingress_pipe_starve     (starve_tb),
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
      .wake                    (wake_tb),
      .pipe_err_event          (pipe_err_event)
  );

  // SCOREBOARD
  int errors = 0;
  int checks = 0;
  int commits = 0;
  int count_outcome[string];

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 30) $display("%0t ERROR %s", $time, what);
    end
  endfunction

  // TEST SETS AND LINES
  set_t test_set[NumSets];

  initial begin
    test_set[0] = set_t'(0);  // learned leader of partition 0
    test_set[1] = set_t'(1);  // SRRIP leader of partition 0
    test_set[2] = set_t'(2);  // learned leader of partition 1
    test_set[3] = set_t'(11'h355);
  end

  function automatic tag_t pool_tag(int index);
    return tag_t'(32'h0001_0000 + index * 32'd977);
  endfunction

  function automatic line_addr_t pool_line(int set_index, int tag_index);
    return line_from_tag(pool_tag(tag_index), test_set[set_index]);
  endfunction

  function automatic int set_slot(set_t set);
    for (int i = 0; i < NumSets; i++) if (test_set[i] == set) return i;
    return -1;
  endfunction

  // REFERENCE MODEL OF THE TAG STATE
  tag_word_t                model_word [   NumSets] [Ways];
  repl_row_t                model_repl [   NumSets];
  inject_e                  model_err  [   NumSets] [Ways];
  logic      [CodeBits-1:0] model_flip [   NumSets] [Ways];
  logic                     model_known[   NumSets];
  int                       model_occ  [Partitions];

  // REQUEST TABLE MODEL
  // The bench stands in for the request table. A live entry keeps its request and its acceptance
  // number, and an entry that retries for lack of a class stays marked for it until it leaves. A
  // P3 outcome reaches the table a cycle later, and the hold a cycle after that.
  localparam int TableLive = 16;  // live entries at most

  typedef struct {
    logic valid;
    int   entry;
    logic done;
    logic lack_mshr;
    logic lack_wb;
    int   mshr_free;     // free counts that P3 saw
    int   wb_free;
    int   tracker_free;
  } table_outcome_t;

  logic           [ReqEntries-1:0] table_live;
  logic           [ReqEntries-1:0] table_in_flight;
  logic           [ReqEntries-1:0] table_lack_mshr;
  logic           [ReqEntries-1:0] table_lack_wb;
  int                              table_age       [ReqEntries];
  pipe_op_t                        table_op        [ReqEntries];
  int                              table_accepted;
  table_outcome_t                  table_outcome_d;  // outcome of the P3 at this edge
  table_outcome_t                  table_outcome_q;  // outcome of the P3 a cycle before
  starve_hold_t                    model_hold;

  assign starve_tb = model_hold;

  // Each class is held for its oldest marked entry. The ahead mask has the live entries older than
  // that one, or every live entry when none is marked. The entry of an empty hold is left random.
  function automatic starve_resv_t table_hold(logic [ReqEntries-1:0] lack);
    starve_resv_t hold;
    int first;
    first = -1;
    for (int e = 0; e < ReqEntries; e++) begin
      if (table_live[e] && lack[e] && (first < 0 || table_age[e] < table_age[first])) first = e;
    end
    hold = '0;
    hold.valid = first >= 0;
    hold.entry = req_index_t'((first >= 0) ? first : $urandom_range(0, ReqEntries - 1));
    for (int e = 0; e < ReqEntries; e++) begin
      hold.ahead[e] = table_live[e] && (first < 0 || table_age[e] < table_age[first]);
    end
    return hold;
  endfunction

  // The oldest entry that waits for a class, as P3 must see it: the entry the hold names, or the
  // entry that retried for lack of the class in the cycle before when it is older. The table
  // marks that entry only from the next cycle. -1 when no entry waits.
  function automatic int first_waiting(starve_resv_t hold, logic retried);
    int first;
    first = hold.valid ? int'(hold.entry) : -1;
    if (retried && (first < 0 || table_age[table_outcome_q.entry] < table_age[first])) begin
      first = table_outcome_q.entry;
    end
    return first;
  endfunction

  task automatic table_apply(table_outcome_t outcome);
    if (!outcome.valid) return;
    table_in_flight[outcome.entry] = 1'b0;
    if (outcome.done) begin
      table_live[outcome.entry] = 1'b0;
      table_lack_mshr[outcome.entry] = 1'b0;
      table_lack_wb[outcome.entry] = 1'b0;
    end else begin
      if (outcome.lack_mshr) table_lack_mshr[outcome.entry] = 1'b1;
      if (outcome.lack_wb) table_lack_wb[outcome.entry] = 1'b1;
    end
  endtask

  // raw word as read from the RAM, errors included
  function automatic tag_word_t raw_word(int s, int w);
    logic [CodeBits-1:0] code;
    code = {model_word[s][w], TagCheckBits'(0)} ^ model_flip[s][w];
    return code[CodeBits-1:TagCheckBits];
  endfunction

  // PREDICTOR MODEL
  function automatic pred_row_data_t pred_of(pred_row_t row);
    pred_row_data_t data;
    data.miss_reuse = reuse_t'((32'(row) * 37 + 11) % 128);
    data.hit_reuse  = reuse_t'((32'(row) * 53 + 5) % 128);
    return data;
  endfunction

  function automatic etr_t etr_of(reuse_t reuse);
    int value;
    value = int'(reuse) / 8;
    if (value > 7) value = 7;
    return etr_t'(value);
  endfunction

  function automatic logic [3:0] bypass_of(reuse_t reuse);
    return (int'(reuse) >= 96) ? 4'd8 : 4'd0;
  endfunction

  // OPERATION RECORD THROUGH THE STAGES
  typedef struct {
    logic            valid;
    pipe_op_t        op;
    set_t            set;
    int              slot;
    logic            slot_ok;
    mshr_lookup_t    mshr;
    tracker_lookup_t tracker;
    way_mask_t       disabled;
    way_mask_t       disabling;
    part_t           part;
    group_t          group;
    logic            learned;
    pred_row_data_t  pred;
    logic            srrip_force;    // predictor force seen at P2
    logic            mshr_freed;     // its MSHR freed since the P1 lookup
    logic            tracker_freed;  // its tracker entry freed since the P1 lookup
  } rec_t;

  rec_t                            st_p0;
  rec_t                            st_p1;
  rec_t                            st_p2;
  rec_t                            st_p3;

  // NEIGHBOUR STATE
  logic       [         Mshrs-1:0] mshr_busy;
  logic       [         Mshrs-1:0] mshr_pending;
  logic       [         Mshrs-1:0] mshr_bypass;
  line_addr_t                      mshr_line        [         Mshrs];
  set_t                            mshr_set         [         Mshrs];
  way_t                            mshr_way         [         Mshrs];
  int                              mshr_targets     [         Mshrs];
  logic       [TrackerEntries-1:0] tracker_busy;
  line_addr_t                      tracker_line     [TrackerEntries];
  logic       [     WbEntries-1:0] wb_busy;
  int                              slots_free;
  int                              slots_held;
  logic                            slot_block;
  int                              mshr_shown;     // free MSHRs shown at most
  int                              wb_shown;       // free write-back entries shown at most
  int                              mshr_delay;     // cycles before the hiding starts
  int                              mshr_hide;      // cycles left with no free MSHR shown
  int                              wb_delay;
  int                              wb_hide;
  logic                            light;          // MSHRs and trackers free sooner
  cfg_t                            cfg_shadow;
  int                              commit_wait;

  // MSHR CAMS
  always_comb begin
    mshr_pipe_lookup_p1 = '0;
    for (int i = 0; i < Mshrs; i++) begin
      if (pipe_mshr_lookup_p1.by_way ? (mshr_busy[i] && !mshr_bypass[i] &&
              mshr_set[i] == pipe_mshr_lookup_p1.set && mshr_way[i] == pipe_mshr_lookup_p1.way)
          : (mshr_busy[i] && mshr_line[i] == pipe_mshr_lookup_p1.addr)) begin
        mshr_pipe_lookup_p1.hit   = 1'b1;
        mshr_pipe_lookup_p1.index = mshr_index_t'(i);
      end
      if (mshr_busy[i] && !mshr_bypass[i] && mshr_set[i] == pipe_mshr_lookup_p1.set) begin
        mshr_pipe_lookup_p1.reserved_ways[mshr_way[i]] = 1'b1;
      end
    end
  end

  // The check moves to P3 with its op and is answered from the entry as it stands in P3.
  always_ff @(posedge clk) begin
    if (pipe_mshr_check_p2.advance) mshr_check_p3 <= pipe_mshr_check_p2;
  end

  always_comb begin
    int i;
    i = int'(mshr_check_p3.index);
    mshr_pipe_join_ok_p3 = mshr_check_p3.valid && mshr_busy[i] && mshr_pending[i] &&
                           mshr_line[i] == mshr_check_p3.addr && mshr_targets[i] < 8 &&
                           !(mshr_bypass[i] && mshr_check_p3.is_write);
  end

  always_comb begin
    mshr_pipe_free_count = '0;
    mshr_pipe_free_index = '0;
    for (int i = UsableMshrs - 1; i >= 0; i--) begin
      if (!mshr_busy[i]) mshr_pipe_free_index = mshr_index_t'(i);
    end
    for (int i = 0; i < UsableMshrs; i++) begin
      if (!mshr_busy[i] && int'(mshr_pipe_free_count) < mshr_shown) mshr_pipe_free_count++;
    end
  end

  // TRACKER CAM AND FREE COUNTS
  // The tracker compares its own copy of the P1 lookup, loaded from P0 with the pipeline's enable.
  lookup_t wbb_lookup_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wbb_lookup_p1 <= '0;
    else if (!pipe_stall) wbb_lookup_p1 <= pipe_wbb_lookup_p0;
  end

  always_comb begin
    wbb_pipe_lookup_p1 = '0;
    for (int i = 0; i < TrackerEntries; i++) begin
      if (wbb_lookup_p1.valid && tracker_busy[i] && tracker_line[i] == wbb_lookup_p1.addr) begin
        wbb_pipe_lookup_p1.hit   = 1'b1;
        wbb_pipe_lookup_p1.index = tracker_index_t'(i);
      end
    end
  end

  always_comb begin
    wbb_pipe_free = '0;
    for (int i = UsableWbs - 1; i >= 0; i--)
    if (!wb_busy[i]) wbb_pipe_free.wb_index = wb_index_t'(i);
    for (int i = UsableTrackers - 1; i >= 0; i--) begin
      if (!tracker_busy[i]) wbb_pipe_free.tracker_index = tracker_index_t'(i);
    end
    for (int i = 0; i < UsableWbs; i++) begin
      if (!wb_busy[i] && int'(wbb_pipe_free.wb_free) < wb_shown) wbb_pipe_free.wb_free++;
    end
    for (int i = 0; i < UsableTrackers; i++) if (!tracker_busy[i]) wbb_pipe_free.tracker_free++;
    wbb_pipe_free.ready.any = wbb_pipe_free.wb_free >= 1 && wbb_pipe_free.tracker_free >= 1;
    wbb_pipe_free.ready.reserve = wbb_pipe_free.wb_free >= 2 && wbb_pipe_free.tracker_free >= 2;
    wbb_pipe_free.ready.keep = wbb_pipe_free.wb_free >= MaintWbKeep + 1 &&
        wbb_pipe_free.tracker_free >= MaintTrackerKeep + 1;
    wbb_pipe_free.ready.keep_reserve = wbb_pipe_free.wb_free >= MaintWbKeep + 2 &&
        wbb_pipe_free.tracker_free >= MaintTrackerKeep + 2;
  end

  // RESPONSE UNIT
  // The override answers from its own copy of the P1 request, loaded like the tracker's.
  logic [OpcodeBits-1:0] rsp_opcode_p1;
  part_t                 rsp_partition_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_opcode_p1    <= '0;
      rsp_partition_p1 <= '0;
    end else if (!pipe_stall) begin
      rsp_opcode_p1    <= pipe_rsp_opcode_p0;
      rsp_partition_p1 <= pipe_rsp_partition_p0;
    end
  end

  assign rsp_pipe_partition_p1 = (rsp_opcode_p1 == OP_STASH && cfg.stash_override) ?
                                 cfg.stash_partition : rsp_partition_p1;
  assign rsp_pipe_slot_available = slots_free > 0 && !slot_block;

  // TAG RAM ACCESS FOR CHECKS AND INJECTION
  set_t compare_set;
  logic compare_pending;
  logic [Ways-1:0] compare_bad_code;

  for (genvar w = 0; w < Ways; w++) begin : g_code_check
    logic [TagWordBits-1:0] fixed;
    logic corrected;
    logic uncorrectable;
    logic poisoned;
    logic [CodeBits-1:0] code;

    assign code = dut.u_tag_ram.g_flop.mem[compare_set][w*CodeBits+:CodeBits];

    sfl_secded_dec #(
        .DATA_W(TagWordBits)
    ) u_dec (
        .data         (code[CodeBits-1:TagCheckBits]),
        .check        (code[TagCheckBits-1:0]),
        .data_fixed   (fixed),
        .corrected    (corrected),
        .uncorrectable(uncorrectable),
        .poisoned     (poisoned)
    );

    assign compare_bad_code[w] = corrected || uncorrectable || poisoned;
  end

  // RANDOM LEGAL VICTIM CHOICE
  function automatic victim_result_t pick_victim(victim_req_t req);
    victim_result_t result;
    way_mask_t candidates;
    way_mask_t invalid;
    int count;
    int pick;
    result = '0;
    candidates = ~req.excluded;
    invalid = candidates & ~req.way_valid;
    if (candidates == '0 || $urandom_range(0, 9) == 0) return result;
    result.found = 1'b1;
    pick = $urandom_range(0, 3);
    if (invalid != '0 && pick < 2) begin
      for (int w = Ways - 1; w >= 0; w--) if (invalid[w]) result.way = way_t'(w);
    end else if (invalid != '0 && pick == 2) begin
      // highest invalid way, which may be an uncorrectable way above the lowest
      for (int w = 0; w < Ways; w++) if (invalid[w]) result.way = way_t'(w);
    end else begin
      count = $countones(candidates);
      pick  = $urandom_range(0, count - 1);
      for (int w = 0; w < Ways; w++) begin
        if (candidates[w]) begin
          if (pick == 0) result.way = way_t'(w);
          pick--;
        end
      end
    end
    result.way_onehot = way_mask_t'(1) << result.way;
    result.victim_valid = req.way_valid[result.way];
    result.bypass = req.may_bypass && $urandom_range(0, 2) == 0;
    result.srrip_age = result.victim_valid ? rrpv_t'($urandom_range(0, 3)) : '0;
    return result;
  endfunction

  // EXPECTED VIEW OF A SET
  function automatic way_mask_t model_checked(rec_t r);
    logic mesh_known;
    logic maint_check;
    mesh_known  = r.op.valid && !r.op.is_maint && r.op.req.opcode <= 3'd3;
    maint_check = r.op.valid && r.op.is_maint && r.op.maint.kind != MOP_INIT;
    return (mesh_known || maint_check) ? ~r.disabled : '0;
  endfunction

  function automatic way_mask_t model_ue(rec_t r);
    way_mask_t mask;
    way_mask_t checked;
    checked = model_checked(r);
    for (int w = 0; w < Ways; w++) mask[w] = checked[w] && model_err[r.slot][w] == ERR_UNCORR;
    return mask;
  endfunction

  function automatic way_mask_t model_ce(rec_t r);
    way_mask_t mask;
    way_mask_t checked;
    checked = model_checked(r);
    for (int w = 0; w < Ways; w++) mask[w] = checked[w] && model_err[r.slot][w] == ERR_CORR;
    return mask;
  endfunction

  function automatic way_mask_t model_valid(rec_t r);
    way_mask_t mask;
    way_mask_t checked;
    way_mask_t ue;
    checked = model_checked(r);
    ue = model_ue(r);
    for (int w = 0; w < Ways; w++) mask[w] = checked[w] && !ue[w] && model_word[r.slot][w].valid;
    return mask;
  endfunction

  function automatic way_mask_t model_match(rec_t r, tag_t tag);
    way_mask_t mask;
    way_mask_t valid;
    valid = model_valid(r);
    for (int w = 0; w < Ways; w++) mask[w] = valid[w] && model_word[r.slot][w].tag == tag;
    return mask;
  endfunction

  function automatic int lowest(way_mask_t mask);
    for (int w = 0; w < Ways; w++) if (mask[w]) return w;
    return 0;
  endfunction

  function automatic logic expect_learned(rec_t r);
    if (pred_srrip_force) return 1'b0;
    if (cfg.policy_mode == PolicySrrip) return 1'b0;
    if (cfg.policy_mode == PolicyLearned) return 1'b1;
    if (is_learned_leader(r.set, r.part)) return 1'b1;
    if (is_srrip_leader(r.set, r.part)) return 1'b0;
    return part_flags.learned[r.part];
  endfunction

  // P2 CHECK OF THE VICTIM REQUEST
  task automatic check_victim_req(rec_t r);
    victim_req_t exp;
    logic read;
    logic mesh_known;
    tag_t tag;
    way_mask_t match;
    mesh_known = r.op.valid && !r.op.is_maint && r.op.req.opcode <= 3'd3;
    read = r.op.req.opcode == OP_READ;
    tag = line_tag(r.op.req.addr);
    match = model_match(r, tag);
    exp = '0;
    exp.valid = mesh_known && !r.mshr.hit && match == '0;
    check(pipe_victim_req_p2.valid == exp.valid, "victim request valid");
    if (!exp.valid) return;
    exp.requester = r.part;
    exp.learned = expect_learned(r);
    exp.may_bypass = read && exp.learned && cfg.bypass_enable;
    exp.bypass_value = bypass_of(r.pred.miss_reuse);
    exp.way_valid = model_valid(r);
    for (int w = 0; w < Ways; w++) begin
      exp.owner[w] = (model_err[r.slot][w] == ERR_UNCORR) ? raw_word(r.slot, w).partition :
          model_word[r.slot][w].partition;
    end
    exp.repl = model_repl[r.slot].way;
    exp.excluded = r.disabled | r.disabling | r.mshr.reserved_ways;
    check(pipe_victim_req_p2 == exp, $sformatf(
          "victim request set %0h: got %h exp %h", r.set, pipe_victim_req_p2, exp));
  endtask

  // An op refused a class only for an entry that retried for lack of it in the cycle before. The
  // run must see such an op for each class right after a free, and with a holder younger than
  // the retried entry.
  int kept_after_free[2];  // by class, MSHR and write-back
  int kept_older[2];

  task automatic count_kept(logic wb, logic held, logic freed);
    string name;
    name = wb ? "write-back kept for a retry" : "MSHR kept for a retry";
    if (held) name = {name, ", older than the holder"};
    else name = {name, ", no holder"};
    if (freed) name = {name, ", after a free"};
    count_outcome[name]++;
    if (freed) kept_after_free[wb]++;
    if (held) kept_older[wb]++;
  endtask

  // P3 REFERENCE DECISION
  task automatic model_commit(rec_t r, victim_result_t vres, logic join_ok, mshr_index_t free_index,
                              int free_count, wbb_free_t wfree, logic busy, logic slot_available);
    logic mesh;
    logic maint;
    logic read;
    logic full;
    logic partial;
    logic stash;
    logic unknown;
    logic is_write;
    tag_t tag;
    int s;
    way_mask_t valid;
    way_mask_t match;
    way_mask_t ue;
    way_mask_t ce;
    logic hit;
    int hw;
    logic done;
    logic retry;
    wait_kind_e wait_kind;
    int wait_index;
    mshr_cmd_t exp_mshr;
    wb_alloc_t exp_wb;
    data_cmd_t exp_data;
    occupancy_update_t exp_part;
    logic exp_release;
    logic respond;
    int write_way;
    tag_word_t write_word;
    logic write_valid;
    string name;
    logic mshr_ok;
    logic wb_ok;
    int wb_floor;
    int tracker_floor;
    int first_mshr;
    int first_wb;
    logic mshr_short;
    logic wb_short;
    logic mshr_short_held;
    logic wb_short_held;
    logic mshr_ok_held;
    logic wb_ok_held;
    logic freed_mshr;
    logic freed_wb;
    int repl_kind;  // 0 none, 1 hit, 2 install, 3 access
    int repl_way;
    logic found;
    logic init;

    mesh = !r.op.is_maint;
    maint = r.op.is_maint;
    read = mesh && r.op.req.opcode == OP_READ;
    full = mesh && r.op.req.opcode == OP_WRITE_FULL;
    partial = mesh && r.op.req.opcode == OP_WRITE_PARTIAL;
    stash = mesh && r.op.req.opcode == OP_STASH;
    unknown = mesh && r.op.req.opcode > 3'd3;
    is_write = full || partial || stash;
    tag = line_tag(r.op.is_maint ? r.op.maint.addr : r.op.req.addr);
    s = r.slot;
    valid = model_valid(r);
    match = model_match(r, tag);
    ue = model_ue(r);
    ce = model_ce(r);
    hit = match != '0;
    hw = lowest(match);

    done = 0;
    retry = 0;
    wait_kind = WAIT_NONE;
    wait_index = 0;
    exp_mshr = '0;
    exp_wb = '0;
    exp_data = '0;
    exp_part = '0;
    respond = 0;
    write_valid = 0;
    write_way = 0;
    write_word = '0;
    repl_kind = 0;
    repl_way = 0;
    found = 0;
    init = 0;
    exp_data.set = r.set;

    // STARVATION HOLDS
    // An op other than the oldest waiting entry of a class sees one entry of it fewer. The same
    // decision without the entry retried a cycle before counts the cases where that entry decides.
    first_mshr = first_waiting(model_hold.mshr, table_outcome_q.lack_mshr);
    first_wb = first_waiting(model_hold.wb, table_outcome_q.lack_wb);
    mshr_short = first_mshr >= 0 && !(mesh && int'(r.op.entry) == first_mshr);
    wb_short = first_wb >= 0 && !(mesh && int'(r.op.entry) == first_wb);
    mshr_short_held = model_hold.mshr.valid && !(mesh && r.op.entry == model_hold.mshr.entry);
    wb_short_held = model_hold.wb.valid && !(mesh && r.op.entry == model_hold.wb.entry);
    freed_mshr = table_outcome_q.valid && free_count > table_outcome_q.mshr_free;
    freed_wb = table_outcome_q.valid && (int'(wfree.wb_free) > table_outcome_q.wb_free ||
                                         int'(wfree.tracker_free) > table_outcome_q.tracker_free);

    wb_floor = (mesh && busy ? MaintWbKeep : 0);
    tracker_floor = (mesh && busy ? MaintTrackerKeep : 0);
    mshr_ok = free_count > (mshr_short ? 1 : 0);
    mshr_ok_held = free_count > (mshr_short_held ? 1 : 0);
    wb_ok = int'(wfree.wb_free) > wb_floor + (wb_short ? 1 : 0) &&
            int'(wfree.tracker_free) > tracker_floor + (wb_short ? 1 : 0);
    wb_ok_held = int'(wfree.wb_free) > wb_floor + (wb_short_held ? 1 : 0) &&
                 int'(wfree.tracker_free) > tracker_floor + (wb_short_held ? 1 : 0);

    if (mesh) begin
      if (!r.slot_ok) begin
        retry = 1;
        wait_kind = slot_available ? WAIT_NONE : WAIT_HIT_SLOT;
        name = "retry_slot";
      end else if (unknown) begin
        done = 1;
        respond = 1;
        exp_data.rsp = '{RSP_COMPLETION, r.op.req.txn_id, STATUS_ERROR};
        name = "unknown";
      end else if (r.tracker.hit) begin
        retry = 1;
        wait_kind = WAIT_TRACKER;
        wait_index = int'(r.tracker.index);
        name = "retry_tracker";
      end else if (r.mshr.hit) begin
        if (join_ok) begin
          done = 1;
          exp_mshr.valid = 1;
          exp_mshr.index = r.mshr.index;
          repl_kind = 3;
          if (is_write) begin
            respond = 1;
            exp_data.rsp = '{RSP_COMPLETION, r.op.req.txn_id, STATUS_OK};
            if (hit) begin
              write_valid = 1;
              write_way = hw;
              write_word = model_word[s][hw];
              write_word.dirty = 1;
            end
          end
          name = is_write ? "join_write" : "join_read";
        end else begin
          retry = 1;
          wait_kind = WAIT_MSHR;
          wait_index = int'(r.mshr.index);
          name = "retry_mshr";
        end
      end else if (hit) begin
        done = 1;
        respond = 1;
        repl_kind = 1;
        repl_way = hw;
        exp_data.way = way_t'(hw);
        write_way = hw;
        write_word = model_word[s][hw];
        write_word.reused = 1;
        if (read) begin
          exp_data.read_line = 1;
          exp_data.rsp = '{RSP_READ_DATA, r.op.req.txn_id, STATUS_OK};
          write_valid = !model_word[s][hw].reused;
          name = "read_hit";
        end else begin
          exp_data.use_wdb = 1;
          exp_data.free_wdb = 1;
          exp_data.write_line = 1;
          exp_data.merge = partial;
          exp_data.read_line = partial;
          exp_data.rsp = '{RSP_COMPLETION, r.op.req.txn_id, STATUS_OK};
          write_valid = 1;
          write_word.dirty = 1;
          name = "write_hit";
        end
      end else begin
        logic alloc;
        logic vvalid;
        logic vdirty;
        logic need_mshr;
        logic need_wb;
        int   vw;
        alloc = vres.found && !vres.bypass;
        vw = int'(vres.way);
        vvalid = valid[vw];
        vdirty = vvalid && model_word[s][vw].dirty;
        need_mshr = read || (partial && alloc);
        need_wb = alloc ? vdirty : !read;
        if (need_mshr && !mshr_ok) begin
          retry = 1;
          wait_kind = WAIT_ANY_MSHR;
          if (mshr_ok_held) count_kept(1'b0, model_hold.mshr.valid, freed_mshr);
          name = "retry_any_mshr";
        end else if (need_wb && !wb_ok) begin
          retry = 1;
          wait_kind = WAIT_ANY_WB;
          if (wb_ok_held) count_kept(1'b1, model_hold.wb.valid, freed_wb);
          name = "retry_any_wb";
        end else begin
          done = 1;
          exp_part.miss_valid = 1;
          exp_part.miss_part = r.part;
          for (int p = 0; p < int'(Partitions); p++) begin
            exp_part.leader_learned[p] = is_learned_leader(r.set, part_t'(p)) && !r.srrip_force;
            exp_part.leader_srrip[p] = is_srrip_leader(r.set, part_t'(p)) && !r.srrip_force;
          end
          repl_kind = 3;
          if (need_mshr) begin
            exp_mshr.valid = 1;
            exp_mshr.allocate = 1;
            exp_mshr.index = free_index;
            exp_mshr.bypass = read && !alloc;
            exp_mshr.way = vres.way;
          end
          if (is_write) begin
            respond = 1;
            exp_data.rsp = '{RSP_COMPLETION, r.op.req.txn_id, STATUS_OK};
          end
          name = read ? (alloc ? "read_miss" : "read_bypass") :
                 (alloc ? "write_miss" : "write_through");
          if (alloc) begin
            exp_data.way = vres.way;
            write_valid = 1;
            write_way = vw;
            write_word = '0;
            write_word.tag = tag;
            write_word.valid = 1;
            write_word.dirty = is_write;
            write_word.partition = r.part;
            write_word.prefetched = read && r.op.req.prefetch;
            repl_kind = 2;
            repl_way = vw;
            exp_part.inc_valid = 1;
            exp_part.inc_part = r.part;
            if (vvalid) begin
              exp_part.dec_valid = 1;
              exp_part.dec_part  = model_word[s][vw].partition;
            end else if (ue[vw] && vw != lowest(ue) && raw_word(s, vw).valid) begin
              // an uncorrectable way the repair leaves alone loses its raw owner's count here
              exp_part.dec_valid = 1;
              exp_part.dec_part  = raw_word(s, vw).partition;
              count_outcome["install over an unhandled uncorrectable way"]++;
            end
            if (vdirty) begin
              exp_wb.valid = 1;
              exp_wb.addr = line_from_tag(model_word[s][vw].tag, r.set);
              exp_data.read_line = 1;
              exp_data.to_writeback = 1;
              if (vdirty) name = {name, "_dirty"};
            end
            if (full || stash) begin
              exp_data.use_wdb = 1;
              exp_data.free_wdb = 1;
              exp_data.write_line = 1;
            end
          end else if (is_write) begin
            exp_wb.valid = 1;
            exp_wb.addr = r.op.req.addr;
            exp_data.use_wdb = 1;
            exp_data.free_wdb = 1;
            exp_data.to_writeback = 1;
            exp_data.write_through = 1;
          end
        end
      end
    end else begin
      // MAINTENANCE
      case (r.op.maint.kind)
        MOP_INIT: begin
          done = 1;
          init = 1;
          name = "maint_init";
        end
        MOP_SCRUB: begin
          int w;
          done = 1;
          w = int'(r.op.maint.way);
          found = valid[w];
          exp_data.way = r.op.maint.way;
          if (valid[w] && !r.mshr.reserved_ways[w]) begin
            exp_data.scrub = 1;
            exp_data.read_line = 1;
          end
          name = "maint_scrub";
        end
        default: begin
          int   w;
          logic present;
          logic reserved;
          w = (r.op.maint.kind == MOP_ADDR) ? hw : int'(r.op.maint.way);
          exp_data.way = way_t'(w);
          present = (r.op.maint.kind == MOP_ADDR) ? hit : valid[w];
          reserved = (r.op.maint.kind == MOP_ADDR) ? (r.mshr.hit && hit) :
                     (!r.disabled[w] && r.mshr.reserved_ways[w]);
          if (reserved) begin
            retry = 1;
            wait_kind = (r.op.maint.kind == MOP_ADDR || r.mshr.hit) ? WAIT_MSHR : WAIT_ANY_MSHR;
            wait_index = int'(r.mshr.index);
            name = "maint_retry_reserved";
          end else if (!present) begin
            done = 1;
            name = "maint_absent";
          end else begin
            logic need_wb;
            need_wb = r.op.maint.clean && model_word[s][w].dirty;
            if (need_wb && !wb_ok) begin
              retry = 1;
              wait_kind = WAIT_ANY_WB;
              if (wb_ok_held) count_kept(1'b1, model_hold.wb.valid, freed_wb);
              name = "maint_retry_wb";
            end else begin
              done  = 1;
              found = 1;
              name  = need_wb ? "maint_clean" : "maint_found";
              if (need_wb) begin
                exp_wb.valid = 1;
                exp_wb.for_maint = 1;
                exp_wb.addr = line_from_tag(model_word[s][w].tag, r.set);
                exp_data.read_line = 1;
                exp_data.to_writeback = 1;
              end
              if (r.op.maint.invalidate) begin
                write_valid = 1;
                write_way = w;
                write_word = '0;
                exp_part.dec_valid = 1;
                exp_part.dec_part = model_word[s][w].partition;
              end else if (need_wb) begin
                write_valid = 1;
                write_way = w;
                write_word = model_word[s][w];
                write_word.dirty = 0;
              end
            end
          end
        end
      endcase
    end

    // a resource freed between lookup and commit wakes the entry at once
    if ((wait_kind == WAIT_MSHR && (r.mshr_freed || wake_tb.mshr_freed[r.mshr.index])) ||
        (wait_kind == WAIT_TRACKER &&
         (r.tracker_freed || wake_tb.tracker_freed[r.tracker.index]))) begin
      wait_kind = WAIT_NONE;
      count_outcome["wake between lookup and commit"]++;
    end

    if (retry) name = name;
    count_outcome[name]++;

    // OUTCOME
    if (mesh) begin
      check(pipe_ingress_outcome_p3.valid && !pipe_maint_outcome_p3.valid, "ingress outcome valid");
      check(pipe_ingress_outcome_p3.entry == r.op.entry, "outcome entry");
      check(pipe_ingress_outcome_p3.outcome.retry == retry, $sformatf(
            "%s: retry got %0b", name, pipe_ingress_outcome_p3.outcome.retry));
      if (retry) begin
        check(pipe_ingress_outcome_p3.outcome.wait_kind == wait_kind, $sformatf(
              "%s: wait kind %s", name, pipe_ingress_outcome_p3.outcome.wait_kind.name()));
        if (wait_kind inside {WAIT_MSHR, WAIT_TRACKER}) begin
          check(int'(pipe_ingress_outcome_p3.outcome.wait_index) == wait_index, "wait index");
        end
      end
      exp_release = r.slot_ok && (retry || !respond);
      check(pipe_rsp_slot_release_p3 == exp_release, $sformatf("%s: slot release", name));
    end else begin
      check(pipe_maint_outcome_p3.valid && !pipe_ingress_outcome_p3.valid, "maint outcome valid");
      check(pipe_maint_outcome_p3.outcome.retry == retry, $sformatf(
            "%s: maint retry got %0b", name, pipe_maint_outcome_p3.outcome.retry));
      if (retry) begin
        check(pipe_maint_outcome_p3.outcome.wait_kind == wait_kind, $sformatf("%s: wait kind", name
              ));
        if (wait_kind == WAIT_MSHR) begin
          check(int'(pipe_maint_outcome_p3.outcome.wait_index) == wait_index, "maint wait index");
        end
      end else begin
        check(pipe_maint_outcome_p3.found == found, $sformatf("%s: found", name));
        check(pipe_maint_outcome_p3.wrote_back == exp_wb.valid, $sformatf("%s: wrote back", name));
        if (exp_wb.valid) begin
          check(pipe_maint_outcome_p3.tracker == wfree.tracker_index, "maint tracker index");
        end
      end
      check(!pipe_rsp_slot_release_p3, "maintenance released a slot");
    end

    // MSHR COMMAND
    check(pipe_mshr_cmd_p3.valid == exp_mshr.valid, $sformatf("%s: MSHR command valid", name));
    if (exp_mshr.valid && pipe_mshr_cmd_p3.valid) begin
      check(pipe_mshr_cmd_p3.allocate == exp_mshr.allocate, "MSHR allocate");
      check(pipe_mshr_cmd_p3.index == exp_mshr.index, "MSHR index");
      check(pipe_mshr_cmd_p3.addr == r.op.req.addr, "MSHR address");
      check(pipe_mshr_cmd_p3.target.is_write == is_write, "MSHR target kind");
      check(pipe_mshr_cmd_p3.target.txn_id == r.op.req.txn_id, "MSHR target ID");
      check(pipe_mshr_cmd_p3.target.wdb_index == r.op.req.wdb_index, "MSHR target buffer");
      if (exp_mshr.allocate) begin
        check(pipe_mshr_cmd_p3.bypass == exp_mshr.bypass, "MSHR bypass");
        check(pipe_mshr_cmd_p3.set == r.set, "MSHR set");
        if (!exp_mshr.bypass) check(pipe_mshr_cmd_p3.way == exp_mshr.way, "MSHR way");
      end
    end

    // WRITE-BACK
    check(pipe_wbb_alloc_p3.valid == exp_wb.valid, $sformatf("%s: write-back valid", name));
    if (exp_wb.valid && pipe_wbb_alloc_p3.valid) begin
      check(pipe_wbb_alloc_p3.addr == exp_wb.addr, $sformatf("%s: write-back address", name));
      check(pipe_wbb_alloc_p3.for_maint == exp_wb.for_maint, "write-back owner");
      check(pipe_wbb_alloc_p3.wb_index == wfree.wb_index, "write-back index");
      check(pipe_wbb_alloc_p3.tracker == wfree.tracker_index, "tracker index");
    end

    // DATA COMMAND
    exp_data.respond = respond;
    exp_data.valid = done && (exp_data.read_line || exp_data.use_wdb || respond || exp_data.scrub ||
                              exp_data.write_line);
    check(pipe_data_cmd_p3.valid == exp_data.valid, $sformatf("%s: data command valid", name));
    if (exp_data.valid && pipe_data_cmd_p3.valid) begin
      check(pipe_data_cmd_p3.set == r.set, "data set");
      if (exp_data.read_line || exp_data.write_line || exp_data.scrub) begin
        check(pipe_data_cmd_p3.way == exp_data.way, $sformatf("%s: data way", name));
      end
      check(pipe_data_cmd_p3.read_line == exp_data.read_line, $sformatf("%s: read line", name));
      check(pipe_data_cmd_p3.use_wdb == exp_data.use_wdb, $sformatf("%s: use buffer", name));
      check(pipe_data_cmd_p3.free_wdb == exp_data.free_wdb, $sformatf("%s: free buffer", name));
      if (exp_data.use_wdb) check(pipe_data_cmd_p3.wdb_index == r.op.req.wdb_index, "buffer index");
      check(pipe_data_cmd_p3.merge == exp_data.merge, $sformatf("%s: merge", name));
      check(pipe_data_cmd_p3.write_line == exp_data.write_line, $sformatf("%s: write line", name));
      check(pipe_data_cmd_p3.to_writeback == exp_data.to_writeback, $sformatf(
            "%s: to write-back", name));
      check(pipe_data_cmd_p3.write_through == exp_data.write_through, $sformatf(
            "%s: write-through", name));
      if (exp_data.to_writeback)
        check(pipe_data_cmd_p3.wb_index == wfree.wb_index, "data wb index");
      check(pipe_data_cmd_p3.scrub == exp_data.scrub, $sformatf("%s: scrub", name));
      check(pipe_data_cmd_p3.respond == respond, $sformatf("%s: respond", name));
      if (respond)
        check(pipe_data_cmd_p3.rsp == exp_data.rsp, $sformatf("%s: response header", name));
    end

    // ECC REPAIR, ERROR EVENT AND COUNTERS
    if (ue != '0) begin
      int uw;
      tag_word_t raw;
      uw  = lowest(ue);
      raw = raw_word(s, uw);
      check(pipe_err_event.valid && pipe_err_event.kind == ERR_TAG_UE, "tag UE event");
      check(pipe_err_event.way == way_t'(uw) && pipe_err_event.set == r.set, "tag UE place");
      check(pipe_err_event.addr == line_from_tag(raw.tag, r.set), "tag UE address");
      check(pipe_err_event.dirty_loss == (raw.valid || raw.dirty), "tag UE dirty loss");
      check(pipe_err_event.occ_suspect == raw.valid, "tag UE occupancy suspect");
      check(int'(pipe_err_event.ce_count) == $countones(ce), "corrected words beside a tag UE");
      check(pipe_err_event.multiple == ($countones(ue) > 1 || ce != '0), "tag UE multiple flag");
      if ($countones(ue) > 1 || ce != '0) count_outcome["tag_ue_multiple"]++;
      exp_part.dec2_valid = raw.valid;
      exp_part.dec2_part  = raw.partition;
      count_outcome["tag_ue"]++;
    end else if (ce != '0) begin
      int cw;
      cw = lowest(ce);
      check(pipe_err_event.valid && pipe_err_event.kind == ERR_TAG_CE, "tag CE event");
      check(pipe_err_event.way == way_t'(cw) && pipe_err_event.set == r.set, "tag CE place");
      check(pipe_err_event.addr == line_from_tag(model_word[s][cw].tag, r.set), "tag CE address");
      check(int'(pipe_err_event.ce_count) == $countones(ce), "tag CE count");
      if ($countones(ce) > 8) count_outcome["tag_ce_over_eight"]++;
      count_outcome["tag_ce"]++;
    end else if (unknown && done) begin
      check(pipe_err_event.valid && pipe_err_event.kind == ERR_MESH_OPCODE, "opcode error event");
      check(pipe_err_event.addr == r.op.req.addr, "opcode error address");
      check(pipe_err_event.id == r.op.req.txn_id, "opcode error transaction ID");
      check(pipe_err_event.detail == 8'(r.op.req.opcode), "opcode error opcode");
    end else begin
      check(!pipe_err_event.valid, $sformatf("%s: unexpected error event", name));
    end

    check(pipe_part_update_p3.inc_valid == exp_part.inc_valid, $sformatf("%s: occupancy inc", name
          ));
    check(pipe_part_update_p3.dec_valid == exp_part.dec_valid, $sformatf("%s: occupancy dec", name
          ));
    check(pipe_part_update_p3.dec2_valid == exp_part.dec2_valid, $sformatf(
          "%s: occupancy dec2", name));
    check(pipe_part_update_p3.miss_valid == exp_part.miss_valid, $sformatf("%s: miss count", name));
    if (exp_part.inc_valid)
      check(pipe_part_update_p3.inc_part == exp_part.inc_part, "inc partition");
    if (exp_part.dec_valid)
      check(pipe_part_update_p3.dec_part == exp_part.dec_part, "dec partition");
    if (exp_part.dec2_valid)
      check(pipe_part_update_p3.dec2_part == exp_part.dec2_part, "dec2 partition");
    if (exp_part.miss_valid) begin
      check(pipe_part_update_p3.miss_part == exp_part.miss_part, "miss partition");
      check(pipe_part_update_p3.leader_learned == exp_part.leader_learned, "leader learned");
      check(pipe_part_update_p3.leader_srrip == exp_part.leader_srrip, "leader SRRIP");
    end else begin
      check(!pipe_part_update_p3.leader_learned && !pipe_part_update_p3.leader_srrip,
            "leader idle");
    end
    if (exp_part.inc_valid) model_occ[exp_part.inc_part]++;
    if (exp_part.dec_valid) model_occ[exp_part.dec_part]--;
    if (exp_part.dec2_valid && model_occ[exp_part.dec2_part] > 0) model_occ[exp_part.dec2_part]--;

    // SAMPLER
    check(pipe_sampler_access_p3.valid == (mesh && done && !unknown), $sformatf("%s: sampler", name
          ));
    if (mesh && done && !unknown) begin
      check(pipe_sampler_access_p3.set == r.set && pipe_sampler_access_p3.tag == tag,
            "sampler line");
      check(pipe_sampler_access_p3.index == pred_index(
            r.group, hit && !r.mshr.hit, r.op.req.signature, r.op.req.prefetch), "sampler index");
    end

    // REQUEST TABLE OUTCOME
    if (mesh) begin
      table_outcome_d.valid = 1'b1;
      table_outcome_d.entry = int'(r.op.entry);
      table_outcome_d.done = done;
      table_outcome_d.lack_mshr = retry && wait_kind == WAIT_ANY_MSHR;
      table_outcome_d.lack_wb = retry && wait_kind == WAIT_ANY_WB;
      table_outcome_d.mshr_free = free_count;
      table_outcome_d.wb_free = int'(wfree.wb_free);
      table_outcome_d.tracker_free = int'(wfree.tracker_free);
    end

    // REPLACEMENT STATE
    if (init) begin
      model_repl[s].access_count = 0;
      for (int w = 0; w < Ways; w++) model_repl[s].way[w] = '{etr: 0, rrpv: 3};
    end else if (mesh && done && !unknown) begin
      logic age;
      age = model_repl[s].access_count == 3'd7;
      model_repl[s].access_count = model_repl[s].access_count + 1;
      for (int w = 0; w < Ways; w++) begin
        if (valid[w] && age && model_repl[s].way[w].etr != -8) begin
          model_repl[s].way[w].etr = model_repl[s].way[w].etr - 1;
        end
        if (valid[w] && repl_kind == 2) begin
          int sum;
          sum = int'(model_repl[s].way[w].rrpv) + int'(vres.srrip_age);
          model_repl[s].way[w].rrpv = rrpv_t'(sum > 3 ? 3 : sum);
        end
      end
      if (repl_kind == 1) begin
        model_repl[s].way[repl_way] = '{etr: etr_of(r.pred.hit_reuse), rrpv: 0};
      end else if (repl_kind == 2) begin
        model_repl[s].way[repl_way] = '{etr: etr_of(r.pred.miss_reuse), rrpv: 2};
      end
    end

    // TAG RAM ENABLE
    check(dut.tag_ram_wr_en_p3 == (init || ce != '0 || ue != '0 || (done && write_valid)),
          $sformatf("%s: tag RAM write enable", name));
    if (mesh && retry && ce == '0 && ue == '0) count_outcome["retry with the tag RAM idle"]++;

    // TAG STATE
    if (init) begin
      for (int w = 0; w < Ways; w++) begin
        model_word[s][w] = '0;
        model_err[s][w]  = ERR_FREE;
        model_flip[s][w] = '0;
      end
      model_known[s] = 1;
    end else begin
      for (int w = 0; w < Ways; w++) begin
        if (ce[w]) begin
          model_err[s][w]  = ERR_FREE;
          model_flip[s][w] = '0;
        end
      end
      if (ue != '0) begin
        model_word[s][lowest(ue)] = '0;
        model_err[s][lowest(ue)]  = ERR_FREE;
        model_flip[s][lowest(ue)] = '0;
      end
      if (done && write_valid) begin
        model_word[s][write_way] = write_word;
        model_err[s][write_way]  = ERR_FREE;
        model_flip[s][write_way] = '0;
      end
    end
    if (done) commits++;
  endtask

  // STIMULUS
  int   maint_init_next;
  int   cycle;
  int   wdb_next;
  logic prev_commit_req;
  int   hold_cycles;

  function automatic pipe_op_t random_op(int slot, int init_index);
    pipe_op_t op;
    int roll;
    op = '0;
    op.valid = 1'b1;
    if (init_index >= 0) begin
      op.is_maint   = 1'b1;
      op.maint.kind = MOP_INIT;
      op.maint.set  = test_set[init_index];
      return op;
    end
    roll = $urandom_range(0, 99);
    if (roll < 8) begin
      op.is_maint = 1'b1;
      roll = $urandom_range(0, 3);
      op.maint.kind = (roll == 0) ? MOP_ADDR : (roll == 1) ? MOP_SET_WAY :
                      (roll == 2) ? MOP_WALK : MOP_SCRUB;
      op.maint.clean = $urandom_range(0, 1);
      op.maint.invalidate = (op.maint.kind == MOP_WALK) || !op.maint.clean ||
          $urandom_range(0, 1) == 1;
      if (op.maint.kind == MOP_WALK) op.maint.clean = 1'b1;
      op.maint.addr = pool_line(slot, $urandom_range(0, NumTags - 1));
      op.maint.set  = (op.maint.kind == MOP_ADDR) ? line_set(op.maint.addr) : test_set[slot];
      op.maint.way  = way_t'($urandom_range(0, Ways - 1));
      return op;
    end
    roll = $urandom_range(0, 99);
    op.req.opcode = (roll < 50) ? OP_READ : (roll < 65) ? OP_WRITE_FULL :
                    (roll < 82) ? OP_WRITE_PARTIAL : (roll < 96) ? OP_STASH :
                    3'($urandom_range(4, 7));
    op.req.addr = pool_line(slot, $urandom_range(0, NumTags - 1));
    op.req.txn_id = txn_id_t'($urandom);
    op.req.partition = part_t'($urandom_range(0, 3));
    op.req.prefetch = $urandom_range(0, 3) == 0;
    op.req.signature = signature_t'($urandom);
    op.req.has_data = op.req.opcode inside {OP_WRITE_FULL, OP_WRITE_PARTIAL, OP_STASH};
    op.req.wdb_index = wdb_index_t'($urandom);
    return op;
  endfunction

  function automatic logic set_in_flight(set_t set);
    return (st_p0.valid && st_p0.set == set) || (st_p1.valid && st_p1.set == set) ||
           (st_p2.valid && st_p2.set == set) || (st_p3.valid && st_p3.set == set);
  endfunction

  function automatic set_t op_set(pipe_op_t op);
    if (op.is_maint && op.maint.kind != MOP_ADDR) return op.maint.set;
    return line_set(op.is_maint ? op.maint.addr : op.req.addr);
  endfunction

  // ISSUE FROM THE TABLE
  // Requests arrive in free entries and wait there until they are issued, also after a retry. The
  // entry issued is the oldest whose set is free, as the table picks, or one such at random.
  function automatic logic table_ready(int e);
    return table_live[e] && !table_in_flight[e] && !set_in_flight(op_set(table_op[e]));
  endfunction

  function automatic int table_waiting(logic oldest);
    int count;
    int pick;
    int first;
    count = 0;
    first = -1;
    for (int e = 0; e < ReqEntries; e++) begin
      if (table_ready(e)) begin
        count++;
        if (first < 0 || table_age[e] < table_age[first]) first = e;
      end
    end
    if (count == 0 || oldest) return first;
    pick = $urandom_range(0, count - 1);
    for (int e = 0; e < ReqEntries; e++) begin
      if (table_ready(e)) begin
        if (pick == 0) return e;
        pick--;
      end
    end
    return -1;
  endfunction

  // WINDOW AFTER A RETRY
  // Now and then no free entry of a class is shown for a few cycles, from when the op issued now
  // reaches P3, so that it retries for lack of the class and one entry is shown in the next cycle.
  // That op is older than the holder of the class, and the holder goes right behind it. Without a
  // holder, any entry goes behind it.
  int follow_entry;  // entry to issue at the next pick, or -1

  // A ready entry older than the entry younger and of another set than the entry apart (either
  // may be -1). A read is likely to need an MSHR and a write a write-back entry, so those come
  // first.
  function automatic int window_entry(logic wb, int younger, int apart);
    int first;
    first = -1;
    for (int e = 0; e < ReqEntries; e++) begin
      if (table_ready(e) && (younger < 0 || table_age[e] < table_age[younger]) &&
          (apart < 0 || op_set(table_op[e]) != op_set(table_op[apart])) &&
          (first < 0 || ((table_op[e].req.opcode == OP_READ) != wb &&
                         (table_op[first].req.opcode == OP_READ) == wb))) begin
        first = e;
      end
    end
    return first;
  endfunction

  // returns the entry to issue now, or -1
  function automatic int window_start();
    logic         wb;
    starve_resv_t hold;
    int           holder;
    int           first;
    wb = 1'($urandom_range(0, 1));
    hold = wb ? model_hold.wb : model_hold.mshr;
    holder = hold.valid ? int'(hold.entry) : -1;
    if (holder >= 0 && !table_ready(holder)) return -1;
    first = window_entry(wb, holder, holder);
    if (first < 0) return -1;
    follow_entry = (holder >= 0) ? holder : window_entry(wb, -1, first);
    if (wb) begin
      wb_delay = 3;
      wb_hide  = $urandom_range(2, 5);
    end else begin
      mshr_delay = 3;
      mshr_hide  = $urandom_range(2, 5);
    end
    return first;
  endfunction

  task automatic table_accept(pipe_op_t op);
    int pick;
    pick = $urandom_range(0, ReqEntries - 1 - $countones(table_live));
    for (int e = 0; e < ReqEntries; e++) begin
      if (!table_live[e]) begin
        if (pick == 0) begin
          op.entry = req_index_t'(e);
          table_live[e] = 1'b1;
          table_age[e] = table_accepted++;
          table_op[e] = op;
          table_lack_mshr[e] = 1'b0;
          table_lack_wb[e] = 1'b0;
        end
        pick--;
      end
    end
  endtask

  function automatic pipe_op_t table_pick();
    int e;
    e = -1;
    if (follow_entry >= 0) begin
      if (table_ready(follow_entry)) e = follow_entry;
      follow_entry = -1;
    end else if ($urandom_range(0, 3) == 0) begin
      e = window_start();
    end
    if (e < 0) e = table_waiting($urandom_range(0, 1) == 0);
    return (e < 0) ? '0 : table_op[e];
  endfunction

  // MAIN CLOCKED PROCESS
  victim_result_t vres_q;
  pred_row_data_t pred_q;

  assign victim_pipe_result_p3 = vres_q;
  assign pred_pipe_row_p2 = pred_q;

  always @(posedge clk) begin
    logic advance;
    rec_t next_p0;
    int   slot;
    logic commit_now;
    set_t commit_set_now;
    commit_now = 1'b0;
    commit_set_now = '0;
    if (rst_n) begin
      cycle++;
      advance = !pipe_stall;
      table_outcome_d = '{default: 0};
      check(pipe_stall == (data_pipe_stall_req || ingress_pipe_stall_req), "stall is the OR");

      // P0 RESERVE
      check(
          pipe_rsp_slot_reserve_p0 == (op_p0.valid && !op_p0.is_maint && advance &&
                                         rsp_pipe_slot_available),
          "slot reserve");

      // P1 OUTPUTS
      if (st_p1.valid) begin
        logic mesh_known;
        mesh_known = !st_p1.op.is_maint && st_p1.op.req.opcode <= 3'd3;
        check(wbb_lookup_p1.valid == mesh_known, "tracker lookup valid");
        if (mesh_known) begin
          check(
              pipe_mshr_lookup_p1.valid && pipe_mshr_lookup_p1.addr == st_p1.op.req.addr &&
                pipe_mshr_lookup_p1.set == st_p1.set,
              "MSHR lookup");
          check(wbb_lookup_p1.addr == st_p1.op.req.addr && wbb_lookup_p1.set == st_p1.set,
                "tracker lookup address");
          check(rsp_opcode_p1 == st_p1.op.req.opcode &&
                rsp_partition_p1 == st_p1.op.req.partition, "stash override request");
          check(pipe_pred_lookup_p1.valid == advance, "predictor lookup valid");
          check(pipe_pred_lookup_p1.row == {cfg.part_group[rsp_pipe_partition_p1], pred_fold(
                st_p1.op.req.signature, st_p1.op.req.prefetch)}, "predictor row");
        end else begin
          check(!pipe_pred_lookup_p1.valid, "predictor lookup idle");
        end
        if (st_p1.op.is_maint && st_p1.op.maint.kind inside {MOP_SET_WAY, MOP_WALK, MOP_SCRUB}) begin
          check(pipe_mshr_lookup_p1.valid && pipe_mshr_lookup_p1.by_way &&
                pipe_mshr_lookup_p1.way == st_p1.op.maint.way &&
                pipe_mshr_lookup_p1.set == st_p1.set, "set and way lookup");
        end else if (st_p1.op.is_maint && st_p1.op.maint.kind == MOP_ADDR) begin
          check(pipe_mshr_lookup_p1.valid && !pipe_mshr_lookup_p1.by_way &&
                pipe_mshr_lookup_p1.addr == st_p1.op.maint.addr, "address maintenance lookup");
        end else if (mesh_known) begin
          check(!pipe_mshr_lookup_p1.by_way, "request lookup by way");
        end
      end

      // frees seen by ops waiting in P2 and P3 (a held op keeps collecting)
      if (st_p2.valid) begin
        st_p2.mshr_freed |= wake_tb.mshr_freed[st_p2.mshr.index];
        st_p2.tracker_freed |= wake_tb.tracker_freed[st_p2.tracker.index];
      end
      if (st_p3.valid && !advance) begin
        st_p3.mshr_freed |= wake_tb.mshr_freed[st_p3.mshr.index];
        st_p3.tracker_freed |= wake_tb.tracker_freed[st_p3.tracker.index];
      end

      if (advance) begin
        // P3 COMMIT
        if (st_p3.valid) begin
          model_commit(st_p3, vres_q, mshr_pipe_join_ok_p3, mshr_pipe_free_index,
                       int'(mshr_pipe_free_count), wbb_pipe_free, maint_status.busy,
                       rsp_pipe_slot_available);
          compare_set <= st_p3.set;
          compare_pending <= 1'b1;
          commit_now = 1'b1;
          commit_set_now = st_p3.set;
        end else begin
          check(!pipe_ingress_outcome_p3.valid && !pipe_maint_outcome_p3.valid,
                "outcome on bubble");
          compare_pending <= 1'b0;
        end

        // P2 TO P3
        if (st_p2.valid) begin
          st_p2.pred = pred_q;
          st_p2.srrip_force = pred_srrip_force;
          check_victim_req(st_p2);
        end
        vres_q <= pick_victim(pipe_victim_req_p2);

        // P1 TO P2
        if (st_p1.valid) begin
          st_p1.mshr = mshr_pipe_lookup_p1;
          st_p1.tracker = wbb_pipe_lookup_p1;
          st_p1.disabled = maint_status.disabled;
          st_p1.disabling = maint_status.disabling;
          st_p1.part = rsp_pipe_partition_p1;
          st_p1.group = cfg.part_group[rsp_pipe_partition_p1];
          if (!pipe_mshr_lookup_p1.valid) st_p1.mshr = '0;
          if (!wbb_lookup_p1.valid) st_p1.tracker = '0;
          st_p1.mshr_freed = wake_tb.mshr_freed[st_p1.mshr.index];
          st_p1.tracker_freed = wake_tb.tracker_freed[st_p1.tracker.index];
        end
        if (pipe_pred_lookup_p1.valid) pred_q <= pred_of(pipe_pred_lookup_p1.row);

        // SHIFT
        st_p3 = st_p2;
        st_p2 = st_p1;
        st_p1 = st_p0;
        st_p1.slot_ok = pipe_rsp_slot_reserve_p0;

        // PICK
        next_p0 = '{default: '0};
        if (maint_init_next < NumSets) begin
          if (!set_in_flight(test_set[maint_init_next])) begin
            next_p0.op = random_op(0, maint_init_next);
            maint_init_next++;
          end
        end else if (!pipe_ingress_hold && $urandom_range(0, 9) < 8) begin
          slot = $urandom_range(0, NumSets - 1);
          // the maintenance ops come from here, and the requests from the table
          next_p0.op = random_op(slot, -1);
          if (!next_p0.op.is_maint) next_p0.op = table_pick();
        end
        if (pipe_ingress_hold) next_p0.op = '0;
        if (next_p0.op.valid) begin
          next_p0.set  = op_set(next_p0.op);
          next_p0.slot = set_slot(next_p0.set);
          if (next_p0.slot < 0 || set_in_flight(next_p0.set)) next_p0.op = '0;
        end
        if (next_p0.op.valid && !next_p0.op.is_maint) table_in_flight[next_p0.op.entry] = 1'b1;
        next_p0.valid = next_p0.op.valid;
        st_p0 = next_p0;
        op_p0 <= next_p0.op;
      end else begin
        check(!pipe_ingress_outcome_p3.valid && !pipe_maint_outcome_p3.valid,
              "outcome while stalled");
        check(!pipe_mshr_cmd_p3.valid && !pipe_data_cmd_p3.valid, "command while stalled");
        compare_pending <= 1'b0;
      end

      // TAG AND REPLACEMENT STATE AFTER THE WRITE
      if (compare_pending) begin
        int s;
        s = set_slot(compare_set);
        if (s >= 0 && model_known[s]) begin
          for (int w = 0; w < Ways; w++) begin
            logic [CodeBits-1:0] code;
            code = dut.u_tag_ram.g_flop.mem[compare_set][w*CodeBits+:CodeBits];
            if (model_err[s][w] == ERR_FREE) begin
              check(code[CodeBits-1:TagCheckBits] == model_word[s][w], $sformatf(
                    "tag word set %0h way %0d: got %h exp %h",
                    compare_set,
                    w,
                    code[CodeBits-1:TagCheckBits],
                    model_word[s][w]
                    ));
              check(!compare_bad_code[w], $sformatf("check bits set %0h way %0d", compare_set, w));
            end
          end
          check(dut.u_repl_ram.g_flop.mem[compare_set] == model_repl[s], $sformatf(
                "replacement row set %0h: got %h exp %h",
                compare_set,
                dut.u_repl_ram.g_flop.mem[compare_set],
                model_repl[s]
                ));
        end
      end

      // COMMIT DRAIN
      if (pipe_regs_commit_ack) begin
        check(!st_p1.valid || advance, "drain");
        cfg <= cfg_shadow;
        regs_pipe_commit_req <= 1'b0;
        check(hold_cycles <= 4, $sformatf("commit took %0d bubbles", hold_cycles));
        count_outcome["commit"]++;
      end else if (!regs_pipe_commit_req && $urandom_range(
              0, 299
          ) == 0 && maint_init_next >= NumSets) begin
        regs_pipe_commit_req <= 1'b1;
        cfg_shadow <= random_cfg();
      end
      // bubbles count cycles the drain holds issue without a stall
      if (!pipe_ingress_hold) hold_cycles = 0;
      else if (advance) hold_cycles++;

      // ERROR INJECTION
      if ($urandom_range(0, 39) == 0 && maint_init_next >= NumSets) begin
        int s;
        int w;
        int bit_a;
        int bit_b;
        int w_pair;
        s = $urandom_range(0, NumSets - 1);
        w = $urandom_range(0, Ways - 1);
        // the set written at this edge is left alone, as the RAM write and the
        // flip would land on the same row
        if (model_known[s] && model_err[s][w] == ERR_FREE && !set_in_flight(
                test_set[s]
            ) && !(commit_now && commit_set_now == test_set[s])) begin
          bit_a = $urandom_range(0, CodeBits - 1);
          bit_b = (bit_a + $urandom_range(1, CodeBits - 1)) % CodeBits;
          model_flip[s][w] = '0;
          model_flip[s][w][bit_a] = 1'b1;
          if ($urandom_range(0, 2) == 0) begin
            model_flip[s][w][bit_b] = 1'b1;
            model_err[s][w] = ERR_UNCORR;
          end else begin
            model_err[s][w] = ERR_CORR;
          end
          dut.u_tag_ram.g_flop.mem[test_set[s]][w*CodeBits+:CodeBits] <=
              dut.u_tag_ram.g_flop.mem[test_set[s]][w*CodeBits+:CodeBits] ^ model_flip[s][w];

          // a second uncorrectable way, so that one op meets two
          w_pair = (w + $urandom_range(1, Ways - 1)) % Ways;
          if (model_err[s][w] == ERR_UNCORR && model_err[s][w_pair] == ERR_FREE) begin
            bit_a = $urandom_range(0, CodeBits - 1);
            bit_b = (bit_a + $urandom_range(1, CodeBits - 1)) % CodeBits;
            model_flip[s][w_pair] = '0;
            model_flip[s][w_pair][bit_a] = 1'b1;
            model_flip[s][w_pair][bit_b] = 1'b1;
            model_err[s][w_pair] = ERR_UNCORR;
            dut.u_tag_ram.g_flop.mem[test_set[s]][w_pair*CodeBits+:CodeBits] <=
                dut.u_tag_ram.g_flop.mem[test_set[s]][w_pair*CodeBits+:CodeBits] ^
                model_flip[s][w_pair];
            count_outcome["two uncorrectable ways injected"]++;
          end
        end
      end

      // NEIGHBOURS
      if (pipe_mshr_cmd_p3.valid) begin
        int i;
        i = int'(pipe_mshr_cmd_p3.index);
        if (pipe_mshr_cmd_p3.allocate) begin
          mshr_busy[i] <= 1'b1;
          mshr_pending[i] <= 1'b1;
          mshr_bypass[i] <= pipe_mshr_cmd_p3.bypass;
          mshr_line[i] <= pipe_mshr_cmd_p3.addr;
          mshr_set[i] <= pipe_mshr_cmd_p3.set;
          mshr_way[i] <= pipe_mshr_cmd_p3.way;
          mshr_targets[i] <= 1;
        end else begin
          mshr_targets[i] <= mshr_targets[i] + 1;
        end
      end
      for (int i = 0; i < UsableMshrs; i++) begin
        mshr_free_plan[i] <= 1'b0;
        if (mshr_free_plan[i]) mshr_busy[i] <= 1'b0;
        if (mshr_busy[i] && !mshr_free_plan[i] &&
            !(pipe_mshr_cmd_p3.valid && int'(pipe_mshr_cmd_p3.index) == i)) begin
          if (mshr_pending[i] && $urandom_range(0, light ? 9 : 59) == 0) mshr_pending[i] <= 1'b0;
          if (!mshr_pending[i] && $urandom_range(0, 3) == 0) mshr_free_plan[i] <= 1'b1;
        end
      end
      if (pipe_wbb_alloc_p3.valid) begin
        wb_busy[pipe_wbb_alloc_p3.wb_index] <= 1'b1;
        tracker_busy[pipe_wbb_alloc_p3.tracker] <= 1'b1;
        tracker_line[pipe_wbb_alloc_p3.tracker] <= pipe_wbb_alloc_p3.addr;
      end
      for (int i = 0; i < UsableWbs; i++) begin
        if (wb_busy[i] && $urandom_range(0, 4) == 0) wb_busy[i] <= 1'b0;
      end
      for (int i = 0; i < UsableTrackers; i++) begin
        tracker_free_plan[i] <= 1'b0;
        if (tracker_free_plan[i]) tracker_busy[i] <= 1'b0;
        if (tracker_busy[i] && !tracker_free_plan[i] &&
            !(pipe_wbb_alloc_p3.valid && int'(pipe_wbb_alloc_p3.tracker) == i) &&
            $urandom_range(0, light ? 9 : 49) == 0) begin
          tracker_free_plan[i] <= 1'b1;
        end
      end

      // RESPONSE SLOTS
      begin
        int free_next;
        int held_next;
        free_next = slots_free;
        held_next = slots_held;
        if (pipe_rsp_slot_reserve_p0) free_next--;
        if (pipe_rsp_slot_release_p3) free_next++;
        if (pipe_data_cmd_p3.valid && pipe_data_cmd_p3.respond) held_next++;
        if (slots_held > 0 && $urandom_range(0, 2) == 0) begin
          held_next--;
          free_next++;
        end
        check(free_next >= 0 && free_next <= HitSlots, "response slot count");
        slots_free <= free_next;
        slots_held <= held_next;
      end
      slot_block <= $urandom_range(0, 19) == 0;
      // HIDDEN FREE ENTRIES
      // For a few cycles at a time no free entry of a class is shown. A retry for lack of the
      // class ends the stretch, and one entry is shown in the next cycle, as when an entry frees
      // right after the retry.
      mshr_shown <= shown_next(mshr_delay, mshr_hide, mshr_shown, table_outcome_d.lack_mshr,
                               UsableMshrs);
      wb_shown <= shown_next(wb_delay, wb_hide, wb_shown, table_outcome_d.lack_wb, UsableWbs);

      // REQUEST TABLE
      // The outcome of the P3 a cycle before reaches the table, and the hold follows it.
      table_apply(table_outcome_q);
      table_outcome_q = table_outcome_d;
      if (maint_init_next >= NumSets && $countones(table_live) < TableLive &&
          $urandom_range(0, 1) == 0) begin
        pipe_op_t request;
        request = random_op($urandom_range(0, NumSets - 1), -1);
        if (!request.is_maint) table_accept(request);
      end
      model_hold <= '{mshr: table_hold(table_lack_mshr), wb: table_hold(table_lack_wb)};

      // RANDOM ENVIRONMENT
      data_pipe_stall_req <= $urandom_range(0, 9) == 0;
      ingress_pipe_stall_req <= $urandom_range(0, 29) == 0;
      if ($urandom_range(0, 199) == 0) part_flags.learned <= 16'($urandom);
      if ($urandom_range(0, 999) == 0) light <= !light;
      if ($urandom_range(0, 499) == 0) pred_srrip_force <= $urandom_range(0, 3) == 0;
      if ($urandom_range(0, 99) == 0) maint_status.busy <= $urandom_range(0, 2) == 0;
      if ($urandom_range(0, 299) == 0) begin
        // a disabled way keeps its stale lines, so it is never enabled again here
        if ($countones(maint_status.disabled) < 3) begin
          maint_status.disabled[$urandom_range(0, 15)] <= 1'b1;
        end
        maint_status.disabling <= ($urandom_range(
            0, 2
        ) == 0) ? way_mask_t'(1 << $urandom_range(
            0, 15
        )) : '0;
      end
    end
  end

  function automatic int shown_next(inout int delay, inout int hide, input int shown,
                                    input logic lack, input int usable);
    if (shown == 0 && lack) begin
      delay = 0;
      hide  = 0;
      return 1;
    end
    if (delay == 0 && hide > 0) begin
      hide--;
      return 0;
    end
    if (delay > 0) begin
      delay--;
    end else if ($urandom_range(0, 29) == 0) begin
      hide = $urandom_range(0, 7);
      return 0;
    end
    return ($urandom_range(0, 19) == 0) ? 1 : usable;
  endfunction

  function automatic cfg_t random_cfg();
    cfg_t c;
    c = '0;
    for (int p = 0; p < Partitions; p++) begin
      c.way_mask[p]   = ($urandom_range(0, 2) == 0) ? way_mask_t'($urandom) : '1;
      c.quota_min[p]  = '0;
      c.quota_max[p]  = '1;
      c.part_group[p] = group_t'($urandom);
    end
    c.stash_partition = part_t'($urandom_range(0, 15));
    c.stash_override = $urandom_range(0, 1);
    c.policy_mode = 2'($urandom_range(0, 3));
    c.bypass_enable = $urandom_range(0, 3) != 0;
    return c;
  endfunction

  // RUN
  initial begin
    cycle = 0;
    maint_init_next = 0;
    hold_cycles = 0;
    op_p0 = '0;
    st_p0 = '{default: '0};
    st_p1 = '{default: '0};
    st_p2 = '{default: '0};
    st_p3 = '{default: '0};
    mshr_busy = '0;
    mshr_free_plan = '0;
    tracker_free_plan = '0;
    mshr_pending = '0;
    mshr_bypass = '0;
    tracker_busy = '0;
    wb_busy = '0;
    for (int i = 0; i < Mshrs; i++) begin
      mshr_line[i] = '0;
      mshr_set[i] = '0;
      mshr_way[i] = '0;
      mshr_targets[i] = 0;
    end
    for (int i = 0; i < TrackerEntries; i++) tracker_line[i] = '0;
    for (int s = 0; s < NumSets; s++) begin
      model_known[s] = 0;
      for (int w = 0; w < Ways; w++) begin
        model_err[s][w]  = ERR_FREE;
        model_flip[s][w] = '0;
        model_word[s][w] = '0;
      end
      model_repl[s] = '0;
    end
    for (int p = 0; p < Partitions; p++) model_occ[p] = 0;
    table_live = '0;
    table_in_flight = '0;
    table_lack_mshr = '0;
    table_lack_wb = '0;
    table_accepted = 0;
    for (int e = 0; e < ReqEntries; e++) begin
      table_age[e] = 0;
      table_op[e]  = '0;
    end
    table_outcome_d = '{default: 0};
    table_outcome_q = '{default: 0};
    model_hold = '0;
    slots_free = HitSlots;
    slots_held = 0;
    slot_block = 0;
    mshr_shown = UsableMshrs;
    wb_shown = UsableWbs;
    mshr_delay = 0;
    mshr_hide = 0;
    wb_delay = 0;
    wb_hide = 0;
    follow_entry = -1;
    light = 0;
    kept_after_free = '{0, 0};
    kept_older = '{0, 0};
    vres_q = '0;
    pred_q = '0;
    compare_pending = 0;
    compare_set = '0;
    cfg = random_cfg();
    cfg_shadow = cfg;
    regs_pipe_commit_req = 0;
    maint_status = '0;
    pred_srrip_force = 0;
    part_flags = '0;
    data_pipe_stall_req = 0;
    ingress_pipe_stall_req = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cycles) @(posedge clk);
    foreach (count_outcome[name]) $display("  %-24s %0d", name, count_outcome[name]);
    if (errors == 0 && commits > 1000 &&
        count_outcome["install over an unhandled uncorrectable way"] > 0 &&
        kept_after_free[0] > 0 && kept_after_free[1] > 0 && kept_older[0] > 0 &&
        kept_older[1] > 0) begin
      $display("PASS tb_sfl_tag_pipe: %0d checks, %0d commits", checks, commits);
      $finish;
    end else begin
      $display("kept for a retry after a free %0d %0d, older than the holder %0d %0d",
               kept_after_free[0], kept_after_free[1], kept_older[0], kept_older[1]);
      $fatal(1, "FAIL tb_sfl_tag_pipe: %0d errors in %0d checks, %0d commits", errors, checks,
             commits);
    end
  end

endmodule
