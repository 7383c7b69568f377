// Runs the registered pundit_vfd tests (all, or each one named by --test NAME) and prints one
// PASS or FAIL line per test with its measured figures; non-zero exit when any test fails.
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "vfd_harness.h"

#ifndef PVFD_GRIDS
#error "build with -DPVFD_GRIDS=<the GRIDS the model was verilated with>"
#endif

namespace {
constexpr size_t FAILURES_PRINTED = 4;
}

int main(int argc, char** argv) {
  pvfd_tb::set_command_args(argc, argv);
  std::vector<std::string> selected;
  for (int i = 1; i < argc; ++i)
    if (std::strcmp(argv[i], "--test") == 0 && i + 1 < argc) selected.push_back(argv[++i]);
  const std::string grids = " GRIDS=" + std::to_string(PVFD_GRIDS);
  int failed = 0;
  int ran = 0;
  for (const auto& entry : pvfd_tb::vfd_tests()) {
    bool wanted = selected.empty();
    for (const auto& name : selected) wanted = wanted || name == entry.name;
    if (!wanted) continue;
    std::vector<std::string> failures;
    std::vector<std::string> notes;
    entry.fn(PVFD_GRIDS, failures, notes);
    ++ran;
    std::string line;
    if (failures.empty()) {
      line = "PASS vfd." + std::string(entry.name) + grids;
      for (const auto& figure : notes) line += " " + figure;
    } else {
      ++failed;
      line = "FAIL vfd." + std::string(entry.name) + grids + ":";
      for (size_t i = 0; i < failures.size() && i < FAILURES_PRINTED; ++i)
        line += (i ? "; " : " ") + failures[i];
      if (failures.size() > FAILURES_PRINTED)
        line += " (" + std::to_string(failures.size() - FAILURES_PRINTED) + " more)";
    }
    std::printf("%s\n", line.c_str());
    std::fflush(stdout);
  }
  for (const auto& name : selected) {
    bool known = false;
    for (const auto& entry : pvfd_tb::vfd_tests()) known = known || name == entry.name;
    if (!known) {
      std::printf("FAIL vfd.%s%s: no such test\n", name.c_str(), grids.c_str());
      ++failed;
    }
  }
  if (ran == 0 && failed == 0) {
    std::printf("FAIL vfd%s: no test ran\n", grids.c_str());
    return 1;
  }
  return failed == 0 ? 0 : 1;
}
