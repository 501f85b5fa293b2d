#pragma once

#include <cstddef>
#include <cstdint>
#include <string>

namespace sfl {

struct CaseArgs {
  std::string name;
  uint64_t seed;
  unsigned verilator_seed;
};

using CaseFn = bool (*)(const CaseArgs&);

// One row of a case table. top.mk finds every case by the row's text, so a
// row stays on one line as {"name", 0xseed, function},
struct CaseEntry {
  const char* name;
  uint64_t seed;
  CaseFn run;
};

// Each case file registers its own table at start-up
int register_cases(const CaseEntry* entries, size_t count);
const CaseEntry* find_case(const std::string& name);
void list_cases();

}  // namespace sfl
