// Data array test against a model of line contents, poison and injected bit errors.
module tb_sfl_data_array;

  import sfl_pkg::*;

  // TEST LENGTH AND RATES
  localparam longint unsigned Seed = 64'h5f1d_a7a0_0c0f_fee1;
  localparam int RandomCycles = 200000;
  localparam int HotCycles = 20000;
  localparam int PoolSets = 32;
  localparam int SpreadPools = 24;
  localparam int WdbSlots = 32;
  localparam int CodeBits = GranuleBits + GranuleCheckBits;
  localparam int ByteBits = 8;
  localparam int GranuleBytes = GranuleBits / ByteBits;
  localparam int HotWay = 5;
  localparam int HotSubBank = 5;
  localparam int DirectedRounds = 16;

  // Way banks are split into sub-banks of 256 sets by the high set bits.
  localparam int SubBankSets = (Sets < 256) ? Sets : 256;
  localparam int SubBanks = Sets / SubBankSets;
  localparam int GroupWays = Ways / WayGroups;
  localparam int TbSubBanks = 8;  // sub-banks the bank access below is written for
  localparam int MaxErrors = 20;

  localparam int KindRead = 0;
  localparam int KindPartial = 1;
  localparam int KindFull = 2;
  localparam int KindFullVictim = 3;
  localparam int KindEvict = 4;
  localparam int KindThrough = 5;
  localparam int KindScrub = 6;
  localparam int KindUnknown = 7;
  localparam int Kinds = 8;

  typedef logic [DataWordBits-1:0] data_word_t;
  typedef logic [Granules-1:0][CodeBits-1:0] flips_t;

  // DUT PORTS
  logic        clk;
  logic        rst_n;
  logic        pipe_stall;
  data_cmd_t   pipe_data_cmd_p3;
  logic        data_pipe_stall_req;
  wdb_ref_t    data_ingress_wdb_read_p4;
  wdb_data_t   ingress_wdb_rdata;
  wdb_ref_t    data_ingress_wdb_free_p5;
  logic        data_rsp_push_valid_p6;
  rsp_t        data_rsp_push_p6;
  wb_data_t    data_wbb_data_p6;
  fill_write_t mshr_data_fill;
  logic        data_mshr_fill_ready;
  err_event_t  data_err_event;

  sfl_data_array u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pipe_stall              (pipe_stall),
      .pipe_data_cmd_p3        (pipe_data_cmd_p3),
      .data_pipe_stall_req     (data_pipe_stall_req),
      .data_ingress_wdb_read_p4(data_ingress_wdb_read_p4),
      .ingress_wdb_rdata       (ingress_wdb_rdata),
      .data_ingress_wdb_free_p5(data_ingress_wdb_free_p5),
      .data_rsp_push_valid_p6  (data_rsp_push_valid_p6),
      .data_rsp_push_p6        (data_rsp_push_p6),
      .data_wbb_data_p6        (data_wbb_data_p6),
      .mshr_data_fill          (mshr_data_fill),
      .data_mshr_fill_ready    (data_mshr_fill_ready),
      .data_err_event          (data_err_event)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // RANDOM NUMBERS
  logic [63:0] rng_state;

  function automatic logic [63:0] rand64();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return int'(rand64() % 64'(limit));
  endfunction

  function automatic line_data_t rand_line();
    line_data_t line;
    for (int i = 0; i < LineBits / 64; i++) line[i*64+:64] = rand64();
    return line;
  endfunction

  // REFERENCE SECDED
  // Extended Hamming code: data bits at the codeword positions from 3 up
  // that are not powers of two, check bit b covers positions with bit b set,
  // top bit is the overall parity, poison inverts the seven Hamming bits.
  function automatic logic [GranuleCheckBits-1:0] ref_check(logic [GranuleBits-1:0] data,
                                                            logic poison);
    logic [GranuleCheckBits-2:0] hamming;
    int index;
    hamming = '0;
    index   = 0;
    for (int position = 3; index < GranuleBits; position++) begin
      if ((position & (position - 1)) != 0) begin
        for (int b = 0; b < GranuleCheckBits - 1; b++) begin
          if (((position >> b) & 1) != 0) hamming[b] = hamming[b] ^ data[index];
        end
        index++;
      end
    end
    return {^{data, hamming}, poison ? ~hamming : hamming};
  endfunction

  function automatic data_word_t ref_encode(line_data_t data, poison_t poison);
    data_word_t word;
    for (int g = 0; g < Granules; g++) begin
      word[g*CodeBits+:CodeBits] = {
        ref_check(data[g*GranuleBits+:GranuleBits], poison[g]), data[g*GranuleBits+:GranuleBits]
      };
    end
    return word;
  endfunction

  // BANK ACCESS FOR INJECTION AND CHECKS
  function automatic int sub_bank_of(set_t set);
    return int'(set) / SubBankSets;
  endfunction

  function automatic int bank_row(set_t set);
    return int'(set) % SubBankSets;
  endfunction

  function automatic logic same_bank(set_t set_a, int way_a, set_t set_b, int way_b);
    return way_a == way_b && sub_bank_of(set_a) == sub_bank_of(set_b);
  endfunction

  `define TB_BANK(w, b) u_dut.g_group[(w)/GroupWays].g_way[(w)%GroupWays].g_sub_bank[b].u_bank.g_flop.mem
  `define TB_READ(w, b) if (way == w && sub_bank == b) return `TB_BANK(w, b) [row];
  `define TB_FLIP(w, b) \
    if (way == w && sub_bank == b) `TB_BANK(w, b) [row] = `TB_BANK(w, b) [row] ^ mask;
  `define TB_READ_WAY(w) \
    `TB_READ(w, 0) `TB_READ(w, 1) `TB_READ(w, 2) `TB_READ(w, 3) \
    `TB_READ(w, 4) `TB_READ(w, 5) `TB_READ(w, 6) `TB_READ(w, 7)
  `define TB_FLIP_WAY(w) \
    `TB_FLIP(w, 0) `TB_FLIP(w, 1) `TB_FLIP(w, 2) `TB_FLIP(w, 3) \
    `TB_FLIP(w, 4) `TB_FLIP(w, 5) `TB_FLIP(w, 6) `TB_FLIP(w, 7)

  function automatic data_word_t bank_word(int way, set_t set);
    int sub_bank;
    int row;
    sub_bank = sub_bank_of(set);
    row = bank_row(set);
    `TB_READ_WAY(0)
    `TB_READ_WAY(1)
    `TB_READ_WAY(2)
    `TB_READ_WAY(3)
    `TB_READ_WAY(4)
    `TB_READ_WAY(5)
    `TB_READ_WAY(6)
    `TB_READ_WAY(7)
    `TB_READ_WAY(8)
    `TB_READ_WAY(9)
    `TB_READ_WAY(10)
    `TB_READ_WAY(11)
    `TB_READ_WAY(12)
    `TB_READ_WAY(13)
    `TB_READ_WAY(14)
    `TB_READ_WAY(15)
    return '0;
  endfunction

  task automatic bank_flip(int way, set_t set, data_word_t mask);
    int sub_bank;
    int row;
    sub_bank = sub_bank_of(set);
    row = bank_row(set);
    `TB_FLIP_WAY(0)
    `TB_FLIP_WAY(1)
    `TB_FLIP_WAY(2)
    `TB_FLIP_WAY(3)
    `TB_FLIP_WAY(4)
    `TB_FLIP_WAY(5)
    `TB_FLIP_WAY(6)
    `TB_FLIP_WAY(7)
    `TB_FLIP_WAY(8)
    `TB_FLIP_WAY(9)
    `TB_FLIP_WAY(10)
    `TB_FLIP_WAY(11)
    `TB_FLIP_WAY(12)
    `TB_FLIP_WAY(13)
    `TB_FLIP_WAY(14)
    `TB_FLIP_WAY(15)
  endtask

  `undef TB_READ_WAY
  `undef TB_FLIP_WAY
  `undef TB_READ
  `undef TB_FLIP
  `undef TB_BANK

  // MODEL OF THE ARRAY
  typedef struct packed {
    logic       known;
    line_data_t data;
    poison_t    poison;
    flips_t     flips;   // injected bit flips, per granule codeword
  } model_line_t;

  model_line_t model   [PoolSets]                               [Ways];
  set_t        pool_set[PoolSets];
  int          hot_pool[       $];  // pools in the hot sub-bank

  // what a read of the line gives, from the model and its flips
  typedef struct packed {
    line_data_t data;
    poison_t    poison;
    poison_t    corrected;
    poison_t    uncorrectable;  // double error, not the poison encoding
  } line_read_t;

  function automatic line_read_t model_read(model_line_t line);
    line_read_t result;
    result.data = line.data;
    result.poison = line.poison;
    result.corrected = '0;
    result.uncorrectable = '0;
    for (int g = 0; g < Granules; g++) begin
      case ($countones(
          line.flips[g]
      ))
        0: ;
        1: result.corrected[g] = 1'b1;
        default: begin
          result.uncorrectable[g] = 1'b1;
          result.poison[g] = 1'b1;
          result.data[g*GranuleBits+:GranuleBits] = line.data[g*GranuleBits+:GranuleBits] ^
                                                    line.flips[g][GranuleBits-1:0];
        end
      endcase
    end
    return result;
  endfunction

  // WRITE-DATA BUFFER MODEL
  wdb_data_t  wdb_mem          [WdbSlots];
  logic       wdb_busy         [WdbSlots];
  logic       wdb_read_pending;
  wdb_index_t wdb_read_index;

  // PIPELINE MODEL, FROM THE STAGE RULES
  typedef struct packed {
    logic       valid;
    data_cmd_t  cmd;
    logic [7:0] pool;
    logic       write;         // bank write in P7
    logic       rsp_valid;
    rsp_t       rsp;
    logic       wb_valid;
    wb_data_t   wb;
    logic       err_valid;
    err_kind_e  err_kind;
    logic [7:0] err_detail;
    int         err_ce_count;
    logic       err_multiple;
  } track_t;

  track_t      track_p4;
  track_t      track_p5;
  track_t      track_p6;
  track_t      track_p7;
  track_t      track_held;  // P7 write held behind a P4 read of its bank

  // FILL MODEL
  fill_write_t fill;
  int          fill_pool;
  int          fill_wait;
  logic        fill_starve;

  // COUNTS
  int          errors;
  int          count_cmd                                        [Kinds];
  int          count_ce;
  int          count_ue;
  int          count_ue_multiple;
  int          count_rewrite;
  int          count_conflict;
  int          count_starve;
  int          count_fill;
  int          count_inject;
  int          count_stored;
  int          count_other_sub_bank;
  int          count_directed;
  logic        hot_mode;

  // DIRECTED COMMAND AND EXPECTATIONS
  int          force_kind;
  int          force_pool;
  int          force_way;
  int          directed_stall;  // expected stall request in the next cycle, or -1
  int          directed_held;  // the same, in the cycle it is checked
  int          directed_ready;  // expected fill ready, or -1

  task automatic check(logic ok, string message);
    if (!ok) begin
      errors++;
      if (errors <= MaxErrors) $display("ERROR %0t: %s", $time, message);
    end
  endtask

  function automatic logic set_busy(int pool);
    return (track_p4.valid && int'(track_p4.pool) == pool) ||
           (track_p5.valid && int'(track_p5.pool) == pool) ||
           (track_p6.valid && int'(track_p6.pool) == pool) ||
           (track_p7.valid && int'(track_p7.pool) == pool) ||
           (track_held.valid && int'(track_held.pool) == pool) ||
           (fill.valid && fill_pool == pool);
  endfunction

  function automatic int free_wdb_slot();
    int start;
    start = rand_below(WdbSlots);
    for (int i = 0; i < WdbSlots; i++) begin
      if (!wdb_busy[(start+i)%WdbSlots]) return (start + i) % WdbSlots;
    end
    return -1;
  endfunction

  function automatic byte_en_t rand_byte_en();
    byte_en_t byte_en;
    for (int g = 0; g < Granules; g++) begin
      case (rand_below(
          3
      ))
        0: byte_en[g*GranuleBytes+:GranuleBytes] = '0;
        1: byte_en[g*GranuleBytes+:GranuleBytes] = '1;
        default: byte_en[g*GranuleBytes+:GranuleBytes] = GranuleBytes'(rand64());
      endcase
    end
    return byte_en;
  endfunction

  function automatic int pick_pool();
    if (hot_mode) return hot_pool[rand_below(hot_pool.size())];
    return rand_below(PoolSets);
  endfunction

  // COMMAND ISSUE AT P3
  // Builds one command and its expected results and applies it to the model.
  function automatic track_t issue(int kind, int pool, int way, int slot);
    track_t     track;
    line_read_t line;
    wdb_data_t  wdb;
    logic       in_place;
    poison_t    used;

    track = '0;
    track.valid = 1'b1;
    track.pool = 8'(pool);
    track.cmd.valid = 1'b1;
    track.cmd.set = pool_set[pool];
    track.cmd.way = way_t'(way);
    track.cmd.wb_index = wb_index_t'(rand64());
    track.cmd.rsp.txn_id = txn_id_t'(rand64());
    track.cmd.rsp.opcode = RSP_COMPLETION;
    track.cmd.rsp.status = STATUS_OK;

    if (slot >= 0) begin
      wdb.data = rand_line();
      wdb.byte_en = (kind == KindPartial || (kind == KindThrough && rand64() % 2 == 0)) ?
          rand_byte_en() : '1;
      wdb.poison = (rand_below(4) == 0) ? poison_t'(rand64()) : '0;
      wdb_mem[slot] = wdb;
      wdb_busy[slot] = 1'b1;
      track.cmd.use_wdb = 1'b1;
      track.cmd.free_wdb = 1'b1;
      track.cmd.wdb_index = wdb_index_t'(slot);
    end else begin
      wdb = '0;
    end

    case (kind)
      KindRead: begin
        track.cmd.read_line = 1'b1;
        track.cmd.respond = 1'b1;
        track.cmd.rsp.opcode = RSP_READ_DATA;
      end
      KindPartial: begin
        track.cmd.read_line = 1'b1;
        track.cmd.merge = 1'b1;
        track.cmd.write_line = 1'b1;
        track.cmd.respond = 1'b1;
      end
      KindFull: begin
        track.cmd.write_line = 1'b1;
        track.cmd.respond = 1'b1;
      end
      KindFullVictim: begin
        track.cmd.read_line = 1'b1;
        track.cmd.to_writeback = 1'b1;
        track.cmd.write_line = 1'b1;
        track.cmd.respond = 1'b1;
      end
      KindEvict: begin
        track.cmd.read_line = 1'b1;
        track.cmd.to_writeback = 1'b1;
      end
      KindThrough: begin
        track.cmd.to_writeback = 1'b1;
        track.cmd.write_through = 1'b1;
        track.cmd.respond = 1'b1;
      end
      KindScrub: begin
        track.cmd.read_line = 1'b1;
        track.cmd.scrub = 1'b1;
      end
      default: begin
        track.cmd.respond = 1'b1;
        track.cmd.rsp.status = STATUS_ERROR;
      end
    endcase

    // READ
    line = model_read(model[pool][way]);
    if (!track.cmd.read_line) line = '0;

    // RESPONSE
    track.rsp_valid  = track.cmd.respond;
    track.rsp.header = track.cmd.rsp;
    if (kind == KindRead) begin
      track.rsp.data   = line.data;
      track.rsp.poison = line.poison;
    end

    // WRITE-BACK DATA
    track.wb_valid = track.cmd.to_writeback;
    track.wb.valid = track.cmd.to_writeback;
    track.wb.wb_index = track.cmd.wb_index;
    if (kind == KindThrough) begin
      for (int g = 0; g < Granules; g++) used[g] = |wdb.byte_en[g*GranuleBytes+:GranuleBytes];
      track.wb.data = wdb.data;
      track.wb.byte_en = wdb.byte_en;
      track.wb.poison = wdb.poison & used;
    end else begin
      track.wb.data = line.data;
      track.wb.byte_en = '1;
      track.wb.poison = line.poison;
    end

    // ERROR EVENT
    track.err_ce_count = $countones(line.corrected);
    if (line.uncorrectable != '0) begin
      track.err_valid    = 1'b1;
      track.err_kind     = ERR_DATA_UE;
      track.err_detail   = 8'(line.uncorrectable);
      track.err_multiple = $countones(line.uncorrectable) > 1 || line.corrected != '0;
    end else if (line.corrected != '0) begin
      track.err_valid  = 1'b1;
      track.err_kind   = ERR_DATA_CE;
      track.err_detail = 8'(line.corrected);
    end

    // LINE UPDATE
    in_place = track.cmd.read_line && (track.cmd.scrub ||
                                       (!track.cmd.write_line && !track.cmd.to_writeback));
    if (kind == KindPartial) begin
      for (int b = 0; b < LineBytes; b++) begin
        if (wdb.byte_en[b]) line.data[b*ByteBits+:ByteBits] = wdb.data[b*ByteBits+:ByteBits];
      end
      for (int g = 0; g < Granules; g++) begin
        logic [GranuleBytes-1:0] granule_en;
        granule_en = wdb.byte_en[g*GranuleBytes+:GranuleBytes];
        if (&granule_en) line.poison[g] = wdb.poison[g];
        else if (|granule_en) line.poison[g] = line.poison[g] | wdb.poison[g];
      end
      track.write = 1'b1;
    end else if (kind == KindFull || kind == KindFullVictim) begin
      line.data   = wdb.data;
      line.poison = wdb.poison;
      track.write = 1'b1;
    end else if (in_place && (line.corrected != '0 || line.uncorrectable != '0)) begin
      track.write = 1'b1;
    end

    if (track.write) begin
      model[pool][way].known  = 1'b1;
      model[pool][way].data   = line.data;
      model[pool][way].poison = line.poison;
      model[pool][way].flips  = '0;
    end
    return track;
  endfunction

  // ERROR INJECTION
  task automatic inject();
    int pool;
    int way;
    int granule;
    int first;
    int second;
    data_word_t mask;
    pool = rand_below(PoolSets);
    way = rand_below(Ways);
    granule = rand_below(Granules);
    if (set_busy(pool) || !model[pool][way].known) return;
    if (model[pool][way].poison[granule] || model[pool][way].flips[granule] != '0) return;
    first = rand_below(CodeBits);
    second = rand_below(CodeBits);
    mask = '0;
    mask[granule*CodeBits+first] = 1'b1;
    model[pool][way].flips[granule][first] = 1'b1;
    if (rand_below(3) == 0 && second != first) begin
      mask[granule*CodeBits+second] = 1'b1;
      model[pool][way].flips[granule][second] = 1'b1;
    end
    bank_flip(way, pool_set[pool], mask);
    count_inject++;
  endtask

  // STORED LINE CHECK
  task automatic check_stored(int pool, int way);
    data_word_t  expected;
    model_line_t line;
    line = model[pool][way];
    if (!line.known || set_busy(pool)) return;
    expected = ref_encode(line.data, line.poison) ^ data_word_t'(line.flips);
    check(bank_word(way, pool_set[pool]) == expected, $sformatf(
          "stored line set %0h way %0d differs", pool_set[pool], way));
    count_stored++;
  endtask

  // BANK ACCESS SERVICE
  // The bank access functions are called from this one process only. Verilator inlines them
  // into every call site of the tasks that use them, and a copy per call of cycle took GCC
  // minutes to compile.
  int   service_op;  // 1 check a stored line, 2 inject an error
  int   service_pool;
  int   service_way;
  event service_go;
  event service_done;

  initial begin
    forever begin
      @(service_go);
      if (service_op == 1) check_stored(service_pool, service_way);
      else inject();
      ->service_done;
    end
  end

  task automatic bank_service(int op, int pool, int way);
    service_op   = op;
    service_pool = pool;
    service_way  = way;
    ->service_go;
    @(service_done);
  endtask

  // ONE CYCLE
  task automatic cycle(int command_rate, int fill_rate, int inject_rate, int stall_rate,
                       logic check_one);
    logic   expect_stall_req;
    logic   expect_ready;
    logic   expect_wdb_read;
    logic   ingress_stall;
    track_t next_p4;
    int     kind;
    int     pool;
    int     way;
    int     slot;

    @(posedge clk);
    #1;

    // every write of the last cycle has landed
    if (check_one) bank_service(1, rand_below(PoolSets), rand_below(Ways));
    if (rand_below(100) < inject_rate) bank_service(2, 0, 0);

    // INPUTS
    ingress_wdb_rdata = wdb_read_pending ? wdb_mem[wdb_read_index] : '{
        data: rand_line(),
        byte_en: byte_en_t'(rand64()),
        poison: poison_t'(rand64())
    };

    expect_stall_req = fill_starve || track_held.valid;
    check(data_pipe_stall_req == expect_stall_req, $sformatf(
          "stall request %0b, expected %0b", data_pipe_stall_req, expect_stall_req));
    if (track_held.valid) count_conflict++;
    if (directed_held >= 0) begin
      check(data_pipe_stall_req == directed_held[0], $sformatf(
            "cycle after the directed pair: stall request %0b, expected %0b",
            data_pipe_stall_req,
            directed_held[0]
            ));
      directed_held = -1;
    end
    if (fill_starve) count_starve++;
    if (track_p4.valid && track_p4.cmd.read_line && track_p7.write &&
        track_p4.cmd.way == track_p7.cmd.way &&
        sub_bank_of(
            track_p4.cmd.set
        ) != sub_bank_of(
            track_p7.cmd.set
        )) begin
      count_other_sub_bank++;
    end

    // directed pair: P4 read and P7 write of one way
    if (directed_stall >= 0) begin
      check(
          track_p4.valid && track_p4.cmd.read_line && track_p7.valid && track_p7.write &&
                track_p4.cmd.way == track_p7.cmd.way && !fill_starve,
          "directed pair is not a P4 read and a P7 write of one way");
      check(!data_pipe_stall_req, "directed pair met a stall request");
      count_directed++;
      directed_held  = directed_stall;
      directed_stall = -1;
    end

    ingress_stall = rand_below(100) < stall_rate;
    pipe_stall = data_pipe_stall_req || ingress_stall;

    next_p4 = '0;
    pipe_data_cmd_p3 = '0;
    if (force_kind >= 0) begin
      check(!pipe_stall && !set_busy(force_pool), "directed command could not be issued");
      slot = (force_kind == KindPartial) ? free_wdb_slot() : -1;
      next_p4 = issue(force_kind, force_pool, force_way, slot);
      pipe_data_cmd_p3 = next_p4.cmd;
      count_cmd[force_kind]++;
      force_kind = -1;
    end else if (!pipe_stall && rand_below(100) < command_rate) begin
      kind = hot_mode ? ((rand_below(2) == 0) ? KindPartial : KindRead) : rand_below(Kinds);
      pool = pick_pool();
      way  = (hot_mode || rand_below(4) == 0) ? HotWay : rand_below(Ways);
      slot = -1;
      if (kind inside {KindPartial, KindFull, KindFullVictim, KindThrough}) slot = free_wdb_slot();
      if (!set_busy(
              pool
          ) && (slot >= 0 || !(kind inside {KindPartial, KindFull, KindFullVictim, KindThrough})) &&
              (model[pool][way].known || kind inside {KindFull, KindThrough, KindUnknown})) begin
        next_p4 = issue(kind, pool, way, slot);
        pipe_data_cmd_p3 = next_p4.cmd;
        count_cmd[kind]++;
      end
    end

    if (!fill.valid && rand_below(100) < fill_rate) begin
      pool = pick_pool();
      if (!set_busy(pool) && !(next_p4.valid && int'(next_p4.pool) == pool)) begin
        fill.valid = 1'b1;
        fill.set = pool_set[pool];
        fill.way = (hot_mode || rand_below(3) == 0) ? way_t'(HotWay) : way_t'(rand64());
        fill.data = rand_line();
        fill.poison = (rand_below(4) == 0) ? poison_t'(rand64()) : '0;
        fill_pool = pool;
      end
    end
    mshr_data_fill = fill;

    #2;

    // WRITE-DATA BUFFER READ
    expect_wdb_read = track_p4.valid && track_p4.cmd.use_wdb;
    check(data_ingress_wdb_read_p4.valid == expect_wdb_read, "write-data buffer read valid");
    if (expect_wdb_read) begin
      check(data_ingress_wdb_read_p4.index == track_p4.cmd.wdb_index,
            "write-data buffer read index");
    end
    wdb_read_pending = data_ingress_wdb_read_p4.valid;
    wdb_read_index   = data_ingress_wdb_read_p4.index;

    // P5 OUTPUTS
    check(data_ingress_wdb_free_p5.valid == (track_p5.valid && track_p5.cmd.free_wdb),
          "write-data buffer free valid");
    if (track_p5.valid && track_p5.cmd.free_wdb) begin
      check(data_ingress_wdb_free_p5.index == track_p5.cmd.wdb_index, "write-data buffer free");
      wdb_busy[track_p5.cmd.wdb_index] = 1'b0;
    end

    // WRITE-BACK DATA, REGISTERED AFTER P5
    check(data_wbb_data_p6.valid == (track_p6.valid && track_p6.wb_valid), "write-back valid");
    if (track_p6.valid && track_p6.wb_valid) begin
      check(data_wbb_data_p6 == track_p6.wb, $sformatf(
            "write-back data set %0h way %0d", track_p6.cmd.set, track_p6.cmd.way));
    end

    // RESPONSE, REGISTERED AFTER P5
    check(data_rsp_push_valid_p6 == (track_p6.valid && track_p6.rsp_valid), "response push valid");
    if (track_p6.valid && track_p6.rsp_valid) begin
      check(data_rsp_push_p6 == track_p6.rsp, $sformatf(
            "response set %0h way %0d: poison %0h, expected %0h, header %0h/%0h",
            track_p6.cmd.set,
            track_p6.cmd.way,
            data_rsp_push_p6.poison,
            track_p6.rsp.poison,
            data_rsp_push_p6.header,
            track_p6.rsp.header
            ));
    end

    // ERROR EVENT, REGISTERED AFTER P5
    check(data_err_event.valid == (track_p6.valid && track_p6.err_valid), "error event valid");
    if (track_p6.valid && track_p6.err_valid) begin
      check(
          data_err_event.kind == track_p6.err_kind && data_err_event.detail ==
                track_p6.err_detail && data_err_event.set == track_p6.cmd.set &&
                data_err_event.way == track_p6.cmd.way,
          $sformatf(
          "error event kind %0d detail %0h, expected %0d %0h",
          data_err_event.kind,
          data_err_event.detail,
          track_p6.err_kind,
          track_p6.err_detail
          ));
      check(
          int'(data_err_event.ce_count) == track_p6.err_ce_count &&
                data_err_event.multiple == track_p6.err_multiple,
          $sformatf(
          "error event counts %0d corrected, multiple %0d, expected %0d %0d",
          data_err_event.ce_count,
          data_err_event.multiple,
          track_p6.err_ce_count,
          track_p6.err_multiple
          ));
      if (track_p6.err_kind == ERR_DATA_UE) count_ue++;
      else count_ce++;
      if (track_p6.err_multiple) count_ue_multiple++;
    end
    if (track_p7.valid && track_p7.write && !track_p7.cmd.write_line) count_rewrite++;

    // FILL PORT
    expect_ready = fill.valid &&
        !(track_p4.valid && track_p4.cmd.read_line && !fill_starve &&
          same_bank(track_p4.cmd.set, int'(track_p4.cmd.way), fill.set, int'(fill.way))) &&
        !(track_p7.valid && track_p7.write &&
          same_bank(track_p7.cmd.set, int'(track_p7.cmd.way), fill.set, int'(fill.way))) &&
        !(track_held.valid &&
          same_bank(track_held.cmd.set, int'(track_held.cmd.way), fill.set, int'(fill.way)));
    check(data_mshr_fill_ready == expect_ready, $sformatf(
          "fill ready %0b, expected %0b", data_mshr_fill_ready, expect_ready));
    if (directed_ready >= 0) begin
      check(data_mshr_fill_ready == directed_ready[0], $sformatf(
            "directed fill to sub-bank %0d: ready %0b, expected %0b",
            sub_bank_of(
                fill.set
            ),
            data_mshr_fill_ready,
            directed_ready[0]
            ));
      directed_ready = -1;
    end
    if (fill.valid && expect_ready) begin
      model[fill_pool][fill.way].known = 1'b1;
      model[fill_pool][fill.way].data = fill.data;
      model[fill_pool][fill.way].poison = fill.poison;
      model[fill_pool][fill.way].flips = '0;
      fill = '0;
      fill_wait = 0;
      fill_starve = 1'b0;
      count_fill++;
    end else if (fill.valid) begin
      if (!fill_starve) begin
        fill_wait++;
        if (fill_wait == StarveCycles) begin
          fill_starve = 1'b1;
          fill_wait   = 0;
        end
      end
    end

    // ADVANCE
    // A P7 write waits a cycle for a P4 read of its bank, or for a held write of its bank.
    if (track_p7.valid && track_p7.write &&
        ((track_p4.valid && track_p4.cmd.read_line && !pipe_stall &&
          same_bank(track_p4.cmd.set, int'(track_p4.cmd.way), track_p7.cmd.set,
                    int'(track_p7.cmd.way))) ||
         (track_held.valid && same_bank(track_held.cmd.set, int'(track_held.cmd.way),
                                        track_p7.cmd.set, int'(track_p7.cmd.way))))) begin
      track_held = track_p7;
    end else begin
      track_held = '0;
    end
    track_p7 = track_p6;
    track_p6 = track_p5;
    track_p5 = pipe_stall ? '0 : track_p4;
    if (!pipe_stall) track_p4 = next_p4;
  endtask

  // DIRECTED SUB-BANK PAIRS
  // A partial write reaches P7 as a read of the same way reaches P4, and a
  // fill to that way waits in a third sub-bank. Only the same sub-bank stalls.
  task automatic directed_pair(logic same_sub_bank);
    int write_pool;
    int read_pool;
    int other_pool;

    write_pool = hot_pool[rand_below(hot_pool.size())];
    do begin
      read_pool = rand_below(PoolSets);
    end while (read_pool == write_pool || (sub_bank_of(
        pool_set[read_pool]
    ) == HotSubBank) != same_sub_bank);
    do begin
      other_pool = rand_below(PoolSets);
    end while (sub_bank_of(
        pool_set[other_pool]
    ) == HotSubBank || sub_bank_of(
        pool_set[other_pool]
    ) == sub_bank_of(
        pool_set[read_pool]
    ));

    while (track_p4.valid || track_p5.valid || track_p6.valid || track_p7.valid ||
           track_held.valid || fill.valid) begin
      cycle(0, 0, 0, 0, 1'b0);
    end

    force_kind = KindPartial;
    force_pool = write_pool;
    force_way  = HotWay;
    cycle(0, 0, 0, 0, 1'b0);
    cycle(0, 0, 0, 0, 1'b0);
    cycle(0, 0, 0, 0, 1'b0);
    force_kind = KindRead;
    force_pool = read_pool;
    cycle(0, 0, 0, 0, 1'b0);

    fill.valid = 1'b1;
    fill.set = pool_set[other_pool];
    fill.way = way_t'(HotWay);
    fill.data = rand_line();
    fill.poison = '0;
    fill_pool = other_pool;
    directed_stall = int'(same_sub_bank);
    directed_ready = 1;
    cycle(0, 0, 0, 0, 1'b0);
    cycle(0, 0, 0, 0, 1'b0);
    check(directed_stall < 0 && directed_held < 0 && directed_ready < 0,
          "directed pair was not checked");
  endtask

  // MAIN
  initial begin
    rng_state = Seed;
    errors = 0;
    count_ce = 0;
    count_ue = 0;
    count_ue_multiple = 0;
    count_rewrite = 0;
    count_conflict = 0;
    count_starve = 0;
    count_fill = 0;
    count_inject = 0;
    count_stored = 0;
    count_other_sub_bank = 0;
    count_directed = 0;
    hot_mode = 1'b0;
    force_kind = -1;
    force_pool = 0;
    force_way = 0;
    directed_stall = -1;
    directed_held = -1;
    directed_ready = -1;
    if (SubBanks != TbSubBanks) $fatal(1, "bank access is written for %0d sub-banks", TbSubBanks);
    for (int k = 0; k < Kinds; k++) count_cmd[k] = 0;
    for (int i = 0; i < WdbSlots; i++) wdb_busy[i] = 1'b0;
    for (int p = 0; p < PoolSets; p++) begin
      if (p >= SpreadPools)
        pool_set[p] = set_t'(HotSubBank * SubBankSets + (p - SpreadPools) * 29 + 5);
      else pool_set[p] = (p == 0) ? '0 : (p == 1) ? set_t'(Sets - 1) : set_t'(p * 83 + 7);
      if (sub_bank_of(pool_set[p]) == HotSubBank) hot_pool.push_back(p);
      for (int w = 0; w < Ways; w++) model[p][w] = '0;
    end
    track_p4 = '0;
    track_p5 = '0;
    track_p6 = '0;
    track_p7 = '0;
    track_held = '0;
    fill = '0;
    fill_pool = 0;
    fill_wait = 0;
    fill_starve = 1'b0;
    wdb_read_pending = 1'b0;
    wdb_read_index = '0;
    pipe_stall = 1'b0;
    pipe_data_cmd_p3 = '0;
    mshr_data_fill = '0;
    ingress_wdb_rdata = '0;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // INSTALL EVERY POOL LINE THROUGH THE FILL PORT
    for (int p = 0; p < PoolSets; p++) begin
      for (int w = 0; w < Ways; w++) begin
        while (fill.valid) cycle(0, 0, 0, 0, 1'b0);
        fill.valid = 1'b1;
        fill.set = pool_set[p];
        fill.way = way_t'(w);
        fill.data = rand_line();
        fill.poison = (rand_below(8) == 0) ? poison_t'(rand64()) : '0;
        fill_pool = p;
      end
    end
    while (fill.valid) cycle(0, 0, 0, 0, 1'b0);
    @(posedge clk);
    #1;
    for (int p = 0; p < PoolSets; p++) for (int w = 0; w < Ways; w++) bank_service(1, p, w);

    // RANDOM TRAFFIC WITH ERRORS
    for (int c = 0; c < RandomCycles; c++) begin
      cycle(80, 20, 10, 10, c % 16 == 0);
    end

    // DIRECTED PAIRS IN ONE WAY
    for (int r = 0; r < DirectedRounds; r++) directed_pair(r[0]);

    // ONE HOT SUB-BANK: STARVED FILLS
    hot_mode = 1'b1;
    for (int c = 0; c < HotCycles; c++) cycle(95, 60, 2, 3, 1'b0);
    hot_mode = 1'b0;

    // DRAIN AND CHECK EVERY LINE
    for (int c = 0; c < 40; c++) cycle(0, 0, 0, 0, 1'b0);
    @(posedge clk);
    #1;
    for (int p = 0; p < PoolSets; p++) for (int w = 0; w < Ways; w++) bank_service(1, p, w);

    check(count_ce > 0 && count_ue > 0 && count_rewrite > 0, "errors were not exercised");
    check(count_ue_multiple > 0, "no line met an uncorrectable granule beside another error");
    check(count_conflict > 0 && count_starve > 0, "stalls were not exercised");
    check(count_other_sub_bank > 0, "reads beside writes in other sub-banks were not exercised");
    check(count_directed == DirectedRounds, "directed pairs were not all checked");
    for (int k = 0; k < Kinds; k++) check(count_cmd[k] > 0, $sformatf("kind %0d not issued", k));

    $display("commands read %0d partial %0d full %0d victim %0d evict %0d through %0d",
             count_cmd[KindRead], count_cmd[KindPartial], count_cmd[KindFull],
             count_cmd[KindFullVictim], count_cmd[KindEvict], count_cmd[KindThrough]);
    $display("scrub %0d unknown %0d fills %0d injected %0d ce %0d ue %0d multiple %0d rewrites %0d",
             count_cmd[KindScrub], count_cmd[KindUnknown], count_fill, count_inject, count_ce,
             count_ue, count_ue_multiple, count_rewrite);
    $display("conflict stalls %0d starvation stalls %0d stored lines checked %0d", count_conflict,
             count_starve, count_stored);
    $display("reads beside writes of other sub-banks %0d directed pairs %0d", count_other_sub_bank,
             count_directed);
    if (errors == 0) begin
      $display("PASS tb_sfl_data_array");
      $finish;
    end else begin
      $display("FAIL tb_sfl_data_array: %0d errors", errors);
      $fatal(1, "tb_sfl_data_array failed");
    end
  end

  initial begin
    #50_000_000;
    $display("FAIL tb_sfl_data_array: timeout");
    $fatal(1, "timeout");
  end

endmodule
