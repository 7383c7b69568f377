// Runs the registered pundit_vfd tests (all, or each one named by --test NAME) and prints one
// PASS or FAIL line per test with its measured figures; non-zero exit when any test fails.
#include "vfd_harness.h"
#include "pcom_test_main.h"

#ifndef PVFD_GRIDS
#error "build with -DPVFD_GRIDS=<the GRIDS the model was verilated with>"
#endif

int main(int argc, char** argv) {
  pvfd_tb::set_command_args(argc, argv);
  return pcom_tb::run_registered_tests(argc, argv, "vfd", "GRIDS", PVFD_GRIDS,
                                       pvfd_tb::vfd_tests());
}
