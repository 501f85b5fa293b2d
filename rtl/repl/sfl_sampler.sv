// Reuse sampler over 64 sampled sets, feeding training updates to the predictor.
module sfl_sampler
  import sfl_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  sampler_access_t pipe_sampler_access_p3,
    output train_t          sampler_pred_train,
    input  logic            pred_sampler_train_ready,
    input  logic            maint_sampler_rotate,
    output logic            sampler_init_done,
    output sampler_drops_t  sampler_regs_drops
);

  localparam int unsigned KeyBits = SetBits - SampledSetBits;
  localparam int unsigned SlotBits = $clog2(SamplerWays);
  localparam int unsigned GroupWays = 4;
  localparam int unsigned Groups = SamplerWays / GroupWays;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned DropBits = 16;
  localparam logic [TimestampBits-1:0] AgeExpire = TimestampBits'(ReuseNone);

  typedef logic [KeyBits-1:0] key_t;
  typedef logic [SamplerTagBits-1:0] ptag_t;
  typedef logic [TimestampBits-1:0] stamp_t;
  typedef logic [SampledSetBits-1:0] srow_t;
  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [SamplerWays-1:0] slot_mask_t;
  typedef logic [SampledSets-1:0] srow_mask_t;
  typedef logic [DropBits-1:0] drop_count_t;

  typedef struct packed {
    logic        valid;
    ptag_t       ptag;
    pred_index_t index;
    stamp_t      stamp;
  } entry_t;

  typedef struct packed {
    stamp_t                   stamp;  // accesses to this set so far, mod 256
    entry_t [SamplerWays-1:0] entry;
  } srow_data_t;

  localparam int unsigned RowBits = $bits(srow_data_t);

  typedef logic [RowBits-1:0] row_bits_t;

  typedef struct packed {
    set_t        set;
    ptag_t       ptag;
    pred_index_t index;
  } access_t;

  typedef struct packed {
    train_t first;   // expiry
    train_t second;  // match, or the oldest entry replaced
  } train_pair_t;

  typedef struct packed {
    stamp_t      age;
    slot_t       slot;
    pred_index_t index;
  } candidate_t;

  typedef struct packed {
    key_t        key;
    logic        init_done;
    srow_mask_t  row_live;      // row written since the last rotation
    logic        first_sent;    // head pair has given its first update
    drop_count_t access_drops;  // accesses lost to a full input queue
    drop_count_t train_drops;   // update pairs lost to a full training queue
  } ctrl_t;

  typedef struct packed {
    logic        valid;
    srow_t       row;
    ptag_t       ptag;
    pred_index_t index;
  } read_stage_t;

  typedef struct packed {
    logic                    valid;
    srow_t                   row;
    ptag_t                   ptag;
    pred_index_t             index;
    stamp_t                  stamp;
    logic                    row_empty;
    logic                    expire_any;
    slot_t                   expire_slot;
    pred_index_t             expire_index;
    logic                    match_any;
    slot_t                   match_slot;
    pred_index_t             match_index;
    stamp_t                  match_age;
    logic                    free_any;
    slot_t                   free_slot;
    candidate_t [Groups-1:0] candidate;
  } eval_stage_t;

  function automatic slot_t lowest_slot(slot_mask_t mask);
    slot_t slot;
    slot = '0;
    for (int i = SamplerWays - 1; i >= 0; i--) begin
      if (mask[i]) slot = slot_t'(i);
    end
    return slot;
  endfunction

  function automatic slot_t onehot_slot(slot_mask_t onehot);
    slot_t slot;
    slot = '0;
    for (int unsigned i = 0; i < SamplerWays; i++) begin
      if (onehot[i]) slot |= slot_t'(i);
    end
    return slot;
  endfunction

  ctrl_t                                      ctrl_q;
  ctrl_t                                      ctrl_d;
  logic                                       ctrl_en;

  sampler_access_t                            access_p4_q;
  logic                                       access_p4_en;
  access_t                                    access_in;
  logic                                       access_sampled_p4;
  logic                                       access_push;
  logic                                       access_lost;
  access_t                                    access_head_s0;
  logic                                       access_full;
  logic                                       access_empty;
  // The queue's level is not used, full and empty suffice.
  // verilator lint_off UNUSEDSIGNAL
  logic            [$clog2(QueueDepth+1)-1:0] access_count;
  // verilator lint_on UNUSEDSIGNAL
  srow_t                                      head_row_s0;
  logic                                       head_sampled_s0;
  logic                                       head_hazard_s0;
  logic                                       access_pop_s0;
  logic                                       read_s0;
  read_stage_t                                read_s0_d;

  read_stage_t                                read_s1_q;
  logic                                       read_s1_en;
  row_bits_t                                  ram_rdata_s1;
  srow_data_t                                 row_s1;
  stamp_t                                     age_s1            [SamplerWays];
  slot_mask_t                                 expire_s1;
  slot_mask_t                                 live_s1;
  slot_mask_t                                 match_s1;
  slot_mask_t                                 expire_pick_s1;
  slot_mask_t                                 match_pick_s1;
  candidate_t      [              Groups-1:0] candidate_s1;
  eval_stage_t                                eval_s1_d;

  eval_stage_t                                eval_s2_q;
  logic                                       eval_s2_en;
  logic            [              Groups-1:0] oldest_s2;
  candidate_t                                 oldest_s2_entry;
  slot_t                                      target_slot_s2;
  entry_t                                     new_entry_s2;
  logic                                       write_s2;
  row_bits_t                                  write_mask_s2;
  srow_data_t                                 write_data_s2;
  train_pair_t                                pair_s2;
  logic                                       pair_valid_s2;

  logic                                       train_push;
  logic                                       train_lost;
  train_pair_t                                train_head;
  logic                                       train_full;
  logic                                       train_empty;
  // The queue's level is not used, full and empty suffice.
  // verilator lint_off UNUSEDSIGNAL
  logic            [$clog2(QueueDepth+1)-1:0] train_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                                       send_second;
  logic                                       train_accept;
  logic                                       train_pop;

  // INPUT REGISTER
  // The access leaves the tag pipeline late in the P3 cycle, so it is registered before the key
  // check. Training is off the request path and takes the cycle. The valid bit settles last, so
  // the register loads every cycle rather than wait on it.
  assign access_p4_en = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) access_p4_q <= '0;
    else if (access_p4_en) access_p4_q <= pipe_sampler_access_p3;
  end

  // INPUT QUEUE
  // Accesses to sets the current key does not sample are dropped here and again at the head,
  // because a rotation may come while they wait.
  assign access_in.set = access_p4_q.set;
  assign access_in.ptag = sampler_tag(access_p4_q.tag);
  assign access_in.index = access_p4_q.index;
  assign access_sampled_p4 = access_p4_q.valid && is_sampled_set(access_p4_q.set, ctrl_q.key);
  assign access_push = access_sampled_p4 && !access_full;
  assign access_lost = access_sampled_p4 && access_full;

  sfl_fifo #(
      .DEPTH(QueueDepth),
      .WIDTH($bits(access_t))
  ) u_access_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (access_push),
      .push_data(access_in),
      .pop      (access_pop_s0),
      .pop_data (access_head_s0),
      .full     (access_full),
      .empty    (access_empty),
      .count    (access_count)
  );

  // S0 READ
  // A row still being updated holds the head until its write lands: the RAM returns the old
  // word for a read in the write cycle. The tag pipeline's set interlock spaces accesses to one
  // set further apart than this, so the hold never fires inside the slice.
  assign head_row_s0 = access_head_s0.set[SampledSetBits-1:0];
  assign head_sampled_s0 = is_sampled_set(access_head_s0.set, ctrl_q.key);
  assign head_hazard_s0 = (read_s1_q.valid && read_s1_q.row == head_row_s0)
      || (eval_s2_q.valid && eval_s2_q.row == head_row_s0);
  assign access_pop_s0 = !access_empty && (!head_sampled_s0 || !head_hazard_s0);
  assign read_s0 = access_pop_s0 && head_sampled_s0;

  always_comb begin
    read_s0_d.valid = read_s0 && !maint_sampler_rotate;
    read_s0_d.row   = head_row_s0;
    read_s0_d.ptag  = access_head_s0.ptag;
    read_s0_d.index = access_head_s0.index;
  end

  assign read_s1_en = read_s0 || read_s1_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1_q <= '0;
    end else if (read_s1_en) begin
      read_s1_q <= read_s0_d;
    end
  end

  sfl_ram_1r1w #(
      .DEPTH(SampledSets),
      .WIDTH(RowBits)
  ) u_row_ram (
      .clk    (clk),
      .rd_en  (read_s0),
      .rd_addr(head_row_s0),
      .rd_data(ram_rdata_s1),
      .wr_en  (write_s2),
      .wr_addr(eval_s2_q.row),
      .wr_mask(write_mask_s2),
      .wr_data(write_data_s2)
  );

  // S1 EVALUATE
  // A row not written since the last rotation reads as empty with timestamp 0.
  assign row_s1 = ctrl_q.row_live[read_s1_q.row] ? srow_data_t'(ram_rdata_s1) : '0;

  always_comb begin
    for (int unsigned e = 0; e < SamplerWays; e++) begin
      age_s1[e] = row_s1.stamp - row_s1.entry[e].stamp;
      expire_s1[e] = row_s1.entry[e].valid && age_s1[e] == AgeExpire;
      live_s1[e] = row_s1.entry[e].valid && !expire_s1[e];
      match_s1[e] = live_s1[e] && row_s1.entry[e].ptag == read_s1_q.ptag;
    end
  end

  // oldest of each group of four, ties to the lower slot
  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      candidate_t pick_low;
      candidate_t pick_high;
      candidate_t way_pick  [GroupWays];
      for (int unsigned w = 0; w < GroupWays; w++) begin
        way_pick[w].age   = age_s1[g*GroupWays+w];
        way_pick[w].slot  = slot_t'(g * GroupWays + w);
        way_pick[w].index = row_s1.entry[g*GroupWays+w].index;
      end
      pick_low = (way_pick[0].age >= way_pick[1].age) ? way_pick[0] : way_pick[1];
      pick_high = (way_pick[2].age >= way_pick[3].age) ? way_pick[2] : way_pick[3];
      candidate_s1[g] = (pick_low.age >= pick_high.age) ? pick_low : pick_high;
    end
  end

  // lowest expiring and lowest matching entry
  // A fault-free row has at most one of each, but an upset in the RAM, which carries no check
  // bits, can give two entries one time or one partial tag. Taking one entry keeps every
  // training update to the index and age of a single entry.
  assign expire_pick_s1 = expire_s1 & -expire_s1;
  assign match_pick_s1  = match_s1 & -match_s1;

  always_comb begin
    eval_s1_d = '0;
    eval_s1_d.valid = read_s1_q.valid && !maint_sampler_rotate;
    eval_s1_d.row = read_s1_q.row;
    eval_s1_d.ptag = read_s1_q.ptag;
    eval_s1_d.index = read_s1_q.index;
    eval_s1_d.stamp = row_s1.stamp;
    eval_s1_d.row_empty = !ctrl_q.row_live[read_s1_q.row];
    eval_s1_d.expire_any = |expire_s1;
    eval_s1_d.expire_slot = onehot_slot(expire_pick_s1);
    eval_s1_d.match_any = |match_s1;
    eval_s1_d.match_slot = onehot_slot(match_pick_s1);
    eval_s1_d.free_any = ~&live_s1;
    eval_s1_d.free_slot = lowest_slot(~live_s1);
    eval_s1_d.candidate = candidate_s1;
    for (int unsigned e = 0; e < SamplerWays; e++) begin
      if (expire_pick_s1[e]) eval_s1_d.expire_index |= row_s1.entry[e].index;
      if (match_pick_s1[e]) begin
        eval_s1_d.match_index |= row_s1.entry[e].index;
        eval_s1_d.match_age |= age_s1[e];
      end
    end
  end

  assign eval_s2_en = read_s1_q.valid || eval_s2_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_s2_q <= '0;
    end else if (eval_s2_en) begin
      eval_s2_q <= eval_s1_d;
    end
  end

  // S2 OLDEST
  // Ages of valid entries are distinct, so the pairwise matrix leaves one winner. The lower
  // group still wins a tie to keep the result one-hot.
  always_comb begin
    for (int unsigned i = 0; i < Groups; i++) begin
      oldest_s2[i] = 1'b1;
      for (int unsigned j = 0; j < Groups; j++) begin
        if (j < i && eval_s2_q.candidate[j].age >= eval_s2_q.candidate[i].age) oldest_s2[i] = 1'b0;
        if (j > i && eval_s2_q.candidate[j].age > eval_s2_q.candidate[i].age) oldest_s2[i] = 1'b0;
      end
    end
  end

  always_comb begin
    oldest_s2_entry = '0;
    for (int unsigned i = 0; i < Groups; i++) begin
      if (oldest_s2[i]) oldest_s2_entry |= eval_s2_q.candidate[i];
    end
  end

  // S2 UPDATE
  always_comb begin
    if (eval_s2_q.match_any) target_slot_s2 = eval_s2_q.match_slot;
    else if (eval_s2_q.free_any) target_slot_s2 = eval_s2_q.free_slot;
    else target_slot_s2 = oldest_s2_entry.slot;
  end

  assign new_entry_s2 = '{
          valid: 1'b1,
          ptag: eval_s2_q.ptag,
          index: eval_s2_q.index,
          stamp: eval_s2_q.stamp
      };

  // A row first written after a rotation is written whole, so stale RAM contents vanish.
  always_comb begin
    srow_data_t mask;
    mask = '0;
    mask.stamp = '1;
    write_data_s2 = '0;
    write_data_s2.stamp = eval_s2_q.stamp + 1'b1;
    for (int unsigned e = 0; e < SamplerWays; e++) begin
      if (slot_t'(e) == target_slot_s2) begin
        write_data_s2.entry[e] = new_entry_s2;
        mask.entry[e] = '1;
      end
      if (eval_s2_q.expire_any && slot_t'(e) == eval_s2_q.expire_slot) mask.entry[e] = '1;
    end
    write_mask_s2 = eval_s2_q.row_empty ? '1 : row_bits_t'(mask);
  end

  assign write_s2 = eval_s2_q.valid && !maint_sampler_rotate;

  // training updates in the order expiry, then match or replacement
  always_comb begin
    pair_s2 = '0;
    pair_s2.first.valid = eval_s2_q.expire_any;
    pair_s2.first.index = eval_s2_q.expire_index;
    pair_s2.first.sample = reuse_t'(ReuseNone);
    if (eval_s2_q.match_any) begin
      pair_s2.second.valid  = 1'b1;
      pair_s2.second.index  = eval_s2_q.match_index;
      pair_s2.second.sample = reuse_t'(eval_s2_q.match_age);
    end else if (!eval_s2_q.free_any) begin
      pair_s2.second.valid  = 1'b1;
      pair_s2.second.index  = oldest_s2_entry.index;
      pair_s2.second.sample = reuse_t'(ReuseNone);
    end
  end

  assign pair_valid_s2 = write_s2 && (pair_s2.first.valid || pair_s2.second.valid);

  // TRAINING QUEUE
  // A full queue drops the new pair and counts it, so the head offered to the predictor
  // stays stable until it is taken.
  assign train_push = pair_valid_s2 && !train_full;
  assign train_lost = pair_valid_s2 && train_full;

  sfl_fifo #(
      .DEPTH(QueueDepth),
      .WIDTH($bits(train_pair_t))
  ) u_train_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (train_push),
      .push_data(pair_s2),
      .pop      (train_pop),
      .pop_data (train_head),
      .full     (train_full),
      .empty    (train_empty),
      .count    (train_count)
  );

  assign send_second = ctrl_q.first_sent || !train_head.first.valid;

  always_comb begin
    sampler_pred_train = '0;
    if (!train_empty) sampler_pred_train = send_second ? train_head.second : train_head.first;
  end

  assign train_accept = sampler_pred_train.valid && pred_sampler_train_ready;
  assign train_pop = train_accept && (send_second || !train_head.second.valid);

  // CONTROL
  always_comb begin
    ctrl_d = ctrl_q;
    ctrl_d.init_done = 1'b1;
    if (write_s2) ctrl_d.row_live[eval_s2_q.row] = 1'b1;
    if (maint_sampler_rotate) begin
      ctrl_d.key = ctrl_q.key + 1'b1;
      ctrl_d.row_live = '0;
    end
    if (train_pop) ctrl_d.first_sent = 1'b0;
    else if (train_accept) ctrl_d.first_sent = 1'b1;
    if (access_lost && ctrl_q.access_drops != '1) ctrl_d.access_drops = ctrl_q.access_drops + 1'b1;
    if (train_lost && ctrl_q.train_drops != '1) ctrl_d.train_drops = ctrl_q.train_drops + 1'b1;
  end

  assign ctrl_en = !ctrl_q.init_done || write_s2 || maint_sampler_rotate || train_accept
      || access_lost || train_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
    end else if (ctrl_en) begin
      ctrl_q <= ctrl_d;
    end
  end

  assign sampler_init_done = ctrl_q.init_done;

  always_comb begin
    sampler_regs_drops.access = ctrl_q.access_drops;
    sampler_regs_drops.train  = ctrl_q.train_drops;
  end

endmodule
