// Runs the registered pundit_drum tests (all, or each one named by --test NAME) and prints one
// PASS or FAIL line per test with its measured figures; non-zero exit when any test fails.
#include "drum_harness.h"
#include "pcom_test_main.h"

#ifndef PDRUM_COLUMNS
#error "build with -DPDRUM_COLUMNS=<the COLUMNS the model was verilated with>"
#endif

int main(int argc, char** argv) {
  pdrum_tb::set_command_args(argc, argv);
  return pcom_tb::run_registered_tests(argc, argv, "drum", "COLUMNS", PDRUM_COLUMNS,
                                       pdrum_tb::drum_tests());
}
