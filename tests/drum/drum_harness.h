// Top-level Verilator harness for pundit_drum: clocking from random initial state, a checking
// Wishbone B4 classic bus-functional model, the drum plant on the sensor and hammer ports,
// the reference model run in lock step with every output, and test registration.
#pragma once
#include "pcom_sim.h"
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "pcom_test_main.h"
#include "pcom_wb_bfm.h"
#include "drum_model.h"
#include "drum_plant.h"
#include "drum_spec.h"

class Vpundit_drum;

namespace pdrum_tb {

// Named seeds: random initial state, BFM idle traffic, plant jitter and random contents.
constexpr uint64_t SEED_ANVIL = 0xA471101;
constexpr uint64_t SEED_BOBBIN = 0xB0BB102;
constexpr uint64_t SEED_CARBON = 0xCA7B103;
constexpr uint64_t SEED_DYNAMO = 0xD7A3104;
constexpr uint64_t SEED_EMBER = 0xE3BE105;
constexpr uint64_t SEED_FLYWHEEL = 0xF1A7106;
constexpr uint64_t SEED_GASKET = 0x6A5C107;
constexpr uint64_t SEED_HOPPER = 0x40BB108;
constexpr uint64_t SEED_INKWELL = 0x1C3E109;
constexpr uint64_t SEED_JOURNAL = 0x7A9510A;
constexpr uint64_t SEED_KESTREL = 0x3E57B0B;
constexpr uint64_t SEED_LINOTYPE = 0x11E070C;

// Events the model took, counted over every edge since the harness started.
struct EventCounts {
  uint64_t line_start = 0, line_done = 0, line_abort = 0, sync_err = 0, stall = 0,
           rev_start = 0, tp_event = 0, started = 0, release = 0, flush = 0;
  uint64_t sync_kind[5] = {0, 0, 0, 0, 0};  // sync_err clocks per kind
};

// Settings for a run, written while the sequencer is stopped.
struct Settings {
  uint32_t positions = 16;
  uint32_t max_simul = 24;
  uint32_t tp_width = 8;
  uint32_t rp_width = 8;
  uint32_t delay = 12;
  uint32_t on_time = 20;
  uint32_t feed_time = 100;
  uint32_t spinup_time = 200;
  uint32_t stall_time = 600;
  uint32_t idle_time = 3000;
  // START is refused with the reset values (MAX_INTERVAL >= 2 * MIN_INTERVAL): the pair the
  // chapter's formula gives for the default plant's 64 clocks a mark, 10% speed tolerance and
  // 4 clocks of edge jitter. standard_rig() works it out again for its own period.
  uint32_t min_interval = 53;
  uint32_t max_interval = 75;
};

// Clocking: each clock is a falling edge, the sample point, the drive for the coming rising
// edge, and the rising edge. At the sample point cycles() is the number of the rising edge
// that produced the outputs seen; the model has taken that edge too, and every output is
// compared with it in every clock from the first reset edge on. The plant then sees motor_o
// and hammer_o of that clock and sets tp_i and rp_i for the coming edge.
//
// BFM: a transfer drives CYC, STB and the request at a falling edge and holds them until it
// samples ACK or ERR; it checks one response per strobe, exactly one wait state, never ACK
// and ERR together, no response without an outstanding strobe or after an edge with CYC low,
// ERR with wb_dat_o 0, and a time-out. Idle clocks drive a random request with CYC or STB
// (never both) high. A bound SVA checker that fires is a failure.
class Harness {
 public:
  Harness(int columns, uint64_t seed, const std::string& name,
          const PlantConfig& plant = PlantConfig{});
  ~Harness();
  Harness(const Harness&) = delete;
  Harness& operator=(const Harness&) = delete;

  Vpundit_drum& dut();
  DrumModel& model() { return model_; }
  DrumPlant& plant() { return plant_; }
  int columns() const { return columns_; }
  uint64_t cycles() const { return cycles_; }
  uint64_t rng();  // the test's named random stream
  void clock(int count = 1);
  void run_to(uint64_t edge);
  void reset(int count = 3);  // rst_i high for that many clocks, usable in operation
  void add_cycle_hook(std::function<void(Harness&)> hook);
  void clear_cycle_hooks() { hooks_.clear(); }
  void set_rst_at_next_edge(bool on) { rst_next_ = on; }

  // Wishbone BFM. A transfer issued with max_gap 0 is accepted at edge cycles() + 1; a
  // transfer returns one edge after the response clock, at cycles() = its accepting edge + 1.
  void set_max_gap(int max_gap) { bus_.set_max_gap(max_gap); }
  bool write(uint32_t byte_addr, uint32_t data, unsigned sel = SEL_ALL) {  // true: ACK
    return bus_.write(byte_addr, data, sel);
  }
  bool read(uint32_t byte_addr, uint32_t& data) {  // true: ACK
    return bus_.read(byte_addr, data, SEL_ALL);
  }
  std::vector<bool> write_block(const std::vector<std::pair<uint32_t, uint32_t>>& transfers) {
    return bus_.write_block(transfers);
  }
  std::vector<bool> read_block(const std::vector<uint32_t>& byte_addrs,
                               std::vector<uint32_t>& data) {
    return bus_.read_block(byte_addrs, data);
  }
  // A transfer whose master drops CYC (STB kept if keep_stb) in the response clock, then
  // watch clocks. Returns whether ACK came.
  bool abort_transfer(bool we, uint32_t byte_addr, uint32_t data, bool keep_stb, int watch = 3) {
    return bus_.abort_transfer(we, byte_addr, data, keep_stb, watch);
  }
  uint64_t last_accept_edge() const { return bus_.last_accept_edge(); }
  uint32_t last_read_data() const { return bus_.last_read_data(); }
  uint32_t last_expected_read() const { return expected_read_; }

  // Convenience: each fails the test on an unexpected response.
  void set(uint32_t byte_addr, uint32_t value);
  uint32_t get(uint32_t byte_addr);
  void expect_refused(uint32_t byte_addr, uint32_t value, const std::string& why,
                      unsigned sel = SEL_ALL);
  void configure(const Settings& settings);
  void load_line(unsigned bank, const std::vector<uint32_t>& entries, bool red);
  void queue(unsigned bank) { set(ADDR_COMMAND, cmd_queue(bank)); }
  void start() { set(ADDR_COMMAND, CMD_START); }
  void stop() { set(ADDR_COMMAND, CMD_STOP); }
  bool wait_until(const std::function<bool(Harness&)>& cond, uint64_t max_cycles);
  bool wait_state(unsigned state, uint64_t max_cycles);

  // Results.
  void fail(const std::string& message);
  void note(const std::string& figure);
  bool failed() const { return failure_total_ != 0; }
  void report(std::vector<std::string>& failures, std::vector<std::string>& notes) const;
  bool expect_eq(const std::string& what, uint64_t expected, uint64_t actual);
  void check_plant();  // fails on every plant fault collected so far
  uint64_t mismatches() const { return mismatches_; }
  const EventCounts& counts() const { return counts_; }
  PortsOut rtl_outputs() const;  // the DUT's outputs in the current clock
  // The DUT's outputs in a recent clock (the last HISTORY clocks), as sampled.
  static constexpr uint64_t HISTORY = 256;
  PortsOut rtl_at(uint64_t clock);

 private:
  void compare_outputs();

  struct Context;
  std::unique_ptr<Context> sim_;
  int columns_;
  std::string name_;
  DrumModel model_;
  DrumPlant plant_;
  uint64_t rng_state_;
  uint64_t cycles_ = 0;
  bool in_reset_ = false;
  bool rst_next_ = false;
  std::vector<std::function<void(Harness&)>> hooks_;
  std::vector<std::string> failures_;
  std::vector<std::string> notes_;
  size_t failure_total_ = 0;
  size_t mismatches_ = 0;
  size_t plant_faults_seen_ = 0;
  pcom_tb::WbMaster bus_;
  uint32_t expected_read_ = 0;
  int assert_errors_seen_ = 0;
  EventCounts counts_;
  std::vector<PortsOut> history_ = std::vector<PortsOut>(HISTORY);
};

// Run-time arguments (+verilator+...) handed to every harness's context.
using pcom_tb::set_command_args;

// Test registration: main() runs every registered test, or those named with --test NAME.
using DrumTestFn = ::pcom_tb::TestFn;
using DrumTestEntry = ::pcom_tb::TestEntry;
std::vector<DrumTestEntry>& drum_tests();
struct DrumTestRegistrar {
  DrumTestRegistrar(const char* name, DrumTestFn fn) { drum_tests().push_back({name, fn}); }
};

#define PDRUM_TEST(name)                                                        \
  static void name(int, std::vector<std::string>&, std::vector<std::string>&); \
  static ::pdrum_tb::DrumTestRegistrar name##_registrar(#name, name);           \
  static void name(int columns, std::vector<std::string>& failures,            \
                   std::vector<std::string>& notes)

using ::pcom_tb::hex;

}  // namespace pdrum_tb
