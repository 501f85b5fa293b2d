// Stage records and helpers private to the tag pipeline.
package sfl_tag_pipe_pkg;

  import sfl_pkg::*;

  // TAG RAM CODE WORD
  typedef logic [TagCheckBits-1:0] tag_check_t;

  typedef struct packed {
    tag_word_t  word;
    tag_check_t check;
  } tag_code_t;

  typedef tag_code_t [Ways-1:0] tag_row_t;
  typedef tag_word_t [Ways-1:0] tag_words_t;

  localparam int unsigned TagRowBits = $bits(tag_row_t);
  localparam int unsigned ReplRowBits = $bits(repl_row_t);

  // REQUEST CLASS
  typedef struct packed {
    logic read;
    logic write_full;
    logic write_partial;
    logic stash;
    logic unknown;
  } req_kind_t;

  // P1 STAGE
  typedef struct packed {
    pipe_op_t  op;
    set_t      set;
    tag_t      tag;
    req_kind_t kind;
    logic      slot_ok;  // hit-response slot reserved at P0
  } stage_p1_t;

  // P2 STAGE
  typedef struct packed {
    stage_p1_t       base;
    part_t           part;       // effective partition after the stash override
    group_t          group;
    way_mask_t       checked;    // ways under ECC check and hit search
    way_mask_t       disabling;
    tag_words_t      word;       // corrected tag words
    way_mask_t       ce;
    way_mask_t       ue;
    way_mask_t       match;      // valid, tag equal, checked, no uncorrectable error
    mshr_lookup_t    mshr;
    tracker_lookup_t tracker;
    repl_row_t       repl;
  } stage_p2_t;

  // TAG ERRORS OF THE OP
  typedef struct packed {
    logic      ue_any;
    logic      ue_more;   // a second uncorrectable way
    way_t      ue_way;    // lowest uncorrectable way, the one repaired
    tag_word_t ue_word;   // its raw word
    logic      ce_any;
    way_t      ce_way;    // lowest corrected way
    tag_t      ce_tag;
    ce_count_t ce_count;
  } tag_err_prep_t;

  // P3 COMMIT INPUTS WORKED OUT IN P2
  typedef struct packed {
    way_mask_t     way_valid;     // valid after ECC
    way_mask_t     way_dirty;     // valid and dirty
    way_mask_t     way_counted;   // lines an occupancy still counts, by raw fields if uncorrectable
    logic          hit;
    way_t          hit_way;       // lowest matching way
    way_mask_t     hit_onehot;
    way_t          maint_way;     // the way a maintenance op works on
    way_mask_t     maint_onehot;
    logic          hit_write;     // a hit that changes its tag word
    logic          join_write;    // a write joining an MSHR whose line is resident
    tag_code_t     op_code;       // the word the op writes, with its check bits
    tag_err_prep_t err;
  } commit_prep_t;

  // P3 STAGE
  typedef struct packed {
    stage_p2_t             base;
    logic                  learned;
    logic [Partitions-1:0] leader_learned;
    logic [Partitions-1:0] leader_srrip;
    pred_row_data_t        pred;
    commit_prep_t          prep;
  } stage_p3_t;

  // FREED SINCE THE P1 LOOKUP
  typedef struct packed {
    logic mshr;
    logic tracker;
  } freed_seen_t;

  // A mesh retry for lack of a class in the previous cycle, not yet marked in the request table
  typedef struct packed {
    logic                  mshr;
    logic                  wb;
    logic [ReqEntries-1:0] entry_onehot;
  } starve_retry_t;

  // P3 TAG AND REPLACEMENT WRITES
  typedef struct packed {
    way_mask_t way_onehot;  // zero when the op writes no tag
    tag_code_t code;
  } tag_op_write_t;

  typedef enum logic [1:0] {
    REPL_NONE    = 2'd0,
    REPL_HIT     = 2'd1,
    REPL_INSTALL = 2'd2,
    REPL_ACCESS  = 2'd3   // access count only
  } repl_kind_e;

  typedef struct packed {
    logic       valid;
    logic       init;
    repl_kind_e kind;
    way_mask_t  way_onehot;  // the line hit or installed
    rrpv_t      srrip_age;
  } repl_op_t;

  // P3 ECC REPAIR
  typedef struct packed {
    way_mask_t correct;     // ways rewritten with the corrected word
    logic      drop_valid;  // one way rewritten invalid
    way_t      drop_way;
  } tag_repair_t;

  function automatic req_kind_t decode_kind(logic [OpcodeBits-1:0] opcode);
    req_kind_t kind;
    kind = '0;
    case (opcode)
      OP_READ:          kind.read = 1'b1;
      OP_WRITE_FULL:    kind.write_full = 1'b1;
      OP_WRITE_PARTIAL: kind.write_partial = 1'b1;
      OP_STASH:         kind.stash = 1'b1;
      default:          kind.unknown = 1'b1;
    endcase
    return kind;
  endfunction

  function automatic way_t lowest_way(way_mask_t mask);
    way_t way;
    way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (mask[w]) way = way_t'(w);
    end
    return way;
  endfunction

endpackage
