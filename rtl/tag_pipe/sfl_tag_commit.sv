// Commit decision of the operation in P3: outcome, resources and every command.
module sfl_tag_commit
  import sfl_pkg::*;
  import sfl_tag_pipe_pkg::*;
(
    // Stage records and neighbour results arrive whole, and each unit reads its
    // own fields.
    // verilator lint_off UNUSEDSIGNAL
    input stage_p3_t stage_p3,
    input logic commit_fire_p3,  // P3 holds an op and the pipe moves
    input victim_result_t victim_pipe_result_p3,
    input wbb_free_t wbb_pipe_free,  // flags and lowest free entries only
    // verilator lint_on UNUSEDSIGNAL
    input freed_seen_t freed_seen_p3,
    input logic mshr_pipe_join_ok_p3,
    input mshr_index_t mshr_pipe_free_index,
    input logic [MshrBits:0] mshr_pipe_free_count,
    input logic maint_busy_p3,
    input logic slot_available_p3,  // a hit-response slot can be reserved now
    input starve_hold_t starve_state,
    input starve_retry_t starve_retry,  // retry for lack of a class in the cycle before
    output req_outcome_t pipe_ingress_outcome_p3,
    output maint_outcome_t pipe_maint_outcome_p3,
    output mshr_cmd_t pipe_mshr_cmd_p3,
    output wb_alloc_t pipe_wbb_alloc_p3,
    output data_cmd_t pipe_data_cmd_p3,
    output occupancy_update_t pipe_part_update_p3,
    output sampler_access_t pipe_sampler_access_p3,
    output logic pipe_rsp_slot_release_p3,
    output err_event_t pipe_err_event,
    output tag_op_write_t commit_tag_write_p3,
    output tag_repair_t commit_repair_p3,
    output repl_op_t commit_repl_op_p3,
    output way_mask_t commit_way_valid_p3,
    output logic commit_init_p3  // whole set written invalid
);

  // the P2 record is taken whole and only some fields are read
  // verilator lint_off UNUSEDSIGNAL
  stage_p2_t s2;
  // verilator lint_on UNUSEDSIGNAL
  stage_p1_t s1;
  pipe_op_t  op;
  req_kind_t kind;
  logic      mesh;
  logic      maint;
  logic      is_write;

  assign s2 = stage_p3.base;
  assign s1 = s2.base;
  assign op = s1.op;
  assign kind = s1.kind;
  assign mesh = op.valid && !op.is_maint;
  assign maint = op.valid && op.is_maint;
  assign is_write = kind.write_full || kind.write_partial || kind.stash;

  // WAY STATE
  commit_prep_t prep;
  way_mask_t    way_valid;
  logic         hit;
  way_t         hit_way;

  assign prep = stage_p3.prep;
  assign way_valid = prep.way_valid;
  assign hit = prep.hit;
  assign hit_way = prep.hit_way;
  assign commit_way_valid_p3 = way_valid;

  // VICTIM
  // The victim arrives one-hot, and its state is taken through AND-OR selects so that
  // no way index is encoded and decoded again. Its line address is selected by a decode of
  // the way index instead, because 34 more loads on each one-hot bit would buffer it ahead
  // of the counters.
  way_t      victim_way;
  way_mask_t victim_onehot;
  logic      victim_alloc;
  logic      victim_counted;
  logic      victim_dirty;
  part_t     victim_part;

  assign victim_way    = victim_pipe_result_p3.way;
  assign victim_onehot = victim_pipe_result_p3.way_onehot;
  assign victim_alloc  = victim_pipe_result_p3.found && !victim_pipe_result_p3.bypass;
  assign victim_counted = (victim_onehot & prep.way_counted) != '0;
  assign victim_dirty  = (victim_onehot & prep.way_dirty) != '0;

  way_mask_t  victim_decoded;
  line_addr_t victim_line;

  assign victim_decoded = way_mask_t'(1) << victim_way;

  always_comb begin
    victim_line = '0;
    victim_part = '0;
    for (int w = 0; w < Ways; w++) begin
      victim_line = victim_line | (victim_decoded[w] ? line_from_tag(s2.word[w].tag, s1.set) : '0);
      victim_part = victim_part | (victim_onehot[w] ? s2.word[w].partition : '0);
    end
  end

  // MAINTENANCE TARGET
  way_t      maint_way;
  // only the tag, dirty bit and partition of the word are read
  // verilator lint_off UNUSEDSIGNAL
  tag_word_t maint_word;
  // verilator lint_on UNUSEDSIGNAL

  assign maint_way  = prep.maint_way;
  assign maint_word = s2.word[maint_way];

  // RESOURCES
  // The write-back buffer registers its free counts against each floor, which selects a flag here.
  logic      mshr_short_resv;
  logic      wb_short_resv;
  logic      wb_keep;
  wb_ready_t wb_ready;
  logic      mshr_free_one;
  logic      mshr_free_two;
  logic      mshr_ok;
  logic      wb_ready_short;  // the flag that applies under a short reservation
  logic      wb_ready_full;  // the flag that applies otherwise
  logic      wb_ok;

  // An entry that retried for lack of a class in the cycle before is not yet in the hold. When it
  // is older than the holder, every operation here sees one entry of the class fewer: the
  // retried entry cannot be in P3 again so soon, and the hold names it from the next cycle.
  logic      mshr_new_hold;
  logic      wb_new_hold;

  assign mshr_new_hold = starve_retry.mshr &&
                         (starve_retry.entry_onehot & starve_state.mshr.ahead) != '0;
  assign wb_new_hold = starve_retry.wb && (starve_retry.entry_onehot & starve_state.wb.ahead) != '0;
  assign mshr_short_resv = mshr_new_hold || (starve_state.mshr.valid &&
                           !(mesh && op.entry == starve_state.mshr.entry));
  assign wb_short_resv = wb_new_hold ||
                         (starve_state.wb.valid && !(mesh && op.entry == starve_state.wb.entry));
  assign wb_keep = mesh && maint_busy_p3;
  assign wb_ready = wbb_pipe_free.ready;
  assign mshr_free_one = mshr_pipe_free_count != '0;
  assign mshr_free_two = mshr_pipe_free_count > (MshrBits + 1)'(1);
  assign mshr_ok = mshr_short_resv ? mshr_free_two : mshr_free_one;
  assign wb_ready_short = wb_keep ? wb_ready.keep_reserve : wb_ready.reserve;
  assign wb_ready_full = wb_keep ? wb_ready.keep : wb_ready.any;
  assign wb_ok = wb_short_resv ? wb_ready_short : wb_ready_full;

  // DECISION
  logic              done;
  logic              retry;
  wait_kind_e        wait_kind;
  logic        [5:0] wait_index;
  logic              mshr_alloc;
  logic              mshr_join;
  logic              mshr_bypass;
  logic              wb_take;
  logic              read_line;
  logic              use_wdb;
  logic              merge;
  logic              write_line;
  logic              to_writeback;
  logic              write_through;
  logic              scrub;
  logic              respond;
  rsp_header_t       rsp;
  way_t              data_way;
  logic              target_write;
  repl_kind_e        repl_kind;
  way_mask_t         repl_onehot;
  part_t             occ_dec_part;
  logic              opcode_error;
  logic              found;
  logic              need_mshr;
  logic              need_wb;

  // MISS COUNTERS
  // The counter updates of a miss are formed apart from the decision chain. Every term but the
  // victim's way and the write-back hold goes into one enable per case, so that the late way
  // one-hot reaches the valid bits through its counted and dirty selects and a gate or two. The
  // write-back check is formed again from its two flags and selected last by the hold, because
  // the check itself drives every way of the tag write and would keep the counters behind its
  // buffers. Synthesis times every port alike, so the enables carry the keep attribute, which
  // holds each as a net of its own rather than spread through the decision logic.
  logic              miss_branch;
  logic              fetch_kind;
  (* keep *)
  logic              count_alloc;  // a fired miss that installs, less the victim's write-back check
  (* keep *)
  logic              count_bypass;  // a fired miss that does not install

  assign miss_branch = mesh && s1.slot_ok && !kind.unknown && !s2.tracker.hit && !s2.mshr.hit &&
                       !hit;
  assign fetch_kind = kind.read || kind.write_partial;
  assign count_alloc = commit_fire_p3 && victim_alloc && miss_branch && (!fetch_kind || mshr_ok);
  assign count_bypass = commit_fire_p3 && !victim_alloc && miss_branch &&
                        (kind.read ? mshr_ok :
                         wb_short_resv ? wb_ready_short : wb_ready_full);

  // MAINTENANCE DECREMENT
  // A clean or invalidate op that finds its line drops it from the count, unless it retries for
  // an MSHR or a write-back entry.
  logic maint_drop;
  logic maint_drop_wb;  // the dropped line is written back first
  (* keep *)
  logic count_maint;

  assign maint_drop = maint && op.maint.invalidate && op.maint.kind != MOP_INIT &&
                      op.maint.kind != MOP_SCRUB &&
                      (op.maint.kind == MOP_ADDR ? hit && !s2.mshr.hit :
                       way_valid[maint_way] &&
                       !(s2.checked[maint_way] && s2.mshr.reserved_ways[maint_way]));
  assign maint_drop_wb = op.maint.clean && maint_word.dirty;
  assign count_maint = wb_short_resv ?
      commit_fire_p3 && maint_drop && (!maint_drop_wb || wb_ready_short) :
      commit_fire_p3 && maint_drop && (!maint_drop_wb || wb_ready_full);

  always_comb begin
    done = 1'b0;
    retry = 1'b0;
    wait_kind = WAIT_NONE;
    wait_index = '0;
    mshr_alloc = 1'b0;
    mshr_join = 1'b0;
    mshr_bypass = 1'b0;
    wb_take = 1'b0;
    read_line = 1'b0;
    use_wdb = 1'b0;
    merge = 1'b0;
    write_line = 1'b0;
    to_writeback = 1'b0;
    write_through = 1'b0;
    scrub = 1'b0;
    respond = 1'b0;
    rsp.opcode = RSP_COMPLETION;
    rsp.txn_id = op.req.txn_id;
    rsp.status = STATUS_OK;
    data_way = hit_way;
    target_write = 1'b0;
    repl_kind = REPL_NONE;
    repl_onehot = prep.hit_onehot;
    occ_dec_part = maint ? maint_word.partition : victim_part;
    opcode_error = 1'b0;
    found = 1'b0;
    need_mshr = 1'b0;
    need_wb = 1'b0;

    if (mesh) begin
      if (!s1.slot_ok) begin
        retry = 1'b1;
        // A slot freed while the op was in P1 or P2 sent its pulse too early
        // for this entry, so with a slot free now the entry is ready at once.
        wait_kind = slot_available_p3 ? WAIT_NONE : WAIT_HIT_SLOT;

      end else if (kind.unknown) begin
        // UNKNOWN OPCODE
        done = 1'b1;
        respond = 1'b1;
        rsp.status = STATUS_ERROR;
        opcode_error = 1'b1;

      end else if (s2.tracker.hit) begin
        retry = 1'b1;
        wait_kind = WAIT_TRACKER;
        wait_index = 6'(s2.tracker.index);

      end else if (s2.mshr.hit) begin
        // JOIN A PENDING MISS
        if (mshr_pipe_join_ok_p3) begin
          done = 1'b1;
          mshr_join = 1'b1;
          repl_kind = REPL_ACCESS;
          if (is_write) begin
            respond = 1'b1;
            target_write = prep.join_write;
          end
        end else begin
          retry = 1'b1;
          wait_kind = WAIT_MSHR;
          wait_index = 6'(s2.mshr.index);
        end

      end else if (hit) begin
        // HIT
        done = 1'b1;
        respond = 1'b1;
        repl_kind = REPL_HIT;
        target_write = prep.hit_write;
        if (kind.read) begin
          read_line  = 1'b1;
          rsp.opcode = RSP_READ_DATA;
        end else begin
          use_wdb = 1'b1;
          write_line = 1'b1;
          merge = kind.write_partial;
          read_line = kind.write_partial;
        end

      end else begin
        // MISS
        // The install, its commands and its replacement-state row are formed ahead of the
        // resource checks, which gate only the valid bits and the reservations.
        need_mshr = kind.read || (kind.write_partial && victim_alloc);
        need_wb = victim_alloc ? victim_dirty : !kind.read;
        repl_kind = victim_alloc ? REPL_INSTALL : REPL_ACCESS;
        repl_onehot = victim_onehot;
        mshr_bypass = kind.read && !victim_alloc;
        respond = is_write;
        if (victim_alloc) begin
          // INSTALL IN THE VICTIM WAY
          data_way = victim_way;
          read_line = victim_dirty;
          to_writeback = victim_dirty;
          if (kind.write_full || kind.stash) begin
            use_wdb = 1'b1;
            write_line = 1'b1;
          end
        end else if (is_write) begin
          // WRITE-THROUGH
          use_wdb = 1'b1;
          to_writeback = 1'b1;
          write_through = 1'b1;
        end
        if (need_mshr && !mshr_ok) begin
          retry = 1'b1;
          wait_kind = WAIT_ANY_MSHR;
        end else if (need_wb && !wb_ok) begin
          retry = 1'b1;
          wait_kind = WAIT_ANY_WB;
        end else begin
          done = 1'b1;
          mshr_alloc = need_mshr;
          wb_take = need_wb;
        end
      end

    end else if (maint) begin
      case (op.maint.kind)
        MOP_INIT: begin
          done = 1'b1;
        end

        MOP_SCRUB: begin
          done = 1'b1;
          data_way = op.maint.way;
          found = way_valid[op.maint.way];
          if (way_valid[op.maint.way] && !s2.mshr.reserved_ways[op.maint.way]) begin
            scrub = 1'b1;
            read_line = 1'b1;
          end
        end

        default: begin
          // CLEAN AND INVALIDATE
          data_way = maint_way;
          if (op.maint.kind == MOP_ADDR && s2.mshr.hit && hit) begin
            retry = 1'b1;
            wait_kind = WAIT_MSHR;
            wait_index = 6'(s2.mshr.index);
          end else if (op.maint.kind != MOP_ADDR && s2.checked[maint_way] &&
                       s2.mshr.reserved_ways[maint_way]) begin
            retry = 1'b1;
            wait_kind = s2.mshr.hit ? WAIT_MSHR : WAIT_ANY_MSHR;
            wait_index = 6'(s2.mshr.index);
          end else if (op.maint.kind == MOP_ADDR ? !hit : !way_valid[maint_way]) begin
            done = 1'b1;
          end else begin
            need_wb = op.maint.clean && maint_word.dirty;
            if (need_wb && !wb_ok) begin
              retry = 1'b1;
              wait_kind = WAIT_ANY_WB;
            end else begin
              done  = 1'b1;
              found = 1'b1;
              if (need_wb) begin
                wb_take = 1'b1;
                read_line = 1'b1;
                to_writeback = 1'b1;
              end
              target_write = op.maint.invalidate || need_wb;
            end
          end
        end
      endcase
    end
  end

  // ECC REPAIR AND ERROR EVENT
  tag_err_prep_t err;
  // only the tag, valid and dirty bits and partition of the word are read
  // verilator lint_off UNUSEDSIGNAL
  tag_word_t     ue_word;
  // verilator lint_on UNUSEDSIGNAL

  assign err = prep.err;
  assign ue_word = err.ue_word;

  always_comb begin
    commit_repair_p3.correct = commit_fire_p3 ? s2.ce : '0;
    commit_repair_p3.drop_valid = commit_fire_p3 && err.ue_any;
    commit_repair_p3.drop_way = err.ue_way;
  end

  always_comb begin
    pipe_err_event = '0;
    pipe_err_event.set = err_index_t'(s1.set);
    if (err.ue_any) begin
      pipe_err_event.valid = commit_fire_p3;
      pipe_err_event.kind = ERR_TAG_UE;
      pipe_err_event.addr = line_from_tag(ue_word.tag, s1.set);
      pipe_err_event.way = err.ue_way;
      pipe_err_event.dirty_loss = ue_word.valid || ue_word.dirty;
      pipe_err_event.occ_suspect = ue_word.valid;
      pipe_err_event.ce_count = err.ce_count;
      pipe_err_event.multiple = err.ue_more || err.ce_any;
    end else if (err.ce_any) begin
      pipe_err_event.valid    = commit_fire_p3;
      pipe_err_event.kind     = ERR_TAG_CE;
      pipe_err_event.addr     = line_from_tag(err.ce_tag, s1.set);
      pipe_err_event.way      = err.ce_way;
      pipe_err_event.ce_count = err.ce_count;
    end else begin
      pipe_err_event.valid  = commit_fire_p3 && opcode_error;
      pipe_err_event.kind   = ERR_MESH_OPCODE;
      pipe_err_event.addr   = op.req.addr;
      pipe_err_event.id     = op.req.txn_id;
      pipe_err_event.detail = 8'(op.req.opcode);
    end
  end

  // OUTCOMES
  wait_kind_e wait_kind_out;

  always_comb begin
    wait_kind_out = wait_kind;
    if ((wait_kind == WAIT_MSHR && freed_seen_p3.mshr) ||
        (wait_kind == WAIT_TRACKER && freed_seen_p3.tracker)) begin
      wait_kind_out = WAIT_NONE;
    end
  end

  always_comb begin
    pipe_ingress_outcome_p3 = '0;
    pipe_ingress_outcome_p3.valid = commit_fire_p3 && mesh;
    pipe_ingress_outcome_p3.entry = op.entry;
    pipe_ingress_outcome_p3.outcome.valid = commit_fire_p3 && mesh;
    pipe_ingress_outcome_p3.outcome.retry = retry;
    pipe_ingress_outcome_p3.outcome.wait_kind = wait_kind_out;
    pipe_ingress_outcome_p3.outcome.wait_index = wait_index;

    pipe_maint_outcome_p3 = '0;
    pipe_maint_outcome_p3.valid = commit_fire_p3 && maint;
    pipe_maint_outcome_p3.outcome.valid = commit_fire_p3 && maint;
    pipe_maint_outcome_p3.outcome.retry = retry;
    pipe_maint_outcome_p3.outcome.wait_kind = wait_kind_out;
    pipe_maint_outcome_p3.outcome.wait_index = wait_index;
    pipe_maint_outcome_p3.wrote_back = wb_take;
    pipe_maint_outcome_p3.tracker = wbb_pipe_free.tracker_index;
    pipe_maint_outcome_p3.found = found;
  end

  assign pipe_rsp_slot_release_p3 = commit_fire_p3 && mesh && s1.slot_ok && (retry || !respond);
  assign commit_init_p3 = commit_fire_p3 && maint && op.maint.kind == MOP_INIT;

  // MSHR COMMAND
  // A command joins exactly when the op hit an MSHR at P1, so the kind and index are
  // selected by that hit and only the valid bit waits for the resource checks.
  always_comb begin
    pipe_mshr_cmd_p3 = '0;
    pipe_mshr_cmd_p3.valid = commit_fire_p3 && (mshr_alloc || mshr_join);
    pipe_mshr_cmd_p3.allocate = !s2.mshr.hit;
    pipe_mshr_cmd_p3.index = s2.mshr.hit ? s2.mshr.index : mshr_pipe_free_index;
    pipe_mshr_cmd_p3.addr = op.req.addr;
    pipe_mshr_cmd_p3.set = s1.set;
    pipe_mshr_cmd_p3.way = victim_way;
    pipe_mshr_cmd_p3.bypass = mshr_bypass;
    pipe_mshr_cmd_p3.target.is_write = is_write;
    pipe_mshr_cmd_p3.target.txn_id = op.req.txn_id;
    pipe_mshr_cmd_p3.target.wdb_index = op.req.wdb_index;
  end

  // LINE OF THE DATA WAY
  // The victim's line and the line of a way known since P2 are selected apart and joined last
  // by a select that does not wait for the victim, so the way index drives one select of whole
  // line addresses. A dirty victim and a line to clean are both the data way's line, so the
  // write-back address takes the same two lines. A receiver reads either address only with its
  // valid bit.
  way_t       known_way;
  line_addr_t known_line;
  logic       victim_line_sel;
  line_addr_t wb_addr;

  assign known_way = !maint ? hit_way : op.maint.kind == MOP_SCRUB ? op.maint.way :
                     op.maint.kind == MOP_INIT ? hit_way : maint_way;
  assign known_line = line_from_tag(s2.word[known_way].tag, s1.set);
  assign victim_line_sel = miss_branch && victim_alloc;
  assign wb_addr = victim_line_sel ? victim_line : write_through ? op.req.addr : known_line;

  // WRITE-BACK RESERVATION
  always_comb begin
    pipe_wbb_alloc_p3 = '0;
    pipe_wbb_alloc_p3.valid = commit_fire_p3 && wb_take;
    pipe_wbb_alloc_p3.for_maint = maint;
    pipe_wbb_alloc_p3.wb_index = wbb_pipe_free.wb_index;
    pipe_wbb_alloc_p3.tracker = wbb_pipe_free.tracker_index;
    pipe_wbb_alloc_p3.addr = wb_addr;
  end

  // DATA COMMAND
  always_comb begin
    pipe_data_cmd_p3 = '0;
    pipe_data_cmd_p3.valid = commit_fire_p3 && done &&
                             (read_line || use_wdb || respond || scrub || write_line);
    pipe_data_cmd_p3.set = s1.set;
    pipe_data_cmd_p3.way = data_way;
    pipe_data_cmd_p3.addr = victim_line_sel ? victim_line : known_line;
    pipe_data_cmd_p3.read_line = read_line;
    pipe_data_cmd_p3.use_wdb = use_wdb;
    pipe_data_cmd_p3.wdb_index = op.req.wdb_index;
    pipe_data_cmd_p3.free_wdb = use_wdb;
    pipe_data_cmd_p3.merge = merge;
    pipe_data_cmd_p3.write_line = write_line;
    pipe_data_cmd_p3.to_writeback = to_writeback;
    pipe_data_cmd_p3.write_through = write_through;
    pipe_data_cmd_p3.wb_index = wbb_pipe_free.wb_index;
    pipe_data_cmd_p3.scrub = scrub;
    pipe_data_cmd_p3.respond = respond;
    pipe_data_cmd_p3.rsp = rsp;
  end

  // COUNTERS
  // The decrement's partition does not wait for the resource checks, because a receiver reads it
  // only with its valid bit.
  (* keep *)
  logic count_install;  // a fired miss that installs
  logic count_miss;

  assign count_install = wb_short_resv ? count_alloc && (wb_ready_short || !victim_dirty) :
                                         count_alloc && (wb_ready_full || !victim_dirty);
  assign count_miss = count_install || count_bypass;

  always_comb begin
    pipe_part_update_p3 = '0;
    pipe_part_update_p3.inc_valid = count_install;
    pipe_part_update_p3.inc_part = s2.part;
    pipe_part_update_p3.dec_valid = (count_install && victim_counted) || count_maint;
    pipe_part_update_p3.dec_part = occ_dec_part;
    pipe_part_update_p3.dec2_valid = commit_fire_p3 && err.ue_any && ue_word.valid;
    pipe_part_update_p3.dec2_part = ue_word.partition;
    pipe_part_update_p3.miss_valid = count_miss;
    pipe_part_update_p3.miss_part = s2.part;
    pipe_part_update_p3.leader_learned = {Partitions{count_miss}} & stage_p3.leader_learned;
    pipe_part_update_p3.leader_srrip = {Partitions{count_miss}} & stage_p3.leader_srrip;
  end

  // SAMPLER
  always_comb begin
    pipe_sampler_access_p3 = '0;
    pipe_sampler_access_p3.valid = commit_fire_p3 && mesh && done && !kind.unknown;
    pipe_sampler_access_p3.set = s1.set;
    pipe_sampler_access_p3.tag = s1.tag;
    pipe_sampler_access_p3.index =
        pred_index(s2.group, hit && !s2.mshr.hit, op.req.signature, op.req.prefetch);
  end

  // TAG WRITE
  // A hit, join or maintenance op writes a way known since P2. A miss writes its victim,
  // and each way's select takes that way's own dirty bit, so the victim's dirty state is
  // not reduced on the way to the write mask.
  way_mask_t target_onehot;
  way_mask_t install_onehot;
  logic      install_go;

  assign target_onehot = maint ? prep.maint_onehot : prep.hit_onehot;
  assign install_go = miss_branch && !victim_pipe_result_p3.bypass && (!fetch_kind || mshr_ok);

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      install_onehot[w] = victim_onehot[w] && (!prep.way_dirty[w] || wb_ok);
    end
  end

  always_comb begin
    commit_tag_write_p3.code = prep.op_code;
    commit_tag_write_p3.way_onehot = '0;
    if (commit_fire_p3) begin
      commit_tag_write_p3.way_onehot = (target_write ? target_onehot : '0) |
                                       (install_go ? install_onehot : '0);
    end
  end

  // REPLACEMENT WRITE
  always_comb begin
    commit_repl_op_p3 = '0;
    commit_repl_op_p3.valid = commit_fire_p3 && done &&
                              ((mesh && !kind.unknown) || (maint && op.maint.kind == MOP_INIT));
    commit_repl_op_p3.init = maint;
    commit_repl_op_p3.kind = repl_kind;
    commit_repl_op_p3.way_onehot = repl_onehot;
    commit_repl_op_p3.srrip_age = victim_pipe_result_p3.srrip_age;
  end

endmodule
