// Keypad plant with contact bounce (see keypad_plant.h).
#include "keypad_plant.h"

#include <iterator>

namespace pcalc_model {

KeypadPlant::KeypadPlant(uint64_t seed) : random_(seed), may_change_([](uint64_t) { return true; }) {}

uint64_t KeypadPlant::next_allowed(uint64_t clock) const {
  while (!may_change_(clock)) ++clock;
  return clock;
}

void KeypadPlant::schedule(int position, uint64_t at, uint64_t bounce_clocks, unsigned max_gap,
                           bool final) {
  auto& changes = changes_[position & 0xF];
  // A new event replaces whatever was scheduled from its start on.
  changes.erase(changes.lower_bound(at), changes.end());
  bool state = closed(position, at == 0 ? 0 : at - 1);
  uint64_t clock = at;
  const uint64_t end = at + bounce_clocks;
  std::uniform_int_distribution<unsigned> gap(1, max_gap < 1 ? 1 : max_gap);
  while (clock < end) {
    clock = next_allowed(clock);
    if (clock >= end) break;
    state = !state;
    changes[clock] = state;
    clock += gap(random_);
  }
  clock = next_allowed(end > clock ? end : clock);
  changes[clock] = final;
}

void KeypadPlant::press(int position, uint64_t at, uint64_t bounce_clocks, unsigned max_gap) {
  schedule(position, at, bounce_clocks, max_gap, true);
}

void KeypadPlant::release(int position, uint64_t at, uint64_t bounce_clocks, unsigned max_gap) {
  schedule(position, at, bounce_clocks, max_gap, false);
}

void KeypadPlant::chatter(int position, uint64_t at, uint64_t bounce_clocks, unsigned max_gap) {
  schedule(position, at, bounce_clocks, max_gap, false);
}

bool KeypadPlant::closed(int position, uint64_t clock) const {
  const auto& changes = changes_[position & 0xF];
  auto after = changes.upper_bound(clock);
  if (after == changes.begin()) return false;
  return std::prev(after)->second;
}

uint8_t KeypadPlant::columns(uint8_t rows_active_low, uint64_t clock) const {
  uint8_t columns = 0xF;
  for (int row = 0; row < 4; ++row) {
    if (rows_active_low & (1u << row)) continue;
    for (int column = 0; column < 4; ++column)
      if (closed(row * 4 + column, clock)) columns &= static_cast<uint8_t>(~(1u << column));
  }
  return columns;
}

uint64_t KeypadPlant::last_change(int position) const {
  const auto& changes = changes_[position & 0xF];
  return changes.empty() ? 0 : changes.rbegin()->first;
}

}  // namespace pcalc_model
