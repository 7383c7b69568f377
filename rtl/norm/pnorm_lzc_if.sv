// pnorm_lzc_if: stage A to its leading-zero counter. The coefficient in, the count of
// zero digits above the most significant non-zero digit and the all-zero test out.
interface pnorm_lzc_if #(
    parameter int DIGITS = 24
);
  import pnorm_pkg::*;

  localparam int COUNT_W = $clog2(DIGITS + 1);

  logic [DIGIT_W*DIGITS-1:0] coef;
  logic [       COUNT_W-1:0] count;
  logic                      zero;

  // verilog_format: off  // one modport port per line
  modport stage(
      output coef,
      input count,
      input zero
  );

  modport unit(
      input coef,
      output count,
      output zero
  );

  modport monitor(
      input coef,
      input count,
      input zero
  );
  // verilog_format: on
endinterface
