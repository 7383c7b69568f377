// Clock-by-clock reference model of pundit_kam, written from the specification's kam
// chapter (cycle model, controller tables, host access rules, register map, refusals).
#pragma once
#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

#include "kam_code.h"
#include "kam_spec.h"

namespace pkam_tb {

// The top-level inputs as they stand at a rising edge.
struct PortsIn {
  bool por = false;
  bool rst = false;
  bool pwr_fail = false;
  bool cyc = false;
  bool stb = false;
  bool we = false;
  uint32_t byte_addr = 0;  // wb_adr_i << 2
  uint32_t sel = 0;
  uint32_t data = 0;
};

// The top-level outputs in the clock after an edge.
struct PortsOut {
  bool ack = false;
  bool err = false;
  uint32_t data = 0;
  bool irq = false;
};

// What the last edge did, for the tests' expectations.
struct EdgeEvents {
  bool reset = false;
  bool accepted = false;  // a request was taken at this edge
  bool refused = false;
  bool ready_set = false;
  bool lost_set = false;
  bool lock_set = false;
  bool pf_rise = false;
  bool scrub = false;  // a scrub was granted in the clock before
  int scrub_entry = -1;
  int written_entry = -1;  // storage entry written at this edge, -1 none
};

enum class PfState { WATCH, GRACE, LOCKED };

class KamModel {
 public:
  explicit KamModel(int words);
  void edge(const PortsIn& in);  // one rising edge
  PortsOut outputs() const { return out_; }
  const EdgeEvents& events() const { return events_; }

  // Storage: the bench copies the block's random initial contents in and plants errors.
  const std::vector<Code>& store() const { return store_; }
  void set_entry(unsigned entry, const Code& code) { store_.at(entry) = code; }

  // State, for the tests' expectations.
  int words() const { return words_; }
  CtlState state() const { return state_; }
  Contents contents() const { return contents_; }
  unsigned step() const { return step_; }
  uint32_t causes() const { return causes_; }
  uint32_t counter(Counter which) const { return counts_[which]; }
  uint32_t status_word() const;
  uint32_t register_value(uint32_t byte_addr) const;
  bool staged() const { return staged_; }
  unsigned scrub_ptr() const { return scrub_ptr_; }
  bool inject_armed() const { return arm_; }
  PfState pf_state() const { return mon_; }
  // A request's outcome in the present clock (no side effect).
  bool would_refuse(bool we, uint32_t byte_addr, uint32_t sel, uint32_t data) const;

 private:
  struct Access {
    bool refuse = false;
    uint32_t rdata = 0;
  };
  void reset_state(bool cold);
  bool lock_now() const;
  Access access(bool we, uint32_t byte_addr, uint32_t sel, uint32_t data, bool lock_set) const;

  int words_;
  std::vector<Code> store_;
  // Controller.
  CtlState state_ = CtlState::CLEAR;
  unsigned step_ = 0;
  bool failed_ = false;
  Contents contents_ = Contents::COLD;
  // Registers.
  bool staged_ = false;
  unsigned staged_word_ = 0;
  uint32_t low_ = 0;
  bool cap_valid_ = false;
  unsigned cap_word_ = 0;
  uint64_t cap_data_ = 0;
  uint32_t irq_en_ = 0, causes_ = 0;
  std::array<uint32_t, COUNTER_COUNT> counts_{};
  uint32_t interval_ = 0, grace_ = GRACE_RESET;
  unsigned bit0_ = 0, bit1_ = 0;
  bool arm_ = false, twin_ = false;
  // Scrubber.
  uint32_t scrub_count_ = 0;
  bool due_ = false;
  unsigned scrub_ptr_ = 0;
  // Power-fail monitor.
  bool sync1_ = false, sync2_ = false, prev_ = false;
  PfState mon_ = PfState::WATCH;
  uint32_t left_ = 0;
  // Outputs and events.
  PortsOut out_;
  EdgeEvents events_;
};

}  // namespace pkam_tb
