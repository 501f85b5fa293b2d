// Shared sizes, encodings and structs of the system-cache slice.

`ifndef SFL_SET_BITS
`define SFL_SET_BITS 11
`endif

package sfl_pkg;

  // SIZES
  localparam int unsigned SetBits = `SFL_SET_BITS;
  localparam int unsigned Sets = 1 << SetBits;
  localparam int unsigned Ways = 16;
  localparam int unsigned WayBits = 4;
  localparam int unsigned WayGroups = 4;  // data array parts, four ways each
  localparam int unsigned PhysAddrBits = 48;
  localparam int unsigned LineOffsetBits = 6;
  localparam int unsigned LineAddrBits = PhysAddrBits - LineOffsetBits;
  localparam int unsigned TagBits = LineAddrBits - SetBits;
  localparam int unsigned LineBits = 512;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned Granules = 8;
  localparam int unsigned GranuleBits = 64;
  localparam int unsigned GranuleCheckBits = 8;
  localparam int unsigned DataWordBits = LineBits + Granules * GranuleCheckBits;

  localparam int unsigned Partitions = 16;
  localparam int unsigned PartBits = 4;
  localparam int unsigned GroupBits = 2;
  localparam int unsigned TxnIdBits = 12;
  localparam int unsigned SignatureBits = 12;
  localparam int unsigned OpcodeBits = 3;

  localparam int unsigned ReqEntries = 32;
  localparam int unsigned ReqBits = 5;
  localparam int unsigned WdbEntries = 32;
  localparam int unsigned WdbBits = 5;
  localparam int unsigned Mshrs = 64;
  localparam int unsigned MshrBits = 6;
  localparam int unsigned MshrTargets = 8;
  localparam int unsigned MshrTargetBits = 3;
  localparam int unsigned WbEntries = 32;
  localparam int unsigned WbBits = 5;
  localparam int unsigned TrackerEntries = 64;
  localparam int unsigned TrackerBits = 6;
  localparam int unsigned HitRspEntries = 16;
  localparam int unsigned FillRspEntries = 8;
  localparam int unsigned AxiIdBitsDefault = 6;

  // maintenance keeps these while it has work
  localparam int unsigned MaintTrackerKeep = 8;
  localparam int unsigned MaintWbKeep = 4;

  // fill and write-data port starvation bound in cycles
  localparam int unsigned StarveCycles = 16;

  // REPLACEMENT SIZES
  localparam int unsigned EtrBits = 4;
  localparam int unsigned RrpvBits = 2;
  localparam int unsigned AccessCountBits = 3;
  localparam int unsigned ReuseBits = 7;
  localparam int unsigned ReuseNone = 127;
  localparam int unsigned PredIndexBits = 11;
  localparam int unsigned PredEntries = 1 << PredIndexBits;
  localparam int unsigned PredRowBits = PredIndexBits - 1;
  localparam int unsigned PredRows = 1 << PredRowBits;
  localparam int unsigned PredFoldBits = 8;
  localparam int unsigned PredCheckBits = 5;
  localparam int unsigned SampledSets = 64;
  localparam int unsigned SampledSetBits = 6;
  localparam int unsigned SamplerWays = 32;
  localparam int unsigned SamplerTagBits = 12;
  localparam int unsigned TimestampBits = 8;
  localparam int unsigned SelectorBits = 10;
  localparam int unsigned OccupancyBits = 16;
  localparam int unsigned MissCountBits = 32;
  localparam int unsigned TagCheckBits = 7;

  // SCALAR TYPES
  typedef logic [LineAddrBits-1:0] line_addr_t;
  typedef logic [SetBits-1:0] set_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [WayBits-1:0] way_t;
  typedef logic [Ways-1:0] way_mask_t;
  typedef logic [PartBits-1:0] part_t;
  typedef logic [GroupBits-1:0] group_t;
  typedef logic [TxnIdBits-1:0] txn_id_t;
  typedef logic [SignatureBits-1:0] signature_t;
  typedef logic [LineBits-1:0] line_data_t;
  typedef logic [LineBytes-1:0] byte_en_t;
  typedef logic [Granules-1:0] poison_t;
  typedef logic [ReqBits-1:0] req_index_t;
  typedef logic [WdbBits-1:0] wdb_index_t;
  typedef logic [MshrBits-1:0] mshr_index_t;
  typedef logic [WbBits-1:0] wb_index_t;
  typedef logic [TrackerBits-1:0] tracker_index_t;
  typedef logic signed [EtrBits-1:0] etr_t;
  typedef logic [RrpvBits-1:0] rrpv_t;
  typedef logic [ReuseBits-1:0] reuse_t;
  typedef logic [PredIndexBits-1:0] pred_index_t;
  typedef logic [PredRowBits-1:0] pred_row_t;
  typedef logic [OccupancyBits-1:0] occupancy_t;

  // MESH ENCODINGS
  typedef enum logic [OpcodeBits-1:0] {
    OP_READ          = 3'd0,
    OP_WRITE_FULL    = 3'd1,
    OP_WRITE_PARTIAL = 3'd2,
    OP_STASH         = 3'd3
  } opcode_e;

  typedef enum logic {
    RSP_READ_DATA  = 1'b0,
    RSP_COMPLETION = 1'b1
  } rsp_opcode_e;

  typedef enum logic {
    STATUS_OK    = 1'b0,
    STATUS_ERROR = 1'b1
  } rsp_status_e;

  // AXI ENCODINGS
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExokay = 2'b01;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;
  localparam logic [7:0] AxiLen = 8'd0;
  localparam logic [2:0] AxiSize = 3'd6;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCache = 4'b0011;
  localparam logic [2:0] AxiProt = 3'b000;

  // LINE STATE
  typedef struct packed {
    tag_t  tag;
    logic  valid;
    logic  dirty;
    part_t partition;
    logic  prefetched;
    logic  reused;
  } tag_word_t;

  localparam int unsigned TagWordBits = $bits(tag_word_t);
  localparam int unsigned TagCodeBits = TagWordBits + TagCheckBits;

  typedef struct packed {
    etr_t  etr;
    rrpv_t rrpv;
  } repl_way_t;

  typedef struct packed {
    logic [AccessCountBits-1:0] access_count;
    repl_way_t [Ways-1:0]       way;
  } repl_row_t;

  // MESH REQUEST AS HELD IN THE REQUEST TABLE
  typedef struct packed {
    logic [OpcodeBits-1:0] opcode;
    line_addr_t            addr;
    txn_id_t               txn_id;
    part_t                 partition;
    logic                  prefetch;
    signature_t            signature;
    logic                  has_data;   // write, stash: owns a write-data buffer entry
    wdb_index_t            wdb_index;
  } mesh_req_t;

  // MAINTENANCE OPERATIONS THROUGH THE ISSUE SLOT
  typedef enum logic [2:0] {
    MOP_INIT    = 3'd0,  // write every way of a set invalid with good check bits
    MOP_ADDR    = 3'd1,  // clean and/or invalidate one line address
    MOP_SET_WAY = 3'd2,  // clean and/or invalidate one set and way
    MOP_WALK    = 3'd3,  // way flush-and-disable step: clean and invalidate
    MOP_SCRUB   = 3'd4   // check the tag set and one data line
  } maint_kind_e;

  typedef struct packed {
    maint_kind_e kind;
    logic        clean;
    logic        invalidate;
    line_addr_t  addr;
    set_t        set;
    way_t        way;
  } maint_op_t;

  // ISSUE SLOT OUTPUT, ONE OPERATION AT P0
  typedef struct packed {
    logic       valid;
    logic       is_maint;
    req_index_t entry;     // request-table entry of a mesh request
    mesh_req_t  req;
    maint_op_t  maint;
  } pipe_op_t;

  // RETRY WAKE-UP EVENTS
  typedef enum logic [2:0] {
    WAIT_NONE     = 3'd0,
    WAIT_MSHR     = 3'd1,  // a given MSHR freed
    WAIT_TRACKER  = 3'd2,  // a given tracker entry freed by its B response
    WAIT_ANY_MSHR = 3'd3,  // any MSHR free
    WAIT_ANY_WB   = 3'd4,  // any write-back or tracker entry free
    WAIT_HIT_SLOT = 3'd5   // a hit-response slot free
  } wait_kind_e;

  typedef struct packed {
    logic       valid;
    logic       retry;
    wait_kind_e wait_kind;
    logic [5:0] wait_index;  // MSHR or tracker index
  } outcome_t;

  typedef struct packed {
    logic       valid;
    req_index_t entry;
    outcome_t   outcome;
  } req_outcome_t;

  // STARVATION HOLDS
  // A hold names the oldest entry marked for its class. Its ahead mask has a bit for each live
  // entry older than that entry (each live entry when none is marked), so that the tag pipeline
  // can tell in the cycle after a retry whether the retried entry is now the oldest marked.
  typedef struct packed {
    logic                  valid;
    req_index_t            entry;
    logic [ReqEntries-1:0] ahead;
  } starve_resv_t;

  typedef struct packed {
    starve_resv_t mshr;
    starve_resv_t wb;    // one write-back entry and one tracker entry
  } starve_hold_t;

  typedef struct packed {
    logic           valid;
    outcome_t       outcome;
    logic           wrote_back;  // a dirty line went to a write-back entry
    tracker_index_t tracker;
    logic           found;       // address operation found the line
  } maint_outcome_t;

  typedef struct packed {
    logic [Mshrs-1:0]          mshr_freed;
    logic [TrackerEntries-1:0] tracker_freed;
    logic                      any_mshr_free;   // level, at least one MSHR idle
    logic                      any_wb_free;     // level, write-back and tracker entry both free
    logic                      hit_slot_freed;
  } wake_t;

  // RESPONSES
  typedef struct packed {
    rsp_opcode_e opcode;
    txn_id_t     txn_id;
    rsp_status_e status;
  } rsp_header_t;

  typedef struct packed {
    rsp_header_t header;
    line_data_t  data;
    poison_t     poison;
  } rsp_t;

  // WRITE-DATA BUFFER ENTRY
  typedef struct packed {
    line_data_t data;
    byte_en_t   byte_en;
    poison_t    poison;
  } wdb_data_t;

  // MSHR COMMANDS FROM P3
  typedef struct packed {
    logic       is_write;   // partial or full write, or stash
    txn_id_t    txn_id;
    wdb_index_t wdb_index;
  } mshr_target_t;

  typedef struct packed {
    logic         valid;
    logic         allocate;  // 1 allocate a new MSHR, 0 join the matched one
    mshr_index_t  index;
    line_addr_t   addr;
    set_t         set;
    way_t         way;       // reserved victim way
    logic         bypass;    // read served without installing the line
    mshr_target_t target;
  } mshr_cmd_t;

  // CAM RESULTS AT P1
  typedef struct packed {
    logic        hit;
    mshr_index_t index;
    way_mask_t   reserved_ways;  // ways of this set reserved by any MSHR
  } mshr_lookup_t;

  typedef struct packed {
    logic           hit;
    tracker_index_t index;
  } tracker_lookup_t;

  // WRITE-BACK RESERVATION AT P3
  typedef struct packed {
    logic           valid;
    logic           for_maint;
    wb_index_t      wb_index;
    tracker_index_t tracker;
    line_addr_t     addr;
  } wb_alloc_t;

  typedef struct packed {
    logic       valid;
    wb_index_t  wb_index;
    line_data_t data;
    byte_en_t   byte_en;
    poison_t    poison;
  } wb_data_t;

  // DATA-PATH COMMAND FROM P3 TO P4
  typedef struct packed {
    logic        valid;
    set_t        set;
    way_t        way;
    line_addr_t  addr;           // line held in set and way, for error records
    logic        read_line;      // P4 reads the data line
    logic        use_wdb;        // P4 reads the write-data buffer entry
    wdb_index_t  wdb_index;
    logic        free_wdb;       // P5 releases the write-data buffer entry
    logic        merge;          // merge write data into the line by byte enables
    logic        write_line;     // P7 writes the line back
    logic        to_writeback;   // P5 sends the line or write data to a write-back entry
    logic        write_through;  // write-back entry takes write data with its byte enables
    wb_index_t   wb_index;
    logic        scrub;          // P5 checks, P7 writes back a corrected line
    logic        respond;        // P5 pushes a response into the hit-response queue
    rsp_header_t rsp;
  } data_cmd_t;

  // FILL WRITE INTO THE DATA ARRAY
  typedef struct packed {
    logic       valid;
    set_t       set;
    way_t       way;
    line_data_t data;
    poison_t    poison;
  } fill_write_t;

  // AXI REQUESTS BETWEEN UNITS AND THE MASTER
  typedef struct packed {
    mshr_index_t tag;
    line_addr_t  addr;
  } axi_read_req_t;

  typedef struct packed {
    mshr_index_t tag;
    line_data_t  data;
    poison_t     poison;
    logic        error;
  } axi_read_rsp_t;

  typedef struct packed {
    tracker_index_t tag;
    line_addr_t     addr;
    line_data_t     data;
    byte_en_t       strobe;
    poison_t        poison;
  } axi_write_req_t;

  typedef struct packed {
    tracker_index_t tag;
    logic           error;
  } axi_write_rsp_t;

  // PARTITION COUNTER UPDATE AT P3
  typedef struct packed {
    logic                  inc_valid;
    part_t                 inc_part;
    logic                  dec_valid;       // victim or invalidated line
    part_t                 dec_part;
    logic                  dec2_valid;      // way dropped for an uncorrectable tag error
    part_t                 dec2_part;
    logic                  miss_valid;      // primary miss
    part_t                 miss_part;
    logic [Partitions-1:0] leader_learned;  // partitions the missed set leads for
    logic [Partitions-1:0] leader_srrip;
  } occupancy_update_t;

  // net occupancy step of one update, one-hot from -2 (index 0) to +1
  localparam int unsigned QuotaSteps = 4;
  localparam int unsigned QuotaStepZero = 2;

  typedef logic [QuotaSteps-1:0] quota_step_t;

  // Quota compares of the registered counts moved by each step, so a reader applies the update
  // of the same cycle by selecting one.
  typedef struct packed {
    quota_step_t [Partitions-1:0] over_max;         // occupancy > maximum
    quota_step_t [Partitions-1:0] at_or_over_max;   // occupancy >= maximum
    quota_step_t [Partitions-1:0] at_or_under_min;  // occupancy <= minimum
    logic [Partitions-1:0]        learned;          // dueling selector below its midpoint
  } partition_flags_t;

  // Step of one partition's count from the update's increment and two decrements
  function automatic quota_step_t quota_step(logic inc, logic dec, logic dec2);
    quota_step_t step;
    step[0] = !inc && dec && dec2;
    step[1] = inc ? (dec && dec2) : (dec ^ dec2);
    step[2] = inc ? (dec ^ dec2) : (!dec && !dec2);
    step[3] = inc && !dec && !dec2;
    return step;
  endfunction

  // VICTIM SELECTION
  typedef struct packed {
    logic                 valid;
    part_t                requester;
    logic                 learned;
    logic                 may_bypass;    // read miss under the learned policy with bypass enabled
    logic [3:0]           bypass_value;  // 8 from a predicted distance of 96, else 0
    way_mask_t            way_valid;     // tag valid after ECC
    part_t [Ways-1:0]     owner;
    repl_way_t [Ways-1:0] repl;
    way_mask_t            excluded;      // disabled, being disabled or reserved
  } victim_req_t;

  typedef struct packed {
    logic      found;
    way_t      way;
    way_mask_t way_onehot;    // the same way, zero when none is found
    logic      victim_valid;
    logic      bypass;
    rrpv_t     srrip_age;     // added to every valid RRPV of the set on allocation
  } victim_result_t;

  // PREDICTOR AND SAMPLER
  typedef struct packed {
    reuse_t miss_reuse;
    reuse_t hit_reuse;
  } pred_row_data_t;

  typedef struct packed {
    logic        valid;
    set_t        set;
    tag_t        tag;
    pred_index_t index;  // predictor entry of this access
  } sampler_access_t;

  typedef struct packed {
    logic           valid;
    pred_index_t    index;
    reuse_t sample;
  } train_t;

  // CONFIGURATION
  typedef struct packed {
    way_mask_t [Partitions-1:0]  way_mask;
    occupancy_t [Partitions-1:0] quota_min;
    occupancy_t [Partitions-1:0] quota_max;
    group_t [Partitions-1:0]     part_group;
    part_t                       stash_partition;
    logic                        stash_override;
    logic [1:0]                  policy_mode;
    logic                        bypass_enable;
  } cfg_t;

  localparam logic [1:0] PolicyDuel = 2'd0;
  localparam logic [1:0] PolicySrrip = 2'd1;
  localparam logic [1:0] PolicyLearned = 2'd2;

  typedef struct packed {
    reuse_t      predictor_reset;
    logic [31:0] sampler_interval;
    logic [31:0] scrub_interval;
  } cfg_live_t;

  // MAINTENANCE COMMANDS FROM THE REGISTERS
  typedef enum logic [3:0] {
    MCMD_CLEAN_ADDR          = 4'h1,
    MCMD_INVAL_ADDR          = 4'h2,
    MCMD_CLEAN_INVAL_ADDR    = 4'h3,
    MCMD_CLEAN_SET_WAY       = 4'h4,
    MCMD_INVAL_SET_WAY       = 4'h5,
    MCMD_CLEAN_INVAL_SET_WAY = 4'h6,
    MCMD_CLEAN_ALL           = 4'h7,
    MCMD_INVAL_ALL           = 4'h8,
    MCMD_CLEAN_INVAL_ALL     = 4'h9,
    MCMD_WAY_DISABLE         = 4'hA,
    MCMD_WAY_ENABLE          = 4'hB,
    MCMD_PRED_FLUSH          = 4'hC,
    MCMD_SAMPLER_ROTATE      = 4'hD
  } maint_cmd_e;

  typedef struct packed {
    logic       valid;
    maint_cmd_e cmd;
    line_addr_t addr;
    set_t       set;
    way_t       way;
    group_t     group;
    logic       clear_done;       // write-one-to-clear pulses of the status bits
    logic       clear_pred_done;
    logic       clear_refused;
    logic       clear_wb_error;
  } maint_cmd_t;

  typedef struct packed {
    logic               init_done;
    logic               busy;         // cache command class running
    logic               done;         // cache command class, write one to clear
    logic               pred_busy;    // predictor command class running
    logic               pred_done;    // predictor command class, write one to clear
    logic               refused;      // write one to clear
    logic               wb_error;     // a B response the command waited on was an error
    way_mask_t          disabled;
    way_mask_t          disabling;
    logic [SetBits-7:0] sampler_key;  // rotations since reset
  } maint_status_t;

  // ERROR EVENTS
  typedef enum logic [3:0] {
    ERR_NONE            = 4'd0,
    ERR_TAG_CE          = 4'd1,
    ERR_TAG_UE          = 4'd2,
    ERR_DATA_CE         = 4'd3,
    ERR_DATA_UE         = 4'd4,
    ERR_AXI_READ        = 4'd5,
    ERR_AXI_WRITE       = 4'd6,
    ERR_AXI_STRAY       = 4'd7,
    ERR_PRED_ECC        = 4'd8,
    ERR_MESH_OPCODE     = 4'd9,
    ERR_MESH_REQ_CREDIT = 4'd10,
    ERR_MESH_WDATA      = 4'd11,  // flit with no waiting write or no credit
    ERR_MESH_ID         = 4'd12,  // flit ID differs from its request
    ERR_MESH_RSP_CREDIT = 4'd13
  } err_kind_e;

  // status and interrupt-enable bit n is error kind n, bit 0 unused
  localparam int unsigned ErrKinds = 14;

  localparam int unsigned ErrIndexBits = (SetBits > PredIndexBits) ? SetBits : PredIndexBits;
  typedef logic [ErrIndexBits-1:0] err_index_t;

  // corrected tag words of one set or granules of one line
  localparam int unsigned CeCountBits = 5;
  typedef logic [CeCountBits-1:0] ce_count_t;

  typedef struct packed {
    logic                 valid;
    err_kind_e            kind;
    line_addr_t           addr;
    err_index_t           set;          // set index, or the predictor index of a predictor error
    way_t                 way;
    logic [TxnIdBits-1:0] id;           // AXI ID or transaction ID
    logic [7:0]           detail;       // see below
    logic                 dirty_loss;
    logic                 occ_suspect;
    ce_count_t            ce_count;     // words or granules corrected, any tag or data kind
    logic                 multiple;     // an uncorrectable event met a further error
  } err_event_t;

  // detail field by kind: ERR_DATA_UE the granule mask; ERR_AXI_* {channel, resp}
  // in bits 2:0 (channel 0 R, 1 B); ERR_MESH_OPCODE and ERR_MESH_REQ_CREDIT the
  // opcode in bits 2:0

  // error event sources
  localparam int unsigned ErrSrcIngress = 0;
  localparam int unsigned ErrSrcTagPipe = 1;
  localparam int unsigned ErrSrcData = 2;
  localparam int unsigned ErrSrcPredictor = 3;
  localparam int unsigned ErrSrcAxiRead = 4;
  localparam int unsigned ErrSrcAxiWrite = 5;
  localparam int unsigned ErrSrcRsp = 6;
  localparam int unsigned ErrSrcIngressReq = 7;
  localparam int unsigned ErrSources = 8;

  // SMALL BUNDLES BETWEEN UNITS
  typedef struct packed {
    logic       valid;
    wdb_index_t index;
  } wdb_ref_t;

  typedef struct packed {
    logic       valid;
    line_addr_t addr;
    set_t       set;
  } lookup_t;

  // A set and way operation finds the MSHR that reserves its way, not the line the way holds
  typedef struct packed {
    logic       valid;
    logic       by_way;
    way_t       way;
    line_addr_t addr;
    set_t       set;
  } mshr_lookup_req_t;

  // join check of the operation that enters P3 at the end of the cycle
  typedef struct packed {
    logic        valid;     // a mesh request whose P1 lookup found an MSHR
    logic        advance;   // the pipe moves, else P3 keeps its operation
    mshr_index_t index;
    line_addr_t  addr;
    logic        is_write;  // a bypass MSHR takes no writing target
  } mshr_check_t;

  // Each flag holds while both free counts exceed its floor. The floors are those of the P3
  // decision, with the maintenance keep of a mesh request and one entry left to a starved request.
  typedef struct packed {
    logic keep_reserve;  // above the keep plus one
    logic keep;          // above the keep
    logic reserve;       // above one
    logic any;           // above zero
  } wb_ready_t;

  typedef struct packed {
    wb_ready_t            ready;          // compares of the counts, registered with them
    logic [WbBits:0]      wb_free;        // free write-back entries
    logic [TrackerBits:0] tracker_free;   // free tracker entries
    wb_index_t            wb_index;       // lowest free write-back entry
    tracker_index_t       tracker_index;  // lowest free tracker entry
  } wbb_free_t;

  typedef struct packed {
    logic      valid;
    pred_row_t row;
  } pred_lookup_t;

  typedef struct packed {
    logic   valid;
    group_t group;
  } pred_flush_t;

  typedef struct packed {
    logic                 valid;
    err_kind_e            kind;
    line_addr_t           addr;
    err_index_t           set;
    way_t                 way;
    logic [TxnIdBits-1:0] id;
    logic [7:0]           detail;
    logic                 dirty_loss;
    logic                 occ_suspect;
    logic                 multiple;
    logic                 overflow;     // a further error arrived while the record was full
  } err_record_t;

  typedef struct packed {
    logic [ErrKinds-1:0] status;         // sticky, one bit per kind
    err_record_t         record;         // first error since the record was cleared
    logic [15:0]         tag_ce_count;
    logic [15:0]         data_ce_count;
  } err_status_t;

  typedef struct packed {
    logic [15:0] train;  // update pairs lost to a full training queue
    logic [15:0] access;  // sampled accesses lost to a full input queue
  } sampler_drops_t;

  typedef struct packed {
    logic [ErrKinds-1:0] status_clear;   // write-one-to-clear pulses
    logic                record_clear;
    logic                tag_ce_clear;   // a write to the counter clears it
    logic                data_ce_clear;
    logic [ErrKinds-1:0] irq_enable;
  } err_ctrl_t;

  // ADDRESS FUNCTIONS
  function automatic set_t line_set(line_addr_t addr);
    return addr[SetBits-1:0] ^ addr[2*SetBits-1:SetBits];
  endfunction

  function automatic tag_t line_tag(line_addr_t addr);
    return addr[LineAddrBits-1:SetBits];
  endfunction

  function automatic line_addr_t line_from_tag(tag_t tag, set_t set);
    return {tag, set ^ tag[SetBits-1:0]};
  endfunction

  // REPLACEMENT FUNCTIONS
  // Leader sets: region r = s[S-1:W], offset o = s[W-1:0] with W = S - 5,
  // x = (r ^ {p, 0})[W-2:0]. Offset {0, x} leads learned, {1, x} leads SRRIP.
  localparam int unsigned LeaderOffsetBits = SetBits - 5;

  function automatic logic [LeaderOffsetBits-2:0] leader_offset(set_t set, part_t part);
    logic [4:0] region;
    logic [4:0] mixed;
    region = set[SetBits-1:LeaderOffsetBits];
    mixed  = region ^ {part, 1'b0};
    return mixed[LeaderOffsetBits-2:0];
  endfunction

  function automatic logic is_learned_leader(set_t set, part_t part);
    return set[LeaderOffsetBits-1:0] == {1'b0, leader_offset(set, part)};
  endfunction

  function automatic logic is_srrip_leader(set_t set, part_t part);
    return set[LeaderOffsetBits-1:0] == {1'b1, leader_offset(set, part)};
  endfunction

  function automatic logic [PredFoldBits-1:0] pred_fold(signature_t signature, logic prefetch);
    return signature[7:0] ^ {prefetch, 3'b000, signature[11:8]};
  endfunction

  function automatic pred_index_t pred_index(group_t group, logic hit, signature_t signature,
                                             logic prefetch);
    return {group, hit, pred_fold(signature, prefetch)};
  endfunction

  function automatic etr_t reuse_to_etr(reuse_t reuse);
    return (reuse[6:3] > 4'd7) ? etr_t'(7) : etr_t'(reuse[6:3]);
  endfunction

  // Only a distance of 96 or more bypasses. A signature whose samples mix short and long reuse
  // trains to the middle, and its lines must still be able to come in.
  localparam reuse_t BypassMinReuse = reuse_t'(96);

  function automatic logic [3:0] reuse_to_bypass_value(reuse_t reuse);
    return (reuse >= BypassMinReuse) ? 4'd8 : 4'd0;
  endfunction

  function automatic logic is_sampled_set(set_t set, logic [SetBits-7:0] key);
    return set[SetBits-1:6] == (set[SetBits-7:0] ^ key);
  endfunction

  function automatic logic [SamplerTagBits-1:0] sampler_tag(tag_t tag);
    return tag[11:0] ^ tag[23:12];
  endfunction

endpackage
