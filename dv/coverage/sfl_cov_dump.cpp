#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <string>
#include <vector>

#include "verilated.h"
#include "verilated_cov.h"

namespace {

// CASE NAME FROM THE COMMAND LINE
std::string case_name() {
  std::ifstream input("/proc/self/cmdline", std::ios::binary);
  std::vector<std::string> args;
  std::string arg;
  while (std::getline(input, arg, '\0')) args.push_back(arg);
  for (size_t i = 0; i + 1 < args.size(); ++i) {
    if (args[i] == "--case") return args[i + 1];
  }
  return "run";
}

}  // namespace

extern "C" void sfl_cov_dump_write() {
  static unsigned writes = 0;
  const char* folder = std::getenv("SFL_COV_DIR");

  // Without a folder the run has no coverage file, and the report counts the
  // case as missing.
  if (!folder || !*folder) return;
  std::string name = std::string(folder) + "/" + case_name();
  if (writes++) name += "." + std::to_string(writes);
  Verilated::threadContextp()->coveragep()->write((name + ".dat").c_str());
}
