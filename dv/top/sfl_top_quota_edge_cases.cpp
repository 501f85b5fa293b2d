#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "sfl_backdoor.h"
#include "sfl_top_case.h"
#include "sfl_top_tb.h"

namespace sfl {
namespace {

constexpr unsigned kBurstLimit = 20000;
constexpr unsigned kFillSettle = 48;
constexpr unsigned kMemoryLatency = 24;
constexpr unsigned kPredictedDistance = kPredictorResetDefault;

// REQUESTS
Request to_request(const MeshRequest& mesh) {
  Request request;
  request.opcode = mesh.opcode;
  request.line_addr = mesh.line_addr;
  request.partition = mesh.partition;
  request.prefetch = mesh.prefetch;
  request.signature = mesh.signature;
  request.wdata = mesh.wdata;
  request.byte_en = mesh.byte_en;
  return request;
}

MeshRequest make_request(Rng& rng, uint8_t opcode, uint64_t line, uint8_t partition) {
  MeshRequest request;
  request.opcode = opcode;
  request.line_addr = line;
  request.partition = partition;
  request.signature = uint16_t(rng.below(0x1000));
  request.wdata = random_line(rng);
  request.byte_en = opcode == kOpWritePartial ? random_byte_en(rng) : kAllBytes;
  return request;
}

uint8_t random_opcode(Rng& rng) { return uint8_t(rng.below(4)); }

bool same_data(const LineData& seen, const LineData& expected) {
  if (seen.poison != expected.poison) return false;
  for (unsigned b = 0; b < kLineBytes; ++b) {
    if (!((expected.poison >> (b / 8)) & 1) && seen.bytes[b] != expected.bytes[b]) return false;
  }
  return true;
}

// Responses in the order the directed requests were sent. An ID is used
// again only after its response, so the k-th use takes the k-th response.
std::vector<const MeshResponse*> direct_responses(const TopTb& tb) {
  std::map<uint16_t, std::vector<const MeshResponse*>> by_id;
  for (const MeshResponse& response : tb.rsp_log) by_id[response.txn_id].push_back(&response);
  std::map<uint16_t, size_t> uses;
  std::vector<const MeshResponse*> responses;
  for (uint16_t txn_id : tb.direct_log) {
    const std::vector<const MeshResponse*>& list = by_id[txn_id];
    size_t& use = uses[txn_id];
    responses.push_back(use < list.size() ? list[use] : nullptr);
    ++use;
  }
  return responses;
}

bool same_tag(const TagView& a, const TagView& b) {
  return a.valid == b.valid && a.dirty == b.dirty && a.partition == b.partition && a.line_addr == b.line_addr &&
         a.reused == b.reused && a.ecc == b.ecc;
}

// BURST BENCH
// Requests of one burst go to different sets and are sent together, so the
// mesh drives one in every cycle. The model takes them in commit order, which
// is the acceptance order unless the first tag write of each set shows
// another one. Requests to different sets may commit in any order, but a
// burst that the model cannot follow in its observed order fails.
class QuotaBench {
 public:
  explicit QuotaBench(TopTb& bench) : tb(bench), runner(bench, model) {}

  // Sets that are not sampled, so the predictor keeps its reset value
  std::vector<unsigned> pick_sets(unsigned count, const std::function<bool(unsigned)>& wanted) {
    std::vector<unsigned> sets;
    unsigned tries = 0;
    while (sets.size() < count && tries++ < 100000) {
      unsigned set = unsigned(tb.rng().below(model.sets()));
      if (taken.count(set) || model.sampler_slot(set) >= 0 || (wanted && !wanted(set))) continue;
      taken.insert(set);
      sets.push_back(set);
    }
    if (sets.size() < count) tb.fail("not enough sets for the case");
    return sets;
  }

  uint64_t new_line(unsigned set) {
    for (;;) {
      uint64_t tag = 1 + tb.rng().below((1ull << (kLineAddrBits - model.set_bits())) - 1);
      uint64_t line = model.line_addr_of(tag, set);
      if (used.insert(line).second) return line;
    }
  }

  uint64_t resident_line(unsigned set, unsigned way) const {
    return model.line_addr_of(model.line(set, way).tag, set);
  }

  // Full-line writes of the given partitions, one per set and way in turn
  bool fill(const std::vector<unsigned>& sets, const std::vector<uint8_t>& partitions) {
    for (uint8_t partition : partitions) {
      std::vector<MeshRequest> burst;
      for (unsigned set : sets) burst.push_back(make_request(tb.rng(), kOpWriteFull, new_line(set), partition));
      for (size_t first = 0; first < burst.size() && tb.ok(); first += 24) {
        std::vector<MeshRequest> part(burst.begin() + long(first),
                                      burst.begin() + long(std::min(burst.size(), first + 24)));
        if (!send_burst(part, "fill", false)) return false;
      }
    }
    return runner.compare_counters();
  }

  bool send_burst(const std::vector<MeshRequest>& burst, const std::string& where, bool counters = true);

  // Requests of the next burst whose policy the specification leaves open,
  // by their place in the burst
  std::set<size_t> free_policy;
  unsigned took_selector = 0;  // the policy of the selector after every earlier commit
  unsigned took_other = 0;

  TopTb& tb;
  RefModel model;
  ExactRunner runner;
  std::set<unsigned> taken;
  std::set<uint64_t> used;
  unsigned bursts = 0;
  unsigned reordered = 0;
  unsigned allocations = 0;
  unsigned through = 0;  // bypasses and write-throughs
  uint64_t requests = 0;

 private:
  std::vector<std::string> compare_sets(const std::set<unsigned>& sets) const;
  Outcome access_free(const MeshRequest& request);
};

// The dueling selectors are not forwarded to a policy choice in the cycle
// after the miss that moves them, and the specification fixes no victim with
// more than one request in flight. A follower miss is therefore run under
// both policies, and the one that put its line where the tag RAM shows it is
// kept. With neither, the selector's own policy is kept and the burst fails.
Outcome QuotaBench::access_free(const MeshRequest& request) {
  unsigned set = model.set_index(request.line_addr);
  int seen = -1;
  for (unsigned way = 0; way < kWays; ++way) {
    TagView view;
    backdoor::read_tag(set, way, &view);
    if (view.valid && view.line_addr == request.line_addr) seen = int(way);
  }
  Policy own = model.policy_for(set, request.partition & 15);
  for (Policy policy : {own, own == Policy::kSrrip ? Policy::kLearned : Policy::kSrrip}) {
    RefModel alternative = model;
    uint8_t mode = alternative.shadow().policy_mode;
    alternative.shadow().policy_mode = policy == Policy::kSrrip ? kModeForceSrrip : kModeForceLearned;
    alternative.commit();
    Outcome out = alternative.access(to_request(request));
    alternative.shadow().policy_mode = mode;
    alternative.commit();
    if (out.allocated && out.victim_way == seen) {
      if (policy == own) {
        ++took_selector;
      } else {
        ++took_other;
      }
      model = alternative;
      return out;
    }
  }
  return model.access(to_request(request));
}

bool QuotaBench::send_burst(const std::vector<MeshRequest>& burst, const std::string& where, bool counters) {
  if (!tb.wait_quiet(16)) return false;
  std::set<unsigned> sets;
  for (const MeshRequest& request : burst) sets.insert(model.set_index(request.line_addr));
  if (sets.size() != burst.size()) {
    tb.fail(where + ": two requests of a burst share a set");
    return false;
  }

  // Tag words before the burst, to find each set's first write
  std::map<unsigned, std::vector<TagView>> before;
  for (unsigned set : sets) {
    std::vector<TagView>& row = before[set];
    row.resize(kWays);
    for (unsigned way = 0; way < kWays; ++way) {
      if (!backdoor::read_tag(set, way, &row[way])) {
        tb.fail("backdoor cannot read set " + std::to_string(set));
        return false;
      }
    }
  }

  tb.ar_log.clear();
  tb.write_log.clear();
  tb.rsp_log.clear();
  tb.direct_log.clear();
  tb.keep_logs = true;
  for (const MeshRequest& request : burst) tb.send(request);
  std::vector<uint64_t> accepted(burst.size(), 0);
  std::map<unsigned, uint64_t> written;
  uint64_t start = tb.cycle();
  auto answered = [&] {
    if (tb.direct_log.size() < burst.size()) return false;
    for (const MeshResponse* response : direct_responses(tb)) {
      if (!response) return false;
    }
    return true;
  };
  while (tb.ok() && !answered()) {
    if (tb.cycle() - start > kBurstLimit) {
      tb.fail(where + ": burst not answered after " + std::to_string(kBurstLimit) + " cycles");
      break;
    }
    uint64_t now = tb.cycle();
    size_t logged = tb.direct_log.size();
    tb.step();
    for (size_t i = logged; i < tb.direct_log.size(); ++i) accepted[i] = now;
    for (unsigned set : sets) {
      if (written.count(set)) continue;
      for (unsigned way = 0; way < kWays; ++way) {
        TagView view;
        backdoor::read_tag(set, way, &view);
        if (!same_tag(view, before[set][way])) {
          written[set] = now;
          break;
        }
      }
    }
  }
  tb.wait_quiet(16);
  tb.step(kFillSettle);
  tb.keep_logs = false;
  if (!tb.ok()) return false;

  // Requests sent together must be accepted in consecutive cycles
  for (size_t i = 1; i < burst.size(); ++i) {
    if (accepted[i] != accepted[i - 1] + 1) {
      tb.fail(where + ": request " + std::to_string(i) + " accepted " +
              std::to_string(accepted[i] - accepted[i - 1]) + " cycles after the one before");
      return false;
    }
  }

  // Commit order, from the first tag write of each set. A request that
  // writes no tag is placed by its acceptance and the burst's write latency.
  uint64_t latency = ~0ull;
  for (size_t i = 0; i < burst.size(); ++i) {
    auto found = written.find(model.set_index(burst[i].line_addr));
    if (found != written.end()) latency = std::min(latency, found->second - accepted[i]);
  }
  if (latency == ~0ull) latency = 0;
  std::vector<size_t> order(burst.size());
  for (size_t i = 0; i < order.size(); ++i) order[i] = i;
  auto key = [&](size_t i) {
    auto found = written.find(model.set_index(burst[i].line_addr));
    return found != written.end() ? found->second : accepted[i] + latency;
  };
  std::stable_sort(order.begin(), order.end(), [&](size_t a, size_t b) { return key(a) < key(b); });
  bool in_order = true;
  for (size_t i = 0; i < order.size(); ++i) in_order &= order[i] == i;
  if (!in_order) ++reordered;
  ++bursts;
  std::set<size_t> free_now;
  free_now.swap(free_policy);
  requests += burst.size();

  // Model in that order
  std::vector<Outcome> outcomes(burst.size());
  std::vector<MemoryWrite> writes_expected;
  std::vector<uint64_t> reads_expected;
  for (size_t i : order) {
    outcomes[i] = free_now.count(i) ? access_free(burst[i]) : model.access(to_request(burst[i]));
    const Outcome& out = outcomes[i];
    if (out.memory_read) reads_expected.push_back(burst[i].line_addr);
    writes_expected.insert(writes_expected.end(), out.memory_writes.begin(), out.memory_writes.end());
    if (out.allocated) ++allocations;
    if (out.bypass || out.write_through) ++through;
  }
  std::string order_text;
  for (size_t i : order) {
    const Outcome& out = outcomes[i];
    order_text += "\n  request " + std::to_string(i) + " part " + std::to_string(burst[i].partition) + " op " +
                  std::to_string(burst[i].opcode) + " set " + std::to_string(out.set) + " line " +
                  hex64(burst[i].line_addr) + " accepted +" + std::to_string(accepted[i] - accepted[0]) +
                  (out.hit ? " hit" : out.allocated ? " victim way " + std::to_string(out.victim_way) +
                                                          " owner " + std::to_string(out.victim_partition)
                                                    : out.bypass ? " bypass" : " write-through");
  }
  std::string label = where + " (model order" + order_text + ")";

  // Responses
  bool good = true;
  std::vector<const MeshResponse*> responses = direct_responses(tb);
  for (size_t i = 0; i < burst.size(); ++i) {
    const Outcome& out = outcomes[i];
    const MeshResponse* response = responses[i];
    uint8_t opcode = out.rsp_data ? 0 : 1;
    if (response->opcode != opcode || response->error != out.rsp_error) {
      tb.fail(label + ": request " + std::to_string(i) + " response opcode " + std::to_string(response->opcode) +
              " status " + std::to_string(response->error) + ", expected " + std::to_string(opcode));
      good = false;
    } else if (out.rsp_data && !same_data(response->data, out.rsp)) {
      tb.fail(label + ": request " + std::to_string(i) + " read data\n  expected " + hex_line(out.rsp) +
              "\n  observed " + hex_line(response->data));
      good = false;
    }
  }

  // AXI reads and writes
  std::vector<uint64_t> reads_seen = tb.ar_log;
  std::sort(reads_seen.begin(), reads_seen.end());
  std::sort(reads_expected.begin(), reads_expected.end());
  if (reads_seen != reads_expected) {
    tb.fail(label + ": " + std::to_string(reads_seen.size()) + " AXI reads, expected " +
            std::to_string(reads_expected.size()));
    good = false;
  }
  if (!compare_axi_writes(tb, tb.write_log, writes_expected, label)) good = false;

  // Tag words and data of every way of the burst's sets
  for (const std::string& text : compare_sets(sets)) {
    tb.fail(label + ": " + text);
    good = false;
  }
  if (counters && !runner.compare_counters()) {
    tb.fail(label + ": counters differ from the model");
    good = false;
  }
  return good;
}

std::vector<std::string> QuotaBench::compare_sets(const std::set<unsigned>& sets) const {
  std::vector<std::string> found;
  for (unsigned set : sets) {
    for (unsigned way = 0; way < kWays; ++way) {
      std::string at = "set " + std::to_string(set) + " way " + std::to_string(way);
      TagView tag;
      backdoor::read_tag(set, way, &tag);
      const LineState& state = model.line(set, way);
      bool damaged = (model.uncorrectable_ways(set) >> way) & 1;
      if (damaged) {
        if (tag.ecc != 2) found.push_back(at + ": uncorrectable tag expected, ecc reads " + std::to_string(tag.ecc));
        continue;
      }
      if (tag.ecc != 0) found.push_back(at + ": tag ecc reads " + std::to_string(tag.ecc));
      if (tag.valid != state.valid) {
        found.push_back(at + ": valid " + std::to_string(tag.valid) + ", model " + std::to_string(state.valid));
        continue;
      }
      if (!state.valid) continue;
      uint64_t line = model.line_addr_of(state.tag, set);
      if (tag.line_addr != line || tag.partition != state.partition || tag.dirty != state.dirty) {
        found.push_back(at + ": line " + hex64(tag.line_addr) + " owner " + std::to_string(tag.partition) +
                        " dirty " + std::to_string(tag.dirty) + ", model " + hex64(line) + " owner " +
                        std::to_string(state.partition) + " dirty " + std::to_string(state.dirty));
        continue;
      }
      DataView data;
      backdoor::read_data(set, way, &data);
      LineData expected = model.current_line(line);
      if (data.ce_granules || !same_data(data.data, expected)) {
        found.push_back(at + ": data of line " + hex64(line) + "\n  expected " + hex_line(expected) +
                        "\n  observed " + hex_line(data.data));
      }
    }
  }
  return found;
}

void print_stats(const QuotaBench& bench) {
  std::printf("%u bursts, %llu requests, %u allocations, %u bypasses or write-throughs, %u bursts out of "
              "acceptance order\n",
              bench.bursts, (unsigned long long)bench.requests, bench.allocations, bench.through,
              bench.reordered);
}

void start(TopTb& tb) {
  tb.timing() = fixed_memory();
  tb.timing().latency_min = kMemoryLatency;
  tb.timing().latency_max = kMemoryLatency;
}

// MAXIMUM QUOTA
// Partition 2 owns ways 0-3 of every set and partition 0 the rest, which
// after the fill lies outside partition 0's mask. Four more sets hold only
// lines of partition 3. With the maximum of
// partition 2 one above its occupancy, the first miss of partition 2 to
// commit takes a line of partition 0 and every later one in the burst must
// replace a line of its own or go to memory. A miss of partition 0 placed
// between them takes a line of partition 2, so the next miss of partition 2
// may grow again.
bool quota_max_back_to_back(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  start(tb);
  if (!tb.wait_init()) return tb.finish();
  QuotaBench bench(tb);
  Rng& rng = tb.rng();
  const uint8_t capped = 2;
  const uint8_t other = 0;

  Config& shadow = bench.model.shadow();
  shadow.policy_mode = kModeForceSrrip;
  shadow.way_mask[other] = 0xfff0;
  bench.runner.commit();
  std::vector<unsigned> sets = bench.pick_sets(12, nullptr);
  std::vector<uint8_t> owners(4, capped);
  owners.insert(owners.end(), 12, other);
  if (!bench.fill(sets, owners)) return tb.finish();
  std::vector<unsigned> foreign = bench.pick_sets(4, nullptr);
  if (!bench.fill(foreign, std::vector<uint8_t>(kWays, 3))) return tb.finish();
  shadow.way_mask[other] = 0x000f;

  unsigned grown_twice = 0;
  for (unsigned round = 0; round < 36 && tb.ok(); ++round) {
    unsigned headroom = round % 6 == 5 ? 0 : round % 6 == 4 ? 2 : 1;
    shadow.quota_max[capped] = uint16_t(bench.model.occupancy(capped) + headroom);
    bench.runner.commit();

    std::vector<unsigned> chosen = sets;
    chosen.insert(chosen.end(), foreign.begin(), foreign.end());
    for (size_t i = chosen.size(); i > 1; --i) std::swap(chosen[i - 1], chosen[rng.below(i)]);
    unsigned misses = 2 + unsigned(rng.below(3));
    int taker = round % 3 == 0 ? -1 : int(rng.below(misses));
    std::vector<MeshRequest> burst;
    for (unsigned k = 0; k < misses; ++k) {
      if (int(k) == taker) {
        unsigned set = chosen[burst.size()];
        burst.push_back(make_request(rng, random_opcode(rng), bench.new_line(set), other));
      }
      unsigned set = chosen[burst.size()];
      burst.push_back(make_request(rng, random_opcode(rng), bench.new_line(set), capped));
    }
    uint16_t before = bench.model.occupancy(capped);
    bench.send_burst(burst, "round " + std::to_string(round) + " headroom " + std::to_string(headroom));
    if (bench.model.occupancy(capped) > shadow.quota_max[capped]) {
      tb.fail("round " + std::to_string(round) + ": the model lets partition 2 pass its maximum");
    }
    if (taker >= 0 && bench.model.occupancy(capped) >= before + 1 && headroom == 1) ++grown_twice;
  }
  print_stats(bench);
  std::printf("%u rounds in which partition 2 grew after losing a line in the same burst\n", grown_twice);
  if (bench.allocations == 0 || bench.through == 0) tb.fail("the rounds never allocated or never went to memory");
  tb.set_final_clean(true);
  return tb.finish();
}

// MINIMUM QUOTA
// Partition 1 fills the sets, and its minimum is set at or one below its
// occupancy. In every burst a request that moves its count (a miss of
// partition 3 taking one of its lines, or its own miss into an empty way)
// is followed in the next cycles by misses of partitions 2 and 3 into sets
// that hold only its lines, which may take one only while it is above its
// minimum.
bool quota_min_owner_change(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  start(tb);
  if (!tb.wait_init()) return tb.finish();
  QuotaBench bench(tb);
  Rng& rng = tb.rng();
  const uint8_t owner = 1;
  const uint8_t taker = 2;
  const uint8_t mover = 3;

  Config& shadow = bench.model.shadow();
  shadow.policy_mode = kModeForceSrrip;
  bench.runner.commit();
  std::vector<unsigned> full = bench.pick_sets(24, nullptr);
  std::vector<unsigned> sparse = bench.pick_sets(6, nullptr);
  if (!bench.fill(full, std::vector<uint8_t>(kWays, owner))) return tb.finish();
  if (!bench.fill(sparse, std::vector<uint8_t>(4, owner))) return tb.finish();

  // Sets with the most lines of the owner first
  auto owned = [&](unsigned set) {
    unsigned count = 0;
    for (unsigned way = 0; way < kWays; ++way) {
      const LineState& state = bench.model.line(set, way);
      count += state.valid && state.partition == owner;
    }
    return count;
  };

  unsigned protected_misses = 0;
  unsigned taken_after_growth = 0;
  for (unsigned round = 0; round < 40 && tb.ok(); ++round) {
    bool grow = round % 2 == 1;
    uint16_t occupancy = bench.model.occupancy(owner);
    shadow.quota_min[owner] = uint16_t(grow ? occupancy : occupancy - 1);
    bench.runner.commit();

    std::vector<unsigned> order = full;
    std::stable_sort(order.begin(), order.end(), [&](unsigned a, unsigned b) { return owned(a) > owned(b); });
    std::vector<MeshRequest> burst;
    if (grow) {
      unsigned set = sparse[round / 2 % sparse.size()];
      burst.push_back(make_request(rng, random_opcode(rng), bench.new_line(set), owner));
    } else {
      burst.push_back(make_request(rng, random_opcode(rng), bench.new_line(order[0]), mover));
    }
    unsigned followers = 2 + unsigned(rng.below(2));
    for (unsigned k = 0; k < followers; ++k) {
      unsigned set = order[k + (grow ? 0 : 1)];
      burst.push_back(make_request(rng, random_opcode(rng), bench.new_line(set), k % 2 ? mover : taker));
    }
    if (round % 4 == 3) std::swap(burst[1], burst[2]);

    unsigned through_before = bench.through;
    bench.send_burst(burst, "round " + std::to_string(round) + (grow ? " owner at its minimum" : " owner one above"));
    if (bench.model.occupancy(owner) < shadow.quota_min[owner]) {
      tb.fail("round " + std::to_string(round) + ": the model takes the owner below its minimum");
    }
    protected_misses += bench.through - through_before;
    if (grow && bench.model.occupancy(owner) == shadow.quota_min[owner]) ++taken_after_growth;
  }
  print_stats(bench);
  std::printf("%u misses sent to memory by protection, %u growth rounds whose line was taken back\n",
              protected_misses, taken_after_growth);
  if (protected_misses == 0 || taken_after_growth == 0) tb.fail("the rounds never met both quota edges");
  tb.set_final_clean(true);
  return tb.finish();
}

// UNCORRECTABLE TAG WITH AN ALLOCATION
// Partition 5 fills its sets and is held at its maximum. A planted
// uncorrectable tag in one of its lines is handled by the first request of a
// burst, which in the same commit lowers partition 5 and, for a miss, puts a
// line in a way of the set. Misses of partition 5 into sets that hold none
// of its lines follow in the next cycles, and only one of them may grow it
// back to its maximum.
enum class FirstRequest { kOtherMiss, kOwnMiss, kHit };

bool tag_ue_rounds(const CaseArgs& args, const std::vector<FirstRequest>& kinds, unsigned rounds_wanted) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  start(tb);
  if (!tb.wait_init()) return tb.finish();
  QuotaBench bench(tb);
  Rng& rng = tb.rng();
  const uint8_t capped = 5;
  const uint8_t stranger = 6;
  const uint8_t foreign = 7;

  Config& shadow = bench.model.shadow();
  shadow.policy_mode = kModeForceSrrip;
  bench.runner.commit();
  std::vector<unsigned> damaged = bench.pick_sets(24, nullptr);
  std::vector<unsigned> others = bench.pick_sets(16, nullptr);
  if (!bench.fill(damaged, std::vector<uint8_t>(kWays, capped))) return tb.finish();
  if (!bench.fill(others, std::vector<uint8_t>(kWays, foreign))) return tb.finish();

  uint64_t seed = 0x51e0;
  unsigned rounds = 0;
  unsigned refused = 0;
  for (unsigned round = 0; round < rounds_wanted && tb.ok(); ++round) {
    shadow.quota_max[capped] = bench.model.occupancy(capped);
    bench.runner.commit();
    if (!tb.wait_quiet(16)) break;

    // One field-preserving uncorrectable error in a valid line of partition 5
    unsigned set = damaged[round];
    unsigned way = unsigned(rng.below(kWays));
    const LineState& state = bench.model.line(set, way);
    if (!state.valid || state.partition != capped) {
      tb.fail("set " + std::to_string(set) + " way " + std::to_string(way) + " holds no line of partition 5");
      break;
    }
    bool planted = false;
    for (unsigned attempt = 0; attempt < 64 && !planted; ++attempt) {
      ++seed;
      backdoor::inject_tag_error(set, way, 2, seed);
      TagView view;
      backdoor::read_tag(set, way, &view);
      if (view.ecc == 2 && view.valid && view.partition == capped) {
        planted = true;
      } else {
        backdoor::inject_tag_error(set, way, 2, seed);
      }
    }
    if (!planted) {
      tb.fail("no seed keeps the valid bit and partition of set " + std::to_string(set) + " way " +
              std::to_string(way));
      break;
    }
    bench.model.inject_tag_uncorrectable(set, way, true, capped);
    tb.line_dropped(bench.resident_line(set, way));

    // The first request meets the error, and the misses of partition 5 follow
    std::vector<MeshRequest> burst;
    FirstRequest kind = kinds[round % kinds.size()];
    if (kind == FirstRequest::kOtherMiss) {
      burst.push_back(make_request(rng, random_opcode(rng), bench.new_line(set), stranger));
    } else if (kind == FirstRequest::kOwnMiss) {
      burst.push_back(make_request(rng, random_opcode(rng), bench.new_line(set), capped));
    } else {
      unsigned hit_way = (way + 1 + unsigned(rng.below(kWays - 1))) % kWays;
      burst.push_back(make_request(rng, random_opcode(rng), bench.resident_line(set, hit_way), capped));
    }
    std::vector<unsigned> chosen = others;
    for (size_t i = chosen.size(); i > 1; --i) std::swap(chosen[i - 1], chosen[rng.below(i)]);
    for (unsigned k = 0; k < 3; ++k) {
      burst.push_back(make_request(rng, random_opcode(rng), bench.new_line(chosen[k]), capped));
    }
    unsigned through_before = bench.through;
    static const char* names[] = {"a miss of partition 6", "a miss of partition 5", "a hit"};
    bench.send_burst(burst, "round " + std::to_string(round) + ", first " + names[unsigned(kind)]);
    refused += bench.through - through_before;
    ++rounds;
  }
  print_stats(bench);
  std::printf("%u rounds, %u misses of partition 5 sent to memory\n", rounds, refused);
  if (refused == 0) tb.fail("no miss of partition 5 was held at its maximum");
  tb.set_final_clean(true);
  return tb.finish();
}

bool quota_tag_ue_same_cycle(const CaseArgs& args) {
  return tag_ue_rounds(args, {FirstRequest::kOtherMiss, FirstRequest::kHit}, 24);
}

// The first request is a miss of partition 5 itself, at its maximum, in the
// set of the damaged line
bool quota_tag_ue_own_miss(const CaseArgs& args) { return tag_ue_rounds(args, {FirstRequest::kOwnMiss}, 12); }

// DUELING SELECTORS
// Set dueling is on and the selector of partition 4 sits at its midpoint.
// Every burst alternates a primary miss in a leader set of partition 4 (of
// any partition), which moves the selector across 512, with a miss of
// partition 4 in a follower set whose learned and SRRIP victims differ. The
// selectors, miss counts and occupancy must match the model exactly. A
// follower may take the victim of either policy, because the selectors are
// not forwarded and the specification fixes no victim with more than one
// request in flight, and the case counts which one it took.
bool quota_duel_back_to_back(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  start(tb);
  if (!tb.wait_init()) return tb.finish();
  QuotaBench bench(tb);
  Rng& rng = tb.rng();
  const uint8_t dueling = 4;

  Config& shadow = bench.model.shadow();
  shadow.policy_mode = kModeDueling;
  shadow.bypass_enable = false;
  bench.runner.commit();
  const RefModel& model = bench.model;
  std::vector<unsigned> learned = bench.pick_sets(12, [&](unsigned s) { return model.learned_leader(s, dueling); });
  std::vector<unsigned> srrip = bench.pick_sets(12, [&](unsigned s) { return model.srrip_leader(s, dueling); });
  std::vector<unsigned> followers = bench.pick_sets(32, [&](unsigned s) {
    for (unsigned p = 0; p < kPartitions; ++p) {
      if (model.learned_leader(s, p) || model.srrip_leader(s, p)) return false;
    }
    return true;
  });
  if (!tb.ok()) return tb.finish();
  if (!bench.fill(followers, std::vector<uint8_t>(kWays, dueling))) return tb.finish();

  auto separates = [&](unsigned set) {
    VictimChoice by_srrip = model.choose_victim(set, dueling, Policy::kSrrip, false, kPredictedDistance);
    VictimChoice by_learned = model.choose_victim(set, dueling, Policy::kLearned, false, kPredictedDistance);
    return by_srrip.way >= 0 && by_learned.way >= 0 && by_srrip.way != by_learned.way;
  };

  // A read hit in way 0 gives it RRPV 0 and the largest ETR, which in most
  // sets parts the two victims again
  auto prepare = [&] {
    std::vector<MeshRequest> hits;
    for (unsigned set : followers) {
      if (!separates(set) && model.line(set, 0).valid) {
        hits.push_back(make_request(rng, kOpRead, bench.resident_line(set, 0), dueling));
      }
    }
    for (size_t first = 0; first < hits.size() && tb.ok(); first += 16) {
      std::vector<MeshRequest> part(hits.begin() + long(first),
                                    hits.begin() + long(std::min(hits.size(), first + 16)));
      bench.send_burst(part, "hits in the follower sets");
    }
  };
  prepare();

  unsigned learned_followers = 0;
  unsigned srrip_followers = 0;
  for (unsigned round = 0; round < 30 && tb.ok(); ++round) {
    std::vector<unsigned> usable;
    for (unsigned set : followers) {
      if (separates(set)) usable.push_back(set);
    }
    if (usable.size() < 8) {
      prepare();
      usable.clear();
      for (unsigned set : followers) {
        if (separates(set)) usable.push_back(set);
      }
    }
    for (size_t i = usable.size(); i > 1; --i) std::swap(usable[i - 1], usable[rng.below(i)]);
    unsigned pairs = std::min<unsigned>(2 + unsigned(rng.below(2)), unsigned(usable.size()));
    if (pairs < 2) {
      tb.fail("round " + std::to_string(round) + ": fewer than two follower sets separate the policies");
      break;
    }

    // The leader kind that crosses 512 from the selector expected at that point
    unsigned selector = bench.model.selector(dueling);
    std::vector<unsigned> learned_left = learned;
    std::vector<unsigned> srrip_left = srrip;
    std::vector<MeshRequest> burst;
    for (unsigned k = 0; k < pairs; ++k) {
      bool up = selector < kSelectorMidpoint;
      std::vector<unsigned>& pool = up ? learned_left : srrip_left;
      unsigned index = unsigned(rng.below(pool.size()));
      unsigned leader = pool[index];
      pool.erase(pool.begin() + index);
      uint8_t partition = uint8_t(rng.below(4));
      uint8_t opcode = random_opcode(rng);
      burst.push_back(make_request(rng, opcode, bench.new_line(leader), partition));
      selector = up ? selector + 1 : selector - 1;
      uint8_t follower_opcode = random_opcode(rng);
      bench.free_policy.insert(burst.size());
      burst.push_back(make_request(rng, follower_opcode, bench.new_line(usable[k]), dueling));
      if (selector < kSelectorMidpoint) {
        ++learned_followers;
      } else {
        ++srrip_followers;
      }
    }
    bench.send_burst(burst, "round " + std::to_string(round) + " selector " +
                                std::to_string(bench.model.selector(dueling)));
  }
  print_stats(bench);
  std::printf("%u follower misses planned under learned and %u under SRRIP, selector %u\n", learned_followers,
              srrip_followers, unsigned(bench.model.selector(dueling)));
  std::printf("%u followers took the policy of the selector after the leader miss before them, %u the one before\n",
              bench.took_selector, bench.took_other);
  if (bench.took_selector + bench.took_other != learned_followers + srrip_followers) {
    tb.fail("a follower miss took neither policy's victim");
  }
  tb.set_final_clean(true);
  return tb.finish();
}

// CASE TABLE
const CaseEntry kQuotaEdgeCases[] = {
    {"quota_max_back_to_back", 0x9a0e7101, quota_max_back_to_back},
    {"quota_min_owner_change", 0x9a0e7102, quota_min_owner_change},
    {"quota_tag_ue_same_cycle", 0x9a0e7103, quota_tag_ue_same_cycle},
    {"quota_tag_ue_own_miss", 0x9a0e7105, quota_tag_ue_own_miss},
    {"quota_duel_back_to_back", 0x9a0e7104, quota_duel_back_to_back},
};

const int kQuotaEdgeRegistered = register_cases(kQuotaEdgeCases, sizeof(kQuotaEdgeCases) / sizeof(kQuotaEdgeCases[0]));

}  // namespace
}  // namespace sfl
