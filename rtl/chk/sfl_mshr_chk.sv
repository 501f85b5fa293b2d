// Handshake, allocation and entry-state assertions for sfl_mshr.
// The checker watches whole port structs and reads only some fields.
// verilator lint_off UNUSEDSIGNAL
module sfl_mshr_chk
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input mshr_lookup_req_t              pipe_mshr_lookup_p1,
    input mshr_lookup_t                  mshr_pipe_lookup_p1,
    input mshr_check_t                   pipe_mshr_check_p2,
    input logic                          mshr_pipe_join_ok_p3,
    input mshr_cmd_t                     pipe_mshr_cmd_p3,
    input mshr_index_t                   mshr_pipe_free_index,
    input logic             [MshrBits:0] mshr_pipe_free_count,
    input logic                          mshr_axi_read_req_valid,
    input axi_read_req_t                 mshr_axi_read_req,
    input logic                          axi_mshr_read_req_ready,
    input logic                          axi_mshr_read_rsp_valid,
    input axi_read_rsp_t                 axi_mshr_read_rsp,
    input logic                          mshr_axi_read_rsp_ready,
    input logic                          axi_mshr_accept_valid,
    input mshr_index_t                   axi_mshr_accept_tag,
    input wdb_ref_t                      mshr_ingress_wdb_read,
    input logic                          ingress_mshr_wdb_grant,
    input wdb_ref_t                      mshr_ingress_wdb_free,
    input fill_write_t                   mshr_data_fill,
    input logic                          data_mshr_fill_ready,
    input logic                          mshr_rsp_fill_push_valid,
    input logic                          rsp_mshr_fill_freed,
    input logic             [ Mshrs-1:0] mshr_freed,
    input logic                          mshr_any_free,
    input mshr_entry_t      [ Mshrs-1:0] table_entries,
    input mshr_event_t                   table_claim_f0,
    input fill_head_t                    table_fill_head_f1,
    input logic                          walk_fresh_f1,
    input mshr_index_t                   walk_index_f1,
    input logic                          fill_target_read_en_f0,
    input target_addr_t                  fill_target_read_addr_f0,
    input logic                          target_write_valid_p4,
    input target_addr_t                  target_write_addr_p4,
    input mshr_event_t                   fill_table_write_f3,
    input mshr_event_t                   fill_table_release_f5,
    input logic                          fill_target_wdb_room_f1,
    input logic                          room_f2,
    input logic                          target_write_f2,
    input logic                          slot_valid_f2,
    input logic                          merge_valid_f3,
    input logic                          merge_last_f3,
    input logic                          install_valid_f4
);

  localparam int unsigned PushCountBits = $clog2(FillRspEntries + 2);

  // HELPERS
  logic [Mshrs-1:0] entry_live;
  logic [Mshrs-1:0] line_match;
  logic [Mshrs-1:0] cmd_line_match;
  logic [Mshrs-1:0] cmd_way_match;
  logic [Mshrs-1:0] lookup_way_match;
  logic [MshrBits:0] idle_count;
  mshr_entry_t check_entry;
  mshr_check_t check_p3_q;
  logic join_direct_p3;
  mshr_entry_t cmd_entry;
  mshr_entry_t head_entry;
  logic [PushCountBits-1:0] push_outstanding_q;

  for (genvar i = 0; i < Mshrs; i++) begin : g_entry
    assign entry_live[i] = table_entries[i].state != MSHR_IDLE;
    assign line_match[i] = entry_live[i] && table_entries[i].addr == pipe_mshr_lookup_p1.addr;
    assign cmd_line_match[i] = entry_live[i] && table_entries[i].addr == pipe_mshr_cmd_p3.addr;
    assign lookup_way_match[i] = entry_live[i] && !table_entries[i].bypass &&
        table_entries[i].set == pipe_mshr_lookup_p1.set &&
        table_entries[i].way == pipe_mshr_lookup_p1.way;
    assign cmd_way_match[i] = entry_live[i] && !table_entries[i].bypass &&
        table_entries[i].set == pipe_mshr_cmd_p3.set &&
        table_entries[i].way == pipe_mshr_cmd_p3.way;
  end

  assign idle_count  = (MshrBits + 1)'(Mshrs - $countones(entry_live));
  assign check_entry = table_entries[check_p3_q.index];
  assign cmd_entry   = table_entries[pipe_mshr_cmd_p3.index];
  assign head_entry  = table_entries[axi_mshr_read_rsp.tag];

  // the check of the operation in P3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_p3_q <= '0;
    else if (pipe_mshr_check_p2.advance) check_p3_q <= pipe_mshr_check_p2;
  end

  // the join check made whole in P3
  assign join_direct_p3 = check_p3_q.valid && check_entry.state == MSHR_PENDING &&
      !check_entry.closed && check_entry.addr == check_p3_q.addr &&
      32'(check_entry.targets) < MshrTargets && !(check_entry.bypass && check_p3_q.is_write);

  // fill-response pushes not yet given back by the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) push_outstanding_q <= '0;
    else if (mshr_rsp_fill_push_valid || rsp_mshr_fill_freed) begin
      push_outstanding_q <= push_outstanding_q + PushCountBits'(mshr_rsp_fill_push_valid) -
          PushCountBits'(rsp_mshr_fill_freed);
    end
  end

  // HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_axi_read_req_valid && !axi_mshr_read_req_ready |=>
      mshr_axi_read_req_valid && $stable(
      mshr_axi_read_req
  ))
  else $error("sfl_mshr: AXI read request dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_data_fill.valid && !data_mshr_fill_ready |=> mshr_data_fill.valid && $stable(
      mshr_data_fill
  ))
  else $error("sfl_mshr: fill write dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_ingress_wdb_read.valid && !ingress_mshr_wdb_grant |=>
      mshr_ingress_wdb_read.valid && $stable(
      mshr_ingress_wdb_read.index
  ))
  else $error("sfl_mshr: write-data read dropped or changed before grant");

  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_axi_read_req_valid |-> table_entries[mshr_axi_read_req.tag].state == MSHR_PENDING &&
      table_entries[mshr_axi_read_req.tag].addr == mshr_axi_read_req.addr)
  else $error("sfl_mshr: AXI read request for an entry that is not pending on that line");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_mshr_read_rsp_valid && mshr_axi_read_rsp_ready |->
      head_entry.state == MSHR_PENDING || head_entry.state == MSHR_DRAINING)
  else $error("sfl_mshr: R beat popped for an entry that is not fetching");

  // FILL-RESPONSE CREDITS
  assert property (@(posedge clk) disable iff (!rst_n) 32'(push_outstanding_q) <= FillRspEntries)
  else $error("sfl_mshr: more fill responses than fill-response queue entries");

  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_mshr_fill_freed |-> push_outstanding_q != '0 || mshr_rsp_fill_push_valid)
  else $error("sfl_mshr: fill-response slot freed that was never pushed");

  // COMMANDS FROM P3
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_mshr_cmd_p3.valid && pipe_mshr_cmd_p3.allocate |->
      cmd_entry.state == MSHR_IDLE && cmd_line_match == '0 &&
      (pipe_mshr_cmd_p3.bypass || cmd_way_match == '0))
  else $error("sfl_mshr: allocation of a busy entry, a fetched line or a reserved way");

  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_mshr_cmd_p3.valid && !pipe_mshr_cmd_p3.allocate |->
      cmd_entry.state == MSHR_PENDING && cmd_entry.addr == pipe_mshr_cmd_p3.addr &&
      32'(cmd_entry.targets) < MshrTargets &&
      !(cmd_entry.bypass && pipe_mshr_cmd_p3.target.is_write) && !cmd_entry.closed &&
      !(table_claim_f0.valid && table_claim_f0.index == pipe_mshr_cmd_p3.index))
  else $error("sfl_mshr: join of an entry that does not take targets");

  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_pipe_join_ok_p3 |-> check_entry.state == MSHR_PENDING && !check_entry.closed &&
      check_entry.addr == check_p3_q.addr)
  else $error("sfl_mshr: join accepted for a closed entry or another line");

  assert property (@(posedge clk) disable iff (!rst_n)
      table_claim_f0.valid && table_claim_f0.index == check_p3_q.index |->
      !mshr_pipe_join_ok_p3)
  else $error("sfl_mshr: join accepted in the claim cycle");

  // The check registered from P2 equals the check made in P3, given that no P3 command names the
  // line of the check moving up and no command is made while the pipe stalls.
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pipe_mshr_cmd_p3.valid && pipe_mshr_check_p2.valid && pipe_mshr_check_p2.advance &&
        pipe_mshr_cmd_p3.addr == pipe_mshr_check_p2.addr))
  else $error("sfl_mshr: P3 command for the line of the P2 check");

  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_mshr_cmd_p3.valid |-> pipe_mshr_check_p2.advance)
  else $error("sfl_mshr: command while the pipe stalls");

  assert property (@(posedge clk) disable iff (!rst_n) mshr_pipe_join_ok_p3 == join_direct_p3)
  else $error("sfl_mshr: registered join check differs from the check made in P3");

  // CAMS AND FREE LIST
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(line_match))
  else $error("sfl_mshr: two entries hold one line");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lookup_way_match))
  else $error("sfl_mshr: two entries reserve one way");

  assert property (@(posedge clk) disable iff (!rst_n)
      !pipe_mshr_lookup_p1.valid |-> !mshr_pipe_lookup_p1.hit &&
      mshr_pipe_lookup_p1.reserved_ways == '0)
  else $error("sfl_mshr: lookup result without a lookup");

  assert property (@(posedge clk) disable iff (!rst_n) mshr_pipe_free_count == idle_count)
  else $error("sfl_mshr: free count disagrees with the idle entries");

  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_pipe_free_count != '0 |-> table_entries[mshr_pipe_free_index].state == MSHR_IDLE)
  else $error("sfl_mshr: free index names a busy entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_any_free == (mshr_pipe_free_count != '0))
  else $error("sfl_mshr: any-free level disagrees with the free count");

  // CLOSE BEFORE CLAIM
  // A beat is pushed into the R FIFO at least a cycle before it is at the head, so its entry has
  // stopped taking joins before the engine reads the target count.
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_mshr_accept_valid |->
      table_entries[axi_mshr_accept_tag].state == MSHR_PENDING &&
      !table_entries[axi_mshr_accept_tag].closed)
  else $error("sfl_mshr: R beat pushed for an entry not pending or already closed");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_mshr_read_rsp_valid |-> head_entry.closed)
  else $error("sfl_mshr: R beat at the head of an entry still open to joins");

  assert property (@(posedge clk) disable iff (!rst_n)
      table_claim_f0.valid |-> table_entries[table_claim_f0.index].closed)
  else $error("sfl_mshr: claim of an entry still open to joins");

  // ONE ENTRY HANDED TO THE FILL ENGINE
  // In the walk's first cycle the table's registered head fields are those of the walked entry.
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_fresh_f1 |->
      table_fill_head_f1.targets == table_entries[walk_index_f1].targets &&
      table_fill_head_f1.reads == table_entries[walk_index_f1].reads &&
      table_fill_head_f1.bypass == table_entries[walk_index_f1].bypass &&
      table_fill_head_f1.set == table_entries[walk_index_f1].set &&
      table_fill_head_f1.way == table_entries[walk_index_f1].way)
  else $error("sfl_mshr: head fields in F1 differ from the walked entry");

  // The RAM returns the old word on a read of the place written in the same cycle.
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_target_read_en_f0 && target_write_valid_p4 |->
      fill_target_read_addr_f0 != target_write_addr_p4)
  else $error("sfl_mshr: target read of the place written in the same cycle");

  // The registered room bit equals the room of F3 taken from the present stage state.
  assert property (@(posedge clk) disable iff (!rst_n)
      room_f2 == (slot_valid_f2 && (!merge_valid_f3 || !merge_last_f3 || !install_valid_f4)))
  else $error("sfl_mshr: registered write-data room differs from the F2 to F4 state");

  // The room bit sent ahead to the target lists is the room bit of the next cycle.
  assert property (@(posedge clk) disable iff (!rst_n) room_f2 == $past(fill_target_wdb_room_f1))
  else $error("sfl_mshr: room bit sent to the target lists differs from the next room bit");

  // The target lists' registered write-data read equals the room bit and the F2 write flag.
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_ingress_wdb_read.valid == (room_f2 && target_write_f2))
  else $error("sfl_mshr: registered write-data read differs from the room and the F2 target");

  // ENTRY STATE ORDER
  assert property (@(posedge clk) disable iff (!rst_n)
      table_claim_f0.valid |->
      table_entries[table_claim_f0.index].state == MSHR_PENDING)
  else $error("sfl_mshr: claim of an entry that is not pending");

  assert property (@(posedge clk) disable iff (!rst_n)
      fill_table_write_f3.valid |->
      table_entries[fill_table_write_f3.index].state == MSHR_DRAINING)
  else $error("sfl_mshr: walk finished on an entry that was not draining");

  assert property (@(posedge clk) disable iff (!rst_n)
      fill_table_release_f5.valid |->
      table_entries[fill_table_release_f5.index].state == MSHR_WRITING)
  else $error("sfl_mshr: release of an entry that was not writing");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mshr_freed))
  else $error("sfl_mshr: more than one entry freed in a cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_freed != '0 |-> fill_table_release_f5.valid &&
      mshr_freed[fill_table_release_f5.index])
  else $error("sfl_mshr: freed pulse without its release");

  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_ingress_wdb_free.valid |=> !mshr_ingress_wdb_free.valid ||
      mshr_ingress_wdb_free.index != $past(
      mshr_ingress_wdb_free.index
  ))
  else $error("sfl_mshr: write-data entry freed twice in a row");

endmodule
// verilator lint_on UNUSEDSIGNAL

bind sfl_mshr sfl_mshr_chk u_sfl_mshr_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .pipe_mshr_lookup_p1     (pipe_mshr_lookup_p1),
    .mshr_pipe_lookup_p1     (mshr_pipe_lookup_p1),
    .pipe_mshr_check_p2      (pipe_mshr_check_p2),
    .mshr_pipe_join_ok_p3    (mshr_pipe_join_ok_p3),
    .pipe_mshr_cmd_p3        (pipe_mshr_cmd_p3),
    .mshr_pipe_free_index    (mshr_pipe_free_index),
    .mshr_pipe_free_count    (mshr_pipe_free_count),
    .mshr_axi_read_req_valid (mshr_axi_read_req_valid),
    .mshr_axi_read_req       (mshr_axi_read_req),
    .axi_mshr_read_req_ready (axi_mshr_read_req_ready),
    .axi_mshr_read_rsp_valid (axi_mshr_read_rsp_valid),
    .axi_mshr_read_rsp       (axi_mshr_read_rsp),
    .mshr_axi_read_rsp_ready (mshr_axi_read_rsp_ready),
    .axi_mshr_accept_valid   (axi_mshr_accept_valid),
    .axi_mshr_accept_tag     (axi_mshr_accept_tag),
    .mshr_ingress_wdb_read   (mshr_ingress_wdb_read),
    .ingress_mshr_wdb_grant  (ingress_mshr_wdb_grant),
    .mshr_ingress_wdb_free   (mshr_ingress_wdb_free),
    .mshr_data_fill          (mshr_data_fill),
    .data_mshr_fill_ready    (data_mshr_fill_ready),
    .mshr_rsp_fill_push_valid(mshr_rsp_fill_push_valid),
    .rsp_mshr_fill_freed     (rsp_mshr_fill_freed),
    .mshr_freed              (mshr_freed),
    .mshr_any_free           (mshr_any_free),
    .table_entries           (u_table.entry_q),
    .table_claim_f0          (u_table.head_claim_f0),
    .table_fill_head_f1      (table_fill_head_f1),
    .walk_fresh_f1           (u_fill_engine.walk_f1_q.fresh),
    .walk_index_f1           (u_fill_engine.walk_f1_q.index),
    .fill_target_read_en_f0  (fill_target_read_en_f0),
    .fill_target_read_addr_f0(fill_target_read_addr_f0),
    .target_write_valid_p4   (u_targets.target_write_p4_q.valid),
    .target_write_addr_p4    (u_targets.target_write_p4_q.addr),
    .fill_table_write_f3     (fill_table_write_f3),
    .fill_table_release_f5   (fill_table_release_f5),
    .fill_target_wdb_room_f1 (fill_target_wdb_room_f1),
    .room_f2                 (u_fill_engine.room_f2_q),
    .target_write_f2         (target_fill_data_f2.is_write),
    .slot_valid_f2           (u_fill_engine.slot_f2_q.valid),
    .merge_valid_f3          (u_fill_engine.merge_f3_q.slot.valid),
    .merge_last_f3           (u_fill_engine.merge_f3_q.slot.last),
    .install_valid_f4        (u_fill_engine.install_f4_q.valid)
);
