#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "sfl_backdoor.h"
#include "sfl_regs.h"
#include "sfl_top_case.h"
#include "sfl_top_tb.h"

namespace sfl {
namespace {

constexpr unsigned kTargetsPerFetch = 8;  // Parameters, targets per MSHR
constexpr unsigned kMshrs = 64;
constexpr unsigned kTrackerEntries = 64;
constexpr unsigned kTableEntries = 32;  // one entry per request credit

// CHECK COUNT
struct Tally {
  TopTb& tb;
  uint64_t checks = 0;

  bool expect(bool good, const std::string& text) {
    ++checks;
    if (!good) tb.fail(text);
    return good;
  }
};

bool finish_case(TopTb& tb, const Tally& tally) {
  std::printf("%s checks made by the case\n", std::to_string(tally.checks).c_str());
  if (tally.checks == 0) tb.fail("the case made no check");
  tb.set_rsp_withhold(0.0);
  tb.set_wdata_delay(0.0);
  tb.set_final_clean(true);
  return tb.finish();
}

// REQUESTS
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

bool is_write(uint8_t opcode) { return opcode >= kOpWriteFull && opcode <= kOpStash; }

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

 private:
  std::vector<unsigned> sets_;
};

// New lines spread over a group of sets, at most a given number per set over
// the whole case, so that no set ever fills and no line is evicted
class LineSource {
 public:
  LineSource(TopTb& tb, const RefModel& model, SetPool& pool, unsigned sets, unsigned per_set)
      : tb_(tb), model_(model), per_set_(per_set) {
    for (unsigned i = 0; i < sets; ++i) sets_.push_back(pool.take());
    used_.assign(sets, 0);
  }
  const std::vector<unsigned>& sets() const { return sets_; }
  // A line never used before, in a set of the group that still has room
  uint64_t take() {
    for (unsigned tries = 0; tries < 1000; ++tries) {
      size_t k = tb_.rng().below(sets_.size());
      if (used_[k] >= per_set_) continue;
      uint64_t tag = tb_.rng().below(1ull << (kLineAddrBits - model_.set_bits()));
      uint64_t line = model_.line_addr_of(tag, sets_[k]);
      if (!lines_.insert(line).second) continue;
      ++used_[k];
      return line;
    }
    tb_.fail("no set of the group has room for another line");
    return 0;
  }
  // The given set's share, for lines placed there by other means
  void count(unsigned set) {
    for (size_t k = 0; k < sets_.size(); ++k) {
      if (sets_[k] == set) ++used_[k];
    }
  }

 private:
  TopTb& tb_;
  const RefModel& model_;
  unsigned per_set_;
  std::vector<unsigned> sets_;
  std::vector<unsigned> used_;
  std::set<uint64_t> lines_;
};

// Full-line writes of new lines into the given sets, one per set at a time,
// so that each lands in the lowest invalid way as the model places it.
// Returns the lines by set and way.
std::vector<std::vector<uint64_t>> preload(TopTb& tb, RefModel& model, const std::vector<unsigned>& sets,
                                           unsigned ways, uint8_t partition) {
  std::vector<std::vector<uint64_t>> lines(sets.size());
  for (unsigned w = 0; w < ways && tb.ok(); ++w) {
    for (size_t k = 0; k < sets.size(); ++k) {
      uint64_t tag = tb.rng().below(1ull << (kLineAddrBits - model.set_bits()));
      MeshRequest write = make_request(tb.rng(), kOpWriteFull, model.line_addr_of(tag, sets[k]), partition);
      Outcome outcome = model.access(to_request(write));
      if (!outcome.allocated || outcome.victim_way != int(w) || outcome.victim_valid) {
        tb.fail("model does not place line " + hex64(write.line_addr) + " in empty way " + std::to_string(w));
      }
      lines[k].push_back(write.line_addr);
      tb.send(write);
    }
    wait_until(tb, [&] { return tb.outstanding() == 0 && tb.direct_pending() == 0; }, 20000,
               "completions of the preload writes");
  }
  return lines;
}

// Directed requests in sending order, each with the model's outcome. The
// direct queue is first in, first out, so the sending order is the
// acceptance order, and the model takes the requests in that order.
class Ledger {
 public:
  Ledger(TopTb& tb, RefModel& model) : tb_(tb), model_(model) {}

  void start() {
    tb_.rsp_log.clear();
    tb_.direct_log.clear();
    tb_.ar_log.clear();
    tb_.r_log.clear();
    tb_.write_log.clear();
    tb_.keep_logs = true;
  }

  size_t send(const MeshRequest& request) {
    outcomes_.push_back(model_.access(to_request(request)));
    requests_.push_back(request);
    answers_.push_back(-1);
    tb_.send(request);
    return requests_.size() - 1;
  }

  // An ID goes back to the pool only with its response, so the responses
  // carrying one ID answer its requests in order
  void update() {
    for (; logged_ < tb_.direct_log.size(); ++logged_) {
      open_[tb_.direct_log[logged_]].push_back(logged_);
      seen_.push_back(tb_.cycle());
    }
    for (; matched_ < tb_.rsp_log.size(); ++matched_) {
      std::deque<size_t>& queue = open_[tb_.rsp_log[matched_].txn_id];
      if (queue.empty()) {
        tb_.fail("response for txn " + hex64(tb_.rsp_log[matched_].txn_id) + " matches no sent request");
        continue;
      }
      answers_[queue.front()] = long(matched_);
      queue.pop_front();
    }
  }

  size_t size() const { return requests_.size(); }
  // Cycle of the update that first saw the request accepted, its acceptance
  // cycle when the update runs every cycle
  uint64_t seen(size_t index) const { return index < seen_.size() ? seen_[index] : 0; }
  size_t accepted() const { return logged_; }
  const MeshRequest& request(size_t index) const { return requests_[index]; }
  const Outcome& outcome(size_t index) const { return outcomes_[index]; }
  const MeshResponse* response(size_t index) const {
    return answers_[index] < 0 ? nullptr : &tb_.rsp_log[size_t(answers_[index])];
  }

  // Every response against the model's outcome of the same request
  void compare(Tally& tally, size_t first, size_t last, const std::string& where) {
    update();
    unsigned bad = 0;
    for (size_t i = first; i < last && bad < 8; ++i) {
      std::string what = where + ": " + opcode_name(requests_[i].opcode) + " " + std::to_string(i) + " of line " +
                         hex64(requests_[i].line_addr);
      if (!same_response(tally, outcomes_[i], response(i), what)) ++bad;
    }
  }

  // Acceptance to response of every answered request
  uint64_t longest_wait(size_t first, size_t last) {
    update();
    uint64_t longest = 0;
    for (size_t i = first; i < last; ++i) {
      const MeshResponse* seen = response(i);
      if (seen) longest = std::max(longest, seen->cycle - seen->accept_cycle);
    }
    return longest;
  }

 private:
  static bool same_response(Tally& tally, const Outcome& expected, const MeshResponse* seen,
                            const std::string& where) {
    if (!tally.expect(seen != nullptr, where + ": no response")) return false;
    uint8_t opcode = expected.rsp_data ? 0 : 1;
    if (!tally.expect(seen->opcode == opcode && seen->error == expected.rsp_error,
                      where + ": response opcode " + std::to_string(seen->opcode) + " status " +
                          std::to_string(seen->error) + ", expected " + std::to_string(opcode) + " and " +
                          std::to_string(expected.rsp_error))) {
      return false;
    }
    if (!expected.rsp_data) return true;
    bool same = seen->data.poison == expected.rsp.poison;
    for (unsigned b = 0; b < kLineBytes && same; ++b) {
      if (!((expected.rsp.poison >> (b / 8)) & 1)) same = seen->data.bytes[b] == expected.rsp.bytes[b];
    }
    return tally.expect(same, where + ": read data\n  expected " + hex_line(expected.rsp) + "\n  observed " +
                                  hex_line(seen->data));
  }

  TopTb& tb_;
  RefModel& model_;
  std::vector<MeshRequest> requests_;
  std::vector<Outcome> outcomes_;
  std::vector<long> answers_;  // index into the response log, -1 while unanswered
  std::vector<uint64_t> seen_;
  std::unordered_map<uint16_t, std::deque<size_t>> open_;
  size_t logged_ = 0;
  size_t matched_ = 0;
};

// The cached copy of a line against the model. Misses of one set may take
// its invalid ways in either order, so the line is looked for in every way.
void check_line(Tally& tally, RefModel& model, uint64_t line, const std::string& where) {
  unsigned set = model.set_index(line);
  int model_way = model.find_way(line);
  int found = -1;
  unsigned copies = 0;
  TagView found_tag;
  for (unsigned w = 0; w < kWays; ++w) {
    TagView tag;
    if (!tally.expect(backdoor::read_tag(set, w, &tag), where + ": backdoor cannot read set " + std::to_string(set))) {
      return;
    }
    if (tag.valid && tag.line_addr == line) {
      ++copies;
      found = int(w);
      found_tag = tag;
    }
  }
  if (!tally.expect(copies == (model_way >= 0 ? 1u : 0u), where + ": line " + hex64(line) + " held in " +
                                                             std::to_string(copies) + " ways of set " +
                                                             std::to_string(set) + ", model way " +
                                                             std::to_string(model_way))) {
    return;
  }
  if (found < 0) return;
  const LineState& state = model.line(set, unsigned(model_way));
  tally.expect(found_tag.dirty == state.dirty && found_tag.partition == state.partition,
               where + ": line " + hex64(line) + " dirty " + std::to_string(found_tag.dirty) + " partition " +
                   std::to_string(found_tag.partition) + ", model " + std::to_string(state.dirty) + " and " +
                   std::to_string(state.partition));
  DataView data;
  backdoor::read_data(set, unsigned(found), &data);
  const LineData& expected = model.data(set, unsigned(model_way));
  tally.expect(!data.ce_granules && !data.ue_granules && data.data == expected,
               where + ": data of line " + hex64(line) + "\n  expected " + hex_line(expected) + "\n  observed " +
                   hex_line(data.data));
}

// R handshakes taken in another order than their ARs, and R handshakes in
// the cycle after another, over the logs from the given positions
struct ReturnOrder {
  uint64_t overtaken = 0;
  uint64_t back_to_back = 0;
};

ReturnOrder return_order(const TopTb& tb, size_t ar_first, size_t r_first) {
  ReturnOrder order;
  std::map<uint64_t, size_t> issued;
  for (size_t i = ar_first; i < tb.ar_log.size(); ++i) issued[tb.ar_log[i]] = i;
  size_t highest = 0;
  bool any = false;
  for (size_t i = r_first; i < tb.r_log.size(); ++i) {
    auto found = issued.find(tb.r_log[i].first);
    if (found == issued.end()) continue;
    if (any && found->second < highest) ++order.overtaken;
    highest = any ? std::max(highest, found->second) : found->second;
    any = true;
    if (i > r_first && tb.r_log[i].second == tb.r_log[i - 1].second + 1) ++order.back_to_back;
  }
  return order;
}

// MAINTENANCE BY ADDRESS
// One command by address, written while traffic runs and polled until done.
// The target is a line that traffic never touches, so the model gives its
// write-back and state exactly.
class AddrCommand {
 public:
  AddrCommand(TopTb& tb, RefModel& model, Tally& tally) : tb_(tb), model_(model), tally_(tally) {}

  bool running() const { return running_; }
  uint64_t longest() const { return longest_; }
  unsigned done() const { return done_; }

  void start(MaintOp op, uint64_t line) {
    command_ = MaintCommand{};
    command_.op = op;
    command_.line_addr = line;
    int way = model_.find_way(line);
    dropped_ = op == MaintOp::kInvalidateAddr && way >= 0 && model_.line(model_.set_index(line), unsigned(way)).dirty;
    expected_ = model_.maintain(command_);
    writes_from_ = tb_.write_log.size();
    tb_.write_reg(SFL_MAINT_STATUS_OFFSET, 0x3f);
    tb_.write_reg(SFL_MAINT_ADDR_LO_OFFSET, uint32_t(line));
    tb_.write_reg(SFL_MAINT_ADDR_HI_OFFSET, uint32_t(line >> 32));
    tb_.write_reg(SFL_MAINT_CMD_OFFSET, unsigned(op) + 1);
    written_ = tb_.apb_access_cycle();
    running_ = true;
  }

  // Reads MAINT_STATUS, and checks the command once it is done
  void poll(uint64_t bound) {
    if (!running_) return;
    std::string where = "MAINT_CMD " + hex64(unsigned(command_.op) + 1) + " of line " + hex64(command_.line_addr);
    uint32_t status = tb_.read_reg(SFL_MAINT_STATUS_OFFSET);
    if (!(status & (SFL_MAINT_STATUS_CACHE_DONE | SFL_MAINT_STATUS_REFUSED))) {
      if (tb_.cycle() - written_ > bound) {
        tally_.expect(false, where + " not done " + std::to_string(bound) + " cycles after it was written");
        running_ = false;
      }
      return;
    }
    running_ = false;
    ++done_;
    uint64_t took = tb_.apb_access_cycle() - written_;
    longest_ = std::max(longest_, took);
    tally_.expect(status == SFL_MAINT_STATUS_CACHE_DONE,
                  where + ": MAINT_STATUS " + hex64(status) + ", expected CACHE_DONE alone");
    tally_.expect(took <= bound, where + ": done " + std::to_string(took) + " cycles after it was written, bound " +
                                     std::to_string(bound));
    if (dropped_) tb_.line_dropped(command_.line_addr);

    // Write-backs of the target since the command
    std::vector<AxiWrite> seen;
    for (size_t i = writes_from_; i < tb_.write_log.size(); ++i) {
      if (tb_.write_log[i].line_addr == command_.line_addr) seen.push_back(tb_.write_log[i]);
    }
    tally_.expect(compare_axi_writes(tb_, seen, expected_.memory_writes, where), where + ": write-backs");
    check_line(tally_, model_, command_.line_addr, where);
  }

 private:
  TopTb& tb_;
  RefModel& model_;
  Tally& tally_;
  MaintCommand command_;
  MaintOutcome expected_;
  bool dropped_ = false;
  bool running_ = false;
  size_t writes_from_ = 0;
  uint64_t written_ = 0;
  uint64_t longest_ = 0;
  unsigned done_ = 0;
};

// FILLS AT THE WRITE-DATA CREDIT EDGE
// Each round starts fetches of 5 to 10 lines with their R beats held, and
// gives every fetch its 8 targets, most of them partial writes, with reads
// between them. Joined writes keep their flits until the fill, so the writes
// of a round use up exactly the 32 write-data credits, or run past them and
// wait for the fills. One or two requests more per line must retry until the
// fill. The beats are released together. In every other round the response
// credits are spent on hits first, so that the fills back up into RREADY.
uint8_t partial_heavy_opcode(Rng& rng) {
  unsigned roll = unsigned(rng.below(20));
  if (roll < 12) return kOpWritePartial;
  if (roll < 18) return kOpRead;
  return roll < 19 ? kOpWriteFull : kOpStash;
}

struct EdgeStats {
  uint64_t starved = 0;  // cycles the held writes found no write-data credit
  uint64_t r_stalled = 0;
  uint64_t overtaken = 0;
  uint64_t back_to_back = 0;
  uint64_t drain_max = 0;
  unsigned backpressure_rounds = 0;
  unsigned stalled_rounds = 0;
};

struct EdgeBench {
  TopTb& tb;
  RefModel& model;
  Ledger& ledger;
  Tally& tally;
  SetPool& sets;
  std::vector<uint64_t> pad;  // resident lines for the hits that spend the response credits
};

bool credit_edge_round(EdgeBench& bench, unsigned round, EdgeStats& stats) {
  TopTb& tb = bench.tb;
  Rng& rng = tb.rng();
  std::string where = "round " + std::to_string(round);
  if (!tb.wait_quiet(16)) return false;
  bench.tally.expect(tb.wdata_credits() == kWriteDataCredits && tb.req_credits() == kRequestCredits,
                     where + ": " + std::to_string(tb.req_credits()) + " request and " +
                         std::to_string(tb.wdata_credits()) + " write-data credits while idle");

  // Lines, two to a set in every third round
  bool backpressure = round % 2 == 1;
  unsigned count = backpressure ? 9 + unsigned(rng.below(2)) : 5 + unsigned(rng.below(2));
  std::vector<uint64_t> lines;
  unsigned set = 0;
  for (unsigned k = 0; k < count; ++k) {
    if (!(round % 3 == 0 && k % 2 == 1)) set = bench.sets.take();
    uint64_t line = 0;
    do {
      line = bench.model.line_addr_of(rng.below(1ull << (kLineAddrBits - bench.model.set_bits())), set);
    } while (std::count(lines.begin(), lines.end(), line));
    lines.push_back(line);
  }

  // Target lists with the writes brought to the round's count
  unsigned target = round % 4 < 2 ? kWriteDataCredits : kWriteDataCredits + 2 + unsigned(rng.below(4));
  std::vector<std::vector<uint8_t>> opcodes(count);
  unsigned writes = 0;
  for (unsigned k = 0; k < count; ++k) {
    opcodes[k].push_back((k + round) % 2 ? kOpWritePartial : kOpRead);
    for (unsigned t = 1; t < kTargetsPerFetch; ++t) opcodes[k].push_back(partial_heavy_opcode(rng));
    for (uint8_t opcode : opcodes[k]) writes += is_write(opcode);
  }
  while (writes != target) {
    unsigned k = unsigned(rng.below(count));
    unsigned t = 1 + unsigned(rng.below(kTargetsPerFetch - 1));
    if (writes < target && opcodes[k][t] == kOpRead) {
      opcodes[k][t] = kOpWritePartial;
      ++writes;
    } else if (writes > target && is_write(opcodes[k][t])) {
      opcodes[k][t] = kOpRead;
      --writes;
    }
  }
  for (unsigned k = 0; k + 1 < count; ++k) {
    unsigned extra = 1 + unsigned(rng.below(2));
    for (unsigned e = 0; e < extra; ++e) opcodes[k].push_back(rng.below(2) ? kOpRead : kOpWritePartial);
  }

  // Sent place by place, so the first 32 writes are those that find credits
  for (uint64_t line : lines) tb.hold_read(line);
  size_t ar_first = tb.ar_log.size();
  size_t r_first = tb.r_log.size();
  size_t writes_first = tb.write_log.size();
  size_t first = bench.ledger.size();
  struct Placed {
    size_t index;
    unsigned place;
    bool credited;
  };
  std::vector<Placed> placed;
  unsigned writes_sent = 0;
  for (unsigned t = 0; t < kTargetsPerFetch + 2; ++t) {
    for (unsigned k = 0; k < count; ++k) {
      if (t >= opcodes[k].size()) continue;
      MeshRequest request = make_request(rng, opcodes[k][t], lines[k], 0);
      size_t index = bench.ledger.send(request);
      if (t == 0) {
        const Outcome& outcome = bench.ledger.outcome(index);
        bench.tally.expect(outcome.allocated && !outcome.victim_valid && outcome.memory_read,
                           where + ": model does not fetch line " + hex64(lines[k]) + " into an empty way");
      }
      bool credited = is_write(request.opcode) && writes_sent < kWriteDataCredits;
      writes_sent += is_write(request.opcode);
      placed.push_back({index, t, credited});
    }
  }

  // While the beats are held, a joined write with a credit is completed at
  // the join, and no read or retried request is answered
  uint64_t starved_before = tb.wdata_starved_cycles();
  auto joined_done = [&] {
    bench.ledger.update();
    if (tb.ar_log.size() - ar_first < count) return false;
    for (const Placed& p : placed) {
      if (p.credited && p.place < kTargetsPerFetch && !bench.ledger.response(p.index)) return false;
    }
    return true;
  };
  if (!wait_until(tb, joined_done, 4000, where + ": completions of the joined writes")) return false;
  tb.step(64);
  bench.ledger.update();
  stats.starved += tb.wdata_starved_cycles() - starved_before;
  for (const Placed& p : placed) {
    const MeshRequest& request = bench.ledger.request(p.index);
    bool answered = bench.ledger.response(p.index) != nullptr;
    std::string what = where + ": " + opcode_name(request.opcode) + " at place " + std::to_string(p.place) +
                       " of line " + hex64(request.line_addr);
    if (p.credited && p.place < kTargetsPerFetch) {
      bench.tally.expect(answered, what + " not completed at its join");
    } else if (!is_write(request.opcode) || p.place >= kTargetsPerFetch) {
      bench.tally.expect(!answered, what + " answered while the fetch is held");
    }
  }
  std::multiset<uint64_t> fetched(tb.ar_log.begin() + long(ar_first), tb.ar_log.end());
  for (uint64_t line : lines) {
    bench.tally.expect(fetched.count(line) == 1, where + ": line " + hex64(line) + " read " +
                                                     std::to_string(fetched.count(line)) + " times from AXI");
  }
  bench.tally.expect(fetched.size() == count, where + ": " + std::to_string(fetched.size()) + " AXI reads, expected " +
                                                  std::to_string(count));

  // Response credits spent on hits before the release
  if (backpressure) {
    ++stats.backpressure_rounds;
    tb.set_rsp_withhold(1.0);
    for (unsigned i = 0; i < 40; ++i) {
      bench.ledger.send(make_request(rng, kOpRead, bench.pad[rng.below(bench.pad.size())], 0));
    }
    wait_until(tb, [&] { return tb.rsp_credits_held() == 0; }, 2000, where + ": response credits spent");
  }

  // Release together
  uint64_t r_stalled = tb.r_stalled_cycles();
  uint64_t release = tb.cycle();
  for (uint64_t line : lines) tb.release_read(line);
  uint64_t withhold_end = release + 40 + rng.below(80);
  uint64_t drained_at = 0;
  while (tb.ok() && (!drained_at || tb.cycle() < withhold_end)) {
    if (tb.cycle() - release > 4000) {
      tb.fail(where + ": fills not taken");
      break;
    }
    if (tb.cycle() == withhold_end) tb.set_rsp_withhold(0.0);
    tb.step();
    if (!drained_at && tb.r_log.size() - r_first >= count) drained_at = tb.cycle();
  }
  tb.set_rsp_withhold(0.0);
  if (!tb.wait_idle(20000)) return false;
  stats.drain_max = std::max(stats.drain_max, drained_at - release);
  if (backpressure) {
    uint64_t stalled = tb.r_stalled_cycles() - r_stalled;
    stats.r_stalled += stalled;
    stats.stalled_rounds += stalled > 0;
  }
  ReturnOrder order = return_order(tb, ar_first, r_first);
  stats.overtaken += order.overtaken;
  stats.back_to_back += order.back_to_back;

  // Responses, memory and cached lines
  bench.ledger.compare(bench.tally, first, bench.ledger.size(), where);
  bench.tally.expect(tb.write_log.size() == writes_first,
                     where + ": " + std::to_string(tb.write_log.size() - writes_first) + " AXI writes");
  for (uint64_t line : lines) check_line(bench.tally, bench.model, line, where);
  return tb.ok();
}

bool pick_fill_credit_edge(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.timing().latency_min = 20;
  tb.timing().latency_max = 60;
  RefModel model;
  Tally tally{tb};
  if (!tb.wait_init()) return finish_case(tb, tally);
  SetPool sets(tb.rng(), model.sets());
  std::vector<unsigned> pad_sets;
  for (unsigned i = 0; i < 4; ++i) pad_sets.push_back(sets.take());
  Ledger ledger(tb, model);
  EdgeBench bench{tb, model, ledger, tally, sets, {}};
  for (const auto& set_lines : preload(tb, model, pad_sets, 10, 0)) {
    bench.pad.insert(bench.pad.end(), set_lines.begin(), set_lines.end());
  }
  ledger.start();

  EdgeStats stats;
  unsigned rounds = 0;
  for (unsigned round = 0; round < 40 && tb.ok(); ++round) {
    if (credit_edge_round(bench, round, stats)) ++rounds;
  }
  std::printf("credit edge: %u rounds, %zu requests, %llu cycles of held writes without a write-data credit, "
              "%u of %u backpressure rounds with RREADY low (%llu cycles), %llu R beats ahead of an older AR, "
              "%llu back to back, longest drain %llu cycles\n",
              rounds, ledger.size(), (unsigned long long)stats.starved, stats.stalled_rounds,
              stats.backpressure_rounds, (unsigned long long)stats.r_stalled, (unsigned long long)stats.overtaken,
              (unsigned long long)stats.back_to_back, (unsigned long long)stats.drain_max);

  // The stimulus reached its aim
  if (tb.ok()) {
    tally.expect(stats.starved > 0, "the held writes never ran out of write-data credits");
    tally.expect(stats.stalled_rounds > 0, "RREADY never fell in a backpressure round");
    tally.expect(stats.overtaken > 0 && stats.back_to_back > 0, "the R beats never came out of order back to back");
  }
  return finish_case(tb, tally);
}

// FILLS BESIDE A STREAM OF WRITE HITS
// Write hits at full rate keep P4 holding a write, so fills with merged
// writes compete with them for the write-data buffer. Fetches start all the
// time, each with up to 8 targets (partial writes and reads mostly) spread
// between the hits, and sometimes one or two more that retry. Memory returns
// them out of order, the response credits are withheld in phases so that the
// fills back up into RREADY, and the write-data flits are delayed in others.
struct Burst {
  uint64_t line = 0;
  std::vector<uint8_t> opcodes;
  size_t next = 0;
};

uint8_t hit_stream_opcode(Rng& rng) {
  unsigned roll = unsigned(rng.below(20));
  if (roll < 10) return kOpWritePartial;
  if (roll < 13) return kOpWriteFull;
  return roll < 15 ? kOpStash : kOpRead;
}

bool pick_fill_write_hit_stream(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.timing().latency_min = 80;
  tb.timing().latency_max = 300;
  RefModel model;
  Tally tally{tb};
  if (!tb.wait_init()) return finish_case(tb, tally);
  Rng& rng = tb.rng();
  SetPool sets(rng, model.sets());
  std::vector<unsigned> hit_sets;
  for (unsigned i = 0; i < 16; ++i) hit_sets.push_back(sets.take());
  std::vector<uint64_t> hits;
  for (const auto& set_lines : preload(tb, model, hit_sets, 12, 0)) {
    hits.insert(hits.end(), set_lines.begin(), set_lines.end());
  }
  LineSource fresh(tb, model, sets, 256, 12);
  Ledger ledger(tb, model);
  ledger.start();

  const uint64_t kStreamCycles = 40000;
  const unsigned kActiveBursts = 6;
  uint64_t start = tb.cycle();
  uint64_t starved = tb.wdata_starved_cycles();
  uint64_t r_stalled = tb.r_stalled_cycles();
  std::vector<Burst> active;
  std::vector<uint64_t> fetched_lines;
  auto next_request = [&]() -> MeshRequest {
    if (active.size() < kActiveBursts && rng.below(5) == 0) {
      Burst burst;
      burst.line = fresh.take();
      burst.opcodes.push_back(rng.below(2) ? kOpRead : kOpWritePartial);
      for (unsigned t = 1; t < kTargetsPerFetch; ++t) burst.opcodes.push_back(partial_heavy_opcode(rng));
      if (rng.below(3) == 0) {
        unsigned extra = 1 + unsigned(rng.below(2));
        for (unsigned e = 0; e < extra; ++e) burst.opcodes.push_back(rng.below(2) ? kOpRead : kOpWritePartial);
      }
      fetched_lines.push_back(burst.line);
      active.push_back(burst);
    }
    if (!active.empty() && rng.below(2) == 0) {
      size_t pick = rng.below(active.size());
      Burst& burst = active[pick];
      MeshRequest request = make_request(rng, burst.opcodes[burst.next++], burst.line, 0);
      if (burst.next == burst.opcodes.size()) active.erase(active.begin() + long(pick));
      return request;
    }
    return make_request(rng, hit_stream_opcode(rng), hits[rng.below(hits.size())], 0);
  };
  while (tb.ok() && (tb.cycle() - start < kStreamCycles || !active.empty())) {
    uint64_t phase = (tb.cycle() - start) % 1000;
    bool streaming = tb.cycle() - start < kStreamCycles;
    tb.set_rsp_withhold(!streaming ? 0.0 : phase >= 300 && phase < 500 ? 1.0 : phase >= 500 && phase < 700 ? 0.2 : 0.0);
    tb.set_wdata_delay(streaming && phase >= 500 && phase < 700 ? 0.5 : 0.0);
    while (tb.direct_pending() < 2 && (streaming || !active.empty())) {
      if (!streaming) {
        // Only the open bursts are finished
        Burst& burst = active.back();
        ledger.send(make_request(rng, burst.opcodes[burst.next++], burst.line, 0));
        if (burst.next == burst.opcodes.size()) active.pop_back();
        continue;
      }
      ledger.send(next_request());
    }
    tb.step();
    if ((tb.cycle() & 255) == 0) ledger.update();
  }
  tb.set_rsp_withhold(0.0);
  tb.set_wdata_delay(0.0);
  if (!tb.wait_idle(40000)) return finish_case(tb, tally);
  uint64_t span = tb.cycle() - start;

  // Responses, AXI transfers and cached lines
  ledger.compare(tally, 0, ledger.size(), "stream");
  std::multiset<uint64_t> fetched(tb.ar_log.begin(), tb.ar_log.end());
  for (uint64_t line : fetched_lines) {
    tally.expect(fetched.count(line) == 1,
                 "line " + hex64(line) + " read " + std::to_string(fetched.count(line)) + " times from AXI");
  }
  tally.expect(fetched.size() == fetched_lines.size(), std::to_string(fetched.size()) + " AXI reads for " +
                                                           std::to_string(fetched_lines.size()) + " fetched lines");
  tally.expect(tb.write_log.empty(), std::to_string(tb.write_log.size()) + " AXI writes during the stream");
  for (uint64_t line : fetched_lines) check_line(tally, model, line, "after the stream");
  for (uint64_t line : hits) check_line(tally, model, line, "after the stream");

  ReturnOrder order = return_order(tb, 0, 0);
  starved = tb.wdata_starved_cycles() - starved;
  r_stalled = tb.r_stalled_cycles() - r_stalled;
  std::printf("write hit stream: %zu requests and %zu fetches in %llu cycles, %llu cycles without a write-data "
              "credit, %llu cycles with RREADY low, %llu R beats ahead of an older AR, %llu back to back\n",
              ledger.size(), fetched_lines.size(), (unsigned long long)span, (unsigned long long)starved,
              (unsigned long long)r_stalled, (unsigned long long)order.overtaken,
              (unsigned long long)order.back_to_back);
  if (tb.ok()) {
    tally.expect(starved > 0, "the write-data credits never ran out");
    tally.expect(r_stalled > 0, "RREADY never fell with a beat shown");
    tally.expect(order.overtaken > 0 && order.back_to_back > 0, "the R beats never came out of order back to back");
  }
  return finish_case(tb, tally);
}

// A FULL REQUEST TABLE ON A FEW SETS
// Nine requests in ten go to four hot sets, in runs on one line, so that
// the request table stays full with entries held by the set interlock and
// by same-line order. The rest hit lines of twelve other sets. Hot-set
// reads that miss start fetches that later requests join. Response credits
// are withheld in phases, so hits retry for response slots, and write-data
// flits are delayed in others. Clean and invalidate commands by address of
// lines in the hot sets that traffic never touches compete for the issue
// slot throughout.
constexpr unsigned kHotSets = 4;
constexpr unsigned kHotTraffic = 8;  // traffic lines per hot set, then 4 targets
constexpr unsigned kHotTargets = 4;
constexpr unsigned kHotNew = 3;      // new lines per hot set, so no hot set fills
// Acceptance to response. The longest legitimate wait is a response credit
// phase (150 cycles), a fetch (up to 200 cycles and AR backpressure) and the
// 32 entries of the table passing one set at one issue per set interlock,
// well under this.
constexpr uint64_t kRequestBound = 2000;
// Command write to CACHE_DONE, with a write-back whose B can take 200 cycles
constexpr uint64_t kCommandBound = 2000;

uint8_t table_opcode(Rng& rng) {
  unsigned roll = unsigned(rng.below(20));
  if (roll < 8) return kOpRead;
  if (roll < 15) return kOpWritePartial;
  return roll < 18 ? kOpWriteFull : kOpStash;
}

struct HotSet {
  std::vector<uint64_t> lines;
  unsigned added = 0;
  uint64_t run_line = 0;
  unsigned run_left = 0;
};

bool pick_table_full_sets(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.timing().latency_min = 40;
  tb.timing().latency_max = 200;
  tb.timing().ar_ready = 0.8;
  tb.timing().r_stall = 0.1;
  tb.set_max_request_age(kRequestBound);
  RefModel model;
  Tally tally{tb};
  if (!tb.wait_init()) return finish_case(tb, tally);
  Rng& rng = tb.rng();
  SetPool sets(rng, model.sets());
  std::vector<unsigned> hot_sets;
  std::vector<unsigned> cold_sets;
  for (unsigned i = 0; i < kHotSets; ++i) hot_sets.push_back(sets.take());
  for (unsigned i = 0; i < 12; ++i) cold_sets.push_back(sets.take());
  auto hot_lines = preload(tb, model, hot_sets, kHotTraffic + kHotTargets, 0);
  auto cold_lines = preload(tb, model, cold_sets, 8, 0);
  std::vector<HotSet> hot(kHotSets);
  std::vector<uint64_t> targets;
  for (unsigned s = 0; s < kHotSets; ++s) {
    hot[s].lines.assign(hot_lines[s].begin(), hot_lines[s].begin() + kHotTraffic);
    targets.insert(targets.end(), hot_lines[s].begin() + kHotTraffic, hot_lines[s].end());
  }
  std::vector<uint64_t> cold;
  for (const auto& set_lines : cold_lines) cold.insert(cold.end(), set_lines.begin(), set_lines.end());
  if (!tb.ok()) return finish_case(tb, tally);
  Ledger ledger(tb, model);
  ledger.start();

  auto next_request = [&]() -> MeshRequest {
    if (rng.below(10) < 9) {
      HotSet& set = hot[rng.below(kHotSets)];
      if (!set.run_left) {
        if (set.added < kHotNew && rng.below(25) == 0) {
          unsigned index = model.set_index(set.lines[0]);
          uint64_t line = 0;
          do {
            line = model.line_addr_of(rng.below(1ull << (kLineAddrBits - model.set_bits())), index);
          } while (model.find_way(line) >= 0 || std::count(targets.begin(), targets.end(), line));
          set.lines.push_back(line);
          ++set.added;
          set.run_line = line;
        } else {
          set.run_line = set.lines[rng.below(set.lines.size())];
        }
        set.run_left = 1 + unsigned(rng.below(6));
      }
      --set.run_left;
      return make_request(rng, table_opcode(rng), set.run_line, 0);
    }
    return make_request(rng, table_opcode(rng), cold[rng.below(cold.size())], 0);
  };

  // Every credit is spent at once, so the table is full whenever the slice holds 32 requests
  const uint64_t kTrafficCycles = 40000;
  const MaintOp ops[] = {MaintOp::kCleanAddr, MaintOp::kCleanInvalidateAddr, MaintOp::kInvalidateAddr,
                         MaintOp::kCleanAddr};
  AddrCommand command(tb, model, tally);
  unsigned commands = 0;
  long dirtying = -1;  // the write that dirties the next target, until completed
  uint64_t target = 0;
  uint64_t start = tb.cycle();
  uint64_t full = 0;  // cycles with the table holding at least 31 requests
  uint64_t next_poll = 0;
  uint64_t next_command = start + 300;
  while (tb.ok() && tb.cycle() - start < kTrafficCycles) {
    uint64_t phase = (tb.cycle() - start) % 1000;
    tb.set_rsp_withhold(phase >= 500 && phase < 650 ? 1.0 : 0.0);
    tb.set_wdata_delay(phase >= 650 && phase < 800 ? 0.6 : 0.0);
    while (tb.direct_pending() < 16) ledger.send(next_request());

    // Commands on the targets in turn, each on a line dirtied first
    ledger.update();
    if (!command.running() && dirtying < 0 && tb.cycle() >= next_command &&
        tb.cycle() - start + kCommandBound < kTrafficCycles) {
      next_command = tb.cycle() + 600;
      target = targets[(commands * 5) % targets.size()];
      dirtying = long(ledger.send(make_request(rng, rng.below(2) ? kOpWriteFull : kOpWritePartial, target, 0)));
    }
    if (dirtying >= 0 && ledger.response(size_t(dirtying))) {
      dirtying = -1;
      command.start(ops[commands % 4], target);
      ++commands;
      next_poll = tb.cycle() + 16;
    }
    if (command.running() && tb.cycle() >= next_poll) {
      command.poll(kCommandBound);
      next_poll = tb.cycle() + 16;
    }
    full += tb.req_credits() <= 1;
    tb.step();
  }
  uint64_t span = tb.cycle() - start;
  while (tb.ok() && command.running()) {
    command.poll(kCommandBound);
    tb.step(16);
  }
  tb.set_rsp_withhold(0.0);
  tb.set_wdata_delay(0.0);
  if (!tb.wait_idle(20000)) return finish_case(tb, tally);

  // Responses, their waits and the cached lines
  ledger.compare(tally, 0, ledger.size(), "traffic");
  ledger.update();
  uint64_t longest = 0;
  for (size_t i = 0; i < ledger.size(); ++i) {
    const MeshResponse* seen = ledger.response(i);
    if (!seen) continue;
    uint64_t wait = seen->cycle - seen->accept_cycle;
    longest = std::max(longest, wait);
    tally.expect(wait <= kRequestBound, opcode_name(ledger.request(i).opcode) + std::string(" ") + std::to_string(i) +
                                            " of line " + hex64(ledger.request(i).line_addr) + " answered " +
                                            std::to_string(wait) + " cycles after acceptance");
  }
  for (const HotSet& set : hot) {
    for (uint64_t line : set.lines) check_line(tally, model, line, "after the traffic");
  }
  for (uint64_t line : targets) check_line(tally, model, line, "after the traffic");
  for (uint64_t line : cold) check_line(tally, model, line, "after the traffic");
  std::printf("full table: %zu requests in %llu cycles, at least 31 requests held in %llu of them, longest wait "
              "%llu cycles, %u commands, the longest done %llu cycles after its write, %zu AXI reads\n",
              ledger.size(), (unsigned long long)span, (unsigned long long)full, (unsigned long long)longest,
              command.done(), (unsigned long long)command.longest(), tb.ar_log.size());
  if (tb.ok()) {
    tally.expect(full * 4 > span * 3, "the request table held 31 or 32 requests in less than three quarters of the "
                                      "traffic cycles");
    tally.expect(command.done() == commands && commands >= 30,
                 std::to_string(command.done()) + " of " + std::to_string(commands) + " commands done");
  }
  return finish_case(tb, tally);
}

// OLDEST RETRY GETS THE FREED MSHR
// Every MSHR holds a fetch whose R beat is held, and the request table is
// full of misses that retry for want of one. The beats are then released one
// to four at a time, from among the eight oldest in random order, and the
// ARs that follow must include the oldest waiting miss. In two phases the
// response credits are withheld and five to eight are released at a time.
// Each new fetch is held in turn and a new miss takes the freed table
// entry. Reads and partial writes follow some misses on their lines, others
// join held fetches, and clean and invalidate commands by address of lines
// in the same sets are written while the waiting misses wake.
constexpr uint64_t kRetryAgeBound = 8000;

struct Waiter {
  size_t index = 0;
  uint64_t line = 0;
};

// The lines that took k entries freed together, against the waiting
// requests in age order. The oldest waiting request must get one of them
// (interface specification, Data and ordering). A batch in which it gets none
// is counted and the case goes on, so that its other checks keep running,
// and the count must be zero at the end of the case. Every taker must be a waiting
// request, and one younger than the k oldest is counted, because the
// specification orders only the oldest one. The takers leave the list.
struct Handover {
  unsigned freed = 0;
  unsigned batches = 0;
  unsigned judged = 0;       // batches whose oldest waiting request had retried before the release
  unsigned passed_over = 0;  // batches whose oldest waiting request got no entry
  unsigned overtaken = 0;    // takers younger than the k oldest waiting requests
};

void check_handover(Tally& tally, const Ledger& ledger, const RefModel& model, std::deque<Waiter>& waiting,
                    const std::vector<uint64_t>& taken, unsigned k, uint64_t released_at, const std::string& where,
                    Handover& handover) {
  handover.freed += k;
  ++handover.batches;
  tally.expect(taken.size() == k, where + ": " + std::to_string(taken.size()) + " new AXI transfers after " +
                                      std::to_string(k) + " entries were freed");
  std::string takers;
  for (uint64_t line : taken) {
    auto found =
        std::find_if(waiting.begin(), waiting.end(), [&](const Waiter& waiter) { return waiter.line == line; });
    if (!tally.expect(found != waiting.end(), where + ": a freed entry went to line " + hex64(line) +
                                                 ", which has no waiting request")) {
      continue;
    }
    handover.overtaken += found - waiting.begin() >= long(k);
    takers += " " + hex64(line) + " (set " + std::to_string(model.set_index(line)) + ", accepted in cycle " +
              std::to_string(ledger.seen(found->index)) + ")";
  }
  // The oldest must have been in the table long enough to have retried
  if (!waiting.empty() && waiting.front().index < ledger.accepted() &&
      ledger.seen(waiting.front().index) + 32 < released_at) {
    const Waiter& oldest = waiting.front();
    ++tally.checks;
    ++handover.judged;
    if (std::count(taken.begin(), taken.end(), oldest.line) == 0 && ++handover.passed_over <= 5) {
      std::printf("%s: %u entries freed from cycle %llu, the oldest waiting request, %s of line %s (set %u, accepted "
                  "in cycle %llu), got none, they went to%s\n",
                  where.c_str(), k, (unsigned long long)released_at, opcode_name(ledger.request(oldest.index).opcode),
                  hex64(oldest.line).c_str(), model.set_index(oldest.line),
                  (unsigned long long)ledger.seen(oldest.index), takers.c_str());
    }
  }
  for (uint64_t line : taken) {
    auto found =
        std::find_if(waiting.begin(), waiting.end(), [&](const Waiter& waiter) { return waiter.line == line; });
    if (found != waiting.end()) waiting.erase(found);
  }
}

void check_passed_over(Tally& tally, const Handover& handover) {
  tally.expect(handover.judged > 0, "no release found a waiting request that had retried");
  tally.expect(handover.passed_over == 0, "in " + std::to_string(handover.passed_over) + " of " +
                                              std::to_string(handover.judged) +
                                              " releases the oldest waiting request got none of the freed entries");
}

bool pick_retry_oldest_mshr(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.timing().latency_min = 16;
  tb.timing().latency_max = 40;
  tb.set_max_request_age(kRetryAgeBound);
  RefModel model;
  Tally tally{tb};
  if (!tb.wait_init()) return finish_case(tb, tally);
  Rng& rng = tb.rng();
  SetPool sets(rng, model.sets());
  LineSource fresh(tb, model, sets, 64, 14);

  // Dirty lines for the commands, one in each of eight of the sets
  std::vector<unsigned> command_sets(fresh.sets().begin(), fresh.sets().begin() + 8);
  std::vector<uint64_t> command_lines;
  for (const auto& set_lines : preload(tb, model, command_sets, 1, 0)) command_lines.push_back(set_lines[0]);
  for (unsigned set : command_sets) fresh.count(set);
  Ledger ledger(tb, model);
  ledger.start();

  // Every MSHR busy
  std::deque<uint64_t> held;  // lines of held fetches, in AR order
  std::map<uint64_t, unsigned> joined;  // targets per held line
  for (unsigned i = 0; i < kMshrs; ++i) {
    uint64_t line = fresh.take();
    tb.hold_read(line);
    ledger.send(make_request(rng, kOpRead, line, 0));
  }
  if (!wait_until(tb, [&] { return tb.ar_log.size() >= kMshrs; }, 4000, "ARs of the first 64 misses")) {
    return finish_case(tb, tally);
  }
  for (uint64_t line : tb.ar_log) {
    held.push_back(line);
    joined[line] = 1;
  }

  // The table filled with misses that find no MSHR
  std::deque<Waiter> waiting;
  std::vector<uint64_t> missed(tb.ar_log.begin(), tb.ar_log.end());
  bool reads_only = false;
  auto send_waiter = [&] {
    uint64_t line = fresh.take();
    missed.push_back(line);
    tb.hold_read(line);
    uint8_t opcode = reads_only || rng.below(5) ? kOpRead : kOpWritePartial;
    waiting.push_back({ledger.send(make_request(rng, opcode, line, 0)), line});
    if (!reads_only && rng.below(4) == 0) {
      ledger.send(make_request(rng, rng.below(2) ? kOpRead : kOpWritePartial, line, 0));
    }
  };
  for (unsigned i = 0; i < kTableEntries; ++i) send_waiter();
  tb.step(300);
  tally.expect(tb.ar_log.size() == kMshrs, std::to_string(tb.ar_log.size()) + " AXI reads with 64 fetches held");
  tally.expect(tb.req_credits() == 0,
               std::to_string(tb.req_credits()) + " request credits with the table full of waiting misses");

  AddrCommand command(tb, model, tally);
  const MaintOp ops[] = {MaintOp::kCleanAddr, MaintOp::kInvalidateAddr, MaintOp::kCleanInvalidateAddr};
  unsigned commands = 0;
  uint64_t starved = tb.credit_starved_cycles();
  uint64_t start = tb.cycle();
  uint64_t r_stalled = tb.r_stalled_cycles();
  Handover handover;
  bool command_due = false;
  long dirtying = -1;  // the write that dirties the next command's line, until completed
  uint64_t dirty_line = 0;
  for (unsigned iteration = 0; iteration < 240 && tb.ok(); ++iteration) {
    bool withhold = (iteration >= 60 && iteration < 80) || (iteration >= 160 && iteration < 180);
    reads_only = withhold;

    // A command on a line of the waiting misses' sets, dirtied first by a
    // write that takes the first entry freed, and written while the next
    // waiting misses wake
    command_due = command_due || iteration % 12 == 6;
    if (command_due && !withhold && !command.running() && dirtying < 0) {
      command_due = false;
      dirty_line = command_lines[commands % command_lines.size()];
      dirtying = long(ledger.send(make_request(rng, kOpWriteFull, dirty_line, 0)));
    }
    auto start_command = [&] {
      ledger.update();
      if (dirtying < 0 || !ledger.response(size_t(dirtying))) return;
      dirtying = -1;
      command.start(ops[commands % 3], dirty_line);
      ++commands;
    };

    // New misses queued for the entries about to free, then the release
    // among the eight oldest held fetches. While response credits are
    // withheld more are released, so that the fills back up into RREADY.
    unsigned k = withhold ? 5 + unsigned(rng.below(4)) : 1 + unsigned(rng.below(4));
    k = unsigned(std::min<size_t>(k, held.size()));
    for (unsigned i = 0; i < k; ++i) send_waiter();
    std::vector<uint64_t> released;
    for (unsigned i = 0; i < k; ++i) {
      size_t pick = rng.below(std::min<size_t>(withhold ? 12 : 8, held.size()));
      released.push_back(held[pick]);
      held.erase(held.begin() + long(pick));
    }
    for (uint64_t line : released) tb.release_read(line);
    uint64_t released_at = tb.cycle();
    tb.set_rsp_withhold(withhold ? 1.0 : 0.0);
    size_t before = tb.ar_log.size();
    uint64_t last_grant = released_at;
    while (tb.ok() && tb.ar_log.size() < before + k) {
      if (tb.cycle() - released_at > 4000) {
        tb.fail("iteration " + std::to_string(iteration) + ": " + std::to_string(tb.ar_log.size() - before) +
                " ARs of " + std::to_string(k) + " after the release");
        break;
      }
      // A few response credits at a time while they are withheld
      if (withhold && tb.cycle() - last_grant > 150) {
        tb.set_rsp_withhold(0.0);
        tb.step(3);
        tb.set_rsp_withhold(1.0);
        last_grant = tb.cycle();
      }
      start_command();
      if (command.running() && (tb.cycle() & 7) == 0) command.poll(kCommandBound);
      tb.step();
      ledger.update();
    }
    if (!tb.ok()) break;
    for (unsigned i = 0; i < 24; ++i) {
      tb.step();
      ledger.update();
    }
    start_command();

    // The oldest waiting miss took one of the freed MSHRs
    std::vector<uint64_t> taken(tb.ar_log.begin() + long(before), tb.ar_log.end());
    check_handover(tally, ledger, model, waiting, taken, k, released_at, "iteration " + std::to_string(iteration),
                   handover);
    for (uint64_t line : taken) {
      held.push_back(line);
      joined[line] = 1;
    }

    // Joins of held fetches
    if (!reads_only && rng.below(3) == 0) {
      uint64_t line = held[rng.below(held.size())];
      if (joined[line] < kTargetsPerFetch - 1) {
        ++joined[line];
        ledger.send(make_request(rng, rng.below(2) ? kOpRead : kOpWritePartial, line, 0));
      }
    }
    if (command.running()) command.poll(kCommandBound);
  }
  uint64_t span = tb.cycle() - start;
  starved = tb.credit_starved_cycles() - starved;
  r_stalled = tb.r_stalled_cycles() - r_stalled;
  tb.set_rsp_withhold(0.0);

  // Drain
  for (uint64_t line : held) tb.release_read(line);
  for (const Waiter& waiter : waiting) tb.release_read(waiter.line);
  while (tb.ok() && (command.running() || dirtying >= 0)) {
    ledger.update();
    if (dirtying >= 0 && ledger.response(size_t(dirtying))) {
      dirtying = -1;
      command.start(ops[commands % 3], dirty_line);
      ++commands;
    }
    command.poll(kCommandBound);
    tb.step(8);
  }
  if (!tb.wait_idle(40000)) return finish_case(tb, tally);
  ledger.compare(tally, 0, ledger.size(), "retry");
  std::multiset<uint64_t> fetched(tb.ar_log.begin(), tb.ar_log.end());
  for (uint64_t line : missed) {
    tally.expect(fetched.count(line) == 1, "line " + hex64(line) + " read " + std::to_string(fetched.count(line)) +
                                               " times from AXI");
    check_line(tally, model, line, "after the releases");
  }
  tally.expect(fetched.size() == missed.size(), std::to_string(fetched.size()) + " AXI reads for " +
                                                    std::to_string(missed.size()) + " missed lines");
  for (uint64_t line : command_lines) check_line(tally, model, line, "after the releases");
  ReturnOrder order = return_order(tb, 0, 0);
  std::printf("oldest retry: %u MSHRs freed in %u releases, the oldest waiting miss passed over in %u, %u taken "
              "by a miss younger than the oldest as many waiting, %zu requests in %llu cycles, no "
              "request credit left in %llu, %llu cycles with RREADY low, %llu R beats ahead of an older AR, %u "
              "commands, the longest done %llu cycles after its write, longest wait %llu cycles\n",
              handover.freed, handover.batches, handover.passed_over, handover.overtaken, ledger.size(),
              (unsigned long long)span, (unsigned long long)starved, (unsigned long long)r_stalled,
              (unsigned long long)order.overtaken, command.done(),
              (unsigned long long)command.longest(), (unsigned long long)ledger.longest_wait(0, ledger.size()));
  if (tb.ok()) {
    tally.expect(starved * 10 > span * 9, "the request table was full in less than nine tenths of the cycles");
    tally.expect(order.overtaken > 0, "the R beats never came out of order");
    tally.expect(r_stalled > 0, "RREADY never fell with a beat shown");
    tally.expect(command.done() == commands && commands > 0,
                 std::to_string(command.done()) + " of " + std::to_string(commands) + " commands done");
  }
  // Judged after the final clean, so that the memory comparison still runs
  bool passed = finish_case(tb, tally);
  check_passed_over(tally, handover);
  return passed && tb.ok();
}

// OLDEST RETRY GETS THE FREED TRACKER ENTRY
// Partition 2 has a maximum of 0 lines, so each of its writes is a
// write-through that holds a tracker entry until its B. Every tracker entry
// is held with its B kept in memory, and the request table is full of
// write-throughs that retry for want of one. The Bs are then released one to
// four at a time, from among the eight oldest in random order, and the AWs
// that follow must include the oldest waiting write-through. Reads of
// partition 0 follow some of the write-throughs on their lines, so they wait
// for the B of their line and must fetch the line with the write in it. No
// maintenance runs, so no entry is kept for it.
bool pick_retry_oldest_tracker(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.timing().latency_min = 16;
  tb.timing().latency_max = 40;
  tb.set_max_request_age(kRetryAgeBound);
  RefModel model;
  ExactRunner runner(tb, model);
  Tally tally{tb};
  if (!tb.wait_init()) return finish_case(tb, tally);
  model.shadow().quota_max[2] = 0;
  runner.commit();
  Rng& rng = tb.rng();
  SetPool sets(rng, model.sets());
  LineSource fresh(tb, model, sets, 64, 14);
  Ledger ledger(tb, model);
  ledger.start();

  auto write_through = [&](uint64_t line) {
    size_t index = ledger.send(make_request(rng, rng.below(2) ? kOpWriteFull : kOpWritePartial, line, 2));
    tally.expect(ledger.outcome(index).write_through, "model does not write line " + hex64(line) + " through");
    return index;
  };

  // Every tracker entry busy
  std::deque<uint64_t> held;  // lines of held write-throughs, in AW order
  std::vector<size_t> first_writes;
  for (unsigned i = 0; i < kTrackerEntries; ++i) {
    uint64_t line = fresh.take();
    tb.hold_write(line);
    first_writes.push_back(write_through(line));
  }
  if (!wait_until(tb, [&] { return tb.write_log.size() >= kTrackerEntries; }, 4000,
                  "AWs of the first 64 write-throughs")) {
    return finish_case(tb, tally);
  }
  tb.step(100);
  ledger.update();
  for (size_t index : first_writes) {
    tally.expect(ledger.response(index) != nullptr,
                 "write-through " + std::to_string(index) + " not completed before its B");
  }
  for (const AxiWrite& write : tb.write_log) held.push_back(write.line_addr);

  // The table filled with write-throughs that find no tracker entry
  std::deque<Waiter> waiting;
  std::vector<uint64_t> followed;
  auto send_waiter = [&] {
    uint64_t line = fresh.take();
    tb.hold_write(line);
    waiting.push_back({write_through(line), line});
    if (rng.below(4) == 0) {
      ledger.send(make_request(rng, kOpRead, line, 0));
      followed.push_back(line);
    }
  };
  for (unsigned i = 0; i < kTableEntries; ++i) send_waiter();
  tb.step(300);
  ledger.update();
  tally.expect(tb.write_log.size() == kTrackerEntries,
               std::to_string(tb.write_log.size()) + " AXI writes with 64 write-throughs held");
  tally.expect(tb.req_credits() == 0,
               std::to_string(tb.req_credits()) + " request credits with the table full of waiting write-throughs");
  for (const Waiter& waiter : waiting) {
    if (waiter.index >= ledger.accepted()) continue;
    tally.expect(ledger.response(waiter.index) == nullptr,
                 "write-through of line " + hex64(waiter.line) + " completed with no tracker entry free");
  }

  uint64_t starved = tb.credit_starved_cycles();
  uint64_t start = tb.cycle();
  Handover handover;
  for (unsigned iteration = 0; iteration < 240 && tb.ok(); ++iteration) {
    // New write-throughs queued for the entries about to free, then the
    // release among the eight oldest held write-throughs. Every other
    // release, when it can, also frees the line of a read waiting in the set
    // of the oldest waiting write-through, so that the read wakes beside it.
    unsigned k = 1 + unsigned(rng.below(std::min<size_t>(4, held.size())));
    for (unsigned i = 0; i < k; ++i) send_waiter();
    std::vector<uint64_t> released;
    if (!waiting.empty() && rng.below(2) == 0) {
      unsigned oldest_set = model.set_index(waiting.front().line);
      for (size_t i = 0; i < held.size(); ++i) {
        if (model.set_index(held[i]) == oldest_set && std::count(followed.begin(), followed.end(), held[i])) {
          released.push_back(held[i]);
          held.erase(held.begin() + long(i));
          break;
        }
      }
    }
    while (released.size() < k) {
      size_t pick = rng.below(std::min<size_t>(8, held.size()));
      released.push_back(held[pick]);
      held.erase(held.begin() + long(pick));
    }
    for (uint64_t line : released) tb.release_write(line);
    uint64_t released_at = tb.cycle();
    size_t before = tb.write_log.size();
    if (!wait_until(tb, [&] { ledger.update(); return tb.write_log.size() >= before + k; }, 4000,
                    "iteration " + std::to_string(iteration) + ": AWs after the release")) {
      break;
    }
    for (unsigned i = 0; i < 24; ++i) {
      tb.step();
      ledger.update();
    }

    // The oldest waiting write-through took one of the freed entries
    std::vector<uint64_t> taken;
    for (size_t i = before; i < tb.write_log.size(); ++i) taken.push_back(tb.write_log[i].line_addr);
    check_handover(tally, ledger, model, waiting, taken, k, released_at, "iteration " + std::to_string(iteration),
                   handover);
    for (uint64_t line : taken) held.push_back(line);

    // Reads of held lines
    if (rng.below(3) == 0) {
      uint64_t line = held[rng.below(held.size())];
      if (std::count(followed.begin(), followed.end(), line) == 0) {
        ledger.send(make_request(rng, kOpRead, line, 0));
        followed.push_back(line);
      }
    }
  }
  uint64_t span = tb.cycle() - start;
  starved = tb.credit_starved_cycles() - starved;

  // Drain
  for (uint64_t line : held) tb.release_write(line);
  for (const Waiter& waiter : waiting) tb.release_write(waiter.line);
  if (!tb.wait_idle(40000)) return finish_case(tb, tally);
  ledger.compare(tally, 0, ledger.size(), "write-through");
  std::multiset<uint64_t> fetched(tb.ar_log.begin(), tb.ar_log.end());
  for (uint64_t line : followed) {
    tally.expect(fetched.count(line) == 1, "followed line " + hex64(line) + " read " +
                                               std::to_string(fetched.count(line)) + " times from AXI");
    check_line(tally, model, line, "after the releases");
  }
  tally.expect(fetched.size() == followed.size(), std::to_string(fetched.size()) + " AXI reads for " +
                                                      std::to_string(followed.size()) + " followed lines");
  std::printf("oldest write-through: %u tracker entries freed in %u releases, the oldest waiting write-through "
              "passed over in %u, %u taken by a write-through younger than the oldest as many waiting, %zu "
              "requests in %llu cycles, no request credit left in %llu, %zu reads behind a write-through, longest "
              "wait %llu cycles\n",
              handover.freed, handover.batches, handover.passed_over, handover.overtaken, ledger.size(),
              (unsigned long long)span, (unsigned long long)starved, followed.size(),
              (unsigned long long)ledger.longest_wait(0, ledger.size()));
  if (tb.ok()) {
    tally.expect(starved * 10 > span * 9, "the request table was full in less than nine tenths of the cycles");
  }
  // Judged after the final clean, so that the memory comparison still runs
  bool passed = finish_case(tb, tally);
  check_passed_over(tally, handover);
  return passed && tb.ok();
}

// CASE TABLE
const CaseEntry kPickFillCases[] = {
    {"pick_fill_credit_edge", 0x5f1c7701, pick_fill_credit_edge},
    {"pick_fill_write_hit_stream", 0x5f1c7702, pick_fill_write_hit_stream},
    {"pick_table_full_sets", 0x5f1c7703, pick_table_full_sets},
    {"pick_retry_oldest_mshr", 0x5f1c7704, pick_retry_oldest_mshr},
    {"pick_retry_oldest_tracker", 0x5f1c7705, pick_retry_oldest_tracker},
};

const int kPickFillRegistered = register_cases(kPickFillCases, sizeof(kPickFillCases) / sizeof(kPickFillCases[0]));

}  // namespace
}  // namespace sfl
