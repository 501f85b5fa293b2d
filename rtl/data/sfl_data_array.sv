// Data array with its P4 to P7 stages and the fill write port.
module sfl_data_array
  import sfl_pkg::*;
  import sfl_data_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TAG PIPELINE
    input  logic      pipe_stall,
    input  data_cmd_t pipe_data_cmd_p3,
    output logic      data_pipe_stall_req,

    // WRITE-DATA BUFFER
    output wdb_ref_t  data_ingress_wdb_read_p4,
    input  wdb_data_t ingress_wdb_rdata,
    output wdb_ref_t  data_ingress_wdb_free_p5,

    // HIT RESPONSES AND WRITE-BACK DATA
    output logic     data_rsp_push_valid_p5,
    output rsp_t     data_rsp_push_p5,
    output wb_data_t data_wbb_data_p5,

    // FILLS
    input  fill_write_t mshr_data_fill,
    output logic        data_mshr_fill_ready,

    // ERRORS
    output err_event_t data_err_event
);

  localparam int unsigned ByteBits = 8;
  localparam int unsigned GranuleBytes = GranuleBits / ByteBits;
  localparam int unsigned WaitBits = $clog2(StarveCycles);

  typedef struct packed {
    way_t      way;
    sub_bank_t sub_bank;
  } bank_t;

  typedef struct packed {
    logic write;
    set_t set;
    way_t way;
  } bank_write_t;

  typedef struct packed {
    line_data_t data;
    poison_t    poison;
  } line_t;

  typedef struct packed {
    logic                starve;      // stall requested until the fill is written
    logic [WaitBits-1:0] wait_count;  // cycles the fill has waited
  } fill_state_t;

  // BANK OF A SET AND WAY
  function automatic sub_bank_t sub_bank_of(set_t set);
    return sub_bank_t'(32'(set) >> SubBankSetBits);
  endfunction

  function automatic bank_t bank_of(set_t set, way_t way);
    bank_t bank;
    bank.way = way;
    bank.sub_bank = sub_bank_of(set);
    return bank;
  endfunction

  // STAGE REGISTERS
  data_cmd_t   stage_p4_q;
  data_cmd_t   stage_p5_q;
  data_cmd_t   stage_p5_d;
  bank_write_t stage_p6_q;
  bank_write_t stage_p6_d;
  line_t       line_p6_q;
  line_t       line_p6_d;
  bank_write_t stage_p7_q;
  data_word_t  word_p7_q;
  bank_write_t held_q;
  bank_write_t held_d;
  data_word_t  word_held_q;
  data_word_t  word_p6;
  err_event_t  err_event_q;
  err_event_t  err_event_d;
  fill_state_t fill_q;
  fill_state_t fill_d;

  // P4 READ
  logic        read_now_p4;

  assign read_now_p4 = stage_p4_q.valid && stage_p4_q.read_line && !pipe_stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_p4_q <= '0;
    else if (!pipe_stall) stage_p4_q <= pipe_data_cmd_p3;
  end

  always_comb begin
    data_ingress_wdb_read_p4.valid = stage_p4_q.valid && stage_p4_q.use_wdb;
    data_ingress_wdb_read_p4.index = stage_p4_q.wdb_index;
  end

  // BANK CONFLICT AND FILL STALL
  // A P4 read goes ahead of a P7 write to the same bank, and the write is held for one cycle,
  // in which the pipeline stalls. The stall request then comes from flops only, because the
  // tag pipeline spreads it over every stage. The set interlock keeps a younger operation of
  // the same set at least two cycles behind the P7 write, so it reads the line after the held
  // write.
  bank_t bank_p4;
  bank_t bank_p7;
  bank_t bank_held;
  bank_t bank_fill;
  logic  hold_p7;

  assign bank_p4 = bank_of(stage_p4_q.set, stage_p4_q.way);
  assign bank_p7 = bank_of(stage_p7_q.set, stage_p7_q.way);
  assign bank_held = bank_of(held_q.set, held_q.way);
  assign bank_fill = bank_of(mshr_data_fill.set, mshr_data_fill.way);

  assign hold_p7 = stage_p7_q.write &&
                       ((read_now_p4 && bank_p4 == bank_p7) || (held_q.write && bank_held == bank_p7));
  assign data_pipe_stall_req = held_q.write || fill_q.starve;

  always_comb begin
    held_d.write = hold_p7;
    held_d.set   = stage_p7_q.set;
    held_d.way   = stage_p7_q.way;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= '0;
    else if (hold_p7 || held_q.write) held_q <= held_d;
  end

  always_ff @(posedge clk) begin
    if (hold_p7) word_held_q <= word_p7_q;
  end

  // FILL PORT
  // A stall keeps P4 off the banks but not P7 or the held write, so the starvation stall is
  // held until the fill is written. Both are empty after at most four stall cycles.
  // P4 counts as busy in any other stall too, so the fill port does not wait for pipe_stall,
  // which arrives late from the tag pipeline.
  logic       fill_blocked;
  logic       fill_p4_busy;
  data_word_t fill_word;

  assign fill_p4_busy = stage_p4_q.valid && stage_p4_q.read_line && !fill_q.starve;
  assign fill_blocked = (fill_p4_busy && bank_p4 == bank_fill) ||
                        (stage_p7_q.write && bank_p7 == bank_fill) ||
                        (held_q.write && bank_held == bank_fill);
  assign data_mshr_fill_ready = mshr_data_fill.valid && !fill_blocked;

  always_comb begin
    fill_d = fill_q;
    if (!mshr_data_fill.valid || data_mshr_fill_ready) begin
      fill_d = '0;
    end else if (!fill_q.starve) begin
      if (fill_q.wait_count == WaitBits'(StarveCycles - 1)) begin
        fill_d.starve = 1'b1;
        fill_d.wait_count = '0;
      end else begin
        fill_d.wait_count = fill_q.wait_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_q <= '0;
    else if (mshr_data_fill.valid || fill_q != '0) fill_q <= fill_d;
  end

  sfl_data_line_enc u_fill_enc (
      .data  (mshr_data_fill.data),
      .poison(mshr_data_fill.poison),
      .word  (fill_word)
  );

  // BANK SELECTS
  bank_addr_t                            addr_p4;
  bank_addr_t                            addr_p7;
  bank_addr_t                            addr_held;
  bank_addr_t                            addr_fill;
  logic         [Ways-1:0][SubBanks-1:0] read_hit_p4;
  logic         [Ways-1:0][SubBanks-1:0] write_hit_p7;
  logic         [Ways-1:0][SubBanks-1:0] write_hit_held;
  logic         [Ways-1:0][SubBanks-1:0] fill_hit;
  bank_select_t [Ways-1:0][SubBanks-1:0] bank_select;
  sub_bank_t                             sub_bank_p5;
  data_word_t   [Ways-1:0]               way_rdata_p5;

  assign addr_p4 = bank_addr_t'(stage_p4_q.set);
  assign addr_p7 = bank_addr_t'(stage_p7_q.set);
  assign addr_held = bank_addr_t'(held_q.set);
  assign addr_fill = bank_addr_t'(mshr_data_fill.set);
  assign sub_bank_p5 = sub_bank_of(stage_p5_q.set);

  for (genvar w = 0; w < Ways; w++) begin : g_select_way
    for (genvar s = 0; s < SubBanks; s++) begin : g_select_sub_bank
      localparam bank_t Bank = '{way: way_t'(w), sub_bank: sub_bank_t'(s)};

      assign read_hit_p4[w][s] = read_now_p4 && bank_p4 == Bank;
      assign write_hit_held[w][s] = held_q.write && bank_held == Bank;
      assign write_hit_p7[w][s] = stage_p7_q.write && !hold_p7 && bank_p7 == Bank;
      assign fill_hit[w][s] = data_mshr_fill_ready && bank_fill == Bank;

      // The data selects leave out the late P4 read, which only takes the address.
      always_comb begin
        bank_select[w][s].read_p4    = read_hit_p4[w][s];
        bank_select[w][s].write_p7   = write_hit_p7[w][s];
        bank_select[w][s].write_held = write_hit_held[w][s];
        bank_select[w][s].write_fill = fill_hit[w][s];
        bank_select[w][s].data_p7    = stage_p7_q.write && bank_p7 == Bank;
      end
    end
  end

  // WAYS
  // The instance array takes a generate-block name, so the testbenches reach every bank for
  // backdoor access at g_way[w].g_sub_bank[s].u_bank.
  sfl_data_way g_way[Ways-1:0] (
      .clk                  (clk),
      .array_way_select     (bank_select),
      .array_way_addr_p4    (addr_p4),
      .array_way_addr_p7    (addr_p7),
      .array_way_addr_held  (addr_held),
      .array_way_addr_fill  (addr_fill),
      .array_way_word_p7    (word_p7_q),
      .array_way_word_held  (word_held_q),
      .array_way_word_fill  (fill_word),
      .array_way_sub_bank_p5(sub_bank_p5),
      .way_array_word_p5    (way_rdata_p5)
  );

  // P5 STAGE
  always_comb begin
    stage_p5_d = stage_p4_q;
    stage_p5_d.valid = stage_p4_q.valid && !pipe_stall;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_p5_q <= '0;
    else if (stage_p5_d.valid || stage_p5_q.valid) stage_p5_q <= stage_p5_d;
  end

  // P5 DECODE
  logic       line_read_p5;
  line_data_t line_fixed_p5;
  poison_t    dec_corrected_p5;
  poison_t    dec_uncorrectable_p5;
  poison_t    dec_poisoned_p5;
  poison_t    corrected_p5;
  poison_t    line_poison_p5;
  poison_t    data_ue_p5;

  sfl_data_line_dec u_dec (
      .word         (way_rdata_p5[stage_p5_q.way]),
      .data         (line_fixed_p5),
      .corrected    (dec_corrected_p5),
      .uncorrectable(dec_uncorrectable_p5),
      .poisoned     (dec_poisoned_p5)
  );

  assign line_read_p5 = stage_p5_q.valid && stage_p5_q.read_line;
  assign corrected_p5 = line_read_p5 ? dec_corrected_p5 : '0;
  assign line_poison_p5 = line_read_p5 ? dec_uncorrectable_p5 : '0;
  assign data_ue_p5 = line_read_p5 ? dec_uncorrectable_p5 & ~dec_poisoned_p5 : '0;

  // P5 MERGE
  wdb_data_t  wdb_p5;
  line_data_t merged_data_p5;
  poison_t    merged_poison_p5;
  poison_t    wdb_granule_used_p5;

  assign wdb_p5 = ingress_wdb_rdata;

  always_comb begin
    for (int unsigned b = 0; b < LineBytes; b++) begin
      merged_data_p5[b*ByteBits+:ByteBits] = wdb_p5.byte_en[b] ? wdb_p5.data[b*ByteBits+:ByteBits]
                                                                 : line_fixed_p5[b*ByteBits+:ByteBits];
    end
    for (int unsigned g = 0; g < Granules; g++) begin
      logic [GranuleBytes-1:0] granule_en;
      granule_en = wdb_p5.byte_en[g*GranuleBytes+:GranuleBytes];
      wdb_granule_used_p5[g] = |granule_en;
      if (&granule_en) merged_poison_p5[g] = wdb_p5.poison[g];
      else merged_poison_p5[g] = line_poison_p5[g] || (wdb_granule_used_p5[g] && wdb_p5.poison[g]);
    end
  end

  // P5 LINE TO WRITE
  logic rewrite_p5;
  logic write_p5;

  // A read hit or scrub that found an error writes the line back in place.
  assign rewrite_p5 = line_read_p5 &&
                      (stage_p5_q.scrub || (!stage_p5_q.write_line && !stage_p5_q.to_writeback)) &&
                      (corrected_p5 != '0 || data_ue_p5 != '0);
  assign write_p5 = stage_p5_q.valid && (stage_p5_q.write_line || rewrite_p5);

  always_comb begin
    if (stage_p5_q.merge) begin
      line_p6_d.data   = merged_data_p5;
      line_p6_d.poison = merged_poison_p5;
    end else if (stage_p5_q.use_wdb) begin
      line_p6_d.data   = wdb_p5.data;
      line_p6_d.poison = wdb_p5.poison;
    end else begin
      line_p6_d.data   = line_fixed_p5;
      line_p6_d.poison = line_poison_p5;
    end
  end

  // P5 RESPONSE
  logic read_data_p5;

  assign read_data_p5 = stage_p5_q.rsp.opcode == RSP_READ_DATA;
  assign data_rsp_push_valid_p5 = stage_p5_q.valid && stage_p5_q.respond;

  always_comb begin
    data_rsp_push_p5.header = stage_p5_q.rsp;
    data_rsp_push_p5.data   = read_data_p5 ? line_fixed_p5 : '0;
    data_rsp_push_p5.poison = read_data_p5 ? line_poison_p5 : '0;
  end

  // P5 WRITE-BACK DATA
  always_comb begin
    data_wbb_data_p5.valid    = stage_p5_q.valid && stage_p5_q.to_writeback;
    data_wbb_data_p5.wb_index = stage_p5_q.wb_index;
    if (stage_p5_q.write_through) begin
      data_wbb_data_p5.data    = wdb_p5.data;
      data_wbb_data_p5.byte_en = wdb_p5.byte_en;
      data_wbb_data_p5.poison  = wdb_p5.poison & wdb_granule_used_p5;
    end else begin
      data_wbb_data_p5.data    = line_fixed_p5;
      data_wbb_data_p5.byte_en = '1;
      data_wbb_data_p5.poison  = line_poison_p5;
    end
  end

  // P5 WRITE-DATA BUFFER FREE
  always_comb begin
    data_ingress_wdb_free_p5.valid = stage_p5_q.valid && stage_p5_q.free_wdb;
    data_ingress_wdb_free_p5.index = stage_p5_q.wdb_index;
  end

  // P5 ERROR EVENT
  // One event per line. An uncorrectable granule takes the kind, and the
  // corrected granules of the same line still count.
  ce_count_t ce_count_p5;
  logic      ue_more_p5;

  always_comb begin
    ce_count_p5 = '0;
    for (int unsigned g = 0; g < Granules; g++) ce_count_p5 += ce_count_t'(corrected_p5[g]);
  end

  assign ue_more_p5 = (data_ue_p5 & (data_ue_p5 - 1'b1)) != '0;

  always_comb begin
    err_event_d          = '0;
    err_event_d.set      = err_index_t'(stage_p5_q.set);
    err_event_d.addr     = stage_p5_q.addr;
    err_event_d.way      = stage_p5_q.way;
    err_event_d.ce_count = ce_count_p5;
    if (data_ue_p5 != '0) begin
      err_event_d.valid    = 1'b1;
      err_event_d.kind     = ERR_DATA_UE;
      err_event_d.detail   = 8'(data_ue_p5);
      err_event_d.multiple = ue_more_p5 || corrected_p5 != '0;
    end else if (corrected_p5 != '0) begin
      err_event_d.valid  = 1'b1;
      err_event_d.kind   = ERR_DATA_CE;
      err_event_d.detail = 8'(corrected_p5);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_event_q <= '0;
    else if (err_event_d.valid || err_event_q.valid) err_event_q <= err_event_d;
  end

  assign data_err_event = err_event_q;

  // P6 STAGE
  always_comb begin
    stage_p6_d.write = write_p5;
    stage_p6_d.set   = stage_p5_q.set;
    stage_p6_d.way   = stage_p5_q.way;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_p6_q <= '0;
    else if (write_p5 || stage_p6_q.write) stage_p6_q <= stage_p6_d;
  end

  always_ff @(posedge clk) begin
    if (write_p5) line_p6_q <= line_p6_d;
  end

  // P6 ENCODE
  sfl_data_line_enc u_enc (
      .data  (line_p6_q.data),
      .poison(line_p6_q.poison),
      .word  (word_p6)
  );

  // P7 STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_p7_q <= '0;
    else if (stage_p6_q.write || stage_p7_q.write) stage_p7_q <= stage_p6_q;
  end

  always_ff @(posedge clk) begin
    if (stage_p6_q.write) word_p7_q <= word_p6;
  end

endmodule
