// Random operation on named seeds: at least 300 lines per seed, loaded and queued at random
// clocks into whichever bank is free, with STOPs, STARTs, reconfiguration between runs, resets
// in operation, and plant faults at random clocks (extra, early, late and missing timing
// marks, missing reset marks, jams). Every output is compared with the model in every clock
// (the harness does that); every line that ends with LINE_DONE has its strikes checked on the
// plant: each PRINT column once, on its character, ON_TIME long, N + 1 + DELAY after its mark.
#include <cmath>
#include <cstdio>

#include "drum_support.h"

namespace pdrum_tb {

namespace {

constexpr uint64_t LINES_PER_SEED = 300;

struct RandomRun {
  Settings settings;
  PlantConfig plant;
  bool widest = false;  // MAX_INTERVAL at 2 * MIN_INTERVAL - 1, the widest pair START takes
};

// Settings and a drum to match, from the stream, in one run of four with MAX_INTERVAL widened
// to the largest value START accepts.
RandomRun draw_run(Harness& h, int columns) {
  RandomRun run;
  const RandomDrum drum = draw_random_drum(h, columns);
  run.settings = drum.settings;
  run.plant = drum.plant;
  run.plant.spinup_clocks = static_cast<double>(h.rng() % 100);
  run.widest = h.rng() % 4 == 0;
  if (run.widest) run.settings.max_interval = 2 * run.settings.min_interval - 1;
  return run;
}

std::vector<uint32_t> random_line(Harness& h, int columns, uint32_t positions) {
  std::vector<uint32_t> line;
  const uint64_t blank_odds = h.rng() % 20 == 0 ? 100 : 30;
  for (int k = 0; k < columns; ++k)
    line.push_back(h.rng() % 100 >= blank_odds ? entry_print(static_cast<unsigned>(h.rng() % positions))
                                               : ENTRY_NO_PRINT);
  return line;
}

}  // namespace

PDRUM_TEST(random_lines) {
  struct Named {
    const char* name;
    uint64_t seed;
  };
  const Named seeds[] = {{"carbon", SEED_CARBON}, {"journal", SEED_JOURNAL}, {"kestrel", SEED_KESTREL}};
  for (const Named& named : seeds) {
    Harness h(columns, named.seed, std::string("random_lines/") + named.name);
    // Every completed line's strikes, checked at its LINE_DONE edge.
    size_t attempt_first = 0;
    uint64_t attempt_start = 0, jam_from = 0, jam_to = 0;
    uint64_t checked = 0, cuts = 0, faults = 0, jammed_lines = 0;
    h.add_cycle_hook([&](Harness& hh) {
      const EdgeEvents& ev = hh.model().last_events();
      if (ev.line_start) {
        attempt_first = hh.plant().strikes().size();
        attempt_start = hh.cycles();
      }
      if (ev.line_abort && ev.sync_err) ++cuts;
      faults += ev.sync_err;
      if (ev.line_done && jam_from != 0 && attempt_start <= jam_to && hh.cycles() >= jam_from) {
        // The drum jammed under this line: its hammers struck a drum at rest, as a real one
        // would until the stall; not a strike on the line's characters to check.
        ++jammed_lines;
      } else if (ev.line_done) {
        std::vector<uint32_t> entries;
        const unsigned bank = hh.model().print_bank();
        for (int k = 0; k < hh.columns(); ++k) entries.push_back(hh.model().entry(bank, static_cast<unsigned>(k)));
        check_strikes(hh, entries, attempt_first, true, "line " + std::to_string(checked));
        ++checked;
      }
    });
    RandomRun run;
    auto new_run = [&]() {
      run = draw_run(h, columns);
      // Faults placed for the last run's drum would land elsewhere on the new one.
      h.plant().clear_faults();
      h.plant().reconfigure(run.plant);
      h.configure(run.settings);
      h.set(ADDR_IRQ_EN, h.rng() & CAUSE_MASK);
    };
    new_run();
    h.start();
    uint64_t stops = 0, stalls = 0, resets = 0, queued = 0, plant_faults = 0, reconfigs = 1;
    const uint64_t limit = h.cycles() + 4000000;
    while (checked < LINES_PER_SEED && h.cycles() < limit && !h.failed()) {
      h.clock(1 + static_cast<int>(h.rng() % 48));
      const DrumModel& m = h.model();
      const uint64_t dice = h.rng() % 1000;
      // Keep the banks busy: a free bank is loaded and queued.
      for (unsigned bank = 0; bank < NUM_BANKS; ++bank) {
        if (m.bank_role(bank) != BANK_FREE || h.rng() % 3 != 0) continue;
        h.load_line(bank, random_line(h, columns, run.settings.positions), h.rng() & 1);
        h.write(ADDR_COMMAND, cmd_queue(bank));  // refused at a stop edge: the model says so
        ++queued;
      }
      if (!m.running()) {
        // Stopped by a stall or a STOP: reconfigure now and then, clear the causes, START.
        if (h.rng() % 3 == 0) {
          h.write(ADDR_COMMAND, CMD_STOP);  // nothing while stopped
          h.clock(static_cast<int>(h.rng() % 200));
          if (h.model().bank_role(0) == BANK_FREE && h.model().bank_role(1) == BANK_FREE) {
            new_run();
            ++reconfigs;
          }
        }
        h.write(ADDR_IRQ_CAUSE, CAUSE_MASK);
        h.write(ADDR_COMMAND, CMD_START);
        continue;
      }
      if (dice < 4) {
        h.write(ADDR_COMMAND, CMD_STOP);
        ++stops;
      } else if (dice < 6) {
        h.plant().jam(true);
        jam_from = h.cycles();
        jam_to = UINT64_MAX;
        h.clock(static_cast<int>(run.settings.stall_time + h.rng() % 400));
        h.plant().jam(false);
        jam_to = h.cycles();
        ++stalls;
      } else if (dice < 7 && h.rng() % 4 == 0) {
        h.reset(1 + static_cast<int>(h.rng() % 3));
        new_run();
        h.start();
        ++resets;
        ++reconfigs;
      } else if (dice < 30 && m.state() >= SEQ_SPINUP) {
        // A plant fault a few marks ahead. Marks that shift the numbering are given only with
        // the worked limits, which find each one, and two in one interval, before a line
        // struck from them ends. With the widest pair two faults in one interval can add up
        // to a legal one (a missing mark next to an early one: 1.65 marks below 2 MIN_INTERVAL
        // - 1), which the chapter's checks do not claim to find.
        const int64_t mark = static_cast<int64_t>(std::floor(h.plant().angle())) + 2 +
                             static_cast<int64_t>(h.rng() % 4);
        const int64_t rev = static_cast<int64_t>(std::floor(h.plant().angle() / run.settings.positions));
        const unsigned kind = static_cast<unsigned>(h.rng() % 5);
        if (kind == 4 || run.widest) {
          h.plant().drop_reset(rev + 1);
        } else if (kind == 0) {
          h.plant().extra_mark(static_cast<double>(mark) + 0.4 + static_cast<double>(h.rng() % 20) / 100.0);
        } else if (kind == 1) {
          h.plant().shift_mark(mark, -0.35);
        } else if (kind == 2) {
          h.plant().shift_mark(mark, 0.35);
        } else {
          h.plant().drop_mark(mark);
        }
        ++plant_faults;
      }
    }
    if (checked < LINES_PER_SEED)
      h.fail("only " + std::to_string(checked) + " lines completed in the clock limit");
    char figure[256];
    std::snprintf(figure, sizeof figure,
                  "%s:lines=%llu,jammed_lines=%llu,queued=%llu,plant_faults=%llu,sync=%llu,cut=%llu,stops=%llu,"
                  "jams=%llu,stalls=%llu,resets=%llu,runs=%llu,clocks=%llu",
                  named.name, static_cast<unsigned long long>(checked),
                  static_cast<unsigned long long>(jammed_lines),
                  static_cast<unsigned long long>(queued), static_cast<unsigned long long>(plant_faults),
                  static_cast<unsigned long long>(faults), static_cast<unsigned long long>(cuts),
                  static_cast<unsigned long long>(stops), static_cast<unsigned long long>(stalls),
                  static_cast<unsigned long long>(h.counts().stall),
                  static_cast<unsigned long long>(resets), static_cast<unsigned long long>(reconfigs),
                  static_cast<unsigned long long>(h.cycles()));
    h.note(figure);
    h.clear_cycle_hooks();
    h.report(failures, notes);
  }
}

}  // namespace pdrum_tb
