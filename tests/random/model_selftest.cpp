// Self-test of the sequencer model (no RTL): the specification's multiply and divide
// programs against integer arithmetic and their cycle budgets, each fault kind, run control,
// the three-way branch, and a sweep of random programs for termination and coverage.
// The top-level binary compiles every tests/random/*.cpp; this file has its own main() and
// builds only for the standalone target, which defines PCALC_SEQ_MODEL_SELFTEST.
#ifdef PCALC_SEQ_MODEL_SELFTEST
#include <array>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "../model/alu_model.h"
#include "../model/random_program.h"
#include "../model/seq_model.h"

namespace {

using namespace pcalc_model;
using namespace pcalc_model::isa;
using Wide = unsigned __int128;

constexpr uint64_t SEED_MULTIPLY_OPERANDS = 0x3A11C0A7;
constexpr uint64_t SEED_DIVIDE_OPERANDS = 0x4D1F1DE5;
constexpr int kWidths[] = {3, 12, 16};
constexpr unsigned kOperandPairs = 400;
constexpr unsigned kRunLimit = 20000;
constexpr unsigned kSweepPrograms = 400;
constexpr unsigned kMultiplyBudgetPerDigit = 10;
constexpr unsigned kDivideBudgetPerDigit = 12;
constexpr unsigned kBudgetConstant = 8;

// Register roles of the programs: A multiplicand/divisor, Q multiplier/dividend and low
// product/quotient, P high product, R remainder.
constexpr unsigned REG_A = 0, REG_Q = 1, REG_P = 2, REG_R = 3;
constexpr unsigned MUL_BASE = 0x00, DIV_BASE = 0xF8;  // the divide wraps 255 -> 0

int g_failures = 0;

void report(bool ok, const std::string& name, int digits, const std::string& detail) {
  std::printf("%s seq-model.%s DIGITS=%d%s%s\n", ok ? "PASS" : "FAIL", name.c_str(), digits,
              detail.empty() ? "" : (ok ? " " : ": "), detail.c_str());
  if (!ok) ++g_failures;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// Collects the first mismatch of a directed check.
struct Check {
  bool ok = true;
  std::string first;
  void expect(bool condition, const std::string& what) {
    if (!condition && ok) {
      ok = false;
      first = what;
    }
  }
  void eq(const std::string& what, uint64_t expected, uint64_t actual) {
    expect(expected == actual, what + ": expected " + hex(expected) + ", got " + hex(actual));
  }
};

void load(SeqModel& model, unsigned base, const std::vector<uint32_t>& words) {
  for (unsigned i = 0; i < words.size(); ++i) model.write_program(base + i, words[i]);
}

std::vector<uint32_t> multiply_program(unsigned base) {
  const unsigned add = base + 1, shift = base + 2;
  return {
      encode(OP_CLR, REG_P, REG_Q, CNT_LCD_DCRS0, NEXT_BR, COND_DCZ, shift),
      encode(OP_ADDX, REG_P, REG_A, CNT_DC_DEC, NEXT_BR, COND_DCNZ, add),
      encode(OP_SRD, REG_P, REG_Q, CNT_LCDEC_DCRS1, NEXT_TW, COND_DCZ, add),
      encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT, COND_ALWAYS),
  };
}

std::vector<uint32_t> divide_program(unsigned base) {
  const unsigned shl = (base + 3) & 0xFF, sub = (base + 4) & 0xFF, fin = (base + 5) & 0xFF;
  return {
      encode(OP_TST, 0, REG_A),
      encode(OP_CLR, REG_R, 0, CNT_DC_CLEAR, NEXT_TRAP, COND_Z),
      encode(OP_SLD, REG_R, REG_Q, CNT_LCD_DCCLR, NEXT_BR, COND_ALWAYS, sub),
      encode(OP_SLD, REG_R, REG_Q, CNT_LCDEC_DCCLR, NEXT_BR, COND_LCZ, fin),
      encode(OP_SUBX, REG_R, REG_A, CNT_DC_INC_NN, NEXT_TW, COND_NN, shl),
      encode(OP_SHRX, REG_R, REG_R),
      encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT, COND_ALWAYS),
  };
}

// Random D-digit operand: any length, with runs of nines and zeros.
uint64_t random_operand(ProgramGenerator& rng, int digits) {
  const int length = 1 + static_cast<int>(rng.below(static_cast<unsigned>(digits)));
  const unsigned shape = rng.below(10);
  uint64_t value = 0;
  for (int i = 0; i < length; ++i) {
    unsigned digit = rng.below(10);
    if (shape == 0) digit = 9;
    if (shape == 1 && rng.chance(50)) digit = 0;
    value |= uint64_t{digit} << (4 * i);
  }
  return value;
}

uint64_t all_nines_of(int digits) { return (~uint64_t{0} >> (64 - 4 * digits)) & 0x9999999999999999ull; }

unsigned digit_sum(uint64_t bcd, int digits) {
  unsigned sum = 0;
  for (int i = 0; i < digits; ++i) sum += (bcd >> (4 * i)) & 0xF;
  return sum;
}

void test_multiply(int digits) {
  ProgramGenerator rng(digits, SEED_MULTIPLY_OPERANDS);
  SeqModel model(digits);
  load(model, MUL_BASE, multiply_program(MUL_BASE));
  Check check;
  unsigned worst = 0;
  const uint64_t all_nines = all_nines_of(digits);
  for (unsigned pair = 0; pair < kOperandPairs + 2; ++pair) {
    uint64_t a = random_operand(rng, digits);
    uint64_t q = random_operand(rng, digits);
    if (pair == kOperandPairs) a = q = all_nines;  // the worst case: nine additions per digit
    if (pair == kOperandPairs + 1) q = 0;
    model.write_reg(REG_A, a);
    model.write_reg(REG_Q, q);
    model.write_reg(REG_P, random_operand(rng, digits));
    model.start(MUL_BASE);
    const unsigned count = model.run(kRunLimit);
    const SeqState& st = model.state();
    const Wide expected = Wide{uint_from_bcd(a, digits)} * uint_from_bcd(q, digits);
    Wide scale = 1;
    for (int i = 0; i < digits; ++i) scale *= 10;
    const Wide product = Wide{uint_from_bcd(st.regs[REG_P], digits)} * scale + uint_from_bcd(st.regs[REG_Q], digits);
    const std::string operands = " for " + hex(a) + " * " + hex(q);
    check.expect(product == expected, "product" + operands);
    check.eq("cause" + operands, CAUSE_DONE, st.cause);
    check.eq("instructions" + operands, 2 + digits + digit_sum(q, digits), count);
    if (count > worst) worst = count;
  }
  const unsigned budget = kMultiplyBudgetPerDigit * digits + kBudgetConstant;
  check.expect(worst <= budget, "worst case " + std::to_string(worst) + " over budget " + std::to_string(budget));
  report(check.ok, "multiply", digits,
         check.ok ? "worst=" + std::to_string(worst) + " budget=" + std::to_string(budget) : check.first);
}

void test_divide(int digits) {
  ProgramGenerator rng(digits, SEED_DIVIDE_OPERANDS);
  SeqModel model(digits);
  load(model, DIV_BASE, divide_program(DIV_BASE));
  Check check;
  unsigned worst = 0;
  const uint64_t all_nines = all_nines_of(digits);
  for (unsigned pair = 0; pair < kOperandPairs + 1; ++pair) {
    uint64_t a = random_operand(rng, digits);
    uint64_t q = random_operand(rng, digits);
    if (pair == kOperandPairs) {
      a = 1;  // quotient all nines: the worst case
      q = all_nines;
    }
    if (a == 0) a = 7;
    model.write_reg(REG_A, a);
    model.write_reg(REG_Q, q);
    model.write_reg(REG_R, random_operand(rng, digits));
    model.start(DIV_BASE);
    const unsigned count = model.run(kRunLimit);
    const SeqState& st = model.state();
    const uint64_t a_value = uint_from_bcd(a, digits), q_value = uint_from_bcd(q, digits);
    const std::string operands = " for " + hex(q) + " / " + hex(a);
    check.eq("quotient" + operands, bcd_from_uint(q_value / a_value, digits), st.regs[REG_Q]);
    check.eq("remainder" + operands, bcd_from_uint(q_value % a_value, digits), st.regs[REG_R]);
    check.eq("cause" + operands, CAUSE_DONE, st.cause);
    check.eq("instructions" + operands, 5 + 3 * digits + digit_sum(st.regs[REG_Q], digits), count);
    if (count > worst) worst = count;
  }
  const unsigned budget = kDivideBudgetPerDigit * digits + kBudgetConstant;
  check.expect(worst <= budget, "worst case " + std::to_string(worst) + " over budget " + std::to_string(budget));
  report(check.ok, "divide", digits,
         check.ok ? "worst=" + std::to_string(worst) + " budget=" + std::to_string(budget) : check.first);

  // Zero divisor: DIV_ZERO at the TRAP, before any register changes.
  Check zero;
  const uint64_t dividend = 0x123, remainder_before = 0x77;
  model.write_reg(REG_A, 0);
  model.write_reg(REG_Q, dividend);
  model.write_reg(REG_R, remainder_before);
  model.start(DIV_BASE);
  const unsigned count = model.run(kRunLimit);
  zero.eq("cause", CAUSE_DIV_ZERO, model.state().cause);
  zero.eq("pc", (DIV_BASE + 1) & 0xFF, model.state().pc);
  zero.eq("instructions", 1, count);
  zero.eq("R", remainder_before, model.read_reg(REG_R));
  zero.eq("Q", dividend, model.read_reg(REG_Q));
  zero.expect(!model.state().running, "still running");
  report(zero.ok, "divide_by_zero", digits, zero.first);
}

// A fresh model with a program at 0 and registers r0..r7 = 0x1..0x8 (BCD).
SeqModel directed(int digits, const std::vector<uint32_t>& words) {
  SeqModel model(digits);
  load(model, 0, words);
  for (unsigned i = 0; i < 8; ++i) model.write_reg(i, i + 1);
  return model;
}

void test_bad_opcode(int digits) {
  Check check;
  struct Case {
    const char* what;
    uint32_t word;
  };
  const Case cases[] = {
      {"OP 25", encode(25, 1, 2)},
      {"OP 31", encode(31, 1, 2)},
      {"CNT 15", encode(OP_ADD, 1, 2, 15)},
      {"NEXT 7", encode(OP_ADD, 1, 2, CNT_LC_IMM, 7, COND_ALWAYS, 3)},
      {"COND 13 with CONT", encode(OP_ADD, 1, 2, CNT_NONE, NEXT_CONT, 13)},
      {"COND 15", encode(OP_ADD, 1, 2, CNT_NONE, NEXT_BR, 15, 2)},
      {"bits 9:8 = 01", encode(OP_ADD, 1, 2) | (1u << RSVD_LSB)},
      {"bits 9:8 = 10", encode(OP_ADD, 1, 2) | (2u << RSVD_LSB)},
      {"SLD r1, r1", encode(OP_SLD, 1, 1)},
      {"SRD r2, r2", encode(OP_SRD, 2, 2)},
      {"RET with the stack empty", encode(OP_ADD, 1, 2, CNT_NONE, NEXT_RET, COND_ALWAYS)},
  };
  for (const Case& c : cases) {
    SeqModel model = directed(digits, {encode(OP_LDI, 0, 0, CNT_NONE, NEXT_CONT, COND_ALWAYS, 5), c.word,
                                       encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT, COND_ALWAYS)});
    model.start(0);
    const unsigned count = model.run(kRunLimit);
    const std::string what = std::string(c.what) + ": ";
    check.eq(what + "cause", CAUSE_BAD_OPCODE, model.state().cause);
    check.eq(what + "pc", 1, model.state().pc);
    check.eq(what + "instructions", 1, count);
    check.eq(what + "r0", 5, model.read_reg(0));
    check.eq(what + "r1", 2, model.read_reg(1));
    check.eq(what + "lc", 0, model.state().lc);
  }
  // Taken CALL with four entries: the fifth push faults; an untaken RET on an empty stack does not.
  SeqModel deep = directed(digits, {encode(OP_NOP, 0, 0, CNT_NONE, NEXT_RET, COND_C),
                                    encode(OP_NOP, 0, 0, CNT_NONE, NEXT_CALL, COND_ALWAYS, 1)});
  deep.start(0);
  const unsigned deep_count = deep.run(kRunLimit);
  check.eq("overflow: cause", CAUSE_BAD_OPCODE, deep.state().cause);
  check.eq("overflow: instructions", 5, deep_count);
  check.eq("overflow: stack", 4, deep.state().stack.size());
  check.eq("overflow: pc", 1, deep.state().pc);
  // BAD_OPCODE outranks INVALID.
  SeqModel both = directed(digits, {encode(OP_ADD, 1, 2, 15)});
  both.write_reg(1, 0xA);
  both.start(0);
  both.run(kRunLimit);
  check.eq("BAD_OPCODE over INVALID", CAUSE_BAD_OPCODE, both.state().cause);
  SeqModel stack_both = directed(digits, {encode(OP_MOV, 2, 1, CNT_NONE, NEXT_RET, COND_ALWAYS)});
  stack_both.write_reg(1, 0xA);
  stack_both.start(0);
  stack_both.run(kRunLimit);
  check.eq("stack BAD_OPCODE over INVALID", CAUSE_BAD_OPCODE, stack_both.state().cause);
  report(check.ok, "fault_bad_opcode", digits, check.first);
}

void test_invalid(int digits) {
  Check check;
  const uint64_t top_bad = uint64_t{0xB} << (4 * (digits - 1));
  struct Case {
    const char* what;
    uint32_t word;
    bool faults;
  };
  const Case cases[] = {
      {"ADD bad rd", encode(OP_ADD, 1, 2), true},
      {"ADD bad rs", encode(OP_ADD, 2, 1), true},
      {"CMP bad rd", encode(OP_CMP, 1, 2), true},
      {"SUBX bad rd", encode(OP_SUBX, 1, 2), true},
      {"SLD bad rd", encode(OP_SLD, 1, 2), true},
      {"SRD bad rs", encode(OP_SRD, 2, 1), true},
      {"MOV bad rs", encode(OP_MOV, 2, 1), true},
      {"DSPD bad rs", encode(OP_DSPD, 0, 1), true},
      {"SHRX bad rs", encode(OP_SHRX, 2, 1), true},
      {"NOP + DC_RS0 bad rs", encode(OP_NOP, 0, 1, CNT_DC_RS0), true},
      {"CLR + LCDEC_DCRS1 bad rs", encode(OP_CLR, 2, 1, CNT_LCDEC_DCRS1), true},
      {"LDI 0xA", encode(OP_LDI, 2, 0, CNT_NONE, NEXT_CONT, COND_ALWAYS, 0xA), true},
      {"SHLI 0xF", encode(OP_SHLI, 2, 3, CNT_NONE, NEXT_CONT, COND_ALWAYS, 0xF), true},
      {"DC_IMM 0xC", encode(OP_NOP, 0, 0, CNT_DC_IMM, NEXT_CONT, COND_ALWAYS, 0xC), true},
      {"MOV bad rd (not read)", encode(OP_MOV, 1, 2), false},
      {"CLR bad rs (not read)", encode(OP_CLR, 2, 1), false},
      {"LDI into bad rd", encode(OP_LDI, 1, 1, CNT_NONE, NEXT_CONT, COND_ALWAYS, 4), false},
      {"BR target 0x1A, no digit immediate used", encode(OP_NOP, 0, 0, CNT_NONE, NEXT_BR, COND_ALWAYS, 0x1A), false},
      {"LC_IMM 0xAF", encode(OP_NOP, 0, 0, CNT_LC_IMM, NEXT_CONT, COND_ALWAYS, 0xAF), false},
  };
  for (int bad_top = 0; bad_top < 2; ++bad_top) {
    for (const Case& c : cases) {
      SeqModel model = directed(digits, {c.word, encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT, COND_ALWAYS)});
      model.write_program(0x1A, encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT, COND_ALWAYS));
      model.write_reg(1, bad_top ? top_bad : 0xA);
      const uint64_t r1 = model.read_reg(1), r2 = model.read_reg(2);
      model.start(0);
      const unsigned count = model.run(kRunLimit);
      const std::string what = std::string(c.what) + (bad_top ? " (top digit)" : "") + ": ";
      check.eq(what + "cause", c.faults ? CAUSE_INVALID : CAUSE_DONE, model.state().cause);
      check.eq(what + "instructions", c.faults ? 0 : 2, count);
      if (c.faults) {
        check.eq(what + "pc", 0, model.state().pc);
        check.eq(what + "r1", r1, model.read_reg(1));
        check.eq(what + "r2", r2, model.read_reg(2));
        check.eq(what + "dc", 0, model.state().dc);
        check.eq(what + "display", 0xFFFF, model.state().display);
      }
    }
  }
  // Host digits at or above DIGITS are dropped, so they never fault.
  SeqModel model(digits);
  model.write_reg(4, ~uint64_t{0});
  check.eq("digits >= DIGITS dropped", digits >= 16 ? ~uint64_t{0} : (uint64_t{1} << (4 * digits)) - 1,
           model.read_reg(4));
  // INVALID outranks DIV_ZERO.
  SeqModel trap = directed(digits, {encode(OP_MOV, 2, 1, CNT_NONE, NEXT_TRAP, COND_ALWAYS)});
  trap.write_reg(1, 0xA);
  trap.start(0);
  trap.run(kRunLimit);
  check.eq("INVALID over DIV_ZERO", CAUSE_INVALID, trap.state().cause);
  report(check.ok, "fault_invalid", digits, check.first);
}

void test_trap_and_halt(int digits) {
  Check check;
  // A taken TRAP commits nothing; an untaken one is an ordinary instruction.
  SeqModel model = directed(digits, {encode(OP_LDI, 3, 0, CNT_NONE, NEXT_TRAP, COND_Z, 9),
                                     encode(OP_CLR, 3, 0, CNT_LC_IMM, NEXT_TRAP, COND_NZ, 7),
                                     encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT, COND_ALWAYS)});
  model.start(0);
  const unsigned count = model.run(kRunLimit);
  check.eq("trap: cause", CAUSE_DIV_ZERO, model.state().cause);
  check.eq("trap: pc", 1, model.state().pc);
  check.eq("trap: instructions", 1, count);
  check.eq("trap: r3 from the untaken trap", 9, model.read_reg(3));
  check.eq("trap: lc", 0, model.state().lc);
  check.expect(!model.state().z, "trap: Z committed by the taken trap");
  // HALT completes its data and counter operations; PC reads the next address, wrapping.
  SeqModel halt(digits);
  halt.write_reg(0, 0x4);
  halt.write_reg(1, 0x5);
  halt.write_program(255, encode(OP_ADD, 0, 1, CNT_LC_IMM, NEXT_HALT, COND_ALWAYS, 3));
  halt.start(255);
  check.eq("halt: instructions", 1, halt.run(kRunLimit));
  check.eq("halt: cause", CAUSE_DONE, halt.state().cause);
  check.eq("halt: pc", 0, halt.state().pc);
  check.eq("halt: r0", 0x9, halt.read_reg(0));
  check.eq("halt: lc", 3, halt.state().lc);
  // An untaken HALT continues; PC + 1 wraps from 255 to 0.
  SeqModel wrap(digits);
  wrap.write_program(254, encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT, COND_C));
  wrap.write_program(255, encode(OP_LDI, 2, 0, CNT_NONE, NEXT_CONT, COND_ALWAYS, 6));
  wrap.write_program(0, encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT, COND_NC));
  wrap.start(254);
  check.eq("wrap: instructions", 3, wrap.run(kRunLimit));
  check.eq("wrap: pc", 1, wrap.state().pc);
  check.eq("wrap: r2", 6, wrap.read_reg(2));
  report(check.ok, "trap_and_halt", digits, check.first);
}

void test_run_control(int digits) {
  Check check;
  const std::vector<uint32_t> program = {
      encode(OP_LDI, 0, 0, CNT_NONE, NEXT_CONT, COND_ALWAYS, 1),  // 0
      encode(OP_NOP, 0, 0, CNT_NONE, NEXT_BR, COND_ALWAYS, 5),    // 1
      encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT, COND_ALWAYS),     // 2
      encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT, COND_ALWAYS),     // 3
      encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT, COND_ALWAYS),     // 4
      encode(OP_ADD, 0, 0, CNT_NONE, NEXT_CONT, COND_ALWAYS),     // 5
      encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT, COND_ALWAYS),     // 6
  };
  SeqModel model = directed(digits, program);
  check.expect(!model.execute(), "execute while halted");
  check.eq("halted execute: instructions", 0, model.instructions_completed());
  // START first so that PC is 0 and the stack empty, then halt it with STOP before any instruction.
  model.start(0);
  model.stop();
  check.eq("stop before the first: cause", CAUSE_STOPPED, model.state().cause);
  check.eq("stop before the first: pc", 0, model.state().pc);
  model.clear_causes(CAUSE_STOPPED);
  const unsigned expected_pc[] = {1, 5, 6, 7};
  for (unsigned i = 0; i < 4; ++i) {
    model.step();
    check.expect(model.state().running, "step: running before execute");
    model.execute();
    const std::string what = "step " + std::to_string(i) + ": ";
    check.eq(what + "pc", expected_pc[i], model.state().pc);
    check.expect(!model.state().running, what + "still running");
    check.eq(what + "cause", i == 3 ? unsigned{CAUSE_DONE} : 0u, model.state().cause);
    check.eq(what + "instructions", i + 1, model.instructions_completed());
  }
  check.eq("step: r0", 2, model.read_reg(0));
  // STOP halts before the next instruction; a second STOP and a STOP while halted do nothing.
  model.start(0);
  check.eq("start clears causes", 0, model.state().cause);
  model.execute();
  model.stop();
  check.eq("stop: pc", 1, model.state().pc);
  check.eq("stop: cause", CAUSE_STOPPED, model.state().cause);
  check.expect(!model.state().running, "stop: running");
  model.stop();
  check.eq("stop while halted: cause", CAUSE_STOPPED, model.state().cause);
  // CONTINUE resumes at PC and leaves the causes; START while running is ignored.
  model.cont();
  model.start(3);
  check.eq("start while running: pc", 1, model.state().pc);
  model.step();
  check.expect(model.run(kRunLimit) == 3, "continue: instructions");
  check.eq("continue: causes", CAUSE_STOPPED | CAUSE_DONE, model.state().cause);
  check.eq("continue: pc", 7, model.state().pc);
  // A STEP cancelled by STOP before it runs.
  model.start(0);
  model.clear_causes(CAUSE_DONE);
  SeqModel stepped = model;
  stepped.stop();
  stepped.step();
  stepped.stop();
  check.eq("step then stop: cause", CAUSE_STOPPED, stepped.state().cause);
  check.eq("step then stop: pc", 0, stepped.state().pc);
  // START empties the return stack.
  SeqModel calls = directed(digits, {encode(OP_NOP, 0, 0, CNT_NONE, NEXT_CALL, COND_ALWAYS, 1),
                                     encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT, COND_ALWAYS)});
  calls.start(0);
  calls.run(kRunLimit);
  check.eq("call: stack", 1, calls.state().stack.size());
  calls.start(0);
  check.eq("start: stack", 0, calls.state().stack.size());
  // Reset: halted, PC 0, no cause, flags and counters 0, display blank; registers kept.
  calls.reset();
  check.eq("reset: pc", 0, calls.state().pc);
  check.eq("reset: cause", 0, calls.state().cause);
  check.expect(!calls.state().running, "reset: running");
  check.eq("reset: r7", 8, calls.read_reg(7));
  report(check.ok, "run_control", digits, check.first);
}

void test_three_way(int digits) {
  Check check;
  SeqModel model = directed(digits, {
                                        encode(OP_NOP, 0, 0, CNT_LC_IMM, NEXT_CONT, COND_ALWAYS, 3),   // 0
                                        encode(OP_NOP, 0, 0, CNT_LC_DEC, NEXT_TW, COND_ALWAYS, 0x10),  // 1
                                        encode(OP_NOP, 0, 0, CNT_LC_IMM, NEXT_CONT, COND_ALWAYS, 2),   // 2
                                        encode(OP_NOP, 0, 0, CNT_LC_DEC, NEXT_TW, COND_C, 0x10),       // 3
                                    });
  model.write_program(0x10, encode(OP_NOP, 0, 0, CNT_LC_DEC, NEXT_TW, COND_ALWAYS, 0x20));
  model.write_program(0x11, encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT, COND_ALWAYS));
  model.start(0);
  const unsigned expected_pc[] = {1, 1, 1, 2, 3, 0x10, 0x11, 0x12};
  const unsigned expected_lc[] = {3, 2, 1, 0, 2, 1, 0, 0};
  for (unsigned i = 0; i < 8; ++i) {
    model.execute();
    const std::string what = "after instruction " + std::to_string(i) + ": ";
    check.eq(what + "pc", expected_pc[i], model.state().pc);
    check.eq(what + "lc", expected_lc[i], model.state().lc);
  }
  check.eq("cause", CAUSE_DONE, model.state().cause);
  check.eq("instructions", 8, model.instructions_completed());
  report(check.ok, "three_way_branch", digits, check.first);
}

void test_conditions(int digits) {
  Check check;
  const uint64_t nines = all_nines_of(digits);
  // Flags as the instruction sees them are the previous instruction's.
  SeqModel flags = directed(digits, {
                                        encode(OP_ADD, 0, 1, CNT_NONE, NEXT_BR, COND_C, 0x30),   // 0: C=0 seen
                                        encode(OP_NOP, 0, 0, CNT_NONE, NEXT_BR, COND_C, 3),      // 1: taken
                                        encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT, COND_ALWAYS),  // 2
                                        encode(OP_SUB, 2, 3, CNT_NONE, NEXT_BR, COND_N, 0x30),   // 3: N=0 seen
                                        encode(OP_CMP, 2, 3, CNT_NONE, NEXT_BR, COND_NN, 0x30),  // 4: N=1 seen
                                        encode(OP_SUB, 3, 3, CNT_NONE, NEXT_BR, COND_Z, 0x30),   // 5: Z=0 seen
                                        encode(OP_NOP, 0, 0, CNT_NONE, NEXT_BR, COND_NZ, 0x30),  // 6: Z=1 seen
                                        encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT, COND_N),       // 7: N=0 seen
                                        encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT, COND_NN),      // 8
                                    });
  flags.write_program(0x30, encode(OP_NOP, 0, 0, CNT_NONE, NEXT_TRAP, COND_ALWAYS));
  flags.write_reg(0, nines);
  flags.write_reg(1, 1);
  flags.write_reg(2, 0x5);
  flags.write_reg(3, 0x7);
  flags.start(0);
  flags.run(kRunLimit);
  check.eq("flags: cause", CAUSE_DONE, flags.state().cause);
  check.eq("flags: pc", 9, flags.state().pc);
  check.eq("flags: sum", 0, flags.read_reg(0));
  check.eq("flags: difference", 0x2, flags.read_reg(2));
  check.eq("flags: equal operands", 0, flags.read_reg(3));
  check.eq("flags: sign of equal operands", 0, flags.state().sign);
  // Counter conditions see the instruction's own counter operation, except that DC_INC_NN
  // counts for its own DCZ/DCNZ as unchanged.
  SeqModel counters = directed(digits, {
                                           encode(OP_NOP, 0, 0, CNT_DC_IMM, NEXT_CONT, COND_ALWAYS, 9),   // 0
                                           encode(OP_SUB, 3, 2, CNT_DC_INC_NN, NEXT_BR, COND_DCZ, 0x30),  // 1
                                           encode(OP_NOP, 0, 0, CNT_NONE, NEXT_BR, COND_DCZ, 4),          // 2
                                           encode(OP_NOP, 0, 0, CNT_NONE, NEXT_TRAP, COND_ALWAYS),        // 3
                                           encode(OP_NOP, 0, 0, CNT_LC_IMM, NEXT_CONT, COND_ALWAYS, 1),   // 4
                                           encode(OP_NOP, 0, 0, CNT_LC_DEC, NEXT_BR, COND_LCZ, 7),        // 5
                                           encode(OP_NOP, 0, 0, CNT_NONE, NEXT_TRAP, COND_ALWAYS),        // 6
                                           encode(OP_NOP, 0, 0, CNT_DC_DEC, NEXT_BR, COND_DCNZ, 9),       // 7
                                           encode(OP_NOP, 0, 0, CNT_NONE, NEXT_TRAP, COND_ALWAYS),        // 8
                                           encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT, COND_ALWAYS),        // 9
                                       });
  counters.write_program(0x30, encode(OP_NOP, 0, 0, CNT_NONE, NEXT_TRAP, COND_ALWAYS));
  counters.write_reg(2, 0x3);
  counters.write_reg(3, 0x8);
  counters.start(0);
  counters.run(kRunLimit);
  check.eq("counters: cause", CAUSE_DONE, counters.state().cause);
  check.eq("counters: pc", 10, counters.state().pc);
  check.eq("counters: dc (9 + 1, then 0 - 1)", 9, counters.state().dc);
  check.eq("counters: lc", 0, counters.state().lc);
  // DC_INC_NN with N = 1 leaves DC; DC wraps 0 -> 9; LC stays at 0.
  SeqModel wraps = directed(digits, {encode(OP_SUB, 2, 3, CNT_DC_INC_NN),
                                     encode(OP_NOP, 0, 0, CNT_DC_DEC, NEXT_BR, COND_DCZ, 0x30),
                                     encode(OP_NOP, 0, 0, CNT_LC_DEC, NEXT_BR, COND_LCNZ, 0x30),
                                     encode(OP_NOP, 0, 0, CNT_DC_INC, NEXT_HALT, COND_DCZ)});
  wraps.write_program(0x30, encode(OP_NOP, 0, 0, CNT_NONE, NEXT_TRAP, COND_ALWAYS));
  wraps.write_reg(2, 0x3);
  wraps.write_reg(3, 0x8);
  wraps.start(0);
  wraps.run(kRunLimit);
  check.eq("wraps: cause", CAUSE_DONE, wraps.state().cause);
  check.eq("wraps: dc", 0, wraps.state().dc);
  check.eq("wraps: lc", 0, wraps.state().lc);
  check.expect(wraps.state().n, "wraps: N");
  // Keys: KEY condition, KEY takes, overrun, a KEY with no key writes the code again.
  SeqModel keys = directed(digits, {encode(OP_KEY, 0, 0, CNT_NONE, NEXT_BR, COND_KEY, 2),
                                    encode(OP_NOP, 0, 0, CNT_NONE, NEXT_TRAP, COND_ALWAYS),
                                    encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT, COND_NKEY),
                                    encode(OP_NOP, 0, 0, CNT_NONE, NEXT_TRAP, COND_ALWAYS)});
  // START drops a key accepted before it, keeping its code; a key accepted at START's edge
  // or later is the program's.
  keys.key_arrive(9);
  keys.start(0);
  check.expect(!keys.state().key_avail, "key: START dropped the unread key");
  check.eq("key: code kept by START", 9, keys.state().key_code);
  keys.key_arrive(5);
  keys.run(kRunLimit);
  check.eq("key: cause", CAUSE_DONE, keys.state().cause);
  check.eq("key: r0", 0x05, keys.read_reg(0));
  check.expect(!keys.state().key_avail, "key: still available");
  keys.key_arrive(12);
  keys.key_arrive(15);
  check.expect(keys.state().key_overrun, "key: overrun");
  keys.start(0);
  check.expect(keys.state().key_overrun, "key: overrun kept by START");
  keys.key_arrive(15);
  keys.run(kRunLimit);
  check.eq("key: r0 second", 0x15, keys.read_reg(0));
  keys.write_reg(0, 0);
  keys.write_program(0, encode(OP_KEY, 0, 0, CNT_NONE, NEXT_HALT, COND_ALWAYS));
  keys.start(0);
  keys.run(kRunLimit);
  check.eq("key: no key, code again", 0x15, keys.read_reg(0));
  check.expect(keys.state().key_overrun, "key: overrun sticky");
  keys.clear_causes(CLEAR_KEY_OVERRUN);
  check.expect(!keys.state().key_overrun, "key: overrun cleared");
  report(check.ok, "conditions", digits, check.first);
}

void test_data_ops(int digits) {
  Check check;
  // Double shifts: SLD then SRD give the operands back, X digit in between.
  SeqModel shifts = directed(digits, {encode(OP_SLD, 0, 1), encode(OP_SRD, 0, 1),
                                      encode(OP_SUB, 2, 3, CNT_NONE, NEXT_CONT),
                                      encode(OP_DSPS, 0, 2, CNT_NONE, NEXT_CONT, COND_ALWAYS, 0),
                                      encode(OP_DSPD, 0, 4, CNT_NONE, NEXT_HALT, COND_ALWAYS, 0x01)});
  const uint64_t high = 0x1ull << (4 * (digits - 1));
  shifts.write_reg(0, high | 0x23);
  shifts.write_reg(1, (high << 2) | 0x56);
  shifts.write_reg(2, 0x100);
  shifts.write_reg(3, 0x200);
  shifts.write_reg(4, 0x987);
  shifts.start(0);
  shifts.execute();
  check.eq("SLD: X", 1, shifts.state().x);
  check.eq("SLD: rd", 0x234, shifts.read_reg(0) & 0xFFF);
  check.eq("SLD: rs low", 0x560, shifts.read_reg(1) & 0xFFF);
  shifts.execute();
  check.eq("SRD: rd", high | 0x23, shifts.read_reg(0));
  check.eq("SRD: rs", (high << 2) | 0x56, shifts.read_reg(1));
  check.eq("SRD: X", 0, shifts.state().x);
  shifts.run(kRunLimit);
  check.eq("SUB negative multiple of ten", 0x100, shifts.read_reg(2));
  check.eq("DSPD: digit 0 blanked", 0x098F, shifts.state().display);
  SeqModel sign = directed(digits, {encode(OP_SUB, 2, 3), encode(OP_DSPS, 0, 2, CNT_NONE, NEXT_HALT, COND_ALWAYS)});
  sign.write_reg(2, 0x100);
  sign.write_reg(3, 0x200);
  sign.start(0);
  sign.run(kRunLimit);
  check.eq("DSPS shows the sign", 0xE100, sign.state().display);
  sign.reset();
  check.eq("reset blanks the display", 0xFFFF, sign.state().display);
  report(check.ok, "data_ops", digits, check.first);
}

// Random programs on the model alone: every one ends, and together they execute every
// operation, counter operation, next-address operation and condition and reach every cause.
void test_random_sweep(int digits) {
  Check check;
  ProgramGenerator gen(digits, SEED_PROGRAM_QUARTZ);
  SeqModel model(digits);
  std::array<unsigned, 32> ops{};
  std::array<unsigned, 16> cnts{};
  std::array<unsigned, 8> nexts{};
  std::array<unsigned, 16> conds{};
  std::array<unsigned, 6> causes{};
  std::array<unsigned, static_cast<unsigned>(FaultKind::Count)> planted{};
  uint64_t total = 0;
  unsigned longest = 0;
  for (unsigned index = 0; index < kSweepPrograms; ++index) {
    const RandomProgram program = gen.next();
    ++planted[static_cast<unsigned>(program.fault)];
    std::array<uint32_t, 256> image{};
    for (unsigned i = 0; i < program.words.size(); ++i) {
      image[(program.entry + i) & 0xFF] = program.words[i];
      model.write_program(program.entry + i, program.words[i]);
    }
    for (unsigned r = 0; r < 8; ++r) model.write_reg(r, program.regs[r]);
    model.start(program.entry);
    unsigned executed = 0;
    while (model.state().running && executed < kRunLimit) {
      const Fields f = decode(image[model.state().pc]);
      const uint64_t before = model.instructions_completed();
      model.execute();
      if (model.instructions_completed() != before) {
        ++ops[f.op];
        ++cnts[f.cnt];
        ++nexts[f.next];
        if (f.next != NEXT_CONT) ++conds[f.cond];
      }
      ++executed;
    }
    check.expect(!model.state().running, "program " + std::to_string(index) + " did not end");
    for (unsigned bit = 0; bit < 5; ++bit) {
      if (model.state().cause & (1u << bit)) ++causes[bit];
    }
    total += executed;
    if (executed > longest) longest = executed;
  }
  for (unsigned op = 0; op < OP_COUNT; ++op) check.expect(ops[op] > 0, "op " + std::to_string(op) + " never executed");
  for (unsigned cnt = 0; cnt < CNT_COUNT; ++cnt)
    check.expect(cnts[cnt] > 0, "cnt " + std::to_string(cnt) + " never executed");
  for (unsigned next = 0; next < NEXT_COUNT; ++next)
    check.expect(nexts[next] > 0, "next " + std::to_string(next) + " never executed");
  for (unsigned cond = 0; cond < COND_COUNT; ++cond)
    check.expect(conds[cond] > 0, "cond " + std::to_string(cond) + " never executed");
  for (unsigned bit = 0; bit < 4; ++bit) check.expect(causes[bit] > 0, "cause bit " + std::to_string(bit) + " never");
  for (unsigned kind = 1; kind < planted.size(); ++kind)
    check.expect(planted[kind] > 0, std::string("fault never planted: ") + fault_kind_name(static_cast<FaultKind>(kind)));
  char detail[160];
  std::snprintf(detail, sizeof detail,
                "programs=%u instructions=%llu longest=%u done=%u invalid=%u div_zero=%u bad_opcode=%u", kSweepPrograms,
                static_cast<unsigned long long>(total), longest, causes[0], causes[1], causes[2], causes[3]);
  report(check.ok, "random_sweep", digits, check.ok ? detail : check.first);
}

}  // namespace

int main() {
  for (const int digits : kWidths) {
    test_multiply(digits);
    test_divide(digits);
    test_bad_opcode(digits);
    test_invalid(digits);
    test_trap_and_halt(digits);
    test_run_control(digits);
    test_three_way(digits);
    test_conditions(digits);
    test_data_ops(digits);
    test_random_sweep(digits);
  }
  std::printf("%s test-seq-model: %d failure(s)\n", g_failures == 0 ? "PASS" : "FAIL", g_failures);
  return g_failures == 0 ? 0 : 1;
}

#endif  // PCALC_SEQ_MODEL_SELFTEST
