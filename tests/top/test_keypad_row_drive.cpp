// Top-level test of the keypad row drive: with every key released, kp_row_o shows the row of
// the scan count in every clock (doc/scan.rst, Keypad; doc/index.rst, reset state).
#include <cstdint>
#include <string>
#include <vector>

#include "Vpundit_calc.h"
#include "harness.h"

namespace {

using pcalc_tb::Harness;

// The top-level test build's SCAN_DIV (tests/top/test.mk).
constexpr uint64_t TOP_SCAN_DIV = 40;
constexpr uint64_t RESET_CLOCKS = 5;
// Two full scans of the 16 positions, so every row is entered and the count wraps.
constexpr uint64_t SCANS = 2;
constexpr uint64_t POSITIONS = 16;
constexpr unsigned ROW_SHIFT = 2;
constexpr unsigned ROWS_MASK = 0xF;
constexpr unsigned COLS_RELEASED = 0xF;
constexpr uint64_t SEED_GLACIER = 0x06AC1E50;
constexpr size_t MISMATCHES_REPORTED = 3;

// One-cold, active low: row r drives bit r low.
unsigned row_drive_of(uint64_t scan_count) {
  return ~(1u << ((scan_count % POSITIONS) >> ROW_SHIFT)) & ROWS_MASK;
}

}  // namespace

PCALC_TOP_TEST(keypad_row_follows_scan_count) {
  Harness harness(digits, SEED_GLACIER, "keypad_row_follows_scan_count");
  Vpundit_calc& top = harness.dut();
  top.kp_col_i = COLS_RELEASED;
  harness.reset(static_cast<int>(RESET_CLOCKS));
  // The last edge with rst_i high; the k-th edge after it ends the clock of the k-th
  // SCAN_DIV multiple's tick, and with every key released each tick advances the count.
  const uint64_t reset_edge = harness.cycles();
  size_t mismatches = 0;
  uint64_t checked = 0;
  const uint64_t clocks = SCANS * POSITIONS * TOP_SCAN_DIV;
  for (uint64_t edge = 1; edge <= clocks; ++edge) {
    top.kp_col_i = COLS_RELEASED;
    harness.clock(1);
    const uint64_t since_reset = harness.cycles() - reset_edge;
    const uint64_t scan_count = since_reset / TOP_SCAN_DIV;
    const unsigned expected = row_drive_of(scan_count);
    ++checked;
    if (top.kp_row_o != expected) {
      if (++mismatches <= MISMATCHES_REPORTED)
        harness.fail("edge " + std::to_string(since_reset) + " after reset, scan count " +
                     std::to_string(scan_count % POSITIONS) + ": kp_row_o expected " +
                     std::to_string(expected) + ", got " + std::to_string(top.kp_row_o));
    }
  }
  if (mismatches > MISMATCHES_REPORTED)
    harness.fail(std::to_string(mismatches) + " clocks with the wrong row in all");
  harness.note("clocks=" + std::to_string(checked));
  harness.report(failures, notes);
}
