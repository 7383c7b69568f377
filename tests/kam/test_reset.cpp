// Reset in operation: cold and warm resets in the middle of a clear, of a check and of a
// write pair, and at random clocks of every state; the block then starts the right sequence
// and the model follows it at every clock.
#include "kam_support.h"

namespace pkam_tb {

PKAM_TEST(reset_in_sequences) {
  Harness h(words, SEED_ANVIL, "reset_in_sequences");
  h.wait_ready();
  h.set_max_gap(0);
  std::vector<uint64_t> data = fill_words(h);
  const int span = words;
  // Warm reset in a host clear: the signature is already invalid, the check fails.
  h.set(ADDR_COMMAND, COMMAND_CLEAR);
  h.clock(1 + static_cast<int>(h.rng() % static_cast<uint64_t>(span)));
  h.warm_reset();
  h.wait_ready();
  expect_status(h, "warm reset in a clear", CtlState::READY, Contents::LOST);
  // Cold reset in the cold clear: a full clear again.
  h.cold_reset();
  h.clock(1 + static_cast<int>(h.rng() % static_cast<uint64_t>(span)));
  h.cold_reset();
  h.expect_eq("cold reset in a clear: clear length", cold_ready_edge(words), measure_ready(h));
  expect_status(h, "cold reset in a clear", CtlState::READY, Contents::COLD);
  // Warm reset in a check: the check starts over and keeps the data.
  data = fill_words(h);
  h.flip(2, 17);
  h.warm_reset();
  h.clock(1 + static_cast<int>(h.rng() % static_cast<uint64_t>(span)));
  h.warm_reset();
  h.expect_eq("warm reset in a check: check length", warm_ready_edge(words), measure_ready(h));
  expect_status(h, "warm reset in a check", CtlState::READY, Contents::KEPT);
  expect_words(h, "warm reset in a check", data);
  // Cold reset in a check: a clear.
  h.warm_reset();
  h.clock(3);
  h.cold_reset();
  h.wait_ready();
  expect_status(h, "cold reset in a check", CtlState::READY, Contents::COLD);
  h.report(failures, notes);
}

// Reset between the halves of a write: the old word stays and the high half is refused.
PKAM_TEST(reset_in_write_pair) {
  Harness h(words, SEED_BELLOWS, "reset_in_write_pair");
  h.wait_ready();
  h.set_max_gap(0);
  const std::vector<uint64_t> data = fill_words(h);
  const unsigned k = static_cast<unsigned>(h.rng() % static_cast<uint64_t>(words));
  h.set(low_addr(k), 0x11111111);
  h.warm_reset();
  h.wait_ready();
  h.expect_eq("STAGED after reset", 0, (h.status() >> STATUS_STAGED_BIT) & 1);
  if (h.write(high_addr(k), 0x22222222)) h.fail("high half after a reset answered ACK");
  h.expect_eq("old word after a warm reset between halves", data[k], h.read_word(k));
  // Capture emptied by the reset: a high read after reset reads the storage.
  h.get(low_addr(k));
  h.write_word(k, ~data[k]);
  h.warm_reset();
  h.wait_ready();
  h.expect_eq("high half after reset from the storage", static_cast<uint32_t>(~data[k] >> 32),
              h.get(high_addr(k)));
  // A transfer held through a reset is taken at the first edge after it.
  h.begin_transfer(false, ADDR_GRACE, 0);
  h.drive_resets(false, true);
  h.clock(3);
  h.drive_resets(false, false);
  uint32_t value = 0;
  if (!h.finish_transfer(&value)) h.fail("held transfer over a reset answered ERR");
  h.expect_eq("held transfer accepted at R + 1", h.last_reset_edge() + 1, h.last_accept_edge());
  h.expect_eq("held read of GRACE", GRACE_RESET, value);
  h.wait_ready();
  h.report(failures, notes);
}

}  // namespace pkam_tb
