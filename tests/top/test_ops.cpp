// Every data operation, counter operation, branch condition (taken and not taken) and
// next-address operation through the top level, against the sequencer reference model.
#include <string>

#include "Vpundit_calc.h"
#include "top_support.h"

namespace pcalc_tb {

namespace {
constexpr uint64_t OPS_OPERAND_SEED = 0x0B5E55ED;
constexpr uint64_t COUNTER_OPERAND_SEED = OPS_OPERAND_SEED ^ 0x5A5A;
constexpr uint64_t EQUAL_OPERAND_SEED = 0x0E9A1;
constexpr int EQUAL_RANDOM_PAIRS = 4;
constexpr unsigned ENTRY_SETUP = 10;
constexpr unsigned DIGIT_IMM = 7;
constexpr int RANDOM_PAIRS = 3;
constexpr int PRESS_WAIT_CLOCKS = 8000;

// Loads the registers a program reads: R1 rd, R2 rs, R3 = 1, R4 random (X source), R0 = 0.
void load_operands(ModelPair& pair, uint64_t rd_value, uint64_t rs_value, uint64_t x_source) {
  pair.put_reg(0, 0);
  pair.put_reg(1, rd_value);
  pair.put_reg(2, rs_value);
  pair.put_reg(3, 1);
  pair.put_reg(4, x_source);
  pair.put_reg(5, 0);
  pair.put_reg(6, 0);
  pair.put_reg(7, 0);
}
}  // namespace

PCALC_TOP_TEST(every_data_operation) {
  Harness h(digits, SEED_BASALT, "every_data_operation");
  ModelPair pair(h);
  uint64_t rng = OPS_OPERAND_SEED;
  const uint64_t nines = all_nines(digits);
  std::vector<std::pair<uint64_t, uint64_t>> operands = {
      {0, 0}, {0, nines}, {nines, 1}, {1, nines}, {nines, nines}, {to_bcd(100), to_bcd(200)}};
  for (int i = 0; i < RANDOM_PAIRS; ++i) {
    const uint64_t a = random_bcd(rng, digits);
    operands.push_back({a, random_bcd(rng, digits)});
    if (i == 0) operands.push_back({a, a});
  }
  for (unsigned op = OP_NOP; op <= OP_DSPD; ++op) {
    for (size_t k = 0; k < operands.size(); ++k) {
      const std::string what = "op " + std::to_string(op) + " operands " + std::to_string(k);
      load_operands(pair, operands[k].first, operands[k].second, random_bcd(rng, digits));
      // Setup sets X from R4's top digit and DC to a known digit, then the operation halts;
      // CONTINUE then exposes X (top digit of R5) and DC (digit 0 of R6).
      pair.put_program({encode(op, 1, 2, CNT_NONE, NEXT_HALT, COND_ALWAYS, DIGIT_IMM),
                        encode(OP_SHRX, 5, 0), encode(OP_SHLD, 6, 0, CNT_NONE, NEXT_HALT)});
      pair.put_program({encode(OP_SHL0, 7, 4, CNT_DC_IMM, NEXT_CONT, COND_ALWAYS, 5),
                        encode(OP_NOP, 0, 0, CNT_NONE, NEXT_BR, COND_ALWAYS, 0)},
                       ENTRY_SETUP);
      pair.start(ENTRY_SETUP, what + " result");
      pair.cont(what + " X and DC");
    }
  }
  h.report(failures, notes);
}

// The requirements' corner cases, with typed-in results: 000 - 999, 999 + 001 and equal
// operands subtracted (positive zero, several pairs), at every width (all nines standing for
// 999).
PCALC_TOP_TEST(arithmetic_corner_cases) {
  Harness h(digits, SEED_EMBER, "arithmetic_corner_cases");
  const uint64_t nines = all_nines(digits);
  struct Corner {
    const char* name;
    unsigned op;
    uint64_t rd_value, rs_value, result;
    uint32_t flags;
  };
  const Corner corners[] = {
      {"000 - 999", OP_SUB, 0, nines, nines, CSR_FLAG_N},
      {"999 + 001", OP_ADD, nines, 1, 0, CSR_FLAG_C | CSR_FLAG_Z},
      {"equal operands", OP_SUB, to_bcd(123), to_bcd(123), 0, CSR_FLAG_Z},
      {"100 - 200", OP_SUB, to_bcd(100), to_bcd(200), to_bcd(100), CSR_FLAG_N},
      {"CMP 000 - 999", OP_CMP, 0, nines, 0, CSR_FLAG_N},
  };
  for (const auto& corner : corners) {
    h.write_reg(1, corner.rd_value);
    h.write_reg(2, corner.rs_value);
    h.load_program({encode(corner.op, 1, 2, CNT_NONE, NEXT_HALT)});
    h.start(0);
    if (!h.wait_halted(100)) h.fail(std::string(corner.name) + ": no halt");
    h.expect_eq(std::string(corner.name) + ": R1", corner.op == OP_CMP ? corner.rd_value : corner.result,
                h.read_reg(1));
    h.expect_eq(std::string(corner.name) + ": flags and causes", corner.flags | CSR_DONE | 1,
                h.csr() & (CSR_FLAG_C | CSR_FLAG_Z | CSR_FLAG_N | CSR_CAUSES | CSR_RUNNING | CSR_PC_MASK));
  }
  // Equal operands subtracted and compared give positive zero: R1 = 0 (SUB) or kept (CMP),
  // Z = 1, N = 0, C = 0. Zero, all nines and random values of this width.
  uint64_t rng = EQUAL_OPERAND_SEED;
  std::vector<uint64_t> equal_values = {0, nines, to_bcd(1)};
  for (int i = 0; i < EQUAL_RANDOM_PAIRS; ++i) equal_values.push_back(random_bcd(rng, digits));
  for (uint64_t value : equal_values) {
    for (unsigned op : {unsigned{OP_SUB}, unsigned{OP_CMP}}) {
      const std::string what = std::string(op == OP_SUB ? "SUB " : "CMP ") + hex64(value) + " - itself";
      h.write_reg(1, value);
      h.write_reg(2, value);
      h.load_program({encode(op, 1, 2, CNT_NONE, NEXT_HALT)});
      h.start(0);
      if (!h.wait_halted(100)) h.fail(what + ": no halt");
      h.expect_eq(what + ": R1", op == OP_SUB ? 0 : value, h.read_reg(1));
      h.expect_eq(what + ": R2 kept", value, h.read_reg(2));
      h.expect_eq(what + ": flags Z only (positive zero) and causes", CSR_FLAG_Z | CSR_DONE | 1,
                  h.csr() & (CSR_FLAG_C | CSR_FLAG_Z | CSR_FLAG_N | CSR_CAUSES | CSR_RUNNING | CSR_PC_MASK));
    }
  }
  h.note("equal_pairs=" + std::to_string(equal_values.size() + 1));
  h.report(failures, notes);
}

PCALC_TOP_TEST(every_counter_operation) {
  Harness h(digits, SEED_CEDAR, "every_counter_operation");
  ModelPair pair(h);
  uint64_t rng = COUNTER_OPERAND_SEED;
  for (unsigned cnt = CNT_NONE; cnt <= CNT_LCDEC_DCRS1; ++cnt) {
    for (unsigned lc_start : {0u, 1u, 6u}) {
      const std::string what = "cnt " + std::to_string(cnt) + " LC from " + std::to_string(lc_start);
      load_operands(pair, random_bcd(rng, digits), random_bcd(rng, digits), 0);
      const unsigned imm = 4 + lc_start;  // a BCD digit for DC_IMM, a count for LC_IMM
      // CMP gives DC_INC_NN an N of either value; the loop at 4 counts LC into R5.
      const unsigned data_op = cnt == CNT_DC_INC_NN ? OP_CMP : OP_NOP;
      pair.put_program({encode(OP_NOP, 0, 0, CNT_LC_IMM, NEXT_CONT, COND_ALWAYS, lc_start),
                        encode(OP_NOP, 0, 0, CNT_DC_IMM, NEXT_CONT, COND_ALWAYS, 3),
                        encode(data_op, 1, 2, cnt, NEXT_CONT, COND_ALWAYS, imm),
                        encode(OP_SHLD, 6, 0), encode(OP_ADD, 5, 3, CNT_LC_DEC, NEXT_BR, COND_LCNZ, 4),
                        encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT)});
      pair.start(0, what);
    }
  }
  h.report(failures, notes);
}

namespace {
struct CondCase {
  unsigned cond;
  uint32_t setup_true;   // makes the condition hold at the branch
  uint32_t setup_false;  // makes it fail
  unsigned branch_cnt;   // the branch's own counter operation (LC/DC tests)
};

// Runs setup, [gap NOPs], BR cond 6, with the not-taken path writing R6 = 1, taken R6 = 2.
// With `continue_from` set, the run is a CONTINUE from the halted PC there (word 7 branches
// back to 0), not a START: START drops an unread key, so the KEY conditions on a key pressed
// while halted are tested this way.
void run_branch(ModelPair& pair, const CondCase& test, bool want_taken, int gap,
                int continue_from = -1) {
  Harness& h = pair.h;
  const uint32_t setup = want_taken ? test.setup_true : test.setup_false;
  std::vector<uint32_t> program = {setup};
  for (int i = 0; i < gap; ++i) program.push_back(encode(OP_NOP, 0, 0));
  program.push_back(encode(OP_NOP, 0, 0, test.branch_cnt, NEXT_BR, test.cond, 6));
  while (program.size() < 4) program.push_back(encode(OP_NOP, 0, 0));
  program.push_back(encode(OP_LDI, 6, 0, CNT_NONE, NEXT_HALT, COND_ALWAYS, 1));
  program.push_back(encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT));
  program.push_back(encode(OP_LDI, 6, 0, CNT_NONE, NEXT_HALT, COND_ALWAYS, 2));
  program.push_back(encode(OP_NOP, 0, 0, CNT_NONE, NEXT_BR, COND_ALWAYS, 0));
  const std::string what = "cond " + std::to_string(test.cond) + (want_taken ? " taken" : " not taken") +
                           " gap " + std::to_string(gap);
  load_operands(pair, all_nines(h.digits()), 0, 2);
  pair.put_reg(4, 2);
  pair.put_program(program);
  if (continue_from < 0) {
    pair.start(0, what);
  } else {
    h.expect_eq(what + ": PC before CONTINUE", static_cast<uint64_t>(continue_from), h.csr() & CSR_PC_MASK);
    pair.cont(what);
  }
  h.expect_eq(what + ": R6 (typed: 2 taken, 1 not)", want_taken ? 2 : 1, h.read_reg(6));
  h.expect_eq(what + ": PC after HALT", want_taken ? 7 : 5, h.csr() & CSR_PC_MASK);
}
}  // namespace

PCALC_TOP_TEST(every_branch_condition) {
  Harness h(digits, SEED_DUNE, "every_branch_condition");
  ModelPair pair(h);
  const uint32_t carry = encode(OP_ADD, 1, 3);     // nines + 1: C = 1
  const uint32_t no_carry = encode(OP_ADD, 2, 3);  // 0 + 1: C = 0
  const uint32_t zero = encode(OP_TST, 0, 2);
  const uint32_t nonzero = encode(OP_TST, 0, 3);
  const uint32_t negative = encode(OP_CMP, 3, 4);  // 1 - 2
  const uint32_t positive = encode(OP_CMP, 4, 3);
  const uint32_t lc_one = encode(OP_NOP, 0, 0, CNT_LC_IMM, NEXT_CONT, COND_ALWAYS, 1);
  const uint32_t lc_two = encode(OP_NOP, 0, 0, CNT_LC_IMM, NEXT_CONT, COND_ALWAYS, 2);
  const uint32_t dc_one = encode(OP_NOP, 0, 0, CNT_DC_IMM, NEXT_CONT, COND_ALWAYS, 1);
  const uint32_t dc_two = encode(OP_NOP, 0, 0, CNT_DC_IMM, NEXT_CONT, COND_ALWAYS, 2);
  const std::vector<CondCase> cases = {
      {COND_ALWAYS, nonzero, nonzero, CNT_NONE}, {COND_C, carry, no_carry, CNT_NONE},
      {COND_NC, no_carry, carry, CNT_NONE},      {COND_Z, zero, nonzero, CNT_NONE},
      {COND_NZ, nonzero, zero, CNT_NONE},        {COND_N, negative, positive, CNT_NONE},
      {COND_NN, positive, negative, CNT_NONE},   {COND_LCZ, lc_one, lc_two, CNT_LC_DEC},
      {COND_LCNZ, lc_two, lc_one, CNT_LC_DEC},   {COND_DCZ, dc_one, dc_two, CNT_DC_DEC},
      {COND_DCNZ, dc_two, dc_one, CNT_DC_DEC}};
  for (const auto& test : cases) {
    for (int gap = 0; gap <= 1; ++gap) {
      run_branch(pair, test, true, gap);
      if (test.cond != COND_ALWAYS) run_branch(pair, test, false, gap);
    }
  }
  // No key has been pressed: KEY is false, NKEY true. Then press position 0 (code 1) at the
  // halted sequencer, PC 7 after the NKEY run; from there CONTINUE runs each program again
  // (word 7 branches to 0), as a START would drop the key.
  run_branch(pair, {COND_KEY, nonzero, nonzero, CNT_NONE}, false, 0);
  run_branch(pair, {COND_NKEY, nonzero, nonzero, CNT_NONE}, true, 0);
  // Key position 0 is row 0, column 0: pull column 0 low while row 0 is driven.
  h.add_cycle_hook([](Harness& harness) {
    Vpundit_calc& top = harness.dut();
    top.kp_col_i = (top.kp_row_o & 1) == 0 ? 0xE : 0xF;
  });
  if (!h.wait_until([](Harness& harness) { return harness.dut().key_valid_o != 0; },
                    PRESS_WAIT_CLOCKS))
    h.fail("held key at position 0 never accepted");
  h.expect_eq("key_code_o of position 0", 1, h.dut().key_code_o);
  pair.m.key_arrive(1);
  h.expect_eq("CSR KEY_AVAIL and KEY_CODE", CSR_KEY_AVAIL | (1u << CSR_KEY_CODE_LSB),
              h.csr() & (CSR_KEY_AVAIL | (0xFu << CSR_KEY_CODE_LSB)));
  run_branch(pair, {COND_KEY, nonzero, nonzero, CNT_NONE}, true, 0, 7);
  run_branch(pair, {COND_NKEY, nonzero, nonzero, CNT_NONE}, false, 0, 7);
  // KEY takes the key as two decimal digits; the KEY condition right after sees none. Run by
  // CONTINUE from PC 5 (word 5 branches to 0), so the key is still there to take.
  pair.put_program({encode(OP_KEY, 5, 0), encode(OP_NOP, 0, 0, CNT_NONE, NEXT_BR, COND_KEY, 3),
                    encode(OP_LDI, 6, 0, CNT_NONE, NEXT_HALT, COND_ALWAYS, 1),
                    encode(OP_LDI, 6, 0, CNT_NONE, NEXT_HALT, COND_ALWAYS, 2), encode(OP_NOP, 0, 0),
                    encode(OP_NOP, 0, 0, CNT_NONE, NEXT_BR, COND_ALWAYS, 0)});
  h.expect_eq("KEY operation: PC before CONTINUE", 5, h.csr() & CSR_PC_MASK);
  h.expect_eq("KEY operation: KEY_AVAIL before CONTINUE", CSR_KEY_AVAIL, h.csr() & CSR_KEY_AVAIL);
  pair.cont("KEY operation");
  h.expect_eq("KEY operation: R5 = key code 1", 1, h.read_reg(5));
  h.expect_eq("KEY operation: KEY condition after it not taken", 1, h.read_reg(6));
  h.expect_eq("KEY operation: KEY_AVAIL cleared", 0, h.csr() & CSR_KEY_AVAIL);
  h.report(failures, notes);
}

}  // namespace pcalc_tb
