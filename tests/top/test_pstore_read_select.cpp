// Program-store reads with byte selects other than all four, driven by a pin-level master of
// its own, since the harness's bus model always reads with all four.
#include <climits>
#include <cstdint>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "Vpundit_calc.h"
#include "harness.h"
#include "verilated.h"

namespace {

constexpr int RESET_CLOCKS = 5;
constexpr int RESPONSE_TIMEOUT_CLOCKS = 8;
// doc/host.rst: an acknowledged program-store read answers after two wait states.
constexpr int PSTORE_READ_WAIT_STATES = 2;
constexpr uint32_t SEL_ALL = 0xF;
constexpr uint32_t TEST_WORD = 0x5A3C96E1;
constexpr uint32_t TEST_ADDR = 0x0A8;
// The neighbouring word holds the complement, and reads alternate between the two, so a
// read that kept stale data or masked byte lanes by the selects shows in every lane.
constexpr uint32_t OTHER_WORD = ~TEST_WORD;
constexpr uint32_t OTHER_ADDR = TEST_ADDR + 4;
constexpr uint32_t READ_SELECTS[] = {0x0, 0x1, 0x2, 0x4, 0x8, 0x7, 0xE, 0x5, SEL_ALL};

// A classic Wishbone master of its own, driving the pins directly: it holds the request from
// a falling edge through the rising edge at which the response is sampled.
class PinMaster {
 public:
  PinMaster(int digits, uint64_t seed) : context_(new VerilatedContext) {
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed & INT_MAX));
    context_->fatalOnError(false);
    context_->errorLimit(INT_MAX);
    Verilated::threadContextp(context_.get());
    top_.reset(new Vpundit_calc(context_.get(), "TOP"));
    if (digits != PCALC_DIGITS) errors_.push_back("built for another DIGITS");
    top_->clk_i = 0;
    top_->rst_i = 1;
    top_->wb_cyc_i = 0;
    top_->wb_stb_i = 0;
    top_->wb_we_i = 0;
    top_->wb_sel_i = 0;
    top_->wb_adr_i = 0;
    top_->wb_dat_i = 0;
    top_->kp_col_i = 0xF;
    top_->eval();
    for (int i = 0; i < RESET_CLOCKS; ++i) clock();
    top_->rst_i = 0;
    clock();
  }
  ~PinMaster() { top_->final(); }

  // One transfer; returns true for ACK, false for ERR or no response.
  bool transfer(bool write, uint32_t byte_addr, uint32_t sel, uint32_t wdata, uint32_t& rdata,
                int& wait_states) {
    top_->wb_cyc_i = 1;
    top_->wb_stb_i = 1;
    top_->wb_we_i = write;
    top_->wb_sel_i = sel;
    top_->wb_adr_i = byte_addr >> 2;
    top_->wb_dat_i = wdata;
    bool ack = false;
    wait_states = 0;
    for (int clocks = 1; clocks <= RESPONSE_TIMEOUT_CLOCKS; ++clocks) {
      clock();
      if (top_->wb_ack_o || top_->wb_err_o) {
        ack = top_->wb_ack_o && !top_->wb_err_o;
        rdata = top_->wb_dat_o;
        wait_states = clocks;
        break;
      }
    }
    // The slave's response is sampled at the next rising edge: the request stays until then.
    clock();
    top_->wb_cyc_i = 0;
    top_->wb_stb_i = 0;
    top_->wb_we_i = 0;
    clock();
    return ack;
  }

  std::vector<std::string>& errors() {
    if (context_->errorCount() != 0 && !sva_reported_) {
      errors_.push_back("bound SVA checker fired");
      sva_reported_ = true;
    }
    return errors_;
  }

 private:
  // Falling edge (inputs change there), then the rising edge.
  void clock() {
    top_->clk_i = 0;
    top_->eval();
    context_->timeInc(1);
    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(1);
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vpundit_calc> top_;
  std::vector<std::string> errors_;
  bool sva_reported_ = false;
};

std::string hex32(uint32_t value) { return pcalc_tb::hex64(value); }

}  // namespace

// doc/host.rst: only a program-store write needs all four byte selects; a read while halted
// is answered with ACK and the whole word whatever the selects, after two wait states.
PCALC_TOP_TEST(pstore_read_any_select) {
  PinMaster bus(digits, pcalc_tb::SEED_FJORD);
  uint32_t data = 0;
  int wait_states = 0;
  if (!bus.transfer(true, TEST_ADDR, SEL_ALL, TEST_WORD, data, wait_states))
    failures.push_back("program-store write with all selects not acknowledged");
  if (!bus.transfer(true, OTHER_ADDR, SEL_ALL, OTHER_WORD, data, wait_states))
    failures.push_back("program-store write of the neighbouring word not acknowledged");
  int reads = 0;
  for (uint32_t sel : READ_SELECTS) {
    for (const auto& target : {std::pair<uint32_t, uint32_t>{TEST_ADDR, TEST_WORD},
                               std::pair<uint32_t, uint32_t>{OTHER_ADDR, OTHER_WORD}}) {
      data = 0;
      ++reads;
      const std::string what = "program-store read of " + hex32(target.first) + " with sel " + std::to_string(sel);
      if (!bus.transfer(false, target.first, sel, 0, data, wait_states)) {
        failures.push_back(what + " not acknowledged");
        continue;
      }
      if (data != target.second)
        failures.push_back(what + ": expected " + hex32(target.second) + ", got " + hex32(data));
      if (wait_states != PSTORE_READ_WAIT_STATES)
        failures.push_back(what + ": " + std::to_string(wait_states) + " wait states");
    }
  }
  for (const auto& error : bus.errors()) failures.push_back(error);
  notes.push_back("selects=" + std::to_string(sizeof(READ_SELECTS) / sizeof(READ_SELECTS[0])) +
                  " reads=" + std::to_string(reads));
}
