// pundit_norm top-level bench: drives the flat ports one clock at a time, checks every
// result against a scoreboard of model results in acceptance order, and checks in_ready_o
// and out_valid_o every clock against a cycle model of the chapter's ranks and skid entry.
#pragma once
#include <cstdint>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "norm_model.h"

class Vpundit_norm;
class VerilatedContext;

namespace pnorm_tb {

using pnorm_model::Operand;
using pnorm_model::Params;
using pnorm_model::Result;

// The parameters this binary was built with (compile-time defines of the build).
const Params& build_params();
// Verilator's +verilator+ options, handed to every bench's context.
void set_command_args(int argc, char** argv);
std::string build_label();

// How the source offers operands and the sink takes results, each clock.
struct Traffic {
  double valid_rate = 1.0;        // chance of offering when an operand is waiting
  double ready_rate = 1.0;        // chance of out_ready_i high (outside bursts)
  int burst_max = 0;              // > 0: out_ready_i and in_valid_i hold for 1 .. burst_max clocks
  int ready_wait_max = 0;         // > 0: the sink raises out_ready_i 0 .. max clocks after out_valid_o
  bool change_unaccepted = false; // the source may swap the operand it offers before a transfer
};

// The chapter's handshake: ranks 1 .. 5 with ready(r) = !valid(r) | ready(r+1), the input
// skid entry and the in_ready_o flop.
struct PipeModel {
  static constexpr int kRanks = 5;
  bool known = false;
  bool valid[kRanks + 1] = {};  // index 1 .. 5
  bool skid = false;
  bool in_ready = false;
  void edge(bool rst, bool in_transfer, bool out_ready);
  int occupancy() const;
};

struct Expected {
  Result result;
  uint64_t accept_cycle = 0;
  int64_t present_cycle = -1;
};

class Bench {
 public:
  Bench(const std::string& test, uint64_t seed);
  ~Bench();
  Bench(const Bench&) = delete;
  Bench& operator=(const Bench&) = delete;

  // Operands wait in a source queue; the tag is assigned here, in queue order. A given
  // expected result replaces the model's (vector files).
  void queue(Operand operand);
  void queue(Operand operand, const Result& expected);
  void set_traffic(const Traffic& traffic) { traffic_ = traffic; }
  // One clock with the traffic's random choices, or with explicit in_valid_i / out_ready_i.
  void step(bool rst = false);
  void step_forced(bool offer, bool ready, bool rst = false);
  void reset(int edges);
  // Runs until every queued operand has come back; false (and a failure) on timeout.
  bool drain(uint64_t max_cycles);

  void fail(const std::string& message);
  bool passed() const;
  // Prints PASS or FAIL norm.<test> with the build label and the given figures.
  bool report(const std::string& figures);

  std::mt19937_64& rng() { return rng_; }
  const PipeModel& pipe() const { return pipe_; }
  bool stopped() const { return stopped_; }
  size_t waiting() const { return source_.size(); }
  size_t outstanding() const { return scoreboard_.size(); }
  uint64_t cycle() const { return cycle_; }
  // Figures measured over the bench's life.
  uint64_t accepted = 0;
  uint64_t delivered = 0;
  uint64_t resets = 0;
  uint64_t resets_in_flight = 0;
  int64_t latency_min = -1;
  int64_t latency_max = -1;
  // Observed in the last clock.
  bool last_in_ready = false;
  bool last_in_transfer = false;
  bool last_out_valid = false;
  bool last_out_transfer = false;
  uint32_t last_out_tag = 0;

 private:
  struct Observed {
    bool sign;
    std::vector<uint8_t> coef;
    int64_t exp;
    int point;
    unsigned flags;
    uint32_t tag;
    bool operator==(const Observed& other) const;
  };
  void drive_operand(const Operand& operand);
  void drive_junk();
  Observed observe() const;
  void clock(bool offer, bool ready, bool rst);
  Operand operand_with_tag(Operand operand);

  std::string test_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vpundit_norm> top_;
  std::mt19937_64 rng_;
  Traffic traffic_;
  PipeModel pipe_;
  std::deque<std::pair<Operand, Result>> source_;
  std::deque<Expected> scoreboard_;
  uint64_t cycle_ = 0;
  uint32_t next_tag_ = 0;
  int failures_ = 0;
  // Traffic state.
  int burst_left_ = 0;
  bool burst_ready_ = true;
  bool burst_valid_ = true;
  int ready_wait_ = -1;
  // Output stability: the fields seen in the last clock and whether that edge held them.
  bool held_ = false;
  Observed held_fields_{};
  bool rank5_loaded_ = false;
  // Set once the assertion failures reach their limit: the bench stops clocking.
  bool stopped_ = false;
};

}  // namespace pnorm_tb
