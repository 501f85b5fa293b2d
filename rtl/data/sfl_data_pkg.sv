// Bank geometry, bank selects and stage writes shared by the parts of the data array.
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

  // WAY GROUPS
  // The ways are laid out in groups, each with its first level of the P5 read select.
  localparam int unsigned GroupWays = Ways / WayGroups;
  localparam int unsigned GroupWayBits = $clog2(GroupWays);

  typedef logic [DataWordBits-1:0] data_word_t;
  typedef logic [SubBankIdBits-1:0] sub_bank_t;
  typedef logic [SubBanks-1:0] sub_bank_mask_t;
  typedef logic [SubBankSetBits-1:0] bank_addr_t;
  typedef logic [GroupWays-1:0] group_way_mask_t;
  typedef logic [WayGroups-1:0] group_mask_t;

  // BANKS AND STAGE WRITES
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

  // P4 read that each way group registers as its own P5 selects
  typedef struct packed {
    logic valid;
    set_t set;
    way_t way;
  } read_select_t;

  // The group bits of the way go to the group select instead.
  // verilator lint_off UNUSEDSIGNAL
  function automatic group_way_mask_t group_way_select_of(way_t way);
    return group_way_mask_t'(1) << way[GroupWayBits-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic group_mask_t group_select_of(way_t way);
    return group_mask_t'(1) << (32'(way) >> GroupWayBits);
  endfunction

  function automatic sub_bank_t sub_bank_of(set_t set);
    return sub_bank_t'(32'(set) >> SubBankSetBits);
  endfunction

  function automatic bank_t bank_of(set_t set, way_t way);
    bank_t bank;
    bank.way = way;
    bank.sub_bank = sub_bank_of(set);
    return bank;
  endfunction

  // USERS OF ONE SUB-BANK
  typedef struct packed {
    logic read_p4;     // P4 read, late with the stall
    logic write_p7;    // P7 write that is not held
    logic write_held;  // held P7 write
    logic write_fill;  // fill write
    logic data_p7;     // P7 write of this bank, held or not
  } bank_select_t;

endpackage
