// Top-level Verilator harness for pundit_drum (see drum_harness.h for the timing).
#include "drum_harness.h"

#include "Vpundit_drum.h"
#include "pcom_sim.h"
#include "verilated.h"
#if VM_COVERAGE
#include <cctype>

#include "verilated_cov.h"
#endif

namespace pdrum_tb {

namespace {
constexpr size_t FAILURES_KEPT = 48;
constexpr size_t MISMATCHES_REPORTED = 8;
// A test this broken stops simulating, so that a fault cannot flood the log.
constexpr size_t FAILURES_ABANDON = 400;
}  // namespace

std::vector<DrumTestEntry>& drum_tests() {
  static std::vector<DrumTestEntry> registry;
  return registry;
}

struct Harness::Context {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vpundit_drum> top;
};

Harness::Harness(int columns, uint64_t seed, const std::string& name, const PlantConfig& plant)
    : sim_(new Context), columns_(columns), name_(name), model_(columns),
      plant_(plant, seed ^ 0x5EEDF00Dull), rng_state_(seed),
      bus_(pcom_tb::WbConfig{ADDR_WINDOW_MASK, SEL_ALL, "wait states",
                             /*flag_missing_response=*/false, /*poll_for_response=*/false},
           pcom_tb::wb_host(*this)) {
  // Random initial state of every flop, from the test's named seed.
  sim_->context = pcom_tb::new_sim_context(seed);
  sim_->top.reset(new Vpundit_drum(sim_->context.get(), "TOP"));
#ifdef PDRUM_COLUMNS
  if (columns != PDRUM_COLUMNS)
    fail("harness built for COLUMNS=" + std::to_string(PDRUM_COLUMNS) + ", test asked for " +
         std::to_string(columns));
#endif
  Vpundit_drum& top = *sim_->top;
  top.clk_i = 0;
  top.rst_i = 1;
  top.wb_cyc_i = 0;
  top.wb_stb_i = 0;
  top.wb_we_i = 0;
  top.wb_adr_i = 0;
  top.wb_dat_i = 0;
  top.wb_sel_i = 0;
  top.tp_i = 0;
  top.rp_i = 0;
  top.eval();
  reset();
}

Harness::~Harness() {
  if (sim_ && sim_->top) sim_->top->final();
#if VM_COVERAGE
  // Coverage builds: each harness has its own context, so each writes its own file, named
  // from +verilator+coverage+file+BASE, COLUMNS, the test name and a running count.
  if (sim_ && sim_->top) {
    static int coverage_files = 0;
    std::string tag = name_;
    for (char& letter : tag)
      if (!std::isalnum(static_cast<unsigned char>(letter))) letter = '_';
    sim_->context->coveragep()->write(sim_->context->coverageFilename() + "_c" +
                                      std::to_string(columns_) + "_" + tag + "_" +
                                      std::to_string(coverage_files++) + ".dat");
  }
#endif
}

Vpundit_drum& Harness::dut() { return *sim_->top; }

PortsOut Harness::rtl_at(uint64_t clock) {
  if (clock > cycles_ || cycles_ - clock >= HISTORY || clock == 0) {
    fail("no output history for clock " + std::to_string(clock));
    return PortsOut{};
  }
  return clock == cycles_ ? rtl_outputs() : history_[clock % HISTORY];
}

PortsOut Harness::rtl_outputs() const {
  const Vpundit_drum& top = *sim_->top;
  PortsOut out;
  out.hammer = static_cast<uint32_t>(top.hammer_o);
  out.color = top.color_o;
  out.feed = top.feed_o;
  out.motor = top.motor_o;
  out.irq = top.irq_o;
  out.ack = top.wb_ack_o;
  out.err = top.wb_err_o;
  out.data = top.wb_dat_o;
  return out;
}

uint64_t Harness::rng() { return pcom_tb::splitmix64(rng_state_); }

void Harness::add_cycle_hook(std::function<void(Harness&)> hook) {
  hooks_.push_back(std::move(hook));
}

void Harness::compare_outputs() {
  Vpundit_drum& top = *sim_->top;
  const PortsOut expected = model_.outputs();
  struct Field {
    const char* name;
    uint64_t want;
    uint64_t got;
  };
  const Field fields[] = {
      {"hammer_o", expected.hammer, static_cast<uint64_t>(top.hammer_o)},
      {"color_o", expected.color, top.color_o},
      {"feed_o", expected.feed, top.feed_o},
      {"motor_o", expected.motor, top.motor_o},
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
  if (mismatches_ < MISMATCHES_REPORTED)
    fail("model mismatch (model state " + std::to_string(model_.state()) + "): " + text);
  if (mismatches_ == MISMATCHES_REPORTED) fail("further model mismatches not listed");
  ++mismatches_;
}

void Harness::clock(int count) {
  Vpundit_drum& top = *sim_->top;
  for (int n = 0; n < count; ++n) {
    if (failure_total_ > FAILURES_ABANDON) return;
    top.clk_i = 0;
    top.eval();
    sim_->context->timeInc(1);

    // Sample point: outputs of rising edge cycles_. Edge 0 is none: initial state.
    if (cycles_ > 0) {
      history_[cycles_ % HISTORY] = rtl_outputs();
      compare_outputs();
      const bool ack = top.wb_ack_o;
      const bool err = top.wb_err_o;
      bus_.sample(ack, err, top.wb_dat_o, cycles_);
      if (bus_.answered_now()) expected_read_ = model_.outputs().data;
      for (auto& hook : hooks_) hook(*this);
      bus_.end_sample();
    }
    // Before the first edge the outputs are the random initial state: the plant sees none.
    const bool started = cycles_ > 0;
    plant_.step(cycles_, started && top.motor_o, started ? static_cast<uint32_t>(top.hammer_o) : 0);
    if (plant_.faults().size() > plant_faults_seen_) check_plant();

    // Drive for the coming rising edge.
    const pcom_tb::WbDrive bus = bus_.drive(in_reset_, true);
    top.wb_cyc_i = bus.cyc;
    top.wb_stb_i = bus.stb;
    top.wb_we_i = bus.we;
    top.wb_adr_i = bus.adr;
    top.wb_dat_i = bus.dat;
    top.wb_sel_i = bus.sel;
    if (rst_next_) {
      top.rst_i = 1;
      rst_next_ = false;
    } else if (!in_reset_) {
      top.rst_i = 0;
    }
    top.tp_i = plant_.tp();
    top.rp_i = plant_.rp();
    top.eval();

    PortsIn in;
    in.rst = top.rst_i;
    in.cyc = top.wb_cyc_i;
    in.stb = top.wb_stb_i;
    in.we = top.wb_we_i;
    in.byte_addr = static_cast<uint32_t>(top.wb_adr_i) << 2;
    in.sel = top.wb_sel_i;
    in.data = top.wb_dat_i;
    in.tp = top.tp_i;
    in.rp = top.rp_i;
    top.clk_i = 1;
    top.eval();
    sim_->context->timeInc(1);
    ++cycles_;
    model_.edge(in);
    const EdgeEvents& ev = model_.last_events();
    counts_.line_start += ev.line_start;
    counts_.line_done += ev.line_done;
    counts_.line_abort += ev.line_abort;
    counts_.sync_err += ev.sync_err;
    counts_.stall += ev.stall;
    counts_.rev_start += ev.rev_start;
    counts_.tp_event += ev.tp_event;
    counts_.started += static_cast<uint64_t>(popcount(ev.started));
    counts_.release += ev.release;
    counts_.flush += ev.flush;
    if (ev.sync_err && ev.sync_kind < 5) ++counts_.sync_kind[ev.sync_kind];
    if (in.rst) {
      // A reset edge ends any transfer: the BFM starts again from idle.
      bus_.end_transfer();
    }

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
  bus_.clear();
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

bool Harness::wait_state(unsigned state, uint64_t max_cycles) {
  const bool reached =
      wait_until([state](Harness& h) { return h.model().state() == state; }, max_cycles);
  if (!reached)
    fail("state " + std::to_string(state) + " not reached in " + std::to_string(max_cycles) +
         " clocks (model state " + std::to_string(model_.state()) + ")");
  return reached;
}

void Harness::set(uint32_t byte_addr, uint32_t value) {
  if (!write(byte_addr, value)) fail("ERR on write of " + hex(value) + " to " + hex(byte_addr));
}

uint32_t Harness::get(uint32_t byte_addr) {
  uint32_t value = 0;
  if (!read(byte_addr, value)) fail("ERR on read of " + hex(byte_addr));
  return value;
}

void Harness::expect_refused(uint32_t byte_addr, uint32_t value, const std::string& why,
                             unsigned sel) {
  if (write(byte_addr, value, sel))
    fail("ACK on refused write (" + why + ") of " + hex(value) + " to " + hex(byte_addr));
}

void Harness::configure(const Settings& s) {
  const std::vector<std::pair<uint32_t, uint32_t>> block = {
      {ADDR_POSITIONS, s.positions},
      {ADDR_MAX_SIMUL, s.max_simul},
      {ADDR_FILTER, s.tp_width | (s.rp_width << FILTER_RP_LSB)},
      {ADDR_DELAY, s.delay},
      {ADDR_ON_TIME, s.on_time},
      {ADDR_FEED_TIME, s.feed_time},
      {ADDR_SPINUP_TIME, s.spinup_time},
      {ADDR_STALL_TIME, s.stall_time},
      {ADDR_IDLE_TIME, s.idle_time},
  };
  // The interval registers are written only when they change, so that a reconfiguration that
  // keeps the pair takes no bus clocks for it.
  std::vector<std::pair<uint32_t, uint32_t>> all = block;
  if (model_.min_interval() != s.min_interval) all.push_back({ADDR_MIN_INTERVAL, s.min_interval});
  if (model_.max_interval() != s.max_interval) all.push_back({ADDR_MAX_INTERVAL, s.max_interval});
  const std::vector<bool> acks = write_block(all);
  for (size_t i = 0; i < acks.size(); ++i)
    if (!acks[i]) fail("ERR on setting write " + hex(all[i].first));
}

void Harness::load_line(unsigned bank, const std::vector<uint32_t>& entries, bool red) {
  std::vector<std::pair<uint32_t, uint32_t>> block;
  for (size_t k = 0; k < entries.size(); ++k)
    block.push_back({addr_entry(bank, static_cast<unsigned>(k)), entries[k]});
  block.push_back({addr_attr(bank), red ? ATTR_RED : 0});
  const std::vector<bool> acks = write_block(block);
  for (size_t i = 0; i < acks.size(); ++i)
    if (!acks[i]) fail("ERR on line-buffer write " + hex(block[i].first));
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

void Harness::check_plant() {
  for (size_t i = plant_faults_seen_; i < plant_.faults().size(); ++i)
    fail("plant: " + plant_.faults()[i]);
  plant_faults_seen_ = plant_.faults().size();
}

}  // namespace pdrum_tb
