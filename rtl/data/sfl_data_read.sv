// P5 read multiplexer across way groups, SECDED decoder, byte merge and outputs of the data array.
module sfl_data_read
  import sfl_pkg::*;
  import sfl_data_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TAG PIPELINE
    input logic pipe_stall,

    // P4 COMMAND
    input data_cmd_t access_read_cmd_p4,

    // WAY GROUPS
    input data_word_t [WayGroups-1:0] group_read_word_p5,

    // WRITE-DATA BUFFER
    input  wdb_data_t ingress_wdb_rdata,
    output wdb_ref_t  data_ingress_wdb_free_p5,

    // HIT RESPONSES AND WRITE-BACK DATA
    output logic     data_rsp_push_valid_p6,
    output rsp_t     data_rsp_push_p6,
    output wb_data_t data_wbb_data_p6,

    // ERRORS
    output err_event_t data_err_event,

    // WRITE STAGE
    output bank_write_t read_access_stage_p6,
    output logic        read_write_valid_p6,
    output line_t       read_write_line_p6
);

  localparam int unsigned ByteBits = 8;
  localparam int unsigned GranuleBytes = GranuleBits / ByteBits;

  // STAGE REGISTERS
  data_cmd_t   stage_p5_q;
  data_cmd_t   stage_p5_d;
  bank_write_t stage_p6_q;
  bank_write_t stage_p6_d;
  line_t       line_p6_q;
  line_t       line_p6_d;
  err_event_t  err_event_q;
  err_event_t  err_event_d;

  // P5 STAGE
  always_comb begin
    stage_p5_d = access_read_cmd_p4;
    stage_p5_d.valid = access_read_cmd_p4.valid && !pipe_stall;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_p5_q <= '0;
    else if (stage_p5_d.valid || stage_p5_q.valid) stage_p5_q <= stage_p5_d;
  end

  // P5 GROUP SELECT
  // The group is decoded in P4 and registered beside the stage, one copy per slice of the word,
  // because a binary select bit in P5 would fan out to every bit of the multiplexer. The keep
  // attribute stops synthesis from merging the copies back into one register. Each way group
  // registers its own way and sub-bank selects.
  localparam int unsigned GroupSelectCopies = Granules;
  localparam int unsigned SliceBits = DataWordBits / GroupSelectCopies;

  group_mask_t [GroupSelectCopies-1:0] group_select_p5_q;
  group_mask_t                         group_select_p5_d;

  assign group_select_p5_d = group_select_of(access_read_cmd_p4.way);

  // Reset to the select of way 0, which matches the reset stage.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) group_select_p5_q <= {GroupSelectCopies{group_mask_t'(1)}};
    else if (stage_p5_d.valid || stage_p5_q.valid) begin
      group_select_p5_q <= {GroupSelectCopies{group_select_p5_d}};
    end
  end

  data_word_t word_p5;

  always_comb begin
    word_p5 = '0;
    for (int unsigned c = 0; c < GroupSelectCopies; c++) begin
      for (int unsigned g = 0; g < WayGroups; g++) begin
        word_p5[c*SliceBits+:SliceBits] |=
            group_read_word_p5[g][c*SliceBits+:SliceBits] & {SliceBits{group_select_p5_q[c][g]}};
      end
    end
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
      .word         (word_p5),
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
  logic rsp_valid_p5;
  rsp_t rsp_p5;

  assign read_data_p5 = stage_p5_q.rsp.opcode == RSP_READ_DATA;
  assign rsp_valid_p5 = stage_p5_q.valid && stage_p5_q.respond;

  always_comb begin
    rsp_p5.header = stage_p5_q.rsp;
    rsp_p5.data   = read_data_p5 ? line_fixed_p5 : '0;
    rsp_p5.poison = read_data_p5 ? line_poison_p5 : '0;
  end

  // P5 WRITE-BACK DATA
  typedef struct packed {
    wb_index_t  wb_index;
    line_data_t data;
    byte_en_t   byte_en;
    poison_t    poison;
  } writeback_word_t;

  logic            writeback_valid_p5;
  writeback_word_t writeback_p5;

  assign writeback_valid_p5 = stage_p5_q.valid && stage_p5_q.to_writeback;

  always_comb begin
    writeback_p5.wb_index = stage_p5_q.wb_index;
    if (stage_p5_q.write_through) begin
      writeback_p5.data    = wdb_p5.data;
      writeback_p5.byte_en = wdb_p5.byte_en;
      writeback_p5.poison  = wdb_p5.poison & wdb_granule_used_p5;
    end else begin
      writeback_p5.data    = line_fixed_p5;
      writeback_p5.byte_en = '1;
      writeback_p5.poison  = line_poison_p5;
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

  assign read_access_stage_p6 = stage_p6_q;
  assign read_write_valid_p6  = stage_p6_q.write;
  assign read_write_line_p6   = line_p6_q;

  // P6 RESPONSE
  // The hit response is registered here, so the path from the RAM through both selects and
  // the decode ends in this part and the response leaves the data array from a flop.
  logic rsp_valid_p6_q;
  rsp_t rsp_p6_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_valid_p6_q <= 1'b0;
    else if (rsp_valid_p5 || rsp_valid_p6_q) rsp_valid_p6_q <= rsp_valid_p5;
  end

  always_ff @(posedge clk) begin
    if (rsp_valid_p5) rsp_p6_q <= rsp_p5;
  end

  assign data_rsp_push_valid_p6 = rsp_valid_p6_q;
  assign data_rsp_push_p6       = rsp_p6_q;

  // P6 WRITE-BACK DATA
  // The write-back data is registered like the response, so the decode path ends in this part
  // and the write-back buffer writes its RAM straight from these flops.
  logic            writeback_valid_p6_q;
  writeback_word_t writeback_p6_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) writeback_valid_p6_q <= 1'b0;
    else if (writeback_valid_p5 || writeback_valid_p6_q) writeback_valid_p6_q <= writeback_valid_p5;
  end

  always_ff @(posedge clk) begin
    if (writeback_valid_p5) writeback_p6_q <= writeback_p5;
  end

  always_comb begin
    data_wbb_data_p6.valid    = writeback_valid_p6_q;
    data_wbb_data_p6.wb_index = writeback_p6_q.wb_index;
    data_wbb_data_p6.data     = writeback_p6_q.data;
    data_wbb_data_p6.byte_en  = writeback_p6_q.byte_en;
    data_wbb_data_p6.poison   = writeback_p6_q.poison;
  end

endmodule
