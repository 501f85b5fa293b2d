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

unsigned set_of(uint64_t line) {
  unsigned bits = set_bits();
  return unsigned((line ^ (line >> bits)) & ((1u << bits) - 1));
}

uint64_t line_in_set(unsigned set, uint64_t tag) {
  unsigned bits = set_bits();
  return (tag << bits) | ((set ^ tag) & ((1u << bits) - 1));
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

uint32_t info_of(unsigned type, uint32_t fields) {
  return SFL_ERR_INFO_VALID | (type << SFL_ERR_INFO_TYPE_SHIFT) | fields;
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

bool predictor_class(uint32_t code) { return code == SFL_MAINT_PRED_FLUSH || code == SFL_MAINT_SAMPLER_ROTATE; }

uint32_t busy_bit(uint32_t code) {
  return predictor_class(code) ? SFL_MAINT_STATUS_PRED_BUSY : SFL_MAINT_STATUS_CACHE_BUSY;
}

uint32_t done_bit(uint32_t code) {
  return predictor_class(code) ? SFL_MAINT_STATUS_PRED_DONE : SFL_MAINT_STATUS_CACHE_DONE;
}

// Writes the command with its class idle and waits for its done bit
bool run_command(TopTb& tb, uint32_t code, uint64_t limit = 400000) {
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, done_bit(code) | SFL_MAINT_STATUS_REFUSED | SFL_MAINT_STATUS_WB_ERROR);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, code);
  uint64_t start = tb.cycle();
  for (;;) {
    uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    if (status & SFL_MAINT_STATUS_REFUSED) {
      tb.fail("maintenance command " + hex64(code) + " refused with its class idle");
      return false;
    }
    if (status & done_bit(code)) return true;
    if (tb.cycle() - start > limit) {
      tb.fail("maintenance command " + hex64(code) + " not done after " + std::to_string(limit) + " cycles");
      return false;
    }
    tb.step(8);
  }
}

uint32_t setway_arg(unsigned set, unsigned way) {
  return (set & SFL_MAINT_ARG_SET_MASK) | (way << SFL_MAINT_ARG_WAY_SHIFT);
}

// BACKGROUND TRAFFIC
// Four requesters on lines of their own, with no error of any kind, so that
// every error the slice records was planted by the case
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
      request.partition = uint8_t(p + 4 * rng.below(4));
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

void start_background(TopTb& tb) {
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = ~0ull;
}

// DIRECTED REQUESTS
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
  request.wdata = random_line(rng);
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

// Sends the requests in order, runs the hook once they are all accepted and
// the line's R beat is still held, then releases it and compares every read
bool run_directed(TopTb& tb, uint64_t line, std::vector<Directed>& list, const std::string& where,
                  const std::function<void()>& while_held = nullptr) {
  tb.rsp_log.clear();
  tb.direct_log.clear();
  tb.keep_logs = true;
  tb.hold_read(line);
  for (const Directed& item : list) tb.send(item.request);
  bool good = wait_for(tb, [&] { return tb.direct_pending() == 0; }, 20000, where + ": directed requests sent");
  tb.step(200);
  if (good && while_held) while_held();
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
      bool unknown = item.request.opcode > kOpStash;
      if (response.opcode != 1 || response.error != unknown) {
        tb.fail(name + " answered with opcode " + std::to_string(response.opcode) + " status " +
                std::to_string(response.error));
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

// One read alone, with its response returned
bool read_alone(TopTb& tb, Rng& rng, uint64_t line, MeshResponse* response, const std::string& where) {
  tb.rsp_log.clear();
  tb.direct_log.clear();
  tb.keep_logs = true;
  tb.send(mesh_request(rng, kOpRead, line, 0));
  bool good = wait_for(tb, [&] { return !tb.rsp_log.empty(); }, 20000, where + ": read response");
  tb.keep_logs = false;
  if (good) *response = tb.rsp_log.front();
  return good && tb.wait_idle();
}

TagView tag_at(TopTb& tb, unsigned set, unsigned way) {
  TagView view;
  if (!backdoor::read_tag(set, way, &view)) tb.fail("read_tag refused set " + std::to_string(set));
  return view;
}

// The way whose tag names the line, -1 if none
int way_of(TopTb& tb, uint64_t line) {
  unsigned set = set_of(line);
  for (unsigned way = 0; way < kWays; ++way) {
    TagView view = tag_at(tb, set, way);
    if (view.valid && view.line_addr == line) return int(way);
  }
  return -1;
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

// COINCIDING ERRORS ON A FILL
// A fetch that gets an AXI read error installs its line poisoned wherever no
// merged write covered a granule whole. Data ECC errors planted in that line
// afterwards, and tag errors planted in its reserved way while the fetch is
// held, are then handled by their own rules.
bool err_fill_error_then_ecc(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  tb.timing() = fixed_memory();
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;

  // The spare set holds the seed search for uncorrectable tag words
  unsigned spare_set = set_count() - 1;
  auto case_line = [&] {
    uint64_t line = fresh_line(rng, used);
    while (set_of(line) == spare_set) line = fresh_line(rng, used);
    return line;
  };

  // SRRIP, so that no read miss is bypassed by prediction
  tb.write_reg(SFL_POLICY_OFFSET, SFL_POLICY_BYPASS_ENABLE | SFL_POLICY_MODE_SRRIP);
  tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  tb.step(8);

  // DATA ECC IN A LINE INSTALLED BY A FAILED FETCH
  // Granules 0, 2 and 6 are written whole by the merged writes, the rest
  // keep the poison of the failed fetch. A correctable error in granule 0 and
  // an uncorrectable one in granule 2 follow. Memory poison is not an error,
  // so the record names granule 2 alone, with MULTIPLE for the two errors.
  for (unsigned round = 0; round < 3 && tb.ok(); ++round) {
    unsigned resp = 1 + round;
    uint64_t line = case_line();
    std::string where = "data round " + std::to_string(round);
    clear_errors(tb);
    tb.force_read_error(line, resp);
    std::vector<Directed> list(3);
    LineData version;
    version.poison = 0xff;
    list[0].request = mesh_request(rng, kOpRead, line, uint8_t(rng.below(16)));
    list[0].read_error = true;
    list[0].expected = version;
    list[1].request = mesh_request(rng, kOpWritePartial, line, 1, 0x0f00000000ff00ffull);
    version = merge_line(version, list[1].request.wdata, list[1].request.byte_en);
    list[2].request = mesh_request(rng, kOpWritePartial, line, 2, 0x00ff000000000000ull);
    version = merge_line(version, list[2].request.wdata, list[2].request.byte_en);
    run_directed(tb, line, list, where);
    tb.wait_idle();
    check_reg(tb, where + ": ERR_STATUS after the failed fetch", SFL_ERR_STATUS_OFFSET,
              SFL_ERR_BIT(SFL_ERR_AXI_RD_ERR));
    clear_errors(tb);
    if (version.poison != 0xba) {
      tb.fail(where + ": model line poison " + hex64(version.poison) + ", expected 0xba");
      break;
    }

    int way = way_of(tb, line);
    if (way < 0) {
      tb.fail(where + ": line " + hex64(line) + " not installed after the failed fetch");
      break;
    }
    unsigned set = set_of(line);
    backdoor::inject_data_error(set, unsigned(way), 0, 1, rng.next());
    backdoor::inject_data_error(set, unsigned(way), 2, 2, rng.next());
    if (!tb.checker().poison_resident(line, 0x04, true)) {
      tb.fail(where + ": the data checker refused the planted granule");
      break;
    }

    std::vector<Directed> read(1);
    read[0].request = mesh_request(rng, kOpRead, line, 3);
    read[0].expected = version;
    read[0].expected.poison |= 0x04;
    run_directed(tb, line, read, where + ", read hit");
    Record record;
    record.info = info_of(SFL_ERR_DATA_UE, (uint32_t(way) << SFL_ERR_INFO_WAY_SHIFT) |
                                               (0x04u << SFL_ERR_INFO_GRANULES_SHIFT) | SFL_ERR_INFO_MULTIPLE);
    record.line_addr = line;
    record.set = set;
    expect_record(tb, where + ", read hit", record);
    check_reg(tb, where + ": ERR_STATUS after the read hit", SFL_ERR_STATUS_OFFSET,
              SFL_ERR_BIT(SFL_ERR_DATA_CE) | SFL_ERR_BIT(SFL_ERR_DATA_UE));
    check_reg(tb, where + ": CE_DATA_COUNT after the read hit", SFL_CE_DATA_COUNT_OFFSET, 1);
    DataView data;
    backdoor::read_data(set, unsigned(way), &data);
    if (data.ce_granules != 0) tb.fail(where + ": corrected granule not rewritten after the read hit");

    // The line stays poisoned as read, and no error is left to record
    clear_errors(tb);
    run_directed(tb, line, read, where + ", second read hit");
    check_reg(tb, where + ": ERR_STATUS after the second read", SFL_ERR_STATUS_OFFSET, 0);
    check_reg(tb, where + ": ERR_INFO after the second read", SFL_ERR_INFO_OFFSET, 0);

    // A fresh uncorrectable granule, then a stash. The stash writes every
    // granule whole without reading the old line, so nothing is recorded, the
    // line is clean of poison and its write-back carries the stash's data and
    // poison.
    backdoor::inject_data_error(set, unsigned(way), 6, 2, rng.next());
    std::vector<Directed> stash(2);
    stash[0].request = mesh_request(rng, kOpStash, line, 4);
    stash[0].request.wdata.poison = uint8_t(round == 2 ? 0x10 : 0);
    stash[1].request = mesh_request(rng, kOpRead, line, 5);
    stash[1].expected = stash[0].request.wdata;
    run_directed(tb, line, stash, where + ", stash");
    tb.write_reg(SFL_MAINT_ADDR_LO_OFFSET, uint32_t(line));
    tb.write_reg(SFL_MAINT_ADDR_HI_OFFSET, uint32_t(line >> 32));
    tb.write_log.clear();
    tb.keep_logs = true;
    run_command(tb, SFL_MAINT_CLEAN_ADDR);
    tb.wait_idle();
    tb.keep_logs = false;
    if (tb.write_log.size() != 1 || tb.write_log[0].line_addr != line ||
        !same_data(tb.write_log[0].data, stash[0].request.wdata) || tb.write_log[0].strobe != kAllBytes) {
      tb.fail(where + ": clean after the stash wrote " + std::to_string(tb.write_log.size()) +
              " lines, expected the stash's line once");
    }
    uint32_t status = tb.read_reg(SFL_ERR_STATUS_OFFSET);
    Record stash_record = read_record(tb);
    if (status != 0 || !(stash_record == Record())) {
      tb.fail(where + ": ERR_STATUS " + hex64(status) + " and " + describe(stash_record) +
              " after the stash and the clean, expected nothing");
    }
    data = DataView();
    backdoor::read_data(set, unsigned(way), &data);
    if (data.ue_granules != stash[0].request.wdata.poison || data.ce_granules != 0) {
      tb.fail(where + ": stored granules in error " + hex64(data.ue_granules) + " after the stash of poison " +
              hex64(stash[0].request.wdata.poison));
    }
    std::printf("%s: response %u, way %d, line poison 0xba, record of granule 2 with MULTIPLE, stash written "
                "back, nothing recorded for the granule under the stash\n", where.c_str(), resp, way);
    clear_errors(tb);
  }

  // TAG ERRORS IN THE WAY A FAILED FETCH HOLDS
  // The tag is written when the fetch allocates and the fill writes only the
  // data, so a word damaged while the R beat is held is found by the read
  // after the fill. A correctable word is corrected and counted there and
  // changes no outcome. An uncorrectable one loses the line with its merged
  // writes, and the read fetches memory's value.
  unsigned picker_way = 0;
  uint64_t picker_seed = 0x7a0;
  for (unsigned round = 0; round < 4 && tb.ok(); ++round) {
    bool uncorrectable = round >= 2;
    uint64_t line = case_line();
    unsigned set = set_of(line);
    std::string where = std::string(uncorrectable ? "tag UE" : "tag CE") + " round " + std::to_string(round);
    clear_errors(tb);
    tb.force_read_error(line, 2);
    std::vector<Directed> list(2);
    list[0].request = mesh_request(rng, kOpRead, line, 6);
    list[0].read_error = true;
    list[0].expected.poison = 0xff;
    list[1].request = mesh_request(rng, kOpWriteFull, line, 7);
    LineData merged = list[1].request.wdata;

    int damaged = -1;
    TagView before;
    auto plant = [&] {
      damaged = way_of(tb, line);
      if (damaged < 0) {
        tb.fail(where + ": no way holds the tag of the held fetch");
        return;
      }
      before = tag_at(tb, set, unsigned(damaged));
      if (!uncorrectable) {
        backdoor::inject_tag_error(set, unsigned(damaged), 1, rng.next());
        return;
      }
      // A seed whose two bits leave valid, dirty and partition as they were,
      // found on the invalid words of a spare set
      for (; picker_way < kWays; ++picker_way) {
        uint64_t seed = ++picker_seed;
        backdoor::inject_tag_error(spare_set, picker_way, 2, seed);
        TagView spare = tag_at(tb, spare_set, picker_way);
        if (spare.ecc != 2 || spare.valid || spare.dirty || spare.partition != 0) continue;
        backdoor::inject_tag_error(set, unsigned(damaged), 2, seed);
        TagView after = tag_at(tb, set, unsigned(damaged));
        if (after.ecc == 2 && after.valid == before.valid && after.dirty == before.dirty &&
            after.partition == before.partition) {
          ++picker_way;
          return;
        }
        backdoor::inject_tag_error(set, unsigned(damaged), 2, seed);
      }
      tb.fail(where + ": no field-preserving seed left");
      damaged = -1;
    };
    run_directed(tb, line, list, where, plant);
    tb.wait_idle();
    if (damaged < 0) break;

    // The line read alone afterwards. The checker leaves it open until the
    // case has decided which outcome it saw.
    tb.checker().line_unknown(line);
    uint64_t reads_before = tb.ar_count();
    MeshResponse response;
    if (!read_alone(tb, rng, line, &response, where)) break;
    bool fetched = tb.ar_count() != reads_before;
    LineData memory = tb.memory_line(line);
    uint32_t status = tb.read_reg(SFL_ERR_STATUS_OFFSET);
    Record record = read_record(tb);
    Record fetch_error;
    fetch_error.info = info_of(SFL_ERR_AXI_RD_ERR, 2u << SFL_ERR_INFO_RESP_SHIFT);
    fetch_error.line_addr = line;
    for (const TopTb::AxiError& e : tb.axi_errors()) {
      if (!e.write && e.line_addr == line) fetch_error.id = e.id;
    }
    const char* outcome = "hit, the corrected word counted";
    if (!uncorrectable) {
      // The line as merged, with the corrected word counted once by the read
      if (fetched || response.error || !same_data(response.data, merged)) {
        tb.fail(where + ": read after the fill " + (fetched ? "fetched again" : "hit") + " with status " +
                std::to_string(response.error) + "\n  expected " + hex_line(merged) + "\n  observed " +
                hex_line(response.data));
      }
      uint32_t want = SFL_ERR_BIT(SFL_ERR_AXI_RD_ERR) | SFL_ERR_BIT(SFL_ERR_TAG_CE);
      uint32_t count = tb.read_reg(SFL_CE_TAG_COUNT_OFFSET);
      if (status != want || count != 1) {
        tb.fail(where + ": ERR_STATUS " + hex64(status) + " and CE_TAG_COUNT " + std::to_string(count) +
                " after the read, expected " + hex64(want) + " and 1");
      }
      if (!(record == fetch_error)) {
        tb.fail(where + ": record " + describe(record) + ", expected the failed fetch's " + describe(fetch_error));
      }
    } else if (!fetched) {
      outcome = "hit, the damaged word not found";
      tb.fail(where + ": read after the fill hit, expected a miss behind the uncorrectable tag word");
    } else {
      // The damaged way counted as invalid: the merged writes are lost and the
      // line comes from memory, with the tag error recorded behind the fetch's
      outcome = "lost with its merged writes, fetched again";
      if (response.error || !same_data(response.data, memory)) {
        tb.fail(where + ": read after the lost line with status " + std::to_string(response.error) +
                "\n  expected " + hex_line(memory) + "\n  observed " + hex_line(response.data));
      }
      uint32_t want = SFL_ERR_BIT(SFL_ERR_AXI_RD_ERR) | SFL_ERR_BIT(SFL_ERR_TAG_UE);
      if (status != want) tb.fail(where + ": ERR_STATUS " + hex64(status) + ", expected " + hex64(want));
      Record want_record = fetch_error;
      want_record.info |= SFL_ERR_INFO_OVERFLOW;
      if (!(record == want_record)) {
        tb.fail(where + ": record " + describe(record) + ", expected " + describe(want_record));
      }
      tb.line_dropped(line);
    }
    if (tag_at(tb, set, unsigned(damaged)).ecc != 0) tb.fail(where + ": damaged word left in place");
    occupancy_matches_tags(tb, where);

    // Settled: written back if dirty and dropped, then memory holds its value
    tb.write_reg(SFL_MAINT_ADDR_LO_OFFSET, uint32_t(line));
    tb.write_reg(SFL_MAINT_ADDR_HI_OFFSET, uint32_t(line >> 32));
    run_command(tb, SFL_MAINT_CLEAN_INVAL_ADDR);
    tb.wait_idle();
    tb.line_relearned(line);
    std::printf("%s: way %d, %s\n", where.c_str(), damaged, outcome);
    clear_errors(tb);
  }
  return tb.finish();
}

// ERROR RECORD UNDER TRAFFIC
// Several recorded errors at once keep one of them with OVERFLOW. Under
// traffic, the record is cleared by writing 1 to VALID and refilled by the
// next error, and ERR_STATUS, IRQ_ENABLE and the interrupt follow their rules
// bit by bit.
bool err_record_overflow_traffic(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;

  // Two stray beats and an unknown opcode driven in one cycle on an idle slice
  for (unsigned round = 0; round < 3 && tb.ok(); ++round) {
    std::string where = "same cycle round " + std::to_string(round);
    clear_errors(tb);
    unsigned r_id = unsigned(rng.below(kAxiIds));
    unsigned b_id = unsigned(rng.below(kAxiIds));
    unsigned r_resp = unsigned(rng.below(4));
    unsigned b_resp = unsigned(rng.below(4));
    MeshRequest unknown = mesh_request(rng, uint8_t(4 + rng.below(4)), fresh_line(rng, used), uint8_t(rng.below(16)));
    tb.inject_stray_r(r_id, r_resp);
    tb.inject_stray_b(b_id, b_resp);
    if (round != 1) tb.send(unknown);
    tb.step(40);
    tb.wait_idle();

    std::vector<Record> candidates(2);
    candidates[0].info = info_of(SFL_ERR_AXI_STRAY, (r_resp << SFL_ERR_INFO_RESP_SHIFT) | SFL_ERR_INFO_OVERFLOW);
    candidates[0].id = r_id;
    candidates[1].info = info_of(SFL_ERR_AXI_STRAY, (b_resp << SFL_ERR_INFO_RESP_SHIFT) | SFL_ERR_INFO_CHANNEL_B |
                                                        SFL_ERR_INFO_OVERFLOW);
    candidates[1].id = b_id;
    uint32_t want_status = SFL_ERR_BIT(SFL_ERR_AXI_STRAY);
    if (round != 1) {
      const std::vector<MeshRequest>& sent = tb.unknown_requests();
      if (sent.empty()) {
        tb.fail(where + ": unknown opcode not sent");
        break;
      }
      Record opcode;
      opcode.info = info_of(SFL_ERR_MESH_OPCODE, (uint32_t(unknown.opcode) << SFL_ERR_INFO_OPCODE_SHIFT) |
                                                     SFL_ERR_INFO_OVERFLOW);
      opcode.line_addr = unknown.line_addr;
      opcode.id = sent.back().txn_id;
      candidates.push_back(opcode);
      want_status |= SFL_ERR_BIT(SFL_ERR_MESH_OPCODE);
    }
    Record seen = read_record(tb);
    if (std::find(candidates.begin(), candidates.end(), seen) == candidates.end()) {
      std::string text = where + ": record " + describe(seen) + ", expected one of";
      for (const Record& c : candidates) text += "\n  " + describe(c);
      tb.fail(text);
    }
    check_reg(tb, where + ": ERR_STATUS", SFL_ERR_STATUS_OFFSET, want_status);
    expect_irq(tb, true, where);
    std::printf("%s: %zu errors, record of type %u with OVERFLOW\n", where.c_str(), candidates.size(),
                unsigned((seen.info & SFL_ERR_INFO_TYPE_MASK) >> SFL_ERR_INFO_TYPE_SHIFT));
  }
  clear_errors(tb);

  // Unknown opcodes beside four requesters with no error of their own
  add_background(tb, background_lines(rng, used, 500), 0.7);
  tb.step(2000);
  auto send_unknown = [&](const std::string& where) {
    MeshRequest request = mesh_request(rng, uint8_t(4 + rng.below(4)), fresh_line(rng, used), uint8_t(rng.below(16)));
    size_t before = tb.unknown_requests().size();
    tb.rsp_log.clear();
    tb.keep_logs = true;
    tb.send(request);
    wait_for(tb, [&] { return tb.unknown_requests().size() > before; }, 20000, where + ": unknown opcode accepted");
    Record record;
    if (tb.unknown_requests().size() > before) {
      const MeshRequest& sent = tb.unknown_requests().back();
      wait_for(tb, [&] {
        return std::any_of(tb.rsp_log.begin(), tb.rsp_log.end(),
                           [&](const MeshResponse& response) { return response.txn_id == sent.txn_id; });
      }, 20000, where + ": completion of the unknown opcode");
      tb.keep_logs = false;
      tb.step(30);
      record.info = info_of(SFL_ERR_MESH_OPCODE, uint32_t(sent.opcode) << SFL_ERR_INFO_OPCODE_SHIFT);
      record.line_addr = sent.line_addr;
      record.id = sent.txn_id;
    }
    tb.keep_logs = false;
    return record;
  };
  for (unsigned round = 0; round < 8 && tb.ok(); ++round) {
    std::string where = "traffic round " + std::to_string(round);
    tb.step(200 + unsigned(rng.below(800)));
    Record first = send_unknown(where + ", first");
    expect_record(tb, where + ": first error", first);
    send_unknown(where + ", second");
    Record overflowed = first;
    overflowed.info |= SFL_ERR_INFO_OVERFLOW;
    expect_record(tb, where + ": second error", overflowed);

    // A write of 0 changes nothing, a write of 1 clears record and overflow
    tb.write_reg(SFL_ERR_INFO_OFFSET, SFL_ERR_INFO_OVERFLOW | SFL_ERR_INFO_MULTIPLE);
    expect_record(tb, where + ": after writing 0 to VALID", overflowed);
    // The record is cleared as a whole, its address, set and ID included
    tb.write_reg(SFL_ERR_INFO_OFFSET, SFL_ERR_INFO_VALID);
    expect_record(tb, where + ": after the clear", Record());

    // ERR_STATUS clears bit by bit, and the interrupt follows its enable
    uint32_t bit = SFL_ERR_BIT(SFL_ERR_MESH_OPCODE);
    check_reg(tb, where + ": ERR_STATUS", SFL_ERR_STATUS_OFFSET, bit);
    tb.write_reg(SFL_ERR_STATUS_OFFSET, SFL_ERR_STATUS_MASK & ~bit);
    check_reg(tb, where + ": ERR_STATUS after clearing other bits", SFL_ERR_STATUS_OFFSET, bit);
    expect_irq(tb, true, where);
    tb.write_reg(SFL_IRQ_ENABLE_OFFSET, SFL_IRQ_ENABLE_RESET & ~bit);
    expect_irq(tb, false, where + ", its enable cleared");
    tb.write_reg(SFL_IRQ_ENABLE_OFFSET, SFL_IRQ_ENABLE_RESET);
    expect_irq(tb, true, where + ", its enable set again");
    tb.write_reg(SFL_ERR_STATUS_OFFSET, bit, round % 2 ? 0x2 : 0xf);
    check_reg(tb, where + ": ERR_STATUS after clearing its bit", SFL_ERR_STATUS_OFFSET, 0);
    expect_irq(tb, false, where + ", cleared");

    // The next error fills the record afresh
    Record third = send_unknown(where + ", third");
    expect_record(tb, where + ": error after the clear", third);
    tb.write_reg(SFL_ERR_INFO_OFFSET, SFL_ERR_INFO_VALID);
    tb.write_reg(SFL_ERR_STATUS_OFFSET, SFL_ERR_STATUS_MASK);
  }
  stop_background(tb);
  tb.wait_idle(200000);
  check_reg(tb, "ERR_STATUS after the traffic", SFL_ERR_STATUS_OFFSET, 0);
  check_reg(tb, "ERR_INFO after the traffic", SFL_ERR_INFO_OFFSET, 0);
  return tb.finish();
}

// APB UNDER TRAFFIC
struct RegClass {
  uint32_t addr;
  const char* name;
  uint32_t writable;  // RW bits, 0 for a register whose fields are all read-only
  uint32_t reset;
};

bool mapped(uint32_t addr) {
  if (addr & 3) return false;
  if (addr <= SFL_WAY_STATUS_OFFSET) return true;
  if (addr >= SFL_MAINT_CMD_OFFSET && addr <= SFL_MAINT_STATUS_OFFSET) return true;
  if (addr >= SFL_ERR_STATUS_OFFSET && addr <= SFL_ERR_ID_OFFSET) return true;
  if (addr >= SFL_CE_TAG_COUNT_OFFSET && addr <= SFL_SAMPLER_DROPS_OFFSET) return true;
  if (addr >= SFL_WAY_MASK_OFFSET(0) && addr <= SFL_QUOTA_OFFSET(15)) return true;
  return addr >= SFL_OCCUPANCY_OFFSET(0) && addr <= SFL_DUEL_SEL_OFFSET(15);
}

uint32_t lane_mask(uint8_t strobe) {
  uint32_t mask = 0;
  for (unsigned lane = 0; lane < 4; ++lane) {
    if ((strobe >> lane) & 1) mask |= 0xffu << (8 * lane);
  }
  return mask;
}

// Every word address is read, every unmapped and unaligned address is written,
// every read-only register is written, and every read-write register takes
// random values under random byte lanes, all beside four requesters.
// Maintenance commands are refused while their class runs.
bool apb_sweep_under_traffic(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;
  auto lines = background_lines(rng, used, 600);
  add_background(tb, lines, 0.7);
  tb.step(1500);

  std::vector<RegClass> rw = {
      {SFL_POLICY_OFFSET, "POLICY", 0x1f7, SFL_POLICY_RESET},
      {SFL_PART_GROUP_OFFSET, "PART_GROUP", 0xffffffff, SFL_PART_GROUP_RESET},
      {SFL_PRED_RESET_VALUE_OFFSET, "PRED_RESET_VALUE", SFL_PRED_RESET_VALUE_MASK, SFL_PRED_RESET_VALUE_RESET},
      {SFL_MAINT_ADDR_LO_OFFSET, "MAINT_ADDR_LO", 0xffffffff, 0},
      {SFL_MAINT_ADDR_HI_OFFSET, "MAINT_ADDR_HI", SFL_MAINT_ADDR_HI_MASK, 0},
      {SFL_MAINT_ARG_OFFSET, "MAINT_ARG",
       (set_bits() == 11 ? 0x7ffu : 0xffu) | SFL_MAINT_ARG_WAY_MASK | SFL_MAINT_ARG_GROUP_MASK, 0},
      {SFL_IRQ_ENABLE_OFFSET, "IRQ_ENABLE", SFL_ERR_STATUS_MASK, SFL_IRQ_ENABLE_RESET},
      {SFL_SAMPLER_INTERVAL_OFFSET, "SAMPLER_INTERVAL", 0xffffffff, 0},
      {SFL_SCRUB_INTERVAL_OFFSET, "SCRUB_INTERVAL", 0xffffffff, 0},
  };
  for (unsigned p = 0; p < kPartitions; ++p) {
    rw.push_back({SFL_WAY_MASK_OFFSET(p), "WAY_MASK", SFL_WAY_MASK_MASK, SFL_WAY_MASK_RESET});
    rw.push_back({SFL_QUOTA_OFFSET(p), "QUOTA", 0xffffffff, SFL_QUOTA_RESET});
  }
  std::vector<uint32_t> read_only = {SFL_ID_OFFSET,          SFL_PARAMS_OFFSET,      SFL_SAMPLER_KEY_OFFSET,
                                     SFL_WAY_STATUS_OFFSET,  SFL_ERR_ADDR_LO_OFFSET, SFL_ERR_ADDR_HI_OFFSET,
                                     SFL_ERR_SET_OFFSET,     SFL_ERR_ID_OFFSET,      SFL_SAMPLER_DROPS_OFFSET};
  for (unsigned p = 0; p < kPartitions; ++p) {
    read_only.push_back(SFL_OCCUPANCY_OFFSET(p));
    read_only.push_back(SFL_MISS_COUNT_OFFSET(p));
    read_only.push_back(SFL_DUEL_SEL_OFFSET(p));
  }
  uint32_t params = set_bits() == 11 ? SFL_PARAMS_RESET_2048 : SFL_PARAMS_RESET_256;

  // Every word address read, the unmapped ones written with ones as well
  unsigned unmapped = 0;
  for (uint32_t addr = 0; addr < 0x1000 && tb.ok(); addr += 4) {
    bool slverr = false;
    tb.read_reg(addr, &slverr);
    if (slverr == mapped(addr)) {
      tb.fail("read of " + hex64(addr) + (slverr ? " with" : " without") + " PSLVERR under traffic");
    }
    if (!mapped(addr)) {
      ++unmapped;
      if (tb.write_reg(addr, 0xffffffff, uint8_t(1 + rng.below(15)))) {
        tb.fail("write of unmapped " + hex64(addr) + " without PSLVERR");
      }
    }
  }

  // Unaligned offsets of every mapped register, read and written
  for (uint32_t addr = 0; addr < 0x1000 && tb.ok(); addr += 4) {
    if (!mapped(addr)) continue;
    for (uint32_t offset = 1; offset < 4; ++offset) {
      bool slverr = false;
      tb.read_reg(addr + offset, &slverr);
      if (!slverr) tb.fail("read of unaligned " + hex64(addr + offset) + " without PSLVERR");
      if (tb.write_reg(addr + offset, 0xffffffff)) {
        tb.fail("write of unaligned " + hex64(addr + offset) + " without PSLVERR");
      }
    }
  }

  // Read-only registers refuse writes and keep their value
  for (uint32_t addr : read_only) {
    if (tb.write_reg(addr, uint32_t(rng.next()), uint8_t(1 + rng.below(15)))) {
      tb.fail("write of read-only " + hex64(addr) + " without PSLVERR");
    }
  }

  // None of those accesses had an effect
  for (const RegClass& reg : rw) check_reg(tb, std::string(reg.name) + " after refused writes", reg.addr, reg.reset);
  check_reg(tb, "ID after refused writes", SFL_ID_OFFSET, SFL_ID_RESET);
  check_reg(tb, "PARAMS after refused writes", SFL_PARAMS_OFFSET, params);
  check_reg(tb, "STATUS after refused writes", SFL_STATUS_OFFSET, SFL_STATUS_INIT_DONE);
  check_reg(tb, "SAMPLER_KEY after refused writes", SFL_SAMPLER_KEY_OFFSET, 0);
  check_reg(tb, "WAY_STATUS after refused writes", SFL_WAY_STATUS_OFFSET, 0);
  check_reg(tb, "MAINT_CMD after refused writes", SFL_MAINT_CMD_OFFSET, 0);
  check_reg(tb, "MAINT_STATUS after refused writes", SFL_MAINT_STATUS_OFFSET, 0);
  check_reg(tb, "ERR_STATUS after refused writes", SFL_ERR_STATUS_OFFSET, 0);
  check_reg(tb, "ERR_INFO after refused writes", SFL_ERR_INFO_OFFSET, 0);
  check_reg(tb, "ERR_ADDR_LO after refused writes", SFL_ERR_ADDR_LO_OFFSET, 0);
  check_reg(tb, "ERR_ID after refused writes", SFL_ERR_ID_OFFSET, 0);

  // Read-write registers under random byte lanes, reserved bits read 0
  // Each expected value follows from the reset value and the writes since.
  // Every register is read again after each pass, so a write that changes
  // another register is found too.
  unsigned lane_writes = 0;
  unsigned kept_lanes = 0;  // writes that left a writable lane to the shadow
  unsigned pass_reads = 0;
  std::vector<uint32_t> shadow;
  for (const RegClass& reg : rw) shadow.push_back(reg.reset);
  for (unsigned pass = 0; pass < 4 && tb.ok(); ++pass) {
    for (size_t i = 0; i < rw.size(); ++i) {
      const RegClass& reg = rw[i];
      uint32_t value = uint32_t(rng.next());
      uint8_t strobe = uint8_t(rng.below(16));
      if (!tb.write_reg(reg.addr, value, strobe)) {
        tb.fail(std::string(reg.name) + " write with PSLVERR");
      }
      uint32_t lanes = lane_mask(strobe);
      if (reg.writable & ~lanes) ++kept_lanes;
      shadow[i] = ((shadow[i] & ~lanes) | (value & lanes)) & reg.writable;
      check_reg(tb, std::string(reg.name) + " after a write of " + hex64(value) + " under lanes " +
                        hex64(strobe), reg.addr, shadow[i]);
      ++lane_writes;
    }
    for (size_t i = 0; i < rw.size(); ++i) {
      check_reg(tb, std::string(rw[i].name) + " after byte-lane pass " + std::to_string(pass), rw[i].addr,
                shadow[i]);
      ++pass_reads;
    }
  }
  if (tb.ok() && (lane_writes != 4 * rw.size() || pass_reads != 4 * rw.size() || kept_lanes == 0)) {
    tb.fail("the byte-lane check ran " + std::to_string(lane_writes) + " writes and " +
            std::to_string(pass_reads) + " reads with " + std::to_string(kept_lanes) +
            " kept lanes, for " + std::to_string(rw.size()) + " registers in 4 passes");
  }
  for (const RegClass& reg : rw) tb.write_reg(reg.addr, reg.reset);
  for (const RegClass& reg : rw) check_reg(tb, std::string(reg.name) + " restored", reg.addr, reg.reset);

  // Write-1-to-clear and write-only registers take any value without PSLVERR
  const uint32_t clear_on_write[] = {SFL_STATUS_OFFSET, SFL_MAINT_STATUS_OFFSET, SFL_ERR_STATUS_OFFSET,
                                     SFL_ERR_INFO_OFFSET, SFL_CE_TAG_COUNT_OFFSET, SFL_CE_DATA_COUNT_OFFSET};
  for (uint32_t addr : clear_on_write) {
    if (!tb.write_reg(addr, 0xffffffff)) tb.fail("write of " + hex64(addr) + " with PSLVERR");
  }
  check_reg(tb, "STATUS after writing ones", SFL_STATUS_OFFSET, SFL_STATUS_INIT_DONE);
  check_reg(tb, "MAINT_STATUS after writing ones", SFL_MAINT_STATUS_OFFSET, 0);
  check_reg(tb, "ERR_STATUS after writing ones", SFL_ERR_STATUS_OFFSET, 0);
  check_reg(tb, "COMMIT reads 0", SFL_COMMIT_OFFSET, 0);

  // A second commit while one is pending merges into it, so the pending bit
  // is clear 8 cycles after the second write either way
  tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  tb.step(7);
  check_reg(tb, "STATUS after two commits back to back", SFL_STATUS_OFFSET, SFL_STATUS_INIT_DONE);

  // A MAINT_CMD write without lane 0 starts nothing
  tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_CLEAN_ALL, 0xe);
  check_reg(tb, "MAINT_STATUS after a MAINT_CMD write without lane 0", SFL_MAINT_STATUS_OFFSET, 0);
  check_reg(tb, "MAINT_CMD after a write without lane 0", SFL_MAINT_CMD_OFFSET, 0);

  // A whole-slice clean runs. Every other cache command and every reserved
  // code is refused while it runs, and a predictor command runs beside it.
  tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_CLEAN_ALL);
  check_reg(tb, "MAINT_STATUS after CLEAN_ALL", SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_CACHE_BUSY);
  unsigned refusals = 0;
  for (uint32_t code = 0; code < 16 && tb.ok(); ++code) {
    if (predictor_class(code)) continue;
    tb.write_reg(SFL_MAINT_CMD_OFFSET, code);
    uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    if (status != (SFL_MAINT_STATUS_CACHE_BUSY | SFL_MAINT_STATUS_REFUSED)) {
      tb.fail("MAINT_STATUS " + hex64(status) + " after code " + hex64(code) + " during CLEAN_ALL");
    }
    check_reg(tb, "MAINT_CMD after a refused code " + hex64(code), SFL_MAINT_CMD_OFFSET, SFL_MAINT_CLEAN_ALL);
    tb.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_REFUSED);
    ++refusals;
  }
  uint32_t key = tb.read_reg(SFL_SAMPLER_KEY_OFFSET);
  tb.write_reg(SFL_MAINT_ARG_OFFSET, 2u << SFL_MAINT_ARG_GROUP_SHIFT);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_PRED_FLUSH);
  check_reg(tb, "MAINT_STATUS with both classes busy", SFL_MAINT_STATUS_OFFSET,
            SFL_MAINT_STATUS_CACHE_BUSY | SFL_MAINT_STATUS_PRED_BUSY);
  check_reg(tb, "MAINT_CMD after PRED_FLUSH", SFL_MAINT_CMD_OFFSET, SFL_MAINT_PRED_FLUSH);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_SAMPLER_ROTATE);
  uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
  if (status != (SFL_MAINT_STATUS_CACHE_BUSY | SFL_MAINT_STATUS_PRED_BUSY | SFL_MAINT_STATUS_REFUSED)) {
    tb.fail("MAINT_STATUS " + hex64(status) + " after SAMPLER_ROTATE while PRED_FLUSH runs");
  }
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_REFUSED);
  wait_for(tb, [&] {
    tb.step(64);
    return (tb.read_reg(SFL_MAINT_STATUS_OFFSET) &
            (SFL_MAINT_STATUS_CACHE_BUSY | SFL_MAINT_STATUS_PRED_BUSY)) == 0;
  }, 400000, "CLEAN_ALL and PRED_FLUSH done");
  check_reg(tb, "MAINT_STATUS after both commands", SFL_MAINT_STATUS_OFFSET,
            SFL_MAINT_STATUS_CACHE_DONE | SFL_MAINT_STATUS_PRED_DONE);
  check_reg(tb, "SAMPLER_KEY after the refused rotation", SFL_SAMPLER_KEY_OFFSET, key);
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, 0xffffffff);

  stop_background(tb);
  tb.wait_idle(200000);
  check_reg(tb, "ERR_STATUS after the traffic", SFL_ERR_STATUS_OFFSET, 0);
  std::printf("apb: %u unmapped words, %zu read-only registers, %u lane writes (%u keeping a lane), %u reads "
              "after passes, %u refusals, %llu requests\n",
              unmapped, read_only.size(), lane_writes, kept_lanes, pass_reads, refusals,
              (unsigned long long)tb.accepted());
  return tb.finish();
}

// RESET DURING MAINTENANCE
// Every command is written under traffic and the slice is reset while it
// runs. The first cycle after reset shows every maintenance register at its
// reset value, a command during the sweep is refused, and afterwards the same
// command is accepted and completes.
bool reset_mid_maint(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;
  auto lines = background_lines(rng, used, 500);
  add_background(tb, lines, 0.6);

  for (uint32_t code = SFL_MAINT_CLEAN_ADDR; code <= SFL_MAINT_SAMPLER_ROTATE && tb.ok(); ++code) {
    std::string where = "command " + hex64(code);
    tb.step(1500 + unsigned(rng.below(1500)));
    uint64_t line = (*lines)[rng.below(lines->size())];
    unsigned way = unsigned(rng.below(kWays));
    bool walk = code == SFL_MAINT_CLEAN_ALL || code == SFL_MAINT_INVAL_ALL || code == SFL_MAINT_CLEAN_INVAL_ALL ||
                code == SFL_MAINT_WAY_DISABLE;
    bool drops = code == SFL_MAINT_INVAL_ADDR || code == SFL_MAINT_INVAL_SETWAY || code == SFL_MAINT_INVAL_ALL;
    bool line_clean = code == SFL_MAINT_CLEAN_ADDR || code == SFL_MAINT_CLEAN_INVAL_ADDR ||
                      code == SFL_MAINT_CLEAN_SETWAY || code == SFL_MAINT_CLEAN_INVAL_SETWAY;

    // A clean of one line is aimed at a dirty resident line whose B is held,
    // so that it is still waiting when the reset comes
    bool held = false;
    if (line_clean) {
      for (unsigned probe = 0; probe < 200 && !held; ++probe) {
        uint64_t candidate = (*lines)[rng.below(lines->size())];
        for (unsigned w = 0; w < kWays && !held; ++w) {
          TagView view = tag_at(tb, set_of(candidate), w);
          if (view.valid && view.dirty && view.ecc == 0 && view.line_addr == candidate) {
            line = candidate;
            way = w;
            held = true;
          }
        }
      }
      if (held) tb.hold_write(line);
    }
    uint32_t arg = setway_arg(set_of(line), way) | (uint32_t(rng.below(4)) << SFL_MAINT_ARG_GROUP_SHIFT);

    // An enable needs a disabled way, so the way is disabled first
    if (code == SFL_MAINT_WAY_ENABLE) {
      tb.write_reg(SFL_MAINT_ARG_OFFSET, arg);
      if (!run_command(tb, SFL_MAINT_WAY_DISABLE)) break;
      check_reg(tb, where + ": WAY_STATUS before the enable", SFL_WAY_STATUS_OFFSET, 1u << way);
    }

    // Dirty data dropped by an invalidate leaves every line open until the reset
    if (drops) {
      for (uint64_t each : *lines) tb.checker().line_unknown(each);
    }
    tb.write_reg(SFL_MAINT_ADDR_LO_OFFSET, uint32_t(line));
    tb.write_reg(SFL_MAINT_ADDR_HI_OFFSET, uint32_t(line >> 32));
    tb.write_reg(SFL_MAINT_ARG_OFFSET, arg);
    tb.write_reg(SFL_MAINT_STATUS_OFFSET, 0xffffffff);
    tb.write_reg(SFL_MAINT_CMD_OFFSET, code);

    // A walk visits every set, so it is still running a quarter of the set
    // count of cycles in, and a held clean waits for its B. A predictor flush writes 512 entries,
    // though the specification gives it no least duration. Any other command
    // may end within a few cycles, so the reset follows its write at once.
    std::string when = "in the cycle after the write";
    bool flush = code == SFL_MAINT_PRED_FLUSH;
    if (walk || held || flush) {
      uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
      if (!flush && status != busy_bit(code)) {
        tb.fail(where + ": MAINT_STATUS " + hex64(status) + " just after the command write");
      }
      unsigned wait = walk ? 20 + unsigned(rng.below(set_count() / 4)) : flush ? 10 + unsigned(rng.below(100))
                                                                            : 100 + unsigned(rng.below(400));
      tb.step(wait);
      status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
      bool running = status & busy_bit(code);
      if (!running && !flush) tb.fail(where + ": MAINT_STATUS " + hex64(status) + ", done early");
      when = running ? "while it ran" : "after it ended";
    } else {
      unsigned wait = unsigned(rng.below(3));
      tb.step(wait);
      if (wait) when = std::to_string(wait + 1) + " cycles after the write";
    }

    tb.reset(1 + unsigned(rng.below(8)), true);
    if (held) tb.release_write(line);
    check_reg(tb, where + ": STATUS in the first cycle after reset", SFL_STATUS_OFFSET, 0);
    check_reg(tb, where + ": MAINT_STATUS after reset", SFL_MAINT_STATUS_OFFSET, 0);
    check_reg(tb, where + ": MAINT_CMD after reset", SFL_MAINT_CMD_OFFSET, 0);
    check_reg(tb, where + ": MAINT_ARG after reset", SFL_MAINT_ARG_OFFSET, 0);
    check_reg(tb, where + ": MAINT_ADDR_LO after reset", SFL_MAINT_ADDR_LO_OFFSET, 0);
    check_reg(tb, where + ": MAINT_ADDR_HI after reset", SFL_MAINT_ADDR_HI_OFFSET, 0);
    check_reg(tb, where + ": WAY_STATUS after reset", SFL_WAY_STATUS_OFFSET, 0);
    check_reg(tb, where + ": SAMPLER_KEY after reset", SFL_SAMPLER_KEY_OFFSET, 0);
    check_reg(tb, where + ": ERR_STATUS after reset", SFL_ERR_STATUS_OFFSET, 0);
    check_reg(tb, where + ": ERR_INFO after reset", SFL_ERR_INFO_OFFSET, 0);
    check_reg(tb, where + ": OCCUPANCY[0] after reset", SFL_OCCUPANCY_OFFSET(0), 0);
    if (tb.irq()) tb.fail(where + ": slice_irq high after reset");

    // Refused during the sweep, whatever class
    tb.write_reg(SFL_MAINT_CMD_OFFSET, code);
    check_reg(tb, where + ": MAINT_STATUS after a command during the sweep", SFL_MAINT_STATUS_OFFSET,
              SFL_MAINT_STATUS_REFUSED);
    check_reg(tb, where + ": MAINT_CMD after the refused command", SFL_MAINT_CMD_OFFSET, 0);
    tb.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_REFUSED);
    if (!tb.wait_init()) break;
    check_reg(tb, where + ": WAY_STATUS after the sweep", SFL_WAY_STATUS_OFFSET, 0);

    // The same command again. One that drops dirty data runs with traffic
    // stopped, so the checker learns exactly which lines it dropped.
    if (drops) {
      stop_background(tb);
      if (!tb.wait_idle(200000)) break;
    }
    TagView target;
    if (code == SFL_MAINT_INVAL_SETWAY) target = tag_at(tb, set_of(line), way);
    tb.write_reg(SFL_MAINT_ADDR_LO_OFFSET, uint32_t(line));
    tb.write_reg(SFL_MAINT_ADDR_HI_OFFSET, uint32_t(line >> 32));
    tb.write_reg(SFL_MAINT_ARG_OFFSET, arg);
    if (!run_command(tb, code)) break;
    check_reg(tb, where + ": MAINT_CMD after the command", SFL_MAINT_CMD_OFFSET, code);
    uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    if (status != done_bit(code)) tb.fail(where + ": MAINT_STATUS " + hex64(status) + " after the command");
    if (code == SFL_MAINT_INVAL_ADDR) tb.line_dropped(line);
    if (code == SFL_MAINT_INVAL_SETWAY && target.valid && target.ecc == 0) tb.line_dropped(target.line_addr);
    if (code == SFL_MAINT_INVAL_ALL) {
      for (uint64_t each : *lines) tb.line_dropped(each);
      if (tb.check_occupancy() != 0) tb.fail(where + ": valid lines left after INVAL_ALL");
    }
    if (code == SFL_MAINT_WAY_DISABLE) {
      check_reg(tb, where + ": WAY_STATUS after the disable", SFL_WAY_STATUS_OFFSET, 1u << way);
      tb.write_reg(SFL_MAINT_ARG_OFFSET, arg);
      run_command(tb, SFL_MAINT_WAY_ENABLE);
    }
    check_reg(tb, where + ": WAY_STATUS at the end", SFL_WAY_STATUS_OFFSET, 0);
    if (code == SFL_MAINT_SAMPLER_ROTATE) check_reg(tb, where + ": SAMPLER_KEY", SFL_SAMPLER_KEY_OFFSET, 1);
    if (drops) start_background(tb);
    std::printf("%s: reset %s, then completed at cycle %llu\n", where.c_str(), when.c_str(),
                (unsigned long long)tb.cycle());
  }
  stop_background(tb);
  tb.wait_idle(200000);
  check_reg(tb, "ERR_STATUS after the traffic", SFL_ERR_STATUS_OFFSET, 0);
  tb.check_occupancy();

  // A second reset during the initialization sweep, or while the credits of
  // its end are being returned, with the scrubber and sampler rotation on.
  // The sweep starts again, meets its bound, and exactly 32 credits of each
  // kind come back. A commit written during the sweep takes effect.
  for (unsigned round = 0; round < 4 && tb.ok(); ++round) {
    std::string where = "reset round " + std::to_string(round);
    tb.write_reg(SFL_SCRUB_INTERVAL_OFFSET, 1);
    tb.write_reg(SFL_SAMPLER_INTERVAL_OFFSET, 50);
    tb.reset(1 + unsigned(rng.below(4)), false);
    bool during_credits = round % 2 == 1;
    if (during_credits) {
      wait_for(tb, [&] { return (tb.read_reg(SFL_STATUS_OFFSET) & SFL_STATUS_INIT_DONE) != 0; }, 6000,
               where + ": STATUS.INIT_DONE");
      tb.step(unsigned(rng.below(24)));
    } else {
      tb.step(unsigned(rng.below(2000)));
    }
    tb.reset(1 + unsigned(rng.below(4)), false);
    check_reg(tb, where + ": STATUS after the second reset", SFL_STATUS_OFFSET, 0);
    check_reg(tb, where + ": SCRUB_INTERVAL after the second reset", SFL_SCRUB_INTERVAL_OFFSET, 0);
    check_reg(tb, where + ": SAMPLER_INTERVAL after the second reset", SFL_SAMPLER_INTERVAL_OFFSET, 0);

    // A commit during the sweep is carried out normally: partition 9 may then
    // hold no line, so its write after the sweep is written through
    const uint8_t through = 9;
    if (!during_credits) {
      tb.write_reg(SFL_QUOTA_OFFSET(through), 0);
      tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
      tb.step(7);
      check_reg(tb, where + ": STATUS after a commit during the sweep", SFL_STATUS_OFFSET, 0);
    }
    if (!tb.wait_init()) break;
    if (!during_credits) {
      uint64_t writes = tb.aw_count();
      tb.send(mesh_request(rng, kOpWriteFull, fresh_line(rng, used), through));
      tb.wait_idle();
      check_reg(tb, where + ": OCCUPANCY[9] after its write", SFL_OCCUPANCY_OFFSET(through), 0);
      if (tb.aw_count() != writes + 1) tb.fail(where + ": the write of partition 9 was not written through");
      tb.write_reg(SFL_QUOTA_OFFSET(through), SFL_QUOTA_RESET);
      tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
    }
    tb.step(200);
    if (tb.req_credits() != kRequestCredits || tb.wdata_credits() != kWriteDataCredits) {
      tb.fail(where + ": " + std::to_string(tb.req_credits()) + " request and " +
              std::to_string(tb.wdata_credits()) + " write-data credits after the sweep");
    }
    check_reg(tb, where + ": SAMPLER_KEY after the sweep", SFL_SAMPLER_KEY_OFFSET, 0);
    check_reg(tb, where + ": MAINT_STATUS after the sweep", SFL_MAINT_STATUS_OFFSET, 0);
    std::printf("%s: reset %s, then the sweep and 32 credits of each kind\n", where.c_str(),
                during_credits ? "while the credits were returned" : "during the sweep");
  }
  start_background(tb);
  tb.step(3000);
  stop_background(tb);
  tb.wait_idle(200000);
  return tb.finish();
}

// WRITE ERRORS DURING WALKS
// An error B on a write-back of a way flush-and-disable, and on a traffic
// write-through while a whole-slice clean walks with that way disabled, each
// set MAINT_STATUS.WB_ERROR and are recorded, and the command still
// completes. The bit clears when the next cache command is accepted and by
// writing 1, and an error B with no clean running leaves it clear.
bool err_wb_error_during_walks(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;

  // Partition 9 may hold no line, so each of its writes is a write-through
  const uint8_t through = 9;
  tb.write_reg(SFL_QUOTA_OFFSET(through), 0);
  tb.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  tb.step(8);
  add_background(tb, background_lines(rng, used, 3000), 0.6);
  tb.step(6000);

  // Expected WB_ERROR from the error B responses around a command. A B
  // reaches the bit two cycles after its handshake, so an error B from the
  // cycle before the access phase of the command write on sets it, and one
  // the latest busy poll could see must have set it.
  auto wb_error_rule = [&](uint64_t written, uint64_t last_busy, size_t errors_from, bool seen,
                           const std::string& where) {
    bool required = false;
    bool allowed = false;
    for (size_t i = errors_from; i < tb.axi_errors().size(); ++i) {
      const TopTb::AxiError& error = tb.axi_errors()[i];
      if (!error.write || error.cycle + 1 < written) continue;
      allowed = true;
      required = required || error.cycle + 2 <= last_busy;
    }
    if (seen ? !allowed : required) {
      tb.fail(where + ": MAINT_STATUS.WB_ERROR " + (seen ? "set" : "clear") + " against the error B responses");
    }
  };

  // A dirty line in the way to disable, with an error on its next B
  // Invalid ways fill lowest first, so the search starts among the low ways
  unsigned way = unsigned(rng.below(4));
  uint64_t victim = 0;
  for (unsigned tried = 0; tried < kWays && !victim; ++tried, way = (way + 1) % kWays) {
    for (unsigned set = 0; set < set_count() && !victim; ++set) {
      TagView view = tag_at(tb, set, way);
      if (view.valid && view.dirty && view.ecc == 0) victim = view.line_addr;
    }
    if (victim) break;
  }
  if (!victim) {
    tb.fail("no dirty line in way " + std::to_string(way) + " after the warm-up");
    return tb.finish();
  }
  clear_errors(tb);
  size_t errors_from = tb.axi_errors().size();
  unsigned resp = 1 + unsigned(rng.below(3));
  tb.force_write_error(victim, resp);
  tb.write_reg(SFL_MAINT_ARG_OFFSET, setway_arg(0, way));
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, 0xffffffff);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_WAY_DISABLE);
  uint64_t written = tb.apb_access_cycle();
  uint64_t last_busy = written;
  check_reg(tb, "WAY_STATUS just after WAY_DISABLE", SFL_WAY_STATUS_OFFSET,
            SFL_WAY_STATUS_DISABLING | (way << SFL_WAY_STATUS_DISABLING_WAY_SHIFT));
  auto poll_done = [&] {
    tb.step(16);
    uint32_t polled = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    if (polled & SFL_MAINT_STATUS_CACHE_BUSY) last_busy = tb.apb_access_cycle();
    return (polled & SFL_MAINT_STATUS_CACHE_DONE) != 0;
  };
  wait_for(tb, poll_done, 200000, "WAY_DISABLE done");
  uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
  wb_error_rule(written, last_busy, errors_from, status & SFL_MAINT_STATUS_WB_ERROR, "WAY_DISABLE");
  check_reg(tb, "WAY_STATUS after WAY_DISABLE", SFL_WAY_STATUS_OFFSET, 1u << way);
  // A copy, because the list grows while the case runs on
  bool victim_error_seen = false;
  TopTb::AxiError victim_error;
  for (size_t i = errors_from; i < tb.axi_errors().size(); ++i) {
    if (tb.axi_errors()[i].write && tb.axi_errors()[i].line_addr == victim) {
      victim_error = tb.axi_errors()[i];
      victim_error_seen = true;
    }
  }
  if (!victim_error_seen) {
    tb.fail("dirty line " + hex64(victim) + " of the disabled way got no write error");
  } else {
    Record record;
    record.info = info_of(SFL_ERR_AXI_WR_ERR, resp << SFL_ERR_INFO_RESP_SHIFT);
    record.line_addr = victim;
    record.id = victim_error.id;
    expect_record(tb, "error B of the disable's write-back", record);
    check_reg(tb, "ERR_STATUS after the disable", SFL_ERR_STATUS_OFFSET, SFL_ERR_BIT(SFL_ERR_AXI_WR_ERR));
    std::printf("WAY_DISABLE of way %u: error B of line %s %llu cycles after the command write, WB_ERROR %s\n",
                way, hex64(victim).c_str(), (unsigned long long)(victim_error.cycle - written),
                (status & SFL_MAINT_STATUS_WB_ERROR) ? "set" : "clear");
  }

  // WB_ERROR stays through a write of CACHE_DONE alone, then clears when the
  // next cache command is accepted
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_CACHE_DONE);
  status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
  if ((status & SFL_MAINT_STATUS_WB_ERROR) == 0) {
    tb.fail("MAINT_STATUS " + hex64(status) + " after writing CACHE_DONE alone, WB_ERROR lost");
  }
  clear_errors(tb);

  // A whole-slice clean with the way disabled, and a write-through that gets
  // an error B while it walks
  errors_from = tb.axi_errors().size();
  uint64_t line = fresh_line(rng, used);
  resp = 1 + unsigned(rng.below(3));
  tb.force_write_error(line, resp);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_CLEAN_ALL);
  written = tb.apb_access_cycle();
  last_busy = written;
  status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
  if (status & SFL_MAINT_STATUS_CACHE_BUSY) last_busy = tb.apb_access_cycle();
  if (status & SFL_MAINT_STATUS_WB_ERROR) {
    tb.fail("MAINT_STATUS " + hex64(status) + " just after CLEAN_ALL was accepted, WB_ERROR not cleared");
  }
  tb.step(2000);
  MeshRequest request = mesh_request(rng, kOpWriteFull, line, through);
  tb.send(request);
  wait_for(tb, poll_done, 400000, "CLEAN_ALL done");
  uint64_t done = tb.cycle();
  status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
  wb_error_rule(written, last_busy, errors_from, status & SFL_MAINT_STATUS_WB_ERROR, "CLEAN_ALL");
  bool through_error_seen = false;
  TopTb::AxiError through_error;
  for (size_t i = errors_from; i < tb.axi_errors().size(); ++i) {
    if (tb.axi_errors()[i].write && tb.axi_errors()[i].line_addr == line) {
      through_error = tb.axi_errors()[i];
      through_error_seen = true;
    }
  }
  if (!through_error_seen) {
    tb.fail("write-through of line " + hex64(line) + " got no write error");
  } else {
    if (!(status & SFL_MAINT_STATUS_WB_ERROR)) {
      tb.fail("MAINT_STATUS " + hex64(status) + " after CLEAN_ALL, with an error B on a write-through " +
              std::to_string(through_error.cycle - written) + " cycles after the command write");
    }
    Record record;
    record.info = info_of(SFL_ERR_AXI_WR_ERR, resp << SFL_ERR_INFO_RESP_SHIFT);
    record.line_addr = line;
    record.id = through_error.id;
    expect_record(tb, "error B of the write-through", record);
    std::printf("CLEAN_ALL with way %u disabled: write-through error B %llu cycles in, done after %llu cycles\n",
                way, (unsigned long long)(through_error.cycle - written), (unsigned long long)(done - written));
  }
  check_reg(tb, "WAY_STATUS after CLEAN_ALL", SFL_WAY_STATUS_OFFSET, 1u << way);
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_WB_ERROR);
  check_reg(tb, "MAINT_STATUS after writing 1 to WB_ERROR", SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_CACHE_DONE);
  clear_errors(tb);

  // An error B with no clean running leaves the bit clear
  line = fresh_line(rng, used);
  tb.force_write_error(line, 2);
  tb.send(mesh_request(rng, kOpWriteFull, line, through));
  wait_for(tb, [&] {
    for (const TopTb::AxiError& error : tb.axi_errors()) {
      if (error.write && error.line_addr == line) return true;
    }
    return false;
  }, 20000, "error B of a write-through");
  tb.step(20);
  check_reg(tb, "MAINT_STATUS after an error B with no clean", SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_CACHE_DONE);

  // The way back, and the traffic drained
  tb.write_reg(SFL_MAINT_ARG_OFFSET, setway_arg(0, way));
  run_command(tb, SFL_MAINT_WAY_ENABLE);
  check_reg(tb, "WAY_STATUS after WAY_ENABLE", SFL_WAY_STATUS_OFFSET, 0);
  stop_background(tb);
  tb.wait_idle(200000);
  return tb.finish();
}

// CORRECTED-ERROR COUNTER SATURATION
// Every tag word of a few sets carries a stuck bit, so each access to those
// sets corrects 16 words. CE_TAG_COUNT saturates at 0xFFFF, records nothing,
// raises the interrupt only once TAG_CE is enabled, ignores a write with no
// byte lane and clears on a write of any single lane.
bool err_ce_count_saturation(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  constexpr unsigned kSets = 8;
  constexpr unsigned kRequests = 6000;

  // Sets of 16 resident lines each
  std::set<unsigned> sets;
  while (sets.size() < kSets) sets.insert(unsigned(rng.below(set_count() - 1)));
  auto lines = std::make_shared<std::vector<uint64_t>>();
  std::set<uint64_t> seen;
  for (unsigned set : sets) {
    for (unsigned way = 0; way < kWays; ++way) {
      uint64_t line = 0;
      do {
        line = line_in_set(set, 1 + rng.below((1ull << (kLineAddrBits - set_bits())) - 1));
      } while (!seen.insert(line).second);
      lines->push_back(line);
      tb.send(mesh_request(rng, kOpWriteFull, line, uint8_t(way % 4)));
    }
  }
  tb.wait_idle();
  for (unsigned set : sets) {
    for (unsigned way = 0; way < kWays; ++way) {
      if (!tag_at(tb, set, way).valid) tb.fail("set " + std::to_string(set) + " not full before the stuck bits");
      if (!backdoor::stick_tag_bits(set, way, 1, rng.next())) tb.fail("stick_tag_bits refused");
    }
  }
  clear_errors(tb);
  uint64_t ar_before = tb.ar_count();

  // Hits only, sixteen corrected words each
  for (uint8_t p = 0; p < 4; ++p) {
    Agent agent;
    agent.name = "hits" + std::to_string(p);
    agent.rate = 0.8;
    agent.limit = kRequests / 4;
    agent.generate = [lines, p](Rng& generator, MeshRequest& request) {
      unsigned roll = unsigned(generator.below(4));
      request.opcode = roll < 2 ? kOpRead : roll < 3 ? kOpWriteFull : kOpWritePartial;
      request.line_addr = (*lines)[generator.below(lines->size())];
      request.partition = p;
      request.signature = uint16_t(generator.below(0x1000));
      request.wdata = random_line(generator);
      request.byte_en = request.opcode == kOpWritePartial ? random_byte_en(generator) : kAllBytes;
    };
    tb.add_agent(agent);
  }
  wait_for(tb, [&] { return tb.agents_done() && tb.idle(); }, 2000000, "hit traffic done");
  check_reg(tb, "CE_TAG_COUNT after " + std::to_string(kRequests) + " requests", SFL_CE_TAG_COUNT_OFFSET, 0xffff);
  check_reg(tb, "ERR_STATUS after the corrected words", SFL_ERR_STATUS_OFFSET, SFL_ERR_BIT(SFL_ERR_TAG_CE));
  check_reg(tb, "ERR_INFO after the corrected words", SFL_ERR_INFO_OFFSET, 0);
  check_reg(tb, "CE_DATA_COUNT after the corrected words", SFL_CE_DATA_COUNT_OFFSET, 0);
  expect_irq(tb, false, "TAG_CE is not enabled at reset");
  tb.write_reg(SFL_IRQ_ENABLE_OFFSET, SFL_IRQ_ENABLE_RESET | SFL_ERR_BIT(SFL_ERR_TAG_CE));
  expect_irq(tb, true, "TAG_CE enabled");
  tb.write_reg(SFL_IRQ_ENABLE_OFFSET, SFL_IRQ_ENABLE_RESET);

  // No lane, no clear. One lane clears.
  if (!tb.write_reg(SFL_CE_TAG_COUNT_OFFSET, 0, 0)) tb.fail("CE_TAG_COUNT write with PSLVERR");
  check_reg(tb, "CE_TAG_COUNT after a write with no byte lane", SFL_CE_TAG_COUNT_OFFSET, 0xffff);
  tb.write_reg(SFL_CE_TAG_COUNT_OFFSET, 0, 0x8);
  check_reg(tb, "CE_TAG_COUNT after a write of lane 3", SFL_CE_TAG_COUNT_OFFSET, 0);
  check_reg(tb, "ERR_STATUS after clearing the count", SFL_ERR_STATUS_OFFSET, SFL_ERR_BIT(SFL_ERR_TAG_CE));

  // One more read counts the sixteen words of its set again
  backdoor::clear_stuck_bits();
  MeshResponse response;
  read_alone(tb, rng, (*lines)[0], &response, "read after the clear");
  uint32_t count = tb.read_reg(SFL_CE_TAG_COUNT_OFFSET);
  if (count != kWays) {
    tb.fail("CE_TAG_COUNT " + std::to_string(count) + " after one read of a set of 16 corrected words");
  }
  if (tb.ar_count() != ar_before) tb.fail("the hit traffic fetched a line");
  clear_errors(tb);
  std::printf("saturation: %u requests to %u sets with every tag word stuck, count saturated at 0xffff\n", kRequests,
              kSets);
  return tb.finish();
}

// CASE TABLE
const CaseEntry kClosureCases[] = {
    {"err_fill_error_then_ecc", 0x5f1c7e01, err_fill_error_then_ecc},
    {"err_record_overflow_traffic", 0x5f1c7e02, err_record_overflow_traffic},
    {"apb_sweep_under_traffic", 0x5f1c7e03, apb_sweep_under_traffic},
    {"reset_mid_maint", 0x5f1c7e04, reset_mid_maint},
    {"err_wb_error_during_walks", 0x5f1c7e05, err_wb_error_during_walks},
    {"err_ce_count_saturation", 0x5f1c7e06, err_ce_count_saturation},
};

const int kClosureRegistered = register_cases(kClosureCases, sizeof(kClosureCases) / sizeof(kClosureCases[0]));

}  // namespace
}  // namespace sfl
