#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>
#include <unordered_set>
#include <vector>

#include "sfl_backdoor.h"
#include "sfl_regs.h"
#include "sfl_top_case.h"
#include "sfl_top_tb.h"

namespace sfl {
namespace {

// ADDRESSES
constexpr unsigned kSetBits = kDefaultSetBits;
constexpr unsigned kSets = 1u << kSetBits;
constexpr unsigned kSetMask = kSets - 1;
constexpr uint64_t kStreamBase = 0x2000000000ull;

uint64_t line_in_set(unsigned set, uint64_t tag) {
  return (tag << kSetBits) | ((set ^ tag) & kSetMask);
}

unsigned set_of(uint64_t line) { return unsigned((line ^ (line >> kSetBits)) & kSetMask); }

// Hot lines for same-line races, crowded sets for evictions, wide lines across
// every set, and a stream of lines never used again that turns the cache over
struct Pools {
  std::vector<uint64_t> hot;
  std::vector<uint64_t> crowded;
  std::vector<uint64_t> wide;
  uint64_t stream_next = kStreamBase;
  std::unordered_set<uint64_t> written;

  uint64_t pick(Rng& rng, bool allow_stream) {
    unsigned roll = unsigned(rng.below(100));
    if (roll < 15) return hot[rng.below(hot.size())];
    if (roll < 35) return crowded[rng.below(crowded.size())];
    if (roll < 55 || !allow_stream) return wide[rng.below(wide.size())];
    return stream_next++;
  }
};

std::shared_ptr<Pools> make_pools(Rng& rng) {
  auto pools = std::make_shared<Pools>();
  std::unordered_set<uint64_t> seen;
  auto fresh = [&](uint64_t line) { return line < kStreamBase && seen.insert(line).second; };
  while (pools->hot.size() < 192) {
    uint64_t line = rng.below(kStreamBase);
    if (fresh(line)) pools->hot.push_back(line);
  }
  for (unsigned s = 0; s < 48; ++s) {
    unsigned set = unsigned(rng.below(kSets));
    for (unsigned t = 0; t < 36; ++t) {
      uint64_t line = line_in_set(set, rng.below(kStreamBase >> kSetBits));
      if (fresh(line)) pools->crowded.push_back(line);
    }
  }
  while (pools->wide.size() < 6000) {
    uint64_t line = rng.below(kStreamBase);
    if (fresh(line)) pools->wide.push_back(line);
  }
  return pools;
}

// TRAFFIC
LineData soak_line(Rng& rng, bool poison) {
  LineData line;
  for (unsigned word = 0; word < kLineBytes / 8; ++word) {
    uint64_t value = rng.next();
    for (unsigned b = 0; b < 8; ++b) line.bytes[word * 8 + b] = uint8_t(value >> (8 * b));
  }
  if (poison) line.poison = uint8_t(rng.next());
  return line;
}

void soak_request(Rng& rng, Pools& pools, uint8_t opcode, uint8_t partition, MeshRequest& request) {
  request.opcode = opcode;
  request.line_addr = pools.pick(rng, opcode != kOpStash);
  request.partition = partition;
  request.prefetch = rng.below(5) == 0;
  request.signature = uint16_t((rng.below(64) * 0x9e5) & 0xfff);
  request.wdata = soak_line(rng, rng.below(40) == 0);
  request.byte_en = opcode == kOpWritePartial ? random_byte_en(rng) : kAllBytes;
  if (opcode >= kOpWriteFull && opcode <= kOpStash) pools.written.insert(request.line_addr);
}

// Partitions r, r + 4, r + 8 and r + 12 for requester r
Agent soak_requester(unsigned index, std::shared_ptr<Pools> pools) {
  Agent agent;
  agent.name = "requester" + std::to_string(index);
  agent.rate = 0.6;
  agent.generate = [index, pools](Rng& rng, MeshRequest& request) {
    unsigned roll = unsigned(rng.below(100));
    uint8_t opcode = roll < 50   ? uint8_t(kOpRead)
                     : roll < 72 ? uint8_t(kOpWriteFull)
                     : roll < 98 ? uint8_t(kOpWritePartial)
                     : roll < 99 ? uint8_t(kOpStash)
                                 : uint8_t(4 + rng.below(4));
    soak_request(rng, *pools, opcode, uint8_t(index + 4 * rng.below(4)), request);
  };
  return agent;
}

Agent soak_stash_agent(std::shared_ptr<Pools> pools) {
  Agent agent;
  agent.name = "stash";
  agent.rate = 0.15;
  agent.max_outstanding = 16;
  agent.generate = [pools](Rng& rng, MeshRequest& request) {
    soak_request(rng, *pools, kOpStash, uint8_t(rng.below(kPartitions)), request);
  };
  return agent;
}

// Fetches are bounded by 64 MSHRs over the memory latency, so half the
// phases use a short latency to turn the cache over more often
MemoryTiming soak_memory(Rng& rng) {
  MemoryTiming timing;
  bool busy = rng.below(3) == 0;
  bool fast = rng.below(2) == 0;
  timing.latency_min = fast ? 20 : 80;
  timing.latency_max = fast ? 120 : 400;
  timing.ar_ready = busy ? 0.35 : 0.8;
  timing.aw_ready = busy ? 0.35 : 0.8;
  timing.w_ready = busy ? 0.4 : 0.85;
  timing.r_stall = busy ? 0.5 : 0.1;
  timing.b_stall = busy ? 0.5 : 0.1;
  timing.read_error = 0.004;
  timing.write_error = 0.004;
  timing.decode_error = 0.4;
  timing.exclusive_okay = 0.2;
  return timing;
}

// MAINTENANCE
struct Command {
  uint32_t code = 0;
  uint64_t line_addr = 0;
  uint32_t arg = 0;
};

bool predictor_class(uint32_t code) {
  return code == SFL_MAINT_PRED_FLUSH || code == SFL_MAINT_SAMPLER_ROTATE;
}

bool is_clean(uint32_t code) {
  switch (code) {
    case SFL_MAINT_CLEAN_ADDR:
    case SFL_MAINT_CLEAN_INVAL_ADDR:
    case SFL_MAINT_CLEAN_SETWAY:
    case SFL_MAINT_CLEAN_INVAL_SETWAY:
    case SFL_MAINT_CLEAN_ALL:
    case SFL_MAINT_CLEAN_INVAL_ALL:
    case SFL_MAINT_WAY_DISABLE:
      return true;
    default:
      return false;
  }
}


uint32_t setway_arg(unsigned set, unsigned way) {
  return (set & SFL_MAINT_ARG_SET_MASK) | (way << SFL_MAINT_ARG_WAY_SHIFT);
}

// ECC
struct TagInjection {
  unsigned set = 0;
  unsigned way = 0;
};

struct DataInjection {
  uint64_t line_addr = 0;
  unsigned set = 0;
  unsigned way = 0;
  uint8_t granules = 0;
};

// How often each maintenance check ran
struct CheckCounts {
  uint64_t wb_error = 0;           // cleans checked against the error B responses
  uint64_t wb_error_required = 0;  // of those, with an error B the bit had to show
  uint64_t wb_error_edge = 0;      // with an error B in the cycle before the access or in it, seen busy after
  uint64_t wb_error_before = 0;    // with an error B in the two cycles before that, and none later
  uint64_t way_state = 0;          // way disables and enables checked when seen done
  uint64_t replaced_disable = 0;   // way disables checked after another command took their place
  uint64_t replaced_enable = 0;    // the same for way enables
  uint64_t ce_unseen = 0;          // corrected counts whose bit the scrubber set out of the check's sight
};

struct CorrectableWords {
  unsigned tag = 0;
  unsigned data = 0;
};

unsigned fewer(unsigned before, unsigned after) { return before > after ? before - after : 0; }

struct Running {
  bool active = false;
  bool walk = false;  // visits every set, so it cannot end within a thousand cycles
  Command command;
  uint64_t written = 0;
  uint64_t last_busy = 0;  // latest poll that found the command still running
};

class Soak {
 public:
  Soak(const CaseArgs& args, uint64_t seed)
      : tb_(args.name, seed, args.verilator_seed), rng_(tb_.rng()) {}

  bool run();
  // Directed runs that must reach the rare branches of the maintenance checks
  bool run_wb_error_window();
  bool run_replaced_way();

 private:
  // PHASES
  void start_traffic();
  void stop_traffic();
  void traffic_phase(uint64_t cycles, bool with_reset);
  void slice_reset();
  void quiet_point(unsigned index, bool mid_clean);

  // ACTIONS
  void random_commit();
  void random_intervals();
  Command random_cache_command();
  Command random_predictor_command();
  void maintenance_step();
  bool start(const Command& command);
  void attempt_while_busy(Running& running, const Command& command);
  void poll();
  void completed(Running& running, uint32_t status);
  void replaced(Running& running, uint32_t code, uint64_t command_cycle);
  bool wait_commands(uint64_t limit);
  bool run_quiet(const Command& command);
  bool warm_up();
  bool probe_wb_error(int offset, const std::string& where);
  bool probe_replaced(uint32_t first, uint32_t next);
  void print_counts();

  // ECC
  void inject_errors();
  void plant_sampler_upsets(unsigned count);
  void upset_under_traffic();
  bool resident(unsigned* set, unsigned* way, TagView* view);
  bool clean_granule(unsigned set, unsigned way, unsigned granule);
  void flush_predictor_errors();
  void unsettle(uint32_t code, uint64_t line_addr, uint32_t arg);
  void settle();

  // CHECKS
  CorrectableWords correctable_words();
  void check_errors();
  void sample_record();
  bool record_matches(uint32_t info, uint64_t line, uint32_t set, uint32_t id, size_t errors_from,
                      size_t unknown_from);

  TopTb tb_;
  Rng& rng_;
  std::shared_ptr<Pools> pools_;
  Running cache_;
  Running predictor_;
  std::vector<Command> retries_;
  uint32_t last_accepted_ = 0;
  uint16_t disabled_ = 0;
  bool slice_walk_allowed_ = false;
  size_t errors_seen_ = 0;
  size_t unknown_seen_ = 0;
  uint64_t resets_ = 0;
  uint64_t commits_ = 0;
  uint64_t commands_ = 0;
  uint64_t refused_ = 0;
  uint64_t retried_ = 0;
  uint64_t refusals_required_ = 0;
  CheckCounts counts_;
  uint32_t status_seen_ = 0;  // ERR_STATUS bits found at quiet points
  uint32_t records_seen_ = 0;  // error record types matched
  bool record_cleared_ = false;  // ERR_INFO cleared under traffic since the latest quiet point
  bool quiet_ = false;
  std::unordered_set<uint64_t> unsettled_;  // written lines in the scope of an invalidate under traffic
  uint64_t traffic_invalidates_ = 0;
  uint64_t lines_settled_ = 0;

  // Injected since the latest reset
  std::vector<TagInjection> tag_ue_;
  std::vector<DataInjection> data_ue_;
  std::vector<unsigned> predictor_errors_;
  bool tag_ce_ = false;
  bool data_ce_ = false;
  CorrectableWords corrected_after_clear_;  // by the scrubber between the count and ERR_STATUS clears
  uint64_t injected_ = 0;
  uint64_t lines_lost_ = 0;
  uint64_t sampler_upsets_ = 0;
  uint64_t predictor_upsets_ = 0;  // planted under traffic
};

void Soak::start_traffic() {
  for (size_t a = 0; a < tb_.agents(); ++a) tb_.agent(a).limit = ~0ull;
}

void Soak::stop_traffic() {
  for (size_t a = 0; a < tb_.agents(); ++a) tb_.agent(a).limit = tb_.agent(a).issued;
}

// APB DRIVER
void Soak::random_commit() {
  const uint16_t minima[] = {0, 0, 16, 200, 2000};
  const uint16_t maxima[] = {0xffff, 0xffff, 0xffff, 6000, 600, 40, 0};
  for (unsigned p = 0; p < kPartitions; ++p) {
    uint16_t mask = rng_.below(3) == 0 ? 0xffff : uint16_t(rng_.next());
    tb_.write_reg(SFL_WAY_MASK_OFFSET(p), mask);
    uint32_t minimum = minima[rng_.below(5)];
    uint32_t maximum = maxima[rng_.below(7)];
    tb_.write_reg(SFL_QUOTA_OFFSET(p), minimum | (maximum << 16));
  }
  tb_.write_reg(SFL_PART_GROUP_OFFSET, uint32_t(rng_.next()));
  uint32_t policy = uint32_t(rng_.below(4)) | (rng_.below(4) ? SFL_POLICY_BYPASS_ENABLE : 0) |
                    uint32_t(rng_.below(kPartitions) << SFL_POLICY_STASH_PARTITION_SHIFT) |
                    (rng_.below(2) ? SFL_POLICY_STASH_OVERRIDE : 0);
  tb_.write_reg(SFL_POLICY_OFFSET, policy);
  tb_.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  tb_.step(7);
  if (tb_.read_reg(SFL_STATUS_OFFSET) & SFL_STATUS_COMMIT_PENDING) {
    tb_.fail("STATUS.COMMIT_PENDING still set 8 cycles after a commit under traffic");
  }
  ++commits_;
}

void Soak::random_intervals() {
  const uint32_t scrub[] = {0, 1, 3, 16, 64, 400};
  const uint32_t sampler[] = {0, 0, 700, 5000};
  tb_.write_reg(SFL_SCRUB_INTERVAL_OFFSET, scrub[rng_.below(6)]);
  tb_.write_reg(SFL_SAMPLER_INTERVAL_OFFSET, sampler[rng_.below(4)]);
  if (rng_.below(3) == 0) tb_.write_reg(SFL_PRED_RESET_VALUE_OFFSET, uint32_t(rng_.below(128)));
}

// An invalidate under traffic leaves the value of every written line in its
// scope open until the next quiet point settles it
void Soak::unsettle(uint32_t code, uint64_t line_addr, uint32_t arg) {
  std::vector<uint64_t> scope;
  if (code == SFL_MAINT_INVAL_ADDR) {
    scope.push_back(line_addr);
  } else if (code == SFL_MAINT_INVAL_SETWAY) {
    unsigned set = arg & SFL_MAINT_ARG_SET_MASK;
    for (uint64_t line : pools_->written) {
      if (set_of(line) == set) scope.push_back(line);
    }
  } else {
    return;
  }
  ++traffic_invalidates_;
  for (uint64_t line : scope) {
    if (unsettled_.insert(line).second) tb_.checker().line_unknown(line);
  }
}

// A quiet INVAL_ADDR of each unsettled line leaves memory's value as the line's value
void Soak::settle() {
  std::vector<uint64_t> lines(unsettled_.begin(), unsettled_.end());
  std::sort(lines.begin(), lines.end());
  for (uint64_t line : lines) {
    Command command;
    command.code = SFL_MAINT_INVAL_ADDR;
    command.line_addr = line;
    if (!start(command) || !wait_commands(20000)) return;
    tb_.line_relearned(line);
  }
  lines_settled_ += lines.size();
  unsettled_.clear();
}

// Invalidates by address and by set and way run under traffic too, the whole
// slice only at quiet points
Command Soak::random_cache_command() {
  Command command;
  unsigned way = unsigned(rng_.below(kWays));
  unsigned roll = unsigned(rng_.below(11));
  switch (roll) {
    case 0:
      command.code = SFL_MAINT_CLEAN_ADDR;
      break;
    case 1:
      command.code = SFL_MAINT_CLEAN_INVAL_ADDR;
      break;
    case 2:
      command.code = SFL_MAINT_CLEAN_SETWAY;
      break;
    case 3:
      command.code = SFL_MAINT_CLEAN_INVAL_SETWAY;
      break;
    case 4:
      command.code = slice_walk_allowed_ ? SFL_MAINT_CLEAN_ALL : SFL_MAINT_CLEAN_ADDR;
      break;
    case 5:
      command.code = slice_walk_allowed_ ? SFL_MAINT_CLEAN_INVAL_ALL : SFL_MAINT_CLEAN_INVAL_ADDR;
      break;
    case 6:
    case 7:
      command.code = SFL_MAINT_WAY_DISABLE;
      if (__builtin_popcount(disabled_) >= 3) command.code = SFL_MAINT_WAY_ENABLE;
      break;
    case 8:
      command.code = SFL_MAINT_WAY_ENABLE;
      if (disabled_ && rng_.below(4)) {
        do {
          way = unsigned(rng_.below(kWays));
        } while (!((disabled_ >> way) & 1));
      }
      break;
    case 9:
      command.code = SFL_MAINT_INVAL_ADDR;
      break;
    default:
      command.code = SFL_MAINT_INVAL_SETWAY;
      break;
  }
  command.line_addr = rng_.below(2) ? pools_->hot[rng_.below(pools_->hot.size())]
                                    : pools_->crowded[rng_.below(pools_->crowded.size())];
  unsigned set = rng_.below(2) ? set_of(command.line_addr) : unsigned(rng_.below(kSets));
  command.arg = setway_arg(set, way);
  return command;
}

Command Soak::random_predictor_command() {
  Command command;
  command.code = rng_.below(2) ? SFL_MAINT_PRED_FLUSH : SFL_MAINT_SAMPLER_ROTATE;
  command.arg = uint32_t(rng_.below(4)) << SFL_MAINT_ARG_GROUP_SHIFT;
  return command;
}

// Arguments, then the command. The class must be idle.
bool Soak::start(const Command& command) {
  bool predictor = predictor_class(command.code);
  Running& running = predictor ? predictor_ : cache_;

  // MAINT_ARG is shared, so the fields of a command running in the other
  // class are written back unchanged
  uint32_t arg = command.arg;
  if (predictor) {
    if (cache_.active) arg = (arg & SFL_MAINT_ARG_GROUP_MASK) | (cache_.command.arg & ~SFL_MAINT_ARG_GROUP_MASK);
  } else {
    if (predictor_.active) arg = (arg & ~SFL_MAINT_ARG_GROUP_MASK) | (predictor_.command.arg & SFL_MAINT_ARG_GROUP_MASK);
    tb_.write_reg(SFL_MAINT_ADDR_LO_OFFSET, uint32_t(command.line_addr));
    tb_.write_reg(SFL_MAINT_ADDR_HI_OFFSET, uint32_t(command.line_addr >> 32));
  }
  tb_.write_reg(SFL_MAINT_ARG_OFFSET, arg);
  if (!quiet_) unsettle(command.code, command.line_addr, command.arg);
  tb_.write_reg(SFL_MAINT_CMD_OFFSET, command.code);
  uint64_t command_cycle = tb_.apb_access_cycle();
  last_accepted_ = command.code;
  unsigned way = (command.arg & SFL_MAINT_ARG_WAY_MASK) >> SFL_MAINT_ARG_WAY_SHIFT;
  running.active = true;
  running.walk = command.code == SFL_MAINT_CLEAN_ALL || command.code == SFL_MAINT_CLEAN_INVAL_ALL ||
                 command.code == SFL_MAINT_INVAL_ALL ||
                 (command.code == SFL_MAINT_WAY_DISABLE && !((disabled_ >> way) & 1));
  running.command = command;
  running.written = command_cycle;
  running.last_busy = command_cycle;
  ++commands_;
  uint32_t status = tb_.read_reg(SFL_MAINT_STATUS_OFFSET);
  if (status & (predictor ? SFL_MAINT_STATUS_PRED_BUSY : SFL_MAINT_STATUS_CACHE_BUSY)) {
    running.last_busy = tb_.apb_access_cycle();
  }
  if (status & SFL_MAINT_STATUS_REFUSED) {
    tb_.fail("maintenance command " + hex64(command.code) + " refused with its class idle");
    tb_.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_REFUSED);
    running.active = false;
    return false;
  }
  uint32_t command_reg = tb_.read_reg(SFL_MAINT_CMD_OFFSET);
  if ((command_reg & SFL_MAINT_CMD_OPCODE_MASK) != command.code) {
    tb_.fail("MAINT_CMD reads " + hex64(command_reg) + " after command " + hex64(command.code));
  }
  if (command.code == SFL_MAINT_WAY_DISABLE) {
    uint32_t way_status = tb_.read_reg(SFL_WAY_STATUS_OFFSET);
    bool already = (disabled_ >> way) & 1;
    uint32_t expected = already ? disabled_
                                : (disabled_ | SFL_WAY_STATUS_DISABLING |
                                   (way << SFL_WAY_STATUS_DISABLING_WAY_SHIFT));
    if (way_status != expected) {
      tb_.fail("WAY_STATUS " + hex64(way_status) + " just after WAY_DISABLE of way " +
               std::to_string(way) + ", expected " + hex64(expected));
    }
  }
  return true;
}

// A second command of a busy class is refused and has no effect. Only the
// opcode is written, so the running command keeps its arguments.
void Soak::attempt_while_busy(Running& running, const Command& command) {
  bool must_refuse = running.walk && tb_.cycle() - running.written < 1000;
  if (must_refuse) ++refusals_required_;

  // Taken in place of a command that just ended, it runs with that command's arguments
  if (&running == &cache_) unsettle(command.code, running.command.line_addr, running.command.arg);
  tb_.write_reg(SFL_MAINT_CMD_OFFSET, command.code);
  uint64_t command_cycle = tb_.apb_access_cycle();
  uint32_t status = tb_.read_reg(SFL_MAINT_STATUS_OFFSET);
  uint64_t status_cycle = tb_.apb_access_cycle();
  if (status & SFL_MAINT_STATUS_REFUSED) {
    ++refused_;
    tb_.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_REFUSED);
    uint32_t command_reg = tb_.read_reg(SFL_MAINT_CMD_OFFSET) & SFL_MAINT_CMD_OPCODE_MASK;
    if (command_reg != last_accepted_) {
      tb_.fail("MAINT_CMD reads " + hex64(command_reg) + " after a refused command, expected " +
               hex64(last_accepted_));
    }
    retries_.push_back(command);
    return;
  }
  if (must_refuse) {
    tb_.fail("command " + hex64(command.code) + " accepted " +
             std::to_string(tb_.cycle() - running.written) + " cycles into command " +
             hex64(running.command.code));
  }

  replaced(running, command.code, command_cycle);
  uint32_t busy = &running == &cache_ ? SFL_MAINT_STATUS_CACHE_BUSY : SFL_MAINT_STATUS_PRED_BUSY;
  if (status & busy) running.last_busy = status_cycle;
}

// The running command had ended just before the attempt, and the attempt took
// its place with the old arguments. Accepting it cleared the done and
// WB_ERROR bits, so only the way state of the old command is checked.
void Soak::replaced(Running& running, uint32_t code, uint64_t command_cycle) {
  last_accepted_ = code;
  const Command& old = running.command;
  if (old.code == SFL_MAINT_WAY_DISABLE || old.code == SFL_MAINT_WAY_ENABLE) {
    unsigned way = (old.arg & SFL_MAINT_ARG_WAY_MASK) >> SFL_MAINT_ARG_WAY_SHIFT;
    uint16_t bit = uint16_t(1u << way);
    if (old.code == SFL_MAINT_WAY_DISABLE) {
      disabled_ |= bit;
    } else {
      disabled_ &= uint16_t(~bit);
    }

    // A WAY_ENABLE taking the place runs on the same way and may already have
    // ended, and a WAY_DISABLE shows its own walk above the disabled ways
    uint16_t way_status = uint16_t(tb_.read_reg(SFL_WAY_STATUS_OFFSET) & SFL_WAY_STATUS_DISABLED_MASK);
    bool enabled_since = code == SFL_MAINT_WAY_ENABLE && way_status == (disabled_ & uint16_t(~bit));
    ++(old.code == SFL_MAINT_WAY_DISABLE ? counts_.replaced_disable : counts_.replaced_enable);
    if (way_status != disabled_ && !enabled_since) {
      tb_.fail("WAY_STATUS disabled ways " + hex64(way_status) + " after command " + hex64(old.code) +
               " of way " + std::to_string(way) + " ended unobserved, expected " + hex64(disabled_));
    }
  }
  running.command.code = code;
  running.walk = false;
  running.written = command_cycle;
  running.last_busy = command_cycle;
  ++commands_;
}

void Soak::completed(Running& running, uint32_t status) {
  running.active = false;
  const Command& command = running.command;
  if (is_clean(command.code) && &running == &cache_) {
    bool error_during = false;
    bool error_inside = false;
    bool error_edge = false;
    uint64_t latest = 0;
    // A B reaches WB_ERROR two cycles after its handshake, so an error B from
    // the cycle before the access phase of the command write on sets the bit,
    // and one the latest busy poll could see must have set it
    for (const TopTb::AxiError& error : tb_.axi_errors()) {
      if (!error.write) continue;
      if (error.cycle + 1 < running.written) {
        latest = error.cycle;
        continue;
      }
      error_during = true;
      if (error.cycle + 2 <= running.last_busy) error_inside = true;
      if (error.cycle <= running.written && error.cycle + 2 <= running.last_busy) error_edge = true;
    }
    ++counts_.wb_error;
    if (error_inside) ++counts_.wb_error_required;
    if (error_edge) ++counts_.wb_error_edge;
    if (!error_during && latest + 3 >= running.written) ++counts_.wb_error_before;
    bool wb_error = status & SFL_MAINT_STATUS_WB_ERROR;
    if (wb_error && !error_during) {
      tb_.fail("MAINT_STATUS.WB_ERROR after command " + hex64(command.code) + " written in cycle " +
               std::to_string(running.written) + " with no error B response from the cycle before " +
               "(latest in cycle " + std::to_string(latest) + ")");
    }
    if (!wb_error && error_inside) {
      tb_.fail("MAINT_STATUS.WB_ERROR clear after command " + hex64(command.code) + " written in cycle " +
               std::to_string(running.written) + " although an error B response came by cycle " +
               std::to_string(running.last_busy - 2) + " of its latest busy poll");
    }
  }
  if (command.code == SFL_MAINT_WAY_DISABLE || command.code == SFL_MAINT_WAY_ENABLE) {
    unsigned way = (command.arg & SFL_MAINT_ARG_WAY_MASK) >> SFL_MAINT_ARG_WAY_SHIFT;
    if (command.code == SFL_MAINT_WAY_DISABLE) {
      disabled_ |= uint16_t(1u << way);
    } else {
      disabled_ &= uint16_t(~(1u << way));
    }
    ++counts_.way_state;
    uint32_t way_status = tb_.read_reg(SFL_WAY_STATUS_OFFSET);
    if (way_status != disabled_) {
      tb_.fail("WAY_STATUS " + hex64(way_status) + " after command " + hex64(command.code) +
               " of way " + std::to_string(way) + ", expected " + hex64(disabled_));
      disabled_ = uint16_t(way_status & SFL_WAY_STATUS_DISABLED_MASK);
    }
  }
  uint32_t done = &running == &cache_ ? SFL_MAINT_STATUS_CACHE_DONE : SFL_MAINT_STATUS_PRED_DONE;
  tb_.write_reg(SFL_MAINT_STATUS_OFFSET, done | (&running == &cache_ ? SFL_MAINT_STATUS_WB_ERROR : 0));
}

void Soak::poll() {
  if (!cache_.active && !predictor_.active) return;
  uint32_t status = tb_.read_reg(SFL_MAINT_STATUS_OFFSET);
  uint64_t read_cycle = tb_.apb_access_cycle();
  if (cache_.active) {
    if (status & SFL_MAINT_STATUS_CACHE_DONE) {
      completed(cache_, status);
    } else if (!(status & SFL_MAINT_STATUS_CACHE_BUSY)) {
      tb_.fail("MAINT_STATUS " + hex64(status) + " with command " + hex64(cache_.command.code) +
               " neither busy nor done");
      cache_.active = false;
    } else {
      cache_.last_busy = read_cycle;
    }
  }
  if (predictor_.active) {
    if (status & SFL_MAINT_STATUS_PRED_DONE) {
      completed(predictor_, status);
    } else if (!(status & SFL_MAINT_STATUS_PRED_BUSY)) {
      tb_.fail("MAINT_STATUS " + hex64(status) + " with command " +
               hex64(predictor_.command.code) + " neither busy nor done");
      predictor_.active = false;
    } else {
      predictor_.last_busy = read_cycle;
    }
  }
}

void Soak::maintenance_step() {
  poll();
  unsigned roll = unsigned(rng_.below(10));
  if (roll < 2) {
    // Reserved codes are refused whatever runs
    const uint32_t reserved[] = {0x0, 0xe, 0xf};
    tb_.write_reg(SFL_MAINT_CMD_OFFSET, reserved[rng_.below(3)]);
    uint32_t status = tb_.read_reg(SFL_MAINT_STATUS_OFFSET);
    if (!(status & SFL_MAINT_STATUS_REFUSED)) tb_.fail("reserved maintenance code not refused");
    tb_.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_REFUSED);
    return;
  }
  bool predictor = roll >= 7;
  Running& running = predictor ? predictor_ : cache_;
  Command command = predictor ? random_predictor_command() : random_cache_command();
  if (running.active) {
    attempt_while_busy(running, command);
    return;
  }
  for (size_t i = 0; i < retries_.size(); ++i) {
    bool slice_walk = retries_[i].code == SFL_MAINT_CLEAN_ALL || retries_[i].code == SFL_MAINT_CLEAN_INVAL_ALL;
    if (predictor_class(retries_[i].code) == predictor && (slice_walk_allowed_ || !slice_walk)) {
      command = retries_[i];
      ++retried_;
      retries_.erase(retries_.begin() + long(i));
      if (command.code == SFL_MAINT_WAY_DISABLE && __builtin_popcount(disabled_) >= 3) {
        command.code = SFL_MAINT_WAY_ENABLE;
      }
      break;
    }
  }
  if (start(command) && (command.code == SFL_MAINT_CLEAN_ALL || command.code == SFL_MAINT_CLEAN_INVAL_ALL)) {
    slice_walk_allowed_ = false;
  }
}

bool Soak::wait_commands(uint64_t limit) {
  uint64_t start = tb_.cycle();
  while ((cache_.active || predictor_.active) && tb_.ok()) {
    if (tb_.cycle() - start > limit) {
      tb_.fail("maintenance command not done after " + std::to_string(limit) + " cycles");
      return false;
    }
    tb_.step(32);
    poll();
  }
  return tb_.ok();
}

// A command at a quiet point, with the lines whose dirty data it drops
// handed to the checker
bool Soak::run_quiet(const Command& command) {
  // The line a set and way command drops is read through the backdoor first
  TagView target;
  bool setway = command.code == SFL_MAINT_INVAL_SETWAY;
  unsigned set = command.arg & SFL_MAINT_ARG_SET_MASK;
  unsigned way = (command.arg & SFL_MAINT_ARG_WAY_MASK) >> SFL_MAINT_ARG_WAY_SHIFT;
  if (setway && !backdoor::read_tag(set, way, &target)) {
    tb_.fail("backdoor cannot read tag set " + std::to_string(set));
    return false;
  }
  if (!start(command) || !wait_commands(400000)) return false;
  if (command.code == SFL_MAINT_INVAL_ADDR) tb_.line_dropped(command.line_addr);
  if (setway && target.valid && target.ecc == 0 && !((disabled_ >> way) & 1)) {
    tb_.line_dropped(target.line_addr);
  }
  if (command.code == SFL_MAINT_INVAL_ALL) {
    for (uint64_t line : pools_->written) tb_.line_dropped(line);
    uint64_t lines = tb_.check_occupancy();
    if (lines != 0) tb_.fail(std::to_string(lines) + " valid lines left after INVAL_ALL");
  }
  return tb_.wait_idle();
}

// ERROR RECORDS
// Correctable tag words and data granules left in the RAMs, read through the
// backdoor in no cycles
CorrectableWords Soak::correctable_words() {
  CorrectableWords words;
  for (unsigned set = 0; set < backdoor::sets(); ++set) {
    for (unsigned way = 0; way < kWays; ++way) {
      TagView tag;
      DataView data;
      if (backdoor::read_tag(set, way, &tag) && tag.ecc == 1) ++words.tag;
      if (backdoor::read_data(set, way, &data)) words.data += unsigned(__builtin_popcount(data.ce_granules));
    }
  }
  return words;
}

// At a quiet point every AXI error and unknown opcode since the previous check
// has reached the registers. Injected ECC errors may still wait for a lookup,
// so their types are allowed but not required.
void Soak::check_errors() {
  const std::vector<TopTb::AxiError>& errors = tb_.axi_errors();
  const std::vector<MeshRequest>& unknown = tb_.unknown_requests();
  uint32_t required = 0;
  size_t events = 0;
  for (size_t i = errors_seen_; i < errors.size(); ++i) {
    required |= 1u << (errors[i].write ? SFL_ERR_AXI_WR_ERR : SFL_ERR_AXI_RD_ERR);
    ++events;
  }
  if (unknown.size() > unknown_seen_) required |= 1u << SFL_ERR_MESH_OPCODE;
  events += unknown.size() - unknown_seen_;
  uint32_t allowed = required | (tag_ce_ ? 1u << SFL_ERR_TAG_CE : 0) |
                     (data_ce_ ? 1u << SFL_ERR_DATA_CE : 0) |
                     (tag_ue_.empty() ? 0 : 1u << SFL_ERR_TAG_UE) |
                     (data_ue_.empty() ? 0 : 1u << SFL_ERR_DATA_UE) |
                     (predictor_errors_.empty() ? 0 : 1u << SFL_ERR_PRED_ECC);
  bool recorded_ecc = allowed & ((1u << SFL_ERR_TAG_UE) | (1u << SFL_ERR_DATA_UE) | (1u << SFL_ERR_PRED_ECC));

  CorrectableWords before_status = correctable_words();
  uint32_t status = tb_.read_reg(SFL_ERR_STATUS_OFFSET);
  uint32_t enable = tb_.read_reg(SFL_IRQ_ENABLE_OFFSET);
  if ((status & required) != required || (status & ~allowed) != 0) {
    tb_.fail("ERR_STATUS " + hex64(status) + ", expected " + hex64(required) + " and at most " +
             hex64(allowed) + " from " + std::to_string(events) + " error events");
  }
  if (tb_.irq() != ((status & enable) != 0)) tb_.fail("slice_irq does not follow ERR_STATUS and IRQ_ENABLE");
  status_seen_ |= status;

  // Corrected counts move together with their status bits. The scrubber
  // still runs at a quiet point, and a word it corrects after the ERR_STATUS
  // read or between the two clears of the previous check leaves a count with
  // no bit seen. Such a count may not exceed the words corrected then, which
  // the backdoor sees as gone from the RAMs.
  uint32_t tag_count = tb_.read_reg(SFL_CE_TAG_COUNT_OFFSET);
  uint32_t data_count = tb_.read_reg(SFL_CE_DATA_COUNT_OFFSET);
  CorrectableWords before_clear = correctable_words();
  unsigned tag_unseen = corrected_after_clear_.tag + fewer(before_status.tag, before_clear.tag);
  unsigned data_unseen = corrected_after_clear_.data + fewer(before_status.data, before_clear.data);
  bool tag_bit = (status >> SFL_ERR_TAG_CE) & 1;
  bool data_bit = (status >> SFL_ERR_DATA_CE) & 1;
  if ((tag_count != 0) != tag_bit || (data_count != 0) != data_bit) {
    if ((tag_bit || tag_count <= tag_unseen) && (data_bit || data_count <= data_unseen)) {
      ++counts_.ce_unseen;
    } else {
      tb_.fail("CE_TAG_COUNT " + std::to_string(tag_count) + " and CE_DATA_COUNT " +
               std::to_string(data_count) + " against ERR_STATUS " + hex64(status) + " with " +
               std::to_string(tag_unseen) + " tag words and " + std::to_string(data_unseen) +
               " granules corrected out of its sight");
    }
  }
  tb_.write_reg(SFL_CE_TAG_COUNT_OFFSET, 0);
  tb_.write_reg(SFL_CE_DATA_COUNT_OFFSET, 0);

  uint32_t info = tb_.read_reg(SFL_ERR_INFO_OFFSET);
  uint64_t line = tb_.read_reg(SFL_ERR_ADDR_LO_OFFSET) |
                  (uint64_t(tb_.read_reg(SFL_ERR_ADDR_HI_OFFSET)) << 32);
  uint32_t set = tb_.read_reg(SFL_ERR_SET_OFFSET);
  uint32_t id = tb_.read_reg(SFL_ERR_ID_OFFSET);
  bool valid = info & 1;
  bool overflow = (info >> 1) & 1;
  bool count_good = recorded_ecc ? (valid || events == 0) && (overflow || events <= 1)
                                 : valid == (events > 0) && overflow == (events > 1);
  if (record_cleared_) count_good = true;
  if (!count_good) {
    tb_.fail("ERR_INFO " + hex64(info) + " after " + std::to_string(events) + " AXI and opcode error events");
  } else if (valid && !record_matches(info, line, set, id, record_cleared_ ? 0 : errors_seen_,
                                      record_cleared_ ? 0 : unknown_seen_)) {
    tb_.fail("error record " + hex64(info) + " line " + hex64(line) + " set " + std::to_string(set) +
             " ID " + hex64(id) + " matches no error event or injection");
  }
  tb_.write_reg(SFL_ERR_STATUS_OFFSET, 0x3ffe);
  CorrectableWords after_clear = correctable_words();
  corrected_after_clear_.tag = fewer(before_clear.tag, after_clear.tag);
  corrected_after_clear_.data = fewer(before_clear.data, after_clear.data);
  tb_.write_reg(SFL_ERR_INFO_OFFSET, 1);
  errors_seen_ = errors.size();
  unknown_seen_ = unknown.size();
  record_cleared_ = false;
}

bool Soak::record_matches(uint32_t info, uint64_t line, uint32_t set, uint32_t id, size_t errors_from,
                          size_t unknown_from) {
  const std::vector<TopTb::AxiError>& errors = tb_.axi_errors();
  const std::vector<MeshRequest>& unknown = tb_.unknown_requests();
  unsigned type = (info >> 4) & 15;
  unsigned way = (info >> 8) & 15;
  unsigned granules = (info >> 12) & 0xff;
  unsigned resp = (info >> 20) & 3;
  bool dirty_loss = (info >> 23) & 1;
  bool occ_suspect = (info >> 24) & 1;
  unsigned opcode = (info >> 25) & 7;
  bool found = false;
  if (type == SFL_ERR_AXI_RD_ERR || type == SFL_ERR_AXI_WR_ERR) {
    for (size_t i = errors_from; i < errors.size() && !found; ++i) {
      found = errors[i].write == (type == SFL_ERR_AXI_WR_ERR) && errors[i].line_addr == line &&
              errors[i].id == id && errors[i].resp == resp;
    }
  } else if (type == SFL_ERR_MESH_OPCODE) {
    for (size_t i = unknown_from; i < unknown.size() && !found; ++i) {
      found = unknown[i].line_addr == line && unknown[i].txn_id == id && unknown[i].opcode == opcode;
    }
  } else if (type == SFL_ERR_TAG_UE) {
    for (const TagInjection& tag : tag_ue_) {
      found = found || (tag.set == set && tag.way == way && occ_suspect && dirty_loss);
    }
  } else if (type == SFL_ERR_DATA_UE) {
    for (const DataInjection& data : data_ue_) {
      found = found || (data.line_addr == line && data.set == set && data.way == way && granules &&
                        (granules & ~data.granules) == 0);
    }
  } else if (type == SFL_ERR_PRED_ECC) {
    found = std::find(predictor_errors_.begin(), predictor_errors_.end(), set) != predictor_errors_.end();
  }
  if (found) records_seen_ |= 1u << type;
  return found;
}

// Under traffic the record is matched against every event since the latest
// reset and then cleared, so later errors of other types get recorded too
void Soak::sample_record() {
  uint32_t info = tb_.read_reg(SFL_ERR_INFO_OFFSET);
  if (!(info & 1)) return;
  uint64_t line = tb_.read_reg(SFL_ERR_ADDR_LO_OFFSET) |
                  (uint64_t(tb_.read_reg(SFL_ERR_ADDR_HI_OFFSET)) << 32);
  uint32_t set = tb_.read_reg(SFL_ERR_SET_OFFSET);
  uint32_t id = tb_.read_reg(SFL_ERR_ID_OFFSET);
  if (!record_matches(info, line, set, id, 0, 0)) {
    tb_.fail("error record " + hex64(info) + " line " + hex64(line) + " set " + std::to_string(set) +
             " ID " + hex64(id) + " matches no error event or injection");
  }
  tb_.write_reg(SFL_ERR_INFO_OFFSET, 1);
  record_cleared_ = true;
}

// ECC INJECTION
// A valid line of an enabled way, found by a few random probes
bool Soak::resident(unsigned* set, unsigned* way, TagView* view) {
  for (unsigned probe = 0; probe < 4096; ++probe) {
    *set = unsigned(rng_.below(backdoor::sets()));
    *way = unsigned(rng_.below(kWays));
    if ((disabled_ >> *way) & 1) continue;
    if (!backdoor::read_tag(*set, *way, view)) {
      tb_.fail("backdoor cannot read tag set " + std::to_string(*set));
      return false;
    }
    if (view->valid && view->ecc == 0) return true;
  }
  return false;
}

// A second flip in a word already hit would change the error's class
bool Soak::clean_granule(unsigned set, unsigned way, unsigned granule) {
  DataView data;
  if (!backdoor::read_data(set, way, &data)) {
    tb_.fail("backdoor cannot read data set " + std::to_string(set) + " way " + std::to_string(way));
    return false;
  }
  return !(((data.ce_granules | data.ue_granules) >> granule) & 1);
}

// Errors planted at a quiet point, found later by traffic, maintenance and
// the scrubber. A line under a tag UE is lost with its dirty data, and a line
// under a data UE is no longer compared.
void Soak::inject_errors() {
  unsigned set = 0;
  unsigned way = 0;
  TagView view;
  for (unsigned i = 0; i < 6 && tb_.ok(); ++i) {
    if (!resident(&set, &way, &view)) break;
    if (i < 3) {
      backdoor::inject_tag_error(set, way, 1, rng_.next());
      tag_ce_ = true;
    } else {
      unsigned granule = unsigned(rng_.below(kGranules));
      if (!clean_granule(set, way, granule)) continue;
      backdoor::inject_data_error(set, way, granule, 1, rng_.next());
      data_ce_ = true;
    }
    ++injected_;
  }

  // Tag UEs whose flipped bits leave the raw valid and partition fields as
  // they were, so occupancy stays exact. Flipping the same bits again undoes a
  // pick that touches them.
  for (unsigned i = 0; i < 2 && tb_.ok(); ++i) {
    if (!resident(&set, &way, &view)) break;
    for (unsigned attempt = 0; attempt < 16; ++attempt) {
      uint64_t seed = rng_.next();
      backdoor::inject_tag_error(set, way, 2, seed);
      TagView raw;
      backdoor::read_tag(set, way, &raw);
      if (raw.ecc == 2 && raw.valid && raw.partition == view.partition) {
        tag_ue_.push_back(TagInjection{set, way});
        tb_.line_dropped(view.line_addr);
        ++injected_;
        ++lines_lost_;
        break;
      }
      backdoor::inject_tag_error(set, way, 2, seed);
    }
  }

  for (unsigned i = 0; i < 2 && tb_.ok(); ++i) {
    if (!resident(&set, &way, &view)) break;
    unsigned granule = unsigned(rng_.below(kGranules));
    if (!clean_granule(set, way, granule)) continue;
    backdoor::inject_data_error(set, way, granule, 2, rng_.next());
    data_ue_.push_back(DataInjection{view.line_addr, set, way, uint8_t(1u << granule)});
    tb_.checker().line_unknown(view.line_addr);
    ++injected_;
  }

  unsigned index = unsigned(rng_.below(kPredictorEntries));
  backdoor::inject_predictor_error(unsigned(rng_.below(2)), index, 1 + unsigned(rng_.below(2)), rng_.next());
  predictor_errors_.push_back(index);
  ++injected_;
  plant_sampler_upsets(4);
}

// The sampler rows carry no check, so an upset must leave the responses, the
// write-backs and the error registers alone. Nothing is added to the errors
// the quiet point allows.
void Soak::plant_sampler_upsets(unsigned count) {
  for (unsigned i = 0; i < count && tb_.ok(); ++i) {
    unsigned slot = unsigned(rng_.below(kSampledSets));
    unsigned entry = unsigned(rng_.below(kSamplerEntries));
    if (!backdoor::inject_sampler_error(slot, entry, 1 + unsigned(rng_.below(2)), rng_.next())) {
      tb_.fail("inject_sampler_error refused slot " + std::to_string(slot) + " entry " + std::to_string(entry));
      return;
    }
    ++sampler_upsets_;
    ++injected_;
  }
}

// Upsets in the middle of a phase, while training and lookups run. A predictor
// error then may set SRRIP_FORCE at any time, which the next quiet point clears.
void Soak::upset_under_traffic() {
  plant_sampler_upsets(1 + unsigned(rng_.below(3)));
  if (rng_.below(4) != 0) return;
  unsigned index = unsigned(rng_.below(kPredictorEntries));
  if (!backdoor::inject_predictor_error(unsigned(rng_.below(2)), index, 1 + unsigned(rng_.below(2)), rng_.next())) {
    tb_.fail("inject_predictor_error refused index " + std::to_string(index));
    return;
  }
  predictor_errors_.push_back(index);
  ++predictor_upsets_;
  ++injected_;
}

// SRRIP_FORCE only after a predictor error, cleared once the groups are flushed
void Soak::flush_predictor_errors() {
  uint32_t status = tb_.read_reg(SFL_STATUS_OFFSET);
  if (!(status & SFL_STATUS_SRRIP_FORCE)) return;
  if (predictor_errors_.empty()) {
    tb_.fail("STATUS.SRRIP_FORCE set with no predictor error injected");
    return;
  }
  for (uint32_t group = 0; group < 4; ++group) {
    Command flush;
    flush.code = SFL_MAINT_PRED_FLUSH;
    flush.arg = group << SFL_MAINT_ARG_GROUP_SHIFT;
    if (!start(flush) || !wait_commands(20000)) return;
  }
  tb_.write_reg(SFL_STATUS_OFFSET, SFL_STATUS_SRRIP_FORCE);
  if (tb_.read_reg(SFL_STATUS_OFFSET) & SFL_STATUS_SRRIP_FORCE) {
    tb_.fail("STATUS.SRRIP_FORCE still set after writing 1 to it");
  }
}

// RESET
// Rst_n in the middle of traffic. APB is read in the first cycle after
// reset, and a request goes out in the first cycle a credit allows.
void Soak::slice_reset() {
  if (tb_.outstanding() == 0 || tb_.axi_in_flight() == 0) {
    tb_.fail("mid-traffic reset found no traffic in flight");
  }
  tb_.reset(1 + unsigned(rng_.below(24)), true);
  ++resets_;
  uint32_t status = tb_.read_reg(SFL_STATUS_OFFSET);
  if (status != 0) tb_.fail("STATUS " + hex64(status) + " in the first cycle after reset");
  cache_ = Running{};
  predictor_ = Running{};
  retries_.clear();
  last_accepted_ = 0;
  disabled_ = 0;
  errors_seen_ = 0;
  unknown_seen_ = 0;
  record_cleared_ = false;
  tag_ue_.clear();
  data_ue_.clear();
  predictor_errors_.clear();
  tag_ce_ = data_ce_ = false;
  corrected_after_clear_ = CorrectableWords{};
  unsettled_.clear();

  MeshRequest first;
  soak_request(rng_, *pools_, kOpWritePartial, 0, first);
  tb_.send(first);
  if (!tb_.wait_init()) return;
  tb_.step(2);
  if (tb_.first_accept_cycle() != tb_.first_credit_cycle() + 1) {
    tb_.fail("first request after reset accepted in cycle " + std::to_string(tb_.first_accept_cycle()) +
             ", first credit pulse in cycle " + std::to_string(tb_.first_credit_cycle()));
  }
  random_intervals();
}

// PHASES
void Soak::traffic_phase(uint64_t cycles, bool with_reset) {
  tb_.timing() = soak_memory(rng_);
  tb_.set_rsp_withhold(rng_.below(2) ? 0.05 : 0.4);
  tb_.set_wdata_delay(rng_.below(2) ? 0.0 : 0.3);
  quiet_ = false;
  start_traffic();
  uint64_t start = tb_.cycle();
  uint64_t reset_at = with_reset ? start + cycles / 4 + rng_.below(cycles / 2) : ~0ull;
  // A whole-slice walk takes 32,768 operations, so at most one starts per
  // phase and only in its first quarter, to be done by the quiet point
  slice_walk_allowed_ = true;
  while (tb_.cycle() - start < cycles && tb_.ok()) {
    tb_.step(40 + unsigned(rng_.below(200)));
    if (tb_.cycle() - start > cycles / 4) slice_walk_allowed_ = false;
    if (tb_.cycle() >= reset_at) {
      slice_reset();
      reset_at = ~0ull;
      continue;
    }
    unsigned roll = unsigned(rng_.below(16));
    if (roll < 9) {
      maintenance_step();
    } else if (roll < 12) {
      random_commit();
    } else if (roll < 13) {
      random_intervals();
    } else if (roll < 15) {
      sample_record();
    } else {
      poll();
    }
    if (rng_.below(48) == 0) upset_under_traffic();
  }
}

void Soak::quiet_point(unsigned index, bool mid_clean) {
  stop_traffic();
  quiet_ = true;
  if (!tb_.wait_idle(400000) || !wait_commands(400000) || !tb_.wait_idle()) return;
  check_errors();
  flush_predictor_errors();
  tb_.check_occupancy();
  settle();

  // Invalidates that drop dirty data, the whole slice once, and in longer runs
  // one clean with the memory comparison in the middle
  Command address;
  address.code = SFL_MAINT_INVAL_ADDR;
  address.line_addr = pools_->hot[rng_.below(pools_->hot.size())];
  run_quiet(address);
  Command setway;
  setway.code = SFL_MAINT_INVAL_SETWAY;
  setway.arg = setway_arg(unsigned(rng_.below(kSets)), unsigned(rng_.below(kWays)));
  run_quiet(setway);
  if (index == 2) {
    Command all;
    all.code = SFL_MAINT_INVAL_ALL;
    run_quiet(all);
  }
  if (index == 3 && mid_clean) tb_.clean_and_compare();
  inject_errors();
  std::printf("quiet point %u at cycle %llu: %llu requests, %llu AR, %llu AW\n", index,
              (unsigned long long)tb_.cycle(), (unsigned long long)tb_.accepted(),
              (unsigned long long)tb_.ar_count(), (unsigned long long)tb_.aw_count());
}

bool Soak::run() {
  if (!tb_.wait_init()) return tb_.finish();
  pools_ = make_pools(rng_);
  for (unsigned r = 0; r < 4; ++r) tb_.add_agent(soak_requester(r, pools_));
  tb_.add_agent(soak_stash_agent(pools_));
  stop_traffic();
  random_intervals();
  random_commit();

  // Six phases in CI, more from SFL_SOAK_PHASES for longer runs outside it
  unsigned phases = 6;
  if (const char* value = std::getenv("SFL_SOAK_PHASES")) phases = std::max(4, std::atoi(value));
  const uint64_t phase_cycles = 30000;
  unsigned reset_phase = 1 + unsigned(rng_.below(phases - 2));
  for (unsigned phase = 0; phase < phases && tb_.ok(); ++phase) {
    traffic_phase(phase_cycles, phase == reset_phase);
    quiet_point(phase, phases > 6);
  }
  stop_traffic();
  tb_.write_reg(SFL_SCRUB_INTERVAL_OFFSET, 0);
  tb_.write_reg(SFL_SAMPLER_INTERVAL_OFFSET, 0);

  uint64_t fills = tb_.ar_count();
  std::printf("soak: %llu commits, %llu maintenance commands, %llu refused, %llu retried, %llu reset, "
              "%llu fetches (%.2f times the capacity), %llu errors injected, %llu lines lost to tag UEs\n",
              (unsigned long long)commits_, (unsigned long long)commands_,
              (unsigned long long)refused_, (unsigned long long)retried_, (unsigned long long)resets_,
              (unsigned long long)fills,
              double(fills) / double(kWays * kSets), (unsigned long long)injected_,
              (unsigned long long)lines_lost_);
  std::printf("soak: %llu refusals required, ERR_STATUS bits seen %s, record types matched %s\n",
              (unsigned long long)refusals_required_, hex64(status_seen_).c_str(),
              hex64(records_seen_).c_str());
  std::printf("soak: %llu invalidates by address or set and way under traffic, %llu lines settled after them\n",
              (unsigned long long)traffic_invalidates_, (unsigned long long)lines_settled_);
  std::printf("soak: %llu sampler upsets, %llu predictor errors planted under traffic, SAMPLER_DROPS %s\n",
              (unsigned long long)sampler_upsets_, (unsigned long long)predictor_upsets_,
              hex64(tb_.read_reg(SFL_SAMPLER_DROPS_OFFSET)).c_str());
  print_counts();
  if (counts_.wb_error == 0 || counts_.way_state == 0) {
    tb_.fail("the WB_ERROR check or the way state check never ran");
  }
  tb_.set_final_clean(true);
  return tb_.finish();
}

void Soak::print_counts() {
  std::printf("checks: WB_ERROR %llu (%llu required, %llu with an error B in the cycle before the access or in "
              "it, %llu with one just before that), way state %llu when done and %llu and %llu after a way "
              "disable and enable were replaced, corrected counts %llu times ahead of their bit\n",
              (unsigned long long)counts_.wb_error, (unsigned long long)counts_.wb_error_required,
              (unsigned long long)counts_.wb_error_edge, (unsigned long long)counts_.wb_error_before,
              (unsigned long long)counts_.way_state, (unsigned long long)counts_.replaced_disable,
              (unsigned long long)counts_.replaced_enable, (unsigned long long)counts_.ce_unseen);
}

// DIRECTED RUNS
// Traffic from the soak's agents with no maintenance, so the probes start
// from a warm cache with dirty lines, then nothing in flight
bool Soak::warm_up() {
  if (!tb_.wait_init()) return false;
  pools_ = make_pools(rng_);
  for (unsigned r = 0; r < 4; ++r) tb_.add_agent(soak_requester(r, pools_));
  tb_.add_agent(soak_stash_agent(pools_));
  random_commit();
  tb_.timing() = soak_memory(rng_);
  start_traffic();
  tb_.step(12000);
  stop_traffic();
  quiet_ = true;
  if (!tb_.wait_idle(400000)) return false;
  tb_.write_reg(SFL_SCRUB_INTERVAL_OFFSET, 0);
  tb_.write_reg(SFL_SAMPLER_INTERVAL_OFFSET, 0);
  MemoryTiming timing;
  timing.latency_min = 20;
  timing.latency_max = 40;
  timing.ar_ready = 1.0;
  timing.aw_ready = 1.0;
  timing.w_ready = 1.0;
  timing.r_stall = 0.0;
  timing.b_stall = 0.0;
  tb_.timing() = timing;
  return tb_.ok();
}

// A write-through whose error B is held and let go at the given offset from
// the access phase of a CLEAN_ADDR write. A second write-through with an OKAY
// B held 48 cycles into the clean keeps the clean busy, because the clean
// waits for every live write, so a poll sees it busy after either B.
bool Soak::probe_wb_error(int offset, const std::string& where) {
  const uint8_t through = 9;
  uint64_t error_line = pools_->stream_next++;
  uint64_t held_line = pools_->stream_next++;
  tb_.force_write_error(error_line, 1 + unsigned(rng_.below(3)));
  uint64_t writes = tb_.aw_count();
  for (uint64_t line : {error_line, held_line}) {
    MeshRequest request;
    request.opcode = kOpWriteFull;
    request.line_addr = line;
    request.partition = through;
    request.wdata = soak_line(rng_, false);
    pools_->written.insert(line);
    tb_.hold_write(line);
    tb_.send(request);
  }
  uint64_t start_cycle = tb_.cycle();
  while (tb_.aw_count() < writes + 2 || tb_.outstanding() != 0 || tb_.direct_pending() != 0) {
    if (!tb_.ok()) return false;
    if (tb_.cycle() - start_cycle > 2000) {
      tb_.fail(where + ": writes to partition " + std::to_string(through) + " not written through, " +
               std::to_string(tb_.aw_count() - writes) + " AW, " + std::to_string(tb_.outstanding()) +
               " requests open and " + std::to_string(tb_.direct_pending()) + " not sent");
      return false;
    }
    tb_.step();
  }
  tb_.step(64);
  if (!tb_.write_pending(error_line) || !tb_.write_pending(held_line)) {
    tb_.fail(where + ": a held B went out");
    return false;
  }

  // Three argument writes, then the command, two cycles each
  Command clean;
  clean.code = SFL_MAINT_CLEAN_ADDR;
  clean.line_addr = pools_->hot[rng_.below(pools_->hot.size())];
  uint64_t access = tb_.cycle() + 7;
  tb_.release_write_at(error_line, uint64_t(int64_t(access) + offset));
  tb_.release_write_at(held_line, access + 48);
  if (!start(clean)) return false;
  if (cache_.written != access) {
    tb_.fail(where + ": MAINT_CMD access phase in cycle " + std::to_string(cache_.written) + ", meant " +
             std::to_string(access));
    return false;
  }
  tb_.step(8);
  poll();
  if (!wait_commands(20000)) return false;
  const TopTb::AxiError* error = nullptr;
  for (const TopTb::AxiError& seen : tb_.axi_errors()) {
    if (seen.write && seen.line_addr == error_line) error = &seen;
  }
  if (error == nullptr) {
    tb_.fail(where + ": no error B of line " + hex64(error_line) + " by the end of the clean");
    return false;
  }
  int64_t seen_offset = int64_t(error->cycle) - int64_t(access);
  std::printf("%s: error B %lld cycles from the access phase of the clean, busy seen %llu cycles after it\n",
              where.c_str(), (long long)seen_offset, (unsigned long long)(cache_.last_busy - access));
  if (seen_offset != offset) {
    tb_.fail(where + ": error B taken " + std::to_string(seen_offset) + " cycles from the access phase, meant " +
             std::to_string(offset));
  }
  return tb_.ok();
}

bool Soak::run_wb_error_window() {
  if (!warm_up()) return tb_.finish();

  // Partition 9 holds no line after the invalidate and may hold none, so it
  // has no eligible way and each of its writes is written through
  Command all;
  all.code = SFL_MAINT_INVAL_ALL;
  if (!run_quiet(all)) return tb_.finish();
  tb_.write_reg(SFL_WAY_MASK_OFFSET(9), 0);
  tb_.write_reg(SFL_QUOTA_OFFSET(9), 0);
  tb_.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  tb_.step(8);
  if (tb_.read_reg(SFL_OCCUPANCY_OFFSET(9)) != 0) tb_.fail("OCCUPANCY[9] not 0 after INVAL_ALL");

  // Each offset twice. The first two fall before the window, the next two
  // are its edge, and the last two are inside the command.
  const int offsets[] = {-3, -2, -1, 0, 1, 2};
  CheckCounts before = counts_;
  for (unsigned round = 0; round < 2 && tb_.ok(); ++round) {
    for (int offset : offsets) {
      CheckCounts at = counts_;
      std::string where = "offset " + std::to_string(offset);
      if (!probe_wb_error(offset, where)) break;
      bool reached = offset < -1   ? counts_.wb_error_before > at.wb_error_before
                     : offset <= 0 ? counts_.wb_error_edge > at.wb_error_edge
                                   : counts_.wb_error_required > at.wb_error_required;
      if (!reached) tb_.fail(where + ": the WB_ERROR check did not take the branch meant for it");
    }
  }
  if (tb_.ok() && counts_.wb_error - before.wb_error != 12) {
    tb_.fail("the WB_ERROR check ran " + std::to_string(counts_.wb_error - before.wb_error) +
             " times for 12 cleans");
  }
  check_errors();
  tb_.check_occupancy();
  print_counts();
  tb_.set_final_clean(true);
  return tb_.finish();
}

// A way command, then the next cache command written again and again with
// no poll between, until it is accepted in place of the way command
bool Soak::probe_replaced(uint32_t first, uint32_t next) {
  Command way_command;
  way_command.code = first;
  unsigned way = unsigned(rng_.below(kWays));
  for (unsigned tried = 0; tried < kWays; ++tried, way = (way + 1) % kWays) {
    bool disabled = (disabled_ >> way) & 1;
    if (disabled == (first == SFL_MAINT_WAY_ENABLE)) break;
  }
  way_command.line_addr = pools_->hot[rng_.below(pools_->hot.size())];
  way_command.arg = setway_arg(unsigned(rng_.below(kSets)), way);
  Command follow;
  follow.code = next;
  follow.line_addr = way_command.line_addr;
  follow.arg = way_command.arg;

  uint64_t replaced_before = counts_.replaced_disable + counts_.replaced_enable;
  unsigned attempts = 0;
  if (!start(way_command)) return false;
  uint64_t first_written = cache_.written;
  uint64_t start_cycle = tb_.cycle();
  while (counts_.replaced_disable + counts_.replaced_enable == replaced_before && tb_.ok()) {
    if (tb_.cycle() - start_cycle > 200000) {
      tb_.fail("command " + hex64(first) + " of way " + std::to_string(way) + " still refusing " + hex64(next) +
               " after 200000 cycles");
      return false;
    }
    attempt_while_busy(cache_, follow);
    ++attempts;
  }
  retries_.clear();
  std::printf("command %s of way %u replaced by %s at attempt %u, %llu cycles after it was written\n",
              hex64(first).c_str(), way, hex64(next).c_str(), attempts,
              (unsigned long long)(cache_.written - first_written));
  return wait_commands(400000);
}

bool Soak::run_replaced_way() {
  if (!warm_up()) return tb_.finish();
  const uint32_t pairs[][2] = {
      {SFL_MAINT_WAY_DISABLE, SFL_MAINT_CLEAN_ADDR}, {SFL_MAINT_WAY_ENABLE, SFL_MAINT_CLEAN_ADDR},
      {SFL_MAINT_WAY_DISABLE, SFL_MAINT_WAY_ENABLE}, {SFL_MAINT_WAY_DISABLE, SFL_MAINT_WAY_DISABLE},
      {SFL_MAINT_WAY_ENABLE, SFL_MAINT_WAY_DISABLE}, {SFL_MAINT_WAY_ENABLE, SFL_MAINT_WAY_ENABLE},
  };
  CheckCounts before = counts_;
  for (const auto& pair : pairs) {
    if (!probe_replaced(pair[0], pair[1])) break;
  }
  if (tb_.ok() && (counts_.replaced_disable - before.replaced_disable != 3 ||
                   counts_.replaced_enable - before.replaced_enable != 3)) {
    tb_.fail("the replaced way state check ran " +
             std::to_string(counts_.replaced_disable - before.replaced_disable) + " times after a disable and " +
             std::to_string(counts_.replaced_enable - before.replaced_enable) + " after an enable, 3 each meant");
  }

  // Traffic again after the probes
  quiet_ = false;
  start_traffic();
  tb_.step(6000);
  stop_traffic();
  quiet_ = true;
  if (tb_.wait_idle(400000)) check_errors();
  tb_.check_occupancy();
  print_counts();
  tb_.set_final_clean(true);
  return tb_.finish();
}

// Rows differ by seed. A --seed other than 1 reseeds the traffic as well as
// the RAM and flop start-up, for extra seeds outside CI.
uint64_t soak_seed(const CaseArgs& args) {
  uint64_t seed = args.seed;
  if (args.verilator_seed != 1) seed ^= 0x9e3779b97f4a7c15ull * args.verilator_seed;
  return seed;
}

bool soak(const CaseArgs& args) {
  // Line buffered, so a long run shows its quiet points as it goes
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  Soak run(args, soak_seed(args));
  return run.run();
}

bool soak_wb_error_window(const CaseArgs& args) {
  Soak run(args, soak_seed(args));
  return run.run_wb_error_window();
}

bool soak_replaced_way(const CaseArgs& args) {
  Soak run(args, soak_seed(args));
  return run.run_replaced_way();
}

// CASE TABLE
const CaseEntry kSoakCases[] = {
    {"soak_1", 0x5f1c8001, soak},
    {"soak_2", 0x5f1c8002, soak},
    {"soak_3", 0x5f1c8003, soak},
    {"soak_4", 0x5f1c8004, soak},
    {"soak_5", 0x5f1c8005, soak},
    {"soak_6", 0x5f1c8006, soak},
    {"soak_wb_error_window", 0x5f1c8007, soak_wb_error_window},
    {"soak_replaced_way", 0x5f1c8008, soak_replaced_way},
};

const int kSoakRegistered = register_cases(kSoakCases, sizeof(kSoakCases) / sizeof(kSoakCases[0]));

}  // namespace
}  // namespace sfl
