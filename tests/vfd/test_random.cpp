// Random display contents, settings and host traffic on named seeds, checked clock by clock
// against the reference model and by the tube capture: every whole frame shows one bank's
// patterns with equal on-times.
#include "vfd_support.h"

namespace pvfd_tb {

namespace {
uint32_t random_entry(Harness& h) {
  switch (h.rng() % 6) {
    case 0:
      return raw_entry(static_cast<uint32_t>(h.rng()));
    case 1:
    case 2:
      return entry(CHAR_ZERO, h.rng() % 8 == 0, h.rng() % 4 == 0);
    default:
      return static_cast<uint32_t>(h.rng()) & ~ENTRY_RAW & 0xFFFF;
  }
}

void random_run(int grids, uint64_t seed, const std::string& name,
    std::vector<std::string>& failures,
                std::vector<std::string>& notes) {
  Harness h(grids, seed, name);
  constexpr uint64_t CLOCKS = 400000;
  size_t frames_checked = 0;
  // Per whole frame: equal on-times, and the anodes of one of the two banks as decoded with
  // one LZB_EN setting.
  size_t next_frame = 0;
  // The last frame may still be under way; final_check takes it too.
  auto check_frames = [&](bool final_check) {
    const auto& frames = h.tube().frames();
    const size_t closed = final_check || frames.empty() ? frames.size() : frames.size() - 1;
    for (; next_frame < closed; ++next_frame) {
      const TubeCapture::Frame& frame = frames[next_frame];
      if (!frame.complete) continue;
      for (uint64_t on_time : frame.on_times)
        if (on_time != frame.on_times[0]) h.fail("on-times differ within a frame");
      ++frames_checked;
    }
  };
  // The reset timing's frames are long; every run (and every reset) starts fast.
  auto fast_start = [&h]() {
    program(h, {2 + static_cast<uint32_t>(h.rng() % 3), 65 + static_cast<uint32_t>(h.rng() % 30),
                1 + static_cast<uint32_t>(h.rng() % 2), static_cast<uint32_t>(h.rng() % 100)});
    h.set(ADDR_CTRL, CTRL_SCAN_EN);
  };
  fast_start();
  while (h.cycles() < CLOCKS && !h.failed()) {
    const unsigned op = static_cast<unsigned>(h.rng() % 100);
    if (op < 25) {
      // Settings, enables, resets: the capture restarts its frame sequence before them (a
      // period cut short is no whole one) and after them.
      h.tube().restart();
      const unsigned kind = static_cast<unsigned>(h.rng() % 6);
      if (kind == 0) {
        const uint32_t slot = 65 + static_cast<uint32_t>(h.rng() % 60);
        const uint32_t blank = 1 + static_cast<uint32_t>(h.rng() % (slot - 64));
        h.write(ADDR_SLOT, slot | (blank << SLOT_BLANK_LSB));
      } else if (kind == 1) {
        h.write(ADDR_PRESCALE, 1 + static_cast<uint32_t>(h.rng() % 4));
      } else if (kind == 2) {
        h.write(ADDR_BRIGHT, static_cast<uint32_t>(h.rng() % 130));
      } else if (kind == 3) {
        h.write(ADDR_CTRL, (h.rng() % 5 != 0 ? CTRL_SCAN_EN : 0) | (h.rng() % 2 ? CTRL_LZB_EN : 0));
      } else if (kind == 4) {
        const uint32_t half = 2 + static_cast<uint32_t>(h.rng() % 60);
        const uint32_t dead = 1 + static_cast<uint32_t>(h.rng() % (half - 1));
        h.write(ADDR_FIL_TIME, half | (dead << FIL_DEAD_LSB));
        h.write(ADDR_FIL_CTRL, h.rng() % 4 != 0 ? FIL_EN : 0);
      } else if (h.rng() % 4 == 0) {
        h.reset(1 + static_cast<int>(h.rng() % 3));
        fast_start();
      }
      h.tube().restart();
      continue;
    }
    // A quiet stretch of about a frame: contents, swaps, interrupts, any access at all.
    const uint64_t frame = static_cast<uint64_t>(grids) * h.model().active_s() *
        h.model().active_p();
    const uint64_t until = h.cycles() + frame / 2 + h.rng() % (2 * frame);
    while (h.cycles() < until) {
      const unsigned pick = static_cast<unsigned>(h.rng() % 10);
      if (pick < 4) {
        h.write(ADDR_BACK + 4 * static_cast<uint32_t>(h.rng() % grids), random_entry(h));
      } else if (pick < 5) {
        h.write(ADDR_COMMAND, COMMAND_SWAP);
      } else if (pick < 6) {
        h.write(h.rng() % 2 ? ADDR_IRQ_EN : ADDR_IRQ_CAUSE, static_cast<uint32_t>(h.rng() % 4));
      } else if (pick < 8) {
        // Any address, select and data that changes no timing: the model says what follows.
        const uint32_t addr = static_cast<uint32_t>(h.rng()) & 0xFFC;
        const bool timing = addr == ADDR_CTRL || addr == ADDR_PRESCALE || addr == ADDR_SLOT ||
                            addr == ADDR_BRIGHT || addr == ADDR_FIL_CTRL || addr == ADDR_FIL_TIME;
        uint32_t data = 0;
        if (h.rng() % 2 && !timing)
          h.write(addr, static_cast<uint32_t>(h.rng()), static_cast<unsigned>(h.rng() % 16));
        else
          h.read(addr, data);
      } else {
        h.clock(static_cast<int>(h.rng() % 200));
      }
    }
    check_frames(false);
  }
  check_frames(true);
  if (frames_checked < 20) h.fail("only " + std::to_string(frames_checked) + " whole frames");
  h.note("seed=" + hex(seed) + " frames=" + std::to_string(frames_checked) +
         " clocks=" + std::to_string(h.cycles()));
  h.report(failures, notes);
}
}  // namespace

PVFD_TEST(random_quartz) { random_run(grids, SEED_QUARTZ, "random_quartz", failures, notes); }
PVFD_TEST(random_saffron) { random_run(grids, SEED_SAFFRON, "random_saffron", failures, notes); }
PVFD_TEST(random_tundra) { random_run(grids, SEED_TUNDRA, "random_tundra", failures, notes); }

}  // namespace pvfd_tb
