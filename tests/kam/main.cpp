// Runs the registered pundit_kam tests (all, or each one named by --test NAME) and prints one
// PASS or FAIL line per test with its measured figures; non-zero exit when any test fails.
#include "kam_harness.h"
#include "pcom_test_main.h"

#ifndef PKAM_WORDS
#error "build with -DPKAM_WORDS=<the WORDS the block was verilated with>"
#endif

int main(int argc, char** argv) {
  pkam_tb::set_command_args(argc, argv);
  return pcom_tb::run_registered_tests(argc, argv, "kam", "WORDS", PKAM_WORDS,
                                       pkam_tb::kam_tests());
}
