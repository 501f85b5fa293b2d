#include <cstdio>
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

bool check_field(TopTb& tb, const std::string& name, uint32_t addr, uint32_t mask, uint32_t expected) {
  uint32_t value = tb.read_reg(addr) & mask;
  if (value == expected) return true;
  tb.fail(name + " reads " + hex64(value) + ", expected " + hex64(expected));
  return false;
}

MeshRequest mesh_write(Rng& rng, uint64_t line, bool partial) {
  MeshRequest request;
  request.opcode = partial ? kOpWritePartial : kOpWriteFull;
  request.line_addr = line;
  request.partition = uint8_t(rng.below(4));
  request.wdata = random_line(rng);
  request.byte_en = partial ? random_byte_en(rng) : kAllBytes;
  return request;
}

// A WAY_ENABLE of the way under flush-and-disable, written early, in the
// middle and during the final drain of the flush, under write traffic
bool way_enable_mid_flush(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.timing().latency_min = 60;
  tb.timing().latency_max = 300;
  if (!wait_init_done(tb)) return tb.finish();
  Rng& rng = tb.rng();
  const unsigned sets = backdoor::sets();
  const unsigned set_bits = backdoor::set_bits();

  // Six dirty lines in each of the first 512 sets
  auto lines = std::make_shared<std::vector<uint64_t>>();
  RefModel geometry(set_bits);
  for (unsigned set = 0; set < 512 && set < sets; ++set) {
    for (unsigned k = 0; k < 6; ++k) {
      lines->push_back(geometry.line_addr_of(rng.below(1ull << (kLineAddrBits - set_bits)), set));
    }
  }
  for (uint64_t line : *lines) tb.send(mesh_write(rng, line, false));
  if (!tb.wait_idle(400000)) return tb.finish();

  // The way with the most dirty lines, as the tag RAM holds them
  std::vector<std::vector<uint64_t>> dirty(kWays);
  for (unsigned set = 0; set < sets; ++set) {
    for (unsigned way = 0; way < kWays; ++way) {
      TagView tag;
      backdoor::read_tag(set, way, &tag);
      if (tag.valid && tag.dirty) dirty[way].push_back(tag.line_addr);
    }
  }
  unsigned way = 0;
  for (unsigned w = 1; w < kWays; ++w) {
    if (dirty[w].size() > dirty[way].size()) way = w;
  }
  std::printf("way %u holds %zu dirty lines\n", way, dirty[way].size());
  if (dirty[way].size() < 100) {
    tb.fail("too few dirty lines in way " + std::to_string(way));
    return tb.finish();
  }

  // Writes and reads keep coming during the flush
  Agent writer;
  writer.name = "writer";
  writer.rate = 0.3;
  writer.max_outstanding = 16;
  writer.generate = [lines](Rng& rng, MeshRequest& request) {
    uint64_t line = (*lines)[rng.below(lines->size())];
    if (rng.below(3) == 0) {
      request = MeshRequest();
      request.opcode = kOpRead;
      request.line_addr = line;
    } else {
      request = mesh_write(rng, line, rng.below(2) == 0);
    }
  };
  tb.add_agent(writer);

  tb.write_log.clear();
  tb.keep_logs = true;
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, 0x3f);
  tb.write_reg(SFL_MAINT_ARG_OFFSET, way << SFL_MAINT_ARG_WAY_SHIFT);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_WAY_DISABLE);
  uint64_t start = tb.cycle();

  // Enable writes while the flush runs: after the first write-backs, halfway
  // through the dirty lines, and once the walk is past its last set
  std::set<uint64_t> written;
  unsigned attempts = 0;
  unsigned drain_attempts = 0;
  bool done = false;
  while (tb.ok() && !done) {
    for (const AxiWrite& write : tb.write_log) written.insert(write.line_addr);
    tb.write_log.clear();
    size_t walked = 0;
    for (uint64_t line : dirty[way]) walked += written.count(line);
    bool early = attempts == 0 && walked >= 8;
    bool middle = attempts == 1 && walked >= dirty[way].size() / 2;
    bool late = attempts >= 2 && walked == dirty[way].size() && drain_attempts < 4;
    uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    if (status & SFL_MAINT_STATUS_CACHE_DONE) {
      done = true;
      break;
    }
    if (early || middle || late) {
      tb.write_reg(SFL_MAINT_ARG_OFFSET, way << SFL_MAINT_ARG_WAY_SHIFT);
      tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_WAY_ENABLE);
      status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
      if (!(status & SFL_MAINT_STATUS_CACHE_DONE)) {
        ++attempts;
        if (late) ++drain_attempts;
        std::string when = "WAY_ENABLE " + std::to_string(attempts) + " mid-flush (" +
                           std::to_string(walked) + " of " + std::to_string(dirty[way].size()) +
                           " dirty lines written back)";
        if (!(status & SFL_MAINT_STATUS_REFUSED)) tb.fail(when + " not refused");
        if (!(status & SFL_MAINT_STATUS_CACHE_BUSY)) tb.fail(when + ": CACHE_BUSY clear");
        check_field(tb, when + ", MAINT_CMD", SFL_MAINT_CMD_OFFSET, SFL_MAINT_CMD_OPCODE_MASK,
                    SFL_MAINT_WAY_DISABLE);
        check_field(tb, when + ", WAY_STATUS", SFL_WAY_STATUS_OFFSET, ~0u,
                    SFL_WAY_STATUS_DISABLING | (way << SFL_WAY_STATUS_DISABLING_WAY_SHIFT));
        tb.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_REFUSED);
      }
    }
    if (tb.cycle() - start > 400000) {
      tb.fail("WAY_DISABLE of way " + std::to_string(way) + " not done");
      break;
    }
    tb.step(4);
  }
  for (const AxiWrite& write : tb.write_log) written.insert(write.line_addr);
  tb.keep_logs = false;
  std::printf("flush done after %llu cycles, %u enables refused, %u during the drain\n",
              (unsigned long long)(tb.cycle() - start), attempts, drain_attempts);
  if (attempts < 3) tb.fail("fewer than three enables landed inside the flush");

  // Final state: disabled, empty, and every dirty line of the way written back
  check_field(tb, "WAY_STATUS after the flush", SFL_WAY_STATUS_OFFSET, ~0u, 1u << way);
  check_field(tb, "MAINT_STATUS after the flush", SFL_MAINT_STATUS_OFFSET,
              SFL_MAINT_STATUS_REFUSED | SFL_MAINT_STATUS_CACHE_BUSY | SFL_MAINT_STATUS_WB_ERROR,
              0);
  unsigned left = 0;
  for (unsigned set = 0; set < sets; ++set) {
    TagView tag;
    backdoor::read_tag(set, way, &tag);
    if (tag.valid) ++left;
  }
  if (left != 0) tb.fail(std::to_string(left) + " valid lines left in the disabled way");
  unsigned missing = 0;
  for (uint64_t line : dirty[way]) missing += written.count(line) == 0;
  if (missing != 0) tb.fail(std::to_string(missing) + " dirty lines of the way never written back");

  // The way comes back on a later enable, and memory holds every write
  tb.agent(0).limit = tb.agent(0).issued;
  tb.wait_idle();
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, 0x3f);
  tb.write_reg(SFL_MAINT_ARG_OFFSET, way << SFL_MAINT_ARG_WAY_SHIFT);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_WAY_ENABLE);
  tb.step(16);
  check_field(tb, "MAINT_STATUS after the enable", SFL_MAINT_STATUS_OFFSET,
              SFL_MAINT_STATUS_REFUSED | SFL_MAINT_STATUS_CACHE_DONE, SFL_MAINT_STATUS_CACHE_DONE);
  check_field(tb, "WAY_STATUS after the enable", SFL_WAY_STATUS_OFFSET, ~0u, 0);
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, 0x3f);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_CLEAN_ALL);
  for (unsigned i = 0; i < 50000; ++i) {
    if (tb.read_reg(SFL_MAINT_STATUS_OFFSET) & SFL_MAINT_STATUS_CACHE_DONE) break;
    tb.step(16);
  }
  tb.wait_idle();
  tb.checker().check_memory([&](uint64_t line) { return tb.memory_line(line); });
  return tb.finish();
}

void clear_errors(TopTb& tb) {
  tb.write_reg(SFL_ERR_STATUS_OFFSET, SFL_ERR_STATUS_MASK);
  tb.write_reg(SFL_ERR_INFO_OFFSET, SFL_ERR_INFO_VALID);
  tb.write_reg(SFL_CE_TAG_COUNT_OFFSET, 0);
  tb.write_reg(SFL_CE_DATA_COUNT_OFFSET, 0);
}

// Clean lines of one set fetched by read misses, with their ways
std::vector<std::pair<unsigned, uint64_t>> fill_set(TopTb& tb, unsigned set, unsigned count) {
  RefModel geometry(backdoor::set_bits());
  for (unsigned i = 0; i < count; ++i) {
    MeshRequest request;
    request.line_addr = geometry.line_addr_of(tb.rng().below(1ull << (kLineAddrBits - backdoor::set_bits())), set);
    tb.send(request);
  }
  tb.wait_idle();
  std::vector<std::pair<unsigned, uint64_t>> held;
  for (unsigned way = 0; way < kWays; ++way) {
    TagView tag;
    backdoor::read_tag(set, way, &tag);
    if (tag.valid) held.push_back({way, tag.line_addr});
  }
  return held;
}

bool read_alone(TopTb& tb, uint64_t line, MeshResponse* response) {
  tb.rsp_log.clear();
  tb.keep_logs = true;
  MeshRequest request;
  request.line_addr = line;
  tb.send(request);
  bool quiet = tb.wait_quiet(16);
  tb.keep_logs = false;
  if (!quiet || tb.rsp_log.size() != 1) {
    tb.fail("read of " + hex64(line) + " not answered once");
    return false;
  }
  if (response) *response = tb.rsp_log[0];
  return true;
}

// Correctable errors beside an uncorrectable one in the same operation are
// counted, and the record says more than one error was seen
bool ras_multiple_errors(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  if (!wait_init_done(tb)) return tb.finish();
  Rng& rng = tb.rng();

  // SRRIP everywhere, so no read miss bypasses
  tb.write_reg(SFL_POLICY_OFFSET, SFL_POLICY_RESET & ~SFL_POLICY_MODE_MASK | SFL_POLICY_MODE_SRRIP);
  tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  tb.step(16);
  unsigned set_a = unsigned(rng.below(backdoor::sets()));
  unsigned set_b = (set_a + 1) % backdoor::sets();
  auto held = fill_set(tb, set_a, 4);
  if (held.size() != 4) {
    tb.fail("set " + std::to_string(set_a) + " holds " + std::to_string(held.size()) + " lines, expected 4");
    return tb.finish();
  }
  unsigned ce_low = held[0].first;
  unsigned ue_way = held[1].first;
  unsigned ce_high = held[2].first;
  unsigned hit_way = held[3].first;
  uint64_t hit_line = held[3].second;

  // Tag: one uncorrectable way between two correctable ones
  clear_errors(tb);
  backdoor::inject_tag_error(set_a, ce_low, 1, rng.next());
  backdoor::inject_tag_error(set_a, ue_way, 2, rng.next());
  backdoor::inject_tag_error(set_a, ce_high, 1, rng.next());
  read_alone(tb, hit_line, nullptr);
  check_field(tb, "CE_TAG_COUNT after a tag UE with two CEs", SFL_CE_TAG_COUNT_OFFSET, ~0u, 2);
  check_field(tb, "ERR_STATUS after a tag UE with two CEs", SFL_ERR_STATUS_OFFSET, ~0u,
              SFL_ERR_BIT(SFL_ERR_TAG_CE) | SFL_ERR_BIT(SFL_ERR_TAG_UE));
  check_field(tb, "ERR_INFO after a tag UE with two CEs", SFL_ERR_INFO_OFFSET,
              SFL_ERR_INFO_VALID | SFL_ERR_INFO_OVERFLOW | SFL_ERR_INFO_MULTIPLE |
                  SFL_ERR_INFO_TYPE_MASK | SFL_ERR_INFO_WAY_MASK,
              SFL_ERR_INFO_VALID | SFL_ERR_INFO_MULTIPLE | (SFL_ERR_TAG_UE << SFL_ERR_INFO_TYPE_SHIFT) |
                  (ue_way << SFL_ERR_INFO_WAY_SHIFT));
  check_field(tb, "ERR_SET after a tag UE", SFL_ERR_SET_OFFSET, ~0u, set_a);
  for (unsigned way : {ce_low, ue_way, ce_high}) {
    TagView tag;
    backdoor::read_tag(set_a, way, &tag);
    if (tag.ecc != 0 || tag.valid != (way != ue_way)) {
      tb.fail("way " + std::to_string(way) + " after the repair reads ecc " + std::to_string(tag.ecc) +
              " valid " + std::to_string(tag.valid));
    }
  }

  // Tag: a lone uncorrectable way
  clear_errors(tb);
  backdoor::inject_tag_error(set_a, ce_low, 2, rng.next());
  read_alone(tb, hit_line, nullptr);
  check_field(tb, "CE_TAG_COUNT after a lone tag UE", SFL_CE_TAG_COUNT_OFFSET, ~0u, 0);
  check_field(tb, "ERR_INFO after a lone tag UE", SFL_ERR_INFO_OFFSET,
              SFL_ERR_INFO_VALID | SFL_ERR_INFO_MULTIPLE | SFL_ERR_INFO_TYPE_MASK | SFL_ERR_INFO_WAY_MASK,
              SFL_ERR_INFO_VALID | (SFL_ERR_TAG_UE << SFL_ERR_INFO_TYPE_SHIFT) |
                  (ce_low << SFL_ERR_INFO_WAY_SHIFT));

  // Data: one uncorrectable granule and two correctable ones in the hit line
  clear_errors(tb);
  backdoor::inject_data_error(set_a, hit_way, 1, 2, rng.next());
  backdoor::inject_data_error(set_a, hit_way, 4, 1, rng.next());
  backdoor::inject_data_error(set_a, hit_way, 6, 1, rng.next());
  tb.checker().line_unknown(hit_line);
  MeshResponse response;
  if (read_alone(tb, hit_line, &response)) {
    LineData memory = tb.memory_line(hit_line);
    bool same = response.data.poison == 0x02 && !response.error;
    for (unsigned b = 0; b < kLineBytes && same; ++b) {
      if (b / 8 != 1) same = response.data.bytes[b] == memory.bytes[b];
    }
    if (!same) tb.fail("read with a data UE returned " + hex_line(response.data));
  }
  check_field(tb, "CE_DATA_COUNT after a data UE with two CEs", SFL_CE_DATA_COUNT_OFFSET, ~0u, 2);
  check_field(tb, "ERR_STATUS after a data UE with two CEs", SFL_ERR_STATUS_OFFSET, ~0u,
              SFL_ERR_BIT(SFL_ERR_DATA_CE) | SFL_ERR_BIT(SFL_ERR_DATA_UE));
  check_field(tb, "ERR_INFO after a data UE with two CEs", SFL_ERR_INFO_OFFSET,
              SFL_ERR_INFO_VALID | SFL_ERR_INFO_OVERFLOW | SFL_ERR_INFO_MULTIPLE |
                  SFL_ERR_INFO_TYPE_MASK | SFL_ERR_INFO_WAY_MASK | SFL_ERR_INFO_GRANULES_MASK,
              SFL_ERR_INFO_VALID | SFL_ERR_INFO_MULTIPLE | (SFL_ERR_DATA_UE << SFL_ERR_INFO_TYPE_SHIFT) |
                  (hit_way << SFL_ERR_INFO_WAY_SHIFT) | (0x02u << SFL_ERR_INFO_GRANULES_SHIFT));
  check_field(tb, "ERR_ADDR_LO after a data UE", SFL_ERR_ADDR_LO_OFFSET, ~0u, uint32_t(hit_line));
  DataView data;
  backdoor::read_data(set_a, hit_way, &data);
  if (data.ce_granules != 0 || data.ue_granules != 0x02) {
    tb.fail("line after the data repair reads ce " + hex64(data.ce_granules) + " ue " +
            hex64(data.ue_granules) + ", expected 0 and 0x2");
  }

  // Data: a lone uncorrectable granule
  clear_errors(tb);
  backdoor::inject_data_error(set_a, hit_way, 5, 2, rng.next());
  read_alone(tb, hit_line, nullptr);
  check_field(tb, "CE_DATA_COUNT after a lone data UE", SFL_CE_DATA_COUNT_OFFSET, ~0u, 0);
  check_field(tb, "ERR_INFO after a lone data UE", SFL_ERR_INFO_OFFSET,
              SFL_ERR_INFO_VALID | SFL_ERR_INFO_MULTIPLE | SFL_ERR_INFO_TYPE_MASK | SFL_ERR_INFO_GRANULES_MASK,
              SFL_ERR_INFO_VALID | (SFL_ERR_DATA_UE << SFL_ERR_INFO_TYPE_SHIFT) |
                  (0x20u << SFL_ERR_INFO_GRANULES_SHIFT));

  // Every way of a full set correctable at once
  auto full = fill_set(tb, set_b, kWays);
  if (full.size() != kWays) {
    tb.fail("set " + std::to_string(set_b) + " holds " + std::to_string(full.size()) + " lines");
    return tb.finish();
  }
  clear_errors(tb);
  for (unsigned way = 0; way < kWays; ++way) backdoor::inject_tag_error(set_b, way, 1, rng.next());
  read_alone(tb, full[0].second, nullptr);
  check_field(tb, "CE_TAG_COUNT after sixteen tag CEs", SFL_CE_TAG_COUNT_OFFSET, ~0u, kWays);
  check_field(tb, "ERR_INFO after tag CEs only", SFL_ERR_INFO_OFFSET, ~0u, 0);
  return tb.finish();
}

const CaseEntry kCases[] = {
    {"backdoor_self_check", 0x5f1c7101, backdoor_self_check},
    {"way_enable_mid_flush", 0x5f1c7102, way_enable_mid_flush},
    {"ras_multiple_errors", 0x5f1c7103, ras_multiple_errors},
};

const int kRegistered = register_cases(kCases, sizeof(kCases) / sizeof(kCases[0]));

}  // namespace
}  // namespace sfl
