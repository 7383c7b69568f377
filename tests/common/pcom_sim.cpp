// Simulation set-up the companion blocks' harnesses share (see pcom_sim.h).
#include "pcom_sim.h"

#include <climits>

#include "verilated.h"

namespace pcom_tb {

namespace {
int g_argc = 0;
char** g_argv = nullptr;
}  // namespace

void set_command_args(int argc, char** argv) {
  g_argc = argc;
  g_argv = argv;
}

std::unique_ptr<VerilatedContext> new_sim_context(uint64_t seed) {
  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  if (g_argc > 0) context->commandArgs(g_argc, g_argv);
  context->randReset(2);
  context->randSeed(static_cast<int>(seed & INT_MAX));
  context->fatalOnError(false);
  context->errorLimit(INT_MAX);
  Verilated::threadContextp(context.get());
  return context;
}

uint64_t splitmix64(uint64_t& state) {
  uint64_t z = (state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

}  // namespace pcom_tb
