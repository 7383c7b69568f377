// Issue-rate targets through the top level: dependent one-clock operations and taken
// branches retire one per clock (irq_o rises N + 2 clocks after the START write's ACK), and
// the multiply and divide micro-programs meet their cycle limits on random operands.
#include <string>

#include "Vpundit_calc.h"
#include "top_support.h"

namespace pcalc_tb {

namespace {
constexpr uint64_t TIMING_OPERAND_SEED = 0x71A1A1;
constexpr uint64_t UCODE_OPERAND_SEED = 0x0C0DE5EED;
constexpr int UCODE_RANDOM_RUNS = 12;
constexpr int LOOP_COUNT = 10;
constexpr unsigned MUL_A = 0, MUL_Q = 1, MUL_P = 2, DIV_R = 3;
// The standalone images (doc/ucode.rst) run from entry 0, where main calls the subroutine and
// then halts; the divide's TRAP on a zero divisor is at this address of div.hex.
constexpr unsigned UCODE_ENTRY = 0;
constexpr unsigned DIV_TRAP_ADDRESS = 3;

// Runs from entry with IRQ enabled and returns clocks from the START ACK to irq_o rising.
uint64_t timed_run(Harness& h, unsigned entry) {
  h.start(entry, true);
  const uint64_t ack_cycle = h.last_response_cycle();
  if (!h.wait_until([](Harness& harness) { return harness.dut().irq_o != 0; }, RUN_TIMEOUT)) {
    h.fail("irq_o never rose");
    return 0;
  }
  return h.cycles() - ack_cycle;
}

// Compares the measured clocks against N + 2 for the N instructions the model executed.
void check_issue_rate(ModelPair& pair, unsigned entry, const std::string& what) {
  const uint64_t before = pair.m.instructions_completed();
  pair.m.start(entry);
  pair.m.run(RUN_TIMEOUT);
  const uint64_t executed = pair.m.instructions_completed() - before;
  const uint64_t clocks = timed_run(pair.h, entry);
  pair.h.expect_eq(what + ": clocks from START ACK to irq_o (N + 2, N = " +
                       std::to_string(executed) + ")",
                   executed + 2, clocks);
  pair.compare(what);
  pair.h.set_irq_en(false);
}
}  // namespace

PCALC_TOP_TEST(dependent_chain_one_per_clock) {
  Harness h(digits, SEED_EMBER, "dependent_chain_one_per_clock");
  ModelPair pair(h);
  uint64_t rng = TIMING_OPERAND_SEED;
  for (unsigned idx = 0; idx < 8; ++idx) pair.put_reg(idx, random_bcd(rng, digits));
  // Each instruction reads the result of the one before it (forwarded from X): its register,
  // or, after CMP, TST and CLR, which leave only flags that matter, its flags through a
  // conditional branch to the next address (taken or not, the same path).
  std::vector<uint32_t> chain = {
      encode(OP_ADD, 1, 2), encode(OP_SUB, 1, 3), encode(OP_NINE, 4, 1),
      encode(OP_TEN, 5, 4), encode(OP_SHL0, 6, 5), encode(OP_SHR0, 6, 6),
      encode(OP_ADD, 6, 1), encode(OP_SHLD, 1, 6), encode(OP_SHRX, 2, 1),
      encode(OP_SUB, 2, 6), encode(OP_SHLI, 3, 2, CNT_NONE, NEXT_CONT, COND_ALWAYS, 9),
      encode(OP_SHRI, 3, 3, CNT_NONE, NEXT_CONT, COND_ALWAYS, 4),
      encode(OP_ADDX, 3, 2), encode(OP_SUBX, 3, 1), encode(OP_SLD, 3, 2),
      encode(OP_SRD, 2, 3), encode(OP_TEN, 7, 2), encode(OP_SHLX, 7, 7),
      encode(OP_SUB, 7, 1), encode(OP_CMP, 7, 1)};
  auto next_address = [&chain]() { return static_cast<unsigned>(chain.size() + 1); };
  chain.push_back(encode(OP_SHRD, 6, 7, CNT_NONE, NEXT_BR, COND_N, next_address()));
  chain.push_back(encode(OP_MOV, 5, 6));
  chain.push_back(encode(OP_TST, 0, 5));
  chain.push_back(encode(OP_CLR, 4, 0, CNT_NONE, NEXT_BR, COND_Z, next_address()));
  // LDI's digit is IMM[3:0], shared with the branch target: the layout keeps it a BCD digit.
  const unsigned ldi_target = next_address();
  if ((ldi_target & 0xF) > 9) h.fail("chain layout: LDI digit " + std::to_string(ldi_target & 0xF));
  chain.push_back(encode(OP_LDI, 4, 0, CNT_NONE, NEXT_BR, COND_Z, ldi_target));
  chain.push_back(encode(OP_ADD, 4, 7));
  chain.push_back(encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT));
  pair.put_program(chain);
  check_issue_rate(pair, 0, "dependent chain");
  h.expect_eq("chain ran every instruction (model count)", chain.size(), pair.m.instructions_completed());
  h.note("chain_clocks=N+2 N=" + std::to_string(chain.size()));
  h.report(failures, notes);
}

PCALC_TOP_TEST(taken_branches_no_bubble) {
  Harness h(digits, SEED_AMBER, "taken_branches_no_bubble");
  ModelPair pair(h);
  for (unsigned idx = 0; idx < 8; ++idx) pair.put_reg(idx, 0);
  pair.put_reg(1, to_bcd(LOOP_COUNT));
  pair.put_reg(3, 1);
  // A counter loop, a flag loop whose branch sees the SUB just before it, a three-way repeat,
  // then a CALL and RET.
  pair.put_program({encode(OP_NOP, 0, 0, CNT_LC_IMM, NEXT_CONT, COND_ALWAYS, LOOP_COUNT),
                    encode(OP_ADD, 5, 3, CNT_LC_DEC, NEXT_BR, COND_LCNZ, 1),
                    encode(OP_SUB, 1, 3), encode(OP_NOP, 0, 0, CNT_NONE, NEXT_BR, COND_NZ, 2),
                    encode(OP_NOP, 0, 0, CNT_LC_IMM, NEXT_CONT, COND_ALWAYS, 4),
                    encode(OP_ADD, 6, 3, CNT_LC_DEC, NEXT_TW, COND_ALWAYS, 9),
                    encode(OP_NOP, 0, 0, CNT_NONE, NEXT_CALL, COND_ALWAYS, 10),
                    encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT), encode(OP_NOP, 0, 0),
                    encode(OP_NOP, 0, 0), encode(OP_ADD, 7, 3, CNT_NONE, NEXT_RET)});
  check_issue_rate(pair, 0, "taken branches");
  h.expect_eq("counter loop count in R5", to_bcd(LOOP_COUNT), h.read_reg(5));
  h.expect_eq("flag loop left R1 at zero", 0, h.read_reg(1));
  h.expect_eq("three-way repeat count in R6", 4, h.read_reg(6));
  h.expect_eq("subroutine ran once", 1, h.read_reg(7));
  h.report(failures, notes);
}

namespace {
using u128 = unsigned __int128;

u128 bcd_wide(uint64_t low, uint64_t high, int digits) {
  u128 scale = 1;
  for (int k = 0; k < digits; ++k) scale *= 10;
  return static_cast<u128>(from_bcd(high)) * scale + from_bcd(low);
}

std::string u128_text(u128 value) {
  std::string text;
  do {
    text.insert(text.begin(), static_cast<char>('0' + static_cast<int>(value % 10)));
    value /= 10;
  } while (value != 0);
  return text;
}
}  // namespace

PCALC_TOP_TEST(multiply_divide_programs) {
  Harness h(digits, SEED_CEDAR, "multiply_divide_programs");
  const std::vector<uint32_t> mul = load_hex("ucode/mul.hex");
  const std::vector<uint32_t> div = load_hex("ucode/div.hex");
  if (mul.empty() || div.empty()) h.fail("cannot read ucode/mul.hex or div.hex (run from the repository root)");
  uint64_t rng = UCODE_OPERAND_SEED;
  const uint64_t nines = all_nines(digits);
  uint64_t mul_worst = 0;
  uint64_t div_worst = 0;
  const uint64_t mul_limit = 10 * digits + 8;
  const uint64_t div_limit = 12 * digits + 8;
  std::vector<std::pair<uint64_t, uint64_t>> cases = {{nines, nines}, {1, nines}, {nines, 1}, {0, nines}};
  for (int i = 0; i < UCODE_RANDOM_RUNS; ++i) cases.push_back({random_bcd(rng, digits), random_bcd(rng, digits)});
  for (size_t k = 0; k < cases.size(); ++k) {
    const uint64_t a = cases[k].first;
    const uint64_t q = cases[k].second;
    const std::string tag = " A=" + hex64(a) + " Q=" + hex64(q);
    // Multiply {P,Q} <- A * Q.
    h.load_program(mul);
    h.write_reg(MUL_A, a);
    h.write_reg(MUL_Q, q);
    uint64_t clocks = timed_run(h, UCODE_ENTRY);
    h.set_irq_en(false);
    mul_worst = std::max(mul_worst, clocks);
    if (clocks > mul_limit) h.fail("multiply" + tag + " took " + std::to_string(clocks) + " clocks, limit " + std::to_string(mul_limit));
    const u128 product = static_cast<u128>(from_bcd(a)) * from_bcd(q);
    const u128 got = bcd_wide(h.read_reg(MUL_Q), h.read_reg(MUL_P), digits);
    if (got != product) h.fail("multiply" + tag + ": expected " + u128_text(product) + ", got " + u128_text(got));
    h.expect_eq("multiply" + tag + " CSR", CSR_DONE, h.csr() & (CSR_CAUSES | CSR_RUNNING));
    // Divide Q <- Q / A, R <- Q mod A (A = 0 is the DIV_ZERO case).
    h.load_program(div);
    h.write_reg(MUL_A, a);
    h.write_reg(MUL_Q, q);
    h.write_reg(DIV_R, nines);
    clocks = timed_run(h, UCODE_ENTRY);
    h.set_irq_en(false);
    if (a == 0) {
      h.expect_eq("divide by zero" + tag + " CSR PC and causes", CSR_DIV_ZERO | DIV_TRAP_ADDRESS, h.csr() & (CSR_CAUSES | CSR_RUNNING | CSR_PC_MASK));
      h.expect_eq("divide by zero: Q unchanged", q, h.read_reg(MUL_Q));
      h.expect_eq("divide by zero: R unchanged", nines, h.read_reg(DIV_R));
      continue;
    }
    div_worst = std::max(div_worst, clocks);
    if (clocks > div_limit) h.fail("divide" + tag + " took " + std::to_string(clocks) + " clocks, limit " + std::to_string(div_limit));
    h.expect_eq("divide" + tag + " quotient", to_bcd(from_bcd(q) / from_bcd(a)), h.read_reg(MUL_Q));
    h.expect_eq("divide" + tag + " remainder", to_bcd(from_bcd(q) % from_bcd(a)), h.read_reg(DIV_R));
    h.expect_eq("divide" + tag + " CSR", CSR_DONE, h.csr() & (CSR_CAUSES | CSR_RUNNING));
  }
  h.note("mul_worst=" + std::to_string(mul_worst) + "/" + std::to_string(mul_limit));
  h.note("div_worst=" + std::to_string(div_worst) + "/" + std::to_string(div_limit));
  h.report(failures, notes);
}

}  // namespace pcalc_tb
