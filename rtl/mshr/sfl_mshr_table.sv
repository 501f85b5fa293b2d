// MSHR state table with the address and set CAMs and the P3 join check.
module sfl_mshr_table
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  mshr_lookup_req_t              pipe_mshr_lookup_p1,
    output mshr_lookup_t                  mshr_pipe_lookup_p1,
    input  mshr_check_t                   pipe_mshr_check_p2,
    output logic                          mshr_pipe_join_ok_p3,
    input  mshr_cmd_t                     pipe_mshr_cmd_p3,
    output mshr_index_t                   mshr_pipe_free_index,
    output logic             [MshrBits:0] mshr_pipe_free_count,
    output logic                          mshr_any_free,
    input  mshr_event_t                   axi_table_accept,
    input  mshr_event_t                   axi_table_head,
    output fill_head_t                    table_fill_head_f1,
    input  mshr_event_t                   fill_table_write_f3,
    input  mshr_event_t                   fill_table_release_f5,
    output target_slot_t     [ Mshrs-1:0] table_target_slots
);

  typedef struct packed {
    logic [MshrBits:0] idle;  // entries in MSHR_IDLE
  } free_state_t;

  mshr_entry_t   [Mshrs-1:0] entry_q;
  mshr_entry_t   [Mshrs-1:0] entry_d;
  logic          [Mshrs-1:0] entry_en;
  free_state_t               free_q;
  free_state_t               free_d;
  logic                      free_en;
  logic          [Mshrs-1:0] entry_idle;
  logic          [Mshrs-1:0] lookup_addr_match;
  logic          [Mshrs-1:0] lookup_set_match;
  logic          [Mshrs-1:0] lookup_hit_match;
  mshr_state_e               check_state;
  line_addr_t                check_addr;
  target_count_t             check_targets;
  logic                      check_bypass;
  logic                      cmd_allocate_p3;
  logic                      cmd_is_read_p3;
  mshr_event_t               head_claim_f0;
  fill_head_t                head_f1_q;
  fill_head_t                head_f1_d;
  logic                      head_f1_en;

  assign cmd_allocate_p3 = pipe_mshr_cmd_p3.valid && pipe_mshr_cmd_p3.allocate;
  assign cmd_is_read_p3  = !pipe_mshr_cmd_p3.target.is_write;

  // ENTRY UPDATES
  for (genvar i = 0; i < Mshrs; i++) begin : g_entry
    logic cmd_hit;
    logic accept_hit;
    logic claim_hit;
    logic write_hit;
    logic release_hit;

    assign cmd_hit = pipe_mshr_cmd_p3.valid && pipe_mshr_cmd_p3.index == MshrBits'(i);
    assign accept_hit = axi_table_accept.valid && axi_table_accept.index == MshrBits'(i);
    assign claim_hit = head_claim_f0.valid && head_claim_f0.index == MshrBits'(i);
    assign write_hit = fill_table_write_f3.valid && fill_table_write_f3.index == MshrBits'(i);
    assign release_hit = fill_table_release_f5.valid && fill_table_release_f5.index == MshrBits'(i);

    always_comb begin
      entry_d[i] = entry_q[i];
      if (cmd_hit && pipe_mshr_cmd_p3.allocate) begin
        entry_d[i].state   = MSHR_PENDING;
        entry_d[i].addr    = pipe_mshr_cmd_p3.addr;
        entry_d[i].set     = pipe_mshr_cmd_p3.set;
        entry_d[i].way     = pipe_mshr_cmd_p3.way;
        entry_d[i].bypass  = pipe_mshr_cmd_p3.bypass;
        entry_d[i].closed  = 1'b0;
        entry_d[i].targets = target_count_t'(1);
        entry_d[i].reads   = target_count_t'(cmd_is_read_p3);
      end else if (cmd_hit) begin
        entry_d[i].targets = entry_q[i].targets + 1'b1;
        entry_d[i].reads   = entry_q[i].reads + target_count_t'(cmd_is_read_p3);
      end
      if (accept_hit) entry_d[i].closed = 1'b1;
      if (claim_hit) entry_d[i].state = MSHR_DRAINING;
      if (write_hit) entry_d[i].state = MSHR_WRITING;
      if (release_hit) entry_d[i].state = MSHR_IDLE;
    end

    assign entry_en[i] = cmd_hit || accept_hit || claim_hit || write_hit || release_hit;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) entry_q[i] <= '0;
      else if (entry_en[i]) entry_q[i] <= entry_d[i];
    end

    assign entry_idle[i] = entry_q[i].state == MSHR_IDLE;
  end

  // F0 CLAIM AND HEAD ENTRY
  // The R beat at the head claims its entry in its first cycle there. Its fields are registered
  // here, so the fill engine takes one registered entry in F1 rather than every entry in F0. The
  // entry was closed a cycle before the head at the latest, so its counts are final.
  assign head_claim_f0.valid = axi_table_head.valid &&
      entry_q[axi_table_head.index].state == MSHR_PENDING;
  assign head_claim_f0.index = axi_table_head.index;

  always_comb begin
    head_f1_d.targets = entry_q[axi_table_head.index].targets;
    head_f1_d.reads   = entry_q[axi_table_head.index].reads;
    head_f1_d.bypass  = entry_q[axi_table_head.index].bypass;
    head_f1_d.set     = entry_q[axi_table_head.index].set;
    head_f1_d.way     = entry_q[axi_table_head.index].way;
  end

  assign head_f1_en = axi_table_head.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_f1_q <= '0;
    else if (head_f1_en) head_f1_q <= head_f1_d;
  end

  assign table_fill_head_f1 = head_f1_q;

  // NEXT TARGET PLACE OF EVERY ENTRY
  // A full entry takes no join, so its count never needs the carry bit here.
  for (genvar i = 0; i < Mshrs; i++) begin : g_slot
    assign table_target_slots[i] = target_slot_t'(entry_q[i].targets);
  end

  // FREE COUNT AND INDEX
  always_comb begin
    free_d.idle = free_q.idle;
    if (cmd_allocate_p3 && !fill_table_release_f5.valid) free_d.idle = free_q.idle - 1'b1;
    if (!cmd_allocate_p3 && fill_table_release_f5.valid) free_d.idle = free_q.idle + 1'b1;
  end

  assign free_en = cmd_allocate_p3 || fill_table_release_f5.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_q <= '{idle: (MshrBits + 1)'(Mshrs)};
    else if (free_en) free_q <= free_d;
  end

  always_comb begin
    mshr_pipe_free_index = '0;
    for (int i = Mshrs - 1; i >= 0; i--) begin
      if (entry_idle[i]) mshr_pipe_free_index = MshrBits'(i);
    end
  end

  assign mshr_pipe_free_count = free_q.idle;
  assign mshr_any_free = |entry_idle;

  // ADDRESS AND SET CAMS
  // A way is reserved by one MSHR at most, and while it is, it holds that MSHR's line. A lookup
  // by set and way therefore finds the same entry as one by the line in the way, without the
  // tag RAM read on the path.
  for (genvar i = 0; i < Mshrs; i++) begin : g_cam
    assign lookup_addr_match[i] = !entry_idle[i] && entry_q[i].addr == pipe_mshr_lookup_p1.addr;
    assign lookup_set_match[i] = !entry_idle[i] && !entry_q[i].bypass &&
        entry_q[i].set == pipe_mshr_lookup_p1.set;
    assign lookup_hit_match[i] = pipe_mshr_lookup_p1.by_way ?
        (lookup_set_match[i] && entry_q[i].way == pipe_mshr_lookup_p1.way) : lookup_addr_match[i];
  end

  always_comb begin
    mshr_pipe_lookup_p1 = '0;
    mshr_pipe_lookup_p1.hit = pipe_mshr_lookup_p1.valid && |lookup_hit_match;
    for (int unsigned i = 0; i < Mshrs; i++) begin
      if (lookup_hit_match[i]) mshr_pipe_lookup_p1.index |= MshrBits'(i);
      if (pipe_mshr_lookup_p1.valid && lookup_set_match[i]) begin
        mshr_pipe_lookup_p1.reserved_ways[entry_q[i].way] = 1'b1;
      end
    end
  end

  // P3 JOIN CHECK
  // The entry is checked in P2 and the result registered, so the tag pipeline sees a flop. The
  // entry reads in P3 as it read in P2, apart from its closed flag: the P3 command of the P2
  // cycle cannot name the same line, because the set interlock keeps one set out of P2 and P3
  // at once, and no command is made while the pipe stalls. A push in the P2 cycle, or in any
  // cycle P3 holds its operation, clears the registered result. The beat reaches the fill engine
  // a cycle after its push at the earliest, so the claim never meets a join in P3.
  typedef struct packed {
    logic        ok;
    mshr_index_t index;
  } join_check_t;

  join_check_t join_check_q;
  join_check_t join_check_d;
  logic        join_check_en;
  logic        check_open_p2;
  logic        check_closed_p2;
  logic        check_closed_p3;

  assign check_state = entry_q[pipe_mshr_check_p2.index].state;
  assign check_addr = entry_q[pipe_mshr_check_p2.index].addr;
  assign check_targets = entry_q[pipe_mshr_check_p2.index].targets;
  assign check_bypass = entry_q[pipe_mshr_check_p2.index].bypass;

  // Closed flag as it will be at the edge. The push index is compared rather than decoded, so
  // the AXI master's ID-table read meets one 6-bit compare on its way to the join register. The
  // clear at allocation is left out, because an allocated entry was idle and fails on its state.
  assign check_closed_p2 = entry_q[pipe_mshr_check_p2.index].closed ||
      (axi_table_accept.valid && axi_table_accept.index == pipe_mshr_check_p2.index);
  assign check_closed_p3 = entry_q[join_check_q.index].closed ||
      (axi_table_accept.valid && axi_table_accept.index == join_check_q.index);

  assign check_open_p2 = pipe_mshr_check_p2.valid && check_state == MSHR_PENDING &&
      check_addr == pipe_mshr_check_p2.addr &&
      check_targets < target_count_t'(MshrTargets) &&
      !(check_bypass && pipe_mshr_check_p2.is_write) && !check_closed_p2;

  always_comb begin
    if (pipe_mshr_check_p2.advance) begin
      join_check_d.ok = check_open_p2;
      join_check_d.index = pipe_mshr_check_p2.index;
    end else begin
      join_check_d.ok = join_check_q.ok && !check_closed_p3;
      join_check_d.index = join_check_q.index;
    end
  end

  assign join_check_en = pipe_mshr_check_p2.advance || join_check_q.ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) join_check_q <= '0;
    else if (join_check_en) join_check_q <= join_check_d;
  end

  assign mshr_pipe_join_ok_p3 = join_check_q.ok;

endmodule
