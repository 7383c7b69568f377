// Unit tests of pcalc_scan_tick, pcalc_keypad and pcalc_display through pcalc_scan_bench:
// keypad plant with bounce, display capture, expected values from the scan timing model.
#include <cstdio>
#include <cstring>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vpcalc_scan_bench.h"
#include "display_capture.h"
#include "keypad_plant.h"
#include "scan_model.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using namespace pcalc_model;

namespace {

// Named seeds: each test's random initial state and stimulus.
constexpr uint64_t SEED_AMBER = 0xA3B7E1;
constexpr uint64_t SEED_BIRCH = 0xB12C4D;
constexpr uint64_t SEED_CEDAR = 0xCEDA77;
constexpr uint64_t SEED_DAHLIA = 0xDA41A5;
constexpr uint64_t SEED_ELDER = 0xE1DE42;
constexpr uint64_t SEED_FERN = 0xFE2A19;
constexpr uint64_t SEED_GORSE = 0x602E5E;
constexpr uint64_t SEED_HAZEL = 0x4A2E11;
// Derived seeds: each bench's two keypad plants draw from the test's seed XOR a named salt,
// so that their bounce does not repeat the bench's own draws or each other's.
constexpr uint64_t SEED_SALT_PLANT = 0x5A5A;
constexpr uint64_t SEED_SALT_CHAIN_PLANT = 0xA5A5;

// Tick periods of the unit runs (the bench's fixed instances are 16, 40, 400,000, the
// specification's maximum and the default).
constexpr unsigned KEYPAD_PERIOD = 24;
constexpr unsigned DISPLAY_PERIOD = 20;
constexpr unsigned TICK_MIN_DIV = SCAN_DIV_MIN;
constexpr unsigned TICK_SMALL_DIV = 40;
constexpr unsigned TICK_1KHZ_DIV = 400000;
constexpr unsigned TICK_MAX_DIV = SCAN_DIV_MAX;
constexpr unsigned CHAIN_DIV = SCAN_DIV_DEFAULT;
// Contacts change only away from the clocks just before a tick, so the read at a tick
// does not depend on the synchronizer's and row flop's latency.
constexpr unsigned READ_GUARD = 6;
constexpr int RESET_CLOCKS = 4;
// Clocks a key_valid_o may trail the model's acceptance edge in the count-only tests; the
// timing test allows none.
constexpr uint64_t KEY_SLACK_COUNTS = 2;
// The key register's code after reset (the reset state table).
constexpr unsigned KEY_REGISTER_CODE_RESET = 0;

struct KeyEvent {
  uint64_t clock;
  unsigned code;
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv)
      : plant(seed ^ SEED_SALT_PLANT), chain_plant(seed ^ SEED_SALT_CHAIN_PLANT), random(seed) {
    context.commandArgs(argc, argv);
    context.fatalOnError(false);
    context.randReset(2);
    context.randSeed(static_cast<int>(seed & 0x7FFFFFFF));
    top = std::make_unique<Vpcalc_scan_bench>(&context, "bench");
    plant.set_quiet([this](uint64_t clock) { return quiet(clock, KEYPAD_PERIOD); });
    chain_plant.set_quiet([this](uint64_t clock) { return quiet(clock, CHAIN_DIV); });
    top->clk_i = 0;
    top->eval();
    reset(RESET_CLOCKS);
  }
  ~Bench() {
    top->final();
#if VM_COVERAGE
    // Coverage builds: written to the file named by +verilator+coverage+file+.
    context.coveragep()->write();
#endif
  }

  // Clock index since the last reset edge of the clock that ends at global edge `clock`.
  uint64_t since_reset(uint64_t clock) const { return clock - reset_edge; }
  bool quiet(uint64_t clock, unsigned period) const {
    const uint64_t phase = since_reset(clock) % period;
    return phase >= 2 && phase <= period - READ_GUARD;
  }
  bool tick_in(uint64_t clock, unsigned period) const {
    return period != 0 && tick_at_edge(since_reset(clock), period);
  }

  void reset(int clocks) {
    top->rst_i = 1;
    for (int i = 0; i < clocks; ++i) edge_only();
    top->rst_i = 0;
    reset_edge = clock;
    keypad.reset();
    display.reset();
    chain_keypad.reset();
    chain_display.reset();
    capture.begin(clock, true, resets != 0);
    chain_capture.begin(clock, true, resets != 0);
    ++resets;
    capture.sample(clock, top->dp_com_o, top->dp_seg_o);
    chain_capture.sample(clock, top->ch_com_o, top->ch_seg_o);
  }

  // One clock: drive this clock's inputs, take the edge, advance the models, compare.
  void step() {
    const uint64_t next = clock + 1;
    const bool kp_tick = tick_in(next, kp_period);
    const bool dp_tick = tick_in(next, dp_period);
    const bool ch_tick = tick_in(next, CHAIN_DIV);
    top->kp_tick_i = kp_tick;
    top->dp_tick_i = dp_tick;
    top->kp_col_i = plant.columns(top->kp_row_o, next);
    top->ch_kp_col_i = chain_plant.columns(top->ch_kp_row_o, next);
    top->kp_key_take_i = take;
    top->kp_key_overrun_clear_i = overrun_clear;
    top->kp_key_discard_i = discard;
    top->dp_we_i = disp_we;
    top->dp_codes_i = disp_codes;
    top->ch_key_take_i = chain_take;
    top->ch_we_i = chain_we;
    top->ch_codes_i = chain_codes;
    edge_only();
    keypad.edge(kp_tick, [&](int position) { return plant.closed(position, clock); }, take,
                overrun_clear, discard);
    display.edge(dp_tick, disp_we, disp_codes);
    chain_keypad.edge(ch_tick, [&](int position) { return chain_plant.closed(position, clock); },
                      chain_take, false);
    chain_display.edge(ch_tick, chain_we, chain_codes);
    if (take || overrun_clear || discard) last_register_input = clock;
    take = overrun_clear = discard = disp_we = chain_take = chain_we = false;
    observe();
  }
  void run(uint64_t clocks) {
    for (uint64_t i = 0; i < clocks; ++i) step();
  }
  void run_ticks(uint64_t ticks, unsigned period) { run(ticks * period); }
  // Runs until the clock before the next quiet clock (so a change scheduled now lands there).
  void to_quiet(unsigned period) {
    while (!quiet(clock + 1, period)) step();
  }

  void fail(const std::string& message) {
    if (failures.size() < 12) failures.push_back(message);
    ++failure_count;
  }

  VerilatedContext context;
  std::unique_ptr<Vpcalc_scan_bench> top;
  uint64_t clock = 0;
  uint64_t reset_edge = 0;
  unsigned resets = 0;
  unsigned kp_period = KEYPAD_PERIOD;
  unsigned dp_period = DISPLAY_PERIOD;
  KeypadPlant plant;
  KeypadPlant chain_plant;
  KeypadModel keypad;
  DisplayModel display;
  KeypadModel chain_keypad;
  DisplayModel chain_display;
  DisplayCapture capture;
  DisplayCapture chain_capture;
  std::mt19937_64 random;
  // This clock's stimulus, cleared after each step.
  bool take = false;
  bool overrun_clear = false;
  bool discard = false;  // START's discard, as the host port drives it in START's clock
  bool disp_we = false;
  uint16_t disp_codes = 0;
  bool chain_take = false;
  bool chain_we = false;
  uint16_t chain_codes = 0;
  // Observations.
  std::vector<KeyEvent> dut_keys, model_keys, chain_dut_keys, chain_model_keys;
  uint64_t key_valid_clocks = 0;
  uint64_t last_register_input = 0;
  bool compare_display = true;
  bool compare_register = true;
  std::vector<std::string> failures;
  uint64_t failure_count = 0;
  std::vector<std::string> notes;

 private:
  void edge_only() {
    // Settle this clock's inputs before the edge: assertions sample the values of the
    // last evaluation before it.
    top->eval();
    context.timeInc(1);
    top->clk_i = 1;
    top->eval();
    ++clock;
    context.timeInc(1);
    top->clk_i = 0;
    top->eval();
  }

  void observe() {
    const std::string at = " at clock " + std::to_string(since_reset(clock));
    if (top->kp_key_valid_o) {
      ++key_valid_clocks;
      dut_keys.push_back({clock, top->kp_key_code_o});
    }
    if (keypad.key_valid()) model_keys.push_back({clock, keypad.key_code_out()});
    if (top->ch_key_valid_o) chain_dut_keys.push_back({clock, top->ch_key_code_o});
    if (chain_keypad.key_valid()) chain_model_keys.push_back({clock, chain_keypad.key_code_out()});
    // Rows and the key register at mid-tick, away from any latency the specification
    // leaves open.
    if (kp_period != 0 && since_reset(clock) % kp_period == kp_period / 2) {
      if (top->kp_key_code_o != keypad.key_code_out())
        fail("key_code_o " + std::to_string(top->kp_key_code_o) + " expected " +
             std::to_string(keypad.key_code_out()) + at);
      if (top->kp_row_o != keypad.rows())
        fail("kp_row_o " + std::to_string(top->kp_row_o) + " expected " +
             std::to_string(keypad.rows()) + at);
      if (compare_register && clock - last_register_input > 2) {
        if (top->kp_key_avail_o != keypad.avail())
          fail("KEY_AVAIL " + std::to_string(top->kp_key_avail_o) + " expected " +
               std::to_string(keypad.avail()) + at);
        if (top->kp_key_overrun_o != keypad.overrun())
          fail("KEY_OVERRUN " + std::to_string(top->kp_key_overrun_o) + " expected " +
               std::to_string(keypad.overrun()) + at);
        if (keypad.avail() && top->kp_key_reg_code_o != keypad.register_code())
          fail("key register code " + std::to_string(top->kp_key_reg_code_o) + " expected " +
               std::to_string(keypad.register_code()) + at);
      }
    }
    if (compare_display && (top->dp_com_o != display.com() || top->dp_seg_o != display.segments()))
      fail("display com/seg " + std::to_string(top->dp_com_o) + "/" + std::to_string(top->dp_seg_o) +
           " expected " + std::to_string(display.com()) + "/" + std::to_string(display.segments()) +
           at);
    capture.sample(clock, top->dp_com_o, top->dp_seg_o);
    chain_capture.sample(clock, top->ch_com_o, top->ch_seg_o);
  }
};

// Matches DUT key strobes against the model's, in order, each within [0, slack] clocks.
void match_keys(Bench& bench, const std::vector<KeyEvent>& dut, const std::vector<KeyEvent>& model,
                uint64_t slack, const std::string& what) {
  if (dut.size() != model.size())
    bench.fail(what + ": " + std::to_string(dut.size()) + " keys, model " +
               std::to_string(model.size()));
  const size_t count = dut.size() < model.size() ? dut.size() : model.size();
  for (size_t i = 0; i < count; ++i) {
    const int64_t lag = static_cast<int64_t>(dut[i].clock) - static_cast<int64_t>(model[i].clock);
    if (dut[i].code != model[i].code)
      bench.fail(what + ": key " + std::to_string(i) + " code " + std::to_string(dut[i].code) +
                 " expected " + std::to_string(model[i].code));
    if (lag < 0 || lag > static_cast<int64_t>(slack))
      bench.fail(what + ": key " + std::to_string(i) + " strobe " + std::to_string(lag) +
                 " clocks after the model's acceptance edge");
  }
}

void check_display_capture(Bench& bench, const DisplayCapture& capture, uint64_t period,
                           const std::string& what) {
  for (const auto& glitch : capture.glitches()) bench.fail(what + " glitch: " + glitch);
  if (capture.gaps() != 0) bench.fail(what + ": " + std::to_string(capture.gaps()) + " dark gaps");
  if (capture.complete_periods() == 0) bench.fail(what + ": no complete lit period");
  if (capture.lit_min() != period || capture.lit_max() != period)
    bench.fail(what + ": lit period " + std::to_string(capture.lit_min()) + ".." +
               std::to_string(capture.lit_max()) + ", target " + std::to_string(period));
  bench.notes.push_back("lit_min=" + std::to_string(capture.lit_min()) +
                        " lit_max=" + std::to_string(capture.lit_max()) +
                        " periods=" + std::to_string(capture.complete_periods()) +
                        " gaps=" + std::to_string(capture.gaps()));
}

// Keys per press over a list of presses: each press is [from, to) in clocks.
void keys_per_press(Bench& bench, const std::vector<KeyEvent>& keys,
                    const std::vector<std::pair<uint64_t, uint64_t>>& presses,
                    const std::vector<unsigned>& expected_keys, const std::string& what,
                    bool note = true) {
  unsigned min_keys = ~0u, max_keys = 0;
  for (size_t i = 0; i < presses.size(); ++i) {
    unsigned count = 0;
    for (const auto& key : keys)
      if (key.clock >= presses[i].first && key.clock < presses[i].second) ++count;
    if (count != expected_keys[i])
      bench.fail(what + " press " + std::to_string(i) + ": " + std::to_string(count) +
                 " keys, target " + std::to_string(expected_keys[i]));
    if (count < min_keys) min_keys = count;
    if (count > max_keys) max_keys = count;
  }
  if (note)
    bench.notes.push_back("keys_per_press=" + std::to_string(min_keys) + ".." +
                          std::to_string(max_keys) + " presses=" + std::to_string(presses.size()));
}

// --- scan tick -------------------------------------------------------------------------

void check_tick(Bench& bench, unsigned scan_div, uint64_t periods,
                const std::function<bool(const Vpcalc_scan_bench&)>& tick_of) {
  uint64_t first = 0, previous = 0, period_min = ~0ull, period_max = 0, ticks = 0, errors = 0;
  for (uint64_t i = 0; i < periods * scan_div + 1; ++i) {
    // The tick output read now is the tick of the clock that ends at the next edge.
    const uint64_t next = bench.since_reset(bench.clock) + 1;
    const bool tick = tick_of(*bench.top);
    if (tick != tick_at_edge(next, scan_div) && errors++ < 4)
      bench.fail("tick " + std::to_string(tick) + " in the clock ending at edge " +
                 std::to_string(next) + " after reset");
    if (tick) {
      if (ticks == 0) first = next;
      else {
        const uint64_t period = next - previous;
        period_min = period < period_min ? period : period_min;
        period_max = period > period_max ? period : period_max;
      }
      previous = next;
      ++ticks;
    }
    bench.step();
  }
  if (ticks < periods) bench.fail(std::to_string(ticks) + " ticks in " + std::to_string(periods) + " periods");
  if (period_max != scan_div || period_min != scan_div || first != scan_div)
    bench.fail("tick period " + std::to_string(period_min) + ".." + std::to_string(period_max) +
               ", first tick at edge " + std::to_string(first) + ", target " + std::to_string(scan_div));
  bench.notes.push_back("period_min=" + std::to_string(period_min) + " period_max=" +
                        std::to_string(period_max) + " first=" + std::to_string(first) +
                        " ticks=" + std::to_string(ticks));
}

void test_tick_div16(Bench& bench) {
  check_tick(bench, TICK_MIN_DIV, 200, [](const Vpcalc_scan_bench& top) { return top.tick_min_o; });
}
void test_tick_div40(Bench& bench) {
  check_tick(bench, TICK_SMALL_DIV, 100, [](const Vpcalc_scan_bench& top) { return top.tick_small_o; });
}
void test_tick_div3686(Bench& bench) {
  check_tick(bench, CHAIN_DIV, 20, [](const Vpcalc_scan_bench& top) { return top.ch_tick_o; });
}
void test_tick_div400000(Bench& bench) {
  bench.kp_period = bench.dp_period = 0;
  bench.compare_display = false;
  check_tick(bench, TICK_1KHZ_DIV, 3, [](const Vpcalc_scan_bench& top) { return top.tick_1khz_o; });
}
void test_tick_div_max(Bench& bench) {
  bench.kp_period = bench.dp_period = 0;
  bench.compare_display = false;
  check_tick(bench, TICK_MAX_DIV, 2, [](const Vpcalc_scan_bench& top) { return top.tick_max_o; });
}

// --- keypad ----------------------------------------------------------------------------

// Presses `position` cleanly, holds it `hold_ticks` ticks after the first pressed read,
// releases it and rests; returns the press window.
std::pair<uint64_t, uint64_t> press_and_hold(Bench& bench, int position, uint64_t pressed_reads,
                                             uint64_t press_bounce = 0, uint64_t release_bounce = 0,
                                             bool take_each = true) {
  const unsigned period = bench.kp_period;
  bench.to_quiet(period);
  const uint64_t from = bench.clock;
  bench.plant.press(position, bench.clock + 1, press_bounce);
  // Count the model's pressed reads of this key once the bounce is over.
  const uint64_t settle = bench.plant.last_change(position);
  uint64_t reads = 0;
  while (reads < pressed_reads) {
    const bool tick_next = bench.tick_in(bench.clock + 1, period);
    const bool addressed = bench.keypad.scan_count() == position;
    bench.step();
    if (tick_next && addressed && bench.clock > settle && bench.plant.closed(position, bench.clock))
      ++reads;
    if (take_each && bench.keypad.key_valid()) bench.take = true;
  }
  bench.plant.release(position, bench.clock + 1, release_bounce);
  bench.run(release_bounce + 8ull * period);
  if (take_each && bench.keypad.avail()) {
    bench.take = true;
    bench.step();
  }
  bench.run(2ull * period);
  return {from, bench.clock};
}

void test_keypad_every_key(Bench& bench) {
  std::vector<std::pair<uint64_t, uint64_t>> presses;
  for (int position = 0; position < KEY_POSITIONS; ++position)
    presses.push_back(press_and_hold(bench, position, 70));
  match_keys(bench, bench.dut_keys, bench.model_keys, KEY_SLACK_COUNTS, "keypad");
  keys_per_press(bench, bench.dut_keys, presses, std::vector<unsigned>(KEY_POSITIONS, 1), "keypad");
  // Every code of the table exactly once, in position order.
  for (size_t i = 0; i < bench.dut_keys.size() && i < KEY_POSITIONS; ++i)
    if (bench.dut_keys[i].code != key_code_of_position(static_cast<int>(i)))
      bench.fail("position " + std::to_string(i) + " gave code " + std::to_string(bench.dut_keys[i].code));
  if (bench.key_valid_clocks != bench.dut_keys.size())
    bench.fail("key_valid_o high " + std::to_string(bench.key_valid_clocks) + " clocks for " +
               std::to_string(bench.dut_keys.size()) + " keys");
}

void test_keypad_accept_timing(Bench& bench) {
  for (int position : {0, 5, 10, 15}) press_and_hold(bench, position, 64);
  match_keys(bench, bench.dut_keys, bench.model_keys, 0, "acceptance edge");
  bench.notes.push_back("keys=" + std::to_string(bench.dut_keys.size()));
}

void test_keypad_hold_long(Bench& bench) {
  const auto press = press_and_hold(bench, 9, 5000);
  match_keys(bench, bench.dut_keys, bench.model_keys, KEY_SLACK_COUNTS, "long hold");
  keys_per_press(bench, bench.dut_keys, {press}, {1}, "long hold");
  bench.notes.push_back("held_ticks=5000");
}

void test_keypad_release_tick60(Bench& bench) {
  // Read pressed at ticks 1..59 (released at 60), 1..60 (released at 61), 1..61.
  std::vector<std::pair<uint64_t, uint64_t>> presses;
  presses.push_back(press_and_hold(bench, 6, PRESSED_TICKS_TO_ACCEPT - 2));
  presses.push_back(press_and_hold(bench, 6, PRESSED_TICKS_TO_ACCEPT - 1));
  presses.push_back(press_and_hold(bench, 6, PRESSED_TICKS_TO_ACCEPT));
  keys_per_press(bench, bench.model_keys, presses, {0, 0, 1}, "model", false);
  match_keys(bench, bench.dut_keys, bench.model_keys, KEY_SLACK_COUNTS, "tick 60");
  keys_per_press(bench, bench.dut_keys, presses, {0, 0, 1}, "released at 60, 61; held 61", false);
  std::string counts;
  for (const auto& press : presses) {
    unsigned count = 0;
    for (const auto& key : bench.dut_keys) count += (key.clock >= press.first && key.clock < press.second) ? 1 : 0;
    counts += (counts.empty() ? "" : "/") + std::to_string(count);
  }
  bench.notes.push_back("keys_read59/read60/read61=" + counts);
}

void test_keypad_bounce_short(Bench& bench) {
  std::vector<std::pair<uint64_t, uint64_t>> presses;
  std::uniform_int_distribution<uint64_t> burst_ticks(5, PRESSED_TICKS_TO_ACCEPT - 3);
  std::uniform_int_distribution<unsigned> gap(1, 3 * KEYPAD_PERIOD);
  std::uniform_int_distribution<int> position(0, KEY_POSITIONS - 1);
  for (int burst = 0; burst < 20; ++burst) {
    bench.to_quiet(KEYPAD_PERIOD);
    const uint64_t from = bench.clock;
    const uint64_t length = burst_ticks(bench.random) * KEYPAD_PERIOD;
    bench.plant.chatter(position(bench.random), bench.clock + 1, length, gap(bench.random));
    bench.run(length + 4ull * KEYPAD_PERIOD);
    presses.push_back({from, bench.clock});
  }
  keys_per_press(bench, bench.model_keys, presses, std::vector<unsigned>(presses.size(), 0), "model",
                 false);
  match_keys(bench, bench.dut_keys, bench.model_keys, KEY_SLACK_COUNTS, "short bounce");
  keys_per_press(bench, bench.dut_keys, presses, std::vector<unsigned>(presses.size(), 0), "short bounce");
}

void test_keypad_bounce_then_hold(Bench& bench) {
  std::vector<std::pair<uint64_t, uint64_t>> presses;
  std::uniform_int_distribution<uint64_t> bounce_ticks(2, 40);
  for (int press = 0; press < 10; ++press) {
    const int position = (press * 7) % KEY_POSITIONS;
    presses.push_back(press_and_hold(bench, position, 80, bounce_ticks(bench.random) * KEYPAD_PERIOD,
                                     bounce_ticks(bench.random) * KEYPAD_PERIOD));
  }
  match_keys(bench, bench.dut_keys, bench.model_keys, KEY_SLACK_COUNTS, "bounce then hold");
  keys_per_press(bench, bench.dut_keys, presses, std::vector<unsigned>(presses.size(), 1), "bounce then hold");
}

void test_keypad_two_keys(Bench& bench) {
  struct Case {
    int first, second, count_at_press, expected;
  };
  // From a count below both keys, the lower position wins; from between them, the scan
  // meets the higher one first.
  const Case cases[] = {{5, 9, 0, 5}, {8, 10, 0, 8}, {3, 12, 6, 12}, {1, 14, 2, 14}};
  for (const Case& pair : cases) {
    // Wait until the model's count stands at the wanted position after a tick.
    while (!(bench.keypad.scan_count() == pair.count_at_press && bench.quiet(bench.clock + 1, KEYPAD_PERIOD)))
      bench.step();
    const size_t before = bench.dut_keys.size(), model_before = bench.model_keys.size();
    bench.plant.press(pair.first, bench.clock + 1);
    bench.plant.press(pair.second, bench.clock + 1);
    bench.run_ticks(80, KEYPAD_PERIOD);
    if (bench.keypad.avail()) bench.take = true;
    bench.plant.release(pair.first, bench.clock + 1);
    bench.plant.release(pair.second, bench.clock + 1);
    bench.run_ticks(20, KEYPAD_PERIOD);
    const unsigned want = key_code_of_position(pair.expected);
    if (bench.model_keys.size() != model_before + 1 || bench.model_keys.back().code != want)
      bench.fail("model disagrees with the specification for keys " + std::to_string(pair.first) +
                 "+" + std::to_string(pair.second));
    if (bench.dut_keys.size() != before + 1)
      bench.fail("keys " + std::to_string(pair.first) + "+" + std::to_string(pair.second) + " gave " +
                 std::to_string(bench.dut_keys.size() - before) + " keys");
    else if (bench.dut_keys.back().code != want)
      bench.fail("keys " + std::to_string(pair.first) + "+" + std::to_string(pair.second) + " gave code " +
                 std::to_string(bench.dut_keys.back().code) + ", expected " + std::to_string(want));
  }
  match_keys(bench, bench.dut_keys, bench.model_keys, KEY_SLACK_COUNTS, "two keys");
  bench.notes.push_back("cases=4");
}

void test_keypad_register(Bench& bench) {
  const std::string at = "key register";
  auto expect = [&](bool avail, bool overrun, const std::string& step) {
    if (bench.keypad.avail() != avail || bench.keypad.overrun() != overrun)
      bench.fail("model disagrees with the specification after " + step);
    if (bench.top->kp_key_avail_o != avail || bench.top->kp_key_overrun_o != overrun)
      bench.fail(at + " after " + step + ": avail " + std::to_string(bench.top->kp_key_avail_o) +
                 " overrun " + std::to_string(bench.top->kp_key_overrun_o) + ", expected " +
                 std::to_string(avail) + " " + std::to_string(overrun));
  };
  press_and_hold(bench, 2, 64, 0, 0, false);
  expect(true, false, "first key");
  press_and_hold(bench, 7, 64, 0, 0, false);
  expect(true, true, "second key unread");
  if (bench.top->kp_key_reg_code_o != key_code_of_position(7)) bench.fail(at + ": overrun kept the old code");
  // A take empties the register but leaves the overrun for the host to clear.
  bench.take = true;
  bench.run(4);
  expect(false, true, "take after overrun");
  bench.overrun_clear = true;
  bench.run(4);
  expect(false, false, "overrun clear");
  press_and_hold(bench, 1, 64, 0, 0, false);
  expect(true, false, "key after clear");
  bench.overrun_clear = true;
  bench.run(4);
  expect(true, false, "overrun clear with none set");
  bench.take = true;
  bench.run(4);
  expect(false, false, "take");
  bench.take = true;
  bench.run(4);
  expect(false, false, "take with no key");
  // An unread key, then a new key accepted in the clock of a take: the take consumes the
  // old key, the new one stays available, no overrun. The take is driven in exactly the
  // model's acceptance clock, found by running a copy of the model one clock ahead.
  press_and_hold(bench, 4, 64, 0, 0, false);
  expect(true, false, "third key");
  bench.to_quiet(KEYPAD_PERIOD);
  bench.plant.press(8, bench.clock + 1);
  bool taken_same_clock = false;
  for (uint64_t i = 0; i < 80ull * KEYPAD_PERIOD; ++i) {
    KeypadModel ahead = bench.keypad;
    const uint64_t next = bench.clock + 1;
    ahead.edge(bench.tick_in(next, KEYPAD_PERIOD), [&](int position) { return bench.plant.closed(position, next); },
               false, false);
    if (ahead.key_valid()) {
      bench.take = true;
      taken_same_clock = true;
    }
    bench.step();
  }
  if (!taken_same_clock) bench.fail("no acceptance to pair with a take");
  bench.plant.release(8, bench.clock + 1);
  bench.run(8ull * KEYPAD_PERIOD);
  expect(true, false, "key accepted in the clock of a take");
  if (bench.top->kp_key_reg_code_o != key_code_of_position(8))
    bench.fail(at + ": key accepted with a take holds code " + std::to_string(bench.top->kp_key_reg_code_o));
  // The host's clear of KEY_OVERRUN in the very clock a new overrun arises: the new overrun
  // wins (doc/scan.rst), first with KEY_OVERRUN clear before, then with it already set.
  const int clear_race_positions[] = {3, 11};
  for (int position : clear_race_positions) {
    const bool overrun_before = bench.keypad.overrun();
    bench.to_quiet(KEYPAD_PERIOD);
    bench.plant.press(position, bench.clock + 1);
    bool cleared_same_clock = false;
    for (uint64_t i = 0; i < 80ull * KEYPAD_PERIOD; ++i) {
      KeypadModel ahead = bench.keypad;
      const uint64_t next = bench.clock + 1;
      ahead.edge(bench.tick_in(next, KEYPAD_PERIOD), [&](int key) { return bench.plant.closed(key, next); },
                 false, false);
      if (ahead.key_valid()) {
        bench.overrun_clear = true;
        cleared_same_clock = true;
      }
      bench.step();
    }
    const std::string step = std::string("clear of KEY_OVERRUN (") + (overrun_before ? "set" : "clear") +
                             " before) in the clock of a new overrun";
    if (!cleared_same_clock) bench.fail("no acceptance to pair with a " + step);
    bench.plant.release(position, bench.clock + 1);
    bench.run(8ull * KEYPAD_PERIOD);
    expect(true, true, step);
    if (bench.top->kp_key_reg_code_o != key_code_of_position(position))
      bench.fail(at + " after " + step + ": holds code " + std::to_string(bench.top->kp_key_reg_code_o));
  }
  bench.notes.push_back("overrun_clear_races=2");
  match_keys(bench, bench.dut_keys, bench.model_keys, KEY_SLACK_COUNTS, at);
  bench.notes.push_back("keys=" + std::to_string(bench.dut_keys.size()));
}

// Presses `position` cleanly and drives START's discard in the clock that ends `offset` edges
// after the model's acceptance edge (0: the discard edge is the acceptance edge; 1: the key
// was accepted at the edge before it); then releases the key and rests. False when the model
// saw no acceptance to pair the discard with.
bool press_with_discard(Bench& bench, int position, uint64_t offset) {
  bench.to_quiet(KEYPAD_PERIOD);
  bench.plant.press(position, bench.clock + 1);
  uint64_t accept_edge = 0;
  bool discarded = false;
  for (uint64_t i = 0; i < 90ull * KEYPAD_PERIOD; ++i) {
    const uint64_t next = bench.clock + 1;
    if (accept_edge == 0) {
      KeypadModel ahead = bench.keypad;
      ahead.edge(bench.tick_in(next, KEYPAD_PERIOD), [&](int key) { return bench.plant.closed(key, next); },
                 false, false);
      if (ahead.key_valid()) accept_edge = next;
    }
    if (accept_edge != 0 && next == accept_edge + offset) {
      bench.discard = true;
      discarded = true;
    }
    bench.step();
  }
  bench.plant.release(position, bench.clock + 1);
  bench.run(8ull * KEYPAD_PERIOD);
  return discarded;
}

void test_keypad_discard(Bench& bench) {
  // START's discard (the scan chapter, Keypad): KEY_AVAIL cleared at its edge, KEY_OVERRUN and
  // the code left as they are; a key accepted at that same edge stays and is no overrun.
  const std::string at = "key register";
  auto expect = [&](bool avail, bool overrun, unsigned code, const std::string& step) {
    if (bench.keypad.avail() != avail || bench.keypad.overrun() != overrun ||
        bench.keypad.register_code() != code)
      bench.fail("model disagrees with the specification after " + step);
    if (bench.top->kp_key_avail_o != avail || bench.top->kp_key_overrun_o != overrun ||
        bench.top->kp_key_reg_code_o != code)
      bench.fail(at + " after " + step + ": avail " + std::to_string(bench.top->kp_key_avail_o) +
                 " overrun " + std::to_string(bench.top->kp_key_overrun_o) + " code " +
                 std::to_string(bench.top->kp_key_reg_code_o) + ", expected " + std::to_string(avail) +
                 " " + std::to_string(overrun) + " " + std::to_string(code));
  };
  auto discard_now = [&]() {
    bench.to_quiet(KEYPAD_PERIOD);
    bench.discard = true;
    bench.run(4);
  };
  unsigned paired = 0;
  // An empty register: nothing to drop, and the reset code stays.
  discard_now();
  expect(false, false, KEY_REGISTER_CODE_RESET, "discard of an empty register");
  // An unread key: dropped, its code kept.
  press_and_hold(bench, 2, 64, 0, 0, false);
  expect(true, false, key_code_of_position(2), "first key");
  discard_now();
  expect(false, false, key_code_of_position(2), "discard of an unread key");
  // An unread key with an overrun pending: the key dropped, KEY_OVERRUN still set.
  press_and_hold(bench, 6, 64, 0, 0, false);
  press_and_hold(bench, 9, 64, 0, 0, false);
  expect(true, true, key_code_of_position(9), "second key unread");
  discard_now();
  expect(false, true, key_code_of_position(9), "discard with an overrun pending");
  // A key accepted at the discard edge over an unread key: it replaces the dropped one,
  // stays available and sets no overrun; first with KEY_OVERRUN set, then with it clear.
  press_and_hold(bench, 4, 64, 0, 0, false);
  expect(true, true, key_code_of_position(4), "unread key, overrun still set");
  paired += press_with_discard(bench, 11, 0);
  expect(true, true, key_code_of_position(11), "key accepted at the discard edge, overrun set before");
  bench.to_quiet(KEYPAD_PERIOD);
  bench.overrun_clear = true;
  bench.run(4);
  expect(true, false, key_code_of_position(11), "overrun clear");
  paired += press_with_discard(bench, 3, 0);
  expect(true, false, key_code_of_position(3), "key accepted at the discard edge over an unread key");
  // The kept key is an ordinary key: a take empties the register.
  bench.to_quiet(KEYPAD_PERIOD);
  bench.take = true;
  bench.run(4);
  expect(false, false, key_code_of_position(3), "take of the kept key");
  // A key accepted at the discard edge into an empty register.
  paired += press_with_discard(bench, 13, 0);
  expect(true, false, key_code_of_position(13), "key accepted at the discard edge, register empty before");
  // A key accepted at the edge before the discard's is dropped with the register's contents,
  // first with no overrun, then with one pending (it stays).
  bench.take = true;
  bench.run(4);
  paired += press_with_discard(bench, 8, 1);
  expect(false, false, key_code_of_position(8), "key accepted at the edge before the discard");
  press_and_hold(bench, 1, 64, 0, 0, false);
  paired += press_with_discard(bench, 14, 1);
  expect(false, true, key_code_of_position(14), "key accepted over an unread key at the edge before the discard");
  if (paired != 5) bench.fail("only " + std::to_string(paired) + " of 5 acceptances paired with a discard");
  match_keys(bench, bench.dut_keys, bench.model_keys, 0, at);
  bench.notes.push_back("discards=" + std::to_string(4 + paired) +
                        " at_accept_edge=3 after_accept_edge=2 keys=" + std::to_string(bench.dut_keys.size()));
}

void test_keypad_default_div(Bench& bench) {
  // The scan subsystem at the default SCAN_DIV: one held key, one released at tick 60.
  std::vector<std::pair<uint64_t, uint64_t>> presses;
  for (uint64_t reads : {uint64_t{70}, uint64_t{PRESSED_TICKS_TO_ACCEPT - 2}}) {
    bench.to_quiet(CHAIN_DIV);
    const uint64_t from = bench.clock;
    bench.chain_plant.press(6, bench.clock + 1);
    uint64_t seen = 0;
    while (seen < reads) {
      const bool tick_next = bench.tick_in(bench.clock + 1, CHAIN_DIV);
      const bool addressed = bench.chain_keypad.scan_count() == 6;
      bench.step();
      if (tick_next && addressed) ++seen;
      if (bench.chain_keypad.key_valid()) bench.chain_take = true;
    }
    bench.chain_plant.release(6, bench.clock + 1);
    bench.run_ticks(4, CHAIN_DIV);
    presses.push_back({from, bench.clock});
  }
  match_keys(bench, bench.chain_dut_keys, bench.chain_model_keys, KEY_SLACK_COUNTS, "SCAN_DIV=3686");
  keys_per_press(bench, bench.chain_dut_keys, presses, {1, 0}, "SCAN_DIV=3686");
  check_display_capture(bench, bench.chain_capture, CHAIN_DIV, "SCAN_DIV=3686 display");
}

// --- display ---------------------------------------------------------------------------

uint16_t random_codes(std::mt19937_64& random) {
  return static_cast<uint16_t>(random() & 0xFFFF);
}

void test_display_timing(Bench& bench) {
  std::uniform_int_distribution<unsigned> gap(1, 3 * DISPLAY_PERIOD);
  const uint64_t frames = 400;
  const uint64_t end = bench.clock + frames * DISPLAY_DIGITS * DISPLAY_PERIOD;
  while (bench.clock < end) {
    bench.run(gap(bench.random));
    bench.disp_we = true;
    bench.disp_codes = random_codes(bench.random);
  }
  bench.step();
  check_display_capture(bench, bench.capture, DISPLAY_PERIOD, "display");
}

void test_display_write_boundary(Bench& bench) {
  // Writes in the clock of a tick (same edge as the boundary), in the clock after it, and
  // mid-digit; each shows from the first boundary after its edge, never mid-digit.
  const uint64_t period = DISPLAY_PERIOD;
  const int offsets[] = {0, 1, static_cast<int>(period / 2), static_cast<int>(period - 1)};
  uint16_t value = 0x1234;
  for (int round = 0; round < 8; ++round) {
    for (int offset : offsets) {
      // Step to the clock whose edge is `offset` clocks after a tick edge.
      while (bench.since_reset(bench.clock + 1) % period != static_cast<uint64_t>(offset)) bench.step();
      bench.disp_we = true;
      bench.disp_codes = value;
      const uint64_t write_edge = bench.clock + 1;
      bench.step();
      bench.run(DISPLAY_DIGITS * period + 1);
      // The first lit period that starts after the write edge shows the new code.
      for (unsigned digit = 0; digit < DISPLAY_DIGITS; ++digit) {
        const int shown = bench.capture.code_after(digit, write_edge + 1);
        const int want = code_of_segments(segments_of_code((value >> (4 * digit)) & 0xF));
        if (shown != want)
          bench.fail("write at boundary offset " + std::to_string(offset) + ": digit " +
                     std::to_string(digit) + " showed " + std::to_string(shown) + " expected " +
                     std::to_string(want));
      }
      value = static_cast<uint16_t>(value * 7 + 0x0919);
    }
  }
  check_display_capture(bench, bench.capture, period, "display");
}

void test_display_codes(Bench& bench) {
  // Digits, the minus code and every blank code (1010..1101, 1111), on every digit.
  const uint16_t patterns[] = {0x3210, 0x7654, 0xFE98, 0xDCBA, 0x0EEE, 0xABCD, 0x9999, 0xF0F0};
  for (uint16_t pattern : patterns) {
    for (int rotate = 0; rotate < DISPLAY_DIGITS; ++rotate) {
      const uint16_t codes = static_cast<uint16_t>((pattern << (4 * rotate)) | (pattern >> (16 - 4 * rotate)));
      while (bench.since_reset(bench.clock + 1) % DISPLAY_PERIOD != DISPLAY_PERIOD / 2) bench.step();
      bench.disp_we = true;
      bench.disp_codes = codes;
      const uint64_t write_edge = bench.clock + 1;
      bench.run(DISPLAY_DIGITS * DISPLAY_PERIOD + 2);
      for (unsigned digit = 0; digit < DISPLAY_DIGITS; ++digit) {
        const unsigned code = (codes >> (4 * digit)) & 0xF;
        const int expected = code <= 9 ? static_cast<int>(code)
                             : code == DISP_CODE_MINUS ? static_cast<int>(DISP_CODE_MINUS)
                                                       : static_cast<int>(DISP_CODE_BLANK);
        const int shown = bench.capture.code_after(digit, write_edge + 1);
        if (shown != expected)
          bench.fail("code " + std::to_string(code) + " on digit " + std::to_string(digit) + " showed " +
                     std::to_string(shown));
      }
    }
  }
  check_display_capture(bench, bench.capture, DISPLAY_PERIOD, "display");
}

void test_display_default_div(Bench& bench) {
  bench.kp_period = 0;
  const uint64_t end = bench.clock + 12ull * DISPLAY_DIGITS * CHAIN_DIV;
  std::uniform_int_distribution<unsigned> gap(1, 2 * CHAIN_DIV);
  while (bench.clock < end) {
    bench.run(gap(bench.random));
    bench.chain_we = true;
    bench.chain_codes = random_codes(bench.random);
  }
  bench.step();
  check_display_capture(bench, bench.chain_capture, CHAIN_DIV, "SCAN_DIV=3686 display");
}

// --- reset and initial state -----------------------------------------------------------

void test_reset_in_operation(Bench& bench) {
  std::uniform_int_distribution<unsigned> offset(0, KEYPAD_PERIOD * DISPLAY_PERIOD);
  for (int round = 0; round < 3; ++round) {
    // A key mid-debounce, display content and an unread key when reset comes.
    press_and_hold(bench, 3, 64, 0, 0, false);
    bench.disp_we = true;
    bench.disp_codes = 0x2468;
    bench.run_ticks(2, KEYPAD_PERIOD);
    bench.to_quiet(KEYPAD_PERIOD);
    bench.plant.press(13, bench.clock + 1);
    bench.run_ticks(40, KEYPAD_PERIOD);
    bench.run(offset(bench.random));
    bench.reset(1 + round);
    // Right after reset: row 0, digit 0 dark, no key.
    if (bench.top->kp_row_o != ROWS_AT_RESET || bench.top->dp_com_o != COM_AT_RESET ||
        bench.top->dp_seg_o != 0 || bench.top->kp_key_avail_o || bench.top->kp_key_overrun_o ||
        bench.top->kp_key_valid_o || bench.top->kp_key_code_o != 0)
      bench.fail("state after reset: rows " + std::to_string(bench.top->kp_row_o) + " com " +
                 std::to_string(bench.top->dp_com_o) + " seg " + std::to_string(bench.top->dp_seg_o) +
                 " avail " + std::to_string(bench.top->kp_key_avail_o) + " overrun " +
                 std::to_string(bench.top->kp_key_overrun_o) + " code " + std::to_string(bench.top->kp_key_code_o));
    // Key 13 is still held: the model restarts its debounce from reset.
    bench.run_ticks(90, KEYPAD_PERIOD);
    bench.plant.release(13, bench.clock + 1);
    bench.take = true;
    bench.run_ticks(4, KEYPAD_PERIOD);
    // The display register is blank again after reset.
    for (unsigned digit = 0; digit < DISPLAY_DIGITS; ++digit)
      if (bench.capture.code_after(digit, bench.reset_edge + 1) != static_cast<int>(DISP_CODE_BLANK))
        bench.fail("digit " + std::to_string(digit) + " not blank after reset");
  }
  match_keys(bench, bench.dut_keys, bench.model_keys, KEY_SLACK_COUNTS, "reset");
  check_display_capture(bench, bench.capture, DISPLAY_PERIOD, "display");
  // The tick restarts from reset: the first one SCAN_DIV clocks after it.
  bench.reset(RESET_CLOCKS);
  check_tick(bench, TICK_MIN_DIV, 8, [](const Vpcalc_scan_bench& top) { return top.tick_min_o; });
}

void test_random_start(Bench& bench) {
  // Short run from a random initial state: ticks, one key and a display write.
  const auto press = press_and_hold(bench, 10, 64);
  bench.disp_we = true;
  bench.disp_codes = 0x0E57;
  bench.run_ticks(12, DISPLAY_PERIOD);
  match_keys(bench, bench.dut_keys, bench.model_keys, KEY_SLACK_COUNTS, "random start");
  keys_per_press(bench, bench.dut_keys, {press}, {1}, "random start");
  check_display_capture(bench, bench.capture, DISPLAY_PERIOD, "display");
}

struct TestEntry {
  const char* name;
  void (*run)(Bench&);
  uint64_t seed;
};

const TestEntry TESTS[] = {
    {"tick_div16", test_tick_div16, SEED_AMBER},
    {"tick_div40", test_tick_div40, SEED_BIRCH},
    {"tick_div3686", test_tick_div3686, SEED_CEDAR},
    {"tick_div400000", test_tick_div400000, SEED_DAHLIA},
    {"tick_div1048575", test_tick_div_max, SEED_ELDER},
    {"keypad_every_key", test_keypad_every_key, SEED_FERN},
    {"keypad_accept_timing", test_keypad_accept_timing, SEED_GORSE},
    {"keypad_hold_long", test_keypad_hold_long, SEED_HAZEL},
    {"keypad_release_tick60", test_keypad_release_tick60, SEED_AMBER},
    {"keypad_bounce_short", test_keypad_bounce_short, SEED_BIRCH},
    {"keypad_bounce_then_hold", test_keypad_bounce_then_hold, SEED_CEDAR},
    {"keypad_two_keys", test_keypad_two_keys, SEED_DAHLIA},
    {"keypad_register", test_keypad_register, SEED_ELDER},
    {"keypad_discard", test_keypad_discard, SEED_GORSE},
    {"keypad_default_div", test_keypad_default_div, SEED_FERN},
    {"display_timing", test_display_timing, SEED_GORSE},
    {"display_write_boundary", test_display_write_boundary, SEED_HAZEL},
    {"display_codes", test_display_codes, SEED_AMBER},
    {"display_default_div", test_display_default_div, SEED_BIRCH},
    {"reset_in_operation", test_reset_in_operation, SEED_CEDAR},
    {"random_start_amber", test_random_start, SEED_AMBER},
    {"random_start_birch", test_random_start, SEED_BIRCH},
    {"random_start_cedar", test_random_start, SEED_CEDAR},
};

}  // namespace

int main(int argc, char** argv) {
  std::vector<std::string> selected;
  for (int i = 1; i + 1 < argc; ++i)
    if (std::strcmp(argv[i], "--test") == 0) selected.emplace_back(argv[i + 1]);
  int failed = 0, ran = 0;
  for (const TestEntry& entry : TESTS) {
    bool wanted = selected.empty();
    for (const auto& name : selected) wanted = wanted || name == entry.name;
    if (!wanted) continue;
    ++ran;
    bool assertion_fired = false;
    std::string notes, first;
    {
      Bench bench(entry.seed, argc, argv);
      entry.run(bench);
      assertion_fired = bench.context.gotError();
      for (const auto& note : bench.notes) notes += " " + note;
      for (size_t i = 0; i < bench.failures.size() && i < 3; ++i) first += (i ? "; " : "") + bench.failures[i];
      if (assertion_fired) first += std::string(first.empty() ? "" : "; ") + "a bound checker assertion fired";
      if (!bench.failures.empty() || assertion_fired) {
        ++failed;
        std::printf("FAIL scan.%s:%s (%llu failures) %s\n", entry.name, notes.c_str(),
                    static_cast<unsigned long long>(bench.failure_count), first.c_str());
      } else {
        std::printf("PASS scan.%s%s\n", entry.name, notes.c_str());
      }
      std::fflush(stdout);
    }
  }
  if (ran == 0) {
    std::printf("FAIL scan.select: no test matched\n");
    return 1;
  }
  return failed == 0 ? 0 : 1;
}
