// Checking Wishbone B4 classic master shared by the companion blocks' harnesses.
#include "pcom_wb_bfm.h"

#include <cstdio>

namespace pcom_tb {

namespace {
constexpr int RESPONSE_TIMEOUT = 8;
}  // namespace

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

WbMaster::WbMaster(const WbConfig& config, WbHost host)
    : config_(config), host_(std::move(host)) {}

void WbMaster::sample(bool ack, bool err, uint32_t data, uint64_t edge) {
  answered_now_ = false;
  if (ack && err) host_.fail("wb_ack_o and wb_err_o high together");
  if (ack || err) {
    if (!cyc_at_last_edge_) {
      host_.fail("response in a clock after an edge with CYC low");
    } else if (phase_ != Phase::ACTIVE) {
      host_.fail("response with no outstanding strobe");
    } else {
      answered_now_ = true;
      phase_ = Phase::CLOSING;
      answered_ = true;
      response_ack_ = ack;
      response_data_ = data;
      accept_edge_ = edge;
      if (strobe_age_ != 1)
        host_.fail("response after " + std::to_string(strobe_age_) + " " + config_.age_unit +
                   " to " + (drive_.we ? "write " : "read ") + hex(drive_.byte_addr));
      if (err && data != 0) host_.fail("ERR with non-zero wb_dat_o " + hex(data));
    }
  } else if (config_.flag_missing_response && phase_ == Phase::ACTIVE && strobe_age_ >= 1 &&
             strobe_age_ <= RESPONSE_TIMEOUT) {
    host_.fail("no response one clock after the strobe was taken, " + hex(drive_.byte_addr));
    strobe_age_ = RESPONSE_TIMEOUT + 1;  // reported once
  }
}

void WbMaster::end_sample() {
  if (phase_ == Phase::CLOSING && !answered_now_) phase_ = Phase::IDLE;
}

WbDrive WbMaster::drive(bool hold_start, bool count_edge) {
  if (pending_valid_ && phase_ == Phase::IDLE && !hold_start) {
    drive_ = pending_;
    pending_valid_ = false;
    phase_ = Phase::ACTIVE;
    strobe_age_ = 0;
  }
  WbDrive out;
  if (phase_ == Phase::ACTIVE || phase_ == Phase::CLOSING) {
    if (phase_ == Phase::ACTIVE && count_edge) ++strobe_age_;
    const bool drop = phase_ == Phase::CLOSING && abort_next_;
    out.cyc = !drop;
    out.stb = !drop || abort_keep_stb_;
    out.we = drive_.we;
    out.adr = (drive_.byte_addr & config_.addr_window_mask) >> 2;
    out.dat = drive_.data;
    out.sel = drive_.sel;
    if (drop) abort_next_ = false;
  } else {
    // Idle: CYC or STB alone, random request.
    const unsigned qualifier = static_cast<unsigned>(host_.rng() % 4);
    out.cyc = qualifier == 1;
    out.stb = qualifier == 2;
    out.we = host_.rng() & 1;
    out.adr = static_cast<uint32_t>(host_.rng()) & (config_.addr_window_mask >> 2);
    out.dat = static_cast<uint32_t>(host_.rng());
    out.sel = static_cast<uint32_t>(host_.rng()) & config_.sel_all;
  }
  cyc_at_last_edge_ = out.cyc;
  return out;
}

void WbMaster::clear() {
  pending_valid_ = false;
  phase_ = Phase::IDLE;
}

void WbMaster::end_transfer() { phase_ = Phase::IDLE; }

void WbMaster::begin_transfer(const WbRequest& request) {
  pending_ = request;
  pending_.sel &= config_.sel_all;
  pending_valid_ = true;
  answered_ = false;
}

bool WbMaster::finish_transfer(uint32_t* rdata) {
  for (int n = 0; n < 4 * RESPONSE_TIMEOUT; ++n) {
    if (!pending_valid_ && answered_) {
      if (rdata) *rdata = response_ack_ ? response_data_ : 0;
      return response_ack_;
    }
    host_.clock(1);
  }
  host_.fail(std::string("no response to ") + (pending_.we ? "write " : "read ") +
             hex(pending_.byte_addr));
  pending_valid_ = false;
  phase_ = Phase::IDLE;
  if (rdata) *rdata = 0;
  return false;
}

bool WbMaster::transfer(const WbRequest& request, uint32_t* rdata, bool held) {
  if (!held && max_gap_ > 0) {
    const int gap = static_cast<int>(host_.rng() % static_cast<uint64_t>(max_gap_ + 1));
    if (gap > 0) host_.clock(gap);
  }
  begin_transfer(request);
  if (config_.poll_for_response) {
    host_.clock(1);
    return finish_transfer(rdata);
  }
  for (int n = 0; n < RESPONSE_TIMEOUT + 2; ++n) {
    host_.clock(1);
    if (!pending_valid_ && phase_ == Phase::CLOSING) {
      if (rdata) *rdata = response_ack_ ? response_data_ : 0;
      return response_ack_;
    }
  }
  host_.fail(std::string("no response to ") + (request.we ? "write " : "read ") +
             hex(request.byte_addr));
  pending_valid_ = false;
  phase_ = Phase::IDLE;
  if (rdata) *rdata = 0;
  return false;
}

bool WbMaster::write(uint32_t byte_addr, uint32_t data, uint32_t sel) {
  return transfer(WbRequest{true, byte_addr, data, sel}, nullptr, false);
}

bool WbMaster::read(uint32_t byte_addr, uint32_t& data, uint32_t sel) {
  return transfer(WbRequest{false, byte_addr, 0, sel}, &data, false);
}

std::vector<bool> WbMaster::write_block(
    const std::vector<std::pair<uint32_t, uint32_t>>& transfers) {
  std::vector<bool> responses;
  for (size_t i = 0; i < transfers.size(); ++i)
    responses.push_back(transfer(
        WbRequest{true, transfers[i].first, transfers[i].second, config_.sel_all}, nullptr,
        i != 0));
  return responses;
}

std::vector<bool> WbMaster::read_block(const std::vector<uint32_t>& byte_addrs,
                                       std::vector<uint32_t>& data) {
  std::vector<bool> responses;
  data.assign(byte_addrs.size(), 0);
  for (size_t i = 0; i < byte_addrs.size(); ++i)
    responses.push_back(
        transfer(WbRequest{false, byte_addrs[i], 0, config_.sel_all}, &data[i], i != 0));
  return responses;
}

std::vector<bool> WbMaster::block(const std::vector<WbRequest>& transfers,
                                  std::vector<uint32_t>& data) {
  std::vector<bool> responses;
  data.assign(transfers.size(), 0);
  for (size_t i = 0; i < transfers.size(); ++i)
    responses.push_back(transfer(transfers[i], &data[i], i != 0));
  return responses;
}

bool WbMaster::abort_transfer(bool we, uint32_t byte_addr, uint32_t data, bool keep_stb,
                              int watch) {
  abort_next_ = true;
  abort_keep_stb_ = keep_stb;
  const bool ack = transfer(WbRequest{we, byte_addr, data, config_.sel_all}, nullptr, false);
  host_.clock(watch);  // a late response shows as a failure at the sample point
  return ack;
}

}  // namespace pcom_tb
