// Reference model of pundit_norm: significant digits and the adjusted exponent of the exact
// value, rounded at the place the format asks for, then the chapter's flagged results in
// their order (invalid, zero, vanished, overflow, underflow, fallback, normal).
#include "norm_model.h"

#include <algorithm>
#include <cstdio>

namespace pnorm_model {
namespace {

constexpr uint8_t kDigitMax = 9;
constexpr uint8_t kDigitHalf = 5;

// A rounded magnitude: its digits, most significant first, and its adjusted exponent.
struct Rounded {
  std::vector<uint8_t> digits;
  int64_t adjusted = 0;
  bool inexact = false;
  bool vanished = false;
};

unsigned decode_rounding(unsigned code) { return code <= RND_FLOOR ? code : RND_HALF_UP; }
unsigned decode_format(unsigned code) { return code == FMT_RESERVED ? FMT_SCI : code; }

bool rounds_up(unsigned mode, bool negative, uint8_t first, bool rest, bool odd) {
  const bool discarded = first != 0 || rest;
  switch (mode) {
    case RND_HALF_EVEN:
      return first > kDigitHalf || (first == kDigitHalf && (rest || odd));
    case RND_DOWN:
      return false;
    case RND_CEILING:
      return discarded && !negative;
    case RND_FLOOR:
      return discarded && negative;
    default:
      return first >= kDigitHalf;
  }
}

// Keeps the first `keep` significant digits (positions 0 .. keep-1 of `significant`, most
// significant first; positions past the end are zeros). A negative keep means the last
// kept place lies -keep places above the leading digit's place minus one: nothing is kept
// and the first discarded digit is a leading zero.
Rounded round_digits(const std::vector<uint8_t>& significant, int64_t adjusted, int64_t keep,
                     unsigned mode, bool negative) {
  const int64_t count = static_cast<int64_t>(significant.size());
  auto digit_at = [&](int64_t position) -> uint8_t {
    return position >= 0 && position < count ? significant[position] : 0;
  };
  Rounded out;
  const uint8_t first = digit_at(keep);
  bool rest = false;
  for (int64_t position = std::max<int64_t>(keep + 1, 0); position < count; ++position)
    rest = rest || significant[position] != 0;
  const int64_t kept_count = std::max<int64_t>(keep, 0);
  for (int64_t position = 0; position < kept_count; ++position)
    out.digits.push_back(digit_at(position));
  const bool odd = kept_count > 0 && (out.digits.back() & 1) != 0;
  out.inexact = first != 0 || rest;
  out.adjusted = adjusted;
  if (!rounds_up(mode, negative, first, rest, odd)) {
    out.vanished = kept_count == 0;
    return out;
  }
  for (int64_t position = kept_count - 1; position >= 0; --position) {
    if (out.digits[position] != kDigitMax) {
      ++out.digits[position];
      return out;
    }
    out.digits[position] = 0;
  }
  // Every kept digit was a nine, or none was kept: the value becomes the power of ten one
  // place above the leading kept place (for keep 0, one above the first discarded place).
  out.digits.assign(1, 1);
  out.adjusted = adjusted + 1;
  return out;
}

Result zero_result(const Params& params, unsigned flags, uint32_t tag) {
  Result result;
  result.coef.assign(params.out_digits, 0);
  result.point = 1;
  result.flags = flags;
  result.tag = tag;
  return result;
}

int64_t floor_mod(int64_t value, int64_t modulus) {
  const int64_t remainder = value % modulus;
  return remainder < 0 ? remainder + modulus : remainder;
}

}  // namespace

bool Result::operator==(const Result& other) const {
  return sign == other.sign && coef == other.coef && exp == other.exp && point == other.point &&
         flags == other.flags && tag == other.tag;
}

Result normalize(const Params& params, const Operand& operand) {
  for (uint8_t nibble : operand.coef)
    if (nibble > kDigitMax) return zero_result(params, FLAG_INVALID, operand.tag);
  std::vector<uint8_t> significant;
  for (int i = params.in_digits - 1; i >= 0; --i)
    if (!significant.empty() || operand.coef[i] != 0) significant.push_back(operand.coef[i]);
  if (significant.empty()) return zero_result(params, FLAG_ZERO, operand.tag);

  const unsigned format = decode_format(operand.fmt);
  const unsigned mode = decode_rounding(operand.rnd);
  const bool negative = operand.sign;
  const int64_t adjusted = operand.exp + static_cast<int64_t>(significant.size()) - 1;
  const int out_digits = params.out_digits;
  const int sig_prec = std::clamp<int>(static_cast<int>(operand.prec), 1, out_digits);

  Rounded rounded;
  bool fallback = false;
  int64_t point = 1;
  int64_t shown = 0;
  if (format == FMT_FIX) {
    const int decimals = std::min<int>(static_cast<int>(operand.prec), out_digits - 1);
    // k digits lie at places 10^-d and above; below 10^-(d+1) the first discarded digit,
    // at place 10^-(d+1), is a leading zero.
    const int64_t kept = adjusted + 1 + decimals;
    if (kept >= 0) {
      rounded = round_digits(significant, adjusted, kept, mode, negative);
    } else {
      rounded = round_digits(significant, -decimals - 1, -1, mode, negative);
      rounded.digits.clear();
      if (!rounded.vanished) {
        rounded.digits.assign(1, 1);
        rounded.adjusted = -decimals;
      }
    }
    if (rounded.vanished) return zero_result(params, FLAG_ZERO | FLAG_INEXACT, operand.tag);
    if (rounded.adjusted + 1 > out_digits - decimals) {
      fallback = true;
      rounded = round_digits(significant, adjusted, out_digits, mode, negative);
      shown = rounded.adjusted;
    } else {
      point = rounded.adjusted + 1;
      shown = 0;
    }
  } else {
    rounded = round_digits(significant, adjusted, sig_prec, mode, negative);
    if (format == FMT_ENG) {
      const int64_t group = floor_mod(rounded.adjusted, kEngGroup);
      point = group + 1;
      shown = rounded.adjusted - group;
    } else {
      shown = rounded.adjusted;
    }
  }

  const unsigned fallback_flag = fallback ? FLAG_FALLBACK : 0;
  if (rounded.adjusted > params.emax) {
    Result result;
    result.sign = negative;
    result.coef.assign(out_digits, kDigitMax);
    result.exp = params.emax;
    result.point = 1;
    result.flags = FLAG_OVERFLOW | FLAG_INEXACT | fallback_flag;
    result.tag = operand.tag;
    return result;
  }
  if (rounded.adjusted < params.emin)
    return zero_result(params, FLAG_UNDERFLOW | FLAG_INEXACT | FLAG_ZERO, operand.tag);

  Result result;
  result.sign = negative;
  result.coef.assign(out_digits, 0);
  // Left-aligned: the leading digit is k(OUT_DIGITS-1); digits past OUT_DIGITS are zeros.
  for (size_t i = 0; i < rounded.digits.size(); ++i) {
    if (static_cast<int>(i) < out_digits) {
      result.coef[out_digits - 1 - i] = rounded.digits[i];
    } else if (rounded.digits[i] != 0) {
      std::fprintf(stderr, "model: a non-zero digit past OUT_DIGITS for %s\n",
                   describe(operand).c_str());
    }
  }
  result.exp = shown;
  result.point = static_cast<int>(point);
  result.flags = (rounded.inexact ? FLAG_INEXACT : 0) | fallback_flag;
  result.tag = operand.tag;
  return result;
}

std::string describe(const Operand& operand) {
  std::string text = operand.sign ? "-" : "+";
  for (size_t i = operand.coef.size(); i-- > 0;) text += "0123456789ABCDEF"[operand.coef[i] & 0xF];
  char fields[96];
  std::snprintf(fields, sizeof(fields), " e%lld fmt=%u prec=%u rnd=%u tag=%u",
                static_cast<long long>(operand.exp), operand.fmt, operand.prec, operand.rnd,
                operand.tag);
  return text + fields;
}

std::string describe(const Result& result) {
  std::string text = result.sign ? "-" : "+";
  for (size_t i = result.coef.size(); i-- > 0;) text += "0123456789ABCDEF"[result.coef[i] & 0xF];
  char fields[96];
  std::snprintf(fields, sizeof(fields), " X=%lld P=%d flags=%02X tag=%u",
                static_cast<long long>(result.exp), result.point, result.flags, result.tag);
  return text + fields;
}

}  // namespace pnorm_model
