// Top-level Verilator harness for pundit_vfd: clocking from random initial state, a checking
// Wishbone B4 classic bus-functional model, the reference model run in lock step with the
// ports, the tube capture, and test registration.
#pragma once
#include "pcom_sim.h"
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "tube_capture.h"
#include "pcom_test_main.h"
#include "pcom_wb_bfm.h"
#include "vfd_model.h"
#include "vfd_spec.h"

class Vpundit_vfd;

namespace pvfd_tb {

// Named seeds: random initial state, BFM idle gaps and random test contents.
constexpr uint64_t SEED_ALDER = 0x0A1DE401;
constexpr uint64_t SEED_BIRCH = 0x0B12C402;
constexpr uint64_t SEED_CEDAR = 0x0CEDA403;
constexpr uint64_t SEED_DAMSON = 0x0DA35404;
constexpr uint64_t SEED_ELDER = 0x0E1DE405;
constexpr uint64_t SEED_FIR = 0x0F124006;
constexpr uint64_t SEED_QUARTZ = 0x51A27207;
constexpr uint64_t SEED_SAFFRON = 0x5AFF2008;
constexpr uint64_t SEED_TUNDRA = 0x7D0DA009;

// Clocking: each clock is a falling edge, the sample point, the drive for the coming rising
// edge, the rising edge. At the sample point cycles() is the number of the rising edge that
// produced the outputs seen; the model has taken that edge too and its outputs are compared
// with the ports (every output, every clock, from the first reset edge on). The tube capture
// samples there as well, with cycles() as the clock number.
//
// BFM: a transfer drives CYC, STB and the request at a falling edge and holds it until it
// samples ACK or ERR, then keeps it through the edge that ends the response clock (the slave
// must not take it again) unless the next transfer of a block follows. It checks: one
// response per strobe, exactly one wait state, never ACK and ERR together, none without an
// outstanding strobe, read data 0 with ERR, and a time-out. Idle clocks drive a random
// request with CYC or STB (never both) high. A bound SVA checker that fires is a failure.
class Harness {
 public:
  Harness(int grids, uint64_t seed, const std::string& name);
  ~Harness();
  Harness(const Harness&) = delete;
  Harness& operator=(const Harness&) = delete;

  Vpundit_vfd& dut();
  VfdModel& model() { return model_; }
  TubeCapture& tube() { return tube_; }
  int grids() const { return grids_; }
  uint64_t cycles() const { return cycles_; }
  uint64_t rng();  // the test's named random stream
  void clock(int count = 1);
  void run_to(uint64_t edge);  // clock until cycles() == edge
  void reset(int count = 3);   // rst_i high for that many clocks, usable in operation
  void add_cycle_hook(std::function<void(Harness&)> hook);
  void set_model_check(bool on) { model_check_ = on; }

  // Wishbone BFM. The accepting edge of the last transfer is last_accept_edge(); a transfer
  // started with max_gap 0 is accepted at edge cycles() + 1.
  void set_max_gap(int max_gap) { bus_.set_max_gap(max_gap); }
  bool write(uint32_t byte_addr, uint32_t data, unsigned sel = SEL_ALL) {  // true = ACK
    return bus_.write(byte_addr, data, sel);
  }
  bool read(uint32_t byte_addr, uint32_t& data) {  // true = ACK
    return bus_.read(byte_addr, data, SEL_ALL);
  }
  std::vector<bool> write_block(const std::vector<std::pair<uint32_t, uint32_t>>& transfers) {
    return bus_.write_block(transfers);
  }
  std::vector<bool> read_block(const std::vector<uint32_t>& byte_addrs,
                               std::vector<uint32_t>& data) {
    return bus_.read_block(byte_addrs, data);
  }
  // One transfer whose master drops CYC (STB kept if keep_stb) in the response clock; then
  // watch clocks. Returns whether ACK came; a response after the CYC-low edge fails.
  bool abort_transfer(bool we, uint32_t byte_addr, uint32_t data, bool keep_stb, int watch = 3) {
    return bus_.abort_transfer(we, byte_addr, data, keep_stb, watch);
  }
  uint64_t last_accept_edge() const { return bus_.last_accept_edge(); }
  uint32_t last_read_data() const { return bus_.last_read_data(); }

  // Convenience: each fails the test on an unexpected ERR.
  void set(uint32_t byte_addr, uint32_t value);
  uint32_t get(uint32_t byte_addr);
  // Writes every back-bank entry (a block) and swaps; waits for the swap when wait is true.
  void show(const std::vector<uint32_t>& entries, bool wait = true);
  bool wait_until(const std::function<bool(Harness&)>& cond, uint64_t max_cycles);
  // Scanner settings: PRESCALE = clocks_per_tick - 1.
  void timing(uint32_t clocks_per_tick, uint32_t slot, uint32_t blank, uint32_t bright);

  // Results.
  void fail(const std::string& message);
  void note(const std::string& figure);
  bool failed() const { return failure_total_ != 0; }
  void report(std::vector<std::string>& failures, std::vector<std::string>& notes) const;
  bool expect_eq(const std::string& what, uint64_t expected, uint64_t actual);
  // Fails on every capture fault collected so far.
  void check_tube();

 private:
  void compare_outputs();

  struct Context;
  std::unique_ptr<Context> sim_;
  int grids_;
  std::string name_;
  VfdModel model_;
  TubeCapture tube_;
  uint64_t rng_state_;
  uint64_t cycles_ = 0;
  bool model_check_ = true;
  bool in_reset_ = false;
  std::vector<std::function<void(Harness&)>> hooks_;
  std::vector<std::string> failures_;
  std::vector<std::string> notes_;
  size_t failure_total_ = 0;
  size_t mismatches_ = 0;
  size_t tube_faults_seen_ = 0;
  pcom_tb::WbMaster bus_;
  int assert_errors_seen_ = 0;
};

// Run-time arguments (+verilator+...) handed to every harness's context.
using pcom_tb::set_command_args;

// Test registration: main() runs every registered test, or those named with --test NAME.
using VfdTestFn = ::pcom_tb::TestFn;
using VfdTestEntry = ::pcom_tb::TestEntry;
std::vector<VfdTestEntry>& vfd_tests();
struct VfdTestRegistrar {
  VfdTestRegistrar(const char* name, VfdTestFn fn) { vfd_tests().push_back({name, fn}); }
};

#define PVFD_TEST(name)                                                          \
  static void name(int, std::vector<std::string>&, std::vector<std::string>&);  \
  static ::pvfd_tb::VfdTestRegistrar name##_registrar(#name, name);              \
  static void name(int grids, std::vector<std::string>& failures,                \
                   std::vector<std::string>& notes)

using ::pcom_tb::hex;

}  // namespace pvfd_tb
