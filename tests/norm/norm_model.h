// Reference model of pundit_norm, written from its specification chapter: the rounded value
// is formed digit by digit from the significant digits and their places, with the chapter's
// rounding rules and flagged results; no pipeline and no datapath structure.
#pragma once
#include <cstdint>
#include <string>
#include <vector>

namespace pnorm_model {

// Encodings of pnorm_pkg and the chapter's port table.
enum Format : unsigned { FMT_SCI = 0, FMT_ENG = 1, FMT_FIX = 2, FMT_RESERVED = 3 };
enum Rounding : unsigned {
  RND_HALF_UP = 0,
  RND_HALF_EVEN = 1,
  RND_DOWN = 2,
  RND_CEILING = 3,
  RND_FLOOR = 4
};
constexpr unsigned kRoundingCodes = 8;
constexpr unsigned kFormatCodes = 4;
constexpr unsigned kPrecCodes = 32;
// Bits of out_flags_o.
constexpr unsigned FLAG_INEXACT = 1u << 0;
constexpr unsigned FLAG_OVERFLOW = 1u << 1;
constexpr unsigned FLAG_UNDERFLOW = 1u << 2;
constexpr unsigned FLAG_INVALID = 1u << 3;
constexpr unsigned FLAG_ZERO = 1u << 4;
constexpr unsigned FLAG_FALLBACK = 1u << 5;
constexpr unsigned kFlagBits = 6;
constexpr int kEngGroup = 3;

struct Params {
  int in_digits;
  int out_digits;
  int exp_w;
  int emin;
  int emax;
  int tag_w;
};

struct Operand {
  bool sign = false;
  std::vector<uint8_t> coef;  // in_digits nibbles, index 0 least significant; may be > 9
  int64_t exp = 0;            // E, already sign-extended from EXP_W bits
  unsigned fmt = FMT_SCI;     // raw 2-bit code
  unsigned prec = 0;          // raw 5-bit code
  unsigned rnd = RND_HALF_UP; // raw 3-bit code
  uint32_t tag = 0;
};

struct Result {
  bool sign = false;
  std::vector<uint8_t> coef;  // out_digits digits, index 0 least significant (k0)
  int64_t exp = 0;            // X
  int point = 0;              // P
  unsigned flags = 0;
  uint32_t tag = 0;
  bool operator==(const Result& other) const;
  bool operator!=(const Result& other) const { return !(*this == other); }
};

Result normalize(const Params& params, const Operand& operand);

// Readable forms for failure messages: digits most significant first, hex for bad nibbles.
std::string describe(const Operand& operand);
std::string describe(const Result& result);

}  // namespace pnorm_model
