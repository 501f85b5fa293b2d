// Formal harness of sfl_mshr_table: P3 commands and fill-engine events under the unit contract.
module sfl_mshr_table_fv
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
(
    input logic        clk,
    input mshr_lookup_req_t pipe_mshr_lookup_p1,
    input mshr_check_t pipe_mshr_check_p2,
    input mshr_cmd_t   pipe_mshr_cmd_p3,
    input mshr_event_t axi_table_accept,
    input mshr_event_t axi_table_head,
    input mshr_event_t fill_table_write_f3,
    input mshr_event_t fill_table_release_f5
);

  logic                      rst_n;
  logic                      start_q = 1'b1;
  mshr_lookup_t              mshr_pipe_lookup_p1;
  logic                      mshr_pipe_join_ok_p3;
  mshr_index_t               mshr_pipe_free_index;
  logic         [MshrBits:0] mshr_pipe_free_count;
  logic                      mshr_any_free;
  fill_head_t                table_fill_head_f1;
  mshr_entry_t  [ Mshrs-1:0] entries;
  logic                      cmd_line_live;

  // RESET IN THE FIRST CYCLE
  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  sfl_mshr_table u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pipe_mshr_lookup_p1  (pipe_mshr_lookup_p1),
      .mshr_pipe_lookup_p1  (mshr_pipe_lookup_p1),
      .pipe_mshr_check_p2   (pipe_mshr_check_p2),
      .mshr_pipe_join_ok_p3 (mshr_pipe_join_ok_p3),
      .pipe_mshr_cmd_p3     (pipe_mshr_cmd_p3),
      .mshr_pipe_free_index (mshr_pipe_free_index),
      .mshr_pipe_free_count (mshr_pipe_free_count),
      .mshr_any_free        (mshr_any_free),
      .axi_table_accept     (axi_table_accept),
      .axi_table_head       (axi_table_head),
      .table_fill_head_f1   (table_fill_head_f1),
      .fill_table_write_f3  (fill_table_write_f3),
      .fill_table_release_f5(fill_table_release_f5),
      .table_target_slots   ()
  );

  assign entries = u_dut.entry_q;

  // AXI MASTER AND FILL ENGINE
  // A beat is pushed into the R FIFO for a pending entry and reaches the head in a later cycle, so
  // the head entry is already closed. The table claims the head's entry while it is pending.

  always_comb
    assume (!axi_table_accept.valid || entries[axi_table_accept.index].state == MSHR_PENDING);
  always_comb
    assume (!axi_table_head.valid || (entries[axi_table_head.index].closed &&
      (entries[axi_table_head.index].state == MSHR_PENDING ||
       entries[axi_table_head.index].state == MSHR_DRAINING)));
  always_comb
    assume (!fill_table_write_f3.valid ||
      entries[fill_table_write_f3.index].state == MSHR_DRAINING);
  always_comb
    assume (!fill_table_release_f5.valid ||
      entries[fill_table_release_f5.index].state == MSHR_WRITING);

  // TAG PIPELINE AT P3
  // An allocation takes the offered entry for a line no MSHR holds. The pipe gates it with the free
  // count, which the count task proves equal to the idle entries, so the any-free level stands in
  // for it here. A join follows the check of the same entry and line, which the checker holds for
  // P3, so that assumption is made there. The pipe makes no command while it stalls, and the set
  // interlock keeps the line of a valid P2 check out of the P3 command.
  always_comb begin
    cmd_line_live = 1'b0;
    for (int i = 0; i < Mshrs; i++) begin
      if (entries[i].state != MSHR_IDLE && entries[i].addr == pipe_mshr_cmd_p3.addr)
        cmd_line_live = 1'b1;
    end
  end

  always_comb
    assume (!(pipe_mshr_cmd_p3.valid && pipe_mshr_cmd_p3.allocate) ||
      (mshr_any_free && pipe_mshr_cmd_p3.index == mshr_pipe_free_index));
  // The free count does not depend on lines, so its task leaves them free.
`ifndef SFL_FORMAL_COUNT
  always_comb assume (!(pipe_mshr_cmd_p3.valid && pipe_mshr_cmd_p3.allocate) || !cmd_line_live);
`endif
  always_comb assume (!pipe_mshr_cmd_p3.valid || pipe_mshr_check_p2.advance);
  always_comb
    assume (!(pipe_mshr_cmd_p3.valid && pipe_mshr_check_p2.valid &&
      pipe_mshr_cmd_p3.addr == pipe_mshr_check_p2.addr));

endmodule
