// Routines shared by the pundit_vfd tests: scanner settings, the chapter's slot schedule
// (when each grid must light and for how long) and its comparison with the tube capture.
#pragma once
#include <cstdint>
#include <string>
#include <vector>

#include "Vpundit_vfd.h"
#include "vfd_harness.h"

namespace pvfd_tb {

// One frame's timing: clocks per tick, slot and blanking ticks, BRIGHT as written.
struct ScanTiming {
  uint32_t p;
  uint32_t s;
  uint32_t b;
  uint32_t bright;
  uint32_t on() const { return bright < s - b ? bright : s - b; }  // clamped on-ticks
  uint64_t slot_clocks() const { return static_cast<uint64_t>(s) * p; }
};

// Programs the timing registers (scanner idle or not) with ACK expected.
void program(Harness& h, const ScanTiming& timing);

// Sets CTRL (SCAN_EN plus lzb) with no idle gap and returns the first edge of the frame it
// starts, the edge after the accepting one. The scanner must be idle.
uint64_t enable_scan(Harness& h, bool lzb = false);

// Checks the capture's lit periods that start at or after first_edge against the chapter's
// schedule for frames with the given timings, back to back from first_edge: grid k of a frame
// lights at its slot's first edge plus B*P and stays on ON*P clocks. A timing with ON = 0
// expects no lit clock in that frame. With `cut`, nothing is lit from clock `cut` on (a
// disable): later periods are dropped and one running there ends at it. Returns the number
// of lit periods matched.
size_t expect_schedule(Harness& h, uint64_t first_edge, const std::vector<ScanTiming>& frames,
                       const std::string& what, uint64_t cut = ~0ull);

// Edge at which frame n (0 = the first) of back-to-back frames of one timing starts.
uint64_t frame_edge(int grids, const ScanTiming& timing, uint64_t first_edge, uint64_t frame);

// Byte addresses of back-bank and front-bank entry k.
inline uint32_t back_addr(int k) { return ADDR_BACK + 4 * static_cast<uint32_t>(k); }
inline uint32_t front_addr(int k) { return ADDR_FRONT + 4 * static_cast<uint32_t>(k); }

// Display-memory entry words: a decoded code with optional DP and comma, or a raw pattern.
uint32_t entry(unsigned code, bool dp = false, bool comma = false);
uint32_t raw_entry(uint32_t anodes);

}  // namespace pvfd_tb
