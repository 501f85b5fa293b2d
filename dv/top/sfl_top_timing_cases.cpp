#include <algorithm>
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

// The shortest acceptance to P3 the pipeline allows is 5 cycles (table and
// ready vector written at acceptance, then pick and P0 to P3). P3 may come up
// to kDepthMargin later, so a request is only required to join when it is
// that much early. A fetch stops taking targets kFirstClosed cycles after the
// R handshake of its line.
constexpr int kAcceptToP3 = 5;
constexpr int kDepthMargin = 3;
constexpr int kFirstClosed = 2;
constexpr int kJoinSweep = 6;
constexpr unsigned kJoinRounds = 3;
// A retried request is answered well past this, after its MSHR is freed and
// it has gone through the pipeline again
constexpr uint64_t kJoinedGap = 2;
constexpr unsigned kFillQueuePlaces = 8;
constexpr unsigned kFifoAhead = 2;
constexpr uint64_t kWayDisableBound = 10000;

// ADDRESSES
uint64_t line_in_set(const RefModel& model, unsigned set, Rng& rng) {
  uint64_t tag = rng.below(1ull << (kLineAddrBits - model.set_bits()));
  return model.line_addr_of(tag, set);
}

class SetPool {
 public:
  SetPool(Rng& rng, unsigned sets) {
    for (unsigned set = 0; set < sets; ++set) sets_.push_back(set);
    for (size_t i = sets_.size(); i > 1; --i) std::swap(sets_[i - 1], sets_[rng.below(i)]);
  }
  unsigned take() {
    unsigned set = sets_.back();
    sets_.pop_back();
    return set;
  }

 private:
  std::vector<unsigned> sets_;
};

MeshRequest make_request(Rng& rng, uint8_t opcode, uint64_t line, uint8_t partition) {
  MeshRequest request;
  request.opcode = opcode;
  request.line_addr = line;
  request.partition = partition;
  request.signature = uint16_t(rng.below(0x1000));
  request.wdata = random_line(rng);
  request.byte_en = opcode == kOpWritePartial ? random_byte_en(rng) : kAllBytes;
  return request;
}

Request to_request(const MeshRequest& mesh) {
  Request request;
  request.opcode = mesh.opcode;
  request.line_addr = mesh.line_addr;
  request.partition = mesh.partition;
  request.prefetch = mesh.prefetch;
  request.signature = mesh.signature;
  request.wdata = mesh.wdata;
  request.byte_en = mesh.byte_en;
  return request;
}

bool wait_until(TopTb& tb, const std::function<bool()>& done, uint64_t limit, const std::string& what) {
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

const MeshResponse* response_of(const TopTb& tb, uint16_t txn_id) {
  for (const MeshResponse& response : tb.rsp_log) {
    if (response.txn_id == txn_id) return &response;
  }
  return nullptr;
}

// Cached copy against the model
bool check_cached(TopTb& tb, RefModel& model, uint64_t line, const std::string& where) {
  unsigned set = model.set_index(line);
  int way = model.find_way(line);
  for (unsigned w = 0; w < kWays; ++w) {
    TagView tag;
    if (!backdoor::read_tag(set, w, &tag)) {
      tb.fail(where + ": backdoor cannot read set " + std::to_string(set));
      return false;
    }
    bool holds = tag.valid && tag.line_addr == line;
    if (holds != (int(w) == way)) {
      tb.fail(where + ": line " + hex64(line) + (holds ? " found" : " missing") + " in set " +
              std::to_string(set) + " way " + std::to_string(w) + ", model way " + std::to_string(way));
      return false;
    }
    if (!holds) continue;
    const LineState& state = model.line(set, w);
    if (tag.dirty != state.dirty) {
      tb.fail(where + ": line " + hex64(line) + " dirty " + std::to_string(tag.dirty) + ", model " +
              std::to_string(state.dirty));
      return false;
    }
    DataView data;
    backdoor::read_data(set, w, &data);
    if (data.ce_granules || data.ue_granules || data.data != model.data(set, w)) {
      tb.fail(where + ": data of line " + hex64(line) + "\n  expected " + hex_line(model.data(set, w)) +
              "\n  observed " + hex_line(data.data));
      return false;
    }
  }
  return true;
}

// JOIN AGAINST THE R HANDSHAKE
struct JoinTrial {
  int offset = 0;  // P3 less the R handshake cycle
  bool joined = false;
  bool backlog = false;
};

// A joined write completes at the join, ahead of the fill response, and a
// joined read is answered by the fill right behind the first target
bool joined_at_ports(uint8_t opcode, const MeshResponse& first, const MeshResponse& second) {
  if (opcode == kOpRead) return second.cycle <= first.cycle + kJoinedGap;
  return second.cycle < first.cycle + kJoinedGap;
}

// Request and R beat at planned cycles
bool place(TopTb& tb, const MeshRequest& request, uint64_t accept_at, uint64_t release_at,
           uint64_t* accepted, uint64_t* handshake) {
  bool sent = false;
  bool released = false;
  *accepted = 0;
  *handshake = 0;
  uint64_t limit = std::max(accept_at, release_at) + 400;
  while (tb.ok() && (!*accepted || !*handshake)) {
    if (tb.cycle() > limit) {
      tb.fail("request or R beat of line " + hex64(request.line_addr) + " not taken");
      return false;
    }
    if (!sent && tb.cycle() >= accept_at) {
      tb.send(request);
      sent = true;
    }
    if (!released && tb.cycle() >= release_at) {
      tb.release_read(request.line_addr);
      released = true;
    }
    uint64_t now = tb.cycle();
    uint64_t before = tb.accepted();
    tb.step();
    if (sent && !*accepted && tb.accepted() != before) *accepted = now;
    if (released && !*handshake && !tb.read_pending(request.line_addr)) *handshake = now;
  }
  return tb.ok();
}

// Secondary miss against the R handshake
bool join_trial(TopTb& tb, RefModel& model, SetPool& sets, uint8_t opcode, int offset,
                std::vector<JoinTrial>& trials) {
  Rng& rng = tb.rng();
  if (!tb.wait_quiet(16)) return false;
  uint64_t line = line_in_set(model, sets.take(), rng);
  MeshRequest first = make_request(rng, kOpRead, line, 0);
  MeshRequest second = make_request(rng, opcode, line, 0);
  Outcome miss = model.access(to_request(first));
  if (!miss.allocated || miss.bypass) {
    tb.fail("model does not allocate line " + hex64(line) + " in a fresh set");
    return false;
  }
  Outcome expected = model.access(to_request(second));
  std::string where = std::string(opcode == kOpRead ? "read" : "partial write") + " at offset " +
                      std::to_string(offset) + " line " + hex64(line);

  tb.ar_log.clear();
  tb.rsp_log.clear();
  tb.direct_log.clear();
  tb.keep_logs = true;
  tb.hold_read(line);
  tb.send(first);
  uint64_t ar_before = tb.ar_count();
  if (!wait_until(tb, [&] { return tb.ar_count() != ar_before; }, 2000, "AR of " + where)) return false;
  tb.step(tb.timing().latency_max + 4);

  // Planned and measured offset
  uint64_t base = tb.cycle() + 2;
  int lead = kAcceptToP3 - offset;
  uint64_t accept_at = lead >= 0 ? base : base + uint64_t(-lead);
  uint64_t release_at = lead >= 0 ? base + uint64_t(lead) : base;
  uint64_t accepted = 0;
  uint64_t handshake = 0;
  if (!place(tb, second, accept_at, release_at, &accepted, &handshake)) return false;
  bool idle = tb.wait_idle(20000);
  tb.keep_logs = false;
  if (!idle) return false;

  JoinTrial trial;
  trial.offset = int(int64_t(accepted + kAcceptToP3) - int64_t(handshake));
  if (std::count(tb.ar_log.begin(), tb.ar_log.end(), line) != 1 || tb.ar_log.size() != 1) {
    tb.fail(where + ": " + std::to_string(tb.ar_log.size()) + " AXI reads, expected one of the line");
  }
  const MeshResponse* first_rsp = tb.direct_log.size() == 2 ? response_of(tb, tb.direct_log[0]) : nullptr;
  const MeshResponse* second_rsp = tb.direct_log.size() == 2 ? response_of(tb, tb.direct_log[1]) : nullptr;
  if (!first_rsp || !second_rsp || tb.rsp_log.size() != 2) {
    tb.fail(where + ": " + std::to_string(tb.rsp_log.size()) + " responses, expected 2");
    return false;
  }
  if (first_rsp->opcode != 0 || first_rsp->error || first_rsp->data != miss.rsp) {
    tb.fail(where + ": first read\n  expected " + hex_line(miss.rsp) + "\n  observed " +
            hex_line(first_rsp->data));
  }
  uint8_t rsp_opcode = expected.rsp_data ? 0 : 1;
  if (second_rsp->opcode != rsp_opcode || second_rsp->error ||
      (expected.rsp_data && second_rsp->data != expected.rsp)) {
    tb.fail(where + ": second response opcode " + std::to_string(second_rsp->opcode) + " status " +
            std::to_string(second_rsp->error) + "\n  expected " + hex_line(expected.rsp) +
            "\n  observed " + hex_line(second_rsp->data));
  }

  trial.joined = joined_at_ports(opcode, *first_rsp, *second_rsp);
  check_cached(tb, model, line, where);
  trials.push_back(trial);
  return tb.ok();
}

// Response credits spent on full-line writes
bool drain_response_credits(TopTb& tb, RefModel& model, SetPool& sets) {
  if (!tb.wait_quiet(16)) return false;
  tb.set_rsp_withhold(1.0);
  unsigned held = tb.rsp_credits_held();
  for (unsigned i = 0; i < held; ++i) {
    MeshRequest write = make_request(tb.rng(), kOpWriteFull, line_in_set(model, sets.take(), tb.rng()), 1);
    tb.send(write);
  }
  return wait_until(tb, [&] { return tb.outstanding() == 0 && tb.direct_pending() == 0; }, 4000,
                    "completions spending the response credits") &&
         wait_until(tb, [&] { return tb.rsp_credits_held() == 0; }, 100, "last response credit spent");
}

// Secondary miss behind a backed-up R FIFO
bool backlog_trial(TopTb& tb, RefModel& model, SetPool& sets, uint8_t opcode, int offset,
                   std::vector<JoinTrial>& trials) {
  Rng& rng = tb.rng();
  if (!drain_response_credits(tb, model, sets)) return false;
  uint64_t line = line_in_set(model, sets.take(), rng);
  std::vector<uint64_t> ahead;
  for (unsigned i = 0; i < kFillQueuePlaces + kFifoAhead; ++i) {
    ahead.push_back(line_in_set(model, sets.take(), rng));
  }
  std::string where = std::string(opcode == kOpRead ? "read" : "partial write") + " behind " +
                      std::to_string(kFifoAhead) + " R beats at offset " + std::to_string(offset) + " line " +
                      hex64(line);

  tb.ar_log.clear();
  tb.rsp_log.clear();
  tb.direct_log.clear();
  tb.keep_logs = true;
  tb.hold_read(line);
  for (uint64_t other : ahead) tb.send(make_request(rng, kOpRead, other, 1));
  MeshRequest first = make_request(rng, kOpRead, line, 0);
  tb.send(first);
  uint64_t ar_before = tb.ar_count();
  if (!wait_until(tb, [&] { return tb.ar_count() - ar_before == ahead.size() + 1; }, 4000,
                  "AR of " + where)) {
    return false;
  }
  if (!wait_until(
          tb,
          [&] {
            for (uint64_t other : ahead) {
              if (tb.read_pending(other)) return false;
            }
            return true;
          },
          tb.timing().latency_max + 400, "R beats ahead of " + where)) {
    return false;
  }
  tb.step(tb.timing().latency_max + 4);

  MeshRequest second = make_request(rng, opcode, line, 0);
  uint64_t base = tb.cycle() + 2;
  int lead = kAcceptToP3 - offset;
  uint64_t accept_at = lead >= 0 ? base : base + uint64_t(-lead);
  uint64_t release_at = lead >= 0 ? base + uint64_t(lead) : base;
  uint64_t accepted = 0;
  uint64_t handshake = 0;
  if (!place(tb, second, accept_at, release_at, &accepted, &handshake)) return false;
  tb.step(60);
  tb.set_rsp_withhold(0.0);
  bool idle = tb.wait_idle(20000);
  tb.keep_logs = false;
  if (!idle) return false;

  JoinTrial trial;
  trial.offset = int(int64_t(accepted + kAcceptToP3) - int64_t(handshake));
  trial.backlog = true;
  if (std::count(tb.ar_log.begin(), tb.ar_log.end(), line) != 1 || tb.ar_log.size() != ahead.size() + 1) {
    tb.fail(where + ": " + std::to_string(tb.ar_log.size()) + " AXI reads, expected one per line");
  }
  const MeshResponse* first_rsp = response_of(tb, tb.direct_log[tb.direct_log.size() - 2]);
  const MeshResponse* second_rsp = response_of(tb, tb.direct_log.back());
  if (!first_rsp || !second_rsp || tb.rsp_log.size() != ahead.size() + 2) {
    tb.fail(where + ": " + std::to_string(tb.rsp_log.size()) + " responses, expected " +
            std::to_string(ahead.size() + 2));
    return false;
  }
  if (first_rsp->error || second_rsp->error || second_rsp->opcode != (opcode == kOpRead ? 0 : 1)) {
    tb.fail(where + ": response status or opcode wrong");
  }

  trial.joined = joined_at_ports(opcode, *first_rsp, *second_rsp);
  trials.push_back(trial);
  return tb.ok();
}

// Join up to the handshake, retry after it
void check_join_rule(TopTb& tb, const std::vector<JoinTrial>& trials) {
  std::map<int, std::pair<unsigned, unsigned>> seen;  // offset, joined and retried
  for (const JoinTrial& trial : trials) {
    auto& count = seen[trial.offset];
    (trial.joined ? count.first : count.second)++;
  }
  for (const auto& [offset, count] : seen) {
    std::printf("offset %+d: %u joined, %u retried\n", offset, count.first, count.second);
  }
  for (int offset = -kDepthMargin - 1; offset <= kDepthMargin + 1; ++offset) {
    if (!seen.count(offset)) tb.fail("no trial reached P3 at offset " + std::to_string(offset));
  }
  int last_joined = -1000;
  int first_retried = 1000;
  for (const JoinTrial& trial : trials) {
    if (trial.joined) {
      last_joined = std::max(last_joined, trial.offset);
      if (trial.offset >= kFirstClosed) {
        tb.fail(std::string(trial.backlog ? "backlogged " : "") + "request at offset " +
                std::to_string(trial.offset) + " joined after its MSHR's R beat was taken");
      }
    } else {
      first_retried = std::min(first_retried, trial.offset);
      if (trial.offset < kFirstClosed - kDepthMargin) {
        tb.fail(std::string(trial.backlog ? "backlogged " : "") + "request at offset " +
                std::to_string(trial.offset) + " retried before its MSHR's R beat was taken");
      }
    }
  }
  if (first_retried <= last_joined) {
    tb.fail("a request retried at offset " + std::to_string(first_retried) +
            " and another joined at offset " + std::to_string(last_joined));
  }
  std::printf("switch: last join at offset %+d, first retry at offset %+d\n", last_joined, first_retried);
}

bool join_case(const CaseArgs& args, uint8_t opcode) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  RefModel model;
  if (!tb.wait_init()) return tb.finish();
  SetPool sets(tb.rng(), model.sets());
  std::vector<JoinTrial> trials;

  // Empty R FIFO
  for (unsigned round = 0; round < kJoinRounds && tb.ok(); ++round) {
    for (int offset = -kJoinSweep; offset <= kJoinSweep && tb.ok(); ++offset) {
      join_trial(tb, model, sets, opcode, offset, trials);
    }
  }

  // R FIFO backed up behind the fill-response queue
  for (int offset : {-20, -12, 4, 8, 16, 40}) {
    if (!tb.ok()) break;
    backlog_trial(tb, model, sets, opcode, offset, trials);
  }
  tb.set_rsp_withhold(0.0);
  if (tb.ok()) check_join_rule(tb, trials);
  tb.set_final_clean(true);
  return tb.finish();
}

bool timing_join_read(const CaseArgs& args) { return join_case(args, kOpRead); }
bool timing_join_partial(const CaseArgs& args) { return join_case(args, kOpWritePartial); }

// MAINTENANCE AGAINST DATA-ARRAY STALLS
// Three requests in four are partial write hits in way 0, whose P7 writes
// meet the P4 reads of later hits and cleans in that bank and stall the
// pipeline.
struct StallBench {
  TopTb& tb;
  RefModel model;
  ExactRunner runner;
  SetPool sets;
  std::shared_ptr<std::vector<uint64_t>> traffic_lines = std::make_shared<std::vector<uint64_t>>();
  std::vector<uint64_t> way1_lines;  // dirty lines in way 1 of the traffic sets

  explicit StallBench(TopTb& bench)
      : tb(bench), runner(bench, model), sets(bench.rng(), 1u << kDefaultSetBits) {}

  uint64_t install(uint8_t opcode, unsigned set) {
    uint64_t line = line_in_set(model, set, tb.rng());
    runner.access(to_request(make_request(tb.rng(), opcode, line, 0)));
    return line;
  }

  void preload(unsigned traffic_sets) {
    for (unsigned i = 0; i < traffic_sets && tb.ok(); ++i) {
      unsigned set = sets.take();
      traffic_lines->push_back(install(kOpWriteFull, set));
      way1_lines.push_back(install(kOpWriteFull, set));
    }
  }

  void start_traffic(double rate) {
    auto lines = traffic_lines;
    auto position = std::make_shared<uint64_t>(0);
    Agent agent;
    agent.name = "bank0";
    agent.rate = rate;
    agent.max_outstanding = 256;
    agent.generate = [lines, position](Rng& rng, MeshRequest& request) {
      uint64_t n = (*position)++;
      uint8_t opcode = n % 4 == 3 ? kOpRead : kOpWritePartial;
      request = make_request(rng, opcode, (*lines)[n % lines->size()], 0);
    };
    tb.add_agent(agent);
  }

  void stop_traffic() {
    for (size_t a = 0; a < tb.agents(); ++a) tb.agent(a).limit = tb.agent(a).issued;
    tb.wait_idle();
    std::printf("traffic: %llu requests, no request credit in %llu cycles\n",
                (unsigned long long)tb.agent(0).issued, (unsigned long long)tb.credit_starved_cycles());
  }
};

// Directed writes amid the traffic
bool send_answered(TopTb& tb, const std::vector<MeshRequest>& requests) {
  tb.direct_log.clear();
  tb.rsp_log.clear();
  tb.keep_logs = true;
  for (const MeshRequest& request : requests) tb.send(request);
  bool good = wait_until(
      tb,
      [&] {
        if (tb.direct_log.size() != requests.size()) return false;
        for (uint16_t txn_id : tb.direct_log) {
          if (!response_of(tb, txn_id)) return false;
        }
        return true;
      },
      20000, "responses to the directed writes");
  tb.keep_logs = false;
  return good;
}

struct CommandRun {
  uint64_t written = 0;  // access cycle of the MAINT_CMD write
  uint64_t done = 0;     // cycle of the first status read showing CACHE_DONE
  uint32_t status = 0;
};

void write_arguments(TopTb& tb, const MaintCommand& command) {
  tb.write_reg(SFL_MAINT_STATUS_OFFSET, 0x3f);
  tb.write_reg(SFL_MAINT_ADDR_LO_OFFSET, uint32_t(command.line_addr));
  tb.write_reg(SFL_MAINT_ADDR_HI_OFFSET, uint32_t(command.line_addr >> 32));
  tb.write_reg(SFL_MAINT_ARG_OFFSET, (command.set & SFL_MAINT_ARG_SET_MASK) |
                                          ((command.way & 15) << SFL_MAINT_ARG_WAY_SHIFT));
}

// The command must not be done while the B of held_line is still in memory.
CommandRun run_command(TopTb& tb, const MaintCommand& command, unsigned offset, uint64_t held_line,
                       uint64_t hold_cycles, uint64_t limit,
                       const std::function<void()>& after_write = nullptr) {
  CommandRun run;
  unsigned code = unsigned(command.op) + 1;
  std::string where = "MAINT_CMD " + hex64(code) + " at offset " + std::to_string(offset);
  write_arguments(tb, command);
  if (held_line) tb.hold_write(held_line);
  tb.step(offset);
  tb.write_reg(SFL_MAINT_CMD_OFFSET, code);
  run.written = tb.apb_access_cycle();
  if (after_write) after_write();

  uint64_t w_seen = 0;
  bool released = !held_line;
  while (tb.ok()) {
    run.status = tb.read_reg(SFL_MAINT_STATUS_OFFSET);
    if (run.status & (SFL_MAINT_STATUS_CACHE_DONE | SFL_MAINT_STATUS_REFUSED)) {
      run.done = tb.cycle();
      break;
    }
    if (!released && !w_seen) {
      for (const AxiWrite& write : tb.write_log) {
        if (write.line_addr == held_line) w_seen = tb.cycle();
      }
    }
    if (!released && w_seen && tb.cycle() - w_seen >= hold_cycles) {
      tb.release_write(held_line);
      released = true;
    }
    if (tb.cycle() - run.written > limit) {
      tb.fail(where + " not done after " + std::to_string(limit) + " cycles");
      break;
    }
    tb.step(4);
  }
  if (!released) {
    tb.release_write(held_line);
    if (run.done) tb.fail(where + " done while the B of line " + hex64(held_line) + " was held");
  }
  if (run.done && run.status != SFL_MAINT_STATUS_CACHE_DONE) {
    tb.fail(where + ": MAINT_STATUS " + hex64(run.status) + ", expected CACHE_DONE alone");
  }
  uint32_t readback = tb.read_reg(SFL_MAINT_CMD_OFFSET);
  if ((readback & SFL_MAINT_CMD_OPCODE_MASK) != code) {
    tb.fail(where + ": MAINT_CMD reads " + hex64(readback) + " after done");
  }
  return run;
}

std::vector<AxiWrite> writes_of(const TopTb& tb, const std::set<uint64_t>& lines) {
  std::vector<AxiWrite> writes;
  for (const AxiWrite& write : tb.write_log) {
    if (lines.count(write.line_addr)) writes.push_back(write);
  }
  return writes;
}

std::vector<MemoryWrite> expected_of(const MaintOutcome& outcome, const std::set<uint64_t>& lines) {
  std::vector<MemoryWrite> writes;
  for (const MemoryWrite& write : outcome.memory_writes) {
    if (lines.count(write.line_addr)) writes.push_back(write);
  }
  return writes;
}

// At most one write-back per traffic line
void check_traffic_writes(TopTb& tb, const StallBench& bench, const std::string& where) {
  std::map<uint64_t, unsigned> count;
  for (const AxiWrite& write : tb.write_log) ++count[write.line_addr];
  for (uint64_t line : *bench.traffic_lines) {
    if (count[line] > 1) {
      tb.fail(where + ": traffic line " + hex64(line) + " written back " + std::to_string(count[line]) +
              " times");
    }
  }
}

// Set-way clean and address invalidate against stalls
bool timing_maint_single_ops(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  if (!tb.wait_init()) return tb.finish();
  StallBench bench(tb);
  const unsigned offsets = 48;
  bench.preload(64);
  std::vector<uint64_t> clean_lines;
  std::vector<uint64_t> inval_lines;
  for (unsigned k = 0; k < offsets && tb.ok(); ++k) {
    clean_lines.push_back(bench.install(kOpWriteFull, bench.sets.take()));
    inval_lines.push_back(bench.install(k % 2 ? kOpWritePartial : kOpWriteFull, bench.sets.take()));
  }
  if (!tb.ok()) return tb.finish();
  bench.start_traffic(1.0);
  tb.step(200);

  for (unsigned k = 0; k < offsets && tb.ok(); ++k) {
    uint64_t line = clean_lines[k];
    MaintCommand clean;
    clean.op = MaintOp::kCleanSetWay;
    clean.set = bench.model.set_index(line);
    clean.way = unsigned(std::max(bench.model.find_way(line), 0));
    MaintOutcome expected = bench.model.maintain(clean);
    tb.write_log.clear();
    tb.keep_logs = true;
    run_command(tb, clean, k, line, 60, 20000);
    tb.keep_logs = false;
    std::string where = "CLEAN_SETWAY of line " + hex64(line) + " at offset " + std::to_string(k);
    if (expected.memory_writes.size() != 1) tb.fail(where + ": model expects no write-back");
    compare_axi_writes(tb, writes_of(tb, {line}), expected.memory_writes, where);
    if (tb.write_log.size() != 1) {
      tb.fail(where + ": " + std::to_string(tb.write_log.size()) + " AXI writes, expected 1");
    }
    check_cached(tb, bench.model, line, where);
    if (!tb.ok()) break;

    line = inval_lines[k];
    MaintCommand inval;
    inval.op = MaintOp::kInvalidateAddr;
    inval.line_addr = line;
    unsigned way = unsigned(std::max(bench.model.find_way(line), 0));
    bool dirty = bench.model.line(bench.model.set_index(line), way).dirty;
    bench.model.maintain(inval);
    tb.write_log.clear();
    tb.keep_logs = true;
    run_command(tb, inval, k, 0, 0, 20000);
    tb.keep_logs = false;
    if (dirty) tb.line_dropped(line);
    where = "INVAL_ADDR of line " + hex64(line) + " at offset " + std::to_string(k);
    if (!tb.write_log.empty()) {
      tb.fail(where + ": " + std::to_string(tb.write_log.size()) + " AXI writes, expected none");
    }
    check_cached(tb, bench.model, line, where);
  }

  // Invalidated lines read from memory
  bench.stop_traffic();
  for (uint64_t line : inval_lines) tb.send(make_request(tb.rng(), kOpRead, line, 0));
  tb.wait_idle();
  tb.set_final_clean(true);
  return tb.finish();
}

// Whole-slice clean and way disable against stalls
bool timing_maint_walks(const CaseArgs& args) {
  TopTb tb(args.name, args.seed, args.verilator_seed);
  tb.timing() = fixed_memory();
  tb.timing().latency_min = 80;
  tb.timing().latency_max = 400;
  if (!tb.wait_init()) return tb.finish();
  StallBench bench(tb);
  bench.preload(64);
  if (!tb.ok()) return tb.finish();

  // A third of the sets with a dirty line in way 0
  std::map<uint64_t, LineData> bank0;
  std::vector<MeshRequest> writes;
  for (unsigned i = 0; i < 640; ++i) {
    writes.push_back(make_request(tb.rng(), kOpWriteFull, line_in_set(bench.model, bench.sets.take(), tb.rng()), 0));
  }
  auto dirty_again = [&] {
    std::vector<MeshRequest> again = writes;
    for (MeshRequest& write : again) {
      write.wdata = random_line(tb.rng());
      bank0[write.line_addr] = write.wdata;
    }
    for (uint64_t line : bench.way1_lines) {
      again.push_back(make_request(tb.rng(), kOpWriteFull, line, 0));
      bench.model.access(to_request(again.back()));
    }
    send_answered(tb, again);
  };
  dirty_again();
  for (const auto& [line, data] : bank0) {
    TagView tag;
    backdoor::read_tag(bench.model.set_index(line), 0, &tag);
    if (!tag.valid || tag.line_addr != line) tb.fail("line " + hex64(line) + " not installed in way 0");
  }
  std::set<uint64_t> way1(bench.way1_lines.begin(), bench.way1_lines.end());
  std::set<uint64_t> way0(bench.traffic_lines->begin(), bench.traffic_lines->end());
  std::set<uint64_t> loaded;
  for (const auto& [line, data] : bank0) loaded.insert(line);
  auto bank0_writes = [&] {
    std::vector<MemoryWrite> expected;
    for (const auto& [line, data] : bank0) expected.push_back(MemoryWrite{line, data, kAllBytes});
    return expected;
  };
  bench.start_traffic(1.0);
  tb.step(200);

  // Whole-slice clean
  for (unsigned k = 0; k < 2 && tb.ok(); ++k) {
    if (k) dirty_again();
    MaintCommand clean;
    clean.op = MaintOp::kCleanAll;
    MaintOutcome expected = bench.model.maintain(clean);
    tb.write_log.clear();
    tb.keep_logs = true;
    CommandRun run = run_command(tb, clean, k, bench.way1_lines[k], 200, 200000);
    tb.keep_logs = false;
    std::string where = "CLEAN_ALL at offset " + std::to_string(k);
    std::printf("%s: done %llu cycles after the command, %zu AXI writes\n", where.c_str(),
                (unsigned long long)(run.done - run.written), tb.write_log.size());
    compare_axi_writes(tb, writes_of(tb, way1), expected_of(expected, way1), where + ", way 1");
    compare_axi_writes(tb, writes_of(tb, loaded), bank0_writes(), where + ", way 0");
    check_traffic_writes(tb, bench, where);
    for (uint64_t line : bench.way1_lines) check_cached(tb, bench.model, line, where);
  }

  // Way disable at the load of its bound
  if (!tb.ok()) return tb.finish();
  dirty_again();
  tb.agent(0).rate = 0.5;
  tb.step(200);
  MaintCommand disable;
  disable.op = MaintOp::kWayDisable;
  disable.way = 0;
  MaintOutcome expected = bench.model.maintain(disable);
  tb.write_log.clear();
  tb.keep_logs = true;
  uint32_t disabling = SFL_WAY_STATUS_DISABLING;
  CommandRun run = run_command(tb, disable, 2, writes[0].line_addr, 200, 200000, [&] {
    uint32_t status = tb.read_reg(SFL_WAY_STATUS_OFFSET);
    if (status != disabling) tb.fail("WAY_STATUS " + hex64(status) + " while way 0 is being disabled");
  });
  tb.keep_logs = false;
  tb.figure("way_disable_cycles_under_stalls", double(run.done - run.written), "<= 10000");
  if (!run.done || run.done - run.written > kWayDisableBound) {
    tb.fail("way flush-and-disable above 10000 cycles");
  }
  uint32_t way_status = tb.read_reg(SFL_WAY_STATUS_OFFSET);
  if (way_status != 1u) tb.fail("WAY_STATUS " + hex64(way_status) + " after WAY_DISABLE of way 0");
  compare_axi_writes(tb, writes_of(tb, loaded), bank0_writes(), "WAY_DISABLE, way 0");
  if (!writes_of(tb, way1).empty()) tb.fail("WAY_DISABLE of way 0 wrote back a line of way 1");
  check_traffic_writes(tb, bench, "WAY_DISABLE");
  for (uint64_t line : bench.way1_lines) check_cached(tb, bench.model, line, "WAY_DISABLE");
  for (const auto& [line, data] : bank0) {
    for (unsigned way = 0; way < kWays; ++way) {
      TagView tag;
      backdoor::read_tag(bench.model.set_index(line), way, &tag);
      if (tag.valid && tag.line_addr == line) {
        tb.fail("line " + hex64(line) + " still in way " + std::to_string(way) + " after WAY_DISABLE");
      }
    }
  }

  MaintCommand enable;
  enable.op = MaintOp::kWayEnable;
  enable.way = 0;
  bench.model.maintain(enable);
  run_command(tb, enable, 0, 0, 0, 20000);
  way_status = tb.read_reg(SFL_WAY_STATUS_OFFSET);
  if (way_status != 0) tb.fail("WAY_STATUS " + hex64(way_status) + " after WAY_ENABLE");

  bench.stop_traffic();
  tb.set_final_clean(true);
  return tb.finish();
}

// CASE TABLE
const CaseEntry kTimingCases[] = {
    {"timing_join_read", 0x5f1c7201, timing_join_read},
    {"timing_join_partial", 0x5f1c7202, timing_join_partial},
    {"timing_maint_single_ops", 0x5f1c7203, timing_maint_single_ops},
    {"timing_maint_walks", 0x5f1c7204, timing_maint_walks},
};

const int kTimingRegistered = register_cases(kTimingCases, sizeof(kTimingCases) / sizeof(kTimingCases[0]));

}  // namespace
}  // namespace sfl
