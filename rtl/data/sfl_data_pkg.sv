// Bank geometry and bank selects shared by the data array and its ways.
package sfl_data_pkg;

  import sfl_pkg::*;

  // SUB-BANKS
  // Each way bank is split by the high set bits into sub-banks of one macro
  // depth, so a read and a write of one way only conflict in one sub-bank.
  localparam int unsigned MacroSetBits = 8;
  localparam int unsigned SubBankBits = (SetBits > MacroSetBits) ? SetBits - MacroSetBits : 0;
  localparam int unsigned SubBanks = 1 << SubBankBits;
  localparam int unsigned SubBankSetBits = SetBits - SubBankBits;
  localparam int unsigned SubBankSets = 1 << SubBankSetBits;
  localparam int unsigned SubBankIdBits = (SubBankBits > 0) ? SubBankBits : 1;

  typedef logic [DataWordBits-1:0] data_word_t;
  typedef logic [SubBankIdBits-1:0] sub_bank_t;
  typedef logic [SubBankSetBits-1:0] bank_addr_t;

  // USERS OF ONE SUB-BANK
  typedef struct packed {
    logic read_p4;     // P4 read, late with the stall
    logic write_p7;    // P7 write that is not held
    logic write_held;  // held P7 write
    logic write_fill;  // fill write
    logic data_p7;     // P7 write of this bank, held or not
  } bank_select_t;

endpackage
