// Random micro-programs on the whole block against the instruction-level sequencer model:
// host-visible state compared at halt, after every STEP, after a STOP at a random clock, and
// from random initial state; the halt's irq_o latency is checked against no-bubble issue.
#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "Vpundit_calc.h"
#include "alu_model.h"
#include "harness.h"
#include "random_program.h"
#include "seq_model.h"

namespace pcalc_tb {

namespace {

using pcalc_model::disassemble;
using pcalc_model::FaultKind;
using pcalc_model::ProgramGenerator;
using pcalc_model::RandomProgram;
using pcalc_model::SeqModel;
using pcalc_model::SeqState;

// Named seeds: one for the harness (random initial state, BFM gaps), one for the programs.
constexpr uint64_t SEED_RUN_HARNESS = SEED_BASALT;
constexpr uint64_t SEED_RUN_PROGRAMS = pcalc_model::SEED_PROGRAM_GARNET;
constexpr uint64_t SEED_STEP_HARNESS = SEED_CEDAR;
constexpr uint64_t SEED_STEP_PROGRAMS = pcalc_model::SEED_PROGRAM_TOPAZ;
constexpr uint64_t SEED_STOP_HARNESS = SEED_DUNE;
constexpr uint64_t SEED_STOP_PROGRAMS = pcalc_model::SEED_PROGRAM_JASPER;
constexpr uint64_t SEED_INITIAL_STATE_PROGRAMS = pcalc_model::SEED_PROGRAM_QUARTZ;
// The initial-state test builds a fresh block per program. Named-seed scheme: program i
// takes harness seed SEED_INITIAL_STATE_HARNESS + i (random initial state, BFM gaps) and
// runner seed SEED_INITIAL_STATE_RUNNER + i (keys, delays); both bases are named, i is printed
// with every failure, and the two series cannot meet for fewer than 2^32 programs.
constexpr uint64_t SEED_INITIAL_STATE_HARNESS = SEED_EMBER;
constexpr uint64_t SEED_INITIAL_STATE_RUNNER = 0x0FE1D5A2ull << 32;

uint64_t initial_state_harness_seed(unsigned index) { return SEED_INITIAL_STATE_HARNESS + index; }
uint64_t initial_state_runner_seed(unsigned index) { return SEED_INITIAL_STATE_RUNNER + index; }

constexpr unsigned PROGRAMS_PER_MODE = 250;
constexpr unsigned INITIAL_STATE_PROGRAMS = 24;
constexpr unsigned INVALID_KEEP_INTERVAL = 6;  // 4 of the 24 keep their power-up registers
// Programs with rewritten registers must execute at least this many instructions in all:
// 20 of them at an average of 10 each, so that early faults cannot make the test vacuous.
constexpr uint64_t INITIAL_STATE_MIN_INSTRUCTIONS = 200;
constexpr unsigned MODEL_LIMIT = 20000;       // instructions; every generated program ends well within
constexpr unsigned STEPS_COMPARED = 160;      // STEPs compared one by one before CONTINUE finishes the program
constexpr unsigned EARLY_CONTINUE_PERCENT = 20;
constexpr unsigned STOP_DELAY_MAX = 200;      // clocks between START and STOP, at most
constexpr unsigned STOP_DELAY_PAST_END = 3;   // some STOPs meet a halt or come after it
constexpr uint64_t HALT_SLACK_CYCLES = 400;   // polling overhead on top of the instruction count
constexpr uint64_t RUN_TO_IRQ_OVERHEAD = 2;   // the specification: irq_o rises N + 2 clocks after START's ACK
constexpr unsigned PC_MASK = 0xFF;
constexpr unsigned PSTORE_WORDS = 256;
constexpr unsigned CAUSE_SHIFT = 16;
constexpr unsigned NUM_REGS = 8;
constexpr unsigned KEY_PERCENT = 25;            // programs that get a key while the sequencer is halted
constexpr uint64_t KEY_TIMEOUT_CYCLES = 8000;   // 16 scan positions plus the 61-tick debounce at SCAN_DIV 40
constexpr unsigned KEY_POSITIONS = 16;
constexpr unsigned KEYPAD_COLUMNS = 4;
// The specification's key code table, by scan position.
constexpr unsigned KEY_CODE_OF_POSITION[KEY_POSITIONS] = {0x1, 0x2, 0x3, 0xC, 0x4, 0x5, 0x6, 0xD,
                                                          0x7, 0x8, 0x9, 0xE, 0xA, 0x0, 0xB, 0xF};

// What a STOP met, counted for the PASS line.
enum StopOutcome { STOP_STOPPED, STOP_DROPPED_HALT, STOP_MET_FAULT, STOP_AFTER_HALT, STOP_OUTCOMES };

// CSR bits the model determines (IRQ_EN and the reserved bits excluded).
constexpr uint32_t CSR_COMPARED = CSR_PC_MASK | CSR_RUNNING | CSR_CAUSES | CSR_KEY_OVERRUN | CSR_FLAG_C | CSR_FLAG_Z |
                                  CSR_FLAG_N | CSR_KEY_AVAIL | (0xFu << CSR_KEY_CODE_LSB);

uint32_t expected_csr(const SeqState& st) {
  uint32_t csr = st.pc & CSR_PC_MASK;
  if (st.running) csr |= CSR_RUNNING;
  csr |= st.cause << CAUSE_SHIFT;
  if (st.key_overrun) csr |= CSR_KEY_OVERRUN;
  if (st.c) csr |= CSR_FLAG_C;
  if (st.z) csr |= CSR_FLAG_Z;
  if (st.n) csr |= CSR_FLAG_N;
  if (st.key_avail) csr |= CSR_KEY_AVAIL;
  csr |= (st.key_code & 0xFu) << CSR_KEY_CODE_LSB;
  return csr;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// One DUT and one model kept in lock step through the same host operations.
class RandomRunner {
 public:
  RandomRunner(Harness& harness, uint64_t program_seed)
      : h_(harness), model_(harness.digits()), gen_(harness.digits(), program_seed), seed_(program_seed) {
    image_.fill(0);
    h_.add_cycle_hook([this](Harness& hh) {
      Vpundit_calc& top = hh.dut();
      const bool irq = top.irq_o != 0;
      if (irq && !irq_seen_ && irq_rise_cycle_ == 0) irq_rise_cycle_ = hh.cycles();
      irq_seen_ = irq;
      // A pressed key closes its row onto its column: the column reads low while its row is driven.
      unsigned columns = (1u << KEYPAD_COLUMNS) - 1;
      if (pressed_ >= 0) {
        const unsigned row = static_cast<unsigned>(pressed_) / KEYPAD_COLUMNS;
        const unsigned column = static_cast<unsigned>(pressed_) % KEYPAD_COLUMNS;
        if (((top.kp_row_o >> row) & 1u) == 0) columns &= ~(1u << column);
      }
      top.kp_col_i = columns;
      if (top.key_valid_o) ++keys_seen_;
    });
  }

  SeqModel& model() { return model_; }
  ProgramGenerator& generator() { return gen_; }
  unsigned mismatched_programs() const { return mismatched_; }
  uint64_t instructions() const { return instructions_; }
  unsigned faults() const { return faults_; }
  uint64_t steps() const { return steps_; }

  void begin(unsigned index, const RandomProgram& program) {
    index_ = index;
    program_ = program;
    trace_.clear();
    diverged_ = false;
  }

  void load_program() {
    std::vector<uint32_t> first;
    std::vector<uint32_t> wrapped;
    for (unsigned i = 0; i < program_.words.size(); ++i) {
      const unsigned addr = (program_.entry + i) & PC_MASK;
      (addr >= program_.entry ? first : wrapped).push_back(program_.words[i]);
      put_word(addr, program_.words[i]);
    }
    h_.load_program(first, program_.entry);
    if (!wrapped.empty()) h_.load_program(wrapped, 0);
  }

  void put_word(unsigned addr, uint32_t word) {
    image_[addr & PC_MASK] = word;
    model_.write_program(addr, word);
  }

  void put_word_both(unsigned addr, uint32_t word) {
    put_word(addr, word);
    h_.load_program({word}, addr & PC_MASK);
  }

  void load_registers() {
    for (unsigned r = 0; r < NUM_REGS; ++r) {
      h_.write_reg(r, program_.regs[r]);
      model_.write_reg(r, program_.regs[r]);
    }
  }

  // Model side: one execute() with the instruction recorded for messages.
  void model_execute() {
    const unsigned pc = model_.state().pc;
    const uint64_t before = model_.instructions_completed();
    model_.execute();
    trace_.push_back(pc);
    if (model_.instructions_completed() != before) ++instructions_;
  }

  unsigned model_run() {
    unsigned attempts = 0;
    const uint64_t before = model_.instructions_completed();
    while (model_.state().running && attempts < MODEL_LIMIT) {
      model_execute();
      ++attempts;
    }
    if (model_.state().running) fail("the model did not halt within " + std::to_string(MODEL_LIMIT));
    return static_cast<unsigned>(model_.instructions_completed() - before);
  }

  bool wait_dut(unsigned instructions) {
    if (h_.wait_halted(instructions + HALT_SLACK_CYCLES)) return true;
    fail("DUT still running " + std::to_string(instructions + HALT_SLACK_CYCLES) +
         " clocks after the model halted");
    h_.stop();
    h_.wait_halted(HALT_SLACK_CYCLES);
    return false;
  }

  // Compares every host-visible register and CSR field; true when they all match.
  bool compare(const std::string& when) {
    const SeqState& st = model_.state();
    for (unsigned r = 0; r < NUM_REGS; ++r) {
      const uint64_t got = h_.read_reg(r);
      if (got != st.regs[r]) {
        fail(when + ": R" + std::to_string(r) + " expected " + hex(st.regs[r]) + ", got " + hex(got));
        return false;
      }
    }
    const uint32_t got = h_.csr() & CSR_COMPARED;
    const uint32_t want = expected_csr(st);
    if (got != want) {
      fail(when + ": CSR expected " + hex(want) + ", got " + hex(got) + " (differs in " + hex(got ^ want) + ")");
      return false;
    }
    return true;
  }

  // The CSR fields alone, for the reset state, before the registers mean anything.
  bool compare_csr(const std::string& when) {
    const uint32_t got = h_.csr() & CSR_COMPARED;
    const uint32_t want = expected_csr(model_.state());
    if (got == want) return true;
    fail(when + ": CSR expected " + hex(want) + ", got " + hex(got) + " (differs in " + hex(got ^ want) + ")");
    return false;
  }

  void fail(const std::string& message) {
    std::string text = "seed " + hex(seed_) + " program " + std::to_string(index_) + " (entry " +
                       hex(program_.entry) + ", " + std::to_string(program_.words.size()) + " words";
    if (program_.fault != FaultKind::None)
      text += std::string(", planted ") + pcalc_model::fault_kind_name(program_.fault) + " at word " +
              std::to_string(program_.fault_index);
    text += "): " + message;
    const size_t shown = trace_.size() < 2 ? trace_.size() : 2;
    for (size_t i = trace_.size() - shown; i < trace_.size(); ++i)
      text += " | @" + hex(trace_[i]) + " " + disassemble(image_[trace_[i]]);
    text += " | next @" + hex(model_.state().pc) + " " + disassemble(image_[model_.state().pc]);
    h_.fail(text);
    if (!diverged_) ++mismatched_;
    diverged_ = true;
  }

  // After a mismatch the hidden state (X, sign, LC, DC, display) may differ: reset both.
  void resync_if_diverged() {
    if (!diverged_) return;
    h_.reset();
    model_.reset();
  }

  void count_fault() {
    const unsigned faults = pcalc_model::CAUSE_INVALID | pcalc_model::CAUSE_DIV_ZERO | pcalc_model::CAUSE_BAD_OPCODE;
    if (model_.state().cause & faults) ++faults_;
  }

  // START, run to halt on both, compare, and check irq_o's latency.
  void run_program() {
    maybe_key();
    irq_rise_cycle_ = 0;
    h_.start(program_.entry, true);
    const uint64_t ack_cycle = h_.last_response_cycle();
    model_.start(program_.entry);
    const unsigned completed = model_run();
    if (diverged_) return;
    if (!wait_dut(completed)) return;
    if (!compare("at halt")) return;
    count_fault();
    if (irq_rise_cycle_ == 0) {
      fail("irq_o did not rise after the halt");
    } else if (irq_rise_cycle_ - ack_cycle != completed + RUN_TO_IRQ_OVERHEAD) {
      fail("irq_o rose " + std::to_string(irq_rise_cycle_ - ack_cycle) + " clocks after START's ACK, expected " +
           std::to_string(completed) + " instructions + " + std::to_string(RUN_TO_IRQ_OVERHEAD));
    }
  }

  // A HALT just before the entry puts PC on the entry with START's clean slate; then STEP
  // by STEP, comparing after each, and CONTINUE for the rest.
  void step_program() {
    const unsigned prelude = (program_.entry + PSTORE_WORDS - 1) & PC_MASK;
    put_word_both(prelude, pcalc_model::isa::encode(pcalc_model::isa::OP_NOP, 0, 0, pcalc_model::isa::CNT_NONE,
                                                    pcalc_model::isa::NEXT_HALT, pcalc_model::isa::COND_ALWAYS));
    h_.start(prelude, false);
    model_.start(prelude);
    model_run();
    if (!wait_dut(1) || !compare("after the HALT before the entry")) return;
    h_.clear_causes(CSR_DONE);
    model_.clear_causes(pcalc_model::CAUSE_DONE);
    const unsigned early = gen_.chance(EARLY_CONTINUE_PERCENT) ? gen_.below(STEPS_COMPARED / 4) : STEPS_COMPARED;
    const unsigned key_step = gen_.below(STEPS_COMPARED / 8);
    for (unsigned step = 0; step < early && model_.state().cause == 0; ++step) {
      if (step == key_step) maybe_key();
      h_.step();
      model_.step();
      model_execute();
      ++steps_;
      if (!wait_dut(1) || !compare("after STEP " + std::to_string(step))) return;
    }
    if (model_.state().cause == 0) {
      h_.cont();
      model_.cont();
      const unsigned completed = model_run();
      if (diverged_ || !wait_dut(completed) || !compare("after CONTINUE")) return;
    }
    count_fault();
  }

  // STOP a random number of clocks after START. The instructions completed follow from the
  // two accepting edges: START at E1 fetches the first, STOP at Es completes the one in X.
  void stop_program() {
    // The STOP lands anywhere in the program's run, or just after it.
    SeqModel preview = model_;
    preview.start(program_.entry);
    const unsigned length = preview.run(MODEL_LIMIT);
    const unsigned delay = gen_.below((length < STOP_DELAY_MAX ? length : STOP_DELAY_MAX) + STOP_DELAY_PAST_END);
    h_.start(program_.entry, false);
    const uint64_t start_cycle = h_.last_response_cycle();
    h_.clock(static_cast<int>(delay));
    h_.stop();
    const uint64_t stop_cycle = h_.last_response_cycle();
    const uint64_t completed = stop_cycle - start_cycle - 1;
    model_.start(program_.entry);
    while (model_.state().running && model_.instructions_completed() < completed + baseline()) model_execute();
    if (model_.state().running) {
      // A fault found in D at the STOP's edge outranks STOPPED.
      SeqModel probe = model_;
      const uint64_t before = probe.instructions_completed();
      probe.execute();
      if (!probe.state().running && probe.instructions_completed() == before) {
        model_execute();
        ++stop_outcomes_[STOP_MET_FAULT];
      } else {
        // A HALT in D is dropped like any other instruction there.
        const bool halt_in_d = !probe.state().running && (probe.state().cause & pcalc_model::CAUSE_DONE);
        model_.stop();
        ++stop_outcomes_[halt_in_d ? STOP_DROPPED_HALT : STOP_STOPPED];
      }
    } else {
      ++stop_outcomes_[STOP_AFTER_HALT];
    }
    if (!wait_dut(1)) return;
    compare("after STOP " + std::to_string(stop_cycle - start_cycle) + " clocks after START");
    count_fault();
  }

  // Sometimes presses a random key while the sequencer is halted, so that it arrives at a
  // known instruction boundary; the model takes it there.
  void maybe_key() {
    if (!gen_.chance(KEY_PERCENT)) return;
    const unsigned position = gen_.below(KEY_POSITIONS);
    const unsigned keys_before = keys_seen_;
    pressed_ = static_cast<int>(position);
    const bool accepted =
        h_.wait_until([&](Harness&) { return keys_seen_ != keys_before; }, KEY_TIMEOUT_CYCLES);
    pressed_ = -1;
    if (!accepted) {
      fail("key at scan position " + std::to_string(position) + " not accepted within " +
           std::to_string(KEY_TIMEOUT_CYCLES) + " clocks");
      return;
    }
    model_.key_arrive(KEY_CODE_OF_POSITION[position]);
    ++keys_;
  }

  unsigned keys() const { return keys_; }

  std::string stop_outcomes() const {
    return "stopped=" + std::to_string(stop_outcomes_[STOP_STOPPED]) +
           " stop_dropped_halt=" + std::to_string(stop_outcomes_[STOP_DROPPED_HALT]) +
           " stop_met_fault=" + std::to_string(stop_outcomes_[STOP_MET_FAULT]) +
           " stop_after_halt=" + std::to_string(stop_outcomes_[STOP_AFTER_HALT]);
  }

  void mark_baseline() { baseline_ = model_.instructions_completed(); }

 private:
  uint64_t baseline() const { return baseline_; }

  Harness& h_;
  SeqModel model_;
  ProgramGenerator gen_;
  uint64_t seed_;
  std::array<uint32_t, PSTORE_WORDS> image_;
  RandomProgram program_{};
  unsigned index_ = 0;
  std::vector<unsigned> trace_;
  bool diverged_ = false;
  unsigned mismatched_ = 0;
  uint64_t instructions_ = 0;
  unsigned faults_ = 0;
  uint64_t steps_ = 0;
  uint64_t baseline_ = 0;
  uint64_t irq_rise_cycle_ = 0;
  bool irq_seen_ = false;
  std::array<unsigned, STOP_OUTCOMES> stop_outcomes_{};
  int pressed_ = -1;
  unsigned keys_seen_ = 0;
  unsigned keys_ = 0;
};

void add_notes(Harness& h, const RandomRunner& runner, unsigned programs) {
  h.note("programs=" + std::to_string(programs));
  h.note("instructions=" + std::to_string(runner.instructions()));
  h.note("faulting=" + std::to_string(runner.faults()));
  if (runner.steps() != 0) h.note("steps=" + std::to_string(runner.steps()));
  h.note("keys=" + std::to_string(runner.keys()));
  h.note("mismatched=" + std::to_string(runner.mismatched_programs()));
}

}  // namespace

PCALC_TOP_TEST(random_programs_run) {
  Harness h(digits, SEED_RUN_HARNESS, "random_programs_run");
  RandomRunner runner(h, SEED_RUN_PROGRAMS);
  for (unsigned index = 0; index < PROGRAMS_PER_MODE; ++index) {
    runner.begin(index, runner.generator().next());
    runner.load_program();
    runner.load_registers();
    runner.run_program();
    runner.resync_if_diverged();
  }
  add_notes(h, runner, PROGRAMS_PER_MODE);
  h.report(failures, notes);
}

PCALC_TOP_TEST(random_programs_step) {
  Harness h(digits, SEED_STEP_HARNESS, "random_programs_step");
  RandomRunner runner(h, SEED_STEP_PROGRAMS);
  for (unsigned index = 0; index < PROGRAMS_PER_MODE; ++index) {
    runner.begin(index, runner.generator().next());
    runner.load_program();
    runner.load_registers();
    runner.step_program();
    runner.resync_if_diverged();
  }
  add_notes(h, runner, PROGRAMS_PER_MODE);
  h.report(failures, notes);
}

PCALC_TOP_TEST(random_programs_stop) {
  Harness h(digits, SEED_STOP_HARNESS, "random_programs_stop");
  RandomRunner runner(h, SEED_STOP_PROGRAMS);
  for (unsigned index = 0; index < PROGRAMS_PER_MODE; ++index) {
    runner.begin(index, runner.generator().next());
    runner.load_program();
    runner.load_registers();
    runner.mark_baseline();
    runner.stop_program();
    runner.resync_if_diverged();
  }
  add_notes(h, runner, PROGRAMS_PER_MODE);
  h.note(runner.stop_outcomes());
  h.report(failures, notes);
}

// Each program on a fresh block from random initial state: the CSR must show the reset
// state (the register file has no reset value, so its power-up contents are the model's
// starting registers). Most programs then get every non-BCD digit of every register
// rewritten with a BCD digit through the host port, the BCD digits keeping their power-up
// values, so that they run past their first operand; every INVALID_KEEP_INTERVAL-th program
// keeps its power-up registers untouched, a deliberate and separately counted INVALID case.
PCALC_TOP_TEST(random_programs_initial_state) {
  uint64_t instructions = 0;
  uint64_t rewritten_instructions = 0;
  unsigned faulting = 0;
  unsigned mismatched = 0;
  unsigned digits_rewritten = 0;
  unsigned kept_programs = 0;
  unsigned kept_invalid = 0;
  ProgramGenerator programs(digits, SEED_INITIAL_STATE_PROGRAMS);
  for (unsigned index = 0; index < INITIAL_STATE_PROGRAMS; ++index) {
    const uint64_t harness_seed = initial_state_harness_seed(index);
    Harness h(digits, harness_seed, "random_programs_initial_state");
    RandomRunner runner(h, initial_state_runner_seed(index));
    RandomProgram program = programs.next();
    const bool keep_power_up = index % INVALID_KEEP_INTERVAL == INVALID_KEEP_INTERVAL - 1;
    runner.begin(index, program);
    for (unsigned r = 0; r < NUM_REGS; ++r) runner.model().write_reg(r, h.read_reg(r));
    runner.compare_csr("reset state from random initial state (harness seed " + hex(harness_seed) + ")");
    for (unsigned r = 0; r < NUM_REGS; ++r) {
      const uint64_t power_up = runner.model().read_reg(r);
      program.regs[r] = power_up;
      if (keep_power_up) continue;
      for (int digit = 0; digit < digits; ++digit) {
        const unsigned shift = 4u * static_cast<unsigned>(digit);
        if (((power_up >> shift) & 0xFu) <= 9u) continue;
        program.regs[r] &= ~(uint64_t{0xF} << shift);
        program.regs[r] |= uint64_t{programs.below(10)} << shift;
        ++digits_rewritten;
      }
      if (program.regs[r] != power_up) {
        h.write_reg(r, program.regs[r]);
        runner.model().write_reg(r, program.regs[r]);
      }
    }
    runner.begin(index, program);
    runner.load_program();
    runner.run_program();
    instructions += runner.instructions();
    if (keep_power_up) {
      ++kept_programs;
      if (runner.model().state().cause & pcalc_model::CAUSE_INVALID) ++kept_invalid;
    } else {
      rewritten_instructions += runner.instructions();
    }
    faulting += runner.faults();
    mismatched += runner.mismatched_programs();
    h.report(failures, notes);
  }
  if (rewritten_instructions < INITIAL_STATE_MIN_INSTRUCTIONS)
    failures.push_back("random_programs_initial_state: the programs with rewritten registers executed " +
                       std::to_string(rewritten_instructions) + " instructions, fewer than the " +
                       std::to_string(INITIAL_STATE_MIN_INSTRUCTIONS) + " this test needs to mean anything");
  notes.push_back("programs=" + std::to_string(INITIAL_STATE_PROGRAMS));
  notes.push_back("instructions=" + std::to_string(instructions));
  notes.push_back("rewritten_instructions=" + std::to_string(rewritten_instructions) + " (minimum " +
                  std::to_string(INITIAL_STATE_MIN_INSTRUCTIONS) + ")");
  notes.push_back("digits_rewritten=" + std::to_string(digits_rewritten));
  notes.push_back("kept_power_up=" + std::to_string(kept_programs) + " kept_invalid=" + std::to_string(kept_invalid));
  notes.push_back("faulting=" + std::to_string(faulting));
  notes.push_back("mismatched=" + std::to_string(mismatched));
}

}  // namespace pcalc_tb
