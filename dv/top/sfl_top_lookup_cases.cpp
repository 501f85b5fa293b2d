#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "sfl_backdoor.h"
#include "sfl_regs.h"
#include "sfl_top_case.h"
#include "sfl_top_tb.h"

namespace sfl {
namespace {

// Partition 1 may only use way 0, so a miss of it always evicts the line in
// way 0 of its set and the victim is known before the miss is sent
constexpr uint8_t kNarrow = 1;
constexpr uint16_t kNarrowMask = 0x0001;
constexpr uint8_t kTrafficPartition = 0;
constexpr unsigned kRoundLimit = 20000;
constexpr unsigned kFillSettle = 48;

// ADDRESSES
class SetPool {
 public:
  SetPool(Rng& rng, unsigned sets) {
    for (unsigned set = 0; set < sets; ++set) sets_.push_back(set);
    for (size_t i = sets_.size(); i > 1; --i) std::swap(sets_[i - 1], sets_[rng.below(i)]);
  }
  unsigned take() {
    unsigned set = sets_.back();
    sets_.pop_back();
    return set;
  }
  size_t left() const { return sets_.size(); }

 private:
  std::vector<unsigned> sets_;
};

// Distinct lines of one set
uint64_t new_line(const RefModel& model, unsigned set, Rng& rng, std::set<uint64_t>& used) {
  for (;;) {
    uint64_t tag = 1 + rng.below((1ull << (kLineAddrBits - model.set_bits())) - 1);
    uint64_t line = model.line_addr_of(tag, set);
    if (used.insert(line).second) return line;
  }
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

const char* opcode_name(uint8_t opcode) {
  static const char* names[] = {"read", "full-line write", "partial write", "stash"};
  return opcode <= kOpStash ? names[opcode] : "unknown";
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

bool all_answered(const TopTb& tb, size_t count) {
  if (tb.direct_log.size() < count) return false;
  for (const MeshResponse* response : direct_responses(tb)) {
    if (!response) return false;
  }
  return true;
}

bool same_data(const LineData& seen, const LineData& expected) {
  if (seen.poison != expected.poison) return false;
  for (unsigned b = 0; b < kLineBytes; ++b) {
    if (!((expected.poison >> (b / 8)) & 1) && seen.bytes[b] != expected.bytes[b]) return false;
  }
  return true;
}

// Response of one request against its model outcome
void check_response(TopTb& tb, const MeshResponse* response, const Outcome& expected, const std::string& where) {
  if (!response) {
    tb.fail(where + ": no response");
    return;
  }
  uint8_t opcode = expected.rsp_data ? 0 : 1;
  if (response->opcode != opcode || response->error != expected.rsp_error) {
    tb.fail(where + ": response opcode " + std::to_string(response->opcode) + " status " +
            std::to_string(response->error) + ", expected " + std::to_string(opcode) + " and " +
            std::to_string(expected.rsp_error));
  } else if (expected.rsp_data && !same_data(response->data, expected.rsp)) {
    tb.fail(where + ": read data\n  expected " + hex_line(expected.rsp) + "\n  observed " +
            hex_line(response->data));
  }
}

// Requests sent at planned cycles, each accepted in the cycle it is sent
// while a request credit is held
struct Planned {
  MeshRequest request;
  uint64_t send_at = 0;
  uint64_t accepted = 0;
  bool sent = false;
};

void send_due(TopTb& tb, std::vector<Planned>& plan, size_t& sent_count) {
  for (Planned& item : plan) {
    if (!item.sent && tb.cycle() >= item.send_at) {
      tb.send(item.request);
      item.sent = true;
      ++sent_count;
    }
  }
}

// VICTIM WRITE-BACK AGAINST THE TRACKER LOOKUP
// Each round evicts a dirty line (A) from way 0 of one set by a write miss
// (B) of another line, and sends a request to A 1 to 5 cycles after B. That
// request finds A in the write tracker at P1 and must retry until A's B
// response, whose cycle the memory latency moves across the request's P1 to
// P3. A second set does the same (D evicting C) with D placed so that its
// tracker entry is allocated around the cycle A's entry is freed, which with
// nothing else live is the same entry. A request to C follows D.
struct VictimRound {
  unsigned gap = 1;          // acceptance of the request to A less that of B
  unsigned latency = 0;      // AXI memory latency, AR to R and W to B
  uint8_t opcode = kOpRead;  // request to A
  int realloc_offset = 0;    // planned P3 of D less the expected B of A
};

struct VictimLines {
  uint64_t a = 0;
  uint64_t b = 0;
  uint64_t c = 0;
  uint64_t d = 0;
};

struct VictimStats {
  unsigned rounds = 0;          // both pairs committed in acceptance order
  unsigned swapped_rounds = 0;  // a pair committed in the other order
  std::map<int, unsigned> b_after_request;  // B of A less the request's acceptance
  std::map<int, unsigned> d_against_b;       // acceptance of D plus 5 less the B of A
};

class VictimBench {
 public:
  explicit VictimBench(TopTb& bench) : tb(bench), runner(bench, model), sets(bench.rng(), model.sets()) {}

  // Way 0 of partition 1, SRRIP forced and no bypass, so every outcome of a
  // round is fixed by its own set
  void configure() {
    Config& shadow = model.shadow();
    shadow.way_mask[kNarrow] = kNarrowMask;
    shadow.policy_mode = kModeForceSrrip;
    shadow.bypass_enable = false;
    runner.commit();
  }

  VictimLines install() {
    VictimLines lines;
    unsigned first = sets.take();
    unsigned second = sets.take();
    lines.a = new_line(model, first, tb.rng(), used);
    lines.b = new_line(model, first, tb.rng(), used);
    lines.c = new_line(model, second, tb.rng(), used);
    lines.d = new_line(model, second, tb.rng(), used);
    runner.access(to_request(make_request(tb.rng(), kOpWriteFull, lines.a, kNarrow)));
    runner.access(to_request(make_request(tb.rng(), kOpWriteFull, lines.c, kNarrow)));
    return lines;
  }

  bool run(const VictimRound& round, const VictimLines& lines, const std::function<void(uint64_t)>& each_cycle);

  TopTb& tb;
  RefModel model;
  ExactRunner runner;
  SetPool sets;
  std::set<uint64_t> used;
  VictimStats stats;
};

// Outcomes of a round's four requests, with each set's two requests taken
// in the order given. Requests to different lines of one set may commit in
// either order, for example when the older one retries for lack of a
// hit-response slot.
struct Expectation {
  RefModel model;
  std::vector<Outcome> outcomes;
};

Expectation expect(const RefModel& base, const std::vector<Planned>& plan, bool first_swapped,
                   bool second_swapped) {
  Expectation expectation{base, std::vector<Outcome>(plan.size())};
  auto access = [&](size_t i) { expectation.outcomes[i] = expectation.model.access(to_request(plan[i].request)); };
  for (size_t pair : {size_t(0), size_t(2)}) {
    bool swapped = pair == 0 ? first_swapped : second_swapped;
    access(swapped ? pair + 1 : pair);
    access(swapped ? pair : pair + 1);
  }
  return expectation;
}

bool same_write(const AxiWrite& seen, const MemoryWrite& expected) {
  return seen.line_addr == expected.line_addr && seen.strobe == expected.strobe && !seen.error &&
         same_data(seen.data, expected.data);
}

// Differences between the round as seen and one expectation, none when it
// matches
std::vector<std::string> differences(TopTb& tb, const Expectation& expectation, const std::vector<Planned>& plan,
                                     const std::vector<const MeshResponse*>& responses,
                                     const std::set<uint64_t>& round_lines) {
  static const char* names[] = {"evicting write", "request to the victim", "second evicting write",
                                "second request"};
  std::vector<std::string> found;
  for (size_t i = 0; i < plan.size(); ++i) {
    const Outcome& outcome = expectation.outcomes[i];
    const MeshResponse* response = responses[i];
    uint8_t opcode = outcome.rsp_data ? 0 : 1;
    if (!response) {
      found.push_back(std::string(names[i]) + ": no response");
    } else if (response->opcode != opcode || response->error != outcome.rsp_error) {
      found.push_back(std::string(names[i]) + ": response opcode " + std::to_string(response->opcode) +
                      " status " + std::to_string(response->error) + ", expected " + std::to_string(opcode));
    } else if (outcome.rsp_data && !same_data(response->data, outcome.rsp)) {
      found.push_back(std::string(names[i]) + ": read data\n  expected " + hex_line(outcome.rsp) +
                      "\n  observed " + hex_line(response->data));
    }
  }

  // AXI reads and writes of the round's lines
  std::vector<uint64_t> reads_expected;
  std::vector<MemoryWrite> writes_expected;
  for (size_t i = 0; i < plan.size(); ++i) {
    if (expectation.outcomes[i].memory_read) reads_expected.push_back(plan[i].request.line_addr);
    for (const MemoryWrite& write : expectation.outcomes[i].memory_writes) writes_expected.push_back(write);
  }
  std::vector<uint64_t> reads_seen;
  for (uint64_t line : tb.ar_log) {
    if (round_lines.count(line)) reads_seen.push_back(line);
  }
  std::sort(reads_seen.begin(), reads_seen.end());
  std::sort(reads_expected.begin(), reads_expected.end());
  if (reads_seen != reads_expected) {
    found.push_back(std::to_string(reads_seen.size()) + " AXI reads of the round's lines, expected " +
                    std::to_string(reads_expected.size()));
  }
  std::vector<AxiWrite> writes_seen;
  for (const AxiWrite& write : tb.write_log) {
    if (round_lines.count(write.line_addr)) writes_seen.push_back(write);
  }
  for (const MemoryWrite& write : writes_expected) {
    auto match = std::find_if(writes_seen.begin(), writes_seen.end(),
                              [&](const AxiWrite& seen) { return same_write(seen, write); });
    if (match == writes_seen.end()) {
      found.push_back("expected AXI write of line " + hex64(write.line_addr) + " not seen\n  data " +
                      hex_line(write.data));
    } else {
      writes_seen.erase(match);
    }
  }
  for (const AxiWrite& write : writes_seen) found.push_back("unexpected AXI write of line " + hex64(write.line_addr));

  // Tags, dirty bits and data of the round's lines
  const RefModel& model = expectation.model;
  for (uint64_t line : round_lines) {
    unsigned set = model.set_index(line);
    int way = model.find_way(line);
    for (unsigned w = 0; w < kWays; ++w) {
      TagView tag;
      if (!backdoor::read_tag(set, w, &tag)) {
        found.push_back("backdoor cannot read set " + std::to_string(set));
        return found;
      }
      bool holds = tag.valid && tag.line_addr == line;
      if (holds != (int(w) == way)) {
        found.push_back("line " + hex64(line) + (holds ? " found" : " missing") + " in set " +
                        std::to_string(set) + " way " + std::to_string(w) + ", model way " + std::to_string(way));
        continue;
      }
      if (!holds) continue;
      const LineState& state = model.line(set, w);
      DataView data;
      backdoor::read_data(set, w, &data);
      if (tag.dirty != state.dirty || tag.partition != state.partition) {
        found.push_back("line " + hex64(line) + " dirty " + std::to_string(tag.dirty) + " partition " +
                        std::to_string(tag.partition) + ", model " + std::to_string(state.dirty) + " and " +
                        std::to_string(state.partition));
      } else if (data.ce_granules || data.ue_granules || data.data != model.current_line(line)) {
        found.push_back("data of line " + hex64(line) + "\n  expected " + hex_line(model.current_line(line)) +
                        "\n  observed " + hex_line(data.data));
      }
    }
  }
  return found;
}

bool VictimBench::run(const VictimRound& round, const VictimLines& lines,
                      const std::function<void(uint64_t)>& each_cycle) {
  Rng& rng = tb.rng();
  std::string where = std::string(opcode_name(round.opcode)) + " to the victim, gap " +
                      std::to_string(round.gap) + ", latency " + std::to_string(round.latency) +
                      ", reallocation offset " + std::to_string(round.realloc_offset) + ", lines A " +
                      hex64(lines.a) + " B " + hex64(lines.b) + " C " + hex64(lines.c) + " D " + hex64(lines.d);
  tb.timing().latency_min = round.latency;
  tb.timing().latency_max = round.latency;

  uint8_t evict_opcode = (stats.rounds + stats.swapped_rounds) % 2 ? kOpStash : kOpWriteFull;
  uint8_t second_opcode = uint8_t((round.opcode + 1) % 4);
  std::vector<Planned> plan(4);
  plan[0].request = make_request(rng, evict_opcode, lines.b, kNarrow);
  plan[1].request = make_request(rng, round.opcode, lines.a, kNarrow);
  plan[2].request = make_request(rng, evict_opcode, lines.d, kNarrow);
  plan[3].request = make_request(rng, second_opcode, lines.c, kNarrow);
  Expectation in_order = expect(model, plan, false, false);
  const std::vector<Outcome>& planned = in_order.outcomes;
  if (!planned[0].victim_dirty || planned[0].victim_line_addr != lines.a || !planned[2].victim_dirty ||
      planned[2].victim_line_addr != lines.c) {
    tb.fail(where + ": the model does not evict the dirty line of way 0");
    return false;
  }

  tb.ar_log.clear();
  tb.write_log.clear();
  tb.rsp_log.clear();
  tb.direct_log.clear();
  tb.keep_logs = true;
  uint64_t start = tb.cycle();
  plan[0].send_at = start;
  plan[1].send_at = start + round.gap;
  plan[2].send_at = ~0ull;
  plan[3].send_at = ~0ull;
  size_t sent = 0;
  uint64_t aw_a = 0;
  uint64_t b_a = 0;
  while (tb.ok() && (sent < plan.size() || !all_answered(tb, plan.size()))) {
    if (tb.cycle() - start > kRoundLimit) {
      tb.fail(where + ": round not answered after " + std::to_string(kRoundLimit) + " cycles");
      break;
    }
    send_due(tb, plan, sent);
    if (each_cycle) each_cycle(tb.cycle() - start);
    uint64_t now = tb.cycle();
    size_t logged = tb.direct_log.size();
    tb.step();

    // Acceptance cycles from the direct log, which grows by one per request
    for (size_t i = logged; i < tb.direct_log.size(); ++i) plan[i].accepted = now;

    // D is placed from the AW of A, because the W to B latency is fixed
    bool pending = tb.write_pending(lines.a);
    if (!aw_a && pending) {
      aw_a = now;
      int64_t p3 = int64_t(aw_a + round.latency) + round.realloc_offset;
      plan[2].send_at = uint64_t(std::max<int64_t>(p3 - 5, int64_t(tb.cycle())));
      plan[3].send_at = plan[2].send_at + 1 + (round.gap + 1) % 3;
    }
    if (aw_a && !b_a && !pending) b_a = now;
  }

  // A fill reaches the data array some cycles after its R beat, when the
  // slice can already look idle at the ports, and the fill port may wait 16
  // cycles and then stall the pipeline for 5
  std::set<uint64_t> round_lines = {lines.a, lines.b, lines.c, lines.d};
  auto settled = [&] {
    for (uint64_t line : round_lines) {
      if (tb.read_pending(line) || tb.write_pending(line)) return false;
    }
    return true;
  };
  uint64_t answered = tb.cycle();
  while (tb.ok() && !settled()) {
    if (tb.cycle() - answered > kRoundLimit) {
      tb.fail(where + ": AXI transactions of the round still open after " + std::to_string(kRoundLimit) +
              " cycles");
      break;
    }
    tb.step();
  }
  tb.step(kFillSettle);
  tb.keep_logs = false;
  if (!tb.ok()) return false;
  if (!b_a) {
    tb.fail(where + ": no B response of the victim seen");
    return false;
  }

  // The round against the model in acceptance order, else with either pair
  // swapped
  std::vector<const MeshResponse*> responses = direct_responses(tb);
  std::vector<std::string> errors = differences(tb, in_order, plan, responses, round_lines);
  bool first_swapped = false;
  bool second_swapped = false;
  if (!errors.empty()) {
    for (unsigned order = 1; order < 4; ++order) {
      Expectation other = expect(model, plan, order & 1, order & 2);
      if (differences(tb, other, plan, responses, round_lines).empty()) {
        first_swapped = order & 1;
        second_swapped = order & 2;
        model = std::move(other.model);
        errors.clear();
        break;
      }
    }
    if (!errors.empty()) {
      for (const std::string& error : errors) tb.fail(where + ": " + error);
      return false;
    }
  } else {
    model = std::move(in_order.model);
  }

  // A read of a line whose write-back is in flight waits for the B
  if (!first_swapped && round.opcode == kOpRead && responses[1] && responses[1]->cycle <= b_a) {
    tb.fail(where + ": read of the victim answered in cycle " + std::to_string(responses[1]->cycle) +
            ", before the victim's B in cycle " + std::to_string(b_a));
  }
  if (first_swapped || second_swapped) {
    ++stats.swapped_rounds;
    return tb.ok();
  }
  ++stats.b_after_request[int(int64_t(b_a) - int64_t(plan[1].accepted))];
  ++stats.d_against_b[int(int64_t(plan[2].accepted + 5) - int64_t(b_a))];
  ++stats.rounds;
  return tb.ok();
}

void print_spread(const char* title, const std::map<int, unsigned>& spread) {
  std::string text;
  for (const auto& [offset, count] : spread) text += " " + std::to_string(offset) + ":" + std::to_string(count);
  std::printf("%s:%s\n", title, text.c_str());
}

void print_victim_stats(const VictimStats& stats) {
  std::printf("%u rounds in acceptance order, %u with a pair committed the other way round\n", stats.rounds,
              stats.swapped_rounds);
  print_spread("B of the victim less the request's acceptance, cycles:rounds", stats.b_after_request);
  print_spread("P3 of the second miss at the earliest less the B of the victim, cycles:rounds",
               stats.d_against_b);
}

// Every round must run, and at least half in acceptance order, in which the
// request to the victim meets the tracker entry
void check_round_count(TopTb& tb, const VictimStats& stats, unsigned rounds) {
  if (stats.rounds + stats.swapped_rounds != rounds) {
    tb.fail("only " + std::to_string(stats.rounds + stats.swapped_rounds) + " of " + std::to_string(rounds) +
            " rounds ran");
  } else if (2 * stats.rounds < rounds) {
    tb.fail("only " + std::to_string(stats.rounds) + " of " + std::to_string(rounds) +
            " rounds committed in acceptance order");
  }
}

const uint8_t kVictimOpcodes[] = {kOpRead, kOpWriteFull, kOpWritePartial, kOpStash};

bool lookup_victim_b_window(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  if (!tb.wait_init()) return tb.finish();
  VictimBench bench(tb);
  bench.configure();

  // Gaps of 1 to 5 cycles, latencies 0 to 9, each opcode
  unsigned index = 0;
  for (unsigned gap = 1; gap <= 5 && tb.ok(); ++gap) {
    for (unsigned latency = 0; latency < 10 && tb.ok(); ++latency) {
      VictimRound round;
      round.gap = gap;
      round.latency = latency;
      round.opcode = kVictimOpcodes[index % 4];
      round.realloc_offset = int(index % 5) - 2;
      ++index;
      tb.timing().latency_min = 120;
      tb.timing().latency_max = 120;
      VictimLines lines = bench.install();
      if (!tb.wait_quiet(16)) break;
      bench.run(round, lines, nullptr);
    }
  }
  print_victim_stats(bench.stats);
  check_round_count(tb, bench.stats, 50);
  tb.timing() = fixed_memory();
  tb.set_final_clean(true);
  return tb.finish();
}

// The same rounds beside hits that make data-array stalls, with the
// response credits withheld while the round's requests pass P1
bool lookup_victim_stalls(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  if (!tb.wait_init()) return tb.finish();
  VictimBench bench(tb);
  bench.configure();
  const unsigned rounds = 60;

  // Round lines first, while the slice is quiet
  std::vector<VictimLines> round_lines;
  for (unsigned i = 0; i < rounds && tb.ok(); ++i) round_lines.push_back(bench.install());

  // Three requests in four are partial write hits of way 0, whose P7 writes
  // meet the P4 reads of later hits in that bank and stall the pipeline
  auto traffic = std::make_shared<std::vector<uint64_t>>();
  for (unsigned i = 0; i < 48 && tb.ok(); ++i) {
    uint64_t line = new_line(bench.model, bench.sets.take(), tb.rng(), bench.used);
    bench.runner.access(to_request(make_request(tb.rng(), kOpWriteFull, line, kTrafficPartition)));
    traffic->push_back(line);
  }
  if (!tb.ok()) return tb.finish();
  auto position = std::make_shared<uint64_t>(0);
  Agent agent;
  agent.name = "bank0";
  agent.rate = 0.6;
  agent.max_outstanding = 48;
  agent.generate = [traffic, position](Rng& rng, MeshRequest& request) {
    uint64_t n = (*position)++;
    uint8_t opcode = n % 4 == 3 ? kOpRead : kOpWritePartial;
    request = make_request(rng, opcode, (*traffic)[n % traffic->size()], kTrafficPartition);
  };
  tb.add_agent(agent);
  tb.step(200);

  for (unsigned i = 0; i < rounds && tb.ok(); ++i) {
    VictimRound round;
    round.gap = 1 + i % 5;
    round.latency = (i / 5) % 12;
    round.opcode = kVictimOpcodes[i % 4];
    round.realloc_offset = int(i % 3) - 1;

    // Credits withheld from the start for a time that varies by round, then
    // granted at random until the round ends
    unsigned hold = 10 + 8 * (i % 6);
    bench.run(round, round_lines[i], [&tb, hold](uint64_t elapsed) {
      tb.set_rsp_withhold(elapsed < hold ? 1.0 : 0.5);
    });
    tb.set_rsp_withhold(0.0);
  }
  tb.agent(0).limit = tb.agent(0).issued;
  tb.timing() = fixed_memory();
  tb.wait_idle();
  print_victim_stats(bench.stats);
  std::printf("traffic: %llu requests, no request credit in %llu cycles, no write-data credit in %llu\n",
              (unsigned long long)tb.agent(0).issued, (unsigned long long)tb.credit_starved_cycles(),
              (unsigned long long)tb.wdata_starved_cycles());
  check_round_count(tb, bench.stats, rounds);
  tb.set_final_clean(true);
  return tb.finish();
}

// STASH PARTITION AGAINST A COMMIT
// Three configurations differ in the stash partition, the override and the
// way masks of partitions 3, 5 and 7, so that in an empty set each mix of a
// partition from one configuration and a mask from another puts the line in
// a different way or partition. A stream of stashes (mesh partition 7),
// full-line writes (partition 3) and reads (partition 5), each to an empty
// set, runs across a commit written at a different cycle in each round.
struct Epoch {
  bool override_on = true;
  uint8_t stash_partition = 3;
  uint16_t mask3 = 0;
  uint16_t mask5 = 0;
  uint16_t mask7 = 0;
};

const Epoch kEpochs[] = {
    {true, 3, 0x0003, 0x000c, 0x3000},
    {true, 5, 0x0030, 0x00c0, 0xc000},
    {false, 3, 0x0300, 0x0c00, 0x0030},
};

void apply_epoch(Config& config, const Epoch& epoch) {
  config.stash_override = epoch.override_on;
  config.stash_partition = epoch.stash_partition;
  config.way_mask[3] = epoch.mask3;
  config.way_mask[5] = epoch.mask5;
  config.way_mask[7] = epoch.mask7;
  config.policy_mode = kModeForceSrrip;
  config.bypass_enable = false;
}

void write_epoch(TopTb& tb, const Epoch& epoch) {
  uint32_t policy = SFL_POLICY_MODE_SRRIP | (uint32_t(epoch.stash_partition) << SFL_POLICY_STASH_PARTITION_SHIFT) |
                    (epoch.override_on ? SFL_POLICY_STASH_OVERRIDE : 0);
  tb.write_reg(SFL_POLICY_OFFSET, policy);
  tb.write_reg(SFL_WAY_MASK_OFFSET(3), epoch.mask3);
  tb.write_reg(SFL_WAY_MASK_OFFSET(5), epoch.mask5);
  tb.write_reg(SFL_WAY_MASK_OFFSET(7), epoch.mask7);
}

struct Placed {
  MeshRequest request;
  unsigned set = 0;
  uint64_t accepted = 0;
  const MeshResponse* response = nullptr;
};

bool lookup_stash_commit(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();

  // One model per configuration, each seeing every request in an empty set
  std::vector<std::unique_ptr<RefModel>> models;
  for (const Epoch& epoch : kEpochs) {
    models.push_back(std::make_unique<RefModel>());
    apply_epoch(models.back()->shadow(), epoch);
    models.back()->commit();
  }
  SetPool sets(rng, models[0]->sets());
  std::set<uint64_t> used;
  write_epoch(tb, kEpochs[0]);
  tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  tb.step(16);

  const unsigned rounds = 30;
  const unsigned stream = 24;
  unsigned checked = 0;
  unsigned after_clear = 0;
  std::map<std::string, unsigned> seen_epochs;  // old or new, by opcode
  for (unsigned round = 0; round < rounds && tb.ok(); ++round) {
    unsigned old_epoch = round % 3;
    unsigned new_epoch = (round + 1) % 3;
    unsigned offset = round % 15;
    std::string where = "round " + std::to_string(round) + " commit at offset " + std::to_string(offset);
    write_epoch(tb, kEpochs[new_epoch]);
    if (!tb.wait_quiet(8)) break;

    std::vector<Placed> placed;
    for (unsigned i = 0; i < stream; ++i) {
      Placed item;
      item.set = sets.take();
      uint64_t line = new_line(*models[0], item.set, rng, used);
      unsigned kind = i % 4;
      uint8_t opcode = kind < 2 ? kOpStash : kind == 2 ? kOpWriteFull : kOpRead;
      uint8_t partition = kind < 2 ? 7 : kind == 2 ? 3 : 5;
      item.request = make_request(rng, opcode, line, partition);
      placed.push_back(item);
    }
    tb.direct_log.clear();
    tb.rsp_log.clear();
    tb.keep_logs = true;
    for (const Placed& item : placed) tb.send(item.request);
    tb.step(offset);
    tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
    uint64_t written = tb.apb_access_cycle();
    uint64_t cleared = 0;
    while (tb.ok() && !cleared) {
      if (!(tb.read_reg(SFL_STATUS_OFFSET) & SFL_STATUS_COMMIT_PENDING)) cleared = tb.apb_access_cycle();
      if (tb.cycle() - written > 64) {
        tb.fail(where + ": COMMIT_PENDING still set 64 cycles after the write");
        break;
      }
    }
    bool idle = tb.wait_idle();
    tb.keep_logs = false;
    if (!idle || !tb.ok()) break;
    if (tb.direct_log.size() != placed.size()) {
      tb.fail(where + ": " + std::to_string(tb.direct_log.size()) + " requests sent");
      break;
    }
    std::vector<const MeshResponse*> responses = direct_responses(tb);
    for (size_t i = 0; i < placed.size(); ++i) {
      placed[i].response = responses[i];
      placed[i].accepted = responses[i] ? responses[i]->accept_cycle : 0;
    }

    // Each request against both configurations
    for (Placed& item : placed) {
      std::string what = where + ", " + opcode_name(item.request.opcode) + " of line " +
                         hex64(item.request.line_addr) + " accepted " +
                         std::to_string(int64_t(item.accepted) - int64_t(written)) + " cycles after the commit write";
      Outcome under_old = models[old_epoch]->access(to_request(item.request));
      Outcome under_new = models[new_epoch]->access(to_request(item.request));
      check_response(tb, item.response, under_new, what);

      int found = -1;
      TagView found_tag;
      for (unsigned way = 0; way < kWays; ++way) {
        TagView tag;
        if (!backdoor::read_tag(item.set, way, &tag)) {
          tb.fail(what + ": backdoor cannot read the set");
          break;
        }
        if (!tag.valid) continue;
        if (found >= 0 || tag.line_addr != item.request.line_addr) {
          tb.fail(what + ": set " + std::to_string(item.set) + " holds more than the line");
          break;
        }
        found = int(way);
        found_tag = tag;
      }
      if (found < 0) {
        tb.fail(what + ": line not installed");
        continue;
      }
      auto matches = [&](const Outcome& outcome) {
        return outcome.allocated && outcome.victim_way == found && outcome.partition == found_tag.partition;
      };
      bool is_old = matches(under_old);
      bool is_new = matches(under_new);
      if (!is_old && !is_new) {
        tb.fail(what + ": way " + std::to_string(found) + " partition " + std::to_string(found_tag.partition) +
                ", expected way " + std::to_string(under_old.victim_way) + " partition " +
                std::to_string(under_old.partition) + " (configuration before) or way " +
                std::to_string(under_new.victim_way) + " partition " + std::to_string(under_new.partition) +
                " (after)");
        continue;
      }
      if (cleared && item.accepted > cleared && !is_new) {
        tb.fail(what + ": accepted after COMMIT_PENDING read 0 and placed by the configuration before");
      }
      if (item.accepted > cleared) ++after_clear;
      RefModel& chosen = is_new ? *models[new_epoch] : *models[old_epoch];
      DataView data;
      backdoor::read_data(item.set, unsigned(found), &data);
      if (found_tag.dirty != chosen.line(item.set, unsigned(found)).dirty ||
          data.data != chosen.data(item.set, unsigned(found))) {
        tb.fail(what + ": dirty bit or data differ from the model");
      }
      ++seen_epochs[std::string(opcode_name(item.request.opcode)) + (is_new ? " new" : " old")];
      ++checked;
    }
    tb.step(8);
  }
  std::printf("%u requests placed, %u accepted after COMMIT_PENDING read 0\n", checked, after_clear);
  for (const auto& [name, count] : seen_epochs) std::printf("  %s configuration: %u\n", name.c_str(), count);
  if (checked != rounds * stream) tb.fail("only " + std::to_string(checked) + " requests checked");
  tb.set_final_clean(true);
  return tb.finish();
}

// HITS TO ONE LINE WHILE THE RESPONSE QUEUES FILL AND DRAIN
// Runs of four requests to one resident line (read, partial write, read,
// stash) are sent back to back beside read misses of lines never used
// again. The response credits are withheld for spells of 20 to 150 cycles
// and then granted at once, one at a time or at random, so the hit-response
// and fill-response queues fill, drain and are popped in the cycle after a
// push.
bool lookup_rsp_queue_hits(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  if (!tb.wait_init()) return tb.finish();
  RefModel model;
  ExactRunner runner(tb, model);
  Rng& rng = tb.rng();
  SetPool sets(rng, model.sets());
  std::set<uint64_t> used;

  auto hot = std::make_shared<std::vector<uint64_t>>();
  for (unsigned i = 0; i < 12 && tb.ok(); ++i) {
    uint64_t line = new_line(model, sets.take(), rng, used);
    runner.access(to_request(make_request(rng, kOpWriteFull, line, 0)));
    hot->push_back(line);
  }
  auto cold = std::make_shared<std::vector<uint64_t>>();
  for (unsigned i = 0; i < 600; ++i) cold->push_back(new_line(model, sets.take(), rng, used));
  if (!tb.ok()) return tb.finish();

  auto position = std::make_shared<uint64_t>(0);
  Agent runs;
  runs.name = "runs";
  runs.rate = 1.0;
  runs.max_outstanding = 64;
  runs.generate = [hot, position](Rng& rng, MeshRequest& request) {
    uint64_t n = (*position)++;
    const uint8_t order[] = {kOpRead, kOpWritePartial, kOpRead, kOpStash};
    request = make_request(rng, order[n % 4], (*hot)[(n / 4) % hot->size()], 0);
  };
  tb.add_agent(runs);
  auto next_cold = std::make_shared<size_t>(0);
  Agent misses;
  misses.name = "misses";
  misses.rate = 0.15;
  misses.max_outstanding = 24;
  misses.limit = cold->size();
  misses.generate = [cold, next_cold](Rng& rng, MeshRequest& request) {
    request = make_request(rng, kOpRead, (*cold)[(*next_cold)++], 0);
  };
  tb.add_agent(misses);

  uint64_t end = tb.cycle() + 16000;
  size_t most_waiting = 0;
  unsigned spells = 0;
  while (tb.ok() && tb.cycle() < end) {
    unsigned hold = 20 + unsigned(rng.below(131));
    tb.set_rsp_withhold(1.0);
    for (unsigned i = 0; i < hold && tb.ok(); ++i) {
      tb.step();
      most_waiting = std::max(most_waiting, tb.outstanding());
    }
    unsigned mode = spells++ % 3;
    unsigned open = 10 + unsigned(rng.below(51));
    tb.set_rsp_withhold(mode == 0 ? 0.0 : mode == 1 ? 0.5 : 0.9);
    tb.step(open);
  }
  tb.set_rsp_withhold(0.0);
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued;
  tb.wait_idle();
  std::printf("%u credit spells, %llu run requests, %llu misses, at most %zu requests waiting, no request credit in "
              "%llu cycles\n",
              spells, (unsigned long long)tb.agent(0).issued, (unsigned long long)tb.agent(1).issued, most_waiting,
              (unsigned long long)tb.credit_starved_cycles());
  if (tb.agent(1).issued < 100) tb.fail("fewer than 100 misses sent");
  if (tb.credit_starved_cycles() == 0) tb.fail("the withheld credits never held back a request");
  tb.set_final_clean(true);
  return tb.finish();
}

// CASE TABLE
const CaseEntry kLookupCases[] = {
    {"lookup_victim_b_window", 0x5f1c7301, lookup_victim_b_window},
    {"lookup_victim_stalls", 0x5f1c7302, lookup_victim_stalls},
    {"lookup_stash_commit", 0x5f1c7303, lookup_stash_commit},
    {"lookup_rsp_queue_hits", 0x5f1c7304, lookup_rsp_queue_hits},
};

const int kLookupRegistered = register_cases(kLookupCases, sizeof(kLookupCases) / sizeof(kLookupCases[0]));

}  // namespace
}  // namespace sfl
