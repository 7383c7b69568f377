// Test support for pundit_drum (see drum_support.h).
#include "drum_support.h"

#include <algorithm>
#include <cmath>

namespace pdrum_tb {

namespace {
constexpr double MISALIGN_LIMIT = 0.3;  // marks: half a character less a margin
}

void PortLog::attach(Harness& harness) {
  harness.add_cycle_hook([this](Harness& h) { sample(h.cycles(), h.rtl_outputs()); });
}

static void track(std::vector<Pulse>& pulses, bool now, bool before, uint64_t clock) {
  if (now && !before) pulses.push_back(Pulse{clock, 0});
  if (!now && before && !pulses.empty()) pulses.back().off = clock;
}

void PortLog::sample(uint64_t clock, const PortsOut& out) {
  for (int k = 0; k < 32; ++k)
    track(hammer[k], (out.hammer >> k) & 1u, (before_.hammer >> k) & 1u, clock);
  track(feed, out.feed, before_.feed, clock);
  track(color, out.color, before_.color, clock);
  track(motor, out.motor, before_.motor, clock);
  peak_hammers = std::max<uint32_t>(peak_hammers, static_cast<uint32_t>(popcount(out.hammer)));
  before_ = out;
}

uint64_t PortLog::hammer_pulses() const {
  uint64_t total = 0;
  for (const auto& pulses : hammer) total += pulses.size();
  return total;
}

double strike_offset_for(const Settings& settings, double period) {
  // tp_i first high at edge c: the drum passed the mark in clock c-1; the hammer goes on in
  // clock c + N + 1 + D, half a clock later on average.
  return (static_cast<double>(settings.tp_width) + 2.5 + settings.delay) / period;
}

void set_interval_pair(Settings& settings, double nominal, uint32_t tolerance_percent,
                       uint32_t jitter) {
  // In hundredths, so that an exact product (40 clocks at 10%: 44) is not rounded up by the
  // binary fraction of 1.1.
  const double slow = nominal * (100.0 - tolerance_percent);
  const double fast = nominal * (100.0 + tolerance_percent);
  settings.min_interval = static_cast<uint32_t>(std::floor(slow / 100.0 + 1e-9)) - jitter;
  settings.max_interval = static_cast<uint32_t>(std::ceil(fast / 100.0 - 1e-9)) + jitter;
}

Rig standard_rig(double period, uint32_t filter, uint32_t delay, uint32_t on_time,
                 uint32_t positions) {
  Rig rig;
  rig.settings.positions = positions;
  rig.settings.tp_width = filter;
  rig.settings.rp_width = filter;
  rig.settings.delay = delay;
  rig.settings.on_time = on_time;
  rig.plant.marks = static_cast<int>(positions);
  rig.plant.period = period;
  rig.plant.strike_offset = strike_offset_for(rig.settings, period);
  set_interval_pair(rig.settings, period);
  // A multiple of 1/128 off the 1/64 grid: at a period of 64 clocks the drum is exactly
  // periodic and never stands exactly on a mark's edge.
  rig.plant.start_angle = 3.5546875;
  return rig;
}

RandomDrum draw_random_drum(Harness& h, int columns) {
  RandomDrum drum;
  Settings& s = drum.settings;
  s.positions = 4 + static_cast<uint32_t>(h.rng() % 7);
  const uint32_t period = 40 + static_cast<uint32_t>(h.rng() % 33);
  s.tp_width = s.rp_width = 2 + static_cast<uint32_t>(h.rng() % 3);
  s.max_simul = 1 + static_cast<uint32_t>(h.rng() % static_cast<uint64_t>(columns + 2));
  s.delay = 3 + static_cast<uint32_t>(h.rng() % (2 * period));
  s.on_time = 1 + static_cast<uint32_t>(h.rng() % period);
  s.feed_time = 1 + static_cast<uint32_t>(h.rng() % (3 * period));
  s.spinup_time = 100 + static_cast<uint32_t>(h.rng() % 200);
  s.stall_time = 12 * period + 200;
  s.idle_time = 400 + static_cast<uint32_t>(h.rng() % 3000);
  PlantConfig& p = drum.plant;
  p.marks = static_cast<int>(s.positions);
  p.period = period;
  // Pulses 0.2 marks long leave room for an extra pulse between two marks that the filter
  // does not merge with either.
  p.tp_high = 0.2;
  p.extra_high = 0.15;
  p.jitter = static_cast<double>(h.rng() % 11) / 10.0;
  p.bounce_clocks = static_cast<int>(h.rng() % 2);
  p.strike_offset = strike_offset_for(s, period);
  const uint32_t jitter = static_cast<uint32_t>(std::ceil(2.0 * p.jitter)) + p.bounce_clocks + 1;
  set_interval_pair(s, period, 10, jitter);
  drum.period = period;
  drum.jitter = jitter;
  return drum;
}

std::vector<uint32_t> blank_line(int columns) {
  return std::vector<uint32_t>(static_cast<size_t>(columns), ENTRY_NO_PRINT);
}

std::vector<uint32_t> spread_line(int columns, uint32_t positions, uint32_t step,
                                  uint32_t first) {
  std::vector<uint32_t> line;
  for (int k = 0; k < columns; ++k)
    line.push_back(entry_print((first + step * static_cast<uint32_t>(k)) % positions));
  return line;
}

void check_strikes(Harness& h, const std::vector<uint32_t>& entries, size_t first, bool exact,
                   const std::string& what) {
  const auto& strikes = h.plant().strikes();
  std::vector<int> seen(entries.size(), 0);
  const uint32_t lag = h.model().tp_width() + 1 + h.model().delay();
  const auto& rises = h.plant().tp_rises();
  for (size_t i = first; i < strikes.size(); ++i) {
    const Strike& strike = strikes[i];
    const std::string where = what + ": column " + std::to_string(strike.column) + " at clock " +
                              std::to_string(strike.on_clock);
    if (strike.column >= static_cast<int>(entries.size())) {
      h.fail(where + ": no such column");
      continue;
    }
    ++seen[static_cast<size_t>(strike.column)];
    const uint32_t entry = entries[static_cast<size_t>(strike.column)];
    if (!(entry & ENTRY_PRINT)) {
      h.fail(where + ": struck with no print");
      continue;
    }
    if (static_cast<uint32_t>(strike.character) != (entry & ENTRY_POS_MASK) ||
        std::fabs(strike.misalign) > MISALIGN_LIMIT)
      h.fail(where + ": character " + std::to_string(strike.character) + " (off by " +
             std::to_string(strike.misalign) + ") under the hammer, wanted " +
             std::to_string(entry & ENTRY_POS_MASK));
    if (strike.on_clocks != 0 && strike.on_clocks != h.model().on_time())
      h.fail(where + ": on for " + std::to_string(strike.on_clocks) + " clocks, ON_TIME " +
             std::to_string(h.model().on_time()));
    if (exact && (strike.on_clock < lag ||
                  !std::binary_search(rises.begin(), rises.end(), strike.on_clock - lag)))
      h.fail(where + ": not N + 1 + DELAY = " + std::to_string(lag) +
             " clocks after a timing pulse's first edge");
  }
  for (size_t k = 0; k < entries.size(); ++k) {
    const int wanted = (entries[k] & ENTRY_PRINT) ? 1 : 0;
    if (seen[k] != wanted)
      h.fail(what + ": column " + std::to_string(k) + " struck " + std::to_string(seen[k]) +
             " times, wanted " + std::to_string(wanted));
  }
}

std::vector<uint32_t> snapshot(Harness& h) {
  std::vector<uint32_t> addrs;
  for (uint32_t addr = ADDR_STATUS; addr <= ADDR_PARAMS; addr += 4) addrs.push_back(addr);
  addrs.push_back(addr_attr(0));
  addrs.push_back(addr_attr(1));
  for (unsigned b = 0; b < NUM_BANKS; ++b)
    for (int k = 0; k < h.columns(); ++k) addrs.push_back(addr_entry(b, static_cast<unsigned>(k)));
  std::vector<uint32_t> data;
  const std::vector<bool> acks = h.read_block(addrs, data);
  for (size_t i = 0; i < acks.size(); ++i)
    if (!acks[i]) h.fail("ERR on snapshot read of " + hex(addrs[i]));
  return data;
}

void expect_same(Harness& h, const std::vector<uint32_t>& before,
                 const std::vector<uint32_t>& after, const std::string& what) {
  if (before.size() != after.size()) {
    h.fail(what + ": snapshot sizes differ");
    return;
  }
  for (size_t i = 0; i < before.size(); ++i)
    if (before[i] != after[i])
      h.fail(what + ": word " + std::to_string(i) + " changed from " + hex(before[i]) + " to " +
             hex(after[i]));
}

bool wait_lines(Harness& h, uint64_t count, uint64_t max_cycles) {
  const bool done =
      h.wait_until([count](Harness& hh) { return hh.counts().line_done >= count; }, max_cycles);
  if (!done)
    h.fail("line " + std::to_string(count) + " not done in " + std::to_string(max_cycles) +
           " clocks (model state " + std::to_string(h.model().state()) + ")");
  return done;
}

uint32_t status_field(uint32_t status, unsigned lsb, uint32_t mask) {
  return (status >> lsb) & mask;
}

}  // namespace pdrum_tb

namespace pdrum_tb {

void SyncWatch::attach(Harness& harness) {
  harness.add_cycle_hook([this](Harness& h) { sample(h); });
}

uint64_t SyncWatch::cuts() const {
  uint64_t total = 0;
  for (const SyncFault& fault : faults) total += fault.cut;
  return total;
}

const char* SyncWatch::phase_name(SyncFault::Phase phase) const {
  switch (phase) {
    case SyncFault::START:
      return "start";
    case SyncFault::MIDDLE:
      return "middle";
    case SyncFault::END:
      return "end";
    default:
      return "at_idle";
  }
}

void SyncWatch::sample(Harness& h) {
  const uint64_t now = h.cycles();
  const DrumModel& model = h.model();
  const EdgeEvents& ev = model.last_events();
  const PortsOut out = h.rtl_outputs();
  if (ev.line_start) started_ = 0;
  started_ |= ev.started;
  // Open windows: this clock is at least F+2 of each.
  for (size_t index : open_) {
    SyncFault& fault = faults[index];
    const std::string what = std::string("SYNC ") + sync_kind_name(fault.kind) + " at F=" +
                             std::to_string(fault.fault);
    if (now == fault.fault + 2) {
      if (!ev.stop && model.state() != SEQ_ARMED)
        h.fail(what + ": state " + std::to_string(model.state()) + " at F+2, wanted ARMED");
      if (!ev.stop && model.bank_role(fault.bank) != BANK_PRINTING)
        h.fail(what + ": bank " + std::to_string(fault.bank) + " not PRINTING at F+2");
      if (!(model.causes() & CAUSE_SYNC)) h.fail(what + ": no SYNC cause at F+2");
      if (model.sync_fault() != fault.kind) h.fail(what + ": STATUS.SYNC_FAULT not the kind at F+2");
    }
    if (now == fault.fault + 3 && (model.irq_en() & CAUSE_SYNC) && !out.irq)
      h.fail(what + ": irq_o not 1 at F+3 with SYNC enabled");
    if (fault.restart == 0 && ev.line_start) {
      fault.restart = now;
      fault.strike_first = h.plant().strikes().size();
    }
    if (fault.restart == 0) {
      if (out.hammer != 0 && !fault.hammer_reported) {
        h.fail(what + ": hammer_o " + hex(out.hammer) + " from clock " + std::to_string(now) +
               ", between F+2 and the re-strike");
        fault.hammer_reported = true;
      }
      if (out.feed && !fault.feed_reported) {
        h.fail(what + ": feed_o for the cut attempt from clock " + std::to_string(now));
        fault.feed_reported = true;
      }
      if (ev.line_done) h.fail(what + ": LINE_DONE for the cut attempt");
    } else if (fault.done == 0 && ev.line_done) {
      fault.done = now;
    }
  }
  open_.erase(std::remove_if(open_.begin(), open_.end(),
                             [this](size_t index) { return faults[index].done != 0; }),
              open_.end());
  // A fault whose sync_err is high in this clock: this clock is F+1.
  if (model.sync_err()) {
    SyncFault fault;
    fault.fault = now - 1;
    fault.kind = model.sync_kind();
    fault.state = model.state();
    fault.bank = model.print_bank();
    fault.cut = model.state() == SEQ_PRINT && !model.stop_now();
    fault.hammer_on_at_f1 = out.hammer != 0;
    const uint32_t todo = model.todo(), busy = model.busy_mask();
    if (todo == 0 && busy == 0)
      fault.phase = SyncFault::AT_IDLE;
    else if (todo == 0)
      fault.phase = SyncFault::END;
    else if (started_ == 0)
      fault.phase = SyncFault::START;
    else
      fault.phase = SyncFault::MIDDLE;
    if (ev.line_done) h.fail("LINE_DONE at the edge that ends a fault's F clock");
    faults.push_back(fault);
    // A re-strike cut off again is not this fault's to finish: the new one follows it.
    if (fault.cut) open_.clear();
    if (fault.cut) open_.push_back(faults.size() - 1);
  }
}

bool check_restrike(Harness& h, SyncWatch& watch, const std::vector<uint32_t>& line,
                    uint64_t max_cycles, const std::string& what) {
  // The latest cut-off attempt: a re-strike cut off again (a second fault at its start) is
  // followed to the attempt that ends.
  auto latest_cut = [&watch]() -> const SyncFault* {
    for (size_t i = watch.faults.size(); i-- > 0;)
      if (watch.faults[i].cut) return &watch.faults[i];
    return nullptr;
  };
  if (latest_cut() == nullptr) {
    h.fail(what + ": no cut-off line to re-strike");
    return false;
  }
  if (!h.wait_until([&](Harness&) { return latest_cut()->done != 0; }, max_cycles)) {
    h.fail(what + ": the cut-off line was not struck again to its LINE_DONE");
    return false;
  }
  const size_t first = latest_cut()->strike_first;
  h.clock(2);
  check_strikes(h, line, first, true, what + " re-strike");
  return true;
}

}  // namespace pdrum_tb
