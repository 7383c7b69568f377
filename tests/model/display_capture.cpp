// Display capture (see display_capture.h).
#include "display_capture.h"

#include "scan_model.h"

namespace pcalc_model {
namespace {
int digit_of_com(uint8_t com) {
  for (int digit = 0; digit < DISPLAY_DIGITS; ++digit)
    if (com == one_cold(static_cast<unsigned>(digit))) return digit;
  return -1;
}
constexpr size_t GLITCH_LIMIT = 20;
}  // namespace

void DisplayCapture::begin(uint64_t clock, bool from_reset, bool keep_history) {
  started_ = false;
  first_from_reset_ = from_reset;
  last_clock_ = clock;
  in_gap_ = false;
  if (!keep_history) {
    periods_.clear();
    glitches_.clear();
    gap_clocks_ = 0;
    gaps_ = 0;
  }
  first_index_ = periods_.size();
}

void DisplayCapture::flag(uint64_t clock, const std::string& what) {
  if (glitches_.size() < GLITCH_LIMIT)
    glitches_.push_back("clock " + std::to_string(clock) + ": " + what);
}

void DisplayCapture::sample(uint64_t clock, uint8_t com, uint8_t segments) {
  com &= 0xF;
  segments &= 0x7F;
  const int digit = digit_of_com(com);
  if (!started_) {
    started_ = true;
    com_ = com;
    segments_ = segments;
    if (digit >= 0) {
      periods_.push_back({static_cast<unsigned>(digit), clock, 0, segments,
                          code_of_segments(segments), false});
    } else {
      flag(clock, "com " + std::to_string(com) + " is not one-cold");
    }
    last_clock_ = clock;
    return;
  }
  const bool com_changed = com != com_;
  const bool segments_changed = segments != segments_;
  if (digit < 0) {
    if (com != 0xF) flag(clock, "com " + std::to_string(com) + " is not one-cold");
    if (!in_gap_) ++gaps_;
    in_gap_ = true;
    ++gap_clocks_;
  }
  if (segments_changed && !com_changed)
    flag(clock, "segments changed while digit " + std::to_string(digit) + " was lit");
  if (com_changed) {
    if (periods_.size() > first_index_ && !in_gap_) {
      LitPeriod& last = periods_.back();
      last.length = clock - last.start;
      last.complete = periods_.size() > first_index_ + 1 || first_from_reset_;
    }
    if (digit >= 0) {
      if (periods_.size() > first_index_ && !in_gap_ &&
          static_cast<unsigned>(digit) != (periods_.back().digit + 1) % DISPLAY_DIGITS)
        flag(clock, "digit " + std::to_string(digit) + " follows digit " +
                        std::to_string(periods_.back().digit));
      periods_.push_back({static_cast<unsigned>(digit), clock, 0, segments,
                          code_of_segments(segments), false});
      in_gap_ = false;
    } else if (periods_.size() > first_index_ && periods_.back().length == 0) {
      periods_.back().length = clock - periods_.back().start;
      periods_.back().complete = periods_.size() > first_index_ + 1 || first_from_reset_;
    }
  }
  com_ = com;
  segments_ = segments;
  last_clock_ = clock;
}

uint64_t DisplayCapture::lit_min() const {
  uint64_t best = 0;
  for (const auto& period : periods_)
    if (period.complete && (best == 0 || period.length < best)) best = period.length;
  return best;
}

uint64_t DisplayCapture::lit_max() const {
  uint64_t best = 0;
  for (const auto& period : periods_)
    if (period.complete && period.length > best) best = period.length;
  return best;
}

size_t DisplayCapture::complete_periods() const {
  size_t count = 0;
  for (const auto& period : periods_) count += period.complete ? 1 : 0;
  return count;
}

int DisplayCapture::code_after(unsigned digit, uint64_t from_clock) const {
  for (const auto& period : periods_)
    if (period.start >= from_clock && period.digit == digit) return period.code;
  return -2;
}

}  // namespace pcalc_model
