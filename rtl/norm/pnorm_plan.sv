// pnorm_plan: precision clamp, the number of window digits the result keeps, the FIX fit
// before rounding and the adjusted exponent before rounding, in XEXP_W-bit two's complement.
module pnorm_plan
  import pnorm_pkg::*;
#(
    parameter int IN_DIGITS  = IN_DIGITS_DEFAULT,
    parameter int OUT_DIGITS = OUT_DIGITS_DEFAULT,
    parameter int EXP_W      = EXP_W_DEFAULT
) (
    pnorm_plan_if.unit plan
);

  localparam int KEEP_W = $clog2(OUT_DIGITS + 1);
  localparam int XEXP_W = EXP_W + EXP_GUARD_W;
  localparam logic [PREC_W-1:0] PREC_SIG_MAX = PREC_W'(OUT_DIGITS);
  localparam logic [PREC_W-1:0] PREC_DEC_MAX = PREC_W'(OUT_DIGITS - 1);
  localparam logic signed [XEXP_W-1:0] FIELD_DIGITS = XEXP_W'(OUT_DIGITS);

  // Clamped precision: p significant digits for SCI and ENG, d decimals for FIX.
  logic [KEEP_W-1:0] sig_digits;
  logic [PREC_W-1:0] decimals;

  always_comb begin
    if (plan.prec == '0) begin
      sig_digits = KEEP_W'(1);
    end else if (plan.prec > PREC_SIG_MAX) begin
      sig_digits = KEEP_W'(OUT_DIGITS);
    end else begin
      sig_digits = KEEP_W'(plan.prec);
    end
  end

  assign decimals = (plan.prec > PREC_DEC_MAX) ? PREC_DEC_MAX : plan.prec;

  // n significant digits, e0 = E + n - 1 and the FIX kept count k = e0 + 1 + d. n + d is a
  // short add beside the exponent's extension, so k costs one full-width adder after it.
  // n + d reaches IN_DIGITS + OUT_DIGITS - 1, more than the count's own width holds.
  logic        [XEXP_W-1:0] sig_count;
  logic        [XEXP_W-1:0] sig_count_decimals;
  logic signed [XEXP_W-1:0] exp_wide;
  logic signed [XEXP_W-1:0] exp_first;
  logic signed [XEXP_W-1:0] fix_keep;

  assign sig_count = XEXP_W'(IN_DIGITS) - XEXP_W'(plan.lzc);
  assign sig_count_decimals = sig_count + XEXP_W'(decimals);
  assign exp_wide = XEXP_W'(signed'(plan.exp));
  assign exp_first = exp_wide + signed'(sig_count) - signed'(XEXP_W'(1));
  assign fix_keep = exp_wide + signed'(sig_count_decimals);

  logic fix_under;
  logic fix_over;

  assign fix_under = fix_keep < 0;
  assign fix_over  = fix_keep > FIELD_DIGITS;

  always_comb begin
    plan.below   = 1'b0;
    plan.nofit   = 1'b0;
    plan.exp_adj = exp_first;
    if (plan.fmt == FMT_FIX) begin
      if (fix_under) begin
        // No kept digit, and the value is under a tenth of 10^-d: rounding up gives
        // 10^-d, so the exponent before rounding is -d - 1.
        plan.keep = '0;
        plan.below = 1'b1;
        plan.exp_adj = -signed'(XEXP_W'(decimals)) - signed'(XEXP_W'(1));
      end else if (fix_over) begin
        // The integer part does not fit: round as SCI to a full field.
        plan.keep  = KEEP_W'(OUT_DIGITS);
        plan.nofit = 1'b1;
      end else begin
        plan.keep = KEEP_W'(fix_keep);
      end
    end else begin
      plan.keep = sig_digits;
    end
  end

endmodule
