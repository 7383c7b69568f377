// Top-level Verilator harness for pundit_vfd (see vfd_harness.h for the timing).
#include "vfd_harness.h"

#include <climits>
#include <cstdio>

#include "Vpundit_vfd.h"
#include "verilated.h"

namespace pvfd_tb {

namespace {
constexpr int RESPONSE_TIMEOUT = 8;
constexpr size_t FAILURES_KEPT = 48;
constexpr size_t MISMATCHES_REPORTED = 8;
constexpr uint64_t SWAP_TIMEOUT_FRAMES = 3;
int g_argc = 0;
char** g_argv = nullptr;
}  // namespace

void set_command_args(int argc, char** argv) {
  g_argc = argc;
  g_argv = argv;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::vector<VfdTestEntry>& vfd_tests() {
  static std::vector<VfdTestEntry> registry;
  return registry;
}

struct Harness::Context {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vpundit_vfd> top;
};

Harness::Harness(int grids, uint64_t seed, const std::string& name)
    : sim_(new Context), grids_(grids), name_(name), model_(grids), tube_(grids),
      rng_state_(seed) {
  sim_->context.reset(new VerilatedContext);
  if (g_argc > 0) sim_->context->commandArgs(g_argc, g_argv);
  // Random initial state of every flop, from the test's named seed.
  sim_->context->randReset(2);
  sim_->context->randSeed(static_cast<int>(seed & INT_MAX));
  sim_->context->fatalOnError(false);
  sim_->context->errorLimit(INT_MAX);
  Verilated::threadContextp(sim_->context.get());
  sim_->top.reset(new Vpundit_vfd(sim_->context.get(), "TOP"));
#ifdef PVFD_GRIDS
  if (grids != PVFD_GRIDS)
    fail("harness built for GRIDS=" + std::to_string(PVFD_GRIDS) + ", test asked for " +
         std::to_string(grids));
#endif
  Vpundit_vfd& top = *sim_->top;
  top.clk_i = 0;
  top.rst_i = 1;
  top.wb_cyc_i = 0;
  top.wb_stb_i = 0;
  top.wb_we_i = 0;
  top.wb_adr_i = 0;
  top.wb_dat_i = 0;
  top.wb_sel_i = 0;
  top.eval();
  reset();
}

Harness::~Harness() {
  if (sim_ && sim_->top) sim_->top->final();
}

Vpundit_vfd& Harness::dut() { return *sim_->top; }

uint64_t Harness::rng() {
  // splitmix64: a small generator whose stream depends only on the named seed.
  uint64_t z = (rng_state_ += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

void Harness::add_cycle_hook(std::function<void(Harness&)> hook) {
  hooks_.push_back(std::move(hook));
}

void Harness::compare_outputs() {
  Vpundit_vfd& top = *sim_->top;
  const PortsOut expected = model_.outputs();
  struct Field {
    const char* name;
    uint64_t want;
    uint64_t got;
  };
  const Field fields[] = {
      {"grid_o", expected.grid, top.grid_o},
      {"anode_o", expected.anode, top.anode_o},
      {"fil_a_o", expected.fil_a, top.fil_a_o},
      {"fil_b_o", expected.fil_b, top.fil_b_o},
      {"irq_o", expected.irq, top.irq_o},
      {"wb_ack_o", expected.ack, top.wb_ack_o},
      {"wb_err_o", expected.err, top.wb_err_o},
      {"wb_dat_o", expected.data, top.wb_dat_o},
  };
  std::string text;
  for (const Field& field : fields)
    if (field.want != field.got)
      text += std::string(text.empty() ? "" : ", ") + field.name + " model " + hex(field.want) +
              " rtl " + hex(field.got);
  if (text.empty()) return;
  if (mismatches_ < MISMATCHES_REPORTED) fail("model mismatch: " + text);
  if (mismatches_ == MISMATCHES_REPORTED) fail("further model mismatches not listed");
  ++mismatches_;
}

void Harness::clock(int count) {
  Vpundit_vfd& top = *sim_->top;
  for (int n = 0; n < count; ++n) {
    top.clk_i = 0;
    top.eval();
    sim_->context->timeInc(1);

    // Sample point: outputs of rising edge cycles_. Edge 0 is none: initial state.
    if (cycles_ > 0) {
      if (model_check_) compare_outputs();
      tube_.sample(cycles_, top.grid_o, top.anode_o, top.fil_a_o, top.fil_b_o);
      if (tube_.faults().size() > tube_faults_seen_) {
        for (size_t i = tube_faults_seen_; i < tube_.faults().size(); ++i)
          fail("tube: " + tube_.faults()[i]);
        tube_faults_seen_ = tube_.faults().size();
      }
      const bool ack = top.wb_ack_o, err = top.wb_err_o;
      bool answered_now = false;
      if (ack && err) fail("wb_ack_o and wb_err_o high together");
      if (ack || err) {
        if (!cyc_at_last_edge_) {
          fail("response in a clock after an edge with CYC low");
        } else if (phase_ != Phase::ACTIVE) {
          fail("response with no outstanding strobe");
        } else {
          answered_now = true;
          phase_ = Phase::CLOSING;
          response_ack_ = ack;
          response_data_ = top.wb_dat_o;
          accept_edge_ = cycles_;
          if (strobe_age_ != 1)
            fail("response after " + std::to_string(strobe_age_) + " wait states to " +
                 (drive_.we ? "write " : "read ") + hex(drive_.byte_addr));
          if (err && top.wb_dat_o != 0) fail("ERR with non-zero wb_dat_o " + hex(top.wb_dat_o));
        }
      }
      for (auto& hook : hooks_) hook(*this);
      if (phase_ == Phase::CLOSING && !answered_now) phase_ = Phase::IDLE;
    }

    // Drive for the coming rising edge.
    if (pending_valid_ && phase_ == Phase::IDLE && !in_reset_) {
      drive_ = pending_;
      pending_valid_ = false;
      phase_ = Phase::ACTIVE;
      strobe_age_ = 0;
    }
    if (phase_ == Phase::ACTIVE || phase_ == Phase::CLOSING) {
      if (phase_ == Phase::ACTIVE) ++strobe_age_;
      const bool drop = phase_ == Phase::CLOSING && abort_next_;
      top.wb_cyc_i = !drop;
      top.wb_stb_i = !drop || abort_keep_stb_;
      top.wb_we_i = drive_.we;
      top.wb_adr_i = (drive_.byte_addr & ADDR_WINDOW_MASK) >> 2;
      top.wb_dat_i = drive_.data;
      top.wb_sel_i = drive_.sel;
      if (drop) abort_next_ = false;
    } else {
      // Idle: CYC or STB alone, random request.
      const unsigned qualifier = static_cast<unsigned>(rng() % 4);
      top.wb_cyc_i = qualifier == 1;
      top.wb_stb_i = qualifier == 2;
      top.wb_we_i = rng() & 1;
      top.wb_adr_i = static_cast<uint32_t>(rng()) & (ADDR_WINDOW_MASK >> 2);
      top.wb_dat_i = static_cast<uint32_t>(rng());
      top.wb_sel_i = static_cast<uint32_t>(rng()) & SEL_ALL;
    }
    cyc_at_last_edge_ = top.wb_cyc_i != 0;
    top.eval();

    PortsIn in;
    in.rst = top.rst_i;
    in.cyc = top.wb_cyc_i;
    in.stb = top.wb_stb_i;
    in.we = top.wb_we_i;
    in.byte_addr = static_cast<uint32_t>(top.wb_adr_i) << 2;
    in.sel = top.wb_sel_i;
    in.data = top.wb_dat_i;
    top.clk_i = 1;
    top.eval();
    sim_->context->timeInc(1);
    ++cycles_;
    model_.edge(in);

    const int errors = static_cast<int>(sim_->context->errorCount());
    if (errors != assert_errors_seen_) {
      fail("bound SVA checker fired (" + std::to_string(errors - assert_errors_seen_) +
           " message(s) above)");
      assert_errors_seen_ = errors;
    }
  }
}

void Harness::run_to(uint64_t edge) {
  while (cycles_ < edge) clock(1);
}

void Harness::reset(int count) {
  in_reset_ = true;
  pending_valid_ = false;
  phase_ = Phase::IDLE;
  sim_->top->rst_i = 1;
  clock(count);
  sim_->top->rst_i = 0;
  in_reset_ = false;
}

bool Harness::wait_until(const std::function<bool(Harness&)>& cond, uint64_t max_cycles) {
  for (uint64_t n = 0; n < max_cycles; ++n) {
    if (cond(*this)) return true;
    clock(1);
  }
  return cond(*this);
}

bool Harness::transfer(bool we, uint32_t byte_addr, uint32_t data, unsigned sel,
                       uint32_t* rdata, bool held) {
  if (!held && max_gap_ > 0) {
    const int gap = static_cast<int>(rng() % static_cast<uint64_t>(max_gap_ + 1));
    if (gap > 0) clock(gap);
  }
  pending_ = Request{we, byte_addr, data, sel & SEL_ALL};
  pending_valid_ = true;
  for (int n = 0; n < RESPONSE_TIMEOUT + 2; ++n) {
    clock(1);
    if (!pending_valid_ && phase_ == Phase::CLOSING) {
      if (rdata) *rdata = response_ack_ ? response_data_ : 0;
      return response_ack_;
    }
  }
  fail(std::string("no response to ") + (we ? "write " : "read ") + hex(byte_addr));
  pending_valid_ = false;
  phase_ = Phase::IDLE;
  if (rdata) *rdata = 0;
  return false;
}

bool Harness::write(uint32_t byte_addr, uint32_t data, unsigned sel) {
  return transfer(true, byte_addr, data, sel, nullptr, false);
}

bool Harness::read(uint32_t byte_addr, uint32_t& data) {
  return transfer(false, byte_addr, 0, SEL_ALL, &data, false);
}

std::vector<bool> Harness::write_block(
    const std::vector<std::pair<uint32_t, uint32_t>>& transfers) {
  std::vector<bool> responses;
  for (size_t i = 0; i < transfers.size(); ++i)
    responses.push_back(
        transfer(true, transfers[i].first, transfers[i].second, SEL_ALL, nullptr, i != 0));
  return responses;
}

std::vector<bool> Harness::read_block(const std::vector<uint32_t>& byte_addrs,
                                      std::vector<uint32_t>& data) {
  std::vector<bool> responses;
  data.assign(byte_addrs.size(), 0);
  for (size_t i = 0; i < byte_addrs.size(); ++i)
    responses.push_back(transfer(false, byte_addrs[i], 0, SEL_ALL, &data[i], i != 0));
  return responses;
}

bool Harness::abort_transfer(bool we, uint32_t byte_addr, uint32_t data, bool keep_stb,
                             int watch) {
  abort_next_ = true;
  abort_keep_stb_ = keep_stb;
  const bool ack = transfer(we, byte_addr, data, SEL_ALL, nullptr, false);
  clock(watch);  // a late response shows as a failure in clock()
  return ack;
}

void Harness::set(uint32_t byte_addr, uint32_t value) {
  if (!write(byte_addr, value)) fail("ERR on write of " + hex(value) + " to " + hex(byte_addr));
}

uint32_t Harness::get(uint32_t byte_addr) {
  uint32_t value = 0;
  if (!read(byte_addr, value)) fail("ERR on read of " + hex(byte_addr));
  return value;
}

void Harness::show(const std::vector<uint32_t>& entries, bool wait) {
  std::vector<std::pair<uint32_t, uint32_t>> block;
  for (size_t k = 0; k < entries.size(); ++k)
    block.push_back({ADDR_BACK + 4 * static_cast<uint32_t>(k), entries[k]});
  block.push_back({ADDR_COMMAND, COMMAND_SWAP});
  const std::vector<bool> acks = write_block(block);
  for (size_t i = 0; i < acks.size(); ++i)
    if (!acks[i]) fail("ERR on display write " + hex(block[i].first));
  if (!wait) return;
  const uint64_t frame = static_cast<uint64_t>(grids_) * model_.active_s() * model_.active_p();
  if (!wait_until([](Harness& h) { return !h.model().swap_pending(); },
                  SWAP_TIMEOUT_FRAMES * frame + 4))
    fail("swap did not happen");
}

void Harness::timing(uint32_t clocks_per_tick, uint32_t slot, uint32_t blank, uint32_t bright) {
  set(ADDR_PRESCALE, clocks_per_tick - 1);
  set(ADDR_SLOT, slot | (blank << SLOT_BLANK_LSB));
  set(ADDR_BRIGHT, bright);
}

void Harness::fail(const std::string& message) {
  ++failure_total_;
  if (failures_.size() < FAILURES_KEPT)
    failures_.push_back("@" + std::to_string(cycles_) + " " + message);
}

void Harness::note(const std::string& figure) { notes_.push_back(figure); }

void Harness::report(std::vector<std::string>& failures, std::vector<std::string>& notes) const {
  for (const auto& text : failures_) failures.push_back(name_ + ": " + text);
  if (failure_total_ > failures_.size())
    failures.push_back(name_ + ": " + std::to_string(failure_total_ - failures_.size()) +
                       " more failures");
  for (const auto& text : notes_) notes.push_back(text);
}

bool Harness::expect_eq(const std::string& what, uint64_t expected, uint64_t actual) {
  if (expected == actual) return true;
  fail(what + ": expected " + hex(expected) + ", got " + hex(actual));
  return false;
}

void Harness::check_tube() {
  for (size_t i = tube_faults_seen_; i < tube_.faults().size(); ++i)
    fail("tube: " + tube_.faults()[i]);
  tube_faults_seen_ = tube_.faults().size();
}

}  // namespace pvfd_tb
