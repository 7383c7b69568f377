// Shared runner for the companion blocks' top-level tests (see pcom_test_main.h).
#include "pcom_test_main.h"

#include <cstdio>
#include <cstring>

namespace pcom_tb {

namespace {
constexpr size_t FAILURES_PRINTED = 4;
}

int run_registered_tests(int argc, char** argv, const std::string& prefix,
                         const std::string& label, int param,
                         const std::vector<TestEntry>& registry) {
  std::vector<std::string> selected;
  for (int i = 1; i < argc; ++i)
    if (std::strcmp(argv[i], "--test") == 0 && i + 1 < argc) selected.push_back(argv[++i]);
  const std::string setting = " " + label + "=" + std::to_string(param);
  int failed = 0;
  int ran = 0;
  for (const auto& entry : registry) {
    bool wanted = selected.empty();
    for (const auto& name : selected) wanted = wanted || name == entry.name;
    if (!wanted) continue;
    std::vector<std::string> failures;
    std::vector<std::string> notes;
    entry.fn(param, failures, notes);
    ++ran;
    std::string line;
    if (failures.empty()) {
      line = "PASS " + prefix + "." + std::string(entry.name) + setting;
      for (const auto& figure : notes) line += " " + figure;
    } else {
      ++failed;
      line = "FAIL " + prefix + "." + std::string(entry.name) + setting + ":";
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
    for (const auto& entry : registry) known = known || name == entry.name;
    if (!known) {
      std::printf("FAIL %s.%s%s: no such test\n", prefix.c_str(), name.c_str(), setting.c_str());
      ++failed;
    }
  }
  if (ran == 0 && failed == 0) {
    std::printf("FAIL %s%s: no test ran\n", prefix.c_str(), setting.c_str());
    return 1;
  }
  return failed == 0 ? 0 : 1;
}

}  // namespace pcom_tb
