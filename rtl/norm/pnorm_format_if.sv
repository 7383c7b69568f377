// pnorm_format_if: stage D to its placement unit. Format, FIX fit, rounding carry and the
// exponent before rounding in; the late fallback, point position P and exponent X out.
interface pnorm_format_if #(
    parameter int EXP_W = 10
);
  import pnorm_pkg::*;

  localparam int XEXP_W = EXP_W + EXP_GUARD_W;

  fmt_e               fmt;
  logic               nofit;
  logic               keep_full;
  logic               carry;
  logic [ XEXP_W-1:0] exp_adj;
  logic               fallback;
  logic [POINT_W-1:0] point;
  logic [  EXP_W-1:0] exp_shown;

  // verilog_format: off  // one modport port per line
  modport stage(
      output fmt,
      output nofit,
      output keep_full,
      output carry,
      output exp_adj,
      input fallback,
      input point,
      input exp_shown
  );

  modport unit(
      input fmt,
      input nofit,
      input keep_full,
      input carry,
      input exp_adj,
      output fallback,
      output point,
      output exp_shown
  );

  modport monitor(
      input fmt,
      input nofit,
      input keep_full,
      input carry,
      input exp_adj,
      input fallback,
      input point,
      input exp_shown
  );
  // verilog_format: on
endinterface
