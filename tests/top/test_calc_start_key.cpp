// Top-level tests of START's key discard with the calculator program: the sequencer halted
// (by STOP, by a divide by zero, by STOP with a key left unread), a 5 held on the keypad so
// that it is accepted k clocks from START's accepting edge, k = -2..+3. Before that edge it
// is dropped and the display shows START's 0; at that edge or later it is processed (5).
#include <algorithm>
#include <string>
#include <vector>

#include "Vpundit_calc.h"
#include "calc_model.h"
#include "calc_panel.h"
#include "calc_probes.h"
#include "harness.h"

namespace pcalc_tb {
namespace {

using pcalc_model::CalcDisplay;
using pcalc_model::CalcModel;
using pcalc_model::KeypadModel;

// The offsets of the key's acceptance edge from START's accepting edge, in clocks.
constexpr int OFFSET_FIRST = -2;
constexpr int OFFSET_LAST = 3;
// The key pressed around START, and the keys that bring the calculator to its halt.
constexpr unsigned KEY_PROBE = 5;
constexpr unsigned KEY_BEFORE_STOP = 8;
constexpr unsigned KEY_UNREAD = 3;
const unsigned KEYS_TO_DIV_ZERO[] = {7, pcalc_model::CALC_KEY_DIV, 0, pcalc_model::CALC_KEY_EQUALS};
// Longest wait for an acceptance: a scan round to reach the key and 61 pressed reads.
constexpr uint64_t KEY_TIMEOUT = (2 * pcalc_model::KEY_POSITIONS +
                                  pcalc_model::PRESSED_TICKS_TO_ACCEPT + 8) * TOP_SCAN_DIV;
// A setup key is held this long after its strobe and followed by this gap.
constexpr uint64_t HOLD_TICKS = 3;
constexpr uint64_t GAP_TICKS = 3;
// The probe key stays held this long after its acceptance, through START for every k.
constexpr uint64_t PROBE_HOLD_TICKS = 6;
// Long enough after the display bound for several whole frames.
constexpr uint64_t SETTLE_CLOCKS = DISPLAY_BOUND + 3 * pcalc_model::DISPLAY_DIGITS * TOP_SCAN_DIV;
constexpr uint64_t HALT_TIMEOUT = DISPLAY_BOUND;
constexpr uint64_t STOP_TIMEOUT = 100;

// STOP_UNREAD: halted by STOP, then a key accepted at the halted calculator and left unread,
// so that the probe key meets a full register.
enum class HaltKind { STOP, DIV_ZERO, STOP_UNREAD };

// One run: a fresh harness, the calculator booted, halted, then the probe key at offset k.
class StartKeyRun {
 public:
  StartKeyRun(int digits, uint64_t seed, const std::string& name)
      : harness_(digits, seed, name), panel_(harness_, seed ^ PLANT_SALT) {
    panel_.reset(false);
  }

  Harness& harness() { return harness_; }

  bool boot() {
    const std::vector<uint32_t> image = load_hex(CALC_IMAGE);
    if (image.empty()) {
      harness_.fail(std::string(CALC_IMAGE) + " is missing or empty: no calculator program to run");
      return false;
    }
    harness_.load_program(image, 0);
    harness_.start(CALC_ENTRY, true);
    model_.start();
    harness_.clock(static_cast<int>(SETTLE_CLOCKS));
    return !harness_.failed();
  }

  // A key typed while the program runs: pressed, its strobe awaited, held, released.
  bool type(unsigned code) {
    const int position = pcalc_model::position_of_key_code(code);
    const size_t before = panel_.dut_keys().size();
    panel_.plant().press(position, panel_.next_quiet());
    if (!harness_.wait_until([&](Harness&) { return panel_.dut_keys().size() > before; }, KEY_TIMEOUT)) {
      harness_.fail("no key_valid_o for key " + pcalc_model::key_legend(code));
      return false;
    }
    ++keys_pressed_;
    last_outcome_ = model_.key(code);
    harness_.clock(static_cast<int>(HOLD_TICKS * TOP_SCAN_DIV));
    panel_.plant().release(position, panel_.next_quiet());
    const uint64_t released = panel_.plant().last_change(position) + GAP_TICKS * TOP_SCAN_DIV;
    if (harness_.cycles() < released) harness_.clock(static_cast<int>(released - harness_.cycles()));
    return true;
  }

  // Halts the program, by STOP or by a divide by zero; checks the halt in the CSR.
  bool halt(HaltKind kind) {
    if (kind != HaltKind::DIV_ZERO) {
      if (!type(KEY_BEFORE_STOP)) return false;
      harness_.clock(static_cast<int>(SETTLE_CLOCKS));
      harness_.stop();
      if (!harness_.wait_halted(STOP_TIMEOUT)) {
        harness_.fail("STOP did not halt the calculator program");
        return false;
      }
      halted_display_ = model_.display();
      if (!expect_halt_cause(CSR_STOPPED, "after STOP")) return false;
      if (kind == HaltKind::STOP_UNREAD) return press_unread(KEY_UNREAD);
      return true;
    }
    for (unsigned code : KEYS_TO_DIV_ZERO)
      if (!type(code)) return false;
    if (!last_outcome_.div_zero_halt) harness_.fail("model: the keys do not divide by zero");
    if (!harness_.wait_until([](Harness& h) { return h.dut().irq_o != 0; }, HALT_TIMEOUT)) {
      harness_.fail("no halt (irq_o) after a divide by zero");
      return false;
    }
    halted_display_ = last_outcome_.display;
    return expect_halt_cause(CSR_DIV_ZERO, "after the divide by zero");
  }

  // A key at the halted calculator: accepted, not taken (the program does not run), so the
  // register holds it when the probe key comes.
  bool press_unread(unsigned code) {
    const int position = pcalc_model::position_of_key_code(code);
    const size_t before = panel_.dut_keys().size();
    panel_.plant().press(position, panel_.next_quiet());
    if (!harness_.wait_until([&](Harness&) { return panel_.dut_keys().size() > before; }, KEY_TIMEOUT)) {
      harness_.fail("no key_valid_o for the unread key " + pcalc_model::key_legend(code));
      return false;
    }
    ++keys_pressed_;
    unread_key_ = true;
    harness_.clock(static_cast<int>(HOLD_TICKS * TOP_SCAN_DIV));
    panel_.plant().release(position, panel_.next_quiet());
    const uint64_t released = panel_.plant().last_change(position) + GAP_TICKS * TOP_SCAN_DIV;
    if (harness_.cycles() < released) harness_.clock(static_cast<int>(released - harness_.cycles()));
    const uint32_t csr = harness_.csr();
    return harness_.expect_eq("CSR KEY_AVAIL, KEY_OVERRUN and KEY_CODE with the unread key",
                              CSR_KEY_AVAIL | (code << CSR_KEY_CODE_LSB),
                              csr & (CSR_KEY_AVAIL | CSR_KEY_OVERRUN | (0xFu << CSR_KEY_CODE_LSB)));
  }

  // The probe key pressed at the halted calculator and START placed so that the keypad
  // accepts it `offset` clocks after START's accepting edge. The acceptance edge is the
  // keypad model's, computed ahead from the plant; the strobe must come at that edge.
  void probe(int offset) {
    const int position = pcalc_model::position_of_key_code(KEY_PROBE);
    halt_seen_ = harness_.cycles();
    const size_t before = panel_.dut_keys().size();
    panel_.plant().press(position, panel_.next_quiet());
    predicted_accept_ = predict_accept(KEY_TIMEOUT);
    if (predicted_accept_ == 0) {
      harness_.fail("keypad model: the probe key is never accepted");
      return;
    }
    const uint64_t start_edge = static_cast<uint64_t>(static_cast<int64_t>(predicted_accept_) - offset);
    // START is accepted at the edge after the clock in which the BFM first drives it: with no
    // idle gap, the edge after the current clock.
    if (harness_.cycles() + 1 > start_edge) {
      harness_.fail("START edge " + std::to_string(start_edge) + " already passed");
      return;
    }
    harness_.clock(static_cast<int>(start_edge - 1 - harness_.cycles()));
    harness_.set_max_gap(0);
    harness_.start(CALC_ENTRY, true);
    harness_.set_max_gap(2);
    start_edge_ = harness_.last_response_cycle();
    if (start_edge_ != start_edge)
      harness_.fail("START accepted at edge " + std::to_string(start_edge_) + ", scheduled for " +
                    std::to_string(start_edge));
    model_.start();
    if (panel_.dut_keys().size() == before &&
        !harness_.wait_until([&](Harness&) { return panel_.dut_keys().size() > before; }, KEY_TIMEOUT)) {
      harness_.fail("no key_valid_o for the probe key");
      return;
    }
    ++keys_pressed_;
    const KeyStrobe probe_strobe = panel_.dut_keys()[before];
    accept_edge_ = probe_strobe.cycle;
    if (probe_strobe.code != KEY_PROBE)
      harness_.fail("key_code_o " + std::to_string(probe_strobe.code) + " for the probe key");
    if (accept_edge_ != predicted_accept_)
      harness_.fail("probe key accepted at edge " + std::to_string(accept_edge_) +
                    ", the keypad model's edge is " + std::to_string(predicted_accept_));
    // The chapter: accepted at START's edge or later, the key is processed; earlier, dropped.
    if (accept_edge_ >= start_edge_) model_.key(KEY_PROBE);
    const uint64_t release_at = std::max(accept_edge_, start_edge_) + PROBE_HOLD_TICKS * TOP_SCAN_DIV;
    if (harness_.cycles() < release_at) harness_.clock(static_cast<int>(release_at - harness_.cycles()));
    panel_.plant().release(position, panel_.next_quiet());
    harness_.clock(static_cast<int>(SETTLE_CLOCKS));
  }

  int64_t measured_offset() const {
    return static_cast<int64_t>(accept_edge_) - static_cast<int64_t>(start_edge_);
  }

  // The display while halted, the display settled after START and the key, the strobe count
  // and the CSR at the end. Returns the settled display as the chapter's text.
  std::string finish() {
    const CalcDisplay expected = model_.display();
    const auto& periods = panel_.capture().periods();
    size_t halted_periods = 0, settled_periods = 0;
    bool halted_ok = true, settled_ok = true;
    std::string seen_settled;
    const uint64_t settled_from = std::max(accept_edge_, start_edge_) + DISPLAY_BOUND;
    CalcDisplay last_seen = pcalc_model::blank_display();
    for (const auto& period : periods) {
      if (!period.complete) continue;
      if (period.start >= halt_seen_ + DISPLAY_BOUND && period.start + period.length <= start_edge_) {
        ++halted_periods;
        halted_ok = halted_ok && period.code == static_cast<int>(halted_display_.codes[period.digit]);
      }
      if (period.start >= settled_from) {
        ++settled_periods;
        settled_ok = settled_ok && period.code == static_cast<int>(expected.codes[period.digit]);
        last_seen.codes[period.digit] = period.code < 0 ? 0xA : static_cast<unsigned>(period.code);
      }
    }
    if (halted_periods < static_cast<size_t>(pcalc_model::DISPLAY_DIGITS) || !halted_ok)
      harness_.fail("halted display: expected '" + pcalc_model::display_text(halted_display_) +
                    "' in every digit period before START (" + std::to_string(halted_periods) +
                    " periods)");
    if (settled_periods < static_cast<size_t>(pcalc_model::DISPLAY_DIGITS) || !settled_ok)
      harness_.fail("display after START and the key accepted at offset " +
                    std::to_string(measured_offset()) + ": expected '" +
                    pcalc_model::display_text(expected) + "', last seen '" +
                    pcalc_model::display_text(last_seen) + "'");
    for (const auto& glitch : panel_.capture().glitches()) harness_.fail("display glitch: " + glitch);
    if (panel_.dut_keys().size() != keys_pressed_)
      harness_.fail(std::to_string(panel_.dut_keys().size()) + " key strobes for " +
                    std::to_string(keys_pressed_) + " keys pressed");
    // Running, no cause, the probe key gone (dropped or taken), its code kept. KEY_OVERRUN only
    // for a probe key accepted over the unread key before START's edge (START leaves it);
    // accepted at that edge or later, the discard has emptied the register first.
    const bool overrun = unread_key_ && accept_edge_ < start_edge_;
    const uint32_t csr = harness_.csr();
    const uint32_t want = CSR_RUNNING | CSR_IRQ_EN | (overrun ? CSR_KEY_OVERRUN : 0) |
                          (KEY_PROBE << CSR_KEY_CODE_LSB);
    const uint32_t mask = CSR_RUNNING | CSR_IRQ_EN | CSR_CAUSES | CSR_KEY_OVERRUN | CSR_KEY_AVAIL |
                          (0xFu << CSR_KEY_CODE_LSB);
    harness_.expect_eq("CSR RUNNING, IRQ_EN, causes, KEY_OVERRUN, KEY_AVAIL, KEY_CODE at the end", want,
                       csr & mask);
    overrun_seen_ = (csr & CSR_KEY_OVERRUN) != 0;
    return pcalc_model::display_text(expected);
  }
  bool overrun_seen() const { return overrun_seen_; }

 private:
  static constexpr uint64_t PLANT_SALT = 0x5E7A;

  bool expect_halt_cause(uint32_t cause, const std::string& what) {
    const uint32_t csr = harness_.csr();
    return harness_.expect_eq("CSR RUNNING and causes " + what, cause, csr & (CSR_RUNNING | CSR_CAUSES));
  }

  // The edge at which the keypad model, run ahead on the plant, accepts a key; 0 for none.
  uint64_t predict_accept(uint64_t horizon) const {
    KeypadModel ahead = panel_.keypad_model();
    const uint64_t now = harness_.cycles();
    for (uint64_t clock = now + 1; clock <= now + horizon; ++clock) {
      ahead.edge(panel_.tick_at(clock),
                 [&](int position) { return panel_.plant().closed(position, clock); }, false, false);
      if (ahead.key_valid()) return clock;
    }
    return 0;
  }

  Harness harness_;
  CalcKeyRulesArmed key_rules_armed_;
  CalcPanel panel_;
  CalcModel model_;
  pcalc_model::CalcOutcome last_outcome_{};
  CalcDisplay halted_display_ = pcalc_model::blank_display();
  bool unread_key_ = false;
  bool overrun_seen_ = false;
  uint64_t halt_seen_ = 0;
  uint64_t predicted_accept_ = 0;
  uint64_t start_edge_ = 0;
  uint64_t accept_edge_ = 0;
  size_t keys_pressed_ = 0;
};

std::string offset_text(int offset) { return (offset > 0 ? "+" : "") + std::to_string(offset); }

// Every offset on a fresh harness; the PASS line lists each offset's settled display (and
// KEY_OVERRUN when the CSR shows it at the end).
void start_key_offsets(int digits, HaltKind kind, uint64_t seed, const char* name,
                       std::vector<std::string>& failures, std::vector<std::string>& notes) {
  std::string shown;
  for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; ++offset) {
    StartKeyRun run(digits, seed + static_cast<uint64_t>(offset - OFFSET_FIRST),
                    std::string(name) + " k=" + offset_text(offset));
    std::string text = "none";
    if (run.boot() && run.halt(kind)) {
      run.probe(offset);
      text = run.finish();
    }
    std::replace(text.begin(), text.end(), ' ', '.');
    if (run.overrun_seen()) text += "+KEY_OVERRUN";
    shown += " k" + offset_text(offset) + ":" + text;
    run.harness().report(failures, notes);
  }
  notes.push_back("displays" + shown);
}

constexpr uint64_t SEED_START_KEY_STOP = 0x57A2D0;
constexpr uint64_t SEED_START_KEY_DIV_ZERO = 0x57A2D7;
constexpr uint64_t SEED_START_KEY_UNREAD = 0x57A2DE;

}  // namespace

// After STOP (the display shows 8): accepted at START's edge - 2 or - 1, the 5 is dropped and
// the display shows 0; at the edge or 1..3 clocks later it shows 5.
PCALC_TOP_TEST(calc_start_key_after_stop) {
  start_key_offsets(digits, HaltKind::STOP, SEED_START_KEY_STOP, "calc_start_key_after_stop", failures,
                    notes);
}

// The same after the DIV_ZERO halt of 7 / 0 = (the display shows the error pattern).
PCALC_TOP_TEST(calc_start_key_after_div_zero) {
  start_key_offsets(digits, HaltKind::DIV_ZERO, SEED_START_KEY_DIV_ZERO, "calc_start_key_after_div_zero",
                    failures, notes);
}

// After STOP with a 3 accepted at the halted calculator and unread: the 5 accepted before
// START's edge sets KEY_OVERRUN (and is dropped with the 3); at the edge or later it replaces
// the dropped 3 with no overrun and is processed.
PCALC_TOP_TEST(calc_start_key_over_unread) {
  start_key_offsets(digits, HaltKind::STOP_UNREAD, SEED_START_KEY_UNREAD, "calc_start_key_over_unread",
                    failures, notes);
}

}  // namespace pcalc_tb
