// Reference model of the scan tick, keypad scanner and display scanner, written from the
// specification's keypad, display and scan tick section: clock-edge accurate at the units'
// ports, so a test can predict when and which key is accepted and what each digit shows.
#pragma once
#include <cstdint>
#include <functional>
namespace pcalc_model {

constexpr unsigned SCAN_DIV_MIN = 16;
constexpr unsigned SCAN_DIV_MAX = 1048575;
constexpr unsigned SCAN_DIV_DEFAULT = 3686;
constexpr int KEY_POSITIONS = 16;
constexpr unsigned DEBOUNCE_RELOAD = 63;
constexpr unsigned DEBOUNCE_ACCEPT = 2;
constexpr unsigned DEBOUNCE_FLOOR = 1;
constexpr unsigned PRESSED_TICKS_TO_ACCEPT = DEBOUNCE_RELOAD - DEBOUNCE_ACCEPT;  // 61
constexpr int DISPLAY_DIGITS = 4;
constexpr unsigned DISP_CODE_MINUS = 0xE;
constexpr unsigned DISP_CODE_BLANK = 0xF;
constexpr uint16_t DISPLAY_REG_RESET = 0xFFFF;
constexpr uint8_t ROWS_AT_RESET = 0xE;
constexpr uint8_t COM_AT_RESET = 0xE;

unsigned key_code_of_position(int position);  // the listings' code table
int position_of_key_code(unsigned code);
uint8_t segments_of_code(unsigned code);       // {g,f,e,d,c,b,a}, active high
// 0..9, DISP_CODE_MINUS, DISP_CODE_BLANK for all segments off, -1 for any other pattern.
int code_of_segments(uint8_t segments);
uint8_t one_cold(unsigned index);  // 4-bit active-low select

// Tick as the sinks see it: high in the clock that ends at edge k (edges counted from the
// last reset edge, k >= 1) exactly when k is a multiple of SCAN_DIV.
inline bool tick_at_edge(uint64_t edge_after_reset, unsigned scan_div) {
  return edge_after_reset != 0 && edge_after_reset % scan_div == 0;
}

// Keypad scanner and key register. edge() advances the model by one clock edge with the
// inputs of the clock that ends there; the accessors give the flop values after it.
class KeypadModel {
 public:
  KeypadModel() { reset(); }
  void reset();
  // key_down(position): the scanner's synchronized read of that key at this tick. discard:
  // the host's START is accepted at this edge, which drops the unread key as a take does.
  void edge(bool tick, const std::function<bool(int)>& key_down, bool take, bool overrun_clear,
            bool discard = false);
  int scan_count() const { return scan_count_; }
  unsigned debounce() const { return debounce_; }
  uint8_t rows() const { return one_cold(static_cast<unsigned>(scan_count_) >> 2); }
  bool key_valid() const { return key_valid_; }
  unsigned key_code_out() const { return key_code_out_; }
  bool avail() const { return avail_; }
  bool overrun() const { return overrun_; }
  unsigned register_code() const { return register_code_; }
  int accepted_position() const { return accepted_position_; }  // -1 unless key_valid()

 private:
  int scan_count_ = 0;
  unsigned debounce_ = DEBOUNCE_RELOAD;
  bool key_valid_ = false;
  unsigned key_code_out_ = 0;
  bool avail_ = false;
  bool overrun_ = false;
  unsigned register_code_ = 0;
  int accepted_position_ = -1;
};

// Display scanner and display register.
class DisplayModel {
 public:
  DisplayModel() { reset(); }
  void reset();
  void edge(bool tick, bool write, uint16_t codes);
  unsigned digit() const { return digit_; }
  uint8_t com() const { return one_cold(digit_); }
  uint8_t segments() const { return segments_; }
  uint16_t display_register() const { return register_; }

 private:
  unsigned digit_ = 0;
  uint8_t segments_ = 0;
  uint16_t register_ = DISPLAY_REG_RESET;
};

}  // namespace pcalc_model
