// Test support for pundit_drum: a log of every output pulse per clock, standard rigs (register
// settings with a matching plant), line builders, strike checks against the plant's record,
// and register snapshots for the no-side-effect checks.
#pragma once
#include <cstdint>
#include <string>
#include <vector>

#include "drum_harness.h"

namespace pdrum_tb {

// One high stretch of an output: first clock high, first clock low again (0 while high).
struct Pulse {
  uint64_t on = 0;
  uint64_t off = 0;
};

// Every pulse of the drum outputs, from the DUT's ports, clock by clock.
class PortLog {
 public:
  void attach(Harness& harness);
  void sample(uint64_t clock, const PortsOut& out);
  std::vector<Pulse> hammer[32];
  std::vector<Pulse> feed, color, motor;
  uint64_t hammer_pulses() const;
  uint32_t peak_hammers = 0;  // most hammers on in one clock

 private:
  PortsOut before_;
};

// Register settings and the plant that goes with them: the plant's strike offset puts each
// character under its hammer DELAY clocks after the filtered timing edge at full speed.
struct Rig {
  Settings settings;
  PlantConfig plant;
};
Rig standard_rig(double period = 64.0, uint32_t filter = 8, uint32_t delay = 23,
                 uint32_t on_time = 20, uint32_t positions = 16);
double strike_offset_for(const Settings& settings, double period);
// MIN_INTERVAL = floor(I0 (1 - t)) - J and MAX_INTERVAL = ceil(I0 (1 + t)) + J, the chapter's
// choice for a nominal interval I0 in clocks, speed tolerance t (in percent) and edge jitter J
// in clocks.
void set_interval_pair(Settings& settings, double nominal, uint32_t tolerance_percent = 10,
                       uint32_t jitter = 4);

// Settings and a drum to match, drawn from the harness's random stream for the random tests:
// the register fields, the drum's marks, speed, pulse lengths, jitter and bounce, and the
// interval pair as the chapter works it out (10% speed tolerance, J from the jitter, the
// bounce and a clock of quantisation). The spin-up is the caller's to draw next from the
// stream; until then the drum is at full speed at once.
struct RandomDrum {
  Settings settings;
  PlantConfig plant;
  uint32_t period = 0;  // clocks per mark at full speed
  uint32_t jitter = 0;  // the interval pair's J, in clocks
};
RandomDrum draw_random_drum(Harness& h, int columns);

// Lines: one entry word per column.
std::vector<uint32_t> blank_line(int columns);
std::vector<uint32_t> spread_line(int columns, uint32_t positions, uint32_t step,
                                  uint32_t first);

// Checks the strikes the plant recorded from index `first` on against a line: each column
// with PRINT struck exactly once, on its character, for ON_TIME clocks, and (exact) at
// c + N + 1 + DELAY for the edge c at which tp_i first showed its timing pulse.
void check_strikes(Harness& h, const std::vector<uint32_t>& entries, size_t first, bool exact,
                   const std::string& what);

// Every readable word: registers, attributes and both banks.
std::vector<uint32_t> snapshot(Harness& h);
void expect_same(Harness& h, const std::vector<uint32_t>& before,
                 const std::vector<uint32_t>& after, const std::string& what);

// Waits for the model's line-done count to reach `count`.
bool wait_lines(Harness& h, uint64_t count, uint64_t max_cycles);
uint32_t status_field(uint32_t status, unsigned lsb, uint32_t mask);

}  // namespace pdrum_tb

namespace pdrum_tb {

// A SYNC fault as the model found it, and what the chapter then requires at the ports: with
// the fault in PRINT (a cut), every hammer 0 from F+2 until the re-strike's first PRINT
// clock, no LINE_DONE and no feed for the cut attempt, the state ARMED and the bank still
// PRINTING at F+2, SYNC and STATUS.SYNC_FAULT from F+2, irq_o from F+3 when SYNC is enabled.
struct SyncFault {
  enum Phase { START, MIDDLE, END, AT_IDLE };
  uint64_t fault = 0;  // F: the clock in which the tracker found it
  unsigned kind = SYNC_NONE;
  unsigned state = SEQ_STOPPED;  // sequencer state at F+1
  bool cut = false;              // in PRINT at F+1 and no stop won
  Phase phase = START;
  unsigned bank = 0;           // the printing bank at F+1
  uint64_t restart = 0;        // edge of the re-strike's line_start (its first PRINT clock)
  size_t strike_first = 0;     // plant strike record at the re-strike
  uint64_t done = 0;           // edge of the re-strike's LINE_DONE (0: none yet)
  bool hammer_on_at_f1 = false;  // a hammer on in clock F+1 (cut short at F+2)
  // The first clock of each kind of violation is reported, so that one fault cannot bury the
  // other checks.
  bool hammer_reported = false, feed_reported = false;
};

class SyncWatch {
 public:
  void attach(Harness& harness);
  std::vector<SyncFault> faults;
  uint64_t cuts() const;
  const char* phase_name(SyncFault::Phase phase) const;

 private:
  void sample(Harness& h);
  uint32_t started_ = 0;  // timers started since the line's last line_start
  std::vector<size_t> open_;  // faults whose window or re-strike is open
};

// Waits until the last fault's re-strike has ended with LINE_DONE, then checks that attempt's
// strikes: the whole line on its characters.
bool check_restrike(Harness& h, SyncWatch& watch, const std::vector<uint32_t>& line,
                    uint64_t max_cycles, const std::string& what);

}  // namespace pdrum_tb
