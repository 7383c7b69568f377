// Keypad plant: a 4x4 switch matrix that answers the driven rows (active low) with the
// columns of its closed contacts (active low, released = 1), each contact with bounce.
#pragma once
#include <cstdint>
#include <functional>
#include <map>
#include <random>
namespace pcalc_model {

class KeypadPlant {
 public:
  explicit KeypadPlant(uint64_t seed);
  // Clocks at which a contact may change; a test keeps changes away from the clocks just
  // before a scan tick so that the synchronizer's latency cannot move a read.
  void set_quiet(std::function<bool(uint64_t)> may_change) { may_change_ = std::move(may_change); }
  // From clock `at`, the contact chatters at random for bounce_clocks clocks (toggles at
  // random gaps of 1..max_gap clocks), then rests closed (press) or open (release).
  void press(int position, uint64_t at, uint64_t bounce_clocks = 0, unsigned max_gap = 8);
  void release(int position, uint64_t at, uint64_t bounce_clocks = 0, unsigned max_gap = 8);
  // A burst of chatter that ends open, as from a knock: never a stable close.
  void chatter(int position, uint64_t at, uint64_t bounce_clocks, unsigned max_gap = 8);
  bool closed(int position, uint64_t clock) const;
  // Column inputs for the clock: a column reads 0 when a closed contact joins it to a
  // driven (low) row. Ideal diode matrix: no ghost keys.
  uint8_t columns(uint8_t rows_active_low, uint64_t clock) const;
  uint64_t last_change(int position) const;  // clock of the last scheduled change

 private:
  void schedule(int position, uint64_t at, uint64_t bounce_clocks, unsigned max_gap, bool final);
  uint64_t next_allowed(uint64_t clock) const;
  std::mt19937_64 random_;
  std::function<bool(uint64_t)> may_change_;
  std::map<uint64_t, bool> changes_[16];  // clock -> contact state from that clock on
};

}  // namespace pcalc_model
