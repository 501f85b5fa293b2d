#include <cstdio>
#include <functional>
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

unsigned set_of(uint64_t line) {
  unsigned bits = set_bits();
  return unsigned((line ^ (line >> bits)) & ((1u << bits) - 1));
}

uint64_t line_in_set(unsigned set, uint64_t tag) {
  unsigned bits = set_bits();
  return (tag << bits) | ((set ^ tag) & ((1u << bits) - 1));
}

std::vector<uint64_t> new_lines(Rng& rng, unsigned set, unsigned count, std::set<uint64_t>& used) {
  std::vector<uint64_t> lines;
  while (lines.size() < count) {
    uint64_t tag = 1 + rng.below((1ull << (kLineAddrBits - set_bits())) - 1);
    uint64_t line = line_in_set(set, tag);
    if (used.insert(line).second) lines.push_back(line);
  }
  return lines;
}

Request make_request(Rng& rng, uint8_t opcode, uint64_t line, uint8_t partition, uint64_t byte_en = kAllBytes) {
  Request request;
  request.opcode = opcode;
  request.line_addr = line;
  request.partition = partition;
  request.signature = uint16_t(rng.below(0x1000));
  request.wdata = random_line(rng);
  request.byte_en = opcode == kOpWritePartial ? byte_en : kAllBytes;
  return request;
}

MeshRequest to_mesh(const Request& request) {
  MeshRequest mesh;
  mesh.opcode = request.opcode;
  mesh.line_addr = request.line_addr;
  mesh.partition = request.partition;
  mesh.signature = request.signature;
  mesh.wdata = request.wdata;
  mesh.byte_en = request.byte_en;
  return mesh;
}

bool same_data(const LineData& seen, const LineData& expected) {
  if (seen.poison != expected.poison) return false;
  for (unsigned b = 0; b < kLineBytes; ++b) {
    if (!((expected.poison >> (b / 8)) & 1) && seen.bytes[b] != expected.bytes[b]) return false;
  }
  return true;
}

// REGISTERS
bool check_reg(TopTb& tb, const std::string& name, uint32_t addr, uint32_t expected) {
  bool slverr = false;
  uint32_t value = tb.read_reg(addr, &slverr);
  if (slverr || value != expected) {
    tb.fail(name + " (" + hex64(addr) + ") reads " + hex64(value) + (slverr ? " with PSLVERR" : "") +
            ", expected " + hex64(expected));
    return false;
  }
  return true;
}

struct Record {
  uint32_t info = 0;
  uint64_t line_addr = 0;
  uint32_t set = 0;
  uint32_t id = 0;

  bool operator==(const Record& other) const {
    return info == other.info && line_addr == other.line_addr && set == other.set && id == other.id;
  }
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

std::string describe(const Record& record) {
  return "ERR_INFO " + hex64(record.info) + " line " + hex64(record.line_addr) + " ERR_SET " +
         hex64(record.set) + " ERR_ID " + hex64(record.id);
}

bool expect_record(TopTb& tb, const std::string& where, const Record& want) {
  Record seen = read_record(tb);
  if (!(seen == want)) {
    tb.fail(where + ": record " + describe(seen) + ", expected " + describe(want));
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

// ERR_STATUS, CE_DATA_COUNT and the record against the data errors the model
// says the operation met, then a clear for the next step
bool expect_data_errors(TopTb& tb, const std::string& where, const DataErrors& seen) {
  uint32_t status = (seen.corrected ? SFL_ERR_BIT(SFL_ERR_DATA_CE) : 0) |
                    (seen.way >= 0 ? SFL_ERR_BIT(SFL_ERR_DATA_UE) : 0);
  bool good = check_reg(tb, where + ": ERR_STATUS", SFL_ERR_STATUS_OFFSET, status);
  good = check_reg(tb, where + ": CE_DATA_COUNT", SFL_CE_DATA_COUNT_OFFSET, seen.corrected) && good;
  Record want;
  if (seen.way >= 0) {
    want.info = SFL_ERR_INFO_VALID | (SFL_ERR_DATA_UE << SFL_ERR_INFO_TYPE_SHIFT) |
                (uint32_t(seen.way) << SFL_ERR_INFO_WAY_SHIFT) |
                (uint32_t(seen.uncorrectable) << SFL_ERR_INFO_GRANULES_SHIFT) |
                (seen.multiple ? SFL_ERR_INFO_MULTIPLE : 0);
    want.line_addr = seen.line_addr;
    want.set = seen.set;
  }
  good = expect_record(tb, where, want) && good;
  clear_errors(tb);
  return good;
}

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

bool occupancy_matches_tags(TopTb& tb, const std::string& where) {
  std::vector<unsigned> tagged(kPartitions, 0);
  for (unsigned set = 0; set < set_count(); ++set) {
    for (unsigned way = 0; way < kWays; ++way) {
      TagView view = tag_at(tb, set, way);
      if (view.ecc != 2 && view.valid) ++tagged[view.partition & 15];
    }
  }
  bool good = true;
  for (unsigned p = 0; p < kPartitions; ++p) {
    good = check_reg(tb, where + ": OCCUPANCY[" + std::to_string(p) + "] against the tagged lines",
                     SFL_OCCUPANCY_OFFSET(p), tagged[p]) && good;
  }
  return good;
}

// Correctable and uncorrectable granules planted in the RAM and in the model
bool plant_data(TopTb& tb, RefModel& model, unsigned set, unsigned way, uint8_t correctable,
                uint8_t uncorrectable, uint64_t seed) {
  for (unsigned g = 0; g < kGranules; ++g) {
    unsigned bits = ((uncorrectable >> g) & 1) ? 2 : ((correctable >> g) & 1) ? 1 : 0;
    if (bits && !backdoor::inject_data_error(set, way, g, bits, seed + g)) {
      tb.fail("inject_data_error refused set " + std::to_string(set) + " way " + std::to_string(way));
      return false;
    }
  }
  DataView view = data_at(tb, set, way);
  if ((view.ce_granules & correctable) != correctable || (view.ue_granules & uncorrectable) != uncorrectable) {
    tb.fail("planted data errors at set " + std::to_string(set) + " way " + std::to_string(way) +
            " read back as CE " + hex64(view.ce_granules) + " UE " + hex64(view.ue_granules));
    return false;
  }
  model.inject_data_errors(set, way, correctable, uncorrectable);
  return true;
}

// WRITES AND INVALIDATES OVER DATA ERRORS
// A read hit, a partial write hit and the write-back of a dirty line read the
// whole line, so they count and record every granule in error, also one the
// partial write then writes whole. A full-line write or stash hit, a clean
// victim and an invalidate read nothing, so they count and record nothing. The
// model predicts the responses, AXI traffic, counters and records.
bool err_write_over_ecc(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  RefModel model(backdoor::set_bits());
  ExactRunner runner(tb, model);
  if (!tb.wait_init()) return tb.finish();
  if (backdoor::set_bits() != model.set_bits() || backdoor::ways() != kWays) {
    tb.fail("backdoor geometry differs from the model");
    return tb.finish();
  }
  model.shadow().policy_mode = kModeForceSrrip;
  runner.commit();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;
  unsigned checked = 0;
  uint64_t seed = 0x51e0;

  for (unsigned round = 0; round < 2 && tb.ok(); ++round) {
    unsigned set = unsigned(rng.below(set_count()));
    std::string where = "round " + std::to_string(round);
    std::vector<uint64_t> clean = new_lines(rng, set, 4, used);
    std::vector<uint64_t> dirty = new_lines(rng, set, 12, used);
    for (uint64_t line : clean) runner.access(make_request(rng, kOpRead, line, 0));
    for (uint64_t line : dirty) runner.access(make_request(rng, kOpWriteFull, line, 0));
    clear_errors(tb);

    // Read hit
    unsigned way = unsigned(model.find_way(clean[0]));
    plant_data(tb, model, set, way, 0x03, 0x10, seed += 16);
    tb.checker().poison_resident(clean[0], 0x10, true);
    runner.access(make_request(rng, kOpRead, clean[0], 0));
    expect_data_errors(tb, where + ", read hit", runner.last().data_errors);
    ++checked;

    // Full-line write and stash hits
    const uint8_t full_opcodes[] = {kOpWriteFull, kOpStash};
    for (unsigned k = 0; k < 2; ++k) {
      uint8_t opcode = full_opcodes[k];
      uint64_t line = dirty[k];
      std::string name = where + (opcode == kOpStash ? ", stash hit" : ", full-line write hit");
      way = unsigned(model.find_way(line));
      plant_data(tb, model, set, way, uint8_t(0x01 << k), uint8_t(0x80 >> k), seed += 16);
      Request request = make_request(rng, opcode, line, 0);
      request.wdata.poison = uint8_t(round ? 0x20 : 0);
      runner.access(request);
      expect_data_errors(tb, name, runner.last().data_errors);
      DataView view = data_at(tb, set, way);
      if (view.ce_granules != 0 || view.ue_granules != request.wdata.poison) {
        tb.fail(name + ": stored granules CE " + hex64(view.ce_granules) + " UE " + hex64(view.ue_granules) +
                " after a write of poison " + hex64(request.wdata.poison));
      }
      runner.access(make_request(rng, kOpRead, line, 0));
      expect_data_errors(tb, name + ", read back", runner.last().data_errors);
      ++checked;
    }

    // Partial write hit: granule 1 written whole, granule 2 in part, granule
    // 6 not at all
    uint64_t line = dirty[2];
    way = unsigned(model.find_way(line));
    plant_data(tb, model, set, way, 0x41, 0x06, seed += 16);
    tb.checker().poison_resident(line, 0x06, true);
    runner.access(make_request(rng, kOpWritePartial, line, 0, 0x00000000000fff00ull));
    expect_data_errors(tb, where + ", partial write hit", runner.last().data_errors);
    runner.access(make_request(rng, kOpRead, line, 0));
    expect_data_errors(tb, where + ", partial write read back", runner.last().data_errors);
    ++checked;

    // Invalidate by address and by set and way of dirty lines
    for (unsigned k = 0; k < 2; ++k) {
      line = dirty[3 + k];
      way = unsigned(model.find_way(line));
      plant_data(tb, model, set, way, 0x02, 0x40, seed += 16);
      MaintCommand command;
      command.op = k ? MaintOp::kInvalidateSetWay : MaintOp::kInvalidateAddr;
      command.line_addr = line;
      command.set = set;
      command.way = way;
      runner.maintain(command);
      expect_data_errors(tb, where + (k ? ", INVAL_SETWAY" : ", INVAL_ADDR"), DataErrors());
      ++checked;
    }
    for (uint64_t refill : new_lines(rng, set, 2, used)) runner.access(make_request(rng, kOpRead, refill, 0));
    clear_errors(tb);

    // Clean victim, then a dirty one
    for (unsigned k = 0; k < 2 && tb.ok(); ++k) {
      bool want_dirty = k == 1;
      if (want_dirty) {
        for (unsigned w = 0; w < kWays; ++w) {
          const LineState& state = model.line(set, w);
          if (state.valid && !state.dirty) {
            runner.access(make_request(rng, kOpWriteFull, model.line_addr_of(state.tag, set), state.partition));
          }
        }
        clear_errors(tb);
      }
      uint64_t incoming = new_lines(rng, set, 1, used)[0];
      VictimChoice choice = model.choose_victim(set, 0, Policy::kSrrip, true, 0);
      if (!want_dirty && choice.way >= 0 && model.line(set, unsigned(choice.way)).dirty) {
        MaintCommand clean;
        clean.op = MaintOp::kCleanSetWay;
        clean.set = set;
        clean.way = unsigned(choice.way);
        runner.maintain(clean);
        clear_errors(tb);
        choice = model.choose_victim(set, 0, Policy::kSrrip, true, 0);
      }
      if (choice.way < 0 || !model.line(set, unsigned(choice.way)).valid ||
          model.line(set, unsigned(choice.way)).dirty != want_dirty) {
        tb.fail(where + ": no " + (want_dirty ? "dirty" : "clean") + " victim in set " + std::to_string(set));
        break;
      }
      way = unsigned(choice.way);
      const LineState& victim = model.line(set, way);
      uint64_t victim_line = model.line_addr_of(victim.tag, set);
      plant_data(tb, model, set, way, 0x09, 0x30, seed += 16);
      if (want_dirty) tb.checker().poison_resident(victim_line, 0x30, true);
      runner.access(make_request(rng, kOpRead, incoming, 0));
      if (runner.last().victim_way != int(way)) tb.fail(where + ": model took another victim");
      expect_data_errors(tb, where + (want_dirty ? ", dirty victim" : ", clean victim"),
                         runner.last().data_errors);
      ++checked;
    }
  }
  runner.compare_counters();
  std::printf("%u steps checked against the model's data errors\n", checked);
  if (checked != 16) tb.fail("only " + std::to_string(checked) + " of 16 steps ran");
  return tb.finish();
}

// TAG ERRORS WHILE A FETCH IS OUTSTANDING
// The fill writes only the data, so an error in the tag word of the way a
// fetch has allocated is found by the first lookup of the set that reads it,
// before or after the fill. A correctable word is corrected and counted once.
// An uncorrectable one loses the line with the writes merged into the fetch,
// records TAG_UE with DIRTY_LOSS and OCC_SUSPECT, and the next request for the
// line fetches memory's contents.
bool err_tag_error_during_fetch(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  RefModel model(backdoor::set_bits());
  ExactRunner runner(tb, model);
  if (!tb.wait_init()) return tb.finish();
  model.shadow().policy_mode = kModeForceSrrip;
  runner.commit();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;
  unsigned spare_set = set_count() - 1;
  unsigned picker_way = 0;
  uint64_t picker_seed = 0x3c0;
  unsigned rounds_done = 0;

  // Rounds: correctable or not, found after the fill, or before it by a read
  // of another line of the set or by a read that joins the fetch
  enum Finder { kAfterFill, kNeighbour, kJoinedRead };
  struct Round {
    bool uncorrectable;
    Finder finder;
    uint8_t primary;
  };
  const Round rounds[] = {{false, kAfterFill, kOpWritePartial}, {false, kNeighbour, kOpRead},
                          {false, kJoinedRead, kOpRead},        {true, kAfterFill, kOpWritePartial},
                          {true, kAfterFill, kOpRead},          {true, kNeighbour, kOpWritePartial},
                          {true, kNeighbour, kOpRead},          {true, kJoinedRead, kOpWritePartial}};
  const char* finder_names[] = {" found after the fill", " found by a read of another line",
                                " found by a read joining the fetch"};
  for (const Round& round : rounds) {
    if (!tb.ok()) break;
    bool found_before_fill = round.finder != kAfterFill;
    std::string where = std::string(round.uncorrectable ? "tag UE" : "tag CE") + finder_names[round.finder] +
                        (round.primary == kOpRead ? ", read miss" : ", partial write miss");
    unsigned set = unsigned(rng.below(set_count() - 1));
    std::vector<uint64_t> lines = new_lines(rng, set, 2, used);
    uint64_t neighbour = lines[0];
    uint64_t line = lines[1];
    uint8_t partition = uint8_t(1 + rng.below(15));
    runner.access(make_request(rng, kOpRead, neighbour, 0));
    clear_errors(tb);

    // The miss and a write joined to it, with the fill held
    Request primary = make_request(rng, round.primary, line, partition, 0x00ff00ff00ff00ffull);
    Request joined = make_request(rng, kOpWritePartial, line, partition, 0xff000000ffff0000ull);
    Outcome miss = model.access(primary);
    model.access(joined);
    if (!miss.allocated) {
      tb.fail(where + ": model did not allocate the miss");
      break;
    }
    unsigned way = unsigned(miss.victim_way);
    LineData merged = model.current_line(line);
    tb.rsp_log.clear();
    tb.direct_log.clear();
    tb.keep_logs = true;
    tb.hold_read(line);
    tb.send(to_mesh(primary));
    tb.send(to_mesh(joined));
    uint64_t start = tb.cycle();
    while (tb.direct_pending() != 0 && tb.cycle() - start < 20000 && tb.ok()) tb.step();
    tb.step(200);
    if (!tb.read_pending(line)) tb.fail(where + ": no fetch of the line outstanding");
    TagView before = tag_at(tb, set, way);
    if (!before.valid || before.line_addr != line) {
      tb.fail(where + ": way " + std::to_string(way) + " does not hold the allocated tag");
      tb.release_read(line);
      break;
    }

    // A single-bit error, or two bits that keep valid, dirty and partition,
    // found on the invalid words of a spare set
    if (!round.uncorrectable) {
      backdoor::inject_tag_error(set, way, 1, rng.next());
    } else {
      bool planted = false;
      while (!planted && picker_way < kWays) {
        uint64_t seed = ++picker_seed;
        backdoor::inject_tag_error(spare_set, picker_way, 2, seed);
        TagView spare = tag_at(tb, spare_set, picker_way);
        if (spare.ecc != 2 || spare.valid || spare.dirty || spare.partition != 0) {
          ++picker_way;
          continue;
        }
        backdoor::inject_tag_error(set, way, 2, seed);
        TagView after = tag_at(tb, set, way);
        if (after.ecc == 2 && after.valid == before.valid && after.dirty == before.dirty &&
            after.partition == before.partition) {
          planted = true;
        } else {
          backdoor::inject_tag_error(set, way, 2, seed);
        }
        ++picker_way;
      }
      if (!planted) {
        tb.fail(where + ": no field-preserving seed left");
        tb.release_read(line);
        break;
      }
      model.inject_tag_uncorrectable(set, way, before.valid, uint8_t(before.partition));
    }
    TagView damaged = tag_at(tb, set, way);

    // Found before the fill by a read hit on the neighbour, or by a read of
    // the line that joins the fetch. A join changes no line, so the model
    // is not stepped for it and handles the damaged way at its next access.
    LineData third_expected = merged;
    if (round.finder == kNeighbour) {
      third_expected = model.access(make_request(rng, kOpRead, neighbour, 0)).rsp;
    }
    if (found_before_fill) {
      tb.send(to_mesh(make_request(rng, kOpRead, round.finder == kNeighbour ? neighbour : line, 0)));
      start = tb.cycle();
      while (tb.direct_pending() != 0 && tb.cycle() - start < 20000 && tb.ok()) tb.step();
      tb.step(100);
      if (tag_at(tb, set, way).ecc != 0) tb.fail(where + ": damaged word left after the lookup before the fill");
    }
    tb.release_read(line);
    tb.wait_idle();
    tb.keep_logs = false;
    if (found_before_fill) {
      bool third = false;
      for (const MeshResponse& response : tb.rsp_log) {
        if (tb.direct_log.size() != 3 || response.txn_id != tb.direct_log[2]) continue;
        third = true;
        if (response.opcode != 0 || response.error || !same_data(response.data, third_expected)) {
          tb.fail(where + ": read sent before the fill answered with opcode " + std::to_string(response.opcode) +
                  " status " + std::to_string(response.error) + "\n  observed " + hex_line(response.data) +
                  "\n  expected " + hex_line(third_expected));
        }
      }
      if (!third) tb.fail(where + ": read sent before the fill not answered");
    }

    // The primary and the joined write answered, the read from the fill
    unsigned answered = 0;
    for (const MeshResponse& response : tb.rsp_log) {
      for (size_t i = 0; i < 2 && i < tb.direct_log.size(); ++i) {
        if (response.txn_id != tb.direct_log[i]) continue;
        ++answered;
        bool read = i == 0 && round.primary == kOpRead;
        if (response.opcode != (read ? 0 : 1) || response.error ||
            (read && !same_data(response.data, miss.rsp))) {
          tb.fail(where + ": request " + std::to_string(i) + " answered with opcode " +
                  std::to_string(response.opcode) + " status " + std::to_string(response.error) +
                  "\n  observed " + hex_line(response.data) + "\n  expected " + hex_line(miss.rsp));
        }
      }
    }
    if (answered != 2) tb.fail(where + ": " + std::to_string(answered) + " responses to the miss and the joined write");

    uint32_t status = tb.read_reg(SFL_ERR_STATUS_OFFSET);
    uint32_t count = tb.read_reg(SFL_CE_TAG_COUNT_OFFSET);
    Record record = read_record(tb);
    if (!round.uncorrectable) {
      // Corrected by the lookup before the fill or by the read below
      if (found_before_fill) {
        if (status != SFL_ERR_BIT(SFL_ERR_TAG_CE) || count != 1) {
          tb.fail(where + ": ERR_STATUS " + hex64(status) + " CE_TAG_COUNT " + std::to_string(count) +
                  " after the lookup before the fill, expected TAG_CE and 1");
        }
      } else if (status != 0 || count != 0) {
        tb.fail(where + ": ERR_STATUS " + hex64(status) + " CE_TAG_COUNT " + std::to_string(count) +
                " before any lookup of the set, expected nothing");
      }
      clear_errors(tb);
      runner.access(make_request(rng, kOpRead, line, partition));
      if (!runner.last().hit) tb.fail(where + ": model misses on the line");
      check_reg(tb, where + ": ERR_STATUS after the read", SFL_ERR_STATUS_OFFSET,
                found_before_fill ? 0 : SFL_ERR_BIT(SFL_ERR_TAG_CE));
      check_reg(tb, where + ": CE_TAG_COUNT after the read", SFL_CE_TAG_COUNT_OFFSET,
                found_before_fill ? 0 : 1);
      expect_record(tb, where + ", no record", Record());
      if (tag_at(tb, set, way).ecc != 0) tb.fail(where + ": corrected word not rewritten");
    } else {
      Record tag_ue;
      tag_ue.info = SFL_ERR_INFO_VALID | (SFL_ERR_TAG_UE << SFL_ERR_INFO_TYPE_SHIFT) |
                    (way << SFL_ERR_INFO_WAY_SHIFT) | SFL_ERR_INFO_DIRTY_LOSS | SFL_ERR_INFO_OCC_SUSPECT;
      tag_ue.set = set;
      if (found_before_fill) {
        if (status != SFL_ERR_BIT(SFL_ERR_TAG_UE)) {
          tb.fail(where + ": ERR_STATUS " + hex64(status) + " after the lookup before the fill, expected TAG_UE");
        }
        if (!(record == tag_ue)) {
          tb.fail(where + ": record " + describe(record) + " after the lookup before the fill, expected " +
                  describe(tag_ue));
        }
      } else if (status != 0 || !(record == Record())) {
        tb.fail(where + ": ERR_STATUS " + hex64(status) + " and " + describe(record) +
                " before any lookup of the set, expected nothing");
      }
      clear_errors(tb);

      // The line and its merged writes are gone, and the read fetches memory
      tb.line_dropped(line);
      uint64_t reads = tb.ar_count();
      runner.access(make_request(rng, kOpRead, line, partition));
      if (runner.last().hit) tb.fail(where + ": model hits on the lost line");
      if (tb.ar_count() != reads + 1) tb.fail(where + ": the read of the lost line was not fetched");
      if (same_data(runner.last().rsp, merged)) tb.fail(where + ": memory already held the merged line");
      check_reg(tb, where + ": ERR_STATUS after the read", SFL_ERR_STATUS_OFFSET,
                found_before_fill ? 0 : SFL_ERR_BIT(SFL_ERR_TAG_UE));
      expect_record(tb, where + ", after the read", found_before_fill ? Record() : tag_ue);
      if (tag_at(tb, set, way).ecc != 0) tb.fail(where + ": damaged word left in place");
    }
    clear_errors(tb);
    occupancy_matches_tags(tb, where);
    runner.compare_counters();
    std::printf("%s: way %u, damaged word ecc %u\n", where.c_str(), way, damaged.ecc);
    ++rounds_done;
  }
  if (rounds_done != sizeof(rounds) / sizeof(rounds[0])) {
    tb.fail("only " + std::to_string(rounds_done) + " rounds ran");
  }
  return tb.finish();
}

// WB_ERROR AND CACHE_DONE
// An error B on the last write a clean waits for reaches WB_ERROR no later
// than CACHE_DONE. MAINT_STATUS is read back to back while the B is released
// at a different offset in each round, so that some read falls in every cycle
// around the completion. No read may show CACHE_DONE without WB_ERROR, or
// busy and done together, and a command written just after the done is seen
// is accepted.
bool wb_error_at_done(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;
  const uint32_t codes[] = {SFL_MAINT_CLEAN_ADDR, SFL_MAINT_CLEAN_SETWAY, SFL_MAINT_CLEAN_INVAL_ADDR,
                            SFL_MAINT_CLEAN_INVAL_SETWAY, SFL_MAINT_WAY_DISABLE};
  unsigned rounds_done = 0;
  unsigned reads_checked = 0;

  for (unsigned round = 0; round < 15 && tb.ok(); ++round) {
    uint32_t code = codes[round % 5];
    unsigned offset = round / 5;
    std::string where = "command " + hex64(code) + " round " + std::to_string(round);
    unsigned set = unsigned(rng.below(set_count()));
    uint64_t line = new_lines(rng, set, 1, used)[0];
    MeshRequest write = to_mesh(make_request(rng, kOpWriteFull, line, 0));
    tb.send(write);
    tb.wait_idle();
    int way = -1;
    for (unsigned w = 0; w < kWays && way < 0; ++w) {
      TagView view = tag_at(tb, set, w);
      if (view.valid && view.dirty && view.line_addr == line) way = int(w);
    }
    if (way < 0) {
      tb.fail(where + ": written line not found dirty");
      break;
    }

    // Any other dirty line of the way goes first, so that the held B is the
    // last write the disable waits for
    if (code == SFL_MAINT_WAY_DISABLE) {
      tb.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_CACHE_DONE);
      tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_CLEAN_ALL);
      while (!(tb.read_reg(SFL_MAINT_STATUS_OFFSET) & SFL_MAINT_STATUS_CACHE_DONE) && tb.ok()) tb.step(64);
      tb.send(write);
      tb.wait_idle();
      if (!tag_at(tb, set, unsigned(way)).dirty) {
        tb.fail(where + ": line not dirty again before the disable");
        break;
      }
    }
    clear_errors(tb);
    size_t errors_from = tb.axi_errors().size();
    unsigned resp = 1 + unsigned(rng.below(3));
    tb.force_write_error(line, resp);
    tb.hold_write(line);
    tb.write_reg(SFL_MAINT_ADDR_LO_OFFSET, uint32_t(line));
    tb.write_reg(SFL_MAINT_ADDR_HI_OFFSET, uint32_t(line >> 32));
    tb.write_reg(SFL_MAINT_ARG_OFFSET, (set & SFL_MAINT_ARG_SET_MASK) | (unsigned(way) << SFL_MAINT_ARG_WAY_SHIFT));
    tb.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_CACHE_DONE | SFL_MAINT_STATUS_REFUSED |
                                              SFL_MAINT_STATUS_WB_ERROR);
    tb.write_reg(SFL_MAINT_CMD_OFFSET, code);
    uint64_t written = tb.apb_access_cycle();

    // The B is released past its memory latency, so that the offset sets its
    // cycle against the reads, and for a disable once its walk has had time
    // to end, so that the B comes last
    uint64_t hold = code == SFL_MAINT_WAY_DISABLE ? 12000 : 300;
    bool released = false;
    uint64_t done_cycle = 0;
    uint32_t done_status = 0;
    bool good = true;
    while (tb.ok()) {
      if (!released && tb.write_pending(line) && tb.cycle() >= written + hold) {
        tb.release_write_at(line, tb.cycle() + offset);
        released = true;
      }
      uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
      ++reads_checked;
      bool busy = status & SFL_MAINT_STATUS_CACHE_BUSY;
      bool done = status & SFL_MAINT_STATUS_CACHE_DONE;
      if (status & SFL_MAINT_STATUS_REFUSED) {
        tb.fail(where + ": command refused with the cache class idle");
        good = false;
        break;
      }
      if (busy == done) {
        tb.fail(where + ": MAINT_STATUS " + hex64(status) + " in cycle " + std::to_string(tb.apb_access_cycle()) +
                ", expected exactly one of CACHE_BUSY and CACHE_DONE");
        good = false;
        break;
      }
      if (done) {
        done_cycle = tb.apb_access_cycle();
        done_status = status;
        break;
      }
      if (tb.cycle() - written > 200000) {
        tb.fail(where + ": not done after 200000 cycles");
        good = false;
        break;
      }
    }
    if (!good) break;
    if (!(done_status & SFL_MAINT_STATUS_WB_ERROR)) {
      tb.fail(where + ": MAINT_STATUS " + hex64(done_status) + " in cycle " + std::to_string(done_cycle) +
              " shows CACHE_DONE without WB_ERROR");
    }
    uint64_t b_cycle = 0;
    for (size_t i = errors_from; i < tb.axi_errors().size(); ++i) {
      const TopTb::AxiError& error = tb.axi_errors()[i];
      if (error.write && error.line_addr == line) b_cycle = error.cycle;
    }
    if (!b_cycle) tb.fail(where + ": no error B for the line");

    // The next command of the class, just after the done was seen
    tb.write_reg(SFL_MAINT_ADDR_LO_OFFSET, uint32_t(line));
    tb.write_reg(SFL_MAINT_ADDR_HI_OFFSET, uint32_t(line >> 32));
    uint32_t next = code == SFL_MAINT_WAY_DISABLE ? SFL_MAINT_WAY_ENABLE : SFL_MAINT_INVAL_ADDR;
    tb.write_reg(SFL_MAINT_CMD_OFFSET, next);
    uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    if (status & SFL_MAINT_STATUS_REFUSED) {
      tb.fail(where + ": command " + hex64(next) + " written after CACHE_DONE was seen is refused");
    }
    while (!(status & SFL_MAINT_STATUS_CACHE_DONE) && tb.ok() && tb.cycle() - written < 400000) {
      tb.step(8);
      status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    }
    check_reg(tb, where + ": WAY_STATUS at the end", SFL_WAY_STATUS_OFFSET, 0);
    tb.wait_idle();
    tb.line_relearned(line);
    clear_errors(tb);
    std::printf("%s: error B in cycle %llu, CACHE_DONE first read in cycle %llu with WB_ERROR %s\n",
                where.c_str(), (unsigned long long)b_cycle, (unsigned long long)done_cycle,
                (done_status & SFL_MAINT_STATUS_WB_ERROR) ? "set" : "clear");
    ++rounds_done;
  }
  std::printf("%u rounds, %u MAINT_STATUS reads checked\n", rounds_done, reads_checked);
  if (rounds_done != 15) tb.fail("only " + std::to_string(rounds_done) + " of 15 rounds ran");
  return tb.finish();
}

// INVALIDATE AND A READ OF THE SAME LINE
// A read accepted before an invalidate is done returns the line as the cache
// held it or memory's contents, each whole. Once CACHE_DONE is set a read
// returns memory's contents.
bool inval_meets_read(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;
  unsigned cached = 0;
  unsigned from_memory = 0;

  for (unsigned round = 0; round < 24 && tb.ok(); ++round) {
    bool by_setway = round & 1;
    int offset = int(round / 2) - 4;
    std::string where = std::string(by_setway ? "INVAL_SETWAY" : "INVAL_ADDR") + " with the read at offset " +
                        std::to_string(offset);
    unsigned set = unsigned(rng.below(set_count()));
    uint64_t line = new_lines(rng, set, 1, used)[0];
    MeshRequest write = to_mesh(make_request(rng, kOpWriteFull, line, 0));
    tb.send(write);
    tb.wait_idle();
    LineData held = write.wdata;
    LineData memory = tb.memory_line(line);
    int way = -1;
    for (unsigned w = 0; w < kWays && way < 0; ++w) {
      TagView view = tag_at(tb, set, w);
      if (view.valid && view.dirty && view.line_addr == line) way = int(w);
    }
    if (way < 0) {
      tb.fail(where + ": written line not found dirty");
      break;
    }
    tb.write_reg(SFL_MAINT_ADDR_LO_OFFSET, uint32_t(line));
    tb.write_reg(SFL_MAINT_ADDR_HI_OFFSET, uint32_t(line >> 32));
    tb.write_reg(SFL_MAINT_ARG_OFFSET, (set & SFL_MAINT_ARG_SET_MASK) | (unsigned(way) << SFL_MAINT_ARG_WAY_SHIFT));
    tb.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_CACHE_DONE | SFL_MAINT_STATUS_REFUSED);

    // The read and the command write, offset by a few cycles either way
    tb.checker().line_unknown(line);
    tb.rsp_log.clear();
    tb.keep_logs = true;
    MeshRequest read = to_mesh(make_request(rng, kOpRead, line, 0));
    bool command_done = false;
    auto post_command = [&] {
      tb.apb_post(true, SFL_MAINT_CMD_OFFSET, by_setway ? SFL_MAINT_INVAL_SETWAY : SFL_MAINT_INVAL_ADDR, 0xf,
                  [&](uint32_t, bool) { command_done = true; });
    };
    if (offset < 0) {
      tb.send(read);
      tb.step(unsigned(-offset));
      post_command();
    } else {
      post_command();
      tb.step(unsigned(offset));
      tb.send(read);
    }
    uint64_t start = tb.cycle();
    while ((!command_done || tb.rsp_log.empty()) && tb.cycle() - start < 20000 && tb.ok()) tb.step();
    uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    while (!(status & SFL_MAINT_STATUS_CACHE_DONE) && tb.ok() && tb.cycle() - start < 40000) {
      status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    }
    if (status & SFL_MAINT_STATUS_REFUSED) tb.fail(where + ": invalidate refused");
    tb.wait_idle();
    tb.keep_logs = false;
    if (tb.rsp_log.size() != 1) {
      tb.fail(where + ": " + std::to_string(tb.rsp_log.size()) + " responses to the read");
      break;
    }
    const MeshResponse& response = tb.rsp_log[0];
    bool old_line = same_data(response.data, held);
    bool new_line = same_data(response.data, memory);
    if (response.error || (!old_line && !new_line)) {
      tb.fail(where + ": read answered with status " + std::to_string(response.error) + "\n  observed " +
              hex_line(response.data) + "\n  cached   " + hex_line(held) + "\n  memory   " + hex_line(memory));
    }
    cached += old_line ? 1 : 0;
    from_memory += new_line ? 1 : 0;
    if (tag_at(tb, set, unsigned(way)).valid && tag_at(tb, set, unsigned(way)).line_addr == line &&
        tag_at(tb, set, unsigned(way)).dirty) {
      tb.fail(where + ": line still dirty after the invalidate");
    }

    // After the done, memory's contents
    tb.line_relearned(line);
    tb.rsp_log.clear();
    tb.keep_logs = true;
    tb.send(to_mesh(make_request(rng, kOpRead, line, 0)));
    tb.wait_idle();
    tb.keep_logs = false;
    if (tb.rsp_log.size() != 1 || tb.rsp_log[0].error || !same_data(tb.rsp_log[0].data, memory)) {
      tb.fail(where + ": read after CACHE_DONE not answered with memory's contents");
    }
  }
  std::printf("reads before the done: %u with the cached line, %u with memory's contents\n", cached, from_memory);
  return tb.finish();
}

// A W1C WRITE MEETING THE EVENT THAT SETS THE BIT
// An error B reaches MAINT_STATUS.WB_ERROR two cycles after its handshake.
// A write of 1 to the bit in that cycle must leave it set, one in an earlier
// cycle clears nothing, and one in a later cycle clears it. Write-throughs
// (a partition with a maximum of 0) get error B responses at set cycles
// around the write while a whole-slice clean runs.
bool wb_error_clear_meets_set(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;
  const uint8_t through = 9;
  tb.write_reg(SFL_QUOTA_OFFSET(through), 0);
  tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  tb.step(8);
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_CACHE_DONE | SFL_MAINT_STATUS_REFUSED |
                                            SFL_MAINT_STATUS_WB_ERROR);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_CLEAN_ALL);
  std::set<int> deltas;
  unsigned rounds_done = 0;

  for (unsigned round = 0; round < 18 && tb.ok(); ++round) {
    std::string where = "round " + std::to_string(round);
    uint64_t line = new_lines(rng, unsigned(rng.below(set_count())), 1, used)[0];
    tb.force_write_error(line, 1 + unsigned(rng.below(3)));
    tb.hold_write(line);
    tb.send(to_mesh(make_request(rng, kOpWriteFull, line, through)));
    uint64_t start = tb.cycle();
    while (!tb.write_pending(line) && tb.cycle() - start < 20000 && tb.ok()) tb.step();
    tb.step(140);
    tb.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_WB_ERROR);
    uint32_t before = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    if ((before & SFL_MAINT_STATUS_WB_ERROR) || !(before & SFL_MAINT_STATUS_CACHE_BUSY)) {
      tb.fail(where + ": MAINT_STATUS " + hex64(before) + " before the error B, expected the clean busy alone");
      break;
    }

    // The B in cycle release, the write's access phase a few cycles around it
    size_t errors_from = tb.axi_errors().size();
    uint64_t release = tb.cycle() + 10;
    tb.release_write_at(line, release);
    tb.step(unsigned(8 + round % 6));
    bool written = false;
    tb.apb_post(true, SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_WB_ERROR, 0x1,
                [&](uint32_t, bool) { written = true; });
    while (!written && tb.ok()) tb.step();
    uint64_t access = tb.apb_access_cycle();
    tb.step(4);
    uint32_t after = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    uint64_t b_cycle = 0;
    for (size_t i = errors_from; i < tb.axi_errors().size(); ++i) {
      if (tb.axi_errors()[i].write && tb.axi_errors()[i].line_addr == line) b_cycle = tb.axi_errors()[i].cycle;
    }
    if (!b_cycle) {
      tb.fail(where + ": no error B for the write-through");
      break;
    }
    if (!(after & SFL_MAINT_STATUS_CACHE_BUSY)) {
      tb.fail(where + ": the clean ended before the round, so the error B sets nothing");
      break;
    }
    int delta = int(int64_t(access) - int64_t(b_cycle));
    bool expected = access <= b_cycle + 2;
    deltas.insert(delta);
    if (bool(after & SFL_MAINT_STATUS_WB_ERROR) != expected) {
      tb.fail(where + ": WB_ERROR " + ((after & SFL_MAINT_STATUS_WB_ERROR) ? "set" : "clear") +
              " after a write of 1 whose access phase came " + std::to_string(delta) +
              " cycles after the error B, expected " + (expected ? "set" : "clear"));
    }
    tb.wait_idle();
    tb.line_relearned(line);
    ++rounds_done;
  }
  std::string seen;
  for (int delta : deltas) seen += " " + std::to_string(delta);
  std::printf("%u rounds, write access minus error B in cycles:%s\n", rounds_done, seen.c_str());
  if (!deltas.count(2) || !deltas.count(3)) tb.fail("the write never met the bit's arrival or the cycle after it");
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_WB_ERROR);
  uint64_t start = tb.cycle();
  while (!(tb.read_reg(SFL_MAINT_STATUS_OFFSET) & SFL_MAINT_STATUS_CACHE_DONE) && tb.ok() &&
         tb.cycle() - start < 400000) {
    tb.step(64);
  }
  return tb.finish();
}

// CASE TABLE
const CaseEntry kMeetingCases[] = {
    {"err_write_over_ecc", 0x5f1c9001, err_write_over_ecc},
    {"err_tag_error_during_fetch", 0x5f1c9002, err_tag_error_during_fetch},
    {"wb_error_at_done", 0x5f1c9003, wb_error_at_done},
    {"inval_meets_read", 0x5f1c9004, inval_meets_read},
    {"wb_error_clear_meets_set", 0x5f1c9005, wb_error_clear_meets_set},
};

const int kMeetingRegistered = register_cases(kMeetingCases, sizeof(kMeetingCases) / sizeof(kMeetingCases[0]));

}  // namespace
}  // namespace sfl
