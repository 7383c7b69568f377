// Instruction-level reference model of the pundit-calc sequencer, written from the
// micro-instruction set, pipeline and host interface sections of the specification: one
// execute() is one instruction with the state every earlier instruction left behind.
#pragma once
#include <array>
#include <cstdint>
#include <vector>

namespace pcalc_model {

enum CauseBit : unsigned {
  CAUSE_DONE = 1u << 0,
  CAUSE_INVALID = 1u << 1,
  CAUSE_DIV_ZERO = 1u << 2,
  CAUSE_BAD_OPCODE = 1u << 3,
  CAUSE_STOPPED = 1u << 4
};
// clear_causes() takes the CSR's write-one-to-clear byte shifted down (CSR bits 21..16), so
// the bit above the causes clears KEY_OVERRUN as the CSR does.
constexpr unsigned CLEAR_KEY_OVERRUN = 1u << 5;

struct SeqState {
  std::array<uint64_t, 8> regs;  // packed digits, digit 0 in bits 3..0, DIGITS digits (may hold non-BCD host writes)
  unsigned pc;                   // next instruction to execute (fault/trap: the faulting one)
  bool c, z, n;
  unsigned sign, x, lc, dc;
  std::vector<unsigned> stack;  // return addresses, oldest first, at most 4
  bool running;
  unsigned cause;  // sticky CauseBit mask
  bool key_avail;
  unsigned key_code;
  bool key_overrun;
  uint16_t display;  // four codes, digit 0 in bits 3..0; 0xFFFF after reset
};

class SeqModel {
 public:
  explicit SeqModel(int digits);
  void reset();  // hardware reset; registers and program keep their contents
  void write_program(unsigned addr, uint32_t word);
  void write_reg(unsigned idx, uint64_t value);  // host write of a whole register; digits >= DIGITS dropped
  uint64_t read_reg(unsigned idx) const;
  void start(unsigned entry);  // CSR START (drops the unread key; KEY_OVERRUN and the code stay)
  void cont();                 // CSR CONTINUE
  void step();                 // CSR STEP: the next execute() runs one instruction then halts
  void stop();                 // CSR STOP: halts before the next instruction, STOPPED
  void clear_causes(unsigned mask);
  void key_arrive(unsigned code);  // the keypad accepted a key (sets overrun if one is unread)
  bool execute();  // if running: one instruction (or its fault/trap); returns whether still running
  unsigned run(unsigned max_instructions);  // execute() until halted or the limit; returns instructions completed
  const SeqState& state() const;
  uint64_t instructions_completed() const;  // faulting/trapped/stopped instructions are not counted

 private:
  int digits_;
  uint64_t digit_mask_;
  std::array<uint32_t, 256> program_;
  SeqState state_;
  bool step_pending_;
  uint64_t completed_;
};

// Micro-instruction encodings (the specification's instruction set; rtl/pcalc_pkg.sv).
namespace isa {
enum Op : unsigned {
  OP_NOP = 0,
  OP_ADD,
  OP_SUB,
  OP_CMP,
  OP_ADDX,
  OP_SUBX,
  OP_NINE,
  OP_TEN,
  OP_MOV,
  OP_TST,
  OP_LDI,
  OP_CLR,
  OP_SHL0,
  OP_SHLD,
  OP_SHLX,
  OP_SHLI,
  OP_SHR0,
  OP_SHRD,
  OP_SHRX,
  OP_SHRI,
  OP_SLD,
  OP_SRD,
  OP_KEY,
  OP_DSPS,
  OP_DSPD,
  OP_COUNT
};
enum Cnt : unsigned {
  CNT_NONE = 0,
  CNT_LC_DIGITS,
  CNT_LC_DEC,
  CNT_LC_IMM,
  CNT_DC_CLEAR,
  CNT_DC_RS0,
  CNT_DC_RS1,
  CNT_DC_INC,
  CNT_DC_DEC,
  CNT_DC_INC_NN,
  CNT_DC_IMM,
  CNT_LCD_DCCLR,
  CNT_LCD_DCRS0,
  CNT_LCDEC_DCCLR,
  CNT_LCDEC_DCRS1,
  CNT_COUNT
};
enum Next : unsigned { NEXT_CONT = 0, NEXT_BR, NEXT_CALL, NEXT_RET, NEXT_TW, NEXT_HALT, NEXT_TRAP, NEXT_COUNT };
enum Cond : unsigned {
  COND_ALWAYS = 0,
  COND_C,
  COND_NC,
  COND_Z,
  COND_NZ,
  COND_N,
  COND_NN,
  COND_LCZ,
  COND_LCNZ,
  COND_DCZ,
  COND_DCNZ,
  COND_KEY,
  COND_NKEY,
  COND_COUNT
};
constexpr unsigned OP_LSB = 27, RD_LSB = 24, RS_LSB = 21, CNT_LSB = 17, NEXT_LSB = 14, COND_LSB = 10,
                   RSVD_LSB = 8;
constexpr unsigned OP_MASK = 0x1F, REG_MASK = 0x7, CNT_MASK = 0xF, NEXT_MASK = 0x7, COND_MASK = 0xF,
                   RSVD_MASK = 0x3, IMM_MASK = 0xFF;
constexpr unsigned STACK_DEPTH = 4;
constexpr unsigned PSTORE_WORDS = 256;

struct Fields {
  unsigned op, rd, rs, cnt, next, cond, rsvd, imm;
};
Fields decode(uint32_t word);
uint32_t encode(unsigned op, unsigned rd, unsigned rs, unsigned cnt = CNT_NONE, unsigned next = NEXT_CONT,
                unsigned cond = COND_ALWAYS, unsigned imm = 0);
}  // namespace isa

}  // namespace pcalc_model
