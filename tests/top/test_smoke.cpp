// Reset state through the host port, a register round trip and a two-instruction program:
// the first top-level test, kept short so a broken build shows at once.
#include "harness.h"

namespace pcalc_tb {

PCALC_TOP_TEST(smoke_reset_and_run) {
  Harness h(digits, SEED_AMBER, "smoke_reset_and_run");
  h.expect_eq("CSR after reset", 0, h.csr());
  h.write_reg(1, 0x123);
  h.write_reg(2, 0x456);
  h.expect_eq("R1 read back", 0x123, h.read_reg(1));
  h.load_program({encode(OP_ADD, 1, 2), encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT)});
  h.start(0);
  if (!h.wait_halted(200)) h.fail("program did not halt");
  h.expect_eq("R1 = 123 + 456", 0x579, h.read_reg(1));
  h.expect_eq("CSR after HALT", CSR_DONE | 2, h.csr());
  h.report(failures, notes);
}

}  // namespace pcalc_tb
