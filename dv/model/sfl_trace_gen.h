#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "sfl_ref_model.h"

namespace sfl {

struct TraceRecord {
  uint64_t line_addr = 0;
  uint16_t signature = 0;
  uint8_t partition = 0;
  bool prefetch = false;
};

struct Trace {
  std::string name;
  uint64_t seed = 0;
  unsigned set_bits = kDefaultSetBits;
  std::vector<TraceRecord> records;
};

// Fixed seeds, one per family
constexpr uint64_t kSeedStream = 0x5f1a0001;
constexpr uint64_t kSeedCyclic = 0x5f1a0002;
constexpr uint64_t kSeedAlternating = 0x5f1a0003;
constexpr uint64_t kSeedAliased = 0x5f1a0004;
constexpr uint64_t kSeedImbalanced = 0x5f1a0005;
constexpr uint64_t kSeedStreamOverResident = 0x5f1a0006;
constexpr uint64_t kSeedPartitionMix = 0x5f1a0007;

class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed) {}
  uint64_t next();
  uint64_t below(uint64_t bound) { return next() % bound; }
  double unit() { return double(next() >> 11) * (1.0 / 9007199254740992.0); }

 private:
  uint64_t state_;
};

// Capacity in lines of a 16-way cache with 2^set_bits sets
inline uint64_t capacity_lines(unsigned set_bits) { return uint64_t(kWays) << set_bits; }

// A stream of lines never touched again
Trace make_stream(unsigned set_bits, uint64_t length, uint64_t seed = kSeedStream);

// A loop over factor x capacity lines, repeated passes times
Trace make_cyclic(unsigned set_bits, double factor, unsigned passes, uint64_t seed = kSeedCyclic);

// Phases that alternate between a loop over 0.75x capacity and a stream, both
// issued by the same signatures
Trace make_alternating(unsigned set_bits, unsigned phases, uint64_t phase_length,
                       uint64_t seed = kSeedAlternating);

// A loop over 0.5x capacity and an interleaved stream whose signatures fold to
// the same predictor entries
Trace make_aliased(const RefModel& folding, unsigned set_bits, uint64_t length,
                   uint64_t seed = kSeedAliased);

// Four partitions with shares of 70, 20, 5 and 5 percent: a stream, a loop
// over 0.5x capacity and two small loops
Trace make_imbalanced(unsigned set_bits, uint64_t length, uint64_t seed = kSeedImbalanced);

// A loop over resident_factor x capacity lines with a stream interleaved at
// stream_share of the accesses
Trace make_stream_over_resident(unsigned set_bits, double resident_factor, double stream_share,
                                uint64_t length, uint64_t seed = kSeedStreamOverResident);

// Two partitions at once: partition 0 loops over 0.625x capacity on half the
// accesses, and partition 1 runs the aliased family with a loop over 0.25x
// capacity and a stream on a quarter each
Trace make_partition_mix(const RefModel& folding, unsigned set_bits, uint64_t length,
                         uint64_t seed = kSeedPartitionMix);

}  // namespace sfl
