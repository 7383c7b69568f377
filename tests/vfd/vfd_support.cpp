// Routines shared by the pundit_vfd tests (see vfd_support.h).
#include "vfd_support.h"

#include <algorithm>

namespace pvfd_tb {

void program(Harness& h, const ScanTiming& timing) {
  h.timing(timing.p, timing.s, timing.b, timing.bright);
}

uint64_t enable_scan(Harness& h, bool lzb) {
  h.set_max_gap(0);
  h.set(ADDR_CTRL, CTRL_SCAN_EN | (lzb ? CTRL_LZB_EN : 0));
  h.set_max_gap(2);
  return h.last_accept_edge() + 1;
}

uint64_t frame_edge(int grids, const ScanTiming& timing, uint64_t first_edge, uint64_t frame) {
  return first_edge + frame * static_cast<uint64_t>(grids) * timing.slot_clocks();
}

size_t expect_schedule(Harness& h, uint64_t first_edge, const std::vector<ScanTiming>& frames,
                       const std::string& what, uint64_t cut) {
  const int grids = h.grids();
  // The expected lit periods, and the edge at which the last frame ends.
  struct Expected {
    unsigned grid;
    uint64_t start;
    uint64_t length;
  };
  std::vector<Expected> expected;
  uint64_t edge = first_edge;
  for (const ScanTiming& timing : frames) {
    for (int k = 0; k < grids; ++k) {
      const uint64_t slot_edge = edge + static_cast<uint64_t>(k) * timing.slot_clocks();
      const uint64_t start = slot_edge + static_cast<uint64_t>(timing.b) * timing.p;
      const uint64_t length = static_cast<uint64_t>(timing.on()) * timing.p;
      if (length > 0 && start < cut)
        expected.push_back({static_cast<unsigned>(k), start, std::min(length, cut - start)});
    }
    edge += static_cast<uint64_t>(grids) * timing.slot_clocks();
  }
  std::vector<const TubeCapture::LitPeriod*> seen;
  for (const auto& period : h.tube().periods())
    if (period.start >= first_edge && period.start < edge) seen.push_back(&period);
  size_t matched = 0;
  for (size_t i = 0; i < expected.size() || i < seen.size(); ++i) {
    if (i >= seen.size()) {
      h.fail(what + ": grid " + std::to_string(expected[i].grid) + " expected on at clock " +
             std::to_string(expected[i].start) + ", not seen");
      break;
    }
    if (i >= expected.size()) {
      h.fail(what + ": unexpected lit period of grid " + std::to_string(seen[i]->grid) +
             " at clock " + std::to_string(seen[i]->start));
      break;
    }
    const Expected& want = expected[i];
    const TubeCapture::LitPeriod& got = *seen[i];
    // A period still running when the check is made has no length yet.
    const bool running = got.length == 0;
    if (got.grid != want.grid || got.start != want.start ||
        (!running && got.length != want.length)) {
      h.fail(what + ": expected grid " + std::to_string(want.grid) + " on at " +
             std::to_string(want.start) + " for " + std::to_string(want.length) + ", got grid " +
             std::to_string(got.grid) + " at " + std::to_string(got.start) + " for " +
             std::to_string(got.length));
      break;
    }
    ++matched;
  }
  return matched;
}

uint32_t entry(unsigned code, bool dp, bool comma) {
  return (code & ENTRY_CHAR_MASK) | (dp ? ENTRY_DP : 0) | (comma ? ENTRY_COMMA : 0);
}

uint32_t raw_entry(uint32_t anodes) { return ENTRY_RAW | (anodes & ANODE_MASK); }

}  // namespace pvfd_tb
