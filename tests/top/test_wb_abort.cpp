// Cycle abort (doc/host.rst, Cycle abort): every transfer kind started and ended by dropping
// CYC after 0, 1 and 2 further clocks, with STB dropped or kept at that edge. Checks the
// responses the rule allows, none after the CYC-low edge, the effects the rule keeps and no
// other change, and a normal transfer straight after.
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vpundit_calc.h"
#include "top_support.h"

namespace pcalc_tb {

namespace {
constexpr uint64_t ABORT_OPERAND_SEED = 0xAB0127C1;
constexpr unsigned PSTORE_WORDS = 256;
constexpr unsigned SPIN_WORD = 0x10;     // a one-word loop: PC reads SPIN_WORD while it runs
constexpr unsigned HALT_WORD = 0x40;     // NOP with HALT: START here gives DONE, PC + 1
constexpr unsigned TARGET_WORD = 0x2A;   // the program word the store transfers aim at
constexpr unsigned NEIGHBOUR_WORD = 0x2B;
constexpr unsigned TARGET_REG = 5;
constexpr int HOLD_CLOCKS[] = {0, 1, 2};
constexpr int WATCH_CLOCKS = 4;
constexpr int BUS_MAX_GAP = 2;
constexpr int STOP_WAIT = 100;
constexpr uint32_t STORE_PATTERN = 0x5A3C96E1;
constexpr uint32_t STORE_NEW_WORD = 0xC3A5F00F;
// Every command, every W1C bit, IRQ_EN and an ENTRY: a refused write that leaked would show.
constexpr uint32_t CSR_EVERY_BIT =
    CSR_CAUSES | CSR_KEY_OVERRUN | CSR_IRQ_EN | CSR_START | CSR_CONTINUE | CSR_STEP | CSR_STOP | 0xA5;
constexpr uint32_t UNMAPPED_ADDRS[] = {0x440, 0x804, 0xC00, 0xFFC};
constexpr uint32_t KEY_CODE_POS0 = 1;  // key position 0 (row 0, column 0), doc/scan.rst
constexpr uint64_t KEY_WAIT_CLOCKS = 8000;
constexpr int KEY_RELEASE_CLOCKS = 400;

const uint32_t SPIN = encode(OP_NOP, 0, 0, CNT_NONE, NEXT_BR, COND_ALWAYS, SPIN_WORD);
const uint32_t HALT_INSTR = encode(OP_NOP, 0, 0, CNT_NONE, NEXT_HALT);

// How the specification answers a transfer whose CYC falls after hold_clocks more clocks:
// a one-wait-state response comes in the clock after the accepting edge E1 whatever CYC does,
// and a strobe still high after it is the next transfer (accepted at E3 when held there);
// a program-store read ACK comes after E2 only if CYC was high at E2.
enum class Answer { ACK_ONE_WAIT, ERR_ONE_WAIT, ACK_STORE_READ };

struct Expected {
  bool ack;
  int wait_states;
};

std::vector<Expected> expected_responses(Answer answer, int hold_clocks) {
  if (answer == Answer::ACK_STORE_READ) {
    if (hold_clocks == 0) return {};
    return {{true, 2}};
  }
  const bool ack = answer == Answer::ACK_ONE_WAIT;
  if (hold_clocks < 2) return {{ack, 1}};
  return {{ack, 1}, {ack, 3}};
}

// Everything the host can see, the whole program store included.
struct HostState {
  uint64_t regs[8];
  uint32_t csr;
  std::vector<uint32_t> program;
};

HostState capture(Harness& h, bool with_program) {
  const Harness::Snapshot snap = h.snapshot();
  HostState state{};
  for (unsigned idx = 0; idx < 8; ++idx) state.regs[idx] = snap.regs[idx];
  state.csr = snap.csr;
  if (with_program) state.program = h.read_program(PSTORE_WORDS);
  return state;
}

void compare_state(Harness& h, const std::string& what, const HostState& expected,
                   const HostState& actual) {
  for (unsigned idx = 0; idx < 8; ++idx)
    h.expect_eq(what + ": R" + std::to_string(idx), expected.regs[idx], actual.regs[idx]);
  h.expect_eq(what + ": CSR", expected.csr, actual.csr);
  for (size_t word = 0; word < expected.program.size() && word < actual.program.size(); ++word)
    h.expect_eq(what + ": program word " + std::to_string(word), expected.program[word],
                actual.program[word]);
}

uint32_t rf_word_mask(int digits, bool high) {
  const int kept = high ? digits - 8 : digits;
  if (kept <= 0) return 0;
  return kept >= 8 ? 0xFFFFFFFFu : (1u << (4 * kept)) - 1;
}

// One transfer kind as the table of cases runs it.
struct AbortCase {
  std::string name;
  bool we;
  uint32_t addr;
  uint32_t data;
  unsigned sel;
  Answer answer;
  uint32_t read_data;                         // expected on an ACK to a read
  std::function<void(HostState&)> effect;     // what an accepted transfer leaves behind
  uint32_t follow_addr;                       // a read straight after the abort
  uint32_t follow_data;
};

// Runs one aborted transfer and the read that follows it, and checks the responses. follow_now:
// the read starts at the clock after the CYC-low edge (E3 for hold 0); otherwise WATCH_CLOCKS
// idle clocks come first and the read after the usual random gap.
void run_abort(Harness& h, const AbortCase& c, int hold, bool keep_stb, bool follow_now) {
  const std::string what = c.name + " hold " + std::to_string(hold) + (keep_stb ? " STB kept" : "") +
                           (follow_now ? " read at once" : " watched");
  const Harness::AbortResult result =
      h.abort_transfer(c.we, c.addr, c.data, c.sel, hold, keep_stb, follow_now ? 0 : WATCH_CLOCKS);
  const std::vector<Expected> expected = expected_responses(c.answer, hold);
  h.expect_eq(what + ": responses", expected.size(), result.responses.size());
  for (size_t i = 0; i < expected.size() && i < result.responses.size(); ++i) {
    const Harness::AbortResponse& got = result.responses[i];
    h.expect_eq(what + ": response " + std::to_string(i) + " is ACK", expected[i].ack, got.ack);
    h.expect_eq(what + ": response " + std::to_string(i) + " wait states", expected[i].wait_states,
                got.wait_states);
    if (!c.we) h.expect_eq(what + ": response " + std::to_string(i) + " data", got.ack ? c.read_data : 0, got.data);
  }
  h.expect_eq(what + ": responses after the CYC-low edge", 0, result.late_responses);
  if (c.answer == Answer::ACK_STORE_READ && hold == 0 && !result.data_kept)
    h.fail(what + ": wb_dat_o changed after the read was cancelled (was " + hex64(result.data_before) + ")");
  if (follow_now) h.set_max_gap(0);
  uint32_t data = 0;
  if (!h.read(c.follow_addr, data)) h.fail(what + ": read of " + hex64(c.follow_addr) + " after the abort refused");
  h.expect_eq(what + ": read of " + hex64(c.follow_addr) + " after the abort", c.follow_data, data);
  h.set_max_gap(BUS_MAX_GAP);
}

// Two presses of key position 0, the first unread: KEY_AVAIL, its code and KEY_OVERRUN.
void press_key_twice(Harness& h) {
  auto pressed = std::make_shared<bool>(false);
  h.add_cycle_hook([pressed](Harness& harness) {
    Vpundit_calc& top = harness.dut();
    top.kp_col_i = (*pressed && (top.kp_row_o & 1) == 0) ? 0xE : 0xF;
  });
  for (int press = 0; press < 2; ++press) {
    *pressed = true;
    if (!h.wait_until([](Harness& harness) { return harness.dut().key_valid_o != 0; }, KEY_WAIT_CLOCKS))
      h.fail("key press " + std::to_string(press) + " never accepted");
    *pressed = false;
    h.clock(KEY_RELEASE_CLOCKS);
  }
}

// Registers from the named seed, a distinct word in every program slot, the spin loop, the
// HALT, DONE from a run of it, IRQ_EN and the key register full with an overrun.
void set_up(Harness& h) {
  uint64_t operand_state = ABORT_OPERAND_SEED;
  for (unsigned idx = 0; idx < 8; ++idx) h.write_reg(idx, random_bcd(operand_state, h.digits()));
  std::vector<uint32_t> words(PSTORE_WORDS);
  for (unsigned word = 0; word < PSTORE_WORDS; ++word) words[word] = STORE_PATTERN ^ (word * 0x01030507u);
  words[SPIN_WORD] = SPIN;
  words[HALT_WORD] = HALT_INSTR;
  h.load_program(words);
  h.start(HALT_WORD);
  if (!h.wait_halted(STOP_WAIT)) h.fail("HALT program did not halt");
  h.set_irq_en(true);
  press_key_twice(h);
  h.expect_eq("set-up CSR", CSR_DONE | CSR_IRQ_EN | CSR_KEY_OVERRUN | CSR_KEY_AVAIL |
                                (KEY_CODE_POS0 << CSR_KEY_CODE_LSB) | (HALT_WORD + 1),
              h.csr() & ~(CSR_FLAG_C | CSR_FLAG_Z | CSR_FLAG_N));
}

uint32_t reg_word(const HostState& state, unsigned idx, bool high) {
  return static_cast<uint32_t>(high ? state.regs[idx] >> 32 : state.regs[idx]);
}

// A CSR write with a one-wait-state ACK, aborted: the rule keeps its effect, which the caller
// checks; here only the responses.
void abort_csr_write(Harness& h, const std::string& what, uint32_t data, unsigned sel, int hold) {
  const Harness::AbortResult result = h.abort_transfer(true, ADDR_CSR, data, sel, hold, false, WATCH_CLOCKS);
  const std::vector<Expected> expected = expected_responses(Answer::ACK_ONE_WAIT, hold);
  h.expect_eq(what + ": responses", expected.size(), result.responses.size());
  for (size_t i = 0; i < expected.size() && i < result.responses.size(); ++i) {
    h.expect_eq(what + ": response " + std::to_string(i) + " is ACK", 1, result.responses[i].ack);
    h.expect_eq(what + ": response " + std::to_string(i) + " wait states", expected[i].wait_states,
                result.responses[i].wait_states);
  }
  h.expect_eq(what + ": responses after the CYC-low edge", 0, result.late_responses);
}
}  // namespace

PCALC_TOP_TEST(wishbone_cycle_abort) {
  Harness h(digits, SEED_CEDAR, "wishbone_cycle_abort");
  h.set_max_gap(BUS_MAX_GAP);
  set_up(h);
  int aborts = 0;
  const uint32_t target = 4 * TARGET_WORD;
  const uint32_t neighbour = 4 * NEIGHBOUR_WORD;
  const uint32_t rf_low = ADDR_RF + 8 * TARGET_REG;
  const uint32_t rf_high = rf_low + 4;

  // Halted: every kind, against the whole host-visible state before it.
  HostState before = capture(h, true);
  const uint32_t rf_new_low = 0x00000789u & rf_word_mask(digits, false);
  const uint32_t rf_new_high = 0x00000456u & rf_word_mask(digits, true);
  std::vector<AbortCase> halted_cases = {
      {"program-store read", false, target, 0, 0xF, Answer::ACK_STORE_READ, 0, nullptr, neighbour, 0},
      {"program-store write", true, target, STORE_NEW_WORD, 0xF, Answer::ACK_ONE_WAIT, 0,
       [](HostState& s) { s.program[TARGET_WORD] = STORE_NEW_WORD; }, target, STORE_NEW_WORD},
      {"program-store write sel 0x7", true, neighbour, ~STORE_NEW_WORD, 0x7, Answer::ERR_ONE_WAIT, 0,
       nullptr, neighbour, 0},
      {"register-file read", false, rf_high, 0, 0xF, Answer::ACK_ONE_WAIT, 0, nullptr, ADDR_CSR, 0},
      {"register-file write low", true, rf_low, rf_new_low, 0xF, Answer::ACK_ONE_WAIT, 0,
       [&](HostState& s) { s.regs[TARGET_REG] = (s.regs[TARGET_REG] & ~0xFFFFFFFFull) | rf_new_low; },
       rf_low, rf_new_low},
      {"register-file write high", true, rf_high, rf_new_high, 0xF, Answer::ACK_ONE_WAIT, 0,
       [&](HostState& s) {
         s.regs[TARGET_REG] = (s.regs[TARGET_REG] & 0xFFFFFFFFull) | (uint64_t{rf_new_high} << 32);
       },
       rf_high, rf_new_high},
      {"CSR read", false, ADDR_CSR, 0, 0xF, Answer::ACK_ONE_WAIT, 0, nullptr, rf_low, 0},
  };
  for (uint32_t addr : UNMAPPED_ADDRS) {
    halted_cases.push_back({"unmapped read " + hex64(addr), false, addr, 0, 0xF, Answer::ERR_ONE_WAIT, 0, nullptr,
                            ADDR_CSR, 0});
    halted_cases.push_back({"unmapped write " + hex64(addr), true, addr, CSR_EVERY_BIT, 0xF, Answer::ERR_ONE_WAIT,
                            0, nullptr, ADDR_CSR, 0});
  }
  for (AbortCase& c : halted_cases) {
    HostState expected = before;
    if (c.effect) c.effect(expected);
    // Read data and follow-up reads from the state the transfer must leave.
    if (c.addr == target && !c.we) c.read_data = expected.program[TARGET_WORD];
    if (c.addr == rf_high && !c.we) c.read_data = reg_word(expected, TARGET_REG, true);
    if (c.addr == ADDR_CSR && !c.we) c.read_data = expected.csr;
    if (c.follow_addr == neighbour) c.follow_data = expected.program[NEIGHBOUR_WORD];
    if (c.follow_addr == ADDR_CSR) c.follow_data = expected.csr;
    if (c.follow_addr == rf_low && !c.we) c.follow_data = reg_word(expected, TARGET_REG, false);
    for (int hold : HOLD_CLOCKS) {
      for (bool keep_stb : {false, true}) {
        for (bool follow_now : {true, false}) {
          run_abort(h, c, hold, keep_stb, follow_now);
          ++aborts;
        }
      }
    }
    const HostState after = capture(h, true);
    compare_state(h, c.name + " aborted, halted", expected, after);
    before = after;
  }

  // Running a one-word loop: program-store read and write, register-file write and unmapped
  // accesses are refused, a register-file read and a CSR read answered; the run goes on at
  // PC SPIN_WORD, and after STOP everything equals a run of the loop with no transfers at all.
  h.start(SPIN_WORD, true);
  h.stop();
  if (!h.wait_halted(STOP_WAIT)) h.fail("STOP did not halt the reference run");
  const HostState reference = capture(h, true);
  h.start(SPIN_WORD, true);
  const uint32_t running_csr = h.csr();
  h.expect_eq("CSR while running", reference.csr ^ CSR_STOPPED ^ CSR_RUNNING, running_csr);
  std::vector<AbortCase> running_cases = {
      {"program-store read while running", false, target, 0, 0xF, Answer::ERR_ONE_WAIT, 0, nullptr, ADDR_CSR,
       running_csr},
      {"program-store write while running", true, target, ~STORE_NEW_WORD, 0xF, Answer::ERR_ONE_WAIT, 0,
       nullptr, ADDR_CSR, running_csr},
      {"register-file write while running", true, rf_low, 0x1, 0xF, Answer::ERR_ONE_WAIT, 0, nullptr, ADDR_CSR,
       running_csr},
      {"register-file read while running", false, rf_low, 0, 0xF, Answer::ACK_ONE_WAIT,
       reg_word(reference, TARGET_REG, false), nullptr, ADDR_CSR, running_csr},
      {"CSR read while running", false, ADDR_CSR, 0, 0xF, Answer::ACK_ONE_WAIT, running_csr, nullptr, rf_high,
       reg_word(reference, TARGET_REG, true)},
      {"unmapped write while running", true, UNMAPPED_ADDRS[1], CSR_EVERY_BIT, 0xF, Answer::ERR_ONE_WAIT, 0,
       nullptr, ADDR_CSR, running_csr},
  };
  for (const AbortCase& c : running_cases) {
    for (int hold : HOLD_CLOCKS) {
      for (bool keep_stb : {false, true}) {
        for (bool follow_now : {true, false}) {
          run_abort(h, c, hold, keep_stb, follow_now);
          ++aborts;
        }
      }
    }
  }
  h.stop();
  if (!h.wait_halted(STOP_WAIT)) h.fail("STOP did not halt after the running aborts");
  compare_state(h, "aborted while running, after STOP", reference, capture(h, true));

  // CSR writes: the effect happened at the accepting edge and stands (doc/host.rst).
  for (int hold : HOLD_CLOCKS) {
    const std::string tag = " hold " + std::to_string(hold);
    HostState expected = capture(h, false);
    // IRQ_EN clear, then set again: irq_o follows one clock after each accepting edge.
    abort_csr_write(h, "IRQ_EN clear" + tag, 0, 0x2, hold);
    h.expect_eq("irq_o after aborted IRQ_EN clear" + tag, 0, h.dut().irq_o);
    h.expect_eq("CSR after aborted IRQ_EN clear" + tag, expected.csr & ~CSR_IRQ_EN, h.csr());
    abort_csr_write(h, "IRQ_EN set" + tag, CSR_IRQ_EN, 0x2, hold);
    h.expect_eq("irq_o after aborted IRQ_EN set" + tag, 1, h.dut().irq_o);
    // W1C of STOPPED, then START of the HALT word: DONE and PC HALT_WORD + 1.
    abort_csr_write(h, "W1C STOPPED" + tag, CSR_STOPPED, 0x4, hold);
    h.expect_eq("CSR after aborted W1C STOPPED" + tag, expected.csr & ~CSR_STOPPED, h.csr());
    abort_csr_write(h, "START" + tag, CSR_START | CSR_IRQ_EN | HALT_WORD, 0x3, hold);
    if (!h.wait_halted(STOP_WAIT)) h.fail("aborted START" + tag + " did not halt");
    expected.csr = (expected.csr & ~(CSR_CAUSES | CSR_PC_MASK)) | CSR_DONE | (HALT_WORD + 1);
    compare_state(h, "after aborted START" + tag, expected, capture(h, false));
    // START of the spin loop, then an aborted STOP: STOPPED, PC SPIN_WORD.
    h.start(SPIN_WORD, true);
    abort_csr_write(h, "STOP" + tag, CSR_STOP | CSR_IRQ_EN, 0x2, hold);
    if (!h.wait_halted(STOP_WAIT)) h.fail("aborted STOP" + tag + " did not halt");
    expected.csr = (expected.csr & ~(CSR_CAUSES | CSR_PC_MASK)) | CSR_STOPPED | SPIN_WORD;
    compare_state(h, "after aborted STOP" + tag, expected, capture(h, false));
    aborts += 5;
  }
  // Last, as it empties the overrun: an aborted W1C of KEY_OVERRUN clears it; the key stays.
  HostState expected = capture(h, true);
  abort_csr_write(h, "W1C KEY_OVERRUN", CSR_KEY_OVERRUN, 0x4, 0);
  expected.csr &= ~CSR_KEY_OVERRUN;
  compare_state(h, "after aborted W1C KEY_OVERRUN", expected, capture(h, true));
  ++aborts;
  h.note("aborts=" + std::to_string(aborts));
  h.report(failures, notes);
}

}  // namespace pcalc_tb
