// Set interlock between maintenance operations and request-table entries from pick to P3, and the maintenance share of the issue slot.
module sfl_maint_lock
  import sfl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pipe_stall,
    input logic pipe_ingress_hold,
    // PRESENTED OPERATION
    input logic maint_ingress_op_valid,
    // verilator lint_off UNUSEDSIGNAL
    input maint_op_t maint_ingress_op,  // kind, address and set used
    // verilator lint_on UNUSEDSIGNAL
    output logic ingress_maint_op_taken,
    // REQUEST TABLE
    input logic ingress_table_accept,
    input req_index_t table_ingress_accept_index,
    input set_t ingress_lock_accept_set,
    input logic [ReqEntries-1:0] table_lock_picked,  // the table's pick register
    input logic [ReqEntries-1:0] table_lock_ready,  // before the block
    input logic [ReqEntries-1:0] table_issue_valid,
    input logic [ReqEntries-1:0] table_lock_in_flight,
    input set_t [ReqEntries-1:0] table_lock_set,
    output logic [ReqEntries-1:0] lock_table_block,
    output logic lock_table_maint_wins,  // held operation wins, before the pick register's compare
    output logic [ReqEntries-1:0] lock_table_maint_match
);

  localparam int unsigned N = ReqEntries;
  localparam int unsigned Stages = 4;  // P0 to P3

  typedef struct packed {
    logic         valid;
    set_t         set;
    logic [N-1:0] block;  // table entries of the same set, used while valid
  } stage_t;

  typedef struct packed {
    logic         present;     // operation seen last cycle and not taken
    logic         blocked;     // presented operation meets a set in flight
    logic         table_idle;  // no request-table entry in flight
    logic [N-1:0] match;       // table entries of the presented operation's set
  } slot_t;

  typedef struct packed {
    logic         last_maint;  // the previous slot went to maintenance
    logic [N-1:0] block;       // entries held by an operation in flight
  } share_t;

  stage_t [Stages-1:0] stage_q;
  stage_t [Stages-1:0] stage_next;
  stage_t [Stages-1:0] stage_d;
  logic                stage_en;
  slot_t               slot_q;
  slot_t               slot_d;
  logic                slot_en;
  share_t              share_q;
  share_t              share_d;
  logic                share_en;
  set_t                maint_set;
  logic   [     N-1:0] accept_onehot;
  logic   [     N-1:0] match;
  logic                stage_hit;
  logic                advance;
  logic                pick_enable;
  logic                pick_hit;
  logic                table_any_ready;
  logic                maint_ready;
  logic                maint_first;
  logic                take_held;
  logic                take_first;
  logic                take_maint;
  // verilator lint_off UNUSEDSIGNAL
  logic   [     N-1:0] stage_block;  // for the checker
  // verilator lint_on UNUSEDSIGNAL

  assign maint_set = (maint_ingress_op.kind == MOP_ADDR) ? line_set(
      maint_ingress_op.addr
  ) : maint_ingress_op.set;
  assign accept_onehot = ingress_table_accept ? ({{(N-1){1'b0}}, 1'b1} << table_ingress_accept_index) : '0;
  assign advance = !pipe_stall;
  assign pick_enable = !pipe_stall && !pipe_ingress_hold;

  // OPERATIONS IN FLIGHT
  // The presented operation's set and block are loaded on every advance, and only the valid bit
  // waits for the grant, which settles late.
  always_comb begin
    stage_next = stage_q;
    if (advance) begin
      for (int k = Stages - 1; k > 0; k--) stage_next[k] = stage_q[k-1];
      stage_next[0].valid = 1'b0;
      stage_next[0].set   = maint_set;
      stage_next[0].block = match & table_issue_valid;
    end

    // A new entry compares against every operation in flight.
    for (int k = 0; k < Stages; k++) begin
      for (int i = 0; i < N; i++) begin
        if (accept_onehot[i]) stage_next[k].block[i] = stage_next[k].set == ingress_lock_accept_set;
      end
    end

    stage_d = stage_next;
    if (advance) stage_d[0].valid = take_maint;
  end

  assign stage_en = advance || ingress_table_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_q <= '0;
    else if (stage_en) stage_q <= stage_d;
  end

  // PRESENTED OPERATION
  // The table compare of a waiting operation is registered and used from its second cycle. In its
  // first cycle an operation may go only while no table entry is in flight, which needs just the
  // four compares against maintenance operations in flight. That keeps the initialization sweep
  // at one operation per cycle. The slot then also wants no table entry ready, so the late
  // first-cycle compare never gates a table pick. The engine holds an operation unchanged until it
  // is taken.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      match[i] = accept_onehot[i] ? (ingress_lock_accept_set == maint_set)
          : (table_lock_set[i] == maint_set);
    end
  end

  always_comb begin
    stage_hit = 1'b0;
    for (int k = 0; k < Stages; k++) begin
      stage_hit |= stage_q[k].valid && (stage_q[k].set == maint_set);
    end
  end

  // The table's in-flight vector holds every pick up to the previous cycle. This cycle's pick
  // is held against the operation in the next cycle, from the table's pick register and the
  // registered match.
  always_comb begin
    logic stage_hit_next;
    stage_hit_next = 1'b0;
    for (int k = 0; k < Stages; k++) begin
      stage_hit_next |= stage_next[k].valid && (stage_next[k].set == maint_set);
    end
    slot_d.present = maint_ingress_op_valid && !take_maint;
    slot_d.blocked = stage_hit_next || ((match & table_lock_in_flight) != '0);
    slot_d.table_idle = table_lock_in_flight == '0;
    slot_d.match = match;
  end

  assign slot_en = maint_ingress_op_valid || slot_q.present
      || (slot_d.table_idle != slot_q.table_idle);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_q <= '0;
    else if (slot_en) slot_q <= slot_d;
  end

  // A present operation is still valid, because the engine holds it until it is taken, so its
  // readiness comes from registers alone.
  assign pick_hit = (slot_q.match & table_lock_picked) != '0;
  assign maint_ready = slot_q.present && !slot_q.blocked && !pick_hit;
  assign maint_first = maint_ingress_op_valid && !slot_q.present && slot_q.table_idle
      && (table_lock_picked == '0) && !stage_hit;

  // SLOT SHARE
  // Maintenance wins unless it took the previous slot and a request is ready. An operation in its
  // first cycle goes only into a slot no request wants, so the pick does not wait for its compare.
  // The table forms the same win for its pick from this unit's registers, so neither decision
  // waits for the other.
  assign table_any_ready = (table_lock_ready & ~share_q.block) != '0;
  assign take_held = maint_ready && (!table_any_ready || !share_q.last_maint);
  assign take_first = maint_first && !table_any_ready;
  assign take_maint = pick_enable && (take_held || take_first);

  // The block vector is registered, so that the table's ready vector starts from registers. It
  // is loaded with the stages and equals the OR of their valid blocks.
  always_comb begin
    share_d = share_q;
    if (pick_enable) share_d.last_maint = take_maint;
    if (stage_en) begin
      share_d.block = '0;
      for (int k = 0; k < Stages; k++) begin
        if (stage_d[k].valid) share_d.block |= stage_d[k].block;
      end
    end
  end

  assign share_en = stage_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) share_q <= '0;
    else if (share_en) share_q <= share_d;
  end

  always_comb begin
    stage_block = '0;
    for (int k = 0; k < Stages; k++) begin
      if (stage_q[k].valid) stage_block |= stage_q[k].block;
    end
  end

  assign lock_table_block = share_q.block;
  assign lock_table_maint_wins = slot_q.present && !slot_q.blocked && !share_q.last_maint;
  assign lock_table_maint_match = slot_q.match;
  assign ingress_maint_op_taken = take_maint;

endmodule
