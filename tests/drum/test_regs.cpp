// Host-port tests of pundit_drum: reset words, write and read back of every field, refused
// accesses at their boundaries with no side effect (START without a complete interval pair
// included), and the bus rules (back-to-back block cycles, cycle abort). Read data is also
// compared with the model in every clock.
#include "drum_support.h"

namespace pdrum_tb {

PDRUM_TEST(registers) {
  Harness h(columns, SEED_ANVIL, "registers");
  struct Word {
    uint32_t addr;
    uint32_t reset;
  };
  const Word words[] = {
      {ADDR_STATUS, 0},
      {ADDR_COMMAND, 0},
      {ADDR_IRQ_EN, 0},
      {ADDR_IRQ_CAUSE, 0},
      {ADDR_POSITIONS, 0x10},
      {ADDR_MAX_SIMUL, 0x4},
      {ADDR_FILTER, RESET_WORD_FILTER},
      {ADDR_DELAY, RESET_WORD_DELAY},
      {ADDR_ON_TIME, RESET_WORD_ON_TIME},
      {ADDR_FEED_TIME, RESET_WORD_FEED_TIME},
      {ADDR_SPINUP_TIME, RESET_WORD_SPINUP_TIME},
      {ADDR_STALL_TIME, RESET_WORD_STALL_TIME},
      {ADDR_IDLE_TIME, RESET_WORD_IDLE_TIME},
      {ADDR_PARAMS, static_cast<uint32_t>(columns)},
      {ADDR_MIN_INTERVAL, 0x00000001},
      {ADDR_MAX_INTERVAL, 0x0FFFFFFF},
      {addr_attr(0), 0},
      {addr_attr(1), 0},
  };
  for (const Word& word : words) h.expect_eq("reset word at " + hex(word.addr), word.reset, h.get(word.addr));
  for (unsigned b = 0; b < NUM_BANKS; ++b)
    for (int k = 0; k < columns; ++k)
      h.expect_eq("reset entry", 0, h.get(addr_entry(b, static_cast<unsigned>(k))));

  // Every writable field: all ones, then a pattern; unlisted bits read 0.
  struct Field {
    uint32_t addr;
    uint32_t mask;
    uint32_t pattern;
  };
  const Field fields[] = {
      {ADDR_IRQ_EN, CAUSE_MASK, 0x5},
      {ADDR_POSITIONS, POSITIONS_MASK, 0x7},
      {ADDR_MAX_SIMUL, MAX_SIMUL_MASK, 0x1F},
      {ADDR_FILTER, 0xFFFFFFFF, 0x00010001},
      {ADDR_DELAY, DELAY_MASK, 0x3},
      {ADDR_ON_TIME, ON_TIME_MASK, 0x1},
      {ADDR_FEED_TIME, LONG_TIME_MASK, 0x0A5A5A5},
      {ADDR_SPINUP_TIME, LONG_TIME_MASK, 0x1},
      {ADDR_STALL_TIME, LONG_TIME_MASK, 0x5A5A5A5},
      {ADDR_IDLE_TIME, IDLE_TIME_MASK, 0x80000001},
      {ADDR_MIN_INTERVAL, INTERVAL_MASK, 0x0DAC00},
      {ADDR_MAX_INTERVAL, INTERVAL_MASK, 0x10D880},
      {addr_attr(0), ATTR_RED, 1},
      {addr_attr(1), ATTR_RED, 0},
  };
  for (const Field& field : fields) {
    // POSITIONS all ones would be out of range: write the largest legal value instead.
    const uint32_t ones = field.addr == ADDR_POSITIONS ? (~POSITIONS_MASK | POSITIONS_MAX) : ~0u;
    h.set(field.addr, ones);
    h.expect_eq("all ones at " + hex(field.addr), ones & field.mask, h.get(field.addr));
    h.set(field.addr, field.pattern | ~field.mask);
    h.expect_eq("pattern at " + hex(field.addr), field.pattern, h.get(field.addr));
  }
  for (unsigned b = 0; b < NUM_BANKS; ++b)
    for (int k = 0; k < columns; ++k) {
      const uint32_t word = 0xFFFFFFE0u | static_cast<uint32_t>((k * 5 + b * 3) & 0x1F);
      h.set(addr_entry(b, static_cast<unsigned>(k)), word);
      h.expect_eq("entry read back", word & ENTRY_STORED_MASK,
                  h.get(addr_entry(b, static_cast<unsigned>(k))));
    }
  // COMMAND with no bit set is acknowledged and does nothing; COMMAND reads 0.
  const std::vector<uint32_t> before = snapshot(h);
  h.set(ADDR_COMMAND, 0xFFFFFEF8u);
  h.expect_eq("COMMAND read", 0, h.get(ADDR_COMMAND));
  expect_same(h, before, snapshot(h), "COMMAND with no command bit");
  // IRQ_CAUSE is write-one-to-clear: writing ones to clear causes changes nothing here.
  h.set(ADDR_IRQ_CAUSE, CAUSE_MASK);
  h.expect_eq("IRQ_CAUSE", 0, h.get(ADDR_IRQ_CAUSE));
  h.report(failures, notes);
}

PDRUM_TEST(refused) {
  Harness h(columns, SEED_BOBBIN, "refused");
  const Rig rig = standard_rig();
  h.configure(rig.settings);
  std::vector<uint32_t> line = spread_line(columns, 16, 5, 1);
  line[0] = entry_print(15);
  h.load_line(0, line, true);
  h.set(ADDR_IRQ_EN, CAUSE_MASK);
  struct Case {
    uint32_t addr;
    uint32_t data;
    unsigned sel;
    const char* why;
  };
  // Stopped, nothing moves: every word and output must be as before. Printing, STATUS and
  // the outputs follow the drum: left to the model, which is compared in every clock.
  auto run_cases = [&](const std::vector<Case>& cases, const std::string& phase) {
    const bool live = h.model().state() != SEQ_STOPPED;
    for (const Case& c : cases) {
      std::vector<uint32_t> before = snapshot(h);
      const PortsOut out_before = h.rtl_outputs();
      h.expect_refused(c.addr, c.data, phase + " " + c.why, c.sel);
      std::vector<uint32_t> after = snapshot(h);
      if (live) before[0] = after[0] = before[3] = after[3] = 0;  // STATUS, IRQ_CAUSE
      expect_same(h, before, after, std::string("after refused ") + c.why + " " + phase);
      const PortsOut out_after = h.rtl_outputs();
      if (!live && (out_before.hammer != out_after.hammer || out_before.motor != out_after.motor ||
                    out_before.color != out_after.color || out_before.feed != out_after.feed ||
                    out_before.irq != out_after.irq))
        h.fail(std::string("outputs changed around refused ") + c.why);
    }
  };
  std::vector<Case> stopped = {
      {0x048, 0, SEL_ALL, "gap after ATTR[1]"},
      {ADDR_MIN_INTERVAL, 0, SEL_ALL, "MIN_INTERVAL 0"},
      {ADDR_MIN_INTERVAL, 0xF0000000, SEL_ALL, "MIN_INTERVAL field 0"},
      {ADDR_MAX_INTERVAL, 0, SEL_ALL, "MAX_INTERVAL 0"},
      {ADDR_MAX_INTERVAL, 0x10000000, SEL_ALL, "MAX_INTERVAL field 0"},
      {ADDR_MIN_INTERVAL, 5, 0x3, "sel 0011 on MIN_INTERVAL"},
      {addr_attr(2), 1, SEL_ALL, "ATTR[2]"},
      {0x0FC, 0, SEL_ALL, "gap before BANK0"},
      {0x200, 0, SEL_ALL, "gap after BANK1"},
      {0xFFC, 0, SEL_ALL, "top of window"},
      {ADDR_POSITIONS, 8, 0x7, "sel 0111"},
      {addr_entry(0, 0), 0x11, 0xE, "sel 1110 on an entry"},
      {ADDR_STATUS, 0, SEL_ALL, "STATUS write"},
      {ADDR_PARAMS, 5, SEL_ALL, "PARAMS write"},
      {ADDR_COMMAND, CMD_START | CMD_STOP, SEL_ALL, "START and STOP"},
      {ADDR_COMMAND, CMD_STOP | cmd_queue(1), SEL_ALL, "STOP and QUEUE"},
      {ADDR_POSITIONS, 0, SEL_ALL, "POSITIONS 0"},
      {ADDR_POSITIONS, 17, SEL_ALL, "POSITIONS 17"},
      {ADDR_POSITIONS, 0x20, SEL_ALL, "POSITIONS field 0"},
      {ADDR_MAX_SIMUL, 0, SEL_ALL, "MAX_SIMUL 0"},
      {ADDR_MAX_SIMUL, 0x20, SEL_ALL, "MAX_SIMUL field 0"},
      {ADDR_FILTER, 0x00010000, SEL_ALL, "TP_WIDTH 0"},
      {ADDR_FILTER, 0x00000001, SEL_ALL, "RP_WIDTH 0"},
      {ADDR_DELAY, 2, SEL_ALL, "DELAY 2"},
      {ADDR_DELAY, 0x00100002, SEL_ALL, "DELAY field 2"},
      {ADDR_ON_TIME, 0, SEL_ALL, "ON_TIME 0"},
      {ADDR_FEED_TIME, 0xF0000000, SEL_ALL, "FEED_TIME field 0"},
      {ADDR_SPINUP_TIME, 0, SEL_ALL, "SPINUP_TIME 0"},
      {ADDR_STALL_TIME, 0, SEL_ALL, "STALL_TIME 0"},
      {ADDR_IDLE_TIME, 0, SEL_ALL, "IDLE_TIME 0"},
  };
  if (columns < static_cast<int>(BANK_WINDOW_WORDS)) {
    stopped.push_back({addr_entry(0, static_cast<unsigned>(columns)), 0x11, SEL_ALL,
                       "BANK0[COLUMNS]"});
    stopped.push_back({addr_entry(1, static_cast<unsigned>(columns)), 0x11, SEL_ALL,
                       "BANK1[COLUMNS]"});
  }
  run_cases(stopped, "stopped");
  // Boundary values that are accepted: POSITIONS 16, DELAY 3, MIN_INTERVAL and MAX_INTERVAL 1;
  // MIN_INTERVAL above MAX_INTERVAL is not refused.
  h.set(ADDR_POSITIONS, 16);
  h.set(ADDR_DELAY, 3);
  h.set(ADDR_DELAY, rig.settings.delay);
  h.set(ADDR_MIN_INTERVAL, 1);
  h.set(ADDR_MAX_INTERVAL, 1);
  h.set(ADDR_MIN_INTERVAL, 100);
  h.expect_eq("MIN_INTERVAL above MAX_INTERVAL", 100, h.get(ADDR_MIN_INTERVAL));
  h.set(ADDR_MIN_INTERVAL, MIN_INTERVAL_RESET);
  h.set(ADDR_MAX_INTERVAL, MAX_INTERVAL_RESET);
  // Reads of unmapped addresses are refused too, with data 0.
  uint32_t data = 0;
  if (h.read(0x048, data)) h.fail("ACK on read of unmapped 0x048");
  if (h.read(addr_attr(2), data)) h.fail("ACK on read of ATTR[2]");
  // QUEUE of a bank with a bad entry: POS = POSITIONS refused, POSITIONS-1 accepted; a
  // no-print entry's POS does not count.
  const unsigned last = static_cast<unsigned>(columns - 1);
  h.set(ADDR_POSITIONS, 15);
  h.set(addr_entry(1, last), entry_print(15));
  run_cases({{ADDR_COMMAND, cmd_queue(1), SEL_ALL, "QUEUE with POS = POSITIONS"}}, "stopped");
  h.set(addr_entry(1, last), entry_print(14));
  if (columns > 1) h.set(addr_entry(1, 0), 0x0F);
  h.set(ADDR_COMMAND, cmd_queue(1));
  h.set(ADDR_COMMAND, CMD_STOP);  // nothing runs: a STOP changes nothing
  h.expect_eq("bank 1 QUEUED", BANK_QUEUED, h.model().bank_role(1));
  h.expect_eq("STATUS after QUEUE while stopped", h.model().status_word(), h.get(ADDR_STATUS));
  // Bank 1 QUEUED while stopped: writes to it, a second QUEUE and POSITIONS are refused.
  run_cases({{addr_entry(1, 0), 0x11, SEL_ALL, "entry of a QUEUED bank"},
             {addr_attr(1), 1, SEL_ALL, "ATTR of a QUEUED bank"},
             {ADDR_COMMAND, cmd_queue(1), SEL_ALL, "QUEUE of a QUEUED bank"},
             {ADDR_POSITIONS, 16, SEL_ALL, "POSITIONS with a bank not FREE"}},
            "queued");
  // A long on-time keeps the line printing through every case below.
  h.reset();
  Settings long_strike = rig.settings;
  long_strike.on_time = 20000;
  h.configure(long_strike);
  h.load_line(0, line, true);
  h.queue(0);
  h.start();
  h.wait_state(SEQ_PRINT, 10000);
  // Running: every setting refused, the PRINTING bank refused, bank 1 writable.
  run_cases({{ADDR_POSITIONS, 16, SEL_ALL, "POSITIONS while RUNNING"},
             {ADDR_MAX_SIMUL, 4, SEL_ALL, "MAX_SIMUL while RUNNING"},
             {ADDR_FILTER, 0x00080008, SEL_ALL, "FILTER while RUNNING"},
             {ADDR_DELAY, 40, SEL_ALL, "DELAY while RUNNING"},
             {ADDR_ON_TIME, 9, SEL_ALL, "ON_TIME while RUNNING"},
             {ADDR_FEED_TIME, 9, SEL_ALL, "FEED_TIME while RUNNING"},
             {ADDR_SPINUP_TIME, 9, SEL_ALL, "SPINUP_TIME while RUNNING"},
             {ADDR_STALL_TIME, 9, SEL_ALL, "STALL_TIME while RUNNING"},
             {ADDR_IDLE_TIME, 9, SEL_ALL, "IDLE_TIME while RUNNING"},
             {ADDR_MIN_INTERVAL, 9, SEL_ALL, "MIN_INTERVAL while RUNNING"},
             {ADDR_MAX_INTERVAL, 9, SEL_ALL, "MAX_INTERVAL while RUNNING"},
             {addr_entry(0, 0), entry_print(3), SEL_ALL, "entry of the PRINTING bank"},
             {addr_attr(0), 0, SEL_ALL, "ATTR of the PRINTING bank"},
             {ADDR_COMMAND, cmd_queue(0), SEL_ALL, "QUEUE of the PRINTING bank"}},
            "printing");
  h.set(addr_entry(1, 0), entry_print(2));
  h.set(addr_attr(1), 0);
  const size_t first = 0;
  wait_lines(h, 1, 60000);
  h.clock(2);
  check_strikes(h, line, first, true, "line after refused writes");
  h.report(failures, notes);
}

// START is refused (ERR, no side effect) while MAX_INTERVAL >= 2 * MIN_INTERVAL, compared in
// the accepting clock: the reset values, 360/720, 1/2 and 134,217,727/268,435,455 (at the top
// of the field, where 2 * MIN_INTERVAL needs a 29th bit), written in either order; with a line
// queued and the drum turning nothing moves. Accepted: 360/719 (the queued line then prints),
// 1/1, 100/1 (MIN_INTERVAL above MAX_INTERVAL) and 134,217,728/268,435,455.
PDRUM_TEST(start_refused) {
  constexpr uint64_t SEED_CAPSTAN = 0xCA95715;
  Rig rig = standard_rig(400, 4, 10, 20, 8);  // 400 clocks a mark: 360/719 fits the drum
  rig.plant.free_running = true;
  Harness h(columns, SEED_CAPSTAN, "start_refused", rig.plant);
  PortLog log;
  log.attach(h);
  Settings reset_pair = rig.settings;
  reset_pair.min_interval = MIN_INTERVAL_RESET;
  reset_pair.max_interval = MAX_INTERVAL_RESET;
  h.configure(reset_pair);
  const std::vector<uint32_t> line = spread_line(columns, 8, 3, 1);
  h.load_line(0, line, true);
  h.queue(0);
  struct Pair {
    uint32_t min, max;
    bool accepted;
  };
  const Pair pairs[] = {{MIN_INTERVAL_RESET, MAX_INTERVAL_RESET, false},
                        {360, 720, false},
                        {1, 2, false},
                        {0x7FFFFFF, 0xFFFFFFF, false},
                        {360, 719, true},
                        {1, 1, true},
                        {100, 1, true},
                        {0x8000000, 0xFFFFFFF, true}};
  // The sensor levels in STATUS follow the turning drum: left out of the snapshots.
  const uint32_t levels = STATUS_TP_LEVEL | STATUS_RP_LEVEL;
  bool order = false;
  int refused = 0, accepted = 0;
  for (const Pair& pair : pairs) {
    const std::string what =
        "MIN_INTERVAL " + std::to_string(pair.min) + " MAX_INTERVAL " + std::to_string(pair.max);
    // Written one at a time, in either order.
    order = !order;
    h.set(order ? ADDR_MIN_INTERVAL : ADDR_MAX_INTERVAL, order ? pair.min : pair.max);
    h.set(order ? ADDR_MAX_INTERVAL : ADDR_MIN_INTERVAL, order ? pair.max : pair.min);
    if (!pair.accepted) {
      std::vector<uint32_t> before = snapshot(h);
      h.expect_refused(ADDR_COMMAND, CMD_START, what + " START");
      h.expect_refused(ADDR_COMMAND, CMD_START | cmd_queue(1), what + " START with QUEUE");
      h.clock(static_cast<int>(2 * 8 * 400));
      std::vector<uint32_t> after = snapshot(h);
      before[0] &= ~levels;
      after[0] &= ~levels;
      expect_same(h, before, after, "after refused START at " + what);
      if (h.get(ADDR_STATUS) & STATUS_RUNNING) h.fail(what + ": RUNNING after a refused START");
      if (!log.motor.empty() || log.hammer_pulses() != 0 || !log.feed.empty())
        h.fail(what + ": the drum outputs moved after a refused START");
      ++refused;
      continue;
    }
    h.set(ADDR_COMMAND, CMD_START);
    if (!(h.get(ADDR_STATUS) & STATUS_RUNNING)) h.fail(what + ": RUNNING 0 after START");
    if (pair.min == 360) {
      // The line queued through every refusal prints whole on this drum.
      const size_t first = h.plant().strikes().size();
      wait_lines(h, 1, 6 * 8 * 400);
      h.clock(2);
      check_strikes(h, line, first, true, what + " queued line");
    }
    h.stop();
    ++accepted;
  }
  h.note("refused=" + std::to_string(refused) + " accepted=" + std::to_string(accepted));
  h.report(failures, notes);
}

PDRUM_TEST(bus) {
  Harness h(columns, SEED_CARBON, "bus");
  // Back-to-back block cycles: one transfer per two clocks.
  std::vector<std::pair<uint32_t, uint32_t>> block;
  for (int k = 0; k < columns; ++k)
    block.push_back({addr_entry(1, static_cast<unsigned>(k)), entry_print(static_cast<unsigned>(k) & 0xF)});
  block.push_back({ADDR_DELAY, 77});
  block.push_back({0x048, 1});  // refused inside a block
  block.push_back({ADDR_ON_TIME, 55});
  const uint64_t start = h.cycles();
  const std::vector<bool> acks = h.write_block(block);
  const uint64_t took = h.cycles() - start;
  for (size_t i = 0; i < acks.size(); ++i)
    if (acks[i] != (block[i].first != 0x048)) h.fail("block response " + std::to_string(i));
  std::vector<uint32_t> addrs;
  for (const auto& transfer : block) addrs.push_back(transfer.first);
  std::vector<uint32_t> data;
  h.read_block(addrs, data);
  for (size_t i = 0; i < block.size(); ++i)
    if (block[i].first != 0x048) h.expect_eq("block read " + hex(block[i].first), block[i].second, data[i]);
  // Cycle abort: CYC dropped in the response clock, with and without STB; the effect stands.
  h.abort_transfer(true, ADDR_DELAY, 99, false);
  h.abort_transfer(true, ADDR_ON_TIME, 98, true);
  h.abort_transfer(false, ADDR_DELAY, 0, true);
  h.abort_transfer(true, 0x048, 5, false);
  h.expect_eq("DELAY after aborted write", 99, h.get(ADDR_DELAY));
  h.expect_eq("ON_TIME after aborted write", 98, h.get(ADDR_ON_TIME));
  // A long idle stretch of CYC or STB alone: no response (the BFM fails on any).
  h.clock(200);
  h.note("block_clocks_per_transfer=" + std::to_string(static_cast<double>(took) / block.size()).substr(0, 4));
  h.report(failures, notes);
}

}  // namespace pdrum_tb
