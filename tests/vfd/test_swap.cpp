// Bank swap: a SWAP accepted at every phase of a frame swaps at the next frame boundary and
// no captured frame mixes the banks; refusals while pending; the swap while disabled.
#include "vfd_support.h"

namespace pvfd_tb {

namespace {
const ScanTiming FAST{2, 65, 1, 4095};

// Two contents that differ in every grid.
std::vector<uint32_t> content(int grids, unsigned which) {
  std::vector<uint32_t> entries;
  for (int k = 0; k < grids; ++k)
    entries.push_back(which == 0 ? entry(static_cast<unsigned>(k % 10))
                                 : entry(CHAR_A + static_cast<unsigned>(k % 15), true));
  return entries;
}
}  // namespace

// SWAP commands accepted at every clock of a frame (GRIDS = 2), or at every clock of the
// first and last slot and random ones (wider tubes): each swap lands on the first frame edge
// after its accepting edge, and every frame shows one bank from its first slot to its last.
PVFD_TEST(swap_every_phase) {
  Harness h(grids, SEED_FIR, "swap_every_phase");
  program(h, FAST);
  // Bank contents: A in front after the first swap, B behind it.
  h.show(content(grids, 1));
  h.show(content(grids, 0));
  std::vector<uint32_t> bank_anodes[2] = {patterns_of(content(grids, 0), false),
                                          patterns_of(content(grids, 1), false)};
  const uint64_t first = enable_scan(h);
  const uint64_t frame = static_cast<uint64_t>(grids) * FAST.slot_clocks();
  std::vector<uint64_t> phases;
  const uint64_t slot = FAST.slot_clocks();
  if (grids == 2) {
    for (uint64_t phase = 0; phase < frame; ++phase) phases.push_back(phase);
  } else {
    for (uint64_t phase = 0; phase < slot; ++phase) phases.push_back(phase);
    for (uint64_t phase = frame - slot; phase < frame; ++phase) phases.push_back(phase);
    for (int n = 0; n < 64; ++n) phases.push_back(h.rng() % frame);
  }
  std::vector<uint64_t> swap_edges;
  unsigned front = 0;  // which content is in front
  for (uint64_t phase : phases) {
    // The next edge at least three clocks away whose offset in the frame is `phase`.
    uint64_t target = first + ((h.cycles() + 3 - first) / frame) * frame + phase;
    if (target < h.cycles() + 3) target += frame;
    h.set_max_gap(0);
    h.run_to(target - 1);
    h.set(ADDR_COMMAND, COMMAND_SWAP);
    if (h.last_accept_edge() != target) h.fail("SWAP not accepted at the planned edge");
    const uint64_t expected = first + (target - first) / frame * frame + frame;
    const bool done = h.wait_until([](Harness& hh) { return !hh.model().swap_pending(); },
                                   2 * frame);
    if (!done) h.fail("no swap within two frames");
    h.expect_eq("swap edge for SWAP at phase " + std::to_string(phase), expected, h.cycles());
    uint32_t status = 0;
    h.read(ADDR_STATUS, status);
    front ^= 1;
    h.expect_eq("STATUS.FRONT after a swap", front, (status & STATUS_FRONT) ? 1 : 0);
    swap_edges.push_back(expected);
  }
  h.set_max_gap(2);
  h.clock(static_cast<int>(2 * frame));
  // Every frame: one bank entirely, the one the swaps so far put in front.
  size_t frames_checked = 0;
  for (const TubeCapture::Frame* f : h.tube().complete_frames()) {
    if (f->start < first) continue;
    const uint64_t edge = f->start - FAST.b * FAST.p;
    unsigned in_front = 0;
    for (uint64_t swap_edge : swap_edges) in_front ^= swap_edge <= edge ? 1 : 0;
    ++frames_checked;
    if (f->anodes != bank_anodes[in_front]) {
      const bool other = f->anodes == bank_anodes[in_front ^ 1];
      h.fail("frame at edge " + std::to_string(edge) +
             (other ? " shows the other bank" : " mixes banks") + ": \"" + f->text() + "\"");
    }
  }
  h.note("swaps=" + std::to_string(swap_edges.size()) + " frames=" +
      std::to_string(frames_checked));
  h.report(failures, notes);
}

// While SWAP_PENDING is set, BACK writes and a second SWAP answer ERR and change nothing;
// COMMAND with SWAP = 0 is acknowledged and does nothing.
PVFD_TEST(swap_pending_refusals) {
  Harness h(grids, SEED_ALDER, "swap_pending_refusals");
  h.show(content(grids, 0));
  for (int k = 0; k < grids; ++k) h.set(back_addr(k), content(grids, 1)[static_cast<size_t>(k)]);
  h.set(ADDR_IRQ_CAUSE, CAUSE_MASK);
  enable_scan(h);  // reset timing: a frame is GRIDS * 32,000 clocks, plenty of time
  h.set(ADDR_COMMAND, COMMAND_SWAP);
  h.expect_eq("SWAP_PENDING set", STATUS_SWAP_PENDING, h.get(ADDR_STATUS) & STATUS_SWAP_PENDING);
  for (int k = 0; k < grids; ++k) {
    if (h.write(back_addr(k), 0x8000 | static_cast<uint32_t>(h.rng() & 0x1FF)))
      h.fail("BACK write acknowledged while SWAP_PENDING");
  }
  if (h.write(ADDR_COMMAND, COMMAND_SWAP)) h.fail("second SWAP acknowledged while pending");
  if (!h.write(ADDR_COMMAND, 0)) h.fail("COMMAND with SWAP = 0 refused");
  for (int k = 0; k < grids; ++k) {
    h.expect_eq("BACK kept", content(grids, 1)[static_cast<size_t>(k)], h.get(back_addr(k)));
    h.expect_eq("FRONT kept", content(grids, 0)[static_cast<size_t>(k)], h.get(front_addr(k)));
  }
  h.expect_eq("SWAP cause not set yet", 0, h.get(ADDR_IRQ_CAUSE) & CAUSE_SWAP);
  const uint64_t frame = static_cast<uint64_t>(grids) * SLOT_LEN_RESET * (PRESCALE_RESET + 1);
  if (!h.wait_until([](Harness& hh) { return !hh.model().swap_pending(); }, frame + 4))
    h.fail("no swap at the frame boundary");
  h.clock(2);
  h.expect_eq("one swap: FRONT back to bank 0", 0, h.get(ADDR_STATUS) & STATUS_FRONT);
  h.expect_eq("SWAP cause", CAUSE_SWAP, h.get(ADDR_IRQ_CAUSE) & CAUSE_SWAP);
  for (int k = 0; k < grids; ++k)
    h.expect_eq("FRONT after the swap", content(grids, 1)[static_cast<size_t>(k)],
                h.get(front_addr(k)));
  h.report(failures, notes);
}

// Scanner disabled: the swap follows one edge after the command's accepting edge; the SWAP
// cause sets at that edge and irq_o rises one clock later.
PVFD_TEST(swap_while_disabled) {
  Harness h(grids, SEED_BIRCH, "swap_while_disabled");
  h.set(ADDR_IRQ_EN, CAUSE_SWAP);
  uint64_t irq_seen = 0;
  h.add_cycle_hook([&irq_seen](Harness& hh) {
    if (irq_seen == 0 && hh.dut().irq_o) irq_seen = hh.cycles();
  });
  for (int trial = 0; trial < 4; ++trial) {
    std::vector<uint32_t> entries = content(grids, static_cast<unsigned>(trial % 2));
    for (int k = 0; k < grids; ++k) h.set(back_addr(k), entries[static_cast<size_t>(k)]);
    irq_seen = 0;
    h.set_max_gap(0);
    h.set(ADDR_COMMAND, COMMAND_SWAP);
    const uint64_t accept = h.last_accept_edge();
    h.set_max_gap(2);
    h.run_to(accept + 4);
    h.expect_eq("irq_o first high (clock after the accepting edge + 2)", accept + 2, irq_seen);
    h.expect_eq("SWAP cause", CAUSE_SWAP, h.get(ADDR_IRQ_CAUSE));
    h.expect_eq("STATUS.FRONT", trial % 2 == 0 ? STATUS_FRONT : 0,
        h.get(ADDR_STATUS) & STATUS_FRONT);
    for (int k = 0; k < grids; ++k)
      h.expect_eq("FRONT", entries[static_cast<size_t>(k)], h.get(front_addr(k)));
    h.set(ADDR_IRQ_CAUSE, CAUSE_SWAP);
    h.clock(2);
    if (h.dut().irq_o) h.fail("irq_o still high after the clear");
  }
  h.report(failures, notes);
}

}  // namespace pvfd_tb
