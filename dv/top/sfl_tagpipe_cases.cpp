#include <array>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "sfl_backdoor.h"
#include "sfl_regs.h"
#include "sfl_top_case.h"
#include "sfl_top_tb.h"

namespace sfl {
namespace {

// HELPERS
std::string where(unsigned set, unsigned way) {
  return "set " + std::to_string(set) + " way " + std::to_string(way);
}

TagView tag_at(TopTb& tb, unsigned set, unsigned way) {
  TagView view;
  if (!backdoor::read_tag(set, way, &view)) tb.fail("read_tag refused " + where(set, way));
  return view;
}

bool check_reg(TopTb& tb, const std::string& name, uint32_t addr, uint32_t expected) {
  bool slverr = false;
  uint32_t value = tb.read_reg(addr, &slverr);
  if (slverr || value != expected) {
    tb.fail(name + " reads " + hex64(value) + (slverr ? " with PSLVERR" : "") + ", expected " +
            hex64(expected));
    return false;
  }
  return true;
}

void clear_errors(TopTb& tb) {
  tb.write_reg(SFL_ERR_INFO_OFFSET, SFL_ERR_INFO_VALID);
  tb.write_reg(SFL_ERR_STATUS_OFFSET, SFL_ERR_STATUS_MASK);
  tb.write_reg(SFL_CE_TAG_COUNT_OFFSET, 0);
}

// One request at a time, so that each fill takes the lowest invalid way
void read_alone(TopTb& tb, uint64_t line, uint8_t partition) {
  MeshRequest request;
  request.opcode = kOpRead;
  request.line_addr = line;
  request.partition = partition;
  tb.send(request);
  tb.wait_idle();
}

// Seeds whose two flipped bits leave the valid, dirty and partition fields
// alone. They are tried on the zero words of a set the case does not use,
// which assumes the flipped positions follow from the seed alone, and every
// use checks the fields again.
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

 private:
  TopTb& tb_;
  unsigned spare_set_;
  unsigned way_ = 0;
  uint64_t seed_ = 0x3c0;
};

bool plant_tag_ue(TopTb& tb, SeedPicker& seeds, unsigned set, unsigned way) {
  TagView before = tag_at(tb, set, way);
  uint64_t seed = 0;
  if (!seeds.next(&seed)) return false;
  if (!backdoor::inject_tag_error(set, way, 2, seed)) {
    tb.fail("inject_tag_error refused " + where(set, way));
    return false;
  }
  TagView after = tag_at(tb, set, way);
  if (after.ecc != 2 || after.valid != before.valid || after.dirty != before.dirty ||
      after.partition != before.partition) {
    tb.fail("tag error with seed " + hex64(seed) + " at " + where(set, way) +
            " changed valid, dirty or partition");
    return false;
  }
  return true;
}

bool expect_way(TopTb& tb, const std::string& step, unsigned set, unsigned way, bool valid,
                unsigned partition, uint64_t line) {
  TagView view = tag_at(tb, set, way);
  if (view.ecc != 0 || view.valid != valid || (valid && (view.partition != partition ||
                                                         view.line_addr != line))) {
    tb.fail(step + ": " + where(set, way) + " reads ecc " + std::to_string(view.ecc) + " valid " +
            std::to_string(view.valid) + " partition " + std::to_string(view.partition) + " line " +
            hex64(view.line_addr) + ", expected valid " + std::to_string(valid) + " partition " +
            std::to_string(partition) + " line " + hex64(line));
    return false;
  }
  return true;
}

bool expect_occupancy(TopTb& tb, const std::string& step, const std::array<uint32_t, 3>& counts) {
  bool good = true;
  for (unsigned p = 0; p < counts.size(); ++p) {
    good &= check_reg(tb, step + ": OCCUPANCY[" + std::to_string(p) + "]", SFL_OCCUPANCY_OFFSET(p),
                      counts[p]);
  }
  return good;
}

// CASES
// A miss of a partition whose mask leaves out the lowest uncorrectable way of
// a set takes a higher uncorrectable way as an invalid victim. The operation
// repairs the lowest way and installs over the higher one, and each of the two
// raw owners loses its line. A higher way whose raw valid bit is clear moves
// no counter.
bool tag_ue_masked_victim(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.set_final_clean(true);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  RefModel addresses(backdoor::set_bits());
  unsigned sets = backdoor::sets();
  SeedPicker seeds(tb, sets - 1);

  // Partition 1 allocates in the upper eight ways only
  tb.write_reg(SFL_WAY_MASK_OFFSET(1), 0xff00);
  tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  tb.step(16);
  if (tb.read_reg(SFL_STATUS_OFFSET) & SFL_STATUS_COMMIT_PENDING) tb.fail("commit still pending");

  std::set<uint64_t> tags;
  uint64_t tag_range = (1ull << (kLineAddrBits - backdoor::set_bits())) - 1;
  while (tags.size() < 40) tags.insert(1 + rng.below(tag_range));
  std::vector<uint64_t> tag_list(tags.begin(), tags.end());
  unsigned set_a = unsigned(rng.below(sets / 2));
  unsigned set_b = set_a + sets / 4;
  auto line = [&](unsigned set, unsigned index) { return addresses.line_addr_of(tag_list[index], set); };

  // SET A: ways 0 to 7 of partition 0, 8 to 15 of partition 2
  for (unsigned way = 0; way < kWays; ++way) read_alone(tb, line(set_a, way), way < 8 ? 0 : 2);
  for (unsigned way = 0; way < kWays; ++way) {
    expect_way(tb, "set A filled", set_a, way, true, way < 8 ? 0 : 2, line(set_a, way));
  }
  expect_occupancy(tb, "set A filled", {8, 0, 8});
  if (!tb.ok()) return tb.finish();

  clear_errors(tb);
  plant_tag_ue(tb, seeds, set_a, 2);
  plant_tag_ue(tb, seeds, set_a, 10);
  read_alone(tb, line(set_a, 16), 1);

  // way 2 repaired, way 10 refilled, one line lost by each raw owner
  expect_way(tb, "set A miss", set_a, 2, false, 0, 0);
  expect_way(tb, "set A miss", set_a, 10, true, 1, line(set_a, 16));
  expect_occupancy(tb, "set A miss", {7, 1, 7});
  uint32_t info = SFL_ERR_INFO_VALID | SFL_ERR_INFO_MULTIPLE |
                  (uint32_t(SFL_ERR_TAG_UE) << SFL_ERR_INFO_TYPE_SHIFT) |
                  (2u << SFL_ERR_INFO_WAY_SHIFT) | SFL_ERR_INFO_DIRTY_LOSS |
                  SFL_ERR_INFO_OCC_SUSPECT;
  check_reg(tb, "set A miss: ERR_INFO", SFL_ERR_INFO_OFFSET, info);
  check_reg(tb, "set A miss: ERR_SET", SFL_ERR_SET_OFFSET, set_a);
  tb.check_occupancy();

  // SET B: ways 0 to 11 of partition 0, way 12 invalid and uncorrectable
  for (unsigned way = 0; way < 12; ++way) read_alone(tb, line(set_b, way), 0);
  expect_occupancy(tb, "set B filled", {19, 1, 7});
  clear_errors(tb);
  plant_tag_ue(tb, seeds, set_b, 3);
  plant_tag_ue(tb, seeds, set_b, 12);
  read_alone(tb, line(set_b, 20), 1);
  expect_way(tb, "set B miss", set_b, 3, false, 0, 0);
  expect_way(tb, "set B miss", set_b, 12, true, 1, line(set_b, 20));
  expect_occupancy(tb, "set B miss", {18, 2, 7});
  info = SFL_ERR_INFO_VALID | SFL_ERR_INFO_MULTIPLE |
         (uint32_t(SFL_ERR_TAG_UE) << SFL_ERR_INFO_TYPE_SHIFT) | (3u << SFL_ERR_INFO_WAY_SHIFT) |
         SFL_ERR_INFO_DIRTY_LOSS | SFL_ERR_INFO_OCC_SUSPECT;
  check_reg(tb, "set B miss: ERR_INFO", SFL_ERR_INFO_OFFSET, info);
  check_reg(tb, "set B miss: ERR_SET", SFL_ERR_SET_OFFSET, set_b);
  tb.check_occupancy();
  return tb.finish();
}

const CaseEntry kCases[] = {
    {"tag_ue_masked_victim", 0x7a9e0001, tag_ue_masked_victim},
};

const int kRegistered = register_cases(kCases, sizeof(kCases) / sizeof(kCases[0]));

}  // namespace
}  // namespace sfl
