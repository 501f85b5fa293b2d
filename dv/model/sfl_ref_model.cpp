#include "sfl_ref_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

namespace sfl {

// LINE DATA HELPERS
LineData merge_line(const LineData& old_line, const LineData& write, uint64_t byte_en) {
  LineData merged = old_line;
  for (unsigned b = 0; b < kLineBytes; ++b) {
    if ((byte_en >> b) & 1) merged.bytes[b] = write.bytes[b];
  }
  for (unsigned g = 0; g < kGranules; ++g) {
    uint64_t granule = (byte_en >> (8 * g)) & 0xff;
    uint8_t bit = 1u << g;
    if (granule == 0xff) {
      merged.poison = (merged.poison & ~bit) | (write.poison & bit);
    } else if (granule != 0) {
      merged.poison |= write.poison & bit;
    }
  }
  return merged;
}

static uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

LineData pattern_line(uint64_t line_addr, uint64_t salt) {
  LineData line;
  for (unsigned word = 0; word < kLineBytes / 8; ++word) {
    uint64_t value = mix64(line_addr * 8 + word + (salt << 48));
    for (unsigned b = 0; b < 8; ++b) line.bytes[word * 8 + b] = uint8_t(value >> (8 * b));
  }
  return line;
}

std::string hex_line(const LineData& line) {
  std::string text;
  char buffer[4];
  for (int b = kLineBytes - 1; b >= 0; --b) {
    std::snprintf(buffer, sizeof buffer, "%02x", line.bytes[b]);
    text += buffer;
  }
  std::snprintf(buffer, sizeof buffer, "%02x", line.poison);
  return text + " poison " + buffer;
}

Config::Config() {
  for (unsigned p = 0; p < kPartitions; ++p) {
    way_mask[p] = 0xffff;
    quota_min[p] = 0;
    quota_max[p] = 0xffff;
    part_group[p] = p % 4;
  }
}

// ADDRESSING
RefModel::RefModel(unsigned set_bits) : set_bits_(set_bits) {
  if (set_bits_ < 6 || set_bits_ > 16) {
    std::fprintf(stderr, "sfl_ref_model: set bits %u out of range\n", set_bits_);
    std::abort();
  }
  initial_memory_ = [](uint64_t line_addr) { return pattern_line(line_addr); };
  reset();
}

unsigned RefModel::set_index(uint64_t line_addr) const {
  uint64_t mask = (1ull << set_bits_) - 1;
  return unsigned((line_addr ^ (line_addr >> set_bits_)) & mask);
}

uint64_t RefModel::tag_of(uint64_t line_addr) const {
  uint64_t line_mask = (1ull << kLineAddrBits) - 1;
  return (line_addr & line_mask) >> set_bits_;
}

uint64_t RefModel::line_addr_of(uint64_t tag, unsigned set) const {
  uint64_t mask = (1ull << set_bits_) - 1;
  return (tag << set_bits_) | ((set ^ tag) & mask);
}

// RESET
void RefModel::reset() {
  unsigned count = sets() * kWays;
  lines_.assign(count, LineState{});
  data_.assign(count, LineData{});
  access_count_.assign(sets(), 0);
  reserved_.assign(sets(), 0);
  uncorrectable_.assign(sets(), 0);
  data_ce_.assign(count, 0);
  data_ue_.assign(count, 0);
  uncorrectable_raw_.clear();
  predictor_poisoned_.clear();
  shadow_ = Config{};
  active_ = Config{};
  predictor_reset_value_ = kPredictorResetDefault;
  predictor_ecc_force_ = false;
  predictor_.fill(predictor_reset_value_);
  for (auto& sampled : sampler_) sampled = SamplerSet{};
  sampler_key_ = 0;
  selector_.fill(kSelectorMidpoint);
  miss_count_.fill(0);
  occupancy_.fill(0);
  way_state_.fill(WayState::kEnabled);
  training_log_.clear();
}

// POLICY FUNCTIONS
// One leader of each kind per region of 2^(S-5) sets, placed by partition
static bool leader(unsigned set, unsigned partition, unsigned set_bits, unsigned kind) {
  unsigned offset_bits = set_bits - 5;
  unsigned region = (set >> offset_bits) & 31;
  unsigned offset = set & ((1u << offset_bits) - 1);
  unsigned x = (region ^ ((partition & 15) << 1)) & ((1u << (offset_bits - 1)) - 1);
  return offset == ((kind << (offset_bits - 1)) | x);
}

bool RefModel::learned_leader(unsigned set, unsigned partition) const {
  return leader(set, partition, set_bits_, 0);
}

bool RefModel::srrip_leader(unsigned set, unsigned partition) const {
  return leader(set, partition, set_bits_, 1);
}

Policy RefModel::policy_for(unsigned set, unsigned partition) const {
  if (predictor_ecc_force_) return Policy::kSrrip;
  if (active_.policy_mode == kModeForceSrrip) return Policy::kSrrip;
  if (active_.policy_mode == kModeForceLearned) return Policy::kLearned;
  if (learned_leader(set, partition)) return Policy::kLearned;
  if (srrip_leader(set, partition)) return Policy::kSrrip;
  return selector_[partition] < kSelectorMidpoint ? Policy::kLearned : Policy::kSrrip;
}

int RefModel::sampler_slot(unsigned set) const {
  unsigned key_mask = (1u << (set_bits_ - 6)) - 1;
  if ((set >> 6) != ((set ^ sampler_key_) & key_mask)) return -1;
  return int(set & 63);
}

unsigned RefModel::predictor_index(unsigned partition, bool hit, uint16_t signature,
                                   bool prefetch) const {
  unsigned folded = (signature & 0xff) ^ ((signature >> 8) & 0xf) ^ (prefetch ? 0x80 : 0);
  unsigned group = active_.part_group[partition & 15] & 3;
  return (group << 9) | (hit ? 0x100u : 0u) | (folded & 0xff);
}

uint16_t RefModel::partial_tag(uint64_t line_addr) const {
  uint64_t tag = tag_of(line_addr);
  return uint16_t((tag ^ (tag >> 12)) & 0xfff);
}

int8_t RefModel::etr_from_distance(uint8_t distance) {
  int value = distance >> 3;
  return int8_t(std::min(value, kEtrMax));
}

// A value of 8 beats every ETR but an overdue -8, and 0 beats none
uint8_t RefModel::bypass_value(uint8_t distance) { return distance >= kBypassMinDistance ? 8 : 0; }

uint8_t RefModel::td_update(uint8_t old_value, uint8_t sample) {
  int difference = int(sample) - int(old_value);
  if (difference == 0) return old_value;
  int step = std::max(std::abs(difference) >> 4, 1);
  int next = old_value + (difference > 0 ? step : -step);
  return uint8_t(std::clamp(next, 0, int(kNoReuse)));
}

bool RefModel::eligible(unsigned set, unsigned way, unsigned partition) const {
  if (way_state_[way] != WayState::kEnabled) return false;
  if ((reserved_[set] >> way) & 1) return false;
  const LineState& state = line(set, way);
  bool valid = state.valid && !((uncorrectable_[set] >> way) & 1);
  unsigned owner = state.partition;
  unsigned p = partition;
  if (occupancy_[p] >= active_.quota_max[p]) return valid && owner == p;
  bool in_mask = (active_.way_mask[p] >> way) & 1;
  bool owner_over = valid && occupancy_[owner] > active_.quota_max[owner];
  if (!in_mask && !owner_over) return false;
  bool protected_line = valid && owner != p && occupancy_[owner] <= active_.quota_min[owner] &&
                        ((active_.way_mask[owner] >> way) & 1);
  return !protected_line;
}

VictimChoice RefModel::choose_victim(unsigned set, unsigned partition, Policy policy, bool read,
                                     uint8_t predicted_distance) const {
  VictimChoice choice;
  for (unsigned way = 0; way < kWays; ++way) {
    if (!eligible(set, way, partition)) continue;
    uint16_t bit = uint16_t(1u << way);
    choice.eligible |= bit;
    const LineState& state = line(set, way);
    bool valid = state.valid && !((uncorrectable_[set] >> way) & 1);
    if (!valid) {
      choice.invalid_class |= bit;
      continue;
    }
    unsigned owner = state.partition;
    bool outside = !((active_.way_mask[owner] >> way) & 1);
    if (outside || occupancy_[owner] > active_.quota_max[owner]) {
      choice.preferred_class |= bit;
    } else {
      choice.rest_class |= bit;
    }
  }
  if (choice.eligible == 0) return choice;

  // Bypass
  if (policy == Policy::kLearned && read && active_.bypass_enable && choice.invalid_class == 0) {
    int largest = 0;
    for (unsigned way = 0; way < kWays; ++way) {
      if ((choice.eligible >> way) & 1) largest = std::max(largest, std::abs(int(line(set, way).etr)));
    }
    if (int(bypass_value(predicted_distance)) > largest) {
      choice.bypass = true;
      return choice;
    }
  }

  // Class order
  if (choice.invalid_class) {
    for (unsigned way = 0; way < kWays; ++way) {
      if ((choice.invalid_class >> way) & 1) {
        choice.way = int(way);
        return choice;
      }
    }
  }
  uint16_t candidates = choice.preferred_class ? choice.preferred_class : choice.rest_class;

  // Ranking
  int best = -1;
  for (unsigned way = 0; way < kWays; ++way) {
    if (!((candidates >> way) & 1)) continue;
    if (best < 0) {
      best = int(way);
      continue;
    }
    const LineState& state = line(set, way);
    const LineState& chosen = line(set, unsigned(best));
    if (policy == Policy::kSrrip) {
      if (state.rrpv > chosen.rrpv) best = int(way);
    } else {
      int magnitude = std::abs(int(state.etr));
      int chosen_magnitude = std::abs(int(chosen.etr));
      if (magnitude > chosen_magnitude ||
          (magnitude == chosen_magnitude && state.etr < 0 && chosen.etr >= 0)) {
        best = int(way);
      }
    }
  }
  choice.way = best;
  return choice;
}

// STATE UPDATES
void RefModel::age_learned(unsigned set) {
  for (unsigned way = 0; way < kWays; ++way) {
    LineState& state = line(set, way);
    if (state.valid && state.etr > kEtrMin) --state.etr;
  }
}

void RefModel::age_srrip(unsigned set, uint16_t candidates) {
  uint8_t largest = 0;
  for (unsigned way = 0; way < kWays; ++way) {
    if ((candidates >> way) & 1) largest = std::max(largest, line(set, way).rrpv);
  }
  uint8_t step = kRrpvMax - largest;
  for (unsigned way = 0; way < kWays; ++way) {
    LineState& state = line(set, way);
    if (!state.valid) continue;
    state.rrpv = uint8_t(std::min<unsigned>(kRrpvMax, state.rrpv + step));
  }
}

void RefModel::train(unsigned index, uint8_t sample) {
  uint8_t old_value = predictor_[index];
  predictor_[index] = td_update(old_value, sample);
  predictor_poisoned_.erase(index);
  if (log_training_) training_log_.push_back({index, sample, old_value, predictor_[index]});
}

void RefModel::sampler_access(unsigned set, uint64_t line_addr, unsigned index) {
  int slot = sampler_slot(set);
  if (slot < 0) return;
  SamplerSet& sampled = sampler_[unsigned(slot)];
  uint8_t now = sampled.timestamp;
  uint16_t ptag = partial_tag(line_addr);

  // Expiry at age 127
  for (auto& entry : sampled.entries) {
    if (entry.valid && uint8_t(now - entry.timestamp) == kNoReuse) {
      train(entry.predictor_index, kNoReuse);
      entry.valid = false;
    }
  }

  // Match
  SamplerEntry* match = nullptr;
  for (auto& entry : sampled.entries) {
    if (entry.valid && entry.partial_tag == ptag) {
      match = &entry;
      break;
    }
  }
  if (match) {
    train(match->predictor_index, uint8_t(now - match->timestamp));
    match->predictor_index = uint16_t(index);
    match->timestamp = now;
  } else {
    SamplerEntry* slot_entry = nullptr;
    for (auto& entry : sampled.entries) {
      if (!entry.valid) {
        slot_entry = &entry;
        break;
      }
    }
    if (!slot_entry) {
      uint8_t oldest_age = 0;
      for (auto& entry : sampled.entries) {
        uint8_t age = uint8_t(now - entry.timestamp);
        if (!slot_entry || age > oldest_age) {
          slot_entry = &entry;
          oldest_age = age;
        }
      }
      train(slot_entry->predictor_index, kNoReuse);
    }
    slot_entry->valid = true;
    slot_entry->partial_tag = ptag;
    slot_entry->predictor_index = uint16_t(index);
    slot_entry->timestamp = now;
  }
  sampled.timestamp = uint8_t(now + 1);
}

// One operation handles only the lowest uncorrectable way of its set. The
// others stay invalid for hit and victim search until a later operation.
// With defer_count the caller moves the owner's count itself and gets the
// owner back, or -1.
int RefModel::clear_uncorrectable(unsigned set, bool defer_count) {
  uint16_t flagged = uncorrectable_[set] & uint16_t(~disabled_ways());
  if (!flagged) return -1;
  unsigned way = 0;
  while (!((flagged >> way) & 1)) ++way;
  LineState& state = line(set, way);
  bool raw_valid = state.valid;
  unsigned raw_partition = state.partition;
  auto raw = uncorrectable_raw_.find(set * kWays + way);
  if (raw != uncorrectable_raw_.end()) {
    raw_valid = raw->second.first;
    raw_partition = raw->second.second & 15;
    uncorrectable_raw_.erase(raw);
  }
  if (!defer_count && raw_valid && occupancy_[raw_partition] > 0) --occupancy_[raw_partition];
  state = LineState{};
  drop_data_errors(set, way);
  uncorrectable_[set] &= uint16_t(~(1u << way));
  return defer_count && raw_valid ? int(raw_partition) : -1;
}

void RefModel::count_miss(unsigned set, unsigned partition) {
  ++miss_count_[partition];
  bool dueling = active_.policy_mode != kModeForceSrrip &&
                 active_.policy_mode != kModeForceLearned && !predictor_ecc_force_;
  if (!dueling) return;

  // Every partition's miss counts toward the selectors of the partitions the set leads for
  for (unsigned p = 0; p < kPartitions; ++p) {
    if (learned_leader(set, p) && selector_[p] < kSelectorMax) ++selector_[p];
    if (srrip_leader(set, p) && selector_[p] > 0) --selector_[p];
  }
}

void RefModel::invalidate_way(unsigned set, unsigned way) {
  LineState& state = line(set, way);
  if (state.valid && occupancy_[state.partition] > 0) --occupancy_[state.partition];
  state.valid = false;
  state.dirty = false;
  drop_data_errors(set, way);
}

// DATA ERRORS
void RefModel::inject_data_errors(unsigned set, unsigned way, uint8_t correctable, uint8_t uncorrectable) {
  unsigned i = set * kWays + way;
  data_ue_[i] |= uncorrectable;
  data_ce_[i] = uint8_t((data_ce_[i] | correctable) & ~data_ue_[i]);
}

void RefModel::drop_data_errors(unsigned set, unsigned way) {
  data_ce_[set * kWays + way] = 0;
  data_ue_[set * kWays + way] = 0;
}

// The line as read from the RAM, uncorrectable granules poisoned
LineData RefModel::read_line(unsigned set, unsigned way, DataErrors* seen) const {
  unsigned i = set * kWays + way;
  uint8_t ce = data_ce_[i];
  uint8_t ue = data_ue_[i];
  seen->corrected += unsigned(__builtin_popcount(ce));
  if (ue && seen->way < 0) {
    seen->uncorrectable = ue;
    seen->multiple = __builtin_popcount(unsigned(ce | ue)) > 1;
    seen->way = int(way);
    seen->set = set;
    seen->line_addr = line_addr_of(line(set, way).tag, set);
  }
  LineData read = data_[i];
  read.poison |= ue;
  return read;
}

int RefModel::find_way(uint64_t line_addr) const {
  unsigned set = set_index(line_addr);
  uint64_t tag = tag_of(line_addr);
  for (unsigned way = 0; way < kWays; ++way) {
    if (way_state_[way] == WayState::kDisabled) continue;
    if ((uncorrectable_[set] >> way) & 1) continue;
    const LineState& state = line(set, way);
    if (state.valid && state.tag == tag) return int(way);
  }
  return -1;
}

void RefModel::recount_occupancy() {
  occupancy_.fill(0);
  for (const auto& state : lines_) {
    if (state.valid) ++occupancy_[state.partition];
  }
}

uint16_t RefModel::disabled_ways() const {
  uint16_t mask = 0;
  for (unsigned way = 0; way < kWays; ++way) {
    if (way_state_[way] == WayState::kDisabled) mask |= uint16_t(1u << way);
  }
  return mask;
}

void RefModel::set_reserved(unsigned set, unsigned way, bool reserved) {
  uint16_t bit = uint16_t(1u << way);
  reserved_[set] = reserved ? (reserved_[set] | bit) : (reserved_[set] & ~bit);
}

void RefModel::inject_tag_uncorrectable(unsigned set, unsigned way) {
  if (way_state_[way] == WayState::kDisabled) return;
  uncorrectable_[set] |= uint16_t(1u << way);
}

void RefModel::inject_tag_uncorrectable(unsigned set, unsigned way, bool raw_valid,
                                        uint8_t raw_partition) {
  if (way_state_[way] == WayState::kDisabled) return;
  uncorrectable_[set] |= uint16_t(1u << way);
  uncorrectable_raw_[set * kWays + way] = {raw_valid, raw_partition};
}

uint8_t RefModel::predictor_lookup(unsigned index) const {
  return predictor_poisoned_.count(index) ? predictor_reset_value_ : predictor_[index];
}

// MEMORY
LineData RefModel::memory_line(uint64_t line_addr) const {
  auto found = memory_.find(line_addr);
  if (found != memory_.end()) return found->second;
  return initial_memory_(line_addr);
}

void RefModel::memory_write(const MemoryWrite& write) {
  memory_[write.line_addr] = merge_line(memory_line(write.line_addr), write.data, write.strobe);
}

LineData RefModel::current_line(uint64_t line_addr) const {
  int way = find_way(line_addr);
  if (way >= 0) return data_[set_index(line_addr) * kWays + unsigned(way)];
  return memory_line(line_addr);
}

// REQUESTS
Outcome RefModel::access(const Request& request) {
  Outcome out;
  if (request.opcode > kOpStash) {
    out.error = true;
    out.rsp_error = true;
    return out;
  }
  bool read = request.opcode == kOpRead;
  uint64_t byte_en = request.opcode == kOpWritePartial ? request.byte_en : kAllBytes;
  unsigned set = set_index(request.line_addr);
  unsigned partition = request.partition & 15;
  if (request.opcode == kOpStash && active_.stash_override) partition = active_.stash_partition & 15;
  out.set = set;
  out.partition = uint8_t(partition);
  out.rsp_data = read;

  // The damaged way leaves its owner's count in this commit, so the quota
  // checks of the victim search still see the count of earlier commits
  int damaged_owner = clear_uncorrectable(set, true);
  int hit_way = find_way(request.line_addr);
  bool hit = hit_way >= 0;
  Policy policy = policy_for(set, partition);
  bool prefetch = read && request.prefetch;
  unsigned index = predictor_index(partition, hit, request.signature, prefetch);
  uint8_t distance = predictor_lookup(index);
  out.policy = policy;
  out.hit = hit;
  out.hit_way = hit_way;
  out.predictor_index = index;
  out.predicted_distance = distance;

  // The victim is ranked on the state read before this access updates it
  VictimChoice choice;
  if (!hit) choice = choose_victim(set, partition, policy, read, distance);
  if (damaged_owner >= 0 && occupancy_[damaged_owner] > 0) --occupancy_[damaged_owner];

  // Access count
  access_count_[set] = uint8_t((access_count_[set] + 1) & 7);
  if (access_count_[set] == 0) age_learned(set);

  if (hit) {
    unsigned way = unsigned(hit_way);
    LineState& state = line(set, way);
    LineData& line_data = data(set, way);
    // A read or partial write reads the whole line and rewrites it, and a
    // full-line write or stash replaces it without reading it
    if (read) {
      line_data = read_line(set, way, &out.data_errors);
      out.rsp = line_data;
    } else if (request.opcode == kOpWritePartial) {
      line_data = merge_line(read_line(set, way, &out.data_errors), request.wdata, byte_en);
      state.dirty = true;
    } else {
      line_data = merge_line(line_data, request.wdata, byte_en);
      state.dirty = true;
    }
    drop_data_errors(set, way);
    state.rrpv = 0;
    state.etr = etr_from_distance(distance);
    state.reused = true;
    sampler_access(set, request.line_addr, index);
    return out;
  }

  count_miss(set, partition);

  // Bypass or write-through
  if (choice.way < 0 || choice.bypass) {
    if (read) {
      out.bypass = true;
      out.memory_read = true;
      out.rsp = memory_line(request.line_addr);
      out.rsp_error = request.memory_read_error;
      if (request.memory_read_error) out.rsp.poison = 0xff;
    } else {
      // WUSER carries the flit's poison on granules with an enabled byte
      out.write_through = true;
      MemoryWrite write{request.line_addr, request.wdata, byte_en};
      uint8_t touched = 0;
      for (unsigned g = 0; g < kGranules; ++g) {
        if ((byte_en >> (8 * g)) & 0xff) touched |= uint8_t(1u << g);
      }
      write.data.poison &= touched;
      out.memory_writes.push_back(write);
      memory_write(write);
    }
    sampler_access(set, request.line_addr, index);
    return out;
  }

  // Victim. An uncorrectable way the operation did not handle (a request whose
  // mask leaves out a lower one) is overwritten as an invalid one. The line its
  // raw fields name is gone, so that owner loses it as if the way were handled.
  unsigned way = unsigned(choice.way);
  LineState& state = line(set, way);
  if ((uncorrectable_[set] >> way) & 1) {
    bool raw_valid = state.valid;
    unsigned raw_partition = state.partition;
    auto raw = uncorrectable_raw_.find(set * kWays + way);
    if (raw != uncorrectable_raw_.end()) {
      raw_valid = raw->second.first;
      raw_partition = raw->second.second & 15;
      uncorrectable_raw_.erase(raw);
    }
    if (raw_valid && occupancy_[raw_partition] > 0) --occupancy_[raw_partition];
    state = LineState{};
    uncorrectable_[set] &= uint16_t(~(1u << way));
  }
  out.allocated = true;
  out.victim_way = choice.way;
  if (state.valid) {
    if (policy == Policy::kSrrip) {
      uint16_t candidates = choice.preferred_class ? choice.preferred_class : choice.rest_class;
      age_srrip(set, candidates);
    }
    out.victim_valid = true;
    out.victim_dirty = state.dirty;
    out.victim_line_addr = line_addr_of(state.tag, set);
    out.victim_partition = state.partition;
    if (state.dirty) {
      MemoryWrite write{out.victim_line_addr, read_line(set, way, &out.data_errors), kAllBytes};
      out.memory_writes.push_back(write);
      memory_write(write);
    }
    invalidate_way(set, way);
  }
  drop_data_errors(set, way);

  // Fill
  LineData fill;
  if (request.opcode == kOpRead || request.opcode == kOpWritePartial) {
    out.memory_read = true;
    fill = memory_line(request.line_addr);
    if (request.memory_read_error) fill.poison = 0xff;
  }
  if (!read) fill = merge_line(fill, request.wdata, byte_en);
  data(set, way) = fill;
  if (read) {
    out.rsp = fill;
    out.rsp_error = request.memory_read_error;
  }
  state.valid = true;
  state.dirty = !read;
  state.partition = uint8_t(partition);
  state.prefetched = read && request.prefetch;
  state.reused = false;
  state.tag = tag_of(request.line_addr);
  state.rrpv = kRrpvInsert;
  state.etr = etr_from_distance(distance);
  ++occupancy_[partition];
  sampler_access(set, request.line_addr, index);
  return out;
}

// MAINTENANCE
MaintOutcome RefModel::maintain_line(unsigned set, unsigned way, bool clean, bool invalidate) {
  MaintOutcome out;
  LineState& state = line(set, way);
  if (!state.valid || way_state_[way] == WayState::kDisabled) return out;
  if ((uncorrectable_[set] >> way) & 1) return out;
  if (state.dirty && clean) {
    // The line is read for the write-back and left in place as it was
    MemoryWrite write{line_addr_of(state.tag, set), read_line(set, way, &out.data_errors), kAllBytes};
    out.memory_writes.push_back(write);
    memory_write(write);
    state.dirty = false;
  }
  if (invalidate) {
    if (state.dirty) ++out.dirty_lines_dropped;
    invalidate_way(set, way);
    ++out.lines_invalidated;
  }
  return out;
}

bool maint_op_from_code(unsigned code, MaintOp* op) {
  if (code < 0x1 || code > 0xd) return false;
  *op = MaintOp(code - 1);
  return true;
}

static void append(MaintOutcome& total, const MaintOutcome& part) {
  total.memory_writes.insert(total.memory_writes.end(), part.memory_writes.begin(),
                             part.memory_writes.end());
  total.lines_invalidated += part.lines_invalidated;
  total.dirty_lines_dropped += part.dirty_lines_dropped;
  total.data_errors.corrected += part.data_errors.corrected;
  if (total.data_errors.way < 0 && part.data_errors.way >= 0) {
    unsigned corrected = total.data_errors.corrected;
    total.data_errors = part.data_errors;
    total.data_errors.corrected = corrected;
  }
}

MaintOutcome RefModel::maintain(const MaintCommand& command) {
  MaintOutcome out;
  bool clean = false;
  bool invalidate = false;
  switch (command.op) {
    case MaintOp::kCleanAddr:
    case MaintOp::kCleanSetWay:
    case MaintOp::kCleanAll:
      clean = true;
      break;
    case MaintOp::kInvalidateAddr:
    case MaintOp::kInvalidateSetWay:
    case MaintOp::kInvalidateAll:
      invalidate = true;
      break;
    case MaintOp::kCleanInvalidateAddr:
    case MaintOp::kCleanInvalidateSetWay:
    case MaintOp::kCleanInvalidateAll:
      clean = true;
      invalidate = true;
      break;
    default:
      break;
  }
  switch (command.op) {
    case MaintOp::kCleanAddr:
    case MaintOp::kInvalidateAddr:
    case MaintOp::kCleanInvalidateAddr: {
      unsigned set = set_index(command.line_addr);
      clear_uncorrectable(set);
      int way = find_way(command.line_addr);
      if (way >= 0) append(out, maintain_line(set, unsigned(way), clean, invalidate));
      break;
    }
    case MaintOp::kCleanSetWay:
    case MaintOp::kInvalidateSetWay:
    case MaintOp::kCleanInvalidateSetWay:
      clear_uncorrectable(command.set);
      append(out, maintain_line(command.set, command.way, clean, invalidate));
      break;
    case MaintOp::kCleanAll:
    case MaintOp::kInvalidateAll:
    case MaintOp::kCleanInvalidateAll:
      for (unsigned set = 0; set < sets(); ++set) {
        for (unsigned way = 0; way < kWays; ++way) {
          clear_uncorrectable(set);
          append(out, maintain_line(set, way, clean, invalidate));
        }
      }
      break;
    case MaintOp::kWayDisable:
      if (way_state_[command.way] != WayState::kEnabled) break;
      way_disable_begin(command.way);
      for (unsigned set = 0; set < sets(); ++set) append(out, way_walk(set, command.way));
      way_disable_end(command.way);
      break;
    case MaintOp::kWayEnable:
      way_state_[command.way] = WayState::kEnabled;
      break;
    case MaintOp::kPredictorFlush: {
      unsigned group = command.group & 3;
      for (unsigned i = 0; i < kPredictorGroupEntries; ++i) {
        predictor_[group * kPredictorGroupEntries + i] = predictor_reset_value_;
        predictor_poisoned_.erase(group * kPredictorGroupEntries + i);
      }
      break;
    }
    case MaintOp::kSamplerRotate:
      sampler_key_ = uint8_t((sampler_key_ + 1) & ((1u << (set_bits_ - 6)) - 1));
      for (auto& sampled : sampler_) sampled = SamplerSet{};
      break;
  }
  return out;
}

void RefModel::way_disable_begin(unsigned way) { way_state_[way] = WayState::kDisabling; }

MaintOutcome RefModel::way_walk(unsigned set, unsigned way) {
  clear_uncorrectable(set);
  return maintain_line(set, way, true, true);
}

void RefModel::way_disable_end(unsigned way) { way_state_[way] = WayState::kDisabled; }

}  // namespace sfl
