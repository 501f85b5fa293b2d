#pragma once

#include <cstdint>
#include <vector>

#include "sfl_ref_model.h"
#include "sfl_trace_gen.h"

namespace sfl {

// Set index of the slice hash, for 2^set_bits sets
inline unsigned plain_set_index(uint64_t line_addr, unsigned set_bits) {
  uint64_t mask = (1ull << set_bits) - 1;
  return unsigned((line_addr ^ (line_addr >> set_bits)) & mask);
}

struct PolicyMisses {
  uint64_t accesses = 0;
  uint64_t lru = 0;
  uint64_t srrip = 0;
  uint64_t min = 0;
  uint64_t learned = 0;
  uint64_t dueling = 0;
};

// Every record is a read. ways is 16 for the slice and smaller in tests.
// Misses are counted from position count_from on, to leave out a warm-up.
uint64_t lru_misses(const std::vector<uint64_t>& lines, unsigned set_bits, unsigned ways = kWays,
                    uint64_t count_from = 0);
uint64_t srrip_misses(const std::vector<uint64_t>& lines, unsigned set_bits, unsigned ways = kWays,
                      uint64_t count_from = 0);

// Belady's MIN with bypass: a miss may leave the incoming line out
uint64_t min_misses(const std::vector<uint64_t>& lines, unsigned set_bits, unsigned ways = kWays,
                    uint64_t count_from = 0);

// The slice reference model on reads, in the given policy mode
uint64_t model_misses(const Trace& trace, uint8_t policy_mode, uint64_t count_from = 0);

std::vector<uint64_t> trace_lines(const Trace& trace);

PolicyMisses all_policies(const Trace& trace, uint64_t count_from = 0);

}  // namespace sfl
