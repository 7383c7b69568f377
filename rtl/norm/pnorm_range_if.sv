// pnorm_range_if: stage D to its range check. The adjusted exponent after rounding in;
// whether it lies above EMAX or below EMIN out.
interface pnorm_range_if #(
    parameter int EXP_W = 10
);
  import pnorm_pkg::*;

  localparam int XEXP_W = EXP_W + EXP_GUARD_W;

  logic [XEXP_W-1:0] exp_rounded;
  logic              overflow;
  logic              underflow;

  // verilog_format: off  // one modport port per line
  modport stage(
      output exp_rounded,
      input overflow,
      input underflow
  );

  modport unit(
      input exp_rounded,
      output overflow,
      output underflow
  );

  modport monitor(
      input exp_rounded,
      input overflow,
      input underflow
  );
  // verilog_format: on
endinterface
