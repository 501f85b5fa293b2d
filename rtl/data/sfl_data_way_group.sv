// Four ways of the data array with their own P5 read selects and the select among them.
module sfl_data_way_group
  import sfl_pkg::*;
  import sfl_data_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TAG PIPELINE
    input logic pipe_stall,

    // P4 READ
    input read_select_t access_group_read_p4,

    // BANK PORTS
    input bank_select_t [GroupWays-1:0][SubBanks-1:0] access_group_select,
    input bank_addr_t                                 access_group_addr_p4,
    input bank_addr_t                                 access_group_addr_p7,
    input bank_addr_t                                 access_group_addr_held,
    input bank_addr_t                                 access_group_addr_fill,
    input data_word_t                                 write_group_word_p7,
    input data_word_t                                 access_group_word_held,
    input data_word_t                                 access_group_word_fill,

    // P5 WORD
    output data_word_t group_read_word_p5
);

  // P5 SELECTS
  // The group loads its own copy of the P5 selects from the P4 read, with the enable of the
  // read part's P5 stage, so the read select starts at a flop of this part. The copies are
  // replicated as in the read part, one way select per slice of the word and one sub-bank
  // select per way, and the keep attribute stops synthesis from merging them.
  localparam int unsigned WaySelectCopies = Granules;
  localparam int unsigned SliceBits = DataWordBits / WaySelectCopies;

  logic                                  valid_p5_q;
  logic                                  valid_p5_d;
  group_way_mask_t [WaySelectCopies-1:0] way_select_p5_q;
  group_way_mask_t                       way_select_p5_d;
  sub_bank_mask_t  [      GroupWays-1:0] sub_bank_select_p5_q;
  sub_bank_mask_t                        sub_bank_select_p5_d;

  assign valid_p5_d = access_group_read_p4.valid && !pipe_stall;
  assign way_select_p5_d = group_way_select_of(access_group_read_p4.way);
  assign sub_bank_select_p5_d = sub_bank_mask_t'(1) << sub_bank_of(access_group_read_p4.set);

  // Reset to the selects of way 0 and sub-bank 0, which match the read part's reset stage.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p5_q           <= 1'b0;
      way_select_p5_q      <= {WaySelectCopies{group_way_mask_t'(1)}};
      sub_bank_select_p5_q <= {GroupWays{sub_bank_mask_t'(1)}};
    end else if (valid_p5_d || valid_p5_q) begin
      valid_p5_q           <= valid_p5_d;
      way_select_p5_q      <= {WaySelectCopies{way_select_p5_d}};
      sub_bank_select_p5_q <= {GroupWays{sub_bank_select_p5_d}};
    end
  end

  // WAYS
  // The instance array takes a generate-block name, so the testbenches reach every bank for
  // backdoor access at g_group[g].g_way[w].g_sub_bank[s].u_bank, way g * GroupWays + w.
  data_word_t [GroupWays-1:0] way_group_word_p5;

  sfl_data_way g_way[GroupWays-1:0] (
      .clk                         (clk),
      .array_way_select            (access_group_select),
      .array_way_addr_p4           (access_group_addr_p4),
      .array_way_addr_p7           (access_group_addr_p7),
      .array_way_addr_held         (access_group_addr_held),
      .array_way_addr_fill         (access_group_addr_fill),
      .array_way_word_p7           (write_group_word_p7),
      .array_way_word_held         (access_group_word_held),
      .array_way_word_fill         (access_group_word_fill),
      .group_way_sub_bank_select_p5(sub_bank_select_p5_q),
      .way_group_word_p5           (way_group_word_p5)
  );

  // P5 WAY SELECT
  always_comb begin
    group_read_word_p5 = '0;
    for (int unsigned c = 0; c < WaySelectCopies; c++) begin
      for (int unsigned w = 0; w < GroupWays; w++) begin
        group_read_word_p5[c*SliceBits+:SliceBits] |=
            way_group_word_p5[w][c*SliceBits+:SliceBits] & {SliceBits{way_select_p5_q[c][w]}};
      end
    end
  end

endmodule
