// Top-level Verilator harness for pundit_calc: clocking, random initial state, a checking
// Wishbone B4 classic bus-functional model, host-side convenience calls and test registration.
#pragma once
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <utility>
#include <vector>

class Vpundit_calc;
class VerilatedContext;

namespace pcalc_tb {

// Encodings mirroring rtl/pcalc_pkg.sv and doc/isa.rst.
enum Op : unsigned {
  OP_NOP = 0, OP_ADD, OP_SUB, OP_CMP, OP_ADDX, OP_SUBX, OP_NINE, OP_TEN, OP_MOV,
  OP_TST, OP_LDI, OP_CLR, OP_SHL0, OP_SHLD, OP_SHLX, OP_SHLI, OP_SHR0, OP_SHRD,
  OP_SHRX, OP_SHRI, OP_SLD, OP_SRD, OP_KEY, OP_DSPS, OP_DSPD
};
enum Cnt : unsigned {
  CNT_NONE = 0, CNT_LC_DIGITS, CNT_LC_DEC, CNT_LC_IMM, CNT_DC_CLEAR, CNT_DC_RS0,
  CNT_DC_RS1, CNT_DC_INC, CNT_DC_DEC, CNT_DC_INC_NN, CNT_DC_IMM, CNT_LCD_DCCLR,
  CNT_LCD_DCRS0, CNT_LCDEC_DCCLR, CNT_LCDEC_DCRS1
};
enum Next : unsigned { NEXT_CONT = 0, NEXT_BR, NEXT_CALL, NEXT_RET, NEXT_TW, NEXT_HALT, NEXT_TRAP };
enum Cond : unsigned {
  COND_ALWAYS = 0, COND_C, COND_NC, COND_Z, COND_NZ, COND_N, COND_NN, COND_LCZ,
  COND_LCNZ, COND_DCZ, COND_DCNZ, COND_KEY, COND_NKEY
};

// Field positions of the 32-bit micro-instruction (doc/isa.rst, Format).
constexpr unsigned FIELD_OP_LSB = 27, FIELD_RD_LSB = 24, FIELD_RS_LSB = 21, FIELD_CNT_LSB = 17,
                   FIELD_NEXT_LSB = 14, FIELD_COND_LSB = 10, FIELD_RSVD_LSB = 8;

// Packs one micro-instruction; fields are masked to their widths.
uint32_t encode(unsigned op, unsigned rd, unsigned rs, unsigned cnt = CNT_NONE,
                unsigned next = NEXT_CONT, unsigned cond = COND_ALWAYS, unsigned imm = 0);

// Byte addresses and CSR bits from doc/host.rst.
constexpr uint32_t ADDR_RF = 0x400, ADDR_CSR = 0x800;
constexpr uint32_t ADDR_RF_RESERVED_FIRST = 0x440, ADDR_RF_RESERVED_LAST = 0x47C;
constexpr uint32_t ADDR_PSTORE_LAST = 0x3FC;
constexpr uint32_t CSR_PC_MASK = 0xFFu;
constexpr uint32_t CSR_START = 1u << 8, CSR_CONTINUE = 1u << 9, CSR_STEP = 1u << 10,
                   CSR_STOP = 1u << 11, CSR_RUNNING = 1u << 12, CSR_IRQ_EN = 1u << 13;
constexpr uint32_t CSR_DONE = 1u << 16, CSR_INVALID = 1u << 17, CSR_DIV_ZERO = 1u << 18,
                   CSR_BAD_OPCODE = 1u << 19, CSR_STOPPED = 1u << 20, CSR_KEY_OVERRUN = 1u << 21;
constexpr uint32_t CSR_CAUSES = CSR_DONE | CSR_INVALID | CSR_DIV_ZERO | CSR_BAD_OPCODE | CSR_STOPPED;
constexpr uint32_t CSR_FLAG_C = 1u << 24, CSR_FLAG_Z = 1u << 25, CSR_FLAG_N = 1u << 26,
                   CSR_KEY_AVAIL = 1u << 27;
constexpr unsigned CSR_KEY_CODE_LSB = 28;

// Named seeds for random initial state and BFM idle gaps.
constexpr uint64_t SEED_AMBER = 0x0A3B3E41;
constexpr uint64_t SEED_BASALT = 0x0BA5A170;
constexpr uint64_t SEED_CEDAR = 0x0CEDA411;
constexpr uint64_t SEED_DUNE = 0x0D0E5EED;
constexpr uint64_t SEED_EMBER = 0x0E3BE422;
constexpr uint64_t SEED_FJORD = 0x0F10ED5A;

// Reads a .hex image written by ucode/pcalc_asm.py (path relative to the repository
// root; tests run from there). Lines starting with '#' or '//' are comments; one 32-bit
// hexadecimal word per other line. An unreadable file returns an empty vector.
std::vector<uint32_t> load_hex(const std::string& path);

// Clocking: each cycle is a falling edge, then the sample point (the BFM checks ACK/ERR,
// the cycle hooks run), then the BFM drives wb_* for the coming rising edge, then the rising
// edge. Everything the harness drives changes on the falling edge, half a clock away from
// the edge at which the DUT samples it. cycles() counts rising edges since construction;
// at the sample point it equals the number of the rising edge that produced the outputs
// being sampled, so "irq_o first seen high at cycles() == T" and last_response_cycle()
// subtract directly into the clock counts of doc/pipeline.rst.
//
// BFM: a transfer drives CYC, STB and the address at a falling edge, holds them until it
// samples ACK or ERR, and drops STB at the next falling edge unless another transfer
// follows at once (write_block, or max_gap 0), which keeps STB high: the slave must not
// accept it again in the response clock. It checks: exactly one response per strobe,
// never ACK and ERR together, no response without an outstanding strobe, the wait states
// of doc/host.rst (one; two for an acknowledged program-store read; one for every ERR, a
// refused program-store read included), read data 0 with ERR, and a time-out. Idle clocks
// drive random address, data, WE and SEL, with CYC or STB (never both) randomly high, to
// expose a slave that ignores either. It also fails any response in a clock after an edge at
// which it drove CYC low (doc/host.rst, Cycle abort). A bound SVA checker that fires is
// recorded as a failure of the test.
class Harness {
 public:
  // Fresh VerilatedContext with random initial state (randReset 2, seed), reset applied.
  Harness(int digits, uint64_t seed, const std::string& name);
  ~Harness();
  Harness(const Harness&) = delete;
  Harness& operator=(const Harness&) = delete;

  Vpundit_calc& dut();
  int digits() const;
  const std::string& name() const;
  void clock(int cycles = 1);
  uint64_t cycles() const;
  void add_cycle_hook(std::function<void(Harness&)> hook);
  void reset(int cycles = 5);  // rst_i high for that many clocks, usable mid-program
  // Clocks until cond (evaluated at the sample point) holds; false on time-out.
  bool wait_until(const std::function<bool(Harness&)>& cond, uint64_t max_cycles);

  // Wishbone BFM.
  void set_max_gap(int max_gap);  // default 2
  bool write(uint32_t byte_addr, uint32_t data, unsigned sel = 0xF);  // true = ACK
  bool read(uint32_t byte_addr, uint32_t& data);                       // true = ACK
  std::vector<bool> write_block(const std::vector<std::pair<uint32_t, uint32_t>>& transfers);
  std::vector<bool> read_block(const std::vector<uint32_t>& byte_addrs, std::vector<uint32_t>& data);
  uint64_t last_response_cycle() const;
  int last_wait_states() const;  // clocks from the driving edge to the sampled response

  // Cycle abort: one request driven as a transfer drives it (after the usual idle gap), held
  // with CYC and STB high at the first rising edge and at hold_clocks more, then CYC dropped
  // at the next edge (STB kept high at that edge if keep_stb, with the request unchanged),
  // then watch_clocks idle clocks. With hold_clocks 0 CYC is low at E2 of doc/host.rst.
  // Responses sampled while the request was on the bus are returned, not judged; one in a
  // clock after the CYC-low edge fails the test.
  struct AbortResponse {
    bool ack;
    int wait_states;  // clocks from the driving edge, as last_wait_states()
    uint32_t data;    // wb_dat_o with it
  };
  struct AbortResult {
    std::vector<AbortResponse> responses;
    int late_responses = 0;      // responses after the CYC-low edge (each also a failure)
    uint32_t data_before = 0;    // wb_dat_o in the clock before the CYC-low edge
    bool data_kept = true;       // wb_dat_o held that value through every clock after it
  };
  AbortResult abort_transfer(bool we, uint32_t byte_addr, uint32_t wdata, unsigned sel,
                             int hold_clocks, bool keep_stb = false, int watch_clocks = 4);

  // Convenience built on the BFM; each fails the test on an unexpected ERR.
  void load_program(const std::vector<uint32_t>& words, unsigned base = 0);
  std::vector<uint32_t> read_program(unsigned count, unsigned base = 0);
  void write_reg(unsigned idx, uint64_t packed_bcd);  // both words
  uint64_t read_reg(unsigned idx);
  uint32_t csr();
  // Command writes keep IRQ_EN as last set by start() or set_irq_en(). start() writes with
  // byte selects sel (default bytes 0 and 1; START must take ENTRY whatever sel[0]).
  void start(unsigned entry, bool irq_en = false, unsigned sel = 0x3);
  void step();
  void cont();
  void stop();
  void set_irq_en(bool irq_en);
  void clear_causes(uint32_t w1c_mask);  // CSR bits 21..16
  bool wait_halted(uint64_t max_cycles);  // polls CSR RUNNING; false on time-out

  // Host-visible state for before/after comparisons.
  struct Snapshot {
    uint64_t regs[8];
    uint32_t csr;
  };
  Snapshot snapshot();

  // Results.
  void fail(const std::string& message);  // records a failure (test continues)
  void note(const std::string& figure);   // a measured figure printed on the PASS line
  bool failed() const;
  void report(std::vector<std::string>& failures, std::vector<std::string>& notes) const;
  // Convenience checks: record "what: expected E, got G" on mismatch.
  bool expect_eq(const std::string& what, uint64_t expected, uint64_t actual);

  struct Ports;

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;
  bool transfer(bool we, uint32_t byte_addr, uint32_t wdata, unsigned sel, uint32_t* rdata,
                bool held);
};

// Packs a decimal value into BCD digits (digit k in bits 4k+3..4k) and back.
uint64_t to_bcd(uint64_t value);
uint64_t from_bcd(uint64_t bcd);
std::string hex64(uint64_t value);

// Run-time arguments (+verilator+...) handed to every harness's context; the harness then
// sets randReset 2 and its own named seed, which win over the command line.
void set_command_args(int argc, char** argv);

// Test registration: each test is a function run once per DIGITS build on a fresh Harness it
// creates itself. main() runs every registered test, or those named with --test NAME.
using TopTestFn = void (*)(int digits, std::vector<std::string>& failures,
                           std::vector<std::string>& notes);
struct TopTestRegistrar {
  TopTestRegistrar(const char* name, TopTestFn fn);
};
struct TopTestEntry {
  const char* name;
  TopTestFn fn;
};
std::vector<TopTestEntry>& top_tests();

#define PCALC_TOP_TEST(name)                                                       \
  static void name(int, std::vector<std::string>&, std::vector<std::string>&);    \
  static ::pcalc_tb::TopTestRegistrar name##_registrar(#name, name);               \
  static void name(int digits, std::vector<std::string>& failures,                 \
                   std::vector<std::string>& notes)

}  // namespace pcalc_tb
