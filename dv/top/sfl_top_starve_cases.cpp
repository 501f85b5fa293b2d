#include <algorithm>
#include <cstdio>
#include <deque>
#include <memory>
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

constexpr unsigned kHolders = 64;  // MSHRs, and write tracker entries (Parameters)
constexpr unsigned kYounger = 8;
constexpr int kSweep = 24;
// The oldest waiter is accepted this long after the holders settle, so that
// the earliest freeing handshake of the sweep still lies ahead
constexpr uint64_t kLead = kSweep + 8;
constexpr uint64_t kSettle = 64;
constexpr uint64_t kHoldBound = 4000;  // first holder sent to the last one on AXI
constexpr uint64_t kNextBound = 2000;  // freeing handshake to the next AXI request
constexpr uint64_t kQuiet = 200;       // watched for a second AXI request after that one
constexpr uint8_t kThroughPartition = 5;
constexpr uint64_t kOlderLead = 8;
// O is released this long after its own acceptance, so that the earliest
// freeing handshake of the sweep still follows B8
constexpr uint64_t kRelease = kYounger + kSweep + 8;

enum class Resource { kFetch, kTracker };

// How the older request O is kept from its class while the younger ones wait
enum class Older {
  kNone,
  kReadAfterWrite,      // a read behind a write-through of its line whose B is held
  kPartialWithoutData,  // a partial write miss whose write-data flit is held back
  kWriteWithoutData,    // a write-through whose write-data flit is held back
  kWriteAfterBypass,    // a write-through behind a bypass read of its line whose R beat is held
};

// REQUESTS
MeshRequest make_request(Rng& rng, uint8_t opcode, uint64_t line, uint8_t partition) {
  MeshRequest request;
  request.opcode = opcode;
  request.line_addr = line;
  request.partition = partition;
  request.signature = uint16_t(rng.below(0x1000));
  request.wdata = random_line(rng);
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

struct Sent {
  MeshRequest request;
  Outcome outcome;
  bool accepted = false;
  uint64_t accept_cycle = 0;
  long response = -1;  // index into the response log
};

struct PointResult {
  int offset = 0;
  bool scenario = false;  // every precondition of the point held
  bool oldest_first = false;
  bool allowed = false;    // the interface allows this waiter to go first
  std::string first_name;  // "A" or "O", "B1" to "B8", or the line
  uint64_t wait = 0;       // freeing handshake to the next AXI request
  uint64_t lag = 0;        // O's planned release to the latest cycle its rule may hold it
};

// SWEEP
// One slice, reset before every point. The bookkeeping follows the mesh
// acceptance order seen at the ports, and the model takes the requests in
// that order.
class Sweep {
 public:
  Sweep(TopTb& tb, Resource resource, Older older = Older::kNone) : tb_(tb), resource_(resource), older_(older) {}

  bool setup() {
    if (!tb_.wait_init()) return false;
    unsigned bits = backdoor::set_bits();
    uint32_t params = tb_.read_reg(SFL_PARAMS_OFFSET);
    unsigned reg_bits = (params & SFL_PARAMS_SET_BITS_MASK) >> SFL_PARAMS_SET_BITS_SHIFT;
    unsigned mshrs = (params & SFL_PARAMS_MSHRS_MASK) >> SFL_PARAMS_MSHRS_SHIFT;
    if (!expect(bits == reg_bits && bits >= 7, "backdoor sees " + std::to_string(bits) + " set bits, PARAMS.SET_BITS " +
                                                   std::to_string(reg_bits)) ||
        !expect(mshrs == kHolders, "PARAMS.MSHRS is " + std::to_string(mshrs))) {
      return false;
    }
    model_.reset(new RefModel(bits));
    runner_.reset(new ExactRunner(tb_, *model_));
    std::printf("%u sets, offsets %d to %d\n", model_->sets(), -kSweep, kSweep);
    return configure();
  }

  void run_point(int offset, bool first);
  void run_older_point(int offset, bool first);
  bool finish();

 private:
  bool expect(bool good, const std::string& text) {
    ++checks_;
    if (!good) tb_.fail(text);
    return good;
  }

  // SRRIP everywhere, and one partition written through or bypassed
  bool configure() {
    uint64_t failures = tb_.failures();
    model_->reset();
    model_->shadow().policy_mode = kModeForceSrrip;
    if (resource_ == Resource::kTracker || older_ != Older::kNone) {
      model_->shadow().way_mask[kThroughPartition] = 0;
    }
    runner_->commit();
    return tb_.failures() == failures;
  }

  bool fresh_state(bool first) {
    if (first) return true;
    uint64_t failures = tb_.failures();
    tb_.reset(4, false);
    tb_.wait_init();
    return tb_.failures() == failures && configure();
  }

  // Logs of this point alone
  void start_logs() {
    tb_.ar_log.clear();
    tb_.r_log.clear();
    tb_.write_log.clear();
    tb_.rsp_log.clear();
    tb_.direct_log.clear();
    tb_.keep_logs = true;
    sent_.clear();
    open_.clear();
    logged_ = 0;
    matched_ = 0;
    ar_cycles_.clear();
    aw_cycles_.clear();
  }

  size_t send(const MeshRequest& request) {
    Sent sent;
    sent.request = request;
    sent.outcome = model_->access(to_request(request));
    sent_.push_back(sent);
    tb_.send(request);
    return sent_.size() - 1;
  }

  // An ID goes back to the pool only with its response, so the responses
  // carrying one ID answer its requests in order
  void update(uint64_t accept_cycle) {
    for (; logged_ < tb_.direct_log.size(); ++logged_) {
      sent_[logged_].accepted = true;
      sent_[logged_].accept_cycle = accept_cycle;
      open_[tb_.direct_log[logged_]].push_back(logged_);
    }
    for (; matched_ < tb_.rsp_log.size(); ++matched_) {
      std::deque<size_t>& queue = open_[tb_.rsp_log[matched_].txn_id];
      if (queue.empty()) {
        tb_.fail("response for txn " + hex64(tb_.rsp_log[matched_].txn_id) + " matches no sent request");
        continue;
      }
      sent_[queue.front()].response = long(matched_);
      queue.pop_front();
    }
  }

  // One cycle, with the cycle of every handshake it saw
  void tick() {
    uint64_t now = tb_.cycle();
    size_t ars = tb_.ar_log.size();
    uint64_t aws = tb_.aw_count();
    tb_.step();
    update(now);
    for (size_t i = ars; i < tb_.ar_log.size(); ++i) ar_cycles_.push_back(now);
    for (uint64_t i = aws; i < tb_.aw_count(); ++i) aw_cycles_.push_back(now);
  }

  void hold(uint64_t line) {
    if (resource_ == Resource::kFetch) {
      tb_.hold_read(line);
    } else {
      tb_.hold_write(line);
    }
  }
  void release(uint64_t line) {
    if (resource_ == Resource::kFetch) {
      tb_.release_read(line);
    } else {
      tb_.release_write(line);
    }
  }
  bool pending(uint64_t line) const {
    return resource_ == Resource::kFetch ? tb_.read_pending(line) : tb_.write_pending(line);
  }

  // AXI requests of the class so far, and the cycle of the k-th
  size_t requests() const { return resource_ == Resource::kFetch ? ar_cycles_.size() : aw_cycles_.size(); }
  uint64_t request_cycle(size_t k) const { return resource_ == Resource::kFetch ? ar_cycles_[k] : aw_cycles_[k]; }
  // Line of the k-th, known for a write once its W beat is paired
  bool request_line(size_t k, uint64_t* line) const {
    if (resource_ == Resource::kFetch) {
      if (k >= tb_.ar_log.size()) return false;
      *line = tb_.ar_log[k];
    } else {
      if (k >= tb_.write_log.size()) return false;
      *line = tb_.write_log[k].line_addr;
    }
    return true;
  }

  bool hold_all(const std::vector<uint64_t>& holders, const std::string& where);
  void compare(const std::vector<uint64_t>& lines, const std::string& where);

  TopTb& tb_;
  Resource resource_;
  Older older_;
  std::unique_ptr<RefModel> model_;
  std::unique_ptr<ExactRunner> runner_;
  std::vector<Sent> sent_;
  std::unordered_map<uint16_t, std::deque<size_t>> open_;
  size_t logged_ = 0;
  size_t matched_ = 0;
  std::vector<uint64_t> ar_cycles_;
  std::vector<uint64_t> aw_cycles_;
  std::vector<PointResult> results_;
  uint64_t checks_ = 0;
};

// Every entry of the class taken by a holder whose R beat or B response
// memory keeps
bool Sweep::hold_all(const std::vector<uint64_t>& holders, const std::string& where) {
  uint8_t opcode = resource_ == Resource::kFetch ? kOpRead : kOpWriteFull;
  uint8_t partition = resource_ == Resource::kFetch ? 0 : kThroughPartition;
  for (uint64_t line : holders) {
    size_t index = send(make_request(tb_.rng(), opcode, line, partition));
    const Outcome& outcome = sent_[index].outcome;
    if (resource_ == Resource::kFetch) {
      expect(outcome.allocated && outcome.memory_read && !outcome.victim_valid && !outcome.bypass,
             where + ": model does not fetch line " + hex64(line) + " into an empty way");
    } else {
      expect(outcome.write_through && outcome.memory_writes.size() == 1,
             where + ": model does not write line " + hex64(line) + " through");
    }
  }

  // All of them on AXI
  uint64_t start = tb_.cycle();
  auto held = [&] {
    if (tb_.direct_pending() || logged_ < sent_.size()) return false;
    if (resource_ == Resource::kFetch) return tb_.ar_log.size() >= holders.size();
    return tb_.write_log.size() >= holders.size();
  };
  while (!held()) {
    if (tb_.cycle() - start > kHoldBound) {
      return expect(false, where + ": " + std::to_string(requests()) + " of " + std::to_string(holders.size()) +
                               " holders on AXI after " + std::to_string(kHoldBound) + " cycles");
    }
    tick();
  }
  for (uint64_t i = 0; i < kSettle; ++i) tick();

  std::multiset<uint64_t> seen;
  for (size_t k = 0; k < requests(); ++k) {
    uint64_t line = 0;
    if (request_line(k, &line)) seen.insert(line);
  }
  bool good = expect(requests() == holders.size() && seen == std::multiset<uint64_t>(holders.begin(), holders.end()),
                     where + ": " + std::to_string(requests()) + " AXI requests for the " +
                         std::to_string(holders.size()) + " holders, " + std::to_string(seen.size()) +
                         " of them matched");
  good = expect(tb_.r_log.empty(), where + ": an R beat went through while every beat was held") && good;
  for (uint64_t line : holders) {
    good = expect(pending(line), where + ": holder " + hex64(line) + " no longer held on AXI") && good;
  }
  good = expect(tb_.req_credits() > kYounger && tb_.wdata_credits() > kYounger,
                where + ": " + std::to_string(tb_.req_credits()) + " request and " +
                    std::to_string(tb_.wdata_credits()) + " write-data credits with every holder settled") &&
         good;
  return good;
}

// Responses, AXI writes and cached lines against the model
void Sweep::compare(const std::vector<uint64_t>& lines, const std::string& where) {
  update(tb_.cycle());
  for (size_t i = 0; i < sent_.size(); ++i) {
    const Sent& sent = sent_[i];
    std::string what = where + ": request " + std::to_string(i) + " of line " + hex64(sent.request.line_addr);
    if (!expect(sent.response >= 0, what + ": no response")) continue;
    const MeshResponse& seen = tb_.rsp_log[size_t(sent.response)];
    uint8_t opcode = sent.outcome.rsp_data ? 0 : 1;
    if (!expect(seen.opcode == opcode && seen.error == sent.outcome.rsp_error,
                what + ": response opcode " + std::to_string(seen.opcode) + " status " +
                    std::to_string(seen.error) + ", model " + std::to_string(opcode) + " and " +
                    std::to_string(sent.outcome.rsp_error))) {
      continue;
    }
    if (sent.outcome.rsp_data) {
      // Bytes of a poisoned granule are not specified
      const LineData& expected = sent.outcome.rsp;
      bool same = seen.data.poison == expected.poison;
      for (unsigned b = 0; b < kLineBytes && same; ++b) {
        if (!((expected.poison >> (b / 8)) & 1)) same = seen.data.bytes[b] == expected.bytes[b];
      }
      expect(same, what + ": read data\n  expected " + hex_line(expected) + "\n  observed " + hex_line(seen.data));
    }
  }

  if (older_ != Older::kNone) {
    // Every AXI read and write the model gives, and no other
    std::vector<AxiWrite> seen(tb_.write_log.begin(), tb_.write_log.end());
    std::vector<MemoryWrite> expected;
    std::multiset<uint64_t> fetches;
    for (const Sent& sent : sent_) {
      expected.insert(expected.end(), sent.outcome.memory_writes.begin(), sent.outcome.memory_writes.end());
      if (sent.outcome.memory_read) fetches.insert(sent.request.line_addr);
    }
    expect(compare_axi_writes(tb_, seen, expected, where), where + ": AXI writes against the model");
    std::multiset<uint64_t> fetched(tb_.ar_log.begin(), tb_.ar_log.end());
    expect(fetched == fetches, where + ": " + std::to_string(fetched.size()) + " AXI reads, the model fetches " +
                                   std::to_string(fetches.size()) + " lines once each");
  } else if (resource_ == Resource::kTracker) {
    std::vector<AxiWrite> seen(tb_.write_log.begin(), tb_.write_log.end());
    std::vector<MemoryWrite> expected;
    for (const Sent& sent : sent_) expected.insert(expected.end(), sent.outcome.memory_writes.begin(),
                                                   sent.outcome.memory_writes.end());
    expect(compare_axi_writes(tb_, seen, expected, where), where + ": AXI writes against the model");
    expect(tb_.ar_log.empty(), where + ": " + std::to_string(tb_.ar_log.size()) + " AXI reads");
  } else {
    expect(tb_.write_log.empty(), where + ": " + std::to_string(tb_.write_log.size()) + " AXI writes");
    std::multiset<uint64_t> fetched(tb_.ar_log.begin(), tb_.ar_log.end());
    expect(fetched == std::multiset<uint64_t>(lines.begin(), lines.end()),
           where + ": " + std::to_string(fetched.size()) + " AXI reads for " + std::to_string(lines.size()) +
               " lines, not one each");
  }

  // Cached copies, by way, with their data
  for (uint64_t line : lines) {
    unsigned set = model_->set_index(line);
    int way = model_->find_way(line);
    for (unsigned w = 0; w < kWays; ++w) {
      TagView tag;
      if (!expect(backdoor::read_tag(set, w, &tag), where + ": backdoor cannot read set " + std::to_string(set))) {
        break;
      }
      bool holds = tag.valid && tag.line_addr == line;
      if (!expect(holds == (int(w) == way), where + ": line " + hex64(line) + (holds ? " found" : " missing") +
                                                " in set " + std::to_string(set) + " way " + std::to_string(w) +
                                                ", model way " + std::to_string(way))) {
        break;
      }
      if (!holds) continue;
      DataView data;
      backdoor::read_data(set, w, &data);
      expect(tag.dirty == model_->line(set, w).dirty && !data.ce_granules && !data.ue_granules &&
                 data.data == model_->data(set, w),
             where + ": line " + hex64(line) + " dirty " + std::to_string(tag.dirty) + "\n  expected " +
                 hex_line(model_->data(set, w)) + "\n  observed " + hex_line(data.data));
    }
  }
}

// ONE POINT
// 64 holders take every entry of the class. The oldest waiter A is accepted
// in cycle T and B1 to B8 in T+1 to T+8, each in a set of its own. Memory
// then lets exactly one holder's R beat or B response through, with its
// handshake in cycle T+offset, and the next AXI request of the class must be
// A's. A cycle is the harness cycle in which the mesh flit is driven or the
// AXI handshake is taken, so both sides sit on the same clock edge.
void Sweep::run_point(int offset, bool first) {
  std::string where = "offset " + std::to_string(offset);
  PointResult result;
  result.offset = offset;
  uint64_t failures = tb_.failures();
  if (!fresh_state(first)) {
    results_.push_back(result);
    return;
  }
  Rng& rng = tb_.rng();
  bool fetch = resource_ == Resource::kFetch;

  // Lines, each in a set of its own
  std::vector<unsigned> sets(model_->sets());
  for (unsigned set = 0; set < sets.size(); ++set) sets[set] = set;
  for (size_t i = sets.size(); i > 1; --i) std::swap(sets[i - 1], sets[rng.below(i)]);
  std::vector<uint64_t> lines;
  for (unsigned i = 0; i < kHolders + 1 + kYounger; ++i) {
    uint64_t tag = rng.below(1ull << (kLineAddrBits - model_->set_bits()));
    lines.push_back(model_->line_addr_of(tag, sets[i]));
  }
  std::vector<uint64_t> holders(lines.begin(), lines.begin() + kHolders);
  for (uint64_t line : lines) hold(line);

  start_logs();
  bool scenario = hold_all(holders, where);

  // A at T, B1 to B8 after it, one holder freed at T+offset
  uint64_t t = tb_.cycle() + kLead;
  uint64_t release_at = uint64_t(int64_t(t) + offset);
  uint64_t freed = holders[rng.below(holders.size())];
  uint64_t freed_at = 0;
  bool freed_seen = false;
  bool released = false;
  uint8_t opcode = fetch ? kOpRead : kOpWriteFull;
  uint8_t partition = fetch ? 0 : kThroughPartition;
  std::vector<size_t> waiters;
  uint64_t limit = std::max(t + kYounger, release_at) + kNextBound;
  while (scenario) {
    uint64_t now = tb_.cycle();
    if (now == release_at) {
      release(freed);
      released = true;
    }
    if (now >= t && now <= t + kYounger) {
      size_t index = send(make_request(rng, opcode, lines[kHolders + (now - t)], partition));
      waiters.push_back(index);
      const Outcome& outcome = sent_[index].outcome;
      if (fetch) {
        expect(outcome.allocated && outcome.memory_read && !outcome.victim_valid && !outcome.bypass,
               where + ": model does not fetch waiter line " + hex64(sent_[index].request.line_addr) +
                   " into an empty way");
      } else {
        expect(outcome.write_through, where + ": model does not write a waiter through");
      }
    }
    tick();
    if (released && !freed_seen && !pending(freed)) {
      freed_seen = true;
      freed_at = now;
    }
    bool next = requests() > kHolders && (fetch || tb_.write_log.size() > kHolders);
    if (now >= t + kYounger && freed_seen && next && tb_.cycle() > request_cycle(kHolders) + kQuiet) break;
    if (tb_.cycle() > limit + kQuiet) break;
  }

  if (scenario) {
    // The waiters were accepted in the planned cycles
    for (size_t k = 0; k < waiters.size(); ++k) {
      const Sent& sent = sent_[waiters[k]];
      std::string name = k == 0 ? "A" : "B" + std::to_string(k);
      scenario = expect(sent.accepted && sent.accept_cycle == t + k,
                        where + ": " + name + " accepted in cycle " +
                            (sent.accepted ? std::to_string(sent.accept_cycle) : std::string("never")) +
                            ", planned " + std::to_string(t + k)) &&
                 scenario;
    }

    // Exactly one holder freed, in the planned cycle
    scenario = expect(freed_seen && freed_at == release_at,
                      where + ": the freeing handshake of holder " + hex64(freed) + " in cycle " +
                          (freed_seen ? std::to_string(freed_at) : std::string("never")) + ", planned " +
                          std::to_string(release_at)) &&
               scenario;
    if (fetch) {
      scenario = expect(tb_.r_log.size() == 1 && tb_.r_log[0].first == freed && tb_.r_log[0].second == release_at,
                        where + ": " + std::to_string(tb_.r_log.size()) + " R beats went through, expected only " +
                            hex64(freed) + " in cycle " + std::to_string(release_at)) &&
                 scenario;
    }
    for (uint64_t line : holders) {
      if (line != freed) {
        scenario = expect(pending(line), where + ": holder " + hex64(line) + " freed as well") && scenario;
      }
    }

    // The next request came after the freeing handshake, and no other one
    bool next = requests() > kHolders && (fetch || tb_.write_log.size() > kHolders);
    scenario = expect(next, where + ": no AXI request of a waiter within " + std::to_string(kNextBound) +
                                " cycles of the freeing handshake") &&
               scenario;
    if (next) {
      scenario = expect(request_cycle(kHolders) > release_at,
                        where + ": a waiter's AXI request in cycle " + std::to_string(request_cycle(kHolders)) +
                            ", before the freeing handshake in cycle " + std::to_string(release_at)) &&
                 scenario;
      scenario = expect(requests() == kHolders + 1, where + ": " + std::to_string(requests() - kHolders) +
                                                        " waiters on AXI with one entry freed") &&
                 scenario;
    }

    // The oldest waiter goes first
    if (scenario) {
      uint64_t line = 0;
      request_line(kHolders, &line);
      result.scenario = true;
      result.wait = request_cycle(kHolders) - release_at;
      result.oldest_first = line == lines[kHolders];
      result.first_name = hex64(line);
      for (unsigned k = 0; k <= kYounger; ++k) {
        if (line == lines[kHolders + k]) result.first_name = k == 0 ? "A" : "B" + std::to_string(k);
      }
      expect(result.oldest_first,
             where + ": the next " + (fetch ? "AR" : "AW") + ", in cycle " + std::to_string(request_cycle(kHolders)) +
                 ", went to " + result.first_name + " ahead of A, accepted in cycle " + std::to_string(t) +
                 ", with the freeing handshake in cycle " + std::to_string(release_at));
    }
  }

  // Drain, then the data
  for (uint64_t line : lines) release(line);
  uint64_t drain_failures = tb_.failures();
  tb_.wait_idle(20000);
  if (tb_.failures() == drain_failures) compare(lines, where);
  if (result.scenario) {
    std::printf("%s: the next request of the class went to %s, %llu cycles after the freeing handshake, %llu "
                "failures\n",
                where.c_str(), result.first_name.c_str(), (unsigned long long)result.wait,
                (unsigned long long)(tb_.failures() - failures));
  } else {
    std::printf("%s: scenario not reached, %llu failures\n", where.c_str(),
                (unsigned long long)(tb_.failures() - failures));
  }
  std::fflush(stdout);
  results_.push_back(result);
}

// OLDER WAITER RELEASED LATE
// Every entry of the class is held as above. O is accepted in cycle T and B1
// to B8 in T+1 to T+8, each in a set of its own, but an ordering rule keeps O
// from the class until cycle R = T+40, so the Bs wait for an entry first. O
// is released by the handshake of the AXI transaction of its line ahead of
// it, or by its own write-data flit. One holder frees in cycle R+offset. From
// O's release on O is the oldest request that needs the class, so the entry
// must go to O. Before it the entry may go to B1, the oldest waiter then, or
// be kept for O.
void Sweep::run_older_point(int offset, bool first) {
  std::string where = "offset " + std::to_string(offset);
  PointResult result;
  result.offset = offset;
  uint64_t failures = tb_.failures();
  if (!fresh_state(first)) {
    results_.push_back(result);
    return;
  }
  Rng& rng = tb_.rng();
  bool fetch = resource_ == Resource::kFetch;
  bool by_flit = older_ == Older::kPartialWithoutData || older_ == Older::kWriteWithoutData;

  // Lines, each in a set of its own: holders, then O, then B1 to B8
  std::vector<unsigned> sets(model_->sets());
  for (unsigned set = 0; set < sets.size(); ++set) sets[set] = set;
  for (size_t i = sets.size(); i > 1; --i) std::swap(sets[i - 1], sets[rng.below(i)]);
  uint64_t tags = 1ull << (kLineAddrBits - model_->set_bits());
  std::vector<uint64_t> lines;
  for (unsigned i = 0; i < kHolders + 1 + kYounger; ++i) {
    lines.push_back(model_->line_addr_of(rng.below(tags), sets[i]));
  }
  std::vector<uint64_t> holders(lines.begin(), lines.begin() + kHolders);
  uint64_t older_line = lines[kHolders];

  // Dirty lines in every way of each B's set, written one at a time
  std::vector<uint64_t> fills;
  if (older_ == Older::kWriteWithoutData) {
    for (unsigned k = 1; k <= kYounger; ++k) {
      uint64_t own = model_->tag_of(lines[kHolders + k]);
      std::set<uint64_t> taken{own};
      while (taken.size() < kWays + 1) taken.insert(rng.below(tags));
      for (uint64_t tag : taken) {
        if (tag != own) fills.push_back(model_->line_addr_of(tag, sets[kHolders + k]));
      }
    }
    for (uint64_t line : fills) {
      Request request;
      request.opcode = kOpWriteFull;
      request.line_addr = line;
      request.signature = uint16_t(rng.below(0x1000));
      request.wdata = random_line(rng);
      bool good = runner_->access(request);
      const Outcome& outcome = runner_->last();
      if (!expect(good && outcome.allocated && !outcome.victim_valid && outcome.memory_writes.empty(),
                  where + ": fill of line " + hex64(line) + " not written alone into an empty way")) {
        break;
      }
    }
  }

  // Memory keeps every beat and response of these lines
  std::vector<uint64_t> all(lines);
  all.insert(all.end(), fills.begin(), fills.end());
  for (uint64_t line : all) {
    tb_.hold_read(line);
    tb_.hold_write(line);
  }
  start_logs();
  bool scenario = tb_.failures() == failures && hold_all(holders, where);

  // The AXI transaction of O's line that O waits behind, sent and held
  size_t ahead = 0;
  if (scenario && !by_flit) {
    bool write = older_ == Older::kReadAfterWrite;
    ahead = send(make_request(rng, write ? kOpWriteFull : kOpRead, older_line, kThroughPartition));
    const Outcome& outcome = sent_[ahead].outcome;
    if (write) {
      expect(outcome.write_through && outcome.memory_writes.size() == 1,
             where + ": model does not write line " + hex64(older_line) + " through");
    } else {
      expect(outcome.bypass && outcome.memory_read && !outcome.allocated,
             where + ": model does not bypass the read of line " + hex64(older_line));
    }
    size_t reads = tb_.ar_log.size();
    size_t writes = tb_.write_log.size();
    auto sent = [&] {
      return write ? sent_[ahead].response >= 0 && tb_.write_log.size() > writes : tb_.ar_log.size() > reads;
    };
    uint64_t start = tb_.cycle();
    while (!sent() && tb_.cycle() - start <= kHoldBound) tick();
    for (uint64_t i = 0; i < kSettle; ++i) tick();
    bool held = write ? tb_.write_log.size() == writes + 1 && tb_.write_log.back().line_addr == older_line &&
                            tb_.write_pending(older_line)
                      : tb_.ar_log.size() == reads + 1 && tb_.ar_log.back() == older_line &&
                            tb_.read_pending(older_line) && sent_[ahead].response < 0;
    scenario = expect(held, where + ": the " + (write ? "write-through" : "bypass read") + " of line " +
                                hex64(older_line) + " is not on AXI and held") &&
               scenario;
  }

  // O at T, B1 to B8 after it, O released at R, one holder freed at R+offset
  uint64_t t = tb_.cycle() + kOlderLead;
  uint64_t release_at = t + kRelease;
  uint64_t free_at = uint64_t(int64_t(release_at) + offset);
  uint64_t freed = holders[rng.below(holders.size())];
  uint64_t freed_at = 0;
  uint64_t released_at = 0;
  bool freed_seen = false;
  bool released = false;
  bool ahead_seen = false;
  size_t younger_ars = 0;  // ARs of the Bs' lines up to the freeing handshake
  std::vector<uint64_t> flits;
  std::vector<size_t> waiters;
  std::vector<uint64_t> taken_lines;  // the line whose AXI request shows that waiter k took the entry
  uint64_t limit = std::max(release_at, free_at) + kNextBound;
  if (by_flit) tb_.set_wdata_delay(1.0);
  while (scenario) {
    uint64_t now = tb_.cycle();
    if (now == release_at) {
      if (by_flit) {
        tb_.set_wdata_delay(0.0);
      } else if (older_ == Older::kReadAfterWrite) {
        tb_.release_write(older_line);
      } else {
        tb_.release_read(older_line);
      }
    }
    if (now == free_at) {
      release(freed);
      released = true;
    }
    if (now >= t && now <= t + kYounger) {
      unsigned k = unsigned(now - t);
      MeshRequest request = make_request(rng, kOpRead, lines[kHolders + k], 0);
      bool through = (k == 0 && older_ == Older::kWriteWithoutData) || older_ == Older::kWriteAfterBypass;
      if (k == 0 && older_ == Older::kPartialWithoutData) {
        request.opcode = kOpWritePartial;
        request.byte_en = random_byte_en(rng);
      } else if (through) {
        request.opcode = kOpWriteFull;
        request.partition = kThroughPartition;
      }
      size_t index = send(request);
      waiters.push_back(index);
      const Outcome& outcome = sent_[index].outcome;
      std::string what = where + ": model does not ";
      if (through) {
        expect(outcome.write_through && outcome.memory_writes.size() == 1,
               what + "write line " + hex64(request.line_addr) + " through");
        taken_lines.push_back(request.line_addr);
      } else if (fetch) {
        expect(outcome.allocated && outcome.memory_read && !outcome.victim_valid && !outcome.bypass,
               what + "fetch line " + hex64(request.line_addr) + " into an empty way");
        taken_lines.push_back(request.line_addr);
      } else {
        expect(outcome.allocated && outcome.memory_read && outcome.victim_dirty &&
                   outcome.memory_writes.size() == 1 && outcome.memory_writes[0].line_addr == outcome.victim_line_addr,
               what + "evict a dirty line for B" + std::to_string(k));
        taken_lines.push_back(outcome.victim_line_addr);
      }
    }
    tick();
    if (by_flit && now >= t && tb_.wdata_valid_now()) flits.push_back(now);
    bool ahead_pending = older_ == Older::kReadAfterWrite ? tb_.write_pending(older_line)
                                                          : tb_.read_pending(older_line);
    if (!by_flit && !ahead_seen && !ahead_pending) {
      ahead_seen = true;
      released_at = now;
    }
    if (now == free_at) {
      for (uint64_t line : tb_.ar_log) {
        younger_ars += std::count(lines.begin() + kHolders + 1, lines.end(), line);
      }
    }
    if (released && !freed_seen && !pending(freed)) {
      freed_seen = true;
      freed_at = now;
    }
    bool next = requests() > kHolders && (fetch || tb_.write_log.size() > kHolders);
    if (now >= std::max(release_at, free_at) && freed_seen && next &&
        tb_.cycle() > request_cycle(kHolders) + kQuiet) {
      break;
    }
    if (tb_.cycle() > limit + kQuiet) break;
  }
  tb_.set_wdata_delay(0.0);

  if (scenario) {
    // The waiters were accepted in the planned cycles
    for (size_t k = 0; k < waiters.size(); ++k) {
      const Sent& sent = sent_[waiters[k]];
      std::string name = k == 0 ? "O" : "B" + std::to_string(k);
      scenario = expect(sent.accepted && sent.accept_cycle == t + k,
                        where + ": " + name + " accepted in cycle " +
                            (sent.accepted ? std::to_string(sent.accept_cycle) : std::string("never")) +
                            ", planned " + std::to_string(t + k)) &&
                 scenario;
    }

    // O released in cycle R and not before
    if (by_flit) {
      std::string seen;
      for (uint64_t cycle : flits) seen += " " + std::to_string(cycle);
      scenario = expect(flits.size() == 1 && flits[0] == release_at,
                        where + ": write-data flits in cycles" + (seen.empty() ? " none" : seen) +
                            ", planned O's alone in " + std::to_string(release_at)) &&
                 scenario;
      released_at = flits.empty() ? 0 : flits[0];
    } else {
      scenario = expect(ahead_seen && released_at == release_at,
                        where + ": the " + (older_ == Older::kReadAfterWrite ? "B" : "R") +
                            " handshake of line " + hex64(older_line) + " in cycle " +
                            (ahead_seen ? std::to_string(released_at) : std::string("never")) + ", planned " +
                            std::to_string(release_at)) &&
                 scenario;
    }

    // A bypass read has returned once its response is sent, which may come
    // after its beat, and O may wait for either
    uint64_t settled_at = released_at;
    if (older_ == Older::kWriteAfterBypass) {
      scenario = expect(sent_[ahead].response >= 0, where + ": the bypass read got no response") && scenario;
      if (sent_[ahead].response >= 0) settled_at = tb_.rsp_log[size_t(sent_[ahead].response)].cycle;
    }
    result.lag = settled_at - release_at;

    // Exactly one holder freed, in the planned cycle
    scenario = expect(freed_seen && freed_at == free_at,
                      where + ": the freeing handshake of holder " + hex64(freed) + " in cycle " +
                          (freed_seen ? std::to_string(freed_at) : std::string("never")) + ", planned " +
                          std::to_string(free_at)) &&
               scenario;
    if (fetch) {
      scenario = expect(tb_.r_log.size() == 1 && tb_.r_log[0].first == freed && tb_.r_log[0].second == free_at,
                        where + ": " + std::to_string(tb_.r_log.size()) + " R beats went through, expected only " +
                            hex64(freed) + " in cycle " + std::to_string(free_at)) &&
                 scenario;
    } else {
      // A B that fetched ahead of its write-back would not be waiting
      scenario = expect(younger_ars == 0, where + ": " + std::to_string(younger_ars) +
                                              " ARs of the Bs before the freeing handshake") &&
                 scenario;
    }
    for (uint64_t line : holders) {
      if (line != freed) {
        scenario = expect(pending(line), where + ": holder " + hex64(line) + " freed as well") && scenario;
      }
    }

    // The next request came after the freeing handshake, and no other one
    bool next = requests() > kHolders && (fetch || tb_.write_log.size() > kHolders);
    scenario = expect(next, where + ": no AXI request of a waiter within " + std::to_string(kNextBound) +
                                " cycles of the freeing handshake") &&
               scenario;
    if (next) {
      scenario = expect(request_cycle(kHolders) > free_at,
                        where + ": a waiter's AXI request in cycle " + std::to_string(request_cycle(kHolders)) +
                            ", before the freeing handshake in cycle " + std::to_string(free_at)) &&
                 scenario;
      scenario = expect(requests() == kHolders + 1, where + ": " + std::to_string(requests() - kHolders) +
                                                        " waiters on AXI with one entry freed") &&
                 scenario;
    }

    // From O's release on, O goes first
    if (scenario) {
      uint64_t line = 0;
      request_line(kHolders, &line);
      result.scenario = true;
      result.wait = request_cycle(kHolders) - free_at;
      result.first_name = hex64(line);
      for (size_t k = 0; k < taken_lines.size(); ++k) {
        if (line == taken_lines[k]) result.first_name = k == 0 ? "O" : "B" + std::to_string(k);
      }
      result.oldest_first = result.first_name == "O";
      result.allowed = result.oldest_first || (free_at < settled_at && result.first_name == "B1");
      std::string kind = fetch ? "AR" : "AW";
      if (result.oldest_first) {
        expect(request_cycle(kHolders) > released_at,
               where + ": O's " + kind + " in cycle " + std::to_string(request_cycle(kHolders)) +
                   ", before its release in cycle " + std::to_string(released_at));
      }
      expect(result.allowed, where + ": the next " + kind + ", in cycle " + std::to_string(request_cycle(kHolders)) +
                                 ", went to " + result.first_name + " with O accepted in cycle " + std::to_string(t) +
                                 " and released in cycle " + std::to_string(settled_at) +
                                 ", and the freeing handshake in cycle " + std::to_string(free_at));
    }
  }

  // Drain, then the data
  for (uint64_t line : all) {
    tb_.release_read(line);
    tb_.release_write(line);
  }
  uint64_t drain_failures = tb_.failures();
  tb_.wait_idle(20000);
  if (tb_.failures() == drain_failures) compare(all, where);
  if (result.scenario) {
    std::printf("%s: the next request of the class went to %s, %llu cycles after the freeing handshake, O "
                "released by cycle R+%llu, %llu failures\n",
                where.c_str(), result.first_name.c_str(), (unsigned long long)result.wait,
                (unsigned long long)result.lag, (unsigned long long)(tb_.failures() - failures));
  } else {
    std::printf("%s: scenario not reached, %llu failures\n", where.c_str(),
                (unsigned long long)(tb_.failures() - failures));
  }
  std::fflush(stdout);
  results_.push_back(result);
}

bool Sweep::finish() {
  std::string passed;
  std::string younger;
  std::string overtaken;
  std::string broken;
  uint64_t longest = 0;
  uint64_t lag = 0;
  for (const PointResult& result : results_) {
    std::string offset = " " + std::to_string(result.offset);
    lag = std::max(lag, result.lag);
    if (!result.scenario) {
      broken += offset;
    } else if (result.oldest_first) {
      passed += offset;
      longest = std::max(longest, result.wait);
    } else if (older_ != Older::kNone && result.allowed) {
      younger += offset;
    } else {
      overtaken += offset + " (" + result.first_name + ")";
    }
  }
  if (older_ == Older::kNone) {
    std::printf("oldest first at offsets:%s\n", passed.empty() ? " none" : passed.c_str());
    std::printf("a younger waiter first at offsets:%s\n", overtaken.empty() ? " none" : overtaken.c_str());
  } else {
    std::printf("O first at offsets:%s\n", passed.empty() ? " none" : passed.c_str());
    std::printf("B1 first, before O's release, at offsets:%s\n", younger.empty() ? " none" : younger.c_str());
    std::printf("a waiter the interface does not allow first at offsets:%s\n",
                overtaken.empty() ? " none" : overtaken.c_str());
    std::printf("O released by cycle R+%llu at the latest\n", (unsigned long long)lag);
  }
  std::printf("scenario not reached at offsets:%s\n", broken.empty() ? " none" : broken.c_str());
  std::printf("longest wait from the freeing handshake to the oldest waiter's request: %llu cycles\n",
              (unsigned long long)longest);
  expect(results_.size() == 2 * kSweep + 1, std::to_string(results_.size()) + " points run");
  expect(broken.empty() && overtaken.empty(), "the sweep has points that failed");
  std::printf("%llu checks made by the case\n", (unsigned long long)checks_);
  tb_.set_final_clean(true);
  return tb_.finish();
}

bool run_sweep(const CaseArgs& args, Resource resource, Older older = Older::kNone) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.timing().latency_min = 16;
  tb.timing().latency_max = 40;
  Sweep sweep(tb, resource, older);
  if (!sweep.setup()) return sweep.finish();
  for (int offset = -kSweep; offset <= kSweep; ++offset) {
    if (older == Older::kNone) {
      sweep.run_point(offset, offset == -kSweep);
    } else {
      sweep.run_older_point(offset, offset == -kSweep);
    }
  }
  return sweep.finish();
}

// FREED MSHR
bool starve_mshr_offsets(const CaseArgs& args) { return run_sweep(args, Resource::kFetch); }

// FREED TRACKER ENTRY
// The partition's way mask is 0, so its full-line writes find no eligible
// way and are written through
bool starve_tracker_offsets(const CaseArgs& args) { return run_sweep(args, Resource::kTracker); }

// FREED MSHR, OLDER WAITER RELEASED LATE
// O reads the line of a write-through whose B is held, so it must wait for
// the B before it can fetch
bool starve_older_mshr_line(const CaseArgs& args) {
  return run_sweep(args, Resource::kFetch, Older::kReadAfterWrite);
}

// O is a partial write miss, held by the slice until its write-data flit
bool starve_older_mshr_wdata(const CaseArgs& args) {
  return run_sweep(args, Resource::kFetch, Older::kPartialWithoutData);
}

// FREED TRACKER ENTRY, OLDER WAITER RELEASED LATE
// O is a write-through held until its write-data flit. The Bs are reads
// that need no flit, each evicting a dirty line, so they wait for a tracker
// entry for the write-back.
bool starve_older_tracker_wdata(const CaseArgs& args) {
  return run_sweep(args, Resource::kTracker, Older::kWriteWithoutData);
}

// O is a write-through behind a bypass read of its line. It waits until the
// read has returned and then takes its own outcome. The Bs are
// write-throughs of other lines.
bool starve_older_tracker_line(const CaseArgs& args) {
  return run_sweep(args, Resource::kTracker, Older::kWriteAfterBypass);
}

// CASE TABLE
const CaseEntry kStarveCases[] = {
    {"starve_mshr_offsets", 0x57a4e001, starve_mshr_offsets},
    {"starve_tracker_offsets", 0x57a4e002, starve_tracker_offsets},
    {"starve_older_mshr_line", 0x57a4e003, starve_older_mshr_line},
    {"starve_older_mshr_wdata", 0x57a4e004, starve_older_mshr_wdata},
    {"starve_older_tracker_wdata", 0x57a4e005, starve_older_tracker_wdata},
    {"starve_older_tracker_line", 0x57a4e006, starve_older_tracker_line},
};

const int kStarveRegistered = register_cases(kStarveCases, sizeof(kStarveCases) / sizeof(kStarveCases[0]));

}  // namespace
}  // namespace sfl
