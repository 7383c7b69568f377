// Scrubber: off at 0, scrub edges X + n*I + 1 for I = 1, 2 and a random interval (seen as the
// edge a planted error is corrected), pointer wrap over WORDS + 1 entries, counts and causes,
// a host access delaying a scrub by one clock, a SCRUB write restarting, stopped in LOCKED.
#include <memory>

#include "kam_support.h"

namespace pkam_tb {

namespace {
constexpr uint32_t RANDOM_INTERVAL_SPAN = 37;
constexpr int OFF_WAIT = 300;

// Watches every entry at every clock from now on: an entry that turns clean records the edge
// and the entry (the scrub or read that corrected it).
struct Fix {
  uint64_t edge;
  unsigned entry;
};
struct Watch {
  std::vector<bool> clean;
  std::vector<Fix> fixes;
};

std::shared_ptr<Watch> watch(Harness& h) {
  auto state = std::make_shared<Watch>();
  state->clean.assign(static_cast<size_t>(h.words()) + 1, true);
  h.add_cycle_hook([state](Harness& hh) {
    for (unsigned e = 0; e < state->clean.size(); ++e) {
      const bool clean = decode(hh.entry(e)).verdict == Verdict::CLEAN;
      if (clean && !state->clean[e]) state->fixes.push_back({hh.cycles(), e});
      state->clean[e] = clean;
    }
  });
  return state;
}

// Plants one single-bit error in every entry, on its corrected (or re-encoded) contents.
void plant_all(Harness& h, Watch& seen) {
  for (unsigned e = 0; e <= static_cast<unsigned>(h.words()); ++e) {
    const Decoded now = decode(h.entry(e));
    const Code base = now.verdict == Verdict::UNCORR ? encode(now.code.data) : now.code;
    h.plant(e, base.flipped(static_cast<unsigned>(h.rng() % CODE_BITS)));
    seen.clean[e] = false;
  }
  seen.fixes.clear();
}
}  // namespace

PKAM_TEST(scrub_timing) {
  Harness h(words, SEED_NICKEL, "scrub_timing");
  h.wait_ready();
  h.set_max_gap(0);
  fill_words(h);
  const std::shared_ptr<Watch> seen = watch(h);
  const unsigned entries = static_cast<unsigned>(words) + 1;
  // Off at 0.
  plant_all(h, *seen);
  h.clock(OFF_WAIT);
  if (!seen->fixes.empty()) h.fail("scrub with INTERVAL 0");
  const uint32_t random_interval = 3 + static_cast<uint32_t>(h.rng() % RANDOM_INTERVAL_SPAN);
  const uint32_t intervals[] = {1, 2, random_interval};
  uint64_t round = 0;
  for (uint32_t interval : intervals) {
    const std::string what = "I=" + std::to_string(interval);
    h.set(ADDR_COMMAND, COMMAND_COUNT_CLEAR);
    const unsigned ptr = (h.status() >> STATUS_SCRUB_PTR_LSB) & STATUS_SCRUB_PTR_MASK;
    h.set(ADDR_SCRUB, interval);
    const uint64_t start = h.last_accept_edge();
    h.run_to(start + entries * interval + 2);
    h.set(ADDR_SCRUB, 0);
    h.expect_eq(what + " scrubs", entries, seen->fixes.size());
    for (size_t n = 0; n < seen->fixes.size(); ++n) {
      const bool edge_ok = h.expect_eq(what + " scrub " + std::to_string(n + 1) + " edge",
                                       start + (n + 1) * interval + 1, seen->fixes[n].edge);
      // The pointer walks every entry, the signature included, and wraps.
      const bool entry_ok = h.expect_eq(what + " scrub " + std::to_string(n + 1) + " entry",
                                        (ptr + n) % entries, seen->fixes[n].entry);
      if (!edge_ok || !entry_ok) break;
    }
    if (!seen->fixes.empty()) round = seen->fixes.back().edge - start;
    const uint32_t counts = h.get(ADDR_COUNTS);
    h.expect_eq(what + " SCRUB_CORR", entries, (counts >> (2 * COUNTER_W)) & COUNTER_MAX);
    h.expect_eq(what + " SCRUB_CORRECTED", cause_bit(CAUSE_SCRUB_CORRECTED),
                h.get(ADDR_IRQ_CAUSE) & cause_bit(CAUSE_SCRUB_CORRECTED));
    h.set(ADDR_IRQ_CAUSE, CAUSE_MASK);
    plant_all(h, *seen);
  }
  h.note("scrub_round_clocks=" + std::to_string(round) + "@I=" + std::to_string(random_interval));
  h.report(failures, notes);
}

// Host access in the scrub's clock moves it one clock; a SCRUB write restarts the interval;
// an uncorrectable entry counts with its cause; no scrub in LOCKED.
PKAM_TEST(scrub_rules) {
  Harness h(words, SEED_OBSIDIAN, "scrub_rules");
  h.wait_ready();
  h.set_max_gap(0);
  const std::shared_ptr<Watch> seen = watch(h);
  const uint32_t interval = 6;
  plant_all(h, *seen);
  h.set(ADDR_SCRUB, interval);
  const uint64_t start = h.last_accept_edge();
  // The first scrub wants the clock that ends at start + I + 1: a memory read of entry 1
  // there corrects entry 1 at that edge, and the scrub of entry 0 lands one clock later.
  h.run_to(start + interval);
  h.get(low_addr(1));
  h.expect_eq("read accepted in the scrub's clock", start + interval + 1, h.last_accept_edge());
  // The scrub at start + 2I + 1 finds entry 1 clean; the one after it corrects entry 2.
  h.run_to(start + 3 * interval + 2);
  if (seen->fixes.size() >= 3) {
    h.expect_eq("host read's write-back edge", start + interval + 1, seen->fixes[0].edge);
    h.expect_eq("delayed scrub edge", start + interval + 2, seen->fixes[1].edge);
    h.expect_eq("delayed scrub entry", 0, seen->fixes[1].entry);
    h.expect_eq("scrubs back on the grid", start + 3 * interval + 1, seen->fixes[2].edge);
    h.expect_eq("third scrub entry", 2, seen->fixes[2].entry);
  } else {
    h.fail("scrubs missing after a host access");
  }
  // Restart: a SCRUB write in the middle of an interval.
  h.set(ADDR_SCRUB, 0);
  plant_all(h, *seen);
  h.set(ADDR_SCRUB, interval);
  h.clock(3);
  h.set(ADDR_SCRUB, interval);
  const uint64_t restart = h.last_accept_edge();
  h.run_to(restart + interval + 2);
  h.expect_eq("scrub after a restart", restart + interval + 1,
              seen->fixes.empty() ? 0 : seen->fixes[0].edge);
  // Uncorrectable entries: counted with their cause, left as they are.
  h.set(ADDR_SCRUB, 0);
  h.set(ADDR_COMMAND, COMMAND_COUNT_CLEAR);
  h.set(ADDR_IRQ_CAUSE, CAUSE_MASK);
  for (unsigned e = 0; e <= static_cast<unsigned>(words); ++e)
    h.plant(e, encode(h.rng()).flipped(1).flipped(2));
  h.set(ADDR_SCRUB, 1);
  h.clock(4 * words);
  h.set(ADDR_SCRUB, 0);
  const uint32_t uncorr = h.get(ADDR_COUNTS) >> (3 * COUNTER_W);
  if (uncorr < static_cast<uint32_t>(words) + 1) h.fail("uncorrectable scrubs not all counted");
  h.expect_eq("SCRUB_UNCORRECTABLE only", cause_bit(CAUSE_SCRUB_UNCORRECTABLE), h.get(ADDR_IRQ_CAUSE));
  // LOCKED: the scrubber stops.
  h.set(ADDR_GRACE, 0);
  plant_all(h, *seen);
  h.set_pwr_fail(true);
  h.clock(4);
  h.set(ADDR_SCRUB, 1);
  h.clock(4 * words);
  if (!seen->fixes.empty()) h.fail("scrub in LOCKED");
  h.set_pwr_fail(false);
  h.report(failures, notes);
}

}  // namespace pkam_tb
