// Helpers shared by the pundit_kam tests (see kam_support.h).
#include "kam_support.h"

namespace pkam_tb {

void enable_irq(Harness& h, uint32_t causes) { h.set(ADDR_IRQ_EN, causes); }

uint64_t wait_cause_edge(Harness& h, uint64_t max_cycles) {
  const size_t seen = h.irq_rises().size();
  for (uint64_t n = 0; n < max_cycles && h.irq_rises().size() == seen; ++n) h.clock(1);
  if (h.irq_rises().size() == seen) return 0;
  return h.irq_rises()[seen] - 1;
}

uint64_t measure_ready(Harness& h) {
  const uint64_t reset_edge = h.last_reset_edge();
  h.set_max_gap(0);
  enable_irq(h, cause_bit(CAUSE_READY));
  const uint64_t edge = wait_cause_edge(h, failed_ready_edge(h.words()) + 8);
  h.set_max_gap(2);
  if (edge == 0) {
    h.fail("READY cause never set");
    return 0;
  }
  return edge - reset_edge;
}

unsigned status_state(uint32_t status) { return (status >> STATUS_STATE_LSB) & STATUS_STATE_MASK; }

unsigned status_contents(uint32_t status) {
  return (status >> STATUS_CONTENTS_LSB) & STATUS_CONTENTS_MASK;
}

void expect_status(Harness& h, const std::string& what, CtlState state, Contents contents) {
  const uint32_t status = h.status();
  h.expect_eq(what + " STATUS.STATE", static_cast<unsigned>(state), status_state(status));
  h.expect_eq(what + " STATUS.CONTENTS", static_cast<unsigned>(contents), status_contents(status));
  h.expect_eq(what + " STATUS.WORDS", static_cast<uint32_t>(h.words()),
              (status >> STATUS_WORDS_LSB) & STATUS_WORDS_MASK);
}

std::vector<uint64_t> fill_words(Harness& h) {
  std::vector<uint64_t> data(static_cast<size_t>(h.words()));
  for (unsigned k = 0; k < data.size(); ++k) {
    data[k] = h.rng();
    h.write_word(k, data[k]);
  }
  return data;
}

void expect_words(Harness& h, const std::string& what, const std::vector<uint64_t>& data) {
  for (unsigned k = 0; k < data.size(); ++k)
    h.expect_eq(what + " word " + std::to_string(k), data[k], h.read_word(k));
}

std::vector<uint32_t> read_csrs(Harness& h) {
  std::vector<uint32_t> values;
  for (uint32_t addr = ADDR_CSR_FIRST; addr <= ADDR_CSR_LAST; addr += 4) values.push_back(h.get(addr));
  return values;
}

}  // namespace pkam_tb
