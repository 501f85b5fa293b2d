// One way of the data array: its sub-bank RAMs, their write selects and the P5 read select.
module sfl_data_way
  import sfl_pkg::*;
  import sfl_data_pkg::*;
(
    input  logic                          clk,
    input  bank_select_t   [SubBanks-1:0] array_way_select,
    input  bank_addr_t                    array_way_addr_p4,
    input  bank_addr_t                    array_way_addr_p7,
    input  bank_addr_t                    array_way_addr_held,
    input  bank_addr_t                    array_way_addr_fill,
    input  data_word_t                    array_way_word_p7,
    input  data_word_t                    array_way_word_held,
    input  data_word_t                    array_way_word_fill,
    input  sub_bank_mask_t                group_way_sub_bank_select_p5,
    output data_word_t                    way_group_word_p5
);

  // SUB-BANK RAMS
  logic       [SubBanks-1:0] bank_en;
  logic       [SubBanks-1:0] bank_we;
  bank_addr_t [SubBanks-1:0] bank_addr;
  data_word_t [SubBanks-1:0] bank_wdata;
  data_word_t [SubBanks-1:0] bank_rdata;

  for (genvar s = 0; s < SubBanks; s++) begin : g_sub_bank
    bank_select_t select;

    assign select = array_way_select[s];

    assign bank_en[s] = select.read_p4 || select.write_p7 || select.write_held || select.write_fill;
    assign bank_we[s] = select.write_p7 || select.write_held || select.write_fill;
    assign bank_addr[s] = select.write_held ? array_way_addr_held :
        select.write_p7 ? array_way_addr_p7 : select.write_fill ? array_way_addr_fill :
        array_way_addr_p4;
    assign bank_wdata[s] = select.write_held ? array_way_word_held :
        select.data_p7 ? array_way_word_p7 : array_way_word_fill;

    sfl_ram_1p #(
        .DEPTH(SubBankSets),
        .WIDTH(DataWordBits)
    ) u_bank (
        .clk  (clk),
        .en   (bank_en[s]),
        .we   (bank_we[s]),
        .addr (bank_addr[s]),
        .wdata(bank_wdata[s]),
        .rdata(bank_rdata[s])
    );
  end

  // P5 READ SELECT
  always_comb begin
    way_group_word_p5 = '0;
    for (int unsigned s = 0; s < SubBanks; s++) begin
      way_group_word_p5 |= bank_rdata[s] & {DataWordBits{group_way_sub_bank_select_p5[s]}};
    end
  end

endmodule
