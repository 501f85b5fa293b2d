// Fill engine: takes an MSHR's R beat, walks its targets in order and installs the line.
module sfl_fill_engine
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      axi_mshr_read_rsp_valid,
    input  axi_read_rsp_t             axi_mshr_read_rsp,
    output logic                      mshr_axi_read_rsp_ready,
    input  fill_head_t                table_fill_head_f1,
    output mshr_event_t               fill_table_write_f3,
    output mshr_event_t               fill_table_release_f5,
    output logic                      fill_target_read_en_f0,
    output target_addr_t              fill_target_read_addr_f0,
    output logic                      fill_target_load_f1,
    input  mshr_target_t              target_fill_data_f2,
    output logic                      fill_target_wdb_room_f1,
    input  logic                      ingress_mshr_wdb_grant,
    input  wdb_data_t                 ingress_wdb_rdata,
    output wdb_ref_t                  mshr_ingress_wdb_free,
    output fill_write_t               mshr_data_fill,
    input  logic                      data_mshr_fill_ready,
    output logic                      mshr_rsp_fill_push_valid,
    output rsp_t                      mshr_rsp_fill_push,
    input  logic                      rsp_mshr_fill_freed,
    output logic          [Mshrs-1:0] mshr_freed
);

  // STAGE STATE
  typedef struct packed {
    logic         valid;
    logic         fresh;  // first cycle, head fields still on table_fill_head_f1
    mshr_index_t  index;
    target_slot_t slot;   // target on the RAM output, next to issue
    logic         error;
    fill_head_t   head;
  } walk_t;

  typedef struct packed {
    logic        valid;
    mshr_index_t index;
    logic        first;
    logic        last;
    logic        error;
    logic        bypass;
    set_t        set;
    way_t        way;
  } slot_t;

  typedef struct packed {
    slot_t        slot;
    mshr_target_t target;
    logic         wdb_live;  // write data on ingress_wdb_rdata this cycle
  } merge_t;

  typedef struct packed {
    logic        valid;
    mshr_index_t index;
    logic        bypass;
    set_t        set;
    way_t        way;
  } install_t;

  typedef struct packed {
    fill_credit_t free;  // fill-response slots not reserved
  } credit_t;

  typedef struct packed {
    logic valid;
    rsp_t rsp;
  } push_t;

  // F0 R BEAT HEAD
  logic        head_pop_f0;

  // F1 TARGET WALK
  walk_t       walk_f1_q;
  walk_t       walk_f1_d;
  logic        walk_f1_en;
  fill_head_t  walk_head_f1;
  fill_line_t  beat_f1_q;
  logic        walk_credit_ok_f1;
  logic        walk_issue_f1;
  logic        walk_last_f1;
  logic        walk_ready_f1;
  logic        walk_next_f1;
  credit_t     credit_q;
  credit_t     credit_d;
  logic        credit_en;
  logic        credit_take_f1;

  // F2 TARGET OUT OF THE RAM
  slot_t       slot_f2_q;
  slot_t       slot_f2_d;
  logic        slot_f2_en;
  fill_line_t  beat_f2_q;
  logic        slot_write_f2;
  logic        slot_wdb_read_f2;
  logic        slot_granted_f2;
  logic        slot_advance_f2;
  logic        slot_ready_f2;
  logic        room_f2_q;
  logic        room_f2_d;
  logic        room_f2_en;

  // F3 MERGE AND RESPOND
  merge_t      merge_f3_q;
  merge_t      merge_f3_d;
  logic        merge_f3_en;
  fill_line_t  line_f3_q;
  fill_line_t  line_f3_d;
  logic        line_f3_en;
  wdb_data_t   wdb_hold_f3_q;
  wdb_data_t   wdb_f3;
  fill_line_t  merged_f3;
  logic        merge_fire_f3;
  logic        merge_ready_f3;
  push_t       push_f3_q;
  push_t       push_f3_d;
  logic        push_f3_en;
  wdb_ref_t    wdb_free_f3_q;
  wdb_ref_t    wdb_free_f3_d;
  logic        wdb_free_f3_en;

  // F4 DATA-ARRAY WRITE
  install_t    install_f4_q;
  install_t    install_f4_d;
  logic        install_f4_en;
  fill_line_t  line_f4_q;
  logic        install_accept_f4;
  logic        install_ready_f4;

  // F5 RELEASE
  mshr_event_t release_f5_q;
  mshr_event_t release_f5_d;
  logic        release_f5_en;

  // F0: POP AND FIRST TARGET READ
  // The table claims the entry and registers its fields for F1. The beat is popped whenever F1
  // is free, and the target RAM reads the entry's first target in the same cycle, so the
  // registered RAM data of the targets part is in F2 when the walk issues it.
  assign head_pop_f0 = axi_mshr_read_rsp_valid && walk_ready_f1;
  assign mshr_axi_read_rsp_ready = head_pop_f0;

  // F1: TARGET WALK
  // The RAM output holds the target of the walk's slot, because the RAM reads only for a pop or
  // as the walk issues, and then the next target of the walk or the first of the popped entry.
  assign walk_head_f1 = walk_f1_q.fresh ? table_fill_head_f1 : walk_f1_q.head;
  assign walk_last_f1 = target_count_t'(walk_f1_q.slot) + 1'b1 == walk_head_f1.targets;
  assign walk_next_f1 = walk_f1_q.valid && !walk_last_f1;

  // Fill-response places for every read target are taken as the first target issues.
  assign walk_credit_ok_f1 = walk_f1_q.slot != '0 ||
      credit_q.free >= FillCreditBits'(walk_head_f1.reads);
  assign walk_issue_f1 = walk_f1_q.valid && walk_credit_ok_f1 && slot_ready_f2;
  assign walk_ready_f1 = !walk_f1_q.valid || (walk_issue_f1 && walk_last_f1);

  always_comb begin
    walk_f1_d = walk_f1_q;
    walk_f1_d.fresh = 1'b0;
    walk_f1_d.head = walk_head_f1;
    if (head_pop_f0) begin
      walk_f1_d.valid = 1'b1;
      walk_f1_d.fresh = 1'b1;
      walk_f1_d.index = axi_mshr_read_rsp.tag;
      walk_f1_d.slot  = '0;
      walk_f1_d.error = axi_mshr_read_rsp.error;
    end else if (walk_issue_f1 && walk_last_f1) begin
      walk_f1_d.valid = 1'b0;
    end else if (walk_issue_f1) begin
      walk_f1_d.slot = walk_f1_q.slot + 1'b1;
    end
  end

  assign walk_f1_en = head_pop_f0 || walk_issue_f1 || walk_f1_q.fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_f1_q <= '0;
    else if (walk_f1_en) walk_f1_q <= walk_f1_d;
  end

  // An AXI error poisons every granule, and merged writes may clear some later.
  always_ff @(posedge clk) begin
    if (head_pop_f0) begin
      beat_f1_q.data   <= axi_mshr_read_rsp.data;
      beat_f1_q.poison <= axi_mshr_read_rsp.poison | {Granules{axi_mshr_read_rsp.error}};
    end
  end

  // FILL-RESPONSE CREDITS
  assign credit_take_f1 = walk_issue_f1 && walk_f1_q.slot == '0;

  always_comb begin
    credit_d.free = credit_q.free;
    if (credit_take_f1) credit_d.free = credit_d.free - FillCreditBits'(walk_head_f1.reads);
    if (rsp_mshr_fill_freed) credit_d.free = credit_d.free + 1'b1;
  end

  assign credit_en = credit_take_f1 || rsp_mshr_fill_freed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) credit_q <= '{free: FillCreditBits'(FillCredits)};
    else if (credit_en) credit_q <= credit_d;
  end

  // target RAM read and load of its output into F2
  assign fill_target_read_en_f0 = (walk_issue_f1 && walk_next_f1) || head_pop_f0;
  assign fill_target_read_addr_f0 = walk_next_f1 ?
      {walk_f1_q.index, walk_f1_q.slot + 1'b1} : {axi_mshr_read_rsp.tag, target_slot_t'(0)};
  assign fill_target_load_f1 = walk_issue_f1;

  // F2: REGISTERED TARGET, WRITE-DATA READ
  assign slot_write_f2 = slot_f2_q.valid && target_fill_data_f2.is_write;

  // The room bit is F2 holding a target while F3 will fire: F3 is empty, holds a target that is
  // not last, or F4 is empty. So a grant always moves the slot on. The bit is a flop set from the
  // next state of F2 to F4, and the target-list part loads its own write-data read from the same
  // next state, so the read leaves for ingress from a flop of that part.
  assign slot_wdb_read_f2 = room_f2_q && target_fill_data_f2.is_write;
  assign slot_granted_f2 = slot_wdb_read_f2 && ingress_mshr_wdb_grant;

  assign slot_advance_f2 = slot_write_f2 ? slot_granted_f2 : (slot_f2_q.valid && merge_ready_f3);
  assign slot_ready_f2 = !slot_f2_q.valid || slot_advance_f2;

  always_comb begin
    slot_f2_d = slot_f2_q;
    if (walk_issue_f1) begin
      slot_f2_d.valid  = 1'b1;
      slot_f2_d.index  = walk_f1_q.index;
      slot_f2_d.first  = walk_f1_q.slot == '0;
      slot_f2_d.last   = walk_last_f1;
      slot_f2_d.error  = walk_f1_q.error;
      slot_f2_d.bypass = walk_head_f1.bypass;
      slot_f2_d.set    = walk_head_f1.set;
      slot_f2_d.way    = walk_head_f1.way;
    end else if (slot_advance_f2) begin
      slot_f2_d.valid = 1'b0;
    end
  end

  assign slot_f2_en = walk_issue_f1 || slot_advance_f2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_f2_q <= '0;
    else if (slot_f2_en) slot_f2_q <= slot_f2_d;
  end

  always_ff @(posedge clk) begin
    if (walk_issue_f1 && walk_f1_q.slot == '0) beat_f2_q <= beat_f1_q;
  end

  // write-data room, one cycle ahead
  // The target lists take room_f2_d in every cycle, also without the enable. It is still the
  // next room then, because the stages it reads all hold.
  assign room_f2_d = slot_f2_d.valid &&
      (!merge_f3_d.slot.valid || !merge_f3_d.slot.last || !install_f4_d.valid);
  assign room_f2_en = slot_f2_en || merge_f3_en || install_f4_en;
  assign fill_target_wdb_room_f1 = room_f2_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) room_f2_q <= 1'b0;
    else if (room_f2_en) room_f2_q <= room_f2_d;
  end

  // F3: MERGE AND RESPOND
  assign wdb_f3 = merge_f3_q.wdb_live ? ingress_wdb_rdata : wdb_hold_f3_q;
  assign merged_f3 = merge_f3_q.target.is_write ? merge_write(line_f3_q, wdb_f3) : line_f3_q;
  assign merge_fire_f3 = merge_f3_q.slot.valid && (!merge_f3_q.slot.last || install_ready_f4);
  assign merge_ready_f3 = !merge_f3_q.slot.valid || merge_fire_f3;

  always_comb begin
    merge_f3_d = merge_f3_q;
    merge_f3_d.wdb_live = 1'b0;
    if (slot_advance_f2) begin
      merge_f3_d.slot     = slot_f2_q;
      merge_f3_d.target   = target_fill_data_f2;
      merge_f3_d.wdb_live = target_fill_data_f2.is_write;
    end else if (merge_fire_f3) begin
      merge_f3_d.slot.valid = 1'b0;
    end
  end

  assign merge_f3_en = slot_advance_f2 || merge_fire_f3 || merge_f3_q.wdb_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) merge_f3_q <= '0;
    else if (merge_f3_en) merge_f3_q <= merge_f3_d;
  end

  // Write data is valid for one cycle only, so keep it while F3 waits for F4.
  always_ff @(posedge clk) begin
    if (merge_f3_q.wdb_live) wdb_hold_f3_q <= ingress_wdb_rdata;
  end

  // current line of the walk
  always_comb begin
    line_f3_d = merged_f3;
    if (slot_advance_f2 && slot_f2_q.first) line_f3_d = beat_f2_q;
  end

  assign line_f3_en = (slot_advance_f2 && slot_f2_q.first) || merge_fire_f3;

  always_ff @(posedge clk) begin
    if (line_f3_en) line_f3_q <= line_f3_d;
  end

  // read response with the line merged up to this target
  always_comb begin
    push_f3_d.valid = merge_fire_f3 && !merge_f3_q.target.is_write;
    push_f3_d.rsp.header.opcode = RSP_READ_DATA;
    push_f3_d.rsp.header.txn_id = merge_f3_q.target.txn_id;
    push_f3_d.rsp.header.status = merge_f3_q.slot.error ? STATUS_ERROR : STATUS_OK;
    push_f3_d.rsp.data = line_f3_q.data;
    push_f3_d.rsp.poison = line_f3_q.poison;
  end

  assign push_f3_en = push_f3_d.valid || push_f3_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) push_f3_q <= '0;
    else if (push_f3_en) push_f3_q <= push_f3_d;
  end

  assign mshr_rsp_fill_push_valid = push_f3_q.valid;
  assign mshr_rsp_fill_push = push_f3_q.rsp;

  // write-data buffer entry free
  assign wdb_free_f3_d.valid = merge_fire_f3 && merge_f3_q.target.is_write;
  assign wdb_free_f3_d.index = merge_f3_q.target.wdb_index;
  assign wdb_free_f3_en = wdb_free_f3_d.valid || wdb_free_f3_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wdb_free_f3_q <= '0;
    else if (wdb_free_f3_en) wdb_free_f3_q <= wdb_free_f3_d;
  end

  assign mshr_ingress_wdb_free = wdb_free_f3_q;

  // walk done, the entry waits for its line write
  assign fill_table_write_f3.valid = merge_fire_f3 && merge_f3_q.slot.last;
  assign fill_table_write_f3.index = merge_f3_q.slot.index;

  // F4: DATA-ARRAY WRITE
  assign install_accept_f4 = install_f4_q.valid && (install_f4_q.bypass || data_mshr_fill_ready);
  assign install_ready_f4 = !install_f4_q.valid || install_accept_f4;

  always_comb begin
    install_f4_d = install_f4_q;
    if (fill_table_write_f3.valid) begin
      install_f4_d.valid  = 1'b1;
      install_f4_d.index  = merge_f3_q.slot.index;
      install_f4_d.bypass = merge_f3_q.slot.bypass;
      install_f4_d.set    = merge_f3_q.slot.set;
      install_f4_d.way    = merge_f3_q.slot.way;
    end else if (install_accept_f4) begin
      install_f4_d.valid = 1'b0;
    end
  end

  assign install_f4_en = fill_table_write_f3.valid || install_accept_f4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) install_f4_q <= '0;
    else if (install_f4_en) install_f4_q <= install_f4_d;
  end

  always_ff @(posedge clk) begin
    if (fill_table_write_f3.valid && !merge_f3_q.slot.bypass) line_f4_q <= merged_f3;
  end

  assign mshr_data_fill.valid = install_f4_q.valid && !install_f4_q.bypass;
  assign mshr_data_fill.set = install_f4_q.set;
  assign mshr_data_fill.way = install_f4_q.way;
  assign mshr_data_fill.data = line_f4_q.data;
  assign mshr_data_fill.poison = line_f4_q.poison;

  // F5: RELEASE
  // The entry stays in MSHR_WRITING through the cycle of its freed pulse.
  assign release_f5_d.valid = install_accept_f4;
  assign release_f5_d.index = install_f4_q.index;
  assign release_f5_en = install_accept_f4 || release_f5_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_f5_q <= '0;
    else if (release_f5_en) release_f5_q <= release_f5_d;
  end

  assign fill_table_release_f5 = release_f5_q;

  always_comb begin
    mshr_freed = '0;
    if (release_f5_q.valid) mshr_freed[release_f5_q.index] = 1'b1;
  end

endmodule
