// Error, STOP, interrupt and reset tests of pundit_drum: a stall at every phase of a
// revolution and in every motor state; SYNC faults from a missing or extra timing pulse at
// every position and a missing reset pulse, each cut-off line struck again whole; QUEUE
// refused in the stall clock; STOP in every state; the interrupt rules; reset in a strike, a
// feed and a spin-up; random initial state.
#include <cmath>

#include "drum_support.h"

namespace pdrum_tb {

namespace {

constexpr uint64_t REV_CLOCKS = 16 * 64;

bool drum_outputs_off(const PortsOut& out) {
  return out.hammer == 0 && !out.color && !out.feed && !out.motor;
}

// Starts a line that prints over the whole revolution (column 0 at position 15).
std::vector<uint32_t> start_line(Harness& h, const Rig& rig, unsigned bank) {
  h.reset();
  h.plant().jam(false);
  h.plant().reconfigure(rig.plant);
  h.configure(rig.settings);
  h.set(ADDR_IRQ_EN, CAUSE_MASK);
  std::vector<uint32_t> line = spread_line(h.columns(), 16, 3, 0);
  line[0] = entry_print(15);
  h.load_line(bank, line, true);
  h.set(ADDR_COMMAND, cmd_queue(bank) | CMD_START);
  return line;
}

// Waits for the drum to stand in the gap after mark `position` (absolute revolution `rev`
// of the drum, or the current one when rev < 0).
bool wait_gap_after(Harness& h, int position, uint64_t max_cycles) {
  return h.wait_until(
      [position](Harness& hh) {
        const double angle = hh.plant().angle();
        const int64_t mark = static_cast<int64_t>(std::floor(angle));
        const double into = angle - static_cast<double>(mark);
        return ((mark % 16) + 16) % 16 == position && into > 0.6 && into < 0.8 &&
               hh.plant().speed() > 0.0;
      },
      max_cycles);
}

}  // namespace

PDRUM_TEST(stall) {
  Harness h(columns, SEED_KESTREL, "stall");
  const Rig rig = standard_rig();
  // MAX_INTERVAL at STALL_TIME: the gap check gives way to the stall (the chapter's G = S row),
  // so a jam stops a printing line instead of cutting it off first.
  Rig print_rig = rig;
  print_rig.settings.stall_time = 100;
  print_rig.settings.max_interval = print_rig.settings.stall_time;
  PortLog log;
  log.attach(h);
  int cases = 0;
  // Printing, jammed in the gap after each position of the line's revolution.
  for (int position = 0; position < 16; ++position) {
    const std::vector<uint32_t> line = start_line(h, print_rig, position & 1);
    // The stall's own interrupt, not SYNC's.
    h.set(ADDR_IRQ_EN, CAUSE_STALL);
    const std::string what = "stall after position " + std::to_string(position);
    if (!h.wait_state(SEQ_PRINT, 4 * REV_CLOCKS)) continue;
    if (!wait_gap_after(h, position, 2 * REV_CLOCKS)) {
      h.fail(what + ": drum never there");
      continue;
    }
    h.plant().jam(true);
    const uint64_t last_rise = h.plant().tp_rises().back();
    // stall high in clock T + S (T: the last filtered edge); every output 0 from T + S + 1.
    const uint64_t stall_clock =
        last_rise + print_rig.settings.tp_width + 1 + print_rig.settings.stall_time;
    if (position == 7) {
      // QUEUE in the stall clock is refused; one transfer later it is accepted (stopped).
      h.set_max_gap(0);
      h.run_to(stall_clock);
      if (!h.model().stall_now()) h.fail(what + ": model has no stall in clock " + std::to_string(stall_clock));
      h.expect_refused(ADDR_COMMAND, cmd_queue((position & 1) ^ 1), "QUEUE in the stall clock");
      h.set_max_gap(2);
    } else {
      h.run_to(stall_clock);
    }
    h.run_to(stall_clock + 2);
    if (!h.rtl_at(stall_clock).motor) h.fail(what + ": motor off before the stall clock");
    if (!drum_outputs_off(h.rtl_at(stall_clock + 1)))
      h.fail(what + ": outputs on the clock after the stall");
    if ((!h.rtl_at(stall_clock).irq && h.rtl_at(stall_clock + 1).irq) ||
        !h.rtl_at(stall_clock + 2).irq)
      h.fail(what + ": irq_o not on from two clocks after the stall");
    const uint32_t status = h.get(ADDR_STATUS);
    if ((status & STATUS_RUNNING) ||
        status_field(status, STATUS_BANK0_LSB, STATUS_BANK_MASK) != BANK_FREE ||
        status_field(status, STATUS_BANK1_LSB, STATUS_BANK_MASK) != BANK_FREE ||
        status_field(status, STATUS_STATE_LSB, STATUS_STATE_MASK) != SEQ_STOPPED)
      h.fail(what + ": STATUS " + hex(status));
    if (!(h.get(ADDR_IRQ_CAUSE) & CAUSE_STALL)) h.fail(what + ": no STALL cause");
    // No hammer after the stall until a restart, even with the drum free again.
    const uint64_t pulses = log.hammer_pulses();
    h.plant().jam(false);
    h.clock(static_cast<int>(REV_CLOCKS));
    if (log.hammer_pulses() != pulses) h.fail(what + ": hammer after the stall");
    ++cases;
  }
  // Motor states: SPINUP (no pulse since motor start), READY, ARMED, FEED.
  for (unsigned state : {SEQ_SPINUP, SEQ_READY, SEQ_ARMED, SEQ_FEED}) {
    Rig slow = rig;
    if (state == SEQ_SPINUP) slow.settings.spinup_time = 2000;
    if (state == SEQ_READY) slow.settings.feed_time = 5;
    if (state == SEQ_FEED) slow.settings.feed_time = 2000;
    h.reset();
    h.plant().jam(state == SEQ_SPINUP);
    h.plant().reconfigure(slow.plant);
    h.configure(slow.settings);
    h.set(ADDR_IRQ_EN, CAUSE_STALL);
    h.load_line(0, spread_line(columns, 16, 1, 0), false);
    h.set(ADDR_COMMAND, cmd_queue(0) | CMD_START);
    const uint64_t motor_start = h.last_accept_edge() + 2;
    const std::string what = "stall in state " + std::to_string(state);
    uint64_t expect_off = 0;
    h.wait_until([](Harness& hh) { return hh.rtl_outputs().motor; }, 8);
    if (state == SEQ_SPINUP) {
      // M + S - 1 is the stall clock: off from M + S.
      expect_off = motor_start + slow.settings.stall_time;
    } else {
      if (!h.wait_state(state == SEQ_READY ? SEQ_FEED : state, 4 * REV_CLOCKS)) continue;
      if (state == SEQ_READY) h.wait_state(SEQ_READY, 100);
      h.plant().jam(true);
      expect_off = h.plant().tp_rises().back() + slow.settings.tp_width + 1 +
                   slow.settings.stall_time + 1;
    }
    h.wait_until([](Harness& hh) { return !hh.rtl_outputs().motor; }, 3000);
    if (h.cycles() != expect_off)
      h.fail(what + ": motor off in clock " + std::to_string(h.cycles()) + ", wanted " +
             std::to_string(expect_off));
    if (!drum_outputs_off(h.rtl_outputs())) h.fail(what + ": outputs on after the stall");
    if (!(h.get(ADDR_IRQ_CAUSE) & CAUSE_STALL)) h.fail(what + ": no STALL cause");
    h.plant().jam(false);
    ++cases;
  }
  // Restart after a stall: the next run prints normally.
  h.set(ADDR_IRQ_CAUSE, CAUSE_MASK);
  const std::vector<uint32_t> line = spread_line(columns, 16, 5, 4);
  h.load_line(1, line, false);
  const size_t first = h.plant().strikes().size();
  h.set(ADDR_COMMAND, cmd_queue(1) | CMD_START);
  wait_lines(h, h.counts().line_done + 1, 4 * REV_CLOCKS);
  h.clock(2);
  check_strikes(h, line, first, true, "after restart");
  h.note("cases=" + std::to_string(cases));
  h.report(failures, notes);
}

PDRUM_TEST(sync_errors) {
  Harness h(columns, SEED_LINOTYPE, "sync_errors");
  PortLog log;
  log.attach(h);
  SyncWatch watch;
  watch.attach(h);
  int cases = 0, cut = 0, ended_first = 0;
  enum Kind { MISSING, EXTRA, NO_RESET };
  // START needs a complete interval pair, so the count checks never run alone (the refusal is
  // start_refused's): with the limits of a drum at speed (53 and 75 clocks at 64 a mark) a
  // missing pulse is LONG and an extra one SHORT, found where they happen.
  {
    const Rig rig = standard_rig();
    for (int kind = MISSING; kind <= NO_RESET; ++kind) {
      const int positions = kind == NO_RESET ? 1 : 16;
      for (int position = 0; position < positions; ++position) {
        const unsigned bank = static_cast<unsigned>(position & 1);
        const std::vector<uint32_t> line = start_line(h, rig, bank);
        h.plant().clear_faults();
        const std::string what =
            std::string("at speed, ") +
            (kind == MISSING ? "missing" : kind == EXTRA ? "extra" : "no reset") +
            " pulse at position " + std::to_string(position);
        if (!h.wait_state(SEQ_PRINT, 4 * REV_CLOCKS)) continue;
        // The revolution being printed: marks 16 * rev .. 16 * rev + 15 of the plant.
        const int64_t rev = static_cast<int64_t>(std::floor((h.plant().angle() + 1.0) / 16.0));
        if (kind == MISSING) h.plant().drop_mark(16 * rev + position);
        if (kind == EXTRA) h.plant().extra_mark(16.0 * static_cast<double>(rev) + position + 0.55);
        if (kind == NO_RESET) h.plant().drop_reset(rev + 1);
        const size_t before = watch.faults.size();
        const uint64_t done_before = h.counts().line_done;
        if (!h.wait_until([&](Harness&) { return watch.faults.size() > before; }, 3 * REV_CLOCKS)) {
          h.fail(what + ": the model found no SYNC fault");
          continue;
        }
        const SyncFault fault = watch.faults.back();
        // An extra pulse after the last mark is numbered past POSITIONS - 1 as well as short:
        // EXTRA, the lower kind, is reported.
        const unsigned want = kind == MISSING ? SYNC_LONG
                              : kind == EXTRA ? (position != 15 ? SYNC_SHORT : SYNC_EXTRA)
                                              : SYNC_EXTRA;
        if (fault.kind != want)
          h.fail(what + ": kind " + sync_kind_name(fault.kind) + ", wanted " + sync_kind_name(want));
        h.run_to(fault.fault + 3);
        if (!(h.get(ADDR_IRQ_CAUSE) & CAUSE_SYNC)) h.fail(what + ": no SYNC cause");
        if (fault.cut) {
          // Cut off: hammers 0 from F+2 and no feed or LINE_DONE until the re-strike (the
          // watch checks every clock), then the same line struck whole with no new QUEUE.
          ++cut;
          if (h.counts().line_done != done_before) h.fail(what + ": LINE_DONE for the cut line");
          // The reset pulse after the fault resynchronizes; the one after it restarts the line
          // (a mark missing at position 15 faults again at that first one: a revolution more).
          check_restrike(h, watch, line, 5 * REV_CLOCKS, what);
        } else {
          // The line ended before the fault was found; the fault only sets the cause. Only a
          // missing reset pulse may: it shows at the next revolution's first pulse, and every
          // pulse the line was struck from was numbered right.
          ++ended_first;
          if (kind != NO_RESET)
            h.fail(what + ": the interval checks found the fault after the line");
          if (h.counts().line_done == done_before) h.fail(what + ": neither cut nor ended");
          h.wait_until([bank](Harness& hh) { return hh.model().bank_role(bank) == BANK_FREE; },
                       2 * REV_CLOCKS);
          const size_t first = h.plant().strikes().size();
          h.queue(bank);
          wait_lines(h, h.counts().line_done + 1, 4 * REV_CLOCKS);
          h.clock(2);
          check_strikes(h, line, first, true, what + " queued again");
        }
        ++cases;
      }
    }
  }
  h.note("cut=" + std::to_string(cut) + " line_ended_before_fault=" + std::to_string(ended_first));
  // SYNC in ARMED keeps the armed line: line A ends early, B waits armed; a missing pulse
  // (LONG where it happens) delays B by two revolutions, the resynchronizing one and the one
  // it counts, but B prints whole.
  {
    const Rig rig = standard_rig();
    h.reset();
    h.plant().clear_faults();
    h.plant().reconfigure(rig.plant);
    h.configure(rig.settings);
    std::vector<uint32_t> early(static_cast<size_t>(columns), entry_print(1));
    const std::vector<uint32_t> line_b = spread_line(columns, 16, 3, 5);
    h.load_line(0, early, false);
    h.load_line(1, line_b, true);
    const uint64_t done = h.counts().line_done;
    h.set(ADDR_COMMAND, cmd_queue(0) | CMD_START);
    h.queue(1);
    if (h.wait_state(SEQ_PRINT, 4 * REV_CLOCKS) && h.wait_state(SEQ_ARMED, REV_CLOCKS)) {
      const int64_t rev = static_cast<int64_t>(std::floor(h.plant().angle() / 16.0));
      h.plant().drop_mark(16 * rev + 10);
      const size_t first = h.plant().strikes().size();
      const uint64_t errors = h.counts().sync_err;
      wait_lines(h, done + 2, 5 * REV_CLOCKS);
      h.clock(2);
      if (h.counts().sync_err != errors + 1) h.fail("ARMED: no single SYNC error");
      if (!(h.get(ADDR_IRQ_CAUSE) & CAUSE_SYNC)) h.fail("ARMED: no SYNC cause");
      h.expect_eq("ARMED: STATUS.SYNC_FAULT", SYNC_LONG,
                  status_field(h.get(ADDR_STATUS), STATUS_SYNC_FAULT_LSB, STATUS_SYNC_FAULT_MASK));
      check_strikes(h, line_b, first, true, "line armed over a SYNC error");
      ++cases;
    }
  }
  h.note("cases=" + std::to_string(cases));
  h.report(failures, notes);
}

PDRUM_TEST(stop_start) {
  Harness h(columns, SEED_ANVIL ^ SEED_EMBER, "stop_start");
  Rig rig = standard_rig();
  h.plant().reconfigure(rig.plant);
  h.configure(rig.settings);
  int cases = 0;
  for (unsigned state : {SEQ_IDLE, SEQ_SPINUP, SEQ_READY, SEQ_ARMED, SEQ_PRINT, SEQ_FEED}) {
    for (int variant = 0; variant < 2; ++variant) {
      const unsigned bank = static_cast<unsigned>(variant);
      h.load_line(bank, spread_line(columns, 16, 3, 1), variant != 0);
      if (state != SEQ_IDLE) h.queue(bank);
      h.start();
      if (state == SEQ_READY) {
        h.wait_state(SEQ_FEED, 4 * REV_CLOCKS);
        h.wait_state(SEQ_READY, 200);
      } else if (!h.wait_state(state, 4 * REV_CLOCKS)) {
        continue;
      }
      if (state == SEQ_PRINT) {
        // Stop during a strike.
        h.wait_until([](Harness& hh) { return hh.rtl_outputs().hammer != 0; }, REV_CLOCKS);
      }
      h.clock(static_cast<int>(h.rng() % 5));
      h.set_max_gap(0);
      const uint32_t causes = h.model().causes();
      h.stop();
      h.set_max_gap(2);
      if (!drum_outputs_off(h.rtl_at(h.last_accept_edge() + 1)))
        h.fail("STOP in state " + std::to_string(state) + ": outputs on the clock after the ACK");
      const uint32_t status = h.get(ADDR_STATUS);
      if ((status & STATUS_RUNNING) ||
          status_field(status, STATUS_BANK0_LSB, STATUS_BANK_MASK) != BANK_FREE ||
          status_field(status, STATUS_BANK1_LSB, STATUS_BANK_MASK) != BANK_FREE)
        h.fail("STOP in state " + std::to_string(state) + ": STATUS " + hex(status));
      h.expect_eq("causes after STOP", causes, h.get(ADDR_IRQ_CAUSE));
      h.set(ADDR_IRQ_CAUSE, CAUSE_MASK);
      h.clock(static_cast<int>(h.rng() % 300));
      ++cases;
    }
  }
  // START with two lines queued: they print in the order queued (bank 1, then bank 0).
  // Reconfigured first: a new DELAY and ON_TIME, with the mechanism to match.
  rig = standard_rig(64, 8, 5, 9);
  h.plant().reconfigure(rig.plant);
  h.configure(rig.settings);
  std::vector<size_t> starts;
  h.add_cycle_hook([&starts](Harness& hh) {
    if (hh.model().last_events().line_start) starts.push_back(hh.plant().strikes().size());
  });
  const std::vector<uint32_t> line1 = spread_line(columns, 16, 5, 0);
  const std::vector<uint32_t> line0 = spread_line(columns, 16, 3, 9);
  h.load_line(1, line1, false);
  h.load_line(0, line0, true);
  h.queue(1);
  h.queue(0);
  h.expect_eq("NEXT with both queued", 1, (h.get(ADDR_STATUS) & STATUS_NEXT) ? 1 : 0);
  h.start();
  wait_lines(h, h.counts().line_done + 1, 4 * REV_CLOCKS);
  h.clock(2);
  if (starts.empty()) {
    h.fail("no line start");
  } else {
    check_strikes(h, line1, starts.back(), true, "first queued line (bank 1)");
    wait_lines(h, h.counts().line_done + 1, 4 * REV_CLOCKS);
    h.clock(2);
    check_strikes(h, line0, starts.back(), true, "second queued line (bank 0)");
  }
  h.clear_cycle_hooks();
  h.note("cases=" + std::to_string(cases));
  h.report(failures, notes);
}

PDRUM_TEST(interrupts) {
  Harness h(columns, SEED_BOBBIN ^ SEED_CARBON, "interrupts");
  const Rig rig = standard_rig();
  h.plant().reconfigure(rig.plant);
  h.configure(rig.settings);
  const std::vector<uint32_t> line = spread_line(columns, 16, 5, 2);
  h.load_line(0, line, false);
  h.set(ADDR_COMMAND, cmd_queue(0) | CMD_START);
  wait_lines(h, 1, 4 * REV_CLOCKS);
  h.clock(3);
  if (h.rtl_outputs().irq) h.fail("irq_o with every cause disabled");
  h.expect_eq("LINE_DONE cause", CAUSE_LINE_DONE, h.get(ADDR_IRQ_CAUSE));
  // Enable: irq_o rises one clock after the enable's accepting edge.
  h.set_max_gap(0);
  h.set(ADDR_IRQ_EN, CAUSE_LINE_DONE);
  uint64_t edge = h.last_accept_edge();
  if (h.rtl_at(edge).irq || !h.rtl_at(edge + 1).irq)
    h.fail("irq_o not on from the clock after the enable's accepting edge");
  // Other causes' enables do not raise it.
  h.set(ADDR_IRQ_EN, CAUSE_STALL | CAUSE_SYNC);
  h.clock(1);
  if (h.rtl_outputs().irq) h.fail("irq_o from a disabled cause");
  h.set(ADDR_IRQ_EN, CAUSE_MASK);
  h.clock(1);
  // Write one to clear: irq_o falls one clock after.
  h.set(ADDR_IRQ_CAUSE, CAUSE_LINE_DONE);
  edge = h.last_accept_edge();
  if (!h.rtl_at(edge).irq || h.rtl_at(edge + 1).irq)
    h.fail("irq_o not off from the clock after the clear's accepting edge");
  h.expect_eq("cause after clear", 0, h.get(ADDR_IRQ_CAUSE));
  // A clear at the edge at which LINE_DONE sets: the set wins.
  h.load_line(1, line, false);
  h.queue(1);
  // The line ends in the first PRINT clock with the scheduler idle and short_window low.
  h.wait_until([](Harness& hh) {
    return hh.model().state() == SEQ_PRINT && hh.model().idle() && !hh.model().short_window();
  }, 4 * REV_CLOCKS);
  h.set(ADDR_IRQ_CAUSE, CAUSE_LINE_DONE);
  h.expect_eq("LINE_DONE set at its clear's edge", CAUSE_LINE_DONE,
              h.get(ADDR_IRQ_CAUSE) & CAUSE_LINE_DONE);
  // The same for STALL.
  h.set(ADDR_IRQ_CAUSE, CAUSE_MASK);
  h.plant().jam(true);
  h.wait_until([](Harness& hh) { return hh.model().stall_now(); }, 2000);
  h.set(ADDR_IRQ_CAUSE, CAUSE_STALL);
  h.expect_eq("STALL set at its clear's edge", CAUSE_STALL, h.get(ADDR_IRQ_CAUSE) & CAUSE_STALL);
  h.plant().jam(false);
  h.set_max_gap(2);
  h.report(failures, notes);
}

PDRUM_TEST(reset_in_operation) {
  Harness h(columns, SEED_DYNAMO ^ SEED_HOPPER, "reset_in_operation");
  const Rig rig = standard_rig();
  // The sensor levels in STATUS follow the drum, which may stop on a mark: left out.
  const uint32_t levels = STATUS_TP_LEVEL | STATUS_RP_LEVEL;
  std::vector<uint32_t> reset_words = snapshot(h);
  reset_words[0] &= ~levels;
  int cases = 0;
  for (unsigned state : {SEQ_PRINT, SEQ_FEED, SEQ_SPINUP}) {
    h.plant().reconfigure(rig.plant);
    h.configure(rig.settings);
    h.set(ADDR_IRQ_EN, CAUSE_MASK);
    h.load_line(0, spread_line(columns, 16, 7, 0), true);
    h.set(ADDR_COMMAND, cmd_queue(0) | CMD_START);
    if (!h.wait_state(state, 4 * REV_CLOCKS)) continue;
    if (state == SEQ_PRINT) {
      // In the middle of a strike.
      h.wait_until([](Harness& hh) { return hh.rtl_outputs().hammer != 0; }, REV_CLOCKS);
      h.clock(static_cast<int>(rig.settings.on_time / 2));
      if (h.rtl_outputs().hammer == 0) h.fail("no hammer on to reset under");
    }
    h.reset(1);
    const PortsOut out = h.rtl_outputs();
    if (!drum_outputs_off(out) || out.irq || out.ack || out.err || out.data)
      h.fail("outputs not 0 the clock after a reset edge in state " + std::to_string(state));
    std::vector<uint32_t> after = snapshot(h);
    after[0] &= ~levels;
    expect_same(h, reset_words, after, "after reset in state " + std::to_string(state));
    ++cases;
  }
  // It works after the last one.
  h.plant().reconfigure(rig.plant);
  h.configure(rig.settings);
  const std::vector<uint32_t> line = spread_line(columns, 16, 3, 3);
  h.load_line(1, line, false);
  const size_t first = h.plant().strikes().size();
  h.set(ADDR_COMMAND, cmd_queue(1) | CMD_START);
  wait_lines(h, h.counts().line_done + 1, 4 * REV_CLOCKS);
  h.clock(2);
  check_strikes(h, line, first, true, "line after resets");
  h.note("cases=" + std::to_string(cases));
  h.report(failures, notes);
}

PDRUM_TEST(random_init) {
  int seeds = 0;
  for (uint64_t seed : {SEED_ANVIL, SEED_CARBON, SEED_EMBER, SEED_GASKET, SEED_INKWELL}) {
    Harness h(columns, seed * 7 + 1, "random_init");
    // The constructor's reset edges are the first edges: outputs and registers are then
    // compared with the model's reset state; a short line checks the rest.
    const PortsOut out = h.rtl_outputs();
    if (!drum_outputs_off(out) || out.irq || out.ack || out.err || out.data)
      h.fail("outputs not 0 after the first reset");
    const Rig rig = standard_rig();
    h.plant().reconfigure(rig.plant);
    h.configure(rig.settings);
    const std::vector<uint32_t> line = spread_line(columns, 16, 1, static_cast<uint32_t>(seed % 16));
    h.load_line(0, line, seed & 1);
    h.set(ADDR_COMMAND, cmd_queue(0) | CMD_START);
    wait_lines(h, 1, 4 * REV_CLOCKS);
    h.clock(2);
    check_strikes(h, line, 0, true, "line from random initial state");
    h.report(failures, notes);
    ++seeds;
  }
  notes.push_back("seeds=" + std::to_string(seeds));
}

}  // namespace pdrum_tb
