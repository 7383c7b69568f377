// pcalc_alu unit test: the generated vector file, random operands against the reference
// model, directed corners, non-BCD operand flags and, at DIGITS = 3, every ADD and SUB
// operand pair against the documents' 16-bit result format computed here from integers.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <random>
#include <sstream>
#include <stdexcept>
#include <string>
#include <type_traits>

#include "Vpcalc_alu.h"
#include "alu_model.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifndef TB_DIGITS
#error "TB_DIGITS must match the DIGITS parameter of the build"
#endif

namespace {

using pcalc_model::AluOp;
using pcalc_model::AluResult;
using Wide = unsigned __int128;

constexpr int kDigits = TB_DIGITS;
constexpr int kDigitBits = 4;
constexpr unsigned kSignPositive = 0x0;
constexpr unsigned kSignCarry = 0x1;
constexpr unsigned kSignNegative = 0xE;
constexpr int kMaxReported = 8;
// The checker reports every failing evaluation; stop well before the log grows large.
constexpr int kMaxAssertionFailures = 50;
constexpr int kRandomPerOp = 20000;
// Fixed, named seeds: random operands per operation, the sample values of the directed
// groups, and the background digits of the non-BCD flag cases.
constexpr uint64_t kSeedRandomOperands = 0x0A1D'2026'1218ULL;
constexpr uint64_t kSeedDirectedSamples = 0x0A1D'0000'0999ULL;
constexpr uint64_t kSeedBadNibbleBackground = 0x0BAD'0A1D'0003ULL;
// In the order of alu_op_e, so an op's index is its encoding.
constexpr AluOp kAllOps[] = {AluOp::Add,   AluOp::Sub,  AluOp::AddX, AluOp::SubX, AluOp::Nines,
                             AluOp::Tens,  AluOp::Pass, AluOp::Shl,  AluOp::Shr};
const char* const kOpNames[] = {"ADD",  "SUB",  "ADDX", "SUBX", "NINES",
                                "TENS", "PASS", "SHL",  "SHR"};

uint64_t digit_mask() {
  return kDigits >= 16 ? ~uint64_t{0} : ((uint64_t{1} << (kDigitBits * kDigits)) - 1);
}

uint64_t power_of_ten(int exponent) {
  uint64_t value = 1;
  for (int i = 0; i < exponent; ++i) value *= 10;
  return value;
}

uint64_t all_nines() { return pcalc_model::bcd_from_uint(power_of_ten(kDigits) - 1, kDigits); }

template <typename T>
Wide read_port(const T& port) {
  if constexpr (std::is_integral_v<T>) {
    return static_cast<Wide>(port);
  } else {
    Wide value = 0;
    for (int i = static_cast<int>(sizeof(port) / sizeof(port[0])) - 1; i >= 0; --i) {
      value = (value << 32) | port[i];
    }
    return value;
  }
}

std::string hex(Wide value, int nibbles) {
  std::string text(nibbles, '0');
  for (int i = nibbles - 1; i >= 0; --i, value >>= 4) text[i] = "0123456789ABCDEF"[value & 0xF];
  return text;
}

struct Observed {
  AluResult fields;
  Wide formatted;
};

class AluBench {
 public:
  explicit AluBench(VerilatedContext* context) : context_(context), dut_(context) {}

  Observed apply(AluOp op, uint64_t a, uint64_t b, unsigned x, unsigned digit_in) {
    if (context_->errorCount() >= kMaxAssertionFailures) {
      throw std::runtime_error("stopped after " + std::to_string(context_->errorCount()) +
                               " assertion failures");
    }
    dut_.op_i = static_cast<uint8_t>(op);
    dut_.a_i = a;
    dut_.b_i = b;
    dut_.x_i = x;
    dut_.digit_in_i = digit_in;
    dut_.eval();
    Observed seen{};
    seen.fields.result = static_cast<uint64_t>(read_port(dut_.result_o));
    seen.fields.x = dut_.x_o;
    seen.fields.sign = dut_.sign_o;
    seen.fields.carry = dut_.carry_o;
    seen.fields.zero = dut_.zero_o;
    seen.fields.negative = dut_.negative_o;
    seen.fields.a_bad = dut_.a_bad_o;
    seen.fields.b_bad = dut_.b_bad_o;
    seen.formatted = read_port(dut_.formatted_o);
    return seen;
  }

  // Compares every output with `expected`; with `flags_only` (non-BCD operands, whose
  // results are unspecified) only a_bad and b_bad.
  void check(const char* group, AluOp op, uint64_t a, uint64_t b, unsigned x, unsigned digit_in,
             const AluResult& expected, bool flags_only = false) {
    const Observed seen = apply(op, a, b, x, digit_in);
    const AluResult& got = seen.fields;
    const Wide expected_formatted =
        (static_cast<Wide>(expected.sign) << (kDigitBits * kDigits)) | expected.result;
    bool same = got.a_bad == expected.a_bad && got.b_bad == expected.b_bad;
    if (!flags_only) {
      same = same && got.result == expected.result && got.x == expected.x &&
             got.sign == expected.sign && got.carry == expected.carry &&
             got.zero == expected.zero && got.negative == expected.negative &&
             seen.formatted == expected_formatted;
    }
    ++checked_;
    if (same) return;
    if (++mismatches_ <= kMaxReported) {
      std::printf("mismatch [%s] DIGITS=%d %s a=%s b=%s x=%X in=%X: expected %s, got %s\n", group,
                  kDigits, kOpNames[static_cast<int>(op)], hex(a, kDigits).c_str(),
                  hex(b, kDigits).c_str(), x, digit_in, describe(expected).c_str(),
                  describe(got).c_str());
    }
  }

  // Model self-check against figures typed in from the specification.
  void check_model(const char* what, const AluResult& model, const AluResult& literal) {
    if (model.result != literal.result || model.sign != literal.sign ||
        model.carry != literal.carry || model.zero != literal.zero ||
        model.negative != literal.negative) {
      ++mismatches_;
      std::printf("model disagrees with the specification for %s: model %s, spec %s\n", what,
                  describe(model).c_str(), describe(literal).c_str());
    }
  }

  void count_failure(const std::string& message) {
    if (++mismatches_ <= kMaxReported) std::printf("%s\n", message.c_str());
  }

  long checked() const { return checked_; }
  long mismatches() const { return mismatches_; }

  static std::string describe(const AluResult& fields) {
    std::ostringstream text;
    text << "result=" << hex(fields.result, kDigits) << " x=" << hex(fields.x, 1)
         << " sign=" << hex(fields.sign, 1) << " C=" << fields.carry << " Z=" << fields.zero
         << " N=" << fields.negative << " a_bad=" << fields.a_bad << " b_bad=" << fields.b_bad;
    return text.str();
  }

 private:
  VerilatedContext* context_;
  Vpcalc_alu dut_;
  long checked_ = 0;
  long mismatches_ = 0;
};

AluResult model(AluOp op, uint64_t a, uint64_t b, unsigned x, unsigned digit_in) {
  return pcalc_model::alu_eval(op, kDigits, a, b, x, digit_in);
}

void check_against_model(AluBench& bench, const char* group, AluOp op, uint64_t a, uint64_t b,
                         unsigned x, unsigned digit_in) {
  bench.check(group, op, a, b, x, digit_in, model(op, a, b, x, digit_in));
}

// Uniform BCD values, or digit strings rich in 0 and 9 that make long carry chains.
uint64_t random_operand(std::mt19937_64& rng) {
  static const char* const kPools[] = {"0123456789", "09", "0189", "9"};
  const bool patterned = (rng() & 1) != 0;
  const char* pool = patterned ? kPools[rng() % 4] : kPools[0];
  const unsigned pool_size = static_cast<unsigned>(std::char_traits<char>::length(pool));
  uint64_t value = 0;
  for (int i = 0; i < kDigits; ++i) {
    value |= static_cast<uint64_t>(pool[rng() % pool_size] - '0') << (kDigitBits * i);
  }
  return value;
}

long run_vector_file(AluBench& bench, const std::string& path) {
  std::ifstream file(path);
  if (!file) {
    bench.count_failure("cannot open vector file " + path);
    return 0;
  }
  long count = 0;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string op_name;
    std::string a_text;
    std::string b_text;
    std::string x_text;
    std::string in_text;
    std::string result_text;
    std::string x_out_text;
    std::string sign_text;
    int carry = 0;
    int zero = 0;
    int negative = 0;
    fields >> op_name >> a_text >> b_text >> x_text >> in_text >> result_text >> x_out_text >>
        sign_text >> carry >> zero >> negative;
    int op_index = -1;
    for (int i = 0; i < 9; ++i) {
      if (op_name == kOpNames[i]) op_index = i;
    }
    if (!fields || op_index < 0 || static_cast<int>(a_text.size()) != kDigits) {
      bench.count_failure("malformed vector line: " + line);
      continue;
    }
    const AluOp op = kAllOps[op_index];
    const uint64_t a = std::stoull(a_text, nullptr, 16);
    const uint64_t b = std::stoull(b_text, nullptr, 16);
    const unsigned x = std::stoul(x_text, nullptr, 16);
    const unsigned digit_in = std::stoul(in_text, nullptr, 16);
    AluResult expected{};
    expected.result = std::stoull(result_text, nullptr, 16);
    expected.x = std::stoul(x_out_text, nullptr, 16);
    expected.sign = std::stoul(sign_text, nullptr, 16);
    expected.carry = carry != 0;
    expected.zero = zero != 0;
    expected.negative = negative != 0;
    // The vectors also check the C++ model, which the random and directed groups rely on.
    const AluResult from_model = model(op, a, b, x, digit_in);
    if (from_model.result != expected.result || from_model.x != expected.x ||
        from_model.sign != expected.sign || from_model.carry != expected.carry ||
        from_model.zero != expected.zero || from_model.negative != expected.negative) {
      bench.count_failure("model disagrees with vector: " + line);
    }
    bench.check("vectors", op, a, b, x, digit_in, expected);
    ++count;
  }
  return count;
}

long run_random(AluBench& bench) {
  std::mt19937_64 rng(kSeedRandomOperands);
  long count = 0;
  for (AluOp op : kAllOps) {
    for (int i = 0; i < kRandomPerOp; ++i) {
      const uint64_t a = random_operand(rng);
      const uint64_t b = random_operand(rng);
      const unsigned x = rng() % 10;
      const unsigned digit_in = rng() % 10;
      check_against_model(bench, "random", op, a, b, x, digit_in);
      ++count;
    }
  }
  return count;
}

AluResult literal(uint64_t result, unsigned sign, bool carry, bool negative) {
  AluResult fields{};
  fields.result = result;
  fields.sign = sign;
  fields.carry = carry;
  fields.negative = negative;
  fields.zero = result == 0;
  return fields;
}

long run_directed(AluBench& bench) {
  const long before = bench.checked();
  const uint64_t nines = all_nines();
  const uint64_t one_hundred = 0x100;
  const uint64_t two_hundred = 0x200;
  const uint64_t ten = 0x10;
  struct Corner {
    const char* name;
    AluOp op;
    uint64_t a;
    uint64_t b;
    AluResult expected;
  };
  const uint64_t nines_minus_one = nines - 1;  // ...998, still BCD
  const Corner corners[] = {
      {"000 - 999", AluOp::Sub, 0, nines, literal(nines, kSignNegative, false, true)},
      {"999 + 001", AluOp::Add, nines, 1, literal(0, kSignCarry, true, false)},
      {"999 - 999", AluOp::Sub, nines, nines, literal(0, kSignPositive, false, false)},
      {"100 - 200", AluOp::Sub, one_hundred, two_hundred,
       literal(one_hundred, kSignNegative, false, true)},
      {"000 - 010", AluOp::Sub, 0, ten, literal(ten, kSignNegative, false, true)},
      {"999 + 999", AluOp::Add, nines, nines, literal(nines_minus_one, kSignCarry, true, false)},
      {"000 - 000", AluOp::Sub, 0, 0, literal(0, kSignPositive, false, false)},
      {"000 + 000", AluOp::Add, 0, 0, literal(0, kSignPositive, false, false)},
      {"TENS 000", AluOp::Tens, 0, 0, literal(0, kSignPositive, false, false)},
      {"TENS 001", AluOp::Tens, 0, 1, literal(nines, kSignPositive, false, false)},
      {"NINES 000", AluOp::Nines, 0, 0, literal(nines, kSignPositive, false, false)},
      {"NINES 999", AluOp::Nines, 0, nines, literal(0, kSignPositive, false, false)},
  };
  for (const Corner& corner : corners) {
    AluResult expected = corner.expected;
    expected.x = 0;
    bench.check_model(corner.name, model(corner.op, corner.a, corner.b, 0, 0), expected);
    bench.check(corner.name, corner.op, corner.a, corner.b, 0, 0, expected);
  }

  // Equal operands subtracted give positive zero, whatever the value.
  std::mt19937_64 rng(kSeedDirectedSamples);
  for (int i = 0; i < 200; ++i) {
    const uint64_t value = i == 0 ? nines : random_operand(rng);
    bench.check("equal operands", AluOp::Sub, value, value, 0, 0,
                literal(0, kSignPositive, false, false));
  }

  // Every single-digit pair, in every digit position.
  for (int position = 0; position < kDigits; ++position) {
    for (uint64_t first = 0; first < 10; ++first) {
      for (uint64_t second = 0; second < 10; ++second) {
        const uint64_t a = first << (kDigitBits * position);
        const uint64_t b = second << (kDigitBits * position);
        check_against_model(bench, "digit pairs", AluOp::Add, a, b, 0, 0);
        check_against_model(bench, "digit pairs", AluOp::Sub, a, b, 0, 0);
      }
    }
  }

  // Shifts with each digit in; extension add and subtract with each X digit.
  const uint64_t samples[] = {0, nines, 1, random_operand(rng), random_operand(rng),
                              random_operand(rng)};
  for (uint64_t a : samples) {
    for (uint64_t b : samples) {
      for (unsigned digit = 0; digit < 10; ++digit) {
        check_against_model(bench, "shift", AluOp::Shl, a, b, digit % 7, digit);
        check_against_model(bench, "shift", AluOp::Shr, a, b, digit % 7, digit);
        check_against_model(bench, "extension", AluOp::AddX, a, b, digit, 0);
        check_against_model(bench, "extension", AluOp::SubX, a, b, digit, 0);
        check_against_model(bench, "complement", AluOp::Nines, a, b, digit, 0);
        check_against_model(bench, "complement", AluOp::Tens, a, b, digit, 0);
        check_against_model(bench, "pass", AluOp::Pass, a, b, digit, 0);
      }
    }
  }
  return bench.checked() - before;
}

// One nibble over 9 in each digit position of a, then of b, for every value and every op.
long run_bad_nibbles(AluBench& bench) {
  const long before = bench.checked();
  std::mt19937_64 rng(kSeedBadNibbleBackground);
  for (AluOp op : kAllOps) {
    for (int position = 0; position < kDigits; ++position) {
      for (uint64_t bad = 10; bad <= 15; ++bad) {
        const uint64_t clear = ~(uint64_t{0xF} << (kDigitBits * position)) & digit_mask();
        const uint64_t planted = bad << (kDigitBits * position);
        const uint64_t good_a = random_operand(rng);
        const uint64_t good_b = random_operand(rng);
        const uint64_t bad_a = (good_a & clear) | planted;
        const uint64_t bad_b = (good_b & clear) | planted;
        AluResult expected{};
        expected.a_bad = true;
        bench.check("bad a", op, bad_a, good_b, 0, 0, expected, true);
        expected.a_bad = false;
        expected.b_bad = true;
        bench.check("bad b", op, good_a, bad_b, 0, 0, expected, true);
        expected.a_bad = true;
        bench.check("bad a and b", op, bad_a, bad_b, 0, 0, expected, true);
      }
    }
  }
  return bench.checked() - before;
}

// The documents' format at their own width, from integers alone: bits 11..0 the three BCD
// digits, bit 12 the carry of an addition, bits 15..13 all ones for a negative difference.
uint32_t bcd3(uint32_t value) {
  return (value / 100) << 8 | ((value / 10) % 10) << 4 | (value % 10);
}

long run_exhaustive_three_digits(AluBench& bench) {
  constexpr uint32_t kCarryBit = 1u << 12;
  constexpr uint32_t kNegativeBits = 0x7u << 13;
  long count = 0;
  for (uint32_t a = 0; a < 1000; ++a) {
    for (uint32_t b = 0; b < 1000; ++b) {
      // X and digit_in must not matter to ADD and SUB; vary them anyway.
      const unsigned x = (a * 7 + b) % 10;
      const unsigned digit_in = (a + b * 3) % 10;
      const uint32_t sum = a + b;
      const uint32_t add_expected = (sum >= 1000 ? kCarryBit : 0) | bcd3(sum % 1000);
      const uint32_t sub_expected = a >= b ? bcd3(a - b) : (kNegativeBits | bcd3(b - a));
      const Observed added = bench.apply(AluOp::Add, bcd3(a), bcd3(b), x, digit_in);
      const Observed subtracted = bench.apply(AluOp::Sub, bcd3(a), bcd3(b), x, digit_in);
      if (added.formatted != add_expected) {
        bench.count_failure("mismatch [exhaustive] ADD " + hex(bcd3(a), 3) + " + " +
                            hex(bcd3(b), 3) + ": formatted expected " + hex(add_expected, 4) +
                            ", got " + hex(added.formatted, 4));
      }
      if (subtracted.formatted != sub_expected) {
        bench.count_failure("mismatch [exhaustive] SUB " + hex(bcd3(a), 3) + " - " +
                            hex(bcd3(b), 3) + ": formatted expected " + hex(sub_expected, 4) +
                            ", got " + hex(subtracted.formatted, 4));
      }
      if (added.fields.carry != (sum >= 1000) || added.fields.negative ||
          added.fields.zero != (sum % 1000 == 0)) {
        bench.count_failure("mismatch [exhaustive] ADD " + hex(bcd3(a), 3) + " + " +
                            hex(bcd3(b), 3) + ": flags " + AluBench::describe(added.fields));
      }
      if (subtracted.fields.negative != (a < b) || subtracted.fields.carry ||
          subtracted.fields.zero != (a == b)) {
        bench.count_failure("mismatch [exhaustive] SUB " + hex(bcd3(a), 3) + " - " +
                            hex(bcd3(b), 3) + ": flags " + AluBench::describe(subtracted.fields));
      }
      count += 2;
    }
  }
  return count;
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  // Count assertion failures instead of stopping at the first one.
  context.fatalOnError(false);
  const std::string vectors_arg = context.commandArgsPlusMatch("vectors=");
  const std::string prefix = "+vectors=";
  if (vectors_arg.size() <= prefix.size()) {
    std::printf("FAIL alu DIGITS=%d: no +vectors=FILE given\n", kDigits);
    return 1;
  }
  AluBench bench(&context);
#if VM_COVERAGE
  // Coverage builds: written at every return, while the model is still alive, to the file
  // named by +verilator+coverage+file+.
  struct CoverageWriter {
    VerilatedContext& context;
    ~CoverageWriter() { context.coveragep()->write(); }
  } coverage_writer{context};
#endif
  long vectors = 0;
  long random = 0;
  long directed = 0;
  long bad_nibbles = 0;
  long exhaustive = 0;
  try {
    vectors = run_vector_file(bench, vectors_arg.substr(prefix.size()));
    random = run_random(bench);
    directed = run_directed(bench);
    bad_nibbles = run_bad_nibbles(bench);
    if (kDigits == 3) exhaustive = run_exhaustive_three_digits(bench);
  } catch (const std::runtime_error& stop) {
    std::printf("FAIL alu DIGITS=%d: %s, %ld mismatches\n", kDigits, stop.what(),
                bench.mismatches());
    return 1;
  }
  const int assertion_failures = context.errorCount();

  char counts[160];
  std::snprintf(counts, sizeof(counts), "vectors=%ld random=%ld directed=%ld non_bcd=%ld",
                vectors, random, directed, bad_nibbles);
  std::string summary = counts;
  if (kDigits == 3) summary += " exhaustive=" + std::to_string(exhaustive);
  if (vectors == 0 || bench.mismatches() != 0 || assertion_failures != 0) {
    std::printf("FAIL alu DIGITS=%d: %ld mismatches, %d assertion failures (%s)\n", kDigits,
                bench.mismatches(), assertion_failures, summary.c_str());
    return 1;
  }
  std::printf("PASS alu DIGITS=%d %s\n", kDigits, summary.c_str());
  return 0;
}
