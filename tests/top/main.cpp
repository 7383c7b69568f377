// Runs the registered top-level tests (all, or each one named by --test NAME) and prints one
// PASS or FAIL line per test; the exit status is non-zero when any test fails.
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "harness.h"
#include "verilated.h"

#ifndef PCALC_DIGITS
#error "build with -DPCALC_DIGITS=<the DIGITS the model was verilated with>"
#endif

namespace {
constexpr size_t FAILURES_PRINTED = 3;
}

int main(int argc, char** argv) {
  pcalc_tb::set_command_args(argc, argv);
  std::vector<std::string> selected;
  bool list_only = false;
  for (int i = 1; i < argc; ++i) {
    if (std::strcmp(argv[i], "--test") == 0 && i + 1 < argc) {
      selected.push_back(argv[++i]);
    } else if (std::strcmp(argv[i], "--list") == 0) {
      list_only = true;
    }
  }
  int failed = 0;
  int ran = 0;
  for (const auto& entry : pcalc_tb::top_tests()) {
    bool wanted = selected.empty();
    for (const auto& name : selected) wanted = wanted || name == entry.name;
    if (!wanted) continue;
    if (list_only) {
      std::printf("%s\n", entry.name);
      continue;
    }
    std::vector<std::string> failures;
    std::vector<std::string> notes;
    entry.fn(PCALC_DIGITS, failures, notes);
    ++ran;
    if (failures.empty()) {
      std::string line = "PASS top." + std::string(entry.name) + " DIGITS=" +
                         std::to_string(PCALC_DIGITS);
      for (const auto& figure : notes) line += " " + figure;
      std::printf("%s\n", line.c_str());
    } else {
      ++failed;
      std::string line = "FAIL top." + std::string(entry.name) + " DIGITS=" +
                         std::to_string(PCALC_DIGITS) + ":";
      for (size_t i = 0; i < failures.size() && i < FAILURES_PRINTED; ++i)
        line += (i ? "; " : " ") + failures[i];
      if (failures.size() > FAILURES_PRINTED)
        line += " (" + std::to_string(failures.size() - FAILURES_PRINTED) + " more)";
      std::printf("%s\n", line.c_str());
    }
    std::fflush(stdout);
  }
  if (list_only) return 0;
  for (const auto& name : selected) {
    bool known = false;
    for (const auto& entry : pcalc_tb::top_tests()) known = known || name == entry.name;
    if (!known) {
      std::printf("FAIL top.%s DIGITS=%d: no such test\n", name.c_str(), PCALC_DIGITS);
      ++failed;
    }
  }
  if (ran == 0 && failed == 0) {
    std::printf("FAIL top DIGITS=%d: no test ran\n", PCALC_DIGITS);
    return 1;
  }
  return failed == 0 ? 0 : 1;
}
