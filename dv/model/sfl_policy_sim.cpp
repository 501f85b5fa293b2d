#include "sfl_policy_sim.h"

#include <algorithm>
#include <limits>
#include <unordered_map>

namespace sfl {

constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();

std::vector<uint64_t> trace_lines(const Trace& trace) {
  std::vector<uint64_t> lines;
  lines.reserve(trace.records.size());
  for (const auto& record : trace.records) lines.push_back(record.line_addr);
  return lines;
}

// LRU
uint64_t lru_misses(const std::vector<uint64_t>& lines, unsigned set_bits, unsigned ways,
                    uint64_t count_from) {
  struct Entry {
    uint64_t line;
    uint64_t last_use;
  };
  std::vector<std::vector<Entry>> sets(size_t(1) << set_bits);
  uint64_t misses = 0;
  for (uint64_t time = 0; time < lines.size(); ++time) {
    auto& resident = sets[plain_set_index(lines[time], set_bits)];
    bool hit = false;
    for (auto& entry : resident) {
      if (entry.line == lines[time]) {
        entry.last_use = time;
        hit = true;
        break;
      }
    }
    if (hit) continue;
    misses += time >= count_from;
    if (resident.size() < ways) {
      resident.push_back({lines[time], time});
      continue;
    }
    size_t oldest = 0;
    for (size_t i = 1; i < resident.size(); ++i) {
      if (resident[i].last_use < resident[oldest].last_use) oldest = i;
    }
    resident[oldest] = {lines[time], time};
  }
  return misses;
}

// SRRIP, written as the textbook search: take a line at RRPV 3, else age
// every line by one and search again.
uint64_t srrip_misses(const std::vector<uint64_t>& lines, unsigned set_bits, unsigned ways,
                      uint64_t count_from) {
  struct Way {
    bool valid = false;
    uint64_t line = 0;
    unsigned rrpv = 0;
  };
  std::vector<Way> cache((size_t(1) << set_bits) * ways);
  uint64_t misses = 0;
  for (uint64_t time = 0; time < lines.size(); ++time) {
    uint64_t line = lines[time];
    Way* set = &cache[size_t(plain_set_index(line, set_bits)) * ways];
    bool hit = false;
    for (unsigned w = 0; w < ways; ++w) {
      if (set[w].valid && set[w].line == line) {
        set[w].rrpv = 0;
        hit = true;
        break;
      }
    }
    if (hit) continue;
    misses += time >= count_from;
    int victim = -1;
    for (unsigned w = 0; w < ways && victim < 0; ++w) {
      if (!set[w].valid) victim = int(w);
    }
    while (victim < 0) {
      for (unsigned w = 0; w < ways && victim < 0; ++w) {
        if (set[w].rrpv == 3) victim = int(w);
      }
      if (victim < 0) {
        for (unsigned w = 0; w < ways; ++w) ++set[w].rrpv;
      }
    }
    set[victim] = {true, line, 2};
  }
  return misses;
}

// MIN
uint64_t min_misses(const std::vector<uint64_t>& lines, unsigned set_bits, unsigned ways,
                    uint64_t count_from) {
  std::vector<uint64_t> next_use(lines.size(), kNever);
  std::unordered_map<uint64_t, uint64_t> seen;
  for (uint64_t time = lines.size(); time-- > 0;) {
    auto found = seen.find(lines[time]);
    if (found != seen.end()) next_use[time] = found->second;
    seen[lines[time]] = time;
  }

  struct Entry {
    uint64_t line;
    uint64_t next;
  };
  std::vector<std::vector<Entry>> sets(size_t(1) << set_bits);
  uint64_t misses = 0;
  for (uint64_t time = 0; time < lines.size(); ++time) {
    auto& resident = sets[plain_set_index(lines[time], set_bits)];
    bool hit = false;
    for (auto& entry : resident) {
      if (entry.line == lines[time]) {
        entry.next = next_use[time];
        hit = true;
        break;
      }
    }
    if (hit) continue;
    misses += time >= count_from;
    if (next_use[time] == kNever) continue;
    if (resident.size() < ways) {
      resident.push_back({lines[time], next_use[time]});
      continue;
    }
    size_t furthest = 0;
    for (size_t i = 1; i < resident.size(); ++i) {
      if (resident[i].next > resident[furthest].next) furthest = i;
    }
    if (resident[furthest].next > next_use[time]) resident[furthest] = {lines[time], next_use[time]};
  }
  return misses;
}

// SLICE MODEL
uint64_t model_misses(const Trace& trace, uint8_t policy_mode, uint64_t count_from) {
  RefModel model(trace.set_bits);
  model.shadow().policy_mode = policy_mode;
  model.commit();
  uint64_t misses = 0;
  Request request;
  request.opcode = kOpRead;
  for (uint64_t time = 0; time < trace.records.size(); ++time) {
    const TraceRecord& record = trace.records[time];
    request.line_addr = record.line_addr;
    request.signature = record.signature;
    request.partition = record.partition;
    request.prefetch = record.prefetch;
    if (!model.access(request).hit && time >= count_from) ++misses;
  }
  return misses;
}

PolicyMisses all_policies(const Trace& trace, uint64_t count_from) {
  PolicyMisses result;
  auto lines = trace_lines(trace);
  result.accesses = lines.size() - std::min<uint64_t>(count_from, lines.size());
  result.lru = lru_misses(lines, trace.set_bits, kWays, count_from);
  result.srrip = srrip_misses(lines, trace.set_bits, kWays, count_from);
  result.min = min_misses(lines, trace.set_bits, kWays, count_from);
  result.learned = model_misses(trace, kModeForceLearned, count_from);
  result.dueling = model_misses(trace, kModeDueling, count_from);
  return result;
}

}  // namespace sfl
