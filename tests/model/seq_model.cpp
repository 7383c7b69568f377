// Instruction-level sequencer model: decode, fault checks in the specification's priority
// order, then the data, counter and next-address operations of one instruction together.
#include "seq_model.h"

#include "alu_model.h"

namespace pcalc_model {

namespace isa {

Fields decode(uint32_t word) {
  Fields fields{};
  fields.op = (word >> OP_LSB) & OP_MASK;
  fields.rd = (word >> RD_LSB) & REG_MASK;
  fields.rs = (word >> RS_LSB) & REG_MASK;
  fields.cnt = (word >> CNT_LSB) & CNT_MASK;
  fields.next = (word >> NEXT_LSB) & NEXT_MASK;
  fields.cond = (word >> COND_LSB) & COND_MASK;
  fields.rsvd = (word >> RSVD_LSB) & RSVD_MASK;
  fields.imm = word & IMM_MASK;
  return fields;
}

uint32_t encode(unsigned op, unsigned rd, unsigned rs, unsigned cnt, unsigned next, unsigned cond,
                unsigned imm) {
  return ((op & OP_MASK) << OP_LSB) | ((rd & REG_MASK) << RD_LSB) | ((rs & REG_MASK) << RS_LSB) |
         ((cnt & CNT_MASK) << CNT_LSB) | ((next & NEXT_MASK) << NEXT_LSB) |
         ((cond & COND_MASK) << COND_LSB) | (imm & IMM_MASK);
}

}  // namespace isa

namespace {

using namespace isa;

constexpr unsigned kDigitBits = 4;
constexpr uint64_t kDigitMask = 0xF;
constexpr unsigned kMaxBcdDigit = 9;
constexpr unsigned kDecimalBase = 10;
constexpr unsigned kPcMask = PSTORE_WORDS - 1;
constexpr unsigned kLcMask = 0xFF;
constexpr unsigned kSignPositive = 0x0;
constexpr unsigned kBlankCode = 0xF;
constexpr unsigned kDisplayDigits = 4;
constexpr unsigned kDisplaySignDigit = 3;
constexpr uint16_t kDisplayBlank = 0xFFFF;
constexpr int kKeyDigits = 2;

unsigned digit_of(uint64_t value, int index) {
  return static_cast<unsigned>((value >> (kDigitBits * index)) & kDigitMask);
}

bool reads_rd(unsigned op) {
  return op == OP_ADD || op == OP_SUB || op == OP_CMP || op == OP_ADDX || op == OP_SUBX || op == OP_SLD ||
         op == OP_SRD;
}

bool reads_rs(unsigned op, unsigned cnt) {
  const bool data_reads = (op >= OP_ADD && op <= OP_TST) || (op >= OP_SHL0 && op <= OP_SRD) || op == OP_DSPS ||
                          op == OP_DSPD;
  const bool counter_reads =
      cnt == CNT_DC_RS0 || cnt == CNT_DC_RS1 || cnt == CNT_LCD_DCRS0 || cnt == CNT_LCDEC_DCRS1;
  return data_reads || counter_reads;
}

bool uses_digit_immediate(unsigned op, unsigned cnt) {
  return op == OP_LDI || op == OP_SHLI || op == OP_SHRI || cnt == CNT_DC_IMM;
}

bool undefined_encoding(const Fields& fields) {
  const bool double_shift_same = (fields.op == OP_SLD || fields.op == OP_SRD) && fields.rd == fields.rs;
  return fields.op >= OP_COUNT || fields.cnt >= CNT_COUNT || fields.next >= NEXT_COUNT ||
         fields.cond >= COND_COUNT || fields.rsvd != 0 || double_shift_same;
}

// Whether the operation writes the flags C, Z and N (NOP and the display writes do not).
bool updates_flags(unsigned op) { return op != OP_NOP && op != OP_DSPS && op != OP_DSPD; }

}  // namespace

SeqModel::SeqModel(int digits)
    : digits_(digits),
      digit_mask_(digits >= 16 ? ~uint64_t{0} : ((uint64_t{1} << (kDigitBits * digits)) - 1)),
      program_{},
      state_{},
      step_pending_(false),
      completed_(0) {
  state_.regs.fill(0);
  reset();
}

void SeqModel::reset() {
  state_.pc = 0;
  state_.c = false;
  state_.z = false;
  state_.n = false;
  state_.sign = kSignPositive;
  state_.x = 0;
  state_.lc = 0;
  state_.dc = 0;
  state_.stack.clear();
  state_.running = false;
  state_.cause = 0;
  state_.key_avail = false;
  state_.key_code = 0;
  state_.key_overrun = false;
  state_.display = kDisplayBlank;
  step_pending_ = false;
}

void SeqModel::write_program(unsigned addr, uint32_t word) { program_[addr & kPcMask] = word; }

void SeqModel::write_reg(unsigned idx, uint64_t value) { state_.regs[idx & REG_MASK] = value & digit_mask_; }

uint64_t SeqModel::read_reg(unsigned idx) const { return state_.regs[idx & REG_MASK]; }

void SeqModel::start(unsigned entry) {
  if (state_.running) return;
  state_.pc = entry & kPcMask;
  state_.cause = 0;
  state_.stack.clear();
  // START's accepting edge drops a key accepted before it (a key accepted at that edge is
  // the caller's key_arrive() after start()).
  state_.key_avail = false;
  state_.running = true;
  step_pending_ = false;
}

void SeqModel::cont() {
  if (state_.running) return;
  state_.running = true;
  step_pending_ = false;
}

void SeqModel::step() {
  if (state_.running) return;
  state_.running = true;
  step_pending_ = true;
}

void SeqModel::stop() {
  if (!state_.running) return;
  state_.running = false;
  state_.cause |= CAUSE_STOPPED;
  step_pending_ = false;
}

void SeqModel::clear_causes(unsigned mask) {
  state_.cause &= ~mask & (CAUSE_DONE | CAUSE_INVALID | CAUSE_DIV_ZERO | CAUSE_BAD_OPCODE | CAUSE_STOPPED);
  if (mask & CLEAR_KEY_OVERRUN) state_.key_overrun = false;
}

void SeqModel::key_arrive(unsigned code) {
  if (state_.key_avail) state_.key_overrun = true;
  state_.key_avail = true;
  state_.key_code = code & kDigitMask;
}

bool SeqModel::execute() {
  if (!state_.running) return false;
  SeqState& st = state_;
  const Fields fields = decode(program_[st.pc]);
  const unsigned pc_next = (st.pc + 1) & kPcMask;
  const uint64_t rd_value = st.regs[fields.rd];
  const uint64_t rs_value = st.regs[fields.rs];
  const unsigned digit_imm = fields.imm & kDigitMask;

  auto halt_with = [&](unsigned cause_bit) {
    st.running = false;
    st.cause |= cause_bit;
    step_pending_ = false;
    return false;
  };

  if (undefined_encoding(fields)) return halt_with(CAUSE_BAD_OPCODE);

  const bool bad_operand = (reads_rd(fields.op) && !is_bcd(rd_value, digits_)) ||
                           (reads_rs(fields.op, fields.cnt) && !is_bcd(rs_value, digits_)) ||
                           (uses_digit_immediate(fields.op, fields.cnt) && digit_imm > kMaxBcdDigit);

  // Data operation, computed into locals so that a fault can drop it.
  uint64_t new_rd = rd_value;
  uint64_t new_rs = rs_value;
  bool write_rd = false;
  bool write_rs = false;
  unsigned new_x = st.x;
  bool new_c = st.c;
  bool new_z = st.z;
  bool new_n = st.n;
  unsigned new_sign = st.sign;
  bool take_key = false;
  bool write_display = false;
  uint16_t new_display = st.display;

  auto set_logic_flags = [&](uint64_t value) {
    new_c = false;
    new_z = (value & digit_mask_) == 0;
    new_n = false;
  };
  auto shift_in = [&](unsigned op) -> unsigned {
    switch (op) {
      case OP_SHLD:
      case OP_SHRD:
        return st.dc;
      case OP_SHLX:
      case OP_SHRX:
        return st.x;
      case OP_SHLI:
      case OP_SHRI:
        return digit_imm;
      default:
        return 0;
    }
  };

  switch (fields.op) {
    case OP_NOP:
      break;
    case OP_ADD:
    case OP_SUB:
    case OP_CMP:
    case OP_ADDX:
    case OP_SUBX: {
      const AluOp alu_op = fields.op == OP_ADD    ? AluOp::Add
                           : fields.op == OP_ADDX ? AluOp::AddX
                           : fields.op == OP_SUBX ? AluOp::SubX
                                                  : AluOp::Sub;
      const AluResult res = alu_eval(alu_op, digits_, rd_value, rs_value, st.x, 0);
      new_c = (fields.op == OP_ADD || fields.op == OP_ADDX) && res.carry;
      new_z = res.zero;
      new_n = (fields.op == OP_SUB || fields.op == OP_CMP || fields.op == OP_SUBX) && res.negative;
      new_sign = res.sign;
      if (fields.op == OP_ADD || fields.op == OP_SUB || fields.op == OP_ADDX ||
          (fields.op == OP_SUBX && !res.negative)) {
        new_rd = res.result;
        write_rd = true;
      }
      if (fields.op == OP_ADDX || (fields.op == OP_SUBX && !res.negative)) new_x = res.x;
      break;
    }
    case OP_NINE:
    case OP_TEN:
    case OP_MOV:
    case OP_TST: {
      const AluOp alu_op = fields.op == OP_NINE ? AluOp::Nines : fields.op == OP_TEN ? AluOp::Tens : AluOp::Pass;
      const AluResult res = alu_eval(alu_op, digits_, rd_value, rs_value, st.x, 0);
      set_logic_flags(res.result);
      if (fields.op != OP_TST) {
        new_rd = res.result;
        write_rd = true;
      }
      break;
    }
    case OP_LDI:
      new_rd = digit_imm;
      write_rd = true;
      set_logic_flags(new_rd);
      break;
    case OP_CLR:
      new_rd = 0;
      write_rd = true;
      new_x = 0;
      set_logic_flags(0);
      break;
    case OP_SHL0:
    case OP_SHLD:
    case OP_SHLX:
    case OP_SHLI:
    case OP_SHR0:
    case OP_SHRD:
    case OP_SHRX:
    case OP_SHRI: {
      const bool left = fields.op <= OP_SHLI;
      const AluResult res =
          alu_eval(left ? AluOp::Shl : AluOp::Shr, digits_, rd_value, rs_value, st.x, shift_in(fields.op));
      new_rd = res.result;
      write_rd = true;
      new_x = left ? digit_of(rs_value, digits_ - 1) : digit_of(rs_value, 0);
      set_logic_flags(new_rd);
      break;
    }
    case OP_SLD:
      // {X, rd, rs} <- {rd, rs, DC}
      new_x = digit_of(rd_value, digits_ - 1);
      new_rd = ((rd_value << kDigitBits) | digit_of(rs_value, digits_ - 1)) & digit_mask_;
      new_rs = ((rs_value << kDigitBits) | st.dc) & digit_mask_;
      write_rd = true;
      write_rs = true;
      set_logic_flags(new_rd);
      break;
    case OP_SRD:
      // {rd, rs} <- {X, rd, rs} >> 1 digit
      new_rd = (rd_value >> kDigitBits) | (uint64_t{st.x} << (kDigitBits * (digits_ - 1)));
      new_rs = (rs_value >> kDigitBits) | (uint64_t{digit_of(rd_value, 0)} << (kDigitBits * (digits_ - 1)));
      new_x = 0;
      write_rd = true;
      write_rs = true;
      set_logic_flags(new_rd);
      break;
    case OP_KEY:
      new_rd = bcd_from_uint(st.key_code, kKeyDigits) & digit_mask_;
      write_rd = true;
      take_key = true;
      set_logic_flags(new_rd);
      break;
    case OP_DSPS:
    case OP_DSPD: {
      uint16_t codes = 0;
      for (unsigned i = 0; i < kDisplayDigits; ++i) {
        unsigned code = static_cast<int>(i) < digits_ ? digit_of(rs_value, static_cast<int>(i)) : 0;
        if (fields.op == OP_DSPS && i == kDisplaySignDigit) code = st.sign;
        if ((fields.imm >> i) & 1u) code = kBlankCode;
        codes = static_cast<uint16_t>(codes | (code << (kDigitBits * i)));
      }
      new_display = codes;
      write_display = true;
      break;
    }
    default:
      break;
  }

  // Counter operation: DC_INC_NN counts from this instruction's own N, but its own DCZ/DCNZ
  // test sees DC unchanged.
  unsigned new_lc = st.lc;
  unsigned new_dc = st.dc;
  unsigned dc_for_condition = st.dc;
  const unsigned lc_decremented = st.lc == 0 ? 0 : st.lc - 1;
  const unsigned dc_incremented = (st.dc + 1) % kDecimalBase;
  const unsigned dc_decremented = (st.dc + kDecimalBase - 1) % kDecimalBase;
  switch (fields.cnt) {
    case CNT_LC_DIGITS:
      new_lc = static_cast<unsigned>(digits_);
      break;
    case CNT_LC_DEC:
      new_lc = lc_decremented;
      break;
    case CNT_LC_IMM:
      new_lc = fields.imm & kLcMask;
      break;
    case CNT_DC_CLEAR:
      new_dc = 0;
      break;
    case CNT_DC_RS0:
      new_dc = digit_of(rs_value, 0);
      break;
    case CNT_DC_RS1:
      new_dc = digit_of(rs_value, 1);
      break;
    case CNT_DC_INC:
      new_dc = dc_incremented;
      break;
    case CNT_DC_DEC:
      new_dc = dc_decremented;
      break;
    case CNT_DC_INC_NN:
      new_dc = new_n ? st.dc : dc_incremented;
      break;
    case CNT_DC_IMM:
      new_dc = digit_imm;
      break;
    case CNT_LCD_DCCLR:
      new_lc = static_cast<unsigned>(digits_);
      new_dc = 0;
      break;
    case CNT_LCD_DCRS0:
      new_lc = static_cast<unsigned>(digits_);
      new_dc = digit_of(rs_value, 0);
      break;
    case CNT_LCDEC_DCCLR:
      new_lc = lc_decremented;
      new_dc = 0;
      break;
    case CNT_LCDEC_DCRS1:
      new_lc = lc_decremented;
      new_dc = digit_of(rs_value, 1);
      break;
    default:
      break;
  }
  if (fields.cnt != CNT_DC_INC_NN) dc_for_condition = new_dc;

  // Condition: flags and key as the instruction sees them, counters after its own operation.
  bool condition = false;
  switch (fields.cond) {
    case COND_ALWAYS:
      condition = true;
      break;
    case COND_C:
      condition = st.c;
      break;
    case COND_NC:
      condition = !st.c;
      break;
    case COND_Z:
      condition = st.z;
      break;
    case COND_NZ:
      condition = !st.z;
      break;
    case COND_N:
      condition = st.n;
      break;
    case COND_NN:
      condition = !st.n;
      break;
    case COND_LCZ:
      condition = new_lc == 0;
      break;
    case COND_LCNZ:
      condition = new_lc != 0;
      break;
    case COND_DCZ:
      condition = dc_for_condition == 0;
      break;
    case COND_DCNZ:
      condition = dc_for_condition != 0;
      break;
    case COND_KEY:
      condition = st.key_avail;
      break;
    case COND_NKEY:
      condition = !st.key_avail;
      break;
    default:
      break;
  }

  const bool stack_fault = (fields.next == NEXT_CALL && condition && st.stack.size() >= STACK_DEPTH) ||
                           (fields.next == NEXT_RET && condition && st.stack.empty());
  if (stack_fault) return halt_with(CAUSE_BAD_OPCODE);
  if (bad_operand) return halt_with(CAUSE_INVALID);
  if (fields.next == NEXT_TRAP && condition) return halt_with(CAUSE_DIV_ZERO);

  // Commit. SLD/SRD never name one register twice (that encoding is undefined).
  if (write_rd) st.regs[fields.rd] = new_rd & digit_mask_;
  if (write_rs) st.regs[fields.rs] = new_rs & digit_mask_;
  st.x = new_x;
  if (updates_flags(fields.op)) {
    st.c = new_c;
    st.z = new_z;
    st.n = new_n;
  }
  st.sign = new_sign;
  if (take_key) st.key_avail = false;
  if (write_display) st.display = new_display;
  st.lc = new_lc;
  st.dc = new_dc;

  unsigned pc_after = pc_next;
  bool halt = false;
  switch (fields.next) {
    case NEXT_BR:
      if (condition) pc_after = fields.imm;
      break;
    case NEXT_CALL:
      if (condition) {
        st.stack.push_back(pc_next);
        pc_after = fields.imm;
      }
      break;
    case NEXT_RET:
      if (condition) {
        pc_after = st.stack.back();
        st.stack.pop_back();
      }
      break;
    case NEXT_TW:
      if (new_lc == 0) {
        pc_after = pc_next;
      } else if (condition) {
        pc_after = st.pc;
      } else {
        pc_after = fields.imm;
      }
      break;
    case NEXT_HALT:
      halt = condition;
      break;
    default:
      break;
  }
  st.pc = pc_after & kPcMask;
  ++completed_;
  if (halt) {
    st.cause |= CAUSE_DONE;
    st.running = false;
  } else if (step_pending_) {
    st.running = false;
  }
  step_pending_ = false;
  return st.running;
}

unsigned SeqModel::run(unsigned max_instructions) {
  const uint64_t before = completed_;
  unsigned attempts = 0;
  while (state_.running && attempts < max_instructions) {
    execute();
    ++attempts;
  }
  return static_cast<unsigned>(completed_ - before);
}

const SeqState& SeqModel::state() const { return state_; }

uint64_t SeqModel::instructions_completed() const { return completed_; }

}  // namespace pcalc_model
