// Checking Wishbone B4 classic master shared by the companion blocks' harnesses: the
// transfer state, the response checks at the sample point and the drive for the next edge;
// each harness moves the values between this model and its own ports.
#pragma once
#include <cstdint>
#include <functional>
#include <string>
#include <utility>
#include <vector>

namespace pcom_tb {

std::string hex(uint64_t value);

// What the model needs from its harness: a whole clock, the test's named random stream and
// a test failure at the present clock.
struct WbHost {
  std::function<void(int)> clock;
  std::function<uint64_t()> rng;
  std::function<void(const std::string&)> fail;
};

// The host functions of a harness with clock(int), rng() and fail(message).
template <class Harness>
WbHost wb_host(Harness& harness) {
  return WbHost{[&harness](int count) { harness.clock(count); },
                [&harness] { return harness.rng(); },
                [&harness](const std::string& message) { harness.fail(message); }};
}

// How one block's harness times and checks its transfers.
struct WbConfig {
  uint32_t addr_window_mask = 0;
  uint32_t sel_all = 0;
  // Name of what the strobe age counts, in the wait-state failure.
  const char* age_unit = "wait states";
  // Fail at the first sample point past the one wait state that brings no response.
  bool flag_missing_response = false;
  // true: a transfer is begun, then finished by polling for its response (finish_transfer);
  // false: it waits a fixed number of clocks and returns in the clock of its response.
  bool poll_for_response = false;
};

struct WbRequest {
  bool we = false;
  uint32_t byte_addr = 0;
  uint32_t data = 0;
  uint32_t sel = 0;
};

// Master port values for the coming rising edge; adr is the word address.
struct WbDrive {
  bool cyc = false;
  bool stb = false;
  bool we = false;
  uint32_t adr = 0;
  uint32_t dat = 0;
  uint32_t sel = 0;
};

// A transfer drives CYC, STB and the request at a falling edge and holds them until it
// samples ACK or ERR, then keeps them through the edge that ends the response clock unless
// the next transfer of a block follows. The checks: one response per strobe, exactly one
// wait state, never ACK and ERR together, no response without an outstanding strobe or
// after an edge with CYC low, read data 0 with ERR, and a time-out. Idle clocks drive a
// random request with CYC or STB (never both) high.
class WbMaster {
 public:
  WbMaster(const WbConfig& config, WbHost host);

  // At the sample point of the clock whose outputs came from rising edge `edge`.
  void sample(bool ack, bool err, uint32_t data, uint64_t edge);
  bool answered_now() const { return answered_now_; }
  // After the harness's cycle hooks: a response clock with no new response ends the transfer.
  void end_sample();
  // The request for the coming rising edge. hold_start keeps a waiting transfer from
  // starting; count_edge counts that edge in the strobe age.
  WbDrive drive(bool hold_start, bool count_edge);
  // Drops any waiting and outstanding transfer (a reset).
  void clear();
  // Ends the outstanding transfer: the master starts again from idle.
  void end_transfer();

  void set_max_gap(int max_gap) { max_gap_ = max_gap < 0 ? 0 : max_gap; }
  bool transfer(const WbRequest& request, uint32_t* rdata, bool held);
  bool write(uint32_t byte_addr, uint32_t data, uint32_t sel);
  bool read(uint32_t byte_addr, uint32_t& data, uint32_t sel);
  std::vector<bool> write_block(const std::vector<std::pair<uint32_t, uint32_t>>& transfers);
  std::vector<bool> read_block(const std::vector<uint32_t>& byte_addrs,
                               std::vector<uint32_t>& data);
  std::vector<bool> block(const std::vector<WbRequest>& transfers, std::vector<uint32_t>& data);
  bool abort_transfer(bool we, uint32_t byte_addr, uint32_t data, bool keep_stb, int watch);
  void begin_transfer(const WbRequest& request);
  bool finish_transfer(uint32_t* rdata);
  uint64_t last_accept_edge() const { return accept_edge_; }
  uint32_t last_read_data() const { return response_data_; }

 private:
  enum class Phase { IDLE, ACTIVE, CLOSING };
  WbConfig config_;
  WbHost host_;
  int max_gap_ = 2;
  Phase phase_ = Phase::IDLE;
  WbRequest drive_;
  bool pending_valid_ = false;
  WbRequest pending_;
  int strobe_age_ = 0;
  bool abort_next_ = false;  // drop CYC in the response clock of the coming transfer
  bool abort_keep_stb_ = false;
  bool cyc_at_last_edge_ = false;
  bool response_ack_ = false;
  bool answered_ = false;  // the last transfer begun has had its response
  bool answered_now_ = false;
  uint32_t response_data_ = 0;
  uint64_t accept_edge_ = 0;
};

}  // namespace pcom_tb
