// Top-level keypad and display tests: the keypad plant on kp_row_o/kp_col_i, the display
// capture on disp_com_o/disp_seg_o, keys seen through key_valid_o and the CSR, and a
// running micro-program that reads keys (COND_KEY, KEY) and writes the display (DSPS, DSPD).
#include <memory>
#include <string>
#include <vector>

#include "Vpundit_calc.h"
#include "display_capture.h"
#include "harness.h"
#include "keypad_plant.h"
#include "scan_model.h"

namespace pcalc_tb {
namespace {

using pcalc_model::DisplayCapture;
using pcalc_model::KeypadModel;
using pcalc_model::KeypadPlant;

// The top-level test build's SCAN_DIV (tests/top/test.mk).
constexpr unsigned TOP_SCAN_DIV = 40;
constexpr int RESET_CLOCKS = 5;
// Contacts change only in the middle of a tick period: the margins cover the
// synchronizer, the row flop and a tick phase off by a clock or two.
constexpr unsigned QUIET_FIRST = 4;
constexpr unsigned QUIET_LAST = TOP_SCAN_DIV - 8;
// A key strobe may trail the model's acceptance edge by this many clocks here; the unit
// tests check the exact edge.
constexpr uint64_t KEY_SLACK = 3;
constexpr uint64_t SEED_PLANT = 0x5CA11E;
constexpr uint64_t HALT_TIMEOUT = 20000;

struct KeyStrobe {
  uint64_t cycle;
  unsigned code;
};

// Keypad plant, scan model and display capture following the top through a cycle hook.
class ScanRig {
 public:
  explicit ScanRig(Harness& harness) : harness_(harness), plant(SEED_PLANT) {
    plant.set_quiet([this](uint64_t clock) {
      const uint64_t phase = (clock - reset_edge) % TOP_SCAN_DIV;
      return phase >= QUIET_FIRST && phase <= QUIET_LAST;
    });
    harness_.add_cycle_hook([this](Harness& harness) { sample(harness); });
    restart();
  }

  // Reset (mid-operation or at the start) and restart the models from it.
  void restart() {
    armed_ = false;
    harness_.reset(RESET_CLOCKS);
    reset_edge = harness_.cycles();
    model.reset();
    capture.begin(reset_edge, true, resets_++ != 0);
    armed_ = true;
    Vpundit_calc& top = harness_.dut();
    capture.sample(reset_edge, top.disp_com_o, top.disp_seg_o);
  }

  bool tick_at(uint64_t clock) const {
    return pcalc_model::tick_at_edge(clock - reset_edge, TOP_SCAN_DIV);
  }
  // The next clock at which a contact may change.
  uint64_t next_quiet() const {
    uint64_t clock = harness_.cycles() + 1;
    while (!plant_quiet(clock)) ++clock;
    return clock;
  }
  bool plant_quiet(uint64_t clock) const {
    const uint64_t phase = (clock - reset_edge) % TOP_SCAN_DIV;
    return phase >= QUIET_FIRST && phase <= QUIET_LAST;
  }
  void run_ticks(uint64_t ticks) { harness_.clock(static_cast<int>(ticks * TOP_SCAN_DIV)); }

  // Keys per window [from, to) of cycles.
  unsigned keys_between(const std::vector<KeyStrobe>& keys, uint64_t from, uint64_t to) const {
    unsigned count = 0;
    for (const auto& key : keys) count += (key.cycle >= from && key.cycle < to) ? 1 : 0;
    return count;
  }

  void check_keys_against_model() {
    if (dut_keys.size() != model_keys.size())
      harness_.fail(std::to_string(dut_keys.size()) + " key strobes, model " +
              std::to_string(model_keys.size()));
    for (size_t i = 0; i < dut_keys.size() && i < model_keys.size(); ++i) {
      if (dut_keys[i].code != model_keys[i].code)
        harness_.fail("key " + std::to_string(i) + " code " + std::to_string(dut_keys[i].code) +
                " expected " + std::to_string(model_keys[i].code));
      if (dut_keys[i].cycle < model_keys[i].cycle || dut_keys[i].cycle > model_keys[i].cycle + KEY_SLACK)
        harness_.fail("key " + std::to_string(i) + " strobe at cycle " + std::to_string(dut_keys[i].cycle) +
                ", model acceptance at " + std::to_string(model_keys[i].cycle));
    }
  }

  void check_display() {
    for (const auto& glitch : capture.glitches()) harness_.fail("display glitch: " + glitch);
    if (capture.gaps() != 0) harness_.fail(std::to_string(capture.gaps()) + " dark gaps on disp_com_o");
    if (capture.complete_periods() == 0) harness_.fail("no complete lit period");
    if (capture.lit_min() != TOP_SCAN_DIV || capture.lit_max() != TOP_SCAN_DIV)
      harness_.fail("lit period " + std::to_string(capture.lit_min()) + ".." +
              std::to_string(capture.lit_max()) + ", target " + std::to_string(TOP_SCAN_DIV));
    harness_.note("lit_min=" + std::to_string(capture.lit_min()) + " lit_max=" +
            std::to_string(capture.lit_max()) + " periods=" + std::to_string(capture.complete_periods()));
  }

  uint64_t reset_edge = 0;
  KeypadPlant plant;
  KeypadModel model;
  DisplayCapture capture;
  std::vector<KeyStrobe> dut_keys, model_keys;
  uint64_t irq_rise = 0;

 private:
  void sample(Harness& harness) {
    if (!armed_) return;
    Vpundit_calc& top = harness.dut();
    const uint64_t now = harness.cycles();
    if (now > reset_edge) {
      // The outputs of edge `now`: advance the model over the same edge.
      model.edge(tick_at(now), [&](int position) { return plant.closed(position, now); }, false, false);
      if (model.key_valid()) model_keys.push_back({now, model.key_code_out()});
      if (top.key_valid_o) dut_keys.push_back({now, top.key_code_o});
      capture.sample(now, top.disp_com_o, top.disp_seg_o);
      if (top.irq_o && !irq_prev_) irq_rise = now;
      irq_prev_ = top.irq_o;
    }
    top.kp_col_i = plant.columns(top.kp_row_o, now + 1);
  }

  Harness& harness_;
  bool armed_ = false;
  bool irq_prev_ = false;
  unsigned resets_ = 0;
};

uint32_t csr_key_code(uint32_t csr) { return csr >> CSR_KEY_CODE_LSB; }

}  // namespace

// Every key of the matrix through the top ports and the CSR; overrun and its W1C clear;
// a press released at tick 60 gives nothing. The model is never asked to take keys, so its
// register state is compared only for the strobes.
PCALC_TOP_TEST(scan_top_keys) {
  Harness harness(digits, SEED_AMBER, "scan_top_keys");
  harness.set_max_gap(1);
  ScanRig rig(harness);
  std::vector<std::pair<uint64_t, uint64_t>> presses;
  for (int position = 0; position < pcalc_model::KEY_POSITIONS; ++position) {
    const uint64_t from = rig.next_quiet();
    rig.plant.press(position, from, (position % 3) * 5 * TOP_SCAN_DIV);
    rig.run_ticks(100);
    rig.plant.release(position, rig.next_quiet(), (position % 2) * 4 * TOP_SCAN_DIV);
    rig.run_ticks(12);
    presses.push_back({from, harness.cycles()});
    const uint32_t csr = harness.csr();
    const bool want_overrun = position > 0;
    if (!(csr & CSR_KEY_AVAIL) || csr_key_code(csr) != pcalc_model::key_code_of_position(position) ||
        static_cast<bool>(csr & CSR_KEY_OVERRUN) != want_overrun)
      harness.fail("CSR after key " + std::to_string(position) + ": " + hex64(csr));
    if (position == 7) {
      harness.clear_causes(CSR_KEY_OVERRUN);
      const uint32_t cleared = harness.csr();
      if ((cleared & CSR_KEY_OVERRUN) || !(cleared & CSR_KEY_AVAIL))
        harness.fail("KEY_OVERRUN W1C: CSR " + hex64(cleared));
    }
  }
  unsigned min_keys = ~0u, max_keys = 0;
  for (size_t i = 0; i < presses.size(); ++i) {
    const unsigned keys = rig.keys_between(rig.dut_keys, presses[i].first, presses[i].second);
    if (keys != 1) harness.fail("press " + std::to_string(i) + " gave " + std::to_string(keys) + " keys");
    if (i < rig.dut_keys.size() &&
        rig.dut_keys[i].code != pcalc_model::key_code_of_position(static_cast<int>(i)))
      harness.fail("position " + std::to_string(i) + " gave code " + std::to_string(rig.dut_keys[i].code));
    min_keys = keys < min_keys ? keys : min_keys;
    max_keys = keys > max_keys ? keys : max_keys;
  }
  // Read pressed at 59 ticks, released at the 60th: no key.
  const size_t before = rig.dut_keys.size();
  const int position = 5;
  rig.plant.press(position, rig.next_quiet());
  uint64_t reads = 0;
  while (reads < pcalc_model::PRESSED_TICKS_TO_ACCEPT - 2) {
    const bool addressed = rig.model.scan_count() == position;
    harness.clock(1);
    if (rig.tick_at(harness.cycles()) && addressed) ++reads;
  }
  rig.plant.release(position, rig.next_quiet());
  rig.run_ticks(20);
  if (rig.dut_keys.size() != before) harness.fail("key released at tick 60 gave a key");
  rig.check_keys_against_model();
  rig.check_display();
  harness.note("keys_per_press=" + std::to_string(min_keys) + ".." + std::to_string(max_keys) +
         " presses=16 released_at_60_keys=" + std::to_string(rig.dut_keys.size() - before));
  harness.report(failures, notes);
}

// A micro-program waits on COND_KEY and reads the key with KEY: the register gets the code
// as two decimal digits and the key is taken.
PCALC_TOP_TEST(scan_top_key_program) {
  Harness harness(digits, SEED_BASALT, "scan_top_key_program");
  ScanRig rig(harness);
  constexpr unsigned KEY_REG = 3;
  // 0: BR KEY 2; 1: BR ALWAYS 0; 2: KEY R3; 3: HALT.
  harness.load_program({encode(OP_NOP, 0, 0, CNT_NONE, NEXT_BR, COND_KEY, 2),
                  encode(OP_NOP, 0, 0, CNT_NONE, NEXT_BR, COND_ALWAYS, 0),
                  encode(OP_KEY, KEY_REG, 0), encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT)});
  harness.write_reg(KEY_REG, 0x999);
  for (int position : {11, 13, 14}) {
    harness.start(0);
    rig.run_ticks(3);
    if (!(harness.csr() & CSR_RUNNING)) harness.fail("program stopped before a key");
    rig.plant.press(position, rig.next_quiet());
    if (!harness.wait_halted(HALT_TIMEOUT)) harness.fail("no halt after key " + std::to_string(position));
    rig.plant.release(position, rig.next_quiet());
    rig.run_ticks(6);
    const unsigned code = pcalc_model::key_code_of_position(position);
    harness.expect_eq("R3 after KEY of position " + std::to_string(position), to_bcd(code), harness.read_reg(KEY_REG));
    const uint32_t csr = harness.csr();
    if (csr & CSR_KEY_AVAIL) harness.fail("KEY did not take the key: CSR " + hex64(csr));
    if (csr_key_code(csr) != code) harness.fail("KEY_CODE after KEY: CSR " + hex64(csr));
    if (csr & CSR_KEY_OVERRUN) harness.fail("overrun after one key: CSR " + hex64(csr));
  }
  rig.check_keys_against_model();
  rig.check_display();
  harness.note("keys=" + std::to_string(rig.dut_keys.size()));
  harness.report(failures, notes);
}

namespace {
// Runs a display-writing program started just after a digit boundary and checks that the
// new codes show from the first boundary after the write, never in the digit lit at it.
void run_display_program(Harness& harness, ScanRig& rig, const std::vector<uint32_t>& program,
                         const unsigned expected[4], const std::string& what) {
  harness.load_program(program);
  // Start right after a boundary, so the write lands mid-digit.
  const uint64_t boundaries = rig.capture.periods().size();
  harness.wait_until([&](Harness&) { return rig.capture.periods().size() > boundaries; }, 4 * TOP_SCAN_DIV);
  std::vector<int> shown_before(4);
  for (unsigned digit = 0; digit < 4; ++digit) {
    const auto& periods = rig.capture.periods();
    int code = -2;
    for (const auto& period : periods)
      if (period.digit == digit) code = period.code;
    shown_before[digit] = code;
  }
  const uint64_t irq_before = rig.irq_rise;
  harness.start(0, true);
  if (!harness.wait_halted(HALT_TIMEOUT)) harness.fail(what + ": no halt");
  harness.clock(4);
  if (rig.irq_rise == irq_before) {
    harness.fail(what + ": irq_o did not rise");
    return;
  }
  // The display op is the instruction before HALT: it writes two edges before irq_o rises.
  const uint64_t write_edge = rig.irq_rise - 2;
  rig.run_ticks(6);
  for (unsigned digit = 0; digit < 4; ++digit) {
    const int shown = rig.capture.code_after(digit, write_edge + 1);
    if (shown != static_cast<int>(expected[digit]))
      harness.fail(what + ": digit " + std::to_string(digit) + " shows " + std::to_string(shown) +
             ", expected " + std::to_string(expected[digit]));
  }
  // The digit lit at the write edge keeps its old segments to its end.
  for (const auto& period : rig.capture.periods())
    if (period.start <= write_edge && period.start + TOP_SCAN_DIV > write_edge &&
        period.code != shown_before[period.digit])
      harness.fail(what + ": digit " + std::to_string(period.digit) + " changed in the period of the write");
  harness.set_irq_en(false);
}
}  // namespace

// DSPS after a negative SUB shows the minus code in digit 3; DSPD with a blank mask.
PCALC_TOP_TEST(scan_top_display) {
  Harness harness(digits, SEED_CEDAR, "scan_top_display");
  harness.set_max_gap(0);
  ScanRig rig(harness);
  harness.write_reg(1, 0x005);
  harness.write_reg(2, 0x123);
  harness.write_reg(4, 0x4321);
  const unsigned dsps_expected[4] = {8, 1, 1, pcalc_model::DISP_CODE_MINUS};
  run_display_program(harness, rig,
                      {encode(OP_SUB, 1, 2), encode(OP_DSPS, 0, 1),
                       encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT)},
                      dsps_expected, "SUB 005-123 then DSPS");
  const bool wide = digits >= 4;
  // DSPD of 4321 with digits 0 and 2 blanked (IMM 0101). With DIGITS = 3 digit 3 of the
  // register does not exist and reads 0.
  const unsigned dspd_expected[4] = {pcalc_model::DISP_CODE_BLANK, 2, pcalc_model::DISP_CODE_BLANK,
                                     wide ? 4u : 0u};
  run_display_program(harness, rig,
                      {encode(OP_DSPD, 0, 4, CNT_NONE, NEXT_CONT, COND_ALWAYS, 0x5),
                       encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT)},
                      dspd_expected, "DSPD mask 0101");
  const unsigned all_blank[4] = {15, 15, 15, 15};
  run_display_program(harness, rig,
                      {encode(OP_DSPD, 0, 4, CNT_NONE, NEXT_CONT, COND_ALWAYS, 0xF),
                       encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT)},
                      all_blank, "DSPD mask 1111");
  rig.check_display();
  harness.report(failures, notes);
}

// Reset in operation: a key held mid-debounce and a lit display; after reset the display
// is blank at digit 0, rows at row 0, no key, and the held key is accepted once, counted
// from reset.
PCALC_TOP_TEST(scan_top_reset) {
  Harness harness(digits, SEED_DUNE, "scan_top_reset");
  ScanRig rig(harness);
  harness.write_reg(4, 0x9876);
  harness.load_program({encode(OP_DSPD, 0, 4), encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT)});
  harness.start(0);
  if (!harness.wait_halted(HALT_TIMEOUT)) harness.fail("display program did not halt");
  rig.plant.press(6, rig.next_quiet());
  rig.run_ticks(45);
  harness.clock(17);
  rig.restart();
  Vpundit_calc& top = harness.dut();
  if (top.disp_com_o != pcalc_model::COM_AT_RESET || top.disp_seg_o != 0 ||
      top.kp_row_o != pcalc_model::ROWS_AT_RESET || top.key_valid_o || top.key_code_o != 0)
    harness.fail("outputs after reset: com " + std::to_string(top.disp_com_o) + " seg " +
           std::to_string(top.disp_seg_o) + " rows " + std::to_string(top.kp_row_o) + " key_code " +
           std::to_string(top.key_code_o));
  const uint32_t csr = harness.csr();
  if (csr & (CSR_KEY_AVAIL | CSR_KEY_OVERRUN)) harness.fail("key state after reset: CSR " + hex64(csr));
  const uint64_t after_reset = harness.cycles();
  rig.run_ticks(90);
  rig.plant.release(6, rig.next_quiet());
  rig.run_ticks(8);
  if (rig.keys_between(rig.dut_keys, 0, after_reset) != 0) harness.fail("key accepted before reset");
  const unsigned keys = rig.keys_between(rig.dut_keys, after_reset, harness.cycles());
  if (keys != 1) harness.fail("held key gave " + std::to_string(keys) + " keys after reset");
  for (unsigned digit = 0; digit < 4; ++digit)
    if (rig.capture.code_after(digit, after_reset) != static_cast<int>(pcalc_model::DISP_CODE_BLANK))
      harness.fail("digit " + std::to_string(digit) + " not blank after reset");
  rig.check_keys_against_model();
  rig.check_display();
  harness.note("keys_after_reset=" + std::to_string(keys));
  harness.report(failures, notes);
}

}  // namespace pcalc_tb
