// Run control through the top level: STEP, STOP and CONTINUE at instruction boundaries,
// reset in the middle of the multiply and divide loops, and runs from several random states.
#include <string>

#include "Vpundit_calc.h"
#include "top_support.h"

namespace pcalc_tb {

namespace {
constexpr uint64_t RUNCTL_OPERAND_SEED = 0x57E9;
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
  h.wait_halted(50);
  if (h.read_reg(7) == count) h.fail("CONTINUE did not resume the loop");
  h.expect_eq("second STOP: causes", CSR_STOPPED, h.csr() & (CSR_CAUSES | CSR_RUNNING));
  // STOP while halted does nothing; commands while running other than STOP do nothing.
  h.clear_causes(CSR_STOPPED);
  h.stop();
  h.expect_eq("STOP while halted sets nothing", 0, h.csr() & (CSR_CAUSES | CSR_RUNNING));
  h.report(failures, notes);
}

PCALC_TOP_TEST(reset_mid_program) {
  Harness h(digits, SEED_DUNE, "reset_mid_program");
  uint64_t rng = RUNCTL_OPERAND_SEED ^ 0xD1;
  for (const char* image : {"tests/ucode/mul.hex", "tests/ucode/div.hex"}) {
    const std::vector<uint32_t> program = load_hex(image);
    if (program.empty()) h.fail(std::string("cannot read ") + image);
    h.load_program(program);
    // Operands that take the longest path: every digit a nine, or a divisor of one.
    const bool is_mul = std::string(image).find("mul") != std::string::npos;
    h.write_reg(0, is_mul ? all_nines(digits) : 1);
    h.write_reg(1, all_nines(digits));
    h.write_reg(2, random_bcd(rng, digits));
    h.write_reg(3, random_bcd(rng, digits));
    h.start(0, true);
    h.clock(3 * digits);
    if ((h.csr() & CSR_RUNNING) == 0) h.fail(std::string(image) + ": finished before the reset");
    h.reset();
    h.expect_eq(std::string(image) + ": CSR after reset mid-program", 0, h.csr());
    h.expect_eq(std::string(image) + ": irq_o after reset", 0, h.dut().irq_o != 0);
    const std::vector<uint32_t> kept = h.read_program(static_cast<unsigned>(program.size()));
    for (size_t i = 0; i < program.size(); ++i)
      h.expect_eq(std::string(image) + ": program word " + std::to_string(i) + " after reset", program[i], kept[i]);
    // The program still runs correctly from there.
    const uint64_t a = to_bcd(7), q = to_bcd(96);
    h.write_reg(0, a);
    h.write_reg(1, q);
    h.start(0);
    if (!h.wait_halted(RUN_TIMEOUT)) h.fail(std::string(image) + ": no halt after reset");
    if (is_mul) h.expect_eq("multiply after reset", to_bcd(672), h.read_reg(1));
    else h.expect_eq("divide after reset", to_bcd(13), h.read_reg(1));
  }
  h.report(failures, notes);
}

PCALC_TOP_TEST(random_initial_states) {
  uint64_t rng = RUNCTL_OPERAND_SEED ^ 0x3C;
  for (uint64_t seed : {SEED_AMBER, SEED_BASALT, SEED_CEDAR, SEED_DUNE, SEED_EMBER}) {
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
