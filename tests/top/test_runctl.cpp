// Run control through the top level: STEP, STOP and CONTINUE at instruction boundaries,
// reset in the middle of the multiply and divide loops, and runs from several random states.
#include <string>

#include "Vpundit_calc.h"
#include "top_support.h"

namespace pcalc_tb {

namespace {
constexpr uint64_t RUNCTL_OPERAND_SEED = 0x57E9;
constexpr uint64_t RESET_OPERAND_SEED = RUNCTL_OPERAND_SEED ^ 0xD1;
constexpr uint64_t INITIAL_STATE_OPERAND_SEED = RUNCTL_OPERAND_SEED ^ 0x3C;
// Reset pulse lengths, in clocks, applied mid-program.
constexpr int RESET_PULSES[] = {1, 5};
// The loop words of each standalone image (ucode/*.pcs, doc/ucode.rst): mul_add..mul_shift
// and div_shl..div_sub, after the two words of the calling main. PC read while running is
// one of them.
constexpr unsigned MUL_LOOP_FIRST = 3, MUL_LOOP_LAST = 4;
constexpr unsigned DIV_LOOP_FIRST = 5, DIV_LOOP_LAST = 6;
// Rerun operands and their typed-in results: 7 * 96 = 672, 96 / 7 = 13 remainder 5.
constexpr uint64_t RERUN_A = 7, RERUN_Q = 96, RERUN_PRODUCT = 672, RERUN_QUOTIENT = 13,
                   RERUN_REMAINDER = 5;
constexpr unsigned REG_A = 0, REG_Q = 1, REG_P = 2, REG_R = 3;
}  // namespace

PCALC_TOP_TEST(step_stop_continue) {
  Harness h(digits, SEED_CEDAR, "step_stop_continue");
  ModelPair pair(h);
  uint64_t rng = RUNCTL_OPERAND_SEED;
  for (unsigned idx = 0; idx < 8; ++idx) pair.put_reg(idx, random_bcd(rng, digits));
  pair.put_reg(3, 1);
  pair.put_program({encode(OP_ADD, 1, 2), encode(OP_SUB, 1, 3, CNT_LC_IMM, NEXT_CONT, COND_ALWAYS, 2),
                    encode(OP_ADD, 4, 1, CNT_LC_DEC, NEXT_BR, COND_LCNZ, 2),
                    encode(OP_NOP, 0, 0, CNT_NONE, NEXT_CALL, COND_ALWAYS, 6),
                    encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT), encode(OP_NOP, 0, 0),
                    encode(OP_MOV, 5, 4, CNT_NONE, NEXT_RET)});
  // PC starts at 0 after reset: STEP through the whole program, branches taken included.
  for (int i = 0; i < 7; ++i) {
    pair.step("STEP " + std::to_string(i));
    if (i < 6 && (h.csr() & CSR_CAUSES) != 0) h.fail("STEP " + std::to_string(i) + " set a cause");
  }
  h.expect_eq("STEP ran to the HALT", CSR_DONE | 5, h.csr() & (CSR_CAUSES | CSR_PC_MASK | CSR_RUNNING));
  // STOP in a spin loop, then CONTINUE and STOP again.
  pair.put_program({encode(OP_ADD, 7, 3), encode(OP_NOP, 0, 0, CNT_NONE, NEXT_BR, COND_ALWAYS, 0)});
  h.start(0);
  h.clock(25);
  h.stop();
  if (!h.wait_halted(50)) h.fail("STOP did not halt");
  const uint32_t stopped = h.csr();
  h.expect_eq("STOP: causes", CSR_STOPPED, stopped & (CSR_CAUSES | CSR_RUNNING));
  if ((stopped & CSR_PC_MASK) > 1) h.fail("STOP left PC outside the loop: " + hex64(stopped));
  const uint64_t count = h.read_reg(7);
  h.clear_causes(CSR_STOPPED);
  h.cont();
  h.clock(20);
  h.stop();
  if (!h.wait_halted(50)) h.fail("second STOP did not halt");
  if (h.read_reg(7) == count) h.fail("CONTINUE did not resume the loop");
  h.expect_eq("second STOP: causes", CSR_STOPPED, h.csr() & (CSR_CAUSES | CSR_RUNNING));
  // STOP while halted sets no cause and does not start the sequencer (the other command
  // rules are csr_command_rules).
  h.clear_causes(CSR_STOPPED);
  h.stop();
  h.expect_eq("STOP while halted sets nothing", 0, h.csr() & (CSR_CAUSES | CSR_RUNNING));
  h.report(failures, notes);
}

PCALC_TOP_TEST(reset_mid_program) {
  Harness h(digits, SEED_DUNE, "reset_mid_program");
  ModelPair pair(h);
  uint64_t rng = RESET_OPERAND_SEED;
  for (const char* image : {"ucode/mul.hex", "ucode/div.hex"}) {
    const std::vector<uint32_t> program = load_hex(image);
    if (program.empty()) h.fail(std::string("cannot read ") + image);
    const bool is_mul = std::string(image).find("mul") != std::string::npos;
    const unsigned loop_first = is_mul ? MUL_LOOP_FIRST : DIV_LOOP_FIRST;
    const unsigned loop_last = is_mul ? MUL_LOOP_LAST : DIV_LOOP_LAST;
    for (int pulse : RESET_PULSES) {
      const std::string what = std::string(image) + " reset of " + std::to_string(pulse) + " clock(s)";
      pair.put_program(program);
      // Operands that take the longest path: every digit a nine, or a divisor of one.
      h.write_reg(REG_A, is_mul ? all_nines(digits) : 1);
      h.write_reg(REG_Q, all_nines(digits));
      h.write_reg(REG_P, random_bcd(rng, digits));
      h.write_reg(REG_R, random_bcd(rng, digits));
      h.start(0, true);
      h.clock(3 * digits);
      const uint32_t running = h.csr();
      if ((running & CSR_RUNNING) == 0) h.fail(what + ": finished before the reset");
      const unsigned pc = running & CSR_PC_MASK;
      if (pc < loop_first || pc > loop_last)
        h.fail(what + ": PC " + std::to_string(pc) + " outside the loop before the reset");
      h.reset(pulse);
      pair.m.reset();
      h.expect_eq(what + ": CSR after reset mid-program", 0, h.csr());
      h.expect_eq(what + ": irq_o after reset", 0, h.dut().irq_o != 0);
      const std::vector<uint32_t> kept = h.read_program(static_cast<unsigned>(program.size()));
      for (size_t i = 0; i < program.size(); ++i)
        h.expect_eq(what + ": program word " + std::to_string(i) + " after reset", program[i], kept[i]);
      // The program still runs correctly from there: every register against the model and
      // the results against typed-in integers.
      for (unsigned idx = 0; idx < 8; ++idx) pair.put_reg(idx, random_bcd(rng, digits));
      pair.put_reg(REG_A, to_bcd(RERUN_A));
      pair.put_reg(REG_Q, to_bcd(RERUN_Q));
      pair.start(0, what + ": rerun");
      h.expect_eq(what + ": A kept", to_bcd(RERUN_A), h.read_reg(REG_A));
      if (is_mul) {
        h.expect_eq(what + ": multiply after reset, Q (low product)", to_bcd(RERUN_PRODUCT), h.read_reg(REG_Q));
        h.expect_eq(what + ": multiply after reset, P (high product)", 0, h.read_reg(REG_P));
      } else {
        h.expect_eq(what + ": divide after reset, Q (quotient)", to_bcd(RERUN_QUOTIENT), h.read_reg(REG_Q));
        h.expect_eq(what + ": divide after reset, R (remainder)", to_bcd(RERUN_REMAINDER), h.read_reg(REG_R));
      }
      h.expect_eq(what + ": rerun ends with DONE", CSR_DONE, h.csr() & (CSR_CAUSES | CSR_RUNNING));
    }
  }
  h.report(failures, notes);
}

PCALC_TOP_TEST(random_initial_states) {
  uint64_t rng = INITIAL_STATE_OPERAND_SEED;
  for (uint64_t seed : {SEED_AMBER, SEED_BASALT, SEED_CEDAR, SEED_DUNE, SEED_EMBER, SEED_FJORD}) {
    Harness h(digits, seed, "random_initial_states seed " + hex64(seed));
    ModelPair pair(h);
    h.expect_eq("CSR after reset from random state", 0, h.csr());
    for (unsigned idx = 0; idx < 8; ++idx) pair.put_reg(idx, random_bcd(rng, digits));
    pair.put_program({encode(OP_CMP, 1, 2, CNT_LCD_DCRS0, NEXT_CONT, COND_ALWAYS), encode(OP_SUBX, 1, 2),
                      encode(OP_ADDX, 3, 4, CNT_DC_INC_NN), encode(OP_SHLD, 5, 3, CNT_LC_DEC, NEXT_BR, COND_LCNZ, 1),
                      encode(OP_SRD, 6, 5, CNT_NONE, NEXT_HALT)});
    pair.start(0, "random state run");
    h.report(failures, notes);
  }
}

}  // namespace pcalc_tb
