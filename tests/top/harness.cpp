// Top-level Verilator harness for pundit_calc: clocking, random initial state, the checking
// Wishbone bus-functional model and host-side convenience calls (see harness.h for the timing).
#include "harness.h"

#include <cctype>
#include <climits>
#include <cstdio>
#include <fstream>
#include <random>
#include <sstream>

#include "Vpundit_calc.h"
#include "alu_model.h"
#include "seq_model.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace pcalc_tb {

namespace {
// Longest wait for a response before the BFM gives up on a strobe.
constexpr int RESPONSE_TIMEOUT = 8;
constexpr int DEFAULT_MAX_GAP = 2;
constexpr int CSR_POLL_GAP = 0;
constexpr uint32_t ADDR_WINDOW_MASK = 0xFFF;
constexpr int FAILURES_KEPT = 64;

bool is_pstore(uint32_t byte_addr) { return byte_addr <= ADDR_PSTORE_LAST; }

int g_argc = 0;
char** g_argv = nullptr;
}  // namespace

void set_command_args(int argc, char** argv) {
  g_argc = argc;
  g_argv = argv;
}

uint32_t encode(unsigned op, unsigned rd, unsigned rs, unsigned cnt, unsigned next, unsigned cond,
                unsigned imm) {
  return pcalc_model::isa::encode(op, rd, rs, cnt, next, cond, imm);
}

// Sixteen digits: the widest register; narrower values simply have leading zeros.
uint64_t to_bcd(uint64_t value) { return pcalc_model::bcd_from_uint(value, 16); }

uint64_t from_bcd(uint64_t bcd) { return pcalc_model::uint_from_bcd(bcd, 16); }

std::string hex64(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::vector<uint32_t> load_hex(const std::string& path) {
  std::vector<uint32_t> words;
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    const size_t first = line.find_first_not_of(" \t\r");
    if (first == std::string::npos || line[first] == '#' || line.compare(first, 2, "//") == 0)
      continue;
    words.push_back(static_cast<uint32_t>(std::stoul(line.substr(first), nullptr, 16)));
  }
  return words;
}

// The DUT's bus inputs as the BFM drives them.
struct BusDrive {
  bool cyc = false;
  bool stb = false;
  bool we = false;
  uint32_t byte_addr = 0;
  uint32_t data = 0;
  unsigned sel = 0;
};

struct Harness::Impl {
  int digits;
  std::string name;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vpundit_calc> top;
  std::mt19937_64 rng;
  uint64_t cycle_count = 0;
  std::vector<std::function<void(Harness&)>> hooks;
  std::vector<std::string> failures;
  std::vector<std::string> notes;
  size_t failure_total = 0;
  int max_gap = DEFAULT_MAX_GAP;
  bool irq_en = false;
  bool in_reset = false;
  // BFM state: the strobe now on the bus and whether its response was seen.
  enum class Phase { IDLE, ACTIVE, CLOSING, ABORTING };
  // CLOSING: response sampled, bus held through that edge. ABORTING: a request held for a
  // set number of edges whatever the responses, then CYC dropped (abort_transfer).
  Phase phase = Phase::IDLE;
  BusDrive drive;
  bool pending_valid = false;
  BusDrive pending;
  int strobe_age = 0;
  bool response_ack = false;
  uint32_t response_data = 0;
  uint64_t response_cycle = 0;
  int response_wait = 0;
  int assert_errors_seen = 0;
  bool cyc_at_last_edge = false;  // what the BFM drove on wb_cyc_i for the last rising edge
  // abort_transfer: request queued, edges it still holds CYC for, STB at the CYC-low edge,
  // and the responses sampled meanwhile.
  bool abort_pending = false;
  int abort_edges_left = 0;
  bool abort_keep_stb = false;
  std::vector<AbortResponse> abort_responses;
  int late_responses = 0;
};

Harness::Harness(int digits, uint64_t seed, const std::string& name) : impl_(new Impl) {
  Impl& s = *impl_;
  s.digits = digits;
  s.name = name;
  s.rng.seed(seed);
  s.context.reset(new VerilatedContext);
  if (g_argc > 0) s.context->commandArgs(g_argc, g_argv);
  // Random initial state of every flop and memory, from the test's named seed.
  s.context->randReset(2);
  s.context->randSeed(static_cast<int>(seed & INT_MAX));
  // An SVA failure counts as an error and the simulation goes on; clock() records it.
  s.context->fatalOnError(false);
  s.context->errorLimit(INT_MAX);
  Verilated::threadContextp(s.context.get());
  s.top.reset(new Vpundit_calc(s.context.get(), "TOP"));
#ifdef PCALC_DIGITS
  if (digits != PCALC_DIGITS)
    fail("harness built for DIGITS=" + std::to_string(PCALC_DIGITS) + ", test asked for " +
         std::to_string(digits));
#endif
  Vpundit_calc& top = *s.top;
  top.clk_i = 0;
  top.rst_i = 1;
  top.wb_cyc_i = 0;
  top.wb_stb_i = 0;
  top.wb_we_i = 0;
  top.wb_adr_i = 0;
  top.wb_dat_i = 0;
  top.wb_sel_i = 0;
  top.kp_col_i = 0xF;
  top.eval();
  reset();
}

Harness::~Harness() {
  if (impl_ && impl_->top) impl_->top->final();
#if VM_COVERAGE
  // Coverage builds: each harness has its own context, so each writes its own file, named
  // from +verilator+coverage+file+BASE, the test name and a running count.
  if (impl_ && impl_->top) {
    static int coverage_files = 0;
    std::string tag = impl_->name;
    for (char& letter : tag)
      if (!std::isalnum(static_cast<unsigned char>(letter))) letter = '_';
    impl_->context->coveragep()->write(impl_->context->coverageFilename() + "_" + tag + "_" +
                                       std::to_string(coverage_files++) + ".dat");
  }
#endif
}

Vpundit_calc& Harness::dut() { return *impl_->top; }
int Harness::digits() const { return impl_->digits; }
const std::string& Harness::name() const { return impl_->name; }
uint64_t Harness::cycles() const { return impl_->cycle_count; }
void Harness::add_cycle_hook(std::function<void(Harness&)> hook) {
  impl_->hooks.push_back(std::move(hook));
}
void Harness::set_max_gap(int max_gap) { impl_->max_gap = max_gap < 0 ? 0 : max_gap; }
uint64_t Harness::last_response_cycle() const { return impl_->response_cycle; }
int Harness::last_wait_states() const { return impl_->response_wait; }

void Harness::clock(int cycles) {
  Impl& s = *impl_;
  Vpundit_calc& top = *s.top;
  for (int n = 0; n < cycles; ++n) {
    top.clk_i = 0;
    top.eval();
    s.context->timeInc(1);

    // Sample point: outputs are those of the last rising edge.
    // Before the first reset edge the response flops hold their random initial state.
    const bool unreset = s.in_reset && s.cycle_count == 0;
    const bool ack = top.wb_ack_o && !unreset;
    const bool err = top.wb_err_o && !unreset;
    if (ack && err) fail("wb_ack_o and wb_err_o high together");
    bool answered_now = false;
    if (ack || err) {
      if (s.in_reset) {
        fail("Wishbone response during reset");
      } else if (!s.cyc_at_last_edge) {
        ++s.late_responses;
        fail(std::string("wb_") + (ack ? "ack" : "err") +
             "_o in a clock after an edge with CYC low (" + (s.drive.we ? "write " : "read ") +
             hex64(s.drive.byte_addr) + ")");
      } else if (s.phase == Impl::Phase::ABORTING) {
        s.abort_responses.push_back(AbortResponse{ack, s.strobe_age, top.wb_dat_o});
      } else if (s.phase != Impl::Phase::ACTIVE) {
        fail(std::string("wb_") + (ack ? "ack" : "err") + "_o with no outstanding strobe");
      } else {
        s.phase = Impl::Phase::CLOSING;
        answered_now = true;
        s.response_ack = ack;
        s.response_data = top.wb_dat_o;
        s.response_cycle = s.cycle_count;
        s.response_wait = s.strobe_age;
        const bool pstore_read = is_pstore(s.drive.byte_addr) && !s.drive.we;
        // One wait state, two for an acknowledged program-store read; ERR always after one.
        const bool wait_ok = (pstore_read && ack) ? s.strobe_age == 2 : s.strobe_age == 1;
        if (!wait_ok)
          fail("response after " + std::to_string(s.strobe_age) + " wait states to " +
               std::string(s.drive.we ? "write " : "read ") + hex64(s.drive.byte_addr));
        if (err && !s.drive.we && top.wb_dat_o != 0)
          fail("ERR read returned non-zero data " + hex64(top.wb_dat_o));
      }
    }
    for (auto& hook : s.hooks) hook(*this);

    // Drive for the coming rising edge. A transfer answered at this sample point keeps the
    // bus through the edge that ends it; the next one, if queued, starts a clock later.
    if (s.phase == Impl::Phase::CLOSING && !answered_now) {
      s.phase = Impl::Phase::IDLE;
    }
    if (s.pending_valid && s.phase == Impl::Phase::IDLE) {
      s.drive = s.pending;
      s.pending_valid = false;
      s.phase = s.abort_pending ? Impl::Phase::ABORTING : Impl::Phase::ACTIVE;
      s.abort_pending = false;
      s.strobe_age = 0;
    }
    if (s.phase == Impl::Phase::ABORTING && s.abort_edges_left == 0) {
      // The CYC-low edge: the request stays, STB only if asked, then the bus goes idle.
      top.wb_cyc_i = 0;
      top.wb_stb_i = s.abort_keep_stb;
      top.wb_we_i = s.drive.we;
      top.wb_adr_i = (s.drive.byte_addr & ADDR_WINDOW_MASK) >> 2;
      top.wb_dat_i = s.drive.data;
      top.wb_sel_i = s.drive.sel;
      s.phase = Impl::Phase::IDLE;
    } else if (s.phase != Impl::Phase::IDLE) {
      if (s.phase == Impl::Phase::ABORTING) --s.abort_edges_left;
      if (s.phase == Impl::Phase::ACTIVE || s.phase == Impl::Phase::ABORTING) ++s.strobe_age;
      top.wb_cyc_i = 1;
      top.wb_stb_i = 1;
      top.wb_we_i = s.drive.we;
      top.wb_adr_i = (s.drive.byte_addr & ADDR_WINDOW_MASK) >> 2;
      top.wb_dat_i = s.drive.data;
      top.wb_sel_i = s.drive.sel;
    } else {
      // Idle: random qualifiers one at a time, random payload.
      const unsigned qualifier = static_cast<unsigned>(s.rng() % 4);
      top.wb_cyc_i = qualifier == 1;
      top.wb_stb_i = qualifier == 2;
      top.wb_we_i = s.rng() & 1;
      top.wb_adr_i = static_cast<uint32_t>(s.rng()) & (ADDR_WINDOW_MASK >> 2);
      top.wb_dat_i = static_cast<uint32_t>(s.rng());
      top.wb_sel_i = static_cast<uint32_t>(s.rng()) & 0xF;
    }
    s.cyc_at_last_edge = top.wb_cyc_i != 0;
    top.eval();

    top.clk_i = 1;
    top.eval();
    s.context->timeInc(1);
    ++s.cycle_count;

    const int errors = static_cast<int>(s.context->errorCount());
    if (errors != s.assert_errors_seen) {
      fail("bound SVA checker fired (" + std::to_string(errors - s.assert_errors_seen) +
           " message(s) above)");
      s.assert_errors_seen = errors;
    }
  }
}

void Harness::reset(int cycles) {
  Impl& s = *impl_;
  s.in_reset = true;
  s.pending_valid = false;
  s.abort_pending = false;
  s.phase = Impl::Phase::IDLE;
  s.top->rst_i = 1;
  clock(cycles);
  s.top->rst_i = 0;
  s.in_reset = false;
  s.irq_en = false;
}

bool Harness::wait_until(const std::function<bool(Harness&)>& cond, uint64_t max_cycles) {
  for (uint64_t n = 0; n < max_cycles; ++n) {
    clock(1);
    if (cond(*this)) return true;
  }
  return false;
}

bool Harness::transfer(bool we, uint32_t byte_addr, uint32_t wdata, unsigned sel,
                       uint32_t* rdata, bool held) {
  Impl& s = *impl_;
  if (!held) {
    const int gap = s.max_gap == 0 ? 0 : static_cast<int>(s.rng() % (s.max_gap + 1));
    if (gap > 0) clock(gap);
  }
  s.pending = BusDrive{true, true, we, byte_addr, wdata, sel & 0xFu};
  s.pending_valid = true;
  for (int n = 0; n < RESPONSE_TIMEOUT + 2; ++n) {
    clock(1);
    if (!s.pending_valid && s.phase == Impl::Phase::CLOSING) {
      if (rdata) *rdata = s.response_ack ? s.response_data : 0;
      return s.response_ack;
    }
  }
  fail(std::string("no response to ") + (we ? "write " : "read ") + hex64(byte_addr));
  s.pending_valid = false;
  s.phase = Impl::Phase::IDLE;
  if (rdata) *rdata = 0;
  return false;
}

Harness::AbortResult Harness::abort_transfer(bool we, uint32_t byte_addr, uint32_t wdata,
                                             unsigned sel, int hold_clocks, bool keep_stb,
                                             int watch_clocks) {
  Impl& s = *impl_;
  AbortResult result;
  const int gap = s.max_gap == 0 ? 0 : static_cast<int>(s.rng() % (s.max_gap + 1));
  if (gap > 0) clock(gap);
  s.pending = BusDrive{true, true, we, byte_addr, wdata, sel & 0xFu};
  s.pending_valid = true;
  s.abort_pending = true;
  s.abort_edges_left = hold_clocks < 0 ? 1 : hold_clocks + 1;
  s.abort_keep_stb = keep_stb;
  s.abort_responses.clear();
  const int late_before = s.late_responses;
  // Clock until the CYC-low edge has been driven; wb_dat_o after each clock is the value of
  // the clock that edge began.
  uint32_t data_now = s.top->wb_dat_o;
  while (s.pending_valid || s.phase == Impl::Phase::ABORTING) {
    data_now = s.top->wb_dat_o;
    clock(1);
  }
  result.data_before = data_now;
  for (int n = 0; n <= watch_clocks; ++n) {
    if (s.top->wb_dat_o != result.data_before) result.data_kept = false;
    if (n < watch_clocks) clock(1);
  }
  result.responses = s.abort_responses;
  result.late_responses = s.late_responses - late_before;
  return result;
}

bool Harness::write(uint32_t byte_addr, uint32_t data, unsigned sel) {
  return transfer(true, byte_addr, data, sel, nullptr, false);
}

bool Harness::read(uint32_t byte_addr, uint32_t& data) {
  return transfer(false, byte_addr, 0, 0xF, &data, false);
}

std::vector<bool> Harness::write_block(
    const std::vector<std::pair<uint32_t, uint32_t>>& transfers) {
  std::vector<bool> responses;
  for (size_t i = 0; i < transfers.size(); ++i)
    responses.push_back(
        transfer(true, transfers[i].first, transfers[i].second, 0xF, nullptr, i != 0));
  return responses;
}

std::vector<bool> Harness::read_block(const std::vector<uint32_t>& byte_addrs,
                                      std::vector<uint32_t>& data) {
  std::vector<bool> responses;
  data.assign(byte_addrs.size(), 0);
  for (size_t i = 0; i < byte_addrs.size(); ++i)
    responses.push_back(transfer(false, byte_addrs[i], 0, 0xF, &data[i], i != 0));
  return responses;
}

void Harness::load_program(const std::vector<uint32_t>& words, unsigned base) {
  for (size_t i = 0; i < words.size(); ++i) {
    const uint32_t addr = static_cast<uint32_t>(((base + i) & 0xFF) * 4);
    if (!write(addr, words[i])) fail("ERR on program-store write " + hex64(addr));
  }
}

std::vector<uint32_t> Harness::read_program(unsigned count, unsigned base) {
  std::vector<uint32_t> words(count, 0);
  for (unsigned i = 0; i < count; ++i) {
    const uint32_t addr = ((base + i) & 0xFF) * 4;
    if (!read(addr, words[i])) fail("ERR on program-store read " + hex64(addr));
  }
  return words;
}

void Harness::write_reg(unsigned idx, uint64_t packed_bcd) {
  const uint32_t addr = ADDR_RF + 8 * (idx & 7);
  if (!write(addr, static_cast<uint32_t>(packed_bcd)))
    fail("ERR on register write " + hex64(addr));
  if (!write(addr + 4, static_cast<uint32_t>(packed_bcd >> 32)))
    fail("ERR on register write " + hex64(addr + 4));
}

uint64_t Harness::read_reg(unsigned idx) {
  const uint32_t addr = ADDR_RF + 8 * (idx & 7);
  uint32_t low = 0;
  uint32_t high = 0;
  if (!read(addr, low)) fail("ERR on register read " + hex64(addr));
  if (!read(addr + 4, high)) fail("ERR on register read " + hex64(addr + 4));
  return (static_cast<uint64_t>(high) << 32) | low;
}

uint32_t Harness::csr() {
  uint32_t value = 0;
  if (!read(ADDR_CSR, value)) fail("ERR on CSR read");
  return value;
}

void Harness::start(unsigned entry, bool irq_en, unsigned sel) {
  impl_->irq_en = irq_en;
  if (!write(ADDR_CSR, CSR_START | (irq_en ? CSR_IRQ_EN : 0) | (entry & CSR_PC_MASK), sel))
    fail("ERR on CSR START write");
}

void Harness::step() {
  if (!write(ADDR_CSR, CSR_STEP | (impl_->irq_en ? CSR_IRQ_EN : 0), 0x2))
    fail("ERR on CSR STEP write");
}

void Harness::cont() {
  if (!write(ADDR_CSR, CSR_CONTINUE | (impl_->irq_en ? CSR_IRQ_EN : 0), 0x2))
    fail("ERR on CSR CONTINUE write");
}

void Harness::stop() {
  if (!write(ADDR_CSR, CSR_STOP | (impl_->irq_en ? CSR_IRQ_EN : 0), 0x2))
    fail("ERR on CSR STOP write");
}

void Harness::set_irq_en(bool irq_en) {
  impl_->irq_en = irq_en;
  if (!write(ADDR_CSR, irq_en ? CSR_IRQ_EN : 0, 0x2)) fail("ERR on CSR IRQ_EN write");
}

void Harness::clear_causes(uint32_t w1c_mask) {
  if (!write(ADDR_CSR, w1c_mask & (CSR_CAUSES | CSR_KEY_OVERRUN), 0x4))
    fail("ERR on CSR W1C write");
}

bool Harness::wait_halted(uint64_t max_cycles) {
  const int saved_gap = impl_->max_gap;
  impl_->max_gap = CSR_POLL_GAP;
  const uint64_t deadline = cycles() + max_cycles;
  bool halted = false;
  while (cycles() < deadline) {
    if ((csr() & CSR_RUNNING) == 0) {
      halted = true;
      break;
    }
  }
  impl_->max_gap = saved_gap;
  return halted;
}

Harness::Snapshot Harness::snapshot() {
  Snapshot snap{};
  for (unsigned idx = 0; idx < 8; ++idx) snap.regs[idx] = read_reg(idx);
  snap.csr = csr();
  return snap;
}

void Harness::fail(const std::string& message) {
  Impl& s = *impl_;
  ++s.failure_total;
  if (s.failures.size() < FAILURES_KEPT)
    s.failures.push_back("@" + std::to_string(s.cycle_count) + " " + message);
}

void Harness::note(const std::string& figure) { impl_->notes.push_back(figure); }
bool Harness::failed() const { return impl_->failure_total != 0; }

void Harness::report(std::vector<std::string>& failures, std::vector<std::string>& notes) const {
  for (const auto& text : impl_->failures) failures.push_back(impl_->name + ": " + text);
  if (impl_->failure_total > impl_->failures.size())
    failures.push_back(impl_->name + ": " +
                       std::to_string(impl_->failure_total - impl_->failures.size()) +
                       " more failures");
  for (const auto& text : impl_->notes) notes.push_back(text);
}

bool Harness::expect_eq(const std::string& what, uint64_t expected, uint64_t actual) {
  if (expected == actual) return true;
  fail(what + ": expected " + hex64(expected) + ", got " + hex64(actual));
  return false;
}

std::vector<TopTestEntry>& top_tests() {
  static std::vector<TopTestEntry> registry;
  return registry;
}

TopTestRegistrar::TopTestRegistrar(const char* name, TopTestFn fn) {
  top_tests().push_back(TopTestEntry{name, fn});
}

}  // namespace pcalc_tb
