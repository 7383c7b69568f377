// Host port through the top level: every ERR case with no side effect, CSR fields, W1C,
// IRQ enable and irq_o timing, the CSR command rules, register-file byte selects and digits
// beyond DIGITS.
#include <memory>
#include <string>

#include "Vpundit_calc.h"
#include "top_support.h"

namespace pcalc_tb {

namespace {
constexpr uint32_t PATTERN_LOW = 0x87654321;
constexpr uint32_t PATTERN_FILL = 0x99999999;
const uint32_t SPIN = encode(OP_ADD, 7, 3, CNT_NONE, NEXT_BR, COND_ALWAYS, 0);
const uint32_t TRAP_WORD = encode(OP_NOP, 0, 0, CNT_NONE, NEXT_TRAP, COND_ALWAYS);
constexpr unsigned PROBE_WORD = 0x80;
constexpr int PROBE_READS = 4;
constexpr int PROGRESS_CLOCKS = 20;
constexpr uint32_t REFUSED_ADDRS[] = {0x440, 0x444, 0x47C, 0x480, 0x7FC, 0x804, 0xC00, 0xFFC};
// Every command, every W1C bit and ENTRY, with IRQ_EN set and with it clear (doc/host.rst).
constexpr uint32_t CSR_COMMANDS = CSR_START | CSR_CONTINUE | CSR_STEP | CSR_STOP;
constexpr uint32_t CSR_W1C = CSR_CAUSES | CSR_KEY_OVERRUN;
constexpr uint32_t CSR_EVERY_BIT_IRQ_SET = CSR_W1C | CSR_IRQ_EN | CSR_COMMANDS | 0xA5;
constexpr uint32_t CSR_EVERY_BIT_IRQ_CLEAR = CSR_W1C | CSR_COMMANDS | 0x5A;
constexpr uint32_t CSR_FLAGS = CSR_FLAG_C | CSR_FLAG_Z | CSR_FLAG_N;
// Key position 0 (row 0, column 0) has code 1 (doc/scan.rst).
constexpr uint32_t KEY_CODE_POS0 = 1;
constexpr uint64_t KEY_WAIT_CLOCKS = 8000;
constexpr int KEY_RELEASE_CLOCKS = 400;
constexpr unsigned UNDEFINED_OP = 25;
constexpr unsigned BAD_DIGIT_IMM = 0xA;
constexpr int SPIN_CLOCKS = 10;

// Sets every cause (a TRAP, a non-BCD immediate, an undefined opcode, a STOP, a HALT, each
// found by CONTINUE at word 0), then KEY_OVERRUN by two key presses with the first unread,
// then IRQ_EN. Uses program word 0.
void set_every_sticky_bit(Harness& h) {
  h.load_program({encode(OP_NOP, 0, 0, CNT_NONE, NEXT_TRAP, COND_ALWAYS)});
  h.start(0);
  if (!h.wait_halted(100)) h.fail("TRAP did not halt");
  h.load_program({encode(OP_LDI, 1, 0, CNT_NONE, NEXT_CONT, COND_ALWAYS, BAD_DIGIT_IMM)});
  h.cont();
  if (!h.wait_halted(100)) h.fail("non-BCD LDI did not halt");
  h.load_program({encode(UNDEFINED_OP, 1, 2)});
  h.cont();
  if (!h.wait_halted(100)) h.fail("undefined opcode did not halt");
  h.load_program({encode(OP_NOP, 0, 0, CNT_NONE, NEXT_BR, COND_ALWAYS, 0)});
  h.cont();
  h.clock(SPIN_CLOCKS);
  h.stop();
  if (!h.wait_halted(100)) h.fail("STOP did not halt");
  h.load_program({encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT)});
  h.cont();
  if (!h.wait_halted(100)) h.fail("HALT did not halt");
  h.expect_eq("every cause set", CSR_CAUSES, h.csr() & CSR_CAUSES);
  // Key position 0 pressed while *pressed: column 0 low while row 0 is driven low.
  auto pressed = std::make_shared<bool>(false);
  h.add_cycle_hook([pressed](Harness& harness) {
    Vpundit_calc& top = harness.dut();
    top.kp_col_i = (*pressed && (top.kp_row_o & 1) == 0) ? 0xE : 0xF;
  });
  for (int press = 0; press < 2; ++press) {
    *pressed = true;
    if (!h.wait_until([](Harness& harness) { return harness.dut().key_valid_o != 0; }, KEY_WAIT_CLOCKS))
      h.fail("key press " + std::to_string(press) + " never accepted");
    *pressed = false;
    h.clock(KEY_RELEASE_CLOCKS);
  }
  h.expect_eq("KEY_OVERRUN after two unread keys", CSR_KEY_OVERRUN | CSR_KEY_AVAIL,
              h.csr() & (CSR_KEY_OVERRUN | CSR_KEY_AVAIL));
  h.set_irq_en(true);
}

// A CSR write the slave must acknowledge.
void ack_write(Harness& h, uint32_t data, unsigned sel, const std::string& what) {
  if (!h.write(ADDR_CSR, data, sel)) h.fail("ERR on CSR write: " + what);
}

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
  // A TRAP the running program never fetches: a refused program-store read that reached
  // the RAM's address would make the next fetch return it.
  h.load_program({TRAP_WORD}, PROBE_WORD);
  // Every cause, KEY_OVERRUN and IRQ_EN set, so a refused write that leaked as a W1C, a
  // command or an IRQ_EN write shows in the CSR.
  set_every_sticky_bit(h);
  h.load_program({SPIN});
  const Harness::Snapshot before = h.snapshot();
  const uint32_t word1_before = h.read_program(2)[1];
  h.expect_eq("CSR set up before the refused writes",
              CSR_CAUSES | CSR_KEY_OVERRUN | CSR_IRQ_EN | CSR_KEY_AVAIL | (KEY_CODE_POS0 << CSR_KEY_CODE_LSB),
              before.csr & ~(CSR_PC_MASK | CSR_FLAG_C | CSR_FLAG_Z | CSR_FLAG_N));
  uint32_t data = 0;
  // Unmapped and reserved addresses refuse reads and writes, halted or running; each write
  // carries every command, IRQ_EN set and clear, and every W1C bit.
  for (uint32_t addr : REFUSED_ADDRS) {
    for (uint32_t word : {CSR_START, CSR_EVERY_BIT_IRQ_SET, CSR_EVERY_BIT_IRQ_CLEAR})
      if (h.write(addr, word)) h.fail("write of " + hex64(word) + " to " + hex64(addr) + " acknowledged");
    if (h.read(addr, data)) h.fail("read of " + hex64(addr) + " acknowledged");
  }
  // A partial-select program-store write is refused.
  for (unsigned sel : {0x1u, 0x7u, 0xEu, 0x0u})
    if (h.write(0, 0xFFFFFFFF, sel)) h.fail("program-store write with sel " + std::to_string(sel) + " acknowledged");
  h.expect_eq("program word 0 after refused writes", SPIN, h.read_program(1)[0]);
  const Harness::Snapshot halted_after = h.snapshot();
  h.expect_eq("whole CSR after refused accesses while halted", before.csr, halted_after.csr);
  for (unsigned idx = 0; idx < 8; ++idx)
    h.expect_eq("R" + std::to_string(idx) + " after refused accesses while halted", before.regs[idx],
                halted_after.regs[idx]);
  h.expect_eq("irq_o kept high (IRQ_EN, halted)", 1, h.dut().irq_o);

  // While running: program-store write and read, register-file write refused; reads fine.
  // START clears the causes and drops the unread key (KEY_AVAIL 0); KEY_OVERRUN, the key's
  // code and IRQ_EN stay.
  h.start(0, true);
  const uint32_t running_csr = h.csr();
  h.expect_eq("CSR after START (running, no cause)", CSR_RUNNING | CSR_IRQ_EN | CSR_KEY_OVERRUN |
                                                         (KEY_CODE_POS0 << CSR_KEY_CODE_LSB),
              running_csr & ~(CSR_PC_MASK | CSR_FLAG_C | CSR_FLAG_Z | CSR_FLAG_N));
  if (h.write(4, 0xFFFFFFFF)) h.fail("program-store write while running acknowledged");
  if (h.write(4 * PROBE_WORD, SPIN)) h.fail("program-store write of the probe word while running acknowledged");
  if (h.read(0, data)) h.fail("program-store read while running acknowledged");
  for (int i = 0; i < PROBE_READS; ++i)
    if (h.read(4 * PROBE_WORD, data)) h.fail("program-store read of the probe word while running acknowledged");
  if (h.write(ADDR_RF + 8, 0x1)) h.fail("register-file write while running acknowledged");
  if (!h.read(ADDR_RF, data)) h.fail("register-file read while running refused");
  for (uint32_t addr : REFUSED_ADDRS)
    for (uint32_t word : {CSR_STOP, CSR_EVERY_BIT_IRQ_SET, CSR_EVERY_BIT_IRQ_CLEAR})
      if (h.write(addr, word)) h.fail("write of " + hex64(word) + " to " + hex64(addr) + " while running acknowledged");
  // The loop is one word, so PC reads 0 whenever it runs; the TRAP at PROBE_WORD would halt.
  const uint32_t still = h.csr();
  if ((still & CSR_RUNNING) == 0) h.fail("refused accesses stopped the sequencer: CSR " + hex64(still));
  h.expect_eq("PC while running after refused accesses", 0, still & CSR_PC_MASK);
  h.expect_eq("CSR while running after refused accesses", running_csr & ~CSR_FLAGS,
              still & ~CSR_FLAGS);
  const uint64_t count_running = h.read_reg(7);
  h.clock(PROGRESS_CLOCKS);
  if (from_bcd(h.read_reg(7)) <= from_bcd(count_running)) h.fail("the spin loop made no progress");
  h.stop();
  if (!h.wait_halted(100)) h.fail("STOP did not halt");
  const Harness::Snapshot after = h.snapshot();
  for (unsigned idx = 0; idx < 8; ++idx)
    if (idx != 7) h.expect_eq("R" + std::to_string(idx) + " after refused writes", before.regs[idx], after.regs[idx]);
  // R7 counts up by R3 = 4 from 8: some whole number of loop passes.
  const uint64_t passes = from_bcd(after.regs[7]) - from_bcd(before.regs[7]);
  if (passes == 0 || passes % from_bcd(before.regs[3]) != 0) h.fail("R7 after the spin: " + hex64(after.regs[7]));
  h.expect_eq("whole CSR after STOP", CSR_STOPPED | CSR_IRQ_EN | CSR_KEY_OVERRUN |
                                          (KEY_CODE_POS0 << CSR_KEY_CODE_LSB),
              after.csr);
  h.expect_eq("program after refused writes", SPIN, h.read_program(2)[0]);
  h.expect_eq("program word 1 after refused write", word1_before, h.read_program(2)[1]);
  h.expect_eq("probe word after refused write", TRAP_WORD, h.read_program(1, PROBE_WORD)[0]);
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
  ack_write(h, CSR_DONE, 0x1, "W1C DONE without sel[2]");
  ack_write(h, 0, 0x4, "W1C of zeros");
  h.expect_eq("DONE kept without W1C", CSR_DONE, h.csr() & CSR_CAUSES);
  // IRQ_EN while halted: irq_o from the clock after the accepting edge.
  ack_write(h, CSR_IRQ_EN, 0x2, "IRQ_EN set");
  h.expect_eq("irq_o in the ACK clock of IRQ_EN set", 0, irq_in_ack_clock());
  h.expect_eq("irq_o one clock after IRQ_EN set", 1, h.dut().irq_o);
  h.expect_eq("CSR IRQ_EN reads back", CSR_IRQ_EN, h.csr() & CSR_IRQ_EN);
  ack_write(h, 0, 0x2, "IRQ_EN clear");
  h.expect_eq("irq_o in the ACK clock of IRQ_EN clear", 1, irq_in_ack_clock());
  h.expect_eq("irq_o one clock after IRQ_EN clear", 0, h.dut().irq_o);
  h.clear_causes(CSR_DONE);
  h.expect_eq("DONE cleared by W1C", 0, h.csr() & CSR_CAUSES);
  // START in the same write as a W1C clear does both; START also clears causes itself.
  h.load_program({encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT)});
  h.start(0);
  if (!h.wait_halted(100)) h.fail("HALT program did not halt");
  ack_write(h, CSR_START | CSR_DONE, 0x7, "START with W1C");
  if (!h.wait_halted(100)) h.fail("START with W1C: did not halt");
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
  if (!h.wait_halted(100)) h.fail("STOP did not halt the spin loop");
  h.expect_eq("STOP sets STOPPED", CSR_STOPPED, h.csr() & CSR_CAUSES);
  h.report(failures, notes);
}

PCALC_TOP_TEST(regfile_host_port) {
  Harness h(digits, SEED_BASALT, "regfile_host_port");
  for (unsigned idx = 0; idx < 8; ++idx) {
    for (unsigned half = 0; half < 2; ++half) {
      const uint32_t addr = ADDR_RF + 8 * idx + 4 * half;
      const uint32_t mask = rf_word_mask(digits, half != 0);
      if (!h.write(addr, PATTERN_LOW)) h.fail("register write " + hex64(addr) + " refused");
      uint32_t data = 0;
      if (!h.read(addr, data)) h.fail("register read " + hex64(addr) + " refused");
      h.expect_eq("word " + hex64(addr) + " (digits >= DIGITS dropped)", PATTERN_LOW & mask, data);
      for (unsigned sel = 0; sel < 16; ++sel) {
        if (!h.write(addr, PATTERN_LOW)) h.fail("register write " + hex64(addr) + " refused");
        if (!h.write(addr, PATTERN_FILL, sel))
          h.fail("register write " + hex64(addr) + " sel " + std::to_string(sel) + " refused");
        uint32_t lanes = 0;
        for (int lane = 0; lane < 4; ++lane) lanes |= (sel >> lane & 1) ? 0xFFu << (8 * lane) : 0;
        if (!h.read(addr, data)) h.fail("register read " + hex64(addr) + " refused");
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

namespace {
// Program for the command rules: a two-word spin loop at 0; at CHAIN_ENTRY three ADDs and a
// HALT, then a TRAP that a STEP or CONTINUE from the chain's end would run; at HALT_ENTRY a
// HALT whose next address starts three ADDs and a HALT.
constexpr unsigned CHAIN_ENTRY = 0x40;
constexpr unsigned CHAIN_END = CHAIN_ENTRY + 4;
constexpr unsigned TRAP_ENTRY = 0x50;
constexpr unsigned HALT_ENTRY = 0x60;
constexpr unsigned REG_COUNT = 7, REG_ONE = 3;
constexpr int COMMAND_SETTLE_CLOCKS = 6;

enum class Winner { NONE, START, STEP, CONTINUE };

// One raw CSR write; the model applies only the command that must win.
void command(ModelPair& pair, uint32_t data, unsigned sel, Winner winner, const std::string& what) {
  Harness& h = pair.h;
  if (!h.write(ADDR_CSR, data, sel)) h.fail(what + ": CSR write refused");
  switch (winner) {
    case Winner::START: pair.m.start(data & CSR_PC_MASK); break;
    case Winner::STEP: pair.m.step(); break;
    case Winner::CONTINUE: pair.m.cont(); break;
    case Winner::NONE: break;
  }
  pair.m.run(RUN_TIMEOUT);
  if (winner == Winner::NONE) {
    h.clock(COMMAND_SETTLE_CLOCKS);
    h.expect_eq(what + ": ignored, still halted", 0, h.csr() & CSR_RUNNING);
  } else if (!h.wait_halted(RUN_TIMEOUT)) {
    h.fail(what + ": did not halt");
  }
  pair.compare(what);
}
}  // namespace

// doc/host.rst, CSR: START, STEP and CONTINUE act only while halted, with priority START,
// STEP, CONTINUE; STOP acts only while running; commands need wb_sel_i[1]; START takes ENTRY
// from data bits 7..0 whatever wb_sel_i[0].
PCALC_TOP_TEST(csr_command_rules) {
  Harness h(digits, SEED_CEDAR, "csr_command_rules");
  ModelPair pair(h);
  for (unsigned idx = 0; idx < 8; ++idx) pair.put_reg(idx, 0);
  pair.put_reg(REG_ONE, 1);
  const uint32_t add = encode(OP_ADD, REG_COUNT, REG_ONE);
  const uint32_t halt = encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT);
  pair.put_program({add, encode(OP_NOP, 0, 0, CNT_NONE, NEXT_BR, COND_ALWAYS, 0)});
  pair.put_program({add, add, add, halt, TRAP_WORD}, CHAIN_ENTRY);
  pair.put_program({TRAP_WORD}, TRAP_ENTRY);
  pair.put_program({halt, add, add, add, halt}, HALT_ENTRY);

  // While running, START (to a TRAP), STEP and CONTINUE, alone and together, do nothing.
  h.start(0);
  h.clock(COMMAND_SETTLE_CLOCKS);
  const uint32_t start_trap = CSR_START | TRAP_ENTRY;
  for (uint32_t data : {start_trap, CSR_STEP, CSR_CONTINUE, start_trap | CSR_STEP | CSR_CONTINUE}) {
    ack_write(h, data, 0xF, "command " + hex64(data) + " while running");
    h.clock(COMMAND_SETTLE_CLOCKS);
    const uint32_t csr = h.csr();
    h.expect_eq("command " + hex64(data) + " while running: still running, no cause", CSR_RUNNING,
                csr & (CSR_RUNNING | CSR_CAUSES));
    if ((csr & CSR_PC_MASK) > 1) h.fail("command " + hex64(data) + " while running moved PC: " + hex64(csr));
  }
  const uint64_t count_running = h.read_reg(REG_COUNT);
  h.stop();
  if (!h.wait_halted(100)) h.fail("STOP did not halt the spin loop");
  h.expect_eq("STOP after the ignored commands: STOPPED only", CSR_STOPPED, h.csr() & (CSR_RUNNING | CSR_CAUSES));
  if (from_bcd(h.read_reg(REG_COUNT)) < from_bcd(count_running)) h.fail("spin count went back");
  // The spin loop ran on the DUT only: put both back in step with a START.
  pair.put_reg(REG_COUNT, 0);

  // STOP while halted does nothing, and is not kept for the next run.
  pair.clear_causes(CSR_STOPPED);
  ack_write(h, CSR_STOP, 0x2, "STOP while halted");
  h.clock(COMMAND_SETTLE_CLOCKS);
  h.expect_eq("STOP while halted sets nothing", 0, h.csr() & (CSR_RUNNING | CSR_CAUSES));
  pair.start(CHAIN_ENTRY, "START after a STOP while halted");
  h.expect_eq("run after a STOP while halted: DONE, not STOPPED", CHAIN_END | CSR_DONE,
              h.csr() & (CSR_PC_MASK | CSR_RUNNING | CSR_CAUSES));
  h.expect_eq("run after a STOP while halted: three ADDs", 3, h.read_reg(REG_COUNT));

  // Priority within one write. From the chain's end a STEP or CONTINUE would run the TRAP.
  command(pair, CSR_START | CSR_STEP | CSR_CONTINUE | CSR_STOP | CHAIN_ENTRY, 0xF, Winner::START,
          "START+STEP+CONTINUE+STOP");
  h.expect_eq("START+STEP+CONTINUE+STOP: START ran the chain", CHAIN_END | CSR_DONE,
              h.csr() & (CSR_PC_MASK | CSR_RUNNING | CSR_CAUSES));
  command(pair, CSR_START | CSR_STEP | CHAIN_ENTRY, 0x3, Winner::START, "START+STEP");
  h.expect_eq("START+STEP: START ran the chain", CHAIN_END | CSR_DONE,
              h.csr() & (CSR_PC_MASK | CSR_RUNNING | CSR_CAUSES));
  // sel[0] clear: ENTRY still comes from data bits 7..0.
  command(pair, CSR_START | CSR_CONTINUE | CHAIN_ENTRY, 0x2, Winner::START, "START+CONTINUE, sel 0x2");
  h.expect_eq("START+CONTINUE, sel 0x2: START from ENTRY", CHAIN_END | CSR_DONE,
              h.csr() & (CSR_PC_MASK | CSR_RUNNING | CSR_CAUSES));
  h.start(CHAIN_ENTRY, false, 0x2);
  pair.m.start(CHAIN_ENTRY);
  pair.m.run(RUN_TIMEOUT);
  if (!h.wait_halted(RUN_TIMEOUT)) h.fail("START with sel 0x2: did not halt");
  pair.compare("START with sel 0x2");
  h.expect_eq("START with sel 0x2: ran from ENTRY", CHAIN_END | CSR_DONE,
              h.csr() & (CSR_PC_MASK | CSR_RUNNING | CSR_CAUSES));
  h.expect_eq("R7 after five chain runs", to_bcd(15), h.read_reg(REG_COUNT));
  // STEP beats CONTINUE: one ADD from HALT_ENTRY + 1, no cause; CONTINUE would run three.
  pair.start(HALT_ENTRY, "HALT at HALT_ENTRY");
  pair.clear_causes(CSR_DONE);
  command(pair, CSR_STEP | CSR_CONTINUE, 0x2, Winner::STEP, "STEP+CONTINUE");
  h.expect_eq("STEP+CONTINUE: one instruction, no cause", (HALT_ENTRY + 2),
              h.csr() & (CSR_PC_MASK | CSR_RUNNING | CSR_CAUSES));
  h.expect_eq("STEP+CONTINUE: one ADD", to_bcd(16), h.read_reg(REG_COUNT));

  // Without wb_sel_i[1] no command or IRQ_EN acts, whatever the other selects.
  for (unsigned sel : {0x1u, 0x4u, 0x5u, 0x8u, 0xDu}) {
    for (uint32_t data : {start_trap, CSR_STEP, CSR_CONTINUE, start_trap | CSR_STEP | CSR_CONTINUE | CSR_IRQ_EN})
      command(pair, data, sel, Winner::NONE, "command " + hex64(data) + " with sel " + std::to_string(sel));
    h.expect_eq("sel " + std::to_string(sel) + ": PC, RUNNING, IRQ_EN and causes unchanged", HALT_ENTRY + 2,
                h.csr() & (CSR_PC_MASK | CSR_RUNNING | CSR_IRQ_EN | CSR_CAUSES));
    h.expect_eq("sel " + std::to_string(sel) + ": irq_o low", 0, h.dut().irq_o);
  }
  h.report(failures, notes);
}

}  // namespace pcalc_tb
