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

constexpr unsigned kTargetsPerFetch = 8;  // Parameters, targets per MSHR
// Joined writes keep their flits in the write-data buffer until the fill, so
// the writes of a round stay below the 32 write-data credits
constexpr unsigned kRoundWrites = 28;
constexpr unsigned kTrackerEntries = 64;  // Parameters, write tracker entries
constexpr unsigned kWriteBackEntries = 32;
// Entries kept for maintenance while it has work (Microarchitecture,
// Write-backs and the write tracker), so a mesh miss with a dirty victim needs
// one more than these free
constexpr unsigned kTrackerKept = 8;
constexpr unsigned kWriteBackKept = 4;
// A miss that is not made to wait completes well inside this, and one that
// waits stays unanswered for the whole window
constexpr uint64_t kProceedBound = 64;
constexpr uint64_t kRetryWindow = 400;
constexpr uint64_t kWakeBound = 120;

// ADDRESSES
uint64_t line_in_set(const RefModel& model, unsigned set, Rng& rng) {
  uint64_t tag = rng.below(1ull << (kLineAddrBits - model.set_bits()));
  return model.line_addr_of(tag, set);
}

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
  void remove(unsigned set) { sets_.erase(std::remove(sets_.begin(), sets_.end(), set), sets_.end()); }

 private:
  std::vector<unsigned> sets_;
};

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
  static const char* names[] = {"read", "write", "partial write", "stash"};
  return opcode <= kOpStash ? names[opcode] : "unknown";
}

bool wait_until(TopTb& tb, const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t start = tb.cycle();
  while (!done()) {
    if (!tb.ok()) return false;
    if (tb.cycle() - start > limit) {
      tb.fail(what + " not seen after " + std::to_string(limit) + " cycles");
      return false;
    }
    tb.step();
  }
  return true;
}

// Responses to the directed requests, by sending order. An ID goes back to
// the pool only with its response, so a response belongs to the earliest
// unanswered request that carried its ID.
std::vector<const MeshResponse*> match_responses(const TopTb& tb) {
  std::vector<const MeshResponse*> matched(tb.direct_log.size(), nullptr);
  for (const MeshResponse& response : tb.rsp_log) {
    for (size_t i = 0; i < tb.direct_log.size(); ++i) {
      if (!matched[i] && tb.direct_log[i] == response.txn_id) {
        matched[i] = &response;
        break;
      }
    }
  }
  return matched;
}

size_t answered(const TopTb& tb) {
  size_t count = 0;
  for (const MeshResponse* response : match_responses(tb)) count += response != nullptr;
  return count;
}

// Response against the model's outcome of the same request
bool same_response(TopTb& tb, const Outcome& expected, const MeshResponse* seen, const std::string& where) {
  if (!seen) {
    tb.fail(where + ": no response");
    return false;
  }
  uint8_t opcode = expected.rsp_data ? 0 : 1;
  if (seen->opcode != opcode || seen->error != expected.rsp_error) {
    tb.fail(where + ": response opcode " + std::to_string(seen->opcode) + " status " +
            std::to_string(seen->error) + ", expected " + std::to_string(opcode) + " and " +
            std::to_string(expected.rsp_error));
    return false;
  }
  if (!expected.rsp_data) return true;
  bool same = seen->data.poison == expected.rsp.poison;
  for (unsigned b = 0; b < kLineBytes && same; ++b) {
    if (!((expected.rsp.poison >> (b / 8)) & 1)) same = seen->data.bytes[b] == expected.rsp.bytes[b];
  }
  if (!same) {
    tb.fail(where + ": read data\n  expected " + hex_line(expected.rsp) + "\n  observed " +
            hex_line(seen->data));
  }
  return same;
}

// Cached copy against the model
bool check_cached(TopTb& tb, RefModel& model, uint64_t line, const std::string& where) {
  unsigned set = model.set_index(line);
  int way = model.find_way(line);
  for (unsigned w = 0; w < kWays; ++w) {
    TagView tag;
    if (!backdoor::read_tag(set, w, &tag)) {
      tb.fail(where + ": backdoor cannot read set " + std::to_string(set));
      return false;
    }
    bool holds = tag.valid && tag.line_addr == line;
    if (holds != (int(w) == way)) {
      tb.fail(where + ": line " + hex64(line) + (holds ? " found" : " missing") + " in set " +
              std::to_string(set) + " way " + std::to_string(w) + ", model way " + std::to_string(way));
      return false;
    }
    if (!holds) continue;
    const LineState& state = model.line(set, w);
    if (tag.dirty != state.dirty) {
      tb.fail(where + ": line " + hex64(line) + " dirty " + std::to_string(tag.dirty) + ", model " +
              std::to_string(state.dirty));
      return false;
    }
    DataView data;
    backdoor::read_data(set, w, &data);
    if (data.ce_granules || data.ue_granules || data.data != model.data(set, w)) {
      tb.fail(where + ": data of line " + hex64(line) + "\n  expected " + hex_line(model.data(set, w)) +
              "\n  observed " + hex_line(data.data));
      return false;
    }
  }
  return true;
}

// Full-line writes of new lines into the given sets, one per set at a time,
// so that each lands in the lowest invalid way as the model places it.
// Returns the lines by set and way.
std::vector<std::vector<uint64_t>> fill_ways(TopTb& tb, RefModel& model, const std::vector<unsigned>& sets,
                                             unsigned ways, uint8_t partition) {
  std::vector<std::vector<uint64_t>> lines(sets.size());
  for (unsigned w = 0; w < ways && tb.ok(); ++w) {
    for (size_t k = 0; k < sets.size(); ++k) {
      MeshRequest write = make_request(tb.rng(), kOpWriteFull, line_in_set(model, sets[k], tb.rng()), partition);
      Outcome outcome = model.access(to_request(write));
      if (!outcome.allocated || outcome.victim_way != int(w) || outcome.victim_valid) {
        tb.fail("model does not place line " + hex64(write.line_addr) + " in empty way " + std::to_string(w));
      }
      lines[k].push_back(write.line_addr);
      tb.send(write);
    }
    wait_until(tb, [&] { return tb.outstanding() == 0 && tb.direct_pending() == 0; }, 20000,
               "completions of the fill writes");
  }
  return lines;
}

// MSHR TARGET LISTS AND FILLS
// Each line gets a fetch with eight targets, the most a fetch takes, and one
// or two more requests that must retry until the fill. The lines' R beats
// are held, then released together so that fills of different MSHRs come in
// consecutive cycles and in an order other than the AR order.
struct Sent {
  size_t line = 0;     // index into the round's lines
  unsigned place = 0;  // position in the line's request order
  uint8_t opcode = 0;
  Outcome expected;
};

uint8_t target_opcode(Rng& rng) {
  unsigned roll = unsigned(rng.below(20));
  if (roll < 8) return kOpRead;
  if (roll < 16) return kOpWritePartial;
  return roll < 18 ? kOpWriteFull : kOpStash;
}

struct TargetStats {
  uint64_t drain_max = 0;  // release of the held R beats to the last handshake
  int around_first = 1000;  // acceptance of a request sent around a fill, less that fill's R handshake
  int around_last = -1000;
};

bool target_round(TopTb& tb, RefModel& model, SetPool& sets, unsigned round, TargetStats& stats) {
  Rng& rng = tb.rng();
  if (!tb.wait_quiet(16)) return false;
  unsigned count = 3 + unsigned(rng.below(8));
  bool backpressure = round % 2 == 1;
  tb.set_wdata_delay(round % 3 == 2 ? 0.4 : 0.0);
  std::vector<uint64_t> lines;
  for (unsigned k = 0; k < count; ++k) lines.push_back(line_in_set(model, sets.take(), rng));
  std::string where_round = "round " + std::to_string(round);

  // Target lists. The last line gets two targets, so that the requests sent
  // around its fill can still join.
  std::vector<std::vector<MeshRequest>> lists(count);
  unsigned writes = 0;
  auto add = [&](unsigned k, uint8_t opcode) {
    if (opcode != kOpRead && writes >= kRoundWrites) opcode = kOpRead;
    writes += opcode != kOpRead;
    lists[k].push_back(make_request(rng, opcode, lines[k], 0));
  };
  for (unsigned k = 0; k < count; ++k) {
    add(k, (k + round) % 2 ? kOpWritePartial : kOpRead);
    if (k == count - 1) {
      add(k, target_opcode(rng));
      continue;
    }
    for (unsigned t = 1; t < kTargetsPerFetch; ++t) add(k, target_opcode(rng));
    unsigned extra = 1 + unsigned(rng.below(2));
    for (unsigned t = 0; t < extra; ++t) add(k, rng.below(2) ? kOpRead : kOpWritePartial);
  }

  tb.rsp_log.clear();
  tb.direct_log.clear();
  tb.ar_log.clear();
  tb.write_log.clear();
  tb.keep_logs = true;
  for (uint64_t line : lines) tb.hold_read(line);
  std::vector<Sent> sent;
  for (unsigned t = 0; t < kTargetsPerFetch + 2; ++t) {
    for (unsigned k = 0; k < count; ++k) {
      if (t >= lists[k].size()) continue;
      Sent record;
      record.line = k;
      record.place = t;
      record.opcode = lists[k][t].opcode;
      record.expected = model.access(to_request(lists[k][t]));
      if (t == 0 && (!record.expected.allocated || record.expected.victim_valid)) {
        tb.fail(where_round + ": model does not allocate line " + hex64(lines[k]) + " in an empty set");
      }
      sent.push_back(record);
      tb.send(lists[k][t]);
    }
  }

  // Joined writes complete at the join, before any R beat
  size_t joined_writes = 0;
  for (const Sent& record : sent) joined_writes += record.place < kTargetsPerFetch && record.opcode != kOpRead;
  auto joined = [&] { return tb.direct_pending() == 0 && tb.ar_log.size() >= count && answered(tb) >= joined_writes; };
  if (!wait_until(tb, joined, 4000, where_round + ": completions of the joined writes")) {
    tb.keep_logs = false;
    return false;
  }
  tb.step(tb.timing().latency_max + 8);
  std::vector<const MeshResponse*> early = match_responses(tb);
  for (size_t i = 0; i < sent.size(); ++i) {
    bool joined_write = sent[i].place < kTargetsPerFetch && sent[i].opcode != kOpRead;
    if (bool(early[i]) != joined_write) {
      tb.fail(where_round + ": " + opcode_name(sent[i].opcode) + " at place " + std::to_string(sent[i].place) +
              " of line " + hex64(lines[sent[i].line]) + (early[i] ? " answered" : " unanswered") +
              " while the fetch is held");
    }
  }

  // Back-to-back fills, one line kept back and released with requests around its fill
  uint64_t late = lines.back();
  if (backpressure) tb.set_rsp_withhold(1.0);
  uint64_t release = tb.cycle();
  for (uint64_t line : lines) {
    if (line != late) tb.release_read(line);
  }
  uint64_t late_release = release + 2 + rng.below(std::max<uint64_t>(2, count));
  uint64_t around_start = late_release - 3 + rng.below(4);
  std::vector<MeshRequest> around;
  for (unsigned i = 0; i < 6; ++i) {
    around.push_back(make_request(rng, i % 2 ? kOpRead : (i % 4 ? kOpWriteFull : kOpWritePartial), late, 0));
  }
  uint64_t withhold_end = release + 30 + rng.below(60);
  size_t next_around = 0;
  uint64_t last_drain = release;
  uint64_t late_handshake = 0;
  bool drained = false;
  while (tb.ok() && (next_around < around.size() || !drained || tb.cycle() < withhold_end)) {
    if (tb.cycle() - release > 4000) {
      tb.fail(where_round + ": fills not taken");
      break;
    }
    if (tb.cycle() == late_release) tb.release_read(late);
    if (next_around < around.size() && tb.cycle() >= around_start + next_around) {
      Sent record;
      record.line = count - 1;
      record.place = kTargetsPerFetch + 2 + unsigned(next_around);
      record.opcode = around[next_around].opcode;
      record.expected = model.access(to_request(around[next_around]));
      sent.push_back(record);
      tb.send(around[next_around]);
      ++next_around;
    }
    if (tb.cycle() == withhold_end) tb.set_rsp_withhold(0.0);
    tb.step();
    if (!late_handshake && tb.cycle() > late_release && !tb.read_pending(late)) late_handshake = tb.cycle() - 1;
    if (!drained) {
      drained = true;
      for (uint64_t line : lines) drained = drained && !tb.read_pending(line);
      if (drained) last_drain = tb.cycle();
    }
  }
  tb.set_rsp_withhold(0.0);
  bool idle = tb.wait_idle(20000);
  tb.keep_logs = false;
  if (!idle) return false;
  stats.drain_max = std::max(stats.drain_max, last_drain - release);

  // Every response against the model in acceptance order
  std::vector<const MeshResponse*> matched = match_responses(tb);
  if (matched.size() != sent.size()) {
    tb.fail(where_round + ": " + std::to_string(matched.size()) + " requests logged, " +
            std::to_string(sent.size()) + " sent");
    return false;
  }
  for (size_t i = 0; i < sent.size(); ++i) {
    std::string where = where_round + ": " + opcode_name(sent[i].opcode) + " at place " +
                        std::to_string(sent[i].place) + " of line " + hex64(lines[sent[i].line]);
    if (!same_response(tb, sent[i].expected, matched[i], where)) continue;
    if (sent[i].place >= kTargetsPerFetch + 2) {
      int offset = int(int64_t(matched[i]->accept_cycle) - int64_t(late_handshake));
      stats.around_first = std::min(stats.around_first, offset);
      stats.around_last = std::max(stats.around_last, offset);
    }
    bool before_fill = sent[i].place < kTargetsPerFetch && sent[i].opcode != kOpRead;
    if (!before_fill && sent[i].place < kTargetsPerFetch + 2 && matched[i]->cycle < release) {
      tb.fail(where + ": answered before the line's R beat was released");
    }
  }
  for (uint64_t line : lines) {
    if (std::count(tb.ar_log.begin(), tb.ar_log.end(), line) != 1) {
      tb.fail(where_round + ": line " + hex64(line) + " read " +
              std::to_string(std::count(tb.ar_log.begin(), tb.ar_log.end(), line)) + " times from AXI");
    }
    check_cached(tb, model, line, where_round);
  }
  if (tb.ar_log.size() != count || !tb.write_log.empty()) {
    tb.fail(where_round + ": " + std::to_string(tb.ar_log.size()) + " AXI reads and " +
            std::to_string(tb.write_log.size()) + " AXI writes, expected " + std::to_string(count) + " and 0");
  }
  return tb.ok();
}

bool boundary_mshr_target_lists(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.timing().latency_min = 20;
  tb.timing().latency_max = 60;
  RefModel model;
  if (!tb.wait_init()) return tb.finish();
  SetPool sets(tb.rng(), model.sets());
  TargetStats stats;
  unsigned rounds = 0;
  for (unsigned round = 0; round < 40 && tb.ok(); ++round) {
    if (target_round(tb, model, sets, round, stats)) ++rounds;
  }
  tb.set_wdata_delay(0.0);
  std::printf("target lists: %u rounds, longest drain of the held R beats %llu cycles, requests around a fill "
              "accepted %+d to %+d cycles from its R handshake\n",
              rounds, (unsigned long long)stats.drain_max, stats.around_first, stats.around_last);
  if (tb.ok() && (stats.around_first > -2 || stats.around_last < 2)) {
    tb.fail("the requests sent around a fill did not straddle its R handshake");
  }
  tb.set_final_clean(true);
  return tb.finish();
}

// MAINTENANCE IN THE ISSUE SLOT
// Hits at full rate keep a request ready in every cycle, so the issue slot
// passes between traffic and the maintenance engine. Maintenance targets are
// lines that traffic never writes, and the model gives their write-backs and
// state exactly. Traffic lines are checked by the data checker.
struct MaintBench {
  TopTb& tb;
  RefModel model;
  SetPool sets;
  std::shared_ptr<std::vector<uint64_t>> traffic = std::make_shared<std::vector<uint64_t>>();
  std::vector<uint64_t> clean_targets;  // read by traffic, cleaned only
  std::vector<uint64_t> other_targets;  // untouched by traffic
  std::set<uint64_t> targets;

  explicit MaintBench(TopTb& bench) : tb(bench), sets(bench.rng(), 1u << kDefaultSetBits) {}

  // Shared sets hold traffic in ways 0 to 7 and targets in ways 8 to 15.
  // Traffic sets hold traffic in ways 0 to 11 and leave 12 to 15 empty.
  void preload(unsigned shared_sets, unsigned traffic_sets, unsigned target_sets) {
    std::vector<unsigned> shared;
    std::vector<unsigned> only_traffic;
    std::vector<unsigned> only_targets;
    for (unsigned i = 0; i < shared_sets; ++i) shared.push_back(sets.take());
    for (unsigned i = 0; i < traffic_sets; ++i) only_traffic.push_back(sets.take());
    for (unsigned i = 0; i < target_sets; ++i) only_targets.push_back(sets.take());
    auto shared_lines = fill_ways(tb, model, shared, kWays, 0);
    auto traffic_lines = fill_ways(tb, model, only_traffic, 12, 0);
    auto target_lines = fill_ways(tb, model, only_targets, kWays, 0);
    for (size_t k = 0; k < shared.size(); ++k) {
      for (unsigned w = 0; w < kWays; ++w) {
        uint64_t line = shared_lines[k][w];
        if (w < 8) {
          traffic->push_back(line);
        } else if (w % 2) {
          clean_targets.push_back(line);
        } else {
          other_targets.push_back(line);
        }
      }
    }
    for (const auto& set_lines : traffic_lines) traffic->insert(traffic->end(), set_lines.begin(), set_lines.end());
    for (const auto& set_lines : target_lines) {
      other_targets.insert(other_targets.end(), set_lines.begin(), set_lines.end());
    }
    targets.insert(clean_targets.begin(), clean_targets.end());
    targets.insert(other_targets.begin(), other_targets.end());
  }

  void start_traffic() {
    auto lines = traffic;
    auto reads = std::make_shared<std::vector<uint64_t>>(clean_targets);
    Agent agent;
    agent.name = "hits";
    agent.rate = 1.0;
    agent.max_outstanding = 256;
    agent.generate = [lines, reads](Rng& rng, MeshRequest& request) {
      unsigned roll = unsigned(rng.below(20));
      if (roll < 2) {
        request = make_request(rng, kOpRead, (*reads)[rng.below(reads->size())], 0);
        return;
      }
      uint8_t opcode = roll < 10 ? kOpRead : roll < 16 ? kOpWritePartial : roll < 19 ? kOpWriteFull : kOpStash;
      request = make_request(rng, opcode, (*lines)[rng.below(lines->size())], 0);
    };
    tb.add_agent(agent);
  }

  void stop_traffic() {
    for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued;
    tb.wait_idle();
  }
};

struct CommandRun {
  uint64_t written = 0;
  uint64_t done = 0;
  uint32_t status = 0;
};

// Writes the command after waiting offset cycles, holds the B of held_line
// until hold_cycles after its W, and polls for done. The command must not be
// done while that B is held.
CommandRun run_command(TopTb& tb, const MaintCommand& command, unsigned offset, uint64_t held_line,
                       uint64_t hold_cycles, uint64_t limit) {
  CommandRun run;
  unsigned code = unsigned(command.op) + 1;
  std::string where = "MAINT_CMD " + hex64(code) + " at offset " + std::to_string(offset);
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, 0x3f);
  tb.write_reg(SFL_MAINT_ADDR_LO_OFFSET, uint32_t(command.line_addr));
  tb.write_reg(SFL_MAINT_ADDR_HI_OFFSET, uint32_t(command.line_addr >> 32));
  tb.write_reg(SFL_MAINT_ARG_OFFSET, (command.set & SFL_MAINT_ARG_SET_MASK) |
                                         ((command.way & 15) << SFL_MAINT_ARG_WAY_SHIFT));
  if (held_line) tb.hold_write(held_line);
  tb.step(offset);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, code);
  run.written = tb.apb_access_cycle();

  uint64_t w_seen = 0;
  bool released = !held_line;
  while (tb.ok()) {
    run.status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    if (run.status & (SFL_MAINT_STATUS_CACHE_DONE | SFL_MAINT_STATUS_REFUSED)) {
      run.done = tb.cycle();
      break;
    }
    if (!released && !w_seen) {
      for (const AxiWrite& write : tb.write_log) {
        if (write.line_addr == held_line) w_seen = tb.cycle();
      }
    }
    if (!released && w_seen && tb.cycle() - w_seen >= hold_cycles) {
      tb.release_write(held_line);
      released = true;
    }
    if (tb.cycle() - run.written > limit) {
      tb.fail(where + " not done after " + std::to_string(limit) + " cycles");
      break;
    }
    tb.step(3);
  }
  if (!released) {
    tb.release_write(held_line);
    bool clean = command.op != MaintOp::kInvalidateAddr && command.op != MaintOp::kInvalidateSetWay &&
                 command.op != MaintOp::kInvalidateAll && command.op != MaintOp::kWayEnable;
    if (run.done && clean && w_seen) tb.fail(where + " done while the B of line " + hex64(held_line) + " was held");
  }
  if (run.done && run.status != SFL_MAINT_STATUS_CACHE_DONE) {
    tb.fail(where + ": MAINT_STATUS " + hex64(run.status) + ", expected CACHE_DONE alone");
  }
  return run;
}

std::vector<AxiWrite> writes_of(const TopTb& tb, const std::set<uint64_t>& lines) {
  std::vector<AxiWrite> writes;
  for (const AxiWrite& write : tb.write_log) {
    if (lines.count(write.line_addr)) writes.push_back(write);
  }
  return writes;
}

std::vector<MemoryWrite> expected_of(const MaintOutcome& outcome, const std::set<uint64_t>& lines) {
  std::vector<MemoryWrite> writes;
  for (const MemoryWrite& write : outcome.memory_writes) {
    if (lines.count(write.line_addr)) writes.push_back(write);
  }
  return writes;
}

uint64_t first_write(const MaintOutcome& outcome, const std::set<uint64_t>& lines) {
  for (const MemoryWrite& write : outcome.memory_writes) {
    if (lines.count(write.line_addr)) return write.line_addr;
  }
  return 0;
}

void check_traffic_writes(TopTb& tb, const MaintBench& bench, const std::string& where) {
  std::map<uint64_t, unsigned> count;
  for (const AxiWrite& write : tb.write_log) ++count[write.line_addr];
  for (uint64_t line : *bench.traffic) {
    if (count[line] > 1) {
      tb.fail(where + ": traffic line " + hex64(line) + " written back " + std::to_string(count[line]) + " times");
    }
  }
}

bool invalidates(MaintOp op) {
  return op == MaintOp::kInvalidateAddr || op == MaintOp::kInvalidateSetWay || op == MaintOp::kInvalidateAll;
}

// Dirty targets again, through hits that the model takes in the same order
void dirty_targets(MaintBench& bench, const std::vector<uint64_t>& lines) {
  for (uint64_t line : lines) {
    if (bench.model.find_way(line) < 0) continue;
    MeshRequest write = make_request(bench.tb.rng(), bench.tb.rng().below(2) ? kOpWriteFull : kOpWritePartial, line, 0);
    bench.model.access(to_request(write));
    bench.tb.send(write);
  }
  wait_until(bench.tb, [&] { return bench.tb.direct_pending() == 0; }, 20000, "dirtying writes sent");
  bench.tb.step(200);
}

bool single_op(MaintBench& bench, MaintOp op, uint64_t line, unsigned offset) {
  TopTb& tb = bench.tb;
  MaintCommand command;
  command.op = op;
  command.line_addr = line;
  command.set = bench.model.set_index(line);
  int way = bench.model.find_way(line);
  command.way = unsigned(std::max(way, 0));
  bool dirty = way >= 0 && bench.model.line(command.set, unsigned(way)).dirty;
  bool by_set_way = op == MaintOp::kCleanSetWay || op == MaintOp::kInvalidateSetWay ||
                    op == MaintOp::kCleanInvalidateSetWay;
  if (by_set_way && way < 0) {
    tb.fail("target line " + hex64(line) + " not resident for a set and way command");
    return false;
  }
  MaintOutcome expected = bench.model.maintain(command);
  tb.write_log.clear();
  tb.keep_logs = true;
  CommandRun run = run_command(tb, command, offset, dirty && !invalidates(op) ? line : 0, 30, 20000);
  tb.keep_logs = false;
  if (dirty && invalidates(op)) tb.line_dropped(line);
  std::string where = "MAINT_CMD " + hex64(unsigned(op) + 1) + " of line " + hex64(line) + " at offset " +
                      std::to_string(offset);
  if (!run.done) return false;
  compare_axi_writes(tb, writes_of(tb, bench.targets), expected_of(expected, bench.targets), where);
  if (tb.write_log.size() != expected.memory_writes.size()) {
    tb.fail(where + ": " + std::to_string(tb.write_log.size()) + " AXI writes, expected " +
            std::to_string(expected.memory_writes.size()));
  }
  check_cached(tb, bench.model, line, where);
  return tb.ok();
}

bool boundary_maint_interleave(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.timing().latency_min = 20;
  tb.timing().latency_max = 80;
  if (!tb.wait_init()) return tb.finish();
  MaintBench bench(tb);
  bench.preload(16, 16, 4);
  if (!tb.ok()) return tb.finish();
  bench.start_traffic();
  tb.step(300);

  // Single-line commands, on lines in the sets traffic hits and in sets of their own
  const MaintOp single[] = {MaintOp::kCleanAddr,     MaintOp::kInvalidateAddr,  MaintOp::kCleanInvalidateAddr,
                            MaintOp::kCleanSetWay,   MaintOp::kInvalidateSetWay, MaintOp::kCleanInvalidateSetWay};
  std::vector<uint64_t> clean_pool = bench.clean_targets;
  std::vector<uint64_t> other_pool = bench.other_targets;
  unsigned commands = 0;
  for (unsigned k = 0; k < 72 && tb.ok(); ++k) {
    MaintOp op = single[k % 6];
    bool clean_only = op == MaintOp::kCleanAddr || op == MaintOp::kCleanSetWay;
    std::vector<uint64_t>& pool = clean_only && k % 12 < 6 ? clean_pool : other_pool;
    if (pool.empty()) break;
    uint64_t line = pool[k % pool.size()];
    if (k % 3 == 0) dirty_targets(bench, {line});
    if (!clean_only) pool.erase(std::find(pool.begin(), pool.end(), line));
    if (single_op(bench, op, line, k % 7)) ++commands;
  }

  // Whole-slice clean with every target dirty
  dirty_targets(bench, bench.clean_targets);
  dirty_targets(bench, other_pool);
  if (tb.ok()) {
    MaintCommand clean;
    clean.op = MaintOp::kCleanAll;
    MaintOutcome expected = bench.model.maintain(clean);
    tb.write_log.clear();
    tb.keep_logs = true;
    CommandRun run = run_command(tb, clean, 3, first_write(expected, bench.targets), 200, 300000);
    tb.keep_logs = false;
    std::printf("CLEAN_ALL: done %llu cycles after the command, %zu AXI writes\n",
                (unsigned long long)(run.done - run.written), tb.write_log.size());
    compare_axi_writes(tb, writes_of(tb, bench.targets), expected_of(expected, bench.targets), "CLEAN_ALL");
    check_traffic_writes(tb, bench, "CLEAN_ALL");
    for (uint64_t line : bench.targets) check_cached(tb, bench.model, line, "CLEAN_ALL");
  }

  // Way flush-and-disable of a target way, then enable
  if (tb.ok()) {
    dirty_targets(bench, other_pool);
    dirty_targets(bench, bench.clean_targets);
    MaintCommand disable;
    disable.op = MaintOp::kWayDisable;
    disable.way = 12;
    MaintOutcome expected = bench.model.maintain(disable);
    tb.write_log.clear();
    tb.keep_logs = true;
    CommandRun run = run_command(tb, disable, 5, first_write(expected, bench.targets), 100, 40000);
    tb.keep_logs = false;
    std::printf("WAY_DISABLE: done %llu cycles after the command, %zu AXI writes\n",
                (unsigned long long)(run.done - run.written), tb.write_log.size());
    compare_axi_writes(tb, writes_of(tb, bench.targets), expected_of(expected, bench.targets), "WAY_DISABLE");
    if (tb.write_log.size() != expected.memory_writes.size()) {
      tb.fail("WAY_DISABLE: " + std::to_string(tb.write_log.size()) + " AXI writes, expected " +
              std::to_string(expected.memory_writes.size()));
    }
    uint32_t way_status = tb.read_reg(SFL_WAY_STATUS_OFFSET);
    if (way_status != (1u << 12)) tb.fail("WAY_STATUS " + hex64(way_status) + " after WAY_DISABLE of way 12");
    for (uint64_t line : bench.targets) check_cached(tb, bench.model, line, "WAY_DISABLE");
    MaintCommand enable;
    enable.op = MaintOp::kWayEnable;
    enable.way = 12;
    bench.model.maintain(enable);
    run_command(tb, enable, 1, 0, 0, 20000);
    way_status = tb.read_reg(SFL_WAY_STATUS_OFFSET);
    if (way_status != 0) tb.fail("WAY_STATUS " + hex64(way_status) + " after WAY_ENABLE");
  }

  // Clean and invalidate of everything, after which traffic misses
  if (tb.ok()) {
    dirty_targets(bench, other_pool);
    MaintCommand flush;
    flush.op = MaintOp::kCleanInvalidateAll;
    MaintOutcome expected = bench.model.maintain(flush);
    tb.write_log.clear();
    tb.keep_logs = true;
    CommandRun run = run_command(tb, flush, 2, first_write(expected, bench.targets), 200, 300000);
    tb.keep_logs = false;
    std::printf("CLEAN_INVAL_ALL: done %llu cycles after the command, %zu AXI writes\n",
                (unsigned long long)(run.done - run.written), tb.write_log.size());
    compare_axi_writes(tb, writes_of(tb, bench.targets), expected_of(expected, bench.targets), "CLEAN_INVAL_ALL");

    // Traffic reads may fetch a clean target again, so only the others are looked up
    for (uint64_t line : bench.other_targets) check_cached(tb, bench.model, line, "CLEAN_INVAL_ALL");
    tb.step(2000);
  }

  bench.stop_traffic();
  std::printf("maintenance: %u single-line commands beside %llu traffic requests\n", commands,
              (unsigned long long)tb.agent(0).issued);
  tb.set_final_clean(true);
  return tb.finish();
}

// DATA ARRAY HIT STREAMS
// Every way of 32 neighbouring sets holds a line, and streams of hits walk
// the ways and sets in the orders below at full rate. All requests hit, so
// the model gives every response exactly.
struct HitPhase {
  std::string name;
  std::vector<MeshRequest> requests;
};

bool run_hits(TopTb& tb, RefModel& model, const HitPhase& phase) {
  if (!tb.wait_quiet(16)) return false;
  std::vector<Outcome> expected;
  for (const MeshRequest& request : phase.requests) {
    expected.push_back(model.access(to_request(request)));
    if (!expected.back().hit) {
      tb.fail(phase.name + ": model misses line " + hex64(request.line_addr));
      return false;
    }
  }
  tb.rsp_log.clear();
  tb.direct_log.clear();
  tb.ar_log.clear();
  tb.write_log.clear();
  tb.keep_logs = true;
  uint64_t accepted = tb.accepted();
  uint64_t start = tb.cycle();
  for (const MeshRequest& request : phase.requests) tb.send(request);
  wait_until(tb, [&] { return tb.direct_pending() == 0; }, 20 * phase.requests.size() + 1000,
             phase.name + ": requests sent");
  uint64_t span = tb.cycle() - start;
  bool idle = tb.wait_idle(20000);
  tb.keep_logs = false;
  if (!idle) return false;
  std::printf("%s: %zu hits accepted in %llu cycles\n", phase.name.c_str(), phase.requests.size(),
              (unsigned long long)span);
  if (tb.accepted() - accepted != phase.requests.size()) tb.fail(phase.name + ": request count");
  std::vector<const MeshResponse*> matched = match_responses(tb);
  unsigned bad = 0;
  for (size_t i = 0; i < phase.requests.size() && i < matched.size() && bad < 8; ++i) {
    std::string where = phase.name + ": " + opcode_name(phase.requests[i].opcode) + " " + std::to_string(i) +
                        " of line " + hex64(phase.requests[i].line_addr) + " way " +
                        std::to_string(expected[i].hit_way);
    if (!same_response(tb, expected[i], matched[i], where)) ++bad;
  }
  if (!tb.ar_log.empty() || !tb.write_log.empty()) {
    tb.fail(phase.name + ": " + std::to_string(tb.ar_log.size()) + " AXI reads and " +
            std::to_string(tb.write_log.size()) + " AXI writes during hits");
  }
  return tb.ok();
}

bool boundary_data_walk(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  RefModel model;
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  const unsigned kBlock = 32;
  unsigned base = unsigned(rng.below(model.sets() / kBlock)) * kBlock;
  std::vector<unsigned> sets;
  for (unsigned s = 0; s < kBlock; ++s) sets.push_back(base + s);
  auto lines = fill_ways(tb, model, sets, kWays, 0);
  if (!tb.ok()) return tb.finish();

  // Reads of every way of a set in turn, of one way across the sets, and
  // along diagonals so that set and way both change every cycle
  HitPhase walk{"way and set walk", {}};
  for (unsigned s = 0; s < kBlock; ++s) {
    for (unsigned w = 0; w < kWays; ++w) walk.requests.push_back(make_request(rng, kOpRead, lines[s][w], 0));
  }
  for (unsigned w = 0; w < kWays; ++w) {
    for (unsigned s = 0; s < kBlock; ++s) walk.requests.push_back(make_request(rng, kOpRead, lines[s][w], 0));
  }
  for (unsigned i = 0; i < kBlock * kWays; ++i) {
    walk.requests.push_back(make_request(rng, kOpRead, lines[i % kBlock][(i * 7 + i / kBlock) % kWays], 0));
  }
  run_hits(tb, model, walk);

  // A partial write of a granule, a byte or random bytes of every line in
  // turn, with the read of the same line in the next cycle
  HitPhase raw{"read after partial write", {}};
  for (unsigned i = 0; i < kBlock * kWays && tb.ok(); ++i) {
    unsigned s = (i * 5) % kBlock;
    unsigned w = i % kWays;
    MeshRequest write = make_request(rng, kOpWritePartial, lines[s][w], 0);
    switch (i % 4) {
      case 0:
        write.byte_en = 0xffull << (8 * ((i / 4) % kGranules));
        break;
      case 1:
        write.byte_en = 1ull << rng.below(kLineBytes);
        break;
      default:
        break;
    }
    raw.requests.push_back(write);
    raw.requests.push_back(make_request(rng, kOpRead, lines[s][w], 0));
    if (i % 3 == 0) {
      raw.requests.push_back(make_request(rng, i % 2 ? kOpStash : kOpWritePartial, lines[s][w], 0));
      raw.requests.push_back(make_request(rng, kOpWritePartial, lines[s][w], 0));
      raw.requests.push_back(make_request(rng, kOpRead, lines[s][w], 0));
    }
  }
  run_hits(tb, model, raw);

  // Mixed hits over every line
  HitPhase mixed{"mixed hits", {}};
  for (unsigned i = 0; i < 4000; ++i) {
    unsigned roll = unsigned(rng.below(20));
    uint8_t opcode = roll < 10 ? kOpRead : roll < 15 ? kOpWritePartial : roll < 18 ? kOpWriteFull : kOpStash;
    unsigned s = unsigned(rng.below(kBlock));
    unsigned w = unsigned(rng.below(kWays));
    if (i && rng.below(4) == 0) {
      // same line as the request before
      const MeshRequest& before = mixed.requests.back();
      mixed.requests.push_back(make_request(rng, opcode, before.line_addr, 0));
      continue;
    }
    mixed.requests.push_back(make_request(rng, opcode, lines[s][w], 0));
  }
  run_hits(tb, model, mixed);

  for (unsigned s = 0; s < kBlock && tb.ok(); ++s) {
    for (unsigned w = 0; w < kWays; ++w) check_cached(tb, model, lines[s][w], "after the hit streams");
  }
  tb.set_final_clean(true);
  return tb.finish();
}

// FREE-ENTRY THRESHOLDS OF DIRTY-VICTIM MISSES
// Partition 1 may allocate into way 0 alone, so a full-line write of it into
// a set whose way 0 holds its dirty line evicts that line. Partition 2 has a
// maximum of 0 lines, so each of its writes is a write-through that takes a
// write-back entry and a tracker entry. Held B responses keep tracker entries
// busy, and a stopped W channel keeps write-back entries busy. A way disable
// of way 15 gives the maintenance engine a walk. Way 15 is empty, or holds
// dirty lines in eight sets at both ends of the index range whose write-backs
// the walk takes with their B held, so that the walk holds tracker entries of
// its own while it still has sets to visit. With W stopped the walk's AWs do
// not show, so its own write-back entries are not counted at the ports.
struct Threshold {
  const char* name;
  bool maintenance;
  bool write_back;  // W stopped, so write-back entries are the scarce class
  unsigned fill;
  bool retry;
  bool walk_holds = false;
};

constexpr unsigned kWalkDirty = 8;
constexpr unsigned kWalkHeld = 4;  // write-backs the walk holds during the trial

struct ThresholdBench {
  TopTb& tb;
  RefModel model;
  ExactRunner runner;
  SetPool sets;
  std::vector<unsigned> walk_sets;

  explicit ThresholdBench(TopTb& bench)
      : tb(bench), runner(bench, model), sets(bench.rng(), 1u << kDefaultSetBits) {
    unsigned last = (1u << kDefaultSetBits) - 1;
    for (unsigned i = 0; i < kWalkDirty / 2; ++i) {
      walk_sets.push_back(1 + i);
      walk_sets.push_back(last - 1 - i);
    }
    for (unsigned set : walk_sets) sets.remove(set);
  }
};

// A dirty line in way 15 of each walk set, whose ways 0 to 14 are full
std::vector<uint64_t> dirty_way15(ThresholdBench& bench) {
  TopTb& tb = bench.tb;
  std::vector<uint64_t> lines;
  for (unsigned set : bench.walk_sets) {
    unsigned filled = 0;
    for (unsigned way = 0; way < kWays; ++way) filled += bench.model.line(set, way).valid;
    if (filled == 0) {
      fill_ways(tb, bench.model, {set}, kWays - 1, 0);
    }
    MeshRequest write = make_request(tb.rng(), kOpWriteFull, line_in_set(bench.model, set, tb.rng()), 0);
    Outcome outcome = bench.model.access(to_request(write));
    if (!outcome.allocated || outcome.victim_way != int(kWays - 1) || outcome.victim_valid) {
      tb.fail("model does not place line " + hex64(write.line_addr) + " in empty way 15");
    }
    lines.push_back(write.line_addr);
    tb.send(write);
  }
  wait_until(tb, [&] { return tb.outstanding() == 0 && tb.direct_pending() == 0; }, 4000,
             "completions of the way 15 writes");
  return lines;
}

bool start_way_disable(TopTb& tb, unsigned way) {
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, 0x3f);
  tb.write_reg(SFL_MAINT_ARG_OFFSET, (way & 15) << SFL_MAINT_ARG_WAY_SHIFT);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_WAY_DISABLE);
  uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
  if (status != SFL_MAINT_STATUS_CACHE_BUSY) {
    tb.fail("MAINT_STATUS " + hex64(status) + " right after WAY_DISABLE, expected CACHE_BUSY");
    return false;
  }
  return true;
}

bool wait_cache_done(TopTb& tb, uint64_t limit) {
  uint64_t start = tb.cycle();
  while (tb.ok()) {
    uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    if (status & SFL_MAINT_STATUS_CACHE_DONE) return true;
    if (tb.cycle() - start > limit) {
      tb.fail("cache command not done after " + std::to_string(limit) + " cycles");
      return false;
    }
    tb.step(8);
  }
  return false;
}

bool cache_busy(TopTb& tb) { return tb.read_reg(SFL_MAINT_STATUS_OFFSET) & SFL_MAINT_STATUS_CACHE_BUSY; }

bool threshold_trial(ThresholdBench& bench, const Threshold& trial) {
  TopTb& tb = bench.tb;
  RefModel& model = bench.model;
  Rng& rng = tb.rng();
  std::string where = std::string(trial.name) + " with " + std::to_string(trial.fill) + " entries taken";
  if (!tb.wait_quiet(16)) return false;

  std::vector<uint64_t> walk_lines;
  if (trial.walk_holds) walk_lines = dirty_way15(bench);
  if (!tb.wait_quiet(16)) return false;

  // Dirty line of partition 1 in way 0 of a new set
  unsigned set = bench.sets.take();
  MeshRequest install = make_request(rng, kOpWriteFull, line_in_set(model, set, rng), 1);
  if (!bench.runner.access(to_request(install))) return false;

  tb.rsp_log.clear();
  tb.direct_log.clear();
  tb.write_log.clear();
  tb.ar_log.clear();
  tb.keep_logs = true;
  if (trial.write_back) tb.timing().w_ready = 0.0;

  // Write-throughs holding the entries
  std::vector<MeshRequest> fills;
  std::vector<MemoryWrite> expected_writes;
  for (unsigned i = 0; i < trial.fill; ++i) {
    MeshRequest write = make_request(rng, kOpWriteFull, line_in_set(model, bench.sets.take(), rng), 2);
    Outcome outcome = model.access(to_request(write));
    if (!outcome.write_through) tb.fail(where + ": model does not write line " + hex64(write.line_addr) + " through");
    expected_writes.insert(expected_writes.end(), outcome.memory_writes.begin(), outcome.memory_writes.end());
    tb.hold_write(write.line_addr);
    fills.push_back(write);
    tb.send(write);
  }
  bool settled = wait_until(
      tb,
      [&] {
        return tb.outstanding() == 0 && tb.direct_pending() == 0 &&
               (trial.write_back || tb.write_log.size() == fills.size());
      },
      4000, where + ": write-throughs taking their entries");
  if (settled) tb.step(40);
  if (settled && !trial.write_back && tb.write_log.size() != fills.size()) {
    tb.fail(where + ": " + std::to_string(tb.write_log.size()) + " W beats of " + std::to_string(fills.size()) +
            " write-throughs");
  }
  uint64_t walk_aw = 0;
  if (settled && trial.maintenance) {
    for (uint64_t line : walk_lines) tb.hold_write(line);
    uint64_t aw_before = tb.aw_count();
    uint64_t started = tb.cycle();
    settled = start_way_disable(tb, 15);
    if (settled && trial.walk_holds) {
      settled = wait_until(tb, [&] { return tb.aw_count() - aw_before >= kWalkHeld; }, 4000,
                           where + ": first write-backs of the walk");
    }
    if (settled && trial.walk_holds && tb.aw_count() - aw_before != kWalkHeld) {
      tb.fail(where + ": " + std::to_string(tb.aw_count() - aw_before) + " write-backs of the walk at once, " +
              std::to_string(kWalkHeld) + " expected from the set order, so the threshold was not measured");
      settled = false;
    }
    if (settled && trial.walk_holds) {
      std::printf("%s: %u write-backs of the walk %llu cycles after the command\n", where.c_str(), kWalkHeld,
                  (unsigned long long)(tb.cycle() - started));
    }
    walk_aw = aw_before;
  }

  // The dirty-victim miss
  MeshRequest miss = make_request(rng, kOpWriteFull, line_in_set(model, set, rng), 1);
  Outcome outcome = model.access(to_request(miss));
  if (!outcome.allocated || outcome.victim_way != 0 || !outcome.victim_dirty) {
    tb.fail(where + ": model does not evict the dirty line in way 0");
  }
  expected_writes.insert(expected_writes.end(), outcome.memory_writes.begin(), outcome.memory_writes.end());
  size_t index = fills.size();
  tb.send(miss);
  uint64_t sent = tb.cycle();
  uint64_t walk_held = walk_aw ? tb.aw_count() - walk_aw : 0;
  bool answered_early = false;
  uint64_t answered_at = 0;
  while (settled && tb.ok() && tb.cycle() - sent < (trial.retry ? kRetryWindow : kProceedBound)) {
    tb.step();
    std::vector<const MeshResponse*> matched = match_responses(tb);
    if (matched.size() > index && matched[index]) {
      answered_early = true;
      answered_at = matched[index]->cycle;
      break;
    }
  }
  bool walk_open = !trial.maintenance || cache_busy(tb);
  // The only other AW allowed is the victim's own
  if (settled && trial.walk_holds && tb.aw_count() - walk_aw > walk_held + (answered_early ? 1 : 0)) {
    tb.fail(where + ": the walk wrote back another line inside the window, so the threshold was not measured");
  }
  std::printf("%s: %s after %llu cycles%s\n", where.c_str(), answered_early ? "completed" : "waiting",
              (unsigned long long)((answered_early ? answered_at : tb.cycle()) - sent),
              trial.maintenance ? (walk_open ? ", walk still running" : ", walk over") : "");
  if (settled && trial.maintenance && !walk_open) {
    tb.fail(where + ": the way disable ended inside the window, so the threshold was not measured");
  }
  if (settled && answered_early == trial.retry) {
    tb.fail(where + (trial.retry ? ": miss completed with no entry to spare"
                                 : ": miss not completed within " + std::to_string(kProceedBound) + " cycles"));
  }

  // One entry freed brings the waiting miss to the threshold
  if (settled && trial.retry && !answered_early) {
    uint64_t freed = tb.cycle();
    if (trial.write_back) {
      size_t beats = tb.write_log.size();
      for (unsigned tries = 0; tries < 40 && tb.write_log.size() == beats; ++tries) {
        tb.timing().w_ready = 1.0;
        tb.step();
        tb.timing().w_ready = 0.0;
        freed = tb.cycle();
      }
      if (tb.write_log.size() != beats + 1) tb.fail(where + ": not exactly one W beat taken to free an entry");
    } else {
      tb.release_write(fills.front().line_addr);
      wait_until(tb, [&] { return !tb.write_pending(fills.front().line_addr); }, 400, where + ": released B");
      freed = tb.cycle();
    }
    bool woke = wait_until(
        tb,
        [&] {
          std::vector<const MeshResponse*> matched = match_responses(tb);
          return matched.size() > index && matched[index];
        },
        kWakeBound, where + ": completion after one entry was freed");
    if (woke && trial.walk_holds && tb.aw_count() - walk_aw > walk_held + 1) {
      tb.fail(where + ": the walk wrote back another line before the freed entry was seen");
    }
    if (woke && trial.maintenance && !cache_busy(tb)) {
      tb.fail(where + ": the way disable ended before the freed entry was seen");
    }
    if (woke) {
      std::printf("%s: completed %llu cycles after one entry was freed\n", where.c_str(),
                  (unsigned long long)(tb.cycle() - freed));
    }
  }

  // Everything drains
  tb.timing().w_ready = 1.0;
  for (const MeshRequest& write : fills) tb.release_write(write.line_addr);
  for (uint64_t line : walk_lines) tb.release_write(line);
  if (trial.maintenance) {
    wait_cache_done(tb, 40000);
    MaintCommand disable;
    disable.op = MaintOp::kWayDisable;
    disable.way = 15;
    MaintOutcome flushed = model.maintain(disable);
    expected_writes.insert(expected_writes.end(), flushed.memory_writes.begin(), flushed.memory_writes.end());
    for (uint64_t line : walk_lines) {
      if (std::none_of(flushed.memory_writes.begin(), flushed.memory_writes.end(),
                       [&](const MemoryWrite& write) { return write.line_addr == line; })) {
        tb.fail(where + ": model does not write back line " + hex64(line) + " of way 15");
      }
    }
    tb.write_reg(SFL_MAINT_STATUS_OFFSET, 0x3f);
    tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_WAY_ENABLE);
    wait_cache_done(tb, 4000);
    MaintCommand enable;
    enable.op = MaintOp::kWayEnable;
    enable.way = 15;
    model.maintain(enable);
  }
  bool idle = tb.wait_idle(20000);
  tb.keep_logs = false;
  if (!idle) return false;
  std::vector<const MeshResponse*> matched = match_responses(tb);
  if (matched.size() != fills.size() + 1) {
    tb.fail(where + ": " + std::to_string(matched.size()) + " requests logged");
    return false;
  }
  for (size_t i = 0; i < matched.size(); ++i) {
    if (!matched[i] || matched[i]->opcode != 1 || matched[i]->error) {
      tb.fail(where + ": request " + std::to_string(i) + " without its completion");
    }
  }
  compare_axi_writes(tb, tb.write_log, expected_writes, where);
  if (!tb.ar_log.empty()) tb.fail(where + ": AXI reads by full-line writes");
  check_cached(tb, model, miss.line_addr, where);
  check_cached(tb, model, install.line_addr, where);
  return tb.ok();
}

bool boundary_wb_thresholds(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.timing().latency_min = 8;
  tb.timing().latency_max = 16;
  if (!tb.wait_init()) return tb.finish();
  ThresholdBench bench(tb);
  bench.model.shadow().way_mask[1] = 0x0001;
  bench.model.shadow().quota_max[2] = 0;
  bench.runner.commit();

  const Threshold trials[] = {
      {"tracker, no maintenance", false, false, kTrackerEntries - 1, false},
      {"tracker, no maintenance", false, false, kTrackerEntries, true},
      {"tracker, way disable walking", true, false, kTrackerEntries - kTrackerKept - 1, false},
      {"tracker, way disable walking", true, false, kTrackerEntries - kTrackerKept, true},
      {"write-back buffer, no maintenance", false, true, kWriteBackEntries - 1, false},
      {"write-back buffer, no maintenance", false, true, kWriteBackEntries, true},
      {"write-back buffer, way disable walking", true, true, kWriteBackEntries - kWriteBackKept - 1, false},
      {"write-back buffer, way disable walking", true, true, kWriteBackEntries - kWriteBackKept, true},
      {"tracker, walk holding write-backs", true, false, kTrackerEntries - kTrackerKept - kWalkHeld - 1, false, true},
      {"tracker, walk holding write-backs", true, false, kTrackerEntries - kTrackerKept - kWalkHeld, true, true},
  };
  for (unsigned pass = 0; pass < 2; ++pass) {
    for (const Threshold& trial : trials) {
      if (!tb.ok()) break;
      threshold_trial(bench, trial);
    }
  }
  bench.runner.compare_counters();
  tb.set_final_clean(true);
  return tb.finish();
}

// CASE TABLE
const CaseEntry kBoundaryCases[] = {
    {"boundary_mshr_target_lists", 0x5f1c7601, boundary_mshr_target_lists},
    {"boundary_maint_interleave", 0x5f1c7602, boundary_maint_interleave},
    {"boundary_data_walk", 0x5f1c7603, boundary_data_walk},
    {"boundary_wb_thresholds", 0x5f1c7604, boundary_wb_thresholds},
};

const int kBoundaryRegistered = register_cases(kBoundaryCases, sizeof(kBoundaryCases) / sizeof(kBoundaryCases[0]));

}  // namespace
}  // namespace sfl
