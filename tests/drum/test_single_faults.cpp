// Random operation with one plant fault at a time, each a set number of revolutions after the
// last: missing, extra, early and late timing marks and spurious, missing, early and late reset
// pulses (a reset pulse moved for one revolution), with the worked interval pair, the widest
// pair START takes, and that pair with STALL_TIME at or below MAX_INTERVAL. Every attempt that
// reports LINE_DONE is checked on the plant; every line cut off is followed to its re-strike.
#include <cmath>
#include <cstdio>

#include "drum_support.h"

namespace pdrum_tb {

namespace {

constexpr uint64_t SEED_CAM = 0xCA3A201;
constexpr uint64_t SEED_PAWL = 0x9A3B202;
constexpr uint64_t SEED_DETENT = 0xDE7E203;

constexpr uint64_t LINES_PER_SEED = 300;
constexpr double MISALIGN_LIMIT = 0.3;  // marks, as check_strikes allows

enum PairKind { WORKED, WIDEST, STALL_FIRST, PAIR_KINDS };
const char* const PAIR_NAMES[PAIR_KINDS] = {"worked", "widest", "stall_first"};

enum FaultKind {
  MISSING_MARK,
  EXTRA_MARK,
  EARLY_MARK,
  LATE_MARK,
  MISSING_RESET,
  SPURIOUS_RESET,
  EARLY_RESET,
  LATE_RESET,
  FAULT_KINDS
};
const char* const FAULT_NAMES[FAULT_KINDS] = {"missing_mark",  "extra_mark",     "early_mark",
                                              "late_mark",     "missing_reset",  "spurious_reset",
                                              "early_reset",   "late_reset"};

struct FaultRun {
  Settings settings;
  PlantConfig plant;
  PairKind pair = WORKED;
};

// Settings and a drum to match, from the stream, as random_lines draws them; the interval pair
// as the chapter works it out, or widened to 2 * MIN_INTERVAL - 1.
FaultRun draw_run(Harness& h, int columns, PairKind pair) {
  FaultRun run;
  run.pair = pair;
  const RandomDrum drum = draw_random_drum(h, columns);
  run.settings = drum.settings;
  run.plant = drum.plant;
  Settings& s = run.settings;
  PlantConfig& p = run.plant;
  p.rp_high = 0.2;
  p.rp_lead = 0.3;
  // A stall at or below MAX_INTERVAL leaves no room for the slow intervals of a spin-up.
  p.spinup_clocks = pair == STALL_FIRST ? 0.0 : static_cast<double>(h.rng() % 100);
  if (pair != WORKED) s.max_interval = 2 * s.min_interval - 1;
  if (pair == STALL_FIRST) {
    // Above the longest wait for a real timing pulse (a mark's travel from motor start with
    // its jitter, the synchronizer and the filter's N + 1) and at or below MAX_INTERVAL: a
    // missing or late mark stops the drum by the stall before the gap check can see it.
    const uint32_t lowest = drum.period + drum.jitter + s.tp_width + 4;
    s.stall_time = lowest + static_cast<uint32_t>(h.rng() % (s.max_interval - lowest + 1));
  }
  return run;
}

std::vector<uint32_t> random_line(Harness& h, int columns, uint32_t positions) {
  std::vector<uint32_t> line;
  for (int k = 0; k < columns; ++k)
    line.push_back(h.rng() % 100 >= 30 ? entry_print(static_cast<unsigned>(h.rng() % positions))
                                       : ENTRY_NO_PRINT);
  return line;
}

// One fault at least two marks ahead of the drum. Returns the drum angle at which the fault is
// over, from which the next one is spaced.
double inject(Harness& h, FaultKind kind, const FaultRun& run) {
  DrumPlant& plant = h.plant();
  const double marks = run.settings.positions, lead = run.plant.rp_lead;
  const double ahead = plant.angle() + 2.0;
  const int64_t mark = static_cast<int64_t>(std::ceil(ahead)) + static_cast<int64_t>(h.rng() % 4);
  const double at_mark = static_cast<double>(mark);
  // The first revolution whose reset mark starts at least two marks ahead.
  const int64_t rev = static_cast<int64_t>(std::ceil((ahead + lead) / marks));
  const double reset_at = static_cast<double>(rev) * marks - lead;
  const double fraction = static_cast<double>(h.rng() % 1000) / 1000.0;
  switch (kind) {
    case MISSING_MARK:
      plant.drop_mark(mark);
      return at_mark;
    case EXTRA_MARK: {
      // From just after the mark's pulse to overlapping the next mark's: caught itself in the
      // first part of the interval, by the next real pulse in the second, merged at the end.
      const double at = at_mark + 0.3 + 0.68 * fraction;
      plant.extra_mark(at);
      return at_mark + 1.0;
    }
    case EARLY_MARK:
      plant.shift_mark(mark, -(0.2 + 0.29 * fraction));
      return at_mark;
    case LATE_MARK:
      plant.shift_mark(mark, 0.2 + 0.29 * fraction);
      return at_mark + 0.5;
    case MISSING_RESET:
      plant.drop_reset(rev);
      return reset_at;
    case SPURIOUS_RESET: {
      const double at = ahead + marks * fraction;
      plant.extra_reset(at);
      return at;
    }
    case EARLY_RESET:
      // Early by 0.5 .. 1.6 marks: still after the last position's mark (no fault), in its
      // clock, or before it (COUNT).
      plant.move_reset(rev, -(0.5 + 1.1 * fraction));
      return reset_at;
    default: {
      // Late by 0.1 .. 1.2 marks: still before position 0's mark (no fault), in its clock, or
      // after it (EXTRA there).
      const double late = 0.1 + 1.1 * fraction;
      plant.move_reset(rev, late);
      return reset_at + late;
    }
  }
}

// Distance of a strike from the centre of the character it was meant for, in marks.
double distance_from(const Strike& strike, const PlantConfig& plant, uint32_t entry) {
  const double marks = plant.marks;
  double off = std::fmod(strike.angle - plant.strike_offset - (entry & ENTRY_POS_MASK), marks);
  if (off > marks / 2) off -= marks;
  if (off < -marks / 2) off += marks;
  return off;
}

struct SeedPlan {
  const char* name;
  uint64_t seed;
  double revolutions_apart;  // the least drum travel from one fault to the next
};

}  // namespace

PDRUM_TEST(random_single_faults) {
  const SeedPlan plans[] = {
      {"cam", SEED_CAM, 3.0}, {"pawl", SEED_PAWL, 1.5}, {"detent", SEED_DETENT, 1.05}};
  for (const SeedPlan& plan : plans) {
    Harness h(columns, plan.seed, std::string("random_single_faults/") + plan.name);
    FaultRun run;
    uint64_t checked = 0, cuts = 0, restruck = 0, recut = 0, abandoned = 0, offchar_cuts = 0;
    uint64_t lines_per_pair[PAIR_KINDS] = {0, 0, 0}, runs_per_pair[PAIR_KINDS] = {0, 0, 0};
    uint64_t injected[FAULT_KINDS] = {0};
    // The farthest a cut attempt's strike landed from its character, in clocks of drum travel
    // over MAX_INTERVAL - MIN_INTERVAL, the chapter's bound.
    double worst_cut_offset = 0.0;
    // The attempt in progress (strikes after its line_start) and the line cut off, if any.
    size_t attempt_first = 0;
    bool cut_open = false, restrike_started = false;
    unsigned cut_bank = 0;
    std::vector<uint32_t> cut_entries;
    auto bank_entries = [](Harness& hh, unsigned bank) {
      std::vector<uint32_t> entries;
      for (int k = 0; k < hh.columns(); ++k)
        entries.push_back(hh.model().entry(bank, static_cast<unsigned>(k)));
      return entries;
    };
    h.add_cycle_hook([&](Harness& hh) {
      const EdgeEvents& ev = hh.model().last_events();
      const auto& strikes = hh.plant().strikes();
      if (ev.line_abort && ev.sync_err && !ev.stop) {
        // A cut: its strikes stay on the paper and may be off their characters, by no more
        // than MAX_INTERVAL - MIN_INTERVAL clocks of drum travel; the line must be struck
        // again whole unless a stop abandons it.
        cut_bank = hh.model().print_bank();
        cut_entries = bank_entries(hh, cut_bank);
        const double spread = run.settings.max_interval - run.settings.min_interval;
        bool off = false;
        for (size_t i = attempt_first; i < strikes.size(); ++i) {
          const Strike& strike = strikes[i];
          const double distance =
              distance_from(strike, run.plant, cut_entries[static_cast<size_t>(strike.column)]);
          off |= std::fabs(distance) > MISALIGN_LIMIT;
          const double ratio = std::fabs(distance) * run.plant.period / spread;
          worst_cut_offset = std::fmax(worst_cut_offset, ratio);
          if (ratio > 1.0)
            hh.fail("cut attempt: column " + std::to_string(strike.column) + " at clock " +
                    std::to_string(strike.on_clock) + " " +
                    std::to_string(distance * run.plant.period) +
                    " clocks of travel off its character, over MAX_INTERVAL - MIN_INTERVAL");
        }
        ++cuts;
        offchar_cuts += off;
        recut += cut_open;  // a re-strike cut off again: the same line, still to be struck whole
        cut_open = true;
        restrike_started = false;
      }
      if (ev.flush && cut_open) {
        ++abandoned;
        cut_open = false;
      }
      if (ev.line_start) {
        attempt_first = strikes.size();
        restrike_started = cut_open;
      }
      if (ev.line_done) {
        const unsigned bank = hh.model().print_bank();
        const std::vector<uint32_t> entries = bank_entries(hh, bank);
        check_strikes(hh, entries, attempt_first, true,
                      std::string(PAIR_NAMES[run.pair]) + " line " + std::to_string(checked));
        if (cut_open) {
          if (!restrike_started) hh.fail("LINE_DONE for an attempt cut off by a SYNC fault");
          if (bank != cut_bank || entries != cut_entries)
            hh.fail("LINE_DONE for bank " + std::to_string(bank) + " while the line cut off in " +
                    "bank " + std::to_string(cut_bank) + " was not struck again");
          ++restruck;
          cut_open = false;
        }
        ++checked;
        ++lines_per_pair[run.pair];
      }
    });
    double spaced_from = -1e9;  // drum angle at which the last fault was over
    unsigned run_count = 0;
    auto new_run = [&]() {
      // Each pair kind in turn, so that every seed runs all three.
      run = draw_run(h, columns, static_cast<PairKind>(run_count++ % PAIR_KINDS));
      ++runs_per_pair[run.pair];
      // Faults placed for the last run's drum would land elsewhere on the new one.
      h.plant().clear_faults();
      h.plant().reconfigure(run.plant);
      h.configure(run.settings);
      h.set(ADDR_IRQ_EN, h.rng() & CAUSE_MASK);
      spaced_from = -1e9;
    };
    new_run();
    h.start();
    uint64_t stops = 0;
    const uint64_t limit = h.cycles() + 3000000;
    while (checked < LINES_PER_SEED && h.cycles() < limit && !h.failed()) {
      h.clock(1 + static_cast<int>(h.rng() % 48));
      const DrumModel& m = h.model();
      for (unsigned bank = 0; bank < NUM_BANKS; ++bank) {
        if (m.bank_role(bank) != BANK_FREE || h.rng() % 3 != 0) continue;
        h.load_line(bank, random_line(h, columns, run.settings.positions), h.rng() & 1);
        h.write(ADDR_COMMAND, cmd_queue(bank));  // refused at a stop edge: the model says so
      }
      if (!m.running()) {
        // Stopped by a stall or a STOP: the next pair kind once both banks are free.
        if (m.bank_role(0) == BANK_FREE && m.bank_role(1) == BANK_FREE) new_run();
        h.write(ADDR_IRQ_CAUSE, CAUSE_MASK);
        h.write(ADDR_COMMAND, CMD_START);
        continue;
      }
      const uint64_t dice = h.rng() % 1000;
      const double marks = run.settings.positions;
      if (dice < 3) {
        h.write(ADDR_COMMAND, CMD_STOP);
        ++stops;
      } else if (dice < 40 && m.state() >= SEQ_SPINUP &&
                 // One fault at a time: the chapter's guarantee is for one fault in an interval.
                 h.plant().angle() > spaced_from + plan.revolutions_apart * marks) {
        const FaultKind kind = static_cast<FaultKind>(h.rng() % FAULT_KINDS);
        spaced_from = inject(h, kind, run);
        ++injected[kind];
      }
    }
    if (checked < LINES_PER_SEED)
      h.fail("only " + std::to_string(checked) + " lines completed in the clock limit");
    // The last line cut off is followed to its re-strike's LINE_DONE or a stop.
    if (!h.failed() && cut_open &&
        !h.wait_until([&](Harness&) { return !cut_open; },
                      static_cast<uint64_t>(40.0 * run.settings.positions * run.plant.period)))
      h.fail("the last line cut off was not struck again");
    for (int pair = 0; pair < PAIR_KINDS; ++pair)
      if (lines_per_pair[pair] == 0)
        h.fail(std::string("no line completed with the ") + PAIR_NAMES[pair] + " pair");
    for (int kind = 0; kind < FAULT_KINDS; ++kind)
      if (injected[kind] == 0) h.fail(std::string("no ") + FAULT_NAMES[kind] + " injected");
    // Figures: lines and runs per pair kind, faults per kind in FAULT_NAMES order, SYNC
    // faults per reported kind, and what became of the lines cut off.
    auto count = [](uint64_t value) { return std::to_string(value); };
    auto per = [&count](const uint64_t* values, int size) {
      std::string text;
      for (int i = 0; i < size; ++i) text += (i ? "/" : "") + count(values[i]);
      return text;
    };
    const EventCounts& n = h.counts();
    char apart[16], offset[16];
    std::snprintf(apart, sizeof apart, "%.2f", plan.revolutions_apart);
    std::snprintf(offset, sizeof offset, "%.2f", worst_cut_offset);
    const std::string figure =
        std::string(plan.name) + ":apart=" + apart + ",lines=" + per(lines_per_pair, PAIR_KINDS) +
        ",runs=" + per(runs_per_pair, PAIR_KINDS) + ",faults=" + per(injected, FAULT_KINDS) +
        ",sync=" + count(n.sync_err) + ",count/extra/short/long=" + per(n.sync_kind + 1, 4) +
        ",cuts=" + count(cuts) + ",restruck=" + count(restruck) + ",recut=" +
        count(recut) + ",abandoned=" + count(abandoned) + ",offchar_cuts=" +
        count(offchar_cuts) + ",cut_offset_max=" + offset + ",stalls=" + count(n.stall) +
        ",stops=" + count(stops) + ",clocks=" + count(h.cycles());
    h.note(figure);
    h.clear_cycle_hooks();
    h.report(failures, notes);
  }
}

}  // namespace pdrum_tb
