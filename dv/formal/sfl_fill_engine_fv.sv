// Formal harness of sfl_fill_engine: free R beats, table entries and output readiness.
module sfl_fill_engine_fv
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
(
    input logic                      clk,
    input logic                      axi_mshr_read_rsp_valid,
    input axi_read_rsp_t             axi_mshr_read_rsp,
    input fill_head_t                head_entry,
    input mshr_target_t              target_fill_data_f2,
    input wdb_data_t                 ingress_wdb_rdata,
    input logic                      ingress_mshr_wdb_grant,
    input logic                      data_mshr_fill_ready,
    input logic                      rsp_mshr_fill_freed,
    input logic                      target_is_write
);

  localparam int unsigned PushCountBits = $clog2(FillRspEntries + 2);

  typedef struct packed {
    logic          waiting;  // beat at the head last cycle and not popped
    mshr_index_t   tag;
    target_count_t targets;
    target_count_t reads;
    logic          bypass;
  } head_t;

  typedef struct packed {
    target_count_t targets_left;  // targets of the walk in F1 not yet read from the RAM
    target_count_t reads_left;    // read targets among them
    logic          ram_is_write;  // the target on the RAM output
    logic          is_write;      // the target in the F2 register
  } walk_t;

  logic                             rst_n;
  logic                             start_q = 1'b1;
  logic                             mshr_axi_read_rsp_ready;
  fill_head_t                       table_fill_head_f1;
  mshr_event_t                      fill_table_write_f3;
  mshr_event_t                      fill_table_release_f5;
  logic                             fill_target_read_en_f0;
  target_addr_t                     fill_target_read_addr_f0;
  logic                             fill_target_load_f1;
  logic                             fill_target_wdb_room_f1;
  wdb_ref_t                         mshr_ingress_wdb_free;
  fill_write_t                      mshr_data_fill;
  logic                             mshr_rsp_fill_push_valid;
  rsp_t                             mshr_rsp_fill_push;
  logic         [        Mshrs-1:0] mshr_freed;
  head_t                            head_q;
  logic         [PushCountBits-1:0] held_q;
  walk_t                            walk_q;

  // RESET IN THE FIRST CYCLE
  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  sfl_fill_engine u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .axi_mshr_read_rsp_valid (axi_mshr_read_rsp_valid),
      .axi_mshr_read_rsp       (axi_mshr_read_rsp),
      .mshr_axi_read_rsp_ready (mshr_axi_read_rsp_ready),
      .table_fill_head_f1      (table_fill_head_f1),
      .fill_table_write_f3     (fill_table_write_f3),
      .fill_table_release_f5   (fill_table_release_f5),
      .fill_target_read_en_f0  (fill_target_read_en_f0),
      .fill_target_read_addr_f0(fill_target_read_addr_f0),
      .fill_target_load_f1     (fill_target_load_f1),
      .target_fill_data_f2     (target_fill_data_f2),
      .fill_target_wdb_room_f1 (fill_target_wdb_room_f1),
      .ingress_mshr_wdb_grant  (ingress_mshr_wdb_grant),
      .ingress_wdb_rdata       (ingress_wdb_rdata),
      .mshr_ingress_wdb_free   (mshr_ingress_wdb_free),
      .mshr_data_fill          (mshr_data_fill),
      .data_mshr_fill_ready    (data_mshr_fill_ready),
      .mshr_rsp_fill_push_valid(mshr_rsp_fill_push_valid),
      .mshr_rsp_fill_push      (mshr_rsp_fill_push),
      .rsp_mshr_fill_freed     (rsp_mshr_fill_freed),
      .mshr_freed              (mshr_freed)
  );

  // R FIFO HEAD
  // The head beat stays until it is popped, and its entry is closed to joins from the first cycle
  // at the head, so its target counts hold. Every entry holds one to eight targets. The head
  // entry's fields are free, and registered as sfl_mshr_table registers them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) table_fill_head_f1 <= '0;
    else if (axi_mshr_read_rsp_valid) table_fill_head_f1 <= head_entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else begin
      head_q.waiting <= axi_mshr_read_rsp_valid && !mshr_axi_read_rsp_ready;
      head_q.tag <= axi_mshr_read_rsp.tag;
      head_q.targets <= head_entry.targets;
      head_q.reads <= head_entry.reads;
      head_q.bypass <= head_entry.bypass;
    end
  end

  always_comb
    assume (!head_q.waiting ||
      (axi_mshr_read_rsp_valid && axi_mshr_read_rsp.tag == head_q.tag &&
       head_entry.targets == head_q.targets && head_entry.reads == head_q.reads &&
       head_entry.bypass == head_q.bypass));
  always_comb
    assume (!axi_mshr_read_rsp_valid ||
      (head_entry.targets != '0 && 32'(head_entry.targets) <= MshrTargets &&
       head_entry.reads <= head_entry.targets));

  // TARGET RAM
  // The walk reads exactly the entry's targets, of which exactly its read count are reads. A pop
  // reads the first target of the popped entry, and any other read the next target of the walk.
  // The RAM output holds between reads, and the F2 register between loads.
  target_count_t read_targets_left;
  target_count_t read_reads_left;

  assign read_targets_left = mshr_axi_read_rsp_ready ? head_entry.targets : walk_q.targets_left;
  assign read_reads_left = mshr_axi_read_rsp_ready ? head_entry.reads : walk_q.reads_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= '0;
    end else begin
      if (fill_target_read_en_f0) begin
        walk_q.ram_is_write <= target_is_write;
        walk_q.targets_left <= read_targets_left - 1'b1;
        walk_q.reads_left   <= read_reads_left - target_count_t'(!target_is_write);
      end
      if (fill_target_load_f1) walk_q.is_write <= walk_q.ram_is_write;
    end
  end

  always_comb
    assume (!fill_target_read_en_f0 ||
      (target_is_write ? read_reads_left < read_targets_left : read_reads_left != '0));
  always_comb assume (target_fill_data_f2.is_write == walk_q.is_write);

  // TARGET-LIST WRITE-DATA READ
  // The target lists register the read from the next room bit and the write flag of the target
  // that F2 will hold, and it must equal the engine's own read.
  logic wdb_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wdb_read_q <= 1'b0;
    else
      wdb_read_q <= fill_target_wdb_room_f1 &&
          (fill_target_load_f1 ? walk_q.ram_is_write : walk_q.is_write);
  end

  always_comb if (rst_n) assert (wdb_read_q == u_dut.slot_wdb_read_f2);

  // FILL-RESPONSE QUEUE
  // A slot comes back only after its push. The checker counts its bound over cycles in which
  // every output is taken, so ready and grant are otherwise free.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= '0;
    else begin
      held_q <= held_q + PushCountBits'(mshr_rsp_fill_push_valid) -
          PushCountBits'(rsp_mshr_fill_freed);
    end
  end

  always_comb assume (!rsp_mshr_fill_freed || held_q != '0);

  // INDUCTION HELPERS
  // Fill-response credits are conserved: free, reserved for reads not yet pushed, and held by
  // the queue add up to the queue size. A walk reserves its reads as its first target issues.
  logic          [PushCountBits:0] reads_owed;
  logic                            walk_valid;
  logic                            walk_reserved;
  fill_head_t                      walk_head;
  target_count_t                   walk_targets_left;

  assign walk_valid = u_dut.walk_f1_q.valid;
  assign walk_head = u_dut.walk_head_f1;
  assign walk_reserved = walk_valid && u_dut.walk_f1_q.slot != '0;
  assign walk_targets_left = walk_valid ?
      walk_head.targets - target_count_t'(u_dut.walk_f1_q.slot) - 1'b1 : '0;
  assign reads_owed =
      (PushCountBits + 1)'(walk_reserved ? walk_q.reads_left + target_count_t'(!walk_q.ram_is_write) : '0) +
      (PushCountBits + 1)'(u_dut.slot_f2_q.valid && !walk_q.is_write) +
      (PushCountBits + 1)'(u_dut.merge_f3_q.slot.valid && !u_dut.merge_f3_q.target.is_write) +
      (PushCountBits + 1)'(u_dut.push_f3_q.valid);

  always_comb
    if (rst_n) assert (32'(u_dut.credit_q.free) + 32'(reads_owed) + 32'(held_q) == FillRspEntries);
  always_comb if (rst_n) assert (u_dut.u_sfl_fill_engine_progress_chk.held_q == held_q);
  always_comb if (rst_n) assert (walk_q.targets_left == walk_targets_left);
  always_comb
    if (rst_n)
      assert (u_dut.room_f2_q == (u_dut.slot_f2_q.valid && (!u_dut.merge_f3_q.slot.valid ||
          !u_dut.merge_f3_q.slot.last || !u_dut.install_f4_q.valid)));
  always_comb if (rst_n) assert (walk_q.reads_left <= walk_q.targets_left);
  always_comb
    if (rst_n)
      assert (!walk_valid || (walk_q.reads_left + target_count_t'(!walk_q.ram_is_write) <=
                              walk_head.reads));
  always_comb
    if (rst_n)
      assert (!walk_valid || u_dut.walk_f1_q.slot != '0 ||
              walk_q.reads_left + target_count_t'(!walk_q.ram_is_write) == walk_head.reads);
  always_comb
    if (rst_n)
      assert (!walk_valid || (walk_head.targets != '0 && 32'(walk_head.targets) <= MshrTargets &&
                              walk_head.reads <= walk_head.targets &&
                              target_count_t'(u_dut.walk_f1_q.slot) < walk_head.targets));
endmodule
