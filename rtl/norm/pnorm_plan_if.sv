// pnorm_plan_if: stage B to its rounding planner. Exponent, leading-zero count, format and
// precision in; the kept digit count, the FIX flags and the exponent before rounding out.
interface pnorm_plan_if #(
    parameter int IN_DIGITS  = 24,
    parameter int OUT_DIGITS = 12,
    parameter int EXP_W      = 10
);
  import pnorm_pkg::*;

  localparam int LZC_W = $clog2(IN_DIGITS + 1);
  localparam int KEEP_W = $clog2(OUT_DIGITS + 1);
  localparam int XEXP_W = EXP_W + EXP_GUARD_W;

  logic [ EXP_W-1:0] exp;
  logic [ LZC_W-1:0] lzc;
  fmt_e              fmt;
  logic [PREC_W-1:0] prec;
  logic [KEEP_W-1:0] keep;
  logic              below;
  logic              nofit;
  logic [XEXP_W-1:0] exp_adj;

  // verilog_format: off  // one modport port per line
  modport stage(
      output exp,
      output lzc,
      output fmt,
      output prec,
      input keep,
      input below,
      input nofit,
      input exp_adj
  );

  modport unit(
      input exp,
      input lzc,
      input fmt,
      input prec,
      output keep,
      output below,
      output nofit,
      output exp_adj
  );

  modport monitor(
      input exp,
      input lzc,
      input fmt,
      input prec,
      input keep,
      input below,
      input nofit,
      input exp_adj
  );
  // verilog_format: on
endinterface
