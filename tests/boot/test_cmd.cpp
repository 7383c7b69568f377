// Host tests: every flash command through the slave with busy polling and the completion
// interrupt, page programs and reads of many lengths, the poll limit on a stuck-busy part, a
// part that answers nothing, a field update; reset values, read-back, every refusal rule with
// no side effect, interrupt causes and enables, a same-edge set against its clear, bus aborts.
#include <algorithm>

#include "Vpundit_boot.h"
#include "boot_support.h"

namespace pboot_tb {
namespace {

constexpr uint64_t CMD_BUDGET = 200000;

uint32_t cmd_word(unsigned op, unsigned len) { return op | (len << 16); }

// Runs one command and waits for CMD_BUSY to fall; true when it was accepted and ended within
// the budget. CMD reads the accepted OP and LEN while CMD_BUSY (a register read is allowed
// then) and after the end.
bool run_cmd(Harness& h, unsigned op, unsigned len = 0, uint32_t addr = 0) {
  h.set(ADDR_FLASH_ADDR, addr);
  const uint32_t word = cmd_word(op, len);
  if (!h.write(ADDR_CMD, word)) {
    h.fail("command " + std::to_string(op) + " refused");
    return false;
  }
  const std::string what = "CMD read-back of " + hex(word);
  h.expect_eq(what + " after acceptance", word & CMD_MASK, h.get(ADDR_CMD));
  h.expect_eq(what + ": CMD_BUSY after that read", ST_CMD_BUSY, h.status() & ST_CMD_BUSY);
  const bool ended = h.wait_cmd_end(CMD_BUDGET);
  h.expect_eq(what + " after CMD_BUSY fell", word & CMD_MASK, h.get(ADDR_CMD));
  return ended;
}

// CMD writes the OP and LEN rules refuse whatever else is set.
const uint32_t BAD_CMD_WORDS[] = {cmd_word(0, 0),           cmd_word(8, 0),
                                  cmd_word(15, 0),          cmd_word(CMD_READ, 0),
                                  cmd_word(CMD_READ, 257),  cmd_word(CMD_PAGE_PROGRAM, 0),
                                  cmd_word(CMD_PAGE_PROGRAM, 300)};

Harness* idle_harness(uint64_t seed, const char* name, const FlashConfig& flash = FlashConfig{}) {
  BenchConfig config;
  config.strap_boot = false;
  config.load_calc = false;
  config.flash = flash;
  Harness* h = new Harness(seed, name, config);
  h->reset();
  h->pass_strap_window();
  return h;
}

void fill_buffer(Harness& h, const std::vector<uint8_t>& bytes) {
  for (size_t w = 0; w * 4 < bytes.size(); ++w) {
    uint32_t word = 0;
    for (size_t b = 0; b < 4 && 4 * w + b < bytes.size(); ++b)
      word |= static_cast<uint32_t>(bytes[4 * w + b]) << (8 * b);
    h.set(ADDR_BUF + 4 * static_cast<uint32_t>(w), word);
  }
}

// The READ_STATUS polls after a program or erase: back to back, CS high CS_HIGH' clocks
// between them at the reset settings (the status word is taken as CS rises).
void check_polls(Harness& h, size_t first_frame, const std::string& what) {
  const auto& frames = h.spi().frames();
  unsigned polls = 0;
  for (size_t i = first_frame + 1; i < frames.size(); ++i) {
    if (frames[i].opcode != OP_READ_STATUS) continue;
    ++polls;
    h.expect_eq(what + ": poll rises", 16, frames[i].rises);
    const uint64_t gap = frames[i].cs_fall - frames[i - 1].cs_rise;
    const unsigned half = h.settings().div + 1;
    const uint64_t valid = frames[i - 1].cs_rise - half + h.settings().sdly + 2;
    const uint64_t end = std::max<uint64_t>(frames[i - 1].cs_rise, valid);
    const uint64_t expected = std::max<uint64_t>(end + 1, frames[i - 1].cs_rise +
                                                              std::max(1u, h.settings().cs_high)) -
                              frames[i - 1].cs_rise;
    if (gap != expected) {
      h.fail(what + ": poll " + std::to_string(polls) + " CS high " + std::to_string(gap) +
             " clocks, expected " + std::to_string(expected));
      break;
    }
  }
  if (polls == 0) h.fail(what + ": no status poll");
}

}  // namespace

PBOOT_TEST(commands) {
  (void)addr_w;
  std::unique_ptr<Harness> owner(idle_harness(SEED_DOGWOOD ^ 0x1234, "commands"));
  Harness& h = *owner;
  h.set(ADDR_IRQ_EN, IRQ_MASK);
  // READ_ID.
  size_t frames = h.spi().frames().size();
  run_cmd(h, CMD_READ_ID);
  const uint8_t* id = h.flash().config().jedec;
  h.expect_eq("READ_ID RESULT", (id[2] << 16) | (id[1] << 8) | id[0], h.get(ADDR_RESULT));
  h.expect_eq("READ_ID frame rises", 32, h.spi().frames().back().rises);
  h.expect_eq("READ_ID opcode", OP_READ_ID, h.spi().frames().back().opcode);
  h.expect_eq("READ_ID CMD_DONE", IRQ_CMD_DONE, h.get(ADDR_IRQ_CAUSE) & IRQ_CMD_DONE);
  h.expect_eq("irq_o with CMD_DONE enabled", 1, h.dut().irq_o);
  h.set(ADDR_IRQ_CAUSE, IRQ_MASK);
  h.clock(2);
  h.expect_eq("irq_o after the clear", 0, h.dut().irq_o);
  // WRITE_ENABLE and READ_STATUS.
  run_cmd(h, CMD_WRITE_ENABLE);
  h.expect_eq("WRITE_ENABLE frame rises", 8, h.spi().frames().back().rises);
  h.expect_eq("write-enable latch", 1, h.flash().wel());
  run_cmd(h, CMD_READ_STATUS);
  h.expect_eq("READ_STATUS RESULT", STATUS_WEL, h.get(ADDR_RESULT));
  // PAGE_PROGRAM of LEN 1, 3, 255, 256 into erased pages, then READ back.
  const uint32_t base = 0x030000;
  for (unsigned len : {1u, 3u, 255u, 256u}) {
    const uint32_t addr = base + 0x100 * len + (len == 256 ? 0 : (len == 255 ? 1 : 7));
    std::vector<uint8_t> bytes(len);
    for (auto& b : bytes) b = static_cast<uint8_t>(h.rng());
    fill_buffer(h, bytes);
    run_cmd(h, CMD_WRITE_ENABLE);
    frames = h.spi().frames().size();
    run_cmd(h, CMD_PAGE_PROGRAM, len, addr);
    const std::string what = "PAGE_PROGRAM LEN " + std::to_string(len);
    if (frames < h.spi().frames().size()) {
      h.expect_eq(what + " frame rises", 32 + 8 * len, h.spi().frames()[frames].rises);
      check_polls(h, frames, what);
    }
    for (unsigned i = 0; i < len; ++i)
      if (h.flash().byte(addr + i) != bytes[i]) {
        h.fail(what + ": flash byte " + std::to_string(i) + " " + hex(h.flash().byte(addr + i)) +
               ", buffer " + hex(bytes[i]));
        break;
      }
    h.expect_eq(what + " RESULT (last status)", 0, h.get(ADDR_RESULT) & STATUS_WIP);
  }
  // READ of many lengths, single and quad, into a buffer of known bytes.
  for (bool quad : {false, true}) {
    h.set(ADDR_CTRL, (h.settings().div) | (h.settings().sdly << 8) | (quad ? CTRL_QUAD : 0) |
                         (h.settings().retries << 16));
    for (unsigned len : {1u, 2u, 3u, 4u, 5u, 7u, 8u, 63u, 64u, 129u, 255u, 256u}) {
      std::vector<uint8_t> before(256);
      for (auto& b : before) b = static_cast<uint8_t>(h.rng());
      fill_buffer(h, before);
      const uint32_t addr = base + 0x100 + static_cast<uint32_t>(h.rng() % 512);
      run_cmd(h, CMD_READ, len, addr);
      const std::string what = std::string("READ ") + (quad ? "quad" : "single") + " LEN " +
                               std::to_string(len);
      h.expect_eq(what + " opcode", quad ? OP_QUAD_READ : OP_FAST_READ,
                  h.spi().frames().back().opcode);
      h.expect_eq(what + " rises", 40 + (quad ? 2 : 8) * len, h.spi().frames().back().rises);
      for (unsigned w = 0; w < 64; ++w) {
        const uint32_t word = h.get(ADDR_BUF + 4 * w);
        for (unsigned b = 0; b < 4; ++b) {
          const unsigned i = 4 * w + b;
          const uint8_t want = i < len ? h.flash().byte(addr + i) : before[i];
          const uint8_t got = static_cast<uint8_t>(word >> (8 * b));
          if (want != got) {
            h.fail(what + ": buffer byte " + std::to_string(i) + " " + hex(got) + ", expected " +
                   hex(want));
            w = 64;
            break;
          }
        }
      }
    }
  }
  // SECTOR_ERASE.
  run_cmd(h, CMD_WRITE_ENABLE);
  frames = h.spi().frames().size();
  run_cmd(h, CMD_SECTOR_ERASE, 0, base + 0x123);
  check_polls(h, frames, "SECTOR_ERASE");
  bool erased = true;
  for (uint32_t i = 0; i < SECTOR_BYTES; ++i) erased = erased && h.flash().byte(base + i) == 0xFF;
  if (!erased) h.fail("SECTOR_ERASE left a byte not erased");
  h.expect_eq("SECTOR_ERASE CMD_DONE", IRQ_CMD_DONE, h.get(ADDR_IRQ_CAUSE) & IRQ_CMD_DONE);
  // A program without WRITE_ENABLE does nothing in the part; the command still completes.
  run_cmd(h, CMD_PAGE_PROGRAM, 4, base);
  h.expect_eq("program without WRITE_ENABLE", 0xFF, h.flash().byte(base));
  // Page crossing refused, with no side effect: CMD keeps the program just accepted.
  h.set(ADDR_FLASH_ADDR, base + 0xF0);
  const uint32_t cmd_before = cmd_word(CMD_PAGE_PROGRAM, 4) & CMD_MASK;
  frames = h.spi().frames().size();
  if (h.write(ADDR_CMD, cmd_word(CMD_PAGE_PROGRAM, 17))) h.fail("page crossing accepted");
  h.clock(200);
  h.expect_eq("page crossing: no frame", frames, h.spi().frames().size());
  h.expect_eq("page crossing: CMD unchanged", cmd_before, h.get(ADDR_CMD));
  // Field update: erase the boot sector, program a new image page by page, REBOOT.
  std::vector<Record> records = {{0x20, {}}};
  for (int i = 0; i < 90; ++i) records[0].payload.push_back(static_cast<uint32_t>(h.rng()));
  const std::vector<uint32_t> image = build_image(records, 0x200, 0x100);
  std::vector<uint8_t> bytes;
  for (uint32_t word : image)
    for (unsigned b = 0; b < 4; ++b) bytes.push_back(static_cast<uint8_t>(word >> (8 * b)));
  const uint32_t sector = FLASH_BASE & ~(SECTOR_BYTES - 1);
  for (uint32_t s = sector; s < FLASH_BASE + bytes.size(); s += SECTOR_BYTES) {
    run_cmd(h, CMD_WRITE_ENABLE);
    run_cmd(h, CMD_SECTOR_ERASE, 0, s);
  }
  size_t done = 0;
  while (done < bytes.size()) {
    const uint32_t at = FLASH_BASE + static_cast<uint32_t>(done);
    const size_t room = PAGE_BYTES - (at % PAGE_BYTES);
    const size_t count = std::min(room, bytes.size() - done);
    std::vector<uint8_t> chunk(bytes.begin() + static_cast<long>(done),
                               bytes.begin() + static_cast<long>(done + count));
    fill_buffer(h, chunk);
    run_cmd(h, CMD_WRITE_ENABLE);
    run_cmd(h, CMD_PAGE_PROGRAM, static_cast<unsigned>(count), at);
    done += count;
  }
  h.set(ADDR_CTRL, h.settings().div | (h.settings().sdly << 8) | (h.settings().retries << 16));
  const BootMark m = reboot(h);
  const BootEnd end = run_boot(h, m, boot_budget(h, static_cast<unsigned>(image.size())));
  check_boot(h, m, end, {predict_try(image, ADDR_W)}, "field update");
  h.expect_eq("field update: CMD after the boot", cmd_word(CMD_REBOOT, 0) & CMD_MASK,
              h.get(ADDR_CMD));
  h.report(failures, notes);
}

// POLL_LIMIT 1 and small values with a stuck-busy part; a part that answers nothing.
PBOOT_TEST(poll_limit) {
  (void)addr_w;
  FlashConfig stuck;
  stuck.stuck_busy = true;
  std::unique_ptr<Harness> owner(idle_harness(SEED_ELM ^ 0x4321, "poll_limit", stuck));
  Harness& h = *owner;
  for (unsigned limit : {0u, 1u, 2u, 5u}) {
    h.set(ADDR_POLL_LIMIT, limit);
    h.set(ADDR_IRQ_CAUSE, IRQ_MASK);
    const size_t frames = h.spi().frames().size();
    run_cmd(h, CMD_SECTOR_ERASE, 0, 0x1000);
    unsigned polls = 0;
    for (size_t i = frames; i < h.spi().frames().size(); ++i)
      polls += h.spi().frames()[i].opcode == OP_READ_STATUS;
    h.expect_eq("POLL_LIMIT " + std::to_string(limit) + " polls", std::max(1u, limit), polls);
    h.expect_eq("POLL_LIMIT " + std::to_string(limit) + " causes", IRQ_CMD_TIMEOUT,
                h.get(ADDR_IRQ_CAUSE) & (IRQ_CMD_TIMEOUT | IRQ_CMD_DONE));
    h.expect_eq("POLL_LIMIT " + std::to_string(limit) + " RESULT WIP", 1,
                h.get(ADDR_RESULT) & STATUS_WIP);
  }
  // A part that answers nothing: IO1 pulled up reads 0xFF.
  FlashConfig absent;
  absent.present = false;
  h.flash().set_config(absent);
  run_cmd(h, CMD_READ_ID);
  h.expect_eq("READ_ID of no part", 0xFFFFFF, h.get(ADDR_RESULT));
  h.set(ADDR_POLL_LIMIT, 3);
  h.set(ADDR_IRQ_CAUSE, IRQ_MASK);
  run_cmd(h, CMD_PAGE_PROGRAM, 4, 0);
  h.expect_eq("program to no part ends at the poll limit", IRQ_CMD_TIMEOUT,
              h.get(ADDR_IRQ_CAUSE) & (IRQ_CMD_TIMEOUT | IRQ_CMD_DONE));
  h.report(failures, notes);
}

// Reset values, read-back, unlisted bits 0; every refusal rule with no side effect; interrupt
// causes and enables; a set at the same edge as its clear wins; back-to-back and aborted
// host cycles.
PBOOT_TEST(registers) {
  (void)addr_w;
  std::unique_ptr<Harness> owner(idle_harness(SEED_FIR ^ 0x2468, "registers"));
  Harness& h = *owner;
  const uint32_t ctrl_reset = BUILD_DIV_RESET | (BUILD_SDLY_RESET << 8) | (BUILD_RETRIES_RESET << 16);
  struct Reg {
    uint32_t addr;
    uint32_t reset;
    uint32_t mask;  // 0: not written back here (read-only, W1C, or CMD: it starts a command)
  };
  const Reg regs[] = {{ADDR_STATUS, 0, 0},
                      {ADDR_CTRL, ctrl_reset, CTRL_MASK},
                      {ADDR_TIMING, CS_HIGH_RESET | (TIMEOUT_RESET << 8), TIMING_MASK},
                      {ADDR_POLL_LIMIT, POLL_LIMIT_RESET, POLL_LIMIT_MASK},
                      {ADDR_IRQ_EN, 0, IRQ_MASK},
                      {ADDR_IRQ_CAUSE, 0, 0},
                      {ADDR_CMD, 0, 0},
                      {ADDR_FLASH_ADDR, 0, FLASH_ADDR_MASK},
                      {ADDR_RESULT, 0, 0},
                      {ADDR_CRC, 0, 0},
                      {ADDR_PROGRESS, 0, 0}};
  for (const Reg& r : regs) h.expect_eq("reset value of " + hex(r.addr), r.reset, h.get(r.addr));
  for (const Reg& r : regs) {
    if (r.mask == 0) continue;
    const uint32_t value = static_cast<uint32_t>(h.rng());
    h.set(r.addr, value);
    h.expect_eq("read-back of " + hex(r.addr), value & r.mask, h.get(r.addr));
    h.set(r.addr, r.reset);
  }
  // Refusals: each with no side effect.
  uint32_t data = 0;
  for (uint32_t addr : {0x02Cu, 0x100u, 0x3FCu, 0x500u, 0x800u, 0xFFCu}) {
    if (h.read(addr, data)) h.fail("read of unmapped " + hex(addr) + " ACKed");
    if (h.write(addr, 0xFFFFFFFF)) h.fail("write to unmapped " + hex(addr) + " ACKed");
  }
  for (uint32_t sel : {0x0u, 0x1u, 0x7u, 0xEu}) {
    if (h.write(ADDR_FLASH_ADDR, 0x123456, sel)) h.fail("CSR write with SEL " + hex(sel) + " ACKed");
    if (!h.read(ADDR_FLASH_ADDR, data, sel)) h.fail("CSR read with SEL " + hex(sel) + " refused");
  }
  h.expect_eq("FLASH_ADDR after refused writes", 0, h.get(ADDR_FLASH_ADDR));
  for (uint32_t addr : {ADDR_STATUS, ADDR_RESULT, ADDR_CRC, ADDR_PROGRESS})
    if (h.write(addr, 0xFFFFFFFF)) h.fail("write to read-only " + hex(addr) + " ACKed");
  for (uint32_t bad : BAD_CMD_WORDS)
    if (h.write(ADDR_CMD, bad)) h.fail("CMD " + hex(bad) + " accepted");
  h.expect_eq("CMD after refused writes", 0, h.get(ADDR_CMD));
  // CMD read-back: the OP and LEN of the last accepted write, LEN whatever the OP (above 256
  // for the OPs that take none, and back to 0), unlisted bits 0: the first write sets bits
  // 15:4 and 31:25 too.
  run_cmd(h, CMD_READ_ID | 0xFFF0u, 0x155u | 0xFE00u);
  const uint32_t page = 0x020000;
  const struct {
    unsigned op;
    unsigned len;
    uint32_t addr;
  } accepted[] = {{CMD_READ_ID, 300, 0},
                  {CMD_READ_STATUS, 511, 0},
                  {CMD_WRITE_ENABLE, 0, 0},
                  {CMD_WRITE_ENABLE, 33, 0},
                  {CMD_PAGE_PROGRAM, 200, page + 0x10},
                  {CMD_SECTOR_ERASE, 256, page},  // the program cleared WEL: the part ignores it
                  {CMD_READ, 77, page + 0x10}};
  for (const auto& c : accepted) run_cmd(h, c.op, c.len, c.addr);
  // Refusals after an accepted command: CMD keeps its OP and LEN.
  const uint32_t last_cmd = cmd_word(CMD_READ, 77) & CMD_MASK;
  for (uint32_t bad : BAD_CMD_WORDS)
    if (h.write(ADDR_CMD, bad)) h.fail("CMD " + hex(bad) + " accepted after a command");
  h.expect_eq("CMD after refused writes that follow a command", last_cmd, h.get(ADDR_CMD));
  // The erase below runs at sector 0; the commands above left FLASH_ADDR in their page.
  h.set(ADDR_FLASH_ADDR, 0);
  // Buffer byte lanes, then refusals while a command runs (a long erase).
  h.set(ADDR_BUF, 0x11223344);
  if (!h.write(ADDR_BUF, 0xAABBCCDD, 0x5)) h.fail("buffer byte write refused");
  h.expect_eq("buffer byte lanes", 0x11BB33DD, h.get(ADDR_BUF));
  h.set(ADDR_CMD, CMD_WRITE_ENABLE);
  h.wait_cmd_end(2000);
  h.set(ADDR_CMD, CMD_SECTOR_ERASE);
  h.clock(30);
  if (h.read(ADDR_BUF, data)) h.fail("buffer read while CMD_BUSY ACKed");
  if (h.write(ADDR_BUF + 8, 1)) h.fail("buffer write while CMD_BUSY ACKed");
  for (uint32_t addr : {ADDR_CTRL, ADDR_TIMING, ADDR_POLL_LIMIT, ADDR_FLASH_ADDR, ADDR_CMD})
    if (h.write(addr, 0)) h.fail("write to " + hex(addr) + " while CMD_BUSY ACKed");
  // A valid command is refused too: accepted, it would load CMD with its OP and LEN.
  const uint32_t erase_cmd = cmd_word(CMD_SECTOR_ERASE, 0) & CMD_MASK;
  if (h.write(ADDR_CMD, cmd_word(CMD_READ_ID, 5))) h.fail("READ_ID while CMD_BUSY ACKed");
  h.expect_eq("CMD while CMD_BUSY after a refused READ_ID", erase_cmd, h.get(ADDR_CMD));
  h.expect_eq("CMD_BUSY through the refusals", ST_CMD_BUSY, h.status() & ST_CMD_BUSY);
  h.wait_cmd_end(CMD_BUDGET);
  h.expect_eq("CMD after the erase and the refused READ_ID", erase_cmd, h.get(ADDR_CMD));
  h.expect_eq("buffer after refused write", 0x11BB33DD, h.get(ADDR_BUF));
  h.expect_eq("CTRL after refused writes", ctrl_reset, h.get(ADDR_CTRL));
  // Refusals while BOOT_BUSY.
  h.load_image(build_image({{0x10, std::vector<uint32_t>(20, 7)}}, 0x200, 0x100));
  // A REBOOT with a LEN it does not use: CMD reads both during and after the boot.
  const uint32_t reboot_cmd = cmd_word(CMD_REBOOT, 33) & CMD_MASK;
  if (!h.write(ADDR_CMD, cmd_word(CMD_REBOOT, 33))) h.fail("REBOOT with LEN 33 refused");
  h.clock(40);
  for (uint32_t addr : {ADDR_CTRL, ADDR_TIMING, ADDR_POLL_LIMIT, ADDR_FLASH_ADDR, ADDR_CMD})
    if (h.write(addr, 0)) h.fail("write to " + hex(addr) + " while BOOT_BUSY ACKed");
  // A valid command is refused too: a REBOOT sets BOOT_BUSY, not CMD_BUSY.
  if (h.write(ADDR_CMD, cmd_word(CMD_READ_ID, 5))) h.fail("READ_ID while BOOT_BUSY ACKed");
  h.expect_eq("CMD while BOOT_BUSY after a refused READ_ID", reboot_cmd, h.get(ADDR_CMD));
  if (!h.read(ADDR_STATUS, data)) h.fail("STATUS read during a boot refused");
  h.expect_eq("BOOT_BUSY through the refusals", ST_BOOT_BUSY, data & ST_BOOT_BUSY);
  h.wait_boot_end(100000);
  h.expect_eq("CMD after the REBOOT's boot", reboot_cmd, h.get(ADDR_CMD));
  // Interrupts: enables per cause, W1C.
  h.set(ADDR_IRQ_CAUSE, IRQ_MASK);
  h.set(ADDR_IRQ_EN, 0);
  h.set(ADDR_CMD, CMD_READ_STATUS);
  h.wait_cmd_end(4000);
  h.clock(2);
  h.expect_eq("irq_o with the cause disabled", 0, h.dut().irq_o);
  h.set(ADDR_IRQ_EN, IRQ_CMD_DONE);
  h.clock(2);
  h.expect_eq("irq_o once enabled", 1, h.dut().irq_o);
  h.set(ADDR_IRQ_CAUSE, IRQ_BOOT_DONE);
  h.expect_eq("W1C of a clear cause", IRQ_CMD_DONE, h.get(ADDR_IRQ_CAUSE));
  h.set(ADDR_IRQ_CAUSE, IRQ_MASK);
  h.expect_eq("W1C", 0, h.get(ADDR_IRQ_CAUSE));
  // A set at the same edge as its clear wins: READ_STATUS accepted at A completes at
  // max(E_cs, E_L + SDLY + 2) + 1 with C0 = max(A + 1, last CS rise + CS_HIGH').
  h.set_host_gap(0);
  h.set(ADDR_CMD, CMD_READ_STATUS);
  const uint64_t accept = h.last_accept_edge();
  const unsigned half = h.settings().div + 1;
  const uint64_t c0 = std::max<uint64_t>(accept + 1, h.spi().last_cs_rise() + h.settings().cs_high);
  const uint64_t cs_rise = c0 + 2ull * half * 16;
  const uint64_t complete = std::max<uint64_t>(cs_rise, cs_rise - half + h.settings().sdly + 2) + 1;
  if (h.cycles() + 1 < complete) h.clock(static_cast<int>(complete - 1 - h.cycles()));
  h.set(ADDR_IRQ_CAUSE, IRQ_CMD_DONE);
  h.expect_eq("clear accepted at the completing edge", complete, h.last_accept_edge());
  h.expect_eq("a set at the edge of its clear wins", IRQ_CMD_DONE,
              h.get(ADDR_IRQ_CAUSE) & IRQ_CMD_DONE);
  h.set_host_gap(2);
  // Back-to-back transfers and an aborted one.
  for (int i = 0; i < 20; ++i) h.get(ADDR_STATUS);
  h.host_abort(ADDR_FLASH_ADDR, 0x55, true);
  h.host_abort(ADDR_CTRL, 0, false);
  h.clock(10);
  h.report(failures, notes);
}

}  // namespace pboot_tb
