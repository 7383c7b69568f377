// Every fault through the top level: non-BCD operands and immediates, undefined encodings,
// return-stack overflow and underflow, a taken TRAP. Each must leave registers and flags as
// they were, PC at the faulting instruction with its cause set, and resume after the fix.
#include <string>

#include "top_support.h"

namespace pcalc_tb {

namespace {
constexpr uint64_t FAULT_OPERAND_SEED = 0x0FA017;
constexpr unsigned NIBBLE_BAD = 0xA;

struct FaultCase {
  std::string name;
  uint32_t faulting;  // instruction at address 1
  uint32_t fixed;     // replacement written before CONTINUE (0 keeps it)
  unsigned bad_reg;   // register given a non-BCD nibble (8 = none)
  int bad_digit;      // digit position of that nibble (-1 = the top digit)
  uint32_t cause;
};

void run_fault(ModelPair& pair, const FaultCase& test, uint64_t& rng) {
  Harness& h = pair.h;
  const int digits = h.digits();
  for (unsigned idx = 0; idx < 8; ++idx) pair.put_reg(idx, random_bcd(rng, digits));
  pair.put_reg(3, 1);
  pair.put_reg(5, 0);
  if (test.bad_reg < 8) {
    const int digit = test.bad_digit < 0 ? digits - 1 : test.bad_digit;
    const uint64_t clean = pair.m.read_reg(test.bad_reg) & ~(uint64_t{0xF} << (4 * digit));
    pair.put_reg(test.bad_reg, clean | (uint64_t{NIBBLE_BAD} << (4 * digit)));
  }
  // The instruction before the fault completes (R5 = 1); nothing of the faulting one does.
  pair.put_program({encode(OP_ADD, 5, 3), test.faulting, encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT)});
  const Harness::Snapshot before = h.snapshot();
  pair.start(0, test.name);
  const Harness::Snapshot after = h.snapshot();
  for (unsigned idx = 0; idx < 8; ++idx)
    h.expect_eq(test.name + ": R" + std::to_string(idx) + " after the fault",
                idx == 5 ? 1 : before.regs[idx], after.regs[idx]);
  h.expect_eq(test.name + ": CSR PC and causes", 1 | test.cause,
              after.csr & (CSR_PC_MASK | CSR_CAUSES | CSR_RUNNING));
  // The flags are those of ADD 0 + 1 before it.
  h.expect_eq(test.name + ": flags", 0, after.csr & (CSR_FLAG_C | CSR_FLAG_Z | CSR_FLAG_N));
  if (test.bad_reg < 8) pair.put_reg(test.bad_reg, random_bcd(rng, digits));
  if (test.fixed != 0) pair.put_program({test.fixed}, 1);
  if (test.bad_reg < 8 || test.fixed != 0) {
    pair.cont(test.name + " after the fix");
    h.expect_eq(test.name + ": CONTINUE ran to the HALT", 3 | CSR_DONE | test.cause,
                h.csr() & (CSR_PC_MASK | CSR_CAUSES | CSR_RUNNING));
  } else {
    pair.cont(test.name + " again unfixed");
    h.expect_eq(test.name + ": faults again at the same PC", 1 | test.cause,
                h.csr() & (CSR_PC_MASK | CSR_CAUSES | CSR_RUNNING));
  }
}
}  // namespace

PCALC_TOP_TEST(every_fault) {
  Harness h(digits, SEED_DUNE, "every_fault");
  ModelPair pair(h);
  uint64_t rng = FAULT_OPERAND_SEED;
  const uint32_t good = encode(OP_MOV, 6, 2);
  const std::vector<FaultCase> cases = {
      {"non-BCD rd digit 0", encode(OP_ADD, 1, 2), 0, 1, 0, CSR_INVALID},
      {"non-BCD rd top digit", encode(OP_SUB, 1, 2), 0, 1, -1, CSR_INVALID},
      {"non-BCD rs digit 0", encode(OP_ADD, 1, 2), 0, 2, 0, CSR_INVALID},
      {"non-BCD rs top digit", encode(OP_NINE, 1, 2), 0, 2, -1, CSR_INVALID},
      {"non-BCD counter-op rs", encode(OP_NOP, 0, 2, CNT_DC_RS0), 0, 2, 1, CSR_INVALID},
      {"non-BCD rd of SLD", encode(OP_SLD, 1, 2), 0, 1, 2, CSR_INVALID},
      {"non-BCD LDI immediate", encode(OP_LDI, 1, 0, CNT_NONE, NEXT_CONT, COND_ALWAYS, 0xA), good, 8, 0, CSR_INVALID},
      {"non-BCD SHLI immediate", encode(OP_SHLI, 1, 2, CNT_NONE, NEXT_CONT, COND_ALWAYS, 0xF), good, 8, 0, CSR_INVALID},
      {"non-BCD DC_IMM immediate", encode(OP_NOP, 0, 0, CNT_DC_IMM, NEXT_CONT, COND_ALWAYS, 0xB), good, 8, 0, CSR_INVALID},
      {"undefined OP 25", encode(25, 1, 2), good, 8, 0, CSR_BAD_OPCODE},
      {"undefined OP 31", encode(31, 1, 2), good, 8, 0, CSR_BAD_OPCODE},
      {"undefined CNT 15", encode(OP_ADD, 1, 2, 15), good, 8, 0, CSR_BAD_OPCODE},
      {"undefined NEXT 7", encode(OP_ADD, 1, 2, CNT_NONE, 7), good, 8, 0, CSR_BAD_OPCODE},
      {"undefined COND 13", encode(OP_ADD, 1, 2, CNT_NONE, NEXT_BR, 13, 2), good, 8, 0, CSR_BAD_OPCODE},
      {"undefined COND 15", encode(OP_ADD, 1, 2, CNT_NONE, NEXT_CONT, 15), good, 8, 0, CSR_BAD_OPCODE},
      {"reserved bits 9:8", encode(OP_ADD, 1, 2) | (1u << FIELD_RSVD_LSB), good, 8, 0, CSR_BAD_OPCODE},
      {"SLD rd = rs", encode(OP_SLD, 2, 2), good, 8, 0, CSR_BAD_OPCODE},
      {"SRD rd = rs", encode(OP_SRD, 4, 4), good, 8, 0, CSR_BAD_OPCODE},
      {"RET with the stack empty", encode(OP_ADD, 1, 2, CNT_NONE, NEXT_RET), good, 8, 0, CSR_BAD_OPCODE},
      {"taken TRAP", encode(OP_ADD, 1, 2, CNT_NONE, NEXT_TRAP, COND_NZ), good, 8, 0, CSR_DIV_ZERO},
      {"undefined beats non-BCD", encode(25, 1, 2), good, 1, 0, CSR_BAD_OPCODE},
  };
  for (const auto& test : cases) run_fault(pair, test, rng);

  // CALL with four entries on the stack: the fifth CALL faults and pushes nothing.
  for (unsigned idx = 0; idx < 8; ++idx) pair.put_reg(idx, random_bcd(rng, digits));
  pair.put_program({encode(OP_NOP, 0, 0, CNT_NONE, NEXT_CALL, COND_ALWAYS, 1),
                    encode(OP_NOP, 0, 0, CNT_NONE, NEXT_CALL, COND_ALWAYS, 2),
                    encode(OP_NOP, 0, 0, CNT_NONE, NEXT_CALL, COND_ALWAYS, 3),
                    encode(OP_NOP, 0, 0, CNT_NONE, NEXT_CALL, COND_ALWAYS, 4),
                    encode(OP_MOV, 6, 1, CNT_NONE, NEXT_CALL, COND_ALWAYS, 5),
                    encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT)});
  const Harness::Snapshot before = h.snapshot();
  pair.start(0, "CALL overflow");
  h.expect_eq("CALL overflow: CSR", 4 | CSR_BAD_OPCODE, h.csr() & (CSR_PC_MASK | CSR_CAUSES | CSR_RUNNING));
  h.expect_eq("CALL overflow: MOV of the faulting CALL not done", before.regs[6], h.read_reg(6));
  // Four returns then empty the stack; a fifth RET underflows.
  pair.put_program({encode(OP_NOP, 0, 0, CNT_NONE, NEXT_RET)}, 4);
  pair.put_program({encode(OP_NOP, 0, 0, CNT_NONE, NEXT_RET)}, 5);
  pair.put_program({encode(OP_NOP, 0, 0, CNT_NONE, NEXT_RET)}, 3);
  pair.put_program({encode(OP_NOP, 0, 0, CNT_NONE, NEXT_RET)}, 2);
  pair.put_program({encode(OP_NOP, 0, 0, CNT_NONE, NEXT_RET)}, 1);
  pair.cont("CALL overflow: CONTINUE into RETs");
  h.report(failures, notes);
}

}  // namespace pcalc_tb
