// Reference model of pcalc_alu, written from the arithmetic unit specification: every
// operation is computed on binary integers, not digit by digit, so it shares no algorithm
// with the RTL's carry lookahead.
#pragma once
#include <cstdint>
namespace pcalc_model {
enum class AluOp { Add, Sub, AddX, SubX, Nines, Tens, Pass, Shl, Shr };  // order of alu_op_e
struct AluResult {
  uint64_t result;   // D digits, packed BCD, digit 0 in bits 3..0
  unsigned x;        // new X digit (doc/alu.rst x_o)
  unsigned sign;     // 0x0, 0x1 or 0xE
  bool carry;
  bool zero;
  bool negative;
  bool a_bad;
  bool b_bad;
};
AluResult alu_eval(AluOp op, int digits, uint64_t a, uint64_t b, unsigned x, unsigned digit_in);
bool is_bcd(uint64_t value, int digits);
uint64_t bcd_from_uint(uint64_t value, int digits);  // value < 10^digits
uint64_t uint_from_bcd(uint64_t bcd, int digits);
}  // namespace pcalc_model
