// Clock-by-clock reference model of pundit_vfd, written from the specification's vfd
// chapter (cycle model, register map, refused accesses, leading-zero blanking, filament).
#pragma once
#include <cstdint>
#include <vector>

namespace pvfd_tb {

// The top-level inputs as they stand at a rising edge.
struct PortsIn {
  bool rst = true;
  bool cyc = false;
  bool stb = false;
  bool we = false;
  uint32_t byte_addr = 0;  // wb_adr_i << 2
  uint32_t sel = 0;
  uint32_t data = 0;
};

// The top-level outputs in the clock after an edge.
struct PortsOut {
  uint32_t grid = 0;
  uint32_t anode = 0;
  bool fil_a = false;
  bool fil_b = false;
  bool irq = false;
  bool ack = false;
  bool err = false;
  uint32_t data = 0;
};

// Pure decoder rules: anode pattern of every grid from the front-bank entries (index = grid)
// and the active LZB_EN.
uint32_t decoded_anodes(uint32_t entry);
bool lzb_passable(uint32_t entry);
std::vector<uint32_t> patterns_of(const std::vector<uint32_t>& entries, bool lzb_en);

class VfdModel {
 public:
  explicit VfdModel(int grids);
  void reset();                    // the state a reset edge leaves
  void edge(const PortsIn& in);    // one rising edge
  PortsOut outputs() const;        // outputs in the clock after the last edge

  // Host view, for expected values: would this request be refused, and what a read returns.
  bool refused(bool we, uint32_t byte_addr, uint32_t sel, uint32_t data) const;
  uint32_t read_value(uint32_t byte_addr) const;

  // State, for the tests' expectations.
  int grids() const { return grids_; }
  bool running() const { return run_; }
  unsigned slot() const { return slot_; }
  bool swap_pending() const { return pending_; }
  unsigned front() const { return front_; }
  uint32_t causes() const { return causes_; }
  const std::vector<uint32_t>& bank(unsigned index) const { return banks_[index & 1]; }
  std::vector<uint32_t> front_patterns() const;
  // Active timing: clocks per tick, ticks per slot, blanking and on ticks.
  uint32_t active_p() const { return active_prescale_ + 1; }
  uint32_t active_s() const { return active_slot_; }
  uint32_t active_b() const { return active_blank_; }
  uint32_t active_on() const;
  // True at an edge that would be a frame boundary (from the state before it).
  bool boundary() const;

 private:
  void host_access(const PortsIn& in, bool& swap_cmd, uint32_t& cause_clear);
  bool frame_last() const;

  int grids_;
  // Register copies.
  bool scan_en_ = false, lzb_en_ = false, fil_en_ = false;
  uint32_t irq_en_ = 0, causes_ = 0;
  uint32_t prescale_ = 0, slot_len_ = 0, blank_len_ = 0, bright_ = 0;
  uint32_t fil_half_ = 0, fil_dead_ = 0;
  // Active copies.
  uint32_t active_prescale_ = 0, active_slot_ = 0, active_blank_ = 0, active_bright_ = 0;
  bool active_lzb_ = false;
  // Display memory.
  std::vector<uint32_t> banks_[2];
  unsigned front_ = 0;
  bool pending_ = false;
  // Scanner.
  bool run_ = false;
  uint32_t pre_ = 0, tick_ = 0;
  unsigned slot_ = 0;
  uint32_t pattern_q_ = 0;
  // Filament.
  bool frun_ = false;
  uint32_t fcount_ = 0, fil_half_active_ = 0, fil_dead_active_ = 0;
  // Outputs that are flops of their own.
  bool irq_ = false, ack_ = false, err_ = false;
  uint32_t dat_ = 0;
};

}  // namespace pvfd_tb
