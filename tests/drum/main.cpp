// Runs the registered pundit_drum tests (all, or each one named by --test NAME) and prints one
// PASS or FAIL line per test with its measured figures; non-zero exit when any test fails.
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "drum_harness.h"

#ifndef PDRUM_COLUMNS
#error "build with -DPDRUM_COLUMNS=<the COLUMNS the model was verilated with>"
#endif

namespace {
constexpr size_t FAILURES_PRINTED = 4;
}

int main(int argc, char** argv) {
  pdrum_tb::set_command_args(argc, argv);
  std::vector<std::string> selected;
  for (int i = 1; i < argc; ++i)
    if (std::strcmp(argv[i], "--test") == 0 && i + 1 < argc) selected.push_back(argv[++i]);
  const std::string columns = " COLUMNS=" + std::to_string(PDRUM_COLUMNS);
  int failed = 0;
  int ran = 0;
  for (const auto& entry : pdrum_tb::drum_tests()) {
    bool wanted = selected.empty();
    for (const auto& name : selected) wanted = wanted || name == entry.name;
    if (!wanted) continue;
    std::vector<std::string> failures;
    std::vector<std::string> notes;
    entry.fn(PDRUM_COLUMNS, failures, notes);
    ++ran;
    std::string line;
    if (failures.empty()) {
      line = "PASS drum." + std::string(entry.name) + columns;
      for (const auto& figure : notes) line += " " + figure;
    } else {
      ++failed;
      line = "FAIL drum." + std::string(entry.name) + columns + ":";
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
    for (const auto& entry : pdrum_tb::drum_tests()) known = known || name == entry.name;
    if (!known) {
      std::printf("FAIL drum.%s%s: no such test\n", name.c_str(), columns.c_str());
      ++failed;
    }
  }
  if (ran == 0 && failed == 0) {
    std::printf("FAIL drum%s: no test ran\n", columns.c_str());
    return 1;
  }
  return failed == 0 ? 0 : 1;
}
