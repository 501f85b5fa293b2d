// Sampler and predictor test: reuse distances, streams, rotation and random traffic.
module tb_sfl_sampler;
  import sfl_pkg::*;

  localparam int unsigned KeyBits = SetBits - 6;
  localparam int unsigned Lanes = 6;
  localparam int unsigned SetGap = 5;  // the tag pipeline's set interlock
  localparam int unsigned RandomCycles = 40000;

  typedef struct {
    bit valid;
    int ptag;
    int index;
    int stamp;
  } sentry_t;

  typedef struct {
    int index;
    int sample;
  } expect_t;

  typedef struct {
    int          distance;      // 0 for a stream
    set_t        set;
    tag_t        target;
    tag_t        filler;
    pred_index_t target_index;
    pred_index_t filler_index;
    int          position;
  } lane_t;

  logic            clk;
  logic            rst_n;
  cfg_live_t       cfg_live;
  sampler_access_t access;
  logic            rotate;
  logic            sampler_init_done;
  sampler_drops_t  drops_seen;
  train_t          sampler_train;
  train_t          pred_train;
  logic            pred_ready;
  logic            sampler_ready;
  logic            gate;
  pred_lookup_t    lookup;
  pred_row_data_t  row_p2;
  pred_flush_t     flush;
  logic            flush_done;
  logic            pred_init_done;
  logic            srrip_force;
  err_event_t      err_event;

  int              errors;
  int              checks;
  int              cycle;
  int              key;
  sentry_t         rows              [SampledSets] [SamplerWays];
  int              stamps            [SampledSets];
  expect_t         expected          [          $];
  int              pred_model        [PredEntries];
  int              last_access       [       Sets];
  int              gate_percent;
  logic            spacing_on;
  logic            flush_open;
  group_t          flush_group;
  int              skipped;
  int              observed;
  int              accesses_sampled;
  int              expiries;
  int              replacements;
  int              match_count;
  int              upsets;
  int              multiple_expiries;
  int              multiple_matches;
  int              zero_samples;
  logic            lookup_prev_valid;
  pred_row_t       lookup_prev_row;
  pred_row_data_t  lookup_result     [   PredRows];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // the testbench sits on the training link to add backpressure
  assign pred_train = '{
          valid: sampler_train.valid && gate,
          index: sampler_train.index,
          sample : sampler_train.sample
      };
  assign sampler_ready = pred_ready && gate;

  sfl_sampler u_sampler (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pipe_sampler_access_p3  (access),
      .sampler_pred_train      (sampler_train),
      .pred_sampler_train_ready(sampler_ready),
      .maint_sampler_rotate    (rotate),
      .sampler_init_done       (sampler_init_done),
      .sampler_regs_drops      (drops_seen)
  );

  sfl_predictor u_predictor (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_live                (cfg_live),
      .pipe_pred_lookup_p1     (lookup),
      .pred_pipe_row_p2        (row_p2),
      .sampler_pred_train      (pred_train),
      .pred_sampler_train_ready(pred_ready),
      .maint_pred_flush        (flush),
      .pred_maint_flush_done   (flush_done),
      .pred_init_done          (pred_init_done),
      .pred_srrip_force        (srrip_force),
      .regs_pred_force_clear   (1'b0),
      .pred_err_event          (err_event)
  );

  task automatic check(logic ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // SAMPLER MODEL
  function automatic logic model_sampled(int set);
    int low;
    low = set & ((1 << KeyBits) - 1);
    return (set >> 6) == (low ^ key);
  endfunction

  function automatic set_t sampled_set(int row);
    return set_t'((((row & ((1 << KeyBits) - 1)) ^ key) << 6) | row);
  endfunction

  function automatic int partial_tag(tag_t tag);
    return int'(tag[11:0]) ^ int'(tag[23:12]);
  endfunction

  function automatic void model_access(set_t set, tag_t tag, pred_index_t index);
    int row;
    int now;
    int ptag;
    int found;
    int slot;
    int expire;
    int count;
    int oldest_age;
    int age[SamplerWays];
    bit live[SamplerWays];
    if (!model_sampled(int'(set))) return;
    accesses_sampled++;
    row = int'(set) & 63;
    now = stamps[row];
    ptag = partial_tag(tag);

    // expiry at age 127, of the lowest such entry only
    expire = -1;
    for (int e = 0; e < int'(SamplerWays); e++) begin
      age[e]  = (now - rows[row][e].stamp) & 255;
      live[e] = rows[row][e].valid && age[e] != 127;
      if (expire < 0 && rows[row][e].valid && age[e] == 127) expire = e;
    end
    count = 0;
    for (int e = 0; e < int'(SamplerWays); e++) begin
      if (rows[row][e].valid && !live[e]) count++;
    end
    if (count > 1) multiple_expiries++;
    if (expire >= 0) begin
      expected.push_back('{index: rows[row][expire].index, sample : 127});
      rows[row][expire] = '{valid: 1'b0, ptag: 0, index: 0, stamp: 0};
      expiries++;
    end

    // lowest match, else install into the lowest free entry or over the oldest
    found = -1;
    count = 0;
    for (int e = 0; e < int'(SamplerWays); e++) begin
      if (live[e] && rows[row][e].ptag == ptag) begin
        if (found < 0) found = e;
        count++;
      end
    end
    if (count > 1) multiple_matches++;
    if (found >= 0) begin
      if ((age[found] & 127) == 0) zero_samples++;
      expected.push_back('{index: rows[row][found].index, sample : age[found] & 127});
      slot = found;
      match_count++;
    end else begin
      slot = -1;
      for (int e = 0; e < int'(SamplerWays); e++) begin
        if (slot < 0 && !live[e]) slot = e;
      end
      if (slot < 0) begin
        oldest_age = -1;
        for (int e = 0; e < int'(SamplerWays); e++) begin
          if (age[e] > oldest_age) begin
            oldest_age = age[e];
            slot = e;
          end
        end
        expected.push_back('{index: rows[row][slot].index, sample : 127});
        replacements++;
      end
    end
    rows[row][slot] = '{valid: 1'b1, ptag: ptag, index: int'(index), stamp: now};
    stamps[row] = (now + 1) & 255;
  endfunction

  function automatic void model_rotate();
    key = (key + 1) & ((1 << KeyBits) - 1);
    foreach (rows[r, e]) rows[r][e] = '{valid: 1'b0, ptag: 0, index: 0, stamp: 0};
    foreach (stamps[r]) stamps[r] = 0;
  endfunction

  // UPSETS
  // Before each upset the RAM row must equal the model row bit for bit. The same change is then
  // made to both, so an entry the sampler wrote wrongly is caught rather than adopted.
  localparam int unsigned EntryBits = 1 + SamplerTagBits + PredIndexBits + TimestampBits;
  localparam int unsigned RowStampLsb = SamplerWays * EntryBits;
  localparam int unsigned RowBits = RowStampLsb + TimestampBits;

  function automatic logic [RowBits-1:0] model_row_bits(int row);
    logic [RowBits-1:0] bits;
    for (int e = 0; e < int'(SamplerWays); e++) begin
      bits[e*EntryBits+:EntryBits] = {
        rows[row][e].valid,
        SamplerTagBits'(rows[row][e].ptag),
        PredIndexBits'(rows[row][e].index),
        TimestampBits'(rows[row][e].stamp)
      };
    end
    bits[RowStampLsb+:TimestampBits] = TimestampBits'(stamps[row]);
    return bits;
  endfunction

  function automatic void model_set_row(int row, logic [RowBits-1:0] bits);
    logic [EntryBits-1:0] entry;
    for (int e = 0; e < int'(SamplerWays); e++) begin
      entry = bits[e*EntryBits+:EntryBits];
      rows[row][e] = '{
          valid: entry[EntryBits-1],
          ptag: int'(entry[EntryBits-2-:SamplerTagBits]),
          index: int'(entry[TimestampBits+:PredIndexBits]),
          stamp: int'(entry[TimestampBits-1:0])
      };
    end
    stamps[row] = int'(bits[RowStampLsb+:TimestampBits]);
  endfunction

  task automatic check_row(int row);
    logic [RowBits-1:0] held;
    logic [RowBits-1:0] model;
    held  = u_sampler.u_row_ram.g_flop.mem[row];
    model = model_row_bits(row);
    check(held == model, $sformatf("row %0d before an upset: RAM %h, model %h", row, held, model));
  endtask

  task automatic upset_entry(int row, int e, sentry_t value);
    logic [RowBits-1:0] bits;
    check_row(row);
    bits = model_row_bits(row);
    bits[e*EntryBits+:EntryBits] = {
      value.valid,
      SamplerTagBits'(value.ptag),
      PredIndexBits'(value.index),
      TimestampBits'(value.stamp)
    };
    u_sampler.u_row_ram.g_flop.mem[row][e*EntryBits+:EntryBits] = bits[e*EntryBits+:EntryBits];
    model_set_row(row, bits);
    upsets++;
  endtask

  task automatic upset_bit(int row, int position);
    logic [RowBits-1:0] bits;
    check_row(row);
    bits = model_row_bits(row);
    bits[position] = !bits[position];
    u_sampler.u_row_ram.g_flop.mem[row][position] = !u_sampler.u_row_ram.g_flop.mem[row][position];
    model_set_row(row, bits);
    upsets++;
  endtask

  function automatic pred_index_t index_of(pred_row_t row, logic hit);
    return {row[PredRowBits-1-:GroupBits], hit, row[PredFoldBits-1:0]};
  endfunction

  function automatic int train_step(int value, int sample);
    int difference;
    int step;
    difference = sample - value;
    if (difference == 0) return value;
    step = ((difference > 0) ? difference : -difference) / 16;
    if (step < 1) step = 1;
    return (difference > 0) ? value + step : value - step;
  endfunction

  // MONITOR
  always @(negedge clk) begin
    if (rst_n) begin
      if (lookup_prev_valid) lookup_result[lookup_prev_row] = row_p2;
      lookup_prev_valid = lookup.valid;
      lookup_prev_row   = lookup.row;

      if (access.valid) begin
        check(!spacing_on || cycle - last_access[access.set] >= int'(SetGap),
              "test broke the set spacing");
        last_access[access.set] = cycle;
        model_access(access.set, access.tag, access.index);
      end
      if (rotate) model_rotate();

      if (flush_done) flush_open = 1'b0;
      if (flush.valid) begin
        flush_open  = 1'b1;
        flush_group = flush.group;
        for (int i = 0; i < int'(PredEntries); i++) begin
          if (pred_index_t'(i) >> (PredIndexBits - GroupBits) == flush.group) begin
            pred_model[i] = int'(cfg_live.predictor_reset);
          end
        end
      end

      // observed updates must be the expected ones in order, less whole dropped pairs
      if (pred_train.valid && pred_ready) begin
        int index;
        int sample;
        index  = int'(pred_train.index);
        sample = int'(pred_train.sample);
        observed++;
        while (expected.size() > 0
               && !(expected[0].index == index && expected[0].sample == sample)) begin
          void'(expected.pop_front());
          skipped++;
        end
        check(expected.size() > 0, $sformatf("unexpected training %0d with %0d", index, sample));
        if (expected.size() > 0) void'(expected.pop_front());
        if (!(flush_open && pred_train.index[PredIndexBits-1-:GroupBits] == flush_group)) begin
          pred_model[index] = train_step(pred_model[index], sample);
        end
      end

      check(!err_event.valid, "predictor error event");
      cycle++;
    end
  end

  // DRIVERS
  always @(posedge clk) begin
    #1;
    gate = ($urandom_range(0, 99) < gate_percent);
  end

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      access = '0;
      rotate = 1'b0;
      lookup = '0;
      flush  = '0;
    end
  endtask

  task automatic send_access(set_t set, tag_t tag, pred_index_t index);
    @(posedge clk);
    #1;
    rotate = 1'b0;
    lookup = '0;
    flush  = '0;
    access = '{valid: 1'b1, set: set, tag: tag, index: index};
  endtask

  task automatic send_rotate();
    @(posedge clk);
    #1;
    access = '0;
    rotate = 1'b1;
    @(posedge clk);
    #1;
    rotate = 1'b0;
  endtask

  // Waits until every expected update was seen or the link stayed quiet for a while.
  task automatic drain();
    int quiet;
    quiet = 0;
    idle(1);
    while (quiet < 40) begin
      idle(1);
      if (sampler_train.valid || flush_open) quiet = 0;
      else quiet++;
    end
  endtask

  task automatic lookup_rows(pred_row_t first, int count);
    for (int r = 0; r < count; r++) begin
      @(posedge clk);
      #1;
      lookup = '{valid: 1'b1, row: first + pred_row_t'(r)};
    end
    idle(3);
  endtask

  task automatic check_predictor(string phase);
    lookup_rows('0, int'(PredRows));
    for (int r = 0; r < int'(PredRows); r++) begin
      pred_index_t miss_index;
      pred_index_t hit_index;
      miss_index = index_of(pred_row_t'(r), 1'b0);
      hit_index  = index_of(pred_row_t'(r), 1'b1);
      check(int'(lookup_result[r].miss_reuse) == pred_model[miss_index], $sformatf(
            "%s: entry %0d is %0d, model %0d",
            phase,
            miss_index,
            lookup_result[r].miss_reuse,
            pred_model[miss_index]
            ));
      check(int'(lookup_result[r].hit_reuse) == pred_model[hit_index], $sformatf(
            "%s: entry %0d is %0d, model %0d",
            phase,
            hit_index,
            lookup_result[r].hit_reuse,
            pred_model[hit_index]
            ));
    end
  endtask

  // Every expected update was seen, or lost in a counted drop.
  task automatic check_drained(string phase, int drops_before, int skipped_before);
    int drops;
    int lost;
    drops = int'(drops_seen.train) - drops_before;
    lost  = skipped - skipped_before + expected.size();
    check(lost <= 2 * drops, $sformatf(
          "%s: %0d updates missing, %0d pairs dropped", phase, lost, drops));
    check(drops_seen.access == '0, $sformatf("%s: accesses dropped", phase));
    skipped = skipped + expected.size();
    expected.delete();
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    access = '0;
    rotate = 1'b0;
    lookup = '0;
    flush = '0;
    cfg_live = '0;
    cfg_live.predictor_reset = 7'd32;
    gate_percent = 100;
    key = 0;
    foreach (rows[r, e]) rows[r][e] = '{valid: 1'b0, ptag: 0, index: 0, stamp: 0};
    foreach (stamps[r]) stamps[r] = 0;
    foreach (pred_model[i]) pred_model[i] = 32;
    foreach (last_access[s]) last_access[s] = -100;
    flush_open = 1'b0;
    lookup_prev_valid = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    while (!(pred_init_done && sampler_init_done)) idle(1);
    idle(2);
  endtask

  // CASES
  // Lanes run side by side on their own sampled sets, one access per cycle in turn. A lane
  // with distance d touches its target every d accesses of its set and a filler in between,
  // so the target trains with d (or with 127 through expiry when d > 127). The stream lane
  // never repeats a tag and trains through replacement.
  task automatic case_distances();
    lane_t lanes[Lanes];
    int distances[Lanes];
    int drops_before;
    int skipped_before;
    distances = '{56, 64, 72, 127, 151, 0};
    drops_before = int'(drops_seen.train);
    skipped_before = skipped;
    foreach (lanes[j]) begin
      lanes[j].distance = distances[j];
      lanes[j].set = sampled_set(7 + 9 * j);
      lanes[j].target = tag_t'({$urandom, $urandom});
      lanes[j].filler = tag_t'({$urandom, $urandom});
      lanes[j].target_index = {group_t'(j), 1'b0, 8'(16 * j + 3)};
      lanes[j].filler_index = {group_t'(j), 1'b1, 8'(16 * j + 5)};
      lanes[j].position = 0;
    end
    for (int step = 0; step < 14000; step++) begin
      for (int j = 0; j < int'(Lanes); j++) begin
        if (lanes[j].distance == 0) begin
          send_access(lanes[j].set, tag_t'({$urandom, $urandom}), lanes[j].target_index);
        end else if (lanes[j].position % lanes[j].distance == 0) begin
          send_access(lanes[j].set, lanes[j].target, lanes[j].target_index);
        end else begin
          send_access(lanes[j].set, lanes[j].filler, lanes[j].filler_index);
        end
        lanes[j].position++;
      end
    end
    idle(1);
    drain();
    check_drained("distances", drops_before, skipped_before);
    check_predictor("distances");

    // converged values and the ETR and bypass clamps taken from them
    foreach (lanes[j]) begin
      int want;
      pred_row_t row;
      reuse_t value;
      want  = (lanes[j].distance == 0 || lanes[j].distance > 127) ? 127 : lanes[j].distance;
      row   = {lanes[j].target_index[PredIndexBits-1-:GroupBits], lanes[j].target_index[7:0]};
      value = lookup_result[row].miss_reuse;
      check(int'(value) == want, $sformatf("lane %0d: predicted %0d, distance %0d", j, value, want
            ));
      check(int'(reuse_to_etr(value)) == ((want / 8 > 7) ? 7 : want / 8), $sformatf(
            "lane %0d: ETR %0d for %0d", j, reuse_to_etr(value), value));
      check(int'(reuse_to_bypass_value(value)) == ((want >= 96) ? 8 : 0), $sformatf(
            "lane %0d: bypass value %0d for %0d", j, reuse_to_bypass_value(value), value));
      check(reuse_to_etr(value) >= 0, $sformatf("lane %0d: ETR negative", j));
      // the filler of a reuse lane returns every access of its set but one in d
      if (lanes[j].distance != 0) begin
        row = {lanes[j].filler_index[PredIndexBits-1-:GroupBits], lanes[j].filler_index[7:0]};
        check(int'(lookup_result[row].hit_reuse) <= 2, $sformatf(
              "lane %0d: filler predicted %0d", j, lookup_result[row].hit_reuse));
      end
    end
  endtask

  // A rotation empties every entry and moves the sampled sets: old sets stop training and a
  // tag seen before the rotation installs afresh.
  task automatic case_rotation();
    set_t old_set;
    set_t new_set;
    tag_t tag;
    int   observed_before;
    int   drops_before;
    int   skipped_before;
    drops_before = int'(drops_seen.train);
    skipped_before = skipped;
    old_set = sampled_set(20);
    tag = tag_t'({$urandom, $urandom});
    for (int k = 0; k < 40; k++) begin
      send_access(old_set, (k % 2 == 0) ? tag : tag_t'({$urandom, $urandom}), 11'h321);
      idle(SetGap - 1);
    end
    drain();
    send_rotate();
    idle(4);
    new_set = sampled_set(20);
    check(new_set != old_set, "rotation kept the sampled set");
    observed_before = observed;
    for (int k = 0; k < 80; k++) begin
      send_access(old_set, tag, 11'h321);
      idle(SetGap - 1);
    end
    drain();
    check(observed == observed_before, "a set no longer sampled trained the predictor");
    for (int k = 0; k < 40; k++) begin
      send_access(new_set, (k % 3 == 0) ? tag : tag_t'({$urandom, $urandom}), 11'h123);
      idle(SetGap - 1);
    end
    drain();
    check(observed > observed_before, "the new sampled set did not train");
    check_drained("rotation", drops_before, skipped_before);
    check(u_sampler.ctrl_q.key == KeyBits'(key), "sampler key differs from the model");
    check_predictor("rotation");
  endtask

  // Random accesses over sampled and other sets with a per-set tag pool large enough for
  // replacements and slow enough in places for expiry, under link backpressure.
  task automatic case_random(int cycles, int access_percent, int backpressure, logic flushes);
    tag_t pool[SampledSets][48];
    int drops_before;
    int skipped_before;
    drops_before   = int'(drops_seen.train);
    skipped_before = skipped;
    foreach (pool[r, t]) pool[r][t] = tag_t'({$urandom, $urandom});
    gate_percent = 100 - backpressure;
    for (int k = 0; k < cycles; k++) begin
      set_t set;
      int   row;
      @(posedge clk);
      #1;
      access = '0;
      flush = '0;
      rotate = 1'b0;
      row = $urandom_range(0, 15) * 4;
      set = ($urandom_range(0, 3) == 0) ? set_t'($urandom) : sampled_set(row);
      if ($urandom_range(0, 99) < access_percent && cycle - last_access[set] >= int'(SetGap)) begin
        access = '{
            valid: 1'b1,
            set: set,
            tag:
            pool[
            row
            ][
            ($urandom_range(0, 7)==0)?$urandom_range(0, 47) : $urandom_range(0, 33)
            ],
            index: pred_index_t'($urandom_range(0, 63) * 32)
        };
      end
      if (flushes && k % 5000 == 2500 && !flush_open)
        flush = '{valid: 1'b1, group: group_t'($urandom)};
    end
    access = '0;
    flush = '0;
    gate_percent = 100;
    drain();
    check_drained("random", drops_before, skipped_before);
    check_predictor("random");
  endtask

  // Back-to-back accesses to one set, closer than the tag pipeline ever sends them, must
  // still update the row in order.
  task automatic case_back_to_back();
    int drops_before;
    int skipped_before;
    drops_before = int'(drops_seen.train);
    skipped_before = skipped;
    spacing_on = 1'b0;
    for (int burst = 0; burst < 400; burst++) begin
      set_t set;
      tag_t tags[3];
      set = sampled_set($urandom_range(0, 63));
      foreach (tags[t]) tags[t] = tag_t'($urandom_range(0, 39));
      // a burst of three needs seven cycles, so the input queue never fills
      for (int k = 0; k < $urandom_range(2, 3); k++) begin
        send_access(set, tags[$urandom_range(0, 2)], pred_index_t'($urandom_range(0, 2047)));
      end
      idle($urandom_range(6, 12));
    end
    idle(1);
    spacing_on = 1'b1;
    drain();
    check_drained("back-to-back", drops_before, skipped_before);
    check_predictor("back-to-back");
  endtask

  // Upsets of the row RAM, which carries no check bits: two entries with one time expire one per
  // access, two entries with one partial tag train the lower one alone, an entry of age 0 or past
  // 127 trains with its age mod 128, and random flips of entries and of the row time. Every
  // update must still be exactly the one the model expects, each of one entry, at most two per
  // access, and none lost. The checker must mark exactly the upset rows and raise no assertion.
  task automatic case_upsets();
    localparam int unsigned UpsetLanes = 8;
    localparam int unsigned PoolTags = 24;
    localparam int unsigned ColdTags = 10;  // left to expire
    int                        lane_row        [UpsetLanes];
    tag_t                      pool            [UpsetLanes] [PoolTags];
    sentry_t                   value;
    int                        hot;
    int                        observed_before;
    int                        accesses_before;
    int                        drops_before;
    int                        skipped_before;
    logic    [SampledSets-1:0] upset_rows;

    send_rotate();
    idle(4);
    drops_before = int'(drops_seen.train);
    skipped_before = skipped;
    upset_rows = '0;
    foreach (lane_row[j]) begin
      lane_row[j] = 5 + 7 * j;
      upset_rows[lane_row[j]] = 1'b1;
      // distinct partial tags, so the fill neither matches nor replaces
      foreach (pool[j][t]) begin
        pool[j][t] = tag_t'({$urandom, $urandom});
        pool[j][t][23:0] = {12'h000, 12'(100 + 32 * j + t)};
      end
    end

    // every lane fills entries 0 to 23 with distinct tags and times
    for (int t = 0; t < int'(PoolTags); t++) begin
      for (int j = 0; j < int'(UpsetLanes); j++) begin
        send_access(sampled_set(lane_row[j]), pool[j][t], pred_index_t'(64 * j + t));
      end
    end
    idle(1);
    drain();
    check(expected.size() == 0, "updates before any entry could expire or match");

    // two cold entries with one time
    value = rows[lane_row[0]][3];
    value.stamp = rows[lane_row[0]][7].stamp;
    upset_entry(lane_row[0], 3, value);
    // a cold entry takes the partial tag of a hot one above it
    value = rows[lane_row[1]][4];
    value.ptag = rows[lane_row[1]][14].ptag;
    upset_entry(lane_row[1], 4, value);
    // a hot entry at age 0, accessed first below
    value = rows[lane_row[2]][15];
    value.stamp = stamps[lane_row[2]];
    upset_entry(lane_row[2], 15, value);
    // a hot entry at age 200
    value = rows[lane_row[3]][16];
    value.stamp = (stamps[lane_row[3]] - 200) & 255;
    upset_entry(lane_row[3], 16, value);
    // the row time moves by 64
    upset_bit(lane_row[4], int'(RowStampLsb) + 6);
    // an empty entry becomes a copy of a cold one, so they share time and partial tag
    upset_entry(lane_row[5], 30, rows[lane_row[5]][2]);
    // random flips of one or two bits
    for (int k = 0; k < 12; k++) begin
      int j;
      int e;
      j = 6 + k % 2;
      e = $urandom_range(0, int'(SamplerWays) - 1);
      upset_bit(lane_row[j], e * int'(EntryBits) + $urandom_range(0, int'(EntryBits) - 1));
      if (k % 3 == 0)
        upset_bit(lane_row[j], e * int'(EntryBits) + $urandom_range(0, int'(EntryBits) - 1));
    end

    // hot tags with a new one now and then, 300 accesses per row, so the cold entries expire, at
    // half an access per cycle, so no update is dropped
    observed_before = observed;
    accesses_before = accesses_sampled;
    send_access(sampled_set(lane_row[2]), pool[2][15], pred_index_t'(64 * 2 + 15));
    idle(SetGap - 1);
    for (int k = 0; k < 300; k++) begin
      for (int j = 0; j < int'(UpsetLanes); j++) begin
        hot = $urandom_range(int'(ColdTags), int'(PoolTags) - 1);
        if ($urandom_range(0, 9) == 0) pool[j][hot] = tag_t'({$urandom, $urandom});
        send_access(sampled_set(lane_row[j]), pool[j][hot], pred_index_t'($urandom_range(0, 2047)));
        idle(1);
      end
    end
    idle(1);
    drain();
    check(observed - observed_before <= 2 * (accesses_sampled - accesses_before), $sformatf(
          "upsets: %0d updates for %0d accesses",
          observed - observed_before,
          accesses_sampled - accesses_before
          ));
    check(int'(drops_seen.train) == drops_before && skipped == skipped_before,
          "upsets: updates dropped, missing or out of order");
    check_drained("upsets", drops_before, skipped_before);
    check(multiple_expiries > 0 && multiple_matches > 0 && zero_samples > 0, $sformatf(
          "upsets: %0d accesses with two expiries, %0d with two matches, %0d updates at 0",
          multiple_expiries,
          multiple_matches,
          zero_samples
          ));
    check(u_sampler.u_sfl_sampler_chk.upset_q == upset_rows, $sformatf(
          "checker marked rows %h as upset, planted %h",
          u_sampler.u_sfl_sampler_chk.upset_q,
          upset_rows
          ));
    check_predictor("upsets");
  endtask

  // SEQUENCE
  initial begin
    int drops_before;
    errors = 0;
    checks = 0;
    cycle = 0;
    skipped = 0;
    observed = 0;
    accesses_sampled = 0;
    expiries = 0;
    replacements = 0;
    match_count = 0;
    upsets = 0;
    multiple_expiries = 0;
    multiple_matches = 0;
    zero_samples = 0;
    gate = 1'b1;
    spacing_on = 1'b1;

    do_reset();
    case_distances();
    $display("distances done, cycle %0d, %0d errors", cycle, errors);
    case_rotation();
    $display("rotation done, cycle %0d, %0d errors", cycle, errors);
    case_back_to_back();
    $display("back-to-back done, cycle %0d, %0d errors", cycle, errors);
    case_random(RandomCycles, 40, 0, 1'b0);
    check(skipped == 0, "updates lost without backpressure");
    $display("random done, cycle %0d, %0d errors", cycle, errors);
    case_random(RandomCycles, 60, 40, 1'b0);
    $display("backpressure done, cycle %0d, %0d errors", cycle, errors);
    drops_before = int'(drops_seen.train);
    case_random(RandomCycles / 2, 70, 20, 1'b1);
    check(int'(drops_seen.train) > drops_before, "flushes caused no dropped pair");
    $display("flushes done, cycle %0d, %0d errors", cycle, errors);
    case_upsets();
    $display("upsets done, cycle %0d, %0d errors", cycle, errors);
    send_rotate();
    case_random(RandomCycles / 4, 50, 10, 1'b0);

    check(expiries > 0 && replacements > 0 && match_count > 0, "an update kind never happened");
    $display(
        "tb_sfl_sampler: %0d checks, %0d sampled accesses, %0d updates seen, %0d lost to drops",
        checks, accesses_sampled, observed, skipped);
    $display("tb_sfl_sampler: %0d matches, %0d expiries, %0d replacements, key %0d", match_count,
             expiries, replacements, key);
    $display("tb_sfl_sampler: %0d upsets, %0d accesses with two expiries, %0d with two matches",
             upsets, multiple_expiries, multiple_matches);
    if (errors == 0) begin
      $display("PASS tb_sfl_sampler");
      $finish;
    end else begin
      $display("FAIL tb_sfl_sampler: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    #50_000_000;
    $display("FAIL tb_sfl_sampler: timeout");
    $fatal(1);
  end

endmodule
