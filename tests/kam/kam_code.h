// The Hsiao (72,64) SEC-DED code of pundit_kam, built from the kam chapter's construction
// rule for the H matrix columns (not from its tables), for the reference model and the tests.
#pragma once
#include <array>
#include <cstdint>

namespace pkam_tb {

constexpr unsigned DATA_BITS = 64, CHECK_BITS = 8, CODE_BITS = DATA_BITS + CHECK_BITS;

// One stored entry: data bits 63..0 are codeword bits 63..0, check bit j is bit 64 + j.
struct Code {
  uint64_t data = 0;
  uint8_t check = 0;
  bool operator==(const Code& other) const {
    return data == other.data && check == other.check;
  }
  bool operator!=(const Code& other) const { return !(*this == other); }
  bool bit(unsigned index) const;
  Code flipped(unsigned index) const;
};

enum class Verdict { CLEAN, SINGLE, UNCORR };

struct Decoded {
  Verdict verdict = Verdict::CLEAN;
  uint8_t syndrome = 0;
  int bit = -1;  // codeword bit corrected when SINGLE
  Code code;     // corrected codeword (as stored unless SINGLE)
};

// Column of codeword bit b as a syndrome (bit j = row j).
uint8_t column(unsigned bit);
// Row j of H over the data bits: bit i set when data bit i enters check bit j.
uint64_t row_mask(unsigned row);
uint8_t check_bits(uint64_t data);
Code encode(uint64_t data);
Decoded decode(const Code& stored);

constexpr Code ZERO_CODE{0, 0};
Code signature_code();

}  // namespace pkam_tb
