// Filament drive at the ports, measured by the tube capture: period 2H, each leg high H - D,
// dead time D before every rising edge, never both high; FIL_TIME at the next period; off
// from the edge after a clear's accepting edge; quick off-on.
#include "vfd_support.h"

namespace pvfd_tb {

namespace {
uint32_t fil_time(uint32_t half, uint32_t dead) { return half | (dead << FIL_DEAD_LSB); }

// Enables the driver (idle) and returns the first edge of its first period.
uint64_t enable_fil(Harness& h) {
  h.set_max_gap(0);
  h.set(ADDR_FIL_CTRL, FIL_EN);
  h.set_max_gap(2);
  return h.last_accept_edge() + 1;
}

// Checks the pulses of both legs that start in [from, to) against periods of (half, dead)
// back to back from `from` (a period's first edge); returns the number checked.
size_t expect_pulses(Harness& h, uint64_t from, uint64_t to, uint32_t half, uint32_t dead,
                     const std::string& what) {
  size_t checked = 0;
  for (int leg = 0; leg < 2; ++leg) {
    const auto& pulses = leg == 0 ? h.tube().pulses_a() : h.tube().pulses_b();
    uint64_t period = 0;
    for (const auto& pulse : pulses) {
      if (pulse.start < from || pulse.start >= to) continue;
      const uint64_t start = from + period * 2 * half + (leg == 0 ? dead : half + dead);
      const std::string name = what + (leg == 0 ? " fil_a_o" : " fil_b_o") + " period " +
                               std::to_string(period);
      h.expect_eq(name + " rise", start, pulse.start);
      if (pulse.complete) h.expect_eq(name + " high clocks", half - dead, pulse.length);
      // Every rising edge after the first follows exactly D clocks with both legs low.
      if (leg == 1 || period > 0) h.expect_eq(name + " dead time", dead, pulse.dead_before);
      ++period;
      ++checked;
    }
    const uint64_t expected_periods = (to - from) / (2 * static_cast<uint64_t>(half));
    if (period < expected_periods)
      h.fail(what + ": " + std::to_string(period) + " pulses, expected " +
             std::to_string(expected_periods));
  }
  return checked;
}
}  // namespace

// Reset timing (H = 10,000, D = 200) and a range down to the minimum H = 2, D = 1.
PVFD_TEST(filament_timing) {
  Harness h(grids, SEED_CEDAR, "filament_timing");
  struct Case {
    uint32_t half;
    uint32_t dead;
  };
  const Case cases[] = {{FIL_HALF_RESET, FIL_DEAD_RESET}, {2, 1}, {3, 1}, {3, 2},
                        {50, 7}, {1000, 999}, {65535, 65534}, {65535, 1}};
  std::string figures;
  for (const Case& c : cases) {
    if (c.half != FIL_HALF_RESET) h.set(ADDR_FIL_TIME, fil_time(c.half, c.dead));
    const uint64_t first = enable_fil(h);
    const uint64_t periods = c.half > 10000 ? 2 : 3;
    const uint64_t end = first + periods * 2 * c.half;
    h.run_to(end + 2);
    expect_pulses(h, first, end, c.half, c.dead, "H=" + std::to_string(c.half) + " D=" +
        std::to_string(c.dead));
    if (c.half == FIL_HALF_RESET) {
      const auto& a = h.tube().pulses_a();
      const auto& b = h.tube().pulses_b();
      if (a.size() >= 2 && b.size() >= 1)
        figures = "reset: period=" + std::to_string(a[1].start - a[0].start) +
                  " a_high=" + std::to_string(a[0].length) + " b_high=" +
                      std::to_string(b[0].length) +
                  " dead=" + std::to_string(b[0].dead_before);
    }
    h.set(ADDR_FIL_CTRL, 0);
    h.clock(3);
  }
  h.note(figures);
  h.report(failures, notes);
}

// FIL_TIME written mid-period takes effect at the next period's first edge; one accepted at
// a period's first edge waits a period.
PVFD_TEST(filament_change_at_period) {
  Harness h(grids, SEED_DAMSON, "filament_change_at_period");
  for (int trial = 0; trial < 8; ++trial) {
    const uint32_t half0 = 20 + static_cast<uint32_t>(h.rng() % 20), dead0 = 1 +
        static_cast<uint32_t>(h.rng() % 5);
    const uint32_t half1 = 10 + static_cast<uint32_t>(h.rng() % 30), dead1 = 1 +
        static_cast<uint32_t>(h.rng() % 9);
    h.set(ADDR_FIL_TIME, fil_time(half0, dead0));
    const uint64_t first = enable_fil(h);
    const uint64_t second = first + 2 * half0;
    uint64_t accept = first + 3 + h.rng() % (2 * half0 - 4);
    if (trial == 0) accept = second - 1;
    if (trial == 1) accept = second;
    h.set_max_gap(0);
    h.run_to(accept - 1);
    h.set(ADDR_FIL_TIME, fil_time(half1, dead1));
    h.set_max_gap(2);
    const uint64_t takes = h.last_accept_edge() < second ? second : second + 2 * half0;
    h.run_to(takes + 4 * half1 + 2);
    expect_pulses(h, first, takes, half0, dead0, "old FIL_TIME");
    expect_pulses(h, takes, takes + 4 * half1, half1, dead1, "new FIL_TIME");
    h.set(ADDR_FIL_CTRL, 0);
    h.clock(3);
  }
  h.report(failures, notes);
}

// FIL_EN cleared at random clocks: both legs low from the edge after the accepting edge; set
// again two clocks later: the new period starts with its dead time, so both stay low for
// more than D clocks.
PVFD_TEST(filament_off_on) {
  Harness h(grids, SEED_ELDER, "filament_off_on");
  const uint32_t half = 17, dead = 4;
  h.set(ADDR_FIL_TIME, fil_time(half, dead));
  for (int trial = 0; trial < 30; ++trial) {
    const uint64_t first = enable_fil(h);
    h.run_to(first + h.rng() % (6 * half));
    h.set_max_gap(0);
    h.set(ADDR_FIL_CTRL, 0);
    const uint64_t stop = h.last_accept_edge();
    h.set(ADDR_FIL_CTRL, FIL_EN);  // accepted at stop + 2
    const uint64_t restart = h.last_accept_edge() + 1;
    h.set_max_gap(2);
    h.run_to(restart + 4 * half + 2);
    for (int leg = 0; leg < 2; ++leg) {
      const auto& pulses = leg == 0 ? h.tube().pulses_a() : h.tube().pulses_b();
      for (const auto& pulse : pulses) {
        if (pulse.start <= stop && pulse.start + pulse.length > stop + 1)
          h.fail("leg " + std::to_string(leg) + " still high after edge " + std::to_string(stop +
              1));
        if (pulse.start > stop && pulse.start < restart)
          h.fail("leg " + std::to_string(leg) + " rose while the driver was off");
        if (pulse.start >= restart && pulse.dead_before <= dead && pulse.start < restart + half)
          h.fail("first pulse after a quick off-on: only " + std::to_string(pulse.dead_before) +
                 " clocks low");
      }
    }
    expect_pulses(h, restart, restart + 4 * half, half, dead, "after off-on");
    h.set(ADDR_FIL_CTRL, 0);
    h.clock(2 + static_cast<int>(h.rng() % 3));
  }
  h.report(failures, notes);
}

}  // namespace pvfd_tb
