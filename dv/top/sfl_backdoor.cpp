#include "sfl_backdoor.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <regex>
#include <string>
#include <vector>

#include "Vsfl_slice__Dpi.h"
#include "sfl_trace_gen.h"
#include "svdpi.h"

namespace sfl {
namespace {

// RAM GEOMETRY
constexpr unsigned kTagCheckBits = 7;
constexpr unsigned kTagFlagBits = 8;  // valid, dirty, partition, prefetched, reused
constexpr unsigned kGranuleBits = 64;
constexpr unsigned kGranuleCheckBits = 8;
constexpr unsigned kGranuleCodeBits = kGranuleBits + kGranuleCheckBits;
constexpr unsigned kMacroSetBits = 8;  // data sub-bank depth
constexpr unsigned kGroupWays = 4;     // data ways per way group
constexpr unsigned kReuseBits = 7;
constexpr unsigned kPredCheckBits = 5;
constexpr unsigned kPredCodeBits = kReuseBits + kPredCheckBits;
constexpr unsigned kPredSweepBits = 8;
constexpr unsigned kPredHitBit = kPredSweepBits;
constexpr unsigned kSamplerEntryBits = 32;
constexpr unsigned kChunkBits = 32;

struct Ram {
  svScope scope = nullptr;
  unsigned depth = 0;
  unsigned width = 0;
};

struct Registry {
  std::map<std::string, Ram> by_path;
  Ram tag;
  Ram repl;
  Ram predictor[2];
  Ram sampler;
  std::map<std::pair<unsigned, unsigned>, Ram> data;  // way, sub-bank
};

Registry& registry() {
  static Registry instance;
  return instance;
}

// Verilator names generate blocks either way, depending on the flow
bool parse_data_bank(const std::string& path, unsigned* way, unsigned* sub_bank) {
  static const std::regex pattern(
      R"(u_data_array\.g_group(?:\[|__BRA__)(\d+)(?:\]|__KET__)\.g_way(?:\[|__BRA__)(\d+)(?:\]|__KET__)\.)"
      R"(g_sub_bank(?:\[|__BRA__)(\d+)(?:\]|__KET__)\.u_bank\.u_backdoor$)");
  std::smatch match;
  if (!std::regex_search(path, match, pattern)) return false;
  *way = unsigned(std::stoul(match[1])) * kGroupWays + unsigned(std::stoul(match[2]));
  *sub_bank = unsigned(std::stoul(match[3]));
  return true;
}

bool ends_with(const std::string& text, const std::string& tail) {
  return text.size() >= tail.size() && text.compare(text.size() - tail.size(), tail.size(), tail) == 0;
}

void classify(const std::string& path, const Ram& ram) {
  Registry& all = registry();
  unsigned way = 0;
  unsigned sub_bank = 0;
  if (ends_with(path, "u_tag_pipe.u_tag_ram.u_backdoor")) all.tag = ram;
  else if (ends_with(path, "u_tag_pipe.u_repl_ram.u_backdoor")) all.repl = ram;
  else if (ends_with(path, "u_predictor.u_lookup_ram.u_backdoor")) all.predictor[0] = ram;
  else if (ends_with(path, "u_predictor.u_train_ram.u_backdoor")) all.predictor[1] = ram;
  else if (ends_with(path, "u_sampler.u_row_ram.u_backdoor")) all.sampler = ram;
  else if (parse_data_bank(path, &way, &sub_bank)) all.data[{way, sub_bank}] = ram;
}

// WORD ACCESS
uint64_t read_bits(const Ram& ram, unsigned row, unsigned lsb, unsigned count) {
  svSetScope(ram.scope);
  uint64_t value = sfl_backdoor_peek(row, lsb);
  if (count > kChunkBits) value |= uint64_t(sfl_backdoor_peek(row, lsb + kChunkBits)) << kChunkBits;
  return count >= 64 ? value : value & ((1ull << count) - 1);
}

void write_bits(const Ram& ram, unsigned row, unsigned lsb, unsigned count, uint64_t value) {
  svSetScope(ram.scope);
  uint64_t mask = count >= 64 ? ~0ull : (1ull << count) - 1;
  sfl_backdoor_poke(row, lsb, uint32_t(value), uint32_t(mask));
  if (count > kChunkBits) {
    sfl_backdoor_poke(row, lsb + kChunkBits, uint32_t(value >> kChunkBits), uint32_t(mask >> kChunkBits));
  }
}

void flip_bit(const Ram& ram, unsigned row, unsigned position) {
  write_bits(ram, row, position, 1, read_bits(ram, row, position, 1) ^ 1);
}

// SECDED
// Extended Hamming code: data bits take the codeword positions from 3 up that
// are not powers of two, check bit i covers the positions with bit i set, and
// the top check bit is the parity of everything else. Poison inverts every
// Hamming bit, and the parity bit too when their count is even.
unsigned hamming_bits(unsigned data_bits) {
  unsigned width = 1;
  while ((1u << width) < data_bits + width + 2) ++width;
  return width;
}

std::vector<unsigned> data_positions(unsigned data_bits) {
  std::vector<unsigned> positions;
  for (unsigned candidate = 3; positions.size() < data_bits; ++candidate) {
    if ((candidate & (candidate - 1)) != 0) positions.push_back(candidate);
  }
  return positions;
}

enum class Check { kClean, kCorrected, kUncorrectable, kPoisoned };

Check decode(unsigned data_bits, uint64_t data, uint64_t check, uint64_t* fixed) {
  unsigned hamming = hamming_bits(data_bits);
  std::vector<unsigned> positions = data_positions(data_bits);
  unsigned syndrome = unsigned(check & ((1u << hamming) - 1));
  unsigned parity = unsigned(__builtin_popcountll(check) & 1);
  for (unsigned i = 0; i < data_bits; ++i) {
    if ((data >> i) & 1) {
      syndrome ^= positions[i];
      parity ^= 1;
    }
  }
  *fixed = data;
  unsigned last = data_bits + hamming;
  if (parity == 0) return syndrome == 0 ? Check::kClean : Check::kUncorrectable;
  if (syndrome == (1u << hamming) - 1) return Check::kPoisoned;
  if (syndrome > last) return Check::kUncorrectable;
  for (unsigned i = 0; i < data_bits; ++i) {
    if (positions[i] == syndrome) *fixed ^= 1ull << i;
  }
  return Check::kCorrected;
}

// Codeword bit chosen for an injection, as an offset from the word's LSB with
// the check bits above the data bits
std::vector<unsigned> pick_bits(unsigned code_bits, unsigned bits, uint64_t seed) {
  Rng rng(seed ^ 0x9e3779b97f4a7c15ull);
  std::vector<unsigned> picked;
  while (picked.size() < bits) {
    unsigned bit = unsigned(rng.below(code_bits));
    bool seen = false;
    for (unsigned other : picked) seen = seen || other == bit;
    if (!seen) picked.push_back(bit);
  }
  return picked;
}

// TAG ROW
unsigned tag_word_bits() { return kLineAddrBits - backdoor::set_bits() + kTagFlagBits; }
unsigned tag_code_bits() { return tag_word_bits() + kTagCheckBits; }

bool tag_ready(unsigned set, unsigned way) {
  const Ram& tag = registry().tag;
  return tag.scope != nullptr && set < tag.depth && way < kWays;
}

// DATA BANK
const Ram* data_bank(unsigned set, unsigned way, unsigned* row) {
  unsigned bank_set_bits = std::min(backdoor::set_bits(), kMacroSetBits);
  auto found = registry().data.find({way, set >> bank_set_bits});
  if (found == registry().data.end() || set >= backdoor::sets()) return nullptr;
  *row = set & ((1u << bank_set_bits) - 1);
  return &found->second;
}

}  // namespace

namespace backdoor {

unsigned sets() { return registry().tag.depth; }

unsigned set_bits() {
  unsigned bits = 0;
  while ((1u << bits) < sets()) ++bits;
  return bits;
}

unsigned ways() { return kWays; }

// PEEK
bool read_tag(unsigned set, unsigned way, TagView* view) {
  if (!tag_ready(set, way)) return false;
  const Ram& tag = registry().tag;
  unsigned word_bits = tag_word_bits();
  unsigned base = way * tag_code_bits();
  uint64_t check = read_bits(tag, set, base, kTagCheckBits);
  uint64_t word = read_bits(tag, set, base + kTagCheckBits, word_bits);
  uint64_t fixed = 0;
  Check result = decode(word_bits, word, check, &fixed);
  *view = TagView();
  view->ecc = result == Check::kClean ? 0 : result == Check::kCorrected ? 1 : 2;
  view->reused = fixed & 1;
  view->prefetched = (fixed >> 1) & 1;
  view->partition = unsigned((fixed >> 2) & 0xf);
  view->dirty = (fixed >> 6) & 1;
  view->valid = (fixed >> 7) & 1;
  uint64_t tag_value = fixed >> kTagFlagBits;
  unsigned mask = sets() - 1;
  view->line_addr = (tag_value << set_bits()) | ((set ^ unsigned(tag_value)) & mask);
  return true;
}

bool read_data(unsigned set, unsigned way, DataView* view) {
  unsigned row = 0;
  const Ram* bank = data_bank(set, way, &row);
  if (bank == nullptr) return false;
  *view = DataView();
  for (unsigned g = 0; g < kGranules; ++g) {
    unsigned base = g * kGranuleCodeBits;
    uint64_t data = read_bits(*bank, row, base, kGranuleBits);
    uint64_t check = read_bits(*bank, row, base + kGranuleBits, kGranuleCheckBits);
    uint64_t fixed = 0;
    Check result = decode(kGranuleBits, data, check, &fixed);
    if (result == Check::kCorrected) view->ce_granules |= uint8_t(1u << g);
    if (result == Check::kUncorrectable || result == Check::kPoisoned) {
      view->ue_granules |= uint8_t(1u << g);
      view->data.poison |= uint8_t(1u << g);
    }
    for (unsigned b = 0; b < 8; ++b) view->data.bytes[g * 8 + b] = uint8_t(fixed >> (8 * b));
  }
  return true;
}

// The entry's check bits sit below its data bits, as in a tag word
bool read_predictor(unsigned copy, unsigned index, unsigned* value, unsigned* ecc) {
  if (copy > 1 || index >= kPredictorEntries) return false;
  const Ram& ram = registry().predictor[copy];
  if (ram.scope == nullptr) return false;
  unsigned low = index & ((1u << kPredSweepBits) - 1);
  unsigned row = ((index >> (kPredHitBit + 1)) << kPredSweepBits) | low;
  bool hit = (index >> kPredHitBit) & 1;
  unsigned base = hit ? 0 : kPredCodeBits;
  uint64_t check = read_bits(ram, row, base, kPredCheckBits);
  uint64_t data = read_bits(ram, row, base + kPredCheckBits, kReuseBits);
  uint64_t fixed = 0;
  Check result = decode(kReuseBits, data, check, &fixed);
  *value = unsigned(fixed);
  *ecc = result == Check::kClean ? 0 : result == Check::kCorrected ? 1 : 2;
  return true;
}

// ERROR INJECTION
bool inject_tag_error(unsigned set, unsigned way, unsigned bits, uint64_t seed) {
  if (!tag_ready(set, way) || bits < 1 || bits > 2) return false;
  unsigned base = way * tag_code_bits();
  for (unsigned bit : pick_bits(tag_code_bits(), bits, seed)) flip_bit(registry().tag, set, base + bit);
  return true;
}

bool inject_data_error(unsigned set, unsigned way, unsigned granule, unsigned bits, uint64_t seed) {
  unsigned row = 0;
  const Ram* bank = data_bank(set, way, &row);
  if (bank == nullptr || granule >= kGranules || bits < 1 || bits > 2) return false;
  unsigned base = granule * kGranuleCodeBits;
  for (unsigned bit : pick_bits(kGranuleCodeBits, bits, seed)) flip_bit(*bank, row, base + bit);
  return true;
}

// An entry index is {group, hit, low bits}, and its row drops the hit bit.
// The hit entry is the low half of the row.
bool inject_predictor_error(unsigned copy, unsigned index, unsigned bits, uint64_t seed) {
  if (copy > 1 || index >= kPredictorEntries || bits < 1 || bits > 2) return false;
  const Ram& ram = registry().predictor[copy];
  if (ram.scope == nullptr) return false;
  unsigned low = index & ((1u << kPredSweepBits) - 1);
  unsigned row = ((index >> (kPredHitBit + 1)) << kPredSweepBits) | low;
  bool hit = (index >> kPredHitBit) & 1;
  unsigned base = hit ? 0 : kPredCodeBits;
  for (unsigned bit : pick_bits(kPredCodeBits, bits, seed)) flip_bit(ram, row, base + bit);
  return true;
}

// The sampler carries no check, so the flipped bits are used as they read.
bool inject_sampler_error(unsigned sampled_set, unsigned entry, unsigned bits, uint64_t seed) {
  const Ram& ram = registry().sampler;
  if (ram.scope == nullptr || sampled_set >= kSampledSets || entry >= kSamplerEntries || bits < 1 ||
      bits > 2) {
    return false;
  }
  unsigned base = entry * kSamplerEntryBits;
  for (unsigned bit : pick_bits(kSamplerEntryBits, bits, seed)) flip_bit(ram, sampled_set, base + bit);
  return true;
}

// The replacement-state RAM carries no check
bool inject_repl_error(unsigned, unsigned, uint64_t) { return false; }

bool sampler_writes(uint64_t* count) {
  const Ram& ram = registry().sampler;
  if (ram.scope == nullptr) return false;
  svSetScope(ram.scope);
  *count = sfl_backdoor_writes();
  return true;
}

bool predictor_writes(unsigned copy, uint64_t* count) {
  if (copy > 1 || registry().predictor[copy].scope == nullptr) return false;
  svSetScope(registry().predictor[copy].scope);
  *count = sfl_backdoor_writes();
  return true;
}

bool stick_tag_bits(unsigned set, unsigned way, unsigned bits, uint64_t seed) {
  if (!tag_ready(set, way) || bits < 1 || bits > 2) return false;
  unsigned base = way * tag_code_bits();
  svSetScope(registry().tag.scope);
  for (unsigned bit : pick_bits(tag_code_bits(), bits, seed)) {
    unsigned position = base + bit;
    unsigned lsb = position - position % kChunkBits;
    sfl_backdoor_stick(set, lsb, 1u << (position - lsb));
  }
  return true;
}

void clear_stuck_bits() {
  const Ram& tag = registry().tag;
  if (tag.scope == nullptr) return;
  svSetScope(tag.scope);
  sfl_backdoor_unstick();
}

}  // namespace backdoor
}  // namespace sfl

// A model built again in the same process registers every RAM again, and the
// newest scope replaces the old one.
extern "C" void sfl_backdoor_register(const char* path, unsigned depth, unsigned width) {
  sfl::Ram ram;
  ram.scope = svGetScope();
  ram.depth = depth;
  ram.width = width;
  sfl::registry().by_path[path] = ram;
  sfl::classify(path, ram);
}
