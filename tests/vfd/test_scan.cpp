// Scan timing at the ports, measured by the tube capture against the chapter's formulas:
// brightness, blanking, reset figures, minimum and large settings, take-effect at the frame
// boundary, enable and disable.
#include "vfd_support.h"

namespace pvfd_tb {

namespace {
// Enables the scanner with timing t, runs `count` frames and checks the schedule.
uint64_t run_frames(Harness& h, const ScanTiming& timing, int count, const std::string& what) {
  program(h, timing);
  const uint64_t first = enable_scan(h);
  const uint64_t end = frame_edge(h.grids(), timing, first, static_cast<uint64_t>(count));
  h.run_to(end + 2);
  expect_schedule(h, first, std::vector<ScanTiming>(static_cast<size_t>(count), timing), what);
  return first;
}

void stop_scan(Harness& h) {
  h.set(ADDR_CTRL, 0);
  h.clock(2);
  h.tube().restart();
}

// Every complete frame's on-times, equal across the frame; the first one returned.
uint64_t frame_on_time(Harness& h, uint64_t from, const std::string& what) {
  uint64_t on_time = 0;
  for (const TubeCapture::Frame* frame : h.tube().complete_frames()) {
    if (frame->start < from) continue;
    for (uint64_t grid_time : frame->on_times)
      if (grid_time != frame->on_times[0]) h.fail(what + ": on-times differ within a frame");
    if (on_time == 0) on_time = frame->on_times[0];
  }
  return on_time;
}
}  // namespace

// BRIGHT 0, 1, 63, S - B and 4095 (clamped): exact on-times ON * P, equal for every grid;
// BRIGHT 0 keeps every grid off for whole frames.
PVFD_TEST(brightness) {
  Harness h(grids, SEED_DAMSON, "brightness");
  const uint32_t p = 3, s = 100, b = 10;
  std::string figures;
  for (uint32_t bright : {0u, 1u, 63u, 89u, 90u, 4095u}) {
    const ScanTiming timing{p, s, b, bright};
    const size_t lit_before = h.tube().periods().size();
    const uint64_t first = run_frames(h, timing, 3, "BRIGHT " + std::to_string(bright));
    if (bright == 0 && h.tube().periods().size() != lit_before)
      h.fail("BRIGHT 0: a grid was on");
    const uint64_t on_time = frame_on_time(h, first, "BRIGHT " + std::to_string(bright));
    if (bright != 0) h.expect_eq("on-time at BRIGHT " + std::to_string(bright),
                                 static_cast<uint64_t>(timing.on()) * p, on_time);
    figures += std::to_string(bright) + ":" + std::to_string(on_time) + ",";
    stop_scan(h);
  }
  figures.pop_back();
  h.note("P=3,S=100,B=10 on_clocks(BRIGHT)=" + figures);
  h.report(failures, notes);
}

// Blanking lengths at full brightness: the dark gap between consecutive grids is B*P and the
// first grid lights B*P clocks after the frame's first edge.
PVFD_TEST(blanking) {
  Harness h(grids, SEED_ELDER, "blanking");
  std::string figures;
  const ScanTiming cases[] = {{2, 65, 1, 4095}, {2, 70, 2, 4095},    {3, 80, 7, 4095},
                              {2, 200, 64, 4095}, {5, 300, 200, 4095}, {2, 65, 1, 30}};
  for (const ScanTiming& timing : cases) {
    const uint64_t first = run_frames(h, timing, 2, "blanking B=" + std::to_string(timing.b));
    uint64_t gap = 0;
    for (const auto& period : h.tube().periods())
      if (period.start > first && period.gap != 0) {
        gap = period.gap;
        break;
      }
    h.expect_eq("dark gap at B=" + std::to_string(timing.b) + " ON=" + std::to_string(timing.on()),
                static_cast<uint64_t>(timing.s - timing.on()) * timing.p, gap);
    figures += std::to_string(timing.b) + "x" + std::to_string(timing.p) + ":" +
        std::to_string(gap) + ",";
    stop_scan(h);
  }
  figures.pop_back();
  h.note("dark_gap(BxP)=" + figures);
  h.report(failures, notes);
}

// The reset timing as the chapter states it: P = 100, S = 320, B = 32, ON = 288: on-time
// 28,800 clocks, blanking 3,200, slot 32,000, frame GRIDS * 32,000 clocks.
PVFD_TEST(scan_reset_figures) {
  Harness h(grids, SEED_FIR, "scan_reset_figures");
  const ScanTiming timing{PRESCALE_RESET + 1, SLOT_LEN_RESET, BLANK_LEN_RESET, BRIGHT_RESET};
  const uint64_t first = enable_scan(h);
  const uint64_t end = frame_edge(grids, timing, first, 2);
  h.run_to(end + 2);
  expect_schedule(h, first, {timing, timing}, "reset timing");
  const uint64_t on_time = frame_on_time(h, first, "reset timing");
  const std::vector<uint64_t> periods = h.tube().frame_periods();
  const uint64_t frame = periods.empty() ? 0 : periods[0];
  h.expect_eq("on-time", 28800, on_time);
  h.expect_eq("frame period", static_cast<uint64_t>(grids) * 32000, frame);
  const auto& lit = h.tube().periods();
  const uint64_t blank = lit.size() > 1 ? lit[1].gap : 0;
  h.expect_eq("dark gap between grids", 3200, blank);
  h.expect_eq("first grid on after the frame's first edge", first + 3200,
              lit.empty() ? 0 : lit[0].start);
  h.note("on=" + std::to_string(on_time) + " gap=" + std::to_string(blank) +
         " frame=" + std::to_string(frame) + " clocks");
  h.report(failures, notes);
}

// Minimum legal timing (P = 2, B = 1, S = 65), long slots and the widest prescaler.
PVFD_TEST(scan_extremes) {
  Harness h(grids, SEED_ALDER, "scan_extremes");
  run_frames(h, {2, 65, 1, 4095}, 3, "minimum timing");
  stop_scan(h);
  run_frames(h, {2, 65, 1, 1}, 2, "minimum timing, BRIGHT 1");
  stop_scan(h);
  run_frames(h, {2, 4095, 4031, 4095}, 1, "longest slot, longest blanking");
  stop_scan(h);
  run_frames(h, {2, 4095, 1, 4095}, 1, "longest slot, shortest blanking");
  stop_scan(h);
  // P = 65,536: the first slot's grid on B*P clocks after the frame's first edge, for ON*P.
  const ScanTiming widest{65536, 65, 1, 1};
  program(h, widest);
  const uint64_t first = enable_scan(h);
  h.run_to(first + 2 * 65536 + 4);
  const auto& lit = h.tube().periods();
  if (lit.empty() || lit.back().start != first + 65536 || lit.back().length != 65536)
    h.fail("PRESCALE 65535: grid 0 expected on at " + std::to_string(first + 65536) +
           " for 65536 clocks");
  stop_scan(h);
  h.note("P=65536 on=" + std::to_string(lit.empty() ? 0 : lit.back().length));
  h.report(failures, notes);
}

// PRESCALE, SLOT and BRIGHT written mid-frame change nothing before the next frame's first
// edge; a write accepted at the boundary edge itself waits one more frame. Each frame's
// timing is built from the writes accepted before its first edge.
PVFD_TEST(take_effect_at_boundary) {
  Harness h(grids, SEED_BIRCH, "take_effect_at_boundary");
  const ScanTiming start_timing{2, 70, 3, 40};
  struct Write {
    uint64_t edge;
    uint32_t addr;
    uint32_t value;
  };
  constexpr int FRAMES = 3;
  for (int trial = 0; trial < 12; ++trial) {
    program(h, start_timing);
    const uint64_t first = enable_scan(h);
    const uint64_t frame1 = frame_edge(grids, start_timing, first, 1);
    // The last write is accepted one edge before frame 1's first edge, at it, one after it,
    // or anywhere in frame 0.
    const int count = 1 + trial % 3;
    const int where = (trial / 3) % 4;
    uint64_t last = frame1 - 1 + static_cast<uint64_t>(where);
    if (where == 3) last = first + 2 * count + 2 + h.rng() % (frame1 - first - 2 * count - 4);
    std::vector<Write> writes;
    const uint32_t addrs[] = {ADDR_PRESCALE, ADDR_SLOT, ADDR_BRIGHT};
    for (int i = 0; i < count; ++i) {
      const uint32_t addr = addrs[h.rng() % 3];
      uint32_t value = 0;
      if (addr == ADDR_PRESCALE) value = 1 + h.rng() % 3;
      if (addr == ADDR_SLOT) {
        const uint32_t slot = 65 + h.rng() % 20;
        value = slot | ((1 + h.rng() % (slot - 64)) << SLOT_BLANK_LSB);
      }
      if (addr == ADDR_BRIGHT) value = h.rng() % 90;
      writes.push_back({0, addr, value});
    }
    // Back-to-back block: one transfer per two clocks, the last accepted at `last`.
    h.set_max_gap(0);
    h.run_to(last - 2 * static_cast<uint64_t>(count - 1) - 1);
    for (auto& write : writes) {
      h.set(write.addr, write.value);
      write.edge = h.last_accept_edge();
    }
    h.set_max_gap(2);
    std::vector<ScanTiming> frames;
    uint64_t edge = first;
    for (int k = 0; k < FRAMES; ++k) {
      ScanTiming timing = start_timing;
      for (const auto& write : writes) {
        if (write.edge >= edge) continue;
        if (write.addr == ADDR_PRESCALE) timing.p = write.value + 1;
        if (write.addr == ADDR_SLOT) {
          timing.s = write.value & SLOT_FIELD_MASK;
          timing.b = write.value >> SLOT_BLANK_LSB;
        }
        if (write.addr == ADDR_BRIGHT) timing.bright = write.value;
      }
      frames.push_back(timing);
      edge += static_cast<uint64_t>(grids) * timing.slot_clocks();
    }
    h.run_to(edge + 2);
    expect_schedule(h, first, frames,
                    "trial " + std::to_string(trial) + ", last write at edge " +
                        std::to_string(writes.back().edge - first) + " of a " +
                        std::to_string(frame1 - first) + "-clock frame");
    stop_scan(h);
  }
  h.report(failures, notes);
}

// Disable at random clocks: outputs off from the edge after the accepting edge; re-enable
// starts slot 0 with its blanking at the edge after acceptance.
PVFD_TEST(enable_disable) {
  Harness h(grids, SEED_CEDAR, "enable_disable");
  const ScanTiming timing{2, 66, 2, 4095};
  program(h, timing);
  const uint64_t frame = static_cast<uint64_t>(grids) * timing.slot_clocks();
  for (int trial = 0; trial < 24; ++trial) {
    const uint64_t first = enable_scan(h);
    h.run_to(first + h.rng() % (2 * frame));
    h.set_max_gap(0);
    h.set(ADDR_CTRL, 0);
    const uint64_t stop = h.last_accept_edge();
    h.set_max_gap(2);
    h.run_to(stop + 6);
    // Nothing lit from the clock after edge stop + 1.
    for (const auto& period : h.tube().periods()) {
      if (period.start > stop + 1)
        h.fail("grid " + std::to_string(period.grid) + " on at " + std::to_string(period.start) +
               " after the disable accepted at " + std::to_string(stop));
      if (period.start <= stop && period.length > 0 && period.start + period.length > stop + 1)
        h.fail("grid " + std::to_string(period.grid) + " still on after edge " +
               std::to_string(stop + 1));
    }
    // Slot 0 from the edge after the enable's acceptance, up to the disable.
    const size_t begun = static_cast<size_t>((stop + 1 - first) / frame) + 1;
    expect_schedule(h, first, std::vector<ScanTiming>(begun, timing), "enable, then disable", stop +
        1);
    h.tube().restart();
    h.clock(static_cast<int>(h.rng() % 5));
  }
  // Setting SCAN_EN while scanning and clearing it while idle change nothing.
  const uint64_t first = enable_scan(h);
  h.run_to(first + frame / 3);
  h.set(ADDR_CTRL, CTRL_SCAN_EN);
  h.run_to(frame_edge(grids, timing, first, 2) + 2);
  expect_schedule(h, first, {timing, timing}, "SCAN_EN set again while scanning");
  stop_scan(h);
  h.set(ADDR_CTRL, 0);
  h.clock(static_cast<int>(frame));
  if (!h.tube().periods().empty() && h.tube().periods().back().start > first + 2 * frame + 8)
    h.fail("a grid lit while idle");
  h.report(failures, notes);
}

}  // namespace pvfd_tb
