#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "sfl_regs.h"
#include "sfl_top_case.h"
#include "sfl_top_tb.h"

namespace sfl {
namespace {

// ADDRESSES
constexpr unsigned kSetBits = kDefaultSetBits;
constexpr unsigned kSetMask = (1u << kSetBits) - 1;

uint64_t line_in_set(unsigned set, uint64_t tag) {
  return (tag << kSetBits) | ((set ^ tag) & kSetMask);
}

uint64_t random_tag(Rng& rng) { return rng.below(1ull << (kLineAddrBits - kSetBits)); }

std::vector<uint64_t> random_lines(Rng& rng, size_t count) {
  std::vector<uint64_t> lines;
  std::set<uint64_t> seen;
  while (lines.size() < count) {
    uint64_t line = rng.below(1ull << kLineAddrBits);
    if (seen.insert(line).second) lines.push_back(line);
  }
  return lines;
}

std::vector<uint64_t> lines_in_sets(Rng& rng, const std::vector<unsigned>& sets, unsigned tags) {
  std::vector<uint64_t> lines;
  for (unsigned set : sets) {
    std::set<uint64_t> seen;
    while (seen.size() < tags) {
      uint64_t tag = random_tag(rng);
      if (seen.insert(tag).second) lines.push_back(line_in_set(set, tag));
    }
  }
  return lines;
}

// Random lines plus lines crowded into a few sets, so victims are evicted
std::vector<uint64_t> mixed_lines(Rng& rng, size_t random_count, unsigned sets, unsigned tags) {
  std::vector<uint64_t> lines = random_lines(rng, random_count);
  std::vector<unsigned> crowded;
  for (unsigned i = 0; i < sets; ++i) crowded.push_back(unsigned(rng.below(1u << kSetBits)));
  std::vector<uint64_t> more = lines_in_sets(rng, crowded, tags);
  lines.insert(lines.end(), more.begin(), more.end());
  return lines;
}

// TRAFFIC
struct Mix {
  double read = 0.5;
  double write = 0.2;
  double partial = 0.2;
  double stash = 0.1;
  double unknown = 0.0;
  double prefetch = 0.2;
  double poison = 0.0;
  unsigned signatures = 16;
};

uint8_t pick_opcode(Rng& rng, const Mix& mix) {
  double total = mix.read + mix.write + mix.partial + mix.stash + mix.unknown;
  double roll = rng.unit() * total;
  if ((roll -= mix.read) < 0) return kOpRead;
  if ((roll -= mix.write) < 0) return kOpWriteFull;
  if ((roll -= mix.partial) < 0) return kOpWritePartial;
  if ((roll -= mix.stash) < 0) return kOpStash;
  return uint8_t(4 + rng.below(4));
}

void fill_request(Rng& rng, const Mix& mix, uint8_t opcode, uint64_t line, uint8_t partition,
                  MeshRequest& request) {
  request.opcode = opcode;
  request.line_addr = line;
  request.partition = partition;
  request.prefetch = opcode == kOpRead && rng.unit() < mix.prefetch;
  request.signature = uint16_t((rng.below(mix.signatures) * 0x9e5) & 0xfff);
  request.wdata = random_line(rng, mix.poison);
  request.byte_en = opcode == kOpWritePartial ? random_byte_en(rng) : kAllBytes;
}

Agent requester(const std::string& name, uint8_t partition,
                std::shared_ptr<const std::vector<uint64_t>> lines, const Mix& mix, uint64_t limit,
                double rate = 0.6) {
  Agent agent;
  agent.name = name;
  agent.rate = rate;
  agent.limit = limit;
  agent.generate = [lines, mix, partition](Rng& rng, MeshRequest& request) {
    uint64_t line = (*lines)[rng.below(lines->size())];
    fill_request(rng, mix, pick_opcode(rng, mix), line, partition, request);
  };
  return agent;
}

Agent stash_agent(uint8_t partition, std::shared_ptr<const std::vector<uint64_t>> lines,
                  uint64_t limit, double rate = 0.2) {
  Mix mix;
  Agent agent;
  agent.name = "stash";
  agent.rate = rate;
  agent.limit = limit;
  agent.max_outstanding = 16;
  agent.generate = [lines, mix, partition](Rng& rng, MeshRequest& request) {
    fill_request(rng, mix, kOpStash, (*lines)[rng.below(lines->size())], partition, request);
  };
  return agent;
}

// Runs the agents to their limits and waits for the slice to drain
bool run_agents(TopTb& tb, uint64_t limit_cycles) {
  uint64_t start = tb.cycle();
  while (!tb.agents_done() && tb.ok()) {
    if (tb.cycle() - start > limit_cycles) {
      tb.fail("traffic not done after " + std::to_string(limit_cycles) + " cycles");
      return false;
    }
    tb.step();
  }
  return tb.ok() && tb.wait_idle();
}

void four_requesters(TopTb& tb, std::shared_ptr<const std::vector<uint64_t>> lines, const Mix& mix,
                     uint64_t each, double rate = 0.6) {
  for (uint8_t p = 0; p < 4; ++p) {
    tb.add_agent(requester("requester" + std::to_string(p), p, lines, mix, each, rate));
  }
}

bool check_reg(TopTb& tb, const std::string& name, uint32_t addr, uint32_t expected,
               uint32_t mask = ~0u) {
  bool slverr = false;
  uint32_t value = tb.read_reg(addr, &slverr);
  if (slverr || (value & mask) != (expected & mask)) {
    tb.fail(name + " (" + hex64(addr) + ") reads " + hex64(value) + (slverr ? " with PSLVERR" : "") +
            ", expected " + hex64(expected & mask));
    return false;
  }
  return true;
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

Request random_request(Rng& rng, const Mix& mix, const std::vector<uint64_t>& lines,
                       const std::vector<uint8_t>& partitions) {
  MeshRequest mesh;
  uint8_t partition = partitions[rng.below(partitions.size())];
  fill_request(rng, mix, pick_opcode(rng, mix), lines[rng.below(lines.size())], partition, mesh);
  return to_request(mesh);
}

// Sends requests one at a time against the model, stopping after a few mismatches
bool run_exact(TopTb& tb, ExactRunner& runner, Rng& rng, const Mix& mix,
               const std::vector<uint64_t>& lines, const std::vector<uint8_t>& partitions,
               unsigned count) {
  unsigned mismatches = 0;
  for (unsigned i = 0; i < count && mismatches < 3 && tb.failures() < 10; ++i) {
    if (!runner.access(random_request(rng, mix, lines, partitions))) ++mismatches;
    if (i % 64 == 63 && !runner.compare_counters()) ++mismatches;
  }
  if (mismatches == 0 && !runner.compare_counters()) ++mismatches;
  std::printf("exact: %llu hits, %llu misses, %llu bypasses, %llu write-throughs, %llu dirty victims\n",
              (unsigned long long)runner.hits(), (unsigned long long)runner.misses(),
              (unsigned long long)runner.bypasses(), (unsigned long long)runner.write_throughs(),
              (unsigned long long)runner.victims_dirty());
  return mismatches == 0;
}

// CASES
bool apb_reset_values(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);

  // First cycle after reset: served at once, sweep still running
  check_reg(tb, "STATUS in the first cycle after reset", SFL_STATUS_OFFSET, 0);
  struct Value {
    const char* name;
    uint32_t addr;
    uint32_t value;
  };
  const Value values[] = {
      {"ID", SFL_ID_OFFSET, SFL_ID_RESET},
      {"PARAMS", SFL_PARAMS_OFFSET, SFL_PARAMS_RESET_2048},
      {"COMMIT", SFL_COMMIT_OFFSET, 0},
      {"POLICY", SFL_POLICY_OFFSET, SFL_POLICY_RESET},
      {"PART_GROUP", SFL_PART_GROUP_OFFSET, SFL_PART_GROUP_RESET},
      {"PRED_RESET_VALUE", SFL_PRED_RESET_VALUE_OFFSET, SFL_PRED_RESET_VALUE_RESET},
      {"SAMPLER_INTERVAL", SFL_SAMPLER_INTERVAL_OFFSET, 0},
      {"SCRUB_INTERVAL", SFL_SCRUB_INTERVAL_OFFSET, 0},
      {"SAMPLER_KEY", SFL_SAMPLER_KEY_OFFSET, 0},
      {"WAY_STATUS", SFL_WAY_STATUS_OFFSET, 0},
      {"MAINT_CMD", SFL_MAINT_CMD_OFFSET, 0},
      {"MAINT_ADDR_LO", SFL_MAINT_ADDR_LO_OFFSET, 0},
      {"MAINT_ADDR_HI", SFL_MAINT_ADDR_HI_OFFSET, 0},
      {"MAINT_ARG", SFL_MAINT_ARG_OFFSET, 0},
      {"MAINT_STATUS", SFL_MAINT_STATUS_OFFSET, 0},
      {"ERR_STATUS", SFL_ERR_STATUS_OFFSET, 0},
      {"IRQ_ENABLE", SFL_IRQ_ENABLE_OFFSET, SFL_IRQ_ENABLE_RESET},
      {"ERR_INFO", SFL_ERR_INFO_OFFSET, 0},
      {"ERR_ADDR_LO", SFL_ERR_ADDR_LO_OFFSET, 0},
      {"ERR_ADDR_HI", SFL_ERR_ADDR_HI_OFFSET, 0},
      {"ERR_SET", SFL_ERR_SET_OFFSET, 0},
      {"ERR_ID", SFL_ERR_ID_OFFSET, 0},
      {"CE_TAG_COUNT", SFL_CE_TAG_COUNT_OFFSET, 0},
      {"CE_DATA_COUNT", SFL_CE_DATA_COUNT_OFFSET, 0},
      {"SAMPLER_DROPS", SFL_SAMPLER_DROPS_OFFSET, 0},
  };
  for (const Value& value : values) check_reg(tb, value.name, value.addr, value.value);
  for (unsigned p = 0; p < kPartitions; ++p) {
    std::string index = "[" + std::to_string(p) + "]";
    check_reg(tb, "WAY_MASK" + index, SFL_WAY_MASK_OFFSET(p), SFL_WAY_MASK_RESET);
    check_reg(tb, "QUOTA" + index, SFL_QUOTA_OFFSET(p), SFL_QUOTA_RESET);
    check_reg(tb, "OCCUPANCY" + index, SFL_OCCUPANCY_OFFSET(p), 0);
    check_reg(tb, "MISS_COUNT" + index, SFL_MISS_COUNT_OFFSET(p), 0);
    check_reg(tb, "DUEL_SEL" + index, SFL_DUEL_SEL_OFFSET(p), SFL_DUEL_SEL_RESET);
  }
  if (tb.irq()) tb.fail("slice_irq high after reset");

  // A command before the sweep ends is refused
  tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_CLEAN_ALL);
  check_reg(tb, "MAINT_STATUS after a command during the sweep", SFL_MAINT_STATUS_OFFSET,
            SFL_MAINT_STATUS_REFUSED);
  check_reg(tb, "MAINT_CMD after a refused command", SFL_MAINT_CMD_OFFSET, 0);
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_REFUSED);
  check_reg(tb, "MAINT_STATUS after clearing REFUSED", SFL_MAINT_STATUS_OFFSET, 0);

  // Unmapped, unaligned and read-only
  const uint32_t unmapped[] = {0x02C, 0x044, 0x048, 0x04C, 0x06C, 0x07C, 0x0FC,
                               0x180, 0x1FC, 0x2C0, 0x300, 0xFFC, 0x001, 0x102};
  for (uint32_t addr : unmapped) {
    bool slverr = false;
    tb.read_reg(addr, &slverr);
    if (!slverr) tb.fail("read of unmapped or unaligned " + hex64(addr) + " without PSLVERR");
    if (tb.write_reg(addr, 0xffffffff)) {
      tb.fail("write of unmapped or unaligned " + hex64(addr) + " without PSLVERR");
    }
  }
  const uint32_t read_only[] = {SFL_ID_OFFSET,        SFL_PARAMS_OFFSET,      SFL_SAMPLER_KEY_OFFSET,
                                SFL_WAY_STATUS_OFFSET, SFL_ERR_ADDR_LO_OFFSET, SFL_ERR_ID_OFFSET,
                                SFL_OCCUPANCY_OFFSET(3), SFL_MISS_COUNT_OFFSET(7),
                                SFL_DUEL_SEL_OFFSET(15), SFL_SAMPLER_DROPS_OFFSET};
  for (uint32_t addr : read_only) {
    if (tb.write_reg(addr, 0x5a5a5a5a)) tb.fail("write of read-only " + hex64(addr) + " without PSLVERR");
  }
  check_reg(tb, "ID after a write", SFL_ID_OFFSET, SFL_ID_RESET);
  check_reg(tb, "DUEL_SEL[15] after a write", SFL_DUEL_SEL_OFFSET(15), SFL_DUEL_SEL_RESET);

  // Byte lanes and reserved bits
  tb.write_reg(SFL_WAY_MASK_OFFSET(3), 0xaaaa1234, 0x1);
  check_reg(tb, "WAY_MASK[3] after a lane-0 write", SFL_WAY_MASK_OFFSET(3), 0xff34);
  tb.write_reg(SFL_WAY_MASK_OFFSET(3), 0x00005600, 0x2);
  check_reg(tb, "WAY_MASK[3] after a lane-1 write", SFL_WAY_MASK_OFFSET(3), 0x5634);
  tb.write_reg(SFL_WAY_MASK_OFFSET(3), 0xffff0000, 0xc);
  check_reg(tb, "WAY_MASK[3] after a write of reserved bits", SFL_WAY_MASK_OFFSET(3), 0x5634);
  tb.write_reg(SFL_WAY_MASK_OFFSET(3), SFL_WAY_MASK_RESET);
  tb.write_reg(SFL_MAINT_ADDR_HI_OFFSET, 0xffffffff);
  check_reg(tb, "MAINT_ADDR_HI after writing ones", SFL_MAINT_ADDR_HI_OFFSET, 0x3ff);
  tb.write_reg(SFL_POLICY_OFFSET, 0xfffffff1);
  check_reg(tb, "POLICY after writing ones", SFL_POLICY_OFFSET, 0x1f1);
  tb.write_reg(SFL_POLICY_OFFSET, SFL_POLICY_RESET);
  tb.write_reg(SFL_QUOTA_OFFSET(9), 0x12345678, 0x6);
  check_reg(tb, "QUOTA[9] after a lane 1 and 2 write", SFL_QUOTA_OFFSET(9), 0xff340000 | 0x5600);
  tb.write_reg(SFL_QUOTA_OFFSET(9), SFL_QUOTA_RESET);

  if (!tb.wait_init()) return tb.finish();
  check_reg(tb, "STATUS after the sweep", SFL_STATUS_OFFSET, SFL_STATUS_INIT_DONE);
  check_reg(tb, "POLICY shadow", SFL_POLICY_OFFSET, SFL_POLICY_RESET);
  return tb.finish();
}

bool traffic_case(const CaseArgs& args, const Mix& mix, size_t line_count, uint64_t each,
                  const MemoryTiming& timing, double withhold, double wdata_delay) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  tb.timing() = timing;
  tb.set_rsp_withhold(withhold);
  tb.set_wdata_delay(wdata_delay);
  if (!tb.wait_init()) return tb.finish();
  auto lines = std::make_shared<std::vector<uint64_t>>(mixed_lines(tb.rng(), line_count, 12, 26));
  four_requesters(tb, lines, mix, each);
  run_agents(tb, 400000);
  return tb.finish();
}

bool reads(const CaseArgs& args) {
  Mix mix;
  mix.read = 1.0;
  mix.write = mix.partial = mix.stash = 0.0;
  return traffic_case(args, mix, 600, 800, MemoryTiming{}, 0.1, 0.0);
}

bool writes(const CaseArgs& args) {
  Mix mix;
  mix.read = 0.5;
  mix.write = 0.5;
  mix.partial = mix.stash = 0.0;
  return traffic_case(args, mix, 300, 800, MemoryTiming{}, 0.1, 0.2);
}

bool partial_writes(const CaseArgs& args) {
  Mix mix;
  mix.read = 0.4;
  mix.write = 0.1;
  mix.partial = 0.5;
  mix.stash = 0.0;
  mix.poison = 0.1;
  return traffic_case(args, mix, 200, 800, MemoryTiming{}, 0.1, 0.2);
}

bool same_line_stream(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  tb.set_rsp_withhold(0.2);
  if (!tb.wait_init()) return tb.finish();
  Mix mix;
  mix.poison = 0.05;
  mix.unknown = 0.02;
  auto lines = std::make_shared<std::vector<uint64_t>>(random_lines(tb.rng(), 4));
  four_requesters(tb, lines, mix, 700, 0.9);
  tb.add_agent(stash_agent(4, lines, 300));
  run_agents(tb, 400000);
  return tb.finish();
}

bool backpressure(const CaseArgs& args) {
  Mix mix;
  mix.poison = 0.05;
  return traffic_case(args, mix, 400, 500, busy_memory(), 0.7, 0.5);
}

// Bursts to one missing line while its fetch is in flight
bool secondary_misses(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.timing().latency_min = tb.timing().latency_max = 300;
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  Mix mix;
  mix.read = 0.5;
  mix.write = 0.15;
  mix.partial = 0.3;
  mix.stash = 0.05;
  for (unsigned round = 0; round < 60 && tb.ok(); ++round) {
    uint64_t line = rng.below(1ull << kLineAddrBits);
    bool reads_only = round % 3 == 0;
    unsigned burst = reads_only ? 8 : 4 + unsigned(rng.below(12));
    uint64_t ar_before = tb.ar_count();
    for (unsigned i = 0; i < burst; ++i) {
      MeshRequest request;
      uint8_t opcode = (reads_only || i == 0) ? uint8_t(kOpRead) : pick_opcode(rng, mix);
      fill_request(rng, mix, opcode, line, uint8_t(rng.below(4)), request);
      tb.send(request);
    }
    tb.wait_idle();
    if (reads_only && tb.ar_count() - ar_before != 1) {
      tb.fail("8 reads to missing line " + hex64(line) + " made " +
              std::to_string(tb.ar_count() - ar_before) + " AXI reads, expected 1");
    }
  }
  return tb.finish();
}

bool dirty_victims(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::vector<unsigned> sets;
  for (unsigned i = 0; i < 6; ++i) sets.push_back(unsigned(rng.below(1u << kSetBits)));
  auto lines = std::make_shared<std::vector<uint64_t>>(lines_in_sets(rng, sets, 40));
  Mix mix;
  mix.read = 0.35;
  mix.write = 0.35;
  mix.partial = 0.25;
  mix.stash = 0.05;
  four_requesters(tb, lines, mix, 700);
  run_agents(tb, 400000);

  // Everything written must reach memory after a full clean
  if (tb.ok()) {
    tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_CLEAN_ALL);
    uint64_t start = tb.cycle();
    while (tb.ok() && !(tb.read_reg(SFL_MAINT_STATUS_OFFSET) & SFL_MAINT_STATUS_CACHE_DONE)) {
      if (tb.cycle() - start > 100000) {
        tb.fail("CLEAN_ALL not done");
        break;
      }
      tb.step(16);
    }
    tb.wait_idle();
    tb.checker().check_memory([&](uint64_t line) { return tb.memory_line(line); });
  }
  return tb.finish();
}

bool exact_case(const CaseArgs& args, uint8_t mode, bool restrict_ways) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  RefModel model;
  ExactRunner runner(tb, model);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();

  // Sampled sets, leader sets of partitions 0 and 1 and two others
  std::vector<unsigned> sets = {0, 65, 2, 32, 34, unsigned(rng.below(1u << kSetBits)),
                                unsigned(rng.below(1u << kSetBits))};
  std::vector<uint64_t> lines = lines_in_sets(rng, sets, 22);
  model.shadow().policy_mode = mode;
  if (restrict_ways) {
    model.shadow().way_mask[1] = 0x00ff;
    model.shadow().way_mask[2] = 0xff00;
    model.shadow().quota_max[3] = 30;
    model.shadow().quota_min[0] = 12;
  }
  runner.commit();
  Mix mix;
  mix.read = 0.5;
  mix.write = 0.15;
  mix.partial = 0.15;
  mix.stash = 0.1;
  mix.unknown = 0.02;
  mix.poison = 0.05;
  mix.signatures = 4;
  if (!run_exact(tb, runner, rng, mix, lines, {0, 1, 2, 3}, 450)) tb.fail("exact comparison failed");

  // Predictor commands between requests
  if (mode == kModeForceLearned && tb.ok()) {
    MaintCommand rotate;
    rotate.op = MaintOp::kSamplerRotate;
    runner.maintain(rotate);
    uint32_t key = tb.read_reg(SFL_SAMPLER_KEY_OFFSET);
    std::vector<unsigned> rotated = {1, 66, 131, 3};
    std::vector<uint64_t> more = lines_in_sets(rng, rotated, 20);
    lines.insert(lines.end(), more.begin(), more.end());
    if (!run_exact(tb, runner, rng, mix, lines, {0, 1, 2, 3}, 150)) tb.fail("exact comparison failed");
    MaintCommand flush;
    flush.op = MaintOp::kPredictorFlush;
    flush.group = 1;
    runner.maintain(flush);
    if (!run_exact(tb, runner, rng, mix, lines, {0, 1, 2, 3}, 150)) tb.fail("exact comparison failed");
    if (key != model.sampler_key()) {
      tb.fail("SAMPLER_KEY read " + hex64(key) + " after a rotation, expected " +
              hex64(model.sampler_key()));
    }
  }
  return tb.finish();
}

bool exact_srrip(const CaseArgs& args) { return exact_case(args, kModeForceSrrip, true); }
bool exact_learned(const CaseArgs& args) { return exact_case(args, kModeForceLearned, true); }
bool exact_dueling(const CaseArgs& args) { return exact_case(args, kModeDueling, false); }

// A partition with a zero maximum bypasses reads and writes through
bool write_through(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  RefModel model;
  ExactRunner runner(tb, model);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::vector<uint64_t> lines = lines_in_sets(rng, {unsigned(rng.below(2048)), 7}, 24);
  model.shadow().quota_max[5] = 0;
  runner.commit();
  Mix mix;
  mix.read = 0.35;
  mix.write = 0.25;
  mix.partial = 0.3;
  mix.stash = 0.1;
  mix.poison = 0.1;
  if (!run_exact(tb, runner, rng, mix, lines, {5, 5, 1}, 250)) tb.fail("exact comparison failed");
  if (runner.write_throughs() == 0 || runner.bypasses() == 0) {
    tb.fail("no write-through or no bypass was exercised");
  }
  return tb.finish();
}

// Predictor entries at 127 make every read miss into a full set bypass
bool bypass(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  RefModel model;
  ExactRunner runner(tb, model);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  model.shadow().policy_mode = kModeForceLearned;
  runner.commit();
  tb.write_reg(SFL_PRED_RESET_VALUE_OFFSET, 127);
  model.set_predictor_reset_value(127);
  for (unsigned group = 0; group < 4; ++group) {
    MaintCommand flush;
    flush.op = MaintOp::kPredictorFlush;
    flush.group = group;
    runner.maintain(flush);
  }
  std::vector<uint64_t> lines = lines_in_sets(rng, {unsigned(rng.below(2048)), 300}, 28);

  // Fill both sets with writes, which are never bypassed
  Mix fill;
  fill.read = 0.0;
  fill.write = 1.0;
  fill.partial = fill.stash = 0.0;
  for (unsigned i = 0; i < 40 && tb.ok(); ++i) {
    runner.access(random_request(rng, fill, lines, {0, 1}));
  }
  Mix mix;
  mix.read = 0.7;
  mix.write = 0.15;
  mix.partial = 0.15;
  mix.stash = 0.0;
  mix.signatures = 2;
  run_exact(tb, runner, rng, mix, lines, {0, 1}, 150);
  uint64_t bypasses = runner.bypasses();
  if (bypasses < 10) tb.fail("only " + std::to_string(bypasses) + " bypasses exercised");

  // With bypass off the same reads allocate
  model.shadow().bypass_enable = false;
  runner.commit();
  run_exact(tb, runner, rng, mix, lines, {0, 1}, 80);
  if (runner.bypasses() != bypasses) tb.fail("bypass with POLICY.BYPASS_ENABLE clear");
  return tb.finish();
}

bool stashes(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  tb.timing() = fixed_memory();
  RefModel model;
  ExactRunner runner(tb, model);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();

  // Exact, with stashes moved to partition 9
  std::vector<uint64_t> lines = lines_in_sets(rng, {unsigned(rng.below(2048)), 1000}, 20);
  model.shadow().stash_override = true;
  model.shadow().stash_partition = 9;
  model.shadow().quota_max[9] = 10;
  runner.commit();
  Mix mix;
  mix.read = 0.5;
  mix.write = 0.05;
  mix.partial = 0.05;
  mix.stash = 0.4;
  run_exact(tb, runner, rng, mix, lines, {0, 1, 2}, 160);

  // Random, stash agent beside four requesters
  if (tb.ok()) {
    tb.timing() = MemoryTiming{};
    auto shared = std::make_shared<std::vector<uint64_t>>(random_lines(rng, 300));
    Mix traffic;
    four_requesters(tb, shared, traffic, 400);
    tb.add_agent(stash_agent(12, shared, 600, 0.3));
    run_agents(tb, 400000);
  }
  return tb.finish();
}

bool maint_clean_inval(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  RefModel model;
  ExactRunner runner(tb, model);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::vector<unsigned> sets = {unsigned(rng.below(2048)), unsigned(rng.below(2048)), 5, 6};
  std::vector<uint64_t> lines = lines_in_sets(rng, sets, 20);
  Mix mix;
  mix.read = 0.3;
  mix.write = 0.35;
  mix.partial = 0.3;
  mix.stash = 0.05;
  run_exact(tb, runner, rng, mix, lines, {0, 1}, 80);

  // A dirty and a clean resident line, found in the model
  auto resident = [&](bool dirty) -> uint64_t {
    for (unsigned k = 0; k < lines.size(); ++k) {
      uint64_t line = lines[(k * 7 + rng.below(lines.size())) % lines.size()];
      int way = model.find_way(line);
      if (way >= 0 && model.line(model.set_index(line), unsigned(way)).dirty == dirty) return line;
    }
    return lines[0];
  };
  Mix read_only;
  read_only.read = 1.0;
  read_only.write = read_only.partial = read_only.stash = 0.0;
  auto read_back = [&](uint64_t line) {
    Request request = random_request(rng, read_only, {line}, {0});
    runner.access(request);
  };
  const MaintOp address_ops[] = {MaintOp::kCleanAddr, MaintOp::kInvalidateAddr,
                                 MaintOp::kCleanInvalidateAddr};
  for (MaintOp op : address_ops) {
    for (bool dirty : {true, false}) {
      MaintCommand command;
      command.op = op;
      command.line_addr = resident(dirty);
      runner.maintain(command);
      read_back(command.line_addr);
    }
  }
  const MaintOp setway_ops[] = {MaintOp::kCleanSetWay, MaintOp::kInvalidateSetWay,
                                MaintOp::kCleanInvalidateSetWay};
  for (MaintOp op : setway_ops) {
    uint64_t line = resident(true);
    int way = model.find_way(line);
    MaintCommand command;
    command.op = op;
    command.set = model.set_index(line);
    command.way = unsigned(std::max(way, 0));
    runner.maintain(command);
    read_back(line);
  }
  // An address command on a line that is not resident does nothing
  MaintCommand absent;
  absent.op = MaintOp::kCleanInvalidateAddr;
  absent.line_addr = line_in_set(9, random_tag(rng));
  runner.maintain(absent);

  // Whole-cache commands
  run_exact(tb, runner, rng, mix, lines, {0, 1}, 40);
  MaintCommand clean_all;
  clean_all.op = MaintOp::kCleanAll;
  runner.maintain(clean_all);
  tb.checker().check_memory([&](uint64_t line) { return tb.memory_line(line); });
  run_exact(tb, runner, rng, mix, lines, {0, 1}, 40);
  MaintCommand inval_all;
  inval_all.op = MaintOp::kInvalidateAll;
  runner.maintain(inval_all);
  run_exact(tb, runner, rng, mix, lines, {0, 1}, 40);
  MaintCommand clean_inval_all;
  clean_inval_all.op = MaintOp::kCleanInvalidateAll;
  runner.maintain(clean_inval_all);
  run_exact(tb, runner, rng, mix, lines, {0, 1}, 20);

  // A second cache command while one runs, and a reserved code, are refused
  if (tb.ok()) {
    model.maintain(clean_all);
    tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_CLEAN_ALL);
    tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_INVAL_ALL);
    uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    if (!(status & SFL_MAINT_STATUS_REFUSED) || !(status & SFL_MAINT_STATUS_CACHE_BUSY)) {
      tb.fail("MAINT_STATUS " + hex64(status) + " after a command written while CLEAN_ALL runs");
    }
    uint64_t start = tb.cycle();
    while (tb.ok() && !(tb.read_reg(SFL_MAINT_STATUS_OFFSET) & SFL_MAINT_STATUS_CACHE_DONE)) {
      if (tb.cycle() - start > 100000) tb.fail("CLEAN_ALL not done");
      tb.step(16);
    }
    check_reg(tb, "MAINT_CMD after a refused command", SFL_MAINT_CMD_OFFSET, SFL_MAINT_CLEAN_ALL);
    tb.write_reg(SFL_MAINT_STATUS_OFFSET, 0x3f);
    tb.write_reg(SFL_MAINT_CMD_OFFSET, 0xe);
    check_reg(tb, "MAINT_STATUS after a reserved code", SFL_MAINT_STATUS_OFFSET,
              SFL_MAINT_STATUS_REFUSED);
    tb.write_reg(SFL_MAINT_STATUS_OFFSET, 0x3f);
    run_exact(tb, runner, rng, mix, lines, {0, 1}, 30);
  }
  return tb.finish();
}

bool axi_errors(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  tb.timing() = fixed_memory();
  RefModel model;
  ExactRunner runner(tb, model);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();

  // A partial write whose fetch fails, then a read of the installed line
  Mix mix;
  uint64_t line = line_in_set(17, random_tag(rng));
  MeshRequest mesh;
  fill_request(rng, mix, kOpWritePartial, line, 0, mesh);
  mesh.byte_en = 0x00000000ffff00ffull;
  Request partial = to_request(mesh);
  partial.memory_read_error = true;
  runner.access(partial);
  fill_request(rng, mix, kOpRead, line, 0, mesh);
  runner.access(to_request(mesh));
  if (tb.error_reads().size() != 1) {
    tb.fail("expected one failed AXI read, saw " + std::to_string(tb.error_reads().size()));
  } else {
    check_reg(tb, "ERR_STATUS after a read error", SFL_ERR_STATUS_OFFSET, 1u << SFL_ERR_AXI_RD_ERR);
    check_reg(tb, "ERR_INFO after a read error", SFL_ERR_INFO_OFFSET,
              1u | (SFL_ERR_AXI_RD_ERR << 4) | (2u << 20));
    check_reg(tb, "ERR_ADDR_LO after a read error", SFL_ERR_ADDR_LO_OFFSET, uint32_t(line));
    check_reg(tb, "ERR_ADDR_HI after a read error", SFL_ERR_ADDR_HI_OFFSET, uint32_t(line >> 32));
    check_reg(tb, "ERR_ID after a read error", SFL_ERR_ID_OFFSET, tb.error_reads()[0].second);
    if (!tb.irq()) tb.fail("slice_irq low after an AXI read error");
  }

  // A read miss whose fetch fails
  uint64_t second = line_in_set(18, random_tag(rng));
  fill_request(rng, mix, kOpRead, second, 1, mesh);
  Request failing = to_request(mesh);
  failing.memory_read_error = true;
  runner.access(failing);
  runner.access(to_request(mesh));

  // A clean whose write-back fails
  uint64_t third = line_in_set(19, random_tag(rng));
  fill_request(rng, mix, kOpWriteFull, third, 1, mesh);
  runner.access(to_request(mesh));
  tb.force_write_error(third);
  MaintCommand clean;
  clean.op = MaintOp::kCleanAddr;
  clean.line_addr = third;
  runner.maintain(clean);
  check_reg(tb, "ERR_STATUS after read and write errors", SFL_ERR_STATUS_OFFSET,
            (1u << SFL_ERR_AXI_RD_ERR) | (1u << SFL_ERR_AXI_WR_ERR));
  check_reg(tb, "ERR_INFO overflow", SFL_ERR_INFO_OFFSET, 3u | (SFL_ERR_AXI_RD_ERR << 4), 0xf3);
  tb.write_reg(SFL_ERR_STATUS_OFFSET, 0x3ffe);
  tb.write_reg(SFL_ERR_INFO_OFFSET, 1);
  check_reg(tb, "ERR_STATUS after clearing", SFL_ERR_STATUS_OFFSET, 0);
  check_reg(tb, "ERR_INFO after clearing", SFL_ERR_INFO_OFFSET, 0);
  tb.step(2);
  if (tb.irq()) tb.fail("slice_irq high after clearing ERR_STATUS");

  // Random traffic with injected errors
  if (tb.ok()) {
    tb.timing() = MemoryTiming{};
    tb.timing().read_error = 0.04;
    tb.timing().write_error = 0.04;
    auto lines = std::make_shared<std::vector<uint64_t>>(
        lines_in_sets(rng, {100, 200, 300, 400, 500, 600, 700, 800}, 30));
    Mix traffic;
    four_requesters(tb, lines, traffic, 400);
    run_agents(tb, 400000);
    uint32_t status = tb.read_reg(SFL_ERR_STATUS_OFFSET);
    uint32_t expected = (tb.read_errors_sent() ? 1u << SFL_ERR_AXI_RD_ERR : 0) |
                        (tb.write_errors_sent() ? 1u << SFL_ERR_AXI_WR_ERR : 0);
    if (status != expected) {
      tb.fail("ERR_STATUS " + hex64(status) + " after random errors, expected " + hex64(expected));
    }
    if (tb.irq() != (expected != 0)) tb.fail("slice_irq does not follow ERR_STATUS");
  }
  return tb.finish();
}

bool rr_stray_beat(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  if (!tb.wait_init()) return tb.finish();
  tb.inject_stray_r(5);
  tb.step(20);
  check_reg(tb, "ERR_STATUS after a stray R beat", SFL_ERR_STATUS_OFFSET, 1u << SFL_ERR_AXI_STRAY);
  check_reg(tb, "ERR_INFO after a stray R beat", SFL_ERR_INFO_OFFSET, 1u | (SFL_ERR_AXI_STRAY << 4));
  check_reg(tb, "ERR_ID after a stray R beat", SFL_ERR_ID_OFFSET, 5);
  if (!tb.irq()) tb.fail("slice_irq low after a stray beat");
  tb.inject_stray_b(9);
  tb.step(20);
  check_reg(tb, "ERR_INFO after a stray B beat", SFL_ERR_INFO_OFFSET,
            3u | (SFL_ERR_AXI_STRAY << 4));
  tb.write_reg(SFL_ERR_INFO_OFFSET, 1);
  tb.inject_stray_b(9);
  tb.step(20);
  check_reg(tb, "ERR_INFO after a stray B beat", SFL_ERR_INFO_OFFSET,
            1u | (SFL_ERR_AXI_STRAY << 4) | (1u << 22));
  check_reg(tb, "ERR_ID after a stray B beat", SFL_ERR_ID_OFFSET, 9);

  // Traffic after the stray beats is unaffected
  Mix mix;
  auto lines = std::make_shared<std::vector<uint64_t>>(random_lines(tb.rng(), 200));
  four_requesters(tb, lines, mix, 200);
  run_agents(tb, 200000);
  return tb.finish();
}

bool rr_reset_mid_traffic(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  auto lines = std::make_shared<std::vector<uint64_t>>(mixed_lines(rng, 400, 16, 28));
  Mix mix;
  four_requesters(tb, lines, mix, 100000, 0.7);
  const unsigned low_cycles[] = {5, 1, 40};
  for (unsigned round = 0; round < 3 && tb.ok(); ++round) {
    tb.step(1500 + unsigned(rng.below(2500)));
    if (tb.outstanding() == 0 || tb.axi_in_flight() == 0) {
      tb.fail("reset round " + std::to_string(round) + " found no traffic in flight");
    }
    tb.reset(low_cycles[round], true);

    // First cycle after reset
    check_reg(tb, "STATUS in the first cycle after reset", SFL_STATUS_OFFSET, 0);
    check_reg(tb, "ERR_STATUS after reset", SFL_ERR_STATUS_OFFSET, 0);
    check_reg(tb, "OCCUPANCY[0] after reset", SFL_OCCUPANCY_OFFSET(0), 0);
    check_reg(tb, "MISS_COUNT[1] after reset", SFL_MISS_COUNT_OFFSET(1), 0);
    // Directed requests go out in the cycle after the first credit pulse
    MeshRequest first;
    fill_request(rng, mix, kOpWriteFull, (*lines)[0], 0, first);
    tb.send(first);
    fill_request(rng, mix, kOpRead, (*lines)[0], 1, first);
    tb.send(first);
    tb.rsp_log.clear();
    tb.keep_logs = true;
    if (!tb.wait_init()) break;
    bool early = false;
    unsigned directed = 0;
    uint64_t start = tb.cycle();
    while (directed < 2 && tb.cycle() - start < 20000 && tb.ok()) {
      tb.step();
      for (const MeshResponse& response : tb.rsp_log) {
        if ((response.txn_id >> kAgentIdBits) != kDirectAgent) continue;
        ++directed;
        early = early || response.accept_cycle == tb.first_credit_cycle() + 1;
      }
      tb.rsp_log.clear();
    }
    tb.keep_logs = false;
    if (!early) tb.fail("no request accepted in the first cycle a credit allowed");
  }
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued + 300;
  run_agents(tb, 200000);
  return tb.finish();
}

bool commit_under_traffic(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::vector<unsigned> sets;
  for (unsigned i = 0; i < 24; ++i) sets.push_back(unsigned(rng.below(2048)));
  auto lines = std::make_shared<std::vector<uint64_t>>(lines_in_sets(rng, sets, 24));
  Mix mix;
  four_requesters(tb, lines, mix, 900, 0.7);
  tb.add_agent(stash_agent(4, lines, 400));
  unsigned commits = 0;
  while (!tb.agents_done() && tb.ok()) {
    tb.step(100 + unsigned(rng.below(300)));
    for (unsigned p = 0; p < 5; ++p) {
      uint32_t mask = uint32_t(rng.next() & 0xffff);
      tb.write_reg(SFL_WAY_MASK_OFFSET(p), mask ? mask : 0x1);
      const uint32_t maxima[] = {0xffff, 200, 40, 0};
      tb.write_reg(SFL_QUOTA_OFFSET(p), uint32_t(rng.below(3) * 10) | (maxima[rng.below(4)] << 16));
    }
    tb.write_reg(SFL_PART_GROUP_OFFSET, uint32_t(rng.next()));
    tb.write_reg(SFL_POLICY_OFFSET, uint32_t(rng.below(3)) | uint32_t(rng.below(2) << 2) |
                                        uint32_t(rng.below(16) << 4) | uint32_t(rng.below(2) << 8));
    tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
    tb.step(7);
    if (tb.read_reg(SFL_STATUS_OFFSET) & SFL_STATUS_COMMIT_PENDING) {
      tb.fail("STATUS.COMMIT_PENDING set 8 cycles after the commit write");
    }
    ++commits;
  }
  std::printf("%u commits under traffic\n", commits);
  tb.wait_idle();
  return tb.finish();
}


// Occupancy of a partition at its maximum never grows
bool rr_max_quota(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  const uint16_t maximum[4] = {0xffff, 0xffff, 20, 0};
  for (unsigned p = 2; p < 4; ++p) tb.write_reg(SFL_QUOTA_OFFSET(p), uint32_t(maximum[p]) << 16);
  tb.write_reg(SFL_WAY_MASK_OFFSET(1), 0x000f);
  tb.write_reg(SFL_QUOTA_OFFSET(1), 6);
  tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  auto lines = std::make_shared<std::vector<uint64_t>>(mixed_lines(rng, 200, 8, 30));
  Mix mix;
  four_requesters(tb, lines, mix, 600, 0.7);
  while (!tb.agents_done() && tb.ok()) {
    tb.step(200);
    for (unsigned p = 2; p < 4; ++p) {
      uint32_t occupancy = tb.read_reg(SFL_OCCUPANCY_OFFSET(p));
      if (occupancy > maximum[p]) {
        tb.fail("OCCUPANCY[" + std::to_string(p) + "] " + std::to_string(occupancy) +
                " above its maximum " + std::to_string(maximum[p]));
      }
    }
  }
  tb.wait_idle();
  return tb.finish();
}

// Back-to-back write hits beside fills that carry write targets
bool rr_fill_port_starvation(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  tb.timing() = fixed_memory();
  tb.set_max_request_age(8000);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  auto resident = std::make_shared<std::vector<uint64_t>>(random_lines(rng, 256));
  Mix fill;
  fill.read = fill.partial = fill.stash = 0.0;
  fill.write = 1.0;
  for (uint64_t line : *resident) {
    MeshRequest request;
    fill_request(rng, fill, kOpWriteFull, line, 0, request);
    tb.send(request);
  }
  tb.wait_idle();
  Mix hits;
  hits.read = 0.0;
  hits.write = 0.5;
  hits.partial = 0.5;
  hits.stash = 0.0;
  for (uint8_t p = 0; p < 3; ++p) {
    tb.add_agent(requester("writer" + std::to_string(p), p, resident, hits, 1500, 1.0));
  }
  auto missing = std::make_shared<std::vector<uint64_t>>(random_lines(rng, 4000));
  Mix joins;
  joins.read = 0.3;
  joins.write = 0.0;
  joins.partial = 0.7;
  joins.stash = 0.0;
  tb.add_agent(requester("joiner", 3, missing, joins, 600, 0.3));
  run_agents(tb, 200000);
  return tb.finish();
}

// More misses and dirty victims than MSHRs and write-back entries
bool rr_oldest_starvation(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  tb.timing().latency_min = 300;
  tb.timing().latency_max = 400;
  tb.set_max_request_age(12000);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  auto lines = std::make_shared<std::vector<uint64_t>>(mixed_lines(rng, 3000, 16, 40));
  Mix mix;
  mix.read = 0.5;
  mix.write = 0.3;
  mix.partial = 0.2;
  mix.stash = 0.0;
  four_requesters(tb, lines, mix, 800, 1.0);
  run_agents(tb, 400000);
  return tb.finish();
}

// Random masks, quotas, groups and policies committed between single requests,
// with a way flush-and-disable and enable among them
bool exact_reconfig(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  RefModel model;
  ExactRunner runner(tb, model);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::vector<uint64_t> lines = lines_in_sets(rng, {0, 32, 2, 34, 77, 1500}, 24);
  Mix mix;
  mix.read = 0.55;
  mix.write = 0.15;
  mix.partial = 0.15;
  mix.stash = 0.15;
  mix.signatures = 4;
  for (unsigned round = 0; round < 8 && tb.ok(); ++round) {
    Config& shadow = model.shadow();
    for (unsigned p = 0; p < 4; ++p) {
      uint16_t mask = uint16_t(rng.next());
      shadow.way_mask[p] = rng.below(3) == 0 ? 0xffff : (mask ? mask : 0x8000);
      const uint16_t minima[] = {0, 4, 10, 30};
      const uint16_t maxima[] = {0xffff, 40, 12, 3};
      shadow.quota_min[p] = minima[rng.below(4)];
      shadow.quota_max[p] = maxima[rng.below(4)];
      shadow.part_group[p] = uint8_t(rng.below(4));
    }
    shadow.policy_mode = uint8_t(rng.below(3));
    shadow.bypass_enable = rng.below(2);
    shadow.stash_override = rng.below(2);
    shadow.stash_partition = uint8_t(rng.below(4));
    runner.commit();
    if (round == 3) {
      MaintCommand disable;
      disable.op = MaintOp::kWayDisable;
      disable.way = 2;
      runner.maintain(disable);
      check_reg(tb, "WAY_STATUS after WAY_DISABLE", SFL_WAY_STATUS_OFFSET, 1u << 2);
    }
    if (round == 6) {
      MaintCommand enable;
      enable.op = MaintOp::kWayEnable;
      enable.way = 2;
      runner.maintain(enable);
      check_reg(tb, "WAY_STATUS after WAY_ENABLE", SFL_WAY_STATUS_OFFSET, 0);
    }
    if (!run_exact(tb, runner, rng, mix, lines, {0, 1, 2, 3}, 70)) {
      tb.fail("exact comparison failed in round " + std::to_string(round));
    }
  }
  return tb.finish();
}

// A write or read joins a fetch at every offset around its R beat while other
// misses keep reallocating MSHRs
bool dr2_join_vs_claim(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  tb.timing() = fixed_memory();
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  auto background = std::make_shared<std::vector<uint64_t>>(random_lines(rng, 20000));
  Mix reads;
  reads.read = 1.0;
  reads.write = reads.partial = reads.stash = 0.0;
  tb.add_agent(requester("background", 3, background, reads, ~0ull, 0.15));
  Mix mix;
  for (unsigned offset = 100; offset < 150 && tb.ok(); ++offset) {
    uint64_t line = rng.below(1ull << kLineAddrBits);
    MeshRequest request;
    fill_request(rng, mix, kOpRead, line, 0, request);
    tb.send(request);
    tb.step(offset);
    fill_request(rng, mix, offset % 2 ? kOpWritePartial : kOpRead, line, 1, request);
    tb.send(request);
    fill_request(rng, mix, kOpRead, line, 2, request);
    tb.send(request);
    tb.step(200);
  }
  tb.agent(0).limit = tb.agent(0).issued;
  tb.wait_idle();
  return tb.finish();
}

bool mesh_protocol_errors(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  Mix mix;
  uint64_t line = rng.below(1ull << kLineAddrBits);

  // Unknown opcode
  MeshRequest request;
  fill_request(rng, mix, kOpRead, line, 0, request);
  request.opcode = 5;
  tb.rsp_log.clear();
  tb.keep_logs = true;
  tb.send(request);
  tb.wait_quiet(8);
  tb.keep_logs = false;
  if (tb.rsp_log.size() == 1) {
    check_reg(tb, "ERR_STATUS after an unknown opcode", SFL_ERR_STATUS_OFFSET,
              1u << SFL_ERR_MESH_OPCODE);
    check_reg(tb, "ERR_INFO after an unknown opcode", SFL_ERR_INFO_OFFSET,
              1u | (SFL_ERR_MESH_OPCODE << 4) | (5u << 25));
    check_reg(tb, "ERR_ADDR_LO after an unknown opcode", SFL_ERR_ADDR_LO_OFFSET, uint32_t(line));
    check_reg(tb, "ERR_ADDR_HI after an unknown opcode", SFL_ERR_ADDR_HI_OFFSET, uint32_t(line >> 32));
    check_reg(tb, "ERR_ID after an unknown opcode", SFL_ERR_ID_OFFSET, tb.rsp_log[0].txn_id);
  } else {
    tb.fail("unknown opcode got " + std::to_string(tb.rsp_log.size()) + " responses");
  }
  tb.write_reg(SFL_ERR_STATUS_OFFSET, 0x3ffe);
  tb.write_reg(SFL_ERR_INFO_OFFSET, 1);

  // A write-data flit with the wrong ID is recorded and its data used
  fill_request(rng, mix, kOpWriteFull, line, 0, request);
  tb.corrupt_next_wdata_id();
  tb.send(request);
  tb.wait_quiet(8);
  fill_request(rng, mix, kOpRead, line, 0, request);
  tb.send(request);
  tb.wait_quiet(8);
  check_reg(tb, "ERR_STATUS after a write-data ID mismatch", SFL_ERR_STATUS_OFFSET,
            1u << SFL_ERR_MESH_WDATA_ID);
  check_reg(tb, "ERR_INFO after a write-data ID mismatch", SFL_ERR_INFO_OFFSET,
            1u | (SFL_ERR_MESH_WDATA_ID << 4));
  tb.write_reg(SFL_ERR_STATUS_OFFSET, 0x3ffe);
  tb.write_reg(SFL_ERR_INFO_OFFSET, 1);

  // More than 255 unspent response credits
  tb.grant_rsp_credits(300);
  tb.step(400);
  check_reg(tb, "ERR_STATUS after too many response credits", SFL_ERR_STATUS_OFFSET,
            1u << SFL_ERR_MESH_RSP_CREDIT);
  if (!tb.irq()) tb.fail("slice_irq low after a mesh protocol error");
  tb.write_reg(SFL_IRQ_ENABLE_OFFSET, 0);
  tb.step(2);
  if (tb.irq()) tb.fail("slice_irq high with IRQ_ENABLE clear");
  tb.write_reg(SFL_IRQ_ENABLE_OFFSET, SFL_IRQ_ENABLE_RESET);

  // Traffic is unaffected
  auto lines = std::make_shared<std::vector<uint64_t>>(mixed_lines(rng, 100, 4, 20));
  four_requesters(tb, lines, mix, 150);
  run_agents(tb, 100000);
  return tb.finish();
}

// The scrubber and timed sampler rotations from reset on, beside traffic,
// find nothing wrong and change no data
bool dr11_scrub_after_reset(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  tb.write_reg(SFL_SCRUB_INTERVAL_OFFSET, 1);
  if (!tb.wait_init()) return tb.finish();
  tb.step(3000);
  check_reg(tb, "ERR_STATUS after scrubbing an empty cache", SFL_ERR_STATUS_OFFSET, 0);
  tb.write_reg(SFL_SCRUB_INTERVAL_OFFSET, 7);
  tb.write_reg(SFL_SAMPLER_INTERVAL_OFFSET, 600);
  Mix mix;
  auto lines = std::make_shared<std::vector<uint64_t>>(mixed_lines(tb.rng(), 300, 8, 24));
  four_requesters(tb, lines, mix, 500);
  run_agents(tb, 200000);
  tb.write_reg(SFL_SCRUB_INTERVAL_OFFSET, 0);
  tb.write_reg(SFL_SAMPLER_INTERVAL_OFFSET, 0);
  check_reg(tb, "ERR_STATUS after scrubbing under traffic", SFL_ERR_STATUS_OFFSET, 0);
  check_reg(tb, "CE_TAG_COUNT after scrubbing", SFL_CE_TAG_COUNT_OFFSET, 0);
  check_reg(tb, "CE_DATA_COUNT after scrubbing", SFL_CE_DATA_COUNT_OFFSET, 0);
  uint32_t key = tb.read_reg(SFL_SAMPLER_KEY_OFFSET);
  if (key == 0) tb.fail("SAMPLER_KEY still 0 after timed rotations");
  return tb.finish();
}

// PERFORMANCE
void preload(TopTb& tb, const std::vector<uint64_t>& lines) {
  Mix mix;
  for (uint64_t line : lines) {
    MeshRequest request;
    fill_request(tb.rng(), mix, kOpWriteFull, line, 0, request);
    tb.send(request);
  }
  tb.wait_idle(400000);
}

// Lines with at most 12 in any set, or the whole cache, so none is evicted
std::vector<uint64_t> resident_lines(Rng& rng, size_t count) {
  std::vector<uint64_t> lines;
  std::vector<unsigned> per_set(1u << kSetBits, 0);
  while (lines.size() < count) {
    unsigned set = unsigned(rng.below(1u << kSetBits));
    if (per_set[set] >= (count > (12u << kSetBits) ? kWays : 12)) continue;
    ++per_set[set];
    lines.push_back(line_in_set(set, random_tag(rng)));
  }
  return lines;
}

Agent hit_requester(uint8_t partition, std::shared_ptr<const std::vector<uint64_t>> lines,
                    bool reads_only = false) {
  Mix mix;
  mix.read = 2.0 / 3.0;
  mix.write = reads_only ? 0.0 : 1.0 / 6.0;
  mix.partial = reads_only ? 0.0 : 1.0 / 6.0;
  mix.stash = 0.0;
  Agent agent = requester("hits" + std::to_string(partition), partition, lines, mix, ~0ull, 1.0);
  agent.max_outstanding = 256;
  return agent;
}

// Accepted requests per cycle over a window of hits to resident lines
double hit_rate(const CaseArgs& args, const std::string& name, size_t resident, bool* good) {
  TopTb tb(name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  if (!tb.wait_init()) {
    *good = tb.finish();
    return 0.0;
  }
  auto lines = std::make_shared<std::vector<uint64_t>>(resident_lines(tb.rng(), resident));
  preload(tb, *lines);
  for (uint8_t p = 0; p < 4; ++p) tb.add_agent(hit_requester(p, lines));
  tb.step(500);
  uint64_t accepted = tb.accepted();
  uint64_t reads = tb.ar_count();
  uint64_t starved = tb.credit_starved_cycles();
  uint64_t data_starved = tb.wdata_starved_cycles();
  const unsigned window = 10000;
  tb.step(window);
  double rate = double(tb.accepted() - accepted) / window;
  std::printf("%zu resident lines: mesh held no request credit in %.1f%% and no write-data credit "
              "for a waiting flit in %.1f%% of the window\n",
              resident, 100.0 * double(tb.credit_starved_cycles() - starved) / window,
              100.0 * double(tb.wdata_starved_cycles() - data_starved) / window);
  if (tb.ar_count() != reads) tb.fail("AXI reads during an all-hit window");
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued;
  *good = tb.finish();
  return rate;
}

// The target does not fix how many lines are resident, so both runs must
// meet it: 4,096 lines (two ways per set in use), where partial-write hits
// conflict on way banks, and the full cache.
bool perf_hit_throughput(const CaseArgs& args) {
  bool sparse_good = false;
  bool full_good = false;
  double sparse = hit_rate(args, args.name + "_4096", 4096, &sparse_good);
  double full = hit_rate(args, args.name + "_full", uint64_t(16) << kSetBits, &full_good);
  std::printf("FIGURE hit_throughput_requests_per_cycle %.3f (target >= 0.95)\n", sparse);
  std::printf("FIGURE hit_throughput_full_cache_requests_per_cycle %.3f (target >= 0.95)\n", full);
  if (sparse < 0.95) std::printf("ERROR hit throughput below 0.95 requests per cycle\n");
  if (full < 0.95) std::printf("ERROR full-cache hit throughput below 0.95 requests per cycle\n");
  return sparse_good && full_good && sparse >= 0.95 && full >= 0.95;
}

bool perf_read_hit_latency(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  if (!tb.wait_init()) return tb.finish();
  std::vector<uint64_t> lines = resident_lines(tb.rng(), 16);
  preload(tb, lines);
  unsigned worst = 0;
  double total = 0;
  unsigned count = 0;
  for (unsigned i = 0; i < 32 && tb.ok(); ++i) {
    tb.wait_quiet(20);
    tb.rsp_log.clear();
    tb.keep_logs = true;
    uint64_t reads = tb.ar_count();
    MeshRequest request;
    Mix mix;
    fill_request(tb.rng(), mix, kOpRead, lines[i % lines.size()], uint8_t(i % 4), request);
    tb.send(request);
    tb.wait_idle();
    tb.keep_logs = false;
    if (tb.rsp_log.size() != 1 || tb.ar_count() != reads) {
      tb.fail("idle read was not a single hit");
      continue;
    }
    unsigned latency = unsigned(tb.rsp_log[0].cycle - tb.rsp_log[0].accept_cycle);
    worst = std::max(worst, latency);
    total += latency;
    ++count;
  }
  tb.figure("read_hit_latency_cycles_max", worst, "<= 14");
  tb.figure("read_hit_latency_cycles_mean", count ? total / count : 0, "<= 14");
  if (worst > 14) tb.fail("idle read-hit latency above 14 cycles");
  return tb.finish();
}

Agent stream_requester(uint8_t partition, std::shared_ptr<uint64_t> next, uint64_t base,
                       uint8_t opcode) {
  Agent agent;
  agent.name = "stream" + std::to_string(partition);
  agent.rate = 1.0;
  agent.max_outstanding = 256;
  agent.generate = [next, base, partition, opcode](Rng& rng, MeshRequest& request) {
    Mix mix;
    fill_request(rng, mix, opcode, base + (*next)++, partition, request);
  };
  return agent;
}

// Successive new lines after one pass over the capacity, so every victim is valid
bool stream_case(const CaseArgs& args, bool dirty) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  if (!tb.wait_init()) return tb.finish();
  const uint64_t base = 0x4000000;
  const uint64_t capacity = uint64_t(kWays) << kSetBits;
  const uint64_t measured = 16384;
  auto next = std::make_shared<uint64_t>(0);

  // Fill pass
  uint8_t fill_opcode = dirty ? kOpWriteFull : kOpRead;
  for (uint8_t p = 0; p < 4; ++p) tb.add_agent(stream_requester(p, next, base, fill_opcode));
  while (*next < capacity && tb.ok()) tb.step();
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued;
  tb.wait_idle(400000);
  tb.clear_agents();

  // Measured pass
  for (uint8_t p = 0; p < 4; ++p) tb.add_agent(stream_requester(p, next, base, kOpRead));
  uint64_t start_cycle = tb.cycle();
  uint64_t start_responses = tb.responses();
  uint64_t writes = tb.aw_count();
  while (*next < capacity + measured && tb.ok()) tb.step();
  uint64_t cycles = tb.cycle() - start_cycle;
  uint64_t answered = tb.responses() - start_responses;
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued;
  double bandwidth = cycles ? 64.0 * double(answered) / double(cycles) : 0.0;
  std::printf("%llu reads answered in %llu cycles, %llu AXI writes\n", (unsigned long long)answered,
              (unsigned long long)cycles, (unsigned long long)(tb.aw_count() - writes));
  if (dirty && tb.aw_count() - writes < answered / 2) tb.fail("victims were not dirty");
  tb.figure(dirty ? "stream_dirty_bytes_per_cycle" : "stream_clean_bytes_per_cycle", bandwidth,
            ">= 30");
  if (bandwidth < 30.0) tb.fail("streaming miss bandwidth below 30 bytes per cycle");
  return tb.finish();
}

bool perf_stream_miss(const CaseArgs& args) { return stream_case(args, false); }
bool perf_stream_dirty(const CaseArgs& args) { return stream_case(args, true); }

// Accepted requests and responses in a window of saturating read hits, with
// or without commits
struct Window {
  uint64_t accepted = 0;
  uint64_t responses = 0;
};

Window commit_window(const CaseArgs& args, unsigned commits, bool* good) {
  Window counts;
  TopTb tb(args.name + (commits ? "_with_commits" : "_reference"), args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  if (!tb.wait_init()) {
    *good = tb.finish();
    return counts;
  }
  auto lines = std::make_shared<std::vector<uint64_t>>(resident_lines(tb.rng(), 1024));
  preload(tb, *lines);
  tb.wait_quiet(20);
  for (uint8_t p = 0; p < 4; ++p) tb.add_agent(hit_requester(p, lines, true));
  tb.step(300);
  uint64_t accepted = tb.accepted();
  uint64_t responses = tb.responses();
  for (unsigned i = 0; i < 5; ++i) {
    uint64_t until = tb.cycle() + 400;
    if (i < commits) tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
    while (tb.cycle() < until) tb.step();
  }
  counts.accepted = tb.accepted() - accepted;
  counts.responses = tb.responses() - responses;
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued;
  *good = tb.finish();
  return counts;
}

// Request credits hide a short issue stall from acceptance, so the responses
// lost in the window are reported beside the accepted requests lost.
bool perf_commit_bubbles(const CaseArgs& args) {
  bool reference_good = false;
  bool commit_good = false;
  Window reference = commit_window(args, 0, &reference_good);
  Window with_commits = commit_window(args, 5, &commit_good);
  double accepted_lost = (double(reference.accepted) - double(with_commits.accepted)) / 5.0;
  double responses_lost = (double(reference.responses) - double(with_commits.responses)) / 5.0;
  std::printf("accepted %llu and answered %llu without, accepted %llu and answered %llu with 5 commits\n",
              (unsigned long long)reference.accepted, (unsigned long long)reference.responses,
              (unsigned long long)with_commits.accepted, (unsigned long long)with_commits.responses);
  std::printf("FIGURE commit_bubbles_accepted_lost_per_commit %.3f (target <= 4)\n", accepted_lost);
  std::printf("FIGURE commit_bubbles_responses_lost_per_commit %.3f (target <= 4)\n", responses_lost);
  bool good = reference_good && commit_good && accepted_lost <= 4.0 && responses_lost <= 4.0;
  if (accepted_lost > 4.0 || responses_lost > 4.0) std::printf("ERROR commit cost above 4 bubbles\n");
  return good;
}

// Flush-and-disable of one way in a full cache under half load
bool perf_way_disable(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.timing().latency_min = 80;
  tb.timing().latency_max = 400;
  if (!tb.wait_init()) return tb.finish();
  const uint64_t base = 0x8000000;
  const uint64_t capacity = uint64_t(kWays) << kSetBits;

  // Every third line written, so a third of the cache is dirty
  Mix mix;
  for (uint64_t i = 0; i < capacity && tb.ok(); ++i) {
    MeshRequest request;
    fill_request(tb.rng(), mix, i % 3 == 0 ? kOpWriteFull : kOpRead, base + i, 0, request);
    tb.send(request);
    while (tb.direct_pending() > 64 && tb.ok()) tb.step();
  }
  tb.wait_idle(400000);

  auto lines = std::make_shared<std::vector<uint64_t>>();
  for (uint64_t i = 0; i < capacity + capacity / 8; ++i) lines->push_back(base + i);
  Mix traffic;
  traffic.read = 0.5;
  traffic.write = 0.25;
  traffic.partial = 0.25;
  traffic.stash = 0.0;
  four_requesters(tb, lines, traffic, ~0ull, 0.125);
  tb.step(1000);
  const unsigned way = 5;
  tb.write_reg(SFL_MAINT_ARG_OFFSET, way << SFL_MAINT_ARG_WAY_SHIFT);
  uint64_t start = tb.cycle();
  tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_WAY_DISABLE);
  uint64_t done = 0;
  while (tb.ok() && tb.cycle() - start < 200000) {
    uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    if (status & SFL_MAINT_STATUS_REFUSED) tb.fail("WAY_DISABLE refused");
    if (status & SFL_MAINT_STATUS_CACHE_DONE) {
      done = tb.cycle();
      break;
    }
  }
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued;
  tb.wait_idle();
  if (!done) tb.fail("WAY_DISABLE not done after 200000 cycles");
  check_reg(tb, "WAY_STATUS after WAY_DISABLE", SFL_WAY_STATUS_OFFSET, 1u << way);
  tb.figure("way_disable_cycles", double(done - start), "<= 10000");
  if (done && done - start > 10000) tb.fail("way flush-and-disable above 10000 cycles");

  // Nothing written was lost with the way
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, 0x3f);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_CLEAN_ALL);
  start = tb.cycle();
  while (tb.ok() && !(tb.read_reg(SFL_MAINT_STATUS_OFFSET) & SFL_MAINT_STATUS_CACHE_DONE)) {
    if (tb.cycle() - start > 200000) {
      tb.fail("CLEAN_ALL not done");
      break;
    }
    tb.step(64);
  }
  tb.wait_idle();
  tb.checker().check_memory([&](uint64_t line) { return tb.memory_line(line); });
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, 0x3f);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_WAY_ENABLE);
  tb.step(64);
  check_reg(tb, "WAY_STATUS after WAY_ENABLE", SFL_WAY_STATUS_OFFSET, 0);
  return tb.finish();
}

// DIRECTED REVIEW CASES
constexpr unsigned kTrainingSignatures = 64;
constexpr unsigned kRaceSets = 512;
constexpr unsigned kRacePerSet = 6;

unsigned set_of(uint64_t line) { return unsigned((line ^ (line >> kSetBits)) & kSetMask); }

bool wait_for(TopTb& tb, const std::function<bool()>& done, uint64_t limit, const std::string& what) {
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

// Writes the arguments and the command, then polls for its done bit
bool run_command(TopTb& tb, uint32_t code, uint32_t arg, uint64_t limit = 200000) {
  bool predictor = code == SFL_MAINT_PRED_FLUSH || code == SFL_MAINT_SAMPLER_ROTATE;
  uint32_t done_bit = predictor ? SFL_MAINT_STATUS_PRED_DONE : SFL_MAINT_STATUS_CACHE_DONE;
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, done_bit | SFL_MAINT_STATUS_REFUSED);
  tb.write_reg(SFL_MAINT_ARG_OFFSET, arg);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, code);
  uint64_t start = tb.cycle();
  while (tb.ok()) {
    uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    if (status & SFL_MAINT_STATUS_REFUSED) {
      tb.fail("maintenance command " + hex64(code) + " refused");
      return false;
    }
    if (status & done_bit) return true;
    if (tb.cycle() - start > limit) {
      tb.fail("maintenance command " + hex64(code) + " not done after " + std::to_string(limit) +
              " cycles");
      return false;
    }
    tb.step(8);
  }
  return false;
}

MeshRequest directed(Rng& rng, uint8_t opcode, uint64_t line, uint8_t partition, uint64_t byte_en = kAllBytes) {
  Mix mix;
  mix.prefetch = 0.0;
  MeshRequest request;
  fill_request(rng, mix, opcode, line, partition, request);
  if (opcode == kOpWritePartial) request.byte_en = byte_en;
  return request;
}

// A partial write of X in P1 while X's fill frees the only MSHR and a miss to
// Z, one cycle ahead of it, takes that MSHR. The other 63 MSHRs are held by
// fetches whose R beats stay in memory. The release of X's R beat is swept
// against the two requests.
bool dr1_mshr_realloc(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.timing().latency_min = tb.timing().latency_max = 16;
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();

  std::vector<uint64_t> held = random_lines(rng, 63);
  for (uint64_t line : held) {
    tb.hold_read(line);
    tb.send(directed(rng, kOpRead, line, 3));
  }
  uint64_t reads_before = tb.ar_count();
  wait_for(tb, [&] { return tb.ar_count() == reads_before + 63 && tb.outstanding() == 63; }, 4000,
           "63 held fetches");
  size_t background = tb.outstanding();

  std::set<uint64_t> read_only;
  tb.keep_logs = true;
  unsigned rounds = 0;
  for (int delay = -8; delay < 32 && tb.ok(); ++delay) {
    unsigned set_x = unsigned(rng.below(1u << kSetBits));
    uint64_t x = line_in_set(set_x, random_tag(rng));
    uint64_t z = line_in_set(set_x ^ 0x155, random_tag(rng));
    read_only.insert(z);

    // X takes the last MSHR
    tb.hold_read(x);
    tb.send(directed(rng, kOpRead, x, 0));
    if (!wait_for(tb, [&] { return tb.read_pending(x); }, 200, "AR of X")) break;
    tb.step(4);
    uint64_t byte_en = rng.next() | 0xffull;
    if (delay < 0) {
      tb.release_read(x);
      tb.step(unsigned(-delay));
    }
    tb.send(directed(rng, kOpRead, z, 1));
    tb.send(directed(rng, kOpWritePartial, x, 0, byte_en));
    if (delay >= 0) {
      tb.step(unsigned(delay));
      tb.release_read(x);
    }
    wait_for(tb, [&] { return tb.outstanding() == background && tb.direct_pending() == 0; }, 3000,
             "round " + std::to_string(rounds) + " answered");

    // X holds the written bytes and Z memory data
    tb.send(directed(rng, kOpRead, x, 2));
    tb.send(directed(rng, kOpRead, z, 2));
    tb.step(2);
    wait_for(tb, [&] { return tb.outstanding() == background && tb.direct_pending() == 0; }, 3000,
             "read-back of round " + std::to_string(rounds));
    ++rounds;
  }
  for (uint64_t line : held) tb.release_read(line);
  tb.wait_idle();
  run_command(tb, SFL_MAINT_CLEAN_ALL, 0);
  tb.wait_idle();
  tb.keep_logs = false;
  for (const AxiWrite& write : tb.write_log) {
    if (read_only.count(write.line_addr)) {
      tb.fail("line Z " + hex64(write.line_addr) + ", only ever read, was written to memory");
    }
  }
  tb.checker().check_memory([&](uint64_t line) { return tb.memory_line(line); });
  std::printf("%u rounds swept\n", rounds);
  return tb.finish();
}

// Read hits and fills with one target, a read or a write, completing together
// while the mesh withholds response credits
bool dr4_hit_fill_mix(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.timing().latency_min = 40;
  tb.timing().latency_max = 90;
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  auto resident = std::make_shared<std::vector<uint64_t>>(resident_lines(rng, 768));
  preload(tb, *resident);
  tb.set_rsp_withhold(0.25);
  Mix hits;
  hits.read = 0.85;
  hits.write = 0.0;
  hits.partial = 0.15;
  hits.stash = 0.0;
  for (uint8_t p = 0; p < 3; ++p) {
    tb.add_agent(requester("hits" + std::to_string(p), p, resident, hits, 1500, 1.0));
  }
  // Each miss line is read again soon, mostly as a hit after its fill
  auto fresh = std::make_shared<uint64_t>(0);
  Agent misses;
  misses.name = "misses";
  misses.rate = 0.5;
  misses.limit = 1000;
  misses.generate = [fresh](Rng& rng, MeshRequest& request) {
    Mix mix;
    uint64_t n = *fresh;
    if (n > 8 && rng.below(3) == 0) {
      fill_request(rng, mix, kOpRead, 0x2000000 + 37 * (n - 1 - rng.below(8)), 3, request);
      return;
    }
    uint8_t opcode = rng.below(3) == 0 ? kOpWritePartial : kOpRead;
    fill_request(rng, mix, opcode, 0x2000000 + 37 * (*fresh)++, 3, request);
  };
  tb.add_agent(misses);
  uint64_t reads_before = tb.ar_count();
  run_agents(tb, 200000);
  if (tb.ar_count() - reads_before < 550) {
    tb.fail("only " + std::to_string(tb.ar_count() - reads_before) + " fills beside the hits");
  }

  // Bytes of write targets merged by fills reach memory
  tb.set_rsp_withhold(0.0);
  run_command(tb, SFL_MAINT_CLEAN_ALL, 0);
  tb.wait_idle();
  tb.checker().check_memory([&](uint64_t line) { return tb.memory_line(line); });
  return tb.finish();
}

// Back-to-back write misses of partition 2 to sets full of partition 1 lines,
// with partition 1 one line above its minimum. Exactly one may take a line of
// partition 1, the others are written through. The write-throughs show which
// one allocated, and the model then follows that order.
bool dr7_quota_boundary(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  RefModel model;
  ExactRunner runner(tb, model);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  const uint8_t owner = 1;
  const uint8_t taker = 2;
  model.shadow().policy_mode = kModeForceSrrip;
  runner.commit();

  std::vector<unsigned> sets;
  while (sets.size() < 9) {
    unsigned set = 40 + unsigned(rng.below(1900));
    if (std::find(sets.begin(), sets.end(), set) == sets.end()) sets.push_back(set);
  }
  std::vector<uint64_t> owned = lines_in_sets(rng, sets, kWays);
  for (uint64_t line : owned) runner.access(to_request(directed(rng, kOpWriteFull, line, owner)));

  std::vector<unsigned> full = sets;
  std::vector<uint64_t> taken;
  for (unsigned round = 0; round < 7 && tb.ok(); ++round) {
    model.shadow().quota_min[owner] = uint16_t(model.occupancy(owner) - 1);
    runner.commit();
    tb.wait_quiet(16);
    std::vector<MeshRequest> burst;
    for (unsigned k = 0; k < 3; ++k) {
      burst.push_back(directed(rng, kOpWriteFull, line_in_set(full[k], random_tag(rng)), taker));
    }
    tb.write_log.clear();
    tb.rsp_log.clear();
    tb.keep_logs = true;
    unsigned spacing = round % 4;
    for (const MeshRequest& request : burst) {
      tb.send(request);
      tb.step(1 + spacing);
    }
    tb.wait_quiet(16);
    tb.keep_logs = false;

    std::vector<size_t> allocated;
    for (size_t k = 0; k < burst.size(); ++k) {
      bool through = false;
      for (const AxiWrite& write : tb.write_log) through = through || write.line_addr == burst[k].line_addr;
      if (!through) allocated.push_back(k);
    }
    std::string where = "round " + std::to_string(round) + " spacing " + std::to_string(spacing);
    if (allocated.size() != 1) {
      tb.fail(where + ": " + std::to_string(allocated.size()) +
              " of 3 misses allocated with the owner one line above its minimum, expected 1");
      break;
    }
    std::vector<MemoryWrite> expected;
    std::vector<size_t> order = {allocated[0]};
    for (size_t k = 0; k < burst.size(); ++k) {
      if (k != allocated[0]) order.push_back(k);
    }
    for (size_t k : order) {
      Outcome out = model.access(to_request(burst[k]));
      expected.insert(expected.end(), out.memory_writes.begin(), out.memory_writes.end());
      if ((k == allocated[0]) != out.allocated) tb.fail(where + ": model outcome differs in order");
    }
    compare_axi_writes(tb, tb.write_log, expected, where);
    runner.compare_counters();
    check_reg(tb, "OCCUPANCY[1] at its minimum", SFL_OCCUPANCY_OFFSET(owner),
              model.shadow().quota_min[owner]);
    taken.push_back(burst[allocated[0]].line_addr);
    full.erase(full.begin() + long(allocated[0]));
  }

  // The model still follows the slice in these sets
  std::vector<uint64_t> lines = owned;
  lines.insert(lines.end(), taken.begin(), taken.end());
  Mix mix;
  mix.read = 0.5;
  mix.write = 0.3;
  mix.partial = 0.2;
  mix.stash = 0.0;
  if (tb.ok() && !run_exact(tb, runner, rng, mix, lines, {owner, taker}, 60)) {
    tb.fail("exact comparison failed");
  }
  return tb.finish();
}

// A predictor flush of group 1 while sampler training of that group runs.
// Before the flush its entries are low (flushed to 0 under the same traffic),
// and the flush writes 127. Training after the flush only sees misses of new
// lines, which train with 127 and keep 127. A stale update, read before the
// flush and written after it, leaves a low value. Probe reads into sets full
// of dirty lines with ETR up to 7 are then bypassed only with the value 127.
bool dr10_flush_during_training(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.timing().latency_min = tb.timing().latency_max = 60;
  RefModel model;
  ExactRunner runner(tb, model);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  model.shadow().policy_mode = kModeForceLearned;
  runner.commit();
  const unsigned group = 1;
  const unsigned signatures = kTrainingSignatures;

  // Training traffic into 16 sampled sets, every line new, partial tags unique per set
  std::vector<unsigned> sampled;
  for (unsigned set = 0; set < model.sets() && sampled.size() < 16; ++set) {
    if (model.sampler_slot(set) >= 0 && set % 3 == 0) sampled.push_back(set);
  }
  auto next = std::make_shared<uint64_t>(0);
  Agent trainer;
  trainer.name = "trainer";
  trainer.rate = 0.5;
  trainer.generate = [next, sampled](Rng& rng, MeshRequest& request) {
    uint64_t n = (*next)++;
    unsigned set = sampled[n % sampled.size()];
    uint64_t tag = 1 + n / sampled.size();
    Mix mix;
    mix.prefetch = 0.0;
    fill_request(rng, mix, kOpRead, line_in_set(set, tag), rng.below(2) ? 1 : 5, request);
    request.signature = uint16_t(rng.below(kTrainingSignatures));
  };
  tb.add_agent(trainer);
  tb.step(1600);
  for (unsigned round = 0; round < 4 && tb.ok(); ++round) {
    tb.write_reg(SFL_PRED_RESET_VALUE_OFFSET, 0);
    run_command(tb, SFL_MAINT_PRED_FLUSH, group << SFL_MAINT_ARG_GROUP_SHIFT);
    tb.step(200 + unsigned(rng.below(200)));
    tb.write_reg(SFL_PRED_RESET_VALUE_OFFSET, 127);
    tb.step(unsigned(rng.below(64)));
    run_command(tb, SFL_MAINT_PRED_FLUSH, group << SFL_MAINT_ARG_GROUP_SHIFT);
    tb.step(100 + unsigned(rng.below(100)));
  }
  std::printf("%llu training requests\n", (unsigned long long)*next);
  if (*next / sampled.size() >= 4095) tb.fail("partial tags of the training traffic no longer unique");
  tb.agent(0).limit = tb.agent(0).issued;
  tb.wait_idle();

  // The model holds group 1 at 127 and an empty cache and sampler
  model.set_predictor_reset_value(127);
  MaintCommand flush;
  flush.op = MaintOp::kPredictorFlush;
  flush.group = group;
  model.maintain(flush);
  MaintCommand invalidate;
  invalidate.op = MaintOp::kInvalidateAll;
  runner.maintain(invalidate);
  MaintCommand rotate;
  rotate.op = MaintOp::kSamplerRotate;
  runner.maintain(rotate);
  for (unsigned p = 0; p < kPartitions; ++p) {
    check_reg(tb, "OCCUPANCY[" + std::to_string(p) + "] after INVAL_ALL", SFL_OCCUPANCY_OFFSET(p), 0);
  }

  // Probe sets full of dirty lines inserted with ETR 7 by group 2
  flush.group = 2;
  runner.maintain(flush);
  std::vector<unsigned> probe_sets;
  for (unsigned set = 1000; probe_sets.size() < 6; set += 37) {
    if (model.sampler_slot(set) < 0 && std::find(sampled.begin(), sampled.end(), set) == sampled.end()) {
      probe_sets.push_back(set);
    }
  }
  for (uint64_t line : lines_in_sets(rng, probe_sets, kWays)) {
    runner.access(to_request(directed(rng, kOpWriteFull, line, 2)));
  }
  unsigned bypassed = 0;
  for (unsigned signature = 0; signature < signatures && tb.ok(); ++signature) {
    MeshRequest probe = directed(rng, kOpRead, line_in_set(probe_sets[signature % probe_sets.size()],
                                                           random_tag(rng)),
                                 signature % 2 ? 1 : 5);
    probe.signature = uint16_t(signature);
    if (!runner.access(to_request(probe))) {
      tb.fail("probe of predictor entry " + std::to_string(group * 512 + signature) +
              " differs from the model");
    }
    if (runner.last().bypass) ++bypassed;
  }
  if (bypassed != signatures) {
    tb.fail("model bypassed " + std::to_string(bypassed) + " of " + std::to_string(signatures) +
            " probes, so the probe does not tell a stale entry");
  }
  return tb.finish();
}

// RESET
// Registers written away from their reset values, then a reset with nothing in
// flight. APB is read in the first cycle after reset, a request flit sent
// without a credit during the sweep is dropped, and the first request goes out
// in the cycle after the first credit pulse.
bool reset_alone(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::vector<uint64_t> written = random_lines(rng, 24);
  for (uint64_t line : written) tb.send(directed(rng, kOpWriteFull, line, 0));
  tb.wait_idle();
  tb.write_reg(SFL_WAY_MASK_OFFSET(4), 0x0f0f);
  tb.write_reg(SFL_QUOTA_OFFSET(4), 0x00200004);
  tb.write_reg(SFL_POLICY_OFFSET, 0x1f2);
  tb.write_reg(SFL_PRED_RESET_VALUE_OFFSET, 99);
  tb.write_reg(SFL_IRQ_ENABLE_OFFSET, 0);
  tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  tb.inject_stray_b(4);
  tb.step(20);
  uint64_t writes_before = tb.aw_count();
  tb.wait_quiet(40);

  tb.reset(3, false);
  check_reg(tb, "STATUS in the first cycle after reset", SFL_STATUS_OFFSET, 0);
  check_reg(tb, "ERR_STATUS after reset", SFL_ERR_STATUS_OFFSET, 0);
  check_reg(tb, "ERR_INFO after reset", SFL_ERR_INFO_OFFSET, 0);
  check_reg(tb, "WAY_MASK[4] after reset", SFL_WAY_MASK_OFFSET(4), SFL_WAY_MASK_RESET);
  check_reg(tb, "QUOTA[4] after reset", SFL_QUOTA_OFFSET(4), SFL_QUOTA_RESET);
  check_reg(tb, "POLICY after reset", SFL_POLICY_OFFSET, SFL_POLICY_RESET);
  check_reg(tb, "PRED_RESET_VALUE after reset", SFL_PRED_RESET_VALUE_OFFSET, SFL_PRED_RESET_VALUE_RESET);
  check_reg(tb, "IRQ_ENABLE after reset", SFL_IRQ_ENABLE_OFFSET, SFL_IRQ_ENABLE_RESET);
  check_reg(tb, "OCCUPANCY[0] after reset", SFL_OCCUPANCY_OFFSET(0), 0);

  // A flit without a credit during the sweep
  MeshRequest early = directed(rng, kOpRead, written[0], 0);
  early.txn_id = 0x0ab;
  tb.send_without_credit(early);
  tb.step(4);
  if (tb.req_credits() != 0) tb.fail("request credit returned before the sweep ended");

  // The first request at the first credit, then every line reads memory
  MeshRequest first = directed(rng, kOpRead, written[1], 0);
  tb.send(first);
  for (uint64_t line : written) tb.send(directed(rng, kOpRead, line, 1));
  if (!tb.wait_init()) return tb.finish();
  if (tb.first_accept_cycle() != tb.first_credit_cycle() + 1) {
    tb.fail("first request accepted in cycle " + std::to_string(tb.first_accept_cycle()) +
            ", first credit pulse in cycle " + std::to_string(tb.first_credit_cycle()));
  }
  tb.wait_idle();
  check_reg(tb, "ERR_STATUS after a request without credit", SFL_ERR_STATUS_OFFSET,
            1u << SFL_ERR_MESH_REQ_CREDIT);
  if (tb.aw_count() != writes_before) tb.fail("dirty lines written back across a reset");
  if (tb.ar_count() < written.size()) tb.fail("reads after reset did not all fetch from memory");
  return tb.finish();
}

// A reset with fetches and write-backs in flight, then R and B beats of the
// old transactions delivered after it: each is dropped and recorded, and the
// traffic after the sweep is unaffected
bool rr_reset_stale_beats(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  tb.timing().latency_min = 200;
  tb.timing().latency_max = 400;
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  auto lines = std::make_shared<std::vector<uint64_t>>(mixed_lines(rng, 300, 12, 26));
  Mix mix;
  four_requesters(tb, lines, mix, 100000, 0.7);
  for (unsigned round = 0; round < 2 && tb.ok(); ++round) {
    tb.step(1500 + unsigned(rng.below(1000)));
    if (tb.axi_in_flight() == 0) tb.fail("reset round " + std::to_string(round) + " with no AXI traffic");
    tb.reset(2 + round * 10, true);
    check_reg(tb, "STATUS in the first cycle after reset", SFL_STATUS_OFFSET, 0);
    tb.send(directed(rng, kOpWritePartial, (*lines)[0], 0, rng.next()));
    unsigned r_id = unsigned(rng.below(kAxiIds));
    unsigned b_id = unsigned(rng.below(kAxiIds));
    tb.inject_stray_r(r_id);
    tb.step(30);
    check_reg(tb, "ERR_STATUS after a stale R beat", SFL_ERR_STATUS_OFFSET, 1u << SFL_ERR_AXI_STRAY);
    check_reg(tb, "ERR_INFO after a stale R beat", SFL_ERR_INFO_OFFSET, 1u | (SFL_ERR_AXI_STRAY << 4));
    check_reg(tb, "ERR_ID after a stale R beat", SFL_ERR_ID_OFFSET, r_id);
    tb.inject_stray_b(b_id);
    tb.step(30);
    check_reg(tb, "ERR_INFO after a stale B beat", SFL_ERR_INFO_OFFSET, 3u | (SFL_ERR_AXI_STRAY << 4));
    if (!tb.irq()) tb.fail("slice_irq low after stale beats");
    tb.write_reg(SFL_ERR_STATUS_OFFSET, 0x3ffe);
    tb.write_reg(SFL_ERR_INFO_OFFSET, 1);
    if (!tb.wait_init()) break;
    if (tb.first_accept_cycle() != tb.first_credit_cycle() + 1) {
      tb.fail("first request after reset accepted in cycle " + std::to_string(tb.first_accept_cycle()) +
              ", first credit pulse in cycle " + std::to_string(tb.first_credit_cycle()));
    }
  }
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued + 200;
  run_agents(tb, 200000);
  check_reg(tb, "ERR_STATUS after traffic", SFL_ERR_STATUS_OFFSET, 0);
  return tb.finish();
}

// SECOND REVIEW
// A whole-slice clean while a dirty line evicted by traffic waits for its B:
// the clean completes only after that B
bool rr_clean_vs_evict(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.set_watchdog(40000);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  unsigned set = 700 + unsigned(rng.below(600));
  std::vector<uint64_t> dirty = lines_in_sets(rng, {set}, kWays);
  for (uint64_t line : dirty) tb.send(directed(rng, kOpWriteFull, line, 0));
  std::vector<uint64_t> others;
  for (uint64_t line : random_lines(rng, 80)) {
    if (set_of(line) != set && others.size() < 64) others.push_back(line);
  }
  for (uint64_t line : others) tb.send(directed(rng, kOpWriteFull, line, 0));
  tb.wait_idle();

  // A miss in the full set evicts one dirty line, whose B is held
  for (uint64_t line : dirty) tb.hold_write(line);
  uint64_t writes = tb.aw_count();
  tb.send(directed(rng, kOpWriteFull, line_in_set(set, random_tag(rng)), 0));
  wait_for(tb, [&] { return tb.aw_count() > writes; }, 2000, "write-back of the victim");
  uint64_t victim = 0;
  for (uint64_t line : dirty) {
    if (tb.write_pending(line)) victim = line;
  }
  for (uint64_t line : dirty) {
    if (line != victim) tb.release_write(line);
  }
  if (!victim) {
    std::string seen;
    for (uint64_t line : dirty) seen += tb.write_pending(line) ? " pending" : " -";
    tb.fail("no write-back of a line of set " + std::to_string(set) + ":" + seen);
  }

  tb.write_reg(SFL_MAINT_STATUS_OFFSET, 0x3f);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_CLEAN_ALL);
  uint64_t start = tb.cycle();
  // The victim, the other 15 lines of the set, the other lines and the new line
  const uint64_t clean_writes = 1 + (dirty.size() - 1) + others.size() + 1;
  bool walked = false;
  uint64_t walked_cycle = 0;
  while (tb.ok() && tb.cycle() - start < 60000) {
    uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    if (status & SFL_MAINT_STATUS_CACHE_DONE) {
      tb.fail("CLEAN_ALL done while the B of evicted line " + hex64(victim) + " is held");
      break;
    }
    if (!walked && tb.aw_count() - writes == clean_writes && !tb.idle()) {
      walked = true;
      walked_cycle = tb.cycle();
    }
    if (walked && tb.cycle() - walked_cycle > 3000) break;
    tb.step(32);
  }
  if (!walked) {
    tb.fail("the clean and the eviction wrote back " + std::to_string(tb.aw_count() - writes) +
            " lines, expected " + std::to_string(clean_writes));
  }
  tb.release_write(victim);
  uint64_t released = tb.cycle();
  while (tb.ok() && !(tb.read_reg(SFL_MAINT_STATUS_OFFSET) & SFL_MAINT_STATUS_CACHE_DONE)) {
    if (tb.cycle() - released > 2000) {
      tb.fail("CLEAN_ALL not done 2000 cycles after the held B");
      break;
    }
    tb.step(4);
  }
  tb.checker().check_memory([&](uint64_t line) { return tb.memory_line(line); });
  tb.wait_idle();
  return tb.finish();
}

// Partitions 1 and 2 at their minimum quotas in ways 0-7 and 8-15 swap masks.
// Their lines are then outside their owners' masks and unprotected, so every
// miss of either allocates.
bool rr_min_quota_mask(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  RefModel model;
  ExactRunner runner(tb, model);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::vector<unsigned> sets = {300 + unsigned(rng.below(500)), 1200 + unsigned(rng.below(500))};
  Config& shadow = model.shadow();
  shadow.policy_mode = kModeForceSrrip;
  shadow.way_mask[1] = 0x00ff;
  shadow.way_mask[2] = 0xff00;
  runner.commit();
  std::vector<uint64_t> first = lines_in_sets(rng, sets, 8);
  std::vector<uint64_t> second = lines_in_sets(rng, sets, 8);
  for (size_t i = 0; i < first.size(); ++i) {
    runner.access(to_request(directed(rng, kOpWriteFull, first[i], 1)));
    runner.access(to_request(directed(rng, kOpWriteFull, second[i], 2)));
  }
  shadow.quota_min[1] = model.occupancy(1);
  shadow.quota_min[2] = model.occupancy(2);
  runner.commit();

  // Before the swap each replaces only its own lines
  for (unsigned i = 0; i < 4 && tb.ok(); ++i) {
    uint8_t partition = uint8_t(1 + i % 2);
    runner.access(to_request(directed(rng, kOpWriteFull, line_in_set(sets[i % 2], random_tag(rng)), partition)));
    if (!runner.last().allocated || runner.last().victim_partition != partition) {
      tb.fail("model: a miss before the swap did not replace its own line");
    }
  }

  shadow.way_mask[1] = 0xff00;
  shadow.way_mask[2] = 0x00ff;
  runner.commit();
  unsigned allocated[3] = {0, 0, 0};
  for (unsigned i = 0; i < 24 && tb.ok(); ++i) {
    uint8_t partition = uint8_t(1 + i % 2);
    uint8_t opcode = i % 3 == 2 ? kOpRead : kOpWriteFull;
    runner.access(to_request(directed(rng, opcode, line_in_set(sets[(i / 2) % 2], random_tag(rng)), partition)));
    if (runner.last().allocated) ++allocated[partition];
  }
  if (allocated[1] != 12 || allocated[2] != 12) {
    tb.fail("model: partitions 1 and 2 allocated " + std::to_string(allocated[1]) + " and " +
            std::to_string(allocated[2]) + " of 12 misses after the swap");
  }
  runner.compare_counters();
  return tb.finish();
}

// A miss holds its victim way while a commit removes that way from its mask.
// The fetch still fills the way and the line then hits.
bool commit_removes_reserved_way(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  RefModel model;
  ExactRunner runner(tb, model);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  model.shadow().policy_mode = kModeForceSrrip;
  runner.commit();
  std::vector<unsigned> sets = {400 + unsigned(rng.below(400)), 1100 + unsigned(rng.below(400)),
                                1600 + unsigned(rng.below(300))};
  for (unsigned round = 0; round < 6 && tb.ok(); ++round) {
    unsigned set = sets[round % sets.size()];
    // Rounds 0 to 2 find invalid ways, later rounds a full set
    if (round == 3) {
      for (unsigned s : sets) {
        for (uint64_t line : lines_in_sets(rng, {s}, kWays)) {
          runner.access(to_request(directed(rng, kOpWriteFull, line, 0)));
        }
      }
    }
    uint64_t line = line_in_set(set, random_tag(rng));
    MeshRequest miss = directed(rng, round % 2 ? kOpWritePartial : kOpRead, line, 0,
                                0x00ff00ff00ff00ffull);
    tb.wait_quiet(16);
    Outcome out = model.access(to_request(miss));
    std::string where = "round " + std::to_string(round) + " set " + std::to_string(set);
    if (!out.allocated) {
      tb.fail(where + ": model did not allocate");
      break;
    }
    tb.ar_log.clear();
    tb.write_log.clear();
    tb.rsp_log.clear();
    tb.keep_logs = true;
    tb.hold_read(line);
    tb.send(miss);
    wait_for(tb, [&] { return tb.read_pending(line); }, 200, "AR of the miss");
    model.shadow().way_mask[0] = uint16_t(~(1u << out.victim_way));
    runner.commit();
    tb.step(20);
    tb.release_read(line);
    tb.wait_quiet(16);
    tb.keep_logs = false;
    compare_axi_writes(tb, tb.write_log, out.memory_writes, where);
    if (tb.rsp_log.size() != 1) tb.fail(where + ": " + std::to_string(tb.rsp_log.size()) + " responses");
    if (tb.ar_log.size() != 1) tb.fail(where + ": " + std::to_string(tb.ar_log.size()) + " AXI reads");

    // The line hits in the removed way, then the set follows the model
    Request again = to_request(directed(rng, kOpRead, line, 0));
    runner.access(again);
    if (!runner.last().hit || runner.last().hit_way != out.victim_way) {
      tb.fail(where + ": model does not hit the reserved way");
    }
    Mix mix;
    mix.stash = 0.0;
    std::vector<uint64_t> lines = lines_in_sets(rng, {set}, 6);
    lines.push_back(line);
    run_exact(tb, runner, rng, mix, lines, {0, 1}, 12);
    model.shadow().way_mask[0] = 0xffff;
    runner.commit();
  }
  return tb.finish();
}

// Write hits to the sets just ahead of the way-disable walk. The walk writes
// back the dirty line of the way in every set, so its write-backs show where
// it is. No write may be lost whichever side of the walk it falls on.
bool way_disable_write_race(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.timing().latency_min = 60;
  tb.timing().latency_max = 200;
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  const unsigned sets = kRaceSets;
  const unsigned per_set = kRacePerSet;
  auto lines = std::make_shared<std::vector<uint64_t>>();
  for (unsigned set = 0; set < sets; ++set) {
    for (unsigned k = 0; k < per_set; ++k) lines->push_back(line_in_set(set, random_tag(rng)));
  }
  preload(tb, *lines);

  auto front = std::make_shared<unsigned>(0);
  for (uint8_t p = 0; p < 3; ++p) {
    Agent writer;
    writer.name = "writer" + std::to_string(p);
    writer.rate = 1.0;
    writer.max_outstanding = 16;
    writer.generate = [lines, front, p](Rng& rng, MeshRequest& request) {
      unsigned set = (*front + unsigned(rng.below(4))) % kRaceSets;
      uint64_t line = (*lines)[set * kRacePerSet + rng.below(kRacePerSet)];
      Mix mix;
      uint8_t opcode = p == 2 && rng.below(2) ? kOpRead : (rng.below(2) ? kOpWritePartial : kOpWriteFull);
      fill_request(rng, mix, opcode, line, p, request);
    };
    tb.add_agent(writer);
  }
  const unsigned ways[] = {per_set - 1, 0, 3};
  for (unsigned way : ways) {
    if (!tb.ok()) break;
    tb.step(100 + unsigned(rng.below(100)));
    tb.write_log.clear();
    tb.keep_logs = true;
    tb.write_reg(SFL_MAINT_STATUS_OFFSET, 0x3f);
    tb.write_reg(SFL_MAINT_ARG_OFFSET, way << SFL_MAINT_ARG_WAY_SHIFT);
    tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_WAY_DISABLE);
    uint64_t start = tb.cycle();
    unsigned walked = 0;
    while (tb.ok()) {
      for (const AxiWrite& write : tb.write_log) {
        *front = set_of(write.line_addr);
        ++walked;
      }
      tb.write_log.clear();
      uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
      if (status & SFL_MAINT_STATUS_REFUSED) tb.fail("WAY_DISABLE refused");
      if (status & SFL_MAINT_STATUS_CACHE_DONE) break;
      if (tb.cycle() - start > 100000) {
        tb.fail("WAY_DISABLE of way " + std::to_string(way) + " not done");
        break;
      }
    }
    tb.keep_logs = false;
    std::printf("way %u disabled after %llu cycles, %u write-backs followed\n", way,
                (unsigned long long)(tb.cycle() - start), walked);
    check_reg(tb, "WAY_STATUS after WAY_DISABLE", SFL_WAY_STATUS_OFFSET, 1u << way,
              SFL_WAY_STATUS_DISABLED_MASK);
    tb.step(200);
    tb.write_reg(SFL_MAINT_STATUS_OFFSET, 0x3f);
    tb.write_reg(SFL_MAINT_ARG_OFFSET, way << SFL_MAINT_ARG_WAY_SHIFT);
    tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_WAY_ENABLE);
    tb.step(64);
    check_reg(tb, "WAY_STATUS after WAY_ENABLE", SFL_WAY_STATUS_OFFSET, 0, SFL_WAY_STATUS_DISABLED_MASK);
  }
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued;
  tb.wait_idle();
  run_command(tb, SFL_MAINT_CLEAN_ALL, 0);
  tb.wait_idle();
  tb.checker().check_memory([&](uint64_t line) { return tb.memory_line(line); });
  return tb.finish();
}

// Learned mode in one set with many hits to a few lines, so the others age to
// -8 and tie, and lines of +k and -k meet. Victims show as write-backs.
bool exact_etr_negative_ties(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  RefModel model;
  ExactRunner runner(tb, model);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  model.shadow().policy_mode = kModeForceLearned;
  model.shadow().bypass_enable = false;
  runner.commit();
  unsigned set = 1500 + unsigned(rng.below(200));
  while (model.sampler_slot(set) >= 0) ++set;
  std::vector<uint64_t> lines = lines_in_sets(rng, {set}, kWays);
  for (uint64_t line : lines) runner.access(to_request(directed(rng, kOpWriteFull, line, 0)));

  // 16 wraps of the access count with hits to two lines only, enough to age
  // a line inserted at ETR +7 down to -8
  for (unsigned i = 0; i < 128 && tb.ok(); ++i) {
    runner.access(to_request(directed(rng, kOpRead, lines[i % 2 ? 0 : 7], 0)));
  }
  unsigned saturated = 0;
  for (unsigned way = 0; way < kWays; ++way) {
    if (model.line(set, way).etr == kEtrMin) ++saturated;
  }
  if (saturated < 12) tb.fail("model: only " + std::to_string(saturated) + " ways at ETR -8");

  // Misses of dirty lines pick among the ties
  std::vector<uint64_t> fresh = lines_in_sets(rng, {set}, 24);
  unsigned ties = 0;
  for (unsigned i = 0; i < 24 && tb.ok(); ++i) {
    runner.access(to_request(directed(rng, i % 4 == 3 ? kOpRead : kOpWriteFull, fresh[i], 0)));
    if (runner.last().victim_dirty) ++ties;
    if (i % 5 == 4) runner.access(to_request(directed(rng, kOpRead, fresh[i], 0)));
  }
  std::vector<uint64_t> all = lines;
  all.insert(all.end(), fresh.begin(), fresh.end());
  Mix mix;
  mix.read = 0.6;
  mix.write = 0.3;
  mix.partial = 0.1;
  mix.stash = 0.0;
  mix.signatures = 2;
  run_exact(tb, runner, rng, mix, all, {0}, 150);
  std::printf("%u dirty victims chosen among ties\n", ties);
  return tb.finish();
}

// Partition 3 at its maximum misses into sets holding invalid ways, lines of
// partition 0 and its own lines. It may replace only its own lines, and with
// none a read is bypassed and a write is written through.
bool rr_max_quota_own_lines(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  RefModel model;
  ExactRunner runner(tb, model);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  model.shadow().policy_mode = kModeForceSrrip;
  runner.commit();
  std::vector<unsigned> sets = {200 + unsigned(rng.below(300)), 900 + unsigned(rng.below(300)),
                                1500 + unsigned(rng.below(300))};
  // Set 0: 4 own lines and invalid ways. Set 1: 10 lines of partition 0.
  // Set 2: full, 3 own lines among 13 of partition 0.
  std::vector<uint64_t> own;
  for (uint64_t line : lines_in_sets(rng, {sets[0]}, 4)) own.push_back(line);
  for (uint64_t line : lines_in_sets(rng, {sets[2]}, 3)) own.push_back(line);
  for (uint64_t line : own) runner.access(to_request(directed(rng, kOpWriteFull, line, 3)));
  std::vector<uint64_t> other = lines_in_sets(rng, {sets[1]}, 10);
  std::vector<uint64_t> more = lines_in_sets(rng, {sets[2]}, 13);
  other.insert(other.end(), more.begin(), more.end());
  for (uint64_t line : other) runner.access(to_request(directed(rng, kOpWriteFull, line, 0)));
  model.shadow().quota_max[3] = model.occupancy(3);
  runner.commit();

  unsigned replaced_own = 0;
  unsigned refused = 0;
  for (unsigned i = 0; i < 36 && tb.ok(); ++i) {
    uint8_t opcode = i % 3 == 0 ? kOpRead : (i % 3 == 1 ? kOpWriteFull : kOpWritePartial);
    runner.access(to_request(directed(rng, opcode, line_in_set(sets[i % 3], random_tag(rng)), 3,
                                      rng.next())));
    const Outcome& out = runner.last();
    if (out.allocated) {
      if (!out.victim_valid || out.victim_partition != 3) tb.fail("model replaced a line not its own");
      ++replaced_own;
    }
    if (out.bypass || out.write_through) ++refused;
    check_reg(tb, "OCCUPANCY[3] at its maximum", SFL_OCCUPANCY_OFFSET(3), model.shadow().quota_max[3]);
  }
  if (replaced_own == 0 || refused == 0) tb.fail("model: no own replacement or no refusal exercised");
  runner.compare_counters();
  std::printf("%u own lines replaced, %u bypassed or written through\n", replaced_own, refused);
  return tb.finish();
}

// CASE TABLE
const CaseEntry kCases[] = {
    {"apb_reset_values", 0x5f1c7001, apb_reset_values},
    {"reads", 0x5f1c7002, reads},
    {"writes", 0x5f1c7003, writes},
    {"partial_writes", 0x5f1c7004, partial_writes},
    {"stashes", 0x5f1c7005, stashes},
    {"same_line_stream", 0x5f1c7006, same_line_stream},
    {"secondary_misses", 0x5f1c7007, secondary_misses},
    {"dirty_victims", 0x5f1c7008, dirty_victims},
    {"write_through", 0x5f1c7009, write_through},
    {"bypass", 0x5f1c700a, bypass},
    {"backpressure", 0x5f1c700b, backpressure},
    {"axi_errors", 0x5f1c700c, axi_errors},
    {"rr_stray_beat", 0x5f1c700d, rr_stray_beat},
    {"rr_reset_mid_traffic", 0x5f1c700e, rr_reset_mid_traffic},
    {"commit_under_traffic", 0x5f1c700f, commit_under_traffic},
    {"maint_clean_inval", 0x5f1c7010, maint_clean_inval},
    {"exact_srrip", 0x5f1c7011, exact_srrip},
    {"exact_learned", 0x5f1c7012, exact_learned},
    {"exact_dueling", 0x5f1c7013, exact_dueling},
    {"perf_hit_throughput", 0x5f1c7014, perf_hit_throughput},
    {"perf_read_hit_latency", 0x5f1c7015, perf_read_hit_latency},
    {"perf_stream_miss", 0x5f1c7016, perf_stream_miss},
    {"perf_stream_dirty", 0x5f1c7017, perf_stream_dirty},
    {"perf_commit_bubbles", 0x5f1c7018, perf_commit_bubbles},
    {"perf_way_disable", 0x5f1c7019, perf_way_disable},
    {"rr_max_quota", 0x5f1c701a, rr_max_quota},
    {"rr_fill_port_starvation", 0x5f1c701b, rr_fill_port_starvation},
    {"rr_oldest_starvation", 0x5f1c701c, rr_oldest_starvation},
    {"exact_reconfig", 0x5f1c701d, exact_reconfig},
    {"dr2_join_vs_claim", 0x5f1c701e, dr2_join_vs_claim},
    {"mesh_protocol_errors", 0x5f1c701f, mesh_protocol_errors},
    {"dr11_scrub_after_reset", 0x5f1c7020, dr11_scrub_after_reset},
    {"dr1_mshr_realloc", 0x5f1c7021, dr1_mshr_realloc},
    {"dr4_hit_fill_mix", 0x5f1c7022, dr4_hit_fill_mix},
    {"dr7_quota_boundary", 0x5f1c7023, dr7_quota_boundary},
    {"dr10_flush_during_training", 0x5f1c7024, dr10_flush_during_training},
    {"reset_alone", 0x5f1c7025, reset_alone},
    {"rr_reset_stale_beats", 0x5f1c7026, rr_reset_stale_beats},
    {"rr_clean_vs_evict", 0x5f1c7027, rr_clean_vs_evict},
    {"rr_min_quota_mask", 0x5f1c7028, rr_min_quota_mask},
    {"commit_removes_reserved_way", 0x5f1c7029, commit_removes_reserved_way},
    {"way_disable_write_race", 0x5f1c702a, way_disable_write_race},
    {"exact_etr_negative_ties", 0x5f1c702b, exact_etr_negative_ties},
    {"rr_max_quota_own_lines", 0x5f1c702c, rr_max_quota_own_lines},
};

const int kRegistered = register_cases(kCases, sizeof(kCases) / sizeof(kCases[0]));

}  // namespace

// CASE REGISTRY
std::vector<CaseEntry>& case_registry() {
  static std::vector<CaseEntry> registry;
  return registry;
}

int register_cases(const CaseEntry* entries, size_t count) {
  for (size_t i = 0; i < count; ++i) case_registry().push_back(entries[i]);
  return int(count);
}

const CaseEntry* find_case(const std::string& name) {
  for (const CaseEntry& entry : case_registry()) {
    if (name == entry.name) return &entry;
  }
  return nullptr;
}

void list_cases() {
  for (const CaseEntry& entry : case_registry()) std::printf("%s\n", entry.name);
}

}  // namespace sfl

int main(int argc, char** argv) {
  const char* name = nullptr;
  unsigned verilator_seed = 1;
  unsigned traffic_seed = 0;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--list")) {
      sfl::list_cases();
      return 0;
    }
    if (!std::strcmp(argv[i], "--case") && i + 1 < argc) name = argv[++i];
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) verilator_seed = unsigned(std::atoi(argv[++i]));
    if (!std::strcmp(argv[i], "--traffic-seed") && i + 1 < argc) traffic_seed = unsigned(std::atoi(argv[++i]));
  }
  const sfl::CaseEntry* entry = name ? sfl::find_case(name) : nullptr;
  if (!entry) {
    std::printf("FAIL unknown case %s\n", name ? name : "(none)");
    return 2;
  }

  // A --seed alone changes only the RAM and flop start-up of a case other than
  // the soak. --traffic-seed also moves its row seed, for extra seeds outside CI.
  uint64_t seed = entry->seed;
  if (traffic_seed != 0) seed ^= 0xbf58476d1ce4e5b9ull * traffic_seed;
  bool pass = entry->run(sfl::CaseArgs{entry->name, seed, verilator_seed});
  std::printf("%s %s\n", pass ? "PASS" : "FAIL", entry->name);
  return pass ? 0 : 1;
}
