// pnorm_renorm: a rounding carry out of the top kept digit (9.99 to 10.0) moves the digits
// down one place under a leading 1 and raises the exponent by one.
module pnorm_renorm
  import pnorm_pkg::*;
#(
    parameter int OUT_DIGITS = OUT_DIGITS_DEFAULT,
    parameter int EXP_W      = EXP_W_DEFAULT
) (
    pnorm_renorm_if.unit renorm
);

  localparam int XEXP_W = EXP_W + EXP_GUARD_W;

  // On a carry every kept digit is 0, so this is 1 followed by zeros.
  assign renorm.coef = renorm.carry ? {DIGIT_ONE, renorm.digits[DIGIT_W*OUT_DIGITS-1:DIGIT_W]}
      : renorm.digits;
  assign renorm.exp_rounded = renorm.exp_adj + XEXP_W'(renorm.carry);

endmodule
