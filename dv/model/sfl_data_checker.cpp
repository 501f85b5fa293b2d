#include "sfl_data_checker.h"

#include <algorithm>
#include <cstdio>

namespace sfl {

static std::string hex(uint64_t value) {
  char buffer[24];
  std::snprintf(buffer, sizeof buffer, "0x%llx", (unsigned long long)value);
  return buffer;
}

// Poison is compared on granules the strobe covers whole, bytes on strobed
// bytes of granules the expected line has not poisoned. Loose granules take
// any value.
static bool line_matches(const LineData& observed, const LineData& expected, uint64_t strobe,
                         uint8_t loose = 0) {
  for (unsigned g = 0; g < kGranules; ++g) {
    uint64_t granule = (strobe >> (8 * g)) & 0xff;
    if (granule == 0 || ((loose >> g) & 1)) continue;
    bool expected_poison = (expected.poison >> g) & 1;
    if (granule == 0xff && expected_poison != bool((observed.poison >> g) & 1)) return false;
    if (expected_poison) continue;
    for (unsigned b = 8 * g; b < 8 * g + 8; ++b) {
      if (((strobe >> b) & 1) && observed.bytes[b] != expected.bytes[b]) return false;
    }
  }
  return true;
}

static uint8_t full_granules(uint64_t byte_en) {
  uint8_t full = 0;
  for (unsigned g = 0; g < kGranules; ++g) {
    if (((byte_en >> (8 * g)) & 0xff) == 0xff) full |= uint8_t(1u << g);
  }
  return full;
}

DataChecker::DataChecker(std::function<LineData(uint64_t)> initial) { reset(std::move(initial)); }

void DataChecker::reset(std::function<LineData(uint64_t)> initial) {
  if (initial) {
    initial_ = std::move(initial);
  } else if (!initial_) {
    initial_ = [](uint64_t line_addr) { return pattern_line(line_addr); };
  }
  lines_.clear();
  by_txn_.clear();
  awaiting_data_.clear();
  deferred_.clear();
  error_lines_.clear();
  unknown_lines_.clear();
  outstanding_ = 0;
}

void DataChecker::fail(const std::string& text) {
  ++failures_;
  if (messages_.size() < 1000) messages_.push_back(text);
}

DataChecker::History& DataChecker::history(uint64_t line_addr) {
  auto found = lines_.find(line_addr);
  if (found != lines_.end()) return found->second;
  History& line = lines_[line_addr];
  line.versions.push_back(initial_(line_addr));
  line.loose.push_back(0);
  return line;
}

void DataChecker::extend(History& line) {
  while (line.versions.size() - 1 < line.writes.size()) {
    const Write& write = line.writes[line.versions.size() - 1];
    if (!write.known) break;
    line.versions.push_back(merge_line(line.versions.back(), write.data, write.byte_en));
    line.loose.push_back(line.loose.back() & uint8_t(~full_granules(write.byte_en)));
  }
}

void DataChecker::prune(History& line) {
  size_t needed = line.memory_version;
  if (!line.open_reads.empty()) needed = std::min(needed, *line.open_reads.begin());
  size_t drop = needed - line.base;
  if (drop == 0 || drop >= line.versions.size()) return;
  line.versions.erase(line.versions.begin(), line.versions.begin() + long(drop));
  line.loose.erase(line.loose.begin(), line.loose.begin() + long(drop));
  line.writes.erase(line.writes.begin(), line.writes.begin() + long(drop));
  line.base += drop;
}

// MESH SIDE
void DataChecker::request(uint16_t txn_id, uint8_t opcode, uint64_t line_addr) {
  Pending pending{txn_id, opcode, line_addr, 0, 0};
  if (opcode == kOpRead) {
    History& line = history(line_addr);
    pending.version = line.base + line.writes.size();
    line.open_reads.insert(pending.version);
  } else if (opcode <= kOpStash) {
    History& line = history(line_addr);
    Write write;
    write.opcode = opcode;
    line.writes.push_back(write);
    pending.write_index = line.base + line.writes.size() - 1;
    awaiting_data_.push_back({line_addr, pending.write_index});
  }
  by_txn_[txn_id].push_back(pending);
  ++outstanding_;
}

void DataChecker::write_data(uint16_t txn_id, const LineData& data, uint64_t byte_en) {
  if (awaiting_data_.empty()) {
    fail("write data for txn " + hex(txn_id) + " with no write request waiting");
    return;
  }
  auto [line_addr, write_index] = awaiting_data_.front();
  awaiting_data_.pop_front();
  History& line = history(line_addr);
  Write& write = line.writes[write_index - line.base];
  write.known = true;
  write.data = data;
  write.byte_en = write.opcode == kOpWritePartial ? byte_en : kAllBytes;
  extend(line);

  // Reads waiting on this data
  std::vector<Deferred> still_waiting;
  for (const Deferred& waiting : deferred_) {
    History& target = history(waiting.pending.line_addr);
    if (waiting.pending.version - target.base < target.versions.size()) {
      check_read(waiting.pending, waiting.data);
    } else {
      still_waiting.push_back(waiting);
    }
  }
  deferred_.swap(still_waiting);
}

void DataChecker::check_read(const Pending& pending, const LineData& data) {
  History& line = history(pending.line_addr);
  const LineData& expected = line.versions[pending.version - line.base];
  uint8_t loose = line.loose[pending.version - line.base];
  ++reads_checked_;
  if (!unknown_lines_.count(pending.line_addr) && !line_matches(data, expected, kAllBytes, loose)) {
    fail("read txn " + hex(pending.txn_id) + " line " + hex(pending.line_addr) + " version " +
         std::to_string(pending.version) + "\n  expected " + hex_line(expected) + "\n  observed " +
         hex_line(data));
  }
  line.open_reads.erase(line.open_reads.find(pending.version));
  prune(line);
}

void DataChecker::response(uint8_t rsp_opcode, uint16_t txn_id, const LineData& data,
                           bool status_error) {
  auto found = by_txn_.find(txn_id);
  if (found == by_txn_.end() || found->second.empty()) {
    fail("response for txn " + hex(txn_id) + " with no request outstanding");
    return;
  }
  Pending pending = found->second.front();
  found->second.pop_front();
  if (found->second.empty()) by_txn_.erase(found);
  --outstanding_;

  if (pending.opcode > kOpStash) {
    ++completions_checked_;
    if (rsp_opcode != 1 || !status_error) {
      fail("unknown opcode txn " + hex(txn_id) + " not answered by an error completion");
    }
    return;
  }
  if (pending.opcode != kOpRead) {
    ++completions_checked_;
    if (rsp_opcode != 1 || status_error) {
      fail("write txn " + hex(txn_id) + " line " + hex(pending.line_addr) +
           " not answered by an OK completion");
    }
    return;
  }
  if (rsp_opcode != 0) {
    fail("read txn " + hex(txn_id) + " answered by a completion");
  }
  if (status_error) {
    History& line = history(pending.line_addr);
    line.open_reads.erase(line.open_reads.find(pending.version));
    if (!error_lines_.count(pending.line_addr)) {
      fail("read txn " + hex(txn_id) + " line " + hex(pending.line_addr) + " answered with error");
    }
    return;
  }
  History& line = history(pending.line_addr);
  if (pending.version - line.base < line.versions.size()) {
    check_read(pending, data);
  } else {
    deferred_.push_back({pending, data});
  }
}

// MEMORY SIDE
void DataChecker::memory_write(uint64_t line_addr, const LineData& data, uint64_t strobe) {
  History& line = history(line_addr);
  ++memory_writes_checked_;
  if (unknown_lines_.count(line_addr)) return;

  // Memory already holds its version, so a write must carry a later one. The
  // version memory holds again means the line went out twice with no write to
  // it in between, which also catches a write that was still open at the
  // first write-back but had been merged before it.
  for (size_t version = line.memory_version + 1; version < line.base + line.versions.size(); ++version) {
    if (line_matches(data, line.versions[version - line.base], strobe,
                     line.loose[version - line.base])) {
      line.memory_version = version;
      prune(line);
      return;
    }
  }
  size_t held = line.memory_version - line.base;
  if (line_matches(data, line.versions[held], strobe, line.loose[held])) {
    fail("memory write line " + hex(line_addr) + " strobe " + hex(strobe) + " carries version " +
         std::to_string(line.memory_version) +
         ", which memory already holds: written back twice with no write between");
    return;
  }
  fail("memory write line " + hex(line_addr) + " strobe " + hex(strobe) +
       " matches no version from " + std::to_string(line.memory_version + 1) + " to " +
       std::to_string(line.base + line.versions.size() - 1) + "\n  observed " + hex_line(data) +
       "\n  latest   " + hex_line(line.versions.back()));
}

void DataChecker::line_dropped(uint64_t line_addr) {
  History& line = history(line_addr);
  if (!line.open_reads.empty() || line.versions.size() - 1 != line.writes.size()) {
    fail("line " + hex(line_addr) + " dropped with requests outstanding");
    return;
  }
  LineData memory = line.versions[line.memory_version - line.base];
  uint8_t loose = line.loose[line.memory_version - line.base];
  line.base += line.versions.size() - 1;
  line.memory_version = line.base;
  line.versions.assign(1, memory);
  line.loose.assign(1, loose);
  line.writes.clear();
}

void DataChecker::line_relearn(uint64_t line_addr, const LineData& memory) {
  History& line = history(line_addr);
  if (!line.open_reads.empty() || line.versions.size() - 1 != line.writes.size()) {
    fail("line " + hex(line_addr) + " settled with requests outstanding");
    return;
  }
  unknown_lines_.erase(line_addr);
  line.base += line.versions.size() - 1;
  line.memory_version = line.base;
  line.versions.assign(1, memory);
  line.loose.assign(1, 0);
  line.writes.clear();
}

// A failed fetch installs the line with every granule poisoned and merges its
// write targets, so the versions from the one the fetch read onward are rebuilt
// on a poisoned base. Granules left poisoned may later come back from memory
// unpoisoned (a clean poisoned line evicted and fetched again), so they are
// loose until a write covers them whole.
void DataChecker::fetch_started(uint64_t line_addr) {
  History& line = history(line_addr);
  line.fetch_bound = line.base + line.writes.size();
}

void DataChecker::fetch_failed(uint64_t line_addr, const LineData& memory) {
  if (unknown_lines_.count(line_addr)) return;
  History& line = history(line_addr);
  size_t last = std::min(line.fetch_bound, line.base + line.versions.size() - 1);
  size_t fetched = line.base + line.versions.size();
  for (size_t version = std::max(line.memory_version, line.base); version <= last; ++version) {
    if (line_matches(memory, line.versions[version - line.base], kAllBytes,
                     line.loose[version - line.base])) {
      fetched = version;
    }
  }
  if (fetched == line.base + line.versions.size()) {
    fail("failed fetch of line " + hex(line_addr) + " read memory that matches no version from " +
         std::to_string(line.memory_version) + " to " + std::to_string(last) + "\n  memory " +
         hex_line(memory));
    unknown_lines_.insert(line_addr);
    return;
  }
  size_t index = fetched - line.base;
  line.versions[index].poison = 0xff;
  line.loose[index] = 0xff;
  for (++index; index < line.versions.size(); ++index) {
    const Write& write = line.writes[index - 1];
    line.versions[index] = merge_line(line.versions[index - 1], write.data, write.byte_en);
    line.loose[index] = line.loose[index - 1] & uint8_t(~full_granules(write.byte_en));
  }
}

bool DataChecker::poison_resident(uint64_t line_addr, uint8_t granules, bool clean_resident) {
  History& line = history(line_addr);
  size_t latest = line.base + line.versions.size() - 1;
  if (unknown_lines_.count(line_addr) || !line.open_reads.empty() ||
      line.versions.size() - 1 != line.writes.size() ||
      (line.memory_version == latest && !clean_resident)) {
    return false;
  }
  line.versions.back().poison |= granules;
  return true;
}

// END OF TEST
bool DataChecker::latest(uint64_t line_addr, LineData* value) const {
  auto found = lines_.find(line_addr);
  if (found == lines_.end()) {
    *value = initial_(line_addr);
    return true;
  }
  const History& line = found->second;
  if (line.versions.size() - 1 != line.writes.size()) return false;
  *value = line.versions.back();
  return true;
}

void DataChecker::check_memory(const std::function<LineData(uint64_t)>& memory) {
  for (const auto& [line_addr, line] : lines_) {
    if (unknown_lines_.count(line_addr)) continue;
    if (line.versions.size() - 1 != line.writes.size()) {
      fail("line " + hex(line_addr) + " still waits for write data at the end");
      continue;
    }
    LineData observed = memory(line_addr);
    if (!line_matches(observed, line.versions.back(), kAllBytes, line.loose.back())) {
      fail("memory line " + hex(line_addr) + " at the end\n  expected " +
           hex_line(line.versions.back()) + "\n  observed " + hex_line(observed));
    }
  }
}

}  // namespace sfl
