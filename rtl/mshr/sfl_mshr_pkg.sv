// Types shared by the parts of the MSHR file.
package sfl_mshr_pkg;

  import sfl_pkg::*;

  // SIZES
  localparam int unsigned TargetAddrBits = MshrBits + MshrTargetBits;
  localparam int unsigned TargetSlots = Mshrs * MshrTargets;
  localparam int unsigned TargetWordBits = $bits(mshr_target_t);
  localparam int unsigned FillCredits = FillRspEntries;
  localparam int unsigned FillCreditBits = $clog2(FillCredits + 1);

  typedef logic [MshrTargetBits:0] target_count_t;
  typedef logic [MshrTargetBits-1:0] target_slot_t;
  typedef logic [TargetAddrBits-1:0] target_addr_t;
  typedef logic [FillCreditBits-1:0] fill_credit_t;

  // ENTRY STATE
  typedef enum logic [1:0] {
    MSHR_IDLE     = 2'd0,
    MSHR_PENDING  = 2'd1,  // takes new targets
    MSHR_DRAINING = 2'd2,  // claimed by the fill engine, targets being walked
    MSHR_WRITING  = 2'd3   // line waiting for the data-array write
  } mshr_state_e;

  typedef struct packed {
    mshr_state_e   state;
    line_addr_t    addr;
    set_t          set;
    way_t          way;
    logic          bypass;
    logic          closed;   // R beat pushed into the R FIFO, no more joins
    target_count_t targets;  // targets held, in arrival order
    target_count_t reads;    // read targets among them
  } mshr_entry_t;

  // FIELDS OF THE HEAD ENTRY THAT THE FILL ENGINE WALKS
  typedef struct packed {
    target_count_t targets;
    target_count_t reads;
    logic          bypass;
    set_t          set;
    way_t          way;
  } fill_head_t;

  // ONE EVENT ON ONE ENTRY
  typedef struct packed {
    logic        valid;
    mshr_index_t index;
  } mshr_event_t;

  // LINE WITH ITS POISON
  typedef struct packed {
    line_data_t data;
    poison_t    poison;
  } fill_line_t;

  // Byte merge of write data into a line, with the granule poison rules.
  function automatic fill_line_t merge_write(fill_line_t line, wdb_data_t write);
    fill_line_t merged;
    logic [7:0] granule_en;
    merged = line;
    for (int unsigned b = 0; b < LineBytes; b++) begin
      if (write.byte_en[b]) merged.data[8*b+:8] = write.data[8*b+:8];
    end
    for (int unsigned g = 0; g < Granules; g++) begin
      granule_en = write.byte_en[8*g+:8];
      if (&granule_en) merged.poison[g] = write.poison[g];
      else if (|granule_en) merged.poison[g] = line.poison[g] | write.poison[g];
    end
    return merged;
  endfunction

endpackage
