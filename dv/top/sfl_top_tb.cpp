#include "sfl_top_tb.h"

#include <algorithm>
#include <cstdio>

#include "Vsfl_slice.h"
#include "sfl_backdoor.h"
#include "sfl_regs.h"
#include "verilated.h"

namespace sfl {

std::string hex64(uint64_t value) {
  char buffer[24];
  std::snprintf(buffer, sizeof buffer, "0x%llx", (unsigned long long)value);
  return buffer;
}

LineData random_line(Rng& rng, double poison_probability) {
  LineData line;
  for (unsigned word = 0; word < kLineBytes / 8; ++word) {
    uint64_t value = rng.next();
    for (unsigned b = 0; b < 8; ++b) line.bytes[word * 8 + b] = uint8_t(value >> (8 * b));
  }
  if (poison_probability > 0.0 && rng.unit() < poison_probability) {
    line.poison = uint8_t(1u << rng.below(kGranules));
  }
  return line;
}

// Byte enables with whole granules, single bytes and empty masks mixed
uint64_t random_byte_en(Rng& rng) {
  switch (rng.below(5)) {
    case 0:
      return 0xffull << (8 * rng.below(kGranules));
    case 1:
      return 1ull << rng.below(kLineBytes);
    case 2:
      return rng.next() & rng.next();
    case 3:
      return rng.below(16) == 0 ? 0 : rng.next();
    default:
      return rng.next();
  }
}

MemoryTiming fixed_memory() {
  MemoryTiming timing;
  timing.latency_min = 120;
  timing.latency_max = 120;
  timing.ar_ready = 1.0;
  timing.aw_ready = 1.0;
  timing.w_ready = 1.0;
  timing.r_stall = 0.0;
  timing.b_stall = 0.0;
  return timing;
}

MemoryTiming busy_memory() {
  MemoryTiming timing;
  timing.ar_ready = 0.3;
  timing.aw_ready = 0.3;
  timing.w_ready = 0.35;
  timing.r_stall = 0.6;
  timing.b_stall = 0.6;
  return timing;
}

// LINE PACKING
template <typename Wide>
static void put_line(Wide& port, const LineData& line) {
  for (unsigned word = 0; word < kLineBytes / 4; ++word) {
    uint32_t value = 0;
    for (unsigned b = 0; b < 4; ++b) value |= uint32_t(line.bytes[word * 4 + b]) << (8 * b);
    port[word] = value;
  }
}

template <typename Wide>
static LineData get_line(const Wide& port, uint8_t poison) {
  LineData line;
  for (unsigned word = 0; word < kLineBytes / 4; ++word) {
    uint32_t value = port[word];
    for (unsigned b = 0; b < 4; ++b) line.bytes[word * 4 + b] = uint8_t(value >> (8 * b));
  }
  line.poison = poison;
  return line;
}

// CONSTRUCTION
TopTb::TopTb(const std::string& name, uint64_t seed, unsigned verilator_seed)
    : name_(name), context_(new VerilatedContext), rng_(seed) {
  context_->randReset(2);
  context_->randSeed(int(verilator_seed));
  context_->fatalOnError(false);
  context_->assertOn(true);
  dut_.reset(new Vsfl_slice(context_.get(), "sfl_slice"));
  std::printf("case %s seed %s verilator seed %u\n", name.c_str(), hex64(seed).c_str(),
              verilator_seed);

  // Random flop start-up needs a falling edge of the synchronized reset, whose
  // start value may already be low. A few clocks with rst_n high, unchecked
  // and with assertions off, raise it first.
  dut_->clk = 0;
  dut_->rst_n = 1;
  context_->assertOn(false);
  dut_->eval();
  for (unsigned i = 0; i < 4; ++i) {
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
  }
  context_->assertOn(true);
  reset(4, false);
}

TopTb::~TopTb() { dut_->final(); }

void TopTb::fail(const std::string& text) {
  ++failures_;
  if (failures_ <= 20) {
    std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, text.c_str());
    std::fflush(stdout);
  }
}

void TopTb::figure(const std::string& name, double value, const std::string& target) {
  std::printf("FIGURE %s %.3f (target %s)\n", name.c_str(), value, target.c_str());
}

// CLOCK AND RESET
void TopTb::step(unsigned cycles) {
  for (unsigned i = 0; i < cycles; ++i) {
    drive();
    dut_->eval();
    sample();
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    ++cycle_;
    if (context_->gotError() && failures_ == 0) fail("RTL assertion failed (message above)");
    bool busy = !outstanding_.empty() || !direct_.empty() || axi_in_flight() != 0 || !apb_.empty();
    if (!busy || in_reset_) last_progress_ = cycle_;
    if ((cycle_ & 1023) == 0 && !in_reset_) {
      for (const auto& [txn_id, pending] : outstanding_) {
        if (cycle_ - pending.accept_cycle > max_request_age_) {
          fail("txn " + hex64(txn_id) + " line " + hex64(pending.request.line_addr) +
               " unanswered for " + std::to_string(cycle_ - pending.accept_cycle) + " cycles");
          break;
        }
      }
    }
    if (!in_reset_ && req_credits_ == 0) ++credit_starved_cycles_;
    if (!in_reset_ && wdata_credits_ == 0 && !wdata_queue_.empty()) ++wdata_starved_cycles_;
    if (cycle_ - last_progress_ > watchdog_) {
      fail("watchdog: no progress for " + std::to_string(watchdog_) + " cycles with " +
           std::to_string(outstanding_.size()) + " requests and " +
           std::to_string(axi_in_flight()) + " AXI transactions outstanding");
      last_progress_ = cycle_;
    }
  }
}

void TopTb::reset(unsigned low_cycles, bool in_flight_traffic) {
  in_reset_ = true;
  dut_->rst_n = 0;

  // The mesh station and the AXI port are reset with the slice
  std::unordered_map<uint64_t, LineData> snapshot = memory_;
  checker_.reset([snapshot](uint64_t line_addr) {
    auto found = snapshot.find(line_addr);
    return found != snapshot.end() ? found->second : pattern_line(line_addr);
  });
  direct_.clear();
  direct_ids_.clear();
  for (unsigned id = 0; id < (1u << kAgentIdBits); ++id) {
    direct_ids_.push_back(uint16_t((kDirectAgent << kAgentIdBits) | id));
  }
  for (size_t a = 0; a < agents_.size(); ++a) {
    agents_[a].outstanding = 0;
    agents_[a].free_ids.clear();
    for (unsigned id = 0; id < (1u << kAgentIdBits); ++id) {
      agents_[a].free_ids.push_back(uint16_t((a << kAgentIdBits) | id));
    }
  }
  wdata_queue_.clear();
  outstanding_.clear();
  req_credits_ = 0;
  wdata_credits_ = 0;
  req_credit_pulses_ = 0;
  wdata_credit_pulses_ = 0;
  rsp_owed_ = rsp_grant_after_reset_;
  rsp_held_ = 0;
  first_credit_cycle_ = 0;
  first_accept_cycle_ = 0;
  uncredited_pending_ = false;
  orphan_pending_ = false;
  uncredited_wdata_pending_ = false;
  reads_.clear();
  r_active_ = false;
  aw_queue_.clear();
  w_queue_.clear();
  bresps_.clear();
  b_active_ = false;
  read_ids_.clear();
  write_ids_.clear();
  busy_lines_.clear();
  ar_held_ = aw_held_ = w_held_ = false;
  line_writes_.clear();
  axi_errors_.clear();
  unknown_requests_.clear();
  apb_.clear();
  apb_phase_ = ApbPhase::kIdle;
  bool first_access = apb_first_pending_;
  apb_first_pending_ = false;
  if (first_access) apb_.push_back(std::move(apb_first_));
  apb_quiet_in_reset_ = first_access;
  if (in_flight_traffic) std::printf("reset at cycle %llu\n", (unsigned long long)cycle_);
  reset_flit_now_ = reset_flit_pending_;
  reset_flit_pending_ = false;
  reset_flit_cycles_ = 0;

  if (low_cycles == 0) {
    // Asserted and released while clk is low, with no edge in between
    dut_->eval();
    check_reset_quiet();
  } else {
    step(low_cycles);
  }
  dut_->rst_n = 1;
  step(1);
  apb_setup_in_reset_ = first_access;
  step(1);
  apb_setup_in_reset_ = false;
  apb_quiet_in_reset_ = false;
  if (first_access) apb_phase_ = ApbPhase::kAccess;
  apb_reset_end_access_ = first_access;
  apb_reset_end_stalled_ = false;
  apb_reset_end_waited_ = false;
  reset_flit_now_ = false;
  in_reset_ = false;
  reset_end_ = cycle_;
  last_progress_ = cycle_;
}

bool TopTb::wait_init(uint64_t limit) {
  uint64_t start = cycle_;
  while (req_credit_pulses_ < kRequestCredits || wdata_credit_pulses_ < kWriteDataCredits) {
    if (cycle_ - start > limit) {
      fail("initialization: " + std::to_string(req_credit_pulses_) + " request and " +
           std::to_string(wdata_credit_pulses_) + " write-data credits after " +
           std::to_string(limit) + " cycles");
      return false;
    }
    step();
  }
  uint64_t sweep = first_credit_cycle_ - reset_end_;
  if (sweep > (1u << kDefaultSetBits) + 256 + 4) {
    fail("first credit " + std::to_string(sweep) + " cycles after reset, sweep bound 2304");
  }
  uint32_t status = read_reg(SFL_STATUS_OFFSET);
  if (!(status & SFL_STATUS_INIT_DONE)) fail("credits returned before STATUS.INIT_DONE");
  return ok();
}

bool TopTb::idle() const {
  return outstanding_.empty() && direct_.empty() && wdata_queue_.empty() && axi_in_flight() == 0 &&
         apb_.empty() && !ar_held_ && !aw_held_ && !w_held_ && !dut_->axi_arvalid &&
         !dut_->axi_awvalid && !dut_->axi_wvalid;
}

size_t TopTb::axi_in_flight() const {
  return reads_.size() + bresps_.size() + aw_queue_.size() + w_queue_.size() + (r_active_ ? 1 : 0) +
         (b_active_ ? 1 : 0);
}

bool TopTb::wait_idle(uint64_t limit) {
  uint64_t start = cycle_;
  while (!idle()) {
    if (cycle_ - start > limit) {
      fail("not idle after " + std::to_string(limit) + " cycles: " +
           std::to_string(outstanding_.size()) + " requests, " + std::to_string(axi_in_flight()) +
           " AXI transactions outstanding");
      return false;
    }
    step();
  }
  return true;
}

bool TopTb::wait_quiet(unsigned quiet_cycles, uint64_t limit) {
  uint64_t start = cycle_;
  unsigned quiet = 0;
  while (quiet < quiet_cycles) {
    if (!wait_idle(limit)) return false;
    step();
    quiet = idle() ? quiet + 1 : 0;
    if (cycle_ - start > limit) {
      fail("slice never quiet for " + std::to_string(quiet_cycles) + " cycles");
      return false;
    }
  }
  return true;
}

bool TopTb::agents_done() const {
  for (const Agent& agent : agents_) {
    if (agent.issued < agent.limit || agent.outstanding) return false;
  }
  return true;
}

void TopTb::add_agent(Agent agent) {
  size_t index = agents_.size();
  agent.free_ids.clear();
  for (unsigned id = 0; id < (1u << kAgentIdBits); ++id) {
    agent.free_ids.push_back(uint16_t((index << kAgentIdBits) | id));
  }
  agents_.push_back(std::move(agent));
}

uint16_t TopTb::take_id(unsigned agent_index) {
  std::vector<uint16_t>& pool = agent_index == kDirectAgent ? direct_ids_ : agents_[agent_index].free_ids;
  size_t pick = rng_.below(pool.size());
  uint16_t id = pool[pick];
  pool[pick] = pool.back();
  pool.pop_back();
  return id;
}

// DRIVE
void TopTb::drive() {
  drive_mesh();
  drive_axi();
  drive_apb();
}

void TopTb::sample() {
  if (in_reset_) {
    check_reset_quiet();
  } else {
    if (cycle_ == reset_end_ && (dut_->axi_rready || dut_->axi_bready)) {
      fail("axi_rready or axi_bready high in the first cycle after reset");
    }
    sample_mesh();
    sample_axi();
    sample_apb();
  }
}

void TopTb::check_reset_quiet() {
  struct Port {
    const char* name;
    bool value;
  };
  const Port ports[] = {
      {"slice_req_credit", bool(dut_->slice_req_credit)},
      {"slice_wdata_credit", bool(dut_->slice_wdata_credit)},
      {"slice_rsp_valid", bool(dut_->slice_rsp_valid)},
      {"axi_arvalid", bool(dut_->axi_arvalid)},
      {"axi_awvalid", bool(dut_->axi_awvalid)},
      {"axi_wvalid", bool(dut_->axi_wvalid)},
      {"axi_rready", bool(dut_->axi_rready)},
      {"axi_bready", bool(dut_->axi_bready)},
      {"apb_pready", bool(dut_->apb_pready)},
      {"apb_pslverr", bool(dut_->apb_pslverr)},
      {"slice_irq", bool(dut_->slice_irq)},
  };
  for (const Port& port : ports) {
    if (port.value) fail(std::string(port.name) + " high while the logic is in reset");
  }
}

void TopTb::drive_mesh() {
  req_valid_now_ = false;
  wdata_valid_now_ = false;
  rsp_credit_now_ = false;
  dut_->mesh_req_valid = 0;
  dut_->mesh_wdata_valid = 0;
  dut_->mesh_rsp_credit = 0;
  if (in_reset_) {
    // Credit pulses while in reset must be ignored
    dut_->mesh_rsp_credit = rng_.below(2);
    if (reset_flit_now_) {
      ++reset_flit_cycles_;
      dut_->mesh_req_valid = 1;
      dut_->mesh_req_opcode = reset_flit_.opcode;
      dut_->mesh_req_addr = reset_flit_.line_addr;
      dut_->mesh_req_txn_id = reset_flit_.txn_id;
      dut_->mesh_req_partition = reset_flit_.partition;
      dut_->mesh_req_prefetch = reset_flit_.prefetch;
      dut_->mesh_req_signature = reset_flit_.signature;
      dut_->mesh_wdata_valid = 1;
      dut_->mesh_wdata_txn_id = reset_flit_.txn_id;
      put_line(dut_->mesh_wdata_data, reset_flit_.wdata);
      dut_->mesh_wdata_byte_en = reset_flit_.byte_en;
      dut_->mesh_wdata_poison = reset_flit_.wdata.poison;
    }
    return;
  }

  // A flit without a credit, which the slice must drop
  if (uncredited_pending_) {
    uncredited_pending_ = false;
    dut_->mesh_req_valid = 1;
    dut_->mesh_req_opcode = uncredited_.opcode;
    dut_->mesh_req_addr = uncredited_.line_addr;
    dut_->mesh_req_txn_id = uncredited_.txn_id;
    dut_->mesh_req_partition = uncredited_.partition;
    dut_->mesh_req_prefetch = uncredited_.prefetch;
    dut_->mesh_req_signature = uncredited_.signature;
  } else if (req_credits_ > 0) {
    MeshRequest request;
    bool have = false;
    if (!direct_.empty() && !direct_ids_.empty()) {
      request = direct_.front();
      direct_.pop_front();
      request.agent = kDirectAgent;
      request.txn_id = take_id(kDirectAgent);
      if (keep_logs) direct_log.push_back(request.txn_id);
      have = true;
    } else if (direct_.empty()) {
      for (size_t k = 0; k < agents_.size() && !have; ++k) {
        size_t index = (agent_next_ + k) % agents_.size();
        Agent& agent = agents_[index];
        if (agent.issued >= agent.limit || agent.outstanding >= agent.max_outstanding ||
            agent.free_ids.empty() || rng_.unit() >= agent.rate) {
          continue;
        }
        agent.generate(rng_, request);
        request.agent = int(index);
        request.txn_id = take_id(unsigned(index));
        ++agent.issued;
        ++agent.outstanding;
        agent_next_ = index + 1;
        have = true;
      }
    }
    if (have) {
      --req_credits_;
      req_valid_now_ = true;
      req_now_ = request;
      dut_->mesh_req_valid = 1;
      dut_->mesh_req_opcode = request.opcode;
      dut_->mesh_req_addr = request.line_addr;
      dut_->mesh_req_txn_id = request.txn_id;
      dut_->mesh_req_partition = request.partition;
      dut_->mesh_req_prefetch = request.prefetch;
      dut_->mesh_req_signature = request.signature;
      if (request.opcode != kOpWritePartial) request.byte_en = kAllBytes;
      checker_.request(request.txn_id, request.opcode, request.line_addr);
      outstanding_[request.txn_id] = Pending{request, cycle_};
      ++accepted_;
      if (!first_accept_cycle_) first_accept_cycle_ = cycle_;
      last_progress_ = cycle_;
      if (request.opcode >= kOpWriteFull && request.opcode <= kOpStash) {
        wdata_queue_.push_back(request);
        LineWrites& writes = line_writes_[request.line_addr];
        ++writes.since_axi_write;
        ++writes.open;
      } else if (request.opcode > kOpStash) {
        unknown_requests_.push_back(request);
      }
    }
  }

  // A flit with no request waiting for it goes only where it cannot be taken
  // for the flit of a write
  bool write_now = dut_->mesh_req_valid && dut_->mesh_req_opcode >= kOpWriteFull &&
                   dut_->mesh_req_opcode <= kOpStash;
  if (uncredited_wdata_pending_ && wdata_credits_ == 0 && wdata_queue_.empty()) {
    uncredited_wdata_pending_ = false;
    wdata_valid_now_ = true;
    dut_->mesh_wdata_valid = 1;
    dut_->mesh_wdata_txn_id = uncredited_wdata_id_;
    put_line(dut_->mesh_wdata_data, uncredited_wdata_);
    dut_->mesh_wdata_byte_en = rng_.next();
    dut_->mesh_wdata_poison = uncredited_wdata_.poison;
  } else if (orphan_pending_ && wdata_queue_.empty() && !write_now && wdata_credits_ > 0) {
    orphan_pending_ = false;
    --wdata_credits_;
    wdata_valid_now_ = true;
    dut_->mesh_wdata_valid = 1;
    dut_->mesh_wdata_txn_id = orphan_txn_id_;
    put_line(dut_->mesh_wdata_data, orphan_data_);
    dut_->mesh_wdata_byte_en = rng_.next();
    dut_->mesh_wdata_poison = orphan_data_.poison;
  } else if (!wdata_queue_.empty() && wdata_credits_ > 0 &&
      !(wdata_delay_ > 0.0 && rng_.unit() < wdata_delay_)) {
    const MeshRequest& flit = wdata_queue_.front();
    --wdata_credits_;
    wdata_valid_now_ = true;
    dut_->mesh_wdata_valid = 1;
    dut_->mesh_wdata_txn_id = corrupt_wdata_id_ ? flit.txn_id ^ 0x800 : flit.txn_id;
    if (corrupt_wdata_id_) corrupted_wdata_id_ = uint16_t(flit.txn_id ^ 0x800);
    corrupt_wdata_id_ = false;
    put_line(dut_->mesh_wdata_data, flit.wdata);
    dut_->mesh_wdata_byte_en = flit.opcode == kOpWritePartial ? flit.byte_en : rng_.next();
    dut_->mesh_wdata_poison = flit.wdata.poison;
    checker_.write_data(flit.txn_id, flit.wdata, flit.byte_en);
    wdata_queue_.pop_front();
  }

  // Response credit
  if (rsp_owed_ > 0 && !(rsp_withhold_ > 0.0 && rng_.unit() < rsp_withhold_)) {
    rsp_credit_now_ = true;
    dut_->mesh_rsp_credit = 1;
  }
}

void TopTb::sample_mesh() {
  if (dut_->slice_req_credit) {
    ++req_credits_;
    ++req_credit_pulses_;
    if (!first_credit_cycle_) first_credit_cycle_ = cycle_;
    if (req_credits_ > kRequestCredits) fail("more than 32 request credits returned");
  }
  if (dut_->slice_wdata_credit) {
    ++wdata_credits_;
    ++wdata_credit_pulses_;
    if (wdata_credits_ > kWriteDataCredits) fail("more than 32 write-data credits returned");
  }

  if (dut_->slice_rsp_valid) {
    if (rsp_held_ == 0) {
      fail("response sent without a response credit");
    } else {
      --rsp_held_;
    }
    ++rsp_owed_;
    MeshResponse response;
    response.opcode = dut_->slice_rsp_opcode;
    response.txn_id = dut_->slice_rsp_txn_id;
    response.data = get_line(dut_->slice_rsp_data, dut_->slice_rsp_poison);
    response.error = dut_->slice_rsp_status;
    response.cycle = cycle_;
    auto found = outstanding_.find(response.txn_id);
    if (found == outstanding_.end()) {
      fail("response for txn " + hex64(response.txn_id) + " with no request outstanding");
    } else {
      const MeshRequest& request = found->second.request;
      response.accept_cycle = found->second.accept_cycle;
      if (response.opcode == 1) {
        bool zero = response.data.poison == 0;
        for (uint8_t byte : response.data.bytes) zero = zero && byte == 0;
        if (!zero) fail("completion for txn " + hex64(response.txn_id) + " with nonzero data");
      }
      checker_.response(response.opcode, response.txn_id, response.data, response.error);
      if (request.opcode >= kOpWriteFull && request.opcode <= kOpStash) {
        auto writes = line_writes_.find(request.line_addr);
        if (writes != line_writes_.end() && writes->second.open) --writes->second.open;
      }
      if (request.agent == int(kDirectAgent)) {
        direct_ids_.push_back(response.txn_id);
      } else if (request.agent >= 0 && size_t(request.agent) < agents_.size()) {
        Agent& agent = agents_[size_t(request.agent)];
        agent.free_ids.push_back(response.txn_id);
        --agent.outstanding;
      }
      outstanding_.erase(found);
    }
    if (keep_logs) rsp_log.push_back(response);
    ++responses_;
    last_progress_ = cycle_;
  }
  if (rsp_credit_now_) {
    ++rsp_held_;
    --rsp_owed_;
  }
}

// AXI SLAVE
unsigned TopTb::latency() {
  return timing_.latency_min + unsigned(rng_.below(timing_.latency_max - timing_.latency_min + 1));
}

unsigned TopTb::error_resp() {
  if (timing_.decode_error <= 0.0 && timing_.exclusive_okay <= 0.0) return 2;
  double roll = rng_.unit();
  if (roll < timing_.decode_error) return 3;
  return roll < timing_.decode_error + timing_.exclusive_okay ? 1 : 2;
}

LineData TopTb::memory_line(uint64_t line_addr) const {
  auto found = memory_.find(line_addr);
  return found != memory_.end() ? found->second : pattern_line(line_addr);
}

bool TopTb::read_pending(uint64_t line_addr) const {
  for (const Read& read : reads_) {
    if (read.line_addr == line_addr) return true;
  }
  return r_active_ && !r_current_.stray && r_current_.line_addr == line_addr;
}

bool TopTb::write_pending(uint64_t line_addr) const {
  for (const WriteAddress& address : aw_queue_) {
    if (address.line_addr == line_addr) return true;
  }
  for (const WriteResponse& response : bresps_) {
    if (response.line_addr == line_addr) return true;
  }
  return b_active_ && !b_current_.stray && b_current_.line_addr == line_addr;
}

void TopTb::drive_axi() {
  dut_->axi_arready = 0;
  dut_->axi_awready = 0;
  dut_->axi_wready = 0;
  dut_->axi_rvalid = 0;
  dut_->axi_bvalid = 0;
  if (in_reset_) return;
  ar_ready_now_ = rng_.unit() < timing_.ar_ready;
  aw_ready_now_ = rng_.unit() < timing_.aw_ready;
  w_ready_now_ = rng_.unit() < timing_.w_ready;
  dut_->axi_arready = ar_ready_now_;
  dut_->axi_awready = aw_ready_now_;
  dut_->axi_wready = w_ready_now_;

  // R: a beat once shown is held until RREADY
  if (!r_active_) {
    if (!stray_r_.empty()) {
      auto [id, resp] = stray_r_.front();
      r_current_ = Read{id, 0, 0, resp != 0, true, resp};
      stray_r_.pop_front();
      r_data_ = random_line(rng_);
      r_active_ = true;
    } else if (!reads_.empty() && !(timing_.r_stall > 0.0 && rng_.unit() < timing_.r_stall)) {
      std::vector<size_t> due;
      for (size_t i = 0; i < reads_.size(); ++i) {
        if (reads_[i].due <= cycle_ && !held_reads_.count(reads_[i].line_addr)) due.push_back(i);
      }
      if (!due.empty()) {
        size_t pick = due[rng_.below(due.size())];
        r_current_ = reads_[pick];
        reads_.erase(reads_.begin() + long(pick));
        r_data_ = r_current_.error ? random_line(rng_, 0.5) : memory_line(r_current_.line_addr);
        r_active_ = true;
      }
    }
  }
  if (r_active_) {
    dut_->axi_rvalid = 1;
    dut_->axi_rid = r_current_.id;
    put_line(dut_->axi_rdata, r_data_);
    dut_->axi_rresp = r_current_.error ? r_current_.resp : 0;
    dut_->axi_rlast = 1;
    dut_->axi_ruser = r_data_.poison;
  }

  // B
  for (auto release = write_releases_.begin(); release != write_releases_.end();) {
    if (release->second <= cycle_) {
      held_writes_.erase(release->first);
      release = write_releases_.erase(release);
    } else {
      ++release;
    }
  }
  if (!b_active_) {
    if (!stray_b_.empty()) {
      auto [id, resp] = stray_b_.front();
      b_current_ = WriteResponse{id, 0, 0, resp != 0, true, resp};
      stray_b_.pop_front();
      b_active_ = true;
    } else if (!bresps_.empty() && !(timing_.b_stall > 0.0 && rng_.unit() < timing_.b_stall)) {
      std::vector<size_t> due;
      for (size_t i = 0; i < bresps_.size(); ++i) {
        if (bresps_[i].due <= cycle_ && !held_writes_.count(bresps_[i].line_addr)) due.push_back(i);
      }
      if (!due.empty()) {
        size_t pick = due[rng_.below(due.size())];
        b_current_ = bresps_[pick];
        bresps_.erase(bresps_.begin() + long(pick));
        b_active_ = true;
      }
    }
  }
  if (b_active_) {
    dut_->axi_bvalid = 1;
    dut_->axi_bid = b_current_.id;
    dut_->axi_bresp = b_current_.error ? b_current_.resp : 0;
  }
}

void TopTb::sample_axi() {
  // AR
  bool arvalid = dut_->axi_arvalid;
  uint64_t araddr = dut_->axi_araddr;
  unsigned arid = dut_->axi_arid;
  if (ar_held_ && (!arvalid || araddr != ar_held_addr_ || arid != ar_held_id_)) {
    fail("AR withdrawn or changed before ARREADY");
  }
  if (arvalid) {
    if (dut_->axi_arlen != 0 || dut_->axi_arsize != 6 || dut_->axi_arburst != 1 ||
        dut_->axi_arcache != 3 || dut_->axi_arprot != 0 || (araddr & 63) != 0) {
      fail("AR attributes wrong at address " + hex64(araddr));
    }
  }
  if (arvalid && ar_ready_now_) {
    uint64_t line_addr = araddr >> 6;
    if (read_ids_.count(arid)) fail("AR ID " + std::to_string(arid) + " reused while in flight");
    if (busy_lines_.count(line_addr)) {
      fail("AR of line " + hex64(line_addr) + " while another AXI transaction of it is outstanding");
    }
    read_ids_.insert(arid);
    busy_lines_.insert(line_addr);
    auto forced = forced_read_errors_.find(line_addr);
    unsigned resp = 0;
    if (forced != forced_read_errors_.end()) {
      resp = forced->second ? forced->second : error_resp();
      forced_read_errors_.erase(forced);
    } else if (timing_.read_error > 0.0 && rng_.unit() < timing_.read_error) {
      resp = error_resp();
    }
    bool error = resp != 0;
    reads_.push_back(Read{arid, line_addr, cycle_ + latency(), error, false, resp});
    checker_.fetch_started(line_addr);
    ++ar_count_;
    if (keep_logs) ar_log.push_back(line_addr);
    last_progress_ = cycle_;
  }
  ar_held_ = arvalid && !ar_ready_now_;
  ar_held_addr_ = araddr;
  ar_held_id_ = arid;

  // R
  if (r_active_ && !dut_->axi_rready) ++r_stalled_cycles_;
  if (r_active_ && dut_->axi_rready) {
    if (!r_current_.stray) {
      if (keep_logs) r_log.push_back({r_current_.line_addr, cycle_});
      read_ids_.erase(r_current_.id);
      busy_lines_.erase(busy_lines_.find(r_current_.line_addr));
      if (r_current_.error) {
        ++read_errors_sent_;
        error_reads_.push_back({r_current_.line_addr, r_current_.id});
        axi_errors_.push_back(
            AxiError{false, r_current_.line_addr, r_current_.id, r_current_.resp, cycle_});
        checker_.allow_read_error(r_current_.line_addr);
        checker_.fetch_failed(r_current_.line_addr, memory_line(r_current_.line_addr));
      }
    }
    r_active_ = false;
    last_progress_ = cycle_;
  }

  // AW
  bool awvalid = dut_->axi_awvalid;
  uint64_t awaddr = dut_->axi_awaddr;
  unsigned awid = dut_->axi_awid;
  if (aw_held_ && (!awvalid || awaddr != aw_held_addr_ || awid != aw_held_id_)) {
    fail("AW withdrawn or changed before AWREADY");
  }
  if (awvalid) {
    if (dut_->axi_awlen != 0 || dut_->axi_awsize != 6 || dut_->axi_awburst != 1 ||
        dut_->axi_awcache != 3 || dut_->axi_awprot != 0 || (awaddr & 63) != 0) {
      fail("AW attributes wrong at address " + hex64(awaddr));
    }
  }
  if (awvalid && aw_ready_now_) {
    uint64_t line_addr = awaddr >> 6;
    if (write_ids_.count(awid)) fail("AW ID " + std::to_string(awid) + " reused while in flight");
    if (busy_lines_.count(line_addr)) {
      fail("AW of line " + hex64(line_addr) + " while another AXI transaction of it is outstanding");
    }
    write_ids_.insert(awid);
    busy_lines_.insert(line_addr);

    // Writes still open may commit after this write's data was taken
    LineWrites& writes = line_writes_[line_addr];
    aw_queue_.push_back(WriteAddress{awid, line_addr, writes.since_axi_write > 0});
    writes.since_axi_write = writes.open;
    ++aw_count_;
    last_progress_ = cycle_;
  }
  aw_held_ = awvalid && !aw_ready_now_;
  aw_held_addr_ = awaddr;
  aw_held_id_ = awid;

  // W
  bool wvalid = dut_->axi_wvalid;
  uint64_t wstrb = dut_->axi_wstrb;
  if (w_held_ && (!wvalid || wstrb != w_held_strobe_)) fail("W withdrawn or changed before WREADY");
  if (wvalid && !dut_->axi_wlast) fail("W beat without WLAST");
  if (wvalid && w_ready_now_) {
    w_queue_.push_back(WriteBeat{get_line(dut_->axi_wdata, dut_->axi_wuser), wstrb});
    last_progress_ = cycle_;
  }
  w_held_ = wvalid && !w_ready_now_;
  w_held_strobe_ = wstrb;
  pair_writes();

  // B
  if (b_active_ && dut_->axi_bready) {
    if (!b_current_.stray) {
      write_ids_.erase(b_current_.id);
      busy_lines_.erase(busy_lines_.find(b_current_.line_addr));
      if (b_current_.error) {
        axi_errors_.push_back(
            AxiError{true, b_current_.line_addr, b_current_.id, b_current_.resp, cycle_});
      }
    }
    b_active_ = false;
    last_progress_ = cycle_;
  }
}

void TopTb::pair_writes() {
  while (!aw_queue_.empty() && !w_queue_.empty()) {
    WriteAddress address = aw_queue_.front();
    WriteBeat beat = w_queue_.front();
    aw_queue_.pop_front();
    w_queue_.pop_front();
    auto forced = forced_write_errors_.find(address.line_addr);
    unsigned resp = 0;
    if (forced != forced_write_errors_.end()) {
      resp = forced->second ? forced->second : error_resp();
      forced_write_errors_.erase(forced);
    } else if (timing_.write_error > 0.0 && rng_.unit() < timing_.write_error) {
      resp = error_resp();
    }
    bool error = resp != 0;
    ++axi_writes_checked_;
    if (!address.dirtied) {
      fail("AXI write of line " + hex64(address.line_addr) + " strobe " + hex64(beat.strobe) +
           " with no mesh write to it since its previous AXI write or the latest reset");
    }
    checker_.memory_write(address.line_addr, beat.data, beat.strobe);
    if (error) {
      // The data is lost to memory, so the line is no longer known
      ++write_errors_sent_;
      checker_.line_unknown(address.line_addr);
    } else {
      memory_[address.line_addr] = merge_line(memory_line(address.line_addr), beat.data, beat.strobe);
    }
    if (keep_logs) write_log.push_back(AxiWrite{address.line_addr, beat.data, beat.strobe, error});
    bresps_.push_back(WriteResponse{address.id, address.line_addr, cycle_ + latency(), error, false, resp});
  }
}

// APB MASTER
void TopTb::apb_post(bool write, uint32_t addr, uint32_t data, uint8_t strobe,
                     std::function<void(uint32_t, bool)> done) {
  apb_.push_back(ApbOp{write, addr, data, strobe, std::move(done)});
}

uint32_t TopTb::read_reg(uint32_t addr, bool* slverr) {
  bool done = false;
  uint32_t value = 0;
  apb_post(false, addr, 0, 0, [&](uint32_t data, bool error) {
    done = true;
    value = data;
    if (slverr) *slverr = error;
  });
  uint64_t start = cycle_;
  while (!done) {
    if (cycle_ - start > 1000) {
      fail("APB read of " + hex64(addr) + " never completed");
      apb_.clear();
      apb_phase_ = ApbPhase::kIdle;
      return 0;
    }
    step();
  }
  return value;
}

bool TopTb::write_reg(uint32_t addr, uint32_t data, uint8_t strobe) {
  bool done = false;
  bool slverr = false;
  apb_post(true, addr, data, strobe, [&](uint32_t, bool error) {
    done = true;
    slverr = error;
  });
  uint64_t start = cycle_;
  while (!done) {
    if (cycle_ - start > 1000) {
      fail("APB write of " + hex64(addr) + " never completed");
      apb_.clear();
      apb_phase_ = ApbPhase::kIdle;
      return false;
    }
    step();
  }
  return !slverr;
}

bool TopTb::irq() const { return dut_->slice_irq; }

void TopTb::apb_at_reset_end(bool write, uint32_t addr, uint32_t data, uint8_t strobe,
                             std::function<void(uint32_t, bool)> done) {
  apb_first_ = ApbOp{write, addr, data, strobe, std::move(done)};
  apb_first_pending_ = true;
}

void TopTb::drive_apb() {
  if (in_reset_ && apb_setup_in_reset_) {
    const ApbOp& op = apb_.front();
    dut_->apb_psel = 1;
    dut_->apb_penable = 0;
    dut_->apb_pwrite = op.write;
    dut_->apb_paddr = op.addr;
    dut_->apb_pwdata = op.data;
    dut_->apb_pstrb = op.write ? op.strobe : 0;
    dut_->apb_pprot = 0;
    return;
  }
  if (in_reset_ && apb_quiet_in_reset_) {
    dut_->apb_psel = 0;
    dut_->apb_penable = 0;
    return;
  }
  if (in_reset_) {
    // An access attempted during reset must not complete
    dut_->apb_psel = 1;
    dut_->apb_penable = 1;
    dut_->apb_pwrite = 0;
    dut_->apb_paddr = SFL_ID_OFFSET;
    return;
  }
  if (apb_phase_ == ApbPhase::kIdle && !apb_.empty()) apb_phase_ = ApbPhase::kSetup;
  if (apb_phase_ == ApbPhase::kIdle) {
    dut_->apb_psel = 0;
    dut_->apb_penable = 0;
    return;
  }
  const ApbOp& op = apb_.front();
  dut_->apb_psel = 1;
  dut_->apb_penable = apb_phase_ == ApbPhase::kAccess;
  dut_->apb_pwrite = op.write;
  dut_->apb_paddr = op.addr;
  dut_->apb_pwdata = op.data;
  dut_->apb_pstrb = op.write ? op.strobe : 0;
  dut_->apb_pprot = 0;
}

void TopTb::sample_apb() {
  if (apb_phase_ == ApbPhase::kSetup) {
    apb_phase_ = ApbPhase::kAccess;
    return;
  }
  if (apb_phase_ != ApbPhase::kAccess) return;
  if (!dut_->apb_pready && apb_reset_end_access_ && !apb_reset_end_waited_) {
    // Its setup phase fell in reset, so the access phase may wait one cycle
    apb_reset_end_waited_ = true;
    return;
  }
  if (!dut_->apb_pready && apb_reset_end_access_) {
    apb_reset_end_stalled_ = true;
    apb_reset_end_access_ = false;
    apb_.pop_front();
    apb_phase_ = ApbPhase::kIdle;
    return;
  }
  if (!dut_->apb_pready) {
    fail("APB access phase with PREADY low");
    return;
  }
  apb_reset_end_access_ = false;
  ApbOp op = std::move(apb_.front());
  apb_.pop_front();
  apb_phase_ = ApbPhase::kIdle;
  apb_access_cycle_ = cycle_;
  last_progress_ = cycle_;
  if (op.done) op.done(dut_->apb_prdata, dut_->apb_pslverr);
}

// INVARIANTS
void TopTb::line_dropped(uint64_t line_addr) {
  checker_.line_dropped(line_addr);
  auto writes = line_writes_.find(line_addr);
  if (writes != line_writes_.end()) writes->second.since_axi_write = writes->second.open;
}

void TopTb::line_relearned(uint64_t line_addr) {
  checker_.line_relearn(line_addr, memory_line(line_addr));
  auto writes = line_writes_.find(line_addr);
  if (writes != line_writes_.end()) writes->second.since_axi_write = writes->second.open;
}

bool TopTb::clean_and_compare() {
  if (!ok() || in_reset_) return false;
  uint64_t start = cycle_;
  while (!(read_reg(SFL_STATUS_OFFSET) & SFL_STATUS_INIT_DONE) && ok()) {
    if (cycle_ - start > 6000) {
      fail("STATUS.INIT_DONE not set before the final clean");
      return false;
    }
    step(16);
  }

  // A command the case left running must end first
  start = cycle_;
  while ((read_reg(SFL_MAINT_STATUS_OFFSET) & SFL_MAINT_STATUS_CACHE_BUSY) && ok()) {
    if (cycle_ - start > 400000) {
      fail("cache command still running 400000 cycles into the final clean");
      return false;
    }
    step(64);
  }
  write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_CACHE_DONE | SFL_MAINT_STATUS_REFUSED);
  write_reg(SFL_MAINT_CMD_OFFSET, SFL_MAINT_CLEAN_ALL);
  start = cycle_;
  while (ok()) {
    uint32_t status = read_reg(SFL_MAINT_STATUS_OFFSET);
    if (status & SFL_MAINT_STATUS_REFUSED) {
      fail("final CLEAN_ALL refused");
      return false;
    }
    if (status & SFL_MAINT_STATUS_CACHE_DONE) break;
    if (cycle_ - start > 400000) {
      fail("final CLEAN_ALL not done after 400000 cycles");
      return false;
    }
    step(64);
  }
  if (!wait_idle()) return false;
  checker_.check_memory([this](uint64_t line_addr) { return memory_line(line_addr); });
  std::printf("final clean: done in %llu cycles, memory compared\n",
              (unsigned long long)(cycle_ - start));
  return ok();
}

uint64_t TopTb::check_occupancy() {
  std::vector<uint64_t> counted(kPartitions, 0);
  uint64_t lines = 0;
  for (unsigned set = 0; set < backdoor::sets(); ++set) {
    for (unsigned way = 0; way < backdoor::ways(); ++way) {
      TagView view;
      if (!backdoor::read_tag(set, way, &view)) {
        fail("backdoor cannot read the tag of set " + std::to_string(set) + " way " +
             std::to_string(way));
        return lines;
      }
      if (view.valid) {
        ++counted[view.partition];
        ++lines;
      }
    }
  }
  if (backdoor::sets() == 0) fail("backdoor finds no tag RAM");
  for (unsigned p = 0; p < kPartitions; ++p) {
    uint32_t occupancy = read_reg(SFL_OCCUPANCY_OFFSET(p));
    if (occupancy != counted[p]) {
      fail("OCCUPANCY[" + std::to_string(p) + "] reads " + std::to_string(occupancy) + ", " +
           std::to_string(counted[p]) + " valid lines of the partition in the tag RAM");
    }
  }
  return lines;
}

// END OF TEST
bool TopTb::finish() {
  if (ok() && !in_reset_) {
    wait_quiet(40);
    if (final_clean_ && outstanding_.empty() && clean_and_compare()) {
      uint64_t failures = failures_;
      uint64_t lines = check_occupancy();
      if (failures_ == failures) {
        std::printf("occupancy: %llu valid lines, every partition matches\n", (unsigned long long)lines);
      }
    }
    if (!outstanding_.empty()) fail(std::to_string(outstanding_.size()) + " requests never answered");
    if (req_credits_ != kRequestCredits || wdata_credits_ != kWriteDataCredits) {
      fail("idle with " + std::to_string(req_credits_) + " request and " +
           std::to_string(wdata_credits_) + " write-data credits");
    }
  }
  for (const std::string& message : checker_.messages()) {
    if (&message - checker_.messages().data() >= 20) break;
    std::printf("CHECKER %s\n", message.c_str());
  }
  std::printf(
      "%s: %llu cycles, %llu requests, %llu responses, %llu reads and %llu completions checked, "
      "%llu memory writes checked, %llu AR, %llu AW, %llu checker failures, %llu harness failures\n",
      name_.c_str(), (unsigned long long)cycle_, (unsigned long long)accepted_,
      (unsigned long long)responses_, (unsigned long long)checker_.reads_checked(),
      (unsigned long long)checker_.completions_checked(),
      (unsigned long long)checker_.memory_writes_checked(), (unsigned long long)ar_count_,
      (unsigned long long)aw_count_, (unsigned long long)checker_.failures(),
      (unsigned long long)failures_);
  return ok();
}

// EXACT RUNNER
static bool same_write(const AxiWrite& seen, const MemoryWrite& expected) {
  if (seen.line_addr != expected.line_addr || seen.strobe != expected.strobe) return false;
  if (seen.data.poison != expected.data.poison) return false;
  // Bytes of a poisoned granule are not specified
  for (unsigned b = 0; b < kLineBytes; ++b) {
    if ((expected.data.poison >> (b / 8)) & 1) continue;
    if (((expected.strobe >> b) & 1) && seen.data.bytes[b] != expected.data.bytes[b]) return false;
  }
  return true;
}

static bool compare_writes(TopTb& tb, const std::vector<AxiWrite>& seen,
                           const std::vector<MemoryWrite>& expected, const std::string& where) {
  std::vector<bool> used(seen.size(), false);
  bool good = seen.size() == expected.size();
  for (const MemoryWrite& write : expected) {
    bool found = false;
    for (size_t i = 0; i < seen.size() && !found; ++i) {
      if (!used[i] && same_write(seen[i], write)) used[i] = found = true;
    }
    if (!found) {
      good = false;
      tb.fail(where + ": expected AXI write of line " + hex64(write.line_addr) + " strobe " +
              hex64(write.strobe) + "\n  data " + hex_line(write.data));
    }
  }
  for (size_t i = 0; i < seen.size(); ++i) {
    if (!used[i]) {
      good = false;
      tb.fail(where + ": unexpected AXI write of line " + hex64(seen[i].line_addr) + " strobe " +
              hex64(seen[i].strobe) + "\n  data " + hex_line(seen[i].data));
    }
  }
  return good;
}

bool compare_axi_writes(TopTb& tb, const std::vector<AxiWrite>& seen,
                        const std::vector<MemoryWrite>& expected, const std::string& where) {
  return compare_writes(tb, seen, expected, where);
}

static std::string describe(const Request& request) {
  static const char* names[] = {"read", "write", "partial", "stash"};
  std::string op = request.opcode <= kOpStash ? names[request.opcode]
                                              : "opcode " + std::to_string(request.opcode);
  return op + " line " + hex64(request.line_addr) + " part " + std::to_string(request.partition) +
         " sig " + hex64(request.signature) + (request.prefetch ? " pf" : "");
}

bool ExactRunner::access(const Request& request) {
  if (!tb_.wait_quiet(16)) return false;
  Outcome out = model_.access(request);
  last_ = out;
  if (request.memory_read_error && out.memory_read) tb_.force_read_error(request.line_addr);
  tb_.ar_log.clear();
  tb_.write_log.clear();
  tb_.rsp_log.clear();
  tb_.keep_logs = true;

  MeshRequest mesh;
  mesh.opcode = request.opcode;
  mesh.line_addr = request.line_addr;
  mesh.partition = request.partition;
  mesh.prefetch = request.prefetch;
  mesh.signature = request.signature;
  mesh.wdata = request.wdata;
  mesh.byte_en = request.opcode == kOpWritePartial ? request.byte_en : kAllBytes;
  tb_.send(mesh);
  bool quiet = tb_.wait_quiet(16);
  tb_.keep_logs = false;
  if (!quiet) return false;

  std::string where = describe(request) + " (model set " + std::to_string(out.set) +
                      (out.hit ? " hit way " + std::to_string(out.hit_way) : " miss") +
                      (out.allocated ? " victim way " + std::to_string(out.victim_way) : "") +
                      (out.bypass ? " bypass" : "") + (out.write_through ? " write-through" : "") + ")";
  bool good = true;
  if (out.hit) ++hits_;
  if (!out.hit && !out.error) ++misses_;
  if (out.bypass) ++bypasses_;
  if (out.write_through) ++write_throughs_;
  if (out.victim_dirty) ++victims_dirty_;

  // Response
  if (tb_.rsp_log.size() != 1) {
    tb_.fail(where + ": " + std::to_string(tb_.rsp_log.size()) + " responses");
    good = false;
  } else {
    const MeshResponse& response = tb_.rsp_log[0];
    uint8_t opcode = out.rsp_data ? 0 : 1;
    if (response.opcode != opcode || response.error != out.rsp_error) {
      tb_.fail(where + ": response opcode " + std::to_string(response.opcode) + " status " +
               std::to_string(response.error) + ", expected " + std::to_string(opcode) + " and " +
               std::to_string(out.rsp_error));
      good = false;
    } else if (out.rsp_data) {
      bool same = response.data.poison == out.rsp.poison;
      for (unsigned b = 0; b < kLineBytes && same; ++b) {
        if (!((out.rsp.poison >> (b / 8)) & 1)) same = response.data.bytes[b] == out.rsp.bytes[b];
      }
      if (!same) {
        tb_.fail(where + ": read data\n  expected " + hex_line(out.rsp) + "\n  observed " +
                 hex_line(response.data));
        good = false;
      }
    }
  }

  // AXI reads
  size_t reads = out.memory_read ? 1 : 0;
  if (tb_.ar_log.size() != reads || (reads && tb_.ar_log[0] != request.line_addr)) {
    std::string seen;
    for (uint64_t line : tb_.ar_log) seen += " " + hex64(line);
    tb_.fail(where + ": AXI reads seen [" + seen + " ], expected " + std::to_string(reads));
    good = false;
  }

  // AXI writes
  if (!compare_writes(tb_, tb_.write_log, out.memory_writes, where)) good = false;
  return good;
}

bool ExactRunner::maintain(const MaintCommand& command) {
  if (!tb_.wait_quiet(16)) return false;

  // Dirty lines an invalidate drops, for the data checker
  std::vector<uint64_t> dropped;
  bool invalidate_only = command.op == MaintOp::kInvalidateAddr ||
                         command.op == MaintOp::kInvalidateSetWay ||
                         command.op == MaintOp::kInvalidateAll;
  if (invalidate_only) {
    auto note = [&](unsigned set, unsigned way) {
      const LineState& state = model_.line(set, way);
      if (state.valid && state.dirty && model_.way_state(way) != WayState::kDisabled) {
        dropped.push_back(model_.line_addr_of(state.tag, set));
      }
    };
    if (command.op == MaintOp::kInvalidateAddr) {
      int way = model_.find_way(command.line_addr);
      if (way >= 0) note(model_.set_index(command.line_addr), unsigned(way));
    } else if (command.op == MaintOp::kInvalidateSetWay) {
      note(command.set, command.way);
    } else {
      for (unsigned set = 0; set < model_.sets(); ++set) {
        for (unsigned way = 0; way < kWays; ++way) note(set, way);
      }
    }
  }

  MaintOutcome out = model_.maintain(command);
  tb_.write_log.clear();
  tb_.keep_logs = true;
  tb_.write_reg(SFL_MAINT_ADDR_LO_OFFSET, uint32_t(command.line_addr));
  tb_.write_reg(SFL_MAINT_ADDR_HI_OFFSET, uint32_t(command.line_addr >> 32));
  tb_.write_reg(SFL_MAINT_ARG_OFFSET, (command.set & SFL_MAINT_ARG_SET_MASK) |
                                          ((command.way & 15) << SFL_MAINT_ARG_WAY_SHIFT) |
                                          ((command.group & 3) << SFL_MAINT_ARG_GROUP_SHIFT));
  unsigned code = unsigned(command.op) + 1;
  tb_.write_reg(SFL_MAINT_CMD_OFFSET, code);
  bool predictor = command.op == MaintOp::kPredictorFlush || command.op == MaintOp::kSamplerRotate;
  uint32_t done_bit = predictor ? SFL_MAINT_STATUS_PRED_DONE : SFL_MAINT_STATUS_CACHE_DONE;
  uint64_t start = tb_.cycle();
  uint32_t status = 0;
  for (;;) {
    status = tb_.read_reg(SFL_MAINT_STATUS_OFFSET);
    if (status & (done_bit | SFL_MAINT_STATUS_REFUSED)) break;
    if (tb_.cycle() - start > 200000) {
      tb_.fail("maintenance command " + hex64(code) + " not done after 200000 cycles");
      break;
    }
    tb_.step(8);
  }
  bool good = (status & done_bit) != 0;
  std::string where = "maintenance command " + hex64(code);
  if (status & SFL_MAINT_STATUS_REFUSED) {
    tb_.fail(where + " refused");
    good = false;
  }
  tb_.wait_quiet(16);
  tb_.keep_logs = false;
  if (!compare_writes(tb_, tb_.write_log, out.memory_writes, where)) good = false;
  for (uint64_t line_addr : dropped) tb_.line_dropped(line_addr);
  tb_.write_reg(SFL_MAINT_STATUS_OFFSET, SFL_MAINT_STATUS_CACHE_DONE | SFL_MAINT_STATUS_PRED_DONE);
  return good;
}

bool ExactRunner::compare_counters() {
  bool good = true;
  for (unsigned p = 0; p < kPartitions; ++p) {
    uint32_t occupancy = tb_.read_reg(SFL_OCCUPANCY_OFFSET(p));
    uint32_t misses = tb_.read_reg(SFL_MISS_COUNT_OFFSET(p));
    uint32_t selector = tb_.read_reg(SFL_DUEL_SEL_OFFSET(p));
    if (occupancy != model_.occupancy(p) || misses != model_.miss_count(p) ||
        selector != model_.selector(p)) {
      tb_.fail("partition " + std::to_string(p) + " counters: occupancy " +
               std::to_string(occupancy) + " miss " + std::to_string(misses) + " selector " +
               std::to_string(selector) + ", model " + std::to_string(model_.occupancy(p)) + " " +
               std::to_string(model_.miss_count(p)) + " " + std::to_string(model_.selector(p)));
      good = false;
    }
  }
  return good;
}

void ExactRunner::commit() {
  const Config& shadow = model_.shadow();
  uint32_t policy = (shadow.policy_mode & 3) | (shadow.bypass_enable ? SFL_POLICY_BYPASS_ENABLE : 0) |
                    (uint32_t(shadow.stash_partition & 15) << SFL_POLICY_STASH_PARTITION_SHIFT) |
                    (shadow.stash_override ? SFL_POLICY_STASH_OVERRIDE : 0);
  uint32_t groups = 0;
  for (unsigned p = 0; p < kPartitions; ++p) groups |= uint32_t(shadow.part_group[p] & 3) << (2 * p);
  tb_.write_reg(SFL_POLICY_OFFSET, policy);
  tb_.write_reg(SFL_PART_GROUP_OFFSET, groups);
  for (unsigned p = 0; p < kPartitions; ++p) {
    tb_.write_reg(SFL_WAY_MASK_OFFSET(p), shadow.way_mask[p]);
    tb_.write_reg(SFL_QUOTA_OFFSET(p), shadow.quota_min[p] | (uint32_t(shadow.quota_max[p]) << 16));
  }
  tb_.write_reg(SFL_COMMIT_OFFSET, SFL_COMMIT_GO);
  tb_.step(8);
  if (tb_.read_reg(SFL_STATUS_OFFSET) & SFL_STATUS_COMMIT_PENDING) {
    tb_.fail("STATUS.COMMIT_PENDING still set 8 cycles after the commit write");
  }
  model_.commit();
}

}  // namespace sfl
