// SYNC fault tests of pundit_drum at speed, with the interval limits worked out as the chapter
// does (nominal interval 64 clocks, 10% speed tolerance, 4 clocks of edge jitter: MIN_INTERVAL
// 53, MAX_INTERVAL 75): extra, early, late and missing timing marks, an early and a missing
// reset pulse, each at the start, the middle and the end of a line and in every state; the
// cut-off line struck again whole from the reset pulse after the one that resynchronizes; the
// interval limits at their boundaries; the gap check against the stall; a re-strike cut again.
#include <algorithm>
#include <cmath>
#include <cstdio>

#include "drum_support.h"

namespace pdrum_tb {

namespace {

constexpr double PERIOD = 64.0;
constexpr uint64_t REV_CLOCKS = 16 * 64;
// MIN_INTERVAL = floor(I0 (1 - t)) - J and MAX_INTERVAL = ceil(I0 (1 + t)) + J.
constexpr uint32_t I0 = 64, JITTER_CLOCKS = 4;
const uint32_t MIN_AT_SPEED = static_cast<uint32_t>(std::floor(I0 * 0.9)) - JITTER_CLOCKS;
const uint32_t MAX_AT_SPEED = static_cast<uint32_t>(std::ceil(I0 * 1.1)) + JITTER_CLOCKS;

Rig sync_rig(uint32_t on_time = 60, uint32_t delay = 40) {
  // DELAY 40 with ON_TIME 60: a fault soon after a pick finds its timers in their DELAY, one
  // later finds the hammers on. Timing pulses 0.2 marks long (12 clocks) leave room for an
  // extra pulse of 0.2 marks between two marks without merging under the filter (8 clocks).
  // START needs the interval pair, so every run has the interval checks on.
  Rig rig = standard_rig(PERIOD, 8, delay, on_time);
  rig.settings.max_simul = 31;
  rig.plant.jitter = 1.0;
  rig.plant.tp_high = 0.2;
  rig.plant.extra_high = 0.2;
  rig.settings.min_interval = MIN_AT_SPEED;
  rig.settings.max_interval = MAX_AT_SPEED;
  return rig;
}

enum class Inject { EXTRA_AT, EARLY, LATE, MISSING, EARLY_RP, NO_RESET };

const char* inject_name(Inject inject) {
  switch (inject) {
    case Inject::EXTRA_AT:
      return "extra";
    case Inject::EARLY:
      return "early";
    case Inject::LATE:
      return "late";
    case Inject::MISSING:
      return "missing";
    case Inject::EARLY_RP:
      return "early_reset";
    default:
      return "missing_reset";
  }
}

// The revolution of the plant whose marks 16 rev .. 16 rev + 15 come next (the drum stands
// just before mark 0 of it or inside it).
int64_t current_rev(Harness& h) {
  return static_cast<int64_t>(std::floor((h.plant().angle() + 1.0) / 16.0));
}

// A plant fault at mark `mark` (+ frac) of revolution `rev`.
void inject(Harness& h, Inject kind, int64_t rev, int mark, double frac) {
  const int64_t absolute = 16 * rev + mark;
  switch (kind) {
    case Inject::EXTRA_AT:
      h.plant().extra_mark(static_cast<double>(absolute) + frac);
      break;
    case Inject::EARLY:
      h.plant().shift_mark(absolute, -0.3);
      break;
    case Inject::LATE:
      h.plant().shift_mark(absolute, 0.3);
      break;
    case Inject::MISSING:
      h.plant().drop_mark(absolute);
      break;
    case Inject::EARLY_RP: {
      const double target = static_cast<double>(absolute) + frac;
      const double ahead = (target - h.plant().angle()) / h.plant().speed();
      h.plant().force_rp(h.cycles() + static_cast<uint64_t>(std::max(1.0, ahead)), 32, true);
      break;
    }
    case Inject::NO_RESET:
      h.plant().drop_reset(rev + 1);
      break;
  }
}

enum class Shape { START, MIDDLE, END, SPAN, END15 };

// START: nothing before position 10; MIDDLE: columns at 1 .. 4 and 12 .. 15; END: every
// column at 0 .. 5 (the last hammers on across the next mark, ON_TIME 60); SPAN: every column
// at position 2 under a cap of half the columns (two revolutions); END15: 10 .. 15.
std::vector<uint32_t> shape_line(int columns, Shape shape) {
  std::vector<uint32_t> line;
  for (int k = 0; k < columns; ++k) {
    unsigned pos = 0;
    switch (shape) {
      case Shape::START:
        pos = 10 + static_cast<unsigned>(k % 6);
        break;
      case Shape::MIDDLE:
        pos = (k & 1) ? 12 + static_cast<unsigned>((k / 2) % 4) : 1 + static_cast<unsigned>((k / 2) % 4);
        break;
      case Shape::END:
        pos = static_cast<unsigned>(k % 6);
        break;
      case Shape::SPAN:
        pos = 2;
        break;
      case Shape::END15:
        pos = 15 - static_cast<unsigned>(k % 6);
        break;
    }
    line.push_back(entry_print(pos));
  }
  return line;
}

int last_position(int columns, Shape shape) {
  if (shape == Shape::END) return std::min(columns, 6) - 1;
  if (shape == Shape::END15) return 15;
  return -1;
}

struct KindCase {
  const char* name;
  Shape shape;
  Inject inject;
  int mark;  // relative to the shape's last position for END and END15
  double frac;
  unsigned want_kind;
  SyncFault::Phase want_phase;
  double min_override = 0.0;  // a looser MIN_INTERVAL (0: the worked one)
};

// Filtered timing edges seen by the model, for the LONG figure.
struct EdgeLog {
  std::vector<uint64_t> tp, rp;
  void attach(Harness& h) {
    h.add_cycle_hook([this](Harness& hh) {
      if (hh.model().tp_sensor().rise) tp.push_back(hh.cycles());
      if (hh.model().rp_sensor().rise) rp.push_back(hh.cycles());
    });
  }
  uint64_t tp_before(uint64_t clock) const {
    uint64_t last = 0;
    for (uint64_t edge : tp)
      if (edge < clock) last = edge;
    return last;
  }
  bool has(const std::vector<uint64_t>& edges, uint64_t clock) const {
    return std::find(edges.begin(), edges.end(), clock) != edges.end();
  }
};

// Checks the clock F of the last fault against the chapter's rule for its kind, and returns
// F+2 measured from the sensor edge the fault comes from (the last good pulse's for LONG).
int64_t check_fault_clock(Harness& h, const EdgeLog& edges, const SyncFault& fault,
                          const std::string& what) {
  const uint64_t lag = h.model().tp_width() + 1;
  if (fault.kind == SYNC_LONG) {
    const uint64_t e1 = edges.tp_before(fault.fault + 1);
    if (e1 == 0 || fault.fault != e1 + h.model().max_interval())
      h.fail(what + ": LONG in clock " + std::to_string(fault.fault) + ", last edge " +
             std::to_string(e1) + " + MAX_INTERVAL " + std::to_string(h.model().max_interval()));
    return static_cast<int64_t>(fault.fault + 2) - static_cast<int64_t>(e1 - lag);
  }
  const bool on_rp = fault.kind == SYNC_COUNT;
  if (!edges.has(on_rp ? edges.rp : edges.tp, fault.fault))
    h.fail(what + ": fault clock " + std::to_string(fault.fault) + " is not a filtered " +
           (on_rp ? "reset" : "timing") + " edge");
  const auto& rises = on_rp ? h.plant().rp_rises() : h.plant().tp_rises();
  if (!std::binary_search(rises.begin(), rises.end(), fault.fault - lag))
    h.fail(what + ": fault clock not N + 1 after a sensor edge");
  return static_cast<int64_t>(lag + 2);
}

}  // namespace

PDRUM_TEST(sync_kinds) {
  Harness h(columns, SEED_LINOTYPE ^ SEED_KESTREL, "sync_kinds");
  SyncWatch watch;
  watch.attach(h);
  EdgeLog edges;
  edges.attach(h);
  const bool several = columns >= 2;
  std::vector<KindCase> cases = {
      {"extra first half, start", Shape::START, Inject::EXTRA_AT, 3, 0.35, SYNC_SHORT, SyncFault::START},
      {"extra second half, start", Shape::START, Inject::EXTRA_AT, 3, 0.6, SYNC_SHORT, SyncFault::START},
      {"early, start", Shape::START, Inject::EARLY, 4, 0, SYNC_SHORT, SyncFault::START},
      {"late, start", Shape::START, Inject::LATE, 4, 0, SYNC_LONG, SyncFault::START},
      {"missing, start", Shape::START, Inject::MISSING, 4, 0, SYNC_LONG, SyncFault::START},
      {"extra first half, end", Shape::END, Inject::EXTRA_AT, 0, 0.4, SYNC_SHORT, SyncFault::END},
      {"extra second half, end", Shape::END, Inject::EXTRA_AT, 0, 0.6, SYNC_SHORT, SyncFault::END},
      {"early, end", Shape::END, Inject::EARLY, 1, 0, SYNC_SHORT, SyncFault::END},
      {"late, end", Shape::END, Inject::LATE, 1, 0, SYNC_LONG, SyncFault::END},
      {"missing, end", Shape::END, Inject::MISSING, 1, 0, SYNC_LONG, SyncFault::END},
      {"early reset pulse, end", Shape::END, Inject::EARLY_RP, 0, 0.5, SYNC_COUNT, SyncFault::END},
      {"missing reset pulse, end", Shape::END15, Inject::NO_RESET, 0, 0, SYNC_EXTRA, SyncFault::END},
  };
  if (several) {
    const std::vector<KindCase> middle = {
        {"extra first half, middle", Shape::MIDDLE, Inject::EXTRA_AT, 7, 0.35, SYNC_SHORT, SyncFault::MIDDLE},
        {"extra second half, middle", Shape::MIDDLE, Inject::EXTRA_AT, 7, 0.6, SYNC_SHORT, SyncFault::MIDDLE},
        {"extra passing its own check, middle", Shape::MIDDLE, Inject::EXTRA_AT, 7, 0.65, SYNC_SHORT, SyncFault::MIDDLE, 40},
        {"early, middle", Shape::MIDDLE, Inject::EARLY, 7, 0, SYNC_SHORT, SyncFault::MIDDLE},
        {"late, middle", Shape::MIDDLE, Inject::LATE, 7, 0, SYNC_LONG, SyncFault::MIDDLE},
        {"missing, middle", Shape::MIDDLE, Inject::MISSING, 7, 0, SYNC_LONG, SyncFault::MIDDLE},
        {"early reset pulse, middle", Shape::MIDDLE, Inject::EARLY_RP, 7, 0.5, SYNC_COUNT, SyncFault::MIDDLE},
        // A missing mark can no longer wait for the count (LONG comes first): LONG in the
        // middle of a line of two revolutions.
        {"missing mark, two revolutions, middle", Shape::SPAN, Inject::MISSING, 5, 0, SYNC_LONG, SyncFault::MIDDLE},
        {"missing reset pulse, middle", Shape::SPAN, Inject::NO_RESET, 0, 0, SYNC_EXTRA, SyncFault::MIDDLE},
    };
    cases.insert(cases.end(), middle.begin(), middle.end());
  }
  std::string figures;
  int passed_cases = 0;
  for (const KindCase& c : cases) {
    Rig rig = sync_rig();
    if (c.min_override > 0) rig.settings.min_interval = static_cast<uint32_t>(c.min_override);
    if (c.shape == Shape::SPAN)
      rig.settings.max_simul = static_cast<uint32_t>(std::max(1, (columns + 1) / 2));
    h.reset();
    h.plant().clear_faults();
    h.plant().reconfigure(rig.plant);
    h.configure(rig.settings);
    h.set(ADDR_IRQ_EN, CAUSE_SYNC);
    const unsigned bank = static_cast<unsigned>(passed_cases & 1);
    const std::vector<uint32_t> line = shape_line(columns, c.shape);
    h.load_line(bank, line, (passed_cases % 3) == 0);
    h.set(ADDR_COMMAND, cmd_queue(bank) | CMD_START);
    const std::string what = std::string("sync_kinds ") + c.name;
    if (!h.wait_state(SEQ_PRINT, 4 * REV_CLOCKS)) continue;
    const size_t faults_before = watch.faults.size();
    const int64_t rev = current_rev(h);
    const int last = last_position(columns, c.shape);
    inject(h, c.inject, rev, (last >= 0 ? last : 0) + c.mark, c.frac);
    if (!h.wait_until([&](Harness&) { return watch.faults.size() > faults_before; },
                      3 * REV_CLOCKS)) {
      h.fail(what + ": no SYNC fault");
      continue;
    }
    const SyncFault fault = watch.faults.back();
    if (fault.kind != c.want_kind)
      h.fail(what + ": kind " + sync_kind_name(fault.kind) + ", wanted " + sync_kind_name(c.want_kind));
    if (!fault.cut) h.fail(what + ": the fault did not cut the line (state " + std::to_string(fault.state) + ")");
    if (fault.phase != c.want_phase)
      h.fail(what + ": phase " + watch.phase_name(fault.phase) + ", wanted " + watch.phase_name(c.want_phase));
    const int64_t measured = check_fault_clock(h, edges, fault, what);
    // STATUS through the bus: the kind, bank still PRINTING, SYNC cause.
    h.run_to(fault.fault + 4);
    const uint32_t status = h.get(ADDR_STATUS);
    h.expect_eq(what + ": STATUS.SYNC_FAULT", c.want_kind,
                status_field(status, STATUS_SYNC_FAULT_LSB, STATUS_SYNC_FAULT_MASK));
    if (!(h.get(ADDR_IRQ_CAUSE) & CAUSE_SYNC)) h.fail(what + ": no SYNC cause");
    if (check_restrike(h, watch, line, 5 * REV_CLOCKS, what)) ++passed_cases;
    if (watch.faults.size() != faults_before + 1)
      h.fail(what + ": " + std::to_string(watch.faults.size() - faults_before) +
             " faults, wanted one per loss of synchronization");
    char figure[96];
    std::snprintf(figure, sizeof figure, "%s/%s:F+2=edge+%lld", sync_kind_name(fault.kind),
                  inject_name(c.inject), static_cast<long long>(measured));
    if (figures.find(figure) == std::string::npos) figures += std::string(figures.empty() ? "" : " ") + figure;
  }
  h.note("cases=" + std::to_string(passed_cases) + "/" + std::to_string(cases.size()) +
         " MIN_INTERVAL=" + std::to_string(MIN_AT_SPEED) + " MAX_INTERVAL=" +
         std::to_string(MAX_AT_SPEED) + " " + figures);
  h.report(failures, notes);
}

// A fault outside PRINT only sets SYNC and STATUS.SYNC_FAULT: SPINUP (count checks only; an
// early or late mark is not checked), READY with nothing queued, ARMED (the armed line starts
// whole at the reset pulse after the one that resynchronizes) and FEED (the feed runs to its
// end).
PDRUM_TEST(sync_states) {
  Harness h(columns, SEED_JOURNAL ^ SEED_GASKET, "sync_states");
  SyncWatch watch;
  watch.attach(h);
  PortLog log;
  log.attach(h);
  std::vector<size_t> starts;
  h.add_cycle_hook([&starts](Harness& hh) {
    if (hh.model().last_events().line_start) starts.push_back(hh.plant().strikes().size());
  });
  struct StateCase {
    unsigned state;
    Inject inject;
    unsigned want_kind;  // SYNC_NONE: no fault at all
  };
  const StateCase cases[] = {
      {SEQ_SPINUP, Inject::MISSING, SYNC_COUNT},
      {SEQ_SPINUP, Inject::NO_RESET, SYNC_EXTRA},
      {SEQ_SPINUP, Inject::EARLY, SYNC_NONE},
      {SEQ_SPINUP, Inject::LATE, SYNC_NONE},
      {SEQ_READY, Inject::EARLY_RP, SYNC_COUNT},
      {SEQ_READY, Inject::NO_RESET, SYNC_EXTRA},
      {SEQ_READY, Inject::EXTRA_AT, SYNC_SHORT},
      {SEQ_READY, Inject::MISSING, SYNC_LONG},
      {SEQ_ARMED, Inject::EARLY_RP, SYNC_COUNT},
      {SEQ_ARMED, Inject::NO_RESET, SYNC_EXTRA},
      {SEQ_ARMED, Inject::EARLY, SYNC_SHORT},
      {SEQ_ARMED, Inject::LATE, SYNC_LONG},
      {SEQ_FEED, Inject::EARLY_RP, SYNC_COUNT},
      {SEQ_FEED, Inject::NO_RESET, SYNC_EXTRA},
      {SEQ_FEED, Inject::EARLY, SYNC_SHORT},
      {SEQ_FEED, Inject::MISSING, SYNC_LONG},
  };
  int done_cases = 0;
  for (const StateCase& c : cases) {
    Rig rig = sync_rig(20);
    const std::string what = std::string("state ") + std::to_string(c.state) + " " +
                             inject_name(c.inject);
    if (c.state == SEQ_SPINUP) rig.settings.spinup_time = 3500;
    if (c.state == SEQ_FEED) rig.settings.feed_time = 1200;
    if (c.state == SEQ_ARMED) rig.settings.feed_time = 20;
    h.reset();
    h.plant().clear_faults();
    h.plant().reconfigure(rig.plant);
    h.configure(rig.settings);
    h.set(ADDR_IRQ_EN, CAUSE_SYNC);
    // Line A at position 1 is over by mark 2; in the ARMED case line B waits armed for the
    // next revolution's reset pulse.
    const std::vector<uint32_t> line_a(static_cast<size_t>(columns), entry_print(1));
    const std::vector<uint32_t> line_b = spread_line(columns, 16, 5, 3);
    h.load_line(0, line_a, false);
    if (c.state == SEQ_ARMED) h.load_line(1, line_b, true);
    h.set(ADDR_COMMAND, cmd_queue(0) | CMD_START);
    if (c.state == SEQ_ARMED) h.queue(1);
    const size_t faults_before = watch.faults.size();
    const size_t feeds_before = log.feed.size();
    bool there = true;
    if (c.state == SEQ_SPINUP) {
      there = h.wait_until(
          [](Harness& hh) { return hh.model().synced() && hh.model().tp_count() >= 2; },
          3 * REV_CLOCKS);
    } else if (c.state == SEQ_READY) {
      there = h.wait_state(SEQ_FEED, 4 * REV_CLOCKS) && h.wait_state(SEQ_READY, 200);
    } else if (c.state == SEQ_ARMED) {
      there = h.wait_state(SEQ_FEED, 4 * REV_CLOCKS) && h.wait_state(SEQ_ARMED, 200);
    } else {
      there = h.wait_state(SEQ_FEED, 4 * REV_CLOCKS);
    }
    if (!there) {
      h.fail(what + ": state never reached");
      continue;
    }
    // The next marks of this revolution: 6 .. 8 lie in the state (READY and ARMED last to
    // the next reset pulse, the feed 1200 clocks from mark 2).
    const int64_t rev = static_cast<int64_t>(std::floor(h.plant().angle() / 16.0));
    const int mark = static_cast<int>(std::floor(h.plant().angle())) % 16 + 3;
    if (c.inject == Inject::NO_RESET && c.state == SEQ_FEED) {
      h.plant().drop_reset(rev + 1);
    } else if (c.inject == Inject::NO_RESET) {
      h.plant().drop_reset(rev + 1);
    } else {
      inject(h, c.inject, rev, mark, c.inject == Inject::EXTRA_AT ? 0.4 : 0.5);
    }
    const unsigned state_at_inject = h.model().state();
    const bool found = h.wait_until(
        [&](Harness&) { return watch.faults.size() > faults_before; },
        c.want_kind == SYNC_NONE ? REV_CLOCKS : 2 * REV_CLOCKS);
    if (c.want_kind == SYNC_NONE) {
      if (found) h.fail(what + ": a fault in SPINUP from an unchecked interval");
      if (h.model().state() != SEQ_SPINUP) h.fail(what + ": the check case left SPINUP");
      ++done_cases;
      continue;
    }
    if (!found) {
      h.fail(what + ": no SYNC fault");
      continue;
    }
    const SyncFault fault = watch.faults.back();
    if (fault.kind != c.want_kind)
      h.fail(what + ": kind " + sync_kind_name(fault.kind) + ", wanted " + sync_kind_name(c.want_kind));
    if (fault.state != c.state || fault.state != state_at_inject)
      h.fail(what + ": fault in state " + std::to_string(fault.state));
    h.run_to(fault.fault + 3);
    if (h.model().state() != c.state && !(c.state == SEQ_FEED))
      h.fail(what + ": state changed by the fault");
    h.expect_eq(what + ": STATUS.SYNC_FAULT", c.want_kind,
                status_field(h.get(ADDR_STATUS), STATUS_SYNC_FAULT_LSB, STATUS_SYNC_FAULT_MASK));
    if (c.state == SEQ_FEED) {
      // The feed runs to its end: one pulse of exactly FEED_TIME clocks.
      h.wait_state(SEQ_READY, rig.settings.feed_time + 8);
      h.clock(2);
      if (log.feed.size() != feeds_before + 1 ||
          log.feed.back().off - log.feed.back().on != rig.settings.feed_time)
        h.fail(what + ": the feed did not run FEED_TIME clocks to its end");
    }
    if (c.state == SEQ_ARMED) {
      // Line B stays armed and prints whole from the reset pulse after the one that
      // resynchronizes.
      const uint64_t done = h.counts().line_done;
      wait_lines(h, done + 1, 5 * REV_CLOCKS);
      h.clock(2);
      if (!starts.empty()) check_strikes(h, line_b, starts.back(), true, what + ": line B");
    } else {
      // The block goes on: line A ends, then a new line prints whole.
      const std::vector<uint32_t> line = spread_line(columns, 16, 3, 2);
      h.wait_until([](Harness& hh) { return hh.model().bank_role(0) == BANK_FREE; },
                   4 * REV_CLOCKS + rig.settings.spinup_time);
      h.load_line(1, line, false);
      h.queue(1);
      const uint64_t done = h.counts().line_done;
      wait_lines(h, done + 1, 8 * REV_CLOCKS + rig.settings.spinup_time);
      h.clock(2);
      if (!starts.empty()) check_strikes(h, line, starts.back(), true, what + ": next line");
    }
    ++done_cases;
  }
  h.note("cases=" + std::to_string(done_cases));
  h.report(failures, notes);
}

// The interval limits at their boundaries on an exactly periodic drum (64 clocks a mark):
// MIN_INTERVAL 64 and MAX_INTERVAL 64 pass, 65 and 63 fault at the first checked interval;
// LONG in the first checking clock; two kinds in one clock; EXTRA while not synchronized.
PDRUM_TEST(sync_intervals) {
  Harness h(columns, SEED_FLYWHEEL ^ SEED_INKWELL, "sync_intervals");
  SyncWatch watch;
  watch.attach(h);
  uint64_t at_min = 0, at_max = 0, two_kinds = 0, checked = 0;
  h.add_cycle_hook([&](Harness& hh) {
    const EdgeEvents& ev = hh.model().last_events();
    two_kinds += ev.kinds_matched >= 2;
    checked += ev.checking && ev.tp_rise;
    if (ev.checking && ev.interval != 0 && ev.interval == hh.model().min_interval()) ++at_min;
    if (ev.checking && ev.interval != 0 && ev.interval == hh.model().max_interval()) ++at_max;
  });
  const std::vector<uint32_t> line = spread_line(columns, 16, 3, 1);
  auto run_line = [&](uint32_t min_interval, uint32_t max_interval, Rig rig) {
    rig.settings.min_interval = min_interval;
    rig.settings.max_interval = max_interval;
    h.reset();
    h.plant().clear_faults();
    h.plant().reconfigure(rig.plant);
    h.configure(rig.settings);
    h.load_line(0, line, false);
    h.set(ADDR_COMMAND, cmd_queue(0) | CMD_START);
    checked = 0;
  };
  Rig exact = standard_rig(PERIOD, 8, 23, 20);
  exact.settings.max_simul = 31;
  // Both limits equal to the interval: no fault, the line prints.
  {
    const size_t before = watch.faults.size();
    const uint64_t min_hits = at_min, max_hits = at_max;
    run_line(64, 64, exact);
    wait_lines(h, h.counts().line_done + 1, 4 * REV_CLOCKS);
    h.clock(2);
    check_strikes(h, line, 0, true, "MIN_INTERVAL = MAX_INTERVAL = interval");
    if (watch.faults.size() != before) h.fail("limits at the interval: a SYNC fault");
    if (at_min == min_hits || at_max == max_hits) h.fail("no interval checked at the limits");
  }
  // One clock inside: SHORT at a timing edge, LONG MAX_INTERVAL after one (the other limit at
  // the worked value, so that START takes the pair).
  for (int variant = 0; variant < 2; ++variant) {
    const size_t before = watch.faults.size();
    run_line(variant == 0 ? 65 : MIN_AT_SPEED, variant == 0 ? MAX_AT_SPEED : 63, exact);
    const std::string what = variant == 0 ? "MIN_INTERVAL 65" : "MAX_INTERVAL 63";
    if (!h.wait_until([&](Harness&) { return watch.faults.size() > before; }, 4 * REV_CLOCKS)) {
      h.fail(what + ": no fault");
      continue;
    }
    const unsigned want = variant == 0 ? SYNC_SHORT : SYNC_LONG;
    h.expect_eq(what + ": kind", want, watch.faults.back().kind);
    if (checked > 1)
      h.fail(what + ": not at the first checked interval (" + std::to_string(checked) +
             " checked)");
    h.stop();
  }
  // LONG in the first checking clock: the drum jams 300 clocks before READY, longer than
  // MAX_INTERVAL 75 and shorter than STALL_TIME 2000; READY's first clock finds LONG.
  {
    Rig rig = exact;
    rig.settings.spinup_time = 3000;
    rig.settings.stall_time = 2000;
    const size_t before = watch.faults.size();
    run_line(MIN_AT_SPEED, MAX_AT_SPEED, rig);
    h.wait_state(SEQ_SPINUP, 8);
    const uint64_t ready = h.cycles() + rig.settings.spinup_time;
    h.run_to(ready - 300);
    h.plant().jam(true);
    h.run_to(ready + 4);
    h.plant().jam(false);
    if (watch.faults.size() != before + 1) {
      h.fail("first checking clock: " + std::to_string(watch.faults.size() - before) + " faults");
    } else {
      h.expect_eq("first checking clock: kind", SYNC_LONG, watch.faults.back().kind);
      h.expect_eq("first checking clock: F", ready, watch.faults.back().fault);
    }
    wait_lines(h, h.counts().line_done + 1, 4 * REV_CLOCKS);
    h.stop();
  }
  // Two kinds in one clock: an extra pulse after the last mark, before the reset pulse, is
  // numbered past POSITIONS - 1 (EXTRA) and comes too soon (SHORT): EXTRA is reported.
  {
    Rig rig = sync_rig(20);
    const size_t before = watch.faults.size();
    two_kinds = 0;
    run_line(MIN_AT_SPEED, MAX_AT_SPEED, rig);
    h.wait_state(SEQ_PRINT, 4 * REV_CLOCKS);
    h.plant().extra_mark(16.0 * static_cast<double>(current_rev(h)) + 15.35);
    h.wait_until([&](Harness&) { return watch.faults.size() > before; }, 2 * REV_CLOCKS);
    if (watch.faults.size() <= before || watch.faults.back().kind != SYNC_EXTRA || two_kinds == 0)
      h.fail("two kinds in one clock: not reported as EXTRA");
    h.stop();
  }
  // No reset pulse for three revolutions from motor start: EXTRA while not synchronized,
  // once every POSITIONS + 1 pulses.
  {
    Rig rig = exact;
    rig.settings.stall_time = 20000;
    const size_t before = watch.faults.size();
    run_line(MIN_AT_SPEED, MAX_AT_SPEED, rig);
    const int64_t rev = static_cast<int64_t>(std::floor(h.plant().angle() / 16.0));
    for (int64_t r = rev + 1; r < rev + 6; ++r) h.plant().drop_reset(r);
    h.clock(static_cast<int>(3 * REV_CLOCKS));
    int unsynced = 0;
    for (size_t i = before; i < watch.faults.size(); ++i)
      unsynced += watch.faults[i].kind == SYNC_EXTRA;
    if (unsynced < 2) h.fail("dead reset sensor: " + std::to_string(unsynced) + " EXTRA faults in three revolutions");
    h.plant().clear_faults();
    h.stop();
  }
  h.note("checked_at_min=" + std::to_string(at_min) + " checked_at_max=" + std::to_string(at_max));
  h.report(failures, notes);
}

// The gap check against the stall on a drum that stops after a timing pulse, G being
// MAX_INTERVAL and S STALL_TIME: G < S gives SYNC (LONG, the line cut) then STALL S - G
// clocks later; G = S and G > S give STALL alone. START takes G only below 2 * MIN_INTERVAL
// (106), so those two run at S = 100 (G 100 and 105).
PDRUM_TEST(gap_vs_stall) {
  Harness h(columns, SEED_HOPPER ^ SEED_EMBER, "gap_vs_stall");
  SyncWatch watch;
  watch.attach(h);
  uint64_t stall_clock = 0;
  h.add_cycle_hook([&stall_clock](Harness& hh) {
    if (hh.model().stall_now()) stall_clock = hh.cycles();
  });
  struct GapCase {
    uint32_t gap, stall;
  };
  const GapCase gap_cases[] = {{MAX_AT_SPEED, 600}, {100, 100}, {105, 100}};
  std::string figures;
  for (const GapCase& gap_case : gap_cases) {
    const uint32_t gap = gap_case.gap, stall = gap_case.stall;
    Rig rig = sync_rig(20);
    rig.settings.stall_time = stall;
    rig.settings.max_interval = gap;
    h.reset();
    h.plant().clear_faults();
    h.plant().jam(false);
    h.plant().reconfigure(rig.plant);
    h.configure(rig.settings);
    h.set(ADDR_IRQ_EN, CAUSE_MASK);
    const std::vector<uint32_t> line = spread_line(columns, 16, 3, 0);
    h.load_line(0, line, false);
    h.set(ADDR_COMMAND, cmd_queue(0) | CMD_START);
    const std::string what = "G " + std::to_string(gap) + " S " + std::to_string(stall);
    if (!h.wait_state(SEQ_PRINT, 4 * REV_CLOCKS)) continue;
    h.wait_until([](Harness& hh) { return hh.model().tp_count() == 6; }, REV_CLOCKS);
    const size_t before = watch.faults.size();
    stall_clock = 0;
    h.plant().jam(true);
    h.wait_until([](Harness& hh) { return hh.model().state() == SEQ_STOPPED; }, 2 * stall);
    h.clock(3);
    const uint32_t causes = h.get(ADDR_IRQ_CAUSE);
    const size_t faults = watch.faults.size() - before;
    if (gap < stall) {
      if (faults != 1 || watch.faults.back().kind != SYNC_LONG) {
        h.fail(what + ": no single LONG fault before the stall");
      } else {
        const uint64_t apart = stall_clock - watch.faults.back().fault;
        h.expect_eq(what + ": clocks from LONG to the stall", stall - gap, apart);
        figures += "sync_to_stall=" + std::to_string(apart) + " ";
      }
      h.expect_eq(what + ": causes", CAUSE_SYNC | CAUSE_STALL, causes & (CAUSE_SYNC | CAUSE_STALL));
    } else {
      if (faults != 0) h.fail(what + ": a SYNC fault with the stall first or together");
      h.expect_eq(what + ": causes", CAUSE_STALL, causes & (CAUSE_SYNC | CAUSE_STALL));
    }
    const uint32_t status = h.get(ADDR_STATUS);
    if (status_field(status, STATUS_STATE_LSB, STATUS_STATE_MASK) != SEQ_STOPPED ||
        status_field(status, STATUS_BANK0_LSB, STATUS_BANK_MASK) != BANK_FREE)
      h.fail(what + ": not STOPPED with the bank FREE");
    h.plant().jam(false);
  }
  h.note(figures + "cases=3");
  h.report(failures, notes);
}

// A line cut off twice running, then struck whole; a fault in the clock the scheduler is idle
// (no LINE_DONE); a QUEUE accepted at the cut's F+2 edge keeps its order.
PDRUM_TEST(restrike) {
  Harness h(columns, SEED_CARBON ^ SEED_DYNAMO, "restrike");
  SyncWatch watch;
  watch.attach(h);
  std::vector<size_t> starts;
  h.add_cycle_hook([&starts](Harness& hh) {
    if (hh.model().last_events().line_start) starts.push_back(hh.plant().strikes().size());
  });
  // X = max(E + D + T, E + MIN_INTERVAL) = E + 53: a forced pulse at X - 1 fits before the next
  // mark.
  Rig rig = sync_rig(20, 23);
  h.plant().reconfigure(rig.plant);
  h.configure(rig.settings);
  h.set(ADDR_IRQ_EN, CAUSE_MASK);
  // Twice: missing mark 5 in the line's revolution and in the re-strike's; column 0 at
  // position 15 keeps the line printing past it.
  std::vector<uint32_t> line = spread_line(columns, 16, 3, 0);
  line[0] = entry_print(15);
  h.load_line(0, line, true);
  h.set(ADDR_COMMAND, cmd_queue(0) | CMD_START);
  for (int attempt = 0; attempt < 2; ++attempt) {
    if (!h.wait_state(SEQ_PRINT, 4 * REV_CLOCKS)) break;
    const size_t before = watch.faults.size();
    h.plant().drop_mark(16 * current_rev(h) + 5);
    if (!h.wait_until([&](Harness&) { return watch.faults.size() > before; }, 2 * REV_CLOCKS))
      h.fail("cut " + std::to_string(attempt) + ": no fault");
    else if (!watch.faults.back().cut)
      h.fail("cut " + std::to_string(attempt) + ": not a cut");
    h.wait_state(SEQ_ARMED, 8);
  }
  check_restrike(h, watch, line, 5 * REV_CLOCKS, "cut twice");
  // LINE_REVS counts the re-strike alone: 1 at its start, plus 1 for the next reset pulse if
  // it comes while the line still prints. Its last strike is at position 15 (E); the line ends
  // at X = E + max(D + T, MIN_INTERVAL), which the reset pulse 0.7 marks later precedes.
  uint32_t want_revs = 1;
  const SyncFault* last_cut = nullptr;
  for (const SyncFault& fault : watch.faults)
    if (fault.cut) last_cut = &fault;
  if (last_cut != nullptr) {
    const auto& strikes = h.plant().strikes();
    uint64_t last_edge = 0;
    for (size_t i = last_cut->strike_first; i < strikes.size(); ++i)
      last_edge = std::max<uint64_t>(last_edge, strikes[i].on_clock - rig.settings.delay);
    const uint64_t x_clock =
        last_edge + std::max(rig.settings.delay + rig.settings.on_time, rig.settings.min_interval);
    for (uint64_t rise : h.plant().rp_rises()) {
      const uint64_t rp_edge = rise + rig.settings.rp_width + 1;
      if (rp_edge > last_edge && rp_edge + 1 <= x_clock) want_revs = 2;
    }
  }
  const uint32_t revs = status_field(h.get(ADDR_STATUS), STATUS_LINE_REVS_LSB, STATUS_LINE_REVS_MASK);
  h.expect_eq("LINE_REVS of the re-strike", want_revs, revs);
  h.note("restrike_line_revs=" + std::to_string(revs));
  // At idle: an early pulse forced so that sync_err is high in clock X, the first clock with the
  // last hammer 0 again and short_window low; a QUEUE of bank 1 accepted at F+2.
  const std::vector<uint32_t> line_end = shape_line(columns, Shape::END);
  const std::vector<uint32_t> line_next = spread_line(columns, 16, 7, 4);
  h.load_line(0, line_end, false);
  h.load_line(1, line_next, true);
  h.queue(0);
  const int last = last_position(columns, Shape::END);
  if (h.wait_state(SEQ_PRINT, 4 * REV_CLOCKS) &&
      h.wait_until([last](Harness& hh) {
        return hh.model().tp_event() && hh.model().tp_count() == static_cast<uint32_t>(last + 1);
      }, REV_CLOCKS)) {
    // This clock is E+1 of the last position's pulse: X = max(E + D + T, E + MIN_INTERVAL).
    const uint64_t edge = h.cycles() - 1;
    const uint64_t x_clock =
        edge + std::max(rig.settings.delay + rig.settings.on_time, rig.settings.min_interval);
    const uint64_t fault = x_clock - 1;
    h.plant().force_tp(fault - rig.settings.tp_width - 1, rig.settings.tp_width + 4, true);
    const size_t before = watch.faults.size();
    h.set_max_gap(0);
    h.run_to(fault + 1);
    h.queue(1);
    h.set_max_gap(2);
    if (h.last_accept_edge() != fault + 2) h.fail("QUEUE not accepted at the F+2 edge");
    if (watch.faults.size() != before + 1) {
      h.fail("fault at idle: no fault");
    } else {
      const SyncFault& cut = watch.faults.back();
      h.expect_eq("fault at idle: F", fault, cut.fault);
      if (cut.phase != SyncFault::AT_IDLE || !cut.cut) h.fail("fault at idle: not a cut at idle");
    }
    check_restrike(h, watch, line_end, 5 * REV_CLOCKS, "cut at idle");
    // Then bank 1, in the order queued.
    const uint64_t done = h.counts().line_done;
    wait_lines(h, done + 1, 4 * REV_CLOCKS);
    h.clock(2);
    check_strikes(h, line_next, starts.back(), true, "line queued at the cut edge");
  } else {
    h.fail("fault at idle: the last pick not seen");
  }
  h.report(failures, notes);
}

}  // namespace pdrum_tb
