// Reference model of pundit_drum (see drum_model.h). Every rule reads the state of the
// clock before the edge and the whole state updates together, as the chapter's cycle model.
#include "drum_model.h"

#include <algorithm>

namespace pdrum_tb {

int popcount(uint32_t value) {
  int total = 0;
  for (; value != 0; value &= value - 1) ++total;
  return total;
}

void SensorModel::edge(bool input, uint32_t width) {
  const uint32_t hold = width == 0 ? 1 : width;
  const bool sync_before = sync;
  sync = meta;
  meta = input;
  if (sync_before == level) {
    count = 0;
    rise = false;
  } else if (count + 1 >= hold) {
    level = sync_before;
    count = 0;
    rise = sync_before;
  } else {
    ++count;
    rise = false;
  }
}

DrumModel::DrumModel(int columns) : columns_(columns), timers_(columns) { reset(); }

void DrumModel::reset() {
  ack_ = err_ = false;
  dat_ = 0;
  running_ = irq_ = false;
  irq_en_ = causes_ = 0;
  positions_ = POSITIONS_RESET;
  max_simul_ = MAX_SIMUL_RESET;
  tp_width_ = rp_width_ = FILTER_RESET_FIELD;
  delay_ = DELAY_RESET;
  on_time_ = ON_TIME_RESET;
  feed_time_ = FEED_TIME_RESET;
  spinup_time_ = SPINUP_TIME_RESET;
  stall_time_ = STALL_TIME_RESET;
  idle_time_ = IDLE_TIME_RESET;
  min_interval_ = MIN_INTERVAL_RESET;
  max_interval_ = MAX_INTERVAL_RESET;
  sync_fault_ = SYNC_NONE;
  for (unsigned b = 0; b < NUM_BANKS; ++b) {
    entries_[b].assign(columns_, ENTRY_NO_PRINT);
    red_[b] = false;
    role_[b] = BANK_FREE;
  }
  next_ = print_bank_ = 0;
  tp_.clear();
  rp_.clear();
  synced_ = tp_event_ = rev_start_ = sync_err_ = seen_ = checked_ = false;
  sync_kind_ = SYNC_NONE;
  count_ = tp_pos_ = 0;
  gap_ = 0;
  pick_ = false;
  pick_pos_ = todo_ = 0;
  for (auto& timer : timers_) timer = TimerModel{};
  state_ = SEQ_STOPPED;
  seq_count_ = 0;
  revs_ = 0;
  events_ = EdgeEvents{};
}

bool DrumModel::motor() const {
  return state_ == SEQ_SPINUP || state_ == SEQ_READY || state_ == SEQ_ARMED ||
         state_ == SEQ_PRINT || state_ == SEQ_FEED;
}

uint32_t DrumModel::busy_mask() const {
  uint32_t mask = 0;
  for (int k = 0; k < columns_; ++k)
    if (timers_[k].busy()) mask |= 1u << k;
  return mask;
}

bool DrumModel::idle() const { return todo_ == 0 && busy_mask() == 0; }

bool DrumModel::stall_now() const {
  return motor() && !tp_.rise && gap_ == static_cast<uint64_t>(stall_time_) - 1;
}

bool DrumModel::stop_now() const {
  return state_ != SEQ_STOPPED && (!running_ || stall_now());
}

bool DrumModel::at_speed() const {
  return state_ == SEQ_READY || state_ == SEQ_ARMED || state_ == SEQ_PRINT ||
         state_ == SEQ_FEED;
}

bool DrumModel::checking() const { return synced_ && at_speed() && seen_; }

bool DrumModel::short_window() const {
  return gap_ + 1 < static_cast<uint64_t>(min_interval_);
}

bool DrumModel::interval_pair_ok() const {
  return static_cast<uint64_t>(max_interval_) < 2 * static_cast<uint64_t>(min_interval_);
}

unsigned DrumModel::kind_now(int* matched) const {
  const bool tp = tp_.rise, rp = rp_.rise;
  const bool check = checking();
  const bool count_fault = rp && synced_ && count_ != positions_;
  const bool extra_fault = tp && !rp && count_ == positions_;
  const bool short_fault = check && tp && gap_ + 1 < min_interval_;
  const bool long_fault = check && !tp && !stall_now() && gap_ + 1 >= max_interval_;
  if (matched) *matched = count_fault + extra_fault + short_fault + long_fault;
  if (count_fault) return SYNC_COUNT;
  if (extra_fault) return SYNC_EXTRA;
  if (short_fault) return SYNC_SHORT;
  if (long_fault) return SYNC_LONG;
  return SYNC_NONE;
}

bool DrumModel::mapped(uint32_t byte_addr) const {
  const uint32_t addr = byte_addr & ADDR_WINDOW_MASK & ~3u;
  if (addr <= ADDR_MAX_INTERVAL) return true;
  if (addr == addr_attr(0) || addr == addr_attr(1)) return true;
  for (unsigned b = 0; b < NUM_BANKS; ++b)
    if (addr >= addr_entry(b, 0) && addr < addr_entry(b, columns_)) return true;
  return false;
}

bool DrumModel::bank_bad(unsigned bank) const {
  for (int k = 0; k < columns_; ++k) {
    const uint32_t entry = entries_[bank][k];
    if ((entry & ENTRY_PRINT) && (entry & ENTRY_POS_MASK) >= positions_) return true;
  }
  return false;
}

bool DrumModel::refused(bool we, uint32_t byte_addr, uint32_t sel, uint32_t data) const {
  return refused_rule(we, byte_addr, sel, data, stop_now());
}

bool DrumModel::refused_without_stop(uint32_t byte_addr, uint32_t sel, uint32_t data) const {
  return refused_rule(true, byte_addr, sel, data, false);
}

bool DrumModel::refused_rule(bool we, uint32_t byte_addr, uint32_t sel, uint32_t data,
                             bool stopping) const {
  const uint32_t addr = byte_addr & ADDR_WINDOW_MASK & ~3u;
  if (!mapped(addr)) return true;
  if (!we) return false;
  if ((sel & SEL_ALL) != SEL_ALL) return true;
  const bool any_busy = role_[0] != BANK_FREE || role_[1] != BANK_FREE;
  switch (addr) {
    case ADDR_STATUS:
    case ADDR_PARAMS:
      return true;
    case ADDR_COMMAND: {
      const bool start = data & CMD_START, stop = data & CMD_STOP, queue = data & CMD_QUEUE;
      const unsigned bank = (data >> CMD_BANK_LSB) & 1u;
      if (start && stop) return true;
      if (stop && queue) return true;
      // START only with interval checks that find every missing and extra pulse.
      if (start && !interval_pair_ok()) return true;
      if (queue && (role_[bank] != BANK_FREE || bank_bad(bank) || stopping)) return true;
      return false;
    }
    case ADDR_IRQ_EN:
    case ADDR_IRQ_CAUSE:
      return false;
    default:
      break;
  }
  if ((addr >= ADDR_POSITIONS && addr <= ADDR_IDLE_TIME) || addr == ADDR_MIN_INTERVAL ||
      addr == ADDR_MAX_INTERVAL) {
    if (running_) return true;
    switch (addr) {
      case ADDR_POSITIONS: {
        const uint32_t value = data & POSITIONS_MASK;
        return any_busy || value < POSITIONS_MIN || value > POSITIONS_MAX;
      }
      case ADDR_MAX_SIMUL:
        return (data & MAX_SIMUL_MASK) < MAX_SIMUL_MIN;
      case ADDR_FILTER:
        return (data & FILTER_FIELD_MASK) == 0 || ((data >> FILTER_RP_LSB) & FILTER_FIELD_MASK) == 0;
      case ADDR_DELAY:
        return (data & DELAY_MASK) < DELAY_MIN;
      case ADDR_ON_TIME:
        return (data & ON_TIME_MASK) == 0;
      case ADDR_FEED_TIME:
      case ADDR_SPINUP_TIME:
      case ADDR_STALL_TIME:
        return (data & LONG_TIME_MASK) == 0;
      case ADDR_IDLE_TIME:
        return (data & IDLE_TIME_MASK) == 0;
      case ADDR_MIN_INTERVAL:
      case ADDR_MAX_INTERVAL:
        return (data & INTERVAL_MASK) == 0;
      default:
        return true;
    }
  }
  if (addr == addr_attr(0) || addr == addr_attr(1)) return role_[(addr - ADDR_ATTR) / 4] != BANK_FREE;
  const unsigned bank = addr >= ADDR_BANK1 ? 1 : 0;
  return role_[bank] != BANK_FREE;
}

uint32_t DrumModel::status_word() const {
  return (running_ ? STATUS_RUNNING : 0) | (synced_ ? STATUS_SYNCED : 0) |
         (tp_.level ? STATUS_TP_LEVEL : 0) | (rp_.level ? STATUS_RP_LEVEL : 0) |
         (state_ << STATUS_STATE_LSB) | (next_ ? STATUS_NEXT : 0) |
         (role_[0] << STATUS_BANK0_LSB) | (role_[1] << STATUS_BANK1_LSB) |
         (sync_fault_ << STATUS_SYNC_FAULT_LSB) |
         (count_ << STATUS_TP_COUNT_LSB) | (revs_ << STATUS_LINE_REVS_LSB);
}

uint32_t DrumModel::read_value(uint32_t byte_addr) const {
  const uint32_t addr = byte_addr & ADDR_WINDOW_MASK & ~3u;
  if (!mapped(addr)) return 0;
  switch (addr) {
    case ADDR_STATUS:
      return status_word();
    case ADDR_COMMAND:
      return 0;
    case ADDR_IRQ_EN:
      return irq_en_;
    case ADDR_IRQ_CAUSE:
      return causes_;
    case ADDR_POSITIONS:
      return positions_;
    case ADDR_MAX_SIMUL:
      return max_simul_;
    case ADDR_FILTER:
      return tp_width_ | (rp_width_ << FILTER_RP_LSB);
    case ADDR_DELAY:
      return delay_;
    case ADDR_ON_TIME:
      return on_time_;
    case ADDR_FEED_TIME:
      return feed_time_;
    case ADDR_SPINUP_TIME:
      return spinup_time_;
    case ADDR_STALL_TIME:
      return stall_time_;
    case ADDR_IDLE_TIME:
      return idle_time_;
    case ADDR_PARAMS:
      return static_cast<uint32_t>(columns_);
    case ADDR_MIN_INTERVAL:
      return min_interval_;
    case ADDR_MAX_INTERVAL:
      return max_interval_;
    default:
      break;
  }
  if (addr == addr_attr(0) || addr == addr_attr(1))
    return red_[(addr - ADDR_ATTR) / 4] ? ATTR_RED : 0;
  const unsigned bank = addr >= ADDR_BANK1 ? 1 : 0;
  return entries_[bank][(addr - addr_entry(bank, 0)) / 4];
}

uint32_t DrumModel::select_columns(uint32_t match, uint32_t busy) const {
  int room = static_cast<int>(max_simul_) - popcount(busy);
  uint32_t chosen = 0;
  for (int k = 0; k < columns_ && room > 0; ++k)
    if (match & (1u << k)) {
      chosen |= 1u << k;
      --room;
    }
  return chosen;
}

PortsOut DrumModel::outputs() const {
  PortsOut out;
  for (int k = 0; k < columns_; ++k)
    if (timers_[k].hammer(delay_, on_time_)) out.hammer |= 1u << k;
  out.motor = motor();
  out.feed = state_ == SEQ_FEED;
  out.color = (state_ == SEQ_ARMED || state_ == SEQ_PRINT) && red_[print_bank_];
  out.irq = irq_;
  out.ack = ack_;
  out.err = err_;
  out.data = dat_;
  return out;
}

void DrumModel::edge(const PortsIn& in) {
  if (in.rst) {
    reset();
    return;
  }
  EdgeEvents ev;
  // Everything below reads the clock before the edge.
  const bool motor_on = motor();
  const bool tp = tp_.rise, rp = rp_.rise;
  const bool stall = stall_now();
  const uint32_t addr = in.byte_addr & ADDR_WINDOW_MASK & ~3u;
  const bool req = in.cyc && in.stb && !ack_ && !err_;
  const bool refuse = req && refused(in.we, addr, in.sel, in.data);
  const bool act = req && !refuse;
  const bool write = act && in.we;
  const bool cmd = write && addr == ADDR_COMMAND;
  const bool cmd_start = cmd && (in.data & CMD_START);
  const bool cmd_stop = cmd && (in.data & CMD_STOP);
  const bool cmd_queue = cmd && (in.data & CMD_QUEUE);
  const unsigned cmd_bank = (in.data >> CMD_BANK_LSB) & 1u;
  const bool pending = role_[0] == BANK_QUEUED || role_[1] == BANK_QUEUED;
  const bool stop = stop_now();
  const bool idle_now = idle();
  const bool short_window_now = short_window();
  const bool line_abort = state_ == SEQ_PRINT && (stop || sync_err_);
  int kinds_matched = 0;
  const unsigned kind = kind_now(&kinds_matched);
  const bool checking_now = checking();
  const uint32_t busy = busy_mask();
  const unsigned state_before = state_;
  const uint32_t todo_before = todo_;
  const bool pick_before = pick_;
  const uint32_t hammer_before = outputs().hammer;
  const bool queue_refused_stop = req && refuse && in.we && addr == ADDR_COMMAND &&
                                  (in.data & CMD_QUEUE) && stop &&
                                  !refused_without_stop(addr, in.sel, in.data);

  // Line sequencer, first matching rule.
  unsigned next_state = state_;
  uint64_t next_count = seq_count_;
  uint32_t next_revs = revs_;
  bool arm = false, release = false, flush = false, line_start = false, line_done = false;
  if (stop) {
    next_state = SEQ_STOPPED;
    flush = true;
  } else if (state_ == SEQ_STOPPED) {
    if (running_) next_state = SEQ_IDLE;
  } else if (state_ == SEQ_IDLE) {
    if (pending) {
      next_state = SEQ_SPINUP;
      next_count = 0;
    }
  } else if (state_ == SEQ_SPINUP) {
    if (seq_count_ == static_cast<uint64_t>(spinup_time_) - 1) {
      next_state = SEQ_READY;
      next_count = 0;
    } else {
      ++next_count;
    }
  } else if (state_ == SEQ_READY) {
    if (pending) {
      next_state = SEQ_ARMED;
      arm = true;
    } else if (seq_count_ == static_cast<uint64_t>(idle_time_) - 1) {
      next_state = SEQ_IDLE;
    } else {
      ++next_count;
    }
  } else if (state_ == SEQ_ARMED) {
    if (rev_start_) {
      next_state = SEQ_PRINT;
      line_start = true;
      next_revs = 1;
    }
  } else if (state_ == SEQ_PRINT) {
    if (sync_err_) {
      // Cut off: the bank stays PRINTING and the line is struck again from the next
      // rev_start; LINE_REVS holds.
      next_state = SEQ_ARMED;
    } else if (idle_now && !short_window_now) {
      // A timing pulse before short_window falls would show the last one extra: the line
      // ends only once none can.
      next_state = SEQ_FEED;
      next_count = 0;
      release = true;
      line_done = true;
    } else if (rev_start_) {
      next_revs = std::min<uint32_t>(revs_ + 1, LINE_REVS_MAX);
    }
  } else if (state_ == SEQ_FEED) {
    if (seq_count_ == static_cast<uint64_t>(feed_time_) - 1) {
      next_state = SEQ_READY;
      next_count = 0;
    } else {
      ++next_count;
    }
  }

  // Scheduler pick.
  uint32_t match = 0;
  for (int k = 0; k < columns_; ++k)
    if ((todo_ & (1u << k)) && (entries_[print_bank_][k] & ENTRY_POS_MASK) == pick_pos_)
      match |= 1u << k;
  const uint32_t sel =
      pick_ && state_ == SEQ_PRINT && !line_abort ? select_columns(match, busy) : 0;

  // Front end.
  if (req) {
    ack_ = !refuse;
    err_ = refuse;
    dat_ = (!in.we && !refuse) ? read_value(addr) : 0;
  } else {
    ack_ = err_ = false;
  }

  // Registers and interrupts.
  irq_ = (causes_ & irq_en_) != 0;
  uint32_t cause_clear = 0;
  if (write) {
    switch (addr) {
      case ADDR_IRQ_EN:
        irq_en_ = in.data & CAUSE_MASK;
        break;
      case ADDR_IRQ_CAUSE:
        cause_clear = in.data & CAUSE_MASK;
        break;
      case ADDR_POSITIONS:
        positions_ = in.data & POSITIONS_MASK;
        break;
      case ADDR_MAX_SIMUL:
        max_simul_ = in.data & MAX_SIMUL_MASK;
        break;
      case ADDR_FILTER:
        tp_width_ = in.data & FILTER_FIELD_MASK;
        rp_width_ = (in.data >> FILTER_RP_LSB) & FILTER_FIELD_MASK;
        break;
      case ADDR_DELAY:
        delay_ = in.data & DELAY_MASK;
        break;
      case ADDR_ON_TIME:
        on_time_ = in.data & ON_TIME_MASK;
        break;
      case ADDR_FEED_TIME:
        feed_time_ = in.data & LONG_TIME_MASK;
        break;
      case ADDR_SPINUP_TIME:
        spinup_time_ = in.data & LONG_TIME_MASK;
        break;
      case ADDR_STALL_TIME:
        stall_time_ = in.data & LONG_TIME_MASK;
        break;
      case ADDR_IDLE_TIME:
        idle_time_ = in.data & IDLE_TIME_MASK;
        break;
      case ADDR_MIN_INTERVAL:
        min_interval_ = in.data & INTERVAL_MASK;
        break;
      case ADDR_MAX_INTERVAL:
        max_interval_ = in.data & INTERVAL_MASK;
        break;
      default:
        break;
    }
  }
  const uint32_t cause_set = (line_done ? CAUSE_LINE_DONE : 0) | (stall ? CAUSE_STALL : 0) |
                             (sync_err_ ? CAUSE_SYNC : 0);
  causes_ = (causes_ & ~cause_clear) | cause_set;
  if (sync_err_) sync_fault_ = sync_kind_;
  if (cmd_start) running_ = true;
  if (cmd_stop) running_ = false;
  if (stall) running_ = false;

  // Line buffer: host writes, then the roles.
  const bool attr_write = write && (addr == addr_attr(0) || addr == addr_attr(1));
  if (attr_write) red_[(addr - ADDR_ATTR) / 4] = in.data & ATTR_RED;
  if (write && addr >= ADDR_BANK0) {
    const unsigned bank = addr >= ADDR_BANK1 ? 1 : 0;
    entries_[bank][(addr - addr_entry(bank, 0)) / 4] = in.data & ENTRY_STORED_MASK;
  }
  if (flush) {
    role_[0] = role_[1] = BANK_FREE;
  } else {
    if (arm) {
      role_[next_] = BANK_PRINTING;
      print_bank_ = next_;
    }
    if (release) role_[print_bank_] = BANK_FREE;
    if (cmd_queue) role_[cmd_bank] = BANK_QUEUED;
  }
  const bool queued0 = role_[0] == BANK_QUEUED, queued1 = role_[1] == BANK_QUEUED;
  if (queued0 != queued1) next_ = queued1 ? 1 : 0;

  // Scheduler: columns to print and the pulse timers.
  if (line_abort) {
    todo_ = 0;
  } else if (line_start) {
    todo_ = 0;
    for (int k = 0; k < columns_; ++k)
      if (entries_[print_bank_][k] & ENTRY_PRINT) todo_ |= 1u << k;
  } else {
    todo_ &= ~sel;
  }
  const uint64_t last_busy_age = static_cast<uint64_t>(delay_) + on_time_ - 4;
  for (int k = 0; k < columns_; ++k) {
    TimerModel& timer = timers_[k];
    if (line_abort) {
      timer = TimerModel{};
    } else if (sel & (1u << k)) {
      timer.active = true;
      timer.age = 0;
    } else if (timer.active) {
      ++timer.age;
      if (timer.age > last_busy_age) timer = TimerModel{};
    }
  }
  pick_ = tp_event_;
  pick_pos_ = tp_pos_;

  // Tracker.
  const bool tp_event_before = tp_event_, rev_start_before = rev_start_,
             sync_err_before = sync_err_;
  const unsigned sync_kind_before = sync_kind_;
  const uint64_t interval = gap_ + 1;
  const bool seen_before = seen_, synced_before = synced_;
  const bool at_speed_before = at_speed();
  tp_event_ = rev_start_ = sync_err_ = false;
  sync_kind_ = SYNC_NONE;
  if (!motor_on) {
    synced_ = false;
    count_ = 0;
    gap_ = 0;
    seen_ = false;
    checked_ = false;
  } else {
    gap_ = tp ? 0 : gap_ + 1;
    seen_ = seen_ || tp;
    if (kind != SYNC_NONE) {
      sync_err_ = true;
      sync_kind_ = kind;
      synced_ = false;
      count_ = 0;
    } else if (rp) {
      // Only a reset pulse that closes a counted revolution starts one (the pulse that
      // synchronizes could be spurious), and only if every interval of it was checked: begun
      // at speed with a timing pulse seen since the motor started.
      rev_start_ = synced_ && checked_;
      checked_ = at_speed_before && seen_before;
      synced_ = true;
      count_ = tp ? 1 : 0;
      if (tp) {
        tp_event_ = true;
        tp_pos_ = 0;
      }
    } else if (tp) {
      if (synced_) {
        tp_event_ = true;
        tp_pos_ = count_;
      }
      ++count_;
    }
  }

  // Sensors.
  tp_.edge(in.tp, tp_width_);
  rp_.edge(in.rp, rp_width_);

  // Sequencer.
  state_ = next_state;
  seq_count_ = next_count;
  revs_ = next_revs;

  ev.tp_rise = tp;
  ev.rp_rise = rp;
  ev.tp_event = tp_event_before;
  ev.rev_start = rev_start_before;
  ev.sync_err = sync_err_before;
  ev.stall = stall;
  ev.sync_kind = sync_kind_before;
  ev.found = motor_on ? kind : SYNC_NONE;
  ev.kinds_matched = motor_on ? kinds_matched : 0;
  ev.found_synced = synced_before;
  ev.checking = checking_now;
  ev.interval = tp && seen_before && motor_on ? interval : 0;
  ev.stop = stop;
  ev.flush = flush;
  ev.release = release;
  ev.idle = idle_now;
  ev.short_window = short_window_now;
  ev.synchronizing = motor_on && kind == SYNC_NONE && rp && !synced_before;
  ev.state = state_before;
  ev.todo = todo_before;
  ev.busy = busy;
  ev.hammer = hammer_before;
  ev.match = match;
  ev.pick = pick_before && state_before == SEQ_PRINT;
  ev.queue = cmd_queue;
  ev.queue_refused_stop = queue_refused_stop;
  ev.line_start = line_start;
  ev.line_done = line_done;
  ev.line_abort = line_abort;
  ev.arm = arm;
  ev.started = sel;
  ev.accepted = req;
  ev.refused = refuse;
  events_ = ev;
}

}  // namespace pdrum_tb
