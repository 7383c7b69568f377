// Simulation set-up the companion blocks' harnesses share: the run-time arguments, a Verilator
// context with random initial state from a named seed, and the seeded random stream.
#pragma once
#include <cstdint>
#include <memory>

class VerilatedContext;

namespace pcom_tb {

// Run-time arguments (+verilator+...) handed to every context made after this call.
void set_command_args(int argc, char** argv);

// A context with the command arguments, random initial state of every flop (randReset 2)
// from the seed, assertion failures counted rather than fatal, and made the thread's own.
std::unique_ptr<VerilatedContext> new_sim_context(uint64_t seed);

// splitmix64: the next value of a small generator whose stream depends only on its seed.
uint64_t splitmix64(uint64_t& state);

}  // namespace pcom_tb
