// Handshake and row-invariant assertions for sfl_sampler, on a shadow of the rows it wrote.
module sfl_sampler_chk
  import sfl_pkg::*;
#(
    parameter int unsigned RowBits    = 1032,
    parameter int unsigned QueueDepth = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input train_t                                sampler_pred_train,
    input logic                                  pred_sampler_train_ready,
    input logic                                  sampler_init_done,
    input logic                                  maint_sampler_rotate,
    input logic        [        SampledSets-1:0] row_live,
    input logic                                  read_s0,
    input logic                                  head_hazard_s0,
    input logic                                  read_valid_s1,
    input logic        [     SampledSetBits-1:0] read_row_s1,
    input logic        [     SamplerTagBits-1:0] read_ptag_s1,
    input logic        [            RowBits-1:0] row_s1,
    input logic        [        SamplerWays-1:0] expire_s1,
    input logic        [        SamplerWays-1:0] match_s1,
    input logic                                  expire_any_s1,
    input logic        [$clog2(SamplerWays)-1:0] expire_slot_s1,
    input pred_index_t                           expire_index_s1,
    input logic                                  match_any_s1,
    input logic        [$clog2(SamplerWays)-1:0] match_slot_s1,
    input pred_index_t                           match_index_s1,
    input logic        [      TimestampBits-1:0] match_age_s1,
    input logic                                  eval_valid_s2,
    input logic        [                    7:0] oldest_s2,
    input logic                                  write_s2,
    input logic        [     SampledSetBits-1:0] write_row_s2,
    input logic        [            RowBits-1:0] write_mask_s2,
    input logic        [            RowBits-1:0] write_data_s2,
    input logic                                  train_push,
    input logic                                  train_pop
);

  localparam int unsigned PointerBits = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;
  localparam logic [TimestampBits-1:0] AgeExpire = TimestampBits'(ReuseNone);
  localparam logic [SamplerWays-1:0] SlotOne = 1;

  // Same layout as the sampler's row word
  typedef struct packed {
    logic                      valid;
    logic [SamplerTagBits-1:0] ptag;
    pred_index_t               index;
    logic [TimestampBits-1:0]  stamp;
  } entry_t;

  typedef struct packed {
    logic [TimestampBits-1:0] stamp;
    entry_t [SamplerWays-1:0] entry;
  } row_t;

  if ($bits(row_t) != RowBits) begin : g_layout
    $error("sfl_sampler_chk: row layout differs from the sampler's");
  end

  // SHADOW OF THE WRITTEN ROWS
  // Every write of the sampler is applied here with its mask, so a row read from the RAM must
  // equal its shadow unless the RAM was upset. A row that has read back different from its
  // shadow is marked until the next rotation. The sampler then acts on upset entries, and what
  // it writes no longer has to keep the row invariants.
  row_t                   shadow_q[SampledSets];
  logic [SampledSets-1:0] live_q;
  logic [SampledSets-1:0] upset_q;

  always_ff @(posedge clk) begin
    if (write_s2)
      shadow_q[write_row_s2] <= (shadow_q[write_row_s2] & ~row_t'(write_mask_s2))
        | (row_t'(write_data_s2) & row_t'(write_mask_s2));
  end

  row_t shadow_row_s1;
  row_t read_row_data_s1;
  logic read_clean_s1;
  logic read_checked_s1;

  assign shadow_row_s1 = live_q[read_row_s1] ? shadow_q[read_row_s1] : '0;
  assign read_row_data_s1 = row_t'(row_s1);
  assign read_clean_s1 = read_row_data_s1 == shadow_row_s1;
  assign read_checked_s1 = read_valid_s1 && !upset_q[read_row_s1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q  <= '0;
      upset_q <= '0;
    end else begin
      if (write_s2) live_q[write_row_s2] <= 1'b1;
      if (read_valid_s1 && !read_clean_s1) upset_q[read_row_s1] <= 1'b1;
      if (maint_sampler_rotate) begin
        live_q  <= '0;
        upset_q <= '0;
      end
    end
  end

  // INVARIANTS OF A WRITTEN ROW
  // Entries written by the sampler are aged 1 to 127 when read, because each one is written
  // with the row's time, the time then advances, and age 127 expires. Their times and partial
  // tags are distinct, so at most one expires and one matches per access.
  logic [TimestampBits-1:0] shadow_age_s1      [SamplerWays];
  logic [  SamplerWays-1:0] shadow_expire_s1;
  logic [  SamplerWays-1:0] shadow_match_s1;
  logic                     ages_in_range_s1;
  logic                     stamps_distinct_s1;
  logic                     ptags_distinct_s1;

  always_comb begin
    ages_in_range_s1   = 1'b1;
    stamps_distinct_s1 = 1'b1;
    ptags_distinct_s1  = 1'b1;
    for (int i = 0; i < int'(SamplerWays); i++) begin
      shadow_age_s1[i] = shadow_row_s1.stamp - shadow_row_s1.entry[i].stamp;
      shadow_expire_s1[i] = shadow_row_s1.entry[i].valid && shadow_age_s1[i] == AgeExpire;
      shadow_match_s1[i] = shadow_row_s1.entry[i].valid && !shadow_expire_s1[i]
          && shadow_row_s1.entry[i].ptag == read_ptag_s1;
      if (shadow_row_s1.entry[i].valid && (shadow_age_s1[i] == '0 || shadow_age_s1[i] > AgeExpire))
        ages_in_range_s1 = 1'b0;
      for (int j = i + 1; j < int'(SamplerWays); j++) begin
        if (shadow_row_s1.entry[i].valid && shadow_row_s1.entry[j].valid) begin
          if (shadow_row_s1.entry[i].stamp == shadow_row_s1.entry[j].stamp)
            stamps_distinct_s1 = 1'b0;
          if (shadow_row_s1.entry[i].ptag == shadow_row_s1.entry[j].ptag) ptags_distinct_s1 = 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) read_checked_s1 |-> ages_in_range_s1)
  else $error("sfl_sampler: a written entry is read at age 0 or past 127");

  assert property (@(posedge clk) disable iff (!rst_n) read_checked_s1 |-> stamps_distinct_s1)
  else $error("sfl_sampler: two valid entries share a time");

  assert property (@(posedge clk) disable iff (!rst_n) read_checked_s1 |-> ptags_distinct_s1)
  else $error("sfl_sampler: two valid entries share a partial tag");

  assert property (@(posedge clk) disable iff (!rst_n)
      read_checked_s1 && read_clean_s1 |-> expire_s1 == shadow_expire_s1)
  else $error("sfl_sampler: expiry differs from the row as written");

  assert property (@(posedge clk) disable iff (!rst_n)
      read_checked_s1 && read_clean_s1 |-> match_s1 == shadow_match_s1)
  else $error("sfl_sampler: match differs from the row as written");

  // ONE ENTRY PER UPDATE
  // These hold on any row, upset or not.
  logic [SamplerWays-1:0] expire_below_s1;
  logic [SamplerWays-1:0] match_below_s1;
  pred_index_t expire_entry_index_s1;
  pred_index_t match_entry_index_s1;
  logic [TimestampBits-1:0] match_entry_age_s1;

  assign expire_below_s1 = expire_s1 & ((SlotOne << expire_slot_s1) - 1'b1);
  assign match_below_s1 = match_s1 & ((SlotOne << match_slot_s1) - 1'b1);
  assign expire_entry_index_s1 = read_row_data_s1.entry[expire_slot_s1].index;
  assign match_entry_index_s1 = read_row_data_s1.entry[match_slot_s1].index;
  assign match_entry_age_s1 = read_row_data_s1.stamp - read_row_data_s1.entry[match_slot_s1].stamp;

  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid_s1 |-> expire_any_s1 == (expire_s1 != '0) && match_any_s1 == (match_s1 != '0))
  else $error("sfl_sampler: expiry or match flag disagrees with its entries");

  assert property (@(posedge clk) disable iff (!rst_n) read_valid_s1 && expire_any_s1 |->
      expire_s1[expire_slot_s1] && expire_below_s1 == '0
      && expire_index_s1 == expire_entry_index_s1)
  else $error("sfl_sampler: expiry does not train the lowest expiring entry alone");

  assert property (@(posedge clk) disable iff (!rst_n) read_valid_s1 && match_any_s1 |->
      match_s1[match_slot_s1] && match_below_s1 == '0 && match_index_s1 == match_entry_index_s1
      && match_age_s1 == match_entry_age_s1)
  else $error("sfl_sampler: match does not train the lowest matching entry alone");

  // TRAINING FROM WRITTEN ROWS
  // A flag per queued pair follows the training queue and tells whether the row it came from
  // read as written. Only a pair from an upset row may train with distance 0.
  logic                   clean_s2_q;
  logic [ QueueDepth-1:0] pair_clean_q;
  logic [PointerBits-1:0] push_ptr_q;
  logic [PointerBits-1:0] pop_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_s2_q   <= 1'b0;
      pair_clean_q <= '0;
      push_ptr_q   <= '0;
      pop_ptr_q    <= '0;
    end else begin
      if (read_valid_s1) clean_s2_q <= read_checked_s1 && read_clean_s1;
      if (train_push) begin
        pair_clean_q[push_ptr_q] <= clean_s2_q;
        push_ptr_q <= (32'(push_ptr_q) == QueueDepth - 1) ? '0 : push_ptr_q + 1'b1;
      end
      if (train_pop) pop_ptr_q <= (32'(pop_ptr_q) == QueueDepth - 1) ? '0 : pop_ptr_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      sampler_pred_train.valid && pair_clean_q[pop_ptr_q] |-> sampler_pred_train.sample != '0)
  else $error("sfl_sampler: training with distance 0");

  // TRAINING HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n)
      sampler_pred_train.valid && !pred_sampler_train_ready |=> sampler_pred_train.valid
      && $stable(
      sampler_pred_train.index
  ) && $stable(
      sampler_pred_train.sample
  ))
  else $error("sfl_sampler: training update changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sampler_pred_train.valid))
  else $error("sfl_sampler: unknown training valid");

  // ROW UPDATE
  assert property (@(posedge clk) disable iff (!rst_n) read_s0 |-> !head_hazard_s0)
  else $error("sfl_sampler: row read while its update is in flight");

  assert property (@(posedge clk) disable iff (!rst_n) row_live == live_q)
  else $error("sfl_sampler: live rows differ from the rows written since the rotation");

  assert property (@(posedge clk) disable iff (!rst_n)
      write_s2 && !live_q[write_row_s2] |-> write_mask_s2 == '1)
  else $error("sfl_sampler: first write after a rotation is not whole");

  assert property (@(posedge clk) disable iff (!rst_n) eval_valid_s2 |-> $onehot(oldest_s2))
  else $error("sfl_sampler: oldest entry not unique");

  // INIT
  assert property (@(posedge clk) disable iff (!rst_n) sampler_init_done |=> sampler_init_done)
  else $error("sfl_sampler: init done fell");

endmodule

bind sfl_sampler sfl_sampler_chk #(
    .RowBits   (RowBits),
    .QueueDepth(QueueDepth)
) u_sfl_sampler_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .sampler_pred_train      (sampler_pred_train),
    .pred_sampler_train_ready(pred_sampler_train_ready),
    .sampler_init_done       (sampler_init_done),
    .maint_sampler_rotate    (maint_sampler_rotate),
    .row_live                (ctrl_q.row_live),
    .read_s0                 (read_s0),
    .head_hazard_s0          (head_hazard_s0),
    .read_valid_s1           (read_s1_q.valid),
    .read_row_s1             (read_s1_q.row),
    .read_ptag_s1            (read_s1_q.ptag),
    .row_s1                  (row_s1),
    .expire_s1               (expire_s1),
    .match_s1                (match_s1),
    .expire_any_s1           (eval_s1_d.expire_any),
    .expire_slot_s1          (eval_s1_d.expire_slot),
    .expire_index_s1         (eval_s1_d.expire_index),
    .match_any_s1            (eval_s1_d.match_any),
    .match_slot_s1           (eval_s1_d.match_slot),
    .match_index_s1          (eval_s1_d.match_index),
    .match_age_s1            (eval_s1_d.match_age),
    .eval_valid_s2           (eval_s2_q.valid),
    .oldest_s2               (oldest_s2),
    .write_s2                (write_s2),
    .write_row_s2            (eval_s2_q.row),
    .write_mask_s2           (write_mask_s2),
    .write_data_s2           (write_data_s2),
    .train_push              (train_push),
    .train_pop               (train_pop)
);
