#include <algorithm>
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

uint64_t fresh_line(Rng& rng, std::set<uint64_t>& used) {
  for (;;) {
    uint64_t line = rng.below(1ull << kLineAddrBits);
    if (used.insert(line).second) return line;
  }
}

uint64_t fresh_line_in_set(Rng& rng, std::set<uint64_t>& used, unsigned set) {
  for (;;) {
    uint64_t line = line_in_set(set, rng.below(1ull << (kLineAddrBits - set_bits())));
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

void clear_errors(TopTb& tb) {
  tb.write_reg(SFL_ERR_INFO_OFFSET, SFL_ERR_INFO_VALID);
  tb.write_reg(SFL_ERR_STATUS_OFFSET, SFL_ERR_STATUS_MASK);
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

MeshRequest mesh_request(Rng& rng, uint8_t opcode, uint64_t line, uint8_t partition,
                         uint64_t byte_en = kAllBytes) {
  MeshRequest request;
  request.opcode = opcode;
  request.line_addr = line;
  request.partition = partition;
  request.signature = uint16_t(rng.below(0x1000));
  request.wdata = random_line(rng);
  request.byte_en = opcode == kOpWritePartial ? byte_en : kAllBytes;
  return request;
}

// TRAFFIC
// Four requesters over spread lines and a few crowded sets, so that fetches
// and write-backs are in flight at every reset. No error of any kind is
// planted, so every recorded error is the case's own.
void add_traffic(TopTb& tb, Rng& rng, std::set<uint64_t>& used) {
  auto lines = std::make_shared<std::vector<uint64_t>>();
  for (unsigned i = 0; i < 300; ++i) lines->push_back(fresh_line(rng, used));
  for (unsigned s = 0; s < 10; ++s) {
    unsigned set = unsigned(rng.below(set_count()));
    for (unsigned t = 0; t < 24; ++t) lines->push_back(fresh_line_in_set(rng, used, set));
  }
  for (uint8_t p = 0; p < 4; ++p) {
    Agent agent;
    agent.name = "requester" + std::to_string(p);
    agent.rate = 0.7;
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

void pause_traffic(TopTb& tb) {
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued;
}

void resume_traffic(TopTb& tb) {
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = ~0ull;
}

// RESET, FIRST CYCLE
// Four resets in mid-traffic, one of them a pulse of rst_n between two clock
// edges. Each has an APB access and a mesh protocol error in the first cycle
// after reset or during the sweep. The APB access has its access phase in the
// first cycle after reset, with its setup phase in the last cycle of reset
// (rst_n high, the logic still in reset), or its setup phase in the first
// cycle. Response credits are granted after each reset as the round says, so a
// credit counted across the reset or from a pulse during it lets a response
// go out that the harness finds uncredited.
struct FirstCycleRound {
  const char* name;
  unsigned low_cycles;   // 0 for a pulse between two rising edges
  unsigned rsp_grant;    // response credits granted from the first cycle after reset
  bool apb_write;
  uint32_t apb_addr;
  uint32_t apb_data;
  bool apb_slverr;       // PSLVERR expected in the first cycle
  uint32_t apb_read;     // read data expected for a read
};

bool first_cycle_case(const CaseArgs& args, bool setup_in_reset) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;
  add_traffic(tb, rng, used);

  const uint32_t irq_written = SFL_IRQ_ENABLE_RESET & ~SFL_ERR_BIT(SFL_ERR_MESH_WDATA_ORPHAN);
  const FirstCycleRound rounds[] = {
      {"uncredited read", 3, 0, false, SFL_STATUS_OFFSET, 0, false, 0},
      {"uncredited write-data flit", 0, 1, true, SFL_IRQ_ENABLE_OFFSET, irq_written, false, 0},
      {"uncredited write and its flit", 1, kRequestCredits, true, SFL_ID_OFFSET, 0x12345678, true, 0},
      {"command before INIT_DONE", 17, kRequestCredits, true, SFL_MAINT_CMD_OFFSET, SFL_MAINT_CLEAN_ALL, false, 0},
  };
  unsigned accesses_seen = 0;
  unsigned stalled = 0;  // accesses met with PREADY low, then dropped
  for (unsigned index = 0; index < 4 && tb.ok(); ++index) {
    const FirstCycleRound& round = rounds[index];
    std::string where = std::string("round ") + std::to_string(index) + " (" + round.name + ")";

    // The slice holds unspent response credits before the first reset
    if (index == 0) tb.grant_rsp_credits(120);
    tb.step(1500 + unsigned(rng.below(1500)));
    if (tb.outstanding() == 0 || tb.axi_in_flight() == 0) tb.fail(where + ": reset with no traffic in flight");

    bool access_done = false;
    uint32_t access_data = 0;
    bool access_slverr = false;
    uint64_t access_cycle = 0;
    auto access = [&](uint32_t data, bool slverr) {
      access_done = true;
      access_data = data;
      access_slverr = slverr;
      access_cycle = tb.cycle();
    };
    if (setup_in_reset) tb.apb_at_reset_end(round.apb_write, round.apb_addr, round.apb_data, 0xf, access);
    tb.set_rsp_grant_after_reset(round.rsp_grant);
    tb.reset(round.low_cycles, true);
    if (!setup_in_reset) tb.apb_post(round.apb_write, round.apb_addr, round.apb_data, 0xf, access);
    uint64_t responses = tb.responses();
    uint64_t accepted = tb.accepted();

    // First cycle after reset
    uint64_t first = tb.cycle();
    MeshRequest dropped = mesh_request(rng, index == 2 ? kOpWriteFull : kOpRead, fresh_line(rng, used), 5);
    dropped.txn_id = uint16_t(0x0c0 + index);
    uint16_t orphan_id = uint16_t(0x3a0 + index);
    if (index == 0 || index == 2) tb.send_without_credit(dropped);
    if (index == 1 || index == 2) tb.send_wdata_without_credit(orphan_id, random_line(rng));
    tb.step();
    if (!setup_in_reset) tb.step();
    uint64_t access_expected = setup_in_reset ? first : first + 1;
    if (setup_in_reset && tb.apb_reset_end_stalled()) {
      ++stalled;
      std::printf("%s: PREADY low in the access phase in the first cycle after reset, access dropped\n",
                  where.c_str());
    } else if (!access_done || access_cycle != access_expected) {
      tb.fail(where + ": APB access not completed in cycle " + std::to_string(access_expected));
    } else {
      ++accesses_seen;
      if (access_slverr != round.apb_slverr) {
        tb.fail(where + ": APB access in the first cycle after reset " +
                (access_slverr ? "with PSLVERR" : "without PSLVERR"));
      }
      if (!round.apb_write && access_data != round.apb_read) {
        tb.fail(where + ": " + hex64(round.apb_addr) + " reads " + hex64(access_data) +
                " in the first cycle after reset, expected " + hex64(round.apb_read));
      }
    }
    unsigned granted = std::min(round.rsp_grant, setup_in_reset ? 1u : 2u);
    if (tb.rsp_credits_held() != granted) {
      tb.fail(where + ": the mesh holds " + std::to_string(tb.rsp_credits_held()) +
              " granted response credits, expected " + std::to_string(granted));
    }
    if (tb.send_pending_without_credit()) tb.fail(where + ": flits without credit not driven in the first cycle");

    // The mesh returns a spent response credit at once, so it withholds
    // every grant while the rounds with one credit count their responses
    if (round.rsp_grant < kRequestCredits) tb.set_rsp_withhold(1.0);

    // The sweep, then the record of the protocol error
    if (!tb.wait_init()) break;
    tb.step(64);
    uint32_t req_bit = SFL_ERR_BIT(SFL_ERR_MESH_REQ_CREDIT);
    uint32_t orphan_bit = SFL_ERR_BIT(SFL_ERR_MESH_WDATA_ORPHAN);
    Record request_record;
    request_record.info = info_of(SFL_ERR_MESH_REQ_CREDIT, uint32_t(dropped.opcode) << SFL_ERR_INFO_OPCODE_SHIFT);
    request_record.line_addr = dropped.line_addr;
    request_record.id = dropped.txn_id;
    Record orphan_record;
    orphan_record.info = info_of(SFL_ERR_MESH_WDATA_ORPHAN, 0);
    orphan_record.id = orphan_id;
    Record seen = read_record(tb);
    uint32_t status = tb.read_reg(SFL_ERR_STATUS_OFFSET);
    if (index == 0) {
      check_reg(tb, where + ": ERR_STATUS", SFL_ERR_STATUS_OFFSET, req_bit);
      if (!(seen == request_record)) {
        tb.fail(where + ": record " + describe(seen) + ", expected " + describe(request_record));
      }
    } else if (index == 1) {
      check_reg(tb, where + ": ERR_STATUS", SFL_ERR_STATUS_OFFSET, orphan_bit);
      if (!(seen == orphan_record)) {
        tb.fail(where + ": record " + describe(seen) + ", expected " + describe(orphan_record));
      }
    } else if (index == 2) {
      // Two recorded errors: either one is kept, with OVERFLOW
      request_record.info |= SFL_ERR_INFO_OVERFLOW;
      orphan_record.info |= SFL_ERR_INFO_OVERFLOW;
      if (status != (req_bit | orphan_bit)) {
        tb.fail(where + ": ERR_STATUS " + hex64(status) + ", expected " + hex64(req_bit | orphan_bit));
      }
      if (!(seen == request_record) && !(seen == orphan_record)) {
        tb.fail(where + ": record " + describe(seen) + ", expected " + describe(request_record) + " or " +
                describe(orphan_record));
      }
    } else {
      check_reg(tb, where + ": ERR_STATUS", SFL_ERR_STATUS_OFFSET, 0);
      check_reg(tb, where + ": ERR_INFO", SFL_ERR_INFO_OFFSET, 0);
    }

    // The first-cycle APB access took effect, or had none. A dropped access
    // has no effect to check.
    if (!access_done) {
      if (index == 1) tb.write_reg(SFL_IRQ_ENABLE_OFFSET, SFL_IRQ_ENABLE_RESET);
    } else if (index == 1) {
      check_reg(tb, where + ": IRQ_ENABLE written in the first cycle", SFL_IRQ_ENABLE_OFFSET, irq_written);
      tb.step(2);
      if (tb.irq()) tb.fail(where + ": slice_irq high with MESH_WDATA_ORPHAN not enabled");
      tb.write_reg(SFL_IRQ_ENABLE_OFFSET, SFL_IRQ_ENABLE_RESET);
      tb.step(2);
      if (!tb.irq()) tb.fail(where + ": slice_irq low with MESH_WDATA_ORPHAN enabled and set");
    } else if (index == 2) {
      check_reg(tb, where + ": ID after a write in the first cycle", SFL_ID_OFFSET, SFL_ID_RESET);
    } else if (index == 3) {
      check_reg(tb, where + ": MAINT_STATUS after a command in the first cycle", SFL_MAINT_STATUS_OFFSET,
                SFL_MAINT_STATUS_REFUSED);
      check_reg(tb, where + ": MAINT_CMD after a refused command", SFL_MAINT_CMD_OFFSET, 0);
    }
    if (index < 3 && !tb.irq()) tb.fail(where + ": slice_irq low after a mesh protocol error");
    clear_errors(tb);
    tb.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_REFUSED);

    // Response credits: none held across the reset or counted during it
    if (round.rsp_grant < kRequestCredits) {
      if (round.rsp_grant == 0) {
        tb.step(600);
        if (tb.accepted() == accepted) tb.fail(where + ": no request accepted while no response credit was held");
        if (tb.responses() != responses) tb.fail(where + ": responses sent with no response credit granted");
        tb.set_rsp_withhold(0.0);
        tb.grant_rsp_credits(1);
        tb.step();
        tb.set_rsp_withhold(1.0);
        if (tb.rsp_credits_owed() != 0) tb.fail(where + ": the one response credit was not granted");
      }
      wait_for(tb, [&] { return tb.responses() == responses + 1; }, 4000,
               where + ": a response on the one credit granted");
      tb.step(400);
      if (tb.responses() != responses + 1) {
        tb.fail(where + ": " + std::to_string(tb.responses() - responses) + " responses on one credit");
      }
      tb.set_rsp_withhold(0.0);
      tb.grant_rsp_credits(kRequestCredits - 1);
    }

    // Every credit back exactly once: the harness fails on a 33rd
    pause_traffic(tb);
    if (tb.wait_idle()) {
      tb.step(40);
      if (tb.req_credits() != kRequestCredits || tb.wdata_credits() != kWriteDataCredits) {
        tb.fail(where + ": idle with " + std::to_string(tb.req_credits()) + " request and " +
                std::to_string(tb.wdata_credits()) + " write-data credits");
      }
    }
    resume_traffic(tb);
  }
  tb.set_rsp_grant_after_reset(kRequestCredits);
  std::printf("first-cycle APB accesses completed: %u, dropped with PREADY low: %u\n", accesses_seen, stalled);
  if (tb.ok() && accesses_seen + stalled != 4) {
    tb.fail("first-cycle APB accesses checked " + std::to_string(accesses_seen + stalled) + " times, expected 4");
  }
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued + 300;
  wait_for(tb, [&] { return tb.agents_done(); }, 200000, "traffic after the resets");
  tb.wait_idle();

  // The final clean and occupancy check run before a stalled access is
  // failed, so that the log shows the rest of the case
  if (stalled && tb.ok()) {
    if (tb.wait_quiet(40) && tb.clean_and_compare()) tb.check_occupancy();
    tb.set_final_clean(false);
    tb.fail("PREADY low in " + std::to_string(stalled) +
            " of 4 access phases in the first cycle after reset whose setup phase was the last cycle of reset");
  }
  return tb.finish();
}

bool reset_first_cycle(const CaseArgs& args) { return first_cycle_case(args, true); }
bool reset_first_cycle_setup_after(const CaseArgs& args) { return first_cycle_case(args, false); }

// A FAILED FETCH MEETS A COMMAND
// A miss whose fetch will get an AXI read error is held in memory while a
// maintenance command on its line, its set and way, or its way is written.
// The command must wait for the fill and then apply to the installed line:
// poisoned where no merged write covered a granule whole. Expected writes,
// responses and counters come from the reference model, which takes the fill
// before the command.
struct FetchRound {
  uint32_t code;
  uint8_t opcode;     // the missing request, a partial write or a read
  unsigned resp;      // RRESP of the failed fetch
};

bool err_fetch_error_meets_maint(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  tb.timing() = fixed_memory();
  RefModel model(set_bits());
  ExactRunner runner(tb, model);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;

  // SRRIP alone, so that no read miss is bypassed by prediction
  model.shadow().policy_mode = kModeForceSrrip;
  runner.commit();
  const FetchRound rounds[] = {
      {SFL_MAINT_CLEAN_ADDR, kOpWritePartial, 2},
      {SFL_MAINT_CLEAN_INVAL_ADDR, kOpWritePartial, 3},
      {SFL_MAINT_INVAL_ADDR, kOpWritePartial, 1},
      {SFL_MAINT_CLEAN_SETWAY, kOpWritePartial, 2},
      {SFL_MAINT_CLEAN_INVAL_SETWAY, kOpRead, 3},
      {SFL_MAINT_INVAL_SETWAY, kOpWritePartial, 2},
      {SFL_MAINT_CLEAN_ADDR, kOpRead, 1},
      {SFL_MAINT_WAY_DISABLE, kOpWritePartial, 3},
  };
  unsigned waited = 0;
  for (const FetchRound& round : rounds) {
    if (!tb.ok()) break;
    std::string where = "command " + hex64(round.code) + " on a failed fetch (" +
                        (round.opcode == kOpRead ? "read" : "partial write") + ", RRESP " +
                        std::to_string(round.resp) + ")";

    // A full set, mostly dirty, so the miss evicts a line the model picks
    unsigned set = unsigned(rng.below(set_count()));
    for (unsigned k = 0; k < kWays; ++k) {
      uint64_t line = fresh_line_in_set(rng, used, set);
      Request fill = {};
      fill.opcode = k % 4 == 3 ? kOpRead : kOpWriteFull;
      fill.line_addr = line;
      fill.partition = uint8_t(rng.below(4));
      fill.signature = uint16_t(rng.below(0x1000));
      fill.wdata = random_line(rng, 0.1);
      runner.access(fill);
    }

    // The miss, held with its error
    uint64_t line = fresh_line_in_set(rng, used, set);
    Request miss = {};
    miss.opcode = round.opcode;
    miss.line_addr = line;
    miss.partition = uint8_t(rng.below(4));
    miss.signature = uint16_t(rng.below(0x1000));
    miss.wdata = random_line(rng, 0.25);
    // Whole granules, part of one granule, and granules left out
    miss.byte_en = round.opcode == kOpWritePartial ? (0xffull << (8 * rng.below(4))) | (0x0full << 40) : kAllBytes;
    miss.memory_read_error = true;
    tb.wait_quiet(16);
    Outcome out = model.access(miss);
    if (!out.memory_read || !out.allocated) {
      tb.fail(where + ": the model did not allocate the miss with a fetch");
      continue;
    }
    tb.hold_read(line);
    tb.force_read_error(line, round.resp);
    tb.rsp_log.clear();
    tb.write_log.clear();
    tb.keep_logs = true;
    MeshRequest mesh;
    mesh.opcode = miss.opcode;
    mesh.line_addr = miss.line_addr;
    mesh.partition = miss.partition;
    mesh.signature = miss.signature;
    mesh.wdata = miss.wdata;
    mesh.byte_en = miss.byte_en;
    tb.send(mesh);
    if (!wait_for(tb, [&] { return tb.read_pending(line); }, 4000, where + ": the fetch")) break;

    // The command while the fill is held
    MaintCommand command;
    maint_op_from_code(round.code, &command.op);
    command.line_addr = line;
    command.set = out.set;
    command.way = unsigned(out.victim_way);
    MaintOutcome maint = model.maintain(command);
    tb.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_CACHE_DONE | SFL_MAINT_STATUS_REFUSED |
                                              SFL_MAINT_STATUS_WB_ERROR);
    tb.write_reg(SFL_MAINT_ADDR_LO_OFFSET, uint32_t(line));
    tb.write_reg(SFL_MAINT_ADDR_HI_OFFSET, uint32_t(line >> 32));
    tb.write_reg(SFL_MAINT_ARG_OFFSET, (out.set & SFL_MAINT_ARG_SET_MASK) |
                                           (uint32_t(out.victim_way) << SFL_MAINT_ARG_WAY_SHIFT));
    tb.write_reg(SFL_MAINT_CMD_OFFSET, round.code);
    bool still_busy = true;
    for (unsigned poll = 0; poll < 40 && still_busy && tb.ok(); ++poll) {
      tb.step(12);
      uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
      if (status != SFL_MAINT_STATUS_CACHE_BUSY) {
        tb.fail(where + ": MAINT_STATUS " + hex64(status) + " while the fill is held");
        still_busy = false;
      }
    }
    // Until the fill the line's write-back cannot be sent
    for (const AxiWrite& write : tb.write_log) {
      if (write.line_addr == line) tb.fail(where + ": AXI write of the line before its fill");
    }
    if (still_busy && tb.read_pending(line)) ++waited;
    tb.release_read(line);
    uint64_t start = tb.cycle();
    uint32_t status = 0;
    while (tb.ok()) {
      status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
      if (status & (SFL_MAINT_STATUS_CACHE_DONE | SFL_MAINT_STATUS_REFUSED)) break;
      if (tb.cycle() - start > 100000) {
        tb.fail(where + ": not done 100000 cycles after the fill");
        break;
      }
      tb.step(8);
    }
    if (status != SFL_MAINT_STATUS_CACHE_DONE) tb.fail(where + ": MAINT_STATUS " + hex64(status) + " at the end");
    tb.wait_quiet(16);
    tb.keep_logs = false;

    // Response of the miss
    if (tb.rsp_log.size() != 1) {
      tb.fail(where + ": " + std::to_string(tb.rsp_log.size()) + " responses to the miss");
    } else {
      const MeshResponse& response = tb.rsp_log[0];
      bool same = response.opcode == (out.rsp_data ? 0 : 1) && response.error == out.rsp_error &&
                  (!out.rsp_data || response.data.poison == out.rsp.poison);
      for (unsigned b = 0; b < kLineBytes && same && out.rsp_data; ++b) {
        if (!((out.rsp.poison >> (b / 8)) & 1)) same = response.data.bytes[b] == out.rsp.bytes[b];
      }
      if (!same) {
        tb.fail(where + ": response opcode " + std::to_string(response.opcode) + " status " +
                std::to_string(response.error) + " data " + hex_line(response.data) + ", expected status " +
                std::to_string(out.rsp_error) + " data " + hex_line(out.rsp));
      }
    }

    // AXI writes: the victim's, then the command's
    std::vector<MemoryWrite> expected = out.memory_writes;
    expected.insert(expected.end(), maint.memory_writes.begin(), maint.memory_writes.end());
    compare_axi_writes(tb, tb.write_log, expected, where);
    bool drops = round.code == SFL_MAINT_INVAL_ADDR || round.code == SFL_MAINT_INVAL_SETWAY;
    if (drops && maint.dirty_lines_dropped) tb.line_dropped(line);

    // The read error's record, alone
    const std::vector<TopTb::AxiError>& errors = tb.axi_errors();
    if (errors.empty() || errors.back().write || errors.back().line_addr != line) {
      tb.fail(where + ": the harness has no read error of the line");
    } else {
      Record want;
      want.info = info_of(SFL_ERR_AXI_RD_ERR, round.resp << SFL_ERR_INFO_RESP_SHIFT);
      want.line_addr = line;
      want.id = errors.back().id;
      Record seen = read_record(tb);
      if (!(seen == want)) tb.fail(where + ": record " + describe(seen) + ", expected " + describe(want));
      check_reg(tb, where + ": ERR_STATUS", SFL_ERR_STATUS_OFFSET, SFL_ERR_BIT(SFL_ERR_AXI_RD_ERR));
    }
    clear_errors(tb);
    tb.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_CACHE_DONE);

    // The line afterwards, alone, then every counter
    Request read_back = {};
    read_back.opcode = kOpRead;
    read_back.line_addr = line;
    read_back.partition = miss.partition;
    read_back.signature = miss.signature;
    runner.access(read_back);
    if (round.code == SFL_MAINT_WAY_DISABLE) {
      check_reg(tb, where + ": WAY_STATUS", SFL_WAY_STATUS_OFFSET, 1u << out.victim_way);
      MaintCommand enable;
      enable.op = MaintOp::kWayEnable;
      enable.way = unsigned(out.victim_way);
      runner.maintain(enable);
      check_reg(tb, where + ": WAY_STATUS after the enable", SFL_WAY_STATUS_OFFSET, 0);
    }
    runner.compare_counters();
  }
  std::printf("commands seen waiting on a held failed fetch: %u of %zu\n", waited,
              sizeof(rounds) / sizeof(rounds[0]));
  if (tb.ok() && waited != sizeof(rounds) / sizeof(rounds[0])) {
    tb.fail("only " + std::to_string(waited) + " commands were seen waiting on their held fetch");
  }
  return tb.finish();
}

// READ-ONLY FIELDS UNDER TRAFFIC
// Registers that mix read-only fields with W1C or write-only ones take every
// write without PSLVERR, and the write changes none of the read-only fields
bool write_expect_ok(TopTb& tb, const std::string& where, uint32_t addr, uint32_t value, uint8_t strobe = 0xf) {
  if (!tb.write_reg(addr, value, strobe)) {
    tb.fail(where + ": write of " + hex64(value) + " to " + hex64(addr) + " with PSLVERR");
    return false;
  }
  return true;
}

bool apb_mixed_fields_under_traffic(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.set_final_clean(true);
  if (!tb.wait_init()) return tb.finish();
  Rng& rng = tb.rng();
  std::set<uint64_t> used;
  add_traffic(tb, rng, used);
  tb.step(1500);
  unsigned checks = 0;

  // STATUS: INIT_DONE and COMMIT_PENDING are read-only
  for (uint32_t value : {0xffffffffu, 0u, 0xfffffffcu}) {
    write_expect_ok(tb, "STATUS", SFL_STATUS_OFFSET, value);
    checks += check_reg(tb, "STATUS after a write of " + hex64(value), SFL_STATUS_OFFSET, SFL_STATUS_INIT_DONE);
  }

  // COMMIT is write-only and reads 0, a write without GO commits nothing
  write_expect_ok(tb, "COMMIT", SFL_COMMIT_OFFSET, 0xfffffffe);
  checks += check_reg(tb, "COMMIT after a write", SFL_COMMIT_OFFSET, 0);
  checks += check_reg(tb, "STATUS after a COMMIT write without GO", SFL_STATUS_OFFSET, SFL_STATUS_INIT_DONE);

  // MAINT_STATUS: the busy bits are read-only, while both classes run
  unsigned way = unsigned(rng.below(kWays));
  tb.write_reg(SFL_MAINT_ARG_OFFSET, (way << SFL_MAINT_ARG_WAY_SHIFT) | (1u << SFL_MAINT_ARG_GROUP_SHIFT));
  tb.write_reg(SFL_MAINT_CMD_OFFSET, 0xabcdef00u | SFL_MAINT_WAY_DISABLE);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, 0x12345600u | SFL_MAINT_PRED_FLUSH);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_CLEAN_ALL);
  uint32_t both = SFL_MAINT_STATUS_CACHE_BUSY | SFL_MAINT_STATUS_PRED_BUSY;
  uint32_t status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
  if (status != (both | SFL_MAINT_STATUS_REFUSED)) {
    tb.fail("MAINT_STATUS " + hex64(status) + " with a way disable and a predictor flush running and a third "
            "command refused, expected " + hex64(both | SFL_MAINT_STATUS_REFUSED));
  } else {
    write_expect_ok(tb, "MAINT_STATUS", SFL_MAINT_STATUS_OFFSET, both);
    checks += check_reg(tb, "MAINT_STATUS after writing its busy bits", SFL_MAINT_STATUS_OFFSET,
                        both | SFL_MAINT_STATUS_REFUSED);
    write_expect_ok(tb, "MAINT_STATUS", SFL_MAINT_STATUS_OFFSET, 0xffffffc0u | both);
    checks += check_reg(tb, "MAINT_STATUS after writing reserved bits", SFL_MAINT_STATUS_OFFSET,
                        both | SFL_MAINT_STATUS_REFUSED);
    write_expect_ok(tb, "MAINT_STATUS", SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_REFUSED | both);
    checks += check_reg(tb, "MAINT_STATUS after clearing REFUSED", SFL_MAINT_STATUS_OFFSET, both);
  }
  checks += check_reg(tb, "MAINT_CMD with reserved bits written", SFL_MAINT_CMD_OFFSET, SFL_MAINT_PRED_FLUSH);
  uint64_t start = tb.cycle();
  uint32_t done = SFL_MAINT_STATUS_CACHE_DONE | SFL_MAINT_STATUS_PRED_DONE;
  while (tb.ok() && (tb.read_reg(SFL_MAINT_STATUS_OFFSET) & done) != done) {
    if (tb.cycle() - start > 100000) {
      tb.fail("way disable and predictor flush not both done");
      break;
    }
    tb.step(16);
  }
  checks += check_reg(tb, "WAY_STATUS after the disable", SFL_WAY_STATUS_OFFSET, 1u << way);
  write_expect_ok(tb, "MAINT_STATUS", SFL_MAINT_STATUS_OFFSET, 0x3f);
  checks += check_reg(tb, "MAINT_STATUS after clearing", SFL_MAINT_STATUS_OFFSET, 0);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_WAY_ENABLE);
  wait_for(tb, [&] { return (tb.read_reg(SFL_MAINT_STATUS_OFFSET) & SFL_MAINT_STATUS_CACHE_DONE) != 0; }, 20000,
           "WAY_ENABLE done");
  checks += check_reg(tb, "WAY_STATUS after the enable", SFL_WAY_STATUS_OFFSET, 0);
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, 0x3f);

  // ERR_INFO: only VALID clears, and OVERFLOW is read-only. Two unknown
  // opcodes under traffic give a record with its overflow.
  MeshRequest unknown = mesh_request(rng, kOpRead, fresh_line(rng, used), 2);
  unknown.opcode = 6;
  tb.rsp_log.clear();
  tb.direct_log.clear();
  tb.keep_logs = true;
  tb.send(unknown);
  wait_for(tb, [&] { return tb.direct_pending() == 0; }, 20000, "first unknown opcode sent");
  tb.step(50);
  MeshRequest second = unknown;
  second.opcode = 7;
  second.line_addr = fresh_line(rng, used);
  tb.send(second);
  wait_for(tb, [&] { return tb.direct_pending() == 0; }, 20000, "second unknown opcode sent");
  tb.step(50);
  tb.keep_logs = false;
  Record want;
  want.info = info_of(SFL_ERR_MESH_OPCODE, SFL_ERR_INFO_OVERFLOW | (6u << SFL_ERR_INFO_OPCODE_SHIFT));
  want.line_addr = unknown.line_addr;
  want.id = tb.direct_log.empty() ? 0 : tb.direct_log.front();
  Record seen = read_record(tb);
  if (!(seen == want)) tb.fail("record after two unknown opcodes " + describe(seen) + ", expected " + describe(want));
  for (uint32_t value : {0xfffffffeu, SFL_ERR_INFO_OVERFLOW, 0u}) {
    write_expect_ok(tb, "ERR_INFO", SFL_ERR_INFO_OFFSET, value);
    seen = read_record(tb);
    ++checks;
    if (!(seen == want)) {
      tb.fail("record after a write of " + hex64(value) + " to ERR_INFO " + describe(seen) + ", expected " +
              describe(want));
    }
  }

  // ERR_STATUS: reserved bits ignore writes and read 0
  uint32_t opcode_bit = SFL_ERR_BIT(SFL_ERR_MESH_OPCODE);
  write_expect_ok(tb, "ERR_STATUS", SFL_ERR_STATUS_OFFSET, ~SFL_ERR_STATUS_MASK);
  checks += check_reg(tb, "ERR_STATUS after a write of its reserved bits", SFL_ERR_STATUS_OFFSET, opcode_bit);
  write_expect_ok(tb, "ERR_STATUS", SFL_ERR_STATUS_OFFSET, opcode_bit, 0xd);
  checks += check_reg(tb, "ERR_STATUS after a write without the lane of its bit", SFL_ERR_STATUS_OFFSET, opcode_bit);

  // VALID clears the record with its overflow
  write_expect_ok(tb, "ERR_INFO", SFL_ERR_INFO_OFFSET, SFL_ERR_INFO_VALID);
  checks += check_reg(tb, "ERR_INFO after clearing", SFL_ERR_INFO_OFFSET, 0);
  checks += check_reg(tb, "ERR_ID after clearing", SFL_ERR_ID_OFFSET, 0);
  write_expect_ok(tb, "ERR_STATUS", SFL_ERR_STATUS_OFFSET, opcode_bit);
  checks += check_reg(tb, "ERR_STATUS after clearing", SFL_ERR_STATUS_OFFSET, 0);
  tb.step(2);
  if (tb.irq()) tb.fail("slice_irq high after clearing");

  std::printf("read-only field checks: %u\n", checks);
  if (tb.ok() && checks != 20) tb.fail("read-only field checks ran " + std::to_string(checks) + " times, expected 20");
  for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued + 200;
  wait_for(tb, [&] { return tb.agents_done(); }, 200000, "traffic");
  tb.wait_idle();
  return tb.finish();
}

const CaseEntry kResetErrCases[] = {
    {"reset_first_cycle", 0x5f1c7d01, reset_first_cycle},
    {"reset_first_cycle_setup_after", 0x5f1c7d04, reset_first_cycle_setup_after},
    {"err_fetch_error_meets_maint", 0x5f1c7d02, err_fetch_error_meets_maint},
    {"apb_mixed_fields_under_traffic", 0x5f1c7d03, apb_mixed_fields_under_traffic},
};

}  // namespace

const int kResetErrRegistered = register_cases(kResetErrCases, sizeof(kResetErrCases) / sizeof(kResetErrCases[0]));

}  // namespace sfl
