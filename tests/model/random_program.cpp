// Random micro-programs that end whatever the data: the only backward branches are loop
// tails that count LC or DC down (or DC up) and whose bodies leave that counter alone, and
// calls go only to later subroutines, so the return stack never holds more than four.
#include "random_program.h"

#include <cstdio>

#include "seq_model.h"

namespace pcalc_model {

namespace {

using namespace isa;

constexpr unsigned kPcMask = PSTORE_WORDS - 1;
constexpr unsigned kMaxBcdDigit = 9;
constexpr unsigned kDigitBits = 4;
constexpr unsigned kNumRegs = 8;
constexpr unsigned kMaxSubroutines = 4;  // a call chain through all of them fills the stack exactly
constexpr unsigned kMaxNesting = 2;
constexpr unsigned kMaxWords = 200;
constexpr unsigned kDeliberateFaultPercent = 15;
constexpr unsigned kNonBcdRegisterPercent = 15;
constexpr int kNoTarget = -1;

enum class TargetKind { None, Index, Subroutine };

struct Item {
  Fields fields;
  TargetKind target_kind;
  int target;  // word index, or subroutine number
  bool plain;  // an ordinary instruction a deliberate fault may replace
  bool main_level;
};

struct Context {
  bool allow_lc;    // the enclosing loops do not count on LC
  bool allow_dc;    // nor on DC
  bool allow_call;  // no enclosing DC loop (subroutines may change DC)
  int subroutine;   // -1 in the main program
  unsigned depth;
};

bool changes_lc(unsigned cnt) {
  return cnt == CNT_LC_DIGITS || cnt == CNT_LC_DEC || cnt == CNT_LC_IMM || cnt == CNT_LCD_DCCLR ||
         cnt == CNT_LCD_DCRS0 || cnt == CNT_LCDEC_DCCLR || cnt == CNT_LCDEC_DCRS1;
}

bool changes_dc(unsigned cnt) {
  return (cnt >= CNT_DC_CLEAR && cnt <= CNT_DC_IMM) || cnt == CNT_LCD_DCCLR || cnt == CNT_LCD_DCRS0 ||
         cnt == CNT_LCDEC_DCCLR || cnt == CNT_LCDEC_DCRS1;
}

bool digit_immediate_op(unsigned op) { return op == OP_LDI || op == OP_SHLI || op == OP_SHRI; }

bool double_shift(unsigned op) { return op == OP_SLD || op == OP_SRD; }

class Builder {
 public:
  Builder(ProgramGenerator& gen, int subroutines) : gen_(gen), subroutines_(subroutines) {}

  std::vector<Item> items;

  // A random data operation with its registers and an immediate whose digit is BCD.
  Fields random_data(const Context& ctx) {
    Fields f{};
    f.op = gen_.below(OP_COUNT);
    f.rd = gen_.below(kNumRegs);
    f.rs = gen_.below(kNumRegs);
    if (double_shift(f.op) && f.rd == f.rs) f.rs = (f.rd + 1 + gen_.below(kNumRegs - 1)) % kNumRegs;
    f.imm = gen_.below(16) * 16 + gen_.below(kMaxBcdDigit + 1);
    f.cnt = random_cnt(ctx);
    f.next = NEXT_CONT;
    f.cond = gen_.below(COND_COUNT);
    return f;
  }

  unsigned random_cnt(const Context& ctx) {
    for (;;) {
      const unsigned cnt = gen_.below(CNT_COUNT);
      if (!ctx.allow_lc && changes_lc(cnt)) continue;
      if (!ctx.allow_dc && changes_dc(cnt)) continue;
      return cnt;
    }
  }

  int emit(const Fields& f, TargetKind kind, int target, bool plain, const Context& ctx) {
    items.push_back(Item{f, kind, target, plain, ctx.subroutine < 0 && ctx.depth == 0});
    return static_cast<int>(items.size()) - 1;
  }

  // Emits a segment of about `length` items at one nesting level; forward branches land on
  // this level's instructions or on `end`, the index of the instruction that follows it.
  void segment(const Context& ctx, unsigned length) {
    std::vector<int> landings;
    std::vector<int> pending;
    for (unsigned i = 0; i < length && items.size() < kMaxWords - 40; ++i) {
      landings.push_back(static_cast<int>(items.size()));
      const unsigned pick = gen_.below(100);
      if (ctx.depth < kMaxNesting && pick < 12) {
        loop(ctx);
        continue;
      }
      if (pick < 30) {
        hazard_pair(ctx, pending);
        continue;
      }
      Fields f = random_data(ctx);
      TargetKind kind = TargetKind::None;
      int target = kNoTarget;
      const unsigned flavour = gen_.below(100);
      if (flavour < 45) {
        f.next = NEXT_CONT;
      } else if (flavour < 70) {
        f.next = NEXT_BR;
        kind = TargetKind::Index;
      } else if (flavour < 80 && ctx.allow_call && ctx.subroutine + 1 < subroutines_) {
        f.next = NEXT_CALL;
        kind = TargetKind::Subroutine;
        target = ctx.subroutine + 1 + static_cast<int>(gen_.below(subroutines_ - ctx.subroutine - 1));
      } else if (flavour < 85 && ctx.subroutine >= 0) {
        f.next = NEXT_RET;
        if (f.cond == COND_ALWAYS) f.cond = COND_C;
      } else if (flavour < 91 && ctx.allow_lc) {
        // Three-way branch on its own: repeats while COND holds, at most LC times.
        f.next = NEXT_TW;
        const unsigned counting[] = {CNT_LC_DEC, CNT_LCDEC_DCCLR, CNT_LCDEC_DCRS1};
        f.cnt = counting[gen_.below(ctx.allow_dc ? 3 : 1)];
        kind = TargetKind::Index;
      } else if (flavour < 95) {
        f.next = NEXT_HALT;
        if (f.cond == COND_ALWAYS) f.cond = COND_NC;
      } else if (flavour < 97) {
        f.next = NEXT_TRAP;
        if (f.cond == COND_ALWAYS) f.cond = COND_N;
      } else {
        f.next = NEXT_CONT;
      }
      const int index = emit(f, kind, target, true, ctx);
      if (kind == TargetKind::Index) pending.push_back(index);
    }
    const int end = static_cast<int>(items.size());
    landings.push_back(end);
    for (const int index : pending) {
      std::vector<int> later;
      for (const int landing : landings) {
        if (landing > index) later.push_back(landing);
      }
      items[index].target = later[gen_.below(static_cast<unsigned>(later.size()))];
    }
  }

  // Two instructions where the second depends on what the first is still completing in X
  // when the second is in D: DC after DC_INC_NN, the key after a KEY take, flags, registers
  // (both halves of a double shift) and the DC digit of a just-written register.
  void hazard_pair(const Context& ctx, std::vector<int>& pending) {
    Fields first = random_data(ctx);
    Fields second = random_data(ctx);
    first.next = NEXT_CONT;
    second.next = NEXT_CONT;
    const unsigned flag_ops[] = {OP_ADD, OP_SUB, OP_CMP, OP_ADDX, OP_SUBX, OP_TST, OP_MOV, OP_SHL0, OP_SLD};
    const unsigned flag_conds[] = {COND_C, COND_NC, COND_Z, COND_NZ, COND_N, COND_NN};
    const unsigned dc_readers[] = {OP_SHLD, OP_SHRD, OP_SLD};
    const unsigned dc_counts[] = {CNT_DC_INC, CNT_DC_DEC, CNT_DC_INC_NN};
    const unsigned negative_ops[] = {OP_SUB, OP_CMP, OP_SUBX};
    switch (gen_.below(5)) {
      case 0:
        if (!ctx.allow_dc) break;
        first.op = negative_ops[gen_.below(3)];
        first.cnt = CNT_DC_INC_NN;
        if (gen_.chance(50)) second.op = dc_readers[gen_.below(3)];
        if (gen_.chance(50)) second.cnt = dc_counts[gen_.below(3)];
        if (gen_.chance(60)) {
          second.next = NEXT_BR;
          second.cond = gen_.chance(50) ? COND_DCZ : COND_DCNZ;
        }
        break;
      case 1:
        first.op = OP_KEY;
        second.next = gen_.chance(70) ? NEXT_BR : NEXT_HALT;
        second.cond = gen_.chance(50) ? COND_KEY : COND_NKEY;
        if (gen_.chance(30)) second.op = OP_KEY;
        break;
      case 2:
        first.op = flag_ops[gen_.below(9)];
        second.next = NEXT_BR;
        second.cond = flag_conds[gen_.below(6)];
        break;
      case 3:
        if (double_shift(first.op) && gen_.chance(50)) {
          second.rs = first.rs;
          second.rd = first.rd;
        } else {
          second.rs = first.rd;
          if (gen_.chance(50)) second.rd = first.rd;
        }
        break;
      default:
        if (!ctx.allow_dc) break;
        second.rs = first.rd;
        second.cnt = gen_.chance(50) ? CNT_DC_RS0 : CNT_DC_RS1;
        if (ctx.allow_lc && gen_.chance(30)) second.cnt = gen_.chance(50) ? CNT_LCD_DCRS0 : CNT_LCDEC_DCRS1;
        second.next = NEXT_BR;
        second.cond = gen_.chance(50) ? COND_DCZ : COND_DCNZ;
        break;
    }
    for (Fields* f : {&first, &second}) {
      if (double_shift(f->op) && f->rd == f->rs) f->rd = (f->rs + 1) % kNumRegs;
    }
    emit(first, TargetKind::None, kNoTarget, true, ctx);
    const int index = emit(second, second.next == NEXT_BR ? TargetKind::Index : TargetKind::None, kNoTarget, true, ctx);
    if (second.next == NEXT_BR) pending.push_back(index);
  }

  // A loop on LC (BR LCNZ or a three-way branch as its tail) or on DC (BR DCNZ).
  void loop(const Context& ctx) {
    Context body = ctx;
    body.depth = ctx.depth + 1;
    const bool on_lc = ctx.allow_lc && (!ctx.allow_dc || gen_.chance(60));
    if (!on_lc && !ctx.allow_dc) return;
    Fields init = random_data(ctx);
    init.next = NEXT_CONT;
    Fields tail = random_data(ctx);
    if (on_lc) {
      const unsigned count = 1 + gen_.below(4);
      init.cnt = gen_.chance(10) ? CNT_LC_DIGITS : CNT_LC_IMM;
      init.imm = (init.imm & ~0xFFu) | count;
      body.allow_lc = false;
      const unsigned counting[] = {CNT_LC_DEC, CNT_LCDEC_DCCLR, CNT_LCDEC_DCRS1};
      tail.cnt = counting[gen_.below(ctx.allow_dc ? 3 : 1)];
      if (gen_.chance(50)) {
        tail.next = NEXT_BR;
        tail.cond = COND_LCNZ;
      } else {
        tail.next = NEXT_TW;
      }
    } else {
      const bool clear = gen_.chance(25);
      init.cnt = clear ? CNT_DC_CLEAR : CNT_DC_IMM;
      init.imm = (init.imm & ~0xFu) | (1 + gen_.below(kMaxBcdDigit));
      body.allow_dc = false;
      body.allow_call = false;
      tail.cnt = gen_.chance(70) ? CNT_DC_DEC : CNT_DC_INC;
      tail.next = NEXT_BR;
      tail.cond = COND_DCNZ;
    }
    emit(init, TargetKind::None, kNoTarget, false, ctx);
    const int body_start = static_cast<int>(items.size());
    segment(body, 1 + gen_.below(5));
    emit(tail, TargetKind::Index, body_start, false, ctx);
  }

 private:
  ProgramGenerator& gen_;
  int subroutines_;
};

}  // namespace

const char* fault_kind_name(FaultKind kind) {
  switch (kind) {
    case FaultKind::None:
      return "none";
    case FaultKind::UndefinedOp:
      return "undefined OP";
    case FaultKind::UndefinedCnt:
      return "undefined CNT";
    case FaultKind::UndefinedNext:
      return "undefined NEXT";
    case FaultKind::UndefinedCond:
      return "undefined COND";
    case FaultKind::ReservedBits:
      return "reserved bits set";
    case FaultKind::DoubleShiftSameRegister:
      return "double shift rd = rs";
    case FaultKind::NonBcdImmediate:
      return "non-BCD digit immediate";
    case FaultKind::StackUnderflow:
      return "RET with the stack empty";
    case FaultKind::StackOverflow:
      return "CALL with the stack full";
    case FaultKind::TrapAlways:
      return "TRAP ALWAYS";
    default:
      return "?";
  }
}

ProgramGenerator::ProgramGenerator(int digits, uint64_t seed) : digits_(digits), state_(seed) {}

int ProgramGenerator::digits() const { return digits_; }

uint64_t ProgramGenerator::draw() {
  // splitmix64: small, fast and the same on every platform.
  state_ += 0x9E3779B97F4A7C15ull;
  uint64_t z = state_;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

unsigned ProgramGenerator::below(unsigned bound) { return static_cast<unsigned>(draw() % bound); }

bool ProgramGenerator::chance(unsigned percent) { return below(100) < percent; }

std::array<uint64_t, 8> ProgramGenerator::random_registers() {
  std::array<uint64_t, 8> regs{};
  for (auto& reg : regs) {
    uint64_t value = 0;
    const unsigned shape = below(100);
    for (int digit = 0; digit < 16; ++digit) {
      unsigned nibble = below(kMaxBcdDigit + 1);
      if (shape < 10) nibble = 9;                       // all nines: carries through every digit
      else if (shape < 20) nibble = 0;                  // zero
      else if (shape < 35 && digit > 1) nibble = 0;     // small values
      if (digit >= digits_) nibble = below(16);         // beyond DIGITS: the DUT drops these
      value |= uint64_t{nibble} << (kDigitBits * digit);
    }
    reg = value;
  }
  if (chance(kNonBcdRegisterPercent)) {
    const unsigned idx = below(kNumRegs);
    const unsigned digit = below(static_cast<unsigned>(digits_));
    regs[idx] &= ~(uint64_t{0xF} << (kDigitBits * digit));
    regs[idx] |= uint64_t{10 + below(6)} << (kDigitBits * digit);
  }
  return regs;
}

RandomProgram ProgramGenerator::next() {
  RandomProgram program{};
  program.entry = below(PSTORE_WORDS);
  program.regs = random_registers();
  program.fault = FaultKind::None;
  program.fault_index = 0;

  const int subroutines = static_cast<int>(below(kMaxSubroutines + 1));
  Builder builder(*this, subroutines);
  Context main_ctx{true, true, true, -1, 0};
  builder.segment(main_ctx, 6 + below(14));
  Fields halt{};
  halt.op = below(OP_COUNT);
  halt.rd = below(kNumRegs);
  halt.rs = (halt.rd + 1) % kNumRegs;
  halt.next = NEXT_HALT;
  halt.cond = COND_ALWAYS;
  halt.imm = below(kMaxBcdDigit + 1);
  builder.emit(halt, TargetKind::None, kNoTarget, false, main_ctx);

  std::vector<int> sub_entry;
  for (int sub = 0; sub < subroutines; ++sub) {
    sub_entry.push_back(static_cast<int>(builder.items.size()));
    Context sub_ctx{false, true, true, sub, 0};
    builder.segment(sub_ctx, 1 + below(5));
    Fields ret{};
    ret.op = below(OP_COUNT);
    ret.rd = below(kNumRegs);
    ret.rs = (ret.rd + 1) % kNumRegs;
    ret.next = NEXT_RET;
    ret.cond = COND_ALWAYS;
    ret.imm = below(kMaxBcdDigit + 1);
    builder.emit(ret, TargetKind::None, kNoTarget, false, sub_ctx);
  }

  // Deliberate fault: replace one ordinary instruction.
  if (chance(kDeliberateFaultPercent)) {
    std::vector<int> plain;
    std::vector<int> plain_main;
    for (int i = 0; i < static_cast<int>(builder.items.size()); ++i) {
      if (builder.items[i].plain) plain.push_back(i);
      if (builder.items[i].plain && builder.items[i].main_level) plain_main.push_back(i);
    }
    auto kind = static_cast<FaultKind>(1 + below(static_cast<unsigned>(FaultKind::Count) - 1));
    if (kind == FaultKind::StackUnderflow && plain_main.empty()) kind = FaultKind::UndefinedOp;
    if (!plain.empty()) {
      const int index = kind == FaultKind::StackUnderflow
                            ? plain_main[below(static_cast<unsigned>(plain_main.size()))]
                            : plain[below(static_cast<unsigned>(plain.size()))];
      Item& item = builder.items[index];
      Fields& f = item.fields;
      switch (kind) {
        case FaultKind::UndefinedOp:
          f.op = OP_COUNT + below(32 - OP_COUNT);
          break;
        case FaultKind::UndefinedCnt:
          f.cnt = CNT_COUNT;
          break;
        case FaultKind::UndefinedNext:
          f.next = NEXT_COUNT;
          item.target_kind = TargetKind::None;
          break;
        case FaultKind::UndefinedCond:
          f.cond = COND_COUNT + below(16 - COND_COUNT);
          break;
        case FaultKind::ReservedBits:
          f.rsvd = 1 + below(3);
          break;
        case FaultKind::DoubleShiftSameRegister:
          f.op = chance(50) ? OP_SLD : OP_SRD;
          f.rs = f.rd;
          break;
        case FaultKind::NonBcdImmediate:
          f.op = chance(50) ? OP_LDI : (chance(50) ? OP_SHLI : OP_SHRI);
          f.next = NEXT_CONT;
          item.target_kind = TargetKind::None;
          f.imm = (f.imm & 0xF0u) | (10 + below(6));
          break;
        case FaultKind::StackUnderflow:
          f.next = NEXT_RET;
          f.cond = COND_ALWAYS;
          item.target_kind = TargetKind::None;
          break;
        case FaultKind::StackOverflow: {
          // A subroutine that calls itself until the stack is full.
          const int recursive = static_cast<int>(builder.items.size());
          Fields self{};
          self.op = OP_NOP;
          self.next = NEXT_CALL;
          self.cond = COND_ALWAYS;
          Context sub_ctx{false, true, true, subroutines, 0};
          builder.emit(self, TargetKind::Index, recursive, false, sub_ctx);
          Fields& call = builder.items[index].fields;
          call.next = NEXT_CALL;
          call.cond = COND_ALWAYS;
          builder.items[index].target_kind = TargetKind::Index;
          builder.items[index].target = recursive;
          break;
        }
        case FaultKind::TrapAlways:
          f.next = NEXT_TRAP;
          f.cond = COND_ALWAYS;
          item.target_kind = TargetKind::None;
          break;
        default:
          break;
      }
      program.fault = kind;
      program.fault_index = static_cast<unsigned>(index);
    }
  }

  // Lay out and resolve targets. A target shares IMM with the digit immediate and the LC
  // immediate: where that would make the digit non-BCD by accident, the data operation or
  // counter operation gives way.
  for (int i = 0; i < static_cast<int>(builder.items.size()); ++i) {
    Item& item = builder.items[i];
    Fields& f = item.fields;
    if (item.target_kind != TargetKind::None) {
      const int index = item.target_kind == TargetKind::Subroutine ? sub_entry[item.target] : item.target;
      f.imm = (program.entry + static_cast<unsigned>(index)) & kPcMask;
      const bool planted = program.fault != FaultKind::None && static_cast<unsigned>(i) == program.fault_index;
      if ((f.imm & 0xFu) > kMaxBcdDigit && !planted) {
        if (digit_immediate_op(f.op)) f.op = OP_MOV;
        if (f.cnt == CNT_DC_IMM) f.cnt = CNT_DC_INC;
      }
    }
    program.words.push_back(encode(f.op, f.rd, f.rs, f.cnt, f.next, f.cond, f.imm) |
                            ((f.rsvd & RSVD_MASK) << RSVD_LSB));
  }
  return program;
}

std::string disassemble(uint32_t word) {
  static const char* const kOps[] = {"NOP",  "ADD",  "SUB",  "CMP",  "ADDX", "SUBX", "NINE", "TEN",  "MOV",
                                     "TST",  "LDI",  "CLR",  "SHL0", "SHLD", "SHLX", "SHLI", "SHR0", "SHRD",
                                     "SHRX", "SHRI", "SLD",  "SRD",  "KEY",  "DSPS", "DSPD"};
  static const char* const kCnts[] = {"-",         "LC_DIGITS", "LC_DEC",    "LC_IMM",      "DC_CLEAR",
                                      "DC_RS0",    "DC_RS1",    "DC_INC",    "DC_DEC",      "DC_INC_NN",
                                      "DC_IMM",    "LCD_DCCLR", "LCD_DCRS0", "LCDEC_DCCLR", "LCDEC_DCRS1"};
  static const char* const kNexts[] = {"CONT", "BR", "CALL", "RET", "TW", "HALT", "TRAP"};
  static const char* const kConds[] = {"ALWAYS", "C",    "NC",   "Z",   "NZ",  "N",   "NN",
                                       "LCZ",    "LCNZ", "DCZ",  "DCNZ", "KEY", "NKEY"};
  const Fields f = decode(word);
  char op_text[16];
  char cnt_text[16];
  char next_text[16];
  char cond_text[16];
  if (f.op < OP_COUNT) std::snprintf(op_text, sizeof op_text, "%s", kOps[f.op]);
  else std::snprintf(op_text, sizeof op_text, "OP%u?", f.op);
  if (f.cnt < CNT_COUNT) std::snprintf(cnt_text, sizeof cnt_text, "%s", kCnts[f.cnt]);
  else std::snprintf(cnt_text, sizeof cnt_text, "CNT%u?", f.cnt);
  if (f.next < NEXT_COUNT) std::snprintf(next_text, sizeof next_text, "%s", kNexts[f.next]);
  else std::snprintf(next_text, sizeof next_text, "NEXT%u?", f.next);
  if (f.cond < COND_COUNT) std::snprintf(cond_text, sizeof cond_text, "%s", kConds[f.cond]);
  else std::snprintf(cond_text, sizeof cond_text, "COND%u?", f.cond);
  char line[112];
  std::snprintf(line, sizeof line, "[%08x] %s r%u, r%u | %s | %s %s 0x%02x%s", word, op_text, f.rd, f.rs, cnt_text,
                next_text, cond_text, f.imm, f.rsvd != 0 ? " | bits 9:8 set" : "");
  return line;
}

}  // namespace pcalc_model
