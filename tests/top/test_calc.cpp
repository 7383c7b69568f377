// Top-level calculator tests: ucode/calc.hex loaded and started over Wishbone, then keys pressed
// with bounce on the keypad ports and every display read back from the display ports, each
// compared with the calculator model; the CSR only for the DIV_ZERO halt, KEY_OVERRUN and
// KEY_AVAIL. The key-take checker's calculator rules are armed, the return-stack depth watched.
#include <algorithm>
#include <cstdio>
#include <fstream>
#include <random>
#include <sstream>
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
using pcalc_model::CalcMode;
using pcalc_model::CalcModel;
using pcalc_model::CalcOutcome;
using pcalc_model::DisplayCapture;

constexpr unsigned PSTORE_WORDS = 256;
constexpr char SPEC_FIGURES[] = "tests/cases/calc_spec_figures.txt";
constexpr char DIRECTED_SEQUENCES[] = "tests/cases/calc_directed.txt";
constexpr char SHORT_SEQUENCES[] = "tests/cases/calc_short.txt";
// The calculator's conventions in chapter Shipped micro-programs: the TRAP of show_error after a
// divide by zero, and at most three return-stack entries (the key handler, apply, and the
// multiply or divide).
constexpr unsigned CALC_DIV_ZERO_TRAP_PC = 58;
constexpr int CALC_STACK_DEPTH_MAX = 3;
// A key strobe may trail the keypad model's acceptance edge by this many clocks here.
constexpr uint64_t KEY_SLACK = 3;
// Bounce, hold and gap ranges of a key, in scan ticks.
constexpr unsigned BOUNCE_IN_TICKS_MAX = 6;
constexpr unsigned BOUNCE_OUT_TICKS_MAX = 4;
constexpr unsigned HOLD_TICKS_MAX = 8;
constexpr unsigned GAP_TICKS_MAX = 3;
constexpr unsigned BOUNCE_MAX_GAP = 12;
// A key pressed at the strobe of the key before chatters this long, over that key's work.
constexpr unsigned OVERLAP_BOUNCE_TICKS = 8;
constexpr unsigned KNOCK_TICKS_MAX = 20;
// Longest wait for a strobe: a scan round to reach the key, its bounce, 61 reads.
// A bounce may let the scan pass the key once more, hence two rounds.
constexpr uint64_t KEY_TIMEOUT_TICKS = 2 * pcalc_model::KEY_POSITIONS + OVERLAP_BOUNCE_TICKS +
                                       pcalc_model::PRESSED_TICKS_TO_ACCEPT + 8;
// Long enough for a display to appear within the bound and then show one whole frame.
constexpr uint64_t SETTLE_TICKS = DISPLAY_BOUND_TICKS + pcalc_model::DISPLAY_DIGITS + 1;
constexpr uint64_t HALT_TIMEOUT = DISPLAY_BOUND;
// The requirement's divide limit, 12 * DIGITS + 8 cycles.
constexpr uint64_t DIVIDE_CYCLES_PER_DIGIT = 12;
constexpr uint64_t DIVIDE_CYCLES_FIXED = 8;
constexpr size_t HISTORY_KEYS = 16;

// Named seeds: keypad plant bounce and key timing of each test, random key streams.
constexpr uint64_t SEED_PLANT_DIRECTED = 0x7E1EC0DE;
constexpr uint64_t SEED_PLANT_SHORT = 0x5C0A7D1F;
constexpr uint64_t SEED_PLANT_TRAP = 0x7A5BD0E7;
constexpr uint64_t SEED_RANDOM_GARNET = 0x6A44E701;
constexpr uint64_t SEED_RANDOM_HEMATITE = 0x4E3A7172;
constexpr uint64_t SEED_RANDOM_IOLITE = 0x101173E3;
// Random keys per seed and width: the three seeds and the directed test stay under a minute.
constexpr int RANDOM_KEYS = 1000;
// At most this many intended divides by zero per random run (each halts and restarts).
constexpr int RANDOM_DIV_ZERO_MAX = 3;

// What the display must show from a key strobe (or a START) on.
struct Expectation {
  uint64_t from;
  CalcDisplay display;
  std::string what;
  bool timed;        // a key: counts toward the worst key-to-display time
  bool interrupted;  // a reset came before the key's work was done: nothing to check
};

// How one key is pressed, in clocks.
struct KeyTiming {
  uint64_t bounce_in;
  uint64_t hold;
  uint64_t bounce_out;
  uint64_t gap;
};

const char* mode_name(CalcMode mode) {
  switch (mode) {
    case CalcMode::FIRST:
      return "FIRST";
    case CalcMode::OP:
      return "OP";
    case CalcMode::SECOND:
      return "SECOND";
    case CalcMode::RESULT:
      return "RESULT";
    default:
      return "ERROR";
  }
}
constexpr int MODE_COUNT = 5;

// The front panel follows the top through its cycle hook; the calculator model follows every
// accepted key.
class CalcRig {
 public:
  CalcRig(Harness& harness, uint64_t plant_seed)
      : harness_(harness), panel_(harness, plant_seed), timing_random_(plant_seed) {
    reset_stack_depth_run();
    panel_.reset(false);
  }

  // Loads the calculator program and starts it; a missing image fails the test.
  bool boot() {
    std::vector<uint32_t> image;
    try {
      image = load_hex(CALC_IMAGE);
    } catch (const std::exception&) {
      harness_.fail(std::string(CALC_IMAGE) + " has a line that is not a hexadecimal word");
      return false;
    }
    if (image.empty()) {
      harness_.fail(std::string(CALC_IMAGE) + " is missing or empty: no calculator program to run");
      return false;
    }
    if (image.size() > PSTORE_WORDS) {
      harness_.fail(std::string(CALC_IMAGE) + " holds " + std::to_string(image.size()) +
                    " words, more than the program store");
      return false;
    }
    harness_.load_program(image, 0);
    start_program("START");
    return !harness_.failed();
  }

  // Host START: the calculator cleared, the display shows 0. Before it, KEY_OVERRUN must be
  // set exactly when two or more keys were accepted at the halted calculator (the first lost,
  // as every key pressed there does nothing); it is then cleared, so that finish() sees only
  // what happens while the program runs.
  void start_program(const std::string& what) {
    if (started_) {
      const uint32_t csr = harness_.csr();
      const bool overrun_expected = halted_keys_ >= 2;
      if (((csr & CSR_KEY_OVERRUN) != 0) != overrun_expected)
        harness_.fail(what + ": KEY_OVERRUN " + ((csr & CSR_KEY_OVERRUN) ? "set" : "clear") +
                      " after " + std::to_string(halted_keys_) + " keys at the halted calculator");
      if (csr & CSR_KEY_OVERRUN) harness_.clear_causes(CSR_KEY_OVERRUN);
    }
    halted_keys_ = 0;
    started_ = true;
    harness_.start(CALC_ENTRY, true);
    model_.start();
    program_running_ = true;
    history_.clear();
    push_expectation(harness_.last_response_cycle(), model_.display(), what, false);
    if (!harness_.wait_until([](Harness& h) { return h.dut().irq_o == 0; }, HALT_TIMEOUT))
      harness_.fail(what + ": irq_o still high after START");
  }

  KeyTiming random_timing() {
    std::uniform_int_distribution<uint64_t> bounce_in(0, BOUNCE_IN_TICKS_MAX * TOP_SCAN_DIV);
    std::uniform_int_distribution<uint64_t> hold(0, HOLD_TICKS_MAX * TOP_SCAN_DIV);
    std::uniform_int_distribution<uint64_t> bounce_out(0, BOUNCE_OUT_TICKS_MAX * TOP_SCAN_DIV);
    std::uniform_int_distribution<uint64_t> gap(TOP_SCAN_DIV, GAP_TICKS_MAX * TOP_SCAN_DIV);
    return {bounce_in(timing_random_), hold(timing_random_), bounce_out(timing_random_),
            gap(timing_random_)};
  }

  // Presses a key and waits for its strobe. overlap_code >= 0: at the strobe this key is
  // released and that key pressed at once, with bounce over the work this key started; the
  // next type() of that key then only waits for its strobe. False when no key came or the
  // sequencer halted (a START is needed before the next key).
  bool type(unsigned code, const std::string& context, int overlap_code = -1,
            bool reset_during_work = false) {
    if (!program_running_) return type_while_halted(code, context);
    const int position = pcalc_model::position_of_key_code(code);
    const KeyTiming timing = random_timing();
    if (pending_position_ != position) {
      if (pending_position_ >= 0) panel_.plant().release(pending_position_, panel_.next_quiet());
      panel_.plant().press(position, panel_.next_quiet(), timing.bounce_in, BOUNCE_MAX_GAP);
    }
    pending_position_ = -1;
    history_.push_back(pcalc_model::key_legend(code));
    if (history_.size() > HISTORY_KEYS) history_.erase(history_.begin());
    const std::string what = context + " keys '" + keys_text() + "'";
    const size_t before = panel_.dut_keys().size();
    if (!harness_.wait_until([&](Harness&) { return panel_.dut_keys().size() > before; },
                             KEY_TIMEOUT_TICKS * TOP_SCAN_DIV)) {
      harness_.fail(what + ": no key_valid_o for key " + pcalc_model::key_legend(code));
      panel_.plant().release(position, panel_.next_quiet());
      harness_.clock(static_cast<int>(TOP_SCAN_DIV * 2));
      return false;
    }
    const KeyStrobe strobe = panel_.dut_keys()[before];
    if (strobe.code != code)
      harness_.fail(what + ": key_code_o " + std::to_string(strobe.code) + " for key " +
                    pcalc_model::key_legend(code));
    ++keys_typed_;
    ++keys_by_mode_[static_cast<int>(model_.mode())];
    if (code == pcalc_model::CALC_KEY_CLEAR) clear_modes_ |= 1u << static_cast<int>(model_.mode());
    const CalcOutcome outcome = model_.key(code);
    push_expectation(strobe.cycle, outcome.display, what, true);
    if (reset_during_work) {
      reset_in_operation(position, strobe.cycle);
      return false;
    }
    if (overlap_code >= 0) {
      panel_.plant().release(position, panel_.next_quiet(), timing.bounce_out, BOUNCE_MAX_GAP);
      pending_position_ = pcalc_model::position_of_key_code(static_cast<unsigned>(overlap_code));
      panel_.plant().press(pending_position_, panel_.next_quiet(),
                           OVERLAP_BOUNCE_TICKS * TOP_SCAN_DIV, BOUNCE_MAX_GAP);
      ++overlapped_;
    }
    bool running = true;
    if (outcome.div_zero_halt) {
      running = false;
      program_running_ = false;
      expect_div_zero_halt(what);
    }
    if (overlap_code < 0) {
      harness_.clock(static_cast<int>(timing.hold));
      panel_.plant().release(position, panel_.next_quiet(), timing.bounce_out, BOUNCE_MAX_GAP);
      // The scanner must read the key released before the same key can come again.
      const uint64_t released = panel_.plant().last_change(position) + timing.gap;
      if (harness_.cycles() < released)
        harness_.clock(static_cast<int>(released - harness_.cycles()));
    }
    if (running && harness_.dut().irq_o) {
      // An unexpected halt: reported, then both restarted so the run goes on.
      const uint32_t csr = harness_.csr();
      harness_.fail(what + ": sequencer halted, CSR " + hex64(csr) + ", model mode " +
                    mode_name(model_.mode()));
      settle();
      start_program(context + " START after an unexpected halt");
      return false;
    }
    if (!running) settle();
    return running;
  }

  // A key at a halted calculator: the keypad still accepts it, the program does not run to
  // take it, and the next START discards it (the calculator chapter, State), so the model
  // never sees it and the display stays as it was. Always false: the sequencer is halted.
  bool type_while_halted(unsigned code, const std::string& context) {
    const int position = pcalc_model::position_of_key_code(code);
    const KeyTiming timing = random_timing();
    if (pending_position_ >= 0) panel_.plant().release(pending_position_, panel_.next_quiet());
    pending_position_ = -1;
    panel_.plant().press(position, panel_.next_quiet(), timing.bounce_in, BOUNCE_MAX_GAP);
    history_.push_back(pcalc_model::key_legend(code) + "(halted)");
    if (history_.size() > HISTORY_KEYS) history_.erase(history_.begin());
    const std::string what = context + " keys '" + keys_text() + "'";
    const size_t before = panel_.dut_keys().size();
    if (!harness_.wait_until([&](Harness&) { return panel_.dut_keys().size() > before; },
                             KEY_TIMEOUT_TICKS * TOP_SCAN_DIV)) {
      harness_.fail(what + ": no key_valid_o for key " + pcalc_model::key_legend(code));
    } else {
      ++keys_typed_;
      ++halted_keys_;
      if (panel_.dut_keys()[before].code != code)
        harness_.fail(what + ": key_code_o " + std::to_string(panel_.dut_keys()[before].code) +
                      " for key " + pcalc_model::key_legend(code));
    }
    harness_.clock(static_cast<int>(timing.hold));
    panel_.plant().release(position, panel_.next_quiet(), timing.bounce_out, BOUNCE_MAX_GAP);
    const uint64_t released = panel_.plant().last_change(position) + timing.gap;
    if (harness_.cycles() < released)
      harness_.clock(static_cast<int>(released - harness_.cycles()));
    return false;
  }

  // Chatter on a key, shorter than the debounce window: no key, the display unchanged.
  void knock(unsigned code) {
    const int position = pcalc_model::position_of_key_code(code);
    std::uniform_int_distribution<uint64_t> length(TOP_SCAN_DIV, KNOCK_TICKS_MAX * TOP_SCAN_DIV);
    const size_t before = panel_.dut_keys().size();
    panel_.plant().chatter(position, panel_.next_quiet(), length(timing_random_), BOUNCE_MAX_GAP);
    const uint64_t quiet_again = panel_.plant().last_change(position) + 2 * TOP_SCAN_DIV;
    if (harness_.cycles() < quiet_again)
      harness_.clock(static_cast<int>(quiet_again - harness_.cycles()));
    if (panel_.dut_keys().size() != before)
      harness_.fail("knock on key " + pcalc_model::key_legend(code) + " gave a key after '" +
                    keys_text() + "'");
    ++knocks_;
  }

  void run_ticks(uint64_t ticks) { harness_.clock(static_cast<int>(ticks * TOP_SCAN_DIV)); }
  void settle() { run_ticks(SETTLE_TICKS); }
  const CalcModel& model() const { return model_; }
  bool pending_press() const { return pending_position_ >= 0; }

  // After the last key: every display against the model, the key strobes against the
  // keypad model, no overrun, still running, and the display timing.
  void finish() {
    if (pending_position_ >= 0) {
      panel_.plant().release(pending_position_, panel_.next_quiet());
      pending_position_ = -1;
    }
    settle();
    check_displays();
    check_keys();
    const uint32_t csr = harness_.csr();
    if (!(csr & CSR_RUNNING))
      harness_.fail("calculator program not running at the end: CSR " + hex64(csr));
    if (csr & CSR_KEY_OVERRUN)
      harness_.fail("KEY_OVERRUN set: a key was accepted before the last was taken");
    if (csr & CSR_KEY_AVAIL)
      harness_.fail("KEY_AVAIL set at the end: the program never took the last key");
    if (stack_depth_run_max() > CALC_STACK_DEPTH_MAX)
      harness_.fail("return stack held " + std::to_string(stack_depth_run_max()) +
                    " entries, the chapter's maximum is " + std::to_string(CALC_STACK_DEPTH_MAX));
    if (csr & CSR_CAUSES) harness_.fail("halt cause set at the end: CSR " + hex64(csr));
    const DisplayCapture& capture = panel_.capture();
    for (const auto& glitch : capture.glitches()) harness_.fail("display glitch: " + glitch);
    if (capture.gaps() != 0)
      harness_.fail(std::to_string(capture.gaps()) + " dark gaps on disp_com_o");
    if (capture.lit_min() != TOP_SCAN_DIV || capture.lit_max() != TOP_SCAN_DIV)
      harness_.fail("lit period " + std::to_string(capture.lit_min()) + ".." +
                    std::to_string(capture.lit_max()) + ", target " +
                    std::to_string(TOP_SCAN_DIV));
    harness_.note("worst_key_to_display=" + std::to_string(worst_) + " clocks (bound " +
                  std::to_string(DISPLAY_BOUND) + ", over " + std::to_string(timed_changes_) +
                  " keys that changed the display)");
    harness_.note(
        "keys=" + std::to_string(keys_typed_) + " overlapped=" + std::to_string(overlapped_) +
        " knocks=" + std::to_string(knocks_) + " div_zero_halts=" + std::to_string(halts_) +
        " resets=" + std::to_string(resets_));
    std::string modes;
    for (int mode = 0; mode < MODE_COUNT; ++mode)
      modes += std::string(mode ? "," : "") + mode_name(static_cast<CalcMode>(mode)) + ":" +
               std::to_string(keys_by_mode_[mode]);
    harness_.note("keys_by_mode=" + modes);
    harness_.note("stack_depth_max=" + std::to_string(stack_depth_run_max()) + " (at most " +
                  std::to_string(CALC_STACK_DEPTH_MAX) + ")");
  }

  unsigned clear_modes() const { return clear_modes_; }
  std::string keys_text() const {
    std::string text;
    for (const auto& key : history_) text += (text.empty() ? "" : " ") + key;
    return text;
  }
  void forget_history() { history_.clear(); }

 private:
  void push_expectation(uint64_t from, const CalcDisplay& display, const std::string& what,
                        bool timed) {
    expectations_.push_back({from, display, what, timed, false});
  }

  // Reset while the program works on the key just accepted (half the divide's cycle limit
  // after its strobe): the sequencer halts with no cause, the display blanks, the program
  // store keeps the program for the START that must follow.
  void reset_in_operation(int position, uint64_t strobe) {
    panel_.plant().release(position, panel_.next_quiet());
    const uint64_t reset_at =
        strobe + (DIVIDE_CYCLES_PER_DIGIT * harness_.digits() + DIVIDE_CYCLES_FIXED) / 2;
    if (harness_.cycles() < reset_at)
      harness_.clock(static_cast<int>(reset_at - harness_.cycles()));
    expectations_.back().interrupted = true;
    panel_.reset(true);
    program_running_ = false;
    halted_keys_ = 0;
    push_expectation(panel_.reset_edge(), pcalc_model::blank_display(),
                     "reset during the work of key '" + keys_text() + "'", false);
    ++resets_;
    settle();
    const uint32_t csr = harness_.csr();
    if ((csr & CSR_RUNNING) || (csr & CSR_CAUSES))
      harness_.fail("after a reset in operation CSR " + hex64(csr) +
                    ", expected halted with no cause");
  }

  void expect_div_zero_halt(const std::string& what) {
    if (!harness_.wait_until([](Harness& h) { return h.dut().irq_o != 0; }, HALT_TIMEOUT)) {
      harness_.fail(what + ": no halt (irq_o) after a divide by zero");
      return;
    }
    const uint32_t csr = harness_.csr();
    if ((csr & CSR_RUNNING) || !(csr & CSR_DIV_ZERO) || (csr & (CSR_CAUSES & ~CSR_DIV_ZERO)))
      harness_.fail(what + ": after a divide by zero CSR " + hex64(csr) +
                    ", expected halted with DIV_ZERO only");
    ++halts_;
  }

  // For each expectation, the digit periods that start after its strobe and no later than
  // the next one's: from some boundary on they all show the expected codes, that boundary is
  // within the bound, and every period before it still shows the previous display.
  void check_displays() {
    const auto& periods = panel_.capture().periods();
    size_t first = 0;
    CalcDisplay previous = pcalc_model::blank_display();
    for (size_t i = 0; i < expectations_.size(); ++i) {
      const Expectation& expected = expectations_[i];
      const std::string label =
          expected.what + " (strobe at clock " + std::to_string(expected.from) + ")";
      const uint64_t end =
          i + 1 < expectations_.size() ? expectations_[i + 1].from : harness_.cycles();
      while (first < periods.size() && periods[first].start <= expected.from) ++first;
      size_t last = first;
      while (last < periods.size() && periods[last].start <= end) ++last;
      if (expected.interrupted) {
        first = last;
        previous = expected.display;
        continue;
      }
      size_t shown_from = last;
      while (shown_from > first &&
             periods[shown_from - 1].code ==
                 static_cast<int>(expected.display.codes[periods[shown_from - 1].digit]))
        --shown_from;
      if (last - shown_from < static_cast<size_t>(pcalc_model::DISPLAY_DIGITS)) {
        harness_.fail(label + ": expected '" + pcalc_model::display_text(expected.display) +
                      "', seen '" + seen_text(first, last) + "'");
      } else {
        const uint64_t latency = periods[shown_from].start - expected.from;
        if (latency > DISPLAY_BOUND)
          harness_.fail(label + ": display after " + std::to_string(latency) + " clocks, bound " +
                        std::to_string(DISPLAY_BOUND));
        for (size_t k = first; k < shown_from; ++k)
          if (periods[k].code != static_cast<int>(previous.codes[periods[k].digit])) {
            harness_.fail(label + ": digit " + std::to_string(periods[k].digit) + " showed code " +
                          std::to_string(periods[k].code) + " between '" +
                          pcalc_model::display_text(previous) + "' and '" +
                          pcalc_model::display_text(expected.display) + "'");
            break;
          }
        if (expected.timed && expected.display != previous) {
          worst_ = std::max(worst_, latency);
          ++timed_changes_;
        }
      }
      previous = expected.display;
      first = last;
    }
  }

  // The display the last period of each digit in [first, last) showed.
  std::string seen_text(size_t first, size_t last) const {
    const auto& periods = panel_.capture().periods();
    CalcDisplay seen = pcalc_model::blank_display();
    bool lit[pcalc_model::DISPLAY_DIGITS] = {};
    for (size_t k = first; k < last; ++k) {
      seen.codes[periods[k].digit] =
          periods[k].code < 0 ? 0xA : static_cast<unsigned>(periods[k].code);
      lit[periods[k].digit] = true;
    }
    std::string text = pcalc_model::display_text(seen);
    for (int digit = 0; digit < pcalc_model::DISPLAY_DIGITS; ++digit)
      if (!lit[digit]) return text + " (not every digit lit before the next key)";
    return text;
  }

  void check_keys() {
    const std::vector<KeyStrobe>& dut_keys = panel_.dut_keys();
    const std::vector<KeyStrobe>& model_keys = panel_.model_keys();
    if (dut_keys.size() != model_keys.size() || dut_keys.size() != keys_typed_)
      harness_.fail(std::to_string(dut_keys.size()) + " key strobes, keypad model " +
                    std::to_string(model_keys.size()) + ", keys typed " +
                    std::to_string(keys_typed_));
    for (size_t i = 0; i < dut_keys.size() && i < model_keys.size(); ++i)
      if (dut_keys[i].code != model_keys[i].code || dut_keys[i].cycle < model_keys[i].cycle ||
          dut_keys[i].cycle > model_keys[i].cycle + KEY_SLACK) {
        harness_.fail(
            "key strobe " + std::to_string(i) + " code " + std::to_string(dut_keys[i].code) +
            " at " + std::to_string(dut_keys[i].cycle) + ", keypad model code " +
            std::to_string(model_keys[i].code) + " at " + std::to_string(model_keys[i].cycle));
        break;
      }
  }

  Harness& harness_;
  CalcKeyRulesArmed key_rules_armed_;
  CalcPanel panel_;
  std::mt19937_64 timing_random_;
  CalcModel model_;
  bool program_running_ = false;
  unsigned halted_keys_ = 0;  // keys accepted at the halted calculator since the last START
  bool started_ = false;
  int pending_position_ = -1;
  std::vector<Expectation> expectations_;
  std::vector<std::string> history_;
  size_t keys_typed_ = 0;
  unsigned keys_by_mode_[MODE_COUNT] = {};
  unsigned clear_modes_ = 0;
  unsigned overlapped_ = 0;
  unsigned knocks_ = 0;
  unsigned halts_ = 0;
  unsigned resets_ = 0;
  uint64_t worst_ = 0;
  unsigned timed_changes_ = 0;
};

// One token of a case file: a key, a knock, the host START.
struct Token {
  enum class Kind { KEY, OVERLAPPED_KEY, KNOCK, START, RESET } kind;
  unsigned code;
};

std::string trim(const std::string& text) {
  const size_t first = text.find_first_not_of(" \t\r");
  if (first == std::string::npos) return "";
  const size_t last = text.find_last_not_of(" \t\r");
  return text.substr(first, last - first + 1);
}

// Splits "12 + ^3 ~C START" into tokens; false with a message on anything else.
bool parse_keys(const std::string& text, std::vector<Token>& tokens, std::string& error) {
  std::istringstream words(text);
  std::string word;
  while (words >> word) {
    if (word == "START") {
      tokens.push_back({Token::Kind::START, 0});
      continue;
    }
    if (word == "RESET") {
      if (tokens.empty() || tokens.back().kind != Token::Kind::KEY) {
        error = "RESET must follow a key";
        return false;
      }
      tokens.push_back({Token::Kind::RESET, 0});
      continue;
    }
    Token::Kind kind = Token::Kind::KEY;
    if (word[0] == '^' || word[0] == '~') {
      kind = word[0] == '^' ? Token::Kind::OVERLAPPED_KEY : Token::Kind::KNOCK;
      word = word.substr(1);
    }
    const bool all_digits = !word.empty() && std::all_of(word.begin(), word.end(), [](char c) {
      return c >= '0' && c <= '9';
    });
    if (all_digits && word.size() > 1 && kind == Token::Kind::KEY) {
      for (char digit : word) tokens.push_back({kind, static_cast<unsigned>(digit - '0')});
      continue;
    }
    const int code = pcalc_model::key_of_legend(word);
    if (code < 0) {
      error = "unknown key '" + word + "'";
      return false;
    }
    if (kind == Token::Kind::OVERLAPPED_KEY &&
        (tokens.empty() || tokens.back().kind == Token::Kind::START ||
         tokens.back().kind == Token::Kind::KNOCK ||
         tokens.back().code == static_cast<unsigned>(code))) {
      error = "^" + word + " must follow a different key";
      return false;
    }
    tokens.push_back({kind, static_cast<unsigned>(code)});
  }
  return true;
}

// Lines of a case file without comments and blank lines; false when it cannot be read.
bool read_case_lines(const char* path, std::vector<std::string>& lines) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    line = trim(line);
    if (line.empty() || line[0] == '#') continue;
    lines.push_back(line);
  }
  return true;
}

// Types a parsed sequence; tokens[i + 1] overlapped with tokens[i] is pressed at i's strobe.
void type_tokens(CalcRig& rig, const std::vector<Token>& tokens, const std::string& context) {
  for (size_t i = 0; i < tokens.size(); ++i) {
    const Token& token = tokens[i];
    if (token.kind == Token::Kind::START) {
      rig.start_program(context + " START");
      continue;
    }
    if (token.kind == Token::Kind::KNOCK) {
      rig.knock(token.code);
      continue;
    }
    if (token.kind == Token::Kind::RESET) continue;
    const bool overlap_next =
        i + 1 < tokens.size() && tokens[i + 1].kind == Token::Kind::OVERLAPPED_KEY;
    const bool reset_next = i + 1 < tokens.size() && tokens[i + 1].kind == Token::Kind::RESET;
    rig.type(token.code, context, overlap_next ? static_cast<int>(tokens[i + 1].code) : -1,
             reset_next);
  }
}

}  // namespace

// The calculator model against the figures the calculator chapter states (no DUT).
PCALC_TOP_TEST(calc_model_spec_figures) {
  std::vector<std::string> lines;
  if (!read_case_lines(SPEC_FIGURES, lines)) {
    failures.push_back(std::string(SPEC_FIGURES) + " cannot be read");
    return;
  }
  unsigned checked = 0;
  for (const auto& line : lines) {
    const size_t arrow = line.find("=>");
    std::vector<Token> tokens;
    std::string error;
    std::istringstream expected_words(arrow == std::string::npos ? "" : line.substr(arrow + 2));
    std::vector<std::string> expected;
    std::string word;
    while (expected_words >> word) expected.push_back(word);
    const bool want_halt = expected.size() == 5 && expected[4] == "halt";
    if (arrow == std::string::npos || !(expected.size() == 4 || want_halt) ||
        !parse_keys(line.substr(0, arrow), tokens, error)) {
      failures.push_back(std::string(SPEC_FIGURES) + ": bad line '" + line + "' " + error);
      continue;
    }
    CalcModel model;
    bool halted = false;
    CalcDisplay shown = model.display();
    for (const auto& token : tokens) {
      const CalcOutcome outcome = model.key(token.code);
      shown = outcome.display;
      halted = outcome.div_zero_halt;
    }
    std::string text;
    for (size_t k = 0; k < 4; ++k) text += (k ? " " : "") + expected[k];
    if (pcalc_model::display_text(shown) != text || halted != want_halt)
      failures.push_back("model after '" + trim(line.substr(0, arrow)) + "': '" +
                         pcalc_model::display_text(shown) + (halted ? "' halt" : "'") +
                         ", the specification '" + text + (want_halt ? "' halt" : "'"));
    ++checked;
  }
  if (checked == 0) failures.push_back(std::string(SPEC_FIGURES) + " holds no figure");
  notes.push_back("figures=" + std::to_string(checked) + " digits=" + std::to_string(digits) +
                  " (model is width-independent)");
}

namespace {
// Types every "name: keys" sequence of a case file through the ports, each after a clear key,
// each display after each key against the model; false when the file cannot be read.
bool run_sequences(Harness& harness, CalcRig& rig, const char* path) {
  std::vector<std::string> lines;
  if (!read_case_lines(path, lines)) {
    harness.fail(std::string(path) + " cannot be read");
    return false;
  }
  if (!rig.boot()) return false;
  unsigned sequences = 0;
  for (const auto& line : lines) {
    const size_t colon = line.find(':');
    std::vector<Token> tokens;
    std::string error;
    if (colon == std::string::npos || !parse_keys(line.substr(colon + 1), tokens, error)) {
      harness.fail(std::string(path) + ": bad line '" + line + "' " + error);
      continue;
    }
    const std::string name = trim(line.substr(0, colon));
    rig.forget_history();
    rig.type(pcalc_model::CALC_KEY_CLEAR, name);
    type_tokens(rig, tokens, name);
    ++sequences;
  }
  if (sequences == 0) harness.fail(std::string(path) + " holds no sequence");
  rig.finish();
  harness.note("sequences=" + std::to_string(sequences));
  return true;
}
}  // namespace

// Every directed sequence of tests/cases/calc_directed.txt through the ports, each display
// after each key against the model; clear is checked in every mode.
PCALC_TOP_TEST(calc_directed) {
  Harness harness(digits, SEED_EMBER, "calc_directed");
  CalcRig rig(harness, SEED_PLANT_DIRECTED ^ static_cast<uint64_t>(digits));
  if (run_sequences(harness, rig, DIRECTED_SEQUENCES)) {
    for (int mode = 0; mode < MODE_COUNT; ++mode)
      if (!(rig.clear_modes() & (1u << mode)))
        harness.fail(std::string("clear never pressed in mode ") +
                     mode_name(static_cast<CalcMode>(mode)));
  }
  harness.report(failures, notes);
}

// The few sequences of tests/cases/calc_short.txt, as calc_directed: the test the SCAN_DIV 3686
// build runs (tests/top/test.mk), so the program is also seen at the default scan rate. Its
// name carries the build's SCAN_DIV: calc_short_div40, calc_short_div3686.
#define PCALC_NAME_TEXT(text) #text
#define PCALC_NAME_OF(value) PCALC_NAME_TEXT(value)
static void calc_short(int digits, std::vector<std::string>& failures,
                       std::vector<std::string>& notes);
static TopTestRegistrar calc_short_registrar("calc_short_div" PCALC_NAME_OF(PCALC_SCAN_DIV),
                                             calc_short);
static void calc_short(int digits, std::vector<std::string>& failures,
                       std::vector<std::string>& notes) {
  Harness harness(digits, SEED_CEDAR, "calc_short_div" PCALC_NAME_OF(PCALC_SCAN_DIV));
  CalcRig rig(harness, SEED_PLANT_SHORT ^ static_cast<uint64_t>(digits));
  run_sequences(harness, rig, SHORT_SEQUENCES);
  harness.report(failures, notes);
}

// The calculator figures of chapter Shipped micro-programs: a divide by zero halts with
// DIV_ZERO at the TRAP of show_error, and the return stack holds at most three entries, three
// exactly in a multiply and in a divide (key handler, apply, subroutine), from the first START
// and after the START that follows the halt.
PCALC_TOP_TEST(calc_trap_pc_and_stack) {
  Harness harness(digits, SEED_DUNE, "calc_trap_pc_and_stack");
  CalcRig rig(harness, SEED_PLANT_TRAP ^ static_cast<uint64_t>(digits));
  if (rig.boot()) {
    const auto type_all = [&](const std::string& keys, const std::string& what) {
      std::vector<Token> tokens;
      std::string error;
      if (!parse_keys(keys, tokens, error)) {
        harness.fail("bad keys '" + keys + "' " + error);
        return;
      }
      rig.forget_history();
      type_tokens(rig, tokens, what);
    };
    // The last key of each sequence works through apply and a subroutine call.
    const char* const deep[] = {"9 x 9 =", "C 84 / 4 =", "C 7 x 6 x", "C 99 / 9 /"};
    for (int pass = 0; pass < 2; ++pass) {
      for (const char* keys : deep) {
        reset_stack_depth();
        type_all(keys, std::string("depth '") + keys + "'");
        harness.expect_eq(std::string("return-stack depth reached by '") + keys + "'",
                          static_cast<uint64_t>(CALC_STACK_DEPTH_MAX),
                          static_cast<uint64_t>(stack_depth_max()));
      }
      type_all("C 7 / 0 =", "divide by zero");
      const uint32_t csr = harness.csr();
      harness.expect_eq("CSR RUNNING, causes and PC after a divide by zero",
                        CSR_DIV_ZERO | CALC_DIV_ZERO_TRAP_PC,
                        csr & (CSR_RUNNING | CSR_CAUSES | CSR_PC_MASK));
      rig.start_program("START after the divide by zero");
    }
    rig.finish();
    harness.note("trap_pc=" + std::to_string(CALC_DIV_ZERO_TRAP_PC));
  }
  harness.report(failures, notes);
}

namespace {
// Random keys weighted to be interesting: digits rich in 9 and 0, operations, equals and
// repeated equals, an occasional clear, knocks and keys pressed during the work of the key
// before; a divide by zero only now and then, on purpose, followed by START.
void random_keys(int digits, uint64_t seed, const char* seed_name, const char* name,
                 std::vector<std::string>& failures, std::vector<std::string>& notes) {
  Harness harness(digits, SEED_FJORD ^ seed, name);
  CalcRig rig(harness, seed ^ static_cast<uint64_t>(digits));
  std::mt19937_64 random(seed + static_cast<uint64_t>(digits));
  std::uniform_int_distribution<int> percent(0, 99);
  std::uniform_int_distribution<unsigned> middle_digit(1, 8);
  std::uniform_int_distribution<unsigned> any_key(0, pcalc_model::CALC_KEY_CLEAR);
  if (rig.boot()) {
    int div_zero = 0;
    // Mode-aware: in ERROR mostly clear, and subtract weighted for negative results.
    auto pick = [&](const CalcModel& state) -> unsigned {
      if (state.mode() == CalcMode::ERROR && percent(random) < 50)
        return pcalc_model::CALC_KEY_CLEAR;
      const int roll = percent(random);
      if (roll < 12) return 9;
      if (roll < 22) return 0;
      if (roll < 45) return middle_digit(random);
      if (roll < 68) {
        const int which = percent(random);
        if (which < 35) return pcalc_model::CALC_KEY_SUB;
        if (which < 60) return pcalc_model::CALC_KEY_ADD;
        if (which < 85) return pcalc_model::CALC_KEY_MUL;
        return pcalc_model::CALC_KEY_DIV;
      }
      if (roll < 92) return pcalc_model::CALC_KEY_EQUALS;
      if (roll < 95) return pcalc_model::CALC_KEY_CLEAR;
      return middle_digit(random);
    };
    unsigned next = pick(rig.model());
    for (int count = 0; count < RANDOM_KEYS; ++count) {
      unsigned code = next;
      CalcModel after = rig.model();
      if (after.key(code).div_zero_halt) {
        if (div_zero < RANDOM_DIV_ZERO_MAX && percent(random) < 25) {
          ++div_zero;
          rig.type(code, name);
          rig.start_program(std::string(name) + " START");
          next = pick(rig.model());
          continue;
        }
        code = middle_digit(random);
        after = rig.model();
        after.key(code);
      }
      next = pick(after);
      if (!rig.pending_press() && percent(random) < 5) rig.knock(any_key(random));
      // Pressed at the strobe when this key may start a multiply or divide.
      const bool may_work =
          code > pcalc_model::CALC_KEY_DIGIT_LAST && code != pcalc_model::CALC_KEY_CLEAR;
      CalcModel next_probe = after;
      const bool overlap =
          may_work && next != code && percent(random) < 30 && !next_probe.key(next).div_zero_halt;
      rig.type(code, name, overlap ? static_cast<int>(next) : -1);
    }
    rig.finish();
    harness.note("seed=" + std::string(seed_name) +
                 " div_zero_intended=" + std::to_string(div_zero));
  }
  harness.report(failures, notes);
}
}  // namespace

PCALC_TOP_TEST(calc_random_garnet) {
  random_keys(digits, SEED_RANDOM_GARNET, "SEED_RANDOM_GARNET", "calc_random_garnet", failures,
              notes);
}

PCALC_TOP_TEST(calc_random_hematite) {
  random_keys(digits, SEED_RANDOM_HEMATITE, "SEED_RANDOM_HEMATITE", "calc_random_hematite",
              failures, notes);
}

PCALC_TOP_TEST(calc_random_iolite) {
  random_keys(digits, SEED_RANDOM_IOLITE, "SEED_RANDOM_IOLITE", "calc_random_iolite", failures,
              notes);
}

}  // namespace pcalc_tb
