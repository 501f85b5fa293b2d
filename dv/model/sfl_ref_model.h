#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

namespace sfl {

// GEOMETRY
constexpr unsigned kWays = 16;
constexpr unsigned kLineBytes = 64;
constexpr unsigned kGranules = 8;
constexpr unsigned kPartitions = 16;
constexpr unsigned kLineAddrBits = 42;
constexpr unsigned kDefaultSetBits = 11;
constexpr unsigned kPredictorEntries = 2048;
constexpr unsigned kPredictorGroupEntries = 512;
constexpr unsigned kSampledSets = 64;
constexpr unsigned kSamplerEntries = 32;
constexpr unsigned kLeaderSetsPerPolicy = 32;
// PRED_RESET_VALUE after reset
constexpr uint8_t kPredictorResetDefault = 96;
// A read miss is bypassed only when its predicted distance is at least this
constexpr uint8_t kBypassMinDistance = 96;
constexpr unsigned kSelectorMax = 1023;
constexpr unsigned kSelectorMidpoint = 512;
constexpr uint8_t kNoReuse = 127;
constexpr int kEtrMin = -8;
constexpr int kEtrMax = 7;
constexpr uint8_t kRrpvMax = 3;
constexpr uint8_t kRrpvInsert = 2;
constexpr uint64_t kAllBytes = ~0ull;

// OPCODES
enum : uint8_t {
  kOpRead = 0,
  kOpWriteFull = 1,
  kOpWritePartial = 2,
  kOpStash = 3,
};

enum class Policy : uint8_t { kSrrip, kLearned };

enum : uint8_t {
  kModeDueling = 0,
  kModeForceSrrip = 1,
  kModeForceLearned = 2,
};

enum class WayState : uint8_t { kEnabled, kDisabling, kDisabled };

struct LineData {
  std::array<uint8_t, kLineBytes> bytes{};
  uint8_t poison = 0;  // one bit per 64-bit granule

  bool operator==(const LineData& other) const {
    return bytes == other.bytes && poison == other.poison;
  }
  bool operator!=(const LineData& other) const { return !(*this == other); }
};

// Byte-enable merge with the granule poison rule: a fully covered granule
// takes the write's poison bit, a partly covered one keeps the old poison
// and adds the write's bit.
LineData merge_line(const LineData& old_line, const LineData& write, uint64_t byte_en);

// Default memory contents: a fixed pattern from the line address.
LineData pattern_line(uint64_t line_addr, uint64_t salt = 0);

std::string hex_line(const LineData& line);

struct LineState {
  bool valid = false;
  bool dirty = false;
  uint8_t partition = 0;
  bool prefetched = false;
  bool reused = false;
  int8_t etr = 0;
  uint8_t rrpv = 0;
  uint64_t tag = 0;
};

struct Config {
  std::array<uint16_t, kPartitions> way_mask;
  std::array<uint16_t, kPartitions> quota_min;
  std::array<uint16_t, kPartitions> quota_max;
  std::array<uint8_t, kPartitions> part_group;
  uint8_t stash_partition = 15;
  bool stash_override = false;
  uint8_t policy_mode = kModeDueling;
  bool bypass_enable = true;

  Config();
};

struct Request {
  uint8_t opcode = kOpRead;
  uint64_t line_addr = 0;
  uint16_t txn_id = 0;
  uint8_t partition = 0;
  bool prefetch = false;
  uint16_t signature = 0;
  LineData wdata;
  uint64_t byte_en = kAllBytes;
  bool memory_read_error = false;  // the AXI memory answers the fill with an error
};

struct MemoryWrite {
  uint64_t line_addr = 0;
  LineData data;
  uint64_t strobe = kAllBytes;
};

// Stored data errors an operation met in the lines it read. Corrected
// granules are counted, and the first line with an uncorrectable granule is
// the one recorded.
struct DataErrors {
  unsigned corrected = 0;
  uint8_t uncorrectable = 0;
  bool multiple = false;  // the recorded line had more than one granule in error
  int way = -1;           // -1 when nothing is recorded
  unsigned set = 0;
  uint64_t line_addr = 0;
};

struct Outcome {
  bool error = false;  // unknown opcode
  bool hit = false;
  int hit_way = -1;
  Policy policy = Policy::kSrrip;
  uint8_t partition = 0;  // after the stash override
  unsigned set = 0;
  bool allocated = false;
  int victim_way = -1;
  bool victim_valid = false;
  bool victim_dirty = false;
  uint64_t victim_line_addr = 0;
  uint8_t victim_partition = 0;
  bool bypass = false;
  bool write_through = false;
  bool memory_read = false;
  std::vector<MemoryWrite> memory_writes;  // write-back or write-through
  bool rsp_data = false;                    // read data rather than a completion
  LineData rsp;
  bool rsp_error = false;
  unsigned predictor_index = 0;
  uint8_t predicted_distance = 0;
  DataErrors data_errors;
};

enum class MaintOp : uint8_t {
  kCleanAddr,
  kInvalidateAddr,
  kCleanInvalidateAddr,
  kCleanSetWay,
  kInvalidateSetWay,
  kCleanInvalidateSetWay,
  kCleanAll,
  kInvalidateAll,
  kCleanInvalidateAll,
  kWayDisable,
  kWayEnable,
  kPredictorFlush,
  kSamplerRotate,
};

// MAINT_CMD codes 0x1 to 0xD, false for a reserved code
bool maint_op_from_code(unsigned code, MaintOp* op);

struct MaintCommand {
  MaintOp op = MaintOp::kCleanAll;
  uint64_t line_addr = 0;
  unsigned set = 0;
  unsigned way = 0;
  unsigned group = 0;
};

struct MaintOutcome {
  std::vector<MemoryWrite> memory_writes;
  unsigned lines_invalidated = 0;
  unsigned dirty_lines_dropped = 0;
  DataErrors data_errors;
};

struct VictimChoice {
  uint16_t eligible = 0;
  uint16_t invalid_class = 0;
  uint16_t preferred_class = 0;
  uint16_t rest_class = 0;
  int way = -1;       // -1 when no eligible way
  bool bypass = false;
};

struct SamplerEntry {
  bool valid = false;
  uint16_t partial_tag = 0;
  uint16_t predictor_index = 0;
  uint8_t timestamp = 0;
};

struct SamplerSet {
  uint8_t timestamp = 0;
  std::array<SamplerEntry, kSamplerEntries> entries{};
};

struct TrainingEvent {
  unsigned predictor_index = 0;
  uint8_t sample = 0;
  uint8_t old_value = 0;
  uint8_t new_value = 0;
};

class RefModel {
 public:
  explicit RefModel(unsigned set_bits = kDefaultSetBits);

  // ADDRESSING
  unsigned set_bits() const { return set_bits_; }
  unsigned sets() const { return 1u << set_bits_; }
  unsigned set_index(uint64_t line_addr) const;
  uint64_t tag_of(uint64_t line_addr) const;
  uint64_t line_addr_of(uint64_t tag, unsigned set) const;

  // RESET AND CONFIGURATION
  // A reset drops every line, dirty ones included, and keeps memory.
  void reset();
  Config& shadow() { return shadow_; }
  const Config& active() const { return active_; }
  void commit() { active_ = shadow_; }
  void set_predictor_reset_value(uint8_t value) { predictor_reset_value_ = value & 0x7f; }
  uint8_t predictor_reset_value() const { return predictor_reset_value_; }
  void set_predictor_ecc_force(bool force) { predictor_ecc_force_ = force; }
  bool predictor_ecc_force() const { return predictor_ecc_force_; }

  // OPERATIONS
  Outcome access(const Request& request);
  MaintOutcome maintain(const MaintCommand& command);

  // Way flush-and-disable in steps, for traffic between walk operations.
  void way_disable_begin(unsigned way);
  MaintOutcome way_walk(unsigned set, unsigned way);
  void way_disable_end(unsigned way);
  void set_reserved(unsigned set, unsigned way, bool reserved);
  void inject_tag_uncorrectable(unsigned set, unsigned way);
  // As read through the backdoor: the raw valid bit and partition field of the
  // damaged word decide which occupancy counter falls
  void inject_tag_uncorrectable(unsigned set, unsigned way, bool raw_valid, uint8_t raw_partition);
  uint16_t uncorrectable_ways(unsigned set) const { return uncorrectable_[set]; }
  // Errors planted in the stored data of a valid way. An operation that reads
  // the line counts and records them, and one that writes the line whole or
  // drops it removes them without either.
  void inject_data_errors(unsigned set, unsigned way, uint8_t correctable, uint8_t uncorrectable);
  uint8_t correctable_granules(unsigned set, unsigned way) const { return data_ce_[set * kWays + way]; }
  uint8_t uncorrectable_granules(unsigned set, unsigned way) const { return data_ue_[set * kWays + way]; }
  // Lookups of the entry return PRED_RESET_VALUE until it is next written
  void inject_predictor_uncorrectable(unsigned index) { predictor_poisoned_.insert(index); }

  // POLICY FUNCTIONS
  Policy policy_for(unsigned set, unsigned partition) const;
  bool learned_leader(unsigned set, unsigned partition) const;
  bool srrip_leader(unsigned set, unsigned partition) const;
  int sampler_slot(unsigned set) const;  // -1 when the set is not sampled
  unsigned predictor_index(unsigned partition, bool hit, uint16_t signature, bool prefetch) const;
  uint16_t partial_tag(uint64_t line_addr) const;
  static int8_t etr_from_distance(uint8_t distance);
  static uint8_t bypass_value(uint8_t distance);
  static uint8_t td_update(uint8_t old_value, uint8_t sample);
  bool eligible(unsigned set, unsigned way, unsigned partition) const;
  VictimChoice choose_victim(unsigned set, unsigned partition, Policy policy, bool read,
                             uint8_t predicted_distance) const;

  // STATE
  LineState& line(unsigned set, unsigned way) { return lines_[set * kWays + way]; }
  const LineState& line(unsigned set, unsigned way) const { return lines_[set * kWays + way]; }
  LineData& data(unsigned set, unsigned way) { return data_[set * kWays + way]; }
  uint8_t& access_count(unsigned set) { return access_count_[set]; }
  uint8_t& predictor(unsigned index) { return predictor_[index]; }
  uint8_t predictor_lookup(unsigned index) const;
  uint16_t& selector(unsigned partition) { return selector_[partition]; }
  uint32_t miss_count(unsigned partition) const { return miss_count_[partition]; }
  uint16_t occupancy(unsigned partition) const { return occupancy_[partition]; }
  void recount_occupancy();
  WayState way_state(unsigned way) const { return way_state_[way]; }
  uint16_t disabled_ways() const;
  SamplerSet& sampler_set(unsigned slot) { return sampler_[slot]; }
  uint8_t sampler_key() const { return sampler_key_; }
  const std::vector<TrainingEvent>& training_log() const { return training_log_; }
  void clear_training_log() { training_log_.clear(); }
  void set_training_log(bool enable) { log_training_ = enable; }
  int find_way(uint64_t line_addr) const;  // -1 on a miss

  // MEMORY
  void set_initial_memory(std::function<LineData(uint64_t)> initial) { initial_memory_ = std::move(initial); }
  LineData memory_line(uint64_t line_addr) const;
  void clear_memory() { memory_.clear(); }
  void memory_write(const MemoryWrite& write);
  // Latest value of a line, from the cache when resident, else memory.
  LineData current_line(uint64_t line_addr) const;

 private:
  void age_learned(unsigned set);
  void age_srrip(unsigned set, uint16_t candidates);
  void sampler_access(unsigned set, uint64_t line_addr, unsigned index);
  void train(unsigned index, uint8_t sample);
  int clear_uncorrectable(unsigned set, bool defer_count = false);
  void count_miss(unsigned set, unsigned partition);
  void invalidate_way(unsigned set, unsigned way);
  LineData read_line(unsigned set, unsigned way, DataErrors* seen) const;
  void drop_data_errors(unsigned set, unsigned way);
  MaintOutcome maintain_line(unsigned set, unsigned way, bool clean, bool invalidate);

  unsigned set_bits_;
  Config shadow_;
  Config active_;
  uint8_t predictor_reset_value_ = kPredictorResetDefault;
  bool predictor_ecc_force_ = false;
  std::vector<LineState> lines_;
  std::vector<LineData> data_;
  std::vector<uint8_t> access_count_;
  std::vector<uint16_t> reserved_;
  std::vector<uint16_t> uncorrectable_;
  std::vector<uint8_t> data_ce_;
  std::vector<uint8_t> data_ue_;
  std::unordered_map<unsigned, std::pair<bool, uint8_t>> uncorrectable_raw_;  // set * ways + way
  std::set<unsigned> predictor_poisoned_;
  std::array<uint8_t, kPredictorEntries> predictor_{};
  std::array<SamplerSet, kSampledSets> sampler_{};
  uint8_t sampler_key_ = 0;
  std::array<uint16_t, kPartitions> selector_{};
  std::array<uint32_t, kPartitions> miss_count_{};
  std::array<uint16_t, kPartitions> occupancy_{};
  std::array<WayState, kWays> way_state_{};
  std::unordered_map<uint64_t, LineData> memory_;
  std::function<LineData(uint64_t)> initial_memory_;
  std::vector<TrainingEvent> training_log_;
  bool log_training_ = false;
};

}  // namespace sfl
