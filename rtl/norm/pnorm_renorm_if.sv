// pnorm_renorm_if: stage D to its renormaliser. The rounded digits, the rounding carry and
// the exponent before rounding in; the coefficient and the exponent after rounding out.
interface pnorm_renorm_if #(
    parameter int OUT_DIGITS = 12,
    parameter int EXP_W      = 10
);
  import pnorm_pkg::*;

  localparam int XEXP_W = EXP_W + EXP_GUARD_W;

  logic [DIGIT_W*OUT_DIGITS-1:0] digits;
  logic                          carry;
  logic [            XEXP_W-1:0] exp_adj;
  logic [DIGIT_W*OUT_DIGITS-1:0] coef;
  logic [            XEXP_W-1:0] exp_rounded;

  // verilog_format: off  // one modport port per line
  modport stage(
      output digits,
      output carry,
      output exp_adj,
      input coef,
      input exp_rounded
  );

  modport unit(
      input digits,
      input carry,
      input exp_adj,
      output coef,
      output exp_rounded
  );

  modport monitor(
      input digits,
      input carry,
      input exp_adj,
      input coef,
      input exp_rounded
  );
  // verilog_format: on
endinterface
