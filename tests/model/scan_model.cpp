// Reference model of the scan tick, keypad and display timing (see scan_model.h).
#include "scan_model.h"

namespace pcalc_model {
namespace {
// The listings' key code table, indexed by scan position (row * 4 + column).
constexpr unsigned KEY_CODE_TABLE[KEY_POSITIONS] = {0x1, 0x2, 0x3, 0xC, 0x4, 0x5, 0x6, 0xD,
                                                    0x7, 0x8, 0x9, 0xE, 0xA, 0x0, 0xB, 0xF};
// The listings' segment table for codes 0..9, {g,f,e,d,c,b,a}.
constexpr uint8_t DIGIT_SEGMENTS[10] = {0x3F, 0x06, 0x5B, 0x4F, 0x66,
                                        0x6D, 0x7D, 0x27, 0x7F, 0x6F};
constexpr uint8_t MINUS_SEGMENTS = 0x40;
constexpr uint8_t BLANK_SEGMENTS = 0x00;
}  // namespace

unsigned key_code_of_position(int position) { return KEY_CODE_TABLE[position & 0xF]; }

int position_of_key_code(unsigned code) {
  for (int position = 0; position < KEY_POSITIONS; ++position)
    if (KEY_CODE_TABLE[position] == code) return position;
  return -1;
}

uint8_t segments_of_code(unsigned code) {
  if (code <= 9) return DIGIT_SEGMENTS[code];
  if (code == DISP_CODE_MINUS) return MINUS_SEGMENTS;
  return BLANK_SEGMENTS;
}

int code_of_segments(uint8_t segments) {
  for (unsigned code = 0; code <= 9; ++code)
    if (DIGIT_SEGMENTS[code] == segments) return static_cast<int>(code);
  if (segments == MINUS_SEGMENTS) return static_cast<int>(DISP_CODE_MINUS);
  if (segments == BLANK_SEGMENTS) return static_cast<int>(DISP_CODE_BLANK);
  return -1;
}

uint8_t one_cold(unsigned index) { return static_cast<uint8_t>(~(1u << (index & 3)) & 0xF); }

void KeypadModel::reset() {
  scan_count_ = 0;
  debounce_ = DEBOUNCE_RELOAD;
  key_valid_ = false;
  key_code_out_ = 0;
  avail_ = false;
  overrun_ = false;
  register_code_ = 0;
  accepted_position_ = -1;
}

void KeypadModel::edge(bool tick, const std::function<bool(int)>& key_down, bool take,
                       bool overrun_clear, bool discard) {
  bool accepted = false;
  if (tick) {
    if (!key_down(scan_count_)) {
      scan_count_ = (scan_count_ + 1) % KEY_POSITIONS;
      debounce_ = DEBOUNCE_RELOAD;
    } else {
      // Counts down while pressed and holds at the floor; acceptance is the arrival at 2.
      accepted = debounce_ == DEBOUNCE_ACCEPT + 1;
      if (debounce_ > DEBOUNCE_FLOOR) --debounce_;
    }
  }
  key_valid_ = accepted;
  accepted_position_ = accepted ? scan_count_ : -1;
  if (overrun_clear) overrun_ = false;
  // A take and START's discard both empty the register; the discard leaves the code and
  // KEY_OVERRUN as they are.
  const bool drop = take || discard;
  if (accepted) {
    const unsigned code = key_code_of_position(scan_count_);
    key_code_out_ = code;
    register_code_ = code;
    // A drop in the same clock empties the register as the new key fills it: no overrun.
    if (avail_ && !drop) overrun_ = true;
    avail_ = true;
  } else if (drop) {
    avail_ = false;
  }
}

void DisplayModel::reset() {
  digit_ = 0;
  segments_ = BLANK_SEGMENTS;
  register_ = DISPLAY_REG_RESET;
}

void DisplayModel::edge(bool tick, bool write, uint16_t codes) {
  if (tick) {
    // The segment flops load from the register as it was before this edge, so a write at
    // this same edge shows only from the next boundary.
    digit_ = (digit_ + 1) % DISPLAY_DIGITS;
    segments_ = segments_of_code((register_ >> (4 * digit_)) & 0xF);
  }
  if (write) register_ = codes;
}

}  // namespace pcalc_model
