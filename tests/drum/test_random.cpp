// Random lines and drum speeds on named seeds: positions per revolution, speed, jitter,
// bounce shorter than the filter, spin-up, MAX_SIMUL, DELAY, ON_TIME and feed drawn from the
// seed; every output checked against the model in every clock, every line's strikes checked
// on the plant, and the lines per revolution measured.
#include <cstdio>

#include "drum_support.h"

namespace pdrum_tb {

PDRUM_TEST(random_lines) {
  struct Named {
    const char* name;
    uint64_t seed;
  };
  const Named seeds[] = {{"carbon", SEED_CARBON}, {"journal", SEED_JOURNAL}, {"kestrel", SEED_KESTREL}};
  for (const Named& named : seeds) {
    Harness h(columns, named.seed, std::string("random_lines/") + named.name);
    Settings s;
    s.positions = 4 + static_cast<uint32_t>(h.rng() % 13);
    const uint32_t period = 24 + static_cast<uint32_t>(h.rng() % 73);
    s.tp_width = s.rp_width = 2 + static_cast<uint32_t>(h.rng() % std::min<uint32_t>(6, period / 8));
    s.max_simul = 1 + static_cast<uint32_t>(h.rng() % static_cast<uint64_t>(columns + 2));
    s.delay = 3 + static_cast<uint32_t>(h.rng() % (2 * period));
    s.on_time = 1 + static_cast<uint32_t>(h.rng() % period);
    s.feed_time = 1 + static_cast<uint32_t>(h.rng() % (4 * period));
    s.spinup_time = 100 + static_cast<uint32_t>(h.rng() % 200);
    s.stall_time = 20 * period + 400;
    s.idle_time = 5000;
    PlantConfig p;
    p.marks = static_cast<int>(s.positions);
    p.period = period;
    p.jitter = static_cast<double>(h.rng() % 16) / 10.0;
    p.bounce_clocks = static_cast<int>(h.rng() % s.tp_width);
    p.spinup_clocks = static_cast<double>(h.rng() % 100);
    p.strike_offset = strike_offset_for(s, period);
    p.start_angle = static_cast<double>(h.rng() % 1000) / 100.0;
    h.plant().reconfigure(p);
    h.configure(s);
    std::vector<size_t> starts;
    std::vector<double> start_angles;
    h.add_cycle_hook([&starts, &start_angles](Harness& hh) {
      if (!hh.model().last_events().line_start) return;
      starts.push_back(hh.plant().strikes().size());
      start_angles.push_back(hh.plant().angle());
    });
    constexpr int LINES = 6;
    std::vector<std::vector<uint32_t>> lines;
    for (int n = 0; n < LINES; ++n) {
      std::vector<uint32_t> line;
      for (int k = 0; k < columns; ++k)
        line.push_back(h.rng() % 10 < 7 ? entry_print(static_cast<unsigned>(h.rng() % s.positions))
                                        : ENTRY_NO_PRINT);
      lines.push_back(line);
    }
    const uint64_t rev_clocks = static_cast<uint64_t>(period) * s.positions;
    const uint64_t line_bound = (static_cast<uint64_t>(columns) / s.max_simul + 4) * rev_clocks +
                                s.feed_time + s.delay + s.on_time;
    h.load_line(0, lines[0], h.rng() & 1);
    h.set(ADDR_COMMAND, cmd_queue(0) | CMD_START);
    for (int n = 1; n < LINES; ++n) {
      const unsigned bank = static_cast<unsigned>(n & 1);
      if (!h.wait_until([bank](Harness& hh) { return hh.model().bank_role(bank) == BANK_FREE; },
                        2 * line_bound + s.spinup_time)) {
        h.fail("bank " + std::to_string(bank) + " not free for line " + std::to_string(n));
        break;
      }
      h.clock(static_cast<int>(h.rng() % 64));
      h.load_line(bank, lines[static_cast<size_t>(n)], h.rng() & 1);
      h.queue(bank);
    }
    wait_lines(h, LINES, LINES * line_bound + s.spinup_time);
    h.clock(2);
    if (starts.size() != LINES) h.fail("line starts " + std::to_string(starts.size()));
    const auto& all = h.plant().strikes();
    for (size_t n = 0; n < starts.size() && n < lines.size(); ++n) {
      const size_t end = n + 1 < starts.size() ? starts[n + 1] : all.size();
      std::vector<int> seen(static_cast<size_t>(columns), 0);
      for (size_t i = starts[n]; i < end; ++i) {
        const Strike& strike = all[i];
        ++seen[static_cast<size_t>(strike.column)];
        const uint32_t entry = lines[n][static_cast<size_t>(strike.column)];
        if (!(entry & ENTRY_PRINT) || static_cast<uint32_t>(strike.character) != (entry & ENTRY_POS_MASK) ||
            strike.misalign > 0.3 || strike.misalign < -0.3 || strike.on_clocks != s.on_time)
          h.fail("line " + std::to_string(n) + " column " + std::to_string(strike.column) +
                 ": character " + std::to_string(strike.character) + " off " +
                 std::to_string(strike.misalign) + " for " + std::to_string(strike.on_clocks) +
                 " clocks");
      }
      for (int k = 0; k < columns; ++k) {
        const int wanted = (lines[n][static_cast<size_t>(k)] & ENTRY_PRINT) ? 1 : 0;
        if (seen[static_cast<size_t>(k)] != wanted)
          h.fail("line " + std::to_string(n) + " column " + std::to_string(k) + " struck " +
                 std::to_string(seen[static_cast<size_t>(k)]) + " times");
      }
    }
    // Lines per revolution: line starts over the revolutions between the first and the last.
    const double revolutions =
        start_angles.size() >= 2 ? (start_angles.back() - start_angles.front()) / s.positions : 0.0;
    char figure[160];
    std::snprintf(figure, sizeof figure, "%s:P=%u,period=%u,N=%u,MAX_SIMUL=%u,lines_per_rev=%.2f",
                  named.name, s.positions, period, s.tp_width, s.max_simul,
                  revolutions > 0.0 ? (start_angles.size() - 1) / revolutions : 0.0);
    h.note(figure);
    h.report(failures, notes);
  }
}

}  // namespace pdrum_tb
