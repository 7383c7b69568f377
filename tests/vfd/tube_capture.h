// Tube capture: what a viewer of the tube sees, rebuilt from grid_o, anode_o and the
// filament legs sampled every clock: lit periods, dark gaps, frames as text, filament pulses.
#pragma once
#include <cstdint>
#include <string>
#include <vector>

namespace pvfd_tb {

// What a viewer reads for an anode pattern: a glyph, then '.' and ',' if lit; a pattern
// that is no character of the table shows as [xxx] (hexadecimal).
std::string glyph_of(uint32_t anodes);

class TubeCapture {
 public:
  struct LitPeriod {
    unsigned grid;
    uint64_t start;   // first clock lit
    uint64_t length;  // clocks lit
    uint64_t gap;     // dark clocks before it (0 for the first one after a restart)
    uint32_t anodes;
    bool complete;
  };
  struct Frame {
    uint64_t start;                  // first lit clock of grid 0
    std::vector<uint32_t> anodes;    // index = grid
    std::vector<uint64_t> on_times;  // index = grid
    bool complete = false;           // every grid seen, in order
    std::string text() const;        // grid GRIDS-1 at the left, one field per grid
  };
  struct Pulse {
    uint64_t start;
    uint64_t length;
    uint64_t dead_before;  // clocks with both legs low before the rising edge
    bool complete;
  };

  explicit TubeCapture(int grids);
  // Forget the running period and frame (a disable, a reset or a settings change); earlier
  // results stay. The next lit period starts a new sequence, any grid allowed.
  void restart();
  void clear();  // forget everything
  void sample(uint64_t clock, uint32_t grid, uint32_t anodes, bool fil_a, bool fil_b);

  const std::vector<LitPeriod>& periods() const { return periods_; }
  const std::vector<Frame>& frames() const { return frames_; }
  const std::vector<Pulse>& pulses_a() const { return pulses_[0]; }
  const std::vector<Pulse>& pulses_b() const { return pulses_[1]; }
  const std::vector<std::string>& faults() const { return faults_; }
  // Complete frames only; frame period = distance between consecutive frame starts.
  std::vector<const Frame*> complete_frames() const;
  std::vector<uint64_t> frame_periods() const;

 private:
  void flag(uint64_t clock, const std::string& what);
  void end_period(uint64_t clock);
  int grids_;
  bool started_ = false;
  bool sequence_fresh_ = true;  // no lit period since the last restart
  uint32_t grid_ = 0, anodes_ = 0;
  bool lit_ = false;
  uint64_t dark_clocks_ = 0;
  bool dark_counted_ = false;  // the dark run began after a lit period seen here
  std::vector<LitPeriod> periods_;
  std::vector<Frame> frames_;
  bool frame_open_ = false;
  std::vector<size_t> frame_breaks_;  // frames_ indices that follow a restart
  // Filament: per leg, level and the pulse being measured; the both-low run.
  bool leg_[2] = {false, false};
  std::vector<Pulse> pulses_[2];
  uint64_t both_low_ = 0;
  bool both_low_known_ = false;
  std::vector<std::string> faults_;
};

}  // namespace pvfd_tb
