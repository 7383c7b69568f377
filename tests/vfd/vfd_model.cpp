// Reference model of pundit_vfd (see vfd_model.h): every update reads the state as it was
// before the edge, as the chapter's cycle model says.
#include "vfd_model.h"

#include <algorithm>

#include "vfd_spec.h"

namespace pvfd_tb {

namespace {
bool is_blank_code(unsigned code) {
  return (code >= 0x0A && code <= 0x0D) || code == CHAR_BLANK || code == 0x1F;
}
}  // namespace

uint32_t decoded_anodes(uint32_t entry) {
  if (entry & ENTRY_RAW) return entry & ANODE_MASK;
  uint32_t anodes = CHAR_TABLE[entry & ENTRY_CHAR_MASK].segments;
  if (entry & ENTRY_DP) anodes |= ANODE_DP;
  if (entry & ENTRY_COMMA) anodes |= ANODE_COMMA;
  return anodes;
}

bool lzb_passable(uint32_t entry) {
  if (entry & (ENTRY_RAW | ENTRY_DP)) return false;
  const unsigned code = entry & ENTRY_CHAR_MASK;
  return code == CHAR_ZERO || code == CHAR_MINUS || is_blank_code(code);
}

std::vector<uint32_t> patterns_of(const std::vector<uint32_t>& entries, bool lzb_en) {
  const size_t grids = entries.size();
  std::vector<uint32_t> patterns(grids, 0);
  // Walk from the most significant grid: the run of passable entries so far.
  bool run_passable = true;
  for (size_t k = grids; k-- > 0;) {
    const uint32_t entry = entries[k];
    const bool zero = !(entry & (ENTRY_RAW | ENTRY_DP)) && (entry & ENTRY_CHAR_MASK) == CHAR_ZERO;
    const bool blanked = lzb_en && k != 0 && zero && run_passable;
    patterns[k] = blanked ? 0 : decoded_anodes(entry);
    run_passable = run_passable && lzb_passable(entry);
  }
  return patterns;
}

VfdModel::VfdModel(int grids) : grids_(grids) { reset(); }

void VfdModel::reset() {
  scan_en_ = lzb_en_ = fil_en_ = false;
  irq_en_ = causes_ = 0;
  prescale_ = PRESCALE_RESET;
  slot_len_ = SLOT_LEN_RESET;
  blank_len_ = BLANK_LEN_RESET;
  bright_ = BRIGHT_RESET;
  fil_half_ = FIL_HALF_RESET;
  fil_dead_ = FIL_DEAD_RESET;
  active_prescale_ = prescale_;
  active_slot_ = slot_len_;
  active_blank_ = blank_len_;
  active_bright_ = bright_;
  active_lzb_ = false;
  for (auto& bank : banks_) bank.assign(static_cast<size_t>(grids_), ENTRY_RESET);
  front_ = 0;
  pending_ = false;
  run_ = false;
  pre_ = tick_ = 0;
  slot_ = 0;
  pattern_q_ = 0;
  frun_ = false;
  fcount_ = 0;
  fil_half_active_ = FIL_HALF_RESET;
  fil_dead_active_ = FIL_DEAD_RESET;
  irq_ = ack_ = err_ = false;
  dat_ = 0;
}

uint32_t VfdModel::active_on() const {
  return std::min(active_bright_, active_slot_ - active_blank_);
}

bool VfdModel::frame_last() const {
  return run_ && pre_ == active_prescale_ && tick_ == active_slot_ - 1 &&
         slot_ == static_cast<unsigned>(grids_ - 1);
}

bool VfdModel::boundary() const { return !run_ || !scan_en_ || frame_last(); }

std::vector<uint32_t> VfdModel::front_patterns() const {
  return patterns_of(banks_[front_], active_lzb_);
}

bool VfdModel::refused(bool we, uint32_t byte_addr, uint32_t sel, uint32_t data) const {
  const uint32_t addr = byte_addr & ADDR_WINDOW_MASK & ~3u;
  const uint32_t grids = static_cast<uint32_t>(grids_);
  const bool back = addr >= ADDR_BACK && addr < ADDR_BACK + 4 * grids;
  const bool front = addr >= ADDR_FRONT && addr < ADDR_FRONT + 4 * grids;
  const bool mapped = back || front || addr == ADDR_CTRL || addr == ADDR_STATUS ||
                      addr == ADDR_COMMAND || addr == ADDR_IRQ_EN || addr == ADDR_IRQ_CAUSE ||
                      addr == ADDR_PRESCALE || addr == ADDR_SLOT || addr == ADDR_BRIGHT ||
                      addr == ADDR_FIL_CTRL || addr == ADDR_FIL_TIME;
  if (!mapped) return true;
  if (!we) return false;
  if ((sel & SEL_ALL) != SEL_ALL) return true;
  if (addr == ADDR_STATUS || front) return true;
  if (back && pending_) return true;
  if (addr == ADDR_COMMAND && (data & COMMAND_SWAP) && pending_) return true;
  if (addr == ADDR_PRESCALE && (data & PRESCALE_MASK) == 0) return true;
  if (addr == ADDR_SLOT) {
    const uint32_t slot = data & SLOT_FIELD_MASK;
    const uint32_t blank = (data >> SLOT_BLANK_LSB) & SLOT_FIELD_MASK;
    if (blank == 0 || slot < blank + ON_STEPS_MIN) return true;
  }
  if (addr == ADDR_FIL_TIME) {
    const uint32_t half = data & FIL_FIELD_MASK;
    const uint32_t dead = (data >> FIL_DEAD_LSB) & FIL_FIELD_MASK;
    if (dead == 0 || dead >= half) return true;
  }
  return false;
}

uint32_t VfdModel::read_value(uint32_t byte_addr) const {
  const uint32_t addr = byte_addr & ADDR_WINDOW_MASK & ~3u;
  const uint32_t grids = static_cast<uint32_t>(grids_);
  if (addr >= ADDR_BACK && addr < ADDR_BACK + 4 * grids)
    return banks_[front_ ^ 1][(addr - ADDR_BACK) / 4];
  if (addr >= ADDR_FRONT && addr < ADDR_FRONT + 4 * grids)
    return banks_[front_][(addr - ADDR_FRONT) / 4];
  switch (addr) {
    case ADDR_CTRL:
      return (scan_en_ ? CTRL_SCAN_EN : 0) | (lzb_en_ ? CTRL_LZB_EN : 0);
    case ADDR_STATUS:
      return (pending_ ? STATUS_SWAP_PENDING : 0) | (front_ ? STATUS_FRONT : 0) |
             (run_ ? STATUS_SCANNING : 0) | (frun_ ? STATUS_FIL_RUNNING : 0) |
             ((run_ ? slot_ : 0) << STATUS_GRID_LSB) | (grids << STATUS_GRIDS_LSB);
    case ADDR_IRQ_EN:
      return irq_en_;
    case ADDR_IRQ_CAUSE:
      return causes_;
    case ADDR_PRESCALE:
      return prescale_;
    case ADDR_SLOT:
      return slot_len_ | (blank_len_ << SLOT_BLANK_LSB);
    case ADDR_BRIGHT:
      return bright_;
    case ADDR_FIL_CTRL:
      return fil_en_ ? FIL_EN : 0;
    case ADDR_FIL_TIME:
      return fil_half_ | (fil_dead_ << FIL_DEAD_LSB);
    default:
      return 0;  // COMMAND reads 0
  }
}

void VfdModel::host_access(const PortsIn& in, bool& swap_cmd, uint32_t& cause_clear) {
  const uint32_t addr = in.byte_addr & ADDR_WINDOW_MASK & ~3u;
  const uint32_t data = in.data;
  if (addr >= ADDR_BACK && addr < ADDR_BACK + 4 * static_cast<uint32_t>(grids_)) {
    banks_[front_ ^ 1][(addr - ADDR_BACK) / 4] = data & ENTRY_STORED_MASK;
    return;
  }
  switch (addr) {
    case ADDR_CTRL:
      scan_en_ = data & CTRL_SCAN_EN;
      lzb_en_ = data & CTRL_LZB_EN;
      break;
    case ADDR_COMMAND:
      swap_cmd = data & COMMAND_SWAP;
      break;
    case ADDR_IRQ_EN:
      irq_en_ = data & CAUSE_MASK;
      break;
    case ADDR_IRQ_CAUSE:
      cause_clear = data & CAUSE_MASK;
      break;
    case ADDR_PRESCALE:
      prescale_ = data & PRESCALE_MASK;
      break;
    case ADDR_SLOT:
      slot_len_ = data & SLOT_FIELD_MASK;
      blank_len_ = (data >> SLOT_BLANK_LSB) & SLOT_FIELD_MASK;
      break;
    case ADDR_BRIGHT:
      bright_ = data & BRIGHT_MASK;
      break;
    case ADDR_FIL_CTRL:
      fil_en_ = data & FIL_EN;
      break;
    case ADDR_FIL_TIME:
      fil_half_ = data & FIL_FIELD_MASK;
      fil_dead_ = (data >> FIL_DEAD_LSB) & FIL_FIELD_MASK;
      break;
    default:
      break;
  }
}

void VfdModel::edge(const PortsIn& in) {
  if (in.rst) {
    reset();
    return;
  }
  // Everything below reads the state before the edge.
  const bool req = in.cyc && in.stb && !ack_ && !err_;
  const bool refuse = req && refused(in.we, in.byte_addr, in.sel, in.data);
  const uint32_t rdata = (req && !in.we && !refuse) ? read_value(in.byte_addr) : 0;
  const bool at_boundary = boundary();
  const bool last = frame_last();
  const bool frame_start = scan_en_ && (!run_ || last);
  const bool swap = at_boundary && pending_;
  const bool pattern_load = run_ && pre_ == 0 && tick_ == 0;
  const uint32_t pattern_next = pattern_load ? front_patterns()[slot_] : pattern_q_;
  const bool fil_last = frun_ && fcount_ == 2 * fil_half_active_ - 1;
  const bool period_start = fil_en_ && (!frun_ || fil_last);
  const bool irq_next = (causes_ & irq_en_) != 0;
  const bool scan_en_before = scan_en_;
  const bool fil_en_before = fil_en_;
  const uint32_t fil_half_before = fil_half_, fil_dead_before = fil_dead_;

  // Front end.
  if (req) {
    ack_ = !refuse;
    err_ = refuse;
    dat_ = rdata;
  } else {
    ack_ = err_ = false;
  }

  // Active copies from the register copies as they were before the edge.
  const uint32_t p_active = active_prescale_, s_active = active_slot_;
  if (at_boundary) {
    active_prescale_ = prescale_;
    active_slot_ = slot_len_;
    active_blank_ = blank_len_;
    active_bright_ = bright_;
    active_lzb_ = lzb_en_;
  }

  // Host access at its accepting edge.
  bool swap_cmd = false;
  uint32_t cause_clear = 0;
  if (req && !refuse && in.we) host_access(in, swap_cmd, cause_clear);

  // Bank swap, pending flag, causes.
  uint32_t cause_set = 0;
  if (swap) {
    front_ ^= 1;
    pending_ = false;
    cause_set |= CAUSE_SWAP;
  }
  if (swap_cmd) pending_ = true;
  if (frame_start) cause_set |= CAUSE_FRAME;
  causes_ = (causes_ & ~cause_clear) | cause_set;

  // Scanner.
  pattern_q_ = pattern_next;
  if (frame_start) {
    run_ = true;
    pre_ = tick_ = 0;
    slot_ = 0;
  } else if (!scan_en_before) {
    run_ = false;
    pre_ = tick_ = 0;
    slot_ = 0;
  } else if (run_) {
    if (pre_ == p_active) {
      pre_ = 0;
      if (tick_ == s_active - 1) {
        tick_ = 0;
        ++slot_;
      } else {
        ++tick_;
      }
    } else {
      ++pre_;
    }
  }

  // Filament.
  if (period_start) {
    frun_ = true;
    fcount_ = 0;
    fil_half_active_ = fil_half_before;
    fil_dead_active_ = fil_dead_before;
  } else if (!fil_en_before) {
    frun_ = false;
    fcount_ = 0;
  } else {
    ++fcount_;
  }

  irq_ = irq_next;
}

PortsOut VfdModel::outputs() const {
  PortsOut out;
  const uint32_t on = active_on();
  const bool lit = run_ && tick_ >= active_blank_ && tick_ < active_blank_ + on;
  out.grid = lit ? (1u << slot_) : 0;
  out.anode = lit ? pattern_q_ : 0;
  out.fil_a = frun_ && fcount_ >= fil_dead_active_ && fcount_ < fil_half_active_;
  out.fil_b = frun_ && fcount_ >= fil_half_active_ + fil_dead_active_ &&
              fcount_ < 2 * fil_half_active_;
  out.irq = irq_;
  out.ack = ack_;
  out.err = err_;
  out.data = dat_;
  return out;
}

}  // namespace pvfd_tb
