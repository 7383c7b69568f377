// Random access streams on named seeds: memory halves, CSRs, commands, injection, refused and
// partial accesses, planted single and double errors, power-fail warnings and resets at
// random clocks (held transfers across them), all checked against the model at every clock.
#include "kam_support.h"

namespace pkam_tb {

namespace {
constexpr unsigned OPERATIONS = 4000;
constexpr unsigned PERCENT = 100;
constexpr uint32_t SMALL_INTERVAL = 9;
constexpr uint32_t SMALL_GRACE = 80;
constexpr unsigned LOCKED_OPERATIONS_MAX = 60;

struct Stats {
  unsigned commits = 0, reads = 0, refused = 0, flips = 0, warnings = 0, resets = 0, locks = 0,
           lost = 0, scrubs = 0, clears = 0;
};

uint32_t random_csr_write(Harness& h, uint32_t& addr) {
  const unsigned pick = static_cast<unsigned>(h.rng() % 8);
  const uint32_t noise = static_cast<uint32_t>(h.rng());
  switch (pick) {
    case 0: addr = ADDR_IRQ_EN; return noise;
    case 1: addr = ADDR_IRQ_CAUSE; return noise;
    case 2: addr = ADDR_SCRUB; return static_cast<uint32_t>(h.rng() % SMALL_INTERVAL);
    case 3: addr = ADDR_GRACE; return static_cast<uint32_t>(h.rng() % SMALL_GRACE);
    case 4: addr = ADDR_INJECT; {
      const unsigned bit0 = static_cast<unsigned>(h.rng() % (CODE_BITS + 2));
      const unsigned bit1 = static_cast<unsigned>(h.rng() % (CODE_BITS + 2));
      return inject_word(bit0, bit1, h.rng() % 2, h.rng() % 2);
    }
    case 5: addr = ADDR_COMMAND; return static_cast<uint32_t>(h.rng() % 4);
    case 6: addr = ADDR_STATUS; return noise;
    default: addr = ADDR_COUNTS; return noise;
  }
}

void stream(Harness& h, Stats& stats) {
  const unsigned words = static_cast<unsigned>(h.words());
  unsigned locked_ops = 0;
  for (unsigned op = 0; op < OPERATIONS; ++op) {
    h.set_max_gap(static_cast<int>(h.rng() % 4));
    const unsigned roll = static_cast<unsigned>(h.rng() % PERCENT);
    const unsigned k = static_cast<unsigned>(h.rng() % words);
    const KamModel& model = h.model();
    if (roll < 28) {
      // A write half: mostly the high half of the staged word, else a low half.
      const bool high = h.rng() % 2;
      const unsigned word = high && model.staged() && h.rng() % 4 ? (model.status_word() >> STATUS_STAGED_WORD_LSB) & STATUS_STAGED_WORD_MASK : k;
      const bool ack = h.write(high ? high_addr(word) : low_addr(word), static_cast<uint32_t>(h.rng()));
      stats.commits += ack && high;
      stats.refused += !ack;
    } else if (roll < 52) {
      uint32_t value = 0;
      const bool ack = h.read(h.rng() % 2 ? high_addr(k) : low_addr(k), value);
      stats.reads += ack;
      stats.refused += !ack;
    } else if (roll < 62) {
      uint32_t value = 0;
      h.read(ADDR_CSR_FIRST + 4 * static_cast<uint32_t>(h.rng() % 8), value, static_cast<unsigned>(h.rng()));
    } else if (roll < 74) {
      uint32_t addr = 0;
      const uint32_t data = random_csr_write(h, addr);
      const bool ack = h.write(addr, data);
      stats.clears += ack && addr == ADDR_COMMAND && (data & COMMAND_CLEAR);
      stats.refused += !ack;
    } else if (roll < 80) {
      // Partial selects and unmapped or out-of-range addresses.
      const uint32_t addr = h.rng() % 2 ? static_cast<uint32_t>(h.rng()) & ADDR_WINDOW_MASK & ~3u
                                        : low_addr(k) | (h.rng() % 2 ? MEM_HALF_BIT : 0);
      const unsigned sel = static_cast<unsigned>(h.rng() % 16);
      uint32_t value = 0;
      const bool ack = h.rng() % 2 ? h.write(addr, static_cast<uint32_t>(h.rng()), sel) : h.read(addr, value, sel);
      stats.refused += !ack;
    } else if (roll < 86) {
      const unsigned entry = static_cast<unsigned>(h.rng() % (words + 1));
      h.flip(entry, static_cast<unsigned>(h.rng() % CODE_BITS));
      if (h.rng() % 5 == 0) h.flip(entry, static_cast<unsigned>(h.rng() % CODE_BITS));
      ++stats.flips;
    } else if (roll < 88) {
      h.set_pwr_fail(!h.dut_pwr_fail());
      stats.warnings += h.dut_pwr_fail();
    } else if (roll < 90) {
      // A reset at a random clock, sometimes with a transfer held across it.
      const bool cold = h.rng() % 4 == 0;
      const bool held = h.rng() % 2;
      if (held) h.begin_transfer(h.rng() % 2, low_addr(k), static_cast<uint32_t>(h.rng()));
      h.clock(static_cast<int>(h.rng() % 3));
      h.drive_resets(cold, !cold || h.rng() % 2);
      h.clock(1 + static_cast<int>(h.rng() % 3));
      h.drive_resets(false, false);
      if (h.rng() % 2) h.set_pwr_fail(false);
      if (held) h.finish_transfer();
      ++stats.resets;
    } else {
      h.clock(1 + static_cast<int>(h.rng() % 24));
    }
    if (model.events().lock_set || model.state() == CtlState::LOCKED) ++locked_ops;
    if (locked_ops > LOCKED_OPERATIONS_MAX) {
      h.set_pwr_fail(false);
      h.warm_reset(1 + static_cast<int>(h.rng() % 3));
      locked_ops = 0;
      ++stats.locks;
      ++stats.resets;
    }
    stats.lost += model.events().lost_set;
    stats.scrubs += model.events().scrub;
  }
}
}  // namespace

PKAM_TEST(random_streams) {
  const uint64_t seeds[] = {SEED_FORGE, SEED_HEARTH, SEED_OBSIDIAN};
  const char* names[] = {"forge", "hearth", "obsidian"};
  for (size_t i = 0; i < 3; ++i) {
    Harness h(words, seeds[i], std::string("random_streams.") + names[i],
              i == 1 ? Start::WARM : Start::COLD);
    Stats stats;
    stream(h, stats);
    if (stats.commits == 0 || stats.reads == 0 || stats.refused == 0 || stats.resets == 0)
      h.fail("stream missed a kind of access");
    h.note(std::string(names[i]) + ":commits=" + std::to_string(stats.commits) +
           ",reads=" + std::to_string(stats.reads) + ",refused=" + std::to_string(stats.refused) +
           ",flips=" + std::to_string(stats.flips) + ",resets=" + std::to_string(stats.resets) +
           ",locks=" + std::to_string(stats.locks) + ",clears=" + std::to_string(stats.clears) +
           ",cycles=" + std::to_string(h.cycles()));
    h.report(failures, notes);
  }
}

}  // namespace pkam_tb
