#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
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

std::vector<uint64_t> new_lines(Rng& rng, unsigned set, unsigned count) {
  std::set<uint64_t> seen;
  std::vector<uint64_t> lines;
  while (lines.size() < count) {
    uint64_t line = line_in_set(set, random_tag(rng));
    if (seen.insert(line).second) lines.push_back(line);
  }
  return lines;
}

uint64_t fresh_line(Rng& rng, std::set<uint64_t>& used) {
  for (;;) {
    uint64_t line = rng.below(1ull << kLineAddrBits);
    if (used.insert(line).second) return line;
  }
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

uint32_t info_of(unsigned type, uint32_t fields) {
  return SFL_ERR_INFO_VALID | (type << SFL_ERR_INFO_TYPE_SHIFT) | fields;
}

// Every field, the ones the type does not use included, which read 0
bool expect_record(TopTb& tb, const std::string& where, const Record& want) {
  Record seen = read_record(tb);
  if (seen.info != want.info || seen.line_addr != want.line_addr || seen.set != want.set ||
      seen.id != want.id) {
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

bool expect_irq(TopTb& tb, bool level, const std::string& where) {
  tb.step(2);
  if (tb.irq() != level) {
    tb.fail(where + ": slice_irq " + (level ? "low" : "high"));
    return false;
  }
  return true;
}

bool wait_for(TopTb& tb, const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t start = tb.cycle();
  while (!done()) {
    if (!tb.ok()) return false;
    if (tb.cycle() - start > limit) {
      tb.fail(what + " not seen after " + std::to_string(limit) + " cycles");
      return false;
    }
    tb.step();
  }
  return true;
}

bool run_command(TopTb& tb, uint32_t code, uint64_t limit = 200000) {
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_CACHE_DONE | SFL_MAINT_STATUS_REFUSED |
                                            SFL_MAINT_STATUS_WB_ERROR);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, code);
  uint64_t start = tb.cycle();
  for (;;) {
    uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    if (status & SFL_MAINT_STATUS_REFUSED) {
      tb.fail("maintenance command " + hex64(code) + " refused");
      return false;
    }
    if (status & SFL_MAINT_STATUS_CACHE_DONE) return true;
    if (tb.cycle() - start > limit) {
      tb.fail("maintenance command " + hex64(code) + " not done after " + std::to_string(limit) +
              " cycles");
      return false;
    }
    tb.step(8);
  }
}

// TAG BACKDOOR
TagView tag_at(TopTb& tb, unsigned set, unsigned way) {
  TagView view;
  if (!backdoor::read_tag(set, way, &view)) tb.fail("read_tag refused set " + std::to_string(set));
  return view;
}

// Seeds whose two flipped bits leave valid, dirty and partition as they were,
// found on invalid words of a spare set, then checked again at every use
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
  uint64_t seed_ = 0x5e0;
};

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
            std::to_string(way) + " changed valid, dirty or partition");
    return false;
  }
  return true;
}

// Valid lines with a readable tag, by partition, against OCCUPANCY
bool occupancy_matches_tags(TopTb& tb, const std::string& where) {
  std::array<unsigned, kPartitions> tagged{};
  for (unsigned set = 0; set < set_count(); ++set) {
    for (unsigned way = 0; way < kWays; ++way) {
      TagView view = tag_at(tb, set, way);
      if (view.ecc != 2 && view.valid) ++tagged[view.partition & 15];
    }
  }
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

Request exact_request(Rng& rng, uint8_t opcode, uint64_t line, uint8_t partition) {
  Request request;
  request.opcode = opcode;
  request.line_addr = line;
  request.partition = partition;
  request.wdata = random_line(rng);
  return request;
}

// TAG UE UNDER A WAY MASK
// The lowest damaged way lies outside the requester's mask and a higher one
// inside it. The operation handles the lowest, and the higher one, counting as
// invalid, is the victim. Its line is gone, so its owner must lose it.
bool err_tag_ue_masked_victim(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.set_final_clean(true);
  RefModel model(backdoor::set_bits());
  ExactRunner runner(tb, model);
  if (!tb.wait_init()) return tb.finish();
  if (backdoor::ways() != kWays) {
    tb.fail("backdoor finds " + std::to_string(backdoor::ways()) + " ways");
    return tb.finish();
  }
  Rng& rng = tb.rng();
  unsigned set = 1 + unsigned(rng.below(set_count() - 2));
  SeedPicker seeds(tb, set_count() - 1);

  const uint8_t low_owner = 1;
  const uint8_t masked = 2;
  const uint8_t high_owner = 3;
  model.shadow().policy_mode = kModeForceSrrip;
  model.shadow().way_mask[masked] = uint16_t(0xffff & ~1u);
  runner.commit();

  // Way 0 dirty for the low owner, the other ways for the high owner
  runner.access(exact_request(rng, kOpWriteFull, new_lines(rng, set, 1)[0], low_owner));
  for (uint64_t line : new_lines(rng, set, kWays - 1)) {
    runner.access(exact_request(rng, rng.below(2) ? kOpRead : kOpWriteFull, line, high_owner));
  }

  struct Round {
    unsigned high_way;
    uint8_t opcode;
    bool high_dirty;
  };
  const Round rounds[] = {{6, kOpRead, true}, {11, kOpWriteFull, false}, {15, kOpStash, true},
                          {1, kOpWritePartial, false}};
  for (const Round& round : rounds) {
    if (tb.failures() > 12) break;
    std::string where = "damaged ways 0 and " + std::to_string(round.high_way);

    // Way 0 back to the low owner, and the higher way dirty or clean as the round asks
    if (!model.line(set, 0).valid) {
      runner.access(exact_request(rng, kOpWriteFull, new_lines(rng, set, 1)[0], low_owner));
    }
    const LineState& high = model.line(set, round.high_way);
    uint64_t high_line = model.line_addr_of(high.tag, set);
    if (round.high_dirty && !high.dirty) {
      runner.access(exact_request(rng, kOpWriteFull, high_line, high.partition));
    }
    bool all_valid = true;
    for (unsigned way = 0; way < kWays; ++way) all_valid = all_valid && model.line(set, way).valid;
    if (!all_valid || model.line(set, 0).partition != low_owner || high.partition == masked) {
      tb.fail(where + ": set not laid out as the round needs");
      break;
    }

    // Both words damaged, both lines lost with any dirty data
    for (unsigned way : {0u, round.high_way}) {
      const LineState& state = model.line(set, way);
      if (!plant_tag_ue(tb, seeds, set, way)) return tb.finish();
      TagView raw = tag_at(tb, set, way);
      model.inject_tag_uncorrectable(set, way, raw.valid, uint8_t(raw.partition));
      if (state.dirty) tb.line_dropped(model.line_addr_of(state.tag, set));
    }
    bool low_dirty = model.line(set, 0).dirty;
    clear_errors(tb);

    Request miss = exact_request(rng, round.opcode, new_lines(rng, set, 1)[0], masked);
    miss.byte_en = 0x00ff00ff0000ffffull;
    runner.access(miss);
    const Outcome& out = runner.last();
    if (out.hit || out.victim_way != int(round.high_way) || out.victim_valid) {
      tb.fail(where + ": model did not take the higher damaged way as an invalid victim");
    }

    // One record, of the lowest damaged way, flagged as one of several
    Record record;
    record.info = info_of(SFL_ERR_TAG_UE, (0u << SFL_ERR_INFO_WAY_SHIFT) | SFL_ERR_INFO_DIRTY_LOSS |
                                              SFL_ERR_INFO_OCC_SUSPECT | SFL_ERR_INFO_MULTIPLE);
    record.set = set;
    expect_record(tb, where, record);
    check_reg(tb, where + ": ERR_STATUS", SFL_ERR_STATUS_OFFSET, SFL_ERR_BIT(SFL_ERR_TAG_UE));
    expect_irq(tb, true, where);
    for (unsigned way = 0; way < kWays; ++way) {
      if (tag_at(tb, set, way).ecc == 2) {
        tb.fail(where + ": way " + std::to_string(way) + " still uncorrectable after the miss");
      }
    }
    runner.compare_counters();
    occupancy_matches_tags(tb, where);

    // No damaged word is left, so a hit in the set records nothing more
    unsigned hit_way = round.high_way == 1 ? 2 : 1;
    const LineState& other = model.line(set, hit_way);
    runner.access(exact_request(rng, kOpRead, model.line_addr_of(other.tag, set), other.partition));
    expect_record(tb, where + ", then a hit", record);
    runner.compare_counters();
    std::printf("%s: low way %s, victim way %u %s, OCCUPANCY[%u] %u\n", where.c_str(),
                low_dirty ? "dirty" : "clean", round.high_way, round.high_dirty ? "dirty" : "clean",
                unsigned(high_owner), unsigned(tb.read_reg(SFL_OCCUPANCY_OFFSET(high_owner))));
    clear_errors(tb);
  }
  return tb.finish();
}

// BACKGROUND TRAFFIC
// Requesters on lines of their own, with no error of any kind, so that every
// error the slice records was planted by the case
std::shared_ptr<std::vector<uint64_t>> background_lines(Rng& rng, std::set<uint64_t>& used, unsigned count) {
  auto lines = std::make_shared<std::vector<uint64_t>>();
  while (lines->size() < count) lines->push_back(fresh_line(rng, used));
  return lines;
}

void add_background(TopTb& tb, std::shared_ptr<std::vector<uint64_t>> lines, double rate) {
  for (uint8_t p = 0; p < 4; ++p) {
    Agent agent;
    agent.name = "background" + std::to_string(p);
    agent.rate = rate;
    agent.generate = [lines, p](Rng& rng, MeshRequest& request) {
      unsigned roll = unsigned(rng.below(10));
      request.opcode = roll < 5 ? kOpRead : roll < 7 ? kOpWriteFull : roll < 9 ? kOpWritePartial : kOpStash;
      request.line_addr = (*lines)[rng.below(lines->size())];
      request.partition = p;
      request.prefetch = request.opcode == kOpRead && rng.below(5) == 0;
      request.signature = uint16_t(rng.below(64) * 0x9e5 & 0xfff);
      request.wdata = random_line(rng, 0.05);
      request.byte_en = request.opcode == kOpWritePartial ? random_byte_en(rng) : kAllBytes;
    };
    tb.add_agent(agent);
  }
}

void stop_background(TopTb& tb) {
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued;
}

// DIRECTED REQUESTS BESIDE TRAFFIC
struct Directed {
  MeshRequest request;
  bool read_error = false;  // a read expected with status 1
  LineData expected;        // read data, poisoned granules not compared
};

MeshRequest mesh_request(Rng& rng, uint8_t opcode, uint64_t line, uint8_t partition, uint64_t byte_en = kAllBytes) {
  MeshRequest request;
  request.opcode = opcode;
  request.line_addr = line;
  request.partition = partition;
  request.signature = uint16_t(rng.below(0x1000));
  request.wdata = random_line(rng, 0.3);
  request.byte_en = opcode == kOpWritePartial ? byte_en : kAllBytes;
  return request;
}

bool same_data(const LineData& seen, const LineData& expected) {
  if (seen.poison != expected.poison) return false;
  for (unsigned b = 0; b < kLineBytes; ++b) {
    if (!((expected.poison >> (b / 8)) & 1) && seen.bytes[b] != expected.bytes[b]) return false;
  }
  return true;
}

// Sends the requests in order while the line's R beat is held, releases it,
// and compares every response of the list
bool run_directed(TopTb& tb, uint64_t line, std::vector<Directed>& list, const std::string& where) {
  tb.rsp_log.clear();
  tb.direct_log.clear();
  tb.keep_logs = true;
  tb.hold_read(line);
  for (const Directed& item : list) tb.send(item.request);
  bool good = wait_for(tb, [&] { return tb.direct_pending() == 0; }, 20000, where + ": directed requests sent");
  tb.step(200);
  tb.release_read(line);
  if (tb.direct_log.size() != list.size()) {
    tb.keep_logs = false;
    tb.fail(where + ": " + std::to_string(tb.direct_log.size()) + " directed requests logged for " +
            std::to_string(list.size()) + " sent");
    return false;
  }
  std::map<uint16_t, size_t> index;
  for (size_t i = 0; i < tb.direct_log.size(); ++i) index[tb.direct_log[i]] = i;
  std::vector<bool> answered(list.size(), false);
  size_t seen = 0;
  good = good && wait_for(tb, [&] {
    for (; seen < tb.rsp_log.size(); ++seen) {
      auto found = index.find(tb.rsp_log[seen].txn_id);
      if (found != index.end()) answered[found->second] = true;
    }
    return std::all_of(answered.begin(), answered.end(), [](bool a) { return a; });
  }, 20000, where + ": every directed response");
  tb.keep_logs = false;
  if (!good) return false;

  for (const MeshResponse& response : tb.rsp_log) {
    auto found = index.find(response.txn_id);
    if (found == index.end()) continue;
    const Directed& item = list[found->second];
    std::string name = where + ": request " + std::to_string(found->second);
    if (item.request.opcode != kOpRead) {
      if (response.opcode != 1 || response.error) {
        tb.fail(name + " (a write) answered with opcode " + std::to_string(response.opcode) +
                " status " + std::to_string(response.error));
        good = false;
      }
      continue;
    }
    if (response.opcode != 0 || response.error != item.read_error) {
      tb.fail(name + " (a read) answered with opcode " + std::to_string(response.opcode) + " status " +
              std::to_string(response.error) + ", expected read data with status " +
              std::to_string(item.read_error));
      good = false;
    } else if (!same_data(response.data, item.expected)) {
      tb.fail(name + " read data\n  expected " + hex_line(item.expected) + "\n  observed " +
              hex_line(response.data));
      good = false;
    }
  }
  return good;
}

// The record of the latest AXI read error of the line
bool expect_read_error_record(TopTb& tb, uint64_t line, unsigned resp, const std::string& where) {
  const TopTb::AxiError* error = nullptr;
  for (const TopTb::AxiError& e : tb.axi_errors()) {
    if (!e.write && e.line_addr == line) error = &e;
  }
  if (!error || error->resp != resp) {
    tb.fail(where + ": no AXI read error of line " + hex64(line) + " with response " + std::to_string(resp));
    return false;
  }
  Record record;
  record.info = info_of(SFL_ERR_AXI_RD_ERR, resp << SFL_ERR_INFO_RESP_SHIFT);
  record.line_addr = line;
  record.id = error->id;
  bool good = expect_record(tb, where, record);
  good = check_reg(tb, where + ": ERR_STATUS", SFL_ERR_STATUS_OFFSET, SFL_ERR_BIT(SFL_ERR_AXI_RD_ERR)) && good;
  return expect_irq(tb, true, where) && good;
}

// AXI ERRORS WITH TARGETS, UNDER TRAFFIC
// Failed fetches with reads and writes joined to them, each error response
// kind (EXOKAY, SLVERR, DECERR) twice, beside four requesters. Reads get status
// 1 and the line as merged up to their place, writes keep their completion,
// and the installed line has every granule poisoned that no write covered
// whole. A bypass fetch that fails poisons its reads, and a write behind it
// takes its own outcome. An EXOKAY write response is an error too.
bool err_axi_targets_under_load(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;

  // SRRIP everywhere, so no read miss is bypassed by prediction. Partition 9
  // has a maximum of 0 and never allocates.
  tb.write_reg(SFL_POLICY_OFFSET, SFL_POLICY_BYPASS_ENABLE | 1u);
  tb.write_reg(SFL_QUOTA_OFFSET(9), 0);
  tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  tb.step(8);
  add_background(tb, background_lines(rng, used, 600), 0.5);
  tb.step(2000);

  const unsigned responses[] = {1, 2, 3};
  for (unsigned round = 0; round < 6 && tb.ok(); ++round) {
    unsigned resp = responses[round % 3];
    uint64_t line = fresh_line(rng, used);
    std::string where = "round " + std::to_string(round) + " response " + std::to_string(resp);
    clear_errors(tb);
    tb.force_read_error(line, resp);

    // Every granule of the failed fetch poisoned, then the writes in order
    std::vector<Directed> list;
    bool read_first = round >= 3;
    uint8_t primary = read_first ? kOpRead : kOpWritePartial;
    const uint8_t order[] = {primary, kOpRead, kOpWriteFull, kOpRead, kOpWritePartial, kOpStash, kOpRead};
    LineData version;
    version.poison = 0xff;
    for (uint8_t opcode : order) {
      Directed item;
      item.request = mesh_request(rng, opcode, line, uint8_t(rng.below(4)), random_byte_en(rng));
      if (opcode == kOpRead) {
        item.read_error = true;
        item.expected = version;
      } else {
        version = merge_line(version, item.request.wdata, item.request.byte_en);
      }
      list.push_back(item);
    }
    Directed after;
    after.request = mesh_request(rng, kOpRead, line, 0);
    after.expected = version;
    bool good = run_directed(tb, line, list, where);
    good = expect_read_error_record(tb, line, resp, where) && good;
    std::printf("%s: %s primary, %zu targets compared%s\n", where.c_str(), read_first ? "read" : "partial write",
                list.size(), good ? "" : ", mismatch");

    // The installed line, hit or fetched back after a write-back
    std::vector<Directed> last = {after};
    run_directed(tb, line, last, where + ", the line afterwards");
  }

  // Bypass fetch with a read joined to it and a write behind it
  for (unsigned round = 0; round < 3 && tb.ok(); ++round) {
    unsigned resp = responses[round];
    uint64_t line = fresh_line(rng, used);
    std::string where = "bypass round " + std::to_string(round) + " response " + std::to_string(resp);
    clear_errors(tb);
    tb.force_read_error(line, resp);
    LineData poisoned;
    poisoned.poison = 0xff;
    std::vector<Directed> list(4);
    list[0].request = mesh_request(rng, kOpRead, line, 9);
    list[0].read_error = true;
    list[0].expected = poisoned;
    list[1].request = mesh_request(rng, kOpRead, line, 1);
    list[1].read_error = true;
    list[1].expected = poisoned;
    list[2].request = mesh_request(rng, kOpWritePartial, line, 2, random_byte_en(rng));
    list[3].request = mesh_request(rng, kOpRead, line, 3);
    list[3].expected = merge_line(tb.memory_line(line), list[2].request.wdata, list[2].request.byte_en);
    bool good = run_directed(tb, line, list, where);
    good = expect_read_error_record(tb, line, resp, where) && good;
    std::printf("%s: bypass read, joined read and a write behind them compared%s\n", where.c_str(),
                good ? "" : ", mismatch");
  }

  // EXOKAY on the B of a clean's write-back
  if (tb.ok()) {
    clear_errors(tb);
    uint64_t line = fresh_line(rng, used);
    std::vector<Directed> write(1);
    write[0].request = mesh_request(rng, kOpWriteFull, line, 0);
    run_directed(tb, line, write, "write before the clean");
    tb.force_write_error(line, 1);
    tb.write_reg(SFL_MAINT_ADDR_LO_OFFSET, uint32_t(line));
    tb.write_reg(SFL_MAINT_ADDR_HI_OFFSET, uint32_t(line >> 32));
    if (run_command(tb, SFL_MAINT_CLEAN_ADDR)) {
      uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
      if (!(status & SFL_MAINT_STATUS_WB_ERROR)) {
        tb.fail("MAINT_STATUS " + hex64(status) + " after a clean whose write-back got EXOKAY");
      }
      const TopTb::AxiError* error = nullptr;
      for (const TopTb::AxiError& e : tb.axi_errors()) {
        if (e.write && e.line_addr == line) error = &e;
      }
      if (!error) {
        tb.fail("no write error of line " + hex64(line) + " sent");
      } else {
        Record record;
        record.info = info_of(SFL_ERR_AXI_WR_ERR, 1u << SFL_ERR_INFO_RESP_SHIFT);
        record.line_addr = line;
        record.id = error->id;
        expect_record(tb, "EXOKAY write response", record);
        check_reg(tb, "ERR_STATUS after an EXOKAY write response", SFL_ERR_STATUS_OFFSET,
                  SFL_ERR_BIT(SFL_ERR_AXI_WR_ERR));
      }
    }
    clear_errors(tb);
  }

  stop_background(tb);
  tb.wait_idle(200000);
  check_reg(tb, "ERR_STATUS after the traffic", SFL_ERR_STATUS_OFFSET, 0);

  // Stray beats with an error response, on an idle port, keep it in the record
  unsigned r_id = unsigned(rng.below(kAxiIds));
  unsigned b_id = unsigned(rng.below(kAxiIds));
  tb.inject_stray_r(r_id, 2);
  tb.step(30);
  Record stray;
  stray.info = info_of(SFL_ERR_AXI_STRAY, 2u << SFL_ERR_INFO_RESP_SHIFT);
  stray.id = r_id;
  expect_record(tb, "stray R beat with SLVERR", stray);
  clear_errors(tb);
  tb.inject_stray_b(b_id, 1);
  tb.step(30);
  stray.info = info_of(SFL_ERR_AXI_STRAY, (1u << SFL_ERR_INFO_RESP_SHIFT) | SFL_ERR_INFO_CHANNEL_B);
  stray.id = b_id;
  expect_record(tb, "stray B beat with EXOKAY", stray);
  check_reg(tb, "ERR_STATUS after stray beats", SFL_ERR_STATUS_OFFSET, SFL_ERR_BIT(SFL_ERR_AXI_STRAY));
  clear_errors(tb);
  return tb.finish();
}

// MESH PROTOCOL ERRORS UNDER TRAFFIC
// A request sent with no credit left, under traffic that has used every
// credit, is dropped and recorded with its line, ID and opcode. The write-data
// flit of such a write then belongs to no request, is dropped, recorded and
// its credit returned. A flit with no write waiting is handled the same way.
bool err_mesh_credit_orphan(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  tb.timing() = busy_memory();
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;
  add_background(tb, background_lines(rng, used, 400), 0.9);
  std::vector<uint64_t> untouched;

  for (unsigned round = 0; round < 6 && tb.ok(); ++round) {
    uint16_t txn_id = uint16_t(0xc00 | round);
    uint64_t line = fresh_line(rng, used);
    untouched.push_back(line);
    bool request = round % 3 != 2;
    bool write = round % 3 == 0;
    std::string where = "round " + std::to_string(round);
    tb.step(300 + unsigned(rng.below(600)));
    clear_errors(tb);

    if (request) {
      // Responses stop until the slice holds every request credit
      tb.set_rsp_withhold(1.0);
      bool starved = wait_for(tb, [&] { return tb.req_credits() == 0; }, 100000, where + ": request credits used up");
      MeshRequest dropped = mesh_request(rng, write ? kOpWriteFull : kOpRead, line, uint8_t(rng.below(16)));
      dropped.txn_id = txn_id;
      if (starved) tb.send_without_credit(dropped);
      tb.step(1);
      tb.set_rsp_withhold(0.05);
      if (!starved) break;
    }
    if (write || !request) tb.send_orphan_wdata(txn_id, random_line(rng, 0.5));
    wait_for(tb, [&] { return !tb.orphan_pending(); }, 20000, where + ": orphan flit sent");
    tb.step(40);

    Record record;
    uint32_t status = 0;
    if (request) {
      record.info = info_of(SFL_ERR_MESH_REQ_CREDIT, (uint32_t(write ? kOpWriteFull : kOpRead) << SFL_ERR_INFO_OPCODE_SHIFT) |
                                                         (write ? SFL_ERR_INFO_OVERFLOW : 0));
      record.line_addr = line;
      record.id = txn_id;
      status = SFL_ERR_BIT(SFL_ERR_MESH_REQ_CREDIT) | (write ? SFL_ERR_BIT(SFL_ERR_MESH_WDATA_ORPHAN) : 0);
    } else {
      record.info = info_of(SFL_ERR_MESH_WDATA_ORPHAN, 0);
      record.id = txn_id;
      status = SFL_ERR_BIT(SFL_ERR_MESH_WDATA_ORPHAN);
    }
    bool good = expect_record(tb, where, record);
    good = check_reg(tb, where + ": ERR_STATUS", SFL_ERR_STATUS_OFFSET, status) && good;
    good = expect_irq(tb, true, where) && good;
    std::printf("%s: %s%s at cycle %llu%s\n", where.c_str(),
                request ? (write ? "write request with no credit" : "read request with no credit") : "",
                write || !request ? (request ? " and its orphan flit" : "orphan flit") : "",
                (unsigned long long)tb.cycle(), good ? "" : ", mismatch");
    clear_errors(tb);
    expect_irq(tb, false, where + ", cleared");
  }

  // A flit with the wrong ID is recorded with the ID it carried, and its data
  // is used, which the data checker follows
  if (tb.ok()) {
    tb.step(500);
    clear_errors(tb);
    tb.corrupt_next_wdata_id();
    wait_for(tb, [&] { return !tb.wdata_id_corruption_pending(); }, 20000, "flit with a wrong ID");
    tb.step(40);
    Record record;
    record.info = info_of(SFL_ERR_MESH_WDATA_ID, 0);
    record.id = tb.corrupted_wdata_id();
    expect_record(tb, "write-data ID mismatch", record);
    check_reg(tb, "ERR_STATUS after a write-data ID mismatch", SFL_ERR_STATUS_OFFSET,
              SFL_ERR_BIT(SFL_ERR_MESH_WDATA_ID));
    clear_errors(tb);
  }

  // APB errors under traffic have no effect and record nothing
  if (tb.ok()) {
    const uint32_t refused[] = {0x102, 0x07C, SFL_ID_OFFSET, SFL_OCCUPANCY_OFFSET(2), SFL_SAMPLER_KEY_OFFSET};
    for (uint32_t addr : refused) {
      if (tb.write_reg(addr, 0)) tb.fail("write of " + hex64(addr) + " under traffic without PSLVERR");
    }
    bool slverr = false;
    tb.read_reg(0x07C, &slverr);
    if (!slverr) tb.fail("read of unmapped 0x07C under traffic without PSLVERR");
    check_reg(tb, "WAY_MASK[0] after an unaligned write beside it", SFL_WAY_MASK_OFFSET(0), SFL_WAY_MASK_RESET);
    check_reg(tb, "ID after a write", SFL_ID_OFFSET, SFL_ID_RESET);
    if (!tb.write_reg(SFL_ERR_INFO_OFFSET, 0)) tb.fail("write of ERR_INFO under traffic with PSLVERR");
    check_reg(tb, "ERR_STATUS after APB errors", SFL_ERR_STATUS_OFFSET, 0);
  }

  // Response credits granted past 255 unspent ones, under lighter traffic that
  // leaves credits unspent. The harness then counts more credits than the
  // slice holds, so this comes last.
  if (tb.ok()) {
    clear_errors(tb);
    for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).rate = 0.1;
    tb.grant_rsp_credits(800);
    wait_for(tb, [&] { return tb.rsp_credits_held() > 255; }, 20000, "256 unspent response credits");
    tb.step(8);

    // Every grant past the limit is an error, so OVERFLOW may be set by the time of the read
    Record record = read_record(tb);
    uint32_t expected = info_of(SFL_ERR_MESH_RSP_CREDIT, 0);
    if ((record.info & ~SFL_ERR_INFO_OVERFLOW) != expected || record.line_addr || record.set || record.id) {
      tb.fail("response credits past 255: record " + describe(record) + ", expected ERR_INFO " +
              hex64(expected) + " with or without OVERFLOW and no other field");
    }
    check_reg(tb, "ERR_STATUS after response credits past 255", SFL_ERR_STATUS_OFFSET,
              SFL_ERR_BIT(SFL_ERR_MESH_RSP_CREDIT));
    // Grants past the limit go on until every owed credit is granted. Traffic only
    // swaps a spent credit for a grant, so none is recorded after that.
    wait_for(tb, [&] { return tb.rsp_credits_owed() == 0; }, 20000, "extra response credits granted");
    tb.step(8);
    clear_errors(tb);
  }

  // The dropped requests and flits wrote nothing: each line reads memory's
  // value, which the data checker compares
  stop_background(tb);
  tb.wait_idle(200000);
  for (uint64_t line : untouched) tb.send(mesh_request(rng, kOpRead, line, 0));
  tb.wait_idle(200000);
  check_reg(tb, "ERR_STATUS after the traffic", SFL_ERR_STATUS_OFFSET, 0);
  return tb.finish();
}

// CASE TABLE
const CaseEntry kErrCases[] = {
    {"err_tag_ue_masked_victim", 0x5f1c7f01, err_tag_ue_masked_victim},
    {"err_axi_targets_under_load", 0x5f1c7f02, err_axi_targets_under_load},
    {"err_mesh_credit_orphan", 0x5f1c7f03, err_mesh_credit_orphan},
};

const int kErrRegistered = register_cases(kErrCases, sizeof(kErrCases) / sizeof(kErrCases[0]));

}  // namespace
}  // namespace sfl
