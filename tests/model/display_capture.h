// Display capture: follows disp_com_o/disp_seg_o clock by clock, decodes the segments of
// each lit digit, measures every lit period and every dark gap, and flags any glitch.
#pragma once
#include <cstdint>
#include <string>
#include <vector>
namespace pcalc_model {

class DisplayCapture {
 public:
  struct LitPeriod {
    unsigned digit;     // 0..3, from the one-cold com
    uint64_t start;     // first clock it was seen
    uint64_t length;    // clocks, valid when complete
    uint8_t segments;
    int code;           // code_of_segments(segments)
    bool complete;      // both ends seen
  };
  // Start following at `clock`; from_reset: the first period starts at a reset edge, so
  // it is a whole period too. keep_history: a reset in operation, so earlier periods and
  // glitches stay (the period the reset cut short stays incomplete).
  void begin(uint64_t clock, bool from_reset, bool keep_history = false);
  // Outputs as they stand after the clock edge numbered `clock` (called every clock).
  void sample(uint64_t clock, uint8_t com, uint8_t segments);
  const std::vector<LitPeriod>& periods() const { return periods_; }
  const std::vector<std::string>& glitches() const { return glitches_; }
  uint64_t gap_clocks() const { return gap_clocks_; }
  uint64_t gaps() const { return gaps_; }
  // Over complete periods; 0 when there are none.
  uint64_t lit_min() const;
  uint64_t lit_max() const;
  size_t complete_periods() const;
  // Code shown by `digit` in its first lit period starting at or after `from_clock`; -2
  // when that digit was not lit after it.
  int code_after(unsigned digit, uint64_t from_clock) const;

 private:
  void flag(uint64_t clock, const std::string& what);
  bool started_ = false;
  bool first_from_reset_ = false;
  size_t first_index_ = 0;
  uint64_t last_clock_ = 0;
  uint8_t com_ = 0xF;
  uint8_t segments_ = 0;
  bool in_gap_ = false;
  uint64_t gap_clocks_ = 0;
  uint64_t gaps_ = 0;
  std::vector<LitPeriod> periods_;
  std::vector<std::string> glitches_;
};

}  // namespace pcalc_model
