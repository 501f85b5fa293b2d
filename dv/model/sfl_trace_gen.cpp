#include "sfl_trace_gen.h"

#include <cmath>

namespace sfl {

uint64_t Rng::next() {
  uint64_t x = (state_ += 0x9e3779b97f4a7c15ull);
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

// Regions are 2^32 lines apart and start on a 2^20-line boundary, so a loop
// of n x 2^S lines puts exactly n lines in every set.
static uint64_t region_base(Rng& rng, unsigned region) {
  return (uint64_t(region + 1) << 32) | (rng.below(256) << 20);
}

static std::vector<uint16_t> pick_signatures(Rng& rng, unsigned count) {
  std::vector<uint16_t> picked;
  while (picked.size() < count) {
    uint16_t candidate = uint16_t(rng.below(4096));
    bool fresh = true;
    for (uint16_t used : picked) fresh = fresh && used != candidate;
    if (fresh) picked.push_back(candidate);
  }
  return picked;
}

// One signature per 16-line chunk, so a loop looks like a few load PCs
static uint16_t chunk_signature(const std::vector<uint16_t>& signatures, uint64_t offset) {
  return signatures[(offset >> 4) % signatures.size()];
}

Trace make_stream(unsigned set_bits, uint64_t length, uint64_t seed) {
  Rng rng(seed);
  Trace trace{"stream", seed, set_bits, {}};
  uint64_t base = region_base(rng, 0);
  auto signatures = pick_signatures(rng, 2);
  trace.records.reserve(length);
  for (uint64_t i = 0; i < length; ++i) {
    trace.records.push_back({base + i, chunk_signature(signatures, i), 0, false});
  }
  return trace;
}

Trace make_cyclic(unsigned set_bits, double factor, unsigned passes, uint64_t seed) {
  Rng rng(seed);
  Trace trace{"cyclic", seed, set_bits, {}};
  uint64_t base = region_base(rng, 1);
  auto signatures = pick_signatures(rng, 4);
  uint64_t lines = uint64_t(std::llround(factor * double(capacity_lines(set_bits))));
  trace.records.reserve(lines * passes);
  for (unsigned pass = 0; pass < passes; ++pass) {
    for (uint64_t i = 0; i < lines; ++i) {
      trace.records.push_back({base + i, chunk_signature(signatures, i), 0, false});
    }
  }
  return trace;
}

Trace make_alternating(unsigned set_bits, unsigned phases, uint64_t phase_length, uint64_t seed) {
  Rng rng(seed);
  Trace trace{"alternating", seed, set_bits, {}};
  uint64_t loop_base = region_base(rng, 2);
  uint64_t stream_base = region_base(rng, 3);
  auto signatures = pick_signatures(rng, 4);
  uint64_t loop_lines = capacity_lines(set_bits) * 3 / 4;
  uint64_t loop_position = 0;
  uint64_t stream_position = 0;
  for (unsigned phase = 0; phase < phases; ++phase) {
    for (uint64_t i = 0; i < phase_length; ++i) {
      if (phase % 2 == 0) {
        uint64_t offset = loop_position++ % loop_lines;
        trace.records.push_back({loop_base + offset, chunk_signature(signatures, offset), 0, false});
      } else {
        uint64_t offset = stream_position++;
        trace.records.push_back({stream_base + offset, chunk_signature(signatures, offset), 0, false});
      }
    }
  }
  return trace;
}

// Signatures that differ from the given ones but fold to the same entries
static std::vector<uint16_t> alias_signatures(const RefModel& folding, Rng& rng, unsigned partition,
                                              const std::vector<uint16_t>& originals) {
  std::vector<uint16_t> aliases;
  for (uint16_t original : originals) {
    unsigned target = folding.predictor_index(partition, false, original, false);
    uint16_t alias = original;
    for (unsigned tries = 0; tries < 100000; ++tries) {
      uint16_t candidate = uint16_t(rng.below(4096));
      if (candidate != original && folding.predictor_index(partition, false, candidate, false) == target) {
        alias = candidate;
        break;
      }
    }
    aliases.push_back(alias);
  }
  return aliases;
}

Trace make_aliased(const RefModel& folding, unsigned set_bits, uint64_t length, uint64_t seed) {
  Rng rng(seed);
  Trace trace{"aliased", seed, set_bits, {}};
  uint64_t loop_base = region_base(rng, 4);
  uint64_t stream_base = region_base(rng, 5);
  auto loop_signatures = pick_signatures(rng, 2);
  auto stream_signatures = alias_signatures(folding, rng, 0, loop_signatures);

  uint64_t loop_lines = capacity_lines(set_bits) / 2;
  uint64_t loop_position = 0;
  uint64_t stream_position = 0;
  for (uint64_t i = 0; i < length; ++i) {
    if (rng.below(2) == 0) {
      uint64_t offset = loop_position++ % loop_lines;
      trace.records.push_back({loop_base + offset, chunk_signature(loop_signatures, offset), 0, false});
    } else {
      uint64_t offset = stream_position++;
      trace.records.push_back(
          {stream_base + offset, chunk_signature(stream_signatures, offset), 0, false});
    }
  }
  return trace;
}

Trace make_imbalanced(unsigned set_bits, uint64_t length, uint64_t seed) {
  Rng rng(seed);
  Trace trace{"imbalanced", seed, set_bits, {}};
  const unsigned shares[4] = {70, 20, 5, 5};
  uint64_t capacity = capacity_lines(set_bits);
  const uint64_t lines[4] = {0, capacity / 2, capacity / 10, capacity / 10};
  uint64_t bases[4];
  uint64_t positions[4] = {0, 0, 0, 0};
  std::vector<uint16_t> signatures[4];
  auto picked = pick_signatures(rng, 8);
  for (unsigned p = 0; p < 4; ++p) {
    bases[p] = region_base(rng, 6 + p);
    signatures[p].assign(picked.begin() + 2 * p, picked.begin() + 2 * p + 2);
  }
  for (uint64_t i = 0; i < length; ++i) {
    unsigned draw = unsigned(rng.below(100));
    unsigned p = 0;
    for (unsigned sum = shares[0]; draw >= sum; sum += shares[++p]) {
    }
    uint64_t offset = lines[p] ? positions[p]++ % lines[p] : positions[p]++;
    trace.records.push_back({bases[p] + offset, chunk_signature(signatures[p], offset), uint8_t(p), false});
  }
  return trace;
}

Trace make_stream_over_resident(unsigned set_bits, double resident_factor, double stream_share,
                                uint64_t length, uint64_t seed) {
  Rng rng(seed);
  Trace trace{"stream-over-resident", seed, set_bits, {}};
  uint64_t resident_base = region_base(rng, 10);
  uint64_t stream_base = region_base(rng, 11);
  auto picked = pick_signatures(rng, 6);
  std::vector<uint16_t> resident_signatures(picked.begin(), picked.begin() + 4);
  std::vector<uint16_t> stream_signatures(picked.begin() + 4, picked.end());
  uint64_t resident_lines =
      uint64_t(std::llround(resident_factor * double(capacity_lines(set_bits))));
  uint64_t resident_position = 0;
  uint64_t stream_position = 0;
  trace.records.reserve(length);
  for (uint64_t i = 0; i < length; ++i) {
    if (rng.unit() < stream_share) {
      uint64_t offset = stream_position++;
      trace.records.push_back(
          {stream_base + offset, chunk_signature(stream_signatures, offset), 1, false});
    } else {
      uint64_t offset = resident_position++ % resident_lines;
      trace.records.push_back(
          {resident_base + offset, chunk_signature(resident_signatures, offset), 0, false});
    }
  }
  return trace;
}

Trace make_partition_mix(const RefModel& folding, unsigned set_bits, uint64_t length, uint64_t seed) {
  Rng rng(seed);
  Trace trace{"partition-mix", seed, set_bits, {}};
  uint64_t cyclic_base = region_base(rng, 12);
  uint64_t loop_base = region_base(rng, 13);
  uint64_t stream_base = region_base(rng, 14);
  auto cyclic_signatures = pick_signatures(rng, 2);
  auto loop_signatures = pick_signatures(rng, 2);
  auto stream_signatures = alias_signatures(folding, rng, 1, loop_signatures);

  uint64_t cyclic_lines = capacity_lines(set_bits) * 5 / 8;
  uint64_t loop_lines = capacity_lines(set_bits) / 4;
  uint64_t cyclic_position = 0;
  uint64_t loop_position = 0;
  uint64_t stream_position = 0;
  trace.records.reserve(length);
  for (uint64_t i = 0; i < length; ++i) {
    unsigned draw = unsigned(rng.below(4));
    if (draw < 2) {
      uint64_t offset = cyclic_position++ % cyclic_lines;
      trace.records.push_back({cyclic_base + offset, chunk_signature(cyclic_signatures, offset), 0, false});
    } else if (draw == 2) {
      uint64_t offset = loop_position++ % loop_lines;
      trace.records.push_back({loop_base + offset, chunk_signature(loop_signatures, offset), 1, false});
    } else {
      uint64_t offset = stream_position++;
      trace.records.push_back({stream_base + offset, chunk_signature(stream_signatures, offset), 1, false});
    }
  }
  return trace;
}

}  // namespace sfl
