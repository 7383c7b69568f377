// Line-sequencer tests of pundit_drum: SPINUP_TIME, IDLE_TIME and FEED_TIME exact at the ports,
// colour from the arm edge to the line's end, the line end X = max(X0, E + MIN_INTERVAL) and the
// feed from X + 1, a blank line, back-to-back lines, and the throughput rule: consecutive
// revolutions when the feed fits before the reset pulse, one lost when it ends one clock too
// late (and at the fit of a line end without short_window). Reports lines per revolution.
#include <cstdio>

#include "drum_support.h"

namespace pdrum_tb {

namespace {

constexpr uint64_t REV_CLOCKS = 16 * 64;

std::string fixed2(double value) {
  char text[32];
  std::snprintf(text, sizeof text, "%.2f", value);
  return text;
}

uint64_t last_hammer_off(const PortLog& log) {
  uint64_t last = 0;
  for (const auto& pulses : log.hammer)
    for (const Pulse& pulse : pulses) last = std::max(last, pulse.off);
  return last;
}

// The chapter's line end: X0 the clock the last hammer is 0 again (or the first PRINT clock of
// a blank line), E the last filtered timing edge before X0 (the sensor edge c + N + 1);
// X = max(X0, E + MIN_INTERVAL), the first clock from X0 on with short_window low.
uint64_t line_end(Harness& h, uint64_t x0) {
  const uint64_t lag = h.model().tp_width() + 1;
  uint64_t last_edge = 0;
  for (uint64_t rise : h.plant().tp_rises())
    if (rise + lag < x0) last_edge = rise + lag;
  return std::max<uint64_t>(x0, last_edge + h.model().min_interval());
}

}  // namespace

PDRUM_TEST(colour_feed) {
  Harness h(columns, SEED_HOPPER, "colour_feed");
  Rig rig = standard_rig();
  h.plant().reconfigure(rig.plant);
  h.configure(rig.settings);
  PortLog log;
  log.attach(h);
  const std::vector<uint32_t> red_line = spread_line(columns, 16, 3, 1);
  h.load_line(0, red_line, true);
  h.start();
  h.set(ADDR_COMMAND, cmd_queue(0));
  const uint64_t queued = h.last_accept_edge();
  wait_lines(h, 1, 4 * REV_CLOCKS);
  h.clock(2);
  // Motor on the clock after the QUEUE in IDLE; ARMED (colour) SPINUP_TIME + 1 clocks later.
  if (log.motor.empty() || log.motor[0].on != queued + 1)
    h.fail("motor_o not on from the clock after the QUEUE edge " + std::to_string(queued));
  if (log.color.size() != 1 || log.motor.empty() ||
      log.color[0].on != log.motor[0].on + rig.settings.spinup_time + 1)
    h.fail("color_o not on SPINUP_TIME + 1 clocks after motor start");
  const uint64_t x_clock = line_end(h, last_hammer_off(log));
  if (x_clock <= last_hammer_off(log)) h.fail("the rig no longer holds the line end past X0");
  if (log.feed.size() != 1 || log.feed[0].on != x_clock + 1)
    h.fail("feed_o not on at X + 1 = max(X0, E + MIN_INTERVAL) + 1 = " + std::to_string(x_clock + 1));
  if (log.color.empty() || log.color[0].off != x_clock + 1)
    h.fail("color_o not off at the line's end");
  if (!log.color.empty() && log.color[0].on >= log.hammer[0][0].on)
    h.fail("color_o not on before the first strike");
  h.wait_until([&](Harness&) { return !log.feed.empty() && log.feed[0].off != 0; },
               rig.settings.feed_time + 4);
  if (log.feed.empty() || log.feed[0].off != log.feed[0].on + rig.settings.feed_time)
    h.fail("feed_o not FEED_TIME clocks long");
  // Black line, then a blank line: no colour; the blank line feeds from its first PRINT clock.
  const std::vector<uint32_t> black_line = spread_line(columns, 16, 5, 2);
  h.load_line(1, black_line, false);
  h.queue(1);
  wait_lines(h, 2, 4 * REV_CLOCKS);
  h.load_line(0, blank_line(columns), true);
  const size_t rp_before = h.plant().rp_rises().size();
  h.queue(0);
  wait_lines(h, 3, 4 * REV_CLOCKS);
  h.clock(2);
  if (log.color.size() != 2) h.fail("color_o pulses " + std::to_string(log.color.size()) + ", wanted 2");
  if (log.feed.size() != 3) {
    h.fail("feed pulses " + std::to_string(log.feed.size()));
  } else if (h.plant().rp_rises().size() <= rp_before) {
    h.fail("no reset pulse for the blank line");
  } else {
    // PRINT from R+2 (R: the reset pulse's filtered edge), so X0 = R+2; the last timing
    // pulse before it, position 15's, is less than MIN_INTERVAL earlier: the feed waits for
    // short_window and starts at X + 1 = E + MIN_INTERVAL + 1.
    const uint64_t rp_edge = h.plant().rp_rises().back();
    const uint64_t x0 = rp_edge + rig.settings.rp_width + 1 + 2;
    const uint64_t want = line_end(h, x0) + 1;
    if (want <= x0 + 1) h.fail("blank line: the rig no longer holds the line end past R + 2");
    h.expect_eq("blank line feed start", want, log.feed[2].on);
    // Blank line with RED: colour only in ARMED and PRINT, off at the feed.
    h.expect_eq("blank line colour off", log.feed[2].on, log.color[1].off);
  }
  // IDLE_TIME: READY from the clock the feed ends; motor off IDLE_TIME clocks later.
  h.wait_until([&](Harness&) { return log.motor.back().off != 0; },
               rig.settings.feed_time + rig.settings.idle_time + 8);
  h.expect_eq("motor off after IDLE_TIME", log.feed[2].off + rig.settings.idle_time,
              log.motor.back().off);
  h.report(failures, notes);
}

PDRUM_TEST(back_to_back) {
  Harness h(columns, SEED_INKWELL, "back_to_back");
  Rig rig = standard_rig();
  h.plant().reconfigure(rig.plant);
  h.configure(rig.settings);
  std::vector<size_t> starts;
  h.add_cycle_hook([&starts](Harness& hh) {
    if (hh.model().last_events().line_start) starts.push_back(hh.plant().strikes().size());
  });
  constexpr int LINES = 6;
  std::vector<std::vector<uint32_t>> lines;
  for (int n = 0; n < LINES; ++n) {
    std::vector<uint32_t> line;
    for (int k = 0; k < columns; ++k)
      line.push_back(entry_print(static_cast<unsigned>((h.rng() % 12))));
    lines.push_back(line);
  }
  h.load_line(0, lines[0], true);
  h.set(ADDR_COMMAND, cmd_queue(0) | CMD_START);
  int loaded = 1;
  const size_t rp_first = h.plant().rp_rises().size();
  // Each next line is loaded into the free bank while the other one prints.
  while (loaded < LINES) {
    const unsigned bank = static_cast<unsigned>(loaded & 1);
    if (!h.wait_until([bank](Harness& hh) {
          return hh.model().bank_role(bank) == BANK_FREE &&
                 hh.model().bank_role(bank ^ 1) == BANK_PRINTING &&
                 hh.model().state() == SEQ_PRINT;
        }, 4 * REV_CLOCKS)) {
      h.fail("bank " + std::to_string(bank) + " never free while the other printed");
      break;
    }
    h.load_line(bank, lines[static_cast<size_t>(loaded)], (loaded % 3) == 0);
    h.queue(bank);
    ++loaded;
  }
  wait_lines(h, LINES, 4 * LINES * REV_CLOCKS);
  h.clock(2);
  const size_t revs = h.plant().rp_rises().size() - rp_first;
  if (starts.size() != LINES) h.fail("line starts " + std::to_string(starts.size()));
  // Every line's strikes: the record between its start and the next line's start.
  const auto all = h.plant().strikes();
  for (size_t n = 0; n < starts.size() && n < lines.size(); ++n) {
    const size_t end = n + 1 < starts.size() ? starts[n + 1] : all.size();
    std::vector<int> seen(static_cast<size_t>(columns), 0);
    for (size_t i = starts[n]; i < end; ++i) {
      const Strike& s = all[i];
      ++seen[static_cast<size_t>(s.column)];
      if (static_cast<uint32_t>(s.character) != (lines[n][static_cast<size_t>(s.column)] & ENTRY_POS_MASK))
        h.fail("line " + std::to_string(n) + " column " + std::to_string(s.column) +
                 ": character " + std::to_string(s.character));
      if (s.on_clocks != rig.settings.on_time)
        h.fail("line " + std::to_string(n) + ": on-time " + std::to_string(s.on_clocks));
    }
    for (int k = 0; k < columns; ++k)
      if (seen[static_cast<size_t>(k)] != 1)
        h.fail("line " + std::to_string(n) + " column " + std::to_string(k) + " struck " +
               std::to_string(seen[static_cast<size_t>(k)]) + " times");
  }
  h.note("lines=" + std::to_string(LINES) + " revolutions=" + std::to_string(revs));
  h.report(failures, notes);
}

PDRUM_TEST(throughput) {
  Harness h(columns, SEED_JOURNAL, "throughput");
  Rig rig = standard_rig();
  h.plant().reconfigure(rig.plant);
  h.configure(rig.settings);
  constexpr unsigned LAST_POSITION = 12;
  std::vector<uint32_t> line = spread_line(columns, LAST_POSITION + 1, 5, 3);
  line[0] = entry_print(LAST_POSITION);
  // Calibration from the plant alone: clocks from the start of mark LAST_POSITION's timing
  // pulse to the next reset pulse's start.
  h.load_line(0, line, false);
  h.set(ADDR_COMMAND, cmd_queue(0) | CMD_START);
  wait_lines(h, 1, 4 * REV_CLOCKS);
  h.stop();
  // The last reset pulse and the last start of mark LAST_POSITION before it.
  const uint64_t rp_edge = h.plant().rp_rises().empty() ? 0 : h.plant().rp_rises().back();
  uint64_t mark_edge = 0;
  for (const auto& rise : h.plant().mark_rises())
    if (((rise.first % 16) + 16) % 16 == LAST_POSITION && rise.second < rp_edge)
      mark_edge = rise.second;
  if (mark_edge == 0 || rp_edge == 0) {
    h.fail("calibration: no mark or reset pulse seen");
    h.report(failures, notes);
    return;
  }
  // X = max(X0, E + MIN_INTERVAL) with E = c + N + 1 and X0 = E + D + T (D + T is below a
  // mark's period); R = r + N + 1; the next line starts on the next revolution when
  // R >= X + FEED_TIME + 1.
  const uint64_t lead = rp_edge - mark_edge;
  const uint32_t end_lag =
      std::max(rig.settings.delay + rig.settings.on_time, rig.settings.min_interval);
  const uint32_t feed_fit = static_cast<uint32_t>(lead - end_lag - 1);
  // The feed that fitted while a line ended at X0: with MIN_INTERVAL above D + T it now ends
  // too late and loses the revolution.
  const uint32_t feed_fit_at_x0 =
      static_cast<uint32_t>(lead - rig.settings.delay - rig.settings.on_time - 1);
  if (feed_fit_at_x0 <= feed_fit) h.fail("the rig's MIN_INTERVAL does not delay the line end");
  std::string figures;
  for (int run = 0; run <= 2; ++run) {
    const bool late = run != 0;
    Settings settings = rig.settings;
    settings.feed_time = run == 2 ? feed_fit_at_x0 : feed_fit + static_cast<uint32_t>(late);
    h.configure(settings);
    PortLog log;
    log.attach(h);
    constexpr int LINES = 5;
    h.load_line(0, line, false);
    h.set(ADDR_COMMAND, cmd_queue(0) | CMD_START);
    const uint64_t done = h.counts().line_done;
    for (int n = 1; n < LINES; ++n) {
      const unsigned bank = static_cast<unsigned>(n & 1);
      h.wait_until([bank](Harness& hh) { return hh.model().bank_role(bank) == BANK_FREE &&
                                               hh.model().state() == SEQ_PRINT; },
                   4 * REV_CLOCKS);
      h.load_line(bank, line, false);
      h.queue(bank);
    }
    wait_lines(h, done + LINES, 3 * LINES * REV_CLOCKS);
    h.clock(2);
    h.clear_cycle_hooks();
    if (log.feed.size() != LINES) {
      h.fail("feed pulses " + std::to_string(log.feed.size()));
      continue;
    }
    const uint64_t span = log.feed.back().on - log.feed.front().on;
    const double per_rev = static_cast<double>(LINES - 1) * REV_CLOCKS / static_cast<double>(span);
    for (size_t n = 1; n < log.feed.size(); ++n) {
      const uint64_t spacing = log.feed[n].on - log.feed[n - 1].on;
      const uint64_t want = late ? 2 * REV_CLOCKS : REV_CLOCKS;
      if (spacing != want)
        h.fail(std::string(late ? "late" : "fitting") + " feed: lines " + std::to_string(spacing) +
               " clocks apart, wanted " + std::to_string(want));
    }
    const char* name = run == 0 ? "fitting_feed" : run == 1 ? "late_feed" : "fit_at_x0_feed";
    figures += std::string(figures.empty() ? "" : " ") + name + "=" +
               std::to_string(settings.feed_time) + " lines_per_rev=" + fixed2(per_rev);
    h.stop();
  }
  h.note(figures);
  h.report(failures, notes);
}

}  // namespace pdrum_tb
