// The calculator tests' front panel on the top's ports: a keypad plant on kp_row_o/kp_col_i,
// the keypad model beside it, the display capture on disp_com_o/disp_seg_o, and every key
// strobe of the top and of the model, all following the top through a cycle hook.
#pragma once
#include <cstdint>
#include <vector>

#include "Vpundit_calc.h"
#include "display_capture.h"
#include "harness.h"
#include "keypad_plant.h"
#include "scan_model.h"

namespace pcalc_tb {

// The top-level test build's SCAN_DIV (tests/top/test.mk passes it; 40 is the SCAN_DIV of
// builds that do not). A check of the lit period against TOP_SCAN_DIV clocks cannot pass in a
// build whose SCAN_DIV differs from this.
#ifndef PCALC_SCAN_DIV
#define PCALC_SCAN_DIV 40
#endif
constexpr unsigned TOP_SCAN_DIV = PCALC_SCAN_DIV;
constexpr int RESET_CLOCKS = 5;
constexpr unsigned CALC_ENTRY = 0;
constexpr char CALC_IMAGE[] = "ucode/calc.hex";
// Contacts change only in the middle of a tick period, so the synchronizer's latency
// cannot move a read (as in the scan tests).
constexpr unsigned QUIET_FIRST = 4;
constexpr unsigned QUIET_LAST = TOP_SCAN_DIV - 8;
// Generous bound from a key strobe (or a START) to the boundary from which the new display
// shows.
constexpr uint64_t DISPLAY_BOUND_TICKS = 8;
constexpr uint64_t DISPLAY_BOUND = DISPLAY_BOUND_TICKS * TOP_SCAN_DIV;

// A key strobe: the edge at which the key was accepted and its code.
struct KeyStrobe {
  uint64_t cycle;
  unsigned code;
};

// Ticks and quiet clocks count from the last reset edge, as the scanner's divider does.
class CalcPanel {
 public:
  CalcPanel(Harness& harness, uint64_t plant_seed) : harness_(harness), plant_(plant_seed) {
    plant_.set_quiet([this](uint64_t clock) { return quiet(clock); });
    harness_.add_cycle_hook([this](Harness& h) { sample(h); });
  }
  // The hooks hold this object's address.
  CalcPanel(const CalcPanel&) = delete;
  CalcPanel& operator=(const CalcPanel&) = delete;

  // Resets the top and restarts the keypad model and the display capture from the reset
  // edge; in_operation keeps the periods and glitches captured before the reset.
  void reset(bool in_operation) {
    armed_ = false;
    harness_.reset(RESET_CLOCKS);
    reset_edge_ = harness_.cycles();
    keypad_model_.reset();
    capture_.begin(reset_edge_, true, in_operation);
    Vpundit_calc& top = harness_.dut();
    capture_.sample(reset_edge_, top.disp_com_o, top.disp_seg_o);
    armed_ = true;
  }

  bool quiet(uint64_t clock) const {
    const uint64_t phase = (clock - reset_edge_) % TOP_SCAN_DIV;
    return phase >= QUIET_FIRST && phase <= QUIET_LAST;
  }
  // The next clock at which a contact may change.
  uint64_t next_quiet() const {
    uint64_t clock = harness_.cycles() + 1;
    while (!quiet(clock)) ++clock;
    return clock;
  }
  bool tick_at(uint64_t clock) const {
    return pcalc_model::tick_at_edge(clock - reset_edge_, TOP_SCAN_DIV);
  }

  uint64_t reset_edge() const { return reset_edge_; }
  pcalc_model::KeypadPlant& plant() { return plant_; }
  const pcalc_model::KeypadPlant& plant() const { return plant_; }
  const pcalc_model::KeypadModel& keypad_model() const { return keypad_model_; }
  const pcalc_model::DisplayCapture& capture() const { return capture_; }
  const std::vector<KeyStrobe>& dut_keys() const { return dut_keys_; }
  const std::vector<KeyStrobe>& model_keys() const { return model_keys_; }

 private:
  void sample(Harness& harness) {
    if (!armed_) return;
    Vpundit_calc& top = harness.dut();
    const uint64_t now = harness.cycles();
    if (now > reset_edge_) {
      keypad_model_.edge(
          tick_at(now), [&](int position) { return plant_.closed(position, now); }, false, false);
      if (keypad_model_.key_valid()) model_keys_.push_back({now, keypad_model_.key_code_out()});
      if (top.key_valid_o) dut_keys_.push_back({now, top.key_code_o});
      capture_.sample(now, top.disp_com_o, top.disp_seg_o);
    }
    top.kp_col_i = plant_.columns(top.kp_row_o, now + 1);
  }

  Harness& harness_;
  pcalc_model::KeypadPlant plant_;
  pcalc_model::KeypadModel keypad_model_;
  pcalc_model::DisplayCapture capture_;
  bool armed_ = false;
  uint64_t reset_edge_ = 0;
  std::vector<KeyStrobe> dut_keys_, model_keys_;
};

}  // namespace pcalc_tb
