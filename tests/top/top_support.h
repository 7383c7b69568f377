// Routines shared by the directed top-level tests: the DUT and the sequencer reference model
// driven in lock step through the same host operations, and host-visible state comparison.
#pragma once
#include <cstdint>
#include <string>
#include <vector>

#include "harness.h"
#include "seq_model.h"

namespace pcalc_tb {

// Longest run any directed program needs, in clocks, before the test calls it a hang.
constexpr uint64_t RUN_TIMEOUT = 4000;

class ModelPair {
 public:
  ModelPair(Harness& harness) : h(harness), m(harness.digits()) {}
  void put_reg(unsigned idx, uint64_t value);
  void put_program(const std::vector<uint32_t>& words, unsigned base = 0);
  // Command, run to halt on both, compare everything the host can see.
  void start(unsigned entry, const std::string& what);
  void cont(const std::string& what);
  void step(const std::string& what);
  void clear_causes(uint32_t csr_w1c_mask);
  void compare(const std::string& what);
  uint64_t digit_mask() const;
  Harness& h;
  pcalc_model::SeqModel m;
};

// The CSR bits a halted sequencer's state determines: PC, causes, flags.
uint32_t csr_from_model(const pcalc_model::SeqState& state);
constexpr uint32_t CSR_STATE_MASK = CSR_PC_MASK | CSR_RUNNING | CSR_CAUSES | CSR_FLAG_C |
                                    CSR_FLAG_Z | CSR_FLAG_N;

// Random packed-BCD value of the harness's width.
uint64_t random_bcd(uint64_t& state, int digits);
uint64_t all_nines(int digits);

}  // namespace pcalc_tb
