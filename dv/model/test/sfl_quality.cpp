#include <cstdio>
#include <cstdlib>
#include <string>

#include "sfl_policy_sim.h"
#include "sfl_trace_gen.h"

using namespace sfl;

static void print_row(const Trace& trace, const char* window, const PolicyMisses& misses) {
  auto rate = [&](uint64_t count) { return 100.0 * double(count) / double(misses.accesses); };
  double gap = double(misses.lru) - double(misses.min);
  double closed = gap > 0 ? (double(misses.lru) - double(misses.learned)) / gap : 0.0;
  double versus_srrip = (double(misses.learned) - double(misses.srrip)) / double(misses.srrip);
  std::printf("%-21s %-6s %5u %8llu %7.2f %7.2f %7.2f %7.2f %7.2f %8.1f %+9.2f\n", trace.name.c_str(),
              window, 1u << trace.set_bits, (unsigned long long)misses.accesses, rate(misses.lru),
              rate(misses.srrip), rate(misses.min), rate(misses.learned), rate(misses.dueling),
              100.0 * closed, 100.0 * versus_srrip);
}

int main(int argc, char** argv) {
  unsigned set_bits = argc > 1 ? unsigned(std::atoi(argv[1])) : kDefaultSetBits;
  uint64_t capacity = capacity_lines(set_bits);
  RefModel folding(set_bits);

  Trace traces[] = {
      make_cyclic(set_bits, 1.25, 16),
      make_stream_over_resident(set_bits, 0.5, 0.5, capacity * 20),
      make_stream(set_bits, capacity * 4),
      make_alternating(set_bits, 8, capacity * 2),
      make_aliased(folding, set_bits, capacity * 20),
      make_imbalanced(set_bits, capacity * 20),
      make_partition_mix(folding, set_bits, capacity * 20),
  };
  std::printf("%-21s %-6s %5s %8s %7s %7s %7s %7s %7s %8s %9s\n", "trace", "window", "sets",
              "accesses", "LRU%", "SRRIP%", "MIN%", "learn%", "duel%", "gap%", "vsSRRIP%");
  for (const auto& trace : traces) {
    print_row(trace, "all", all_policies(trace));
    print_row(trace, "half2", all_policies(trace, trace.records.size() / 2));
  }
  return 0;
}
