// The reference model alone against the chapter's own figures: the filter table, START refused
// without a complete interval pair, the line started at the reset pulse after the one that
// synchronizes, the firing pipeline (E+D .. E+D+T-1), the line end X = max(X0, E + MIN_INTERVAL)
// with the feed X+1 .. X+FEED_TIME, and the stall clock M+S-1. No DUT.
#include <algorithm>
#include <functional>

#include "drum_harness.h"

namespace pdrum_tb {
namespace {

// Drives the model alone, one edge at a time, as a quiet bus would.
class ModelBench {
 public:
  explicit ModelBench(int columns) : model(columns) {
    PortsIn in;
    in.rst = true;
    step(in);
  }
  void step(const PortsIn& in) {
    model.edge(in);
    ++clock;
    if (hook) hook(clock);
  }
  void idle(int count = 1) {
    for (int n = 0; n < count; ++n) step(sensors());
  }
  PortsIn sensors() const {
    PortsIn in;
    in.rst = false;
    in.tp = tp;
    in.rp = rp;
    return in;
  }
  bool write(uint32_t addr, uint32_t data) {
    PortsIn in = sensors();
    in.cyc = in.stb = in.we = true;
    in.byte_addr = addr;
    in.sel = SEL_ALL;
    in.data = data;
    step(in);
    const bool ack = model.outputs().ack;
    idle();
    return ack;
  }
  DrumModel model;
  uint64_t clock = 0;  // edges taken; the model's outputs are those of clock `clock`
  bool tp = false, rp = false;
  std::function<void(uint64_t)> hook;
};

void expect(std::vector<std::string>& failures, bool ok, const std::string& what) {
  if (!ok) failures.push_back("model_figures: " + what);
}

}  // namespace

PDRUM_TEST(model_figures) {
  (void)notes;
  // Filter table: tp_i high at edges c .. c+N-1 gives rise in clock c+N+1; N-1 edges none.
  for (uint32_t width : {1u, 2u, 5u}) {
    for (uint32_t shown : {width, width - 1}) {
      ModelBench bench(columns);
      expect(failures, bench.write(ADDR_FILTER, width | (width << FILTER_RP_LSB)), "FILTER write");
      bench.idle(4);
      const uint64_t first_edge = bench.clock + 1;
      uint64_t rise_clock = 0;
      bench.hook = [&](uint64_t clock) {
        if (bench.model.tp_sensor().rise && rise_clock == 0) rise_clock = clock;
      };
      bench.tp = true;
      bench.idle(static_cast<int>(shown));
      bench.tp = false;
      bench.idle(static_cast<int>(width) + 4);
      if (shown == width)
        expect(failures, rise_clock == first_edge + width + 1,
               "N=" + std::to_string(width) + ": rise in clock " + std::to_string(rise_clock) +
                   ", chapter c+N+1 = " + std::to_string(first_edge + width + 1));
      else
        expect(failures, rise_clock == 0,
               "N=" + std::to_string(width) + ": a pulse of N-1 edges gave an edge");
    }
  }

  // START is refused while MAX_INTERVAL >= 2 * MIN_INTERVAL: the reset values, 360/720; it is
  // accepted at 360/719.
  {
    ModelBench bench(columns);
    expect(failures, !bench.write(ADDR_COMMAND, CMD_START), "START accepted with the reset pair");
    expect(failures, bench.write(ADDR_MIN_INTERVAL, 360) && bench.write(ADDR_MAX_INTERVAL, 720),
           "interval writes");
    expect(failures, !bench.write(ADDR_COMMAND, CMD_START), "START accepted at 360/720");
    expect(failures, !bench.model.running(), "RUNNING after a refused START");
    expect(failures, bench.write(ADDR_MAX_INTERVAL, 719), "MAX_INTERVAL write");
    expect(failures, bench.write(ADDR_COMMAND, CMD_START), "START refused at 360/719");
    expect(failures, bench.model.running(), "RUNNING not set by START at 360/719");
  }

  // Pipeline and end of line: POSITIONS 2, N 1, DELAY 5, ON_TIME 3, FEED_TIME 4; intervals of
  // 12 and 14 clocks checked against MIN_INTERVAL 10 and MAX_INTERVAL 16. The hammer is off
  // again at X0 = E + 8, two clocks before E + MIN_INTERVAL: the line ends at X = E + 10.
  {
    ModelBench bench(columns);
    const uint32_t delay = 5, on_time = 3, feed = 4, stall = 400, min_interval = 10,
                   max_interval = 16;
    expect(failures, bench.write(ADDR_POSITIONS, 2), "POSITIONS write");
    expect(failures, bench.write(ADDR_FILTER, 1 | (1u << FILTER_RP_LSB)), "FILTER write");
    expect(failures, bench.write(ADDR_DELAY, delay), "DELAY write");
    expect(failures, bench.write(ADDR_ON_TIME, on_time), "ON_TIME write");
    expect(failures, bench.write(ADDR_FEED_TIME, feed), "FEED_TIME write");
    expect(failures, bench.write(ADDR_SPINUP_TIME, 2), "SPINUP_TIME write");
    expect(failures, bench.write(ADDR_STALL_TIME, stall), "STALL_TIME write");
    expect(failures, bench.write(ADDR_MIN_INTERVAL, min_interval), "MIN_INTERVAL write");
    expect(failures, bench.write(ADDR_MAX_INTERVAL, max_interval), "MAX_INTERVAL write");
    expect(failures, bench.write(addr_entry(0, 0), entry_print(1)), "entry write");
    expect(failures, bench.write(ADDR_COMMAND, cmd_queue(0) | CMD_START), "QUEUE and START");
    uint64_t motor_on = 0, tp1_rise = 0, hammer_on = 0, hammer_off = 0, feed_on = 0,
             feed_off = 0, stall_clock = 0, motor_off = 0, last_rise = 0, long_clock = 0;
    uint64_t first_rp = 0, start_rp = 0;
    bool counting = true;
    int tp_rises = 0;
    bench.hook = [&](uint64_t clock) {
      const PortsOut out = bench.model.outputs();
      if (out.motor && motor_on == 0) motor_on = clock;
      if (bench.model.rp_sensor().rise && bench.model.state() == SEQ_ARMED) {
        if (first_rp == 0) first_rp = clock;
        else if (start_rp == 0) start_rp = clock;
      }
      if (bench.model.tp_sensor().rise && counting) {
        ++tp_rises;
        last_rise = clock;
        // Position 1 of the revolution the line prints in.
        if (bench.model.state() == SEQ_PRINT && bench.model.tp_count() == 1 && tp1_rise == 0)
          tp1_rise = clock;
      }
      if (bench.model.kind_now() == SYNC_LONG && long_clock == 0) long_clock = clock;
      if (out.hammer && hammer_on == 0) hammer_on = clock;
      if (!out.hammer && hammer_on && hammer_off == 0) hammer_off = clock;
      if (out.feed && feed_on == 0) feed_on = clock;
      if (!out.feed && feed_on && feed_off == 0) feed_off = clock;
      if (bench.model.stall_now() && stall_clock == 0) stall_clock = clock;
      if (!out.motor && motor_on && motor_off == 0) motor_off = clock;
    };
    bench.idle(6);
    // Revolution: reset pulse then timing pulses 0 and 1, twice, then the drum stops.
    for (int rev = 0; rev < 3; ++rev) {
      bench.rp = true;
      bench.idle(2);
      bench.rp = false;
      for (int mark = 0; mark < 2; ++mark) {
        bench.tp = true;
        bench.idle(2);
        bench.tp = false;
        bench.idle(10);
      }
    }
    const uint64_t last_tp = bench.clock;
    counting = false;
    bench.idle(static_cast<int>(stall) + 20);
    (void)last_tp;
    expect(failures, tp1_rise != 0, "no synchronized pulse of position 1");
    expect(failures, hammer_on == tp1_rise + delay,
           "hammer on in clock " + std::to_string(hammer_on) + ", chapter E+D = " +
               std::to_string(tp1_rise + delay));
    expect(failures, hammer_off == hammer_on + on_time,
           "hammer on for " + std::to_string(hammer_off - hammer_on) + " clocks");
    // The first reset pulse in ARMED synchronizes (no rev_start); the line starts at the next.
    expect(failures, first_rp != 0 && start_rp > first_rp && tp1_rise > start_rp,
           "line not printed in the revolution after the synchronizing reset pulse (reset pulses " +
               std::to_string(first_rp) + ", " + std::to_string(start_rp) + ", position 1 at " +
               std::to_string(tp1_rise) + ")");
    const uint64_t x_clock = std::max<uint64_t>(hammer_off, tp1_rise + min_interval);
    expect(failures, x_clock == tp1_rise + min_interval, "the bench no longer delays the line end");
    expect(failures, feed_on == x_clock + 1,
           "feed from clock " + std::to_string(feed_on) + ", chapter X+1 = max(X0, E + MIN) + 1 = " +
               std::to_string(x_clock + 1));
    expect(failures, feed_off == feed_on + feed, "feed for " + std::to_string(feed_off - feed_on));
    expect(failures, motor_off == stall_clock + 1, "motor off not the clock after the stall");
    // The drum stops after its last pulse: LONG at E1 + MAX_INTERVAL, then the stall.
    expect(failures, long_clock == last_rise + max_interval,
           "LONG in clock " + std::to_string(long_clock) + ", chapter E1 + MAX_INTERVAL = " +
               std::to_string(last_rise + max_interval));
    expect(failures, bench.model.causes() == (CAUSE_LINE_DONE | CAUSE_STALL | CAUSE_SYNC),
           "causes " + hex(bench.model.causes()));
    expect(failures, tp_rises == 6, "timing pulses counted " + std::to_string(tp_rises));
  }

  // Stall after motor start with no timing pulse: stall high in clock M+S-1.
  {
    ModelBench bench(columns);
    const uint32_t stall = 50;
    expect(failures, bench.write(ADDR_STALL_TIME, stall), "STALL_TIME write");
    expect(failures, bench.write(ADDR_SPINUP_TIME, 1000), "SPINUP_TIME write");
    expect(failures, bench.write(ADDR_MIN_INTERVAL, 30), "MIN_INTERVAL write");
    expect(failures, bench.write(ADDR_MAX_INTERVAL, 40), "MAX_INTERVAL write");
    uint64_t motor_on = 0, stall_clock = 0;
    bench.hook = [&](uint64_t clock) {
      if (bench.model.outputs().motor && motor_on == 0) motor_on = clock;
      if (bench.model.stall_now() && stall_clock == 0) stall_clock = clock;
    };
    expect(failures, bench.write(ADDR_COMMAND, cmd_queue(0) | CMD_START), "QUEUE and START");
    bench.idle(static_cast<int>(stall) + 10);
    expect(failures, motor_on != 0 && stall_clock == motor_on + stall - 1,
           "stall in clock " + std::to_string(stall_clock) + ", chapter M+S-1 = " +
               std::to_string(motor_on + stall - 1));
    expect(failures, !bench.model.running() && bench.model.state() == SEQ_STOPPED &&
                         bench.model.bank_role(0) == BANK_FREE,
           "stall did not stop and flush");
  }
}

}  // namespace pdrum_tb
