// Handshake and row-invariant assertions for sfl_sampler.
module sfl_sampler_chk
  import sfl_pkg::*;
#(
    parameter int unsigned RowBits = 1032
) (
    input logic                     clk,
    input logic                     rst_n,
    input train_t                   sampler_pred_train,
    input logic                     pred_sampler_train_ready,
    input logic                     sampler_init_done,
    input logic                     read_s0,
    input logic                     head_hazard_s0,
    input logic                     read_valid_s1,
    input logic   [SamplerWays-1:0] expire_s1,
    input logic   [SamplerWays-1:0] match_s1,
    input logic   [    RowBits-1:0] row_s1,
    input logic                     eval_valid_s2,
    input logic   [            7:0] oldest_s2
);

  localparam int unsigned EntryBits = 1 + SamplerTagBits + PredIndexBits + TimestampBits;

  logic stamps_distinct_s1;

  // entry e holds valid at its top bit and its time in its low bits
  always_comb begin
    stamps_distinct_s1 = 1'b1;
    for (int i = 0; i < int'(SamplerWays); i++) begin
      for (int j = i + 1; j < int'(SamplerWays); j++) begin
        if (row_s1[i*EntryBits+EntryBits-1] && row_s1[j*EntryBits+EntryBits-1]
            && row_s1[i*EntryBits+:TimestampBits] == row_s1[j*EntryBits+:TimestampBits]) begin
          stamps_distinct_s1 = 1'b0;
        end
      end
    end
  end

  // TRAINING HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n)
      sampler_pred_train.valid && !pred_sampler_train_ready |=> sampler_pred_train.valid
      && $stable(
      sampler_pred_train.index
  ) && $stable(
      sampler_pred_train.sample
  ))
  else $error("sfl_sampler: training update changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      sampler_pred_train.valid |-> sampler_pred_train.sample != '0)
  else $error("sfl_sampler: training with distance 0");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sampler_pred_train.valid))
  else $error("sfl_sampler: unknown training valid");

  // ROW UPDATE
  assert property (@(posedge clk) disable iff (!rst_n) read_s0 |-> !head_hazard_s0)
  else $error("sfl_sampler: row read while its update is in flight");

  assert property (@(posedge clk) disable iff (!rst_n) read_valid_s1 |-> $onehot0(expire_s1))
  else $error("sfl_sampler: more than one entry expired");

  assert property (@(posedge clk) disable iff (!rst_n) read_valid_s1 |-> $onehot0(match_s1))
  else $error("sfl_sampler: more than one entry matched");

  assert property (@(posedge clk) disable iff (!rst_n) read_valid_s1 |-> stamps_distinct_s1)
  else $error("sfl_sampler: two valid entries share a time");

  assert property (@(posedge clk) disable iff (!rst_n) eval_valid_s2 |-> $onehot(oldest_s2))
  else $error("sfl_sampler: oldest entry not unique");

  // INIT
  assert property (@(posedge clk) disable iff (!rst_n) sampler_init_done |=> sampler_init_done)
  else $error("sfl_sampler: init done fell");

endmodule

bind sfl_sampler sfl_sampler_chk #(
    .RowBits(RowBits)
) u_sfl_sampler_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .sampler_pred_train      (sampler_pred_train),
    .pred_sampler_train_ready(pred_sampler_train_ready),
    .sampler_init_done       (sampler_init_done),
    .read_s0                 (read_s0),
    .head_hazard_s0          (head_hazard_s0),
    .read_valid_s1           (read_s1_q.valid),
    .expire_s1               (expire_s1),
    .match_s1                (match_s1),
    .row_s1                  (row_s1),
    .eval_valid_s2           (eval_s2_q.valid),
    .oldest_s2               (oldest_s2)
);
