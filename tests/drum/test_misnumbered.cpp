// Lines that a wrongly numbered or extra timing pulse could misprint: a missing mark with the
// interval checks off (START refused), an extra pulse that passes its own interval check, a
// spurious reset pulse that synchronizes, and a motor start just before a reset pulse with mark
// 0 missing. No such line reports LINE_DONE; each prints on its character from a reset pulse
// that closes a counted revolution, at the clocks the chapter gives.
#include <algorithm>
#include <cmath>

#include "drum_support.h"

namespace pdrum_tb {

namespace {

constexpr uint64_t SEED_PLATEN = 0x91A7E11;
constexpr uint64_t SEED_RIBBON = 0x21BB012;
constexpr uint64_t SEED_SPROCKET = 0x5B40C13;
constexpr uint64_t SEED_TYPEBAR = 0x7EBA514;

constexpr double PERIOD = 400.0;  // clocks per mark
constexpr uint32_t POSITIONS = 8;
constexpr uint32_t FILTER = 4;
constexpr uint64_t REV_CLOCKS = POSITIONS * 400;
// A drum angle off the clock grid (0.2 of a clock), so no mark edge falls on a rounding tie.
constexpr double OFF_GRID = 1.0 / 2048.0;

// The common settings: POSITIONS 8, MAX_SIMUL 4, filters 4, DELAY 10, ON_TIME 20, FEED_TIME 300,
// SPINUP_TIME 400, STALL_TIME 20,000, IDLE_TIME 30,000; a timing pulse every 400 clocks, 20
// clocks high, and a reset pulse of 20 clocks 100 clocks before position 0's.
Rig case_rig(uint32_t min_interval, uint32_t max_interval, uint32_t delay = 10,
             uint32_t on_time = 20, uint32_t spinup_time = 400) {
  Rig rig = standard_rig(PERIOD, FILTER, delay, on_time, POSITIONS);
  Settings& s = rig.settings;
  s.max_simul = 4;
  s.feed_time = 300;
  s.spinup_time = spinup_time;
  s.stall_time = 20000;
  s.idle_time = 30000;
  s.min_interval = min_interval;
  s.max_interval = max_interval;
  PlantConfig& p = rig.plant;
  p.tp_high = 20.0 / PERIOD;
  p.extra_high = 20.0 / PERIOD;
  p.rp_high = 20.0 / PERIOD;
  p.rp_lead = 100.0 / PERIOD;
  // At rest 1.5 marks before a reset mark: mark 7 is seen in SPINUP and the first reset pulse
  // after motor start comes in ARMED, so it synchronizes and begins a checked revolution (marks
  // 8 .. 15); the line starts at the next reset pulse, in revolution 2 (marks 16 .. 23).
  p.start_angle = 6.25 + OFF_GRID;
  return rig;
}

std::vector<uint32_t> one_column_line(int columns, unsigned position) {
  std::vector<uint32_t> line = blank_line(columns);
  line[0] = entry_print(position);
  return line;
}

// The filtered edge of a sensor pulse first seen at edge c: c + N + 1 (Sensor front end).
uint64_t filtered(uint64_t sensor_edge) { return sensor_edge + FILTER + 1; }

// Filtered edge of the plant's absolute mark `mark` (the last recorded with that number, as an
// extra pulse late in the interval before takes it too); 0 if it never came.
uint64_t mark_edge(Harness& h, int64_t mark) {
  uint64_t edge = 0;
  for (const auto& rise : h.plant().mark_rises())
    if (rise.first == mark) edge = filtered(rise.second);
  return edge;
}

// Filtered edges of every reset pulse the tracker sees from clock `from` on.
std::vector<uint64_t> reset_edges(Harness& h, uint64_t from) {
  std::vector<uint64_t> edges;
  for (uint64_t rise : h.plant().rp_rises())
    if (filtered(rise) >= from) edges.push_back(filtered(rise));
  return edges;
}

std::string clocks_text(const std::vector<uint64_t>& clocks) {
  std::string text;
  for (uint64_t clock : clocks) text += (text.empty() ? "" : ",") + std::to_string(clock);
  return text.empty() ? "none" : text;
}

// What the model and the ports showed: the model's strobes in the clock they were high in, the
// DUT's irq_o rising edges and every drum output pulse at the ports.
struct CaseLog {
  PortLog ports;
  std::vector<uint64_t> line_start, line_done, fault, irq_rise;
  std::vector<unsigned> fault_kind;
  bool irq_before = false;
  void attach(Harness& h) {
    ports.attach(h);
    h.add_cycle_hook([this](Harness& hh) {
      const EdgeEvents& ev = hh.model().last_events();
      const uint64_t clock = hh.cycles() - 1;
      if (ev.line_start) line_start.push_back(clock);
      if (ev.line_done) line_done.push_back(clock);
      if (ev.found != SYNC_NONE) {
        fault.push_back(clock);
        fault_kind.push_back(ev.found);
      }
      const bool irq = hh.rtl_outputs().irq;
      if (irq && !irq_before) irq_rise.push_back(hh.cycles());
      irq_before = irq;
    });
  }
};

void expect_clocks(Harness& h, const std::string& what, const std::vector<uint64_t>& want,
                   const std::vector<uint64_t>& got) {
  if (want != got)
    h.fail(what + ": clocks " + clocks_text(got) + ", chapter " + clocks_text(want));
}

// Column 0's hammer at the ports: one pulse per filtered edge in `edges`, on from E + DELAY for
// ON_TIME clocks; no other column struck; every strike over character `position`.
void expect_strikes(Harness& h, const CaseLog& log, const std::vector<uint64_t>& edges,
                    unsigned position, const std::string& what) {
  std::vector<uint64_t> want_on, want_off, got_on, got_off;
  for (uint64_t edge : edges) {
    want_on.push_back(edge + h.model().delay());
    want_off.push_back(edge + h.model().delay() + h.model().on_time());
  }
  for (const Pulse& pulse : log.ports.hammer[0]) {
    got_on.push_back(pulse.on);
    got_off.push_back(pulse.off);
  }
  expect_clocks(h, what + ": hammer_o[0] on", want_on, got_on);
  expect_clocks(h, what + ": hammer_o[0] off", want_off, got_off);
  for (int k = 1; k < h.columns(); ++k)
    if (!log.ports.hammer[k].empty()) h.fail(what + ": column " + std::to_string(k) + " struck");
  for (const Strike& strike : h.plant().strikes())
    if (strike.column == 0 && (static_cast<unsigned>(strike.character) != position ||
                               std::abs(strike.misalign) > 0.3))
      h.fail(what + ": hammer_o[0] from clock " + std::to_string(strike.on_clock) +
             " over character " + std::to_string(strike.character) + ", the line's is " +
             std::to_string(position));
}

// The line's end in clock X: line_done in X (model), feed_o in X+1 .. X+FEED_TIME and irq_o
// (LINE_DONE enabled alone) from X+2 at the ports, and none of them at any other clock.
void expect_line_end(Harness& h, const CaseLog& log, uint64_t x_clock, const std::string& what) {
  expect_clocks(h, what + ": line_done (model)", {x_clock}, log.line_done);
  std::vector<uint64_t> feed_on, feed_off;
  for (const Pulse& pulse : log.ports.feed) {
    feed_on.push_back(pulse.on);
    feed_off.push_back(pulse.off);
  }
  expect_clocks(h, what + ": feed_o on", {x_clock + 1}, feed_on);
  expect_clocks(h, what + ": feed_o off", {x_clock + 1 + h.model().feed_time()}, feed_off);
  expect_clocks(h, what + ": irq_o (LINE_DONE) rise", {x_clock + 2}, log.irq_rise);
}

void expect_faults(Harness& h, const CaseLog& log, const std::vector<uint64_t>& clocks,
                   const std::vector<unsigned>& kinds, const std::string& what) {
  expect_clocks(h, what + ": SYNC faults found (model)", clocks, log.fault);
  if (log.fault_kind != kinds) {
    std::string text;
    for (unsigned kind : log.fault_kind)
      text += std::string(text.empty() ? "" : ",") + sync_kind_name(kind);
    h.fail(what + ": SYNC fault kinds " + (text.empty() ? "none" : text));
  }
  const uint32_t status = h.get(ADDR_STATUS);
  const unsigned last = kinds.empty() ? SYNC_NONE : kinds.back();
  h.expect_eq(what + ": STATUS.SYNC_FAULT", last,
              status_field(status, STATUS_SYNC_FAULT_LSB, STATUS_SYNC_FAULT_MASK));
}

// Starts the drum run: START (must be accepted), QUEUE of bank 0; returns the first motor clock,
// the QUEUE's accepting edge + 1.
uint64_t start_and_queue(Harness& h) {
  h.start();
  h.queue(0);
  return h.last_accept_edge() + 1;
}

// Runs until the reference model's line has ended and its feed is over (so that a design that
// ends a line elsewhere is still watched to the clocks the chapter gives).
bool wait_line_end(Harness& h, const CaseLog& log, uint64_t max_cycles) {
  return h.wait_until(
      [&log](Harness& hh) {
        return !log.line_done.empty() &&
               hh.cycles() > log.line_done.front() + hh.model().feed_time() + 4;
      },
      max_cycles);
}

}  // namespace

// Case A: MIN_INTERVAL 1 / MAX_INTERVAL 268,435,455 and 360/720 leave a missing mark unseen
// until the count at the next reset pulse; START is refused with them, so the queued line with
// mark 3 of its revolution missing never prints. At 360/719 START is accepted and the missing
// mark is LONG where it happens: the line is cut before its strike and printed whole from the
// reset pulse after the one that resynchronizes.
PDRUM_TEST(start_refused_missing_mark) {
  struct Pair {
    uint32_t min, max;
  };
  const Pair refused_pairs[] = {{MIN_INTERVAL_RESET, MAX_INTERVAL_RESET}, {360, 720}};
  int index = 0;
  for (const Pair& pair : refused_pairs) {
    const Rig rig = case_rig(pair.min, pair.max);
    Harness h(columns, SEED_PLATEN + static_cast<uint64_t>(index++), "start_refused_missing_mark",
              rig.plant);
    CaseLog log;
    log.attach(h);
    const std::string what = "MIN_INTERVAL " + std::to_string(pair.min) + " MAX_INTERVAL " +
                             std::to_string(pair.max);
    h.configure(rig.settings);
    h.set(ADDR_IRQ_EN, CAUSE_LINE_DONE);
    h.load_line(0, one_column_line(columns, 5), false);
    // Mark 3 of the revolution after the first reset pulse (mark 11), the one that pulse would
    // start a line in if a synchronizing reset pulse started lines; START refused, the drum
    // never turns.
    h.plant().drop_mark(POSITIONS + 3);
    if (h.write(ADDR_COMMAND, CMD_START)) h.fail(what + ": START accepted");
    h.queue(0);
    h.clock(static_cast<int>(5 * REV_CLOCKS));
    if (!log.ports.motor.empty())
      h.fail(what + ": motor_o on from clock " + std::to_string(log.ports.motor[0].on));
    expect_strikes(h, log, {}, 5, what);
    if (!log.line_done.empty() || !log.ports.feed.empty() || !log.irq_rise.empty())
      h.fail(what + ": LINE_DONE or feed (model line_done " + clocks_text(log.line_done) +
             ", feed_o " + std::to_string(log.ports.feed.size()) + " pulses, irq_o " +
             clocks_text(log.irq_rise) + ")");
    const uint32_t status = h.get(ADDR_STATUS);
    if ((status & STATUS_RUNNING) ||
        status_field(status, STATUS_STATE_LSB, STATUS_STATE_MASK) != SEQ_STOPPED ||
        status_field(status, STATUS_BANK0_LSB, STATUS_BANK_MASK) != BANK_QUEUED)
      h.fail(what + ": STATUS " + hex(status) + ", wanted STOPPED, RUNNING 0, bank 0 QUEUED");
    h.expect_eq(what + ": IRQ_CAUSE", 0, h.get(ADDR_IRQ_CAUSE));
    h.clear_cycle_hooks();
    h.report(failures, notes);
  }
  {
    const Rig rig = case_rig(360, 719);
    Harness h(columns, SEED_PLATEN + 7, "start_refused_missing_mark", rig.plant);
    CaseLog log;
    log.attach(h);
    SyncWatch watch;
    watch.attach(h);
    const std::string what = "MIN_INTERVAL 360 MAX_INTERVAL 719";
    h.configure(rig.settings);
    h.set(ADDR_IRQ_EN, CAUSE_LINE_DONE);
    h.load_line(0, one_column_line(columns, 5), false);
    h.plant().drop_mark(2 * POSITIONS + 3);
    const uint64_t motor = start_and_queue(h);
    wait_line_end(h, log, 8 * REV_CLOCKS);
    const std::vector<uint64_t> rp = reset_edges(h, motor);
    const uint64_t e18 = mark_edge(h, 18), e37 = mark_edge(h, 37);
    if (rp.size() < 4 || e18 == 0 || e37 == 0 || rp[0] <= motor + rig.settings.spinup_time + 1) {
      h.fail(what + ": the drum did not run as planned (reset pulses " + clocks_text(rp) + ")");
    } else {
      // rp[0] synchronizes in ARMED, rp[1] starts the line; mark 19 missing: LONG in clock
      // E18 + MAX_INTERVAL, the line cut before its strike; rp[2] resynchronizes (no
      // rev_start), rp[3] starts it again; position 5 of that revolution is mark 37.
      const uint64_t fault = e18 + 719;
      expect_faults(h, log, {fault}, {SYNC_LONG}, what);
      expect_clocks(h, what + ": line_start (model)", {rp[1] + 1, rp[3] + 1}, log.line_start);
      expect_strikes(h, log, {e37}, 5, what);
      expect_line_end(h, log, e37 + 360, what);
      if (watch.cuts() != 1) h.fail(what + ": " + std::to_string(watch.cuts()) + " cuts, wanted 1");
      h.note("pair_719:long=" + std::to_string(fault) + ",restart=" + std::to_string(rp[3] + 1) +
             ",strike=" + std::to_string(e37 + 10) + ",line_done=" + std::to_string(e37 + 360));
    }
    h.clear_cycle_hooks();
    h.report(failures, notes);
  }
}

// Case B: DELAY 3, ON_TIME 5, MIN_INTERVAL 360, MAX_INTERVAL 440, column 0 at position 4; an
// extra pulse 365 clocks after mark 3 passes its own check and is numbered 4. In the line's
// revolution its hammer is over before the real mark 4 shows it extra (SHORT); the line must
// not end before then (short_window), so it is cut off and struck again whole from the reset
// pulse after the one that resynchronizes, with LINE_DONE on position 4's real mark. Placed
// instead in the revolution after the synchronizing reset pulse, the line still waits (ARMED):
// SHORT there, and the line prints at the second reset pulse after it.
PDRUM_TEST(extra_pulse_before_line_end) {
  for (int variant = 0; variant < 2; ++variant) {
    const bool in_line = variant == 0;
    const Rig rig = case_rig(360, 440, 3, 5);
    Harness h(columns, SEED_RIBBON + static_cast<uint64_t>(variant), "extra_pulse_before_line_end",
              rig.plant);
    CaseLog log;
    log.attach(h);
    SyncWatch watch;
    watch.attach(h);
    const std::string what = in_line ? "extra pulse in the line's revolution"
                                     : "extra pulse before the line's revolution";
    h.configure(rig.settings);
    h.set(ADDR_IRQ_EN, CAUSE_LINE_DONE);
    h.load_line(0, one_column_line(columns, 4), false);
    // After mark 3 of revolution 2 (mark 19, the line's) or of revolution 1 (mark 11).
    const int64_t rev = in_line ? 2 : 1;
    h.plant().extra_mark(static_cast<double>(rev * POSITIONS + 3) + 365.0 / PERIOD);
    const uint64_t motor = start_and_queue(h);
    wait_line_end(h, log, 8 * REV_CLOCKS);
    h.clock(2);
    const std::vector<uint64_t> rp = reset_edges(h, motor);
    const int64_t mark3 = rev * POSITIONS + 3;
    const uint64_t e3 = mark_edge(h, mark3), e4 = mark_edge(h, mark3 + 1);
    // The line prints at the second reset pulse after the SHORT: rp[3] (marks 32 .. 39) in the
    // line's revolution, rp[2] (marks 24 .. 31) before it.
    const size_t start_index = in_line ? 3 : 2;
    const uint64_t e_strike = mark_edge(h, static_cast<int64_t>(start_index + 1) * POSITIONS + 4);
    uint64_t extra = 0;
    for (uint64_t rise : h.plant().tp_rises())
      if (filtered(rise) > e3 && filtered(rise) < e4) extra = filtered(rise);
    if (rp.size() <= start_index || e3 == 0 || e_strike == 0 || extra == 0 ||
        rp[0] <= motor + rig.settings.spinup_time + 1) {
      h.fail(what + ": the drum did not run as planned (reset pulses " + clocks_text(rp) + ")");
    } else {
      if (extra != e3 + 365)
        h.fail(what + ": extra pulse at " + std::to_string(extra) + ", not E3 + 365");
      // In the line: the extra pulse's strike at E + DELAY for ON_TIME clocks is over by
      // X0 = E + 8, but X would be E + MIN_INTERVAL, after the real mark 4 (E + 35): SHORT
      // there, F = E4, the line cut.
      const uint64_t x_clock =
          e_strike + std::max(rig.settings.delay + rig.settings.on_time, rig.settings.min_interval);
      expect_faults(h, log, {e4}, {SYNC_SHORT}, what);
      if (in_line) {
        expect_clocks(h, what + ": line_start (model)", {rp[1] + 1, rp[3] + 1}, log.line_start);
        expect_strikes(h, log, {extra, e_strike}, 4, what);
      } else {
        expect_clocks(h, what + ": line_start (model)", {rp[2] + 1}, log.line_start);
        expect_strikes(h, log, {e_strike}, 4, what);
      }
      expect_line_end(h, log, x_clock, what);
      if (watch.faults.empty() || watch.faults.front().cut != in_line)
        h.fail(what + (in_line ? ": the SHORT fault did not cut the line off"
                               : ": the SHORT fault found the line printing"));
      h.note(std::string(in_line ? "in_line" : "before_line") + ":extra=" + std::to_string(extra) +
             ",short=" + std::to_string(e4) + ",line_start=" +
             std::to_string(rp[start_index] + 1) + ",strike=" + std::to_string(e_strike + 3) +
             ",line_done=" + std::to_string(x_clock));
    }
    h.clear_cycle_hooks();
    h.report(failures, notes);
  }
}

// Case C: MIN_INTERVAL 360, MAX_INTERVAL 440, SPINUP_TIME 20, column 0 at position 1; the drum
// starts with the motor, its first reset pulse is a spurious one half an interval after mark 2
// (the revolution's real one absent). It synchronizes, with every later interval legal, but
// gives no rev_start: no strike until a reset pulse closes a counted revolution. Then the
// real reset pulses: absent once more, so EXTRA at the ninth pulse counted; or present at the
// end of the first revolution, where the count is 5 (COUNT). Each then prints at position 1.
PDRUM_TEST(spurious_reset_pulse) {
  for (int variant = 0; variant < 2; ++variant) {
    const bool count_variant = variant == 1;
    Rig rig = case_rig(360, 440, 10, 20, 20);
    // At rest 0.4 marks before mark 0 of revolution 0, before its reset mark, which is absent.
    rig.plant.start_angle = -0.4 + OFF_GRID;
    const std::string what = count_variant ? "spurious reset, real one next (COUNT)"
                                           : "spurious reset, none next (EXTRA)";
    Harness h(columns, SEED_SPROCKET + static_cast<uint64_t>(variant), "spurious_reset_pulse",
              rig.plant);
    CaseLog log;
    log.attach(h);
    h.configure(rig.settings);
    h.set(ADDR_IRQ_EN, CAUSE_LINE_DONE);
    h.load_line(0, one_column_line(columns, 1), false);
    h.plant().drop_reset(0);
    if (!count_variant) h.plant().drop_reset(1);
    h.plant().extra_reset(2.5);
    const uint64_t motor = start_and_queue(h);
    wait_line_end(h, log, 8 * REV_CLOCKS);
    h.clock(2);
    const std::vector<uint64_t> rp = reset_edges(h, motor);
    const uint64_t e2 = mark_edge(h, 2), e3 = mark_edge(h, 3), e11 = mark_edge(h, 11),
                   e25 = mark_edge(h, 25);
    const size_t wanted_rp = count_variant ? 4 : 3;
    if (rp.size() < wanted_rp || e2 == 0 || e25 == 0 || rp[0] <= e2 || rp[0] >= e3) {
      h.fail(what + ": the drum did not run as planned (reset pulses " + clocks_text(rp) + ")");
    } else {
      // rp[0] is the spurious one (synchronizes, no rev_start). EXTRA at mark 11 or COUNT at
      // the real reset pulse of revolution 1; the next real one resynchronizes, the one after
      // (revolution 3) starts the line; position 1 of it is mark 25.
      const uint64_t start_rp = rp[wanted_rp - 1];
      if (count_variant)
        expect_faults(h, log, {rp[1]}, {SYNC_COUNT}, what);
      else
        expect_faults(h, log, {e11}, {SYNC_EXTRA}, what);
      expect_clocks(h, what + ": line_start (model)", {start_rp + 1}, log.line_start);
      expect_strikes(h, log, {e25}, 1, what);
      expect_line_end(h, log, e25 + 360, what);
      h.note(std::string(count_variant ? "count" : "extra") + ":spurious_rp=" +
             std::to_string(rp[0]) + ",fault=" + std::to_string(count_variant ? rp[1] : e11) +
             ",line_start=" + std::to_string(start_rp + 1) + ",strike=" +
             std::to_string(e25 + 10) + ",line_done=" + std::to_string(e25 + 360));
    }
    h.clear_cycle_hooks();
    h.report(failures, notes);
  }
}

// Case D: MIN_INTERVAL 360, MAX_INTERVAL 440, SPINUP_TIME 20, column 0 at position 0; the drum
// already turns, its reset pulse 300 clocks before position 0. The QUEUE comes just after a
// mark 7, so the motor starts about 90 clocks before a reset pulse, which synchronizes; mark 0
// of its revolution is missing and mark 1 is the first pulse seen, unchecked. Only the count
// at the next reset pulse (7: COUNT) shows it, so the line waits for a counted revolution and
// prints position 0's character.
PDRUM_TEST(motor_start_before_reset) {
  Rig rig = case_rig(360, 440, 10, 20, 20);
  rig.plant.rp_lead = 300.0 / PERIOD;
  rig.plant.free_running = true;
  rig.plant.start_angle = 0.5 + OFF_GRID;
  Harness h(columns, SEED_TYPEBAR, "motor_start_before_reset", rig.plant);
  CaseLog log;
  log.attach(h);
  h.configure(rig.settings);
  h.set(ADDR_IRQ_EN, CAUSE_LINE_DONE);
  h.load_line(0, one_column_line(columns, 0), false);
  h.start();  // IDLE with nothing queued: the motor stays off
  // Mark 7 of revolution 2 is mark 23: its reset pulse follows 100 clocks after it and opens
  // marks 24 .. 31, with mark 24 (position 0) missing.
  h.plant().drop_mark(3 * POSITIONS);
  if (!h.wait_until([](Harness& hh) {
        const uint64_t e23 = mark_edge(hh, 23);
        return e23 != 0 && hh.cycles() >= e23 + 5;
      }, 4 * REV_CLOCKS)) {
    h.fail("mark 23 never came");
    h.report(failures, notes);
    return;
  }
  h.set_max_gap(0);
  h.queue(0);
  h.set_max_gap(2);
  const uint64_t motor = h.last_accept_edge() + 1;
  wait_line_end(h, log, 8 * REV_CLOCKS);
  h.clock(2);
  const std::vector<uint64_t> rp = reset_edges(h, motor);
  const uint64_t e23 = mark_edge(h, 23), e48 = mark_edge(h, 48);
  if (rp.size() < 4 || e48 == 0 || rp[0] <= motor + rig.settings.spinup_time + 1 ||
      rp[0] != e23 + 100) {
    h.fail("the drum did not run as planned (motor " + std::to_string(motor) + ", reset pulses " +
           clocks_text(rp) + ")");
  } else {
    // rp[0] synchronizes in ARMED (no rev_start); rp[1] finds 7 pulses (COUNT); rp[2]
    // resynchronizes; rp[3] starts the line; position 0 of that revolution is mark 48.
    expect_faults(h, log, {rp[1]}, {SYNC_COUNT}, "motor start before reset");
    expect_clocks(h, "motor start before reset: line_start (model)", {rp[3] + 1}, log.line_start);
    expect_strikes(h, log, {e48}, 0, "motor start before reset");
    expect_line_end(h, log, e48 + 360, "motor start before reset");
    h.note("motor=" + std::to_string(motor) + ",sync_rp=" + std::to_string(rp[0]) + ",count=" +
           std::to_string(rp[1]) + ",line_start=" + std::to_string(rp[3] + 1) + ",strike=" +
           std::to_string(e48 + 10) + ",line_done=" + std::to_string(e48 + 360));
  }
  h.clear_cycle_hooks();
  h.report(failures, notes);
}

}  // namespace pdrum_tb
