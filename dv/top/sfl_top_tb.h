#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "sfl_data_checker.h"
#include "sfl_ref_model.h"
#include "sfl_trace_gen.h"

class Vsfl_slice;
class VerilatedContext;

namespace sfl {

constexpr unsigned kRequestCredits = 32;
constexpr unsigned kWriteDataCredits = 32;
constexpr unsigned kAxiIds = 64;
constexpr unsigned kAgentIdBits = 9;  // transaction IDs per agent
constexpr unsigned kDirectAgent = 7;  // ID space of directed requests

struct MeshRequest {
  uint8_t opcode = kOpRead;
  uint64_t line_addr = 0;
  uint16_t txn_id = 0;
  uint8_t partition = 0;
  bool prefetch = false;
  uint16_t signature = 0;
  LineData wdata;
  uint64_t byte_en = kAllBytes;
  int agent = -1;
};

struct MeshResponse {
  uint8_t opcode = 0;
  uint16_t txn_id = 0;
  LineData data;
  bool error = false;
  uint64_t cycle = 0;
  uint64_t accept_cycle = 0;
};

struct AxiWrite {
  uint64_t line_addr = 0;
  LineData data;
  uint64_t strobe = 0;
  bool error = false;
};

// Traffic of one requester or of the stash agent. The generator fills in
// everything but the transaction ID.
struct Agent {
  std::string name;
  double rate = 1.0;
  unsigned max_outstanding = 64;
  std::function<void(Rng&, MeshRequest&)> generate;
  unsigned outstanding = 0;
  uint64_t issued = 0;
  uint64_t limit = ~0ull;
  std::vector<uint16_t> free_ids;
};

struct MemoryTiming {
  unsigned latency_min = 80;
  unsigned latency_max = 400;
  double ar_ready = 0.8;
  double aw_ready = 0.8;
  double w_ready = 0.8;
  double r_stall = 0.1;
  double b_stall = 0.1;
  double read_error = 0.0;
  double write_error = 0.0;
  double decode_error = 0.0;  // share of the errors above sent as DECERR rather than SLVERR
  double exclusive_okay = 0.0;  // share sent as EXOKAY, which the slice must take as an error
};

// Fixed 120-cycle round trip with no backpressure, as the bandwidth target states
MemoryTiming fixed_memory();
MemoryTiming busy_memory();

class TopTb {
 public:
  TopTb(const std::string& name, uint64_t seed, unsigned verilator_seed);
  ~TopTb();

  // CLOCK AND RESET
  void step(unsigned cycles = 1);
  // rst_n low for the given cycles, then the two synchronizer cycles. Returns
  // with the next step being the first cycle after reset. With 0 cycles
  // rst_n pulses low between two rising edges of clk.
  void reset(unsigned low_cycles, bool in_flight_traffic);
  // The next reset ends with the setup phase of this access, so that its
  // access phase is the first cycle after reset. APB is idle before it.
  void apb_at_reset_end(bool write, uint32_t addr, uint32_t data, uint8_t strobe,
                        std::function<void(uint32_t, bool)> done);
  // That access met PREADY low in the second cycle of its access phase and
  // was dropped, so the case can go on with APB idle. It is not counted as a
  // failure here.
  bool apb_reset_end_stalled() const { return apb_reset_end_stalled_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t reset_end() const { return reset_end_; }
  bool wait_init(uint64_t limit = 6000);
  bool wait_idle(uint64_t limit = 60000);
  bool wait_quiet(unsigned quiet_cycles, uint64_t limit = 60000);
  bool idle() const;

  // MESH
  void add_agent(Agent agent);
  void clear_agents() { agents_.clear(); }
  Agent& agent(size_t index) { return agents_[index]; }
  size_t agents() const { return agents_.size(); }
  bool agents_done() const;
  void send(const MeshRequest& request) { direct_.push_back(request); }
  size_t direct_pending() const { return direct_.size(); }
  void set_rsp_withhold(double probability) { rsp_withhold_ = probability; }
  void set_wdata_delay(double probability) { wdata_delay_ = probability; }
  // Protocol errors of the mesh
  void corrupt_next_wdata_id() { corrupt_wdata_id_ = true; }
  bool wdata_id_corruption_pending() const { return corrupt_wdata_id_; }
  // The ID the latest corrupted flit carried
  uint16_t corrupted_wdata_id() const { return corrupted_wdata_id_; }
  void grant_rsp_credits(unsigned count) { rsp_owed_ += count; }
  // Response credits granted and not yet spent, as the mesh counts them
  unsigned rsp_credits_held() const { return rsp_held_; }
  unsigned rsp_credits_owed() const { return rsp_owed_; }
  unsigned req_credits() const { return req_credits_; }
  unsigned wdata_credits() const { return wdata_credits_; }
  size_t outstanding() const { return outstanding_.size(); }
  uint64_t accepted() const { return accepted_; }
  uint64_t responses() const { return responses_; }
  uint64_t first_credit_cycle() const { return first_credit_cycle_; }
  // First request the harness sent after the latest reset, 0 before it
  uint64_t first_accept_cycle() const { return first_accept_cycle_; }
  // Drives one request flit in the next cycle without a credit and without
  // expecting a response
  void send_without_credit(const MeshRequest& request) {
    uncredited_ = request;
    uncredited_pending_ = true;
  }
  bool req_valid_now() const { return req_valid_now_; }
  bool wdata_valid_now() const { return wdata_valid_now_; }
  // Drives one write-data flit that belongs to no write request, with a
  // credit, in the first cycle no write flit is waiting and no write request
  // is driven
  void send_orphan_wdata(uint16_t txn_id, const LineData& data) {
    orphan_txn_id_ = txn_id;
    orphan_data_ = data;
    orphan_pending_ = true;
  }
  bool orphan_pending() const { return orphan_pending_; }
  // Drives one write-data flit in the first cycle the mesh holds no
  // write-data credit and no flit of a write is waiting, spending no credit.
  // A request sent without a credit in the same cycle goes beside it.
  void send_wdata_without_credit(uint16_t txn_id, const LineData& data) {
    uncredited_wdata_id_ = txn_id;
    uncredited_wdata_ = data;
    uncredited_wdata_pending_ = true;
  }
  bool send_pending_without_credit() const { return uncredited_pending_ || uncredited_wdata_pending_; }
  // Response credits the mesh grants from the first cycle after each reset
  void set_rsp_grant_after_reset(unsigned count) { rsp_grant_after_reset_ = count; }
  // During the next reset only, this request flit and a write-data flit with
  // its ID and data are driven in every cycle the logic is in reset, rst_n
  // low and the two synchronizer cycles. The slice must take neither.
  void drive_flits_in_reset(const MeshRequest& request) {
    reset_flit_ = request;
    reset_flit_pending_ = true;
  }
  // Cycles of the latest reset in which those flits were driven
  unsigned reset_flit_cycles() const { return reset_flit_cycles_; }

  // AXI MEMORY
  MemoryTiming& timing() { return timing_; }
  LineData memory_line(uint64_t line_addr) const;
  // The next R or B of the line carries an error, with the given response or,
  // for 0, one picked as for random errors
  void force_read_error(uint64_t line_addr, unsigned resp = 0) { forced_read_errors_[line_addr] = resp; }
  void force_write_error(uint64_t line_addr, unsigned resp = 0) { forced_write_errors_[line_addr] = resp; }
  // Held R beats and B responses of a line stay in memory until released
  void hold_read(uint64_t line_addr) { held_reads_.insert(line_addr); }
  void release_read(uint64_t line_addr) { held_reads_.erase(line_addr); }
  void hold_write(uint64_t line_addr) { held_writes_.insert(line_addr); }
  void release_write(uint64_t line_addr) { held_writes_.erase(line_addr); }
  // The held B of the line may go out from the given cycle on
  void release_write_at(uint64_t line_addr, uint64_t cycle) { write_releases_[line_addr] = cycle; }
  bool read_pending(uint64_t line_addr) const;
  bool write_pending(uint64_t line_addr) const;
  void inject_stray_r(unsigned id, unsigned resp = 0) { stray_r_.push_back({id, resp}); }
  void inject_stray_b(unsigned id, unsigned resp = 0) { stray_b_.push_back({id, resp}); }
  size_t axi_in_flight() const;
  uint64_t ar_count() const { return ar_count_; }
  uint64_t aw_count() const { return aw_count_; }
  uint64_t read_errors_sent() const { return read_errors_sent_; }
  // Cycles in which an R beat was shown with RREADY low
  uint64_t r_stalled_cycles() const { return r_stalled_cycles_; }
  uint64_t write_errors_sent() const { return write_errors_sent_; }
  const std::vector<std::pair<uint64_t, unsigned>>& error_reads() const { return error_reads_; }
  // Every R and B error handed to the slice since the latest reset
  struct AxiError {
    bool write = false;
    uint64_t line_addr = 0;
    unsigned id = 0;
    unsigned resp = 0;
    uint64_t cycle = 0;
  };
  const std::vector<AxiError>& axi_errors() const { return axi_errors_; }
  // Unknown-opcode requests sent since the latest reset
  const std::vector<MeshRequest>& unknown_requests() const { return unknown_requests_; }

  // Logs for exact comparison, cleared by the test
  std::vector<uint64_t> ar_log;
  std::vector<std::pair<uint64_t, uint64_t>> r_log;  // line and cycle of each R handshake
  std::vector<AxiWrite> write_log;
  std::vector<MeshResponse> rsp_log;
  std::vector<uint16_t> direct_log;  // transaction IDs of directed requests, in sending order
  bool keep_logs = false;

  // APB
  uint32_t read_reg(uint32_t addr, bool* slverr = nullptr);
  bool write_reg(uint32_t addr, uint32_t data, uint8_t strobe = 0xf);
  void apb_post(bool write, uint32_t addr, uint32_t data, uint8_t strobe,
                std::function<void(uint32_t, bool)> done);
  bool apb_busy() const { return !apb_.empty(); }
  // Cycle of the access phase of the latest completed APB access
  uint64_t apb_access_cycle() const { return apb_access_cycle_; }
  bool irq() const;

  // CHECKING
  DataChecker& checker() { return checker_; }
  // An invalidate or an uncorrectable tag dropped the line: its value falls
  // back to memory, and it needs a new write before its next write-back
  void line_dropped(uint64_t line_addr);
  // A line left unknown is settled in memory, with nothing in flight and no
  // copy in the cache, and is checked again from memory's value
  void line_relearned(uint64_t line_addr);
  // A whole-slice clean after any running cache command, then memory against
  // the checker for every line ever written
  bool clean_and_compare();
  // Valid lines per partition read through the backdoor against OCCUPANCY,
  // with nothing in flight. An uncorrectable tag word counts by its raw
  // fields. Returns the lines counted.
  uint64_t check_occupancy();
  // The whole-slice clean, the memory comparison and the occupancy check in finish()
  void set_final_clean(bool enable) { final_clean_ = enable; }
  uint64_t axi_writes_checked() const { return axi_writes_checked_; }
  void fail(const std::string& text);
  bool ok() const { return failures_ == 0 && checker_.failures() == 0; }
  uint64_t failures() const { return failures_; }
  Rng& rng() { return rng_; }
  void set_watchdog(uint64_t cycles) { watchdog_ = cycles; }
  void set_max_request_age(uint64_t cycles) { max_request_age_ = cycles; }
  uint64_t credit_starved_cycles() const { return credit_starved_cycles_; }
  uint64_t wdata_starved_cycles() const { return wdata_starved_cycles_; }
  void figure(const std::string& name, double value, const std::string& target);
  // Prints checker messages and the summary, true on pass
  bool finish();

 private:
  void drive();
  void sample();
  void check_reset_quiet();
  void drive_mesh();
  void sample_mesh();
  void drive_axi();
  void sample_axi();
  void drive_apb();
  void sample_apb();
  unsigned latency();
  unsigned error_resp();
  void pair_writes();
  uint16_t take_id(unsigned agent_index);

  struct Read {
    unsigned id = 0;
    uint64_t line_addr = 0;
    uint64_t due = 0;
    bool error = false;
    bool stray = false;
    unsigned resp = 0;
  };
  struct WriteAddress {
    unsigned id = 0;
    uint64_t line_addr = 0;
    bool dirtied = false;  // a mesh write may have dirtied the line since its previous AXI write
  };
  struct WriteBeat {
    LineData data;
    uint64_t strobe = 0;
  };
  struct WriteResponse {
    unsigned id = 0;
    uint64_t line_addr = 0;
    uint64_t due = 0;
    bool error = false;
    bool stray = false;
    unsigned resp = 0;
  };
  // Mesh writes of one line against its AXI writes
  struct LineWrites {
    unsigned since_axi_write = 0;  // writes that may have dirtied the line since its latest AW
    unsigned open = 0;             // writes accepted and not yet completed
  };
  struct Pending {
    MeshRequest request;
    uint64_t accept_cycle = 0;
  };
  struct ApbOp {
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    uint8_t strobe = 0xf;
    std::function<void(uint32_t, bool)> done;
  };

  std::string name_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vsfl_slice> dut_;
  Rng rng_;
  DataChecker checker_;
  uint64_t cycle_ = 0;
  uint64_t reset_end_ = 0;
  bool in_reset_ = true;
  unsigned reset_sync_ = 0;
  uint64_t failures_ = 0;
  uint64_t watchdog_ = 8000;
  uint64_t last_progress_ = 0;
  uint64_t max_request_age_ = 30000;
  uint64_t credit_starved_cycles_ = 0;
  uint64_t wdata_starved_cycles_ = 0;
  bool final_clean_ = false;
  std::unordered_map<uint64_t, LineWrites> line_writes_;
  uint64_t axi_writes_checked_ = 0;
  std::vector<MeshRequest> unknown_requests_;

  // mesh station
  std::vector<Agent> agents_;
  size_t agent_next_ = 0;
  std::deque<MeshRequest> direct_;
  std::vector<uint16_t> direct_ids_;
  std::deque<MeshRequest> wdata_queue_;
  std::unordered_map<uint16_t, Pending> outstanding_;
  unsigned req_credits_ = 0;
  unsigned wdata_credits_ = 0;
  unsigned req_credit_pulses_ = 0;
  unsigned wdata_credit_pulses_ = 0;
  unsigned rsp_owed_ = kRequestCredits;
  unsigned rsp_held_ = 0;
  double rsp_withhold_ = 0.0;
  double wdata_delay_ = 0.0;
  bool corrupt_wdata_id_ = false;
  uint16_t corrupted_wdata_id_ = 0;
  bool req_valid_now_ = false;
  bool wdata_valid_now_ = false;
  bool rsp_credit_now_ = false;
  MeshRequest req_now_;
  uint64_t accepted_ = 0;
  uint64_t responses_ = 0;
  uint64_t first_credit_cycle_ = 0;
  uint64_t first_accept_cycle_ = 0;
  MeshRequest uncredited_;
  bool uncredited_pending_ = false;
  uint16_t orphan_txn_id_ = 0;
  LineData orphan_data_;
  bool orphan_pending_ = false;
  uint16_t uncredited_wdata_id_ = 0;
  LineData uncredited_wdata_;
  bool uncredited_wdata_pending_ = false;
  unsigned rsp_grant_after_reset_ = kRequestCredits;
  MeshRequest reset_flit_;
  bool reset_flit_pending_ = false;
  bool reset_flit_now_ = false;
  unsigned reset_flit_cycles_ = 0;

  // AXI slave
  MemoryTiming timing_;
  std::unordered_map<uint64_t, LineData> memory_;
  std::vector<Read> reads_;
  bool r_active_ = false;
  Read r_current_;
  LineData r_data_;
  std::deque<WriteAddress> aw_queue_;
  std::deque<WriteBeat> w_queue_;
  std::vector<WriteResponse> bresps_;
  bool b_active_ = false;
  WriteResponse b_current_;
  std::set<unsigned> read_ids_;
  std::set<unsigned> write_ids_;
  std::multiset<uint64_t> busy_lines_;
  std::map<uint64_t, unsigned> forced_read_errors_;
  std::map<uint64_t, unsigned> forced_write_errors_;
  std::set<uint64_t> held_reads_;
  std::set<uint64_t> held_writes_;
  std::map<uint64_t, uint64_t> write_releases_;  // line, first cycle its B may go out
  std::deque<std::pair<unsigned, unsigned>> stray_r_;  // ID, response
  std::deque<std::pair<unsigned, unsigned>> stray_b_;
  bool ar_ready_now_ = false;
  bool aw_ready_now_ = false;
  bool w_ready_now_ = false;
  bool ar_held_ = false;
  bool aw_held_ = false;
  bool w_held_ = false;
  uint64_t ar_held_addr_ = 0;
  unsigned ar_held_id_ = 0;
  uint64_t aw_held_addr_ = 0;
  unsigned aw_held_id_ = 0;
  uint64_t w_held_strobe_ = 0;
  uint64_t ar_count_ = 0;
  uint64_t aw_count_ = 0;
  uint64_t read_errors_sent_ = 0;
  uint64_t r_stalled_cycles_ = 0;
  uint64_t write_errors_sent_ = 0;
  std::vector<std::pair<uint64_t, unsigned>> error_reads_;  // line, AXI ID
  std::vector<AxiError> axi_errors_;

  // APB master
  std::deque<ApbOp> apb_;
  enum class ApbPhase { kIdle, kSetup, kAccess } apb_phase_ = ApbPhase::kIdle;
  uint64_t apb_access_cycle_ = 0;
  bool apb_first_pending_ = false;
  ApbOp apb_first_;
  bool apb_quiet_in_reset_ = false;
  bool apb_setup_in_reset_ = false;
  bool apb_reset_end_access_ = false;
  bool apb_reset_end_stalled_ = false;
  bool apb_reset_end_waited_ = false;
};

// Reference-model runner for requests that are each alone in the slice
class ExactRunner {
 public:
  ExactRunner(TopTb& tb, RefModel& model) : tb_(tb), model_(model) {}

  // Sends the request alone and compares response, AXI reads and AXI writes
  bool access(const Request& request);
  // Writes the arguments and the command, waits for done and compares the write-backs
  bool maintain(const MaintCommand& command);
  // OCCUPANCY, MISS_COUNT and DUEL_SEL of every partition
  bool compare_counters();
  // Shadow registers from the model's shadow configuration, then a commit
  void commit();
  uint64_t hits() const { return hits_; }
  uint64_t misses() const { return misses_; }
  uint64_t bypasses() const { return bypasses_; }
  uint64_t write_throughs() const { return write_throughs_; }
  uint64_t victims_dirty() const { return victims_dirty_; }
  // Model outcome of the latest access
  const Outcome& last() const { return last_; }

 private:
  TopTb& tb_;
  RefModel& model_;
  uint64_t hits_ = 0;
  uint64_t misses_ = 0;
  uint64_t bypasses_ = 0;
  uint64_t write_throughs_ = 0;
  uint64_t victims_dirty_ = 0;
  Outcome last_;
};

// AXI writes seen against a model's list, in any order
bool compare_axi_writes(TopTb& tb, const std::vector<AxiWrite>& seen,
                        const std::vector<MemoryWrite>& expected, const std::string& where);
LineData random_line(Rng& rng, double poison_probability = 0.0);
uint64_t random_byte_en(Rng& rng);
std::string hex64(uint64_t value);

}  // namespace sfl
