#include <algorithm>
#include <array>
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

// GEOMETRY
unsigned set_bits() { return backdoor::set_bits(); }
unsigned set_count() { return 1u << set_bits(); }

uint64_t line_in_set(unsigned set, uint64_t tag) {
  unsigned bits = set_bits();
  return (tag << bits) | ((set ^ tag) & ((1u << bits) - 1));
}

uint64_t fresh_line_in_set(Rng& rng, std::set<uint64_t>& used, unsigned set) {
  for (;;) {
    uint64_t line = line_in_set(set, rng.below(1ull << (kLineAddrBits - set_bits())));
    if (used.insert(line).second) return line;
  }
}

// REQUESTS
MeshRequest mesh_request(Rng& rng, uint8_t opcode, uint64_t line, uint8_t partition) {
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

// Reads, writes and stashes of one partition over a pool the case may change
Agent pool_requester(uint8_t partition, std::shared_ptr<std::vector<uint64_t>> pool, uint64_t limit,
                     double rate) {
  Agent agent;
  agent.name = "requester" + std::to_string(partition);
  agent.rate = rate;
  agent.limit = limit;
  agent.max_outstanding = 32;
  agent.generate = [pool, partition](Rng& rng, MeshRequest& request) {
    uint64_t line = (*pool)[rng.below(pool->size())];
    double roll = rng.unit();
    uint8_t opcode = roll < 0.5 ? kOpRead : roll < 0.7 ? kOpWriteFull : roll < 0.9 ? kOpWritePartial : kOpStash;
    request = mesh_request(rng, opcode, line, partition);
  };
  return agent;
}

bool check_reg(TopTb& tb, const std::string& name, uint32_t addr, uint32_t expected) {
  bool slverr = false;
  uint32_t value = tb.read_reg(addr, &slverr);
  if (slverr || value != expected) {
    tb.fail(name + " (" + hex64(addr) + ") reads " + hex64(value) + (slverr ? " with PSLVERR" : "") +
            ", expected " + hex64(expected));
    return false;
  }
  return true;
}

// WAY WATCH
// Every way of a few sets read through the backdoor after each clock step. A
// line is installed when a way turns valid with a line it did not hold at the
// previous scan. The install happened after cycle `after` and by cycle `by`.
struct Install {
  unsigned set = 0;
  unsigned way = 0;
  unsigned partition = 0;
  uint64_t line_addr = 0;
  uint64_t after = 0;
  uint64_t by = 0;
};

class WayWatch {
 public:
  WayWatch(TopTb& tb, std::vector<unsigned> sets) : tb_(tb), sets_(std::move(sets)), held_(sets_.size()) {}

  void on_install(std::function<void(const Install&)> report) { report_ = std::move(report); }

  // Takes the present contents as known, reporting nothing
  void baseline() {
    for (size_t i = 0; i < sets_.size(); ++i) {
      for (unsigned way = 0; way < kWays; ++way) read(sets_[i], way, &held_[i][way]);
    }
    scanned_ = tb_.cycle();
  }

  void scan() {
    for (size_t i = 0; i < sets_.size(); ++i) {
      for (unsigned way = 0; way < kWays; ++way) {
        TagView view;
        if (!read(sets_[i], way, &view)) return;
        TagView& held = held_[i][way];
        if (view.valid && (!held.valid || held.line_addr != view.line_addr) && report_) {
          report_(Install{sets_[i], way, view.partition, view.line_addr, scanned_, tb_.cycle()});
        }
        held = view;
      }
    }
    scanned_ = tb_.cycle();
  }

  // Scans every other cycle to save run time, so a line installed and
  // dropped again within two cycles goes unseen.
  void step(unsigned cycles = 1) {
    for (unsigned i = 0; i < cycles && tb_.ok(); ++i) {
      tb_.step();
      if (tb_.cycle() & 1) scan();
    }
  }

  uint32_t read_reg(uint32_t addr) {
    uint32_t value = tb_.read_reg(addr);
    scan();
    return value;
  }

  void write_reg(uint32_t addr, uint32_t data) {
    tb_.write_reg(addr, data);
    scan();
  }

  bool wait_idle(uint64_t limit) {
    uint64_t start = tb_.cycle();
    while (!tb_.idle() && tb_.ok()) {
      if (tb_.cycle() - start > limit) {
        tb_.fail("not idle after " + std::to_string(limit) + " cycles");
        return false;
      }
      step();
    }
    return tb_.ok();
  }

  // Writes the arguments and the command, then polls for its done bit
  bool command(uint32_t code, uint32_t arg, uint64_t limit) {
    write_reg(SFL_MAINT_STATUS_OFFSET, 0x3f);
    write_reg(SFL_MAINT_ARG_OFFSET, arg);
    write_reg(SFL_MAINT_CMD_OFFSET, code);
    uint64_t start = tb_.cycle();
    for (;;) {
      uint32_t status = read_reg(SFL_MAINT_STATUS_OFFSET);
      if (status & SFL_MAINT_STATUS_REFUSED) {
        tb_.fail("command " + hex64(code) + " refused");
        return false;
      }
      if (status & SFL_MAINT_STATUS_CACHE_DONE) return true;
      if (tb_.cycle() - start > limit || !tb_.ok()) {
        tb_.fail("command " + hex64(code) + " not done after " + std::to_string(limit) + " cycles");
        return false;
      }
      step(4);
    }
  }

 private:
  bool read(unsigned set, unsigned way, TagView* view) {
    if (backdoor::read_tag(set, way, view)) return true;
    tb_.fail("backdoor cannot read the tag of set " + std::to_string(set) + " way " + std::to_string(way));
    return false;
  }

  TopTb& tb_;
  std::vector<unsigned> sets_;
  std::vector<std::array<TagView, kWays>> held_;
  std::function<void(const Install&)> report_;
  uint64_t scanned_ = 0;
};

// CASES
// Four partitions with different way masks and no quota limit miss into full
// sets under traffic, so every new line must lie in its partition's mask. A
// WAY_DISABLE is then written with the slice idle, and from its write on no
// line may be installed in that way. Half the watched sets hold the way
// invalid, which invalid-first ranking would take at once, and the other half
// hold a dirty line there, which reads sent right after the command must hit
// until the walk writes it back.
constexpr std::array<uint16_t, 4> kMasks = {0x00ff, 0xff00, 0x3c3c, 0xffff};
constexpr unsigned kDisabledWay = 5;
constexpr unsigned kWatchedSets = 16;
constexpr unsigned kLinesPerSet = 40;
constexpr uint16_t kProbeTxnBase = 0xa00;  // outside every agent's ID space

bool way_disable_victim_rules(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  const unsigned way = kDisabledWay;
  const unsigned stride = set_count() / kWatchedSets;

  // Masks, forced SRRIP so that reads allocate
  for (unsigned p = 0; p < kMasks.size(); ++p) tb.write_reg(SFL_WAY_MASK_OFFSET(p), kMasks[p]);
  tb.write_reg(SFL_POLICY_OFFSET, (SFL_POLICY_RESET & ~SFL_POLICY_MODE_MASK) | SFL_POLICY_MODE_SRRIP);
  tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  tb.step(8);

  // Full watched sets, all lines dirty
  std::vector<unsigned> sets;
  for (unsigned k = 0; k < kWatchedSets; ++k) sets.push_back(k * stride + unsigned(rng.below(stride)));
  std::set<uint64_t> used;
  auto pool = std::make_shared<std::vector<uint64_t>>();
  for (unsigned set : sets) {
    for (unsigned i = 0; i < kLinesPerSet; ++i) {
      uint64_t line = fresh_line_in_set(rng, used, set);
      pool->push_back(line);
      if (i < kWays) tb.send(mesh_request(rng, kOpWriteFull, line, 3));
    }
  }
  tb.wait_idle();
  WayWatch watch(tb, sets);
  watch.baseline();

  // Every install against the masks, and none in the way from the command on
  std::array<unsigned, 4> installs{};
  uint64_t command_cycle = 0;
  bool disabling = false;
  unsigned trap_installs = 0;
  unsigned disabled_way_fills = 0;
  std::set<unsigned> traps;
  for (unsigned k = 0; k < kWatchedSets; k += 2) traps.insert(sets[k]);
  watch.on_install([&](const Install& install) {
    std::string what = "line " + hex64(install.line_addr) + " of partition " + std::to_string(install.partition) +
                       " installed in set " + std::to_string(install.set) + " way " +
                       std::to_string(install.way) + " between cycles " + std::to_string(install.after) +
                       " and " + std::to_string(install.by);
    if (install.partition >= kMasks.size()) {
      tb.fail(what + ", a partition no request used");
      return;
    }
    ++installs[install.partition];
    if (!((kMasks[install.partition] >> install.way) & 1)) tb.fail(what + ", outside its WAY_MASK");
    if (disabling && install.way == way) {
      ++disabled_way_fills;
      tb.fail(what + ", the way disabled by the command written in cycle " + std::to_string(command_cycle));
    }
    if (disabling && traps.count(install.set) && ((kMasks[install.partition] >> way) & 1)) ++trap_installs;
  });

  // Traffic before the command
  for (uint8_t p = 0; p < 4; ++p) tb.add_agent(pool_requester(p, pool, 200, 0.5));
  while (!tb.agents_done() && tb.ok()) watch.step();
  watch.wait_idle(60000);
  for (unsigned p = 0; p < 4; ++p) {
    if (installs[p] < 5) {
      tb.fail("partition " + std::to_string(p) + " installed " + std::to_string(installs[p]) +
              " lines before the command, too few to check its mask");
    }
  }

  // Way invalid in the trap sets, a dirty probe line in the others
  for (unsigned set : traps) {
    watch.command(SFL_MAINT_CLEAN_INVAL_SETWAY, (set & SFL_MAINT_ARG_SET_MASK) | (way << SFL_MAINT_ARG_WAY_SHIFT),
                  20000);
  }
  std::vector<uint64_t> probes;
  for (unsigned set : sets) {
    for (unsigned w = 0; w < kWays; ++w) {
      TagView view;
      backdoor::read_tag(set, w, &view);
      if (view.valid != (w != way || !traps.count(set))) {
        tb.fail("set " + std::to_string(set) + " way " + std::to_string(w) + " valid " +
                std::to_string(view.valid) + " before the command");
      }
      if (w == way && view.valid) probes.push_back(view.line_addr);
    }
  }
  for (uint64_t line : probes) tb.send(mesh_request(rng, kOpWriteFull, line, 3));
  watch.wait_idle(20000);
  for (uint64_t line : probes) pool->erase(std::remove(pool->begin(), pool->end(), line), pool->end());
  for (unsigned set : sets) {
    TagView view;
    backdoor::read_tag(set, way, &view);
    if (view.valid && !view.dirty) tb.fail("probe line of set " + std::to_string(set) + " not dirty");
  }
  if (!tb.wait_quiet(16)) return tb.finish();
  watch.baseline();

  // The command, then probe reads and traffic
  watch.write_reg(SFL_MAINT_STATUS_OFFSET, 0x3f);
  watch.write_reg(SFL_MAINT_ARG_OFFSET, way << SFL_MAINT_ARG_WAY_SHIFT);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_WAY_DISABLE);
  command_cycle = tb.apb_access_cycle();
  disabling = true;
  watch.scan();
  tb.ar_log.clear();
  tb.write_log.clear();
  tb.rsp_log.clear();
  tb.keep_logs = true;
  for (uint64_t line : probes) tb.send(mesh_request(rng, kOpRead, line, 0));
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued + 100000;
  check_reg(tb, "WAY_STATUS after WAY_DISABLE", SFL_WAY_STATUS_OFFSET,
            SFL_WAY_STATUS_DISABLING | (way << SFL_WAY_STATUS_DISABLING_WAY_SHIFT));

  std::map<uint64_t, uint64_t> probe_read;  // line, cycle of its AR
  std::map<uint64_t, uint64_t> probe_written;  // line, cycle of its AW
  std::set<uint64_t> probe_lines(probes.begin(), probes.end());
  auto follow = [&]() {
    for (uint64_t line : tb.ar_log) {
      if (probe_lines.count(line) && !probe_read.count(line)) probe_read[line] = tb.cycle();
    }
    for (const AxiWrite& write : tb.write_log) {
      if (probe_lines.count(write.line_addr) && !probe_written.count(write.line_addr)) {
        probe_written[write.line_addr] = tb.cycle();
      }
    }
    tb.ar_log.clear();
    tb.write_log.clear();
    tb.rsp_log.clear();
  };
  uint64_t done = 0;
  while (tb.ok() && !done) {
    watch.step(8);
    follow();
    uint32_t status = watch.read_reg(SFL_MAINT_STATUS_OFFSET);
    follow();
    if (status & SFL_MAINT_STATUS_REFUSED) tb.fail("WAY_DISABLE refused");
    if (status & SFL_MAINT_STATUS_CACHE_DONE) done = tb.cycle();
    if (tb.cycle() - command_cycle > 100000) {
      tb.fail("WAY_DISABLE not done after 100000 cycles");
      break;
    }
  }
  unsigned hits = 0;
  for (uint64_t line : probes) {
    auto read = probe_read.find(line);
    auto written = probe_written.find(line);
    if (written == probe_written.end()) {
      tb.fail("dirty line " + hex64(line) + " of the way never written back before CACHE_DONE");
    }
    if (read == probe_read.end()) {
      ++hits;
    } else if (written == probe_written.end() || written->second > read->second) {
      tb.fail("read of line " + hex64(line) + " in the way being disabled fetched it from memory in cycle " +
              std::to_string(read->second) + ", before the walk wrote it back");
    }
  }
  check_reg(tb, "WAY_STATUS after WAY_DISABLE", SFL_WAY_STATUS_OFFSET, 1u << way);
  std::printf("disable done %llu cycles after the command, %u of %zu probe reads hit before the walk, "
              "%u installs in trap sets\n",
              (unsigned long long)(done - command_cycle), hits, probes.size(), trap_installs);
  if (hits == 0) tb.fail("no probe read hit before the walk of its set, so the case did not test those hits");
  if (trap_installs < 8) {
    tb.fail("only " + std::to_string(trap_installs) + " misses filled a set with the way invalid during the walk");
  }

  // Still never filled once disabled, and empty in every set
  watch.step(600);
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued;
  watch.wait_idle(60000);
  tb.keep_logs = false;
  unsigned left = 0;
  for (unsigned set = 0; set < set_count(); ++set) {
    TagView view;
    backdoor::read_tag(set, way, &view);
    if (view.valid) ++left;
  }
  if (left) tb.fail(std::to_string(left) + " valid lines in the disabled way");

  // Enabled again, the invalid way is the first victim
  disabling = false;
  watch.command(SFL_MAINT_WAY_ENABLE, way << SFL_MAINT_ARG_WAY_SHIFT, 2000);
  check_reg(tb, "WAY_STATUS after WAY_ENABLE", SFL_WAY_STATUS_OFFSET, 0);
  unsigned refilled = 0;
  watch.on_install([&](const Install& install) {
    if (!((kMasks[install.partition & 3] >> install.way) & 1)) {
      tb.fail("line " + hex64(install.line_addr) + " of partition " + std::to_string(install.partition) +
              " installed in way " + std::to_string(install.way) + " outside its WAY_MASK");
    }
    if (install.way == way) ++refilled;
  });
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued + 100;
  while (!tb.agents_done() && tb.ok()) watch.step();
  watch.wait_idle(60000);
  if (refilled == 0) tb.fail("no line installed in the way after WAY_ENABLE");
  std::printf("installs by partition %u %u %u %u, %u in the way after the enable, %u during the disable\n",
              installs[0], installs[1], installs[2], installs[3], refilled, disabled_way_fills);
  return tb.finish();
}

// DUEL_SEL of one partition driven to 1023 by misses in its learned leader
// sets and held there, then to 0 by misses in its SRRIP leaders and held
// there. Every request is a new line, so each is a primary miss whatever its
// order, and a set leads for one partition at most, so the expected values do
// not depend on the order of commits.
constexpr uint8_t kDuelPartition = 6;

bool duel_sel_saturation(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  RefModel model(set_bits());
  const uint8_t p = kDuelPartition;
  std::vector<unsigned> learned;
  std::vector<unsigned> srrip;
  for (unsigned set = 0; set < set_count(); ++set) {
    if (model.learned_leader(set, p)) learned.push_back(set);
    if (model.srrip_leader(set, p)) srrip.push_back(set);
  }
  if (learned.size() != kLeaderSetsPerPolicy || srrip.size() != kLeaderSetsPerPolicy) {
    tb.fail("model finds " + std::to_string(learned.size()) + " learned and " + std::to_string(srrip.size()) +
            " SRRIP leaders of partition " + std::to_string(p));
    return tb.finish();
  }

  std::set<uint64_t> used;
  unsigned next = 0;
  auto misses = [&](const std::vector<unsigned>& leaders, unsigned count) {
    for (unsigned i = 0; i < count; ++i) {
      unsigned set = leaders[next++ % leaders.size()];
      MeshRequest request =
          mesh_request(rng, rng.below(4) ? kOpRead : kOpWriteFull, fresh_line_in_set(rng, used, set), p);
      model.access(to_request(request));
      tb.send(request);
    }
    tb.wait_idle(100000);
  };
  auto compare = [&](const std::string& where) {
    for (unsigned q = 0; q < kPartitions; ++q) {
      uint32_t selector = tb.read_reg(SFL_DUEL_SEL_OFFSET(q));
      uint32_t count = tb.read_reg(SFL_MISS_COUNT_OFFSET(q));
      if (selector != model.selector(q) || count != model.miss_count(q)) {
        tb.fail(where + ": partition " + std::to_string(q) + " DUEL_SEL " + std::to_string(selector) +
                " MISS_COUNT " + std::to_string(count) + ", model " + std::to_string(model.selector(q)) + " " +
                std::to_string(model.miss_count(q)));
      }
    }
    std::printf("%s: DUEL_SEL[%u] %u, MISS_COUNT[%u] %u\n", where.c_str(), p, unsigned(model.selector(p)), p,
                unsigned(model.miss_count(p)));
  };

  // Up to the ceiling and past it
  misses(learned, 300);
  compare("300 learned-leader misses");
  misses(learned, kSelectorMax - kSelectorMidpoint - 300);
  compare("at the ceiling");
  if (model.selector(p) != kSelectorMax) tb.fail("model selector not at 1023 where the case expects it");
  misses(learned, 64);
  compare("64 misses past the ceiling");

  // Down to the floor and past it
  misses(srrip, 600);
  compare("600 SRRIP-leader misses");
  misses(srrip, kSelectorMax - 600);
  compare("at the floor");
  if (model.selector(p) != 0) tb.fail("model selector not at 0 where the case expects it");
  misses(srrip, 64);
  compare("64 misses past the floor");
  misses(learned, 3);
  compare("off the floor");
  return tb.finish();
}

// Request and write-data flits driven while the logic is in reset, rst_n low
// and the two synchronizer cycles, with traffic in flight and without. Neither
// may be taken, so nothing is answered, recorded or written, and exactly 32
// credits of each kind come back.
bool reset_flits_in_reset(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;
  auto pool = std::make_shared<std::vector<uint64_t>>();
  for (unsigned i = 0; i < 300; ++i) pool->push_back(fresh_line_in_set(rng, used, unsigned(rng.below(set_count()))));
  for (uint8_t p = 0; p < 4; ++p) tb.add_agent(pool_requester(p, pool, 100000, 0.6));

  struct Round {
    unsigned low_cycles;
    bool traffic;
    uint8_t opcode;
  };
  const Round rounds[] = {{3, true, kOpWriteFull}, {0, true, kOpRead}, {1, false, kOpWritePartial},
                          {20, true, 5}};
  unsigned round_index = 0;
  for (const Round& round : rounds) {
    if (!tb.ok()) break;
    std::string where = "round " + std::to_string(round_index++);
    if (round.traffic) {
      for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued + 100000;
      tb.step(600 + unsigned(rng.below(600)));
      if (tb.outstanding() == 0) tb.fail(where + " found no request in flight");
    } else {
      for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued;
      tb.wait_quiet(40);
    }

    // A line the traffic uses, so a flit taken by mistake would show in its data
    uint64_t line = (*pool)[rng.below(pool->size())];
    MeshRequest flit = mesh_request(rng, round.opcode, line, uint8_t(rng.below(4)));
    flit.txn_id = uint16_t(kProbeTxnBase | rng.below(0x100));
    tb.drive_flits_in_reset(flit);
    tb.reset(round.low_cycles, round.traffic);
    if (tb.reset_flit_cycles() != round.low_cycles + 2) {
      tb.fail(where + ": flits driven in " + std::to_string(tb.reset_flit_cycles()) + " cycles of reset, expected " +
              std::to_string(round.low_cycles + 2));
    }
    for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued + 150;
    if (!tb.wait_init()) break;
    check_reg(tb, where + ": ERR_STATUS after the sweep", SFL_ERR_STATUS_OFFSET, 0);
    check_reg(tb, where + ": ERR_INFO after the sweep", SFL_ERR_INFO_OFFSET, 0);

    // The line reads memory's value, as the data checker holds it
    MeshRequest read = mesh_request(rng, kOpRead, line, 0);
    tb.send(read);
    uint64_t start = tb.cycle();
    while (!tb.agents_done() && tb.ok() && tb.cycle() - start < 100000) tb.step();
    if (!tb.wait_quiet(40)) break;
    check_reg(tb, where + ": ERR_STATUS after the traffic", SFL_ERR_STATUS_OFFSET, 0);
    check_reg(tb, where + ": ERR_INFO after the traffic", SFL_ERR_INFO_OFFSET, 0);
    if (tb.req_credits() != kRequestCredits || tb.wdata_credits() != kWriteDataCredits) {
      tb.fail(where + ": idle with " + std::to_string(tb.req_credits()) + " request and " +
              std::to_string(tb.wdata_credits()) + " write-data credits");
    }
  }
  return tb.finish();
}

// Partitions with quotas share a few sets, which are their only lines, so
// the backdoor count of those sets is each partition's occupancy. Every way
// of the sets is read after every other clock step. An install may not take
// a way whose line is valid with its AXI read outstanding at both the scan
// before and the scan after it, because the fetch of that line holds the way.
// A line of another partition inside its owner's mask may go only while the
// owner is above QUOTA.MIN.
struct QuotaSetup {
  uint8_t partition;
  uint16_t mask;
  uint16_t min;
  uint16_t max;
  unsigned lines_per_set;
  double rate;
};

constexpr std::array<QuotaSetup, 4> kQuotaSetup = {{
    {0, 0xffff, 0, 0xffff, 48, 0.5},
    {1, 0x00ff, 40, 80, 8, 0.12},
    {2, 0xff00, 40, 80, 8, 0.12},
    {3, 0x0ff0, 24, 48, 6, 0.08},
}};
constexpr uint8_t kHoldPartition = 4;  // owns only the lines whose fetch is held
constexpr unsigned kQuotaSets = 16;
constexpr unsigned kHeldSets = 8;
constexpr unsigned kQuotaSlack = 8;  // cycles of doubt in the order of two installs

struct OwnerEvent {
  uint64_t cycle = 0;
  unsigned partition = 0;
  int delta = 0;
  bool in_owner_mask = false;
};

Agent quota_requester(uint8_t partition, std::shared_ptr<std::vector<uint64_t>> pool, uint64_t limit, double rate) {
  Agent agent;
  agent.name = "requester" + std::to_string(partition);
  agent.rate = rate;
  agent.limit = limit;
  agent.max_outstanding = 32;
  agent.generate = [pool, partition](Rng& rng, MeshRequest& request) {
    uint64_t line = (*pool)[rng.below(pool->size())];
    double roll = rng.unit();
    uint8_t opcode = roll < 0.6 ? kOpRead : roll < 0.8 ? kOpWriteFull : kOpWritePartial;
    request = mesh_request(rng, opcode, line, partition);
  };
  return agent;
}

class QuotaWatch {
 public:
  QuotaWatch(TopTb& tb, std::vector<unsigned> sets) : tb_(tb), sets_(std::move(sets)), ways_(sets_.size()) {
    for (const QuotaSetup& setup : kQuotaSetup) {
      mask_[setup.partition] = setup.mask;
      min_[setup.partition] = setup.min;
    }
    mask_[kHoldPartition] = 0xffff;
  }

  struct Way {
    TagView view;
    bool reserved = false;
  };

  void set_mask(unsigned partition, uint16_t mask) { mask_[partition] = mask; }
  bool in_mask(unsigned partition, unsigned way) const { return (mask_[partition] >> way) & 1; }
  const Way& way(unsigned index, unsigned way) const { return ways_[index][way]; }
  unsigned occupancy(unsigned partition) const { return occupancy_[partition]; }
  uint64_t installs() const { return installs_; }
  uint64_t reserved_meetings() const { return reserved_meetings_; }
  uint64_t preferred_meetings() const { return preferred_meetings_; }
  uint64_t protected_meetings(unsigned partition) const { return protected_meetings_[partition]; }

  // Every watched way must start invalid, as the occupancy count starts at 0
  void baseline() {
    for (size_t i = 0; i < sets_.size(); ++i) {
      for (unsigned w = 0; w < kWays; ++w) {
        if (!read(sets_[i], w, &ways_[i][w].view)) return;
        if (ways_[i][w].view.valid) {
          tb_.fail("set " + std::to_string(sets_[i]) + " way " + std::to_string(w) + " valid at the start");
        }
      }
    }
    scanned_ = tb_.cycle();
  }

  void scan() {
    std::array<unsigned, kPartitions> before = occupancy_;
    for (size_t i = 0; i < sets_.size(); ++i) {
      std::array<TagView, kWays> views;
      for (unsigned w = 0; w < kWays; ++w) {
        if (!read(sets_[i], w, &views[w])) return;
      }
      for (unsigned w = 0; w < kWays; ++w) {
        const TagView& old = ways_[i][w].view;
        const TagView& now = views[w];
        bool same_line = now.line_addr == old.line_addr && now.partition == old.partition;
        if (now.valid == old.valid && (!now.valid || same_line)) continue;
        if (!now.valid) {
          tb_.fail("line " + hex64(old.line_addr) + " left set " + std::to_string(sets_[i]) + " way " +
                   std::to_string(w) + " with no install");
          continue;
        }
        install(i, w, now, before);
      }
      for (unsigned w = 0; w < kWays; ++w) ways_[i][w].view = views[w];
    }

    // Reserved from this scan on when the line's AXI read is out
    for (size_t i = 0; i < sets_.size(); ++i) {
      for (unsigned w = 0; w < kWays; ++w) {
        Way& entry = ways_[i][w];
        entry.reserved = entry.view.valid && tb_.read_pending(entry.view.line_addr);
      }
    }
    scanned_ = tb_.cycle();
  }

  void step(unsigned cycles = 1) {
    for (unsigned i = 0; i < cycles && tb_.ok(); ++i) {
      tb_.step();
      if (tb_.cycle() & 1) scan();
    }
  }

  uint32_t read_reg(uint32_t addr) {
    uint32_t value = tb_.read_reg(addr);
    scan();
    return value;
  }

  void write_reg(uint32_t addr, uint32_t data) {
    tb_.write_reg(addr, data);
    scan();
  }

  bool wait_idle(uint64_t limit) {
    uint64_t start = tb_.cycle();
    while (!tb_.idle() && tb_.ok()) {
      if (tb_.cycle() - start > limit) {
        tb_.fail("not idle after " + std::to_string(limit) + " cycles");
        return false;
      }
      step();
    }
    scan();
    return tb_.ok();
  }

  // Every loss of a line inside its owner's mask, against the owner's count
  // just before it. A gain of the owner seen up to kQuotaSlack cycles later
  // or a loss seen up to kQuotaSlack cycles earlier may have come first, so
  // both count in the owner's favour.
  void check_losses(unsigned partition) {
    int count = 0;
    for (size_t k = 0; k < events_.size(); ++k) {
      const OwnerEvent& event = events_[k];
      if (event.partition != partition) continue;
      if (event.delta > 0) {
        count += event.delta;
        continue;
      }
      if (event.in_owner_mask) {
        int bound = count;
        for (size_t j = k + 1; j < events_.size() && events_[j].cycle <= event.cycle + kQuotaSlack; ++j) {
          if (events_[j].partition == partition && events_[j].delta > 0) ++bound;
        }
        for (size_t j = k; j-- > 0 && events_[j].cycle + kQuotaSlack >= event.cycle;) {
          if (events_[j].partition == partition && events_[j].delta < 0) ++bound;
        }
        if (bound <= int(min_[partition])) {
          tb_.fail("partition " + std::to_string(partition) + " lost a line inside its mask by cycle " +
                   std::to_string(event.cycle) + " with occupancy at most " + std::to_string(bound) +
                   ", QUOTA.MIN " + std::to_string(min_[partition]));
        }
        if (count == int(min_[partition]) + 1) ++steals_to_min_[partition];
      }
      count += event.delta;
    }
  }

  uint64_t steals_to_min(unsigned partition) const { return steals_to_min_[partition]; }

 private:
  bool read(unsigned set, unsigned way, TagView* view) {
    if (backdoor::read_tag(set, way, view)) return true;
    tb_.fail("backdoor cannot read the tag of set " + std::to_string(set) + " way " + std::to_string(way));
    return false;
  }

  void install(size_t index, unsigned way, const TagView& now, const std::array<unsigned, kPartitions>& before) {
    const Way& old = ways_[index][way];
    unsigned set = sets_[index];
    unsigned p = now.partition;
    std::string what = "line " + hex64(now.line_addr) + " of partition " + std::to_string(p) + " installed in set " +
                       std::to_string(set) + " way " + std::to_string(way) + " between cycles " +
                       std::to_string(scanned_) + " and " + std::to_string(tb_.cycle());
    ++installs_;
    if (p >= kQuotaSetup.size() && p != kHoldPartition) {
      tb_.fail(what + ", a partition no request used");
      return;
    }
    if (!in_mask(p, way)) tb_.fail(what + ", outside its WAY_MASK");
    if (old.view.valid && old.reserved && tb_.read_pending(old.view.line_addr)) {
      tb_.fail(what + ", a way reserved by the fetch of line " + hex64(old.view.line_addr) +
               ", whose AXI read was outstanding before and after");
    }

    // Ways the rule decided on: reserved, or holding a protected line
    bool reserved_met = false;
    bool preferred_met = false;
    std::array<bool, kPartitions> protected_met{};
    for (unsigned w = 0; w < kWays; ++w) {
      const Way& other = ways_[index][w];
      if (w == way || !other.view.valid || !in_mask(p, w)) continue;
      if (other.reserved && tb_.read_pending(other.view.line_addr)) {
        reserved_met = true;
        if (!in_mask(other.view.partition, w)) preferred_met = true;
      }
      unsigned owner = other.view.partition;
      if (owner != p && in_mask(owner, w) && min_[owner] > 0 && before[owner] <= min_[owner] &&
          occupancy_[owner] <= min_[owner]) {
        protected_met[owner] = true;
      }
    }
    reserved_meetings_ += reserved_met;
    preferred_meetings_ += preferred_met;
    for (unsigned q = 0; q < kPartitions; ++q) protected_meetings_[q] += protected_met[q];

    // Owner counts
    if (old.view.valid && old.view.partition == p) return;
    if (old.view.valid) {
      unsigned owner = old.view.partition;
      --occupancy_[owner];
      events_.push_back(OwnerEvent{tb_.cycle(), owner, -1, in_mask(owner, way)});
    }
    ++occupancy_[p];
    events_.push_back(OwnerEvent{tb_.cycle(), p, 1, true});
  }

  TopTb& tb_;
  std::vector<unsigned> sets_;
  std::vector<std::array<Way, kWays>> ways_;
  std::array<uint16_t, kPartitions> mask_{};
  std::array<uint16_t, kPartitions> min_{};
  std::array<unsigned, kPartitions> occupancy_{};
  std::array<uint64_t, kPartitions> protected_meetings_{};
  std::array<uint64_t, kPartitions> steals_to_min_{};
  std::vector<OwnerEvent> events_;
  uint64_t installs_ = 0;
  uint64_t reserved_meetings_ = 0;
  uint64_t preferred_meetings_ = 0;
  uint64_t scanned_ = 0;
};

bool quota_reserved_victim_rules(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  MemoryTiming& timing = tb.timing();
  timing.latency_min = 300;
  timing.latency_max = 900;
  tb.set_max_request_age(60000);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();

  // Masks and quotas, forced SRRIP so that every read with a way allocates
  for (const QuotaSetup& setup : kQuotaSetup) {
    tb.write_reg(SFL_WAY_MASK_OFFSET(setup.partition), setup.mask);
    tb.write_reg(SFL_QUOTA_OFFSET(setup.partition),
                 (uint32_t(setup.max) << SFL_QUOTA_MAX_SHIFT) | (uint32_t(setup.min) << SFL_QUOTA_MIN_SHIFT));
  }
  tb.write_reg(SFL_POLICY_OFFSET, (SFL_POLICY_RESET & ~SFL_POLICY_MODE_MASK) | SFL_POLICY_MODE_SRRIP);
  tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  tb.step(8);
  if (tb.read_reg(SFL_STATUS_OFFSET) & SFL_STATUS_COMMIT_PENDING) tb.fail("commit still pending");

  const unsigned stride = set_count() / kQuotaSets;
  std::vector<unsigned> sets;
  for (unsigned k = 0; k < kQuotaSets; ++k) sets.push_back(k * stride + unsigned(rng.below(stride)));
  std::set<uint64_t> used;
  std::array<std::shared_ptr<std::vector<uint64_t>>, kQuotaSetup.size()> pools;
  for (const QuotaSetup& setup : kQuotaSetup) {
    auto pool = std::make_shared<std::vector<uint64_t>>();
    for (unsigned set : sets) {
      for (unsigned i = 0; i < setup.lines_per_set; ++i) pool->push_back(fresh_line_in_set(rng, used, set));
    }
    pools[setup.partition] = pool;
  }
  QuotaWatch watch(tb, sets);
  watch.baseline();

  // Occupancy at a quiet point against QUOTA and OCCUPANCY
  std::array<bool, kPartitions> reached{};
  auto check_quiet = [&](const std::string& where) {
    for (const QuotaSetup& setup : kQuotaSetup) {
      unsigned p = setup.partition;
      unsigned count = watch.occupancy(p);
      uint32_t reads = tb.read_reg(SFL_OCCUPANCY_OFFSET(p));
      if (reads != count) {
        tb.fail(where + ": OCCUPANCY[" + std::to_string(p) + "] reads " + std::to_string(reads) + ", " +
                std::to_string(count) + " lines of the partition in the watched sets");
      }
      if (count > setup.max) {
        tb.fail(where + ": partition " + std::to_string(p) + " holds " + std::to_string(count) + " lines, QUOTA.MAX " +
                std::to_string(setup.max));
      }
      if (reached[p] && count < setup.min) {
        tb.fail(where + ": partition " + std::to_string(p) + " fell to " + std::to_string(count) +
                " lines after holding more than QUOTA.MIN " + std::to_string(setup.min));
      }
      if (count > setup.min) reached[p] = true;
    }
    std::printf("%s: occupancy", where.c_str());
    for (const QuotaSetup& setup : kQuotaSetup) std::printf(" %u", watch.occupancy(setup.partition));
    std::printf("\n");
  };

  // Traffic of every partition under a slow memory
  const std::array<uint64_t, 4> limits = {2400, 700, 700, 500};
  for (const QuotaSetup& setup : kQuotaSetup) {
    tb.add_agent(quota_requester(setup.partition, pools[setup.partition], limits[setup.partition], setup.rate));
  }
  for (unsigned round = 0; round < 4 && tb.ok(); ++round) {
    for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued + limits[a] / 4;
    while (!tb.agents_done() && tb.ok()) watch.step();
    watch.wait_idle(60000);
    check_quiet("traffic round " + std::to_string(round));
  }
  uint64_t reserved_traffic = watch.reserved_meetings();

  // One fetch held in each of the first sets, by a partition whose mask then
  // loses every way, so the held way is the preferred victim of every miss
  std::vector<uint64_t> held_lines;
  for (unsigned k = 0; k < kHeldSets; ++k) {
    uint64_t line = fresh_line_in_set(rng, used, sets[k]);
    tb.hold_read(line);
    tb.send(mesh_request(rng, kOpRead, line, kHoldPartition));
    held_lines.push_back(line);
  }
  std::vector<unsigned> held_ways(kHeldSets, kWays);
  uint64_t start = tb.cycle();
  for (;;) {
    unsigned found = 0;
    for (unsigned k = 0; k < kHeldSets; ++k) {
      for (unsigned w = 0; w < kWays; ++w) {
        if (watch.way(k, w).view.valid && watch.way(k, w).view.line_addr == held_lines[k] &&
            tb.read_pending(held_lines[k])) {
          held_ways[k] = w;
        }
      }
      found += held_ways[k] < kWays;
    }
    if (found == kHeldSets || !tb.ok()) break;
    if (tb.cycle() - start > 20000) {
      tb.fail("only " + std::to_string(found) + " of " + std::to_string(kHeldSets) +
              " held lines installed with their read out after 20000 cycles");
      return tb.finish();
    }
    watch.step();
  }
  watch.write_reg(SFL_WAY_MASK_OFFSET(kHoldPartition), 0);
  watch.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  while (watch.read_reg(SFL_STATUS_OFFSET) & SFL_STATUS_COMMIT_PENDING) {
    if (!tb.ok()) return tb.finish();
  }
  watch.set_mask(kHoldPartition, 0);

  // Misses of every partition into the held sets while the reads are held
  uint64_t preferred_before = watch.preferred_meetings();
  auto held_pool = std::make_shared<std::vector<uint64_t>>();
  for (unsigned k = 0; k < kHeldSets; ++k) {
    for (unsigned i = 0; i < 64; ++i) held_pool->push_back(fresh_line_in_set(rng, used, sets[k]));
  }
  tb.agent(0).generate = quota_requester(0, held_pool, 0, 0.0).generate;
  const std::array<uint64_t, 4> held_limits = {600, 100, 100, 80};
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued + held_limits[a];
  while (!tb.agents_done() && tb.ok()) watch.step();
  start = tb.cycle();
  while (tb.outstanding() > kHeldSets && tb.ok()) {
    if (tb.cycle() - start > 60000) {
      tb.fail(std::to_string(tb.outstanding()) + " requests outstanding 60000 cycles after the held traffic");
      break;
    }
    watch.step();
  }
  uint64_t preferred_held = watch.preferred_meetings() - preferred_before;
  for (unsigned k = 0; k < kHeldSets; ++k) {
    const TagView& view = watch.way(k, held_ways[k]).view;
    if (!view.valid || view.line_addr != held_lines[k]) {
      tb.fail("held line " + hex64(held_lines[k]) + " no longer in set " + std::to_string(sets[k]) + " way " +
              std::to_string(held_ways[k]));
    }
    for (unsigned w = 0; w < kWays; ++w) {
      if (!watch.way(k, w).view.valid) {
        tb.fail("set " + std::to_string(sets[k]) + " way " + std::to_string(w) +
                " invalid after the held traffic, so the preferred victim check cannot run");
      }
    }
  }

  // Released, the held way is the victim of the next miss of partition 0
  for (uint64_t line : held_lines) tb.release_read(line);
  watch.wait_idle(60000);
  check_quiet("after the held reads");
  std::vector<uint64_t> probes;
  for (unsigned k = 0; k < kHeldSets; ++k) {
    probes.push_back(fresh_line_in_set(rng, used, sets[k]));
    tb.send(mesh_request(rng, kOpRead, probes.back(), 0));
  }
  watch.wait_idle(60000);
  unsigned taken = 0;
  for (unsigned k = 0; k < kHeldSets; ++k) {
    const TagView& view = watch.way(k, held_ways[k]).view;
    if (view.valid && view.line_addr == probes[k]) {
      ++taken;
    } else {
      tb.fail("miss of partition 0 in set " + std::to_string(sets[k]) + " did not take way " +
              std::to_string(held_ways[k]) + ", whose line lies outside its owner's mask");
    }
  }
  check_quiet("after the probes");

  // Evidence that the rules decided
  for (const QuotaSetup& setup : kQuotaSetup) watch.check_losses(setup.partition);
  std::printf("%llu installs, %llu met a reserved way in their mask (%llu in traffic), %llu met a held "
              "way outside its owner's mask, %u of %u probes took the released way\n",
              (unsigned long long)watch.installs(), (unsigned long long)watch.reserved_meetings(),
              (unsigned long long)reserved_traffic, (unsigned long long)preferred_held, taken, kHeldSets);
  for (const QuotaSetup& setup : kQuotaSetup) {
    if (setup.min == 0) continue;
    unsigned p = setup.partition;
    std::printf("partition %u: %llu installs met its protected line, %llu steals took it to QUOTA.MIN\n", p,
                (unsigned long long)watch.protected_meetings(p), (unsigned long long)watch.steals_to_min(p));
    if (watch.protected_meetings(p) < 20) {
      tb.fail("only " + std::to_string(watch.protected_meetings(p)) + " installs met a protected line of partition " +
              std::to_string(p));
    }
    if (watch.steals_to_min(p) == 0) tb.fail("no steal took partition " + std::to_string(p) + " down to QUOTA.MIN");
  }
  if (reserved_traffic < 100) {
    tb.fail("only " + std::to_string(reserved_traffic) + " installs in traffic met a reserved way in their mask");
  }
  if (preferred_held < 4 * kHeldSets) {
    tb.fail("only " + std::to_string(preferred_held) + " installs met a held way outside its owner's mask");
  }
  return tb.finish();
}

// One predictor entry trained with 127 up to the ceiling and past it, by a
// stream of new lines into a sampled set, then another trained down with 1 by
// hits on one line. Both copies are read through the backdoor after every
// request and compared with the model. The sampler's least distance is 1, so
// no training step starts below it, and the floor is reached by a flush with
// PRED_RESET_VALUE 0 instead.
bool check_entry(TopTb& tb, RefModel& model, unsigned index, const std::string& where) {
  for (unsigned copy = 0; copy < 2; ++copy) {
    unsigned value = 0;
    unsigned ecc = 0;
    if (!backdoor::read_predictor(copy, index, &value, &ecc)) {
      tb.fail("backdoor cannot read predictor entry " + std::to_string(index));
      return false;
    }
    if (ecc != 0 || value != model.predictor(index)) {
      tb.fail(where + ": predictor entry " + std::to_string(index) + " copy " + std::to_string(copy) + " reads " +
              std::to_string(value) + " ecc " + std::to_string(ecc) + ", model " +
              std::to_string(model.predictor(index)));
      return false;
    }
  }
  return true;
}

bool predictor_entry_saturation(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  RefModel model(set_bits());
  ExactRunner runner(tb, model);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  model.shadow().policy_mode = kModeForceSrrip;
  runner.commit();

  // Every entry at PRED_RESET_VALUE after the sweep
  for (unsigned i = 0; i < 64; ++i) check_entry(tb, model, unsigned(rng.below(kPredictorEntries)), "after reset");
  if (!tb.ok()) return tb.finish();

  unsigned set = unsigned(rng.below(set_count()));
  while (model.sampler_slot(set) < 0) set = (set + 1) % set_count();
  uint16_t signature = uint16_t(rng.below(0x1000));
  uint16_t hit_signature = uint16_t(signature ^ 0x5a5);
  const unsigned miss_index = model.predictor_index(0, false, signature, false);
  const unsigned hit_index = model.predictor_index(0, true, hit_signature, false);
  auto access = [&](uint64_t tag, uint16_t sig) {
    Request request;
    request.opcode = kOpRead;
    request.line_addr = model.line_addr_of(tag, set);
    request.partition = 0;
    request.signature = sig;
    return runner.access(request);
  };

  // Ceiling: tags below 4096 have distinct partial tags
  unsigned at_ceiling = 0;
  unsigned first_ceiling = 0;
  for (unsigned i = 0; i < 240 && tb.ok(); ++i) {
    bool was_max = model.predictor(miss_index) == kNoReuse;
    access(1 + i, signature);
    check_entry(tb, model, miss_index, "stream access " + std::to_string(i));
    if (was_max) ++at_ceiling;
    if (!first_ceiling && model.predictor(miss_index) == kNoReuse) first_ceiling = i + 1;
  }
  if (!first_ceiling || at_ceiling < 100) {
    tb.fail("model entry reached 127 after " + std::to_string(first_ceiling) + " accesses and was trained " +
            std::to_string(at_ceiling) + " times there, too few for the case");
  }

  // Down to the sampler's least distance and held there
  unsigned at_one = 0;
  uint64_t tag = 1000;
  access(tag, hit_signature);
  for (unsigned i = 0; i < 150 && tb.ok(); ++i) {
    bool was_one = model.predictor(hit_index) == 1;
    access(tag, hit_signature);
    check_entry(tb, model, hit_index, "hit " + std::to_string(i));
    if (was_one) ++at_one;
  }
  if (at_one < 50) tb.fail("entry trained " + std::to_string(at_one) + " times at distance 1, too few for the case");

  // Floor by a flush with reset value 0, then one step up
  tb.write_reg(SFL_PRED_RESET_VALUE_OFFSET, 0);
  model.set_predictor_reset_value(0);
  MaintCommand flush;
  flush.op = MaintOp::kPredictorFlush;
  flush.group = model.active().part_group[0];
  runner.maintain(flush);
  check_entry(tb, model, hit_index, "after the flush");
  check_entry(tb, model, miss_index, "after the flush");
  if (model.predictor(hit_index) != 0) tb.fail("model entry not 0 after the flush");
  for (unsigned i = 0; i < 20 && tb.ok(); ++i) {
    access(tag, hit_signature);
    check_entry(tb, model, hit_index, "hit after the flush " + std::to_string(i));
  }
  std::printf("entry %u at 127 after %u stream accesses and trained %u times there, entry %u trained %u times at 1, "
              "then %u after the flush\n",
              miss_index, first_ceiling, at_ceiling, hit_index, at_one, unsigned(model.predictor(hit_index)));
  return tb.finish();
}

// CASE TABLE
const CaseEntry kCases[] = {
    {"way_disable_victim_rules", 0x5f1c7301, way_disable_victim_rules},
    {"duel_sel_saturation", 0x5f1c7302, duel_sel_saturation},
    {"reset_flits_in_reset", 0x5f1c7303, reset_flits_in_reset},
    {"quota_reserved_victim_rules", 0x5f1c7304, quota_reserved_victim_rules},
    {"predictor_entry_saturation", 0x5f1c7305, predictor_entry_saturation},
};

const int kRegistered = register_cases(kCases, sizeof(kCases) / sizeof(kCases[0]));

}  // namespace
}  // namespace sfl
