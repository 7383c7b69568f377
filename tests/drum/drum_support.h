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
