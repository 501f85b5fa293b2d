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
bool wait_init_done(TopTb& tb) {
  if (!tb.wait_init()) return false;
  for (unsigned i = 0; i < 8000; ++i) {
    if (tb.read_reg(SFL_STATUS_OFFSET) & SFL_STATUS_INIT_DONE) return true;
    tb.step(4);
  }
  tb.fail("STATUS.INIT_DONE not set");
  return false;
}

std::string where(unsigned set, unsigned way) {
  return "set " + std::to_string(set) + " way " + std::to_string(way);
}

// Every way of the set against the model, tag and data
bool compare_set(TopTb& tb, RefModel& model, unsigned set) {
  bool good = true;
  for (unsigned way = 0; way < kWays; ++way) {
    TagView tag;
    if (!backdoor::read_tag(set, way, &tag)) {
      tb.fail("read_tag refused " + where(set, way));
      return false;
    }
    const LineState& line = model.line(set, way);
    if (tag.ecc != 0) {
      tb.fail("tag of " + where(set, way) + " reads ecc " + std::to_string(tag.ecc));
      good = false;
    }
    if (tag.valid != line.valid) {
      tb.fail("tag of " + where(set, way) + " valid " + std::to_string(tag.valid) + ", model " +
              std::to_string(line.valid));
      good = false;
      continue;
    }
    if (!line.valid) continue;
    uint64_t line_addr = model.line_addr_of(line.tag, set);
    if (tag.line_addr != line_addr || tag.dirty != line.dirty || tag.partition != line.partition) {
      tb.fail("tag of " + where(set, way) + " holds line " + hex64(tag.line_addr) + " dirty " +
              std::to_string(tag.dirty) + " partition " + std::to_string(tag.partition) +
              ", model " + hex64(line_addr) + " " + std::to_string(line.dirty) + " " +
              std::to_string(line.partition));
      good = false;
    }
    DataView data;
    if (!backdoor::read_data(set, way, &data)) {
      tb.fail("read_data refused " + where(set, way));
      return false;
    }
    const LineData& expected = model.data(set, way);
    bool same = data.data.poison == expected.poison && data.ce_granules == 0 &&
                data.ue_granules == expected.poison;
    for (unsigned b = 0; b < kLineBytes && same; ++b) {
      if (!((expected.poison >> (b / 8)) & 1)) same = data.data.bytes[b] == expected.bytes[b];
    }
    if (!same) {
      tb.fail("data of " + where(set, way) + " ce " + hex64(data.ce_granules) + " ue " +
              hex64(data.ue_granules) + "\n  expected " + hex_line(expected) + "\n  observed " +
              hex_line(data.data));
      good = false;
    }
  }
  return good;
}

Request random_access(Rng& rng, const std::vector<uint64_t>& lines) {
  Request request;
  request.line_addr = lines[rng.below(lines.size())];
  request.partition = uint8_t(rng.below(4));
  request.signature = uint16_t(rng.below(8));
  double roll = rng.unit();
  if (roll < 0.4) {
    request.opcode = kOpRead;
  } else if (roll < 0.7) {
    request.opcode = kOpWriteFull;
  } else if (roll < 0.9) {
    request.opcode = kOpWritePartial;
    request.byte_en = random_byte_en(rng);
  } else {
    request.opcode = kOpStash;
  }
  if (request.opcode != kOpRead) request.wdata = random_line(rng, 0.1);
  return request;
}

int valid_way(const RefModel& model, unsigned set) {
  for (unsigned way = 0; way < kWays; ++way) {
    if (model.line(set, way).valid) return int(way);
  }
  return -1;
}

uint32_t read_count(TopTb& tb, uint32_t offset) { return tb.read_reg(offset) & SFL_CE_COUNT_MASK; }

// CASES
// Lines written through the mesh must read back through the backdoor as the
// model holds them, and an error injected through the backdoor must be the one
// the slice corrects.
bool backdoor_self_check(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  if (!wait_init_done(tb)) return tb.finish();

  // Geometry
  unsigned set_bits = backdoor::set_bits();
  uint32_t params = tb.read_reg(SFL_PARAMS_OFFSET);
  unsigned reg_set_bits = (params & SFL_PARAMS_SET_BITS_MASK) >> SFL_PARAMS_SET_BITS_SHIFT;
  if (backdoor::sets() == 0 || set_bits != reg_set_bits || backdoor::ways() != kWays) {
    tb.fail("backdoor sees " + std::to_string(backdoor::sets()) + " sets, PARAMS.SET_BITS is " +
            std::to_string(reg_set_bits));
    return tb.finish();
  }
  std::printf("backdoor: %u sets\n", backdoor::sets());
  TagView tag;
  DataView data;
  if (backdoor::read_tag(backdoor::sets(), 0, &tag) || backdoor::read_tag(0, kWays, &tag) ||
      backdoor::read_data(backdoor::sets(), 0, &data) || backdoor::inject_repl_error(0, 1)) {
    tb.fail("backdoor accepted a row or RAM that does not exist");
  }

  // Traffic into three sets, more lines than ways
  RefModel model(set_bits);
  ExactRunner runner(tb, model);
  Rng& rng = tb.rng();
  std::vector<unsigned> sets = {0, backdoor::sets() - 1, unsigned(1 + rng.below(backdoor::sets() - 2))};
  std::vector<uint64_t> lines;
  for (unsigned set : sets) {
    std::set<uint64_t> tags;
    while (tags.size() < 20) tags.insert(rng.below(1ull << (kLineAddrBits - set_bits)));
    for (uint64_t tag_value : tags) lines.push_back(model.line_addr_of(tag_value, set));
  }
  unsigned mismatches = 0;
  for (unsigned i = 0; i < 160 && mismatches < 3; ++i) {
    if (!runner.access(random_access(rng, lines))) ++mismatches;
  }
  if (mismatches != 0) {
    tb.fail("exact comparison failed");
    return tb.finish();
  }

  // Peek against the model, three untouched sets included
  std::vector<unsigned> checked = sets;
  for (unsigned i = 0; i < 3; ++i) checked.push_back(unsigned(rng.below(backdoor::sets())));
  for (unsigned set : checked) compare_set(tb, model, set);
  if (!tb.ok()) return tb.finish();

  // Correctable tag and data error in one line, then a read hit of it
  unsigned set_a = sets[0];
  int way_a = valid_way(model, set_a);
  unsigned set_b = sets[1];
  int way_b = valid_way(model, set_b);
  if (way_a < 0 || way_b < 0) {
    tb.fail("no valid line to inject into");
    return tb.finish();
  }
  uint64_t line_a = model.line_addr_of(model.line(set_a, unsigned(way_a)).tag, set_a);
  unsigned granule = 0;
  while (granule < kGranules - 1 && ((model.data(set_a, unsigned(way_a)).poison >> granule) & 1)) ++granule;
  uint32_t tag_count = read_count(tb, SFL_CE_TAG_COUNT_OFFSET);
  uint32_t data_count = read_count(tb, SFL_CE_DATA_COUNT_OFFSET);
  backdoor::inject_tag_error(set_a, unsigned(way_a), 1, rng.next());
  backdoor::inject_data_error(set_a, unsigned(way_a), granule, 1, rng.next());
  backdoor::read_tag(set_a, unsigned(way_a), &tag);
  backdoor::read_data(set_a, unsigned(way_a), &data);
  if (tag.ecc != 1 || tag.line_addr != line_a || !tag.valid) {
    tb.fail("injected tag CE reads ecc " + std::to_string(tag.ecc) + " line " + hex64(tag.line_addr));
  }
  if (data.ce_granules != (1u << granule) ||
      data.data.bytes != model.data(set_a, unsigned(way_a)).bytes) {
    tb.fail("injected data CE reads ce granules " + hex64(data.ce_granules));
  }

  Request read;
  read.line_addr = line_a;
  if (!runner.access(read) || !runner.last().hit) tb.fail("read of the line with CEs");
  uint32_t tag_delta = read_count(tb, SFL_CE_TAG_COUNT_OFFSET) - tag_count;
  uint32_t data_delta = read_count(tb, SFL_CE_DATA_COUNT_OFFSET) - data_count;
  uint32_t status = tb.read_reg(SFL_ERR_STATUS_OFFSET);
  if (tag_delta != 1 || data_delta != 1) {
    tb.fail("CE_TAG_COUNT rose by " + std::to_string(tag_delta) + " and CE_DATA_COUNT by " +
            std::to_string(data_delta) + ", expected 1 and 1");
  }
  if (!(status & SFL_ERR_BIT(SFL_ERR_TAG_CE)) || !(status & SFL_ERR_BIT(SFL_ERR_DATA_CE))) {
    tb.fail("ERR_STATUS " + hex64(status) + " lacks TAG_CE or DATA_CE");
  }
  compare_set(tb, model, set_a);

  // A stuck bit comes back after the repair, until it is cleared
  backdoor::stick_tag_bits(set_a, unsigned(way_a), 1, rng.next());
  backdoor::read_tag(set_a, unsigned(way_a), &tag);
  if (tag.ecc != 1) tb.fail("stuck tag bit reads ecc " + std::to_string(tag.ecc));
  tag_count = read_count(tb, SFL_CE_TAG_COUNT_OFFSET);
  if (!runner.access(read)) tb.fail("read of the line with a stuck tag bit");
  backdoor::read_tag(set_a, unsigned(way_a), &tag);
  if (tag.ecc != 1) tb.fail("stuck tag bit reads ecc " + std::to_string(tag.ecc) + " after the repair");
  backdoor::clear_stuck_bits();
  if (!runner.access(read)) tb.fail("read of the line after the stuck bit was cleared");
  tag_delta = read_count(tb, SFL_CE_TAG_COUNT_OFFSET) - tag_count;
  if (tag_delta != 2) tb.fail("CE_TAG_COUNT rose by " + std::to_string(tag_delta) + " over two reads, expected 2");
  compare_set(tb, model, set_a);

  // Uncorrectable tag word, peeked only
  backdoor::inject_tag_error(set_b, unsigned(way_b), 2, rng.next());
  backdoor::read_tag(set_b, unsigned(way_b), &tag);
  if (tag.ecc != 2) tb.fail("injected tag UE reads ecc " + std::to_string(tag.ecc));
  model.inject_tag_uncorrectable(set_b, unsigned(way_b));

  // Predictor and sampler targets exist
  if (!backdoor::inject_predictor_error(0, 5, 1, rng.next()) ||
      !backdoor::inject_predictor_error(1, 5, 1, rng.next()) ||
      !backdoor::inject_sampler_error(0, 0, 1, rng.next())) {
    tb.fail("predictor or sampler injection refused");
  }
  return tb.finish();
}

const CaseEntry kCases[] = {
    {"backdoor_self_check", 0x5f1c7101, backdoor_self_check},
};

const int kRegistered = register_cases(kCases, sizeof(kCases) / sizeof(kCases[0]));

}  // namespace
}  // namespace sfl
