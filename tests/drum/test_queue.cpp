// QUEUE at the flush edges of pundit_drum: a QUEUE accepted two clocks before a STOP's edge A
// (flushed at A+1) and one held through the STOP's ACK clock (accepted at A+2, kept for the
// next START); around a stall clock K: accepted at K (flushed), requested in K (ERR), accepted
// at K+2 (kept); QUEUE accepted at a LINE_DONE edge and at an arm edge, order kept.
#include <algorithm>

#include "drum_support.h"

namespace pdrum_tb {

namespace {

constexpr uint64_t REV_CLOCKS = 16 * 64;

struct EdgeRecord {
  uint64_t flush = 0, queue = 0, arm = 0, release = 0, tp_rise = 0;
  std::vector<uint64_t> queue_with_arm, queue_with_release;
  void attach(Harness& h) {
    h.add_cycle_hook([this](Harness& hh) {
      const EdgeEvents& ev = hh.model().last_events();
      const uint64_t edge = hh.cycles();
      if (ev.flush) flush = edge;
      if (ev.queue) queue = edge;
      if (ev.arm) arm = edge;
      if (ev.release) release = edge;
      if (ev.queue && ev.arm) queue_with_arm.push_back(edge);
      if (ev.queue && ev.release) queue_with_release.push_back(edge);
      if (hh.model().tp_sensor().rise) tp_rise = edge;
    });
  }
};

void start_printing(Harness& h, const Rig& rig, const std::vector<uint32_t>& line) {
  h.reset();
  h.plant().jam(false);
  h.plant().reconfigure(rig.plant);
  h.configure(rig.settings);
  h.set(ADDR_IRQ_EN, CAUSE_MASK);
  h.load_line(0, line, false);
  h.set(ADDR_COMMAND, cmd_queue(0) | CMD_START);
  h.wait_state(SEQ_PRINT, 4 * REV_CLOCKS);
}

}  // namespace

PDRUM_TEST(queue_stop_edge) {
  Harness h(columns, SEED_GASKET ^ SEED_JOURNAL, "queue_stop_edge");
  EdgeRecord rec;
  rec.attach(h);
  std::vector<size_t> starts;
  h.add_cycle_hook([&starts](Harness& hh) {
    if (hh.model().last_events().line_start) starts.push_back(hh.plant().strikes().size());
  });
  const Rig rig = standard_rig();
  const std::vector<uint32_t> line = spread_line(columns, 16, 3, 0);
  const std::vector<uint32_t> other = spread_line(columns, 16, 5, 2);
  int cases = 0;
  // QUEUE accepted at A-2: QUEUED, then FREE at A+1 with the rest.
  start_printing(h, rig, line);
  h.load_line(1, other, true);
  h.set_max_gap(0);
  h.queue(1);
  const uint64_t queued = h.last_accept_edge();
  h.stop();
  const uint64_t stop_edge = h.last_accept_edge();
  h.set_max_gap(2);
  h.clock(1);
  h.expect_eq("QUEUE two clocks before the STOP's edge", queued + 2, stop_edge);
  h.expect_eq("flush at A+1", stop_edge + 1, rec.flush);
  if (h.model().bank_role(1) != BANK_FREE) h.fail("QUEUE at A-2 kept past the flush");
  ++cases;
  // QUEUE held through the STOP's ACK clock: accepted at A+2, kept in STOPPED, printed after
  // the next START.
  start_printing(h, rig, line);
  h.load_line(1, other, true);
  const std::vector<bool> acks = h.write_block({{ADDR_COMMAND, CMD_STOP}, {ADDR_COMMAND, cmd_queue(1)}});
  if (acks.size() != 2 || !acks[0] || !acks[1]) h.fail("STOP then QUEUE back to back: ERR");
  h.expect_eq("QUEUE held through the ACK clock accepted at A+2", rec.flush + 1, rec.queue);
  h.clock(4);
  h.expect_eq("bank kept in STOPPED", BANK_QUEUED, h.model().bank_role(1));
  h.expect_eq("state", SEQ_STOPPED, h.model().state());
  h.start();
  wait_lines(h, h.counts().line_done + 1, 4 * REV_CLOCKS);
  h.clock(2);
  check_strikes(h, other, starts.back(), true, "line queued after a STOP");
  h.stop();
  ++cases;
  // Stall in clock K = T + S: QUEUE accepted at K (flushed at K+1), requested in K (ERR),
  // accepted at K+2 (kept).
  for (int offset = 0; offset < 3; ++offset) {
    start_printing(h, rig, line);
    h.load_line(1, other, false);
    h.clock(200);
    h.plant().jam(true);
    h.clock(100);
    const uint64_t stall_clock = rec.tp_rise + rig.settings.stall_time;
    h.set_max_gap(0);
    h.run_to(stall_clock - 1 + static_cast<uint64_t>(offset));
    const std::string what = "QUEUE at stall K " + std::string(offset == 0 ? "accepted at K"
                                                               : offset == 1 ? "requested in K"
                                                                             : "accepted at K+2");
    if (offset == 1) {
      if (!h.model().stall_now()) h.fail(what + ": model has no stall in this clock");
      h.expect_refused(ADDR_COMMAND, cmd_queue(1), what);
    } else {
      h.queue(1);
    }
    h.set_max_gap(2);
    h.clock(4);
    h.expect_eq(what + ": bank 1", offset == 2 ? BANK_QUEUED : BANK_FREE, h.model().bank_role(1));
    if (offset == 0) h.expect_eq(what + ": flush edge", stall_clock + 1, rec.flush);
    if (offset == 2) {
      h.plant().jam(false);
      h.set(ADDR_IRQ_CAUSE, CAUSE_MASK);
      h.start();
      wait_lines(h, h.counts().line_done + 1, 4 * REV_CLOCKS);
      h.clock(2);
      check_strikes(h, other, starts.back(), true, what + ": printed after START");
      h.stop();
    }
    h.plant().jam(false);
    ++cases;
  }
  h.note("cases=" + std::to_string(cases));
  h.report(failures, notes);
}

PDRUM_TEST(queue_at_edges) {
  Harness h(columns, SEED_INKWELL ^ SEED_ANVIL, "queue_at_edges");
  EdgeRecord rec;
  rec.attach(h);
  std::vector<size_t> starts;
  h.add_cycle_hook([&starts](Harness& hh) {
    if (hh.model().last_events().line_start) starts.push_back(hh.plant().strikes().size());
  });
  const Rig rig = standard_rig();
  const std::vector<uint32_t> first(static_cast<size_t>(columns), entry_print(1));
  const std::vector<uint32_t> second = spread_line(columns, 16, 5, 3);
  start_printing(h, rig, first);
  h.load_line(1, second, true);
  // The pick of position 1: E + 1 now; X = max(E + D + T, E + MIN_INTERVAL) (short_window);
  // LINE_DONE edge X + 1.
  if (!h.wait_until([](Harness& hh) { return hh.model().tp_event() && hh.model().tp_count() == 2; },
                    REV_CLOCKS)) {
    h.fail("no pick of position 1");
    h.report(failures, notes);
    return;
  }
  const uint64_t x_clock =
      h.cycles() - 1 +
      std::max(rig.settings.delay + rig.settings.on_time, rig.settings.min_interval);
  h.set_max_gap(0);
  h.run_to(x_clock);
  h.queue(1);
  h.expect_eq("QUEUE at the LINE_DONE edge", x_clock + 1, h.last_accept_edge());
  // Bank 1 is armed at X + FEED_TIME + 2: bank 0 (FREE since X + 1) queued at that edge.
  const uint64_t arm_edge = x_clock + rig.settings.feed_time + 2;
  h.run_to(arm_edge - 1);
  h.queue(0);
  h.set_max_gap(2);
  h.expect_eq("QUEUE at the arm edge", arm_edge, h.last_accept_edge());
  if (rec.queue_with_release.empty()) h.fail("no QUEUE at a release edge");
  if (rec.queue_with_arm.empty()) h.fail("no QUEUE at an arm edge");
  // Bank 1, then bank 0 again, in the order queued.
  const uint64_t done = h.counts().line_done;
  wait_lines(h, done + 1, 4 * REV_CLOCKS);
  h.clock(2);
  check_strikes(h, second, starts.back(), true, "bank 1 queued at the LINE_DONE edge");
  wait_lines(h, done + 2, 4 * REV_CLOCKS);
  h.clock(2);
  check_strikes(h, first, starts.back(), true, "bank 0 queued at the arm edge");
  h.report(failures, notes);
}

}  // namespace pdrum_tb
