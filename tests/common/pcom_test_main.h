// Shared runner for the companion blocks' top-level tests: a registry of named tests, each
// run with the block's build parameter, one PASS or FAIL line per test and the exit status.
#pragma once
#include <string>
#include <vector>

namespace pcom_tb {

using TestFn = void (*)(int param, std::vector<std::string>& failures,
                        std::vector<std::string>& notes);
struct TestEntry {
  const char* name;
  TestFn fn;
};

// Runs every test in the registry, or each one named by --test NAME, with param, and prints
// "PASS <prefix>.<name> <label>=<param>" and its figures, or a FAIL line with the first
// failures. Returns the exit status: non-zero when a test failed, a named test is unknown
// or no test ran.
int run_registered_tests(int argc, char** argv, const std::string& prefix,
                         const std::string& label, int param,
                         const std::vector<TestEntry>& registry);

}  // namespace pcom_tb
