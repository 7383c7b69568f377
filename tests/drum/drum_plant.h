// Drum plant: a print drum turning at a programmable speed under motor_o, with spin-up and
// coast, timing and reset marks read by sensors with jitter, bounce and glitches, a jam that
// stops it, missing, extra, early and late timing marks and missing, spurious, early or late
// reset marks at chosen places, and a record of every hammer pulse with the drum position.
#pragma once
#include <cstdint>
#include <map>
#include <set>
#include <string>
#include <vector>

namespace pdrum_tb {

struct PlantConfig {
  int marks = 16;              // timing marks per revolution
  double period = 64.0;        // clocks per mark at full speed
  double tp_high = 0.4;        // timing pulse length, in marks
  double extra_high = 0.25;    // an extra mark's pulse length, in marks
  double rp_lead = 0.3;        // the reset mark starts this far before mark 0, in marks
  double rp_high = 0.5;        // reset pulse length, in marks
  double spinup_clocks = 0.0;  // motor on to full speed, linear (0: at once)
  double coast_clocks = 0.0;   // motor off to rest, linear (0: at once)
  double jitter = 0.0;         // peak error of each mark's pulse start, in clocks
  int bounce_clocks = 0;       // chatter after each clean sensor edge, in clocks
  double strike_offset = 0.5;  // character p is under the hammer at drum angle p + this
  double start_angle = 0.55;   // drum angle when the test starts, in marks
  bool free_running = false;   // turns at full speed whether motor_o is on or not
};

// One hammer pulse as the plant saw it.
struct Strike {
  int column = 0;
  uint64_t on_clock = 0;   // first clock with hammer_o[column] high
  uint64_t on_clocks = 0;  // clocks high (0 while still high)
  double angle = 0.0;      // drum angle at on_clock, in marks
  double speed = 0.0;      // marks per clock at on_clock
  int character = 0;       // character nearest under the hammer
  double misalign = 0.0;   // distance from that character's centre, in marks
};

class DrumPlant {
 public:
  DrumPlant(const PlantConfig& config, uint64_t seed);
  const PlantConfig& config() const { return config_; }
  // A new mechanism setting (speed, marks, pulse shapes); the drum keeps its angle and speed.
  void reconfigure(const PlantConfig& config) { config_ = config; }

  // Sensor levels for the edge that ends clock `clock`, after observing that clock's outputs.
  void step(uint64_t clock, bool motor, uint32_t hammer);
  bool tp() const { return tp_out_; }
  bool rp() const { return rp_out_; }
  bool tp_clean() const { return tp_clean_; }
  bool rp_clean() const { return rp_clean_; }

  // Faults and test stimulus.
  void jam(bool on) { jammed_ = on; }  // the drum stops at once, or turns again
  void drop_mark(int64_t absolute_mark) { missing_.insert(absolute_mark); }
  void drop_reset(int64_t revolution) { missing_reset_.insert(revolution); }
  void extra_mark(double absolute_angle) { extra_.insert(absolute_angle); }
  // A spurious reset mark starting at `absolute_angle`, as long as a real one.
  void extra_reset(double absolute_angle) { extra_reset_.insert(absolute_angle); }
  // One revolution's reset mark moved by `offset` marks (negative: early): the sensor shifted
  // for that revolution alone, a transient fault.
  void move_reset(int64_t revolution, double offset) {
    missing_reset_.insert(revolution);
    extra_reset_.insert(static_cast<double>(revolution) * config_.marks - config_.rp_lead + offset);
  }
  // An early (negative) or late (positive) mark: moved by `offset` marks, |offset| < 1.
  void shift_mark(int64_t absolute_mark, double offset) { shift_[absolute_mark] = offset; }
  void clear_faults() {
    missing_.clear();
    missing_reset_.clear();
    extra_.clear();
    extra_reset_.clear();
    shift_.clear();
  }
  // Drive a sensor directly from clock `from` for `length` clocks (over the drum's level).
  void force_tp(uint64_t from, uint64_t length, bool level);
  void force_rp(uint64_t from, uint64_t length, bool level);
  void sensors_off(bool off) { sensors_off_ = off; }  // both sensors read 0 unless forced

  // Drum state.
  double angle() const { return angle_; }
  double speed() const { return speed_; }
  double full_speed() const { return 1.0 / config_.period; }
  int64_t revolution() const;  // revolutions completed (mark 0 passed)
  int64_t mark_index() const;  // absolute mark number under the timing sensor
  int character_at(double angle) const;
  // Edges at which tp or rp was first high after being low (as driven), kept in order.
  const std::vector<uint64_t>& tp_rises() const { return tp_rise_edges_; }
  const std::vector<uint64_t>& rp_rises() const { return rp_rise_edges_; }
  // Absolute mark number of each clean timing-pulse start, with the edge it is driven for.
  const std::vector<std::pair<int64_t, uint64_t>>& mark_rises() const { return mark_rises_; }
  const std::vector<Strike>& strikes() const { return strikes_; }
  void clear_strikes() { strikes_.clear(); }
  // Hammers seen while the drum stood still or turned below half speed.
  const std::vector<std::string>& faults() const { return faults_; }

 private:
  double jitter_of(int64_t absolute_mark) const;
  bool clean_tp(double angle) const;
  bool clean_rp(double angle) const;
  bool chatter(uint64_t clock, uint64_t since) const;

  PlantConfig config_;
  uint64_t seed_;
  double angle_, speed_ = 0.0;
  bool jammed_ = false, sensors_off_ = false;
  std::set<int64_t> missing_, missing_reset_;
  std::set<double> extra_, extra_reset_;
  std::map<int64_t, double> shift_;
  std::map<uint64_t, std::pair<uint64_t, bool>> tp_force_, rp_force_;
  bool tp_clean_ = false, rp_clean_ = false, tp_out_ = false, rp_out_ = false;
  uint64_t tp_change_ = 0, rp_change_ = 0;
  std::vector<uint64_t> tp_rise_edges_, rp_rise_edges_;
  std::vector<std::pair<int64_t, uint64_t>> mark_rises_;
  uint32_t hammer_before_ = 0;
  std::vector<int> open_strike_;  // per column: index in strikes_ or -1
  std::vector<Strike> strikes_;
  std::vector<std::string> faults_;
};

}  // namespace pdrum_tb
