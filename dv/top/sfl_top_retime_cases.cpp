#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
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
constexpr unsigned kWaiters = 10;
constexpr unsigned kChainOffsets = 12;
constexpr uint64_t kNextBound = 2000;  // freeing handshake to the next AXI request
constexpr uint8_t kThroughPartition = 5;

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

uint64_t line_in_set(unsigned set, Rng& rng) {
  unsigned bits = backdoor::set_bits();
  uint64_t tag = rng.below(1ull << (kLineAddrBits - bits));
  RefModel shape(bits);
  return shape.line_addr_of(tag, set);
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
  size_t left() const { return sets_.size(); }

 private:
  std::vector<unsigned> sets_;
};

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

// Way of a valid line in its set through the backdoor, -1 when absent
int find_way(uint64_t line) {
  RefModel shape(backdoor::set_bits());
  unsigned set = shape.set_index(line);
  for (unsigned way = 0; way < backdoor::ways(); ++way) {
    TagView view;
    if (backdoor::read_tag(set, way, &view) && view.valid && view.line_addr == line) return int(way);
  }
  return -1;
}

// Sends every request and waits until the slice is idle
bool install_all(TopTb& tb, const std::vector<MeshRequest>& requests) {
  for (const MeshRequest& request : requests) tb.send(request);
  return tb.wait_idle(200000);
}

// Stops every agent where it stands and drains the slice
void stop_agents(TopTb& tb) {
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued;
  tb.wait_idle(200000);
}

// HOLD CHAIN
// Every entry of one class is held by a request whose R beat or B response
// memory keeps. Ten waiters W1 to W10 of the class are then accepted and
// retry. Holders are let go one at a time, the first at once and each next
// one d cycles after the AR or AW of the waiter before, while hits to
// resident lines are accepted in almost every cycle and a few younger
// requests of the class arrive. Memory keeps the waiters' and the younger
// requests' beats or responses too, so the released holders free the only
// entries. Once every waiter older than Wi has its AXI request, Wi is the
// oldest request waiting for the class, so the one entry freed must be its
// (Data and ordering), whichever cycle the hold passes from one waiter to the
// next.
enum class Resource { kFetch, kTracker };

class Chain {
 public:
  Chain(TopTb& tb, Resource resource) : tb_(tb), resource_(resource), pool_(tb.rng(), backdoor::sets()) {}

  bool setup();
  void run(unsigned offset);
  void report();

 private:
  bool expect(bool good, const std::string& text) {
    ++checks_;
    if (!good) tb_.fail(text);
    return good;
  }
  uint8_t opcode() const { return resource_ == Resource::kFetch ? kOpRead : kOpWriteFull; }
  uint8_t partition() const { return resource_ == Resource::kFetch ? 0 : kThroughPartition; }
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
  // AXI requests of the class so far, and the line of the k-th
  size_t requests() const { return resource_ == Resource::kFetch ? tb_.ar_log.size() : tb_.write_log.size(); }
  uint64_t request_line(size_t k) const {
    return resource_ == Resource::kFetch ? tb_.ar_log[k] : tb_.write_log[k].line_addr;
  }
  uint64_t fresh_line() { return line_in_set(pool_.left() > 16 ? pool_.take() : 0, tb_.rng()); }

  TopTb& tb_;
  Resource resource_;
  SetPool pool_;
  std::shared_ptr<std::vector<uint64_t>> resident_ = std::make_shared<std::vector<uint64_t>>();
  uint64_t checks_ = 0;
  unsigned judged_ = 0;
  uint64_t max_wait_ = 0;
  uint64_t accepted_near_ = 0;  // between a waiter's AXI request and the next release
  uint64_t cycles_near_ = 0;
  uint64_t young_ = 0;
};

bool Chain::setup() {
  if (!tb_.wait_init()) return false;
  uint32_t params = tb_.read_reg(SFL_PARAMS_OFFSET);
  unsigned mshrs = (params & SFL_PARAMS_MSHRS_MASK) >> SFL_PARAMS_MSHRS_SHIFT;
  if (!expect(mshrs == kHolders, "PARAMS.MSHRS is " + std::to_string(mshrs))) return false;
  tb_.write_reg(SFL_POLICY_OFFSET, SFL_POLICY_MODE_SRRIP);
  tb_.write_reg(SFL_WAY_MASK_OFFSET(kThroughPartition), 0);
  tb_.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  tb_.step(8);

  // Resident lines for the hits, one per set
  std::vector<MeshRequest> fills;
  for (unsigned i = 0; i < 48; ++i) {
    resident_->push_back(line_in_set(pool_.take(), tb_.rng()));
    fills.push_back(make_request(tb_.rng(), kOpWriteFull, resident_->back(), 0));
  }
  return install_all(tb_, fills);
}

void Chain::run(unsigned offset) {
  std::string where = "offset " + std::to_string(offset);
  tb_.ar_log.clear();
  tb_.write_log.clear();
  tb_.keep_logs = true;

  std::vector<uint64_t> holders;
  for (unsigned i = 0; i < kHolders; ++i) {
    holders.push_back(fresh_line());
    hold(holders.back());
    tb_.send(make_request(tb_.rng(), opcode(), holders.back(), partition()));
  }
  if (!wait_until(tb_, [&] { return tb_.direct_pending() == 0 && requests() >= kHolders; }, 4000,
                  where + ": every holder on AXI")) {
    for (uint64_t line : holders) release(line);
    return;
  }

  // The waiters in consecutive cycles, then time for each to retry
  std::vector<uint64_t> waiters;
  for (unsigned i = 0; i < kWaiters; ++i) {
    waiters.push_back(fresh_line());
    hold(waiters.back());
    tb_.send(make_request(tb_.rng(), opcode(), waiters.back(), partition()));
  }
  wait_until(tb_, [&] { return tb_.direct_pending() == 0; }, 200, where + ": waiters sent");
  tb_.step(64);
  expect(requests() == kHolders, where + ": " + std::to_string(requests()) +
                                     " AXI requests of the class before any entry was freed, expected " +
                                     std::to_string(kHolders));

  // Hits in almost every cycle, and a few younger requests of the class
  auto resident = resident_;
  Agent hits;
  hits.name = "hits";
  hits.rate = 0.95;
  hits.max_outstanding = 24;
  hits.generate = [resident](Rng& rng, MeshRequest& request) {
    static const uint8_t opcodes[] = {kOpRead, kOpRead, kOpWritePartial, kOpStash};
    request = make_request(rng, opcodes[rng.below(4)], (*resident)[rng.below(resident->size())], 0);
  };
  tb_.add_agent(hits);
  auto young_lines = std::make_shared<std::vector<uint64_t>>();
  for (unsigned i = 0; i < 12; ++i) {
    young_lines->push_back(fresh_line());
    hold(young_lines->back());
  }
  auto young_next = std::make_shared<size_t>(0);
  Agent young;
  young.name = "young";
  young.rate = 0.04;
  young.limit = young_lines->size();
  young.max_outstanding = 6;
  uint8_t young_opcode = opcode();
  uint8_t young_partition = partition();
  young.generate = [young_lines, young_next, young_opcode, young_partition](Rng& rng, MeshRequest& request) {
    request = make_request(rng, young_opcode, (*young_lines)[(*young_next)++], young_partition);
  };
  tb_.add_agent(young);
  tb_.step(16);

  for (unsigned i = 0; i < kWaiters && tb_.ok(); ++i) {
    std::string point = where + ", release " + std::to_string(i + 1);
    size_t before = requests();
    if (!expect(before == kHolders + i, point + ": " + std::to_string(before) +
                                            " AXI requests of the class before the release, expected " +
                                            std::to_string(kHolders + i))) {
      break;
    }
    uint64_t released = tb_.cycle();
    release(holders[i]);
    bool seen = wait_until(tb_, [&] { return requests() > before; }, kNextBound, point + ": next AXI request");
    if (!seen) break;
    uint64_t line = request_line(before);
    ++judged_;
    max_wait_ = std::max(max_wait_, tb_.cycle() - released);
    std::string name = "a younger request";
    for (unsigned k = 0; k < kWaiters; ++k) {
      if (waiters[k] == line) name = "W" + std::to_string(k + 1);
    }
    expect(line == waiters[i], point + ": the freed entry went to " + name + " (line " + hex64(line) +
                                   "), expected W" + std::to_string(i + 1));

    // The next holder goes d cycles after this AXI request
    uint64_t window_start = tb_.cycle();
    uint64_t accepted_before = tb_.accepted();
    tb_.step(offset);
    accepted_near_ += tb_.accepted() - accepted_before;
    cycles_near_ += tb_.cycle() - window_start;
  }

  // Everything let go, and the chain drains
  for (uint64_t line : holders) release(line);
  for (uint64_t line : waiters) release(line);
  for (uint64_t line : *young_lines) release(line);
  young_ += tb_.agent(1).issued;
  stop_agents(tb_);
  tb_.clear_agents();
  tb_.keep_logs = false;
}

void Chain::report() {
  std::printf("%u releases judged, the next AXI request at most %llu cycles after the release, "
              "%llu acceptances in %llu cycles before the releases, %llu younger requests, %llu checks\n",
              judged_, (unsigned long long)max_wait_, (unsigned long long)accepted_near_,
              (unsigned long long)cycles_near_, (unsigned long long)young_, (unsigned long long)checks_);
  expect(judged_ == kWaiters * kChainOffsets,
         std::to_string(judged_) + " releases judged, expected " + std::to_string(kWaiters * kChainOffsets));
  // The releases must land beside acceptances, or the point of the case is lost
  expect(cycles_near_ == 0 || accepted_near_ * 4 >= cycles_near_,
         "only " + std::to_string(accepted_near_) + " acceptances in the " + std::to_string(cycles_near_) +
             " cycles before the releases");
}

bool chain_case(const CaseArgs& args, Resource resource) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  tb.timing() = fixed_memory();
  tb.set_max_request_age(12000);
  Chain chain(tb, resource);
  if (chain.setup()) {
    for (unsigned offset = 0; offset < kChainOffsets && tb.ok(); ++offset) chain.run(offset);
    chain.report();
  }
  return tb.finish();
}

bool retime_chain_mshr(const CaseArgs& args) { return chain_case(args, Resource::kFetch); }
bool retime_chain_tracker(const CaseArgs& args) { return chain_case(args, Resource::kTracker); }

// LINE CHURN AT ACCEPTANCE
// Requests to twelve hot lines arrive in almost every cycle and retry for
// every cause at once. Four hot lines are cached. The other eight are used by
// partition 5 alone, whose way mask is 0, so its reads bypass and its writes
// go through, and each request of such a line waits for the bypass read or
// the tracker entry of the one before. Background misses keep the MSHRs and
// write-back entries short, response credits are withheld in spells so
// hit-response slots run out and the table fills, and write-data flits are
// delayed so that writes pair in their acceptance cycle or later. The data
// checker holds every read to the writes accepted before it, so an entry that
// takes its same-line order one cycle off shows as a stale or early value.
bool retime_accept_churn(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  tb.timing().latency_min = 200;
  tb.timing().latency_max = 400;
  tb.timing().aw_ready = 0.5;
  tb.timing().w_ready = 0.4;
  tb.set_max_request_age(20000);
  tb.set_watchdog(20000);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  tb.write_reg(SFL_WAY_MASK_OFFSET(kThroughPartition), 0);
  tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  tb.step(8);

  // Hot lines in two sets, and background lines crowded into 16 sets
  SetPool pool(rng, backdoor::sets());
  auto cached = std::make_shared<std::vector<uint64_t>>();
  auto through = std::make_shared<std::vector<uint64_t>>();
  unsigned cached_set = pool.take();
  unsigned through_set = pool.take();
  for (unsigned i = 0; i < 4; ++i) cached->push_back(line_in_set(cached_set, rng));
  for (unsigned i = 0; i < 8; ++i) through->push_back(line_in_set(through_set, rng));
  auto background = std::make_shared<std::vector<uint64_t>>();
  for (unsigned s = 0; s < 16; ++s) {
    unsigned set = pool.take();
    for (unsigned i = 0; i < 40; ++i) background->push_back(line_in_set(set, rng));
  }
  for (unsigned i = 0; i < 1500; ++i) background->push_back(line_in_set(pool.take(), rng));

  // Requests of the through lines wait for each other, so few are let in at
  // once to keep the table turning over
  static const uint8_t kHotOpcodes[] = {kOpRead,         kOpRead,         kOpRead, kOpWriteFull,
                                        kOpWritePartial, kOpWritePartial, kOpStash};
  for (unsigned a = 0; a < 2; ++a) {
    Agent agent;
    agent.name = "cached" + std::to_string(a);
    agent.rate = 0.9;
    agent.limit = 3000;
    agent.generate = [cached](Rng& rng, MeshRequest& request) {
      request = make_request(rng, kHotOpcodes[rng.below(7)], (*cached)[rng.below(cached->size())], 0);
    };
    tb.add_agent(agent);
  }
  Agent passing;
  passing.name = "through";
  passing.rate = 1.0;
  passing.limit = 500;
  passing.max_outstanding = 8;
  passing.generate = [through](Rng& rng, MeshRequest& request) {
    request = make_request(rng, kHotOpcodes[rng.below(7)], (*through)[rng.below(through->size())],
                           kThroughPartition);
  };
  tb.add_agent(passing);
  Agent misses;
  misses.name = "misses";
  misses.rate = 1.0;
  misses.limit = 5000;
  misses.max_outstanding = 96;
  misses.generate = [background](Rng& rng, MeshRequest& request) {
    static const uint8_t opcodes[] = {kOpRead, kOpRead, kOpRead, kOpWriteFull, kOpWritePartial};
    uint8_t opcode = opcodes[rng.below(5)];
    uint8_t partition = opcode == kOpWriteFull && rng.below(3) == 0 ? kThroughPartition : uint8_t(2);
    request = make_request(rng, opcode, (*background)[rng.below(background->size())], partition);
  };
  tb.add_agent(misses);

  uint64_t start = tb.cycle();
  unsigned spells = 0;
  while (!tb.agents_done() && tb.ok()) {
    if (tb.cycle() - start > 300000) {
      tb.fail("traffic not done after 300000 cycles");
      break;
    }
    // Spells of withheld credits and delayed flits
    bool tight = spells % 2 == 1;
    tb.set_rsp_withhold(tight ? 0.9 : 0.05);
    tb.set_wdata_delay(spells % 3 == 2 ? 0.6 : 0.1);
    tb.step(tight ? 60 + unsigned(rng.below(200)) : 100 + unsigned(rng.below(300)));
    ++spells;
  }
  tb.set_rsp_withhold(0.0);
  tb.set_wdata_delay(0.0);
  tb.wait_idle(200000);

  uint64_t cycles = tb.cycle() - start;
  std::printf("%llu requests accepted in %llu cycles over %u spells, no request credit in %llu cycles, "
              "no write-data credit in %llu, %llu AXI reads and %llu AXI writes, %llu reads and %llu "
              "completions checked\n",
              (unsigned long long)tb.accepted(), (unsigned long long)cycles, spells,
              (unsigned long long)tb.credit_starved_cycles(), (unsigned long long)tb.wdata_starved_cycles(),
              (unsigned long long)tb.ar_count(), (unsigned long long)tb.aw_count(),
              (unsigned long long)tb.checker().reads_checked(),
              (unsigned long long)tb.checker().completions_checked());
  // The table must have filled and drained, and the tracker been busy with hot lines
  if (tb.credit_starved_cycles() * 10 < cycles) {
    tb.fail("the request table ran out of credits in only " + std::to_string(tb.credit_starved_cycles()) +
            " of " + std::to_string(cycles) + " cycles");
  }
  if (tb.checker().reads_checked() < 2000) {
    tb.fail("only " + std::to_string(tb.checker().reads_checked()) + " reads checked");
  }
  return tb.finish();
}

// COMMIT AND VICTIM
// Partition 1 misses into 192 sets full of dirty lines of partition 0, each
// to a line never used before, so every line of partition 1 in the cache was
// placed by one known request. Its way mask changes at every commit, 40 to
// 160 cycles apart, beside misses of partition 2 at its maximum quota,
// misses of partition 4 against lines of partition 3 at its minimum, and a
// way flush-and-disable. Memory is slow and its W channel narrow, so misses
// retry for MSHRs and write-back entries, and the policy and bypass enable
// change with the masks.
//
// - A placed line lies in the union of the masks from the configuration the
//   request was accepted under (the previous one while COMMIT_PENDING may
//   read 1) to the latest committed before its response.
// - From the WAY_DISABLE write until the WAY_ENABLE write, no request
//   accepted after the disable write places a line in that way, and once the
//   disable is done the way holds no valid line in any set.
// - Within one configuration, OCCUPANCY of partition 2 never grows once read
//   at or above its maximum, and that of partition 3 never falls once read at
//   or below its minimum while no walk runs.
struct Epoch {
  uint64_t written = 0;  // access cycle of the COMMIT write
  uint64_t done = 0;     // access cycle of the STATUS read with COMMIT_PENDING clear
  uint16_t mask = 0xffff;
  uint16_t maximum = 0xffff;
  uint16_t minimum = 0;
};

struct Placed {
  uint64_t line = 0;
  uint8_t partition = 0;
};

class CommitBench {
 public:
  explicit CommitBench(TopTb& tb) : tb_(tb), pool_(tb.rng(), backdoor::sets()) {}

  bool run();

 private:
  bool expect(bool good, const std::string& text) {
    ++checks_;
    if (!good) tb_.fail(text);
    return good;
  }
  void step(unsigned cycles = 1) {
    for (unsigned i = 0; i < cycles; ++i) {
      tb_.step();
      observe();
    }
  }
  uint32_t read(uint32_t addr) {
    uint32_t value = tb_.read_reg(addr);
    observe();
    return value;
  }
  void write(uint32_t addr, uint32_t data) {
    tb_.write_reg(addr, data);
    observe();
  }
  void observe();
  void judge(const MeshResponse& response);
  void commit();
  void sample_quotas();
  void scan_disabled(const std::string& where);
  uint16_t allowed(uint64_t accept_cycle, uint64_t response_cycle) const;

  TopTb& tb_;
  SetPool pool_;
  std::vector<Epoch> epochs_;
  std::shared_ptr<std::map<uint64_t, Placed>> placed_ = std::make_shared<std::map<uint64_t, Placed>>();
  size_t responses_seen_ = 0;
  int disabling_way_ = -1;
  uint64_t disable_written_ = 0;
  uint64_t enable_written_ = 0;
  bool walk_running_ = false;
  bool way_disabled_ = false;
  uint64_t checks_ = 0;
  uint64_t judged_ = 0;
  uint64_t unjudged_ = 0;
  uint64_t outside_ = 0;  // judged lines outside the mask of their acceptance epoch alone
  uint64_t disable_judged_ = 0;
  uint64_t scans_ = 0;
  uint64_t max_held_ = 0;
  uint64_t min_held_ = 0;
  bool have_sample_ = false;
  uint64_t sample_cycle_ = 0;
  uint32_t sample_max_ = 0;
  uint32_t sample_min_ = 0;
};

uint16_t CommitBench::allowed(uint64_t accept_cycle, uint64_t response_cycle) const {
  size_t first = 0;
  for (size_t k = 0; k < epochs_.size(); ++k) {
    if (epochs_[k].done < accept_cycle) first = k;
  }
  uint16_t mask = 0;
  for (size_t k = first; k < epochs_.size(); ++k) {
    if (k == first || epochs_[k].written < response_cycle) mask |= epochs_[k].mask;
  }
  return mask;
}

void CommitBench::judge(const MeshResponse& response) {
  auto found = placed_->find(response.accept_cycle);
  if (found == placed_->end()) return;
  Placed placed = found->second;
  placed_->erase(found);
  int way = find_way(placed.line);
  std::string where = "line " + hex64(placed.line) + " of partition 1 accepted in cycle " +
                      std::to_string(response.accept_cycle);
  if (way < 0) {
    ++unjudged_;  // bypassed, or already evicted by a later miss of its set
    return;
  }
  TagView view;
  backdoor::read_tag(RefModel(backdoor::set_bits()).set_index(placed.line), unsigned(way), &view);
  expect(view.partition == placed.partition, where + " found in way " + std::to_string(way) + " owned by partition " +
                                                 std::to_string(view.partition));
  uint16_t mask = allowed(response.accept_cycle, response.cycle);
  if (mask != 0xffff) {
    ++judged_;
    expect((mask >> way) & 1, where + " and answered in cycle " + std::to_string(response.cycle) +
                                  " was placed in way " + std::to_string(way) + ", outside the masks " +
                                  hex64(mask) + " it may have seen");
    uint16_t first = allowed(response.accept_cycle, response.accept_cycle);
    if (!((first >> way) & 1)) ++outside_;
  }
  if (disabling_way_ >= 0 && response.accept_cycle > disable_written_ &&
      (enable_written_ == 0 || response.cycle < enable_written_)) {
    ++disable_judged_;
    expect(way != disabling_way_, where + " was placed in way " + std::to_string(way) +
                                      ", which a WAY_DISABLE written in cycle " + std::to_string(disable_written_) +
                                      " excludes");
  }
}

void CommitBench::observe() {
  for (; responses_seen_ < tb_.rsp_log.size(); ++responses_seen_) judge(tb_.rsp_log[responses_seen_]);
  if (responses_seen_ > 4096) {
    tb_.rsp_log.clear();
    responses_seen_ = 0;
  }
  if (tb_.ar_log.size() > 4096) tb_.ar_log.clear();
  if (tb_.write_log.size() > 4096) tb_.write_log.clear();
}

void CommitBench::scan_disabled(const std::string& where) {
  ++scans_;
  for (unsigned set = 0; set < backdoor::sets(); ++set) {
    TagView view;
    if (backdoor::read_tag(set, unsigned(disabling_way_), &view) && view.valid) {
      expect(false, where + ": set " + std::to_string(set) + " holds line " + hex64(view.line_addr) +
                        " in disabled way " + std::to_string(disabling_way_));
      return;
    }
  }
  ++checks_;
}

void CommitBench::commit() {
  Rng& rng = tb_.rng();
  Epoch epoch;
  // Three to eight ways, so the union of two masks is seldom every way
  unsigned bits = 3 + unsigned(rng.below(6));
  while (__builtin_popcount(epoch.mask) != int(bits)) {
    epoch.mask = 0;
    for (unsigned b = 0; b < bits; ++b) epoch.mask |= uint16_t(1u << rng.below(kWays));
  }
  uint32_t occupancy2 = read(SFL_OCCUPANCY_OFFSET(2));
  uint32_t occupancy3 = read(SFL_OCCUPANCY_OFFSET(3));
  const int max_step[] = {-2, -1, 0, 0, 1, 3};
  const int min_step[] = {-1, 0, 0, 1, 2};
  epoch.maximum = uint16_t(std::max(0, int(occupancy2) + max_step[rng.below(6)]));
  epoch.minimum = uint16_t(std::max(0, int(occupancy3) + min_step[rng.below(5)]));
  if (rng.below(8) == 0) epoch.maximum = 0xffff;
  write(SFL_WAY_MASK_OFFSET(1), epoch.mask);
  write(SFL_QUOTA_OFFSET(2), uint32_t(epoch.maximum) << 16);
  write(SFL_QUOTA_OFFSET(3), epoch.minimum | (0xffffu << 16));
  const uint32_t modes[] = {SFL_POLICY_MODE_SRRIP, SFL_POLICY_MODE_LEARNED, SFL_POLICY_MODE_DUELING};
  write(SFL_POLICY_OFFSET, modes[rng.below(3)] | (rng.below(2) ? SFL_POLICY_BYPASS_ENABLE : 0));
  write(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  epoch.written = tb_.apb_access_cycle();
  epoch.done = epoch.written;
  epochs_.push_back(epoch);
  for (unsigned i = 0; i < 4 && tb_.ok(); ++i) {
    if (!(read(SFL_STATUS_OFFSET) & SFL_STATUS_COMMIT_PENDING)) {
      epochs_.back().done = tb_.apb_access_cycle();
      break;
    }
    expect(tb_.apb_access_cycle() - epoch.written <= 8, "COMMIT_PENDING still set " +
                                                           std::to_string(tb_.apb_access_cycle() - epoch.written) +
                                                           " cycles after the commit write");
  }
  have_sample_ = false;
}

void CommitBench::sample_quotas() {
  uint32_t occupancy2 = read(SFL_OCCUPANCY_OFFSET(2));
  uint64_t cycle2 = tb_.apb_access_cycle();
  uint32_t occupancy3 = read(SFL_OCCUPANCY_OFFSET(3));
  const Epoch& epoch = epochs_.back();
  // Allocation never takes partition 2 past its maximum or partition 3 below
  // its minimum, nor further past either than it already was
  if (have_sample_ && sample_cycle_ > epoch.done) {
    if (epoch.maximum != 0xffff) {
      uint32_t bound = std::max<uint32_t>(sample_max_, epoch.maximum);
      max_held_ += sample_max_ + 1 >= epoch.maximum;
      expect(occupancy2 <= bound, "OCCUPANCY[2] went from " + std::to_string(sample_max_) + " to " +
                                      std::to_string(occupancy2) + " in cycle " + std::to_string(cycle2) +
                                      " with QUOTA.MAX " + std::to_string(epoch.maximum));
    }
    if (!walk_running_) {
      uint32_t bound = std::min<uint32_t>(sample_min_, epoch.minimum);
      min_held_ += sample_min_ <= uint32_t(epoch.minimum) + 1;
      expect(occupancy3 >= bound, "OCCUPANCY[3] went from " + std::to_string(sample_min_) + " to " +
                                      std::to_string(occupancy3) + " in cycle " + std::to_string(cycle2) +
                                      " with QUOTA.MIN " + std::to_string(epoch.minimum));
    }
  }
  have_sample_ = !walk_running_;
  sample_cycle_ = cycle2;
  sample_max_ = occupancy2;
  sample_min_ = occupancy3;
}

bool CommitBench::run() {
  if (!tb_.wait_init()) return false;
  Rng& rng = tb_.rng();
  tb_.write_reg(SFL_POLICY_OFFSET, SFL_POLICY_MODE_SRRIP);
  tb_.write_reg(SFL_WAY_MASK_OFFSET(2), 0x00ff);
  tb_.write_reg(SFL_WAY_MASK_OFFSET(4), 0x0fff);
  tb_.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  tb_.step(8);

  // Full sets of dirty lines for partition 1, half-full ones for partition
  // 2, and full sets of partition 3 that partition 4 misses into
  std::vector<unsigned> sets1, sets2, sets3;
  for (unsigned i = 0; i < 192; ++i) sets1.push_back(pool_.take());
  for (unsigned i = 0; i < 96; ++i) sets2.push_back(pool_.take());
  for (unsigned i = 0; i < 48; ++i) sets3.push_back(pool_.take());
  std::vector<MeshRequest> fills;
  for (unsigned set : sets1) {
    for (unsigned w = 0; w < kWays; ++w) fills.push_back(make_request(rng, kOpWriteFull, line_in_set(set, rng), 0));
  }
  for (unsigned set : sets2) {
    for (unsigned w = 0; w < 6; ++w) fills.push_back(make_request(rng, kOpWriteFull, line_in_set(set, rng), 2));
  }
  for (unsigned set : sets3) {
    for (unsigned w = 0; w < kWays; ++w) fills.push_back(make_request(rng, kOpWriteFull, line_in_set(set, rng), 3));
  }
  if (!install_all(tb_, fills)) return false;
  std::printf("preloaded %zu lines\n", fills.size());

  tb_.timing().latency_min = 100;
  tb_.timing().latency_max = 300;
  tb_.timing().w_ready = 0.3;
  tb_.timing().aw_ready = 0.6;
  tb_.rsp_log.clear();
  tb_.keep_logs = true;
  epochs_.push_back(Epoch{});
  epochs_.back().mask = 0xffff;
  commit();

  // Partition 1 misses of new lines, logged by their acceptance cycle
  auto placed = placed_;
  auto sets1_shared = std::make_shared<std::vector<unsigned>>(sets1);
  TopTb* tb = &tb_;
  Agent first;
  first.name = "partition1";
  first.rate = 0.45;
  first.limit = 7000;
  first.generate = [placed, sets1_shared, tb](Rng& rng, MeshRequest& request) {
    static const uint8_t opcodes[] = {kOpRead, kOpRead, kOpWriteFull, kOpWritePartial, kOpStash};
    uint64_t line = line_in_set((*sets1_shared)[rng.below(sets1_shared->size())], rng);
    request = make_request(rng, opcodes[rng.below(5)], line, 1);
    (*placed)[tb->cycle()] = Placed{line, 1};
  };
  tb_.add_agent(first);
  auto sets2_shared = std::make_shared<std::vector<unsigned>>(sets2);
  Agent second;
  second.name = "partition2";
  second.rate = 0.25;
  second.limit = 4000;
  second.generate = [sets2_shared](Rng& rng, MeshRequest& request) {
    static const uint8_t opcodes[] = {kOpRead, kOpWriteFull, kOpWritePartial};
    uint64_t line = line_in_set((*sets2_shared)[rng.below(sets2_shared->size())], rng);
    request = make_request(rng, opcodes[rng.below(3)], line, 2);
  };
  tb_.add_agent(second);
  auto sets3_shared = std::make_shared<std::vector<unsigned>>(sets3);
  Agent fourth;
  fourth.name = "partition4";
  fourth.rate = 0.2;
  fourth.limit = 3000;
  fourth.generate = [sets3_shared](Rng& rng, MeshRequest& request) {
    static const uint8_t opcodes[] = {kOpRead, kOpWriteFull, kOpWritePartial};
    uint64_t line = line_in_set((*sets3_shared)[rng.below(sets3_shared->size())], rng);
    request = make_request(rng, opcodes[rng.below(3)], line, 4);
  };
  tb_.add_agent(fourth);

  // Commits under traffic, with a way flush-and-disable and enable among them
  unsigned commits = 0;
  uint64_t start = tb_.cycle();
  uint64_t disable_done = 0;
  while (!tb_.agents_done() && tb_.ok()) {
    if (tb_.cycle() - start > 200000) {
      tb_.fail("traffic not done after 200000 cycles");
      break;
    }
    step(40 + unsigned(rng.below(120)));
    sample_quotas();
    commit();
    ++commits;
    step(10 + unsigned(rng.below(30)));
    sample_quotas();

    if (commits == 20 && disabling_way_ < 0) {
      disabling_way_ = int(rng.below(kWays));
      write(SFL_MAINT_STATUS_OFFSET, 0x3f);
      write(SFL_MAINT_ARG_OFFSET, unsigned(disabling_way_) << SFL_MAINT_ARG_WAY_SHIFT);
      write(SFL_MAINT_CMD_OFFSET, SFL_MAINT_WAY_DISABLE);
      disable_written_ = tb_.apb_access_cycle();
      walk_running_ = true;
      have_sample_ = false;
    }
    if (disabling_way_ >= 0 && walk_running_) {
      uint32_t status = read(SFL_MAINT_STATUS_OFFSET);
      if (status & SFL_MAINT_STATUS_CACHE_DONE) {
        walk_running_ = false;
        way_disabled_ = true;
        disable_done = tb_.cycle();
        uint32_t way_status = read(SFL_WAY_STATUS_OFFSET);
        expect(status == SFL_MAINT_STATUS_CACHE_DONE, "MAINT_STATUS " + hex64(status) + " after WAY_DISABLE");
        expect(((way_status & SFL_WAY_STATUS_DISABLED_MASK) >> disabling_way_) & 1,
               "WAY_STATUS " + hex64(way_status) + " after WAY_DISABLE of way " + std::to_string(disabling_way_));
        scan_disabled("WAY_DISABLE done");
      }
    } else if (way_disabled_) {
      scan_disabled("way disabled");
      if (tb_.cycle() - disable_done > 6000 && enable_written_ == 0) {
        write(SFL_MAINT_STATUS_OFFSET, 0x3f);
        write(SFL_MAINT_CMD_OFFSET, SFL_MAINT_WAY_ENABLE);
        enable_written_ = tb_.apb_access_cycle();
        way_disabled_ = false;
        uint32_t status = 0;
        wait_until(
            tb_,
            [&] {
              status = read(SFL_MAINT_STATUS_OFFSET);
              return bool(status & (SFL_MAINT_STATUS_CACHE_DONE | SFL_MAINT_STATUS_REFUSED));
            },
            2000, "WAY_ENABLE done");
        uint32_t way_status = read(SFL_WAY_STATUS_OFFSET);
        expect(status == SFL_MAINT_STATUS_CACHE_DONE, "MAINT_STATUS " + hex64(status) + " after WAY_ENABLE");
        expect(!(((way_status & SFL_WAY_STATUS_DISABLED_MASK) >> disabling_way_) & 1),
               "WAY_STATUS " + hex64(way_status) + " after WAY_ENABLE of way " + std::to_string(disabling_way_));
      }
    }
  }
  stop_agents(tb_);
  for (size_t i = 0; i < 4; ++i) step();
  observe();
  tb_.keep_logs = false;

  std::printf("%u commits, %llu placements judged against the masks (%llu outside the mask at acceptance), "
              "%llu not found, %llu against the disabled way, %llu scans of the disabled way, quota holds "
              "judged %llu (maximum) and %llu (minimum), %llu checks\n",
              commits, (unsigned long long)judged_, (unsigned long long)outside_, (unsigned long long)unjudged_,
              (unsigned long long)disable_judged_, (unsigned long long)scans_, (unsigned long long)max_held_,
              (unsigned long long)min_held_, (unsigned long long)checks_);
  expect(disabling_way_ >= 0 && disable_done != 0 && enable_written_ != 0,
         "the way disable and enable did not both run");
  expect(judged_ >= 1000, "only " + std::to_string(judged_) + " placements judged against the masks");
  expect(disable_judged_ >= 200, "only " + std::to_string(disable_judged_) + " placements judged against the disable");
  expect(max_held_ >= 20 && min_held_ >= 20, "quota holds judged " + std::to_string(max_held_) + " and " +
                                                 std::to_string(min_held_) + " times");
  return tb_.ok();
}

bool retime_commit_victims(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  tb.set_max_request_age(20000);
  CommitBench bench(tb);
  bench.run();
  return tb.finish();
}

// ONE WAY BANK
// 96 lines in way 3 and 32 in way 4 of the same sets, placed through the
// way masks of partitions 1 and 2, take hits at full rate, so the P7 write of
// nearly every write meets the P4 read of a later hit in its bank and is held,
// and held writes meet P7 writes in turn. A third of the writes is followed
// at once by a read of its own line, which the set interlock puts at the
// earliest cycle behind the write or the held write, and in one spell in four
// every hit is a write. Misses of partition 1
// into other sets fill way 3 beside the hits, with partial writes joined to
// the fetches, so the fill port and the write-data buffer port wait and
// stall the pipeline in the same cycles. Response credits and write-data
// flits come in spells. Every read is held to the writes accepted before it,
// the resident lines are then compared with the reference model taken in
// acceptance order (exact, since every request to them is a hit), and
// single misses into their sets follow, each against the model.
bool retime_bank_same_way(const CaseArgs& args) {
  constexpr unsigned kWay = 3;
  constexpr unsigned kControlWay = 4;
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  tb.timing().latency_min = 20;
  tb.timing().latency_max = 120;
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  RefModel model(backdoor::set_bits());
  ExactRunner runner(tb, model);
  model.shadow().policy_mode = kModeForceSrrip;
  model.shadow().way_mask[1] = uint16_t(1u << kWay);
  model.shadow().way_mask[2] = uint16_t(1u << kControlWay);
  runner.commit();

  SetPool pool(rng, backdoor::sets());
  auto lines = std::make_shared<std::vector<MeshRequest>>();  // line and owner of each resident line
  std::vector<unsigned> sets;
  std::vector<MeshRequest> fills;
  for (unsigned i = 0; i < 96; ++i) {
    sets.push_back(pool.take());
    fills.push_back(make_request(rng, kOpWriteFull, line_in_set(sets.back(), rng), 1));
    if (i % 3 == 0) fills.push_back(make_request(rng, kOpWriteFull, line_in_set(sets.back(), rng), 2));
  }
  for (const MeshRequest& fill : fills) {
    Outcome outcome = model.access(to_request(fill));
    unsigned want = fill.partition == 1 ? kWay : kControlWay;
    if (!outcome.allocated || outcome.victim_way != int(want)) {
      tb.fail("model does not place line " + hex64(fill.line_addr) + " in way " + std::to_string(want));
    }
    lines->push_back(fill);
  }
  if (!install_all(tb, fills)) return tb.finish();

  // Hits, logged in acceptance order
  auto log = std::make_shared<std::vector<MeshRequest>>();
  auto follow = std::make_shared<std::vector<MeshRequest>>();
  auto writes_only = std::make_shared<bool>(false);
  Agent hits;
  hits.name = "hits";
  hits.rate = 1.0;
  hits.limit = 24000;
  hits.max_outstanding = 256;
  hits.generate = [lines, log, follow, writes_only](Rng& rng, MeshRequest& request) {
    if (!follow->empty()) {
      request = follow->back();
      follow->pop_back();
    } else {
      const MeshRequest& line = (*lines)[rng.below(lines->size())];
      static const uint8_t opcodes[] = {kOpRead, kOpRead, kOpRead, kOpWritePartial, kOpWritePartial, kOpWriteFull};
      uint8_t opcode = *writes_only ? kOpWritePartial : opcodes[rng.below(6)];
      request = make_request(rng, opcode, line.line_addr, line.partition);
      if (request.opcode != kOpRead && !*writes_only && rng.below(3) == 0) {
        follow->push_back(make_request(rng, kOpRead, line.line_addr, line.partition));
      }
    }
    log->push_back(request);
  };
  tb.add_agent(hits);

  // Fetches into way 3 of other sets, three requests to each line
  auto fresh = std::make_shared<std::vector<uint64_t>>();
  while (pool.left() > 0) fresh->push_back(line_in_set(pool.take(), rng));
  auto next = std::make_shared<size_t>(0);
  Agent misses;
  misses.name = "misses";
  misses.rate = 0.12;
  misses.limit = 4500;
  misses.generate = [fresh, next](Rng& rng, MeshRequest& request) {
    size_t n = (*next)++;
    uint64_t line = (*fresh)[(n / 3) % fresh->size()];
    uint8_t opcode = n % 3 == 0 ? (rng.below(2) ? kOpRead : kOpWritePartial) : kOpWritePartial;
    request = make_request(rng, opcode, line, 1);
  };
  tb.add_agent(misses);

  uint64_t start = tb.cycle();
  unsigned spells = 0;
  while (!tb.agents_done() && tb.ok()) {
    if (tb.cycle() - start > 200000) {
      tb.fail("traffic not done after 200000 cycles");
      break;
    }
    // Spells of withheld credits, of delayed flits and of write hits alone,
    // which keep the write-data buffer port from the fills
    tb.set_rsp_withhold(spells % 2 ? 0.6 : 0.0);
    tb.set_wdata_delay(spells % 3 == 1 ? 0.5 : 0.0);
    *writes_only = spells % 4 == 2;
    tb.step(200 + unsigned(rng.below(400)));
    ++spells;
  }
  tb.set_rsp_withhold(0.0);
  tb.set_wdata_delay(0.0);
  tb.wait_idle(200000);
  uint64_t cycles = tb.cycle() - start;
  tb.clear_agents();

  // The hits against the model, and every resident way through the backdoor
  uint64_t compared = 0;
  for (const MeshRequest& request : *log) {
    Outcome outcome = model.access(to_request(request));
    if (!outcome.hit) {
      tb.fail("model misses on resident line " + hex64(request.line_addr));
      break;
    }
  }
  for (const MeshRequest& line : *lines) {
    unsigned set = model.set_index(line.line_addr);
    int way = model.find_way(line.line_addr);
    TagView tag;
    DataView data;
    if (way < 0 || !backdoor::read_tag(set, unsigned(way), &tag) || !backdoor::read_data(set, unsigned(way), &data)) {
      tb.fail("resident line " + hex64(line.line_addr) + " not readable in the model's way");
      continue;
    }
    const LineState& state = model.line(set, unsigned(way));
    ++compared;
    if (!tag.valid || tag.line_addr != line.line_addr || tag.dirty != state.dirty ||
        tag.partition != state.partition) {
      tb.fail("line " + hex64(line.line_addr) + " in set " + std::to_string(set) + " way " + std::to_string(way) +
              ": tag valid " + std::to_string(tag.valid) + " dirty " + std::to_string(tag.dirty) + " partition " +
              std::to_string(tag.partition) + ", model dirty " + std::to_string(state.dirty) + " partition " +
              std::to_string(state.partition));
    }
    if (data.data != model.data(set, unsigned(way)) || data.ce_granules || data.ue_granules) {
      tb.fail("line " + hex64(line.line_addr) + " stored data\n  expected " + hex_line(model.data(set, unsigned(way))) +
              "\n  observed " + hex_line(data.data));
    }
  }

  // Single misses into the resident sets, each evicting its dirty way-3 line
  unsigned exact = 0;
  for (unsigned i = 0; i < 48 && tb.ok(); ++i) {
    unsigned set = sets[rng.below(sets.size())];
    static const uint8_t opcodes[] = {kOpRead, kOpWriteFull, kOpWritePartial};
    MeshRequest miss = make_request(rng, opcodes[i % 3], line_in_set(set, rng), 1);
    exact += runner.access(to_request(miss));
  }

  std::printf("%zu hits in %llu cycles over %u spells (%.3f accepted per cycle), %llu fetches, no request "
              "credit in %llu cycles, no write-data credit in %llu, %llu reads checked, %llu resident lines "
              "matched the model, %u of 48 single misses matched\n",
              log->size(), (unsigned long long)cycles, spells, double(tb.accepted()) / double(cycles),
              (unsigned long long)tb.ar_count(), (unsigned long long)tb.credit_starved_cycles(),
              (unsigned long long)tb.wdata_starved_cycles(), (unsigned long long)tb.checker().reads_checked(),
              (unsigned long long)compared, exact);
  if (exact != 48) tb.fail(std::to_string(48 - exact) + " single misses differ from the model");
  if (compared != lines->size()) tb.fail("only " + std::to_string(compared) + " resident lines compared");
  return tb.finish();
}

const CaseEntry kCases[] = {
    {"retime_chain_mshr", 0x7e71e001, retime_chain_mshr},
    {"retime_chain_tracker", 0x7e71e002, retime_chain_tracker},
    {"retime_accept_churn", 0x7e71e003, retime_accept_churn},
    {"retime_commit_victims", 0x7e71e004, retime_commit_victims},
    {"retime_bank_same_way", 0x7e71e005, retime_bank_same_way},
};

const int kRegistered = register_cases(kCases, sizeof(kCases) / sizeof(kCases[0]));

}  // namespace
}  // namespace sfl
