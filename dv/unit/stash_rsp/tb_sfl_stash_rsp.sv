// Stash and response unit test: queue order, slot and credit conservation, round robin.
module tb_sfl_stash_rsp;

  import sfl_pkg::*;

  // TEST LENGTH AND RATES
  localparam longint unsigned Seed = 64'h0bad_5eed_2468_ace1;
  localparam int RandomCycles = 60000;
  localparam int DrainLimit = 2000;
  localparam int CreditLimit = 255;
  localparam int FillCredits = FillRspEntries;
  localparam int FairnessMargin = 5;  // cycles a waiting entry may see the other queue send twice
  localparam int MaxErrors = 20;
  localparam int PortDepth = 2;  // responses popped and not yet on the port

  // DUT PORTS
  logic                        clk;
  logic                        rst_n;
  cfg_t                        cfg;
  logic                        pipe_stall;
  logic       [OpcodeBits-1:0] pipe_rsp_opcode_p0;
  part_t                       pipe_rsp_partition_p0;
  part_t                       rsp_pipe_partition_p1;
  logic                        pipe_rsp_slot_reserve_p0;
  logic                        pipe_rsp_slot_release_p3;
  logic                        rsp_pipe_slot_available;
  logic                        rsp_hit_slot_freed;
  logic                        data_rsp_push_valid_p6;
  rsp_t                        data_rsp_push_p6;
  logic                        mshr_rsp_fill_push_valid;
  rsp_t                        mshr_rsp_fill_push;
  logic                        rsp_mshr_fill_freed;
  logic                        slice_rsp_valid;
  logic                        slice_rsp_opcode;
  logic       [ TxnIdBits-1:0] slice_rsp_txn_id;
  logic       [  LineBits-1:0] slice_rsp_data;
  logic       [  Granules-1:0] slice_rsp_poison;
  logic                        slice_rsp_status;
  logic                        mesh_rsp_credit;
  err_event_t                  rsp_err_event;

  sfl_stash_rsp u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .pipe_stall              (pipe_stall),
      .pipe_rsp_opcode_p0      (pipe_rsp_opcode_p0),
      .pipe_rsp_partition_p0   (pipe_rsp_partition_p0),
      .rsp_pipe_partition_p1   (rsp_pipe_partition_p1),
      .pipe_rsp_slot_reserve_p0(pipe_rsp_slot_reserve_p0),
      .pipe_rsp_slot_release_p3(pipe_rsp_slot_release_p3),
      .rsp_pipe_slot_available (rsp_pipe_slot_available),
      .rsp_hit_slot_freed      (rsp_hit_slot_freed),
      .data_rsp_push_valid_p6  (data_rsp_push_valid_p6),
      .data_rsp_push_p6        (data_rsp_push_p6),
      .mshr_rsp_fill_push_valid(mshr_rsp_fill_push_valid),
      .mshr_rsp_fill_push      (mshr_rsp_fill_push),
      .rsp_mshr_fill_freed     (rsp_mshr_fill_freed),
      .slice_rsp_valid         (slice_rsp_valid),
      .slice_rsp_opcode        (slice_rsp_opcode),
      .slice_rsp_txn_id        (slice_rsp_txn_id),
      .slice_rsp_data          (slice_rsp_data),
      .slice_rsp_poison        (slice_rsp_poison),
      .slice_rsp_status        (slice_rsp_status),
      .mesh_rsp_credit         (mesh_rsp_credit),
      .rsp_err_event           (rsp_err_event)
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

  function automatic rsp_t rand_rsp();
    rsp_t rsp;
    rsp.header.opcode = rsp_opcode_e'(rand64());
    rsp.header.txn_id = txn_id_t'(rand64());
    rsp.header.status = rsp_status_e'(rand64());
    for (int i = 0; i < LineBits / 64; i++) rsp.data[i*64+:64] = rand64();
    rsp.poison = poison_t'(rand64());
    return rsp;
  endfunction

  // MODEL
  typedef struct {
    rsp_t rsp;
    int   pushed;  // cycle of the push
  } entry_t;

  entry_t hit_expected                                                     [$];
  entry_t fill_expected                                                    [$];
  int     reserved;  // reserved at P0, not yet released or pushed
  int     fill_credit;  // fill engine view of free fill-queue entries
  int     credit;  // unspent response credits
  int     drops;  // grants beyond the limit
  int     drop_events;
  int     hit_sent;
  int     fill_sent;
  int     hit_freed_alone;  // freed pulses that follow no release
  logic   release_last;  // release one cycle back
  logic   release_last2;  // release two cycles back
  logic   release_last3;  // release three cycles back
  logic   freed_last;  // freed pulse one cycle back
  int     fill_freed;
  int     last_queue;  // 0 hit, 1 fill, -1 none
  int     cycle_count;
  int     errors;
  int     count_both_waiting;
  logic   [OpcodeBits-1:0] opcode_p1;  // the request loaded at the last edge without a stall
  part_t  partition_p1;
  int     stash_overrides;
  int     next_cycle_sends[2];  // responses popped in the cycle after their push

  task automatic check(logic ok, string message);
    if (!ok) begin
      errors++;
      if (errors <= MaxErrors) $display("ERROR %0t: %s", $time, message);
    end
  endtask

  // ONE CYCLE
  task automatic cycle(int reserve_rate, int hit_rate, int fill_rate, int credit_rate);
    logic  reserve;
    logic  release_slot;
    logic  push_hit;
    logic  push_fill;
    int    used;
    part_t expected_part;
    rsp_t  sent;
    int    queue;
    entry_t entry;

    @(posedge clk);
    #1;
    cycle_count++;

    // STASH OVERRIDE
    // the P0 request is held in P1 by a stall
    pipe_stall = rand_below(4) == 0;
    pipe_rsp_opcode_p0 = rand_below(3) == 0 ? OP_STASH : OpcodeBits'(rand64());
    pipe_rsp_partition_p0 = part_t'(rand64());
    if (rand_below(64) == 0) begin
      cfg.stash_override  = 1'(rand64());
      cfg.stash_partition = part_t'(rand64());
    end

    // SLOTS
    // a release is registered first and frees its slot a cycle later
    used = reserved + hit_expected.size() + int'(release_last);
    // a slot is free once its response has left the queue, up to the port
    check(used >= HitRspEntries || rsp_pipe_slot_available, $sformatf(
          "no slot available with %0d used", used));
    check(!rsp_pipe_slot_available || used < HitRspEntries + PortDepth, $sformatf(
          "slot available with %0d used", used));
    reserve = rsp_pipe_slot_available && rand_below(100) < reserve_rate;
    release_slot = reserved > 0 && rand_below(100) < hit_rate / 2;
    push_hit = reserved > (release_slot ? 1 : 0) && rand_below(100) < hit_rate;
    pipe_rsp_slot_reserve_p0 = reserve;
    pipe_rsp_slot_release_p3 = release_slot;
    data_rsp_push_valid_p6 = push_hit;
    data_rsp_push_p6 = rand_rsp();

    // FILL PUSHES
    push_fill = fill_credit > 0 && rand_below(100) < fill_rate;
    mshr_rsp_fill_push_valid = push_fill;
    mshr_rsp_fill_push = rand_rsp();

    // CREDITS
    mesh_rsp_credit = rand_below(100) < credit_rate;

    #2;

    // OUTPUTS OF THIS CYCLE
    expected_part = (opcode_p1 == OP_STASH && cfg.stash_override) ?
        cfg.stash_partition : partition_p1;
    check(rsp_pipe_partition_p1 == expected_part, "stash partition override");
    if (opcode_p1 == OP_STASH && cfg.stash_override && partition_p1 != cfg.stash_partition)
      stash_overrides++;

    if (rsp_mshr_fill_freed) begin
      fill_freed++;
      fill_credit++;
    end

    if (rsp_err_event.valid) begin
      check(rsp_err_event.kind == ERR_MESH_RSP_CREDIT, "unexpected error kind");
      drop_events++;
    end

    queue = -1;
    if (slice_rsp_valid) begin
      check(credit > 0, "response sent without a credit");
      sent.header.opcode = rsp_opcode_e'(slice_rsp_opcode);
      sent.header.txn_id = slice_rsp_txn_id;
      sent.header.status = rsp_status_e'(slice_rsp_status);
      sent.data = slice_rsp_data;
      sent.poison = slice_rsp_poison;
      if (hit_expected.size() > 0 && hit_expected[0].rsp == sent) queue = 0;
      else if (fill_expected.size() > 0 && fill_expected[0].rsp == sent) queue = 1;
      check(queue >= 0, $sformatf("response %0h is not the head of either queue", slice_rsp_txn_id
            ));
      // popped in the cycle after its push, while its RAM write is in flight
      if (queue >= 0 && (queue == 0 ? hit_expected[0].pushed : fill_expected[0].pushed) + 3 ==
          cycle_count)
        next_cycle_sends[queue]++;
      if (queue == 0) begin
        entry = hit_expected.pop_front();
        hit_sent++;
        if (last_queue == 0 && fill_expected.size() > 0) begin
          check(fill_expected[0].pushed > cycle_count - FairnessMargin,
                "hit queue sent twice while a fill response waited");
        end
      end else if (queue == 1) begin
        entry = fill_expected.pop_front();
        fill_sent++;
        if (last_queue == 1 && hit_expected.size() > 0) begin
          check(hit_expected[0].pushed > cycle_count - FairnessMargin,
                "fill queue sent twice while a hit response waited");
        end
      end
      last_queue = queue;
      if (hit_expected.size() > 0 && fill_expected.size() > 0) count_both_waiting++;
    end

    // FREED PULSES
    // A pulse follows a release by two cycles, and a hit-queue pop by one cycle. The pop's
    // response is on the port two cycles after the pop, so last cycle's pulse is checked now.
    check(freed_last == (release_last3 || queue == 0), $sformatf(
          "freed pulse %0d with release %0d and hit response %0d", freed_last, release_last3,
          queue == 0));
    if (freed_last && !release_last3) hit_freed_alone++;
    release_last3 = release_last2;
    release_last2 = release_last;
    release_last = release_slot;
    freed_last = rsp_hit_slot_freed;

    // P1 COPY
    if (!pipe_stall) begin
      opcode_p1 = pipe_rsp_opcode_p0;
      partition_p1 = pipe_rsp_partition_p0;
    end

    // CREDIT MODEL
    if (mesh_rsp_credit && credit == CreditLimit && !slice_rsp_valid) drops++;
    else credit = credit + int'(mesh_rsp_credit) - int'(slice_rsp_valid);

    // SLOT AND QUEUE MODEL
    reserved = reserved + int'(reserve) - int'(release_slot) - int'(push_hit);
    if (push_hit) hit_expected.push_back('{rsp: data_rsp_push_p6, pushed: cycle_count});
    if (push_fill) begin
      fill_expected.push_back('{rsp: mshr_rsp_fill_push, pushed: cycle_count});
      fill_credit--;
    end
  endtask

  // MAIN
  initial begin
    rng_state = Seed;
    errors = 0;
    reserved = 0;
    fill_credit = FillCredits;
    credit = 0;
    drops = 0;
    drop_events = 0;
    hit_sent = 0;
    fill_sent = 0;
    hit_freed_alone = 0;
    release_last = 1'b0;
    release_last2 = 1'b0;
    release_last3 = 1'b0;
    freed_last = 1'b0;
    fill_freed = 0;
    last_queue = -1;
    cycle_count = 0;
    count_both_waiting = 0;
    cfg = '0;
    pipe_stall = 1'b0;
    pipe_rsp_opcode_p0 = '0;
    pipe_rsp_partition_p0 = '0;
    opcode_p1 = '0;
    partition_p1 = '0;
    stash_overrides = 0;
    next_cycle_sends = '{0, 0};
    pipe_rsp_slot_reserve_p0 = 1'b0;
    pipe_rsp_slot_release_p3 = 1'b0;
    data_rsp_push_valid_p6 = 1'b0;
    data_rsp_push_p6 = '0;
    mshr_rsp_fill_push_valid = 1'b0;
    mshr_rsp_fill_push = '0;
    mesh_rsp_credit = 1'b0;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // NO CREDITS: QUEUES FILL, NOTHING LEAVES
    for (int c = 0; c < 300; c++) cycle(60, 50, 50, 0);
    check(hit_sent == 0 && fill_sent == 0, "response sent before any credit");
    check(reserved + hit_expected.size() == HitRspEntries, "hit slots not all taken");
    check(fill_expected.size() == FillRspEntries, "fill queue not full");

    // SCARCE, THEN RANDOM CREDITS
    for (int c = 0; c < RandomCycles / 2; c++) cycle(60, 50, 40, 20);
    for (int c = 0; c < RandomCycles / 2; c++) cycle(50, 40, 30, 60);

    // DRAIN, THEN GRANT BEYOND THE LIMIT
    for (
        int c = 0;
        c < DrainLimit && (reserved > 0 || hit_expected.size() > 0 || fill_expected.size() > 0);
        c++
    ) begin
      if (reserved > 0) cycle(0, 100, 0, 100);
      else cycle(0, 0, 0, 100);
    end
    check(hit_expected.size() == 0 && fill_expected.size() == 0 && reserved == 0,
          "queues did not drain");
    for (int c = 0; c < 300; c++) cycle(0, 0, 0, 100);
    for (int c = 0; c < 5; c++) cycle(0, 0, 0, 0);
    check(credit == CreditLimit, $sformatf("%0d credits held, expected the limit", credit));
    check(drops > 0 && drop_events == drops, $sformatf(
          "%0d credits dropped, %0d recorded", drops, drop_events));

    // SPEND THE HELD CREDITS
    for (int c = 0; c < 3000; c++) cycle(60, 60, 40, 0);
    for (
        int c = 0;
        c < DrainLimit && (hit_expected.size() > 0 || fill_expected.size() > 0 || reserved > 0);
        c++
    ) begin
      cycle(0, 100, 0, 100);
    end
    for (int c = 0; c < 5; c++) cycle(0, 0, 0, 0);

    // CONSERVATION
    check(hit_expected.size() == 0 && fill_expected.size() == 0, "responses left behind");
    check(hit_freed_alone <= hit_sent && hit_freed_alone > 0, $sformatf(
          "%0d slot frees for %0d hit responses", hit_freed_alone, hit_sent));
    check(fill_freed == fill_sent, $sformatf(
          "%0d fill frees for %0d fill responses", fill_freed, fill_sent));
    check(fill_credit == FillCredits, "fill credits not all returned");
    check(count_both_waiting > 0, "round robin not exercised");
    check(stash_overrides > 0, "stash override not exercised");
    check(next_cycle_sends[0] > 0 && next_cycle_sends[1] > 0, $sformatf(
          "%0d hit and %0d fill responses popped in the cycle after their push",
          next_cycle_sends[0], next_cycle_sends[1]));

    $display("hit responses %0d fill responses %0d credits dropped %0d both waiting %0d", hit_sent,
             fill_sent, drops, count_both_waiting);
    $display("stash overrides %0d, popped in the cycle after the push %0d hit %0d fill",
             stash_overrides, next_cycle_sends[0], next_cycle_sends[1]);
    if (errors == 0) begin
      $display("PASS tb_sfl_stash_rsp");
      $finish;
    end else begin
      $display("FAIL tb_sfl_stash_rsp: %0d errors", errors);
      $fatal(1, "tb_sfl_stash_rsp failed");
    end
  end

  initial begin
    #20_000_000;
    $display("FAIL tb_sfl_stash_rsp: timeout");
    $fatal(1, "timeout");
  end

endmodule
