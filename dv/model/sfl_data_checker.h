#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "sfl_ref_model.h"

namespace sfl {

// Checks read data and memory writes of the slice with many requests in
// flight. Same-line order runs from acceptance to commit, so the value a read
// must return is fixed when it is accepted: the line after every write to it
// accepted earlier. Memory writes of one line are serialized, so each one
// must carry a version of the line no older than the previous one. Bytes of a
// granule that the expected value has poisoned are not compared.
class DataChecker {
 public:
  explicit DataChecker(std::function<LineData(uint64_t)> initial = nullptr);

  // Discards every outstanding request and starts over from the memory
  // contents given by initial.
  void reset(std::function<LineData(uint64_t)> initial = nullptr);

  // MESH SIDE
  // One call per accepted request, in acceptance order
  void request(uint16_t txn_id, uint8_t opcode, uint64_t line_addr);
  // One call per write-data flit, in arrival order
  void write_data(uint16_t txn_id, const LineData& data, uint64_t byte_en);
  // rsp_opcode 0 read data, 1 completion
  void response(uint8_t rsp_opcode, uint16_t txn_id, const LineData& data, bool status_error);

  // MEMORY SIDE
  void memory_write(uint64_t line_addr, const LineData& data, uint64_t strobe);
  // A read answered with an error status is accepted for this line (an AXI
  // read error the harness injected).
  void allow_read_error(uint64_t line_addr) { error_lines_.insert(line_addr); }
  // An invalidate dropped the line without a write-back: its value falls back
  // to the version memory holds.
  void line_dropped(uint64_t line_addr);
  // An AXI write error lost the line: nothing about it is compared any more.
  void line_unknown(uint64_t line_addr) { unknown_lines_.insert(line_addr); }
  // The line is settled again, with no request open to it and no copy in the
  // cache, so its value is the one memory holds and it is compared again.
  void line_relearn(uint64_t line_addr, const LineData& memory);
  // An AR of the line was accepted. Every write accepted before it was
  // committed ahead of the fetch or joined it.
  void fetch_started(uint64_t line_addr);
  // The fetch of the line got an AXI read error. memory is the line memory
  // held, so the version the fetch read can be found.
  void fetch_failed(uint64_t line_addr, const LineData& memory);
  // An uncorrectable data error was planted in the cached copy of a line
  // with nothing outstanding to it. From the latest version on, the granules
  // are expected poisoned until a write covers them whole. A clean line can be
  // dropped and fetched again without its poison, so it is taken only when
  // the caller knows it stays resident (clean_resident). False when the line
  // is refused or still has requests open.
  bool poison_resident(uint64_t line_addr, uint8_t granules, bool clean_resident = false);

  // END OF TEST
  // After a full clean every written line in memory must equal its latest version.
  void check_memory(const std::function<LineData(uint64_t)>& memory);
  // Latest accepted value of a line, when all its write data is known
  bool latest(uint64_t line_addr, LineData* value) const;

  uint64_t reads_checked() const { return reads_checked_; }
  uint64_t completions_checked() const { return completions_checked_; }
  uint64_t memory_writes_checked() const { return memory_writes_checked_; }
  uint64_t failures() const { return failures_; }
  size_t outstanding() const { return outstanding_; }
  const std::vector<std::string>& messages() const { return messages_; }

 private:
  struct Write {
    uint8_t opcode = 0;
    bool known = false;
    LineData data;
    uint64_t byte_en = kAllBytes;
  };
  struct History {
    size_t base = 0;                  // version number of versions[0]
    std::vector<LineData> versions;   // versions known so far, from base
    std::vector<uint8_t> loose;       // granules of each version with any value allowed
    std::vector<Write> writes;        // writes from version base on
    size_t memory_version = 0;        // version memory holds
    std::multiset<size_t> open_reads;  // versions outstanding reads expect
    size_t fetch_bound = 0;            // writes accepted before the latest AR
  };
  struct Pending {
    uint16_t txn_id = 0;
    uint8_t opcode = 0;
    uint64_t line_addr = 0;
    size_t version = 0;
    size_t write_index = 0;  // absolute write number, for writes
  };
  struct Deferred {
    Pending pending;
    LineData data;
  };

  History& history(uint64_t line_addr);
  void extend(History& line);
  void prune(History& line);
  void check_read(const Pending& pending, const LineData& data);
  void fail(const std::string& text);

  std::function<LineData(uint64_t)> initial_;
  std::unordered_map<uint64_t, History> lines_;
  std::unordered_map<uint16_t, std::deque<Pending>> by_txn_;
  std::deque<std::pair<uint64_t, size_t>> awaiting_data_;  // line, absolute write number
  std::vector<Deferred> deferred_;
  std::set<uint64_t> error_lines_;
  std::set<uint64_t> unknown_lines_;
  size_t outstanding_ = 0;
  uint64_t reads_checked_ = 0;
  uint64_t completions_checked_ = 0;
  uint64_t memory_writes_checked_ = 0;
  uint64_t failures_ = 0;
  std::vector<std::string> messages_;
};

}  // namespace sfl
