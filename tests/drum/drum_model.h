// Clock-by-clock reference model of pundit_drum, written from the specification's drum
// chapter: host port and refusal rules (START only with a complete interval pair), sensor
// filters, tracker with its count and interval checks, line buffer, scheduler with pulse
// timers, line sequencer (lines start at a counted, checked revolution and end once
// short_window falls).
#pragma once
#include <cstdint>
#include <vector>

#include "drum_spec.h"

namespace pdrum_tb {

// The top-level inputs as they stand at a rising edge.
struct PortsIn {
  bool rst = true;
  bool cyc = false;
  bool stb = false;
  bool we = false;
  uint32_t byte_addr = 0;  // wb_adr_i << 2
  uint32_t sel = 0;
  uint32_t data = 0;
  bool tp = false;
  bool rp = false;
};

// The top-level outputs in the clock after an edge.
struct PortsOut {
  uint32_t hammer = 0;
  bool color = false;
  bool feed = false;
  bool motor = false;
  bool irq = false;
  bool ack = false;
  bool err = false;
  uint32_t data = 0;
};

// One sensor: synchronizer then glitch filter.
struct SensorModel {
  bool meta = false, sync = false, level = false, rise = false;
  uint32_t count = 0;
  void clear() { *this = SensorModel{}; }
  void edge(bool input, uint32_t width);
};

// One column's pulse timer: age counts clocks from its start edge.
struct TimerModel {
  bool active = false;
  uint64_t age = 0;
  bool busy() const { return active; }
  bool hammer(uint32_t delay, uint32_t on_time) const {
    return active && age + 3 >= delay && age + 4 <= static_cast<uint64_t>(delay) + on_time;
  }
};

// Events of one edge, for the tests' expectations (taken from the clock before it).
struct EdgeEvents {
  bool tp_rise = false, rp_rise = false;  // filtered edges in that clock
  bool tp_event = false, rev_start = false, sync_err = false, stall = false;
  unsigned sync_kind = SYNC_NONE;  // sync_kind in that clock (with sync_err)
  unsigned found = SYNC_NONE;      // fault found in that clock (sync_err in the next)
  int kinds_matched = 0;           // fault kinds that matched in that clock
  bool found_synced = false;       // the tracker was synchronized in that clock
  bool checking = false;           // interval checks ran in that clock
  uint64_t interval = 0;           // with tp_rise and a pulse seen before: the interval
  bool stop = false;               // the sequencer stops at the edge
  bool line_start = false, line_done = false, line_abort = false, arm = false, flush = false,
       release = false;
  bool idle = false;      // scheduler idle in that clock
  bool short_window = false;   // short_window in that clock
  bool synchronizing = false;  // a reset pulse in that clock synchronized (no rev_start)
  unsigned state = 0;     // sequencer state in that clock
  uint32_t todo = 0;      // columns still to print in that clock
  uint32_t busy = 0;      // busy timers in that clock
  uint32_t hammer = 0;    // hammer_o in that clock
  uint32_t match = 0;     // pick matches in that clock (with a pick)
  bool pick = false;      // a pick in PRINT in that clock
  bool queue = false;     // an accepted QUEUE at the edge
  bool queue_refused_stop = false;  // a QUEUE refused only because the sequencer stops
  uint32_t started = 0;  // columns whose timers start at the edge
  bool accepted = false, refused = false;
};

class DrumModel {
 public:
  explicit DrumModel(int columns);
  void reset();                  // the state a reset edge leaves
  void edge(const PortsIn& in);  // one rising edge
  PortsOut outputs() const;      // outputs in the clock after the last edge

  // Host view in the current clock: would this request be refused, and what a read returns.
  bool refused(bool we, uint32_t byte_addr, uint32_t sel, uint32_t data) const;
  uint32_t read_value(uint32_t byte_addr) const;
  uint32_t status_word() const;

  // State, for the tests' expectations.
  int columns() const { return columns_; }
  unsigned state() const { return state_; }
  bool running() const { return running_; }
  bool synced() const { return synced_; }
  uint32_t tp_count() const { return count_; }
  uint32_t line_revs() const { return revs_; }
  uint32_t causes() const { return causes_; }
  unsigned bank_role(unsigned bank) const { return role_[bank & 1]; }
  unsigned next_bank() const { return next_; }
  unsigned print_bank() const { return print_bank_; }
  uint32_t todo() const { return todo_; }
  uint32_t busy_mask() const;
  bool idle() const;
  bool stall_now() const;  // combinational stall in the current clock
  bool stop_now() const;   // the sequencer stops at the edge that ends the current clock
  bool at_speed() const;
  bool checking() const;
  bool short_window() const;      // a timing pulse in the current clock would be SHORT
  bool interval_pair_ok() const;  // MAX_INTERVAL < 2 * MIN_INTERVAL: START accepted
  unsigned kind_now(int* matched = nullptr) const;  // SYNC fault found in the current clock
  unsigned sync_fault() const { return sync_fault_; }
  bool sync_err() const { return sync_err_; }
  unsigned sync_kind() const { return sync_kind_; }
  uint32_t irq_en() const { return irq_en_; }
  bool tp_event() const { return tp_event_; }
  bool rev_start() const { return rev_start_; }
  uint64_t gap() const { return gap_; }
  bool seen() const { return seen_; }
  bool revolution_checked() const { return checked_; }
  uint32_t min_interval() const { return min_interval_; }
  uint32_t max_interval() const { return max_interval_; }
  uint32_t stall_time() const { return stall_time_; }
  uint32_t spinup_time() const { return spinup_time_; }
  const SensorModel& tp_sensor() const { return tp_; }
  const SensorModel& rp_sensor() const { return rp_; }
  const EdgeEvents& last_events() const { return events_; }
  uint32_t positions() const { return positions_; }
  uint32_t max_simul() const { return max_simul_; }
  uint32_t delay() const { return delay_; }
  uint32_t on_time() const { return on_time_; }
  uint32_t feed_time() const { return feed_time_; }
  uint32_t tp_width() const { return tp_width_; }
  uint32_t rp_width() const { return rp_width_; }
  uint32_t entry(unsigned bank, unsigned column) const { return entries_[bank & 1][column]; }

 private:
  bool motor() const;
  bool mapped(uint32_t byte_addr) const;
  bool bank_bad(unsigned bank) const;
  bool refused_without_stop(uint32_t byte_addr, uint32_t sel, uint32_t data) const;
  bool refused_rule(bool we, uint32_t byte_addr, uint32_t sel, uint32_t data,
                    bool stopping) const;
  uint32_t select_columns(uint32_t match, uint32_t busy) const;

  int columns_;
  // Front end.
  bool ack_ = false, err_ = false;
  uint32_t dat_ = 0;
  // Registers.
  bool running_ = false, irq_ = false;
  uint32_t irq_en_ = 0, causes_ = 0;
  uint32_t positions_ = 0, max_simul_ = 0, tp_width_ = 0, rp_width_ = 0, delay_ = 0,
           on_time_ = 0, feed_time_ = 0, spinup_time_ = 0, stall_time_ = 0, idle_time_ = 0,
           min_interval_ = 0, max_interval_ = 0;
  unsigned sync_fault_ = SYNC_NONE;  // STATUS.SYNC_FAULT
  // Line buffer.
  std::vector<uint32_t> entries_[NUM_BANKS];
  bool red_[NUM_BANKS] = {false, false};
  unsigned role_[NUM_BANKS] = {BANK_FREE, BANK_FREE};
  unsigned next_ = 0, print_bank_ = 0;
  // Sensors and tracker.
  SensorModel tp_, rp_;
  bool synced_ = false, tp_event_ = false, rev_start_ = false, sync_err_ = false, seen_ = false;
  bool checked_ = false;  // the revolution since the last reset pulse began at speed, pulse seen
  unsigned sync_kind_ = SYNC_NONE;
  uint32_t count_ = 0, tp_pos_ = 0;
  uint64_t gap_ = 0;
  // Scheduler.
  bool pick_ = false;
  uint32_t pick_pos_ = 0, todo_ = 0;
  std::vector<TimerModel> timers_;
  // Sequencer.
  unsigned state_ = SEQ_STOPPED;
  uint64_t seq_count_ = 0;
  uint32_t revs_ = 0;
  EdgeEvents events_;
};

int popcount(uint32_t value);

}  // namespace pdrum_tb
