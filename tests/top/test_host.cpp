// Host port through the top level: every ERR case with no side effect, CSR fields, W1C,
// IRQ enable and irq_o timing, register-file byte selects and digits beyond DIGITS.
#include <string>

#include "Vpundit_calc.h"
#include "top_support.h"

namespace pcalc_tb {

namespace {
constexpr uint32_t PATTERN_LOW = 0x87654321;
constexpr uint32_t PATTERN_FILL = 0x99999999;
const uint32_t SPIN = encode(OP_ADD, 7, 3, CNT_NONE, NEXT_BR, COND_ALWAYS, 0);

uint32_t rf_word_mask(int digits, bool high) {
  const int kept = high ? digits - 8 : digits;
  if (kept <= 0) return 0;
  return kept >= 8 ? 0xFFFFFFFFu : (1u << (4 * kept)) - 1;
}
}  // namespace

PCALC_TOP_TEST(wishbone_err_cases) {
  Harness h(digits, SEED_EMBER, "wishbone_err_cases");
  h.set_max_gap(3);
  for (unsigned idx = 0; idx < 8; ++idx) h.write_reg(idx, to_bcd(idx + 1));
  h.load_program({SPIN});
  const Harness::Snapshot before = h.snapshot();
  const uint32_t word1_before = h.read_program(2)[1];
  uint32_t data = 0;
  // Unmapped and reserved addresses refuse reads and writes, halted or running.
  const std::vector<uint32_t> refused = {0x440, 0x444, 0x47C, 0x480, 0x7FC, 0x804, 0xC00, 0xFFC};
  for (uint32_t addr : refused) {
    if (h.write(addr, CSR_START)) h.fail("write to " + hex64(addr) + " acknowledged");
    if (h.read(addr, data)) h.fail("read of " + hex64(addr) + " acknowledged");
  }
  // A partial-select program-store write is refused.
  for (unsigned sel : {0x1u, 0x7u, 0xEu, 0x0u})
    if (h.write(0, 0xFFFFFFFF, sel)) h.fail("program-store write with sel " + std::to_string(sel) + " acknowledged");
  h.expect_eq("program word 0 after refused writes", SPIN, h.read_program(1)[0]);
  // While running: program-store write and read, register-file write refused; reads fine.
  h.start(0);
  if (h.write(4, 0xFFFFFFFF)) h.fail("program-store write while running acknowledged");
  if (h.read(0, data)) h.fail("program-store read while running acknowledged");
  if (h.write(ADDR_RF + 8, 0x1)) h.fail("register-file write while running acknowledged");
  if (!h.read(ADDR_RF, data)) h.fail("register-file read while running refused");
  for (uint32_t addr : refused)
    if (h.write(addr, CSR_STOP)) h.fail("write to " + hex64(addr) + " while running acknowledged");
  if ((h.csr() & CSR_RUNNING) == 0) h.fail("refused writes stopped the sequencer");
  h.stop();
  if (!h.wait_halted(100)) h.fail("STOP did not halt");
  const Harness::Snapshot after = h.snapshot();
  for (unsigned idx = 0; idx < 8; ++idx)
    if (idx != 7) h.expect_eq("R" + std::to_string(idx) + " after refused writes", before.regs[idx], after.regs[idx]);
  h.expect_eq("program after refused writes", SPIN, h.read_program(2)[0]);
  h.expect_eq("program word 1 after refused write", word1_before, h.read_program(2)[1]);
  h.report(failures, notes);
}

PCALC_TOP_TEST(csr_fields_w1c_irq) {
  Harness h(digits, SEED_AMBER, "csr_fields_w1c_irq");
  // irq_o as sampled at every clock's sample point, to look at the ACK clock afterwards.
  std::vector<uint8_t> irq_at;
  h.add_cycle_hook([&irq_at](Harness& harness) {
    irq_at.resize(harness.cycles() + 1);
    irq_at[harness.cycles()] = harness.dut().irq_o;
  });
  auto irq_in_ack_clock = [&]() -> uint64_t { return irq_at.at(h.last_response_cycle()); };
  h.expect_eq("CSR after reset", 0, h.csr());
  h.expect_eq("irq_o after reset", 0, h.dut().irq_o);
  h.write_reg(3, 1);
  h.write_reg(1, all_nines(digits));
  h.load_program({encode(OP_ADD, 1, 3, CNT_NONE, NEXT_HALT)});
  h.start(0);
  if (!h.wait_halted(100)) h.fail("did not halt");
  h.expect_eq("CSR after nines + 1: DONE, C, Z, PC 1", CSR_DONE | CSR_FLAG_C | CSR_FLAG_Z | 1, h.csr());
  h.expect_eq("irq_o with IRQ_EN clear", 0, h.dut().irq_o);
  // W1C needs sel[2]; writing zeros or without the byte select clears nothing.
  h.write(ADDR_CSR, CSR_DONE, 0x1);
  h.write(ADDR_CSR, 0, 0x4);
  h.expect_eq("DONE kept without W1C", CSR_DONE, h.csr() & CSR_CAUSES);
  // IRQ_EN while halted: irq_o from the clock after the accepting edge.
  h.write(ADDR_CSR, CSR_IRQ_EN, 0x2);
  h.expect_eq("irq_o in the ACK clock of IRQ_EN set", 0, irq_in_ack_clock());
  h.expect_eq("irq_o one clock after IRQ_EN set", 1, h.dut().irq_o);
  h.expect_eq("CSR IRQ_EN reads back", CSR_IRQ_EN, h.csr() & CSR_IRQ_EN);
  h.write(ADDR_CSR, 0, 0x2);
  h.expect_eq("irq_o in the ACK clock of IRQ_EN clear", 1, irq_in_ack_clock());
  h.expect_eq("irq_o one clock after IRQ_EN clear", 0, h.dut().irq_o);
  h.clear_causes(CSR_DONE);
  h.expect_eq("DONE cleared by W1C", 0, h.csr() & CSR_CAUSES);
  // START in the same write as a W1C clear does both; START also clears causes itself.
  h.load_program({encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT)});
  h.start(0);
  h.wait_halted(100);
  h.write(ADDR_CSR, CSR_START | CSR_DONE, 0x7);
  h.wait_halted(100);
  h.expect_eq("START with W1C: DONE of the new run only", CSR_DONE | 1, h.csr() & (CSR_CAUSES | CSR_PC_MASK | CSR_RUNNING));
  // irq_o falls the clock after RUNNING rises.
  h.set_irq_en(true);
  h.write_reg(7, 0);
  h.load_program({SPIN});
  h.clock(2);
  h.expect_eq("irq_o halted with IRQ_EN", 1, h.dut().irq_o);
  h.start(0, true);
  h.expect_eq("irq_o in the START ACK clock", 1, irq_in_ack_clock());
  h.expect_eq("irq_o one clock after START", 0, h.dut().irq_o);
  h.stop();
  h.wait_halted(100);
  h.expect_eq("STOP sets STOPPED", CSR_STOPPED, h.csr() & CSR_CAUSES);
  h.report(failures, notes);
}

PCALC_TOP_TEST(regfile_host_port) {
  Harness h(digits, SEED_BASALT, "regfile_host_port");
  for (unsigned idx = 0; idx < 8; ++idx) {
    for (unsigned half = 0; half < 2; ++half) {
      const uint32_t addr = ADDR_RF + 8 * idx + 4 * half;
      const uint32_t mask = rf_word_mask(digits, half != 0);
      h.write(addr, PATTERN_LOW);
      uint32_t data = 0;
      h.read(addr, data);
      h.expect_eq("word " + hex64(addr) + " (digits >= DIGITS dropped)", PATTERN_LOW & mask, data);
      for (unsigned sel = 0; sel < 16; ++sel) {
        h.write(addr, PATTERN_LOW);
        h.write(addr, PATTERN_FILL, sel);
        uint32_t lanes = 0;
        for (int lane = 0; lane < 4; ++lane) lanes |= (sel >> lane & 1) ? 0xFFu << (8 * lane) : 0;
        h.read(addr, data);
        h.expect_eq("word " + hex64(addr) + " sel " + std::to_string(sel),
                    ((PATTERN_FILL & lanes) | (PATTERN_LOW & ~lanes)) & mask, data);
      }
    }
  }
  // Back-to-back block write and read of all sixteen words.
  std::vector<std::pair<uint32_t, uint32_t>> block;
  std::vector<uint32_t> addrs;
  for (uint32_t word = 0; word < 16; ++word) {
    block.push_back({ADDR_RF + 4 * word, 0x11111111u * (word % 10)});
    addrs.push_back(ADDR_RF + 4 * word);
  }
  for (bool ack : h.write_block(block)) if (!ack) h.fail("block register write refused");
  std::vector<uint32_t> data;
  for (bool ack : h.read_block(addrs, data)) if (!ack) h.fail("block register read refused");
  for (uint32_t word = 0; word < 16; ++word)
    h.expect_eq("block word " + std::to_string(word), block[word].second & rf_word_mask(digits, word & 1), data[word]);
  h.report(failures, notes);
}

}  // namespace pcalc_tb
