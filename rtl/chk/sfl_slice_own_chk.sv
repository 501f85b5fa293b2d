// Line ownership rules that need the tag pipeline, the MSHR table and the write tracker together.
module sfl_slice_own_chk
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
(
    // whole structs come in and only some fields are read
    // verilator lint_off UNUSEDSIGNAL
    input logic                             clk,
    input logic                             rst_n,
    input way_mask_t                        tag_write_ways_p3,
    input tag_word_t                        tag_write_word_p3,
    input set_t                             tag_write_set_p3,
    input way_mask_t                        way_valid_p3,
    input tag_word_t   [          Ways-1:0] way_word_p3,
    input mshr_cmd_t                        pipe_mshr_cmd_p3,
    input wb_alloc_t                        pipe_wbb_alloc_p3,
    input mshr_entry_t [         Mshrs-1:0] table_fill_entries,
    input logic        [TrackerEntries-1:0] tracker_live,
    input line_addr_t  [TrackerEntries-1:0] tracker_addr
    // verilator lint_on UNUSEDSIGNAL
);

  // INSTALL AT P3
  // A tag write installs a line when the way did not already hold that line valid. Hit, join and
  // clean writes rewrite the line that is there, and an invalidate writes no line.
  logic       tag_write_valid_p3;
  way_mask_t  same_line_p3;
  logic       install_p3;
  line_addr_t install_line_p3;

  for (genvar w = 0; w < Ways; w++) begin : g_same
    assign same_line_p3[w] = way_valid_p3[w] && way_word_p3[w].tag == tag_write_word_p3.tag;
  end

  assign tag_write_valid_p3 = |tag_write_ways_p3;
  assign install_p3 = tag_write_valid_p3 && tag_write_word_p3.valid &&
      !(|(tag_write_ways_p3 & same_line_p3));
  assign install_line_p3 = line_from_tag(tag_write_word_p3.tag, tag_write_set_p3);

  // HOLDERS OF EACH LINE
  logic [         Mshrs-1:0] mshr_live;
  logic [         Mshrs-1:0] mshr_holds_install;
  logic [         Mshrs-1:0] mshr_holds_wb;
  logic [         Mshrs-1:0] mshr_reserves_write;
  logic [         Mshrs-1:0] mshr_line_kept;
  logic [TrackerEntries-1:0] tracker_holds_install;
  logic [TrackerEntries-1:0] tracker_holds_fetch;
  logic [TrackerEntries-1:0] tracker_holds_wb;

  for (genvar i = 0; i < Mshrs; i++) begin : g_mshr
    assign mshr_live[i] = table_fill_entries[i].state != MSHR_IDLE;
    assign mshr_holds_install[i] = mshr_live[i] && table_fill_entries[i].addr == install_line_p3;
    assign mshr_holds_wb[i] = mshr_live[i] && table_fill_entries[i].addr == pipe_wbb_alloc_p3.addr;
    assign mshr_reserves_write[i] = mshr_live[i] && !table_fill_entries[i].bypass &&
        table_fill_entries[i].set == tag_write_set_p3 &&
        tag_write_ways_p3[table_fill_entries[i].way];
    assign mshr_line_kept[i] = tag_write_word_p3.valid && line_from_tag(
        tag_write_word_p3.tag, tag_write_set_p3
    ) == table_fill_entries[i].addr;
  end

  for (genvar j = 0; j < TrackerEntries; j++) begin : g_tracker
    assign tracker_holds_install[j] = tracker_live[j] && tracker_addr[j] == install_line_p3;
    assign tracker_holds_fetch[j] = tracker_live[j] && tracker_addr[j] == pipe_mshr_cmd_p3.addr;
    assign tracker_holds_wb[j] = tracker_live[j] && tracker_addr[j] == pipe_wbb_alloc_p3.addr;
  end

  // NO INSTALL OF A HELD LINE
  assert property (@(posedge clk) disable iff (!rst_n) install_p3 |-> mshr_holds_install == '0)
  else $error("sfl_slice: line installed while an MSHR holds it");

  assert property (@(posedge clk) disable iff (!rst_n) install_p3 |-> tracker_holds_install == '0)
  else $error("sfl_slice: line installed while a write tracker entry holds it");

  // NO FETCH AND WRITE OF ONE LINE TOGETHER
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_mshr_cmd_p3.valid && pipe_mshr_cmd_p3.allocate |-> tracker_holds_fetch == '0)
  else $error("sfl_slice: MSHR allocated for a line the write tracker holds");

  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_wbb_alloc_p3.valid |-> mshr_holds_wb == '0 && tracker_holds_wb == '0)
  else $error("sfl_slice: write-back of a line an MSHR or the write tracker holds");

  // RESERVED WAYS KEEP THEIR LINE
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_write_valid_p3 |-> (mshr_reserves_write & ~mshr_line_kept) == '0)
  else $error("sfl_slice: tag write takes a way an MSHR has reserved");

endmodule

bind sfl_slice sfl_slice_own_chk u_sfl_slice_own_chk (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .tag_write_ways_p3 (u_tag_pipe.tag_write_p3.way_onehot),
    .tag_write_word_p3 (u_tag_pipe.tag_write_p3.code.word),
    .tag_write_set_p3  (u_tag_pipe.ram_wr_set_p3),
    .way_valid_p3      (u_tag_pipe.way_valid_p3),
    .way_word_p3       (u_tag_pipe.stage_p3_q.base.word),
    .pipe_mshr_cmd_p3  (pipe_mshr_cmd_p3),
    .pipe_wbb_alloc_p3 (pipe_wbb_alloc_p3),
    .table_fill_entries(u_mshr.u_table.entry_q),
    .tracker_live      (wbb_tracker_busy),
    .tracker_addr      (u_wbb.tracker_addr_q)
);
