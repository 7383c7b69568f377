// pnorm_range: the adjusted exponent after rounding against EMAX and EMIN, as Python
// decimal's context checks them after rounding.
module pnorm_range
  import pnorm_pkg::*;
#(
    parameter int EXP_W = EXP_W_DEFAULT,
    parameter int EMIN  = EMIN_DEFAULT,
    parameter int EMAX  = EMAX_DEFAULT
) (
    pnorm_range_if.unit range
);

  localparam int XEXP_W = EXP_W + EXP_GUARD_W;
  localparam logic signed [XEXP_W-1:0] EXP_MIN = XEXP_W'(EMIN);
  localparam logic signed [XEXP_W-1:0] EXP_MAX = XEXP_W'(EMAX);

  logic signed [XEXP_W-1:0] exp_rounded;

  assign exp_rounded = signed'(range.exp_rounded);
  assign range.overflow = exp_rounded > EXP_MAX;
  assign range.underflow = exp_rounded < EXP_MIN;

endmodule
