// Drum plant (see drum_plant.h): the drum angle advances every clock at the motor's speed;
// the sensors read the marks passing, with a fixed per-mark jitter and chatter at each edge.
#include "drum_plant.h"

#include <cmath>

namespace pdrum_tb {

namespace {
// splitmix64 finaliser: a fixed pseudo-random value per (seed, key).
uint64_t mix(uint64_t seed, uint64_t key) {
  uint64_t z = seed + 0x9E3779B97F4A7C15ull * (key + 1);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}
constexpr uint64_t KEY_TP_CHATTER = 1ull << 40, KEY_RP_CHATTER = 2ull << 40;
}  // namespace

DrumPlant::DrumPlant(const PlantConfig& config, uint64_t seed)
    : config_(config), seed_(seed), angle_(config.start_angle), open_strike_(32, -1) {}

double DrumPlant::jitter_of(int64_t absolute_mark) const {
  if (config_.jitter <= 0.0) return 0.0;
  const double unit = static_cast<double>(mix(seed_, static_cast<uint64_t>(absolute_mark)) >> 11) /
                      static_cast<double>(1ull << 53);
  return (2.0 * unit - 1.0) * config_.jitter / config_.period;
}

bool DrumPlant::clean_tp(double angle) const {
  const int64_t base = static_cast<int64_t>(std::floor(angle));
  for (int64_t mark = base - 1; mark <= base + 2; ++mark) {
    if (missing_.count(mark)) continue;
    const auto shifted = shift_.find(mark);
    const double shift = shifted == shift_.end() ? 0.0 : shifted->second;
    const double into = angle - (static_cast<double>(mark) + jitter_of(mark) + shift);
    if (into >= 0.0 && into < config_.tp_high) return true;
  }
  for (double extra : extra_) {
    const double into = angle - extra;
    if (into >= 0.0 && into < config_.extra_high) return true;
  }
  return false;
}

bool DrumPlant::clean_rp(double angle) const {
  const double marks = config_.marks;
  const int64_t rev = static_cast<int64_t>(std::floor((angle + config_.rp_lead) / marks));
  for (double extra : extra_reset_) {
    const double from = angle - extra;
    if (from >= 0.0 && from < config_.rp_high) return true;
  }
  if (missing_reset_.count(rev)) return false;
  const double into = angle - (static_cast<double>(rev) * marks - config_.rp_lead);
  return into >= 0.0 && into < config_.rp_high;
}

bool DrumPlant::chatter(uint64_t clock, uint64_t key) const { return mix(seed_, clock ^ key) & 1; }

void DrumPlant::force_tp(uint64_t from, uint64_t length, bool level) {
  tp_force_[from] = {from + length, level};
}

void DrumPlant::force_rp(uint64_t from, uint64_t length, bool level) {
  rp_force_[from] = {from + length, level};
}

int64_t DrumPlant::revolution() const {
  return static_cast<int64_t>(std::floor(angle_ / config_.marks));
}

int64_t DrumPlant::mark_index() const { return static_cast<int64_t>(std::floor(angle_)); }

int DrumPlant::character_at(double angle) const {
  const int64_t nearest = static_cast<int64_t>(std::llround(angle - config_.strike_offset));
  const int64_t marks = config_.marks;
  return static_cast<int>(((nearest % marks) + marks) % marks);
}

void DrumPlant::step(uint64_t clock, bool motor, uint32_t hammer) {
  // The drum in this clock.
  const double full = full_speed();
  if (jammed_) {
    speed_ = 0.0;
  } else if (motor || config_.free_running) {
    speed_ = config_.spinup_clocks > 0.0 ? std::fmin(full, speed_ + full / config_.spinup_clocks)
                                         : full;
  } else {
    speed_ = config_.coast_clocks > 0.0 ? std::fmax(0.0, speed_ - full / config_.coast_clocks)
                                        : 0.0;
  }
  angle_ += speed_;

  // Hammer record.
  for (int k = 0; k < 32; ++k) {
    const bool now = (hammer >> k) & 1u, before = (hammer_before_ >> k) & 1u;
    if (now && !before) {
      Strike strike;
      strike.column = k;
      strike.on_clock = clock;
      strike.angle = angle_;
      strike.speed = speed_;
      strike.character = character_at(angle_);
      const double off = angle_ - config_.strike_offset;
      strike.misalign = off - std::round(off);
      open_strike_[k] = static_cast<int>(strikes_.size());
      strikes_.push_back(strike);
    } else if (!now && before && open_strike_[k] >= 0) {
      Strike& strike = strikes_[static_cast<size_t>(open_strike_[k])];
      strike.on_clocks = clock - strike.on_clock;
      open_strike_[k] = -1;
    }
    if (now && !motor)
      faults_.push_back("hammer " + std::to_string(k) + " on with motor_o 0 in clock " +
                        std::to_string(clock));
  }
  hammer_before_ = hammer;

  // Sensor levels for the coming edge.
  const uint64_t edge = clock + 1;
  const bool tp_now = !sensors_off_ && clean_tp(angle_);
  const bool rp_now = !sensors_off_ && clean_rp(angle_);
  if (tp_now != tp_clean_) tp_change_ = edge;
  if (tp_now && !tp_clean_) mark_rises_.push_back({static_cast<int64_t>(std::llround(angle_)), edge});
  if (rp_now != rp_clean_) rp_change_ = edge;
  tp_clean_ = tp_now;
  rp_clean_ = rp_now;
  const uint64_t bounce = static_cast<uint64_t>(config_.bounce_clocks);
  bool tp_level = tp_clean_, rp_level = rp_clean_;
  if (bounce > 0 && tp_change_ > 0 && edge < tp_change_ + bounce)
    tp_level = chatter(edge, KEY_TP_CHATTER);
  if (bounce > 0 && rp_change_ > 0 && edge < rp_change_ + bounce)
    rp_level = chatter(edge, KEY_RP_CHATTER);
  for (const auto& force : tp_force_)
    if (edge >= force.first && edge < force.second.first) tp_level = force.second.second;
  for (const auto& force : rp_force_)
    if (edge >= force.first && edge < force.second.first) rp_level = force.second.second;
  if (tp_level && !tp_out_) tp_rise_edges_.push_back(edge);
  if (rp_level && !rp_out_) rp_rise_edges_.push_back(edge);
  tp_out_ = tp_level;
  rp_out_ = rp_level;
}

}  // namespace pdrum_tb
