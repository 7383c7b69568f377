// Every fault through the top level: non-BCD operands and immediates, undefined encodings,
// return-stack overflow and underflow, a taken TRAP. Each must commit nothing (registers,
// flags, X, DC, LC, return stack), leave PC at the faulting instruction with its cause set,
// and resume after the fix.
#include <string>

#include "top_support.h"

namespace pcalc_tb {

namespace {
constexpr uint64_t FAULT_OPERAND_SEED = 0x0FA017;
constexpr unsigned NIBBLE_BAD = 0xA;

// Undefined encodings (doc/isa.rst, Format).
constexpr unsigned OP_UNDEFINED_FIRST = 25, OP_UNDEFINED_LAST = 31;
constexpr unsigned CNT_UNDEFINED = 15;
constexpr unsigned NEXT_UNDEFINED = 7;
constexpr unsigned COND_UNDEFINED_FIRST = 13, COND_UNDEFINED_LAST = 15;
constexpr uint32_t RSVD_NONZERO = 1u << FIELD_RSVD_LSB;

// Program layout: 0 sets LC and CALLs 3 (pushing 1), 3 sets X and DC, 4 sets the flags, the
// faulting instruction sits at FAULT_PC. After the fault FAULT_PC becomes a CALL of the
// probe, which exposes X, DC and LC and returns to the fixed instruction; the RET after that
// must find the entry pushed before the fault and return to 1, which jumps to EMPTY_CHECK,
// where a RET must find the stack empty. EMPTY_CHECK counts its passes in R4: a stale
// entry left live would bring the run back to it.
constexpr unsigned FAULT_PC = 5;
constexpr unsigned RETURN_ADDR = 1;
constexpr unsigned SETUP_XDC = 3;
constexpr unsigned PROBE_ENTRY = 16;
constexpr unsigned EMPTY_CHECK = 24;
constexpr unsigned LC_VALUE = 3;
constexpr unsigned DC_VALUE = 5;
constexpr unsigned X_VALUE = 6;
constexpr uint64_t PROBE_SENTINEL = 0x424;

// Registers: R0 = 0 (probe source), R1 and R2 operands, R3 = 1, R4 the X source, R5 all
// nines (ADD R5, R3 gives C = 1, Z = 1), R6 all nines (CMP R3, R6 gives N = 1), R7 scratch.
constexpr unsigned REG_ZERO = 0, REG_ONE = 3, REG_X_SOURCE = 4, REG_CARRY = 5, REG_NEG = 6,
                   REG_SCRATCH = 7;
constexpr unsigned REG_PASSES = REG_X_SOURCE;  // free once the probe has run

enum FlagSetter { SET_CARRY_ZERO, SET_NEGATIVE };

struct FaultCase {
  std::string name;
  uint32_t faulting;  // instruction at FAULT_PC
  uint32_t fixed;     // replacement run after the probe (0: the faulting word itself)
  unsigned bad_reg;   // register given a non-BCD nibble (8 = none)
  int bad_digit;      // digit position of that nibble (-1 = the top digit)
  uint32_t cause;
  FlagSetter setter;  // the flags the instruction before the fault leaves
  bool with_call;     // false: the stack must be empty at the fault
};

uint32_t flags_of(FlagSetter setter) {
  return setter == SET_CARRY_ZERO ? (CSR_FLAG_C | CSR_FLAG_Z) : CSR_FLAG_N;
}

std::vector<uint32_t> setup_program(const FaultCase& test, uint32_t slot) {
  const unsigned next = test.with_call ? NEXT_CALL : NEXT_BR;
  const uint32_t flag_setter = test.setter == SET_CARRY_ZERO ? encode(OP_ADD, REG_CARRY, REG_ONE)
                                                             : encode(OP_CMP, REG_ONE, REG_NEG);
  // LC_IMM and the CALL target share IMM, so LC_VALUE is also the address of the X/DC setup.
  static_assert(LC_VALUE == SETUP_XDC, "LC_IMM and the CALL share IMM");
  return {encode(OP_NOP, 0, 0, CNT_LC_IMM, next, COND_ALWAYS, SETUP_XDC),
          encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT),
          encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT),
          encode(OP_SHL0, REG_X_SOURCE, REG_X_SOURCE, CNT_DC_IMM, NEXT_CONT, COND_ALWAYS, DC_VALUE),
          flag_setter,
          slot};
}

void run_fault(ModelPair& pair, const FaultCase& test, uint64_t& rng) {
  Harness& h = pair.h;
  const int digits = h.digits();
  const uint64_t nines = all_nines(digits);
  uint64_t init[8];
  for (unsigned idx = 0; idx < 8; ++idx) init[idx] = random_bcd(rng, digits);
  init[REG_ZERO] = 0;
  init[REG_ONE] = 1;
  // X_VALUE in the top digit: SHL0 R4, R4 then leaves X = X_VALUE.
  init[REG_X_SOURCE] = (init[REG_X_SOURCE] & (nines >> 4)) | (uint64_t{X_VALUE} << (4 * (digits - 1)));
  init[REG_CARRY] = nines;
  init[REG_NEG] = nines;
  if (test.bad_reg < 8) {
    const int digit = test.bad_digit < 0 ? digits - 1 : test.bad_digit;
    const uint64_t clean = init[test.bad_reg] & ~(uint64_t{0xF} << (4 * digit));
    init[test.bad_reg] = clean | (uint64_t{NIBBLE_BAD} << (4 * digit));
  }
  // Reference run: the same program with a HALT in the faulting slot shows what the
  // instructions before the fault leave; the faulting run must leave exactly that.
  for (unsigned idx = 0; idx < 8; ++idx) pair.put_reg(idx, init[idx]);
  pair.put_program(setup_program(test, encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT)));
  pair.start(0, test.name + " reference run");
  const Harness::Snapshot reference = h.snapshot();
  const uint32_t flag_mask = CSR_FLAG_C | CSR_FLAG_Z | CSR_FLAG_N;
  h.expect_eq(test.name + ": flags before the fault (typed)", flags_of(test.setter),
              reference.csr & flag_mask);

  for (unsigned idx = 0; idx < 8; ++idx) pair.put_reg(idx, init[idx]);
  pair.put_program(setup_program(test, test.faulting));
  pair.start(0, test.name);
  const Harness::Snapshot after = h.snapshot();
  for (unsigned idx = 0; idx < 8; ++idx)
    h.expect_eq(test.name + ": R" + std::to_string(idx) + " after the fault", reference.regs[idx],
                after.regs[idx]);
  h.expect_eq(test.name + ": CSR PC and causes", FAULT_PC | test.cause,
              after.csr & (CSR_PC_MASK | CSR_CAUSES | CSR_RUNNING));
  h.expect_eq(test.name + ": flags after the fault = before", reference.csr & flag_mask,
              after.csr & flag_mask);

  // Probe, then the fixed instruction, then the RET that needs the entry pushed before the
  // fault. The probe's outputs start as a sentinel so a probe that did not run shows.
  if (test.bad_reg < 8) pair.put_reg(test.bad_reg, random_bcd(rng, digits));
  for (unsigned idx : {REG_CARRY, REG_NEG, REG_SCRATCH}) pair.put_reg(idx, PROBE_SENTINEL);
  const uint32_t ret = encode(OP_NOP, 0, 0, CNT_NONE, NEXT_RET);
  const uint32_t to_empty_check = encode(OP_NOP, 0, 0, CNT_NONE, NEXT_BR, COND_ALWAYS, EMPTY_CHECK);
  pair.put_program({encode(OP_NOP, 0, 0, CNT_NONE, NEXT_CALL, COND_ALWAYS, PROBE_ENTRY),
                    test.fixed != 0 ? test.fixed : test.faulting, test.with_call ? ret : to_empty_check},
                   FAULT_PC);
  pair.put_program({to_empty_check}, RETURN_ADDR);
  // The count and the RET are separate instructions: the RET's underflow commits nothing.
  pair.put_program({encode(OP_ADD, REG_PASSES, REG_ONE), ret}, EMPTY_CHECK);
  // X into the top digit of R5, DC into digit 0 of R6, LC counted into R7.
  pair.put_program({encode(OP_SHRX, REG_CARRY, REG_ZERO), encode(OP_SHLD, REG_NEG, REG_ZERO),
                    encode(OP_CLR, REG_SCRATCH, 0), encode(OP_CLR, REG_PASSES, 0),
                    encode(OP_ADD, REG_SCRATCH, REG_ONE, CNT_LC_DEC, NEXT_BR, COND_LCNZ, PROBE_ENTRY + 4),
                    encode(OP_NOP, 0, 0, CNT_NONE, NEXT_RET)},
                   PROBE_ENTRY);
  pair.cont(test.name + " probe after the fault, then the fix");
  h.expect_eq(test.name + ": X kept (top digit of R5)", uint64_t{X_VALUE} << (4 * (digits - 1)),
              h.read_reg(REG_CARRY));
  h.expect_eq(test.name + ": DC kept (R6)", DC_VALUE, h.read_reg(REG_NEG));
  h.expect_eq(test.name + ": LC kept (loop count in R7)", to_bcd(LC_VALUE), h.read_reg(REG_SCRATCH));
  // The stack must now be empty again: the RET after EMPTY_CHECK underflows on its first pass.
  h.expect_eq(test.name + ": the RETs emptied the stack, the last one underflows",
              (EMPTY_CHECK + 1) | CSR_BAD_OPCODE | test.cause, h.csr() & (CSR_PC_MASK | CSR_CAUSES | CSR_RUNNING));
  h.expect_eq(test.name + ": one pass through the empty-stack check", 1, h.read_reg(REG_PASSES));
  pair.put_program({encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT)}, EMPTY_CHECK + 1);
  pair.cont(test.name + " to the HALT");
  h.expect_eq(test.name + ": CONTINUE ran to the HALT", (EMPTY_CHECK + 2) | CSR_DONE | CSR_BAD_OPCODE | test.cause,
              h.csr() & (CSR_PC_MASK | CSR_CAUSES | CSR_RUNNING));
}
}  // namespace

PCALC_TOP_TEST(every_fault) {
  Harness h(digits, SEED_DUNE, "every_fault");
  ModelPair pair(h);
  uint64_t rng = FAULT_OPERAND_SEED;
  const uint32_t good = encode(OP_MOV, 1, 2);
  const FlagSetter cz = SET_CARRY_ZERO;
  const FlagSetter neg = SET_NEGATIVE;
  const std::vector<FaultCase> cases = {
      {"non-BCD rd digit 0", encode(OP_ADD, 1, 2, CNT_LC_DEC), 0, 1, 0, CSR_INVALID, cz, true},
      {"non-BCD rd top digit", encode(OP_SUB, 1, 2), 0, 1, -1, CSR_INVALID, neg, true},
      {"non-BCD rs digit 0", encode(OP_ADD, 1, 2), 0, 2, 0, CSR_INVALID, neg, true},
      {"non-BCD rs top digit", encode(OP_NINE, 1, 2), 0, 2, -1, CSR_INVALID, cz, true},
      {"non-BCD counter-op rs", encode(OP_NOP, 0, 2, CNT_DC_RS0), 0, 2, 1, CSR_INVALID, cz, true},
      {"non-BCD rd of SLD", encode(OP_SLD, 1, 2), 0, 1, 2, CSR_INVALID, neg, true},
      {"non-BCD rs of a CALL", encode(OP_ADD, 1, 2, CNT_NONE, NEXT_CALL, COND_ALWAYS, RETURN_ADDR + 1), good, 2, 0, CSR_INVALID, cz, true},
      {"non-BCD rd of a RET", encode(OP_SUB, 1, 2, CNT_LC_DEC, NEXT_RET), good, 1, 0, CSR_INVALID, neg, true},
      {"non-BCD LDI immediate", encode(OP_LDI, 1, 0, CNT_NONE, NEXT_CONT, COND_ALWAYS, 0xA), good, 8, 0, CSR_INVALID, cz, true},
      {"non-BCD SHLI immediate", encode(OP_SHLI, 1, 2, CNT_NONE, NEXT_CONT, COND_ALWAYS, 0xF), good, 8, 0, CSR_INVALID, neg, true},
      {"non-BCD DC_IMM immediate", encode(OP_NOP, 0, 0, CNT_DC_IMM, NEXT_CONT, COND_ALWAYS, 0xB), good, 8, 0, CSR_INVALID, cz, true},
      {"undefined OP 25", encode(OP_UNDEFINED_FIRST, 1, 2, CNT_LC_IMM, NEXT_CONT, COND_ALWAYS, 9), good, 8, 0, CSR_BAD_OPCODE, cz, true},
      {"undefined OP 31", encode(OP_UNDEFINED_LAST, 1, 2), good, 8, 0, CSR_BAD_OPCODE, neg, true},
      {"undefined CNT 15", encode(OP_ADD, 1, 2, CNT_UNDEFINED), good, 8, 0, CSR_BAD_OPCODE, cz, true},
      {"undefined NEXT 7", encode(OP_ADD, 1, 2, CNT_DC_CLEAR, NEXT_UNDEFINED), good, 8, 0, CSR_BAD_OPCODE, neg, true},
      {"undefined COND 13", encode(OP_ADD, 1, 2, CNT_NONE, NEXT_BR, COND_UNDEFINED_FIRST, 2), good, 8, 0, CSR_BAD_OPCODE, cz, true},
      {"undefined COND 15", encode(OP_ADD, 1, 2, CNT_NONE, NEXT_CONT, COND_UNDEFINED_LAST), good, 8, 0, CSR_BAD_OPCODE, neg, true},
      {"reserved bits 9:8", encode(OP_ADD, 1, 2) | RSVD_NONZERO, good, 8, 0, CSR_BAD_OPCODE, cz, true},
      {"SLD rd = rs", encode(OP_SLD, 2, 2), good, 8, 0, CSR_BAD_OPCODE, neg, true},
      {"SRD rd = rs", encode(OP_SRD, 4, 4), good, 8, 0, CSR_BAD_OPCODE, cz, true},
      {"RET with the stack empty", encode(OP_ADD, 1, 2, CNT_NONE, NEXT_RET), good, 8, 0, CSR_BAD_OPCODE, cz, false},
      {"taken TRAP on NZ", encode(OP_ADD, 1, 2, CNT_LC_DEC, NEXT_TRAP, COND_NZ), good, 8, 0, CSR_DIV_ZERO, neg, true},
      {"taken TRAP on Z", encode(OP_SHL0, 1, 2, CNT_DC_INC, NEXT_TRAP, COND_Z), good, 8, 0, CSR_DIV_ZERO, cz, true},
      {"undefined beats non-BCD", encode(OP_UNDEFINED_FIRST, 1, 2), good, 1, 0, CSR_BAD_OPCODE, neg, true},
  };
  for (const auto& test : cases) run_fault(pair, test, rng);

  // CALL with four entries on the stack: the fifth CALL faults and pushes nothing. The CALL
  // before it leaves N = 1, which the faulting MOV would clear.
  const uint64_t nines = all_nines(digits);
  for (unsigned idx = 0; idx < 8; ++idx) pair.put_reg(idx, random_bcd(rng, digits));
  pair.put_reg(1, nines);
  pair.put_reg(REG_ONE, 1);
  pair.put_reg(REG_NEG, nines);
  pair.put_reg(REG_SCRATCH, 0);
  pair.put_program({encode(OP_NOP, 0, 0, CNT_NONE, NEXT_CALL, COND_ALWAYS, 1),
                    encode(OP_NOP, 0, 0, CNT_NONE, NEXT_CALL, COND_ALWAYS, 2),
                    encode(OP_NOP, 0, 0, CNT_NONE, NEXT_CALL, COND_ALWAYS, 3),
                    encode(OP_CMP, REG_ONE, REG_NEG, CNT_NONE, NEXT_CALL, COND_ALWAYS, 4),
                    encode(OP_MOV, 6, 1, CNT_NONE, NEXT_CALL, COND_ALWAYS, 5),
                    encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT)});
  const Harness::Snapshot before = h.snapshot();
  pair.start(0, "CALL overflow");
  h.expect_eq("CALL overflow: CSR", 4 | CSR_BAD_OPCODE, h.csr() & (CSR_PC_MASK | CSR_CAUSES | CSR_RUNNING));
  h.expect_eq("CALL overflow: MOV of the faulting CALL not done", before.regs[6], h.read_reg(6));
  h.expect_eq("CALL overflow: flags of the CMP before it", CSR_FLAG_N,
              h.csr() & (CSR_FLAG_C | CSR_FLAG_Z | CSR_FLAG_N));
  // Four returns then empty the stack (4, 3, 2, 1); a fifth RET, at 1, underflows. Word 5
  // would mark R7 if the faulting CALL had pushed its return address.
  pair.put_program({encode(OP_NOP, 0, 0, CNT_NONE, NEXT_RET)}, 4);
  pair.put_program({encode(OP_LDI, REG_SCRATCH, 0, CNT_NONE, NEXT_RET, COND_ALWAYS, 9)}, 5);
  pair.put_program({encode(OP_NOP, 0, 0, CNT_NONE, NEXT_RET)}, 3);
  pair.put_program({encode(OP_NOP, 0, 0, CNT_NONE, NEXT_RET)}, 2);
  pair.put_program({encode(OP_NOP, 0, 0, CNT_NONE, NEXT_RET)}, 1);
  pair.cont("CALL overflow: CONTINUE into RETs");
  h.expect_eq("CALL overflow: four RETs, the fifth underflows at 1", 1 | CSR_BAD_OPCODE,
              h.csr() & (CSR_PC_MASK | CSR_CAUSES | CSR_RUNNING));
  h.expect_eq("CALL overflow: no return to the faulting CALL's next address", 0,
              h.read_reg(REG_SCRATCH));
  h.report(failures, notes);
}

}  // namespace pcalc_tb
