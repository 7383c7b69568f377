// Tube capture (see tube_capture.h).
#include "tube_capture.h"

#include <cstdio>

#include "vfd_spec.h"

namespace pvfd_tb {

namespace {
constexpr size_t FAULTS_KEPT = 20;
constexpr uint64_t DEAD_UNKNOWN = ~0ull;
int popcount(uint32_t value) {
  int count = 0;
  for (; value; value &= value - 1) ++count;
  return count;
}
unsigned index_of(uint32_t one_hot) {
  unsigned index = 0;
  while (one_hot > 1) {
    one_hot >>= 1;
    ++index;
  }
  return index;
}
}  // namespace

std::string glyph_of(uint32_t anodes) {
  const uint32_t segments = anodes & ANODE_SEG_MASK;
  std::string text;
  if (segments == 0) {
    text = "_";
  } else {
    // The first table entry with that shape is what a viewer reads (0 and O look alike).
    for (const CharShape& shape : CHAR_TABLE) {
      if (shape.segments == segments) {
        text = std::string(1, shape.glyph);
        break;
      }
    }
    if (text.empty()) {
      char raw[8];
      std::snprintf(raw, sizeof raw, "[%02x]", static_cast<unsigned>(segments));
      text = raw;
    }
  }
  if (anodes & ANODE_DP) text += '.';
  if (anodes & ANODE_COMMA) text += ',';
  return text;
}

std::string TubeCapture::Frame::text() const {
  std::string line;
  for (size_t k = anodes.size(); k-- > 0;) {
    line += glyph_of(anodes[k]);
    if (k) line += ' ';
  }
  return line;
}

TubeCapture::TubeCapture(int grids) : grids_(grids) {}

void TubeCapture::flag(uint64_t clock, const std::string& what) {
  if (faults_.size() < FAULTS_KEPT) faults_.push_back("clock " + std::to_string(clock) + ": " +
      what);
}

void TubeCapture::clear() {
  *this = TubeCapture(grids_);
}

void TubeCapture::restart() {
  // A period running now goes on, but it is not a whole one.
  if (lit_ && !periods_.empty()) periods_.back().complete = false;
  if (frame_open_) frames_.back().complete = false;
  frame_open_ = false;
  frame_breaks_.push_back(frames_.size());
  sequence_fresh_ = true;
  dark_counted_ = false;
}

void TubeCapture::end_period(uint64_t clock) {
  LitPeriod& period = periods_.back();
  period.length = clock - period.start;
  if (!frame_open_) return;
  Frame& frame = frames_.back();
  frame.on_times[period.grid] = period.length;
  if (period.grid == static_cast<unsigned>(grids_ - 1)) {
    frame.complete = period.complete;
    frame_open_ = false;
  }
}

void TubeCapture::sample(uint64_t clock, uint32_t grid, uint32_t anodes, bool fil_a, bool fil_b) {
  const int lit_grids = popcount(grid);
  if (lit_grids > 1) flag(clock, "two grids on: grid_o " + std::to_string(grid));
  if (grid == 0 && anodes != 0) flag(clock, "anodes on with no grid: " + std::to_string(anodes));
  const bool lit = lit_grids == 1;
  const unsigned index = lit ? index_of(grid) : 0;

  if (lit && lit_ && index == grid_ && anodes != anodes_)
    flag(clock, "anodes changed while grid " + std::to_string(index) + " was on");
  if (lit && lit_ && index != grid_) {
    flag(clock, "grid " + std::to_string(grid_) + " then grid " + std::to_string(index) +
                    " with no dark clock between");
    end_period(clock);
  }
  if (!lit && lit_) {
    end_period(clock);
    dark_counted_ = true;
    dark_clocks_ = 0;
  }
  if (!lit) ++dark_clocks_;

  if (lit && (!lit_ || index != grid_)) {
    const bool follows = !sequence_fresh_;
    const unsigned previous = periods_.empty() ? 0 : periods_.back().grid;
    if (follows && index != (previous + 1) % static_cast<unsigned>(grids_))
      flag(clock, "grid " + std::to_string(index) + " follows grid " + std::to_string(previous));
    // A capture that begins in a lit clock sees only the end of that period.
    const bool whole = started_;
    periods_.push_back({index, clock, 0, dark_counted_ ? dark_clocks_ : 0, anodes, whole});
    if (index == 0 && whole) {
      if (frame_open_) frames_.back().complete = false;
      Frame frame;
      frame.start = clock;
      frame.anodes.assign(static_cast<size_t>(grids_), 0);
      frame.on_times.assign(static_cast<size_t>(grids_), 0);
      frames_.push_back(frame);
      frame_open_ = true;
    } else if (frame_open_ && !(follows && index == previous + 1)) {
      frames_.back().complete = false;
      frame_open_ = false;
    }
    if (frame_open_) frames_.back().anodes[index] = anodes;
    sequence_fresh_ = false;
    dark_clocks_ = 0;
  }
  lit_ = lit;
  grid_ = index;
  anodes_ = anodes;

  // Filament legs.
  if (fil_a && fil_b) flag(clock, "fil_a_o and fil_b_o high together");
  const bool legs[2] = {fil_a, fil_b};
  for (int leg = 0; leg < 2; ++leg) {
    if (legs[leg] && !leg_[leg])
      pulses_[leg].push_back({clock, 0, both_low_known_ ? both_low_ : DEAD_UNKNOWN, false});
    if (!legs[leg] && leg_[leg] && !pulses_[leg].empty()) {
      pulses_[leg].back().length = clock - pulses_[leg].back().start;
      pulses_[leg].back().complete = true;
    }
    leg_[leg] = legs[leg];
  }
  if (fil_a || fil_b) {
    both_low_ = 0;
    both_low_known_ = true;
  } else {
    ++both_low_;
  }
  started_ = true;
}

std::vector<const TubeCapture::Frame*> TubeCapture::complete_frames() const {
  std::vector<const Frame*> result;
  for (const Frame& frame : frames_)
    if (frame.complete) result.push_back(&frame);
  return result;
}

std::vector<uint64_t> TubeCapture::frame_periods() const {
  std::vector<uint64_t> result;
  size_t next_break = 0;
  for (size_t i = 0; i + 1 < frames_.size(); ++i) {
    while (next_break < frame_breaks_.size() && frame_breaks_[next_break] <= i) ++next_break;
    const bool broken = next_break < frame_breaks_.size() && frame_breaks_[next_break] == i + 1;
    if (!broken && frames_[i].complete) result.push_back(frames_[i + 1].start - frames_[i].start);
  }
  return result;
}

}  // namespace pvfd_tb
