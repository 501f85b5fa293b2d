#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <unordered_set>
#include <vector>

#include "sfl_policy_sim.h"
#include "sfl_regs.h"
#include "sfl_top_tb.h"
#include "sfl_trace_gen.h"

#ifndef SFL_QUALITY_SET_BITS
#define SFL_QUALITY_SET_BITS 8
#endif

namespace sfl {
namespace {

constexpr unsigned kSetBits = SFL_QUALITY_SET_BITS;
constexpr double kGapTarget = 50.0;       // percent of the LRU-to-MIN gap, at least
constexpr double kVersusSrripTarget = 2.0;  // percent above SRRIP, at most

// TRACES
// Lengths are those of the model's own quality table, in units of the capacity
struct Family {
  const char* name;
  bool gap_target;
  bool srrip_target;
};

const Family kFamilies[] = {
    {"stream", false, false},
    {"cyclic", true, false},
    {"alternating", false, false},
    {"aliased", false, false},
    {"imbalanced", false, false},
    {"stream_over_resident", false, true},
    {"partition_mix", false, false},
};

// An unknown name gives an empty trace, which run_family refuses
Trace make_trace(const std::string& family) {
  uint64_t capacity = capacity_lines(kSetBits);
  if (family == "stream") return make_stream(kSetBits, capacity * 4);
  if (family == "cyclic") return make_cyclic(kSetBits, 1.25, 16);
  if (family == "alternating") return make_alternating(kSetBits, 8, capacity * 2);
  if (family == "aliased") return make_aliased(RefModel(kSetBits), kSetBits, capacity * 20);
  if (family == "imbalanced") return make_imbalanced(kSetBits, capacity * 20);
  if (family == "stream_over_resident") return make_stream_over_resident(kSetBits, 0.5, 0.5, capacity * 20);
  if (family == "partition_mix") return make_partition_mix(RefModel(kSetBits), kSetBits, capacity * 20);
  return Trace{};
}

// Lines first read at or after count_from. Each is a primary miss of a
// cold slice under any policy, so it bounds every window from below.
uint64_t compulsory_misses(const Trace& trace, uint64_t count_from) {
  std::unordered_set<uint64_t> seen;
  uint64_t misses = 0;
  for (uint64_t time = 0; time < trace.records.size(); ++time) {
    bool first = seen.insert(trace.records[time].line_addr).second;
    misses += first && time >= count_from;
  }
  return misses;
}

// RTL RUN
struct Counts {
  uint64_t misses = 0;  // MISS_COUNT, all partitions
  uint64_t reads = 0;   // AR handshakes
};

struct RtlRun {
  bool good = false;
  Counts whole;
  Counts second_half;
  uint64_t cycles = 0;
};

Counts read_counts(TopTb& tb) {
  Counts counts;
  for (unsigned p = 0; p < kPartitions; ++p) counts.misses += tb.read_reg(SFL_MISS_COUNT_OFFSET(p));
  counts.reads = tb.ar_count();
  return counts;
}

// Counters wrap at 32 bits, and no window comes near that
Counts difference(const Counts& later, const Counts& earlier) {
  return Counts{(later.misses - earlier.misses) & 0xffffffffull, later.reads - earlier.reads};
}

bool issue_until(TopTb& tb, uint64_t limit, uint64_t records) {
  tb.agent(0).limit = limit;
  uint64_t start = tb.cycle();
  uint64_t budget = 40 * records + 100000;
  while (!tb.agents_done() && tb.ok()) {
    if (tb.cycle() - start > budget) {
      tb.fail("trace not issued after " + std::to_string(budget) + " cycles");
      return false;
    }
    tb.step();
  }
  return tb.ok() && tb.wait_idle();
}

bool set_policy(TopTb& tb, uint32_t mode) {
  uint32_t policy = mode | SFL_POLICY_BYPASS_ENABLE | (15u << SFL_POLICY_STASH_PARTITION_SHIFT);
  tb.write_reg(SFL_POLICY_OFFSET, policy);
  tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  tb.step(8);
  if (tb.read_reg(SFL_STATUS_OFFSET) & SFL_STATUS_COMMIT_PENDING) {
    tb.fail("STATUS.COMMIT_PENDING still set 8 cycles after the commit write");
  }
  uint32_t readback = tb.read_reg(SFL_POLICY_OFFSET);
  if (readback != policy) tb.fail("POLICY reads " + hex64(readback) + ", written " + hex64(policy));
  return tb.ok();
}

// Every record is a read, issued in trace order with up to 32 in flight. The
// first half is drained before the counters are read, so the second-half
// window starts from a quiet slice.
const char* mode_name(uint32_t mode) {
  if (mode == SFL_POLICY_MODE_LEARNED) return "learned";
  if (mode == SFL_POLICY_MODE_SRRIP) return "srrip";
  return "dueling";
}

RtlRun run_rtl(const Trace& trace, uint32_t mode, uint64_t seed, unsigned verilator_seed) {
  RtlRun run;
  std::string name = trace.name + "_" + mode_name(mode);
  TopTb tb(name, seed, verilator_seed);
  tb.timing() = fixed_memory();
  if (!tb.wait_init()) {
    tb.finish();
    return run;
  }
  uint32_t params = tb.read_reg(SFL_PARAMS_OFFSET);
  if ((params & SFL_PARAMS_SET_BITS_MASK) >> SFL_PARAMS_SET_BITS_SHIFT != kSetBits) {
    tb.fail("PARAMS reads " + hex64(params) + ", the traces are built for " +
            std::to_string(kSetBits) + " set-index bits");
  }
  if (!tb.ok() || !set_policy(tb, mode)) {
    tb.finish();
    return run;
  }

  auto records = std::make_shared<const std::vector<TraceRecord>>(trace.records);
  auto next = std::make_shared<uint64_t>(0);
  Agent agent;
  agent.name = "trace";
  agent.rate = 1.0;
  agent.max_outstanding = 256;
  agent.limit = 0;
  agent.generate = [records, next](Rng&, MeshRequest& request) {
    const TraceRecord& record = (*records)[(*next)++];
    request.opcode = kOpRead;
    request.line_addr = record.line_addr;
    request.partition = record.partition;
    request.prefetch = record.prefetch;
    request.signature = record.signature;
  };
  tb.add_agent(std::move(agent));

  uint64_t length = trace.records.size();
  uint64_t start_cycle = tb.cycle();
  Counts start = read_counts(tb);
  bool issued = issue_until(tb, length / 2, length / 2);
  Counts middle = read_counts(tb);
  issued = issued && issue_until(tb, length, length - length / 2);
  Counts end = read_counts(tb);
  run.cycles = tb.cycle() - start_cycle;
  run.whole = difference(end, start);
  run.second_half = difference(end, middle);

  // Reads only, so every primary miss is exactly one AXI read
  if (issued && run.whole.misses != run.whole.reads) {
    tb.fail("MISS_COUNT rose by " + std::to_string(run.whole.misses) + " but " +
            std::to_string(run.whole.reads) + " AXI reads were made");
  }
  if (tb.read_reg(SFL_STATUS_OFFSET) & SFL_STATUS_SRRIP_FORCE) {
    tb.fail(std::string("STATUS.SRRIP_FORCE set, so the ") + mode_name(mode) + " policy did not hold");
  }
  if (*next != length) tb.fail(std::to_string(*next) + " of " + std::to_string(length) + " records issued");
  run.good = tb.finish() && issued;
  return run;
}

// REPORT
double percent(uint64_t part, uint64_t whole) { return whole ? 100.0 * double(part) / double(whole) : 0.0; }

struct Row {
  std::string window;
  uint64_t accesses = 0;
  uint64_t rtl_learned = 0;
  uint64_t rtl_srrip = 0;
  uint64_t rtl_dueling = 0;
  PolicyMisses model;
  uint64_t model_srrip_slice = 0;
  uint64_t compulsory = 0;
};

// BOUNDS
// A count outside these bounds is a broken run or reference, not a figure
bool check_bounds(const std::string& family, const Row& row) {
  std::vector<std::string> errors;
  auto within = [&](const char* what, uint64_t count) {
    if (count < row.compulsory || count > row.accesses) {
      errors.push_back(std::string(what) + " " + std::to_string(count) + " outside [" +
                       std::to_string(row.compulsory) + ", " + std::to_string(row.accesses) + "]");
    }
  };
  within("RTL learned", row.rtl_learned);
  within("RTL SRRIP", row.rtl_srrip);
  within("RTL dueling", row.rtl_dueling);
  within("model LRU", row.model.lru);
  within("model SRRIP", row.model.srrip);
  within("model MIN", row.model.min);
  if (row.model.min > row.model.lru || row.model.min > row.model.srrip) {
    errors.push_back("model MIN " + std::to_string(row.model.min) + " above LRU or SRRIP");
  }
  if (row.model.accesses != row.accesses) {
    errors.push_back("model counted " + std::to_string(row.model.accesses) + " accesses, the window has " +
                     std::to_string(row.accesses));
  }
  for (const std::string& error : errors) {
    std::printf("FAIL quality/%s (%s): %s\n", family.c_str(), row.window.c_str(), error.c_str());
  }
  return errors.empty();
}

// Fraction of the LRU-to-MIN gap closed, negative when worse than LRU
bool gap_closed(const Row& row, double* value) {
  if (row.model.lru <= row.model.min) return false;
  *value = 100.0 * (double(row.model.lru) - double(row.rtl_learned)) /
           (double(row.model.lru) - double(row.model.min));
  return true;
}

double versus_srrip(uint64_t learned, uint64_t srrip) {
  return srrip ? 100.0 * (double(learned) - double(srrip)) / double(srrip) : 0.0;
}

// Dueling against the better of the two forced RTL runs
double versus_better(const Row& row) {
  return versus_srrip(row.rtl_dueling, std::min(row.rtl_learned, row.rtl_srrip));
}

void print_row(const std::string& family, const Row& row) {
  double gap = 0.0;
  bool has_gap = gap_closed(row, &gap);
  char gap_text[16];
  std::snprintf(gap_text, sizeof gap_text, has_gap ? "%.1f" : "n/a", gap);
  std::printf(
      "ROW %-20s %-6s %7llu | %7llu %7llu %7llu | %7llu %7llu %7llu %7llu %7llu %7llu | %6s %+7.2f "
      "%+7.2f %+7.2f\n",
      family.c_str(), row.window.c_str(), (unsigned long long)row.accesses,
      (unsigned long long)row.rtl_learned, (unsigned long long)row.rtl_srrip,
      (unsigned long long)row.rtl_dueling, (unsigned long long)row.model.lru,
      (unsigned long long)row.model.srrip, (unsigned long long)row.model_srrip_slice,
      (unsigned long long)row.model.min, (unsigned long long)row.model.learned,
      (unsigned long long)row.model.dueling, gap_text, versus_srrip(row.rtl_learned, row.rtl_srrip),
      versus_srrip(row.model.learned, row.model.srrip), versus_better(row));
}

// One PASS or MISS line per target and window
unsigned judge(const std::string& family, const Family& spec, const Row& row) {
  unsigned missed = 0;
  std::string where = "quality/" + family + " (" + row.window + ")";
  if (spec.gap_target) {
    double gap = 0.0;
    bool has_gap = gap_closed(row, &gap);
    bool pass = has_gap && gap >= kGapTarget;
    missed += !pass;
    std::printf("%s %s: LRU-to-MIN gap closed by the RTL learned policy %.1f%% (target >= %.0f%%)\n",
                pass ? "PASS" : "MISS", where.c_str(), has_gap ? gap : 0.0, kGapTarget);
  }
  // SRRIP from the model's policy simulator is the reference. The RTL's own
  // SRRIP run must agree, so a slack SRRIP in the RTL cannot ease the target.
  if (spec.srrip_target) {
    double ratio = versus_srrip(row.rtl_learned, row.model.srrip);
    double rtl_ratio = versus_srrip(row.rtl_learned, row.rtl_srrip);
    bool pass = ratio <= kVersusSrripTarget && rtl_ratio <= kVersusSrripTarget;
    missed += !pass;
    std::printf(
        "%s %s: RTL learned misses %+.2f%% against model SRRIP, %+.2f%% against RTL SRRIP (target <= "
        "+%.0f%%)\n",
        pass ? "PASS" : "MISS", where.c_str(), ratio, rtl_ratio, kVersusSrripTarget);
  }
  return missed;
}

int run_family(const Family& spec, unsigned verilator_seed) {
  Trace trace = make_trace(spec.name);
  if (trace.records.empty() || trace.set_bits != kSetBits) {
    std::printf("FAIL quality/%s: no trace of %u set-index bits for this family\n", spec.name, kSetBits);
    return 1;
  }
  trace.name = spec.name;
  uint64_t length = trace.records.size();
  uint64_t half = length / 2;
  std::printf("family %s: %llu reads, %u sets x %u ways (%llu lines), trace seed %s\n", spec.name,
              (unsigned long long)length, 1u << kSetBits, kWays,
              (unsigned long long)capacity_lines(kSetBits), hex64(trace.seed).c_str());

  RtlRun learned = run_rtl(trace, SFL_POLICY_MODE_LEARNED, trace.seed ^ 0x51, verilator_seed);
  RtlRun srrip = run_rtl(trace, SFL_POLICY_MODE_SRRIP, trace.seed ^ 0x52, verilator_seed);
  RtlRun dueling = run_rtl(trace, SFL_POLICY_MODE_DUELING, trace.seed ^ 0x53, verilator_seed);
  std::printf("family %s: learned run %llu cycles, SRRIP run %llu cycles, dueling run %llu cycles\n",
              spec.name, (unsigned long long)learned.cycles, (unsigned long long)srrip.cycles,
              (unsigned long long)dueling.cycles);

  Row rows[2];
  rows[0].window = "all";
  rows[0].accesses = length;
  rows[0].rtl_learned = learned.whole.misses;
  rows[0].rtl_srrip = srrip.whole.misses;
  rows[0].rtl_dueling = dueling.whole.misses;
  rows[0].model = all_policies(trace, 0);
  rows[0].model_srrip_slice = model_misses(trace, kModeForceSrrip, 0);
  rows[0].compulsory = compulsory_misses(trace, 0);
  rows[1].window = "half2";
  rows[1].accesses = length - half;
  rows[1].rtl_learned = learned.second_half.misses;
  rows[1].rtl_srrip = srrip.second_half.misses;
  rows[1].rtl_dueling = dueling.second_half.misses;
  rows[1].model = all_policies(trace, half);
  rows[1].model_srrip_slice = model_misses(trace, kModeForceSrrip, half);
  rows[1].compulsory = compulsory_misses(trace, half);

  if (!learned.good || !srrip.good || !dueling.good) {
    std::printf("FAIL quality/%s: an RTL run failed its checks, so no figure is reported\n",
                spec.name);
    return 1;
  }
  bool bounded = true;
  for (const Row& row : rows) bounded = check_bounds(spec.name, row) && bounded;
  if (!bounded) return 1;
  unsigned missed = 0;
  for (const Row& row : rows) print_row(spec.name, row);
  for (const Row& row : rows) missed += judge(spec.name, spec, row);
  std::printf("%s %s\n", missed ? "MISS" : "PASS", spec.name);
  return missed ? 3 : 0;
}

}  // namespace
}  // namespace sfl

int main(int argc, char** argv) {
  const char* family = nullptr;
  unsigned verilator_seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--list")) {
      for (const sfl::Family& entry : sfl::kFamilies) std::printf("%s\n", entry.name);
      return 0;
    }
    if (!std::strcmp(argv[i], "--family") && i + 1 < argc) family = argv[++i];
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) verilator_seed = unsigned(std::atoi(argv[++i]));
  }
  for (const sfl::Family& entry : sfl::kFamilies) {
    if (family && !std::strcmp(entry.name, family)) return sfl::run_family(entry, verilator_seed);
  }
  std::printf("FAIL unknown family %s\n", family ? family : "(none)");
  return 2;
}
