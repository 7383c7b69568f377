// Glitch-filter tests for N = 1, 2 and a random width: through STATUS levels with the drum
// still (a pulse of N clocks gives a level, N-1 none; a gap of N-1 in a pulse keeps one edge,
// a gap of N gives two), and through a turning drum, where a seen glitch is an extra timing
// or reset pulse (SYNC error) and an unseen one leaves every strike exact.
#include "drum_support.h"

namespace pdrum_tb {

namespace {

constexpr int PERIOD = 64;       // clocks per mark
constexpr double TP_HIGH = 0.5;  // timing pulse: 32 clocks

// Drum still: forced sensor pulses, levels read back to back (each read checked by the model).
void still_cases(Harness& h, uint32_t width, bool reset_sensor) {
  h.reset();
  h.set(ADDR_FILTER, width | (width << FILTER_RP_LSB));
  h.plant().sensors_off(true);
  h.clock(static_cast<int>(2 * width + 8));  // the filters settle at 0
  const std::string name = reset_sensor ? "rp" : "tp";
  struct Shape {
    uint64_t first, gap, second;  // high, low, high clocks; second 0: a single pulse
    int edges;                    // filtered rising edges the chapter gives
  };
  std::vector<Shape> shapes = {{width, 0, 0, 1}, {3 * width + 4, 0, 0, 1}};
  if (width > 1) shapes.push_back({width - 1, 0, 0, 0});
  if (width > 1) shapes.push_back({width + 2, width - 1, width + 2, 1});
  shapes.push_back({width + 2, width, width + 2, 2});
  for (const Shape& shape : shapes) {
    const SensorModel& sensor = reset_sensor ? h.model().rp_sensor() : h.model().tp_sensor();
    int rises = 0;
    h.add_cycle_hook([&rises, &sensor](Harness&) { rises += sensor.rise; });
    const uint64_t at = h.cycles() + 6;
    const uint64_t total = shape.first + shape.gap + shape.second;
    if (reset_sensor) {
      h.plant().force_rp(at, shape.first, true);
      if (shape.second) h.plant().force_rp(at + shape.first + shape.gap, shape.second, true);
    } else {
      h.plant().force_tp(at, shape.first, true);
      if (shape.second) h.plant().force_tp(at + shape.first + shape.gap, shape.second, true);
    }
    while (h.cycles() < at + total + 2 * width + 8) h.get(ADDR_STATUS);
    h.clear_cycle_hooks();
    if (rises != shape.edges)
      h.fail(name + " N=" + std::to_string(width) + ": shape " + std::to_string(shape.first) +
             "/" + std::to_string(shape.gap) + "/" + std::to_string(shape.second) +
             ": model gave " + std::to_string(rises) + " edges, chapter " +
             std::to_string(shape.edges));
  }
  h.plant().sensors_off(false);
}

enum class Disturb { TP_GLITCH, TP_GAP, RP_GLITCH, RP_GAP };

// Drum turning, line printing: one disturbance of `length` clocks; seen or not.
void drum_case(Harness& h, const Rig& rig, Disturb kind, uint64_t length, bool seen,
               const std::string& what) {
  h.reset();
  h.plant().reconfigure(rig.plant);
  h.configure(rig.settings);
  std::vector<uint32_t> line = spread_line(h.columns(), 16, 3, 2);
  line[0] = entry_print(15);
  h.load_line(0, line, false);
  const size_t first = h.plant().strikes().size();
  h.queue(0);
  h.start();
  if (!h.wait_state(SEQ_PRINT, 20000)) return;
  if (!h.wait_until([](Harness& hh) { return hh.model().tp_count() == 1; }, 4 * PERIOD)) {
    h.fail(what + ": no position 0");
    return;
  }
  const uint64_t mark0 = h.plant().tp_rises().back();
  const uint64_t high = static_cast<uint64_t>(TP_HIGH * PERIOD);
  uint64_t at = 0;
  switch (kind) {
    case Disturb::TP_GLITCH:
      at = mark0 + PERIOD + high + (PERIOD - high - length) / 2;
      h.plant().force_tp(at, length, true);
      break;
    case Disturb::TP_GAP:
      at = mark0 + 2 * PERIOD + rig.settings.tp_width + 1;
      h.plant().force_tp(at, length, false);
      break;
    case Disturb::RP_GLITCH:
      at = mark0 + PERIOD + high + (PERIOD - high - length) / 2;
      h.plant().force_rp(at, length, true);
      break;
    case Disturb::RP_GAP:
      at = h.plant().rp_rises().back() + 16 * PERIOD + rig.settings.rp_width + 1;
      h.plant().force_rp(at, length, false);
      break;
  }
  const uint64_t ended = h.counts().line_done, abandoned = h.counts().line_abort;
  h.wait_until(
      [&](Harness& hh) {
        return hh.counts().line_done > ended || hh.counts().line_abort > abandoned;
      },
      3 * 16 * PERIOD);
  // A count error may be found after the line ends (at the next reset or extra pulse).
  h.clock(16 * PERIOD + 64);
  const uint32_t causes = h.get(ADDR_IRQ_CAUSE);
  if (((causes & CAUSE_SYNC) != 0) != seen)
    h.fail(what + ": SYNC cause " + std::to_string((causes & CAUSE_SYNC) != 0) + ", wanted " +
           std::to_string(seen));
  if (!seen) check_strikes(h, line, first, true, what);
}

}  // namespace

PDRUM_TEST(glitch_filter) {
  Harness h(columns, SEED_DYNAMO, "glitch_filter");
  const uint32_t random_width = 3 + static_cast<uint32_t>(h.rng() % 6);
  std::string widths;
  for (uint32_t width : {1u, 2u, random_width}) {
    widths += (widths.empty() ? "" : ",") + std::to_string(width);
    still_cases(h, width, false);
    still_cases(h, width, true);
    Rig rig = standard_rig(PERIOD, width, 23, 20);
    rig.plant.tp_high = TP_HIGH;
    rig.settings.max_simul = 31;
    const std::string n = " N=" + std::to_string(width);
    if (width > 1) {
      drum_case(h, rig, Disturb::TP_GLITCH, width - 1, false, "tp glitch N-1" + n);
      drum_case(h, rig, Disturb::TP_GAP, width - 1, false, "tp gap N-1" + n);
      drum_case(h, rig, Disturb::RP_GLITCH, width - 1, false, "rp glitch N-1" + n);
      drum_case(h, rig, Disturb::RP_GAP, width - 1, false, "rp gap N-1" + n);
    }
    drum_case(h, rig, Disturb::TP_GLITCH, width, true, "tp glitch N" + n);
    drum_case(h, rig, Disturb::TP_GAP, width, true, "tp gap N" + n);
    drum_case(h, rig, Disturb::RP_GLITCH, width, true, "rp glitch N" + n);
    drum_case(h, rig, Disturb::RP_GAP, width, true, "rp gap N" + n);
  }
  h.note("widths=" + widths);
  h.report(failures, notes);
}

}  // namespace pdrum_tb
