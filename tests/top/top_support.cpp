// Routines shared by the directed top-level tests (see top_support.h).
#include "top_support.h"

namespace pcalc_tb {

uint64_t all_nines(int digits) {
  uint64_t value = 0;
  for (int k = 0; k < digits; ++k) value |= uint64_t{9} << (4 * k);
  return value;
}

uint64_t random_bcd(uint64_t& state, int digits) {
  uint64_t value = 0;
  for (int k = 0; k < digits; ++k) {
    state = state * 6364136223846793005ull + 1442695040888963407ull;
    value |= ((state >> 33) % 10) << (4 * k);
  }
  return value;
}

uint32_t csr_from_model(const pcalc_model::SeqState& state) {
  uint32_t value = state.pc & CSR_PC_MASK;
  value |= state.running ? CSR_RUNNING : 0;
  value |= (state.cause & 0x1F) << 16;
  value |= state.c ? CSR_FLAG_C : 0;
  value |= state.z ? CSR_FLAG_Z : 0;
  value |= state.n ? CSR_FLAG_N : 0;
  return value;
}

uint64_t ModelPair::digit_mask() const {
  return h.digits() >= 16 ? ~uint64_t{0} : (uint64_t{1} << (4 * h.digits())) - 1;
}

void ModelPair::put_reg(unsigned idx, uint64_t value) {
  h.write_reg(idx, value);
  m.write_reg(idx, value);
}

void ModelPair::put_program(const std::vector<uint32_t>& words, unsigned base) {
  h.load_program(words, base);
  for (size_t i = 0; i < words.size(); ++i) m.write_program((base + i) & 0xFF, words[i]);
}

void ModelPair::compare(const std::string& what) {
  for (unsigned idx = 0; idx < 8; ++idx)
    h.expect_eq(what + ": R" + std::to_string(idx), m.read_reg(idx) & digit_mask(),
                h.read_reg(idx));
  h.expect_eq(what + ": CSR PC/causes/flags", csr_from_model(m.state()),
              h.csr() & CSR_STATE_MASK);
}

void ModelPair::start(unsigned entry, const std::string& what) {
  h.start(entry);
  m.start(entry);
  m.run(RUN_TIMEOUT);
  if (!h.wait_halted(RUN_TIMEOUT)) h.fail(what + ": did not halt");
  compare(what);
}

void ModelPair::cont(const std::string& what) {
  h.cont();
  m.cont();
  m.run(RUN_TIMEOUT);
  if (!h.wait_halted(RUN_TIMEOUT)) h.fail(what + ": did not halt");
  compare(what);
}

void ModelPair::step(const std::string& what) {
  h.step();
  m.step();
  m.run(RUN_TIMEOUT);
  if (!h.wait_halted(RUN_TIMEOUT)) h.fail(what + ": did not halt");
  compare(what);
}

void ModelPair::clear_causes(uint32_t csr_w1c_mask) {
  h.clear_causes(csr_w1c_mask);
  m.clear_causes((csr_w1c_mask >> 16) & 0x3F);
}

}  // namespace pcalc_tb
