#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "sfl_backdoor.h"
#include "sfl_regs.h"
#include "sfl_top_case.h"
#include "sfl_top_tb.h"

namespace sfl {
namespace {

// GEOMETRY
unsigned set_bits() { return backdoor::set_bits(); }
unsigned set_count() { return 1u << set_bits(); }

uint64_t line_in_set(unsigned set, uint64_t tag) {
  unsigned bits = set_bits();
  return (tag << bits) | ((set ^ tag) & ((1u << bits) - 1));
}

uint64_t random_tag(Rng& rng) { return 1 + rng.below((1ull << (kLineAddrBits - set_bits())) - 1); }

unsigned set_of(uint64_t line) {
  unsigned bits = set_bits();
  return unsigned((line ^ (line >> bits)) & ((1u << bits) - 1));
}

std::vector<uint64_t> new_lines(Rng& rng, unsigned set, unsigned count) {
  std::set<uint64_t> seen;
  std::vector<uint64_t> lines;
  while (lines.size() < count) {
    uint64_t line = line_in_set(set, random_tag(rng));
    if (seen.insert(line).second) lines.push_back(line);
  }
  return lines;
}

std::vector<unsigned> distinct_sets(Rng& rng, unsigned count, const std::set<unsigned>& avoid) {
  std::set<unsigned> taken = avoid;
  std::vector<unsigned> sets;
  while (sets.size() < count) {
    unsigned set = unsigned(rng.below(set_count()));
    if (taken.insert(set).second) sets.push_back(set);
  }
  return sets;
}

// REQUESTS
Request make_request(Rng& rng, uint8_t opcode, uint64_t line, uint8_t partition,
                     uint16_t signature = 0, uint64_t byte_en = kAllBytes) {
  Request request;
  request.opcode = opcode;
  request.line_addr = line;
  request.partition = partition;
  request.signature = signature;
  request.wdata = random_line(rng);
  request.byte_en = opcode == kOpWritePartial ? byte_en : kAllBytes;
  return request;
}

MeshRequest to_mesh(const Request& request) {
  MeshRequest mesh;
  mesh.opcode = request.opcode;
  mesh.line_addr = request.line_addr;
  mesh.partition = request.partition;
  mesh.prefetch = request.prefetch;
  mesh.signature = request.signature;
  mesh.wdata = request.wdata;
  mesh.byte_en = request.byte_en;
  return mesh;
}

// REGISTERS
bool check_reg(TopTb& tb, const std::string& name, uint32_t addr, uint32_t expected,
               uint32_t mask = ~0u) {
  bool slverr = false;
  uint32_t value = tb.read_reg(addr, &slverr);
  if (slverr || (value & mask) != (expected & mask)) {
    tb.fail(name + " (" + hex64(addr) + ") reads " + hex64(value) + (slverr ? " with PSLVERR" : "") +
            ", expected " + hex64(expected & mask));
    return false;
  }
  return true;
}

struct Record {
  uint32_t info = 0;
  uint64_t line_addr = 0;
  uint32_t set = 0;
  uint32_t id = 0;
};

Record read_record(TopTb& tb) {
  Record record;
  record.info = tb.read_reg(SFL_ERR_INFO_OFFSET);
  record.line_addr = tb.read_reg(SFL_ERR_ADDR_LO_OFFSET) |
                     (uint64_t(tb.read_reg(SFL_ERR_ADDR_HI_OFFSET)) << 32);
  record.set = tb.read_reg(SFL_ERR_SET_OFFSET);
  record.id = tb.read_reg(SFL_ERR_ID_OFFSET);
  return record;
}

struct Expected {
  unsigned type = 0;
  unsigned way = 0;
  uint8_t granules = 0;
  bool dirty_loss = false;
  bool occ_suspect = false;
  bool overflow = false;
  bool multiple = false;
  uint64_t line_addr = 0;
  uint32_t set = 0;
};

uint32_t info_of(const Expected& expected) {
  return SFL_ERR_INFO_VALID | (expected.overflow ? SFL_ERR_INFO_OVERFLOW : 0) |
         (expected.multiple ? SFL_ERR_INFO_MULTIPLE : 0) |
         (expected.type << SFL_ERR_INFO_TYPE_SHIFT) | ((expected.way & 15) << SFL_ERR_INFO_WAY_SHIFT) |
         (uint32_t(expected.granules) << SFL_ERR_INFO_GRANULES_SHIFT) |
         (expected.dirty_loss ? SFL_ERR_INFO_DIRTY_LOSS : 0) |
         (expected.occ_suspect ? SFL_ERR_INFO_OCC_SUSPECT : 0);
}

std::string describe(const Record& record) {
  return "ERR_INFO " + hex64(record.info) + " line " + hex64(record.line_addr) + " ERR_SET " +
         hex64(record.set) + " ERR_ID " + hex64(record.id);
}

// Every field, the unused ones included, which must read 0
bool expect_record(TopTb& tb, const std::string& where, const Expected& expected) {
  Record seen = read_record(tb);
  Record want;
  want.info = info_of(expected);
  want.line_addr = expected.line_addr;
  want.set = expected.set;
  if (seen.info != want.info || seen.line_addr != want.line_addr || seen.set != want.set ||
      seen.id != 0) {
    tb.fail(where + ": record " + describe(seen) + ", expected " + describe(want));
    return false;
  }
  return true;
}

bool expect_no_record(TopTb& tb, const std::string& where) {
  Record seen = read_record(tb);
  if (seen.info != 0 || seen.line_addr != 0 || seen.set != 0 || seen.id != 0) {
    tb.fail(where + ": record " + describe(seen) + ", expected none");
    return false;
  }
  return true;
}

void clear_errors(TopTb& tb) {
  tb.write_reg(SFL_ERR_INFO_OFFSET, SFL_ERR_INFO_VALID);
  tb.write_reg(SFL_ERR_STATUS_OFFSET, SFL_ERR_STATUS_MASK);
  tb.write_reg(SFL_CE_TAG_COUNT_OFFSET, 0);
  tb.write_reg(SFL_CE_DATA_COUNT_OFFSET, 0);
}

bool expect_irq(TopTb& tb, bool level, const std::string& where) {
  tb.step(2);
  if (tb.irq() != level) {
    tb.fail(where + ": slice_irq " + (level ? "low" : "high"));
    return false;
  }
  return true;
}

bool run_command(TopTb& tb, uint32_t code, uint32_t arg, uint64_t limit = 400000) {
  bool predictor = code == SFL_MAINT_PRED_FLUSH || code == SFL_MAINT_SAMPLER_ROTATE;
  uint32_t done_bit = predictor ? SFL_MAINT_STATUS_PRED_DONE : SFL_MAINT_STATUS_CACHE_DONE;
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, done_bit | SFL_MAINT_STATUS_REFUSED);
  tb.write_reg(SFL_MAINT_ARG_OFFSET, arg);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, code);
  uint64_t start = tb.cycle();
  for (;;) {
    uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    if (status & SFL_MAINT_STATUS_REFUSED) {
      tb.fail("maintenance command " + hex64(code) + " refused");
      return false;
    }
    if (status & done_bit) return true;
    if (tb.cycle() - start > limit) {
      tb.fail("maintenance command " + hex64(code) + " not done after " + std::to_string(limit) +
              " cycles");
      return false;
    }
    tb.step(8);
  }
}

// BACKDOOR
TagView tag_at(TopTb& tb, unsigned set, unsigned way) {
  TagView view;
  if (!backdoor::read_tag(set, way, &view)) tb.fail("read_tag refused set " + std::to_string(set));
  return view;
}

DataView data_at(TopTb& tb, unsigned set, unsigned way) {
  DataView view;
  if (!backdoor::read_data(set, way, &view)) tb.fail("read_data refused set " + std::to_string(set));
  return view;
}

// The model learns every uncorrectable word of the set as the slice holds
// it, raw valid bit and partition field included, before each access. This
// also follows stuck bits, which bring the error back after every write.
void sync_tag_errors(TopTb& tb, RefModel& model, unsigned set) {
  for (unsigned way = 0; way < kWays; ++way) {
    TagView view = tag_at(tb, set, way);
    if (view.ecc == 2) model.inject_tag_uncorrectable(set, way, view.valid, uint8_t(view.partition));
  }
}

// The next operation on the set drops the line of its lowest uncorrectable
// way, and a dirty one falls back to memory's copy for the data checker
void drop_lost_line(TopTb& tb, RefModel& model, unsigned set) {
  uint16_t flagged = model.uncorrectable_ways(set) & uint16_t(~model.disabled_ways());
  if (!flagged) return;
  unsigned way = 0;
  while (!((flagged >> way) & 1)) ++way;
  const LineState& state = model.line(set, way);
  if (state.valid && state.dirty) tb.checker().line_dropped(model.line_addr_of(state.tag, set));
}

bool exact(TopTb& tb, ExactRunner& runner, RefModel& model, const Request& request) {
  unsigned set = model.set_index(request.line_addr);
  sync_tag_errors(tb, model, set);
  drop_lost_line(tb, model, set);
  return runner.access(request);
}

// Seeds whose two flipped bits miss the valid, dirty and partition fields.
// They are found on spare invalid words of a set the case never uses, which
// assumes the flipped positions follow from the seed alone. Every use checks
// the fields again.
class SeedPicker {
 public:
  SeedPicker(TopTb& tb, unsigned spare_set) : tb_(tb), spare_set_(spare_set) {}

  bool next(uint64_t* seed) {
    while (way_ < kWays) {
      *seed = ++seed_;
      unsigned way = way_++;
      if (!backdoor::inject_tag_error(spare_set_, way, 2, *seed)) {
        tb_.fail("inject_tag_error refused the spare set");
        return false;
      }
      TagView view = tag_at(tb_, spare_set_, way);
      if (view.ecc == 2 && !view.valid && !view.dirty && view.partition == 0) return true;
    }
    tb_.fail("no field-preserving seed among the spare words");
    return false;
  }

  unsigned spare_set() const { return spare_set_; }

 private:
  TopTb& tb_;
  unsigned spare_set_;
  unsigned way_ = 0;
  uint64_t seed_ = 0x7a0;
};

// An uncorrectable error in a tag word that keeps valid, dirty and partition
bool plant_tag_ue(TopTb& tb, SeedPicker& seeds, unsigned set, unsigned way) {
  TagView before = tag_at(tb, set, way);
  uint64_t seed = 0;
  if (!seeds.next(&seed)) return false;
  if (!backdoor::inject_tag_error(set, way, 2, seed)) {
    tb.fail("inject_tag_error refused set " + std::to_string(set) + " way " + std::to_string(way));
    return false;
  }
  TagView after = tag_at(tb, set, way);
  if (after.ecc != 2 || after.valid != before.valid || after.dirty != before.dirty ||
      after.partition != before.partition) {
    tb.fail("tag error with seed " + hex64(seed) + " at set " + std::to_string(set) + " way " +
            std::to_string(way) + " reads ecc " + std::to_string(after.ecc) +
            " with valid, dirty or partition changed");
    return false;
  }
  return true;
}

bool plant_tag_ce(TopTb& tb, unsigned set, unsigned way, uint64_t seed) {
  TagView before = tag_at(tb, set, way);
  if (!backdoor::inject_tag_error(set, way, 1, seed)) {
    tb.fail("inject_tag_error refused set " + std::to_string(set) + " way " + std::to_string(way));
    return false;
  }
  TagView after = tag_at(tb, set, way);
  if (after.ecc != 1 || after.valid != before.valid || after.dirty != before.dirty ||
      after.partition != before.partition || after.line_addr != before.line_addr) {
    tb.fail("correctable tag error at set " + std::to_string(set) + " way " + std::to_string(way) +
            " does not decode to the stored word");
    return false;
  }
  return true;
}

// A way never written since reset holds random bits, so its read-back is not
// checked (written = false)
bool plant_data(TopTb& tb, unsigned set, unsigned way, uint8_t granules, unsigned bits, uint64_t seed,
                bool written = true) {
  for (unsigned g = 0; g < kGranules; ++g) {
    if (!((granules >> g) & 1)) continue;
    if (!backdoor::inject_data_error(set, way, g, bits, seed + g)) {
      tb.fail("inject_data_error refused set " + std::to_string(set) + " way " + std::to_string(way));
      return false;
    }
  }
  if (!written) return true;
  DataView view = data_at(tb, set, way);
  uint8_t seen = bits == 1 ? view.ce_granules : view.ue_granules;
  if ((seen & granules) != granules) {
    tb.fail("planted data errors at set " + std::to_string(set) + " way " + std::to_string(way) +
            " read back as CE " + hex64(view.ce_granules) + " UE " + hex64(view.ue_granules));
    return false;
  }
  return true;
}

// OCCUPANCY
// Valid lines with a readable tag in ways that are not disabled, by partition
std::array<unsigned, kPartitions> tagged_lines(TopTb& tb) {
  std::array<unsigned, kPartitions> count{};
  uint32_t disabled = tb.read_reg(SFL_WAY_STATUS_OFFSET) & SFL_WAY_STATUS_DISABLED_MASK;
  for (unsigned set = 0; set < set_count(); ++set) {
    for (unsigned way = 0; way < kWays; ++way) {
      if ((disabled >> way) & 1) continue;
      TagView view = tag_at(tb, set, way);
      if (view.ecc != 2 && view.valid) ++count[view.partition & 15];
    }
  }
  return count;
}

bool occupancy_matches_tags(TopTb& tb, const std::string& where) {
  std::array<unsigned, kPartitions> tagged = tagged_lines(tb);
  bool good = true;
  for (unsigned p = 0; p < kPartitions; ++p) {
    uint32_t occupancy = tb.read_reg(SFL_OCCUPANCY_OFFSET(p));
    if (occupancy != tagged[p]) {
      tb.fail(where + ": OCCUPANCY[" + std::to_string(p) + "] " + std::to_string(occupancy) +
              ", tagged lines " + std::to_string(tagged[p]));
      good = false;
    }
  }
  return good;
}

// COMMON SET-UP
struct Exact {
  TopTb tb;
  RefModel model;
  ExactRunner runner;

  Exact(const CaseArgs& args)
      : tb(args.name, args.seed, args.verilator_seed), model(backdoor::set_bits()), runner(tb, model) {
    tb.timing() = fixed_memory();
  }

  bool start(uint8_t mode) {
    if (!tb.wait_init()) return false;
    if (backdoor::set_bits() != set_bits() || backdoor::ways() != kWays) {
      tb.fail("backdoor geometry differs from the model");
      return false;
    }
    model.shadow().policy_mode = mode;
    runner.commit();
    return tb.ok();
  }

  bool access(const Request& request) { return exact(tb, runner, model, request); }

  // Fills ways in order with new lines, written (dirty) or read (clean)
  std::vector<uint64_t> fill(unsigned set, unsigned count, uint8_t partition, bool dirty) {
    std::vector<uint64_t> lines = new_lines(tb.rng(), set, count);
    for (uint64_t line : lines) {
      access(make_request(tb.rng(), dirty ? kOpWriteFull : kOpRead, line, partition));
    }
    return lines;
  }

  int way_of(uint64_t line) {
    int way = model.find_way(line);
    if (way < 0) tb.fail("model does not hold line " + hex64(line));
    return way;
  }
};

// Every line of the set dirty, so that any victim is written back
void dirty_every_line(Exact& bench, unsigned set) {
  for (unsigned way = 0; way < kWays; ++way) {
    const LineState& state = bench.model.line(set, way);
    if (!state.valid || state.dirty) continue;
    uint64_t line = bench.model.line_addr_of(state.tag, set);
    bench.access(make_request(bench.tb.rng(), kOpWriteFull, line, state.partition));
  }
}

// TAG CE
bool ecc_tag_ce(const CaseArgs& args) {
  Exact bench(args);
  TopTb& tb = bench.tb;
  RefModel& model = bench.model;
  if (!bench.start(kModeForceSrrip)) return tb.finish();
  Rng& rng = tb.rng();
  unsigned set = unsigned(rng.below(set_count()));
  std::vector<uint64_t> lines = bench.fill(set, 8, 0, false);
  std::vector<uint64_t> dirty = bench.fill(set, 4, 1, true);

  // Hit on a corrected way
  int way = bench.way_of(lines[3]);
  plant_tag_ce(tb, set, unsigned(way), 11);
  bench.access(make_request(rng, kOpRead, lines[3], 0));
  if (tag_at(tb, set, unsigned(way)).ecc != 0) tb.fail("corrected tag word not rewritten after a hit");
  check_reg(tb, "CE_TAG_COUNT after one corrected way", SFL_CE_TAG_COUNT_OFFSET, 1);
  check_reg(tb, "ERR_STATUS after a corrected tag", SFL_ERR_STATUS_OFFSET, SFL_ERR_BIT(SFL_ERR_TAG_CE));
  expect_no_record(tb, "corrected tag");
  expect_irq(tb, false, "TAG_CE is not enabled at reset");

  // Invalid ways are checked too, and the miss takes the lowest invalid way
  plant_tag_ce(tb, set, 1, 12);
  plant_tag_ce(tb, set, 13, 13);
  plant_tag_ce(tb, set, 14, 14);
  bench.access(make_request(rng, kOpRead, new_lines(rng, set, 1)[0], 2));
  check_reg(tb, "CE_TAG_COUNT after three corrected ways in one miss", SFL_CE_TAG_COUNT_OFFSET, 4);
  for (unsigned w : {1u, 13u, 14u}) {
    if (tag_at(tb, set, w).ecc != 0) tb.fail("way " + std::to_string(w) + " not rewritten after a miss");
  }

  // Ten in one operation, every one counted and rewritten
  for (unsigned w = 0; w < 10; ++w) plant_tag_ce(tb, set, w, 20 + w);
  bench.access(make_request(rng, kOpRead, lines[0], 0));
  check_reg(tb, "CE_TAG_COUNT after ten corrected ways in one hit", SFL_CE_TAG_COUNT_OFFSET, 14);
  for (unsigned w = 0; w < 10; ++w) {
    if (tag_at(tb, set, w).ecc != 0) tb.fail("way " + std::to_string(w) + " of ten not rewritten");
  }
  bench.access(make_request(rng, kOpRead, lines[1], 0));
  check_reg(tb, "CE_TAG_COUNT after a clean hit", SFL_CE_TAG_COUNT_OFFSET, 14);

  // Interrupt follows ERR_STATUS and IRQ_ENABLE
  tb.write_reg(SFL_IRQ_ENABLE_OFFSET, SFL_IRQ_ENABLE_RESET | SFL_ERR_BIT(SFL_ERR_TAG_CE));
  expect_irq(tb, true, "TAG_CE enabled with its status bit set");
  tb.write_reg(SFL_ERR_STATUS_OFFSET, SFL_ERR_BIT(SFL_ERR_TAG_CE));
  expect_irq(tb, false, "TAG_CE status cleared");
  plant_tag_ce(tb, set, unsigned(bench.way_of(dirty[0])), 40);
  bench.access(make_request(rng, kOpWritePartial, dirty[0], 1, 0, 0x00ff00ff00ff00ffull));
  expect_irq(tb, true, "corrected tag on a write hit with TAG_CE enabled");
  tb.write_reg(SFL_IRQ_ENABLE_OFFSET, SFL_IRQ_ENABLE_RESET);
  expect_irq(tb, false, "TAG_CE disabled again");

  // Dirty victim whose tag is corrected, write-back to the right address
  bench.fill(set, 16 - 12 - 1, 2, true);
  Request miss = make_request(rng, kOpWriteFull, new_lines(rng, set, 1)[0], 1);
  VictimChoice choice = model.choose_victim(set, 1, Policy::kSrrip, false, 0);
  if (choice.way < 0 || !model.line(set, unsigned(choice.way)).valid) {
    tb.fail("set not full before the victim step");
  } else {
    plant_tag_ce(tb, set, unsigned(choice.way), 50);
    tb.write_reg(SFL_CE_TAG_COUNT_OFFSET, 0xffffffff, 0x1);
    check_reg(tb, "CE_TAG_COUNT after a lane-0 clear", SFL_CE_TAG_COUNT_OFFSET, 0);
    bench.access(miss);
    if (!bench.runner.last().victim_valid) tb.fail("model took no valid victim");
    check_reg(tb, "CE_TAG_COUNT after a corrected victim", SFL_CE_TAG_COUNT_OFFSET, 1);
  }
  expect_no_record(tb, "after every corrected tag");
  bench.runner.compare_counters();
  occupancy_matches_tags(tb, "end");
  return tb.finish();
}

// TAG UE
bool ecc_tag_ue(const CaseArgs& args) {
  Exact bench(args);
  TopTb& tb = bench.tb;
  RefModel& model = bench.model;
  if (!bench.start(kModeForceSrrip)) return tb.finish();
  Rng& rng = tb.rng();
  unsigned set = unsigned(rng.below(set_count() - 2));
  SeedPicker seeds(tb, set_count() - 1);
  std::vector<uint64_t> clean = bench.fill(set, 6, 1, false);
  std::vector<uint64_t> dirty = bench.fill(set, 4, 2, true);

  // Dirty line lost: the read misses and gets memory's copy
  uint64_t lost = dirty[1];
  unsigned way = unsigned(bench.way_of(lost));
  plant_tag_ue(tb, seeds, set, way);
  tb.checker().line_dropped(lost);
  bench.access(make_request(rng, kOpRead, lost, 2));
  const Outcome& out = bench.runner.last();
  if (out.hit || out.victim_way != int(way) || out.victim_valid) {
    tb.fail("model: read of a lost line did not refill its own way as invalid");
  }
  Expected record;
  record.type = SFL_ERR_TAG_UE;
  record.way = way;
  record.set = set;
  record.dirty_loss = true;
  record.occ_suspect = true;
  expect_record(tb, "dirty line lost", record);
  check_reg(tb, "ERR_STATUS after a tag UE", SFL_ERR_STATUS_OFFSET, SFL_ERR_BIT(SFL_ERR_TAG_UE));
  expect_irq(tb, true, "TAG_UE is enabled at reset");
  bench.runner.compare_counters();
  occupancy_matches_tags(tb, "dirty line lost");

  tb.write_reg(SFL_ERR_INFO_OFFSET, SFL_ERR_INFO_VALID);
  expect_no_record(tb, "record cleared");
  tb.write_reg(SFL_ERR_STATUS_OFFSET, SFL_ERR_BIT(SFL_ERR_TAG_UE));
  expect_irq(tb, false, "TAG_UE status cleared");

  // Clean line lost, then a partial write to it
  way = unsigned(bench.way_of(clean[2]));
  plant_tag_ue(tb, seeds, set, way);
  bench.access(make_request(rng, kOpWritePartial, clean[2], 1, 0, 0x0000ffff000000ffull));
  record.way = way;
  record.dirty_loss = true;  // the raw valid bit alone sets it
  expect_record(tb, "clean line lost", record);
  bench.access(make_request(rng, kOpRead, clean[2], 1));
  tb.write_reg(SFL_ERR_INFO_OFFSET, SFL_ERR_INFO_VALID);

  // Invalid way: recorded, no occupancy change
  plant_tag_ue(tb, seeds, set, 14);
  bench.access(make_request(rng, kOpRead, clean[0], 1));
  record.way = 14;
  record.dirty_loss = false;
  record.occ_suspect = false;
  expect_record(tb, "invalid way", record);
  bench.runner.compare_counters();
  tb.write_reg(SFL_ERR_INFO_OFFSET, SFL_ERR_INFO_VALID);

  // Two ways: one handled per operation, the other later, with overflow
  unsigned low = unsigned(bench.way_of(clean[3]));
  unsigned high = unsigned(bench.way_of(clean[5]));
  plant_tag_ue(tb, seeds, set, low);
  plant_tag_ue(tb, seeds, set, high);
  bench.access(make_request(rng, kOpRead, clean[5], 1));
  record.way = std::min(low, high);
  record.dirty_loss = true;
  record.occ_suspect = true;
  record.multiple = true;
  expect_record(tb, "first of two ways", record);
  bench.runner.compare_counters();
  bench.access(make_request(rng, kOpRead, clean[1], 1));
  record.overflow = true;
  expect_record(tb, "second of two ways", record);
  if (model.uncorrectable_ways(set) != 0) tb.fail("model still holds uncorrectable ways");
  for (unsigned w = 0; w < kWays; ++w) {
    if (tag_at(tb, set, w).ecc == 2) tb.fail("way " + std::to_string(w) + " still uncorrectable");
  }
  bench.runner.compare_counters();
  occupancy_matches_tags(tb, "two ways");

  // Write to a lost dirty line, and a stash to one
  clear_errors(tb);
  for (uint8_t opcode : {kOpWriteFull, kOpStash}) {
    std::vector<uint64_t> more = new_lines(rng, set, 1);
    bench.access(make_request(rng, kOpWriteFull, more[0], 2));
    way = unsigned(bench.way_of(more[0]));
    plant_tag_ue(tb, seeds, set, way);
    tb.checker().line_dropped(more[0]);
    bench.access(make_request(rng, opcode, more[0], 2));
    check_reg(tb, "ERR_STATUS after a write to a lost line", SFL_ERR_STATUS_OFFSET, SFL_ERR_BIT(SFL_ERR_TAG_UE));
    bench.access(make_request(rng, kOpRead, more[0], 2));
    clear_errors(tb);
  }
  bench.runner.compare_counters();
  occupancy_matches_tags(tb, "end");
  return tb.finish();
}

// DATA CE
bool ecc_data_ce(const CaseArgs& args) {
  Exact bench(args);
  TopTb& tb = bench.tb;
  if (!bench.start(kModeForceSrrip)) return tb.finish();
  Rng& rng = tb.rng();
  unsigned set = unsigned(rng.below(set_count()));
  std::vector<uint64_t> clean = bench.fill(set, 4, 0, false);
  std::vector<uint64_t> dirty = bench.fill(set, 4, 0, true);

  // Read hit: corrected data, line rewritten
  unsigned way = unsigned(bench.way_of(clean[1]));
  plant_data(tb, set, way, 0x21, 1, 100);
  bench.access(make_request(rng, kOpRead, clean[1], 0));
  check_reg(tb, "CE_DATA_COUNT after two corrected granules", SFL_CE_DATA_COUNT_OFFSET, 2);
  check_reg(tb, "ERR_STATUS after corrected data", SFL_ERR_STATUS_OFFSET, SFL_ERR_BIT(SFL_ERR_DATA_CE));
  if (data_at(tb, set, way).ce_granules != 0) tb.fail("line not rewritten corrected after a read hit");
  expect_no_record(tb, "corrected data");
  expect_irq(tb, false, "DATA_CE is not enabled at reset");

  // Partial write hit: merged into the corrected line
  way = unsigned(bench.way_of(dirty[0]));
  plant_data(tb, set, way, 0x88, 1, 110);
  bench.access(make_request(rng, kOpWritePartial, dirty[0], 0, 0, 0x00000000000000ffull));
  check_reg(tb, "CE_DATA_COUNT after a write hit", SFL_CE_DATA_COUNT_OFFSET, 4);
  if (data_at(tb, set, way).ce_granules != 0) tb.fail("line not written corrected by a write hit");
  bench.access(make_request(rng, kOpRead, dirty[0], 0));

  // Clean command: corrected write-back, the line stays as it was
  way = unsigned(bench.way_of(dirty[2]));
  plant_data(tb, set, way, 0x04, 1, 120);
  MaintCommand clean_line;
  clean_line.op = MaintOp::kCleanAddr;
  clean_line.line_addr = dirty[2];
  bench.runner.maintain(clean_line);
  check_reg(tb, "CE_DATA_COUNT after a clean", SFL_CE_DATA_COUNT_OFFSET, 5);
  if (data_at(tb, set, way).ce_granules != 0x04) {
    tb.fail("line read for a clean was rewritten (CE granules " +
            hex64(data_at(tb, set, way).ce_granules) + ")");
  }
  bench.access(make_request(rng, kOpRead, dirty[2], 0));
  check_reg(tb, "CE_DATA_COUNT after the read hit", SFL_CE_DATA_COUNT_OFFSET, 6);
  if (data_at(tb, set, way).ce_granules != 0) tb.fail("line not rewritten after the read hit");

  // Dirty victim: corrected write-back
  bench.fill(set, 8, 1, true);
  dirty_every_line(bench, set);
  VictimChoice choice = bench.model.choose_victim(set, 1, Policy::kSrrip, false, 0);
  if (choice.way < 0 || !bench.model.line(set, unsigned(choice.way)).dirty) {
    tb.fail("no dirty victim for the write-back step");
  } else {
    plant_data(tb, set, unsigned(choice.way), 0xff, 1, 130);
    bench.access(make_request(rng, kOpWriteFull, new_lines(rng, set, 1)[0], 1));
    if (!bench.runner.last().victim_dirty) tb.fail("model took no dirty victim");
    check_reg(tb, "CE_DATA_COUNT after a dirty victim", SFL_CE_DATA_COUNT_OFFSET, 14);
  }
  tb.write_reg(SFL_CE_DATA_COUNT_OFFSET, 0, 0x8);
  check_reg(tb, "CE_DATA_COUNT after a lane-3 clear", SFL_CE_DATA_COUNT_OFFSET, 0);
  expect_no_record(tb, "after every corrected granule");
  bench.runner.compare_counters();
  return tb.finish();
}

// DATA UE
// Poison planted in a resident line, for the model and the data checker. The
// exact cases keep a clean line resident until it is written.
void poison_line(TopTb& tb, RefModel& model, uint64_t line, uint8_t granules) {
  int way = model.find_way(line);
  if (way >= 0) model.data(model.set_index(line), unsigned(way)).poison |= granules;
  if (!tb.checker().poison_resident(line, granules, true)) {
    tb.fail("data checker refused poison for line " + hex64(line));
  }
}

bool data_ue_exact(Exact& bench) {
  TopTb& tb = bench.tb;
  Rng& rng = tb.rng();
  unsigned set = unsigned(rng.below(set_count()));
  std::vector<uint64_t> clean = bench.fill(set, 4, 0, false);
  std::vector<uint64_t> dirty = bench.fill(set, 8, 0, true);

  // Read hit: granule poisoned in the response, recorded, kept poisoned
  unsigned way = unsigned(bench.way_of(clean[0]));
  plant_data(tb, set, way, 0x04, 2, 200);
  poison_line(tb, bench.model, clean[0], 0x04);
  bench.access(make_request(rng, kOpRead, clean[0], 0));
  Expected record;
  record.type = SFL_ERR_DATA_UE;
  record.way = way;
  record.set = set;
  record.granules = 0x04;
  record.line_addr = clean[0];
  expect_record(tb, "read hit", record);
  check_reg(tb, "ERR_STATUS after a data UE", SFL_ERR_STATUS_OFFSET, SFL_ERR_BIT(SFL_ERR_DATA_UE));
  expect_irq(tb, true, "DATA_UE is enabled at reset");
  if (data_at(tb, set, way).ue_granules != 0x04) tb.fail("granule not kept poisoned after the read hit");
  bench.access(make_request(rng, kOpRead, clean[0], 0));
  clear_errors(tb);
  expect_irq(tb, false, "DATA_UE status cleared");

  // Full-granule write clears the poison of that granule only
  way = unsigned(bench.way_of(dirty[0]));
  plant_data(tb, set, way, 0x42, 2, 210);
  poison_line(tb, bench.model, dirty[0], 0x42);
  bench.access(make_request(rng, kOpWritePartial, dirty[0], 0, 0, 0x000000000000ff00ull));
  bench.access(make_request(rng, kOpRead, dirty[0], 0));
  clear_errors(tb);

  // Clean command: poison in WUSER, recorded with the line
  way = unsigned(bench.way_of(dirty[1]));
  plant_data(tb, set, way, 0x81, 2, 220);
  poison_line(tb, bench.model, dirty[1], 0x81);
  MaintCommand clean_line;
  clean_line.op = MaintOp::kCleanAddr;
  clean_line.line_addr = dirty[1];
  bench.runner.maintain(clean_line);
  record.way = way;
  record.granules = 0x81;
  record.multiple = true;
  record.line_addr = dirty[1];
  expect_record(tb, "clean command", record);
  clear_errors(tb);

  // Dirty victim: poison in WUSER, recorded with the victim's line
  bench.fill(set, 4, 1, true);
  dirty_every_line(bench, set);
  VictimChoice choice = bench.model.choose_victim(set, 1, Policy::kSrrip, false, 0);
  if (choice.way < 0 || !bench.model.line(set, unsigned(choice.way)).dirty) {
    tb.fail("no dirty victim for the write-back step");
    return false;
  }
  way = unsigned(choice.way);
  const LineState& victim = bench.model.line(set, way);
  uint64_t victim_line = bench.model.line_addr_of(victim.tag, set);
  plant_data(tb, set, way, 0x30, 2, 230);
  poison_line(tb, bench.model, victim_line, 0x30);
  bench.access(make_request(rng, kOpWriteFull, new_lines(rng, set, 1)[0], 1));
  record.way = way;
  record.granules = 0x30;
  record.line_addr = victim_line;
  expect_record(tb, "dirty victim", record);
  bool sent = false;
  for (const MemoryWrite& write : bench.runner.last().memory_writes) {
    sent = sent || (write.line_addr == victim_line && write.data.poison == 0x30);
  }
  if (!sent) tb.fail("model wrote back no poisoned victim");
  clear_errors(tb);
  bench.runner.compare_counters();
  return tb.ok();
}

// Traffic over a few crowded sets. Dirty lines found through the backdoor get
// uncorrectable granules while the slice is idle, and the data checker then
// expects exactly those granules poisoned in reads and write-backs.
bool data_ue_traffic(TopTb& tb) {
  Rng& rng = tb.rng();
  std::vector<unsigned> sets = distinct_sets(rng, 6, {});
  auto lines = std::make_shared<std::vector<uint64_t>>();
  for (unsigned set : sets) {
    std::vector<uint64_t> more = new_lines(rng, set, 24);
    lines->insert(lines->end(), more.begin(), more.end());
  }
  auto agent = [&](uint8_t partition, uint64_t limit) {
    Agent requester;
    requester.name = "requester" + std::to_string(partition);
    requester.rate = 0.5;
    requester.limit = limit;
    requester.generate = [lines](Rng& r, MeshRequest& request) {
      double roll = r.unit();
      request.opcode = roll < 0.45 ? kOpRead : roll < 0.7 ? kOpWriteFull : roll < 0.95 ? kOpWritePartial : kOpStash;
      request.line_addr = (*lines)[r.below(lines->size())];
      request.partition = 0;
      request.signature = uint16_t(r.below(8) * 0x111);
      request.wdata = random_line(r);
      request.byte_en = request.opcode == kOpWritePartial ? random_byte_en(r) : kAllBytes;
    };
    return requester;
  };

  unsigned planted = 0;
  unsigned skipped = 0;
  for (unsigned round = 0; round < 3 && tb.failures() < 8; ++round) {
    tb.clear_agents();
    for (uint8_t p = 0; p < 4; ++p) tb.add_agent(agent(p, 250));
    uint64_t start = tb.cycle();
    while (!tb.agents_done() && tb.cycle() - start < 400000) tb.step();
    if (!tb.wait_quiet(32)) break;

    for (unsigned set : sets) {
      for (unsigned way = 0; way < kWays; ++way) {
        TagView view = tag_at(tb, set, way);
        if (!view.valid || !view.dirty || view.ecc != 0 || rng.below(3) != 0) continue;
        uint8_t granules = uint8_t(1u << rng.below(kGranules));
        if (rng.below(2)) granules |= uint8_t(1u << rng.below(kGranules));

        // Two more flips in a granule that is already in error or poisoned
        // can read back as correctable, past what SECDED detects, so such a
        // line is left alone
        DataView before = data_at(tb, set, way);
        if ((before.ce_granules | before.ue_granules) & granules) {
          std::printf("cycle %llu: line %s left alone, granules %s already in error\n",
                      (unsigned long long)tb.cycle(), hex64(view.line_addr).c_str(),
                      hex64((before.ce_granules | before.ue_granules) & granules).c_str());
          ++skipped;
          continue;
        }
        if (!tb.checker().poison_resident(view.line_addr, granules)) {
          tb.fail("data checker does not take line " + hex64(view.line_addr) + " as dirty");
          continue;
        }
        plant_data(tb, set, way, granules, 2, 300 + planted);
        ++planted;
      }
    }
  }
  if (planted < 8) tb.fail("only " + std::to_string(planted) + " dirty lines poisoned");
  std::printf("poisoned %u dirty lines under traffic, %u left alone\n", planted, skipped);

  // Every poisoned granule must reach memory as it is
  if (run_command(tb, SFL_MAINT_CLEAN_ALL, 0)) {
    tb.wait_quiet(32);
    tb.checker().check_memory([&](uint64_t line) { return tb.memory_line(line); });
  }
  uint32_t status = tb.read_reg(SFL_ERR_STATUS_OFFSET);
  if (!(status & SFL_ERR_BIT(SFL_ERR_DATA_UE))) tb.fail("no DATA_UE after traffic over poisoned lines");
  if (status & ~(SFL_ERR_BIT(SFL_ERR_DATA_UE))) tb.fail("ERR_STATUS " + hex64(status) + " after traffic");
  return tb.ok();
}

bool ecc_data_ue(const CaseArgs& args) {
  Exact bench(args);
  if (bench.start(kModeForceSrrip)) data_ue_exact(bench);
  return bench.tb.finish();
}

bool ecc_data_ue_traffic(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  if (tb.wait_init()) data_ue_traffic(tb);
  return tb.finish();
}

// PREDICTOR
// Runs random one-at-a-time requests and compares the counters as it goes
bool exact_run(Exact& bench, const std::vector<uint64_t>& lines, const std::vector<uint8_t>& partitions,
               const std::vector<uint16_t>& signatures, unsigned count) {
  Rng& rng = bench.tb.rng();
  for (unsigned i = 0; i < count && bench.tb.failures() < 8; ++i) {
    double roll = rng.unit();
    uint8_t opcode = roll < 0.6 ? kOpRead : roll < 0.8 ? kOpWriteFull : kOpWritePartial;
    Request request = make_request(rng, opcode, lines[rng.below(lines.size())],
                                   partitions[rng.below(partitions.size())],
                                   signatures[rng.below(signatures.size())], random_byte_en(rng));
    bench.access(request);
    if (i % 50 == 49) bench.runner.compare_counters();
  }
  return bench.runner.compare_counters();
}

// Learned leaders of partition 0 and SRRIP leaders of partition 1, so both
// selectors leave the midpoint, plus sampled sets for training
std::vector<unsigned> duel_sets(RefModel& model) {
  std::vector<unsigned> sets;
  for (unsigned set = 0; set < model.sets() && sets.size() < 4; ++set) {
    if (model.sampler_slot(set) >= 0) continue;
    bool learned0 = model.learned_leader(set, 0) && !model.srrip_leader(set, 1);
    bool srrip1 = model.srrip_leader(set, 1) && !model.learned_leader(set, 0);
    unsigned have0 = 0;
    for (unsigned chosen : sets) have0 += model.learned_leader(chosen, 0) ? 1 : 0;
    if ((learned0 && have0 < 2) || (srrip1 && sets.size() - have0 < 2)) sets.push_back(set);
  }
  for (unsigned set = 0; set < model.sets() && sets.size() < 10; ++set) {
    if (model.sampler_slot(set) >= 0 && std::find(sets.begin(), sets.end(), set) == sets.end()) {
      sets.push_back(set);
    }
  }
  return sets;
}

// Every partition's selector counts the misses of all partitions in its own
// leader sets, so the warm-up only has to move both away from reset
bool selectors_moved(TopTb& tb) {
  return tb.read_reg(SFL_DUEL_SEL_OFFSET(0)) != SFL_DUEL_SEL_RESET &&
         tb.read_reg(SFL_DUEL_SEL_OFFSET(1)) != SFL_DUEL_SEL_RESET;
}

bool expect_force(TopTb& tb, bool set, const std::string& where) {
  return check_reg(tb, "STATUS.SRRIP_FORCE " + where, SFL_STATUS_OFFSET, set ? SFL_STATUS_SRRIP_FORCE : 0,
                   SFL_STATUS_SRRIP_FORCE);
}

// Hit on a resident line of a set nobody samples, with the given signature
uint64_t quiet_hit_line(Exact& bench, const std::vector<uint64_t>& lines) {
  for (uint64_t line : lines) {
    if (bench.model.sampler_slot(bench.model.set_index(line)) < 0 && bench.model.find_way(line) >= 0) {
      return line;
    }
  }
  bench.tb.fail("no resident line in an unsampled set");
  return lines[0];
}

bool predictor_error(Exact& bench, const std::vector<uint64_t>& lines, unsigned copy, unsigned bits,
                     uint8_t partition, uint16_t signature) {
  TopTb& tb = bench.tb;
  RefModel& model = bench.model;
  Rng& rng = tb.rng();
  std::string name = std::string(bits == 1 ? "correctable" : "uncorrectable") + " copy " +
                     std::to_string(copy);
  unsigned index = 0;
  uint64_t line = quiet_hit_line(bench, lines);

  if (copy == 0) {
    // Lookup copy: the hit entry of the signature
    index = model.predictor_index(partition, true, signature, false);
    if (!backdoor::inject_predictor_error(0, index, bits, index)) tb.fail("inject_predictor_error refused");
    if (bits == 2) model.inject_predictor_uncorrectable(index);
    bench.access(make_request(rng, kOpRead, line, partition, signature));
    if (!bench.runner.last().hit) tb.fail("lookup step was not a hit");
  } else {
    // Training copy: a line of a sampled set is read twice, and the second
    // access trains the miss entry of the first
    unsigned set = 0;
    while (model.sampler_slot(set) < 0) ++set;
    uint64_t fresh = new_lines(rng, set, 1)[0];
    index = model.predictor_index(partition, false, signature, false);
    bench.access(make_request(rng, kOpRead, fresh, partition, signature));
    if (!backdoor::inject_predictor_error(1, index, bits, index)) tb.fail("inject_predictor_error refused");
    model.clear_training_log();
    model.set_training_log(true);
    bench.access(make_request(rng, kOpRead, fresh, partition, uint16_t(signature ^ 0x5)));
    model.set_training_log(false);
    bool trained = false;
    for (const TrainingEvent& event : model.training_log()) trained = trained || event.predictor_index == index;
    if (!trained) tb.fail("model: the training step did not train entry " + hex64(index));
  }

  expect_force(tb, true, "after a " + name + " predictor error");
  Expected record;
  record.type = SFL_ERR_PRED_ECC;
  record.set = index;
  expect_record(tb, name + " predictor error", record);
  check_reg(tb, "ERR_STATUS after a predictor error", SFL_ERR_STATUS_OFFSET, SFL_ERR_BIT(SFL_ERR_PRED_ECC));
  expect_irq(tb, true, "PRED_ECC is enabled at reset");
  model.set_predictor_ecc_force(true);

  // The damaged entry is flushed at once, because after an uncorrectable
  // training read its value is not specified
  MaintCommand flush;
  flush.op = MaintOp::kPredictorFlush;
  flush.group = model.active().part_group[partition];
  bench.runner.maintain(flush);

  // SRRIP everywhere, the selectors stand still
  std::vector<uint16_t> signatures = {signature, 0x010, 0x2a5, 0x3c3};
  uint16_t selector[2] = {model.selector(0), model.selector(1)};
  exact_run(bench, lines, {0, 1}, signatures, 150);
  for (unsigned p = 0; p < 2; ++p) {
    if (model.selector(p) != selector[p]) tb.fail("model selector moved while forced");
  }
  expect_force(tb, true, "after traffic under the force");

  // Cleared by register
  tb.write_reg(SFL_STATUS_OFFSET, SFL_STATUS_SRRIP_FORCE);
  expect_force(tb, false, "after the W1C");
  model.set_predictor_ecc_force(false);
  clear_errors(tb);
  expect_irq(tb, false, "predictor error cleared");
  exact_run(bench, lines, {0, 1}, signatures, 150);
  expect_force(tb, false, "after traffic with the group flushed");
  check_reg(tb, "ERR_STATUS after the flush", SFL_ERR_STATUS_OFFSET, 0);
  return tb.ok();
}

bool ecc_predictor(const CaseArgs& args) {
  Exact bench(args);
  TopTb& tb = bench.tb;
  RefModel& model = bench.model;
  if (!bench.start(kModeDueling)) return tb.finish();
  Rng& rng = tb.rng();
  std::vector<uint64_t> lines;
  for (unsigned set : duel_sets(model)) {
    std::vector<uint64_t> more = new_lines(rng, set, 20);
    lines.insert(lines.end(), more.begin(), more.end());
  }
  std::vector<uint16_t> signatures = {0x010, 0x2a5, 0x3c3, 0x777};
  exact_run(bench, lines, {0, 1}, signatures, 250);
  if (!selectors_moved(tb)) {
    tb.fail("selectors did not move in the warm-up, the check is void (DUEL_SEL[0] " +
            std::to_string(tb.read_reg(SFL_DUEL_SEL_OFFSET(0))) + ", DUEL_SEL[1] " +
            std::to_string(tb.read_reg(SFL_DUEL_SEL_OFFSET(1))) + ")");
  }

  predictor_error(bench, lines, 0, 1, 0, 0x010);
  predictor_error(bench, lines, 1, 1, 1, 0x2a5);

  // An uncorrectable lookup uses PRED_RESET_VALUE, here away from every entry
  tb.write_reg(SFL_PRED_RESET_VALUE_OFFSET, 20);
  model.set_predictor_reset_value(20);
  predictor_error(bench, lines, 0, 2, 1, 0x3c3);
  predictor_error(bench, lines, 1, 2, 0, 0x777);
  return tb.finish();
}

// SAMPLER
// The sampler RAM carries no check bits, so a flipped bit is neither
// corrected nor reported and can only misdirect training. Under SRRIP the
// predictor changes no outcome, so the model stays exact while the sampler is
// damaged. The sampler must still take every access to its sets and make at
// most two training updates for each, which the write counts of its rows and
// of the predictor's training copy show. An invalidate of everything, a
// rotation and a flush of every group then bring the learned policy back in
// step with the model. Last, learned traffic with several requests in flight
// runs over newly damaged rows, where training does steer victims, and the
// data checker and the final clean check every byte.
struct SamplerActivity {
  uint64_t accesses = 0;  // row writes, one per access taken
  uint64_t updates = 0;   // training writes of the predictor
  uint32_t drops = 0;     // SAMPLER_DROPS
};

SamplerActivity sampler_activity(TopTb& tb) {
  SamplerActivity activity;
  if (!backdoor::sampler_writes(&activity.accesses) || !backdoor::predictor_writes(1, &activity.updates)) {
    tb.fail("backdoor has no write count of the sampler or the predictor");
  }
  activity.drops = tb.read_reg(SFL_SAMPLER_DROPS_OFFSET);
  return activity;
}

// Every access reached the sampler or was counted as dropped, and no access
// made more than two training updates
bool sampler_bounded(TopTb& tb, const SamplerActivity& before, uint64_t requests, bool one_in_flight,
                     const std::string& where) {
  SamplerActivity after = sampler_activity(tb);
  uint64_t accesses = after.accesses - before.accesses;
  uint64_t updates = after.updates - before.updates;
  uint64_t access_drops = ((after.drops & SFL_SAMPLER_DROPS_ACCESS_MASK) -
                           (before.drops & SFL_SAMPLER_DROPS_ACCESS_MASK)) >>
                          SFL_SAMPLER_DROPS_ACCESS_SHIFT;
  std::printf("%s: %llu requests, %llu sampler accesses, %llu dropped, %llu training updates\n", where.c_str(),
              (unsigned long long)requests, (unsigned long long)accesses, (unsigned long long)access_drops,
              (unsigned long long)updates);
  if (accesses + access_drops != requests) {
    tb.fail(where + ": " + std::to_string(accesses) + " sampler accesses and " + std::to_string(access_drops) +
            " drops for " + std::to_string(requests) + " requests to sampled sets");
  }
  if (updates > 2 * accesses) {
    tb.fail(where + ": " + std::to_string(updates) + " training updates for " + std::to_string(accesses) +
            " sampler accesses");
  }
  if (accesses == 0 || updates == 0) tb.fail(where + ": the sampler did not train");
  if (one_in_flight && after.drops != before.drops) {
    tb.fail(where + ": SAMPLER_DROPS moved from " + hex64(before.drops) + " to " + hex64(after.drops) +
            " with one request in flight");
  }
  return tb.ok();
}

unsigned plant_sampler_errors(unsigned first_slot, unsigned slots) {
  unsigned planted = 0;
  for (unsigned slot = first_slot; slot < first_slot + slots; ++slot) {
    for (unsigned entry = 0; entry < kSamplerEntries; entry += 3) {
      if (backdoor::inject_sampler_error(slot, entry, 1 + (entry & 1), slot * 64 + entry)) ++planted;
    }
  }
  return planted;
}

bool ecc_sampler(const CaseArgs& args) {
  Exact bench(args);
  TopTb& tb = bench.tb;
  RefModel& model = bench.model;
  if (!bench.start(kModeForceLearned)) return tb.finish();
  Rng& rng = tb.rng();
  auto sampled_lines = [&](unsigned first_slot, unsigned slots) {
    std::vector<uint64_t> lines;
    for (unsigned slot = first_slot; slot < first_slot + slots; ++slot) {
      unsigned set = 0;
      while (model.sampler_slot(set) != int(slot)) ++set;
      std::vector<uint64_t> more = new_lines(rng, set, 20);
      lines.insert(lines.end(), more.begin(), more.end());
    }
    return lines;
  };
  std::vector<uint64_t> lines = sampled_lines(0, 6);
  std::vector<uint16_t> signatures = {0x010, 0x2a5, 0x3c3, 0x777};
  exact_run(bench, lines, {0, 1}, signatures, 200);

  // Damaged rows under SRRIP, one request at a time
  model.shadow().policy_mode = kModeForceSrrip;
  bench.runner.commit();
  if (plant_sampler_errors(0, 6) == 0) tb.fail("inject_sampler_error refused every entry");
  SamplerActivity before = sampler_activity(tb);
  exact_run(bench, lines, {0, 1}, signatures, 300);
  sampler_bounded(tb, before, 300, true, "damaged rows under SRRIP");
  check_reg(tb, "ERR_STATUS after sampler errors", SFL_ERR_STATUS_OFFSET, 0);
  expect_force(tb, false, "after sampler errors");
  expect_irq(tb, false, "sampler errors");
  expect_no_record(tb, "sampler errors");

  MaintCommand clear_all;
  clear_all.op = MaintOp::kCleanInvalidateAll;
  bench.runner.maintain(clear_all);
  MaintCommand rotate;
  rotate.op = MaintOp::kSamplerRotate;
  bench.runner.maintain(rotate);
  for (unsigned group = 0; group < 4; ++group) {
    MaintCommand flush;
    flush.op = MaintOp::kPredictorFlush;
    flush.group = group;
    bench.runner.maintain(flush);
  }
  model.shadow().policy_mode = kModeForceLearned;
  bench.runner.commit();
  std::vector<uint64_t> fresh = sampled_lines(6, 6);
  exact_run(bench, fresh, {0, 1}, signatures, 200);
  check_reg(tb, "ERR_STATUS after the recovery", SFL_ERR_STATUS_OFFSET, 0);
  check_reg(tb, "SAMPLER_DROPS with one request in flight", SFL_SAMPLER_DROPS_OFFSET, 0);

  // Damaged rows under the learned policy, eight requests at a time. The
  // model is left behind here, and the data checker judges every response.
  if (!tb.ok()) return tb.finish();
  if (plant_sampler_errors(6, 6) == 0) tb.fail("inject_sampler_error refused every entry");
  tb.set_final_clean(true);
  before = sampler_activity(tb);
  constexpr unsigned kBursts = 60;
  constexpr unsigned kBurst = 8;
  for (unsigned burst = 0; burst < kBursts && tb.ok(); ++burst) {
    for (unsigned i = 0; i < kBurst; ++i) {
      double roll = rng.unit();
      uint8_t opcode = roll < 0.6 ? kOpRead : roll < 0.8 ? kOpWriteFull : kOpWritePartial;
      tb.send(to_mesh(make_request(rng, opcode, fresh[rng.below(fresh.size())], uint8_t(rng.below(2)),
                                   signatures[rng.below(signatures.size())], random_byte_en(rng))));
    }
    tb.wait_idle();
  }
  sampler_bounded(tb, before, kBursts * kBurst, false, "damaged rows under the learned policy");
  check_reg(tb, "ERR_STATUS at the end", SFL_ERR_STATUS_OFFSET, 0);
  expect_force(tb, false, "at the end");
  expect_no_record(tb, "at the end");
  return tb.finish();
}

// SCRUBBER
// Operation n checks every tag word of set n mod 2^S and the data line of way
// (n / 2^S) mod 16, one operation per interval on an idle slice. A tag word is
// therefore checked within 2^S intervals and a data line within 16 x 2^S.
constexpr unsigned kScrubInterval = 2;
constexpr unsigned kScrubSlack = 64;

uint64_t tag_bound() { return uint64_t(set_count()) * kScrubInterval + kScrubSlack; }
uint64_t data_bound() { return uint64_t(kWays) * set_count() * kScrubInterval + kScrubSlack; }

bool wait_cycles_for(TopTb& tb, const std::function<bool()>& done, uint64_t bound, const std::string& what) {
  uint64_t start = tb.cycle();
  while (!done()) {
    if (tb.cycle() - start > bound) {
      tb.fail(what + " not seen within " + std::to_string(bound) + " cycles");
      return false;
    }
    tb.step(16);
  }
  std::printf("%s after %llu cycles (bound %llu)\n", what.c_str(), (unsigned long long)(tb.cycle() - start),
              (unsigned long long)bound);
  return true;
}

bool ecc_scrub(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  tb.set_watchdog(4 * data_bound());
  tb.set_max_request_age(4 * data_bound());

  // Resident lines in a few sets, way 15 disabled
  if (!run_command(tb, SFL_MAINT_WAY_DISABLE, 15u << SFL_MAINT_ARG_WAY_SHIFT)) return tb.finish();
  std::vector<unsigned> sets = distinct_sets(rng, 4, {});
  std::vector<uint64_t> lines;
  for (unsigned set : sets) {
    for (uint64_t line : new_lines(rng, set, 6)) {
      Request request = make_request(rng, kOpRead, line, 0);
      tb.send(to_mesh(request));
      lines.push_back(line);
    }
  }
  tb.wait_quiet(32);
  auto way_of = [&](uint64_t line) {
    unsigned set = set_of(line);
    for (unsigned way = 0; way < kWays; ++way) {
      TagView view = tag_at(tb, set, way);
      if (view.valid && view.line_addr == line) return way;
    }
    tb.fail("line " + hex64(line) + " not resident");
    return 0u;
  };

  // Skipped ways: an invalidated way, a disabled way and a reserved way
  unsigned stale_way = way_of(lines[5]);
  if (!run_command(tb, SFL_MAINT_INVAL_SETWAY, sets[0] | (stale_way << SFL_MAINT_ARG_WAY_SHIFT))) {
    return tb.finish();
  }
  plant_data(tb, sets[0], stale_way, 0x11, 2, 400);
  plant_data(tb, sets[1], 15, 0x22, 2, 401, false);
  backdoor::inject_tag_error(sets[1], 15, 2, 402);
  uint64_t held = new_lines(rng, sets[2], 1)[0];
  tb.hold_read(held);
  tb.send(to_mesh(make_request(rng, kOpRead, held, 0)));
  tb.step(64);
  unsigned reserved_way = 16;
  for (unsigned way = 0; way < kWays; ++way) {
    TagView view = tag_at(tb, sets[2], way);
    if (view.valid && view.line_addr == held) reserved_way = way;
  }
  if (reserved_way == 16) {
    tb.fail("held fetch installed no tag");
    return tb.finish();
  }
  plant_data(tb, sets[2], reserved_way, 0x44, 2, 403, false);

  // Correctable errors in idle resident lines, found within the bounds
  unsigned data_way = way_of(lines[8]);
  unsigned tag_way = way_of(lines[13]);
  plant_data(tb, sets[1], data_way, 0x09, 1, 410);
  plant_tag_ce(tb, sets[2], tag_way, 411);
  tb.write_reg(SFL_SCRUB_INTERVAL_OFFSET, kScrubInterval);
  uint64_t start = tb.cycle();
  wait_cycles_for(tb, [&] { return tag_at(tb, sets[2], tag_way).ecc == 0; }, tag_bound(), "tag CE repaired");
  uint64_t left = data_bound() - std::min(data_bound(), tb.cycle() - start);
  wait_cycles_for(tb, [&] { return data_at(tb, sets[1], data_way).ce_granules == 0; }, left,
                  "data CE repaired");

  // One whole pass over the skipped ways records nothing uncorrectable
  while (tb.cycle() - start < data_bound()) tb.step(256);
  check_reg(tb, "ERR_STATUS after a pass", SFL_ERR_STATUS_OFFSET,
            SFL_ERR_BIT(SFL_ERR_TAG_CE) | SFL_ERR_BIT(SFL_ERR_DATA_CE));
  check_reg(tb, "CE_TAG_COUNT after a pass", SFL_CE_TAG_COUNT_OFFSET, 1);
  check_reg(tb, "CE_DATA_COUNT after a pass", SFL_CE_DATA_COUNT_OFFSET, 2);
  expect_no_record(tb, "pass over skipped ways");
  tb.release_read(held);
  tb.wait_quiet(32);
  if (data_at(tb, sets[2], reserved_way).ue_granules != 0) tb.fail("fill left the planted error");

  // An uncorrectable granule is recorded and kept poisoned
  clear_errors(tb);
  unsigned ue_way = way_of(lines[20]);
  plant_data(tb, sets[3], ue_way, 0x80, 2, 420);
  wait_cycles_for(tb, [&] { return tb.read_reg(SFL_ERR_INFO_OFFSET) & SFL_ERR_INFO_VALID; }, data_bound(),
                  "data UE recorded");
  Expected record;
  record.type = SFL_ERR_DATA_UE;
  record.way = ue_way;
  record.set = sets[3];
  record.granules = 0x80;
  record.line_addr = lines[20];
  expect_record(tb, "scrubbed data UE", record);
  if (data_at(tb, sets[3], ue_way).ue_granules != 0x80) tb.fail("scrub did not keep the granule poisoned");

  // An uncorrectable tag word is recorded and the line dropped. The poisoned
  // line goes first, so that its granule cannot take the record.
  tb.write_reg(SFL_SCRUB_INTERVAL_OFFSET, 0);
  tb.write_reg(SFL_MAINT_ADDR_LO_OFFSET, uint32_t(lines[20]));
  tb.write_reg(SFL_MAINT_ADDR_HI_OFFSET, uint32_t(lines[20] >> 32));
  run_command(tb, SFL_MAINT_INVAL_ADDR, 0);
  clear_errors(tb);
  unsigned lost_way = way_of(lines[2]);
  std::array<uint32_t, kPartitions> occupancy{};
  for (unsigned p = 0; p < kPartitions; ++p) occupancy[p] = tb.read_reg(SFL_OCCUPANCY_OFFSET(p));
  backdoor::inject_tag_error(sets[0], lost_way, 2, 430);
  TagView raw = tag_at(tb, sets[0], lost_way);
  if (raw.ecc != 2) tb.fail("planted tag UE reads ecc " + std::to_string(raw.ecc));
  if (raw.valid && occupancy[raw.partition & 15] > 0) --occupancy[raw.partition & 15];
  tb.write_reg(SFL_SCRUB_INTERVAL_OFFSET, kScrubInterval);
  wait_cycles_for(tb, [&] { return tb.read_reg(SFL_ERR_INFO_OFFSET) & SFL_ERR_INFO_VALID; }, tag_bound(),
                  "tag UE recorded");
  tb.write_reg(SFL_SCRUB_INTERVAL_OFFSET, 0);
  tb.step(64);
  record = Expected{};
  record.type = SFL_ERR_TAG_UE;
  record.way = lost_way;
  record.set = sets[0];
  record.dirty_loss = raw.valid || raw.dirty;
  record.occ_suspect = raw.valid;
  expect_record(tb, "scrubbed tag UE", record);
  if (tag_at(tb, sets[0], lost_way).valid) tb.fail("scrubbed tag UE left the way valid");
  for (unsigned p = 0; p < kPartitions; ++p) {
    check_reg(tb, "OCCUPANCY[" + std::to_string(p) + "] after the scrubbed tag UE", SFL_OCCUPANCY_OFFSET(p),
              occupancy[p]);
  }
  return tb.finish();
}

// UNCORRECTABLE TAG IN VICTIM SEARCH
// The set is full, so ranking picks a valid way. That way gets the error and
// must be taken as the lowest invalid way, with no write-back of its line.
bool victim_search_case(const CaseArgs& args, uint8_t mode) {
  Exact bench(args);
  TopTb& tb = bench.tb;
  RefModel& model = bench.model;
  if (!bench.start(mode)) return tb.finish();
  Rng& rng = tb.rng();
  Policy policy = mode == kModeForceLearned ? Policy::kLearned : Policy::kSrrip;
  unsigned set = 1 + unsigned(rng.below(set_count() - 2));
  SeedPicker seeds(tb, 0);

  // A high reset value makes every learned read miss of a full set a bypass
  if (policy == Policy::kLearned) {
    tb.write_reg(SFL_PRED_RESET_VALUE_OFFSET, 127);
    model.set_predictor_reset_value(127);
    for (unsigned group = 0; group < 4; ++group) {
      MaintCommand flush;
      flush.op = MaintOp::kPredictorFlush;
      flush.group = group;
      bench.runner.maintain(flush);
    }
  }

  std::vector<uint64_t> lines = bench.fill(set, 10, 0, true);
  std::vector<uint64_t> more = bench.fill(set, 6, 1, true);
  lines.insert(lines.end(), more.begin(), more.end());
  std::vector<uint16_t> signatures = {0x001, 0x0f0, 0x3c3};
  for (unsigned i = 0; i < 24; ++i) {
    uint64_t line = lines[rng.below(lines.size())];
    bench.access(make_request(rng, kOpRead, line, uint8_t(model.line(set, unsigned(bench.way_of(line))).partition),
                              signatures[rng.below(signatures.size())]));
  }

  for (unsigned round = 0; round < 6 && tb.failures() < 8; ++round) {
    uint8_t partition = uint8_t(round & 1);
    bool read = round % 3 != 2;
    uint16_t signature = signatures[round % signatures.size()];
    uint8_t distance = model.predictor_lookup(model.predictor_index(partition, false, signature, false));
    VictimChoice ranked = model.choose_victim(set, partition, policy, false, distance);
    VictimChoice as_read = model.choose_victim(set, partition, policy, true, distance);
    if (ranked.way < 0 || ranked.invalid_class != 0) {
      tb.fail("set not full before round " + std::to_string(round));
      break;
    }
    unsigned way = unsigned(ranked.way);
    const LineState& state = model.line(set, way);
    uint64_t victim_line = model.line_addr_of(state.tag, set);
    bool was_dirty = state.dirty;
    plant_tag_ue(tb, seeds, set, way);
    if (was_dirty) tb.checker().line_dropped(victim_line);
    uint64_t line = new_lines(rng, set, 1)[0];
    bench.access(make_request(rng, read ? kOpRead : kOpWriteFull, line, partition, signature));
    const Outcome& out = bench.runner.last();
    std::string where = "round " + std::to_string(round);
    if (out.victim_way != int(way) || out.victim_valid || !out.memory_writes.empty()) {
      tb.fail(where + ": model did not take the damaged way as an invalid victim");
    }
    if (policy == Policy::kLearned && read && !as_read.bypass) {
      tb.fail(where + ": model would not have bypassed without the error, the round is void");
    }
    Expected record;
    record.type = SFL_ERR_TAG_UE;
    record.way = way;
    record.set = set;
    record.dirty_loss = true;
    record.occ_suspect = true;
    expect_record(tb, where, record);
    clear_errors(tb);
    bench.runner.compare_counters();
    occupancy_matches_tags(tb, where);
    lines.push_back(line);
    lines.erase(std::find(lines.begin(), lines.end(), victim_line));
  }

  // Traffic into the same set with two damaged ways, the ranked one among them
  std::vector<uint64_t> busy = lines;
  std::vector<uint64_t> extra = new_lines(rng, set, 12);
  busy.insert(busy.end(), extra.begin(), extra.end());
  VictimChoice ranked = model.choose_victim(set, 0, policy, false, 0);
  std::vector<unsigned> damaged = {unsigned(ranked.way), unsigned(ranked.way + 7) % kWays};
  for (unsigned way : damaged) {
    const LineState& state = model.line(set, way);
    plant_tag_ue(tb, seeds, set, way);
    if (state.valid && state.dirty) tb.checker().line_dropped(model.line_addr_of(state.tag, set));
  }
  auto shared = std::make_shared<std::vector<uint64_t>>(busy);
  for (uint8_t p = 0; p < 4; ++p) {
    Agent agent;
    agent.name = "same_set" + std::to_string(p);
    agent.rate = 0.7;
    agent.limit = 120;
    agent.generate = [shared, p](Rng& r, MeshRequest& request) {
      double roll = r.unit();
      request.opcode = roll < 0.5 ? kOpRead : roll < 0.75 ? kOpWriteFull : kOpWritePartial;
      request.line_addr = (*shared)[r.below(shared->size())];
      request.partition = uint8_t(p & 1);
      request.signature = uint16_t(r.below(4) * 0x0f1);
      request.wdata = random_line(r);
      request.byte_en = request.opcode == kOpWritePartial ? random_byte_en(r) : kAllBytes;
    };
    tb.add_agent(agent);
  }
  uint64_t start = tb.cycle();
  while (!tb.agents_done() && tb.cycle() - start < 300000) tb.step();
  tb.wait_quiet(32);
  for (unsigned way = 0; way < kWays; ++way) {
    if (tag_at(tb, set, way).ecc == 2) tb.fail("way " + std::to_string(way) + " still uncorrectable after traffic");
  }
  check_reg(tb, "ERR_STATUS after traffic", SFL_ERR_STATUS_OFFSET, SFL_ERR_BIT(SFL_ERR_TAG_UE));
  check_reg(tb, "ERR_INFO after traffic", SFL_ERR_INFO_OFFSET,
            SFL_ERR_INFO_VALID | SFL_ERR_INFO_OVERFLOW | (SFL_ERR_TAG_UE << SFL_ERR_INFO_TYPE_SHIFT),
            SFL_ERR_INFO_VALID | SFL_ERR_INFO_OVERFLOW | SFL_ERR_INFO_TYPE_MASK);
  occupancy_matches_tags(tb, "after traffic");

  // Every written line reaches memory as the data checker expects
  if (run_command(tb, SFL_MAINT_CLEAN_ALL, 0)) {
    tb.wait_quiet(32);
    tb.checker().check_memory([&](uint64_t line) { return tb.memory_line(line); });
  }
  return tb.finish();
}

bool ecc_victim_ue_srrip(const CaseArgs& args) { return victim_search_case(args, kModeForceSrrip); }
bool ecc_victim_ue_learned(const CaseArgs& args) { return victim_search_case(args, kModeForceLearned); }

// STUCK TAG BITS, THEN WAY DISABLE
bool dr9_stuck_tag_then_disable(const CaseArgs& args) {
  Exact bench(args);
  TopTb& tb = bench.tb;
  RefModel& model = bench.model;
  if (!bench.start(kModeForceSrrip)) return tb.finish();
  Rng& rng = tb.rng();
  unsigned set = unsigned(rng.below(set_count()));
  std::vector<uint64_t> lines = bench.fill(set, 10, 1, false);
  std::vector<uint64_t> dirty = bench.fill(set, 3, 2, true);
  lines.insert(lines.end(), dirty.begin(), dirty.end());
  unsigned stuck_way = 4;
  uint64_t stuck_line = lines[stuck_way];
  if (bench.way_of(stuck_line) != int(stuck_way)) tb.fail("fill order differs from the way order");
  if (!backdoor::stick_tag_bits(set, stuck_way, 2, 0x99)) {
    tb.fail("stick_tag_bits refused");
    return tb.finish();
  }
  TagView view = tag_at(tb, set, stuck_way);
  std::printf("stuck word reads ecc %u valid %d partition %u\n", view.ecc, view.valid, view.partition);
  if (view.ecc != 2) tb.fail("stuck bits do not read as an uncorrectable word");

  // Before the disable every access meets the stuck word again
  std::vector<uint64_t> touched = lines;
  std::vector<uint64_t> fresh = new_lines(rng, set, 4);
  touched.insert(touched.end(), fresh.begin(), fresh.end());
  for (unsigned i = 0; i < 12 && tb.failures() < 8; ++i) {
    double roll = rng.unit();
    bench.access(make_request(rng, roll < 0.7 ? kOpRead : kOpWritePartial, touched[rng.below(touched.size())],
                              uint8_t(1 + rng.below(2)), 0, random_byte_en(rng)));
    check_reg(tb, "ERR_STATUS with the stuck word", SFL_ERR_STATUS_OFFSET, SFL_ERR_BIT(SFL_ERR_TAG_UE));
    bench.runner.compare_counters();
  }
  Expected record;
  record.type = SFL_ERR_TAG_UE;
  record.way = stuck_way;
  record.set = set;
  record.dirty_loss = view.valid || view.dirty;
  record.occ_suspect = view.valid;
  record.overflow = true;
  expect_record(tb, "stuck word before the disable", record);

  // Disable the way, then nothing more from it
  MaintCommand disable;
  disable.op = MaintOp::kWayDisable;
  disable.way = stuck_way;
  sync_tag_errors(tb, model, set);
  drop_lost_line(tb, model, set);
  bench.runner.maintain(disable);
  check_reg(tb, "WAY_STATUS after the disable", SFL_WAY_STATUS_OFFSET, 1u << stuck_way);
  bench.runner.compare_counters();
  clear_errors(tb);
  expect_irq(tb, false, "errors cleared after the disable");
  std::array<uint32_t, kPartitions> before{};
  for (unsigned p = 0; p < kPartitions; ++p) before[p] = tb.read_reg(SFL_OCCUPANCY_OFFSET(p));

  for (unsigned i = 0; i < 40 && tb.failures() < 8; ++i) {
    double roll = rng.unit();
    uint8_t opcode = roll < 0.6 ? kOpRead : roll < 0.8 ? kOpWriteFull : kOpWritePartial;
    bench.access(make_request(rng, opcode, touched[rng.below(touched.size())], uint8_t(1 + rng.below(2)), 0,
                              random_byte_en(rng)));
    if (tb.irq()) tb.fail("slice_irq after the stuck way was disabled");
  }
  check_reg(tb, "ERR_STATUS after traffic on the disabled way's set", SFL_ERR_STATUS_OFFSET, 0);
  expect_no_record(tb, "after the disable");
  bench.runner.compare_counters();
  occupancy_matches_tags(tb, "after the disable");
  unsigned total_before = 0;
  unsigned total_after = 0;
  for (unsigned p = 0; p < kPartitions; ++p) {
    total_before += before[p];
    total_after += tb.read_reg(SFL_OCCUPANCY_OFFSET(p));
  }
  std::printf("occupancy of the set's partitions %u before and %u after the accesses\n", total_before,
              total_after);
  if (total_after == 0) tb.fail("occupancy drained to zero");

  // Repaired and enabled again. The word still holds its last flipped bits,
  // so the first access after the enable meets it once more.
  backdoor::clear_stuck_bits();
  TagView stale = tag_at(tb, set, stuck_way);
  MaintCommand enable;
  enable.op = MaintOp::kWayEnable;
  enable.way = stuck_way;
  bench.runner.maintain(enable);
  bench.access(make_request(rng, kOpRead, touched[0], 1));
  if (stale.ecc == 2) {
    record.dirty_loss = stale.valid || stale.dirty;
    record.occ_suspect = stale.valid;
    record.overflow = false;
    expect_record(tb, "stale word after the enable", record);
  }
  clear_errors(tb);
  for (unsigned i = 0; i < 10 && tb.failures() < 8; ++i) {
    bench.access(make_request(rng, kOpRead, touched[rng.below(touched.size())], 1));
  }
  check_reg(tb, "ERR_STATUS after the enable", SFL_ERR_STATUS_OFFSET, 0);
  bench.runner.compare_counters();
  occupancy_matches_tags(tb, "after the enable");
  return tb.finish();
}

// SEVERAL ERRORS IN ONE OPERATION
bool ecc_multi_error(const CaseArgs& args) {
  Exact bench(args);
  TopTb& tb = bench.tb;
  RefModel& model = bench.model;
  if (!bench.start(kModeForceSrrip)) return tb.finish();
  Rng& rng = tb.rng();
  unsigned set = unsigned(rng.below(set_count() - 2));
  SeedPicker seeds(tb, set_count() - 1);
  std::vector<uint64_t> lines = bench.fill(set, 8, 0, false);
  std::vector<uint64_t> dirty = bench.fill(set, 4, 1, true);

  // Tag: one uncorrectable and twelve correctable ways, none capped
  for (unsigned w : {1u, 2u, 4u, 5u, 6u, 7u, 8u, 9u, 10u, 12u, 13u, 15u}) plant_tag_ce(tb, set, w, 500 + w);
  plant_tag_ue(tb, seeds, set, 3);
  bench.access(make_request(rng, kOpRead, lines[0], 0));
  Expected record;
  record.type = SFL_ERR_TAG_UE;
  record.way = 3;
  record.set = set;
  record.dirty_loss = true;
  record.occ_suspect = true;
  record.multiple = true;
  expect_record(tb, "tag UE beside twelve CE", record);
  check_reg(tb, "CE_TAG_COUNT beside a tag UE", SFL_CE_TAG_COUNT_OFFSET, 12);
  check_reg(tb, "ERR_STATUS after a tag UE and CE", SFL_ERR_STATUS_OFFSET,
            SFL_ERR_BIT(SFL_ERR_TAG_CE) | SFL_ERR_BIT(SFL_ERR_TAG_UE));
  for (unsigned w = 0; w < kWays; ++w) {
    if (tag_at(tb, set, w).ecc != 0) tb.fail("way " + std::to_string(w) + " not rewritten beside the UE");
  }
  bench.runner.compare_counters();
  occupancy_matches_tags(tb, "tag UE beside CE");
  clear_errors(tb);

  // Data: two correctable granules and one uncorrectable in the line
  unsigned way = unsigned(bench.way_of(lines[2]));
  plant_data(tb, set, way, 0x03, 1, 520);
  plant_data(tb, set, way, 0x20, 2, 530);
  poison_line(tb, model, lines[2], 0x20);
  bench.access(make_request(rng, kOpRead, lines[2], 0));
  record = Expected{};
  record.type = SFL_ERR_DATA_UE;
  record.way = way;
  record.set = set;
  record.granules = 0x20;
  record.multiple = true;
  record.line_addr = lines[2];
  expect_record(tb, "data UE beside two CE", record);
  check_reg(tb, "CE_DATA_COUNT beside a data UE", SFL_CE_DATA_COUNT_OFFSET, 2);
  check_reg(tb, "ERR_STATUS after a data UE and CE", SFL_ERR_STATUS_OFFSET,
            SFL_ERR_BIT(SFL_ERR_DATA_CE) | SFL_ERR_BIT(SFL_ERR_DATA_UE));
  DataView view = data_at(tb, set, way);
  if (view.ce_granules != 0 || view.ue_granules != 0x20) {
    tb.fail("line after the read hit holds CE " + hex64(view.ce_granules) + " UE " + hex64(view.ue_granules));
  }
  clear_errors(tb);

  // A tag CE elsewhere in the set is not part of the line's count
  way = unsigned(bench.way_of(lines[5]));
  plant_tag_ce(tb, set, unsigned(bench.way_of(lines[6])), 540);
  plant_data(tb, set, way, 0x02, 2, 550);
  poison_line(tb, model, lines[5], 0x02);
  bench.access(make_request(rng, kOpRead, lines[5], 0));
  record.way = way;
  record.granules = 0x02;
  record.multiple = false;
  record.line_addr = lines[5];
  expect_record(tb, "data UE with a tag CE in the set", record);
  check_reg(tb, "CE_TAG_COUNT with a data UE", SFL_CE_TAG_COUNT_OFFSET, 1);
  check_reg(tb, "CE_DATA_COUNT with a tag CE", SFL_CE_DATA_COUNT_OFFSET, 0);
  clear_errors(tb);

  // Tag UE and data UE in one read hit: the tag error comes first
  way = unsigned(bench.way_of(lines[7]));
  unsigned damaged = unsigned(bench.way_of(dirty[2]));
  plant_tag_ue(tb, seeds, set, damaged);
  tb.checker().line_dropped(dirty[2]);
  plant_data(tb, set, way, 0x10, 2, 560);
  poison_line(tb, model, lines[7], 0x10);
  bench.access(make_request(rng, kOpRead, lines[7], 0));
  record = Expected{};
  record.type = SFL_ERR_TAG_UE;
  record.way = damaged;
  record.set = set;
  record.dirty_loss = true;
  record.occ_suspect = true;
  record.overflow = true;
  expect_record(tb, "tag UE and data UE in one hit", record);
  check_reg(tb, "ERR_STATUS after a tag UE and a data UE", SFL_ERR_STATUS_OFFSET,
            SFL_ERR_BIT(SFL_ERR_TAG_UE) | SFL_ERR_BIT(SFL_ERR_DATA_UE));
  bench.runner.compare_counters();
  occupancy_matches_tags(tb, "end");
  return tb.finish();
}

// CASE TABLE
const CaseEntry kCases[] = {
    {"ecc_tag_ce", 0x5f1c7e01, ecc_tag_ce},
    {"ecc_tag_ue", 0x5f1c7e02, ecc_tag_ue},
    {"ecc_data_ce", 0x5f1c7e03, ecc_data_ce},
    {"ecc_data_ue", 0x5f1c7e04, ecc_data_ue},
    {"ecc_data_ue_traffic", 0x5f1c7e0c, ecc_data_ue_traffic},
    {"ecc_predictor", 0x5f1c7e05, ecc_predictor},
    {"ecc_sampler", 0x5f1c7e06, ecc_sampler},
    {"ecc_scrub", 0x5f1c7e07, ecc_scrub},
    {"ecc_victim_ue_srrip", 0x5f1c7e08, ecc_victim_ue_srrip},
    {"ecc_victim_ue_learned", 0x5f1c7e09, ecc_victim_ue_learned},
    {"dr9_stuck_tag_then_disable", 0x5f1c7e0a, dr9_stuck_tag_then_disable},
    {"ecc_multi_error", 0x5f1c7e0b, ecc_multi_error},
};

const int kRegistered = register_cases(kCases, sizeof(kCases) / sizeof(kCases[0]));

}  // namespace
}  // namespace sfl
