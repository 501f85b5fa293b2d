#include <cstdio>
#include <cstdlib>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "sfl_backdoor.h"
#include "sfl_regs.h"
#include "sfl_top_case.h"
#include "sfl_top_tb.h"

namespace sfl {
namespace {

// GEOMETRY
unsigned set_bits() { return backdoor::set_bits(); }

uint64_t line_in_set(unsigned set, uint64_t tag) {
  unsigned bits = set_bits();
  return (tag << bits) | ((set ^ tag) & ((1u << bits) - 1));
}

std::vector<uint64_t> new_lines(Rng& rng, unsigned set, unsigned count, std::set<uint64_t>& used) {
  std::vector<uint64_t> lines;
  while (lines.size() < count) {
    uint64_t tag = 1 + rng.below((1ull << (kLineAddrBits - set_bits())) - 1);
    uint64_t line = line_in_set(set, tag);
    if (used.insert(line).second) lines.push_back(line);
  }
  return lines;
}

// A set nobody samples, at or after the given one
unsigned unsampled_set(const RefModel& model, unsigned set) {
  set %= model.sets();
  while (model.sampler_slot(set) >= 0) set = (set + 1) % model.sets();
  return set;
}

Request make_request(Rng& rng, uint8_t opcode, uint64_t line, uint8_t partition) {
  Request request;
  request.opcode = opcode;
  request.line_addr = line;
  request.partition = partition;
  request.signature = uint16_t(rng.below(0x1000));
  request.wdata = random_line(rng);
  request.byte_en = opcode == kOpWritePartial ? random_byte_en(rng) : kAllBytes;
  return request;
}

// BENCH
struct Exact {
  TopTb tb;
  RefModel model;
  ExactRunner runner;
  uint64_t checks = 0;

  explicit Exact(const CaseArgs& args) : tb(args.name, args.seed, args.verilator_seed), runner(tb, model) {
    tb.timing() = fixed_memory();
  }

  bool access(const Request& request) {
    ++checks;
    return runner.access(request);
  }

  bool check(bool good, const std::string& text) {
    ++checks;
    if (!good) tb.fail(text);
    return good;
  }

  bool check_reg(const std::string& name, uint32_t addr, uint32_t expected, uint32_t mask = ~0u) {
    bool slverr = false;
    uint32_t value = tb.read_reg(addr, &slverr) & mask;
    return check(!slverr && value == expected, name + " (" + hex64(addr) + ") reads " + hex64(value) +
                                                    (slverr ? " with PSLVERR" : "") + ", expected " +
                                                    hex64(expected));
  }

  void commit_mode(uint8_t mode) {
    model.shadow().policy_mode = mode;
    runner.commit();
  }

  // Every entry of the group set to the value, through PRED_RESET_VALUE and a flush
  void set_group(unsigned group, uint8_t value) {
    tb.write_reg(SFL_PRED_RESET_VALUE_OFFSET, value);
    model.set_predictor_reset_value(value);
    MaintCommand flush;
    flush.op = MaintOp::kPredictorFlush;
    flush.group = group;
    check(runner.maintain(flush), "PRED_FLUSH of group " + std::to_string(group));
  }

  bool finish() {
    std::printf("%llu checks\n", (unsigned long long)checks);
    if (checks == 0) tb.fail("no check made");
    return tb.finish();
  }
};

// Lines written back during the latest exact access
std::vector<uint64_t> written_back(TopTb& tb) {
  std::vector<uint64_t> lines;
  for (const AxiWrite& write : tb.write_log) lines.push_back(write.line_addr);
  return lines;
}

std::string etrs_of(const RefModel& model, unsigned set) {
  std::string text;
  for (unsigned way = 0; way < kWays; ++way) text += " " + std::to_string(int(model.line(set, way).etr));
  return text;
}

// Victim choice under the reading that the access's own aging comes first
VictimChoice choice_after_aging(const RefModel& model, unsigned set, unsigned partition, bool read,
                                uint8_t distance) {
  RefModel aged = model;
  for (unsigned way = 0; way < kWays; ++way) {
    LineState& state = aged.line(set, way);
    if (state.valid && state.etr > kEtrMin) --state.etr;
  }
  return aged.choose_victim(set, partition, Policy::kLearned, read, distance);
}

// VICTIM AND BYPASS BEFORE AGING
// Groups 0, 1 and 3 hold 0, 8 and 127, so a line inserted or hit by
// partitions 0, 1 and 3 gets ETR 0, +1 and +7.
struct AgedSet {
  unsigned set = 0;
  uint64_t y = 0;  // way 0, partition 0
  uint64_t x = 0;  // way 1, partition 3
};

void learned_groups(Exact& bench) {
  bench.commit_mode(kModeForceLearned);
  bench.set_group(0, 0);
  bench.set_group(1, 8);
  bench.set_group(3, 127);
}

// Y, X and fourteen lines of partition 1 written into an empty set, then read
// hits on X up to the given number of accesses
AgedSet build_aged_set(Exact& bench, unsigned set, unsigned accesses, std::set<uint64_t>& used) {
  Rng& rng = bench.tb.rng();
  AgedSet aged;
  aged.set = set;
  std::vector<uint64_t> lines = new_lines(rng, set, kWays, used);
  aged.y = lines[0];
  aged.x = lines[1];
  for (unsigned way = 0; way < kWays && bench.tb.ok(); ++way) {
    uint8_t partition = way == 0 ? 0 : (way == 1 ? 3 : 1);
    bench.access(make_request(rng, kOpWriteFull, lines[way], partition));
    bench.check(bench.runner.last().victim_way == int(way),
                "model put line " + std::to_string(way) + " of set " + std::to_string(set) + " in way " +
                    std::to_string(bench.runner.last().victim_way));
  }
  for (unsigned i = kWays; i < accesses && bench.tb.ok(); ++i) {
    bench.access(make_request(rng, kOpRead, aged.x, 3));
    bench.check(bench.runner.last().hit, "read of X in set " + std::to_string(set) + " missed in the model");
  }
  return aged;
}

// The set as the case needs it, from the model, with every other line within
// `bound` of 0
bool expect_state(Exact& bench, const AgedSet& aged, int y_etr, int bound) {
  const RefModel& model = bench.model;
  bool good = bench.model.access_count(aged.set) == 7 && model.line(aged.set, 0).etr == y_etr &&
              model.line(aged.set, 1).etr == kEtrMax;
  for (unsigned way = 2; way < kWays; ++way) {
    int etr = model.line(aged.set, way).etr;
    const LineState& state = model.line(aged.set, way);
    good = good && state.valid && state.dirty && etr >= -bound && etr <= bound;
  }
  return bench.check(good, "set " + std::to_string(aged.set) + " access count " +
                               std::to_string(bench.model.access_count(aged.set)) + ", ETRs" +
                               etrs_of(model, aged.set));
}

bool spec_victim_before_aging(const CaseArgs& args) {
  Exact bench(args);
  TopTb& tb = bench.tb;
  if (!tb.wait_init()) return bench.finish();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;
  learned_groups(bench);

  // Y at -6 after six wraps, X at +7, 55 accesses
  unsigned set = unsampled_set(bench.model, 300 + unsigned(rng.below(1400)));
  AgedSet aged = build_aged_set(bench, set, 55, used);
  if (!expect_state(bench, aged, -6, 5)) return bench.finish();

  // The eighth access of the wrap, a full-line write miss
  std::printf("set %u before the eighth access, ETRs by way:%s\n", set, etrs_of(bench.model, set).c_str());
  Request miss = make_request(rng, kOpWriteFull, new_lines(rng, set, 1, used)[0], 1);
  uint8_t distance = bench.model.predictor_lookup(bench.model.predictor_index(1, false, miss.signature, false));
  VictimChoice other = choice_after_aging(bench.model, set, 1, false, distance);
  bench.check(other.way == 0, "aging first would evict way " + std::to_string(other.way) + ", not Y");
  bench.access(miss);
  const Outcome& out = bench.runner.last();
  bench.check(out.victim_way == 1 && out.victim_line_addr == aged.x, "model evicts way " +
                                                                       std::to_string(out.victim_way));
  std::vector<uint64_t> seen = written_back(tb);
  bench.check(seen.size() == 1 && seen[0] == aged.x,
              "write-backs of the miss: " + std::to_string(seen.size()) +
                  (seen.empty() ? "" : ", first " + hex64(seen[0])) + ", expected X " + hex64(aged.x));

  // Tags afterwards
  TagView way0;
  TagView way1;
  backdoor::read_tag(set, 0, &way0);
  backdoor::read_tag(set, 1, &way1);
  bench.check(way0.valid && way0.dirty && way0.line_addr == aged.y, "way 0 no longer holds Y");
  bench.check(way1.valid && way1.line_addr == miss.line_addr, "way 1 does not hold the new line");
  bench.check(bench.model.access_count(set) == 0, "model access count after the eighth access");
  std::printf("write miss: %zu write-back, of X %s\n", seen.size(), seen.empty() ? "(none)" : hex64(seen[0]).c_str());
  return bench.finish();
}

bool spec_bypass_before_aging(const CaseArgs& args) {
  Exact bench(args);
  TopTb& tb = bench.tb;
  if (!tb.wait_init()) return bench.finish();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;
  learned_groups(bench);

  // Y at -7 after seven wraps, 63 accesses
  unsigned set = unsampled_set(bench.model, 300 + unsigned(rng.below(1400)));
  AgedSet aged = build_aged_set(bench, set, 63, used);
  if (!expect_state(bench, aged, -7, 6)) return bench.finish();

  // The eighth access of the wrap, a read miss with P_miss 127
  std::printf("set %u before the eighth access, ETRs by way:%s\n", set, etrs_of(bench.model, set).c_str());
  Request miss = make_request(rng, kOpRead, new_lines(rng, set, 1, used)[0], 3);
  uint8_t distance = bench.model.predictor_lookup(bench.model.predictor_index(3, false, miss.signature, false));
  bench.check(distance == kNoReuse, "P_miss of partition 3 is " + std::to_string(distance));
  VictimChoice other = choice_after_aging(bench.model, set, 3, true, distance);
  bench.check(!other.bypass && other.way == 0, "aging first would not evict Y");
  bench.access(miss);
  const Outcome& out = bench.runner.last();
  bench.check(out.bypass && !out.allocated, "model does not bypass the read");
  bench.check(tb.ar_log.size() == 1 && tb.ar_log[0] == miss.line_addr, "bypassed read not fetched once");
  bench.check(tb.write_log.empty(), std::to_string(tb.write_log.size()) + " write-backs for a bypassed read");

  // Nothing allocated, Y in place
  for (unsigned way = 0; way < kWays; ++way) {
    TagView view;
    backdoor::read_tag(set, way, &view);
    bench.check(!(view.valid && view.line_addr == miss.line_addr),
                "bypassed line installed in way " + std::to_string(way));
    if (way == 0) bench.check(view.valid && view.dirty && view.line_addr == aged.y, "way 0 no longer holds Y");
  }
  std::printf("read miss: %zu AR, %zu write-backs, %s\n", tb.ar_log.size(), tb.write_log.size(),
              out.bypass ? "bypassed" : "allocated");
  return bench.finish();
}

// ACCESS COUNT AFTER THE SWEEP
// Sixteen full-line writes of new lines into an empty set with every entry at
// 96 (ETR +7), then a write miss. Under the learned policy only the lines
// written after the set's latest wrap keep +7, and the lowest of them goes,
// so the victim shows where the count started: the 16th line from a count of
// 0, the (16 - c)th from a count of c.
struct Probe {
  std::vector<uint64_t> lines;
  uint64_t victim = 0;  // expected from the model
};

bool probe_set(Exact& bench, unsigned set, uint8_t partition, std::set<uint64_t>& used, Probe* probe) {
  Rng& rng = bench.tb.rng();
  probe->lines = new_lines(rng, set, kWays + 1, used);
  std::vector<Request> requests;
  for (uint64_t line : probe->lines) requests.push_back(make_request(rng, kOpWriteFull, line, partition));
  RefModel before = bench.model;
  for (const Request& request : requests) {
    if (!bench.tb.ok()) return false;
    bench.access(request);
  }
  const Outcome& out = bench.runner.last();
  probe->victim = out.victim_line_addr;
  std::vector<uint64_t> seen = written_back(bench.tb);
  bench.check(out.allocated && out.victim_valid && seen.size() == 1 && seen[0] == out.victim_line_addr,
              "set " + std::to_string(set) + ": write-backs of the 17th write " + std::to_string(seen.size()) +
                  (seen.empty() ? "" : ", first " + hex64(seen[0])) + ", model " + hex64(out.victim_line_addr));

  // Another starting count would give another victim
  for (unsigned count = 1; count < 8 && out.policy == Policy::kLearned; ++count) {
    RefModel other = before;
    other.access_count(set) = uint8_t(count);
    Outcome last;
    for (const Request& request : requests) last = other.access(request);
    bench.check(last.victim_line_addr != out.victim_line_addr,
                "set " + std::to_string(set) + ": a starting count of " + std::to_string(count) +
                    " gives the same victim");
  }
  return bench.tb.ok();
}

bool spec_sweep_access_count(const CaseArgs& args) {
  Exact bench(args);
  TopTb& tb = bench.tb;
  RefModel& model = bench.model;
  if (!tb.wait_init()) return bench.finish();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;

  // The first and last sets of the sweep that nobody samples, and five more
  unsigned last = model.sets() - 1;
  while (model.sampler_slot(last) >= 0) --last;
  std::vector<unsigned> sets = {unsampled_set(model, 0), last};
  for (unsigned i = 0; i < 5; ++i) sets.push_back(unsampled_set(model, 200 + 370 * i + unsigned(rng.below(300))));

  for (unsigned round = 0; round < 2 && tb.ok(); ++round) {
    if (round == 1) {
      // The probes left the counts at 1 to 7
      tb.reset(3, false);
      model.reset();
      if (!tb.wait_init()) break;
    }
    bench.commit_mode(kModeForceLearned);
    for (unsigned i = 0; i < sets.size() && tb.ok(); ++i) {
      Probe probe;
      if (!probe_set(bench, sets[i], 0, used, &probe)) break;
      bench.check(probe.victim == probe.lines[kWays - 1],
                  "round " + std::to_string(round) + " set " + std::to_string(sets[i]) +
                      ": model victim is not the 16th line");
      // Hits that leave the count at i + 1 for the next reset
      for (unsigned hit = 0; hit < i && round == 0 && tb.ok(); ++hit) {
        bench.access(make_request(rng, kOpRead, probe.lines[kWays], 0));
      }
      if (round == 0) {
        bench.check(model.access_count(sets[i]) == (i + 1) % 8,
                    "model count of set " + std::to_string(sets[i]) + " before the reset");
      }
    }
    std::printf("round %u: %zu sets probed\n", round, sets.size());
  }
  return bench.finish();
}

// INIT_DONE AND THE FIRST CREDITS
// STATUS is read back to back through each sweep, so its access phases fall
// every other cycle. A round starts the reads one cycle later than the round
// before, so that between them a read falls in the cycle of the first credits
// and in the one before. A bit set in cycle t reads 1 from cycle t + 1, as
// for the W1C rule of the Register map, so INIT_DONE set in the cycle before
// the first credits reads 0 there and 1 from them on.
struct StatusRead {
  uint64_t cycle = 0;
  bool init_done = false;
};

bool spec_init_done_credits(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  uint64_t checks = 0;
  struct Round {
    unsigned low_cycles;
    unsigned offset;
  };
  const Round rounds[] = {{4, 0}, {3, 1}, {8, 0}, {1, 1}, {20, 0}, {0, 1}};
  bool seen_edge[2] = {false, false};  // a read in the cycle before the first credit, and in its cycle
  for (unsigned index = 0; index < sizeof rounds / sizeof rounds[0] && tb.ok(); ++index) {
    const Round& round = rounds[index];
    std::string where = "round " + std::to_string(index);
    if (index > 0) tb.reset(round.low_cycles, false);
    tb.step(round.offset);

    // Back-to-back reads until both credit kinds have started
    std::vector<StatusRead> reads;
    bool polling = true;
    std::function<void(uint32_t, bool)> done = [&](uint32_t data, bool) {
      reads.push_back({tb.cycle(), (data & SFL_STATUS_INIT_DONE) != 0});
      if (polling) tb.apb_post(false, SFL_STATUS_OFFSET, 0, 0, done);
    };
    tb.apb_post(false, SFL_STATUS_OFFSET, 0, 0, done);
    uint64_t first_wdata = 0;
    uint64_t start = tb.cycle();
    while (tb.ok() && (!tb.first_credit_cycle() || !first_wdata || tb.cycle() < tb.first_credit_cycle() + 8)) {
      if (tb.cycle() - start > 6000) {
        tb.fail(where + ": no credit 6000 cycles after reset");
        break;
      }
      unsigned wdata = tb.wdata_credits();
      tb.step();
      if (!first_wdata && tb.wdata_credits() > wdata) first_wdata = tb.cycle() - 1;
    }
    polling = false;
    while (tb.apb_busy()) tb.step();
    if (!tb.ok()) break;

    // INIT_DONE reads 1 from the cycle of the first credits on
    uint64_t credit = tb.first_credit_cycle();
    ++checks;
    if (first_wdata != credit) {
      tb.fail(where + ": first request credit in cycle " + std::to_string(credit) +
              ", first write-data credit in cycle " + std::to_string(first_wdata));
    }
    uint64_t last_clear = 0;
    uint64_t first_set = 0;
    for (const StatusRead& read : reads) {
      ++checks;
      bool expected = read.cycle >= credit;
      if (read.init_done != expected) {
        tb.fail(where + ": STATUS.INIT_DONE reads " + std::to_string(read.init_done) + " in cycle " +
                std::to_string(read.cycle) + ", " + std::to_string(int64_t(read.cycle) - int64_t(credit)) +
                " from the first credit");
      }
      if (!read.init_done) last_clear = read.cycle;
      if (read.init_done && !first_set) first_set = read.cycle;
      if (read.cycle + 1 == credit) seen_edge[0] = true;
      if (read.cycle == credit) seen_edge[1] = true;
    }
    std::printf("%s: rst_n low %u cycles, first credits %llu cycles after reset, INIT_DONE read 0 in cycle %+lld "
                "and 1 in cycle %+lld from them\n",
                where.c_str(), round.low_cycles, (unsigned long long)(credit - tb.reset_end()),
                (long long)(int64_t(last_clear) - int64_t(credit)), (long long)(int64_t(first_set) - int64_t(credit)));
    if (!tb.wait_init()) break;
  }
  if (tb.ok() && !(seen_edge[0] && seen_edge[1])) {
    tb.fail("no round read STATUS in the cycle before the first credit and one in its cycle");
  }
  std::printf("%llu checks\n", (unsigned long long)checks);
  if (checks == 0) tb.fail("no check made");
  return tb.finish();
}

// DUEL_SEL IN MODE 3
// Misses of new lines in the leader sets of one partition, from partitions 0
// to 7, and a selector count kept beside the model's.
constexpr uint8_t kDuelPartition = 5;

struct Leaders {
  std::vector<unsigned> learned;
  std::vector<unsigned> srrip;
};

Leaders leaders_of(const RefModel& model, unsigned partition) {
  Leaders sets;
  for (unsigned set = 0; set < model.sets(); ++set) {
    if (model.sampler_slot(set) >= 0) continue;
    if (model.learned_leader(set, partition)) sets.learned.push_back(set);
    if (model.srrip_leader(set, partition)) sets.srrip.push_back(set);
  }
  return sets;
}

bool leader_misses(Exact& bench, const std::vector<unsigned>& sets, unsigned count, std::set<uint64_t>& used) {
  Rng& rng = bench.tb.rng();
  static const uint8_t kOpcodes[] = {kOpRead, kOpWriteFull, kOpWritePartial};
  for (unsigned i = 0; i < count && bench.tb.ok(); ++i) {
    unsigned set = sets[rng.below(sets.size())];
    Request request = make_request(rng, kOpcodes[rng.below(3)], new_lines(rng, set, 1, used)[0],
                                   uint8_t(rng.below(8)));
    bench.access(request);
    bench.check(!bench.runner.last().hit, "model: a new line hit in set " + std::to_string(set));
  }
  return bench.tb.ok();
}

bool expect_selector(Exact& bench, const std::string& where, unsigned expected) {
  bench.check(bench.model.selector(kDuelPartition) == expected,
              where + ": model DUEL_SEL[5] " + std::to_string(bench.model.selector(kDuelPartition)) + ", expected " +
                  std::to_string(expected));
  bool good = bench.check_reg(where + ": DUEL_SEL[5]", SFL_DUEL_SEL_OFFSET(kDuelPartition), expected);
  std::printf("%s: DUEL_SEL[5] %u\n", where.c_str(), expected);
  ++bench.checks;
  return bench.runner.compare_counters() && good;
}

// A set that leads for no partition, probed by partition 5. Learned evicts
// the 16th line and SRRIP the first (every line at RRPV 2, lowest way).
bool follower_probe(Exact& bench, Policy expected, std::set<uint64_t>& used, unsigned start) {
  RefModel& model = bench.model;
  unsigned set = start % model.sets();
  auto leads = [&](unsigned s) {
    for (unsigned p = 0; p < kPartitions; ++p) {
      if (model.learned_leader(s, p) || model.srrip_leader(s, p)) return true;
    }
    return model.sampler_slot(s) >= 0;
  };
  while (leads(set)) set = (set + 1) % model.sets();
  Probe probe;
  if (!probe_set(bench, set, kDuelPartition, used, &probe)) return false;
  const Outcome& out = bench.runner.last();
  uint64_t victim = expected == Policy::kLearned ? probe.lines[kWays - 1] : probe.lines[0];
  return bench.check(out.policy == expected && probe.victim == victim,
                     std::string("follower set ") + std::to_string(set) + ": model policy " +
                         (out.policy == Policy::kLearned ? "learned" : "SRRIP") + ", expected " +
                         (expected == Policy::kLearned ? "learned" : "SRRIP"));
}

bool spec_duel_sel_mode3(const CaseArgs& args) {
  Exact bench(args);
  TopTb& tb = bench.tb;
  RefModel& model = bench.model;
  if (!tb.wait_init()) return bench.finish();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;
  Leaders sets = leaders_of(model, kDuelPartition);
  bench.check(sets.learned.size() >= 16 && sets.srrip.size() >= 16, "too few unsampled leader sets");
  unsigned selector = SFL_DUEL_SEL_RESET;

  // Mode 3 moves the selector both ways, and followers take its policy
  bench.commit_mode(3);
  bench.check_reg("POLICY in mode 3", SFL_POLICY_OFFSET, 3, SFL_POLICY_MODE_MASK);
  leader_misses(bench, sets.learned, 24, used);
  selector += 24;
  expect_selector(bench, "mode 3, learned leaders", selector);
  follower_probe(bench, Policy::kSrrip, used, 400);
  leader_misses(bench, sets.srrip, 48, used);
  selector -= 48;
  expect_selector(bench, "mode 3, SRRIP leaders", selector);
  follower_probe(bench, Policy::kLearned, used, 1300);

  // Modes 1 and 2 leave it, mode 0 moves it
  bench.commit_mode(kModeForceSrrip);
  leader_misses(bench, sets.learned, 16, used);
  expect_selector(bench, "mode 1", selector);
  bench.commit_mode(kModeForceLearned);
  leader_misses(bench, sets.srrip, 16, used);
  expect_selector(bench, "mode 2", selector);
  bench.commit_mode(kModeDueling);
  leader_misses(bench, sets.learned, 16, used);
  selector += 16;
  expect_selector(bench, "mode 0", selector);

  // Mode 3 with SRRIP_FORCE set by a correctable predictor error on a hit
  bench.commit_mode(3);
  uint64_t line = 0;
  for (unsigned set : sets.learned) {
    for (unsigned way = 0; way < kWays && !line; ++way) {
      const LineState& state = model.line(set, way);
      if (state.valid) line = model.line_addr_of(state.tag, set);
    }
  }
  Request hit = make_request(rng, kOpRead, line, kDuelPartition);
  unsigned index = model.predictor_index(kDuelPartition, true, hit.signature, false);
  bench.check(backdoor::inject_predictor_error(0, index, 1, rng.next()), "inject_predictor_error refused");
  bench.access(hit);
  bench.check(bench.runner.last().hit, "model: the error lookup was not a hit");
  bench.check_reg("STATUS after the predictor error", SFL_STATUS_OFFSET,
                  SFL_STATUS_INIT_DONE | SFL_STATUS_SRRIP_FORCE);
  model.set_predictor_ecc_force(true);
  leader_misses(bench, sets.learned, 16, used);
  expect_selector(bench, "mode 3 with SRRIP_FORCE", selector);

  // Cleared again, it moves
  MaintCommand flush;
  flush.op = MaintOp::kPredictorFlush;
  flush.group = model.active().part_group[kDuelPartition];
  bench.check(bench.runner.maintain(flush), "PRED_FLUSH after the error");
  tb.write_reg(SFL_STATUS_OFFSET, SFL_STATUS_SRRIP_FORCE);
  tb.write_reg(SFL_ERR_INFO_OFFSET, SFL_ERR_INFO_VALID);
  tb.write_reg(SFL_ERR_STATUS_OFFSET, SFL_ERR_STATUS_MASK);
  model.set_predictor_ecc_force(false);
  bench.check_reg("STATUS after the W1C", SFL_STATUS_OFFSET, SFL_STATUS_INIT_DONE);
  leader_misses(bench, sets.learned, 16, used);
  selector += 16;
  expect_selector(bench, "mode 3 after SRRIP_FORCE", selector);
  return bench.finish();
}

const CaseEntry kSpecCases[] = {
    {"spec_victim_before_aging", 0x5f1c9101, spec_victim_before_aging},
    {"spec_bypass_before_aging", 0x5f1c9102, spec_bypass_before_aging},
    {"spec_sweep_access_count", 0x5f1c9103, spec_sweep_access_count},
    {"spec_init_done_credits", 0x5f1c9104, spec_init_done_credits},
    {"spec_duel_sel_mode3", 0x5f1c9105, spec_duel_sel_mode3},
};

const int kRegistered = register_cases(kSpecCases, sizeof(kSpecCases) / sizeof(kSpecCases[0]));

}  // namespace
}  // namespace sfl
