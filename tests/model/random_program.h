// Random micro-program generator for the sequencer tests: programs that always end (forward
// branches, loops bounded by LC or DC, balanced calls), a few deliberate faults, random
// register contents, and a disassembler for failure messages.
#pragma once
#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace pcalc_model {

// Named seeds for the random programs.
constexpr uint64_t SEED_PROGRAM_QUARTZ = 0x51A7C0DE;
constexpr uint64_t SEED_PROGRAM_GARNET = 0x6A24E7F1;
constexpr uint64_t SEED_PROGRAM_TOPAZ = 0x70FA2B93;
constexpr uint64_t SEED_PROGRAM_JASPER = 0x1A59E6C5;

enum class FaultKind {
  None,
  UndefinedOp,
  UndefinedCnt,
  UndefinedNext,
  UndefinedCond,
  ReservedBits,
  DoubleShiftSameRegister,
  NonBcdImmediate,
  StackUnderflow,
  StackOverflow,
  TrapAlways,
  Count
};
const char* fault_kind_name(FaultKind kind);

struct RandomProgram {
  unsigned entry;               // word i of the program sits at (entry + i) mod 256
  std::vector<uint32_t> words;  // at most 200 words
  std::array<uint64_t, 8> regs;  // host values; may hold non-BCD digits and digits >= DIGITS
  FaultKind fault;              // the deliberate fault planted (it may not be reached)
  unsigned fault_index;         // word index of the planted fault
};

class ProgramGenerator {
 public:
  ProgramGenerator(int digits, uint64_t seed);
  RandomProgram next();
  // Register values alone, for tests that keep a program and vary the data.
  std::array<uint64_t, 8> random_registers();
  // The generator's random source (splitmix64), shared with the tests that use it.
  uint64_t draw();
  unsigned below(unsigned bound);
  bool chance(unsigned percent);
  int digits() const;

 private:
  int digits_;
  uint64_t state_;
};

// One line such as "SUBX r3, r0 | DC_INC_NN | TW NN 0x1c" for failure messages.
std::string disassemble(uint32_t word);

}  // namespace pcalc_model
