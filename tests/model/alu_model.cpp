// Reference model of pcalc_alu: operands are converted to integers, the operation is done in
// integer arithmetic (unsigned __int128 for the D + 1 digit extension add), and the result is
// converted back to packed BCD. Results for non-BCD operands are unspecified.
#include "alu_model.h"

namespace pcalc_model {

namespace {

constexpr unsigned kDigitBits = 4;
constexpr uint64_t kDigitMask = 0xF;
constexpr unsigned kSignPositive = 0x0;
constexpr unsigned kSignCarry = 0x1;
constexpr unsigned kSignNegative = 0xE;

using Wide = unsigned __int128;

Wide power_of_ten(int exponent) {
  Wide value = 1;
  for (int i = 0; i < exponent; ++i) value *= 10;
  return value;
}

uint64_t digit_mask(int digits) {
  return digits >= 16 ? ~uint64_t{0} : ((uint64_t{1} << (kDigitBits * digits)) - 1);
}

unsigned nibble(uint64_t bcd, int index) {
  return static_cast<unsigned>((bcd >> (kDigitBits * index)) & kDigitMask);
}

}  // namespace

bool is_bcd(uint64_t value, int digits) {
  for (int i = 0; i < digits; ++i) {
    if (nibble(value, i) > 9) return false;
  }
  return true;
}

uint64_t bcd_from_uint(uint64_t value, int digits) {
  uint64_t bcd = 0;
  for (int i = 0; i < digits; ++i) {
    bcd |= (value % 10) << (kDigitBits * i);
    value /= 10;
  }
  return bcd;
}

uint64_t uint_from_bcd(uint64_t bcd, int digits) {
  uint64_t value = 0;
  for (int i = digits - 1; i >= 0; --i) value = value * 10 + nibble(bcd, i);
  return value;
}

AluResult alu_eval(AluOp op, int digits, uint64_t a, uint64_t b, unsigned x, unsigned digit_in) {
  const uint64_t mask = digit_mask(digits);
  a &= mask;
  b &= mask;
  x &= kDigitMask;
  digit_in &= kDigitMask;
  const Wide modulus = power_of_ten(digits);
  const Wide a_value = uint_from_bcd(a, digits);
  const Wide b_value = uint_from_bcd(b, digits);
  // {X, a} as one D + 1 digit number.
  const Wide xa_value = Wide{x} * modulus + a_value;

  AluResult out{};
  out.x = x;
  out.sign = kSignPositive;
  out.a_bad = !is_bcd(a, digits);
  out.b_bad = !is_bcd(b, digits);

  Wide value = 0;
  switch (op) {
    case AluOp::Add: {
      const Wide sum = a_value + b_value;
      out.carry = sum >= modulus;
      value = sum % modulus;
      break;
    }
    case AluOp::Sub:
      out.negative = a_value < b_value;
      value = out.negative ? b_value - a_value : a_value - b_value;
      break;
    case AluOp::AddX: {
      const Wide sum = xa_value + b_value;
      const Wide wide_modulus = modulus * 10;
      out.carry = sum >= wide_modulus;
      const Wide kept = sum % wide_modulus;
      value = kept % modulus;
      out.x = static_cast<unsigned>(kept / modulus);
      break;
    }
    case AluOp::SubX: {
      out.negative = xa_value < b_value;
      const Wide magnitude = out.negative ? b_value - xa_value : xa_value - b_value;
      value = magnitude % modulus;
      out.x = static_cast<unsigned>(magnitude / modulus);
      break;
    }
    case AluOp::Nines:
      value = modulus - 1 - b_value;
      break;
    case AluOp::Tens:
      value = (modulus - b_value) % modulus;
      break;
    case AluOp::Pass:
      value = b_value;
      break;
    case AluOp::Shl:
      value = (b_value * 10) % modulus + digit_in;
      out.x = nibble(b, digits - 1);
      break;
    case AluOp::Shr:
      value = Wide{digit_in} * (modulus / 10) + b_value / 10;
      out.x = nibble(b, 0);
      break;
  }

  // A shifted-in nibble over 9 is moved, not converted: keep it as a raw nibble.
  if ((op == AluOp::Shl || op == AluOp::Shr) && digit_in > 9) {
    const uint64_t moved = op == AluOp::Shl ? ((b << kDigitBits) | digit_in)
                                            : ((b >> kDigitBits) |
                                               (uint64_t{digit_in} << (kDigitBits * (digits - 1))));
    out.result = moved & mask;
  } else {
    out.result = bcd_from_uint(static_cast<uint64_t>(value), digits);
  }
  out.zero = out.result == 0;
  if (out.carry) out.sign = kSignCarry;
  if (out.negative) out.sign = kSignNegative;
  return out;
}

}  // namespace pcalc_model
