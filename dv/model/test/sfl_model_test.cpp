#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "sfl_data_checker.h"
#include "sfl_policy_sim.h"
#include "sfl_ref_model.h"
#include "sfl_trace_gen.h"

using namespace sfl;

// CHECK HELPERS
static unsigned passed = 0;
static unsigned failed = 0;

static void check(bool condition, const std::string& name) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name.c_str());
  }
}

template <typename A, typename B>
static void check_eq(const A& observed, const B& expected, const std::string& name) {
  bool same = observed == static_cast<A>(expected);
  if (same) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s: observed %lld expected %lld\n", name.c_str(), (long long)observed,
                (long long)expected);
  }
}

// Line k of set 0 for the slice hash: LA[S-1:0] equals LA[2S-1:S]
static uint64_t same_set_line(uint64_t k, unsigned set_bits, unsigned set = 0) {
  uint64_t mask = (1ull << set_bits) - 1;
  return (k << set_bits) | ((k ^ set) & mask);
}

static Request read_request(uint64_t line_addr, unsigned partition = 0, uint16_t signature = 0) {
  Request request;
  request.opcode = kOpRead;
  request.line_addr = line_addr;
  request.partition = uint8_t(partition);
  request.signature = signature;
  return request;
}

static Request write_request(uint8_t opcode, uint64_t line_addr, const LineData& data,
                             uint64_t byte_en = kAllBytes, unsigned partition = 0) {
  Request request;
  request.opcode = opcode;
  request.line_addr = line_addr;
  request.partition = uint8_t(partition);
  request.wdata = data;
  request.byte_en = byte_en;
  return request;
}

// Sets every way of a set valid with the given owner, clean.
static void fill_set(RefModel& model, unsigned set, unsigned owner, uint64_t first_tag) {
  for (unsigned way = 0; way < kWays; ++way) {
    LineState& state = model.line(set, way);
    state = LineState{};
    state.valid = true;
    state.partition = uint8_t(owner);
    state.tag = first_tag + way;
    state.rrpv = 2;
  }
  model.recount_occupancy();
}

// BRUTE-FORCE OPTIMUM
// Fewest misses over every choice of victim or bypass, for one set.
static unsigned brute_force_optimum(const std::vector<uint64_t>& lines, unsigned ways) {
  std::map<std::pair<size_t, std::vector<uint64_t>>, unsigned> memo;
  std::function<unsigned(size_t, std::vector<uint64_t>)> best = [&](size_t position,
                                                                      std::vector<uint64_t> resident) {
    if (position == lines.size()) return 0u;
    std::sort(resident.begin(), resident.end());
    auto key = std::make_pair(position, resident);
    auto found = memo.find(key);
    if (found != memo.end()) return found->second;
    uint64_t line = lines[position];
    unsigned result;
    if (std::find(resident.begin(), resident.end(), line) != resident.end()) {
      result = best(position + 1, resident);
    } else {
      result = 1 + best(position + 1, resident);
      if (resident.size() < ways) {
        auto grown = resident;
        grown.push_back(line);
        result = std::min(result, 1 + best(position + 1, grown));
      } else {
        for (size_t i = 0; i < resident.size(); ++i) {
          auto swapped = resident;
          swapped[i] = line;
          result = std::min(result, 1 + best(position + 1, swapped));
        }
      }
    }
    memo[key] = result;
    return result;
  };
  return best(0, {});
}

static void test_min_against_brute_force() {
  Rng rng(0x5f1a00a1);
  for (unsigned trial = 0; trial < 60; ++trial) {
    unsigned ways = 1 + trial % 3;
    unsigned distinct = ways + 1 + unsigned(rng.below(4));
    size_t length = 8 + size_t(rng.below(8));
    std::vector<uint64_t> lines;
    for (size_t i = 0; i < length; ++i) lines.push_back(same_set_line(rng.below(distinct), 0));
    unsigned expected = brute_force_optimum(lines, ways);
    check_eq(min_misses(lines, 0, ways), expected,
             "MIN equals brute force, trial " + std::to_string(trial));
  }

  // Two sets: MIN is the sum of the per-set optima
  for (unsigned trial = 0; trial < 20; ++trial) {
    unsigned ways = 2;
    std::vector<uint64_t> lines;
    std::vector<uint64_t> per_set[2];
    for (size_t i = 0; i < 14; ++i) {
      unsigned set = unsigned(rng.below(2));
      uint64_t line = same_set_line(rng.below(5), 1, set);
      lines.push_back(line);
      per_set[plain_set_index(line, 1)].push_back(line);
    }
    unsigned expected = brute_force_optimum(per_set[0], ways) + brute_force_optimum(per_set[1], ways);
    check_eq(min_misses(lines, 1, ways), expected, "MIN two sets, trial " + std::to_string(trial));
  }

  // Cyclic over five lines in four ways: the optimum keeps four and misses
  // one line per pass after the cold misses.
  std::vector<uint64_t> loop;
  for (unsigned pass = 0; pass < 4; ++pass) {
    for (unsigned k = 0; k < 5; ++k) loop.push_back(same_set_line(k, 0));
  }
  check_eq(min_misses(loop, 0, 4), 5 + 3, "MIN cyclic five lines four ways");
}

// LRU BY HAND
static void test_lru_by_hand() {
  // Two ways: A B A C B A. A miss, B miss, A hit, C miss evicts B, B miss
  // evicts A, A miss evicts C: five misses.
  std::vector<uint64_t> small = {same_set_line(1, 4), same_set_line(2, 4), same_set_line(1, 4),
                                 same_set_line(3, 4), same_set_line(2, 4), same_set_line(1, 4)};
  check_eq(lru_misses(small, 4, 2), 5, "LRU two ways A B A C B A");

  // Sixteen ways, 17 lines in one set twice round: every access misses
  std::vector<uint64_t> loop17;
  for (unsigned pass = 0; pass < 2; ++pass) {
    for (unsigned k = 0; k < 17; ++k) loop17.push_back(same_set_line(k, 4));
  }
  check_eq(lru_misses(loop17, 4), 34, "LRU 17-line loop in 16 ways");

  // 16 lines twice round: only the cold misses
  std::vector<uint64_t> loop16;
  for (unsigned pass = 0; pass < 2; ++pass) {
    for (unsigned k = 0; k < 16; ++k) loop16.push_back(same_set_line(k, 4));
  }
  check_eq(lru_misses(loop16, 4), 16, "LRU 16-line loop in 16 ways");

  // Re-touching line 0 before line 16 makes line 1 the victim, so line 0 hits
  std::vector<uint64_t> touched = loop16;
  touched.resize(16);
  touched.push_back(same_set_line(0, 4));
  touched.push_back(same_set_line(16, 4));
  touched.push_back(same_set_line(0, 4));
  touched.push_back(same_set_line(1, 4));
  check_eq(lru_misses(touched, 4), 16 + 1 + 1, "LRU keeps the touched line");
}

// SRRIP BY HAND
static void test_srrip_by_hand() {
  const unsigned bits = 6;
  RefModel model(bits);
  model.shadow().policy_mode = kModeForceSrrip;
  model.commit();

  // Sixteen cold misses fill ways 0 to 15 in order at RRPV 2
  for (unsigned k = 0; k < 16; ++k) {
    Outcome out = model.access(read_request(same_set_line(k, bits)));
    check(!out.hit && out.victim_way == int(k) && !out.victim_valid,
          "SRRIP cold fill takes invalid way " + std::to_string(k));
  }
  check_eq(model.line(0, 7).rrpv, 2, "SRRIP insertion at RRPV 2");

  // A hit on line 3 sets RRPV 0
  Outcome hit = model.access(read_request(same_set_line(3, bits)));
  check(hit.hit && hit.hit_way == 3, "SRRIP hit on way 3");
  check_eq(model.line(0, 3).rrpv, 0, "SRRIP hit sets RRPV 0");

  // Miss: largest RRPV is 2, so the set ages by 1. Way 3 goes to 1, the
  // others to 3, and way 0 is the lowest at 3.
  Outcome miss = model.access(read_request(same_set_line(16, bits)));
  check(miss.victim_way == 0 && miss.victim_valid, "SRRIP victim after aging is way 0");
  check_eq(model.line(0, 0).rrpv, 2, "SRRIP new line at RRPV 2");
  check_eq(model.line(0, 3).rrpv, 1, "SRRIP aged hit line to 1");
  check_eq(model.line(0, 1).rrpv, 3, "SRRIP aged line to 3");
  check_eq(model.line(0, 15).rrpv, 3, "SRRIP aged way 15 to 3");

  // Next miss: way 1 is at 3 already, no aging
  Outcome second = model.access(read_request(same_set_line(17, bits)));
  check(second.victim_way == 1, "SRRIP second victim way 1");
  check_eq(model.line(0, 3).rrpv, 1, "SRRIP no aging when the largest is 3");
  check_eq(model.line(0, 0).rrpv, 2, "SRRIP way 0 stays 2");

  // Line 0 was evicted, line 3 is still resident
  check(model.find_way(same_set_line(0, bits)) < 0, "SRRIP line 0 evicted");
  check_eq(model.find_way(same_set_line(3, bits)), 3, "SRRIP line 3 kept");

  // Plain SRRIP agrees: 16 cold, hit, 2 misses, then line 3 hits and line 0 misses
  std::vector<uint64_t> lines;
  for (unsigned k = 0; k < 16; ++k) lines.push_back(same_set_line(k, bits));
  lines.push_back(same_set_line(3, bits));
  lines.push_back(same_set_line(16, bits));
  lines.push_back(same_set_line(17, bits));
  lines.push_back(same_set_line(3, bits));
  lines.push_back(same_set_line(0, bits));
  check_eq(srrip_misses(lines, bits), 16 + 2 + 1, "plain SRRIP hand sequence");

  // Ties: every line at RRPV 3 goes to the lowest eligible way
  RefModel ties(bits);
  ties.shadow().policy_mode = kModeForceSrrip;
  ties.shadow().way_mask[0] = 0xfff0;
  ties.commit();
  fill_set(ties, 0, 0, 100);
  for (unsigned way = 0; way < kWays; ++way) ties.line(0, way).rrpv = 3;
  Outcome tie = ties.access(read_request(same_set_line(200, bits)));
  check_eq(tie.victim_way, 4, "SRRIP tie goes to lowest eligible way");
}

// PLAIN SRRIP AGAINST THE MODEL
static void test_srrip_cross_check() {
  const unsigned bits = 6;
  Trace traces[] = {
      make_cyclic(bits, 1.25, 4),
      make_stream_over_resident(bits, 0.5, 0.5, capacity_lines(bits) * 8),
      make_imbalanced(bits, capacity_lines(bits) * 8),
  };
  for (const auto& trace : traces) {
    check_eq(model_misses(trace, kModeForceSrrip), srrip_misses(trace_lines(trace), bits),
             "model SRRIP equals plain SRRIP on " + trace.name);
  }
}

// TRACE FAMILIES
static void test_traces() {
  const unsigned bits = 7;
  uint64_t capacity = capacity_lines(bits);
  RefModel folding(bits);

  // Fixed seeds give the same trace every time
  Trace first = make_stream_over_resident(bits, 0.5, 0.5, capacity * 4);
  Trace second = make_stream_over_resident(bits, 0.5, 0.5, capacity * 4);
  bool same = first.records.size() == second.records.size();
  for (size_t i = 0; same && i < first.records.size(); ++i) {
    same = first.records[i].line_addr == second.records[i].line_addr &&
           first.records[i].signature == second.records[i].signature;
  }
  check(same, "generators are deterministic");
  check_eq(first.seed, kSeedStreamOverResident, "trace carries its named seed");

  // The 1.25x loop puts exactly 20 lines in every set
  Trace loop = make_cyclic(bits, 1.25, 1);
  std::vector<std::set<uint64_t>> per_set(1u << bits);
  for (const auto& record : loop.records) per_set[plain_set_index(record.line_addr, bits)].insert(record.line_addr);
  bool twenty = true;
  for (const auto& lines : per_set) twenty = twenty && lines.size() == 20;
  check(twenty, "1.25x loop: 20 distinct lines in every set");

  // Partitions and signatures are carried
  Trace mix = make_imbalanced(bits, capacity * 4);
  std::map<unsigned, uint64_t> share;
  std::set<uint16_t> signatures;
  for (const auto& record : mix.records) {
    ++share[record.partition];
    signatures.insert(record.signature);
  }
  check(share.size() == 4 && share[0] > share[1] && share[1] > share[2], "imbalanced shares by partition");
  check_eq(signatures.size(), 8u, "imbalanced: two signatures per partition");

  // Aliased stream signatures fold onto the loop's entries
  Trace aliased = make_aliased(folding, bits, capacity * 2);
  std::map<unsigned, std::set<uint16_t>> by_index;
  for (const auto& record : aliased.records) {
    by_index[folding.predictor_index(0, false, record.signature, false)].insert(record.signature);
  }
  bool folded = !by_index.empty();
  for (const auto& [index, group] : by_index) folded = folded && group.size() == 2;
  check(folded, "aliased: two signatures per predictor entry");

  // MIN is a lower bound for every policy on every family
  Trace traces[] = {
      make_cyclic(bits, 1.25, 4),          make_stream(bits, capacity * 2),
      make_alternating(bits, 4, capacity), make_aliased(folding, bits, capacity * 4),
      make_imbalanced(bits, capacity * 4), make_stream_over_resident(bits, 0.5, 0.5, capacity * 4),
  };
  for (const auto& trace : traces) {
    PolicyMisses misses = all_policies(trace);
    check(misses.min <= misses.lru && misses.min <= misses.srrip && misses.min <= misses.learned &&
              misses.min <= misses.dueling,
          "MIN lower bound on " + trace.name);
    check(misses.lru <= misses.accesses && misses.min > 0, "miss counts in range on " + trace.name);
  }
  PolicyMisses stream = all_policies(make_stream(bits, capacity * 2));
  check_eq(stream.min, stream.accesses, "a stream misses every access, even under MIN");
}

// LEARNED POLICY
static void test_distance_clamps() {
  // Stored ETR is distance >> 3 clamped at 7, bypass value 8 from distance 96 and 0 below
  check_eq(RefModel::etr_from_distance(56), 7, "ETR at distance 56");
  check_eq(RefModel::etr_from_distance(64), 7, "ETR at distance 64");
  check_eq(RefModel::etr_from_distance(72), 7, "ETR at distance 72");
  check_eq(RefModel::etr_from_distance(127), 7, "ETR at distance 127");
  check_eq(RefModel::etr_from_distance(7), 0, "ETR at distance 7");
  check_eq(RefModel::etr_from_distance(8), 1, "ETR at distance 8");
  check_eq(RefModel::bypass_value(56), 0, "bypass value at 56");
  check_eq(RefModel::bypass_value(64), 0, "bypass value at 64");
  check_eq(RefModel::bypass_value(95), 0, "bypass value at 95");
  check_eq(RefModel::bypass_value(96), 8, "bypass value at 96");
  check_eq(RefModel::bypass_value(127), 8, "bypass value at 127");

  // Through the model: fills at each distance, then the bypass decision
  // against a full set of lines at ETR 7.
  const unsigned bits = 6;
  const uint8_t distances[4] = {64, 95, 96, 127};
  const bool bypassed[4] = {false, false, true, true};
  for (unsigned i = 0; i < 4; ++i) {
    RefModel model(bits);
    model.shadow().policy_mode = kModeForceLearned;
    model.commit();
    uint16_t signature = 0x123;
    unsigned miss_index = model.predictor_index(0, false, signature, false);
    model.predictor(miss_index) = distances[i];
    Outcome fill = model.access(read_request(same_set_line(1, bits), 0, signature));
    check_eq(model.line(0, unsigned(fill.victim_way)).etr, 7,
             "fill ETR at distance " + std::to_string(distances[i]));

    fill_set(model, 0, 0, 500);
    for (unsigned way = 0; way < kWays; ++way) model.line(0, way).etr = 7;
    Outcome miss = model.access(read_request(same_set_line(900, bits), 0, signature));
    check_eq(miss.bypass, bypassed[i], "bypass at distance " + std::to_string(distances[i]));

    // A line overdue at -8 is never beaten by the clamped value 8
    fill_set(model, 0, 0, 500);
    for (unsigned way = 0; way < kWays; ++way) model.line(0, way).etr = 7;
    model.line(0, 9).etr = -8;
    Outcome overdue = model.access(read_request(same_set_line(901, bits), 0, signature));
    check(!overdue.bypass && overdue.victim_way == 9,
          "no bypass over a line at -8, distance " + std::to_string(distances[i]));
  }
}

static void test_etr_saturation_and_ties() {
  const unsigned bits = 6;
  RefModel model(bits);
  model.shadow().policy_mode = kModeForceLearned;
  model.commit();
  fill_set(model, 0, 0, 1000);
  for (unsigned way = 0; way < kWays; ++way) model.line(0, way).etr = -7;
  uint16_t signature = 0x0a5;
  unsigned hit_index = model.predictor_index(0, true, signature, false);
  model.predictor(hit_index) = 16;  // ETR 2 on every hit

  // Eight hits on way 5: the eighth ages every other valid line by one
  uint64_t line5 = model.line_addr_of(1005, 0);
  for (unsigned i = 0; i < 7; ++i) model.access(read_request(line5, 0, signature));
  check_eq(model.line(0, 4).etr, -7, "no aging before the eighth access");
  model.access(read_request(line5, 0, signature));
  check_eq(model.line(0, 4).etr, -8, "eighth access ages to -8");
  // Every set is sampled at S=6, so hits 2 to 8 each train the hit entry with
  // distance 1 after their lookup: 16 down to 9. The eighth lookup read 10.
  check_eq(model.predictor(hit_index), 9, "seven trainings with distance 1 from 16");
  check_eq(model.line(0, 5).etr, 1, "accessed line refreshed from its lookup, not aged");

  // Eight more: saturation at -8
  for (unsigned i = 0; i < 8; ++i) model.access(read_request(line5, 0, signature));
  check_eq(model.line(0, 4).etr, -8, "ETR saturates at -8");
  check_eq(model.line(0, 0).etr, -8, "way 0 saturated at -8");

  // All others tie at |ETR| 8 and negative: the lowest way goes
  unsigned miss_index = model.predictor_index(0, false, signature, false);
  model.predictor(miss_index) = 127;
  Outcome miss = model.access(read_request(model.line_addr_of(2000, 0), 0, signature));
  check(!miss.bypass, "value 8 does not beat a line at -8");
  check_eq(miss.victim_way, 0, "tie at -8 goes to the lowest way");

  // Equal magnitude: the negative ETR goes before the positive one
  fill_set(model, 0, 0, 3000);
  for (unsigned way = 0; way < kWays; ++way) model.line(0, way).etr = 1;
  model.line(0, 4).etr = 5;
  model.line(0, 9).etr = -5;
  model.predictor(miss_index) = 0;
  Outcome negative = model.access(read_request(model.line_addr_of(4000, 0), 0, signature));
  check_eq(negative.victim_way, 9, "tie in magnitude goes to the negative ETR");

  // Equal ETR: the lowest way
  fill_set(model, 0, 0, 5000);
  for (unsigned way = 0; way < kWays; ++way) model.line(0, way).etr = 0;
  model.line(0, 3).etr = -6;
  model.line(0, 7).etr = -6;
  Outcome lowest = model.access(read_request(model.line_addr_of(6000, 0), 0, signature));
  check_eq(lowest.victim_way, 3, "equal ETR goes to the lowest way");

  // Largest magnitude wins over a smaller negative value
  fill_set(model, 0, 0, 7000);
  for (unsigned way = 0; way < kWays; ++way) model.line(0, way).etr = -2;
  model.line(0, 11).etr = 6;
  Outcome largest = model.access(read_request(model.line_addr_of(8000, 0), 0, signature));
  check_eq(largest.victim_way, 11, "largest absolute ETR goes first");
}

static void test_learned_rules() {
  const unsigned bits = 6;
  uint16_t signature = 0x3c;

  // Ranking uses the state before this access ages the set. With the count
  // at 7 this access wraps it: +2 outranks -1 before aging, although after
  // aging -2 would outrank +1.
  RefModel model(bits);
  model.shadow().policy_mode = kModeForceLearned;
  model.commit();
  fill_set(model, 0, 0, 100);
  for (unsigned way = 0; way < kWays; ++way) model.line(0, way).etr = 0;
  model.line(0, 2).etr = 2;
  model.line(0, 5).etr = -1;
  model.access_count(0) = 7;
  unsigned miss_index = model.predictor_index(0, false, signature, false);
  model.predictor(miss_index) = 0;
  Outcome out = model.access(read_request(model.line_addr_of(900, 0), 0, signature));
  check_eq(out.victim_way, 2, "victim ranked before the aging of its own access");
  check_eq(model.line(0, 5).etr, -2, "the wrapping access ages the set");
  check_eq(model.line(0, 2).etr, 0, "the new line gets its predicted ETR");
  check_eq(model.access_count(0), 0, "count wraps to 0");

  // Writes and stashes are never bypassed by prediction
  fill_set(model, 0, 0, 200);
  for (unsigned way = 0; way < kWays; ++way) model.line(0, way).etr = 0;
  model.predictor(miss_index) = 127;
  Request write = write_request(kOpWriteFull, model.line_addr_of(901, 0), pattern_line(1, 1));
  write.signature = signature;
  Outcome written = model.access(write);
  check(written.allocated && !written.bypass && !written.write_through, "write miss allocates");
  Outcome bypassed = model.access(read_request(model.line_addr_of(902, 0), 0, signature));
  check(bypassed.bypass && !bypassed.allocated, "read miss with value 8 over ETR 0 bypassed");
  check(bypassed.rsp == pattern_line(model.line_addr_of(902, 0)), "bypass returns memory data");

  // Bypass enable clear: the read allocates
  model.shadow().bypass_enable = false;
  model.commit();
  Outcome kept = model.access(read_request(model.line_addr_of(903, 0), 0, signature));
  check(!kept.bypass && kept.allocated, "no bypass with bypass enable clear");

  // SRRIP never bypasses by prediction
  model.shadow().bypass_enable = true;
  model.shadow().policy_mode = kModeForceSrrip;
  model.commit();
  Outcome srrip = model.access(read_request(model.line_addr_of(904, 0), 0, signature));
  check(!srrip.bypass && srrip.allocated, "SRRIP does not bypass");

  // Training through the sampler: a line reused after 20 accesses moves its
  // miss entry from the reset value 96 toward 20 by (96 - 20) >> 4 = 4
  RefModel trained(bits);
  trained.shadow().policy_mode = kModeForceLearned;
  trained.commit();
  unsigned set = 3;
  uint16_t loop_signature = 0x44;
  unsigned loop_index = trained.predictor_index(0, false, loop_signature, false);
  for (unsigned k = 0; k < 20; ++k) {
    trained.access(read_request(trained.line_addr_of(50 + k, set), 0, loop_signature));
  }
  check_eq(trained.predictor(loop_index), 96, "no training before the first reuse");
  trained.access(read_request(trained.line_addr_of(50, set), 0, loop_signature));
  check_eq(trained.predictor(loop_index), 92, "reuse after 20 accesses trains 96 to 92, a step of (96 - 20) >> 4");
}

static void test_invalid_priority() {
  const unsigned bits = 6;
  for (uint8_t mode : {kModeForceSrrip, kModeForceLearned}) {
    RefModel model(bits);
    model.shadow().policy_mode = mode;
    model.commit();
    fill_set(model, 0, 0, 100);
    for (unsigned way = 0; way < kWays; ++way) {
      model.line(0, way).etr = -8;
      model.line(0, way).rrpv = 3;
    }
    model.line(0, 6).valid = false;
    model.line(0, 12).valid = false;
    model.line(0, 6).etr = 0;
    model.line(0, 6).rrpv = 0;
    model.recount_occupancy();
    uint16_t signature = 0x77;
    model.predictor(model.predictor_index(0, false, signature, false)) = 127;
    Outcome out = model.access(read_request(model.line_addr_of(900, 0), 0, signature));
    std::string name = mode == kModeForceSrrip ? "SRRIP" : "learned";
    check(!out.bypass && out.victim_way == 6 && !out.victim_valid,
          name + " takes the lowest invalid way first");

    // An invalid way outside the mask is not eligible, a valid one inside is
    model.shadow().way_mask[0] = 0xffff & ~(1u << 12);
    model.commit();
    Outcome next = model.access(read_request(model.line_addr_of(901, 0), 0, signature));
    check(next.victim_way != 12, name + " skips an invalid way outside the mask");
  }

  // An uncorrectable tag error makes the way count as invalid
  RefModel model(bits);
  model.shadow().policy_mode = kModeForceSrrip;
  model.commit();
  fill_set(model, 0, 3, 100);
  model.inject_tag_uncorrectable(0, 10);
  Outcome out = model.access(read_request(model.line_addr_of(110, 0), 3));
  check(!out.hit && out.victim_way == 10 && !out.victim_valid,
        "uncorrectable tag error: no hit, way taken as invalid");
  check_eq(model.occupancy(3), 16, "uncorrectable tag: occupancy decremented then refilled");
}

// UNCORRECTABLE TAGS AND PREDICTOR ENTRIES
static void test_uncorrectable() {
  const unsigned bits = 6;
  RefModel model(bits);
  model.shadow().policy_mode = kModeForceSrrip;
  model.commit();
  fill_set(model, 0, 3, 100);

  // One way per operation, the raw fields pick the counter
  model.inject_tag_uncorrectable(0, 2, true, 5);
  model.inject_tag_uncorrectable(0, 9, true, 3);
  Outcome out = model.access(read_request(model.line_addr_of(109, 0), 3));
  check(!out.hit && out.victim_way == 2, "lowest uncorrectable way handled and refilled");
  check_eq(model.uncorrectable_ways(0), 1u << 9, "higher uncorrectable way left for later");
  check_eq(model.occupancy(3), 17, "raw partition 5 at zero is not decremented, owner 3 gains");
  check_eq(model.occupancy(5), 0, "decrement saturates at zero");
  model.access(read_request(model.line_addr_of(100, 0), 3));
  check_eq(model.uncorrectable_ways(0), 0, "second access handles the higher way");
  check_eq(model.occupancy(3), 16, "raw partition 3 decremented");

  // An invalid raw valid bit leaves every counter alone
  model.inject_tag_uncorrectable(0, 4, false, 3);
  model.access(read_request(model.line_addr_of(100, 0), 3));
  check_eq(model.occupancy(3), 16, "raw valid clear: no decrement");

  // A mask that leaves out the lowest damaged way: the higher one is taken as
  // the victim, and the owner its raw fields name loses the line as well
  {
    RefModel masked(bits);
    masked.shadow().policy_mode = kModeForceSrrip;
    masked.shadow().way_mask[2] = uint16_t(0xffff & ~1u);
    masked.commit();
    fill_set(masked, 0, 3, 100);
    masked.line(0, 0).partition = 1;
    masked.line(0, 7).partition = 4;
    masked.recount_occupancy();
    masked.inject_tag_uncorrectable(0, 0, true, 1);
    masked.inject_tag_uncorrectable(0, 7, true, 4);
    Outcome taken = masked.access(read_request(masked.line_addr_of(300, 0), 2));
    check(!taken.hit && taken.victim_way == 7 && !taken.victim_valid,
          "masked request takes the higher damaged way as an invalid victim");
    check_eq(masked.uncorrectable_ways(0), 0, "both damaged ways gone after one access");
    check_eq(masked.occupancy(1), 0, "lowest damaged way handled");
    check_eq(masked.occupancy(4), 0, "owner of the overwritten damaged way decremented");
    check_eq(masked.occupancy(2), 1, "requester gains the line");
    check_eq(masked.occupancy(3), 14, "other owners unchanged");
  }

  // Lookups of an uncorrectable entry read the reset value until it is written
  unsigned index = model.predictor_index(0, false, 0x12, false);
  model.predictor(index) = 100;
  model.set_predictor_reset_value(24);
  model.inject_predictor_uncorrectable(index);
  check_eq(model.predictor_lookup(index), 24, "uncorrectable entry reads the reset value");
  MaintCommand flush;
  flush.op = MaintOp::kPredictorFlush;
  flush.group = 0;
  model.maintain(flush);
  model.predictor(index) = 90;
  check_eq(model.predictor_lookup(index), 90, "flush rewrites the entry");

  // Planted poison is expected in reads of a dirty line, and refused on a clean one
  DataChecker checker;
  const uint64_t line = 0x1234;
  check(!checker.poison_resident(line, 0x04), "poison refused on a line never written");
  LineData data = pattern_line(line, 7);
  checker.request(1, kOpWriteFull, line);
  checker.write_data(1, data, kAllBytes);
  checker.response(1, 1, LineData{}, false);
  check(checker.poison_resident(line, 0x04), "poison taken on a dirty line");
  LineData poisoned = data;
  poisoned.poison = 0x04;
  checker.request(2, kOpRead, line);
  checker.response(0, 2, poisoned, false);
  check_eq(checker.failures(), 0, "read with the planted granule poisoned passes");
  checker.request(3, kOpRead, line);
  checker.response(0, 3, data, false);
  check_eq(checker.failures(), 1, "read without the planted poison fails");

  // A second write-back of one version fails, also when a write was open at the first
  DataChecker twice;
  const uint64_t other = 0x5678;
  LineData first = pattern_line(other, 1);
  LineData second = pattern_line(other, 2);
  twice.request(1, kOpWriteFull, other);
  twice.write_data(1, first, kAllBytes);
  twice.request(2, kOpWriteFull, other);
  twice.write_data(2, second, kAllBytes);
  twice.memory_write(other, second, kAllBytes);
  check_eq(twice.failures(), 0, "write-back with the open write merged passes");
  twice.response(1, 1, LineData{}, false);
  twice.response(1, 2, LineData{}, false);
  twice.memory_write(other, second, kAllBytes);
  check_eq(twice.failures(), 1, "the same version written back again fails");
  twice.request(3, kOpWritePartial, other);
  twice.write_data(3, first, 0xff);
  twice.memory_write(other, merge_line(second, first, 0xff), kAllBytes);
  check_eq(twice.failures(), 1, "a write-back after a new write passes");
}

// ELIGIBILITY
static void test_eligibility() {
  const unsigned bits = 6;
  RefModel model(bits);
  model.shadow().policy_mode = kModeForceSrrip;
  model.shadow().way_mask[1] = 0x00ff;
  model.shadow().way_mask[2] = 0xff00;
  model.shadow().quota_min[1] = 8;
  model.commit();

  // Partition 1 owns ways 0 to 7 of set 0, partition 2 ways 8 to 15
  fill_set(model, 0, 1, 100);
  for (unsigned way = 8; way < kWays; ++way) model.line(0, way).partition = 2;
  model.recount_occupancy();
  check_eq(model.occupancy(1), 8, "partition 1 holds 8 lines");

  auto eligible_mask = [&](unsigned partition) {
    uint16_t mask = 0;
    for (unsigned way = 0; way < kWays; ++way) {
      if (model.eligible(0, way, partition)) mask |= uint16_t(1u << way);
    }
    return mask;
  };
  check_eq(eligible_mask(2), 0xff00, "partition 2 sees only its own mask");

  // Partition 2 also gets way 3, which partition 1 protects at its minimum
  model.shadow().way_mask[2] = 0xff08;
  model.commit();
  check_eq(eligible_mask(2), 0xff00, "line at owner minimum inside owner mask is protected");

  // Swap the masks: the protection holds only inside the owner's current mask
  model.shadow().way_mask[1] = 0xff00;
  model.shadow().way_mask[2] = 0x00ff;
  model.commit();
  check_eq(eligible_mask(2), 0x00ff, "after the swap partition 2 may take partition 1 lines");
  Outcome swap = model.access(read_request(model.line_addr_of(300, 0), 2));
  check(swap.victim_way == 0 && swap.victim_partition == 1,
        "after the swap the preferred victim is partition 1 line in way 0");

  // Requester at its maximum: only its own valid lines
  RefModel limit(bits);
  limit.shadow().policy_mode = kModeForceSrrip;
  limit.shadow().quota_max[4] = 4;
  limit.commit();
  for (unsigned way = 0; way < 4; ++way) {
    LineState& state = limit.line(0, way);
    state.valid = true;
    state.partition = way < 2 ? 4 : 5;
    state.tag = 700 + way;
    state.rrpv = 2;
  }
  LineState& other_set = limit.line(1, 0);
  other_set.valid = true;
  other_set.partition = 4;
  other_set.tag = 800;
  other_set.rrpv = 2;
  limit.line(2, 0) = other_set;
  limit.line(2, 0).tag = 801;
  limit.recount_occupancy();
  check_eq(limit.occupancy(4), 4, "partition 4 at its maximum of 4");
  uint16_t mask = 0;
  for (unsigned way = 0; way < kWays; ++way) {
    if (limit.eligible(0, way, 4)) mask |= uint16_t(1u << way);
  }
  check_eq(mask, 0x0003, "at maximum: own valid lines only, no invalid ways");
  Outcome own = limit.access(read_request(limit.line_addr_of(900, 0), 4));
  check(own.victim_way == 0 && own.victim_partition == 4, "at maximum: replaces its own line");
  check_eq(limit.occupancy(4), 4, "at maximum: occupancy unchanged by own replacement");

  // A set with none of its lines: a read bypasses, a write goes through
  Outcome bypass = limit.access(read_request(limit.line_addr_of(901, 3), 4));
  check(bypass.bypass && !bypass.allocated, "at maximum with no own line: read bypassed");
  LineData data = pattern_line(5, 9);
  Outcome through = limit.access(write_request(kOpWritePartial, limit.line_addr_of(902, 3), data,
                                               0x00000000ffff0000ull, 4));
  check(through.write_through && through.memory_writes.size() == 1 &&
            through.memory_writes[0].strobe == 0x00000000ffff0000ull,
        "at maximum with no own line: partial write through with its byte enables");

  // Owner over its maximum: its lines outside the requester's mask become eligible and preferred
  RefModel over(bits);
  over.shadow().policy_mode = kModeForceSrrip;
  over.shadow().way_mask[6] = 0x000f;
  over.shadow().way_mask[7] = 0xfff0;
  over.shadow().quota_max[7] = 3;
  over.commit();
  fill_set(over, 0, 6, 100);
  for (unsigned way = 4; way < kWays; ++way) over.line(0, way).partition = 7;
  for (unsigned way = 0; way < kWays; ++way) over.line(0, way).rrpv = way == 14 ? 3 : 0;
  over.recount_occupancy();
  Outcome preferred = over.access(read_request(over.line_addr_of(900, 0), 6));
  check(preferred.victim_way == 14 && preferred.victim_partition == 7,
        "owner over maximum: its line is eligible and preferred");

  // Disabled and reserved ways are never eligible
  RefModel ways(bits);
  ways.set_reserved(0, 0, true);
  check(!ways.eligible(0, 0, 0), "reserved way not eligible");
  check(ways.eligible(0, 1, 0), "free invalid way eligible");
  ways.way_disable_begin(1);
  check(!ways.eligible(0, 1, 0), "way being disabled not eligible");
  ways.way_disable_end(1);
  check(!ways.eligible(0, 1, 0), "disabled way not eligible");
  Outcome skip = ways.access(read_request(ways.line_addr_of(5, 0)));
  check_eq(skip.victim_way, 2, "fill skips reserved and disabled ways");
}

// PREDICTOR TRAINING AND SAMPLER
static void test_training() {
  check_eq(RefModel::td_update(32, 127), 37, "TD step 95 >> 4 = 5");
  check_eq(RefModel::td_update(32, 33), 33, "TD step at least 1 upward");
  check_eq(RefModel::td_update(32, 31), 31, "TD step at least 1 downward");
  check_eq(RefModel::td_update(32, 0), 30, "TD step 32 >> 4 = 2 downward");
  check_eq(RefModel::td_update(127, 127), 127, "TD no change at the sample");
  check_eq(RefModel::td_update(126, 127), 127, "TD saturates at 127");
  check_eq(RefModel::td_update(1, 0), 0, "TD saturates at 0");
  check_eq(RefModel::td_update(0, 127), 7, "TD from 0 toward 127");
}

static int first_sampled_set(const RefModel& model) {
  for (unsigned set = 0; set < model.sets(); ++set) {
    if (model.sampler_slot(set) >= 0) return int(set);
  }
  return -1;
}

static void test_sampler() {
  const unsigned bits = 8;
  RefModel model(bits);
  model.shadow().policy_mode = kModeForceSrrip;
  model.commit();
  model.set_training_log(true);

  // 64 sampled sets, each slot once
  std::set<int> slots;
  for (unsigned set = 0; set < model.sets(); ++set) {
    int slot = model.sampler_slot(set);
    if (slot >= 0) slots.insert(slot);
  }
  check_eq(slots.size(), 64u, "64 distinct sampled sets");

  int sampled = first_sampled_set(model);
  check(sampled >= 0, "a sampled set exists");
  unsigned set = unsigned(std::max(sampled, 0));
  uint16_t sig_x = 0x101;
  uint16_t sig_y = 0x202;
  uint64_t line_x = model.line_addr_of(40, set);
  uint64_t line_y = model.line_addr_of(41, set);
  unsigned index_x = model.predictor_index(0, false, sig_x, false);

  // Reuse after five accesses trains X's index with 5
  model.access(read_request(line_x, 0, sig_x));
  for (unsigned i = 0; i < 4; ++i) model.access(read_request(line_y, 0, sig_y));
  model.clear_training_log();
  model.access(read_request(line_x, 0, sig_x));
  bool trained_five = false;
  for (const auto& event : model.training_log()) {
    trained_five = trained_five || (event.predictor_index == index_x && event.sample == 5);
  }
  check(trained_five, "sampler trains the reuse distance 5");

  // Age 127: X was last seen at time 5. Y keeps hitting its own entry, so X
  // stays in the set until its age reaches 127, at time 132.
  unsigned hit_index_x = model.predictor_index(0, true, sig_x, false);
  unsigned steps_to_expiry = 0;
  bool expired = false;
  for (unsigned i = 0; i < 200 && !expired; ++i) {
    model.clear_training_log();
    model.access(read_request(line_y, 0, sig_y));
    ++steps_to_expiry;
    for (const auto& event : model.training_log()) {
      if (event.predictor_index == hit_index_x && event.sample == kNoReuse) expired = true;
    }
  }
  check(expired, "entry at age 127 trains with 127");
  check_eq(steps_to_expiry, 127u, "expiry exactly at age 127");

  // A full set replaces its oldest entry, training 127 when it never matched
  RefModel full(bits);
  full.shadow().policy_mode = kModeForceSrrip;
  full.commit();
  full.set_training_log(true);
  unsigned first_index = full.predictor_index(0, false, 0x300, false);
  full.access(read_request(full.line_addr_of(1000, set), 0, 0x300));
  for (unsigned k = 1; k < kSamplerEntries; ++k) {
    full.access(read_request(full.line_addr_of(1000 + k, set), 0, 0x400));
  }
  full.clear_training_log();
  full.access(read_request(full.line_addr_of(2000, set), 0, 0x400));
  check(full.training_log().size() == 1 && full.training_log()[0].predictor_index == first_index &&
            full.training_log()[0].sample == kNoReuse,
        "replacing a never-matched oldest entry trains 127");

  // The same after the oldest entry matched once: its index is now the one of
  // the matching access, a hit
  RefModel matched(bits);
  matched.shadow().policy_mode = kModeForceSrrip;
  matched.commit();
  matched.set_training_log(true);
  matched.access(read_request(matched.line_addr_of(1000, set), 0, 0x300));
  matched.access(read_request(matched.line_addr_of(1000, set), 0, 0x300));
  for (unsigned k = 1; k < kSamplerEntries; ++k) {
    matched.access(read_request(matched.line_addr_of(1000 + k, set), 0, 0x400));
  }
  matched.clear_training_log();
  matched.access(read_request(matched.line_addr_of(2000, set), 0, 0x400));
  unsigned hit_index = matched.predictor_index(0, true, 0x300, false);
  check(matched.training_log().size() == 1 && matched.training_log()[0].predictor_index == hit_index &&
            matched.training_log()[0].sample == kNoReuse,
        "replacing an oldest entry that matched trains its hit index with 127");

  // Accesses to a set that is not sampled train nothing
  unsigned unsampled = set + 1;
  while (model.sampler_slot(unsampled) >= 0) ++unsampled;
  model.clear_training_log();
  for (unsigned i = 0; i < 40; ++i) model.access(read_request(model.line_addr_of(3000 + i, unsampled)));
  check(model.training_log().empty(), "unsampled set trains nothing");

  // Rotation invalidates every entry and moves the sampled sets
  int before = first_sampled_set(model);
  model.maintain({MaintOp::kSamplerRotate});
  check(first_sampled_set(model) != before, "rotation moves the sampled sets");
  bool empty = true;
  for (unsigned slot = 0; slot < kSampledSets; ++slot) {
    for (const auto& entry : model.sampler_set(slot).entries) empty = empty && !entry.valid;
    empty = empty && model.sampler_set(slot).timestamp == 0;
  }
  check(empty, "rotation clears entries and timestamps");
}

static void test_indexing() {
  // fold = sig[7:0] ^ sig[11:8] ^ {pf, 7'b0}, index = {group, hit, fold}
  RefModel model(11);
  model.shadow().part_group[6] = 2;
  model.commit();
  check_eq(model.predictor_index(6, true, 0xabc, true), 1024 + 256 + 0x36,
           "index of 0xabc, prefetch, group 2, hit");
  check_eq(model.predictor_index(6, false, 0xabc, false), 1024 + 0xb6, "index of 0xabc, group 2, miss");
  check_eq(model.predictor_index(1, false, 0x00f, false), 512 + 15, "index of 0x00f, group 1, miss");

  // The prefetch flag counts for reads only
  Request write = write_request(kOpWriteFull, 0x4000, LineData{});
  write.prefetch = true;
  write.signature = 0x005;
  check_eq(model.access(write).predictor_index, 5, "write ignores the prefetch flag");
  Request read = read_request(0x4001, 0, 0x005);
  read.prefetch = true;
  check_eq(model.access(read).predictor_index, 0x85, "read prefetch folds into bit 7");

  // Sampled sets at S=11: s[10:6] = s[4:0] ^ key, slot s[5:0]
  check_eq(model.sampler_slot(455), 7, "S=11 key 0: set 455 sampled in slot 7");
  check_eq(model.sampler_slot(552), 40, "S=11 key 0: set 552 sampled in slot 40");
  check_eq(model.sampler_slot(456), -1, "S=11 key 0: set 456 not sampled");
  for (unsigned k = 0; k < 3; ++k) model.maintain({MaintOp::kSamplerRotate});
  check_eq(model.sampler_key(), 3, "three rotations give key 3");
  check_eq(model.sampler_slot(263), 7, "S=11 key 3: set 263 sampled in slot 7");
  check_eq(model.sampler_slot(455), -1, "S=11 key 3: set 455 no longer sampled");
  for (unsigned k = 0; k < 29; ++k) model.maintain({MaintOp::kSamplerRotate});
  check_eq(model.sampler_key(), 0, "S=11 key wraps modulo 32");
  RefModel small(8);
  check_eq(small.sampler_slot(85), 21, "S=8 key 0: set 85 sampled in slot 21");
  check_eq(small.sampler_slot(21), -1, "S=8 key 0: set 21 not sampled");
  for (unsigned k = 0; k < 4; ++k) small.maintain({MaintOp::kSamplerRotate});
  check_eq(small.sampler_key(), 0, "S=8 key wraps modulo 4");

  // Partial tag tag[11:0] ^ tag[23:12]: tags 0x001 and 0x1000 share an entry
  check_eq(model.partial_tag(model.line_addr_of(0x001, 455)), 0x001, "partial tag of 0x001");
  check_eq(model.partial_tag(model.line_addr_of(0x1000, 455)), 0x001, "partial tag of 0x1000");
  RefModel alias(11);
  alias.set_training_log(true);
  unsigned index_a = alias.predictor_index(0, false, 0x0aa, false);
  alias.access(read_request(alias.line_addr_of(0x001, 455), 0, 0x0aa));
  alias.access(read_request(alias.line_addr_of(0x002, 455), 0, 0x0bb));
  alias.access(read_request(alias.line_addr_of(0x003, 455), 0, 0x0bb));
  alias.clear_training_log();
  alias.access(read_request(alias.line_addr_of(0x1000, 455), 0, 0x0bb));
  check(alias.training_log().size() == 1 && alias.training_log()[0].predictor_index == index_a &&
            alias.training_log()[0].sample == 3,
        "aliasing partial tag matches and trains distance 3");
}

static void test_predictor_flush() {
  RefModel model(6);
  for (unsigned i = 0; i < kPredictorEntries; ++i) model.predictor(i) = uint8_t(i % 100);
  model.set_predictor_reset_value(100);
  model.maintain({MaintOp::kPredictorFlush, 0, 0, 0, 1});
  bool flushed = true;
  bool kept = true;
  for (unsigned i = 0; i < kPredictorEntries; ++i) {
    bool group1 = i >= 512 && i < 1024;
    if (group1) flushed = flushed && model.predictor(i) == 100;
    if (!group1) kept = kept && model.predictor(i) == i % 100;
  }
  check(flushed, "flush rewrites the 512 entries of group 1");
  check(kept, "flush keeps the other groups");
}

// SET DUELING
static void test_dueling() {
  for (unsigned bits : {8u, 11u}) {
    RefModel model(bits);
    unsigned learned = 0;
    unsigned srrip = 0;
    bool disjoint = true;
    for (unsigned p = 0; p < kPartitions; ++p) {
      for (unsigned set = 0; set < model.sets(); ++set) {
        learned += model.learned_leader(set, p);
        srrip += model.srrip_leader(set, p);
        disjoint = disjoint && !(model.learned_leader(set, p) && model.srrip_leader(set, p));
      }
    }
    check_eq(learned, 16 * 32u, "32 learned leaders per partition at S=" + std::to_string(bits));
    check_eq(srrip, 16 * 32u, "32 SRRIP leaders per partition at S=" + std::to_string(bits));
    check(disjoint, "no set leads both ways at S=" + std::to_string(bits));
  }

  // Worked by hand. S=11: region s[10:6], offset s[5:0], x = (region ^ {p,0})[4:0]
  RefModel full(11);
  check(full.learned_leader(195, 0) && full.srrip_leader(227, 0), "S=11 p=0 region 3 leaders 195, 227");
  check(full.learned_leader(201, 5) && full.srrip_leader(233, 5), "S=11 p=5 region 3 leaders 201, 233");
  check(!full.learned_leader(195, 5) && !full.srrip_leader(196, 0), "S=11 non-leaders");
  // S=8: region s[7:3], offset s[2:0], x = (region ^ {p,0})[1:0]
  RefModel small(8);
  check(small.learned_leader(50, 0) && small.srrip_leader(54, 0), "S=8 p=0 region 6 leaders 50, 54");
  check(small.learned_leader(48, 1) && small.srrip_leader(52, 1), "S=8 p=1 region 6 leaders 48, 52");

  const unsigned bits = 8;
  RefModel model(bits);
  unsigned learned_set = 0;
  unsigned srrip_set = 0;
  unsigned follower = 0;
  for (unsigned set = model.sets(); set-- > 0;) {
    if (model.learned_leader(set, 3)) learned_set = set;
    if (model.srrip_leader(set, 3)) srrip_set = set;
    if (!model.learned_leader(set, 3) && !model.srrip_leader(set, 3)) follower = set;
  }
  check(model.policy_for(learned_set, 3) == Policy::kLearned, "learned leader uses learned");
  check(model.policy_for(srrip_set, 3) == Policy::kSrrip, "SRRIP leader uses SRRIP");
  uint16_t start = model.selector(3);
  model.access(read_request(model.line_addr_of(1, learned_set), 3));
  check_eq(model.selector(3), start + 1, "miss in a learned leader increments");
  model.access(read_request(model.line_addr_of(1, srrip_set), 3));
  model.access(read_request(model.line_addr_of(2, srrip_set), 3));
  check_eq(model.selector(3), start - 1, "miss in an SRRIP leader decrements");
  check_eq(model.selector(4), start, "other partitions untouched");
  check_eq(start, 512, "selector reset value 512");
  model.access(read_request(model.line_addr_of(1, learned_set), 3));
  check_eq(model.selector(3), start - 1, "a hit leaves the selector");
  check(!model.learned_leader(learned_set, 4) && !model.srrip_leader(learned_set, 4),
        "a learned leader of 3 leads nothing for 4");
  model.access(read_request(model.line_addr_of(3, learned_set), 4));
  check_eq(model.selector(3), start, "a miss of 4 in a learned leader of 3 increments selector 3");
  check_eq(model.selector(4), start, "and leaves selector 4");

  model.selector(3) = 511;
  check(model.policy_for(follower, 3) == Policy::kLearned, "follower learned below midpoint");
  model.selector(3) = 512;
  check(model.policy_for(follower, 3) == Policy::kSrrip, "follower SRRIP at midpoint");
  model.selector(3) = 1023;
  model.access(read_request(model.line_addr_of(7, learned_set), 3));
  check_eq(model.selector(3), 1023, "selector saturates at 1023");
  model.selector(3) = 0;
  model.access(read_request(model.line_addr_of(7, srrip_set), 3));
  check_eq(model.selector(3), 0, "selector saturates at 0");

  model.shadow().policy_mode = kModeForceSrrip;
  model.commit();
  check(model.policy_for(learned_set, 3) == Policy::kSrrip, "force SRRIP overrides leaders");
  model.selector(3) = 100;
  model.access(read_request(model.line_addr_of(9, learned_set), 3));
  check_eq(model.selector(3), 100, "selector frozen outside mode 0");
  check_eq(model.miss_count(3), 6u, "miss counter counts in every mode");
  model.shadow().policy_mode = kModeForceLearned;
  model.commit();
  check(model.policy_for(srrip_set, 3) == Policy::kLearned, "force learned overrides leaders");
  model.set_predictor_ecc_force(true);
  check(model.policy_for(srrip_set, 3) == Policy::kSrrip, "predictor ECC force wins");
}

// DATA PATH AGAINST A PLAIN SHADOW MEMORY
static void test_data_path() {
  const unsigned bits = 6;
  RefModel model(bits);
  Rng rng(0x5f1a00b2);
  std::map<uint64_t, LineData> shadow;
  DataChecker checker;
  std::map<uint64_t, unsigned> writebacks;
  auto latest = [&](uint64_t line_addr) {
    auto found = shadow.find(line_addr);
    return found != shadow.end() ? found->second : pattern_line(line_addr);
  };

  unsigned data_errors = 0;
  unsigned victim_errors = 0;
  unsigned occupancy_errors = 0;
  for (unsigned step = 0; step < 20000; ++step) {
    // Reconfigure now and then
    if (step % 2500 == 0) {
      Config& config = model.shadow();
      for (unsigned p = 0; p < 4; ++p) {
        config.way_mask[p] = uint16_t(rng.next() | 1);
        config.quota_min[p] = uint16_t(rng.below(40));
        config.quota_max[p] = uint16_t(40 + rng.below(200));
      }
      config.policy_mode = uint8_t(rng.below(3));
      config.stash_override = rng.below(2);
      config.stash_partition = uint8_t(rng.below(4));
      model.commit();
    }

    Request request;
    request.opcode = uint8_t(rng.below(10) < 5 ? 0 : 1 + rng.below(3));
    if (rng.below(200) == 0) request.opcode = 4 + uint8_t(rng.below(4));
    request.line_addr = 0x10000 + rng.below(1600);
    request.partition = uint8_t(rng.below(4));
    request.signature = uint16_t(rng.below(64));
    request.prefetch = rng.below(8) == 0;
    request.txn_id = uint16_t(step & 0xfff);
    request.wdata = pattern_line(step, 77);
    request.wdata.poison = rng.below(16) == 0 ? uint8_t(rng.next()) : 0;
    request.byte_en = rng.next() & rng.next();

    // Victim eligibility is checked on the state before the access
    unsigned set = model.set_index(request.line_addr);
    unsigned partition = request.partition;
    if (request.opcode == kOpStash && model.active().stash_override) partition = model.active().stash_partition;
    bool was_hit = model.find_way(request.line_addr) >= 0;
    uint16_t eligible = 0;
    for (unsigned way = 0; way < kWays; ++way) {
      if (model.eligible(set, way, partition)) eligible |= uint16_t(1u << way);
    }

    checker.request(request.txn_id, request.opcode, request.line_addr);
    if (request.opcode != kOpRead && request.opcode <= kOpStash) {
      checker.write_data(request.txn_id, request.wdata, request.byte_en);
    }
    Outcome out = model.access(request);
    if (out.allocated && (!((eligible >> out.victim_way) & 1) || was_hit)) ++victim_errors;
    for (const auto& write : out.memory_writes) {
      checker.memory_write(write.line_addr, write.data, write.strobe);
      if (write.strobe == kAllBytes && !out.write_through) ++writebacks[write.line_addr];
    }

    if (request.opcode > kOpStash) {
      checker.response(1, request.txn_id, LineData{}, true);
      continue;
    }
    if (request.opcode == kOpRead) {
      if (out.rsp != latest(request.line_addr)) ++data_errors;
      checker.response(0, request.txn_id, out.rsp, false);
    } else {
      uint64_t byte_en = request.opcode == kOpWritePartial ? request.byte_en : kAllBytes;
      shadow[request.line_addr] = merge_line(latest(request.line_addr), request.wdata, byte_en);
      checker.response(1, request.txn_id, LineData{}, false);
    }

    std::array<uint16_t, kPartitions> counts{};
    for (unsigned s = 0; s < model.sets(); ++s) {
      for (unsigned way = 0; way < kWays; ++way) {
        if (model.line(s, way).valid) ++counts[model.line(s, way).partition];
      }
    }
    for (unsigned p = 0; p < kPartitions; ++p) occupancy_errors += counts[p] != model.occupancy(p);
  }
  check_eq(data_errors, 0u, "model read data equals the plain shadow memory");
  check_eq(victim_errors, 0u, "every victim was eligible and no hit allocated");
  check_eq(occupancy_errors, 0u, "occupancy counters equal the tagged lines");

  // Clean everything: memory must then hold every latest value
  MaintOutcome clean = model.maintain({MaintOp::kCleanAll});
  for (const auto& write : clean.memory_writes) checker.memory_write(write.line_addr, write.data, write.strobe);
  checker.check_memory([&](uint64_t line_addr) { return model.memory_line(line_addr); });
  unsigned mismatched = 0;
  for (const auto& [line_addr, value] : shadow) mismatched += model.memory_line(line_addr) != value;
  check_eq(mismatched, 0u, "after clean all, memory equals the shadow memory");
  check_eq(checker.failures(), 0u, "data checker agrees with the model");
  check(checker.reads_checked() > 5000 && checker.memory_writes_checked() > 500,
        "data checker saw reads and memory writes");
  for (const auto& message : checker.messages()) std::printf("  %s\n", message.c_str());
}

// DATA CHECKER WITH REQUESTS IN FLIGHT
static void test_checker_in_flight() {
  DataChecker checker;
  uint64_t line = 0x4242;
  LineData initial = pattern_line(line);
  LineData first = pattern_line(1, 1);
  LineData second = pattern_line(2, 2);
  uint64_t half = 0x00000000ffffffffull;
  LineData after_first = first;
  LineData after_second = merge_line(first, second, half);

  // read 1, write A (full), read 2, write B (partial), read 3; responses out of order
  checker.request(1, kOpRead, line);
  checker.request(2, kOpWriteFull, line);
  checker.request(3, kOpRead, line);
  checker.request(4, kOpWritePartial, line);
  checker.request(5, kOpRead, line);
  checker.response(0, 5, after_second, false);  // before the data arrives: deferred
  checker.write_data(2, first, 0);
  checker.write_data(4, second, half);
  checker.response(0, 3, after_first, false);
  checker.response(1, 4, LineData{}, false);
  checker.response(0, 1, initial, false);
  checker.response(1, 2, LineData{}, false);
  check_eq(checker.failures(), 0u, "in-flight reads see the latest earlier write");
  check_eq(checker.reads_checked(), 3u, "three reads checked");
  check_eq(checker.outstanding(), 0u, "nothing outstanding");
  LineData newest;
  check(checker.latest(line, &newest) && newest == after_second, "latest version of the line");

  // A stale read fails
  checker.request(6, kOpRead, line);
  checker.response(0, 6, after_first, false);
  check_eq(checker.failures(), 1u, "stale read data is caught");

  // Write-back of the latest passes, an older one after it fails
  checker.memory_write(line, after_second, kAllBytes);
  check_eq(checker.failures(), 1u, "write-back of the latest version passes");
  checker.memory_write(line, after_first, kAllBytes);
  check_eq(checker.failures(), 2u, "write-back older than the previous one is caught");

  // A partial write-through carries only its bytes
  uint64_t other = 0x777;
  LineData bytes = pattern_line(3, 3);
  checker.request(7, kOpWritePartial, other);
  checker.write_data(7, bytes, 0xff00);
  checker.memory_write(other, bytes, 0xff00);
  check_eq(checker.failures(), 2u, "partial write-through matches");
  LineData wrong = bytes;
  wrong.bytes[9] ^= 1;
  checker.memory_write(other, wrong, 0xff00);
  check_eq(checker.failures(), 3u, "wrong write-through byte is caught");

  // Unknown opcode wants an error completion
  checker.request(8, 5, other);
  checker.response(1, 8, LineData{}, false);
  check_eq(checker.failures(), 4u, "unknown opcode without error status is caught");

  // Final memory check
  checker.check_memory([&](uint64_t line_addr) {
    if (line_addr == line) return after_second;
    if (line_addr == other) return merge_line(pattern_line(other), bytes, 0xff00);
    return pattern_line(line_addr);
  });
  check_eq(checker.failures(), 4u, "final memory matches");
}

// Requests accepted in order, committed in any order that keeps same-line
// order, with write data late and responses shuffled: the checker must pass
// every correct response and catch a corrupted one.
static void run_out_of_order(uint64_t seed, bool corrupt, uint64_t* failures, uint64_t* reads) {
  const unsigned bits = 6;
  RefModel model(bits);
  DataChecker checker;
  Rng rng(seed);
  struct Item {
    Request request;
    bool data_arrived = false;
    bool committed = false;
  };
  std::vector<Item> items(4000);
  for (size_t i = 0; i < items.size(); ++i) {
    Request& request = items[i].request;
    request.opcode = uint8_t(rng.below(2) ? 0 : 1 + rng.below(3));
    request.line_addr = 0x20000 + rng.below(48) * 7;
    request.txn_id = uint16_t(i & 0xfff);
    request.partition = uint8_t(rng.below(3));
    request.wdata = pattern_line(i, 5);
    request.byte_en = rng.next();
    items[i].data_arrived = request.opcode == kOpRead;
  }

  size_t accepted = 0;
  size_t next_flit = 0;
  std::vector<size_t> writes;
  std::vector<std::pair<size_t, Outcome>> responses;
  bool corrupted = false;
  size_t committed = 0;
  while (committed < items.size() || !responses.empty()) {
    // Accept up to two requests
    for (unsigned k = 0; k < 2 && accepted < items.size(); ++k) {
      if (rng.below(2) == 0) continue;
      const Request& request = items[accepted].request;
      checker.request(request.txn_id, request.opcode, request.line_addr);
      if (request.opcode != kOpRead) writes.push_back(accepted);
      ++accepted;
    }

    // Write data, in request order, possibly late
    if (next_flit < writes.size() && rng.below(3) != 0) {
      Item& item = items[writes[next_flit++]];
      checker.write_data(item.request.txn_id, item.request.wdata, item.request.byte_en);
      item.data_arrived = true;
    }

    // Commit a random ready request
    std::vector<size_t> ready;
    std::set<uint64_t> blocked;
    for (size_t i = 0; i < accepted; ++i) {
      if (items[i].committed) continue;
      uint64_t line = items[i].request.line_addr;
      if (!blocked.count(line) && items[i].data_arrived) ready.push_back(i);
      blocked.insert(line);
    }
    for (unsigned k = 0; k < 2 && !ready.empty(); ++k) {
      size_t pick = size_t(rng.below(ready.size()));
      size_t i = ready[pick];
      ready.erase(ready.begin() + long(pick));
      if (items[i].committed) continue;
      Outcome out = model.access(items[i].request);
      items[i].committed = true;
      ++committed;
      for (const auto& write : out.memory_writes) checker.memory_write(write.line_addr, write.data, write.strobe);
      responses.push_back({i, out});
      // A younger same-line request is not ready this cycle
      uint64_t line = items[i].request.line_addr;
      for (size_t j = 0; j < ready.size();) {
        if (items[ready[j]].request.line_addr == line) {
          ready.erase(ready.begin() + long(j));
        } else {
          ++j;
        }
      }
    }

    // Responses in random order
    if (!responses.empty() && rng.below(2) == 0) {
      size_t pick = size_t(rng.below(responses.size()));
      auto [i, out] = responses[pick];
      responses.erase(responses.begin() + long(pick));
      LineData data = out.rsp;
      if (corrupt && !corrupted && out.rsp_data && i > 2000) {
        data.bytes[17] ^= 0x40;
        corrupted = true;
      }
      checker.response(out.rsp_data ? 0 : 1, items[i].request.txn_id, out.rsp_data ? data : LineData{},
                       out.rsp_error);
    }
  }
  MaintOutcome clean = model.maintain({MaintOp::kCleanAll});
  for (const auto& write : clean.memory_writes) checker.memory_write(write.line_addr, write.data, write.strobe);
  checker.check_memory([&](uint64_t line_addr) { return model.memory_line(line_addr); });
  *failures = checker.failures();
  *reads = checker.reads_checked();
  if (!corrupt) {
    for (const auto& message : checker.messages()) std::printf("  %s\n", message.c_str());
  }
}

static void test_checker_out_of_order() {
  uint64_t failures = 0;
  uint64_t reads = 0;
  run_out_of_order(0x5f1a00c3, false, &failures, &reads);
  check_eq(failures, 0u, "out-of-order commits and responses pass the checker");
  check(reads > 1500, "out-of-order run checked reads");
  run_out_of_order(0x5f1a00c3, true, &failures, &reads);
  check_eq(failures, 1u, "one corrupted read response is caught");
}

// UNKNOWN OPCODE, WRITES, STASH, MAINTENANCE
static void test_operations() {
  const unsigned bits = 6;
  RefModel model(bits);
  Request unknown = read_request(0x55);
  unknown.opcode = 6;
  Outcome error = model.access(unknown);
  check(error.error && error.rsp_error && !error.rsp_data && !error.allocated,
        "unknown opcode: error completion, no state change");
  check_eq(model.miss_count(0), 0u, "unknown opcode counts no miss");
  check_eq(model.access_count(model.set_index(0x55)), 0, "unknown opcode is not an access");
  MaintOp op = MaintOp::kCleanAll;
  check(maint_op_from_code(0xa, &op) && op == MaintOp::kWayDisable, "code 0xA is WAY_DISABLE");
  check(maint_op_from_code(0xd, &op) && op == MaintOp::kSamplerRotate, "code 0xD is SAMPLER_ROTATE");
  check(!maint_op_from_code(0x0, &op) && !maint_op_from_code(0xe, &op), "codes 0x0 and 0xE reserved");

  // Stash with override goes to the stash partition
  model.shadow().stash_override = true;
  model.shadow().stash_partition = 9;
  model.commit();
  Outcome stash = model.access(write_request(kOpStash, 0x99, pattern_line(9, 9), 0x1, 2));
  check(stash.allocated && !stash.memory_read && stash.partition == 9, "stash allocates in partition 9");
  check_eq(model.occupancy(9), 1, "stash counted for partition 9");
  check_eq(model.miss_count(9), 1u, "stash miss counted for partition 9");
  check(model.current_line(0x99) == pattern_line(9, 9), "stash writes the whole line");

  // Partial write miss reads memory and merges
  uint64_t line = 0x1234;
  LineData bytes = pattern_line(4, 4);
  Outcome partial = model.access(write_request(kOpWritePartial, line, bytes, 0xf0));
  check(partial.allocated && partial.memory_read, "partial write miss reads memory");
  check(model.current_line(line) == merge_line(pattern_line(line), bytes, 0xf0), "partial merge");

  // Poison: a fully covered granule takes the write's poison bit
  LineData poisoned = bytes;
  poisoned.poison = 0x03;
  model.access(write_request(kOpWritePartial, line, poisoned, 0x00000000000000ffull));
  check_eq(model.current_line(line).poison, 0x01, "covered granule poisoned, partial one not");
  LineData clean = bytes;
  clean.poison = 0;
  model.access(write_request(kOpWritePartial, line, clean, 0x00000000000000ffull));
  check_eq(model.current_line(line).poison, 0x00, "covering write clears poison");

  // Clean by address writes back once and keeps the line
  MaintOutcome cleaned = model.maintain({MaintOp::kCleanAddr, line});
  check(cleaned.memory_writes.size() == 1 && model.find_way(line) >= 0, "clean by address");
  MaintOutcome again = model.maintain({MaintOp::kCleanAddr, line});
  check(again.memory_writes.empty(), "second clean writes nothing");

  // Way flush-and-disable writes back, invalidates and excludes the way
  model.access(write_request(kOpWriteFull, 0x3000, pattern_line(7, 7)));
  int way = model.find_way(0x3000);
  MaintOutcome disable = model.maintain({MaintOp::kWayDisable, 0, 0, unsigned(way)});
  check(disable.memory_writes.size() >= 1 && model.find_way(0x3000) < 0, "flush-and-disable");
  check_eq(model.disabled_ways(), 1u << way, "disabled-way mask");
  check(model.memory_line(0x3000) == pattern_line(7, 7), "disabled way's dirty line reached memory");
  for (unsigned k = 0; k < 40; ++k) {
    Outcome fill = model.access(read_request(model.line_addr_of(5000 + k, model.set_index(0x3000))));
    check(fill.victim_way != way, "disabled way never filled " + std::to_string(k));
  }
  model.maintain({MaintOp::kWayEnable, 0, 0, unsigned(way)});
  check_eq(model.disabled_ways(), 0u, "enable takes the way back");

  // AXI read error on a partial write miss: write acknowledged, uncovered granules poisoned
  Request failing = write_request(kOpWritePartial, 0x8888, bytes, 0x000000000000ffffull);
  failing.memory_read_error = true;
  Outcome failed_fill = model.access(failing);
  check(!failed_fill.rsp_error, "write target gets no error");
  check_eq(model.current_line(0x8888).poison, 0xfc, "granules not covered are poisoned");
  Request failing_read = read_request(0x9999);
  failing_read.memory_read_error = true;
  Outcome failed_read = model.access(failing_read);
  check(failed_read.rsp_error && failed_read.rsp.poison == 0xff, "read target gets error status");

  // Reset drops the dirty line without a write-back, memory keeps what it had
  uint64_t dirty_line = 0x5555;
  model.access(write_request(kOpWriteFull, dirty_line, pattern_line(8, 8)));
  model.reset();
  check_eq(model.find_way(dirty_line), -1, "reset drops every line");
  check(model.current_line(dirty_line) == pattern_line(dirty_line), "dirty data lost at reset");
  check(model.memory_line(0x3000) == pattern_line(7, 7), "memory survives the slice reset");
  check_eq(model.occupancy(0), 0, "reset clears occupancy");
}

// DATA ERRORS BY OPERATION
// Reads, partial writes and write-backs read the whole line, full-line writes,
// stashes, clean victims and invalidates do not
static void test_data_errors() {
  const unsigned bits = 6;
  RefModel model(bits);
  model.shadow().policy_mode = kModeForceSrrip;
  model.commit();
  std::vector<uint64_t> lines;
  for (unsigned k = 0; k < kWays; ++k) {
    lines.push_back(same_set_line(200 + k, bits));
    model.access(write_request(kOpWriteFull, lines[k], pattern_line(lines[k], 1)));
  }

  // Read hit: counted, recorded, rewritten with the granule poisoned
  unsigned way = unsigned(model.find_way(lines[0]));
  model.inject_data_errors(0, way, 0x03, 0x10);
  Outcome out = model.access(read_request(lines[0]));
  check_eq(out.data_errors.corrected, 2u, "read hit counts two corrected granules");
  check(out.data_errors.uncorrectable == 0x10 && out.data_errors.multiple && out.data_errors.way == int(way) &&
            out.data_errors.line_addr == lines[0],
        "read hit records the uncorrectable granule with MULTIPLE");
  check_eq(out.rsp.poison, 0x10, "read hit returns the granule poisoned");
  out = model.access(read_request(lines[0]));
  check(out.data_errors.corrected == 0 && out.data_errors.way < 0 && out.rsp.poison == 0x10,
        "second read sees no error and keeps the poison");

  // Full-line write and stash: nothing seen, every granule replaced
  for (uint8_t opcode : {kOpWriteFull, kOpStash}) {
    way = unsigned(model.find_way(lines[1]));
    model.inject_data_errors(0, way, 0x01, 0x80);
    LineData written = pattern_line(lines[1], opcode);
    written.poison = 0x02;
    out = model.access(write_request(opcode, lines[1], written));
    check(out.hit && out.data_errors.corrected == 0 && out.data_errors.way < 0,
          "full-line write hit sees no error");
    check(model.correctable_granules(0, way) == 0 && model.uncorrectable_granules(0, way) == 0 &&
              model.data(0, way) == written,
          "full-line write hit leaves the flit's line and poison");
  }

  // Partial write: the whole line is read, also granules it writes whole
  way = unsigned(model.find_way(lines[2]));
  model.inject_data_errors(0, way, 0x41, 0x06);
  out = model.access(write_request(kOpWritePartial, lines[2], pattern_line(lines[2], 9), 0x00000000000fff00ull));
  check_eq(out.data_errors.corrected, 2u, "partial write counts both corrected granules");
  check(out.data_errors.uncorrectable == 0x06 && out.data_errors.multiple,
        "partial write records both uncorrectable granules");
  check_eq(model.data(0, way).poison, 0x04, "granule written whole is clean, the partial one stays poisoned");

  // Clean: read for the write-back and left in place, so a later read sees it again
  way = unsigned(model.find_way(lines[3]));
  model.inject_data_errors(0, way, 0x00, 0x20);
  MaintCommand clean;
  clean.op = MaintOp::kCleanAddr;
  clean.line_addr = lines[3];
  MaintOutcome cleaned = model.maintain(clean);
  check(cleaned.memory_writes.size() == 1 && cleaned.memory_writes[0].data.poison == 0x20 &&
            cleaned.data_errors.uncorrectable == 0x20 && !cleaned.data_errors.multiple,
        "clean writes the granule back poisoned and records it");
  check_eq(model.uncorrectable_granules(0, way), 0x20, "clean leaves the line as it was");

  // Invalidate: not read
  way = unsigned(model.find_way(lines[4]));
  model.inject_data_errors(0, way, 0x08, 0x01);
  MaintCommand invalidate;
  invalidate.op = MaintOp::kInvalidateAddr;
  invalidate.line_addr = lines[4];
  MaintOutcome dropped = model.maintain(invalidate);
  check(dropped.memory_writes.empty() && dropped.data_errors.corrected == 0 && dropped.data_errors.way < 0 &&
            model.correctable_granules(0, way) == 0 && model.uncorrectable_granules(0, way) == 0,
        "invalidate sees no error and drops it");

  // Victims: a dirty one is read for its write-back, a clean one is not
  MaintCommand clean_all;
  clean_all.op = MaintOp::kCleanAll;
  model.maintain(clean_all);
  VictimChoice choice = model.choose_victim(0, 0, Policy::kSrrip, true, 0);
  check(choice.way >= 0 && !model.line(0, unsigned(choice.way)).dirty, "clean victim chosen");
  model.inject_data_errors(0, unsigned(choice.way), 0x0f, 0xf0);
  out = model.access(read_request(same_set_line(400, bits)));
  check(out.victim_way == choice.way && out.data_errors.corrected == 0 && out.data_errors.way < 0,
        "clean victim sees no error");
  model.access(write_request(kOpWriteFull, same_set_line(400, bits), pattern_line(1, 2)));
  for (unsigned k = 0; k < kWays; ++k) {
    model.line(0, k).dirty = true;
  }
  choice = model.choose_victim(0, 0, Policy::kSrrip, true, 0);
  model.inject_data_errors(0, unsigned(choice.way), 0x01, 0x02);
  uint8_t stored = model.uncorrectable_granules(0, unsigned(choice.way));
  uint64_t victim_line = model.line_addr_of(model.line(0, unsigned(choice.way)).tag, 0);
  out = model.access(read_request(same_set_line(401, bits)));
  check(out.victim_dirty && out.data_errors.corrected == 1 && (stored & 0x02) &&
            out.data_errors.uncorrectable == stored && out.data_errors.line_addr == victim_line &&
            out.memory_writes.size() == 1 && (out.memory_writes[0].data.poison & stored) == stored,
        "dirty victim counts, records and writes back the granule poisoned");
  check(model.correctable_granules(0, unsigned(choice.way)) == 0 &&
            model.uncorrectable_granules(0, unsigned(choice.way)) == 0,
        "the filled way carries no error");
}

int main() {
  test_min_against_brute_force();
  test_lru_by_hand();
  test_srrip_by_hand();
  test_srrip_cross_check();
  test_traces();
  test_distance_clamps();
  test_etr_saturation_and_ties();
  test_learned_rules();
  test_invalid_priority();
  test_uncorrectable();
  test_data_errors();
  test_eligibility();
  test_training();
  test_sampler();
  test_indexing();
  test_predictor_flush();
  test_dueling();
  test_data_path();
  test_checker_in_flight();
  test_checker_out_of_order();
  test_operations();
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
